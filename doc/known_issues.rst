Known issues
============

This list holds every feature not yet built, every target not yet met or not yet measured, every test that fails, and the weaknesses we know of. A release may keep a missed target, a failing test or a weakness here, each with its reason, but no feature that is not built and no known data corruption or hang.

Features not built
------------------

Multi-plane reads are built and run at the top level in both builds, but their sign-off is not closed, so the release stays 1.3 and ``VERSION`` reads 0x00000103. What is missing:

- The scheduler's routed netlist is not proved equal to its RTL, so ``make pnr`` fails on this unit alone. The scheduler is laid out at full size on the final RTL and meets setup and hold at both corners (see Targets), and every other unit passes. The equivalence checker gave no answer within the 1,800 s that the sign-off allows, on the routed netlist with 8 threads (``make pnr``) and, on the RTL before the removal holding register, on the synthesized netlist with 2 threads (``make equiv-synth-die_sched``). It left some 124,000 of about 130,000 compare points undecided. Two further attempts on the synthesized netlist, with registers kept by name in synthesis and compared one to one, with and without the inner stages as hints, gave no answer either, and so did a run that let the RTL's unknown values take any value, which was made only to see whether they are the cost. The unit grew from about 270,000 to about 700,000 cells with multi-plane reads (some 128,000 registers), and the routed netlist of release 1.1, at 268,170 cells, was proved. A proof of the scheduler needs a split of the check, for example by its nine parts from a layout that keeps them as modules, which is not built.
- A fault of the group slots, found by a bounded proof written for this change and not yet fixed: when a group step ends early (an op timeout, an op error or a die-invalidate) and the group then closes, its slot is freed once its joined members have ended, while a later member whose first step still waits in the scheduler's enqueue stage is not counted. That member then joins the freed slot, or the next group that takes it, instead of running singly. Shortest case at 2 dies: a group opens on a die that goes out of service, its first member is removed, a new job of the same context joins with the close, and its result is held by the removal stage while the slot is freed two cycles before it joins. The slot must stay held until every member whose result named it has passed the enqueue stage. This can put a job's ops into another group's step or leave it unissued, so it is a possible data corruption or hang with ``PLANE_CFG.independent`` set, and multi-plane reads cannot be released with it. Die-wide mode, the reset value, never opens a group. No simulation test reaches it.
- The scheduler's proofs are not extended to the per-plane tracker and the group slots. The existing scheduler proofs pass with the group ports tied off, so they cover single reads on the new RTL only. The properties that a slot is never held by two groups, that a queue node is never linked twice and that a READ issues only when every member's plane holds its offsets are asserted in simulation (``rrm_die_sched_checker.sv``) and not proved.
- The packet test ``plane_groups`` does not run at gate level. It had not finished after about an hour on an earlier RTL and was stopped, and on the final RTL ``make gls`` was run with ``GATE_TESTS="main_path:1 quiet:1"``, which passed, as did the check from unknown values (see Layout).
- The routed netlists of the job unit, the history cache and the command builder were proved equal to their RTL with the RTL's unknown values left free. The run that checks the unknown values (``make equiv-synth-<unit>``) was not made for them. It was made for the register file, the soft path, the decoder arbiter, the valley tracker and the policy.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - 320 MHz on ASAP7
     - met by the synthesis tool's layout estimate and by every unit's layout, and missed with the wide nets left unbuffered. On the final RTL, with the scheduler's removal holding register, ``make synth`` gives 1,148,248 cells with 862 register-file macros, met by 101.8 ps on the estimate. Unbuffered, the worst path misses by 769.3 ps in the scheduler, from a group step's arrival register into the non-zero flags of the per-plane tracker. Before the holding register ``make synth`` gave 1,148,191 cells, met by 54.9 ps on the estimate, and missed by 421.6 ps unbuffered in the scheduler, from the count register of the enqueue stage's first-step buffer into a held bit of the group slots. Before the soft-step, syndrome-mask and first-op fixes, with multi-plane reads, ``make synth`` gave 1,175,302 cells with 862 register-file macros, met by 51.3 ps on the estimate. Unbuffered, the worst path misses by 486.5 ps in the scheduler, from a group step's arrival register through the second compare port of the per-plane tracker into its non-zero flags. On the final RTL the scheduler alone synthesizes to 716,759 cells (``make synth-unit-die_sched``) and misses by 148.4 ps on the estimate and 667.0 ps unbuffered, at the queue link registers fed by the lookup's context. On the RTL with multi-plane reads before it, the scheduler alone synthesized to 700,951 cells and missed by 243.7 ps on the estimate and 509.2 ps unbuffered. The per-plane tracker (about 61,000 flops), its second 512-way compare port for the members' first reads and the per-die copies of the group step are the growth, well past the plan's estimate of the tracker at four times its size and 128 slots of about 70 bits. Before multi-plane reads, on the final RTL of release 1.3, the run gave 719,113 cells, met by 2.6 ps on the estimate, with the worst path at the history cache's neighbour parity check from a data macro's read register. Unbuffered, the worst path missed by 308.4 ps in the scheduler, from the die sweep register into a queue's tail, and the cache's first-read stage, which adds the temperature term, missed by 41.5 ps. On the RTL of release 1.2 the run gave 708,460 cells, met by 1.2 ps on the estimate. On the RTL of release 1.1 it gave 707,013 cells, met by 3.0 ps on the estimate, and unbuffered the worst path missed by 268.3 ps in the scheduler. Every unit's own layout met setup at the slow corner up to release 1.3 (``make pnr``, see Layout), so the unbuffered figure is a guide and not a sign-off figure. The figure moves by more than 200 ps between runs of nearly the same RTL. Three attempts were made at the clock before release 1.0, and the miss stays listed with these figures. Paths between units are not laid out, so the block-level figure is not confirmed.
   * - sign-off of the scheduler with multi-plane reads (``make pnr``)
     - missed on the equivalence proof alone. On the final RTL the scheduler synthesizes to 697,049 cells (2.8 ps to spare on the estimate) and its layout has 803,530 cells with 20 macros, meets setup by 97.0 ps at the slow corner and hold by 22.4 ps at the fast corner, with no DRC violation and no unrouted net. The proof of its routed netlist gave no answer within 1,800 s (see Features not built). Before the removal holding register, the same layout missed setup by 112.6 ps at the slow corner on the port-to-port path from ``result_ctx`` through the removal stage's lookups to ``rm_ready``, its only violation. Two attempts were made at the proof, the second with every core.

