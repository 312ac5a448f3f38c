Formal proofs
=============

We prove with SymbiYosys the properties that random simulation reaches least easily:
ordering in the FIFO and skid wrappers, the context table and completion queue, the die
offset tracker and scheduler, the soft slot table and XOR recovery. ``make formal`` runs
every proof listed in ``dv/formal/proofs.list`` in parallel, prints one line per proof
with its kind, depth, result and run time, and fails on any proof that fails, stays
undecided, errors or runs past its time limit (``FORMAL_TIMEOUT``, 300 s by default). A
proof marked ``known`` in the list with an assertion name reports ``KNOWN FAIL`` while
that assertion fails on a fault of the known issues. It fails the target if another
assertion fails, or if it errors or times out.

Harnesses
---------

Each harness in ``dv/formal`` instantiates one unit at reduced size, leaves its inputs
free apart from the interface rules stated as assumptions, and rebuilds from the unit's
ports the state that a property needs. A harness names no internal signal, so it follows
the unit through renames of its internals. The properties are immediate assertions,
because the Yosys front end takes no sequence operators. Where a property is about one
item out of many, the harness follows one item chosen freely at the start (a tracked word,
die, level, slot, context or beat address), which stands for every item of the run.

Full proofs use ``abc pdr``. Bounded checks use ``abc bmc3``, and each has a cover run of
the same harness on ``smtbmc`` with Yices, which shows how deep the situations of its
properties lie.

Properties and results
----------------------

The sizes below are the ones proved. The times of ``jobs_prove`` and ``sched_levels``
come from ``make formal`` in ``.ci/run`` on the RTL of release 1.3, with eight proofs at a
time on an 8-core machine, beside the niced tests and coverage builds that ``.ci/run``
runs at the same time. On the RTL of release 1.2 the same run took 176 s for ``jobs_prove``. The other times come from one earlier run with three proofs at
a time on the shared 8-core machine, where the whole target took 1 min 35 s. CI runs eight
at a time, so the target lasts about as long as its slowest proof, now ``jobs_prove``.
Wordline interpolation added the committed register state of intake to the job unit and
made its proof take about two and a half times as long as before (62 s). Edge
extrapolation added the edge bit to that state, and the proof now also holds
``a_extrap_needs_nbr``: a lookup that extrapolates has a neighbour. Temperature compensation added
``TEMP_CFG`` to that state and widened the cache update record that the completion queue
carries to 8-bit levels. The proof does not read the temperature difference of a lookup,
so the temperature path is checked in simulation only. In release 1.3 ``jobs_prove`` took
45 s, against 176 s in release 1.2. We did not look into why it became faster. Intake
now sends no multiples for a read without a neighbour, which changes the logic that the
proof's weight property covers.

