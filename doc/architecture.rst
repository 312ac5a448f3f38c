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
     - ``rrm_intake``, ``rrm_intake_group``, ``rrm_intake_state``, ``rrm_ctx``, ``rrm_cpl``, wrapped by ``rrm_jobs``
     - live bit and generation per context, static descriptors, bank binding, the packet register, gap counter and free list of group slots (``rrm_intake_group``), the committed zone, interpolation and temperature state (``rrm_intake_state``), the sampled die temperature, deadline and decode-timeout sweep, completion queue
   * - history cache
     - ``rrm_hcache``, ``rrm_hcache_hash``, ``rrm_hcache_lookup``, ``rrm_hcache_coef``, ``rrm_hcache_temp``, ``rrm_hcache_update``, and the shared ``rrm_lmap``
     - tag, data, LRU and block-generation arrays, lookup, interpolation and update pipelines, the coefficient copy of both banks (``rrm_hcache_coef``) and the temperature term (``rrm_hcache_temp``)
   * - die offset tracker
     - ``rrm_die_track``
     - per die and plane, an offset and a known bit for each of the 15 levels, in flops
   * - die scheduler
     - ``rrm_die_sched``, ``rrm_die_enqueue``, ``rrm_die_queue``, ``rrm_die_pick``, ``rrm_die_issue``, ``rrm_die_state``, ``rrm_die_events``, ``rrm_grp_slots``, ``rrm_grp_step``
     - per-die host and background queues through the contexts and the group nodes, die ownership, op sequencing, op timers, status intake, the first-read offsets of each context, the 128 group slots (``rrm_grp_slots``) and the group step of the die that a group holds (``rrm_grp_step``)
   * - retry policy engine
     - ``rrm_policy``, ``rrm_policy_intake``, ``rrm_policy_job``, ``rrm_policy_records``, ``rrm_policy_tables``, ``rrm_policy_output``, ``rrm_policy_side``
     - per-job recovery state, the event pipeline, budgets, retry tables
   * - command builder
     - ``rrm_cmd_build``, ``rrm_cmd_slot``
     - templates (the PLANE_READ template beside the eight others), expansion into ``m_op`` descriptors
   * - decoder arbiter
     - ``rrm_dec_arb``
     - hard and soft result intake, stale-id filter, classification
   * - register file
     - ``rrm_regs``, ``rrm_regs_cfg``, ``rrm_regs_temp``, ``rrm_timebase``
     - APB4 slave, counters, interrupts, bank commit and the broadcasts (``rrm_regs``), the read-write settings with ``PLANE_CFG`` and the drain-span hold (``rrm_regs_cfg``), ``TEMP_CFG`` and ``DIE_TEMP`` (``rrm_regs_temp``), microsecond time base
   * - valley tracker
     - ``rrm_valley``, ``rrm_valley_steer``, ``rrm_valley_fit``, ``rrm_valley_flank``, and the shared ``rrm_lmap``
     - per-job running minimum, steering points and search state, the start of a search and the result of each steering read (``rrm_valley_steer``), the side of the first probe from the flanking steering points, the divider shared by secant and vertex, its copy of the level map
   * - soft-sense combiner and LLR builder (``SOFT_EN``)
     - ``rrm_soft``, ``rrm_soft_wait``, ``rrm_soft_slots``, ``rrm_soft_combine``, ``rrm_soft_readout``, ``rrm_soft_count``, ``rrm_soft_refine``
     - slot wait list, 8 slots with their bin banks, LLR tables of both banks, readout queue, refinement
   * - XOR stripe recovery (``XOR_EN``)
     - ``rrm_xor``, ``rrm_xor_wait``, ``rrm_xor_engine``, ``rrm_xor_tables``, ``rrm_xor_bus``, ``rrm_axi``
     - stripe wait list, two engines, member contexts, stripe tables, the AXI4 master shared with refinement
   * - health monitor
     - ``rrm_health``
     - per-context block and lookup copies, refresh filter, event queue

Policy engine
-------------

The policy's event pipeline is split over six modules below ``rrm_policy``, which holds the stage 2 registers, the current-offset and stripe-word arrays and the wiring between the parts.

.. list-table::
   :header-rows: 1

   * - module
     - stages
     - contains
   * - ``rrm_policy_intake``
     - 0, read, 1
     - the seven input queues, the hold-back of a context with an event in flight, the round-robin grant, and the read-stage and stage 1 registers of the granted event
   * - ``rrm_policy_records``
     - read, 1
     - start record (with the zone entry's 8-bit levels and the job's temperature term), first-read offset, descriptor and job-state arrays, and their forwarding
   * - ``rrm_policy_job``
     - 1
     - the decision of stage 1
   * - ``rrm_policy_tables``
     - 2, 3
     - retry steps, step counts and the level map, read in stage 2 and clamped for stage 3
   * - ``rrm_policy_output``
     - 3
     - stage 3 registers of the step path, the step offsets, the step and removal queues, and the decode expectation, timer arm and clamp count registers
   * - ``rrm_policy_side``
     - 2, 3
     - the cache update flag and levels, the stage 3 registers of completions, valley records and soft and XOR requests, and their output registers with the soft-ask count

