Known issues
============

This list holds every feature not yet built, every target not yet met or not yet measured, every test that fails, and the weaknesses we know of. Work may land with entries here. A release may not.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - feature
     - state
   * - layout of the whole block and a top-level floorplan, gate-level simulation at full size
     - not built. Layout and the equivalence of the routed netlists run unit by unit (``make pnr``), and gate-level simulation runs on a netlist of reduced size (``make gls``), see ``doc/layout.rst``. Synthesis, layout, equivalence and gate-level simulation are not in CI.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - codewords failing at default offsets recovered within 8 table steps plus valley search, 99.5% or more
     - missed at retention setting 5. ``make measure`` (``recovery``, build without soft read and XOR) recovers 100% at settings 1 and 3 (840 and 1,024 codewords) and 98.63% at setting 5 (1,010 of 1,024), with the valley search with steering and the firmware values of the test plan. The 14 codewords lost belong to eight TSB jobs. In each of them the search ends with level 14 clamped at -60, the legal minimum that the measurement's tables load, while its minimum-error offset lies at -60 to -64, so the estimate decodes only some of the codewords. The short run ``recovery_short`` fails in CI as a known failure (below). The previous landing's figure (98.93%) came from the search without steering.
   * - valley estimate within 2 DAC steps in 95% of cases
     - missed. ``make measure`` (``valley_accuracy``) lands 285 of 377 levels within 2 steps (75.6%) over 54 searches that read an estimate, short of the 400 searches the test plan asks for. With steering, most jobs of the valley run pass at a steering read or a probe and read no estimate (486 of 540 searches), so they give no case. The searches that the recovery run starts land 207 of 208 levels (26 searches), those of the valley run 2 of 25 at ``r`` = 3 (5 searches) and 76 of 144 at ``r`` = 5 (23 searches). The jobs that pass early land 1,301 of 1,781 levels within 2 steps at the read that passed, for information. Of the 23 valley-run searches that ended UNCORRECTABLE, 15 had a step without a metric, a decode that timed out because the measurement runs tick the microsecond every 32 cycles (see below). Two runs for information make every normal decode of the valley stage fail, so that every search reads its estimate: ``valley_whole_search`` lands 1,990 of 2,198 levels within 2 steps (90.5%, 545 searches), and ``valley_whole_search_clock``, the same at 320 cycles per microsecond, lands 2,151 of 2,182 (98.6%, 543 searches; 99.9% at ``r`` = 3 and 96.9% at ``r`` = 5 in the valley run). The model study of the same search, which decodes nothing during the search, lands 99% to 100% of levels at every setting and page type. The short run ``valley_accuracy_short`` fails in CI as a known failure.
   * - 320 MHz on ASAP7
     - met by the synthesis tool's layout estimate and missed with the wide nets left unbuffered. On the final RTL of this landing ``make synth`` gives 692,465 cells with 844 register-file macros, met by 9.9 ps on the estimate. Unbuffered, the worst path misses by 155.7 ps in the job unit (1,411 failing endpoints). It runs from ``s_req_tdata`` through the request decode, whose nets fan out to every context, into the context table's armed register. Every other unit meets the unbuffered figure (policy 3.8 ps, scheduler 18.4 ps, soft path 33.6 ps, valley tracker 121.1 ps). A run on the tree just before the die-release and combiner fixes, which touch neither the job unit nor the valley tracker, gave 691,126 cells, 11.0 ps on the estimate, and unbuffered misses of 48.8 ps in the valley tracker (2 endpoints) and 19.0 ps in the soft path (1 endpoint), with the job unit at +102.4 ps. The unbuffered figure of one unit thus moves by more than 200 ps between runs of the same RTL, so it is a guide and not a sign-off figure. The paths named by the code review are gone: the pick starts from a local copy of ``CTRL.auto_restore`` (one kept flop per 16 dies) and gathers the fields of its two grants before the first-op choice, intake selects a request's fields by the member's valid, and the soft wait list no longer reads its links through the context that the drop decision picks. This was the third attempt at the clock. The first left -414.0 ps in XOR recovery, and the second -86.7 ps in the scheduler, -52.1 ps in the soft path and -43.9 ps in the job unit. Registering the request decode of intake would take the job-unit path apart at the cost of a cycle of the first-op budget, which has one spare cycle. Unit layouts meet setup and hold at both corners (``make pnr``), on the RTL before this landing's changes. Paths between units are not laid out, so the block-level figure is not confirmed.

