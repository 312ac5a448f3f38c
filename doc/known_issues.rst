Known issues
============

This list holds every feature not yet built, every target not yet met or not yet measured, every test that fails, and the weaknesses we know of. Work may land with entries here. A release may not.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - feature
     - state
   * - valley tracker
     - not built. The policy sends its per-step metric record (``vrec_``) and nothing takes it. The ladder goes from the table steps to UNCORRECTABLE.
   * - soft-sense combiner and LLR builder
     - not built. ``s_sense`` and ``s_sdec`` are not ready and ``m_llr`` is idle, also in the default build. The scheduler already builds soft die steps, and its unit test runs them.
   * - XOR stripe recovery
     - not built. ``m_axi`` is idle and the member-job ports of the job unit are tied off.
   * - health monitor
     - not built. Parity events are counted and raise an interrupt, but no event queue exists and no block is flagged for refresh.
   * - layout (``make pnr``), equivalence of netlists, gate-level simulation, coverage and formal proofs
     - not part of the flow yet. Full-size synthesis runs (``make synth``) but is not in CI.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - recovery of 99.5% of failing codewords within 8 table steps plus valley search
     - not measured, because it needs the valley tracker. For information, ``make measure`` (``table_recovery``) recovers 100%, 100% and 94.2% of failing codewords with the 8 table steps alone at retention settings 1, 3 and 5.
   * - 90% first-read success with a warm cache
     - met on one-codeword reads (99.7%, 98.8% and 96.7% at settings 1, 3 and 5, ``make measure``, ``warm_cache``). Four-codeword reads give 98.8%, 96.7% and 91.6%. Two caveats: the harness does not count miscorrections as failures yet, so the figures are an upper bound on that point, and at setting 1 only zones whose four page types all needed recovery can be warmed (64 of 224 tried), because a read that passes at the defaults writes no cache entry.
   * - valley estimate within 2 DAC steps in 95% of cases
     - not measured. It needs the valley tracker.
   * - soft path at 95% of the ingress rate with 8 soft jobs
     - not measured. It needs the soft path.
   * - 320 MHz on ASAP7
     - met by the synthesis tool's layout estimate with 30.4 ps to spare (``make synth``). With the wide nets left unbuffered, the scheduler misses by 739 ps. Its worst unbuffered path runs from the removal stage's die register into the per-die queue heads over two nets of 80 and 127 loads, and the pick path from the tracker through the round-robin arbiters and the queue pop into the head and next arrays is close behind. Registering the pick would split the second path but costs one cycle of the first-op budget, which has one cycle to spare. Layout has not been run, so neither figure is confirmed.

Weaknesses
----------

- The first-op bound of 9 cycles holds while ``m_op_tready`` stays high and the SET_OFFSETS, READ and SENSE templates fit in one beat. A first op can lose cycles after ``cfg_first_age`` first ops in a row, and when several first steps become eligible in the same cycle (they are served round-robin, not oldest first).
- Block generations are kept in 2,048 slots hashed from die and block. An erase of another block in the same slot drops the cache update of a job that looked up before it. The entry then keeps its older offsets. The cache unit test ``unrelated_erases_keep_entries`` shows this case.
- The unit testbenches of the job unit, the cache, the scheduler, the command builder, the registers and the policy use C++ models written by the designer of the same unit. The top-level reference model and its tests were written from the specification alone.
- The top-level reference model has no set mapping or LRU for the cache, so random tests with more than 8 live entries accept a miss where a hit was possible. The top-level tests do not cover a die-invalidate while an op is outstanding. The scheduler's unit tests do.
- The protocol models answer every removal. The scheduler's pending-removal bit, for a removal that overtakes its step or arrives after the step ended, is covered by the scheduler's unit tests but not by the models.
- The elaboration check warns that reads of the 272-entry context arrays can pass the end of the array. Every such read is indexed by a context number below 272.
- Hold at the fast corner was checked before layout only (worst slack +7.6 ps at the enable pins of the scheduler's event-queue macros). Clock skew after layout will need hold buffers there.
- Two planted faults are waived in ``dv/mutants/waivers.tsv``, with their reasons, because no port can see them and the open equivalence checker could not prove that.