The hold-back reads the valid bit and context of stages 2 and 3 from ``rrm_policy`` and ``rrm_policy_output``. Stage 3 writes the current offsets back into ``rrm_policy``.

Die scheduler
-------------

The scheduler is split along its pipeline. ``rrm_die_enqueue`` takes first steps from the lookup result and later steps from the policy into one enqueue slot, ``rrm_die_queue`` keeps the host and background queues of every die as doubly linked lists, ``rrm_die_pick`` grants one eligible die per cycle, and ``rrm_die_issue`` reads the step store and the first-read store, compares the tracker and registers the op request. ``rrm_die_state`` holds each die's owner, op record, timer and die commands, and ``rrm_die_events`` runs the removal stage and the queue of step events to the policy. ``rrm_die_sched`` only wires them.

The picker serves first steps ahead of other picks, up to the first-step aging bound. Among first steps, those of history hits go first and those of misses after them, and each kind is taken oldest first. A hit never waits for the first step of a miss, whatever its age. Misses can arrive at one per cycle, which is also the rate of ``m_op``, so a hit that took its turn behind them could lose its 10-cycle budget.

A die's first step dates from the arrival of the step that made it eligible, which is any first step except one that finds another still waiting on its idle die, so a group dates from its first member and, once it holds its die, from its latest member. The die ranks as a hit when that step was a hit, or when a single read that joins it on the idle die is one. A group ranks by its first member, and its later members never change the rank. Each die counts the cycles since the arrival up to 7. At most one first step arrives per cycle, so no two dies below 7 share a count, and within each kind the pick is the eligible die of the highest count. Dies at 7 have waited longer than any first op's budget allows and go round robin among themselves, ahead of the younger ones of their kind. The repeat of a tainted first step comes from the policy as a later step and has no first-step priority. Host before background applies only between the two queues of a die. Other picks go round robin over the dies that fit under the drain limit.

Multi-plane reads add two modules:

* ``rrm_grp_slots`` keeps the 128 group slots: the die, the queue class and, per member, the context, the arrival of its first step and a live bit. It also keeps the slot and place of every context that is a member, so a removal finds its slot in one cycle. A slot is linked into its die's queue as node ``272 + slot`` when its first member's result arrives, and it is freed once closed with its step ended or no member left.
* ``rrm_grp_step`` holds a copy of the group of each die that a group has taken. The issue stage asks it for the next op of the group in every cycle in which the die has no op outstanding. It checks one member per cycle against the tracker through a second compare port, sends a SET_OFFSETS for a member whose plane lacks its offsets, and once the group is closed and every member is set it sends the PLANE_READs, the READ and the DATA_OUTs in the members' order of arrival. It turns the statuses, timeouts and die-invalidates of the group step into one step event per member.

The tracker keeps 512 (die, plane) entries of 15 levels of 7 bits and their known bits in flops (about 61,000 flops at full size). Every write changes part of a word and the issue stage compares an entry in every cycle, so a one-port RAM would need a second read for the merge. Each op carries its plane, and in die-wide mode a SET_OFFSETS or RESTORE writes all four planes of its die.

Decoder arbiter
---------------

The arbiter checks every result it takes against the expectation record of the result's context. Each context has two records, both in flops behind ``rrm_ram_1r1w``, and two bits in flops:

.. list-table::
   :header-rows: 1

   * - state
     - written from
     - holds
   * - stage-3 record
     - the policy's ``exp_`` port, at every dispatch and completion
     - generation and step number
   * - step-0 record
     - the lookup result, one register stage after ``result_valid``
     - generation
   * - open bit
     - both
     - set by a step-0 open, set to ``exp_open`` by a stage-3 write
   * - live bit
     - both
     - set by a step-0 open, cleared by a stage-3 write. While it is set, the step-0 record is the live one

The read of both records is registered, and a result taken in the cycle of a write on either port takes the written record from a forward register.

The first step goes from the cache straight to the scheduler and never passes through the policy's pipeline, so step 0 opens from the lookup result. The open lands in the cycle after ``result_valid``. The first op of the step leaves on ``m_op`` five cycles after the lookup result at the earliest (see First-op path), and its DATA_OUT later still, so the record is open before any result of the step can arrive, whatever stage 3 is writing.

