Microarchitecture
=================

The block runs on one clock (``clk``) with one synchronous active-low reset (``rst_n``). Every job lives in a context. Contexts 0 to 255 carry the FTL's tags, and contexts 256 to 271 are reserved for XOR member reads in builds with XOR. Each unit keeps its own per-job state in its own array indexed by context number, so no unit reads another unit's RAM. Units talk through valid/ready channels that carry a context number and its allocation generation.

Field positions and encodings are ``localparam`` values in ``rtl/include/rrm_defs.vh``, which every unit and checker includes inside its module body.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - modules
     - owns
   * - job intake, context table, completion
     - ``rrm_intake``, ``rrm_ctx``, ``rrm_cpl``, wrapped by ``rrm_jobs``
     - live bit and generation per context, static descriptors, bank binding, deadline and decode-timeout sweep, completion queue
   * - history cache
     - ``rrm_hcache``
     - tag, data, LRU and block-generation arrays, lookup and update pipelines
   * - die offset tracker
     - ``rrm_die_track``
     - per die, an offset and a known bit for each of the 15 levels
   * - die scheduler
     - ``rrm_die_sched``, ``rrm_die_pick``, ``rrm_die_state``, ``rrm_die_queue``, ``rrm_die_enqueue``
     - per-die host and background queues, die ownership, op sequencing, op timers, status intake
   * - retry policy engine
     - ``rrm_policy``
     - per-job recovery state, the event pipeline, budgets, retry tables
   * - command builder
     - ``rrm_cmd_build``
     - templates, expansion into ``m_op`` descriptors
   * - decoder arbiter
     - ``rrm_dec_arb``
     - hard and soft result intake, stale-id filter, classification
   * - register file
     - ``rrm_regs``, ``rrm_timebase``
     - APB4 slave, scalar registers, bank commit, counters, interrupts, microsecond time base

The valley tracker, the soft path, XOR recovery and the health monitor are not built yet. Their ports on ``rrm_top`` are present and idle (see the README).

Shared pieces
-------------

* ``rrm_ram_1r1w`` and ``rrm_ram_1rw`` are the only places RAMs are inferred. Reads are registered (data in the cycle after the read), and a read of the address written in the same cycle returns the old word. Arrays above 4,096 bits map to 128 x 64 register-file macros when ``RRM_USE_MACROS`` is defined.
* ``rrm_fifo`` is first-word-fall-through. Up to 4,096 bits it is built from flops and a pushed word is visible in the next cycle. Larger FIFOs sit in a RAM with a two-word prefetch stage, and a pushed word into an empty FIFO is visible three cycles later. Both sustain one push and one pop per cycle.
* ``rrm_skid`` is a two-entry skid buffer that registers valid and ready.
* ``rrm_rr_arb`` is a round-robin arbiter with a one-hot grant.

First-op path
-------------

A read that hits the history cache on an idle die reaches ``m_op`` along this path. Cycle 0 is the ``s_req`` handshake.

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
   * - 0
     - request registered, tag checked against the live vector
   * - 1
     - descriptor broadcast, set index hashed, tag, data and generation copy A read
   * - 2
     - way compare, parity and page-type check
   * - 3
     - lookup result registered, first step written and linked in the die queue
   * - 4
     - die eligible, pick among dies with first-step priority, step store read
   * - 5
     - tracker compare, SET_OFFSETS or READ decided
   * - 6
     - op request registered, template and descriptor copy read
   * - 7
     - field insertion
   * - 8
     - ``m_op`` beat registered

Two cycles are left for ops of other dies that the command builder has already taken. The top-level test ``latency`` measures the path under background traffic.

Per-job state
-------------

Each unit keeps its own array indexed by context, so that no unit waits on another's RAM port:

* the job unit holds the live vector, generations, deadlines, decode-timer stamps, the abort queue and the completion queue, which has room for every context;
* the cache holds tags (valid, key and parity per way) and ages in copies A and B, eight data banks in two copies and the block generation table in two copies;
* the scheduler holds per-context queue links, the step store and the per-die state, with the tracker's 15 level arrays in flops;
* the policy holds the start record, the job state, the retry tables and its input queues;
* the command builder holds its descriptor copy and the templates of both banks;
* the decoder arbiter holds one expectation record per context.

Arrays above 4,096 bits go through ``rrm_ram_1r1w`` and map to register-file macros. Smaller ones are flops.

Ordering inside the block
-------------------------

* The policy handles one event per cycle, and two events of one job are never in its pipeline together. An event for a job whose previous event is still in flight waits in its queue.
* A job has at most one step in the scheduler. The scheduler answers a removal with REMOVED while the step is queued or not yet linked, and with NOT_QUEUED while the job holds its die. A removal that finds the step not yet arrived leaves a pending bit with the job's generation, and the step is dropped when it arrives.
* Every exit from the policy has room for every context, and every input queue of the policy is bounded by the number of contexts, so no cycle of full queues can form.
* The cache's update pipeline is its only writer. Back-to-back operations on one set are forwarded inside it, and an erase clears the block's four zone sets before it bumps the block generation. The erase takes five consecutive pipeline slots, clearing zones 0, 1, 2 and 3 in that order and bumping the generation in the fifth, so zone z is written z cycles after zone 0 and the generation four cycles after it.