.. list-table::
   :header-rows: 1
   :widths: 15 20 35 11 10 9

   * - proof
     - unit and size
     - property
     - kind
     - result
     - time
   * - ``fifo_flop4``, ``fifo_flop5``
     - ``rrm_fifo`` in flops, 4 bits, depth 4 and 5
     - a tracked word leaves once, after the words ahead of it and unchanged. The level
       counts pushes and pops, ready is low exactly when full, valid is low when empty,
       the head holds until taken
     - full
     - pass
     - 1 s, 4 s
   * - ``fifo_ram4``, ``fifo_ram5``
     - ``rrm_fifo`` in RAM with its prefetch stage, depth 4 and 5
     - the same, and a word in the queue is shown within two cycles
     - full
     - pass
     - 1 s, 2 s
   * - ``skid_prove``
     - ``rrm_skid``, 4 bits
     - a tracked word leaves once, in order and unchanged. Valid is high exactly while a
       word is held, and ready is low while two are
     - full
     - pass
     - 1 s
   * - ``jobs_prove``
     - ``rrm_jobs``, 4 contexts, no XOR
     - a descriptor is broadcast only for a context that is not live, a completion leaves
       only for a live context whose policy completion has arrived (so once per
       allocation), a queued completion leaves within 8 cycles of host, cache and
       member readiness, and a host request with a tag at or above ``CTX_COUNT`` is
       counted as a bad request and allocates nothing. A lookup names a neighbour only with
       a lookup, the neighbour is an adjacent zone, the weight is zero without one, and a
       lookup that extrapolates has a neighbour
     - full
     - pass
     - 45 s
   * - ``jobs_member``
     - ``rrm_jobs``, 2 host and 16 member contexts
     - the first two properties and the tag check, with member completions on ``xcpl``
       and host tags that name member contexts. The delivery bound, 22 cycles at this
       size, lies beyond the depth
     - bounded, 12
     - pass
     - 11 s
   * - ``sched_levels``
     - ``rrm_die_sched``, 2 dies, 2 contexts, no XOR
     - a READ or SENSE goes out only when its die holds exactly the step's offset on every
       level of the page type, for a tracked die and level, and a first step goes out at
       the offsets of its context's first read (``a_first_read_offsets``)
     - bounded, 14
     - pass
     - 52 s
   * - ``sched_one_op_kept``
     - the same, firmware that never releases a die
     - one op per die until its status, and a job that set or read the die owns it for its
       next op, against a RESTORE too
     - bounded, 14
     - pass
     - 16 s
   * - ``sched_one_op``
     - the same, with die releases
     - one op per die until its status or a release of the die
     - bounded, 14
     - pass
     - 14 s
   * - ``sched_progress``
     - the same, policy always ready, no releases
     - a job op without a status past the op timeout ends with an OP_TIMEOUT event within
       one sweep of the dies plus two cycles
     - bounded, 14
     - pass
     - 11 s
   * - ``slots_prove``
     - ``rrm_soft_slots``, 4 slots
     - a slot shows one owner per generation, a grant takes one free slot per codeword of
       the mask or none, and no slot starts collecting without a grant
     - full
     - pass
     - 15 s
   * - ``combine_prove``
     - ``rrm_soft_combine``, 8 slots, 512-bit codeword
     - a bin write lands only in the slot and generation its packet named
     - full
     - pass
     - 3 s
   * - ``xor_bmc``
     - ``rrm_xor``, 32 contexts, 4 dies, 4,096-bit codeword
     - a member context is asked for again only after its completion returned, and a read
       never covers a beat whose last write has no response yet
     - bounded, 24
     - pass
     - 45 s

The cover runs ``sched_cover``, ``jobs_member_cover`` and ``xor_cover`` took 12 s, 9 s
and 29 s. We also ran the proofs by hand against copies of the RTL with one planted fault
each, and every fault was caught by the property aimed at it: a flop FIFO that reads its
output at the write pointer (``fifo_flop4``), a RAM FIFO whose output stage fills the wrong
register (``fifo_ram4``), a skid buffer that drops its held word (``skid_prove``), a
completion queue that never pops host records and an intake without the host tag check
(``jobs_prove``), a grant that takes a slot in use and a release that keeps the slot
generation (``slots_prove``), a tracker compare that ignores the offset
(``sched_levels``), a sweep that never visits die 0 (``sched_progress``) and a member
context freed while its read is in flight (``xor_bmc``). These runs are not part of the
target.

Depths
------

A bounded check covers every run of the harness up to its depth, from reset. The cover
runs give the shortest path to each situation:

* The scheduler reaches a READ that follows the status of its own SET_OFFSETS at step 10,
  a DATA_OUT of the job that holds the die at step 12, and an OP_TIMEOUT event at step 8.
  Depth 14 leaves two to six cycles beyond each of them. A sweep that skips a die breaks
  the progress property at step 13, so the timeout bound can fail within the depth.
* XOR recovery asks for its second member context at step 12 and makes its first read at
  step 17, so depth 24 checks member contexts through their grants. It writes nothing
  within 24 cycles. A buffer read that follows the write of the same piece needs about 50
  cycles with 16-beat bursts, which is beyond the depth that fits the time limit, so the
  rule that such a read waits for the write response is never put to the test here, and
  only the simulator checks it.