The two ports never write one context in the same cycle. The policy reads no event of a job before the cycle of its lookup result, and stage 3 and the output register lie four cycles after that read, so every stage-3 write of a job lands at least three cycles after its step-0 open. The close of a job is written in the cycle in which its completion leaves the policy, and the context is allocated again only after that completion has left on ``m_cpl`` (or on ``xcpl_`` for a member context), so a close always lands before the next step-0 open of its context. The arbiter's checker asserts both orders.

Shared pieces
-------------

* ``rrm_ram_1r1w`` is the only place RAMs are inferred. Reads are registered (data in the cycle after the read), and a read of the address written in the same cycle returns the old word. ``rrm_ram_1r1w`` builds an array from flops (``rrm_ram_1r1w_flops``), except that arrays above 4,096 bits map to 128 x 64 register-file macros (``rrm_ram_1r1w_macro``) when ``RRM_USE_MACROS`` is defined.
* ``rrm_fifo`` is first-word-fall-through. Up to 4,096 bits it is built from flops and a pushed word is visible in the next cycle. Larger FIFOs sit in a RAM with a two-word prefetch stage, and a pushed word into an empty FIFO is visible three cycles later. Both sustain one push and one pop per cycle.
* ``rrm_skid`` is a two-entry skid buffer that registers valid and ready.
* ``rrm_lmap`` is a copy of both banks' level maps (page type, legal minimum and maximum, and valley weight of each level) taken from the table broadcast. The history cache and the valley tracker each hold one, listed in ``rtl/units/shared.f``.
* ``rrm_rr_arb`` is a round-robin arbiter with a one-hot grant, built on ``rrm_rr_search``, the combinational search from a pointer mask that the scheduler's picker and the XOR wait list also use with pointers of their own.

First-op path
-------------

A read that hits the history cache on an idle die reaches ``m_op`` along this path. Cycle 0 is the ``s_req`` handshake.

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
   * - 0
     - tag checked against the live vector and the allocation still in the broadcast registers, zone and neighbour formed from the committed boundaries, the die's ``DIE_TEMP`` byte selected and the temperature difference formed from the committed ``TEMP_CFG``, membership of the packet's group decided, request registered
   * - 1
     - context table written, descriptor broadcast with the group fields on the lookup, weight formed, set index hashed, the zone's and the neighbour's sets of tag and data copy A and the generation read, the fifteen coefficient products of the job's bank formed and registered
   * - 2
     - way compares of both keys, parity and page-type checks, neighbour qualified, the temperature term rounded and saturated
   * - 3
     - lookup result registered, first step written and linked in the die queue, interpolation or extrapolation, the temperature term added, and the clamp to the legal ranges of the job's bank
   * - 4
     - clamped first offsets registered and written into the scheduler's first-read array, die eligible, pick among dies with first-step priority, step store and first-read array read, with a first read picked in this cycle taken from a forward register
   * - 5
     - tracker compare, SET_OFFSETS or READ decided
   * - 6
     - op request registered, template and descriptor copy read
   * - 7
     - field insertion
   * - 8
     - ``m_op`` beat registered

Two cycles are left for ops of other dies that the command builder has already taken. The top-level test ``latency`` measures the path under background traffic.

The ``s_req`` port feeds only the tag check and the registers of cycle 0. The writes that fan out to every context or queue entry (the live bits, generations and timers of the context table, and the abort queue) are made in cycle 1 from those registers, so the input delay of the port does not reach them. A request for the tag allocated in the cycle before sees that allocation in the broadcast registers and is refused as a duplicate.

Group membership compares the request's die, wordline, page type, host bit, bank and plane with the packet register beside the tag check, and the accepted read only gates the results into the registers of cycle 0. ``s_req_tready`` does not depend on ``s_req_tlast``, the packet or the free list. One path from the port is combinational: a read handshake reaches ``PSLVERR`` through ``plane_busy_jobs`` in the same cycle, because a ``PLANE_CFG`` write in the cycle of an accepted read is refused. That path holds the kind, die and tag-range decode and an OR, and not the tag check, since a read whose tag is live finds the live vector busy anyway.

Per-job state
-------------

Each unit keeps its own array indexed by context, so that no unit waits on another's RAM port:

