# Meldorf-RRM

Meldorf-RRM is a NAND read-recovery and read-retry manager for a 16-channel enterprise QLC SSD controller. It sits between the FTL read dispatcher, the channel sequencers and the LDPC decoders, gives every read its first offsets from an 8,192-entry history cache, and keeps every read that fails decode until its data is recovered or reported uncorrectable. The RTL is Verilog-2005, the checkers are SystemVerilog, and the testbench is a C++ harness with a transaction-level reference model.

This is release 1.3, which adds temperature-compensated offset prediction: the history cache keeps its entries at a reference temperature, and every predicted read adds a term for its die's present temperature. Release 1.2 added edge extrapolation and the clamp of every predicted read, and release 1.1 wordline interpolation. Software reads the release in the `VERSION` register at offset 0x064, which returns 0x00000103 (major 1, minor 3), and the register header `sw/include/rrm_regs.h` carries the same value. Multi-plane reads with offsets per plane are built and pass their tests and target runs in this tree, but their sign-off is not closed and a proof found a fault of the group slots that can misplace a late member after a group step ends early, so they are not yet part of a release and `PLANE_CFG.independent` should stay clear (see Known issues).

## Block diagram

```
              s_req                  s_erase                      m_cpl
                |                       |                           ^
                v                       v                           |
        +---------------+  lookup   +---------------+        +-------------+
        | intake, ctx   |---------->| history cache |<-------| completion  |--> health monitor
        | deadline sweep|           | (tags, data,  | update |   queue     |    (refresh flags,
        +---------------+           |  generations) |        +-------------+     event queue)
           |   |  aborts, timers    +---------------+               ^
           |   v                       | first step                 |
           | +---------------+         v                            |
           | | retry policy  |  steps  +---------------+            |
           | | event pipeline|-------->| die scheduler |            |
           | |  and ladder   |<--------| and offset    |<-- s_opst  |
           | +---------------+  done   | tracker       |            |
           |   ^  ^   ^   ^  |         +---------------+            |
           |   |  |   |   |  +------------------------------------ completions
           |   |  |   |   |  probes, records    | op requests
           |   |  |   |   +--> valley tracker   v
           |   |  |   |        +---------------+
           |   |  |   |        | command       |---> m_op
           |   |  |   |        | builder       |
           |   |  |   |        +---------------+
           |   |  |   +-- soft path <-- s_sense, --> m_llr
           |   |  |        (slots, combiner, LLR readout, refinement)
           |   |  +----- XOR recovery (stripe engines, member reads)
           |   |               \        /
           |   |             AXI4 master ---> m_axi
           | +---------------+
           | | decoder       |<-- s_hdec, s_sdec
           | | arbiter       |
           | +---------------+
           v
        +---------------+
        | registers,    |<--> APB4, irq
        | table banks,  |<--- health event queue reads, counters
        | time base     |---> usec_count, table copies to every unit
        +---------------+
```

## Features

