Known issues
============

This list holds every feature not yet built, every target not yet met or not yet measured, every test that fails, and the weaknesses we know of. Work may land with entries here. A release may not.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - feature
     - state
   * - layout (``make pnr``), equivalence of netlists, gate-level simulation, coverage and formal proofs
     - not part of the flow yet. Full-size synthesis runs (``make synth``) but is not in CI.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - valley estimate within 2 DAC steps in 95% of cases
     - missed. ``make measure`` (``valley_accuracy``) lands 18.8% of levels within 2 steps over 309 searches, most of them from the test plan's valley run, which starts the search from a table step 14 shifts away from the valley. There the sum of initial syndrome weights sits near half the checks at the base and at every probe, so the probes see no slope and the fit falls back to the running minimum. The searches that the recovery run starts by itself land 184 of 184 levels within 2 steps, but that run gives only a few dozen searches. The architecture's metric (the syndrome-weight sum) therefore cannot steer a search that starts outside the range where it has a slope. A metric with a slope further out, such as the ones-count disparity, would need an architecture change. The short run ``valley_accuracy_short`` fails in CI as a known failure.
   * - 320 MHz on ASAP7
     - met by the synthesis tool's layout estimate, with 18.4 ps to spare (``make synth``, 643,280 cells with 812 register-file macros). With the wide nets left unbuffered the worst path misses by 414.0 ps in XOR recovery (``g_xor``, 22 failing endpoints), followed by the policy (-129.8 ps, 459 endpoints, its stage-1 decision loop from a job-state read back to the job-state write), the scheduler (-55.4 ps, 170 endpoints, the enqueue path into the queue's next array) and the soft path (-42.3 ps, 6 endpoints). The scheduler's removal and pick paths of the previous figure (-739 ps) no longer appear. The estimate's own latest path runs in the cache's update pipeline. Layout has not been run, so none of these figures is confirmed.

Tests that fail
---------------

These run in CI and report ``KNOWN FAIL`` without failing the run.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``valley_accuracy_short:1`` (build without soft read and XOR)
     - the valley accuracy target above, 7.7% against 95%
   * - ``llr_bound:21``, ``soft_four_cw:3``, ``soft_slots:4``, ``soft_backpressure:18``
     - after a table refinement, the next soft read shows an LLR one or two steps away from what the specification's blend gives for the cell counts that the harness sees. In ``llr_bound:21`` the block counted 72,632 cells and 29,993 decoded ones in bin 0, where the harness sent 71,272 cells in bin 0, none of them decoded as one. The refinement's pairing of read-back beats with bin lines, or its counts, is therefore wrong at the top level under the memory model's backpressure, while the unit testbench's refinement tests pass. The cause is not found. It affects the LLR tables only, not data returned to the host.

Weaknesses
----------

- The first-op bound of 9 cycles holds while ``m_op_tready`` stays high and the SET_OFFSETS, READ and SENSE templates fit in one beat. A first op can lose cycles after ``cfg_first_age`` first ops in a row, and when several first steps become eligible in the same cycle (they are served round-robin, not oldest first).
- Block generations are kept in 2,048 slots hashed from die and block. An erase of another block in the same slot drops the cache update of a job that looked up before it. The entry then keeps its older offsets. The cache unit test ``unrelated_erases_keep_entries`` shows this case.
- The unit testbenches use C++ models written by the designer of the same unit. The top-level reference model and its tests were written from the specification alone.
- The protocol models answer every removal. The scheduler's pending-removal bit, for a removal that overtakes its step or arrives after the step ended, is covered by the scheduler's unit tests but not by the models.
- The policy arms the decode timer of a soft step only when READOUT arrives. A soft step whose sense packets never arrive (a channel that drops them while its op status returns OK) therefore ends only at the job's deadline, not after one decode timeout.
- The refinement engine serves the waiting job with the lowest-numbered slot first, not the oldest REFINE, so later jobs in lower slots can push a job towards its refinement timeout.
- Events of the health monitor for a corrupt status or a cache parity error carry die 0, block 0 and context 511, because neither source gives a die it can trust. No top-level test can raise a cache parity error, so the parity interrupt is covered by the cache and register unit tests only.
- Member reads of XOR recovery are looked up in the cache and counted in the hit and miss counters like host reads.
- An XOR member that times out completes the stripe UNCORRECTABLE even when the job's own deadline falls later. Member reads take ``TIME_BUDGET``, not the job's remaining time.
- Hold at the fast corner was checked before layout only (worst slack +7.6 ps at the enable pins of the scheduler's event-queue macros). Clock skew after layout will need hold buffers there.
- Planted faults that no test can see and that the proof script could not prove equivalent are waived in ``dv/mutants/waivers.tsv``, with their reasons. Nine rows of the previous table left it because the width and scheduler edits changed their lines, and nine rows were drawn across the tree in their place.