* the job unit holds the live vector, the committed ``TEMP_CFG``, generations, deadlines, decode-timer stamps, the abort queue, the completion queue, which has room for every context, and the packet register with the free list of group slots;
* the cache holds its copies of both banks' level maps and temperature coefficients, tags (valid, key and parity per way) and ages in copies A and B, eight data banks in two copies and the block generation table in two copies, with copy A of the tags and data split into an even and an odd half by set index bit 0, so that one lookup reads a zone's set and its neighbour's set;
* the scheduler holds per-context queue links, the step store, the first-read offsets and the per-die state, with the tracker's 15 level arrays in flops;
* the policy holds the start record with the zone entry's levels and the job's temperature term, the offsets of each job's first read, the job state, the retry tables and its input queues;
* the command builder holds its descriptor copy and the templates of both banks;
* the decoder arbiter holds two expectation records per context, the policy's and the one of step 0, with an open bit and a bit that selects the live record.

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
   ``lookup_valid``, ``lookup_ctx``, ``lookup_gen``, ``lookup_die``, ``lookup_block``, ``lookup_zone``, ``lookup_pt``, ``lookup_host``, ``lookup_cwmask``, ``lookup_nbr_valid``, ``lookup_nbr_zone``, ``lookup_extrap`` (the neighbour lies on the read's other side, so the read extrapolates), ``lookup_weight`` (the weight ``t`` in sixteenths), ``lookup_min_conf``, ``lookup_bank`` (the job's bound table bank, whose legal ranges clamp the first read and whose coefficients form its temperature term) ``lookup_temp_delta`` (the signed difference of the die's sampled ``DIE_TEMP`` byte and ``T_ref``, 9 bits, zero when the sampled ``TEMP_CFG.enable`` is clear), and for a member of a multi-plane group ``lookup_grp``, ``lookup_grp_slot`` (``RRM_GRP_W`` bits) and ``lookup_grp_place`` (0 to 3, the member's order of arrival). Intake alone decides membership, so the cache only carries the group fields. Valid in the cycle after the ``s_req`` handshake. The neighbour and weight come from the committed register state of intake, which trails the register file by three register stages so that a request sees the boundaries, ``WL_LAST``, ``INTERP_CFG`` and ``TEMP_CFG`` of one register state. The register file delays a ``DIE_TEMP`` write by three stages instead, so that its single copy changes in the fourth cycle after the APB access and intake selects the die's byte from it in the cycle of the handshake. Reads of ``DIE_TEMP`` are forwarded from those stages. Intake picks the pair on the read's own side when it pairs and, with ``INTERP_CFG.edge``, the pair on the other side otherwise, and forms ``t`` from the products of the pair it picked. No ready: ``s_req_tready`` is held low unless the cache has finished its sweep (``cache_ready``) and the scheduler has room for first steps (``first_room``).

Lookup result ``result_`` (cache to scheduler, policy and decoder arbiter)
   ``result_valid``, ``result_ctx``, ``result_gen``, ``result_die``, ``result_host``, ``result_pt``, ``result_cwmask``, ``result_hit``, ``result_offsets`` (the zone entry's levels as signed 8-bit offsets at ``T_ref``, 120 bits, level L at ``[8L+7:8L]``), ``result_temp`` (the job's temperature term ``c``, 105 bits, level L at ``[7L+6:7L]``, on hits and misses), ``result_conf``, ``result_blkgen``, ``result_grp``, ``result_grp_slot``, ``result_grp_place``. Valid two cycles after the lookup request. On a miss the offsets are zero. No ready. The scheduler takes the job as its first step (step 0, decode mask ``result_cwmask``, no syndrome-only mask) and does not read ``result_offsets``. The policy stores the record as the job's start state, and the decoder arbiter opens step 0 of the context from ``result_ctx`` and ``result_gen`` one cycle later. ``result_offsets`` are the zone entry's own offsets, which a first-read pass sends back in its cache update.

First offsets ``first_`` (cache to scheduler and policy)
   ``first_valid``, ``first_ctx``, ``first_offsets``. Valid exactly one cycle after every ``result_valid``, for the same context. No ready. The offsets (105 bits, level L at ``[7L+6:7L]``) are the zone entry's offsets plus the rounded correction toward the neighbour (or minus it when the read extrapolates) plus the temperature term on every level, equal to ``result_offsets`` plus the term when no neighbour qualifies and to the term on a miss, and then clamped on the levels of the job's page type to the legal ranges of the job's bank. The cache keeps its own copy of both banks' level maps (page type, legal minimum and maximum of each level) from the table broadcast, and selects the bounds of the job's bank and page type in the compare cycle, so the first-read cycle holds the arithmetic and a compare beside it. The entry moved by the correction is compared with the bounds less the term, while the term is added beside the compare. The copy resets every level to page type 0 with the range 0 to 0, so until firmware loads a bank a first read is never a prediction clamp and reads zero on page type 0's levels. The scheduler writes them into its first-read array by context, and every op of the first step carries them. A first step picked in the cycle of that write takes them from a forward register, so the first op keeps its latency. The policy keeps them beside the start record for the first step's valley record and for the repeat of a tainted first step. The cache update of a first-read pass after a hit still carries ``result_offsets``. The cache forms the term from its own copy of both banks' coefficients: the fifteen 8-by-9-bit products in the request cycle, the rounding and the saturation in the compare cycle.