Tests that fail
---------------

These run in CI and report ``KNOWN FAIL`` without failing the run.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``recovery_short:1`` (build without soft read and XOR)
     - 98.44% (63 of 64 codewords) against the 99.5% target, since the search after a pass. The lost codeword (die 29, a TSB page) fails every table step and goes through the valley search on the same path as before the change. It fails its probe, the estimate and the repeat at a page error rate of 0.917%, and it decodes in 7 of 8 reads even at its own minimum-error offsets. Only its read noise differs, because the harness draws the noise of each READ from a running count of READs and the searches after a pass add reads to the other jobs. The reference model agrees with every READ and completion. The long runs ``recovery:1`` to ``recovery:3`` give 100% at every setting (see Targets in the README)
   * - ``dispatch_faults:1`` (default build)
     - the dispatcher model's random packets at four times the test plan's fault rates. No check of the harness fails, but the test asks for 100 reads that end OK and 20 multi-plane operations, and the faults leave 20 OK completions of 401 and 16 multi-plane READs (7 and 12 before the scheduler's removal holding register moved the policy's removal handshakes), because most dies go out of service and nothing releases them. ``plane_random_faults`` runs faults at a rate that leaves the scenario reachable, and ``plane_group_faults`` places each fault in a group step directly

Weaknesses
----------

