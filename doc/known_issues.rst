Known issues
============

This list holds every feature not yet built, every target not yet met or not yet measured, every test that fails, and the weaknesses we know of. Work may land with entries here. A release may not.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - feature
     - state
   * - layout of the whole block and a top-level floorplan, equivalence of netlists in the flow, gate-level simulation and coverage
     - not built. Layout runs unit by unit (``make pnr-unit-<unit>``, ``make pnr-units``, see ``doc/layout.rst``). Synthesis and layout are not in CI.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - codewords failing at default offsets recovered within 8 table steps plus valley search, 99.5% or more
     - missed at retention setting 5. ``make measure`` (``recovery``, build without soft read and XOR) recovers 100% at settings 1 and 3 (835 and 1,024 codewords) and 98.93% at setting 5 (1,013 of 1,024). The 11 codewords lost belong to five jobs of page type 3. In four of them the minimum-error offset of level 14 lies at -61 to -63, outside the legal range of -60 to 60 that the measurement's firmware tables load, so the clamped probes and estimate decode only some of the codewords. In the fifth, one codeword does not decode even at its own minimum-error offsets (3 and 0 of 8 reads). The short run ``recovery_short`` passes in CI. The figure of the previous landing (100% at every setting) was measured on an earlier working tree. On that landing's final tree the run gave 98.24%, because a step whose decodes timed out sent a valley record with a partial metric that became the search base. That is now fixed.
   * - valley estimate within 2 DAC steps in 95% of cases
     - not measured on the search with steering. Before steering, ``make measure`` (``valley_accuracy``) landed 22.3% of levels within 2 steps over 336 searches, because a search that starts 14 shifts from the valley sees a saturated metric at the base and at every probe. The block now steers on the ones-count disparity while the metric is saturated, with fractional valley weights. The measurement needs the top-level reference model of the steering rule and the measurement firmware's steering settings, which are not on this branch. A model study of the whole search from the valley run's start (outside the block) puts 255 of 256 levels of page type 3 within 2 steps at setting 5 with a largest jump of 2 spacings, but only 227 of 256 with a largest jump of 3. The short run ``valley_accuracy_short`` stays a known failure until the measurement is run.
   * - 320 MHz on ASAP7
     - met by the synthesis tool's layout estimate, with 16.6 ps to spare (``make synth``, 664,204 cells with 814 register-file macros, two of them the deadline copy of XOR recovery). With the wide nets left unbuffered the worst path misses by 96.4 ps in the scheduler (551 failing endpoints, -11.2 ns in all). It runs from the op-timer sweep register through the timer's subtraction and the event grant into the picker's round-robin mask, because a sweep event that takes the event port holds the issue stage and so the pick. Pipelining the sweep by one stage would take this path apart. Every other unit meets it, the policy by 2.2 ps and the job unit by 140.4 ps. The soft path, whose wait list no longer reads its links through the context that the drop decision picks, meets it (``make synth-unit-soft``: 250.7 ps unbuffered, 549.1 ps by the estimate). The earlier paths are gone: the pick now starts from a local copy of ``CTRL.auto_restore`` (one kept flop per 16 dies) and gathers the fields of its two grants before the first-op choice, and intake selects a request's fields by the member's valid, so admission no longer reaches the deadline adder. Before these changes the estimate had 5.7 ps to spare, and unbuffered the scheduler missed by 86.7 ps (276 endpoints, from ``CTRL.auto_restore`` through the pick into the queue's pop-select register), the soft path by 52.1 ps and the job unit by 43.9 ps. After layout of each unit on its own, every unit meets setup and hold at both corners (``make pnr-units``, smallest setup margins 77.3 ps in the history cache and 90.4 ps in the scheduler). Paths between units are not laid out, so the block-level figure is not confirmed.

Tests that fail
---------------

These run in CI and report ``KNOWN FAIL`` without failing the run.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``valley_accuracy_short:1`` (build without soft read and XOR)
     - the valley accuracy target above, 7.7% against 95%
   * - ``make formal``: ``sched_one_op``
     - a ``DIE_CMD`` release written in the cycle in which a die's op times out cancels the out-of-service state. In the counterexample a firmware RESTORE is handed over on die 0, the op timeout of 0 µs expires at the next sweep of die 0, and firmware writes a release for die 0 in that same cycle. The die stays in service, and 3 cycles later it takes the next RESTORE while the first has had no status, so the channel may hold two ops of one die. The RTL also clears the op's record on a release of a die in service, so the op's status is later dropped as stale, where the interface specification drops such a release
   * - ``make formal``: ``combine_prove``
     - a sense beat that passes the combiner's slot check in the cycle in which its slot is released writes its bins one cycle later, into the slot's new generation. The combiner checks each beat's slot and generation in its read stage, and the write stage does not check again. The same property in simulation stops ``test-soft`` (seed 1), so it is not in the bound checker yet. A new owner's sense-0 packet rewrites every line before any readout, so we know of no case in which the stale count reaches an LLR

Weaknesses
----------