Step enqueue ``step_`` (policy to scheduler)
   ``step_valid``, ``step_ready``, ``step_ctx``, ``step_gen``, ``step_num``, ``step_die``, ``step_host``, ``step_pt``, ``step_offsets``, ``step_mask`` (codewords decoded normally), ``step_syn_mask`` (codewords decoded syndrome-only), ``step_soft``, ``step_senses`` (number of senses, soft only), ``step_slots`` (slot of codeword i at ``[3i+2:3i]``), ``step_slot_gens`` (``[4i+3:4i]``).

Step event ``sev_`` (scheduler to policy)
   ``sev_valid``, ``sev_ready``, ``sev_ctx``, ``sev_gen``, ``sev_step``, ``sev_result`` (``RRM_STEP_*``), ``sev_issued``, ``sev_data_out``, ``sev_deadline``. One event per die step: DONE when the last DATA_OUT status returned OK, OP_TIMEOUT, OP_ERROR, TAINTED (a die-invalidate arrived while the job held the die), and REMOVED or NOT_QUEUED as the answer to a removal request. ``sev_issued`` is set when an op of the step went out, and ``sev_data_out`` when a DATA_OUT of the step went out. ``sev_deadline`` is the decode deadline of the step's last DATA_OUT and is valid only with ``sev_data_out``. Both flags are clear on REMOVED and NOT_QUEUED.

Removal request ``rm_`` (policy to scheduler)
   ``rm_valid``, ``rm_ready``, ``rm_ctx``, ``rm_gen``. The scheduler unlinks the job if it is queued and answers REMOVED. It answers NOT_QUEUED only while the job holds its die or sits in the issue stage, and the step then ends with its own event. Otherwise the job's step has not reached the die queues yet (it waits in the enqueue slot or in the policy's step queue) or has already ended. The scheduler then keeps a pending bit with the generation for the context, drops the context's next step of that generation at the enqueue slot, and answers REMOVED at that point. Any step of the context clears the bit, so a removal whose step had already ended is never answered and its bit goes with the next allocation's first step. A removal that arrives while the removal stage is busy waits in a one-entry holding register, so ``rm_ready`` comes straight from a flop and is low only while that register is full. A removal enters the stage in the same cycle whether it waited there or in the policy.

Group close ``grp_close_`` (jobs to scheduler)
   ``grp_close_valid``, ``grp_close_slot``. No ready. Intake closes a group at the transfer with ``s_req_tlast``, at its fourth member and when the gap runs out, and delays the pulse so that it reaches the scheduler in the cycle of the ``result_valid`` of a closing member, or later than the result of the group's last member when the close has no member of its own. Every close leaves three cycles after the cycle that decides it, whatever its cause. The scheduler takes a member's result before a close of the same cycle.

Group slot free ``grp_free_`` (scheduler to jobs)
   ``grp_free_valid``, ``grp_free_slot``. No ready, at most one per cycle. The scheduler frees a slot once the group is closed and either the status of its last DATA_OUT has returned or no member is left in it. Intake's free list takes the slot back in the next cycle. The list counts the slots not taken since reset and queues the returned ones, so reset frees every slot at once.

Plane mode ``cfg_plane_`` and ``plane_busy_`` (registers, jobs and scheduler)
   ``cfg_plane_independent`` and ``cfg_plane_gap`` go from the register file to intake and the scheduler, one cycle after the APB access that writes them. ``plane_busy_jobs`` (a context live, a read accepted in this cycle or a group slot held) and ``plane_busy_sched`` (an op outstanding or a group holding a die) go back to the register file, which refuses a ``PLANE_CFG`` write while either is set.

Op request ``opq_`` (scheduler to command builder)
   ``opq_valid``, ``opq_ready``, ``opq_ctx``, ``opq_gen``, ``opq_seq``, ``opq_type``, ``opq_die``, ``opq_plane`` (the request's plane, or a per-plane RESTORE's), ``opq_pt``, ``opq_bank``, ``opq_step``, ``opq_offsets``, ``opq_mask``, ``opq_syn_mask``, ``opq_soft``, ``opq_slot``, ``opq_slot_gen``, ``opq_sense``, ``opq_deadline``. A RESTORE carries context ``RRM_CTX_NONE``, the bank active when it issues, and zero in every other job field: generation, page type, step, offsets, both masks, soft bit, slot, slot generation and sense index. ``opq_deadline`` is the DATA_OUT's decode deadline, the low 16 bits of ``usec_now`` plus ``cfg_dec_deadline`` when the scheduler loads the request, and zero on other ops. The scheduler keeps it for the step event. The command builder takes one request per cycle while ``m_op`` moves.

Drain estimate ``cmd_drain`` (command builder to scheduler)
   A registered count of the cycles ``m_op`` needs to send what the command builder holds. The picker adds the beats of the ops in its own stages and holds other picks while the total would exceed 6 cycles, so the first op of a new read never waits behind more than that. First ops are never held, and the aging bound counts dies held this way.