Unit channels
-------------

Each channel below is named by its signal prefix. A channel with ``_ready`` follows the valid/ready rule of AXI4-Stream: a raised valid holds its data until ready is seen. A channel without ready must be accepted in the cycle it is valid, and the receiver sizes its buffer so that this always holds.

Descriptor broadcast ``desc_wr_`` (jobs to scheduler, policy, command builder)
   ``desc_wr_valid``, ``desc_wr_ctx``, ``desc_wr_data`` (``RRM_DSC_W`` bits, fields ``RRM_DSC_*``). Written once per allocation, in the cycle after the ``s_req`` handshake. Each reader keeps its own copy.

Lookup request ``lookup_`` (jobs to cache)
   ``lookup_valid``, ``lookup_ctx``, ``lookup_gen``, ``lookup_die``, ``lookup_block``, ``lookup_zone``, ``lookup_pt``, ``lookup_host``, ``lookup_cwmask``. Registered, valid in the cycle after the ``s_req`` handshake. No ready: ``s_req_tready`` is held low unless the cache has finished its sweep (``cache_ready``) and the scheduler has room for first steps (``first_room``).

Lookup result ``result_`` (cache to scheduler and policy)
   ``result_valid``, ``result_ctx``, ``result_gen``, ``result_die``, ``result_host``, ``result_pt``, ``result_cwmask``, ``result_hit``, ``result_offsets`` (105 bits, level L at ``[7L+6:7L]``), ``result_conf``, ``result_blkgen``. Valid two cycles after the lookup request. On a miss the offsets are zero. No ready. The scheduler takes the job as its first step (step 0, decode mask ``result_cwmask``, no syndrome-only mask). The policy stores the record as the job's start state.

Step enqueue ``step_`` (policy to scheduler)
   ``step_valid``, ``step_ready``, ``step_ctx``, ``step_gen``, ``step_num``, ``step_die``, ``step_host``, ``step_pt``, ``step_offsets``, ``step_mask`` (codewords decoded normally), ``step_syn_mask`` (codewords decoded syndrome-only), ``step_soft``, ``step_senses`` (number of senses, soft only), ``step_slots`` (slot of codeword i at ``[3i+2:3i]``), ``step_slot_gens`` (``[4i+3:4i]``).

Step event ``sev_`` (scheduler to policy)
   ``sev_valid``, ``sev_ready``, ``sev_ctx``, ``sev_gen``, ``sev_step``, ``sev_result`` (``RRM_STEP_*``), ``sev_issued``, ``sev_data_out``, ``sev_deadline``. One event per die step: DONE when the last DATA_OUT status returned OK, OP_TIMEOUT, OP_ERROR, TAINTED (a die-invalidate arrived while the job held the die), and REMOVED or NOT_QUEUED as the answer to a removal request. ``sev_issued`` is set when an op of the step went out, and ``sev_data_out`` when a DATA_OUT of the step went out. ``sev_deadline`` is the decode deadline of the step's last DATA_OUT and is valid only with ``sev_data_out``. Both flags are clear on REMOVED and NOT_QUEUED.

Removal request ``rm_`` (policy to scheduler)
   ``rm_valid``, ``rm_ready``, ``rm_ctx``, ``rm_gen``. The scheduler unlinks the job if it is queued and answers REMOVED. It answers NOT_QUEUED only while the job holds its die or sits in the issue stage, and the step then ends with its own event. Otherwise the job's step has not reached the die queues yet (it waits in the enqueue slot or in the policy's step queue) or has already ended. The scheduler then keeps a pending bit with the generation for the context, drops the context's next step of that generation at the enqueue slot, and answers REMOVED at that point. Any step of the context clears the bit, so a removal whose step had already ended is never answered and its bit goes with the next allocation's first step.

Op request ``opq_`` (scheduler to command builder)
   ``opq_valid``, ``opq_ready``, ``opq_ctx``, ``opq_gen``, ``opq_seq``, ``opq_type``, ``opq_die``, ``opq_pt``, ``opq_bank``, ``opq_step``, ``opq_offsets``, ``opq_mask``, ``opq_syn_mask``, ``opq_soft``, ``opq_slot``, ``opq_slot_gen``, ``opq_sense``, ``opq_deadline``. A RESTORE carries context ``RRM_CTX_NONE``, zero offsets and the bank active when it issues. ``opq_deadline`` is the DATA_OUT's decode deadline, the low 16 bits of ``usec_now`` plus ``cfg_dec_deadline`` when the scheduler loads the request, and zero on other ops. The scheduler keeps it for the step event. The command builder takes one request per cycle while ``m_op`` moves.

Drain estimate ``cmd_drain`` (command builder to scheduler)
   A registered count of the cycles ``m_op`` needs to send what the command builder holds. The picker adds the beats of the ops in its own stages and holds other picks while the total would exceed 6 cycles, so the first op of a new read never waits behind more than that. First ops are never held, and the aging bound counts dies held this way.

