# Meldorf-RRM

Meldorf-RRM is a NAND read-recovery and read-retry manager for a 16-channel enterprise QLC SSD controller. It sits between the FTL read dispatcher, the channel sequencers and the LDPC decoders, gives every read its first offsets from an 8,192-entry history cache, and keeps every read that fails decode until its data is recovered or reported uncorrectable. The RTL is Verilog-2005, the checkers are SystemVerilog, and the testbench is a C++ harness with a transaction-level reference model.

## Block diagram

```
              s_req                                               m_cpl
                |                                                   ^
                v                                                   |
        +---------------+  lookup   +---------------+        +-------------+
        | intake, ctx   |---------->| history cache |<-------| completion  |
        | deadline sweep|           | (tags, data,  | update |   queue     |
        +---------------+           |  generations) |        +-------------+
           |   |  aborts, timers    +---------------+               ^
           |   v                       | first step                 |
           | +---------------+         v                            |
           | | retry policy  |  steps  +---------------+            |
           | | event pipeline|-------->| die scheduler |            |
           | |  and ladder   |<--------| and offset    |<-- s_opst  |
           | +---------------+  done   | tracker       |            |
           |   ^     |                 +---------------+            |
           |   |     +------------------------------------ completions
           |   | results                  | op requests
           | +---------------+            v
           | | decoder       |     +---------------+
           | | arbiter       |     | command       |---> m_op
           | +---------------+     | builder       |
           |   ^       ^           +---------------+
           | s_hdec  s_sdec
           v
        +---------------+
        | registers,    |<--> APB4, irq
        | table banks   |
        +---------------+
```

## Features that work

- Job intake of one request per cycle, with duplicate-tag and bad-request drops, 256 read contexts, per-job deadlines and exactly one completion per accepted read.
- History cache of 8,192 entries (1,024 sets of 8 ways) keyed on die, block and wordline zone, with one lookup and one update per cycle, per-page-type merges, true LRU, parity and erase invalidation.
- Die offset tracker and die scheduler: host and background queues per die, first-op priority with an aging bound, one op per die at a time, SET_OFFSETS only when the die does not hold the step's offsets, op timers, out-of-service handling of a stuck die, and die-invalidate taint.
- Command builder that expands firmware templates (constants, address bytes, offsets and sense deltas in two's complement or sign and magnitude) into one- and two-beat `m_op` descriptors.
- Decoder arbiter with erased and program-interrupted detection, the trust threshold and stale-result drops.
- Retry policy: cached offsets, defaults after a failed hit, then the page type's table steps up to the step budget, with clamping, syndrome-only decodes of passed codewords, abort and deadline handling and cache updates only from successful, unaborted jobs of the current block generation.
- APB4 registers with shadowed table banks, bank commit, counters and a level interrupt, and a C register header in `sw/include/rrm_regs.h`.

The valley tracker, the soft path, XOR recovery and the health monitor are not built yet. Their ports are present and idle: `s_sense`, `s_sdec` and every `m_axi` ready and valid are held low and `m_llr` is idle, in every build. The ladder goes from the table steps to UNCORRECTABLE. `doc/known_issues.rst` lists these and every target not yet met or measured.

## Using it

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and on the build with `SOFT_EN=0 XOR_EN=0` |
| `make test` | unit tests and top-level tests, self-checking |
| `make elab` | elaboration check: no latch, combinational loop, undriven or multiply driven net |
| `make mutants` | planted faults from `dv/mutants/table.tsv`, each applied to a copy of `rtl/` and run against its test |
| `make measure` | full-size latency and throughput runs (outside CI) |
| `make synth` | synthesis of the full design on ASAP7 at 3.125 ns (outside CI) |
| `make model` | Murphi models of the die-op protocol (outside CI, needs the Debian package `rumur`) |

CI runs `.ci/run`, which installs its packages and then runs `make lint test elab` and `make mutants`.

The commands of the team's simulator, synthesis and equivalence tools are kept in `tools/` (see `tools/README.rst`).

## Documents

- `doc/interface.rst`: ports, registers, tables, ordering and reset, the specification that the tests are written from
- `doc/architecture.rst`: units and the channels between them
- `doc/test_plan.rst`: harness models, target measurements and cover points
- `doc/design_review.rst`: review findings and the tests that cover them
- `doc/known_issues.rst`: targets missed, tests failing and features not yet built

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| request to first op on a history hit, idle die, background ops on other dies | 10 cycles or fewer | at most 9 cycles, mean 8.5, over 150 hits | `make test-top` (test `latency`) |
| the same, full-size codewords | 10 cycles or fewer | at most 9 cycles, mean 8.5, over 1,000 hits | `make measure` (`latency_full`) |
| requests accepted while all 128 dies are busy | one per cycle | 128 reads in 128 cycles, no refused cycle | `make test-top` (test `throughput`) |
| synthesis of the full design, ASAP7 slow corner, 3.125 ns | setup met | 371,796 cells with 560 register-file macros, met by 30.4 ps by the tool's layout estimate. With the wide nets left unbuffered the worst path misses by 739 ps (see `doc/known_issues.rst`) | `make synth` |
| first-read decode rate on already-recovered zones (warm cache), one-codeword reads | 90% or more | 99.7%, 98.8% and 96.7% at the test plan's retention settings 1, 3 and 5, 640 reads in 64 zones each (caveats in `doc/known_issues.rst`) | `make measure` (`warm_cache`) |
| planted faults (deliberate test bugs on copies of the RTL) | every fault killed, proved equivalent or waived, at most two waived | 30 drawn: 26 killed, 2 proved equivalent, 2 waived with reasons | `make mutants` |
| die-op protocol model | no error | 3,706,276 states, no error, every cover point hit | `make model` |
| die-op issue pipeline model | no error | 2,316,798 states, no error | `make model` |

The recovery, valley-accuracy and soft-path targets are not measured yet, because they need units that are not built (`doc/known_issues.rst`).