Op sent ``op_sent_`` (command builder to scheduler)
   ``op_sent_valid``, ``op_sent_die``. Pulsed when the last beat of a descriptor is accepted on ``m_op``. The scheduler starts the die's op timer then.

Decode event ``dev_`` (decoder arbiter to policy)
   ``dev_valid``, ``dev_ready``, ``dev_ctx``, ``dev_gen``, ``dev_step``, ``dev_cw``, ``dev_class`` (``RRM_CLASS_*``), ``dev_soft``, ``dev_corr``, ``dev_synd``, ``dev_ones``, ``dev_synonly``.

Decode expectation ``exp_`` (policy to decoder arbiter)
   ``exp_valid``, ``exp_ctx``, ``exp_gen``, ``exp_step``, ``exp_open``. Written when the policy dispatches a step (open) and when it completes a job (closed, step 0), one cycle after stage 3. The close is written in the cycle in which the job's completion leaves on ``cmp_``. Step 0 is not written here, because the arbiter opens it from the lookup result (see Decoder arbiter). A result whose context is closed, or whose generation or step differs from the live record, is dropped and counted.

Timer event ``tev_`` (jobs to policy)
   ``tev_valid``, ``tev_ready``, ``tev_ctx``, ``tev_gen``, ``tev_kind`` (``RRM_TIMER_*``), ``tev_step``. The sweep visits one context per cycle. A deadline event is raised once per allocation. A decode-timeout event is raised once per arming, when the low 16 bits of ``usec_now`` are at or past the armed deadline plus ``RRM_DECODE_GUARD_US``, compared modulo 2^16.

Decode timer arm ``arm_`` (policy to jobs)
   ``arm_valid``, ``arm_ctx``, ``arm_step``, ``arm_on``, ``arm_deadline``, ``arm_drain``. ``arm_on`` set arms the timer for that step against ``arm_deadline``, the ``sev_deadline`` of the step's die event. Clear disarms it. The policy arms only after a die event with ``sev_data_out`` set and codewords still undecoded. A die step without a DATA_OUT ends with its die event. A soft step's die event that comes before READOUT arms the timer with ``arm_step`` one above the step number, which no later step of the job uses. READOUT re-arms it with the step number and its own deadline, and the policy ignores a timeout whose step does not match the arming it expects. When that timer expires before READOUT, the policy sends the RELEASE and re-arms the timer under the same tag in one decision, with ``arm_drain`` set. ``arm_drain`` is set on no other arm and is meaningful only with ``arm_valid``. For an arm with ``arm_drain`` set, the context table takes ``usec_count`` plus ``cfg_drain_span`` plus 2 in place of ``arm_deadline``, from a register it loads every cycle, so the sum stays off the policy's decision path.

Abort event ``abt_`` (jobs to policy)
   ``abt_valid``, ``abt_ready``, ``abt_ctx``, ``abt_gen``. Raised for an abort request whose tag is live. The abort enters the queue in the cycle after its handshake and is shown on ``abt_valid`` a cycle later.

Completion ``cmp_`` (policy to jobs)
   ``cmp_valid``, ``cmp_ctx``, ``cmp_gen``, ``cmp_status``, ``cmp_pass``, ``cmp_method``, ``cmp_hit``, ``cmp_clamp``, ``cmp_untrusted``, ``cmp_reads``, ``cmp_step``, ``cmp_update``, ``cmp_upd_levels`` (15-bit mask of the levels to merge), ``cmp_upd_offsets`` (8-bit levels, 120 bits: the zone entry's own levels for a first-read pass after a hit, the estimate's offsets where the valley search ran, else the recovering step's offsets, in both cases less the job's temperature term), ``cmp_upd_blkgen``. ``cmp_reads`` counts the job's die step events with ``sev_issued`` set. No ready: the completion queue has room for every context.

Cache update ``upd_`` (jobs to cache)
   ``upd_valid``, ``upd_ready``, ``upd_die``, ``upd_block``, ``upd_zone``, ``upd_pt``, ``upd_levels``, ``upd_offsets``, ``upd_blkgen``. Sent when a completion with ``cmp_update`` set leaves on ``m_cpl``. The cache grants ``upd_ready`` and ``s_erase_ready`` from registers a cycle ahead, to one side at a time, so neither ready depends on a valid of the same cycle and ``m_cpl_tvalid`` has no combinational path from ``s_erase_valid``.

Bank accounting ``bind_`` and ``release_`` (jobs to registers)
   ``bind_valid``, ``bind_bank`` at allocation, ``release_valid``, ``release_bank`` when the context is freed.

Table writes ``tbl_wr_`` (registers to every table owner)
   ``tbl_wr_valid``, ``tbl_wr_bank``, ``tbl_wr_addr`` (the APB byte address, in ``RRM_REG_TABLE_BASE`` to ``RRM_REG_TABLE_END``), ``tbl_wr_data``. Each unit keeps a copy of the tables it reads: the policy holds retry steps, step counts and the level map, the history cache holds the level map and the temperature coefficients, the scheduler holds the level map, the command builder holds templates, template lengths and sense deltas, the valley tracker holds the level map, the soft path holds the LLR tables (and writes its own copy when it refines them), XOR recovery holds the die groups and member lists, and the health monitor holds the thresholds.