* The member build of the job unit sends a host completion at step 5 and its third member
  completion at step 7, so depth 12 holds several allocations and completions.

The bounded checks do not cover longer runs, such as a wrapped sequence number, a full
completion queue of 272 contexts or a sweep of 128 dies. The full proofs hold at every
depth for the sizes shown.

Environment rules
-----------------

The harnesses assume only what the interface specification asks of the neighbours:

* every harness starts in reset and may reset again at any cycle;
* the job unit sees policy completions only for a live context of its current
  generation, once (the job checker asserts this of the policy in simulation). Its host
  tags take every 8-bit value;
* the scheduler sees a descriptor only for a context without a step, its first step as a
  lookup result two cycles later, one step per job with at least one codeword and one to
  five senses, steps and removals that hold until taken, an op sent only after its
  handover, a status only for an op that was sent and once, table writes only to the
  shadow bank with no job bound to it, and a microsecond count that steps by one. The
  progress check adds a policy that takes every step event and an op timeout that holds
  its value, and it and ``sched_one_op_kept`` add firmware that never releases a die;
* the soft slot table and the combiner see slot numbers below their slot count, and the
  combiner sees slot generations that step by one at any cycle, as releases make them;
* XOR recovery sees one stripe request per job at a time, member completions only for a
  member read in flight and held until taken, AXI responses in order and after the last
  write beat, a buffer of its own for each tag and a scratch region apart from them.

Simulation counterparts
-----------------------

Every property is also written as concurrent SVA in the bound checkers, which every
``make test`` build compiles. The harness and the checker keep the same helper state, and
a change to one is made in the other in the same commit.

.. list-table::
   :header-rows: 1

   * - harness
     - checker
     - assertions
   * - ``fifo_formal.sv``
     - ``rrm_fifo_checker.sv``
     - ``a_tracked_data``, ``a_tracked_inside``, ``a_ready_unless_full``, ``a_head_shown``
       and the existing level and hold checks
   * - ``skid_formal.sv``
     - ``rrm_skid_checker.sv``
     - ``a_held_bound``, ``a_full_not_ready``, ``a_valid_when_held``, ``a_tracked_data``,
       ``a_tracked_inside``
   * - ``jobs_formal.sv``
     - ``rrm_jobs_checker.sv``
     - ``a_alloc_port_free``, ``a_cpl_port_once``, ``a_cpl_delivered``,
       ``a_tag_over_refused``
   * - ``sched_formal.sv``
     - ``rrm_die_sched_checker.sv``
     - ``a_port_levels``, ``a_port_one_op``, ``a_port_owner_keeps_die``,
       ``a_port_timeout_in_sweep``
   * - ``slots_formal.sv``
     - ``rrm_soft_slots_checker.sv``
     - ``a_one_owner_per_gen``, ``a_grant_all``, ``a_grant_none``, ``a_grant_free_slots``
   * - ``combine_formal.sv``
     - ``rrm_soft_checker.sv``
     - ``a_write_present_gen`` and the existing ``a_one_bank_write``
   * - ``xor_formal.sv``
     - ``rrm_xor_checker.sv``
     - ``a_member_one_stripe``, ``a_read_after_response``

The checkers follow every die, level, slot and write where a harness follows one, and the
FIFO and skid checkers follow the next word pushed while none is tracked.
The scheduler checker counts the timeout only while the policy is ready and no step event
waits, which the harness assumes throughout. The XOR checker keeps every write that awaits
its response and checks each read against all of them. The soft checker rebuilds the
packet headers from ``s_sense`` as the combiner's harness does and checks the bin writes
of every slot.

Tools
-----

``make formal`` needs ``sby``, Yosys with ``read_slang``, ``yosys-abc``, ``yosys-smtbmc``
and ``yices-smt2`` on the path, and the runner stops with a message naming any that is
missing. CI installs Debian's ``yosys`` package when Yosys or ABC is missing. Debian has no
package for SymbiYosys, the ``read_slang`` front end or Yices, so those must come with the
machine.