- Job intake of one request per cycle, with duplicate-tag and bad-request drops, 256 read contexts (plus 16 for XOR member reads), per-job deadlines and exactly one completion per accepted read.
- History cache of 8,192 entries (1,024 sets of 8 ways) keyed on die, block and wordline zone, with one lookup and one update per cycle, per-page-type merges, true LRU, parity and erase invalidation.
- Wordline interpolation (`INTERP_CFG`, `WL_LAST`): each lookup also reads the entry of the adjacent zone on the read's side, and when both entries are confident enough, the first read moves from the zone's offsets toward the neighbour's by the read's distance from the zone centre, in sixteenths. With `INTERP_CFG.edge`, a read with no zone to pair with on its side (the outer halves of zones 0 and 3, or beside an empty zone) extrapolates away from the zone on its other side. A pass on that read confirms the zone's own offsets, so the neighbour never drifts into the entry. The request-to-first-op path keeps its length.
- Temperature compensation (`TEMP_CFG`, `DIE_TEMP`): firmware writes each die's temperature and loads a signed coefficient per level into each table bank. A request samples its die's temperature, and its first read (hit or miss) and its read at the defaults after a failed hit add the term `round(k * (T_die - T_ref) / 64)`, saturated to 7 bits. Cache entries are 8-bit offsets at `T_ref`, and a recovery stores its offsets less the term, so an entry learned on a cold die serves a read on a hot one. The request-to-first-op path keeps its length.
- Clamp of predicted reads: every first read, of a hit or a miss, and the read at the defaults after a failed hit are clamped to the legal ranges of the job's table bank. Such a prediction clamp counts in its own counter and raises no event, interrupt or completion clamp bit, which stay for table values.
- Multi-plane reads (`s_req_tlast`, `PLANE_CFG`): with `PLANE_CFG.independent` set, the reads of one page on up to four planes that arrive as one `s_req` packet form a group in one of 128 group slots. The group takes its die at its first member, sets each member's plane to that member's own offsets, and reads every plane in one multi-plane operation (PLANE_READ ops and a READ), followed by one DATA_OUT per member. A read that does not fit its packet's group is taken singly and counted. Offsets are tracked per die and plane, and RESTORE runs per plane. With the bit clear the block behaves as release 1.3 and ignores `s_req_tlast`.
- Die offset tracker and die scheduler: host and background queues per die, first-op priority with an aging bound (first ops of history hits ahead of those of misses, each in request order), one op per die at a time, SET_OFFSETS only when the die does not hold the step's offsets, op timers, out-of-service handling of a stuck die, and die-invalidate taint.
- Command builder that expands firmware templates into one- and two-beat `m_op` descriptors.
- Retry ladder: cached offsets, defaults after a failed hit, the page type's table steps up to the step budget, valley search, soft read, XOR recovery, then UNCORRECTABLE. A pass at the defaults or at a table step, and a pass during the search, go on to the search's estimate, which the cache update stores, so an entry holds the floor of the valley and not the edge of the offsets that decode. The ladder has clamping, syndrome-only decodes of the codewords that failed the first read and passed since, abort and deadline handling in every phase and cache updates only from successful, unaborted jobs of the current block generation.
- Valley tracker: per-job running minimum of the syndrome-weight metric along a per-page-type direction with fractional valley weights. While the metric is saturated (`VALLEY_SAT`), up to seven steering reads move toward a balanced ones count, first by a set jump and then by secant steps kept inside the bracket and limited to a largest jump before any division. After a ladder saturated at every step, steering starts at the last table step, where the running minimum restarts. Then three to five probes around the running minimum, on the side of the lower flanking metric, and a fixed-point parabola fit on a shared iterative divider, with fallback and clamping. Steps without a metric take no part in steering or the fit.
- Soft path (`SOFT_EN`): 8 codeword slots granted all or none from a wait list, a read-modify-write combiner that takes one 256-bit sense beat per cycle, 3-bit bins, LLR readout through 4-bit tables of the job's bank and page type, and table refinement from read-back data after a trusted soft pass, one read beat per cycle, jobs in the order of their refinement requests. A soft step whose sense packets never arrive ends after one decode timeout and a drain that outlasts every readout already started, and an abort, a deadline, an op error or an op timeout lets a soft step end in the same way, so no soft decode can write a buffer after its job has moved on. A soft step met by a die-invalidate gives up its slots, drains where needed, asks for slots again and is repeated at the same offsets. The first packet of a grant writes the slot's bins, each sense index is taken once per grant, and a repeated or out-of-range index fails the codeword's slot.
- XOR recovery (`XOR_EN`): two stripe engines, member reads in reserved contexts that run to their job's own deadline, accumulation over AXI4 with 4 KiB-safe bursts and read-after-write ordering, and error, abort and deadline draining.
- Decoder arbiter for hard and soft results, with erased and program-interrupted detection, the trust threshold and stale-result drops.
- Health monitor with refresh flags at read-count and confidence thresholds, a repeat filter and a 64-entry event queue read over APB. A cache parity event names the die, block and zone that found it, and a corrupt-status event sets a die-unknown bit.
- APB4 registers with ID and `VERSION` registers, the zone boundaries with `WL_LAST` and `INTERP_CFG`, `TEMP_CFG` and the 128 bytes of `DIE_TEMP`, `PLANE_CFG`, shadowed table banks with the temperature coefficients and the PLANE_READ template, bank commit, 29 counters (AXI errors of XOR recovery and of refinement together, member lookups counted apart from host hits and misses, prediction clamps apart from table clamps, multi-plane operations and reads of packets taken singly), 12 interrupt sources and a level interrupt, and a C register header in `sw/include/rrm_regs.h`.