Die commands ``die_cmd_`` (registers to scheduler)
   ``die_cmd_valid``, ``die_cmd_die``, ``die_cmd_op`` (``RRM_DIE_CMD_*``).

Configuration ``cfg_`` (registers to units)
   ``cfg_auto_restore``, ``cfg_step_budget``, ``cfg_time_budget``, ``cfg_op_timeout``, ``cfg_dec_deadline``, ``cfg_drain_span`` (``DEC_DEADLINE``, or the larger value held after a write that lowers it, to the jobs unit), ``cfg_trust``, ``cfg_erased_ones``, ``cfg_pi_ones``, ``cfg_host_burst``, ``cfg_first_age``, ``cfg_zone0``, ``cfg_zone1``, ``cfg_zone2``, ``cfg_usec_div``, ``active_bank`` (to the jobs unit and the scheduler).

Time base (time base to units)
   ``usec_tick`` (one cycle per microsecond) and ``usec_now`` (``RRM_USEC_W`` bits, wrapping). Times are compared modulo the counter width. The register file takes ``usec_tick`` and the low 16 bits of ``usec_now`` to end the hold of the drain span.

Event counts ``cnt_`` (units to registers)
   One pulse per event, one bit per counter of the register map (``RRM_CNT_*``). The prediction-clamp counter has two: the cache's ``cnt_pred_clamp`` for a clamped first read and the policy's ``cnt_pred_clamp_defaults`` for a clamped read at the defaults, which the counter adds in one cycle. The read at the defaults is the job's temperature term from its start record, clamped by the policy's tables stage like a table value.