- A soft step that ends without a drain (no DATA_OUT of the step went out) has no stated bound for its next move. The harness allows two context sweeps and 4 µs from the status.
- A die-invalidate after READOUT repeats the soft step once its decodes have reported, also when they passed. The policy's unit bench runs this case (``soft_taint_after_readout_repeat``). No top-level test reaches it.
- ``soft_op_timeout`` times out the hard DATA_OUT of its odd seeds, not a soft one. ``soft_error_drain`` times out a soft DATA_OUT.
- An ask for slots now frees the slots that the asking job still holds, so a repeated soft step gives up its slots and asks in one request. A first ask holds none. The soft path's slot proof passes with it, and the soft and policy unit benches run the repeat.
- The first-op bound holds while ``m_op_tready`` stays high and the SET_OFFSETS, READ and SENSE templates fit in one beat. A first op can lose a cycle to an op let through by the ``SCHED`` first-step aging bound. First steps of hits go ahead of those of misses, each kind in arrival order, so with ``s_req`` busy every cycle a hit waits only behind earlier hits. The ``latency_behind_host`` runs, where about half of the reads are hits, reach exactly 10 cycles in one seed of each build. Hits that arrive at one per cycle would fill ``m_op`` with their own first ops and miss the bound, which no order can prevent.
- Arrival order among first steps is exact only within 7 cycles of a step's arrival. Older first steps of one kind are served round robin.
- First ops are ranked by die. A hit that queues on an idle die behind a waiting miss ranks that die among the hits at the miss's arrival, so the die's miss goes out ahead of older misses, and a hit queued behind it in the background queue can go ahead of an older hit of another die. The scheduler unit case ``first_hit_joins_miss`` runs this case.
- A miss's first step waits while any hit's first step is eligible, whatever its age. A stream of hits at one per cycle to idle dies could hold a miss back until its deadline. No test makes such a stream.
- Block generations are kept in 2,048 slots hashed from die and block. An erase of another block in the same slot drops the cache update of a job that looked up before it. The entry then keeps its older offsets. The cache unit test ``unrelated_erases_keep_entries`` shows this case.
- The unit testbenches use C++ models written by the designer of the same unit, except the soft path, which has a second unit testbench written from the specification alone. The top-level reference model and its tests were written from the specification alone.
- The protocol models answer every removal. The scheduler's pending-removal bit, for a removal that overtakes its step or arrives after the step ended, is covered by the scheduler's unit tests but not by the models.
- The block is laid out unit by unit from one configuration and one set of constraints, as the requirements allow for a block past 40,000 cells (``make pnr``). The whole block and a top-level floorplan are not laid out, so the paths between units are timed only by synthesis of the full design (``make synth``). Gate-level simulation runs on the synthesized top at a reduced size (``make gls``), not at full size. None of these runs is in CI.
- The unit layouts count port delays from the clock's arrival at one flip-flop of the unit, which stands for the register outside. This holds only if the top-level clock tree reaches the registers on both sides of a unit's ports within the skew of the unit's own tree, which the top-level floorplan must confirm. A port path to a register clocked much later than the reference flip-flop still gets hold buffers.
- The register-file macro has a single typical timing view, which both corners read, so margins at macro pins are less certain than the others. The smallest hold margin after layout, 8.1 ps at the fast corner (``make pnr`` on the final RTL), is on a write into a soft-path bank macro.
- The history cache needs a die of about 799 µm on a side at 22.7% utilization to fit its 480 macros and route over them (``make pnr``, release 1.2), which the top-level floorplan must allow for.
- A steering read without a metric ends steering, and the fit takes its base from the start or an earlier steering read (after a saturated ladder) or from the best step of the job. Lost decodes cost accuracy: the search study (``make harness-tests``, ``test_valley_study``) lands 87.5%, 70.6% and 63.1% of levels within 2 steps when 5% of the decodes of a search time out, against 99% to 100% with none lost. At the block's own microsecond the measurement runs lose none.
- With one flanking point, the first probe goes towards it although the base has the lower metric. The search study sees 8 of 24 LSB searches at ``r`` = 5 fall back to the running minimum this way, all still within 2 steps.
- A failed read at the valley estimate is read once more at the same offsets. The repeat gains only from the read noise, which the harness draws anew for every READ, so a codeword that fails for its programmed spread alone pays one more read and gains nothing, and a search that fails at its estimate costs one read more than before, also ahead of soft read in the default build. On seed 1 at setting 5 the recovery run repeats 3 of 21 searches and recovers one job at its repeat (``recovery``).
- A valley probe without a metric is left out of the fit, so a fit whose centre has such a neighbour is degenerate and the estimate falls back to the running minimum, even when the other probes have a slope.
- The valley tracker's job entry grew from 484 to 863 bits per context with the steering points, and its action queue from 292 to 508 bits per entry, and then lost the 4 bits of the upper probe position, which only the check of an estimate already read used. Its layout has 79,221 cells and 69 macros (``make pnr``, see Layout).
- The scheduler's formal harness treats every ``DIE_CMD`` release as discarding the op, which is more lenient than the specification, and ``sched_one_op`` has no cover that shows a release bringing a die back within its depth. The scheduler unit tests ``release_against_sweep`` and ``release_in_service`` check both cases.
- The harness cannot see a member's intake, so it counts a member lookup as open when the member's set changed between the owner's intake and the member's first op. A job stopped without a SENSE within 2 µs and a context sweep of the end of its last hard step may count in counter 22 (soft reads) or not, because the ports do not show when the block sees that end.
- The formal proofs run at reduced sizes (see Formal proofs). The scheduler, the member build of the job unit and XOR recovery are checked to a bounded depth only, so longer runs (a wrapped sequence number, a full completion queue, a sweep of 128 dies) are not covered by them. The XOR harness does not reach, within its depth, a buffer read that follows the write of the same piece, so the rule that such a read waits for the write response is checked in simulation only (``a_read_after_response``).
- The scheduler's ownership property is checked only while no op has timed out, and its harness treats a job as ending its step after a removal or a die-invalidate that could have reached it. A RESTORE that times out raises no step event, so the progress property covers job ops only.
- A request whose tag is at or above ``CTX_COUNT``, in a build with fewer than 256 contexts, is dropped as a bad request. Only the job unit tests (``jobs_small`` and ``jobs_small_lean``, phase ``tag_out_of_range``) and the job unit's proof (``a_tag_over_refused``) check this. The top-level harness assumes 256 contexts, so the gate-level run at 128 contexts sends no such tag.
- Coverage counts from the end of each model's first reset. It leaves 4 lines and 9 branches unreached and excludes 3 points, each with its reason in ``dv/coverage/exclusions.tsv``: the flop FIFO's read guard, and both arms of the sense-count test of a SENSE status whose step has no codeword. Long waits would reach the saturation of the scheduler's first-step age and host burst count, and of the XOR AXI error and stripe start counts. A refinement done that waits for its handshake, the stripe engine waiting for its group read, a refine request for a slot already refining and a readout end on a free slot are not reached either. A history cache set with no oldest way (a corrupted age order) may be unreachable.
- ``rtl/lib/rrm_ram_1r1w_macro.v`` is built only for synthesis (``RRM_USE_MACROS``), so it is not measured by coverage.
- Verilator counts 46 line points of split combinational blocks only at time zero, so after the counts are cleared at reset coverage cannot measure them. ``dv/coverage/time_zero.py`` finds them in each build's generated code, and the report leaves them out of the figures and lists them.
- A search after a saturated ladder starts at the job's last table step. This relies on firmware ordering each page type's retry steps by growing shift, as the interface requires, and the block does not check it. On the channel model alone, with no decode lost, the new start is not better than the old one: the search study (``test_valley_study``) lands 358 and 356 of 360 levels within 2 steps at retention settings 3 and 5 with it, and 359 and 358 with the old start. The rule was made for the case of the design review in which a decode timeout left the old start's fit base off the steering line.
- Every sense-wait timeout of a soft step now drains for the drain span plus 2 µs after the release, also when no slot was read out. A job stopped in its soft step, or whose soft step drains, can take one more drain span and 5 µs beyond the completion bound, as the interface states.
- The grant of soft slots is not seen at the ports, so the top-level harness checks a job's sense count against every value of ``SOFT_CFG.senses`` in force from the end of its hard ladder to its first SENSE. In ``soft_senses_write`` most jobs see more than one value in that span, and a write between a grant and its die step is placed by timing only. The soft unit tests and the policy unit tests check the grant's count exactly, each on its own side.
- The harness's cache model replays the possible contents of a set, and stops with an error past 1,024 of them. A soak of new seeds met that limit once in 1,500 runs (``random:1017``, build without soft read and XOR), where no lookup or completion had disagreed with the model. The suite's seeds stay below it.
- The harness cannot see a slot grant. For a job stopped after its hard ladder ended and before any SENSE, it accepts the soft method (4) as well as the method of the last hard step, although the interface gives method 4 only once the soft step has been handed to the scheduler, after its grant.
- The hard decoder models report before the deadline's own microsecond, and the soft decoder model reports in it only on request (``soft_drain_span``), in its last 8 cycles rather than its last cycle.
- Intake still reads the live vector and generation of the request's tag (a 256-to-1 read) and forms the deadline in the cycle of the handshake. The decode that writes every context starts at a register.
- ``rtl/rrm_top.v`` has 957 lines of logic when the port connections of its instances are counted and 161 without them. It is structural and is not split.
- The XOR wait list leaves bits undriven when the context count is not a multiple of 16, and the equivalence reference still marks unknown values at reads that compare their index in place and at multiplexer arms that are never selected. The proofs show that none of them reaches a register or an output.
- Planted faults that no test can see and that the proof script could not prove equivalent are waived in ``dv/mutants/waivers.tsv``, with their reasons. Two rows are waived. Rows follow their lines when an edit moves them, also into another file when a module is split. The draw script limited a draw to files, not lines, so several rows drawn for later changes (``m65`` to ``m82``) lie on unchanged lines of the files that the last changes touched. The script now takes ``DRAW_SINCE``, a commit, and the twelve rows of edge extrapolation (``m95`` to ``m106``) were drawn only in lines changed since release 1.1. The fourteen rows of temperature compensation (``m107`` to ``m120``) were drawn in lines changed since release 1.2, which include every line of the modules split out in that change (``rrm_regs_cfg.v``, ``rrm_intake_state.v``, ``rrm_policy_records.v``), so eight of them lie on logic that only moved. The cache's own level-map copy, in which rows ``m95`` to ``m105`` were drawn, gave way to ``rrm_lmap.v``, so the rows whose lines left with it (``m97`` to ``m100``, ``m102``, ``m105``) report their line gone and no longer run, and so do ``m64`` and ``m82``, whose lines in the policy's job stage were rewritten when it was split, and ``m22``, whose line in the picker's first-step eligibility was rewritten for group nodes. ``m59`` lay in one of the fit engine's probe lanes for the check of an estimate already read, which left with that check, so its line is gone too. They stay in the table, and ``make mutants`` counts them as not run. ``m114`` drops the top bit of a pair distance in the committed register state, which only the pair check of intake hides, so it is proved in the module that reads it (``dv/mutants/proof_tops.tsv``), where its proof takes about five minutes. That proof closed only after intake stopped passing the multiples of a pair to the lookup when the read has no neighbour. The weight of such a read was already zero, so the ports do not change, and the gate was added so that the proof's partitions match, not for a fault of the design.
- The register file is split into ``rrm_regs.v``, ``rrm_regs_cfg.v`` and ``rrm_regs_temp.v``, and the policy's per-context arrays moved from ``rrm_policy_job.v`` into ``rrm_policy_records.v``. The policy's stage 3 is split into ``rrm_policy_output.v`` (the step path, 362 lines) and ``rrm_policy_side.v`` (completions, valley records, soft and XOR requests, 435 lines), and the split was proved equal to the single module by the equivalence checker (``make equiv-base-unit-policy``, with ``EQUIV_BASE`` the revision before). ``rrm_policy_job.v`` has 931 lines (the decision of one event, with the search after a pass and the copies of a step's outcome that only the bound checkers read). The planted fault ``m88`` resets only the step path's stage 3 valid bits since the split, because the records' valid bits reset in ``rrm_policy_side.v``.
- Intake keeps committed copies of ``ZONE0`` to ``ZONE2`` that reset to the register file's reset values, and it repeats those three values in its own constants, because the include file has no shared definition of them.
- The three-cycle commit of intake's register state is asserted in simulation (``a_committed_three_cycles``) and not in the job unit's proof.
- ``.ci/run`` took 16.1 minutes on the idle 8-core development machine in release 1.3 and 55.8 minutes pinned to two of its CPUs. With multi-plane reads it was run once on a loaded machine (lint, tests, elaboration and coverage at 1,823 s) and its planted-fault stage was run apart, so its time on an idle machine and on two CPUs is not measured. The suites grew by 41 plane tests, the dispatcher runs and the scheduler's new cases, so the two-CPU time will be longer than before and may come closer to CI's limit of 120 minutes. The longest single pieces are the coverage builds, the planted fault ``m36``, whose test runs the whole top-level suite of the default build, and the proof of ``m114``. After the soft-step, syndrome-mask and first-op fixes it passed once in 3,067 s on the 8-core machine while other runs shared it (load about 10), past the half hour that the requirements aim at, and ``test-top`` now also builds the lean binary for its two register tests, which lengthens the planted faults ``m36`` and ``m144``. With the repeat at the valley estimate it passed once in 3,743 s while five measurement runs shared the machine at first, and the scheduler's proof ``sched_levels`` took 271 s of its 300 s limit there. On the current tree it passed in 3,316 s on the 8-core machine (lint, tests, elaboration and coverage at 1,948 s), with ``sched_levels`` at 199 s of its 300 s limit, still past the half hour. A busier or slower machine could see that proof time out, and the two-CPU time was not measured again.
- The job unit's proof (``jobs_prove``) took 176 s of its 300 s limit in ``.ci/run`` on 8 cores in release 1.2 and 45 s in release 1.3, where it runs beside the niced tests and coverage builds. We did not find why it became faster, so a later change could make it slow again, and a machine that is much slower or much busier could see it time out.
- The scheduler's proof of the first-read offsets compares one freely chosen level per run, at 2 dies and 2 contexts. The scheduler checker compares all 15 levels in simulation.
- The harness does not model the rule that a clean-up meeting another one still waiting is dropped, and it replays the zone's and the neighbour's sets of a lookup apart, which may accept slightly more than the ports allow. It does not check ``COUNTER 10``, because it does not predict the update pipeline's parity events.
- A lookup that races an update of the neighbour's set, and a parity error in the neighbour's set on a zone miss, are checked by the cache unit test and the harness's random traffic, not by a directed top-level test.
- The reference model checks the reads of an XOR member only when the member's zone's and neighbour's sets did not change between the end of its owner's hard ladder and the member's first op, and no earlier member read had its key, because the ports do not show a member's intake and the model does not follow the cache updates of member reads. ``temp_xor_members`` checks all 12 of its members and the other soft and XOR runs all of theirs but two of ``xor_erase``, whose block is erased during recovery. No test invalidates a member's die, and a test that did would have to tell the model (``onMemberTaint``).
- The health unit's test of a full neighbour staging buffer checks the order, the first 32 kept and the loss count, not exactly which events are lost.
- The history cache's first-read stage is the worst path of the full design on the synthesis estimate (1.2 ps to spare, see Targets). The weight's gate by the neighbour's checks fans out to every multiplier, and a version that gated the sum instead came out 38 ps worse in the cache's own synthesis, so it was not kept.
- The cache keeps its own copy of both banks' level maps for the clamp (``rrm_lmap``, the module the valley tracker also uses), beside the policy's own copy. The copy resets to page type 0 with the range 0 to 0, so before firmware loads the level map after a reset a first read of page type 0 reads zero and is never a prediction clamp. The interface leaves table contents undefined after reset, so only the cache unit test (``level_map_reset``) checks this.
- The reference model checks ``COUNTER 26`` only as a total at the end of a run, and allows two counts for each XOR member read, because the ports do not show a member's lookup. The ``edge_`` tests keep their own exact count at each read of the counter, and none of them runs XOR member reads.
- The choice of the extrapolating pair is checked in simulation (the job unit's sweeps of every wordline over 18 zone layouts and the ``edge_`` tests). The job unit's proof checks only that an extrapolating lookup has a neighbour.
- The register unit's checker compares ``COUNTER 26`` with a count of its own, which the unit testbench sets by a backdoor when it preloads the counter near saturation.
- Two adjacent zones that are both non-empty never share a centre, so the rule that a pair with ``D`` of 0 does not pair can never decide, and no test reaches it. ``edge_offsets`` reads the nearest pair instead, with ``D`` of 1.
- The ``edge_`` and ``temp_`` tests share a bench (``dv/top/prediction_bench.h``), but the interpolation tests' bench still repeats much of it (zones, teaching reads and the cache copy), and about 12 lines of the cache backdoor exist in both.
- The cache's copy of the temperature coefficients (``rrm_hcache_coef.v``) decodes the table broadcast in the same shape as ``rrm_lmap.v``, and the policy keeps a level-map copy of its own. A shared table-window decode would remove the repeats.
- The cache's coefficient copy resets to zero, while the interface leaves table contents undefined after reset. The harness's table loader writes only non-zero coefficients, so a run that enables compensation without loading coefficients relies on that reset value. The ``temp_`` tests write all 15 coefficients themselves.
- No command clears the whole history cache. A change of ``T_ref``, ``TEMP_CFG.enable`` or the coefficients changes the meaning of every entry, so firmware that changes them after traffic has started must reset the block or accept that recoveries relearn the entries, as the interface states.
- ``DIE_TEMP`` is 1 Kbit of flops in the register file, and all of it runs to intake as 1,024 wires for the byte select in the cycle of the handshake. The register file grew from 7,093 to 12,899 cells in its layout, and its APB read path keeps its margin only because the ``DIE_TEMP`` word is read in the setup phase, which relies on APB holding the address into the access (asserted by ``a_die_temp_address_held``).
- Intake selects the die's byte and forms the 9-bit temperature difference in the cycle of the handshake, so that path now holds the byte select and a subtract beside the tag check. The job unit's layout meets setup by 856.8 ps at the slow corner, but the top-level path from ``s_req`` is timed only by full synthesis.
- The history cache's coefficient products start at the ``lookup_temp_delta`` port. The cache's own synthesis estimated 25.1 ps to spare on that stage and missed by 492.6 ps unbuffered, and its layout met it by 567.6 ps. The path from intake's register into the cache is timed only by full synthesis.
- The job unit's proof does not cover the temperature path (``lookup_temp_delta`` is not read in its harness), and the ``TEMP_CFG`` stages are asserted in simulation only (``a_temp_committed_three_cycles``).
- The channel model moves each state's mean linearly with temperature and leaves the sigmas as they are. The coefficients ``k_L`` come from the same model, so the ``warm_cache_temp`` figure measures the design with coefficients that fit the channel to within their rounding (up to about 1 step on levels 0 and 14 over the run's 60-degree swing), not with coefficients from a real characterization. Each die sits at one temperature while it warms and at another while it is measured, so no run changes a die's temperature while its reads are in flight, apart from the ``temp_writes`` test.
- An update of a job with a term carries ``v - c`` on every level, also on the levels outside the job's page type, which the cache's merge ignores. The policy's cover points ``temp_defaults_term`` and ``temp_update_term`` look for a non-zero term on any of the 15 levels, not only on the page type's.
- An open group whose members have all left is taken when it reaches the head of its queue and holds its die with no op outstanding until it closes, where the interface says that it is never eligible. The die is held for at most ``PLANE_CFG.gap`` cycles, as it would be behind the group, but a member that joins afterwards counts as joined after the pick, so its abort is answered at the end of the group step rather than at once. No test checks the interface's rule here.
- A PLANE_READ decided in the cycle of a die-invalidate, or already on its way to ``m_op``, still goes out, and the group step then ends TAINTED without a READ. The interface now states this and relies on the die reset that a die-invalidate stands for, and the channel side must end a multi-plane operation whose group step ended early (see Integration rules). The harness's die model does both.
- After a fault or a taint, the members of a group get their step events one per pick, two cycles each, so a group of four ends over about eight cycles.
- ``PLANE_CFG`` is refused while any die is out of service, because the stuck op counts as outstanding until firmware releases the die.
- ``rrm_die_sched.v`` has 1,023 lines (about 940 of them its port list and the wiring of its nine parts), ``rrm_die_state.v`` 797 lines (about 660 of logic) and ``rrm_grp_step.v`` 649, past the split guideline.
- The reference model leaves some cycles open where the ports do not show the order: whether an abort came before the pick, a read that joins within 8 cycles of the status that ends its group step, a slot freed in the last 16 cycles before a read that could take it (``COUNTER 28`` gets that slack), and a read on the plane of a member that has left. Whether a member that has left still holds its plane for a later read of the packet is not stated by the interface, and the tests avoid that case.
- The job unit's proofs run with the plane mode tied to die-wide, so they do not cover the packet and slot logic of intake, which the intake checker asserts in simulation. ``jobs_prove`` now takes 65 to 99 s.
- The protocol models cover groups of two in a fixed arrival order, one slot and one packet per run, and the cycle model runs no single job beside the group (see Protocol model).
- The sixteen planted faults drawn in the lines changed since release 1.3 all fell in the scheduler, because its lines are most of the change. None lies in intake, the register file or the command builder. Three survivors were killed by new scheduler unit cases (``group_member_after_timeout``, ``group_latency_pairs`` and the check of every job field of a RESTORE request), and one, a slot read one row past the end of the array, only by a new four-state run of the group slots (``test-sched-known``), because the two-state simulator reads past the end as zero.
- The fourteen planted faults drawn in the lines changed for the soft-step, syndrome-mask, read-count, first-op order and AXI error fixes (``m137`` to ``m150``) fell in the picker (six), the policy (five), the register file (two) and the top (one), and none in the soft path, whose changed lines are few. Twelve were killed at once. ``m141``, which keeps a die's rank when a hit joins its waiting miss, was killed by the new scheduler unit case ``first_hit_joins_miss``. ``m144`` ties the refinement's AXI error count high in the lean build, which its test ``test-top`` does not build, so ``test-top`` now also runs the lean build's two register tests, which catch it.
- Two cover points planned for multi-plane reads have no cover property yet: a group that holds its die with no op outstanding while it waits for its close, and a closed group whose last member leaves and frees its slot at once. ``plane_groups``, ``plane_slots`` and the scheduler unit cases run both situations, but coverage does not measure them.
- A pass at the defaults or at a table step now goes on to the valley search, which adds at least three reads (2.3 probes on average in ``recovery:1`` and the estimate) to every such job and delays its completion by them. Those reads count in the read count, so a health monitor depth threshold set for the ladder before this change flags blocks for refresh about four reads sooner. Firmware that wants the old meaning raises the threshold. No test measures the completion time of recovered reads.
- The cache update of a search after a pass carries the estimate's offsets whether or not the read at the estimate decoded. A search cut short by an op fault, the deadline or a NONE after every codeword passed sends no update, so the zone keeps its older entry.
- A deadline that arrives during the step in which the last failing codeword passes completes the job DEADLINE, because a codeword counts as passed only when its step ends, while a deadline in any later step of its search completes it OK. The reference model accepts either outcome where the two races meet at the estimate, and the method 3 of a job whose search ended before any step of it ran.
- An XOR answer of DONE with status OK but without a grant would send a cache update, because the method keeps the last hard stage. The XOR unit never answers so.
- The planted fault ``m159`` (the context guard of the first-step record) can only be seen in the policy unit bench, whose record table is a power of two, so an address past the limit aliases onto context 0. At the full size the address lies past the arrays and writes nothing, and tags never reach the limit at the top level.
- ``dv/mutants/relocate.py`` moves a row again when it is run a second time before the table is committed, and can then put it on an identical line further down. It must be run once per change, and every moved row checked against its text.
- The scheduler's removal holding register is full only while its removal stage is busy. ``abort_burst`` sends some 45 aborts in consecutive cycles and saw no refused cycle, so no top-level test is known to fill it, and no cover point counts it. The scheduler's unit bench and its checker (``a_removal_held_when_taken``) run it. That the stage sees every removal in the same cycle as before was checked by a bounded comparison of the old and new removal module to 30 cycles, which is not kept in the tree, and by ``abort_burst``, whose figures did not change.
- The one planted fault drawn in the lines of the holding register (``m163``, the register reset full) survived the scheduler's unit bench and is killed by the checker's new assertions. The holding register moved the line of ``m01`` down, and the final ``.ci/run`` counted that row as gone. It was then moved to its line and killed on its own (``dv/mutants/run.sh m01``).
- The twelve planted faults drawn in the lines changed for the first step's expectation, the repeat at the estimate and the search after a pass (``m151`` to ``m162``, ``DRAW_SINCE``) fell in the fit engine (four), the decoder arbiter (six) and the policy's job stage (two). Nine were killed at once. ``m158``, the open bit of a row past the bit array, is proved equivalent. ``m159`` was killed by the policy bench's new case ``lookup_past_table`` and ``m160``, which drops the syndrome-only flag, by ``valley_passed_synonly_untrusted``, once the interface had stated that a syndrome-only decode never sets the untrusted bit.