## Builds

| build | parameters | holds |
|---|---|---|
| default | `SOFT_EN=1 XOR_EN=1` | every unit |
| lean | `SOFT_EN=0 XOR_EN=0` | no soft path, no XOR recovery and no AXI master. `s_sense`, `s_sdec` and every `m_axi` ready and valid are held low, `m_llr` is idle, and the ladder ends after valley search |

Both builds are linted, elaborated and run through their own top-level suites in CI.

## Using it

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit tests, harness tests and the top-level suites of both builds, self-checking |
| `make elab` | elaboration check of both builds: no latch, combinational loop, undriven or multiply driven net |
| `make mutants` | planted faults from `dv/mutants/table.tsv`, each applied to a copy of `rtl/` and run against its test |
| `make formal` | SymbiYosys proofs at reduced sizes of the FIFO and skid wrappers, the context table, the tracker and scheduler, the soft slots and XOR recovery (see Formal proofs). It needs sby, Yosys with its slang front end, yosys-abc, yosys-smtbmc and yices-smt2 |
| `make coverage` | line, branch and cover-point coverage of `rtl/` over the unit tests and both top-level suites, with Verilator's own build of the same harness (see `dv/coverage/README.rst`) |
| `make measure` | full-size latency, throughput, soft ingress, recovery, valley accuracy and warm-cache runs (outside CI) |
| `make synth` | synthesis of the full design on ASAP7 at 3.125 ns (outside CI) |
| `make pnr` | sign-off of every unit: synthesis, layout at the slow and fast corners, equivalence of the routed netlist with its RTL, and a check of the flow's reports (outside CI, see Layout) |
| `make gls` | the synthesized top at a reduced size runs top-level tests of the harness, and a four-state run from unknown values checks that every control output is known after reset (outside CI) |
| `make synth-unit-<unit>`, `make pnr-unit-<unit>`, `make pnr-units` | synthesis and layout of one unit, or layout of every unit, on ASAP7 (outside CI, see Layout) |
| `make equiv-synth-<unit>` | equivalence of one unit's synthesized netlist with its RTL, with the RTL's unknown values checked (outside CI) |
| `make model` | Murphi models of the die-op protocol (outside CI, needs the Debian package `rumur`) |

CI runs `.ci/run`, which installs g++, make, Python, Yosys, Verilator and ccache from Debian's packages where they are missing, and stops with a message where slang, SymbiYosys, yosys-smtbmc, yices-smt2 or eqy is missing (none of them has a Debian package, so the machine must provide them, as it must the team's tools). It then runs `make formal` in the background beside `make -k ci-checks`, which is `make lint test elab coverage` in one make so that the coverage models build while the tests run, and then `make mutants`. It fails when any of the three fails and names each one that did. The simulator's C++ builds go through ccache, which lets every planted fault reuse the objects of the unchanged harness. Tests that the known-issues list names run in CI and report `KNOWN FAIL` without failing the run.

The commands of the team's simulator, synthesis, router and equivalence tools are kept in `tools/`, whose `README.rst` gives their versions and the step each one runs.

## Documents