Valley record ``vrec_`` (policy to valley tracker)
   ``vrec_valid``, ``vrec_kind`` (``RRM_VREC_*``), ``vrec_ctx``, ``vrec_gen``, ``vrec_step``, ``vrec_pt``, ``vrec_bank``, ``vrec_table`` (a table step of the job has been read, this record's step included), ``vrec_metric`` (sum of initial syndrome weights over the job's fixed codeword set, all ones when a decode of the fixed set timed out), ``vrec_failbits`` (sum of corrected bits of the codewords that passed in the step), ``vrec_disparity`` (signed sum over the fixed set of the ones count minus ``CW_BITS / 2``), ``vrec_offsets`` (the step's offsets), ``vrec_codewords`` (codewords in the fixed set, which scale the saturation threshold). No ready: the tracker takes one record per cycle. One record per ended hard step of a job from its first failed read on. STEP records feed the running minimum. START is the record of the step after which the search begins and asks for the first proposal. That is the job's last table step (or its last step before the search when the budget ends the table early), or the read at the defaults or the table step at which the job's last failing codeword passed, because the ladder stops at the near edge of the offsets that decode and the cache update takes the estimate instead. Because the ladder reads the first read, the defaults and then the table in that order, ``vrec_table`` on START tells the tracker whether that step is a table step, which the start of the search needs. PROBE is the record of a steering read or a probe step and asks for the next proposal. The policy does not tell the two apart, because the tracker writes back, per context, what it proposed (the shift of a steering read, or the side of a first probe) when the proposal enters its output register, and the job's next record reads it there. A record whose generation differs from the tracker's entry for the context starts a new job there.

Valley proposal ``vprop_`` (valley tracker to policy)
   ``vprop_valid``, ``vprop_ready``, ``vprop_ctx``, ``vprop_gen``, ``vprop_kind`` (``RRM_VPROP_*``), ``vprop_offsets``, ``vprop_clamp`` (a level of the proposal was clamped to its legal range), ``vprop_fallback`` (the fit was concave or degenerate and the estimate is the running minimum). Exactly one proposal answers each START and PROBE record. PROBE asks for a steering read or a probe step at the offsets and FINAL for the read at the estimate, which the policy repeats once at the same offsets when a codeword still fails. A pass during the search does not end it. NONE answers only a PROBE record that finds no search of its job, and the policy then ends the valley stage. A job whose codewords have all passed then completes OK without a cache update, as it does when an op error, an op timeout or the deadline ends its search (``cmp_update`` low with method 3). A job has at most one proposal outstanding, so the tracker's queue of pending fits has one entry per context and the tracker holds a proposal until ready. The policy drops a proposal whose generation or stage does not match the job.

Soft request ``sreq_`` (policy to soft path)
   ``sreq_valid``, ``sreq_kind`` (``RRM_SREQ_*``), ``sreq_ctx``, ``sreq_gen``, ``sreq_mask`` (failing codewords, one slot each), ``sreq_pass`` (codewords that passed a trusted soft decode, REFINE only), ``sreq_pt``, ``sreq_bank``, ``sreq_buf`` (buffer address of codeword 0). No ready: the wait list has room for every context. ASK joins the wait list. RELEASE removes the job from the wait list or frees its slots at once and bumps their generations. REFINE refines the tables from the passing slots, then frees every slot of the job and raises RELEASED.

Soft event ``sfev_`` (soft path to policy)
   ``sfev_valid``, ``sfev_ready``, ``sfev_ctx``, ``sfev_gen``, ``sfev_kind`` (``RRM_SFEV_*``), ``sfev_slots`` (slot of codeword i at ``[3i+2:3i]``), ``sfev_slot_gens`` (``[4i+3:4i]``), ``sfev_failed`` (codewords whose slot got a bad packet), ``sfev_deadline`` (decode deadline carried on ``m_llr``), ``sfev_senses`` (the sense count of the granted slots, GRANT only, zero otherwise). GRANT carries the slots, READOUT is raised once every slot of the job has all its senses and has queued for readout (failed slots are not read out), RELEASED once a REFINE has finished or timed out and the slots are free. The policy arms the decode timer at the soft step's die event and re-arms it with the READOUT deadline.

Soft step fields on ``step_`` and ``opq_``
   ``step_soft``, ``step_senses`` (senses per level, 1 to 5), ``step_slots``, ``step_slot_gens``. A soft die step is [SET_OFFSETS], then for each sense a SENSE at that sense's delta and one DATA_OUT per failing codeword naming its slot, slot generation, step and sense index.

XOR request ``xreq_`` (policy to XOR recovery)
   ``xreq_valid``, ``xreq_kind`` (``RRM_XREQ_*``), ``xreq_ctx``, ``xreq_gen``, ``xreq_status`` (ABORTED or DEADLINE, ABORT only), ``xreq_die``, ``xreq_plane``, ``xreq_block``, ``xreq_wl``, ``xreq_pt``, ``xreq_mask`` (failing codewords), ``xreq_buf``, ``xreq_bank``. No ready: the wait list has room for every context. START joins the wait list. ABORT removes the job from the wait list or stops its engine, and is always answered with DONE.

XOR event ``xev_`` (XOR recovery to policy)
   ``xev_valid``, ``xev_ready``, ``xev_ctx``, ``xev_gen``, ``xev_kind`` (``RRM_XEV_*``), ``xev_status`` (OK, UNCORRECTABLE, BUS_ERROR, ABORTED or DEADLINE), ``xev_pass`` (codewords rebuilt). GRANT tells the policy that an engine runs the job. DONE comes after every member completion and every AXI response of the stripe has returned.

Member jobs ``mreq_`` and ``xcpl_`` (XOR recovery to and from the job unit)
   ``mreq_valid``, ``mreq_ready``, ``mreq_ctx`` (256 to 271), ``mreq_data`` (an ``s_req`` word, kind read or abort). ``xcpl_valid``, ``xcpl_ready``, ``xcpl_ctx``, ``xcpl_gen``, ``xcpl_status``, ``xcpl_pass``: the completion of a member context, which never reaches ``m_cpl``. A member context is allocated by the XOR unit and is not reused before its completion returns.

AXI clients ``axc<n>_`` (soft path and XOR recovery to the AXI master)
   Each client has the five AXI4 channels without ID and without the fixed fields (``awsize``, ``awburst``, ``arsize``, ``arburst``). The master takes client 0 (refinement read-back) and client 1 (XOR), puts the client number in the top ID bit, arbitrates AR and AW round-robin, sends W beats in AW grant order and routes R and B by ID.

Health inputs (job unit, cache, scheduler, soft path and XOR recovery to the health monitor)
   The monitor keeps its own per-context copy of die, block and bank from the descriptor broadcast and of hit and confidence from the lookup result, and reads each completion at its ``m_cpl`` handshake. Error pulses: ``lookup_parity_valid``, ``nbr_parity_valid`` and ``update_parity_valid`` with their keys (cache), ``corrupt_valid`` (scheduler), ``sense_error_valid`` with ``sense_error_ctx`` (soft path) and ``bus_error_valid`` with ``bus_error_ctx`` (XOR recovery). A parity pulse comes with the die, block and zone of the lookup, of the lookup's neighbour or of the update that found the error, and the lookup's context (511 from the update pipeline). The scheduler gives no die it can trust with a corrupt status, so that event sets the die-unknown bit and carries die 0, block 0 and context 511.

Event queue ``event_`` (health monitor to registers)
   ``event_valid``, ``event_head`` (the oldest entry), ``event_level``, ``event_push`` (an entry went in, for the interrupt) and ``event_pop`` (a read of ``EVENT_HI``).