Op sent ``op_sent_`` (command builder to scheduler)
   ``op_sent_valid``, ``op_sent_die``. Pulsed when the last beat of a descriptor is accepted on ``m_op``. The scheduler starts the die's op timer then.

Decode event ``dev_`` (decoder arbiter to policy)
   ``dev_valid``, ``dev_ready``, ``dev_ctx``, ``dev_gen``, ``dev_step``, ``dev_cw``, ``dev_class`` (``RRM_CLASS_*``), ``dev_soft``, ``dev_corr``, ``dev_synd``, ``dev_ones``, ``dev_synonly``.

Decode expectation ``exp_`` (policy to decoder arbiter)
   ``exp_valid``, ``exp_ctx``, ``exp_gen``, ``exp_step``, ``exp_open``. Written when the policy dispatches a step (open) and when it completes a job (closed, step 0). The first step never passes through the policy's event pipeline, so the policy opens step 0 from the lookup result through a queue with room for every context. Closing writes go first, so a close always lands before the next allocation's open. A result whose context is closed, or whose generation or step differs from the record, is dropped and counted.

Timer event ``tev_`` (jobs to policy)
   ``tev_valid``, ``tev_ready``, ``tev_ctx``, ``tev_gen``, ``tev_kind`` (``RRM_TIMER_*``), ``tev_step``. The sweep visits one context per cycle. A deadline event is raised once per allocation. A decode-timeout event is raised once per arming, when the low 16 bits of ``usec_now`` are at or past the armed deadline plus ``RRM_DECODE_GUARD_US``, compared modulo 2^16.

Decode timer arm ``arm_`` (policy to jobs)
   ``arm_valid``, ``arm_ctx``, ``arm_step``, ``arm_on``, ``arm_deadline``. ``arm_on`` set arms the timer for that step against ``arm_deadline``, the ``sev_deadline`` of the step's die event. Clear disarms it. The policy arms only after a die event with ``sev_data_out`` set and codewords still undecoded. A die step without a DATA_OUT ends with its die event.

Abort event ``abt_`` (jobs to policy)
   ``abt_valid``, ``abt_ready``, ``abt_ctx``, ``abt_gen``. Raised for an abort request whose tag is live.

Completion ``cmp_`` (policy to jobs)
   ``cmp_valid``, ``cmp_ctx``, ``cmp_gen``, ``cmp_status``, ``cmp_pass``, ``cmp_method``, ``cmp_hit``, ``cmp_clamp``, ``cmp_untrusted``, ``cmp_reads``, ``cmp_step``, ``cmp_update``, ``cmp_upd_levels`` (15-bit mask of the levels to merge), ``cmp_upd_offsets``, ``cmp_upd_blkgen``. ``cmp_reads`` counts the job's die step events with ``sev_issued`` set. No ready: the completion queue has room for every context.

Cache update ``upd_`` (jobs to cache)
   ``upd_valid``, ``upd_ready``, ``upd_die``, ``upd_block``, ``upd_zone``, ``upd_pt``, ``upd_levels``, ``upd_offsets``, ``upd_blkgen``. Sent when a completion with ``cmp_update`` set leaves on ``m_cpl``. The cache grants ``upd_ready`` and ``s_erase_ready`` from registers a cycle ahead, to one side at a time, so neither ready depends on a valid of the same cycle and ``m_cpl_tvalid`` has no combinational path from ``s_erase_valid``.

Bank accounting ``bind_`` and ``release_`` (jobs to registers)
   ``bind_valid``, ``bind_bank`` at allocation, ``release_valid``, ``release_bank`` when the context is freed.

Table writes ``tbl_wr_`` (registers to every table owner)
   ``tbl_wr_valid``, ``tbl_wr_bank``, ``tbl_wr_addr`` (the APB byte address, in ``RRM_REG_TABLE_BASE`` to ``RRM_REG_TABLE_END``), ``tbl_wr_data``. Each unit keeps a copy of the tables it reads: the policy holds retry steps, step counts and the level map, the scheduler holds the level map, and the command builder holds templates, template lengths and sense deltas.

Die commands ``die_cmd_`` (registers to scheduler)
   ``die_cmd_valid``, ``die_cmd_die``, ``die_cmd_op`` (``RRM_DIE_CMD_*``).

Configuration ``cfg_`` (registers to units)
   ``cfg_auto_restore``, ``cfg_step_budget``, ``cfg_time_budget``, ``cfg_op_timeout``, ``cfg_dec_deadline``, ``cfg_trust``, ``cfg_erased_ones``, ``cfg_pi_ones``, ``cfg_host_burst``, ``cfg_first_age``, ``cfg_zone0``, ``cfg_zone1``, ``cfg_zone2``, ``cfg_usec_div``, ``active_bank`` (to the jobs unit and the scheduler).

Time base (time base to units)
   ``usec_tick`` (one cycle per microsecond) and ``usec_now`` (``RRM_USEC_W`` bits, wrapping). Times are compared modulo the counter width.

Event counts ``cnt_`` (units to registers)
   One pulse per event, one bit per counter of the register map (``RRM_CNT_*``).