Tests that fail
---------------

These run in CI and report ``KNOWN FAIL`` without failing the run.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``valley_accuracy_short:1`` (build without soft read and XOR)
     - the valley accuracy target above. Of 24 valley-run jobs only one reads an estimate (8 of 8 levels within 2 steps), short of the 12 searches the run needs, because the others pass at a steering read or a probe
   * - ``recovery_short:1`` (build without soft read and XOR)
     - the recovery target above, 93.75% (60 of 64 codewords). One TSB job ends with level 14 clamped at the legal minimum of -60 while its minimum-error offset is -64

Weaknesses
----------

- The first-op bound of 9 cycles holds while ``m_op_tready`` stays high and the SET_OFFSETS, READ and SENSE templates fit in one beat. A first op can lose cycles after ``cfg_first_age`` first ops in a row, and when several first steps become eligible in the same cycle (they are served round-robin, not oldest first).
- Block generations are kept in 2,048 slots hashed from die and block. An erase of another block in the same slot drops the cache update of a job that looked up before it. The entry then keeps its older offsets. The cache unit test ``unrelated_erases_keep_entries`` shows this case.
- The unit testbenches use C++ models written by the designer of the same unit, except the soft path, which has a second unit testbench written from the specification alone. The top-level reference model and its tests were written from the specification alone.
- The protocol models answer every removal. The scheduler's pending-removal bit, for a removal that overtakes its step or arrives after the step ended, is covered by the scheduler's unit tests but not by the models.
- No top-level test can raise a cache parity error, so the parity event with its key and the parity interrupt are covered by the cache, health and register unit tests only.
- The unit layouts count port delays from the clock's arrival at one flip-flop of the unit, which stands for the register outside. This holds only if the top-level clock tree reaches the registers on both sides of a unit's ports within the skew of the unit's own tree, which the top-level floorplan must confirm. A port path to a register clocked much later than the reference flip-flop still gets hold buffers.
- Several arrays are read past their end where their size is not a power of two: the register-file wrapper's read-row select (``rd_row_reg``, not reset) when the number of macro rows is not a power of two, and the soft path's wait list of 272 entries (``rrm_soft_wait``). Simulation gives an unknown value there and the netlist any value. The equivalence check lets the netlist take any value at these reads, so the proofs of the units concerned say less there.
- The register-file macro has a single typical timing view, which both corners read, so margins at macro pins are less certain than the others. The smallest hold margin after layout, 7.1 ps at the fast corner, is on a write into a soft-path bank macro.
- The history cache needs a core of 742 µm at 26% utilization to fit its 480 macros, which the top-level floorplan must allow for.
- Steering starts at the step with the lowest metric. When the first read and the table step are both saturated, that is the first read about as often as not, and from the defaults at ``r`` = 5 the TSB disparity is small and points either way. The measurement firmware's largest jump, equal to its first jump, carries those searches past the table step in the search study (254 of 256 TSB levels). With a largest jump of 3 the study lands 227 of 256. Starting at the job's last step whenever the best step is saturated would remove this dependence.
- A steering read without a metric ends steering, and the fit then takes its base from the earlier steps. In the valley run a decode timeout at the first steering read leaves the search at the first read or the table step, far from the valley (15 of the 23 valley-run searches that ended UNCORRECTABLE had a step without a metric).
- With one flanking point, the first probe goes towards it although the base has the lower metric. The search study sees 8 of 24 LSB searches at ``r`` = 5 fall back to the running minimum this way, all still within 2 steps.
- A valley probe without a metric is left out of the fit, so a fit whose centre has such a neighbour is degenerate and the estimate falls back to the running minimum, even when the other probes have a slope.
- The valley tracker's job entry grew from 484 to 863 bits per context with the steering points, and its action queue from 292 to 508 bits per entry. The unit's layout grew from 49,589 to 89,121 cells and from 39 to 69 macros.
- The measurement runs tick the microsecond every 32 cycles, ten times faster than at 320 MHz, so decode deadlines are ten times shorter in cycles. Under the full load of the recovery run at setting 5 some decodes then time out, because the policy takes one event per job at a time. The runs count such codewords as any other.
- ``rrm_valley.v`` (932 lines) and ``rrm_valley_fit.v`` (754 lines) are longer than the size at which the team splits a module. The steering update is the natural part to move out.
- The scheduler's formal harness treats every ``DIE_CMD`` release as discarding the op, which is more lenient than the specification, and ``sched_one_op`` has no cover that shows a release bringing a die back within its depth. The scheduler unit tests ``release_against_sweep`` and ``release_in_service`` check both cases.
- The top-level harness takes a sense packet as held for as long as its job lives, so it cannot see a release that races a packet, and the abort and deadline soft tests do not check ``STALE_SENSE``. The expected member lookup is taken from the cache model at the member's first op, not at its intake, and no top-level test sends a member after its job's deadline has passed.
- The formal proofs run at reduced sizes (``doc/formal.rst``). The scheduler, the member build of the job unit and XOR recovery are checked to a bounded depth only, so longer runs (a wrapped sequence number, a full completion queue, a sweep of 128 dies) are not covered by them. The XOR harness does not reach, within its depth, a buffer read that follows the write of the same piece, so the rule that such a read waits for the write response is checked in simulation only (``a_read_after_response``).
- The scheduler's ownership property is checked only while no op has timed out, and its harness treats a job as ending its step after a removal or a die-invalidate that could have reached it. A RESTORE that times out raises no step event, so the progress property covers job ops only.
- The job unit accepts a host tag at or above ``CTX_COUNT`` in a build with fewer than 256 contexts. The harness assumes the FTL's tags stay below ``CTX_COUNT``, as the interface specification defines them.
- Line and branch coverage counts a point reached before the first reset. The top-level harness starts from random register values, so the index guards of the FIFO, the flop RAM and the scheduler's queues (the arm that returns zero for an index past the array) are reached that way, although no context or pointer past the array occurs after reset.
- Coverage leaves 13 branches unreached and excludes none (``make coverage``, ``build/coverage/report.txt``). The causes below were read for an earlier run on this landing's RTL before the die-release fix, which left 14, and were not read again for the final run. Long waits would reach the saturation of the scheduler's first-step age and host burst count, and of the XOR AXI error and stripe start counts. A deadline timer after an abort, a refinement done that waits for its handshake, the stripe engine waiting for its group read, a refine request for a slot already refining and a readout end on a free slot are not reached either. The soft slots clamp ``SOFT_SENSES`` themselves, but the registers clamp it first, so only the unit's own port can reach that arm, and no unit test drives it out of range. A SENSE status of a step with no codeword left, and a history cache set with no oldest way (a corrupted age order), may be unreachable.
- ``rtl/lib/rrm_ram_1rw.v`` is in the file list but no module instantiates it, and ``rtl/lib/rrm_ram_1r1w_macro.v`` is built only for synthesis (``RRM_USE_MACROS``), so neither is measured by coverage.
- Planted faults that no test can see and that the proof script could not prove equivalent are waived in ``dv/mutants/waivers.tsv``, with their reasons. Two rows are waived. One of them (the reset value of the policy's job-state write enable) could be seen by a policy unit test with a reset between two jobs of one context and generation, which does not exist yet. Rows follow their lines when an edit moves them. The rows drawn for this landing's changes (``m52`` to ``m64``) were drawn from whole files of the changed units, so not every one of them lies on a changed line.
