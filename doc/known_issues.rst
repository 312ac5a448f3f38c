Known issues
============

This list holds every feature not yet built, every target not yet met or not yet measured, every test that fails, and the weaknesses we know of. Work may land with entries here. A release may not.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - feature
     - state
   * - layout of the whole block and a top-level floorplan, equivalence of netlists in the flow, gate-level simulation and formal proofs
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
     - missed. ``make measure`` (``valley_accuracy``) lands 22.3% of levels within 2 steps over 336 searches. The searches that the recovery run starts by itself land 264 of 264 levels within 2 steps. Most searches come from the test plan's valley run, which starts the search from a table step 14 shifts away from the valley, and there only 9.5% and 8.2% of levels land within 2 steps at settings 3 and 5. At that distance the sum of initial syndrome weights sits near half the checks at the base and at every probe, so the probes see no slope and the fit falls back to the running minimum. The architecture's metric (the syndrome-weight sum) therefore cannot steer a search that starts outside the range where it has a slope. A metric with a slope further out, such as the ones-count disparity, would need an architecture change. The short run ``valley_accuracy_short`` fails in CI as a known failure. The figure of the previous landing (18.8% over 309 searches) was measured on an earlier working tree, and on that landing's final tree the run stopped with four disagreements between the reference model and the block, which the record fix above removed.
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
- A valley probe whose decode timed out enters the fit with the largest metric, as the specification says, which pulls the estimate about half a spacing away from it. A fit that leaves such a probe out would serve the search better.
- The measurement runs tick the microsecond every 32 cycles, ten times faster than at 320 MHz, so decode deadlines are ten times shorter in cycles. Under the full load of the recovery run at setting 5 some decodes then time out, because the policy takes one event per job at a time. The runs count such codewords as any other.
- A soft slot whose packets never carry sense index 0 adds its senses to the bins of the slot's previous owner, so its bins can reach 6 or 7. The refinement counts all eight bins, and the LLR entries of bins 6 and 7 are read out as they are.
- Line and branch coverage counts a point reached before the first reset. The top-level harness starts from random register values, so the index guards of the FIFO, the flop RAM and the scheduler's queues (the arm that returns zero for an index past the array) are reached that way, although no context or pointer past the array occurs after reset.
- Coverage leaves 14 branches unreached and excludes none (``make coverage``, ``build/coverage/report.txt``). Long waits would reach the saturation of the scheduler's first-step age and host burst count, and of the XOR AXI error and stripe start counts. A deadline timer after an abort, a refinement done that waits for its handshake, the stripe engine waiting for its group read, a refine request for a slot already refining and a readout end on a free slot are not reached either. The soft slots clamp ``SOFT_SENSES`` themselves, but the registers clamp it first, so only the unit's own port can reach that arm, and no unit test drives it out of range. A SENSE status of a step with no codeword left, and a history cache set with no oldest way (a corrupted age order), may be unreachable.
- ``rtl/lib/rrm_ram_1rw.v`` is in the file list but no module instantiates it, and ``rtl/lib/rrm_ram_1r1w_macro.v`` is built only for synthesis (``RRM_USE_MACROS``), so neither is measured by coverage.
- Planted faults that no test can see and that the proof script could not prove equivalent are waived in ``dv/mutants/waivers.tsv``, with their reasons. Rows follow their lines when an edit moves them. The row on a line that the refinement engine's rewrite removed has left the table, and four rows were drawn in the refinement count, the refinement engine, the policy and the scheduler's picker.
