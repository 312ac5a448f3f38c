Known issues
============

This list holds every feature not yet built, every target not yet met or not yet measured, every test that fails, and the weaknesses we know of. Work may land with entries here. A release may not.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - feature
     - state
   * - layout of the whole block and a top-level floorplan, equivalence of netlists in the flow, gate-level simulation, coverage and formal proofs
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
     - met by the synthesis tool's layout estimate, with 5.7 ps to spare (``make synth``, 649,166 cells with 812 register-file macros). With the wide nets left unbuffered the worst path misses by 86.7 ps in the scheduler (276 failing endpoints, from the register bit ``CTRL.auto_restore`` through the pick into the queue's pop-select register), followed by the soft path (-52.1 ps, 3 endpoints) and the job unit (-43.9 ps, 6 endpoints). XOR recovery (+19.2 ps) and the policy (+91.6 ps) now meet it. This is the second attempt at the clock: the first left -414.0 ps in XOR recovery, -129.8 ps in the policy and -55.4 ps in the scheduler. After layout of each unit on its own, every unit meets setup and hold at both corners (``make pnr-units``, smallest setup margins 77.3 ps in the history cache and 90.4 ps in the scheduler). Paths between units are not laid out, so the block-level figure is not confirmed.

Tests that fail
---------------

These run in CI and report ``KNOWN FAIL`` without failing the run.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``valley_accuracy_short:1`` (build without soft read and XOR)
     - the valley accuracy target above, 7.7% against 95%

Weaknesses
----------

- The first-op bound of 9 cycles holds while ``m_op_tready`` stays high and the SET_OFFSETS, READ and SENSE templates fit in one beat. A first op can lose cycles after ``cfg_first_age`` first ops in a row, and when several first steps become eligible in the same cycle (they are served round-robin, not oldest first).
- Block generations are kept in 2,048 slots hashed from die and block. An erase of another block in the same slot drops the cache update of a job that looked up before it. The entry then keeps its older offsets. The cache unit test ``unrelated_erases_keep_entries`` shows this case.
- The unit testbenches use C++ models written by the designer of the same unit, except the soft path, which has a second unit testbench written from the specification alone. The top-level reference model and its tests were written from the specification alone.
- The protocol models answer every removal. The scheduler's pending-removal bit, for a removal that overtakes its step or arrives after the step ended, is covered by the scheduler's unit tests but not by the models.
- Events of the health monitor for a corrupt status or a cache parity error carry die 0, block 0 and context 511, because neither source gives a die it can trust. No top-level test can raise a cache parity error, so the parity interrupt is covered by the cache and register unit tests only.
- Member reads of XOR recovery are looked up in the cache and counted in the hit and miss counters like host reads.
- An XOR member that times out completes the stripe UNCORRECTABLE even when the job's own deadline falls later. Member reads take ``TIME_BUDGET``, not the job's remaining time.
- The unit layouts time their ports against an ideal clock, while the clock tree inside a unit reaches 449 ps (scheduler) to about 1 ns (history cache). The router pads the inputs with hold buffers (about a fifth of the cells of the policy, the cache and the scheduler), which then sit on setup paths. The constraints need port delays that follow the clock tree before the block is laid out as a whole.
- The register-file macro has a single typical timing view, which both corners read, so margins at macro pins are less certain than the others. The smallest hold margin after layout, 11.2 ps at the fast corner, is on a write into a soft-path bank macro.
- The history cache needs a core of 742 µm at 26% utilization to fit its 480 macros, which the top-level floorplan must allow for.
- A valley probe without a metric is left out of the fit, so a fit whose centre has such a neighbour is degenerate and the estimate falls back to the running minimum, even when the other probes have a slope.
- Steering starts at the step with the lowest metric so far. When every step before the search is saturated, that can be the first read at the defaults rather than the last table step, and a wrong-signed disparity there can send steering back and forth until its reads run out. Starting at the last table step when the best step is saturated would remove that dependence on the largest jump, but it is a change of the plan's rule.
- The valley tracker's job entry grew from 484 to 863 bits per context with the steering points, and its action queue from 292 to 508 bits per entry. The unit's layout grew from 49,589 to 89,121 cells and from 39 to 69 macros.
- On this tree the top-level reference model and the harness's firmware tables still follow the previous valley rule: 4-bit valley weights in bits [27:24], no steering fields in ``VALLEY_CFG``, and a probe without a metric kept in the fit. The lean groups therefore fail ``valley_paths:1``, ``valley_paths:2``, ``valley_clamp:1``, ``valley_interrupts:1``, ``valley_hit_worse:1``, ``random_valley:17``, ``lean_ladder:51``, ``registers:72`` (``VALLEY_CFG`` reads back its new fields) and ``recovery_short:1`` (95.31%, not analysed, most likely the old 4-bit weights read as 7-bit weights), and the other 12 lean tests pass. The default groups pass 78 tests and fail only ``registers:71``, for the same readback. The model and tables written from the new interface text replace them.
- The measurement runs tick the microsecond every 32 cycles, ten times faster than at 320 MHz, so decode deadlines are ten times shorter in cycles. Under the full load of the recovery run at setting 5 some decodes then time out, because the policy takes one event per job at a time. The runs count such codewords as any other.
- A soft slot whose packets never carry sense index 0 adds its senses to the bins of the slot's previous owner, so its bins can reach 6 or 7. The refinement counts all eight bins, and the LLR entries of bins 6 and 7 are read out as they are.
- Planted faults that no test can see and that the proof script could not prove equivalent are waived in ``dv/mutants/waivers.tsv``, with their reasons. Rows follow their lines when an edit moves them. The row on a line that the refinement engine's rewrite removed has left the table, and four rows were drawn in the refinement count, the refinement engine, the policy and the scheduler's picker. Six rows were drawn for the valley search with steering, four in the valley tracker and two in the policy. Four are killed, the one on the probe limit's slice width is proved equivalent, and the one on the reset value of the policy's job-state write enable is waived, because no test yet resets between two jobs of one context and one generation.