| document | file | contents |
|---|---|---|
| Interface specification | `doc/interface.rst` | ports, registers, tables, ordering and reset, the specification that the tests are written from |
| Microarchitecture | `doc/architecture.rst` | units and the channels between them |
| Test plan | `doc/test_plan.rst` | harness models, target measurements and cover points |
| Design review | `doc/design_review.rst` | review findings and the tests that cover them |
| Protocol model | `doc/protocol_model.rst` | the Murphi models of the die-op protocol and what they leave out |
| Layout | `doc/layout.rst` | the sign-off flow and the figures of each unit |
| Formal proofs | `doc/formal.rst` | the formal proofs, their sizes and depths |
| Known issues | `doc/known_issues.rst` | targets missed, tests failing and weaknesses |

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| request to first op on a history hit, idle die, background ops on other dies | 10 cycles or fewer | at most 9 cycles, mean 8.53, over 150 reads | `make test` (test `latency`) |
| the same, full-size codewords | 10 cycles or fewer | at most 9 cycles, mean 8.46, over 1,008 hits | `make measure` (`latency_full`) |
| the same, on hits whose first read is interpolated | 10 cycles or fewer | at most 9 cycles in both builds (means 8.56 and 8.60), over 100 interpolated hits each | `make test` (test `interp_latency`) |
| the same, on hits whose first read is extrapolated, most of them clamped | 10 cycles or fewer | at most 9 cycles in both builds (mean 8.56 with 95 of 100 clamped, and 8.56 with 88 of 100 clamped), over 100 extrapolated hits each | `make test` (test `edge_latency`) |
| the same, on hits whose first read carries a non-zero temperature term, most of them clamped | 10 cycles or fewer | at most 9 cycles in both builds (mean 8.61 with 64 of 100 clamped, and 8.60 with 90 of 100 clamped), over 100 compensated hits each | `make test` (test `temp_latency`) |
| the same, a hit sent right after six reads to six other idle dies, `s_req` busy every cycle over 32 rounds | 10 cycles or fewer | at most 9 cycles with six background misses ahead (means 8.00 to 8.03, four seeds of each build and two with the other dies below the hit's), and at most 10 when about half of the other reads are host hits (means 8.06 to 8.22). Before hits went ahead of misses the same runs gave 13 to 17 cycles | `make test` (tests `latency_behind_first`, `latency_behind_first_low`, `latency_behind_host`, `latency_behind_host_low`) |
| requests accepted while all 128 dies are busy | one per cycle | 128 reads in 128 cycles, no refused cycle | `make test` (test `throughput`) |
| request to first op of a multi-plane read, counted from the handshake of the read that closes its group, history hits on an idle die, single reads to other dies between the packets | 10 cycles or fewer | at most 9 cycles, mean 8.76 and 8.74 over 100 groups each (two seeds), with the single reads at most 9 | `make test` (test `plane_latency`) |
| the same, full-size codewords | 10 cycles or fewer | at most 9 cycles, mean 8.69, over 1,000 groups of four, with 1,000 single reads at most 9 | `make measure` (`plane_latency_full`) |
| requests accepted while all 128 dies are busy, as packets of two to four reads | one per cycle | 128 reads in groups of two or more taken in 128 cycles, no refused cycle, in each of three runs | `make test` (test `plane_throughput`, two seeds) and `make measure` (`plane_throughput`) |
| first-read decode rate on already-recovered zones with four-plane group reads, the test plan's per-plane retention shift and `PLANE_CFG.independent` set | 90% or more | 99.4%, 100.0% and 98.7% at settings 1, 3 and 5, 1,024 reads each, every one in a group of four. For information, the same reads in die-wide mode, taken singly with one set of offsets per die, give 99.9%, 100.0% and 98.0% (`warm_cache_planes_wide`). Per read, per-plane mode sends 0.28, 0.25 and 0.41 READ and 0.75 PLANE_READ ops and keeps the die busy 55.8, 54.1 and 67.8 cycles, against 1.01, 1.00 and 1.24 READ ops and 90.3, 93.1 and 113.2 cycles in die-wide mode. The short run in `make test` gives 100.0%, 100.0% and 98.6% of 72 reads | `make measure` (`warm_cache_planes`, lean build) |
| codewords failing at default offsets recovered within 8 table steps plus valley search | 99.5% or more | 100%, 100% and 100% at the test plan's retention settings 1, 3 and 5 (837, 1,024 and 1,024 codewords), and 100% at every setting on seeds 2 and 3, for information. Miscorrections are counted as failures, at 320 cycles per microsecond with the full legal range of -64 to +63. Of the 726 searches of seed 1, 710 began on a pass at a table step. The short run in `make test` (`recovery_short`, 64 codewords) loses one codeword and is a known failure (see Known issues) | `make measure` (`recovery`, lean build) |
| valley estimate within 2 DAC steps of the minimum-error offset | 95% of cases | 7,592 of 7,599 levels (99.9%) over 1,967 searches, every search read to its estimate, the test plan's case. Of these, 1,428 searches had every codeword passed before the estimate (5,449 of 5,449 levels within 2 steps). For information, the run with the decoders left as they are (`valley_first_pass`) lands 7,596 of 7,599 levels over the same 1,967 searches | `make measure` (`valley_accuracy`, lean build) |
| first-read decode rate on already-recovered zones (warm cache), every read to every recovered zone, all page types, four-codeword reads included | 90% or more | 99.0%, 100.0% and 98.4% at settings 1, 3 and 5, 1,024 reads each. The short run in `make test` gives 100.0%, 100.0% and 95.8% of 72 reads | `make measure` (`warm_cache`, lean build) |
| the same with the test plan's within-zone wordline profile, interpolation and edge extrapolation enabled | 90% or more | 98.8%, 100.0% and 94.7% at settings 1, 3 and 5, 1,024 reads each. At setting 5, 20 of the reads are of a page type whose warming read wrote no entry, and 827 of the 848 reads whose first read moved off the zone's entry decode on it. Seeds 2 and 3 give 96.3% and 93.6% at setting 5, for information. With both off the same run gives 97.9%, 99.9% and 90.1%, for information (`warm_cache_profile_flat`). With every teaching read at a random wordline of its zone instead of the centre, for information: 99.1%, 99.6% and 90.9% with both on (`warm_cache_profile_spread`), against 99.0%, 98.3% and 87.3% with both off (`warm_cache_profile_spread_flat`). The short run in `make test` gives 100.0%, 100.0% and 98.6% of 72 reads | `make measure` (`warm_cache_profile`, lean build) |
| the same across a change of die temperature (warmed at 10 °C and measured at 70 °C, or the reverse, on alternate dies, with the test plan's temperature effect), temperature compensation enabled | 90% or more | 98.8%, 100.0% and 97.3% at settings 1, 3 and 5, 1,024 reads each. With compensation disabled and the cache warmed with it disabled, the same run gives 68.4%, 66.7% and 53.5%, for information (`warm_cache_temp_flat`). The short run in `make test` gives 100.0%, 100.0% and 98.6% of 72 reads | `make measure` (`warm_cache_temp`, lean build) |
| soft sense ingress with 8 soft jobs in flight, `m_llr` drained at full rate | 95% of the 256-bit rate | 99.96% over 257,842 beats | `make measure` (`soft_ingress_full`) |
| synthesis of the full design, ASAP7 slow corner, 3.125 ns | setup met | 1,148,248 cells with 862 register-file macros, met by 101.8 ps by the tool's layout estimate, and missed by 769.3 ps with the wide nets left unbuffered, in the scheduler, from a group step's arrival register into the per-plane tracker (see Known issues) | `make synth` |
| sign-off of each unit on its own: layout at the slow and fast corners, routed netlist equal to its RTL | setup and hold met, no DRC fault or unrouted net, every proof closed | missed for one unit. `make pnr` from a clean clone of the final tree laid out all 13 units at full size, one after another, from the one configuration and constraint file. Every unit met setup and hold at both corners at the 3,125 ps clock with every port delay set, with no DRC violation and no unrouted net, and 12 routed netlists were proved equal to their RTL. The scheduler (803,530 cells) meets setup by 97.0 ps at the slow corner, the smallest margin of the block, but the proof of its routed netlist gave no answer within its 1,800 s, so `make pnr` fails (see Known issues and Layout). The whole block is not laid out as one | `make pnr` |
| gate-level simulation of the synthesized top at a reduced size (16 dies, 128 contexts, 128 cache sets) | passes a top-level test, every control output known after reset from unknown values | 620,628 cells with 424 macros on the final RTL. `main_path` and `quiet` pass, and 17 of 17 control outputs are known from the first reset cycle on. The packet test `plane_groups` was left out of this run (`GATE_TESTS`), because it had not finished after about an hour at gate level on an earlier RTL (see Known issues) | `make gls` |
| line and branch coverage of `rtl/`, both builds merged, and the test plan's cover points | 90% of lines and of branches, every cover point hit | 99.93% of lines (4,566 of 4,569) and 99.48% of branches (1,724 of 1,733), counted from the end of each model's first reset, with 3 points excluded for their reasons and 44 points that Verilator counts only at time zero left out, every unit above 90%, and 202 of 202 cover properties hit. The test plan's point `steer_pass` is counted by the reference model and required by `valley_steering`. Two planned points of multi-plane reads have no cover property yet (see Known issues) | `make coverage` |
| formal proofs at reduced sizes | every proof closed | 14 proofs pass, 8 of them full and 6 bounded at the depth stated for each, and 3 cover runs reach their situations. No known failure. The scheduler's proofs run with the group ports tied off, so they cover single reads only (see Known issues). The slowest, `sched_levels`, took 199 s and `jobs_prove` 116 s of their 300 s limit in `.ci/run` (see Formal proofs and Known issues) | `make formal` |
| planted faults (deliberate test bugs on copies of the RTL) | every fault killed, proved equivalent or waived, at most two waived | 153 rows: 131 killed, 10 proved equivalent, 2 waived with their reasons (`m36` and `m86`), and 10 whose lines are gone. `m163`, drawn in the lines of the scheduler's removal holding register, is killed by the scheduler checker. In the last `.ci/run` `m01` still named its old line number and counted as gone, and after that run it was moved to its line, which the holding register had moved down, and killed on its own (see Known issues) | `make mutants` |
| `.ci/run` from a clean clone with an empty HOME | 30 minutes or less on 8 cores, well inside CI's 120 minutes on 2 | missed: passed in 3,316 s on the 8-core development machine, with lint, tests, elaboration and coverage done at 1,948 s and formal at 200 s (`sched_levels` 199 s, `jobs_prove` 116 s). Its time on two CPUs was not measured. Release 1.3 took 967 s on the idle machine and 3,350 s pinned to two CPUs | `start=$(date +%s); env -i HOME=$(mktemp -d) PATH="$PATH" CI=true bash .ci/run; echo $(( $(date +%s) - start ))` in a fresh clone, with `taskset -c 6,7` before `env` for two CPUs |
| die-op protocol model, with two planes, a group of two and a single job on one die | no error | 4,904,860 states, no error, every cover point hit, 155 s on two threads. Every planted variant gives its counterexample (`make model-variants`) | `make model` |
| die-op issue pipeline model, with the group step | no error | 5,378,192 states, no error, 137 s on two threads | `make model` |

Every figure above was measured on the final RTL of this tree unless its row says otherwise. The last changes are the opening of the first step's decode expectation beside the lookup result, the repeat of a failed read at the valley estimate and the valley search after a pass at the defaults or a table step. Every `make measure` run ran on the final RTL in a process of its own (`build/top/Vrrm_top <test>:<seed>` or `build/top-lean/Vrrm_top --lean <test>:<seed>`), up to eight at a time while other work shared the machine. `latency_full` gives at most 9 cycles, mean 8.46, `throughput` and `plane_throughput` 128 reads in 128 cycles, `plane_latency_full` at most 9 cycles, mean 8.69, `soft_ingress_full` 99.96% and `table_recovery` 100%, 100% and 93.85% (for information), all as before. `make test`, `make coverage`, `make formal` and `make mutants` figures come from one `.ci/run` from a clean clone with an empty HOME (see the `.ci/run` row). The harness draws the read noise of each READ from a running count of READs, so every change of timing redraws it. The die-op protocol models were not run again, because these changes do not touch the protocol of one die. Target measurements run at 320 cycles per microsecond, the block's own clock, except `throughput` and `plane_throughput`, which reach no time limit and run at 32 like the fault tests (see Test plan).