- The first-op bound of 9 cycles holds while ``m_op_tready`` stays high and the SET_OFFSETS, READ and SENSE templates fit in one beat. A first op can lose cycles after ``cfg_first_age`` first ops in a row, and when several first steps become eligible in the same cycle (they are served round-robin, not oldest first).
- Block generations are kept in 2,048 slots hashed from die and block. An erase of another block in the same slot drops the cache update of a job that looked up before it. The entry then keeps its older offsets. The cache unit test ``unrelated_erases_keep_entries`` shows this case.
- The unit testbenches use C++ models written by the designer of the same unit, except the soft path, which has a second unit testbench written from the specification alone. The top-level reference model and its tests were written from the specification alone.
- The protocol models answer every removal. The scheduler's pending-removal bit, for a removal that overtakes its step or arrives after the step ended, is covered by the scheduler's unit tests but not by the models.
- No top-level test can raise a cache parity error, so the parity event with its key and the parity interrupt are covered by the cache, health and register unit tests only.
- The unit layouts time their ports against an ideal clock, while the clock tree inside a unit reaches 449 ps (scheduler) to about 1 ns (history cache). The router pads the inputs with hold buffers (about a fifth of the cells of the policy, the cache and the scheduler), which then sit on setup paths. The constraints need port delays that follow the clock tree before the block is laid out as a whole.
- The register-file macro has a single typical timing view, which both corners read, so margins at macro pins are less certain than the others. The smallest hold margin after layout, 8.4 ps at the fast corner, is on a write into the soft wait list's job macro.
- The history cache needs a core of 742 µm at 26% utilization to fit its 480 macros, which the top-level floorplan must allow for.
- A valley probe without a metric is left out of the fit, so a fit whose centre has such a neighbour is degenerate and the estimate falls back to the running minimum, even when the other probes have a slope.
- Steering starts at the step with the lowest metric so far. When every step before the search is saturated, that can be the first read at the defaults rather than the last table step, and a wrong-signed disparity there can send steering back and forth until its reads run out. Starting at the last table step when the best step is saturated would remove that dependence on the largest jump, but it is a change of the plan's rule.
- The valley tracker's job entry grew from 484 to 863 bits per context with the steering points, and its action queue from 292 to 508 bits per entry. The unit's layout grew from 49,589 to 89,121 cells and from 39 to 69 macros.
- On this tree the top-level reference model and the harness's firmware tables still follow the previous valley rule: 4-bit valley weights in bits [27:24], no steering fields in ``VALLEY_CFG``, and a probe without a metric kept in the fit. The lean groups therefore fail ``valley_paths:1``, ``valley_paths:2``, ``valley_clamp:1``, ``valley_interrupts:1``, ``valley_hit_worse:1``, ``random_valley:17``, ``lean_ladder:51``, ``registers:72`` (``VALLEY_CFG`` reads back its new fields) and ``recovery_short:1`` (95.31%, not analysed, most likely the old 4-bit weights read as 7-bit weights), and the other 12 lean tests pass. The default groups pass 78 tests and fail only ``registers:71``, for the same readback. The model and tables written from the new interface text replace them.
- The measurement runs tick the microsecond every 32 cycles, ten times faster than at 320 MHz, so decode deadlines are ten times shorter in cycles. Under the full load of the recovery run at setting 5 some decodes then time out, because the policy takes one event per job at a time. The runs count such codewords as any other.
- The formal proofs run at reduced sizes (``doc/formal.rst``). The scheduler, the member build of the job unit and XOR recovery are checked to a bounded depth only, so longer runs (a wrapped sequence number, a full completion queue, a sweep of 128 dies) are not covered by them. The XOR harness does not reach, within its depth, a buffer read that follows the write of the same piece, so the rule that such a read waits for the write response is checked in simulation only (``a_read_after_response``).
- The scheduler's ownership property is checked only while no op has timed out, and its harness treats a job as ending its step after a removal or a die-invalidate that could have reached it. A RESTORE that times out raises no step event, so the progress property covers job ops only.
- The job unit accepts a host tag at or above ``CTX_COUNT`` in a build with fewer than 256 contexts. The harness assumes the FTL's tags stay below ``CTX_COUNT``, as the interface specification defines them.
- A soft slot whose packets never carry sense index 0 adds its senses to the bins of the slot's previous owner, so its bins can reach 6 or 7. The refinement counts all eight bins, and the LLR entries of bins 6 and 7 are read out as they are.
- Planted faults that no test can see and that the proof script could not prove equivalent are waived in ``dv/mutants/waivers.tsv``, with their reasons. Rows follow their lines when an edit moves them. The row on a line that the refinement engine's rewrite removed has left the table, and four rows were drawn in the refinement count, the refinement engine, the policy and the scheduler's picker. Six rows were drawn for the valley search with steering, four in the valley tracker and two in the policy. Four are killed, the one on the probe limit's slice width is proved equivalent, and the one on the reset value of the policy's job-state write enable is waived, because no test yet resets between two jobs of one context and one generation.
