Layout
======

We lay the block out unit by unit on ASAP7. After synthesis of the whole design (``make synth``) the block has 1,148,248 cells with 862 register-file macros. The largest unit alone, the scheduler, has some 800,000 cells after layout and takes about 40 minutes of the 8-core development machine, so the whole block in one run is out of reach there. Each unit's netlist from synthesis goes through the OpenROAD flow scripts, with the router standing in for ``openroad``: floorplan, macro placement, tap cells and power grid, placement, clock tree, global route, detailed route, fill and a final extraction of parasitics. The units have not yet been put together into a floorplan of the top level.

Sign-off run
------------

``make pnr`` is the sign-off run. For every unit it runs synthesis (``make synth-unit-<unit>``), layout (``make pnr-unit-<unit>``) and the equivalence check of the routed netlist against the RTL (``make equiv-unit-<unit>``), all from the one configuration in ``syn/pnr`` and the one constraint file ``syn/rrm_top.sdc``. A unit that fails does not stop the others. At the end ``syn/pnr/check_signoff.py`` reads the reports of every unit and fails the run when

- a signal net with two or more pins has no wire,
- the detailed route reports a DRC violation,
- setup or hold slack is negative at the slow (WC) or the fast (BC) corner, or the final report counts a setup or hold violation,
- the timing after route does not use exactly one clock, with a period of 3,125 ps and propagated through the clock tree,
- an input port other than the clock lacks a minimum or a maximum input delay, or an output port lacks a minimum or a maximum output delay,
- the timer finds an unconstrained endpoint,
- the equivalence proof did not close (a difference, no answer within the time allowed, a refused input or a tool that could not run),
- a report, one of its figures or a section of the final report is missing, or one of its lines cannot be read.

The check writes its table to ``<folder>/pnr/signoff.txt``. ``make pnr`` is not part of CI. Every step is rebuilt from what changed, so ``make pnr`` after an RTL change repeats synthesis, layout and equivalence of the units concerned and needs no attention. ``PNR_UNITS`` narrows the list, ``PNR_CORES`` sets the router's threads (3 by default), the equivalence check takes every core unless ``EQUIV_THREADS`` says otherwise, and ``make -j2 pnr`` works on two units at a time.

The flow's results, logs and reports go to ``<folder>/pnr/unit/<unit>/flow``, and the figures below to ``<folder>/pnr/unit/<unit>/summary.txt``, which ``make pnr-unit-<unit>`` prints.

.. list-table::
   :header-rows: 1

   * - figure
     - meaning
   * - ``die_area_um2``, ``core_area_um2``
     - die and core after the floorplan
   * - ``utilization_pct``
     - area of the logic cells and macros over the core area. Taps, fillers and decaps are left out.
   * - ``cells``, ``macros``
     - logic cells after the repairs of the flow (buffers and hold cells included), and register-file macros
   * - ``rows_without_taps``
     - row pieces that hold no tap cell
   * - ``hold_buffers``
     - buffers inserted by hold repair (instances named ``hold<n>``)
   * - ``setup_slack_WC_ps``, ``hold_slack_WC_ps``, ``setup_slack_BC_ps``, ``hold_slack_BC_ps``
     - worst slack in ps after detailed route, with the extracted parasitics and the clock tree propagated, at the slow corner (WC) and the fast corner (BC)
   * - ``drc_count``
     - violations the detailed route left
   * - ``unrouted_nets``
     - signal nets with two or more pins and no wire
   * - ``wire_length_um``
     - routed signal and clock wire
   * - ``clocks``, ``clock_period_ps``, ``ideal_clocks``
     - clocks of the timing after route, the shortest period among them in ps, and the clocks not propagated
   * - ``inputs_without_min_delay``, ``inputs_without_max_delay``, ``outputs_without_min_delay``, ``outputs_without_max_delay``
     - ports lacking a minimum or a maximum delay on the rising or the falling edge. The clock input is not counted. The constraints are read as the timer held them after route, and are kept in the flow's reports as ``6_figures.sdc``.
   * - ``unconstrained_endpoints``
     - endpoints that the timer's setup check reports as unconstrained
   * - ``wall_time_s``
     - wall time of the layout, synthesis not included

A step of the flow that fails fails the target, and so does a figure that the reports lack or that is not a number. The final extraction refuses a layout with shorts, so a unit whose route leaves shorts gets no summary at all.

Settings
--------

Settings shared by every unit are in ``syn/pnr/common.mk``, and each unit's floorplan in ``syn/pnr/<unit>/config.mk``. ``syn/pnr/figures.tcl`` runs after the flow's final report and writes the figures.

- The constraints are those of synthesis (``syn/rrm_top.sdc``): a 3.125 ns clock, and 30% of the period at each data port for the logic outside the unit (5% for hold). The port delays are discussed below.
- Two corners are timed and repaired: WC (slow cells, 0.63 V, 100 C) and BC (fast cells, 0.77 V, 25 C). The register-file macro has a single timing view, so both corners read the same one, and its own timing does not change with the corner.
- Macros are placed by the flow's macro placer, with a halo of 12 um at the sides and 4 um at the top and bottom. Rows stop 5 um short of each macro.
- After macro placement, ``syn/pnr/macro_pin_access.tcl`` lays an M5 obstruction 0.06 um wide over the pin edge of every register-file macro, inside the macro. The macro's M4 pins are 0.024 um squares, 0.024 um in front of the ends of its own M4 supply rails. Without the obstruction, the router dropped the M4-to-M5 via inside a pin wherever an M5 track crossed it, the via's M4 landing came too close to the rails, and the route left hundreds of spacing faults and shorts along whole pin edges (49 on the command builder, 3,616 on the valley tracker, and 9,296 on the soft path when its route was stopped after 10 minutes). Whether a macro was hit depended on where the placer put it. With the obstruction the vias move just outside the macro. Neither wider halos (20 um, 448 faults on the command builder) nor routing up to M9 (1,861 on the valley tracker after seven iterations) cured it.
- The power grid is the platform's own: M1 and M2 rails in the rows, M5 and M6 straps at a pitch of 5.4 um, and each macro's M4 supply rails joined to the M5 straps.
- Routing uses M2 to M7.
- Utilization is set per unit. Units dominated by macros need a low figure, because the macros with their halos take most of the core. The timebase and AXI units have a fixed die, since the power grid (timebase) or the pins (AXI, 1,980 port bits on 690 um^2 of cells) set their size.

Port delays and the clock tree
------------------------------

Every port is taken to face a register of the same clock outside the unit. At the top level that register is clocked from the same tree as the unit's own registers, so its clock arrives with about the same insertion delay, which is 0.45 to 1 ns in the units with macros. The port delays were first given from the ideal edge at the clock port. After the clock tree was built, an input's hold check then compared data launched 5% of the period after the ideal edge with registers clocked up to 1 ns later, and hold repair padded the input paths with the whole insertion delay. These hold buffers then lay on setup paths, where they took 309 ps of the scheduler's tightest path.

The constraint file now gives each port delay a second time, counted from the clock's arrival at one flip-flop of the design (``set_input_delay`` and ``set_output_delay`` with ``-reference_pin``, the clock pin of the first flip-flop by name). Before the clock tree the two are the same, and synthesis, which has no clock tree, keeps the delays from the ideal edge. After the clock tree the outside register is clocked like the reference flip-flop, and hold repair at a port covers only the skew between it and the register the path reaches. The figures are unchanged: 30% of the period at most and 5% at least at a data port, 10% at most on the reset.

The register-file macros are not taken as the reference. In the first run with these constraints the history cache and the soft path took a macro's clock pin, which the clock tree reaches some 500 ps ahead of the flip-flops in the cache. Hold repair then still padded the cache's inputs by that skew, and one such path from ``upd_block[9]`` into the update queue missed hold by 4.5 ps at the slow corner after route.

Two things follow. The reference register is one leaf of the unit's tree, so a port path to a register clocked much later than it still needs hold buffers. And the top-level clock tree must deliver the clock to the registers on either side of a unit's ports within that skew, which the top-level floorplan has to confirm.

Equivalence
-----------

Each unit's routed netlist (``6_final.v``, with every buffer, hold cell and resized gate of the flow) is proved equal to its RTL, with the register-file macros compared at their pins and registers free to be merged or copied. The reference is written from the RTL by synthesis, and the inner stages of the unit's synthesis guide the search. An unknown value of the RTL must be matched whatever it holds, so the netlist may not take a value of its own where the RTL is unknown. ``make equiv-synth-<unit>`` runs the same proof on the unit's synthesized netlist without layout, which takes seconds to minutes. The equivalence checker and its settings are described in Tool settings, section Equivalence.

No read of the RTL passes the end of its array. The reference names none at the shipped sizes, at the reduced size of the gate-level run, or at 48 dies with 192 contexts. Where an array has fewer rows than its index can address, the read goes through a copy padded with zero rows up to the index range, or compares the index with the number of rows in place and reads zero above it.

.. list-table::
   :header-rows: 1

   * - array
     - read
   * - rows of the register-file wrapper, when their number is not a power of two (3 rows of 128 words for 272 contexts)
     - padded
   * - soft wait list of 272 entries (waiting bits, links, generations)
     - padded
   * - XOR wait list's waiting bits, when the context count is not a power of two
     - padded
   * - scheduler's per-die state, die tracker and queue heads and tails, when the die count is not a power of two
     - padded
   * - context table, intake, scheduler's pending bits and the valley tracker's valid bits (272 entries)
     - padded
   * - flop RAM and FIFO, unused single-port RAM, scheduler's context queues and bank bits, decoder arbiter's open bits, the policy's valid bits
     - index compared in place

The reference still marks unknown values at the compared reads and at the default arms of multiplexers that their register's enable never selects. The proof shows that none of them reaches a register or an output. Before the reads were padded, the nine units with such reads were proved only with these unknowns left free. With them checked, the proof of the command builder's synthesized netlist on that RTL ended without an answer after 1,110 s, and that of the job unit's routed netlist after 1,057 s.

A planted difference (one AND gate of a copy of the timebase's routed netlist changed to an OR) was reported as a difference, so the check can fail.

Results
-------

Removal holding register and sign-off of every unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr`` ran from a clean clone of the final tree on the 8-core development machine, while the top-level suites, a synthesis of the full design and one equivalence run shared it during its first hour. It laid out all 13 units at full size one after another and took 7,407 s. Every unit met setup and hold at both corners, with one clock of 3,125 ps, every port's minimum and maximum delays set, no unconstrained endpoint, no DRC violation and no unrouted net. Twelve routed netlists were proved equal to their RTL. The proof of the scheduler's routed netlist gave no answer within 1,800 s on 8 threads, so the run ends ``sign-off failed`` with that one fault (see Known issues). Every DRC count and unrouted-net count below is 0.

- Before this change the scheduler's layout missed setup by 112.6 ps at the slow corner, its only violation, on the path from the input ``result_ctx`` through the removal stage's queue lookups and its done logic to the output ``rm_ready``. An input-to-output path has 40% of the period for its logic. A removal that the stage cannot take at once now waits in a one-entry holding register, so ``rm_ready`` comes from a flop, and a removal enters the stage in the same cycle as before. The scheduler now meets setup by 97.0 ps.
- The scheduler synthesizes to 697,049 cells with 20 macros, 2.8 ps to spare on the synthesis estimate. Its layout has 803,530 cells on a die of 200,935 um^2, at 54.5% utilization.
- The flow's results of every unit were removed once these reports had been read.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - hold buffers
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - equivalence
     - layout wall time (s)
   * - ``rrm_timebase``
     - 199
     - 0
     - 1005.0
     - 91.4
     - 1619.5
     - 40.4
     - proved
     - 59
   * - ``rrm_regs``
     - 13,263
     - 0
     - 638.8
     - 77.5
     - 948.9
     - 35.5
     - proved
     - 58
   * - ``rrm_jobs``
     - 39,437
     - 1
     - 860.1
     - 62.0
     - 1095.5
     - 23.1
     - proved
     - 127
   * - ``rrm_hcache``
     - 107,601
     - 1,157
     - 301.0
     - 57.8
     - 1261.5
     - 14.5
     - proved
     - 911
   * - ``rrm_die_sched``
     - 803,530
     - 27
     - 97.0
     - 74.4
     - 761.9
     - 22.4
     - no answer
     - 2,468
   * - ``rrm_cmd_build``
     - 29,075
     - 0
     - 1144.5
     - 74.1
     - 1197.7
     - 33.7
     - proved
     - 87
   * - ``rrm_dec_arb``
     - 19,242
     - 0
     - 1063.8
     - 74.5
     - 1156.8
     - 33.8
     - proved
     - 73
   * - ``rrm_policy``
     - 60,202
     - 1,312
     - 992.7
     - 41.8
     - 1635.4
     - 19.7
     - proved
     - 227
   * - ``rrm_valley``
     - 53,929
     - 1,649
     - 814.2
     - 44.3
     - 1631.8
     - 17.7
     - proved
     - 208
   * - ``rrm_soft``
     - 115,778
     - 1,230
     - 916.8
     - 55.6
     - 1565.5
     - 19.0
     - proved
     - 531
   * - ``rrm_xor``
     - 114,945
     - 222
     - 925.9
     - 72.4
     - 1105.8
     - 22.2
     - proved
     - 212
   * - ``rrm_axi``
     - 6,501
     - 0
     - 1047.0
     - 81.3
     - 1147.1
     - 35.9
     - proved
     - 46
   * - ``rrm_health``
     - 30,218
     - 3
     - 965.7
     - 77.9
     - 1109.9
     - 21.0
     - proved
     - 80

Decode expectation, repeat at the estimate and search after a pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three changes touched three units. The decoder arbiter now opens the first step's decode expectation from the lookup result and keeps a second record for it. The policy lost its first-step queue, gained one state bit per job for the repeat at the valley estimate, and now sends a job on to the valley search after a pass at the defaults or a table step. The valley tracker lost the check of an estimate already read. We made no ECO. Each unit was synthesized, laid out at both corners and proved again from its RTL (``make -j2 pnr PNR_CORES=2 SIGNOFF_UNITS=dec_arb``, and ``PNR_CORES=3`` for ``valley`` and ``policy``), one unit per run while other jobs shared the machine, and each run passed its check (``sign-off passed``). Every routed netlist was proved equal to its RTL with the RTL's unknown values left free, and ``make equiv-synth-dec_arb``, ``make equiv-synth-valley`` and ``make equiv-synth-policy`` proved the synthesized netlists with the unknown values checked.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - hold buffers
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - DRC
     - unrouted nets
     - equivalence
     - layout wall time (s)
   * - ``rrm_dec_arb``
     - 19,242
     - 0
     - 1063.8
     - 74.5
     - 1156.8
     - 33.8
     - 0
     - 0
     - proved
     - 47
   * - ``rrm_valley``
     - 53,929
     - 1,649
     - 814.2
     - 44.3
     - 1631.8
     - 17.7
     - 0
     - 0
     - proved
     - 115
   * - ``rrm_policy``
     - 60,202
     - 1,312
     - 992.7
     - 41.8
     - 1635.4
     - 19.7
     - 0
     - 0
     - proved
     - 123

Synthesis gives the arbiter 18,464 cells (12,937 before), the second record being 4 rows of 272 in flops. The valley tracker synthesizes to 42,105 cells beside its 69 register-file macros. At the core utilization of 45% it had used before, the macros and their halos left rows for 5,662 um^2 against 6,298 um^2 of cells, so global placement stopped at 111% utilization in a first attempt. At 32% (``syn/pnr/valley/config.mk``) it placed and routed with a die of 81,882 um^2. The policy gives 60,202 cells after layout against 74,168 before, because the first-step queue left it. The flow's results of the three units were removed once these reports had been read. No ECO script or patch exists in the tree.

Soft-step, syndrome-mask, first-op and AXI error fixes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These fixes changed the policy (the soft step after an op error, an op timeout or a die-invalidate, the syndrome-only mask and the read count), the soft path (an ask that frees the asking job's slots, and the AXI error count of refinement), the register file (a second input of ``COUNTER 18``) and the scheduler (the order of first steps). The decoder arbiter did not change, but it is now synthesized, laid out and proved with its soft port (``SOFT_EN=1``), as the default build holds it. Synthesis and the equivalence check build every unit at its module defaults, which are the parameters of the default build. The arbiter of the lean build (``SOFT_EN=0``) is not signed off on its own, as no other unit is at the lean parameters.

``make -j2 pnr PNR_CORES=2 SIGNOFF_UNITS=<unit>`` ran on the final RTL of these units while other jobs shared the machine (``PNR_CORES=3`` for the policy and the soft path), and each run passed its check (``sign-off passed``). Every routed netlist was proved equal to its RTL with the RTL's unknown values left free. ``make equiv-synth-dec_arb``, ``make equiv-synth-regs`` and ``make equiv-synth-soft`` also proved the synthesized netlists with the unknown values checked. The checked run was not made for the policy.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - hold buffers
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - DRC
     - unrouted nets
     - equivalence
     - layout wall time (s)
   * - ``rrm_policy``
     - 74,168
     - 1,758
     - 1245.7
     - 45.9
     - 1775.7
     - 14.4
     - 0
     - 0
     - proved
     - 133
   * - ``rrm_soft``
     - 115,778
     - 1,230
     - 916.8
     - 55.6
     - 1565.5
     - 19.0
     - 0
     - 0
     - proved
     - 292
   * - ``rrm_regs``
     - 13,263
     - 0
     - 638.8
     - 77.5
     - 948.9
     - 35.5
     - 0
     - 0
     - proved
     - 38
   * - ``rrm_dec_arb``
     - 13,494
     - 0
     - 1052.1
     - 74.5
     - 1153.3
     - 33.7
     - 0
     - 0
     - proved
     - 37

The arbiter's slowest setup path after route at the slow corner runs from ``s_sdec_valid`` to ``s_sdec_ready`` through three gates and no register. Synthesis gives the arbiter 12,937 cells with the soft port and 12,883 without it.

The scheduler is not laid out. Its synthesis with the new order of first steps (``make synth-unit-die_sched``) gives 716,759 cells on the final RTL and misses setup by 148.4 ps on the synthesis estimate, on a path into the removal stage's ready (``rm_ready``) and not in the picker. Unbuffered, the worst path misses by 667.0 ps at the queue link registers fed by ``result_ctx``. With the first steps in arrival order alone, before hits went ahead of misses, the same run gave 709,919 cells and missed by 139.7 ps on the estimate and 328.0 ps unbuffered. The flow's results of the four units above were removed once these reports had been read.

Multi-plane reads
~~~~~~~~~~~~~~~~~

Multi-plane reads changed five units: the job unit (packets and group slots in intake), the history cache (the group fields carried to the result), the register file (``PLANE_CFG`` and two counters), the command builder (PLANE_READ and the RESTORE of one plane) and the scheduler. The policy was split into two modules and proved equal to its release 1.3 RTL (``make equiv-base-unit-policy``), so it keeps its release 1.3 layout. ``make -j2 pnr PNR_CORES=2 SIGNOFF_UNITS="jobs regs cmd_build hcache"`` ran on the RTL with multi-plane reads while other runs shared the machine, and passed its check (``sign-off passed``). Every one of the four met setup and hold at both corners with no DRC violation and no unrouted net, and every routed netlist was proved equal to its RTL, with the RTL's unknown values left free (the checked run, ``make equiv-synth-<unit>``, was not made).

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - hold buffers
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - DRC
     - unrouted nets
     - equivalence
     - layout wall time (s)
   * - ``rrm_jobs``
     - 39,437
     - 1
     - 860.1
     - 62.0
     - 1095.5
     - 23.1
     - 0
     - 0
     - proved
     - 124
   * - ``rrm_regs``
     - 13,214
     - 0
     - 633.2
     - 73.8
     - 954.6
     - 33.5
     - 0
     - 0
     - proved
     - 40
   * - ``rrm_cmd_build``
     - 29,075
     - 0
     - 1144.5
     - 74.1
     - 1197.7
     - 33.7
     - 0
     - 0
     - proved
     - 102
   * - ``rrm_hcache``
     - 107,601
     - 1,157
     - 301.0
     - 57.8
     - 1261.5
     - 14.5
     - 0
     - 0
     - proved
     - 963

The scheduler is not signed off. Its synthesis gives 700,951 cells with 20 macros and misses setup by 243.7 ps on the synthesis estimate. Its layout (``make build/equiv/unit/die_sched/result.txt PNR_CORES=3``) was stopped at clock-tree synthesis after about 50 minutes on the shared machine, so it has no figures. The flow's results of the other four were removed once these reports had been read.

Temperature compensation
~~~~~~~~~~~~~~~~~~~~~~~~

Release 1.3 changed four units: the register file, the job unit, the history cache and the policy. The valley tracker's level-map copy became the shared ``rrm_lmap``, which the cache now uses too, so the tracker's RTL changed by a module name and it was laid out again as well. ``make -j3 pnr SIGNOFF_UNITS="hcache regs jobs policy valley"`` ran on the RTL of release 1.3, ``VERSION`` included, while full synthesis and a planted-fault proof shared the machine, and passed its check (``sign-off passed``). Intake then changed once more, so that a read without a neighbour sends no multiples, and ``make -j2 pnr SIGNOFF_UNITS=jobs`` laid out and proved the job unit again on the final RTL, also with ``sign-off passed``. The table gives that run. Every unit met setup and hold at both corners with no DRC violation and no unrouted net, and every routed netlist was proved equal to its RTL with the RTL's unknown values checked.

The history cache keeps the core utilization of 22% (``syn/pnr/hcache/config.mk``) and routed at 22.8% with a die of 642,596 µm² (about 802 µm on a side). Its 8-bit levels add 15 bits to each data way, and the wider word still fits the 480 macros. Its smallest setup margin, 268.7 ps at the slow corner, is on the first-read stage, which now adds the temperature term. A first layout of the cache by its designer missed setup by 162 ps on 29 endpoints of the update pipeline, whose same-levels check and age compare had grown with the 8-bit levels. They now run for every way beside the way choice, which the equivalence checker proved equal to the version before. The register file grew from 7,093 to 12,899 cells with the 1 Kbit of ``DIE_TEMP`` in flops. The other eight units keep their figures from the runs below.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - hold buffers
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - DRC
     - unrouted nets
     - equivalence
     - layout wall time (s)
   * - ``rrm_hcache``
     - 109,434
     - 1,178
     - 268.7
     - 40.4
     - 1249.9
     - 19.8
     - 0
     - 0
     - proved
     - 497
   * - ``rrm_regs``
     - 12,899
     - 0
     - 658.8
     - 80.3
     - 966.3
     - 36.7
     - 0
     - 0
     - proved
     - 41
   * - ``rrm_jobs``
     - 35,489
     - 42
     - 856.8
     - 53.5
     - 1101.9
     - 22.2
     - 0
     - 0
     - proved
     - 69
   * - ``rrm_policy``
     - 74,415
     - 1,807
     - 1241.6
     - 43.3
     - 1738.6
     - 13.3
     - 0
     - 0
     - proved
     - 127
   * - ``rrm_valley``
     - 79,221
     - 704
     - 921.7
     - 40.6
     - 1596.0
     - 15.4
     - 0
     - 0
     - proved
     - 151

Edge extrapolation and the prediction clamp
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Release 1.2 changed four units: the register file, the job unit, the history cache and the policy. ``make -j2 pnr SIGNOFF_UNITS="hcache regs jobs policy" PNR_CORES=4`` ran on the RTL of release 1.2, ``VERSION`` included, while the top-level coverage run shared the machine, and passed its check (``sign-off passed``). Every unit met setup and hold at both corners with no DRC violation and no unrouted net, and every routed netlist was proved equal to its RTL with the RTL's unknown values checked.

The history cache did not route at first. At the core utilization of 25% that it had used before, the router left 795 violations, most over the data macros, because the new level-map copy and the first-read clamp add cells among them. At 22% (``syn/pnr/hcache/config.mk``) it routed, with a die of 637,628 µm² (about 799 µm on a side). The cache's smallest setup margin, 189.4 ps at the slow corner, is the smallest of the four. The other nine units keep their figures from the runs below.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - hold buffers
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - DRC
     - unrouted nets
     - equivalence
     - layout wall time (s)
   * - ``rrm_hcache``
     - 97,378
     - 1,990
     - 189.4
     - 62.0
     - 1245.3
     - 18.9
     - 0
     - 0
     - proved
     - 725
   * - ``rrm_regs``
     - 7,093
     - 0
     - 581.7
     - 80.2
     - 933.9
     - 36.5
     - 0
     - 0
     - proved
     - 36
   * - ``rrm_jobs``
     - 33,633
     - 87
     - 952.9
     - 54.6
     - 1127.6
     - 19.3
     - 0
     - 0
     - proved
     - 69
   * - ``rrm_policy``
     - 70,519
     - 1,049
     - 1368.7
     - 48.5
     - 1777.8
     - 19.6
     - 0
     - 0
     - proved
     - 137

Wordline interpolation
~~~~~~~~~~~~~~~~~~~~~~

Release 1.1 changed six units: the register file, the job unit, the history cache, the scheduler, the policy and the health monitor. ``make -j6 pnr`` with ``SIGNOFF_UNITS`` naming these six and ``PNR_CORES=2`` ran on the RTL with wordline interpolation, while the top-level suites and the measurements shared the machine, and passed its check (``sign-off passed``). The register file was laid out and proved once more after the ``VERSION`` register moved to 1.1 (``make equiv-unit-regs``), and the check then read all six units again. The other five units' RTL did not change after their run. Every unit met setup and hold at both corners with no DRC violation and no unrouted net, and every routed netlist was proved equal to its RTL with the RTL's unknown values checked. The seven units that the change left alone keep their figures from the release 1.0 run below.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - hold buffers
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - DRC
     - unrouted nets
     - equivalence
     - layout wall time (s)
   * - ``rrm_regs``
     - 7,304
     - 0
     - 604.0
     - 82.4
     - 944.4
     - 37.3
     - 0
     - 0
     - proved
     - 156
   * - ``rrm_health``
     - 30,218
     - 3
     - 965.7
     - 77.9
     - 1109.9
     - 21.0
     - 0
     - 0
     - proved
     - 364
   * - ``rrm_jobs``
     - 33,533
     - 64
     - 945.4
     - 57.7
     - 1130.8
     - 21.6
     - 0
     - 0
     - proved
     - 458
   * - ``rrm_policy``
     - 70,765
     - 1,170
     - 1332.5
     - 41.8
     - 1772.6
     - 20.7
     - 0
     - 0
     - proved
     - 884
   * - ``rrm_die_sched``
     - 268,170
     - 9
     - 245.9
     - 74.8
     - 751.3
     - 9.9
     - 0
     - 0
     - proved
     - 1,747
   * - ``rrm_hcache``
     - 96,271
     - 3,124
     - 357.7
     - 46.0
     - 1376.5
     - 21.2
     - 0
     - 0
     - proved
     - 2,105

The smallest setup margin of the six is 245.9 ps in the scheduler at the slow corner, and the smallest hold margin 9.9 ps in the scheduler at the fast corner. The history cache keeps its 480 macros, because splitting copy A into halves of 512 sets tiles into as many 128-row macros as before. The scheduler gains 6 macros for its first-read offsets, and the policy's first-read offsets map to macros as well. The flow's results were removed once these reports had been read.

Final RTL of release 1.0
~~~~~~~~~~~~~~~~~~~~~~~~

``make -j4 pnr`` ran on the final RTL of release 1.0, while the other release runs shared the machine, and passed its check (``sign-off passed``). Every unit met setup and hold at both corners with no DRC violation and no unrouted net, and every routed netlist was proved equal to its RTL with the RTL's unknown values checked. The smallest setup margin is 254.6 ps in the history cache at the slow corner, and the smallest hold margin 8.1 ps in the soft path at the fast corner. The table is the check's own (``<folder>/pnr/signoff.txt``). The register file and the job unit changed for the release (the ``VERSION`` register, the drain span and the tag range). The other units gave the same figures as the run before those changes, apart from the wall times.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - hold buffers
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - DRC
     - unrouted nets
     - equivalence
     - layout wall time (s)
   * - ``rrm_timebase``
     - 199
     - 0
     - 1005.0
     - 91.4
     - 1619.5
     - 40.4
     - 0
     - 0
     - proved
     - 67
   * - ``rrm_regs``
     - 7,229
     - 0
     - 640.0
     - 81.4
     - 961.5
     - 37.0
     - 0
     - 0
     - proved
     - 85
   * - ``rrm_jobs``
     - 31,205
     - 56
     - 889.4
     - 71.5
     - 1108.4
     - 16.7
     - 0
     - 0
     - proved
     - 281
   * - ``rrm_hcache``
     - 96,369
     - 4,189
     - 254.6
     - 30.1
     - 1234.0
     - 23.1
     - 0
     - 0
     - proved
     - 1549
   * - ``rrm_die_sched``
     - 268,672
     - 9
     - 301.5
     - 73.5
     - 782.4
     - 25.0
     - 0
     - 0
     - proved
     - 1217
   * - ``rrm_cmd_build``
     - 26,871
     - 0
     - 1139.5
     - 75.0
     - 1195.0
     - 34.0
     - 0
     - 0
     - proved
     - 281
   * - ``rrm_dec_arb``
     - 13,349
     - 0
     - 1153.6
     - 74.3
     - 1202.0
     - 33.8
     - 0
     - 0
     - proved
     - 151
   * - ``rrm_policy``
     - 68,364
     - 205
     - 1325.4
     - 45.4
     - 1780.0
     - 15.3
     - 0
     - 0
     - proved
     - 311
   * - ``rrm_valley``
     - 79,221
     - 704
     - 921.7
     - 40.6
     - 1596.0
     - 15.4
     - 0
     - 0
     - proved
     - 518
   * - ``rrm_soft``
     - 116,112
     - 1,502
     - 907.1
     - 59.4
     - 1575.1
     - 8.1
     - 0
     - 0
     - proved
     - 735
   * - ``rrm_xor``
     - 114,945
     - 222
     - 925.9
     - 72.4
     - 1105.8
     - 22.2
     - 0
     - 0
     - proved
     - 316
   * - ``rrm_axi``
     - 6,501
     - 0
     - 1047.0
     - 81.3
     - 1147.1
     - 35.9
     - 0
     - 0
     - proved
     - 75
   * - ``rrm_health``
     - 26,312
     - 0
     - 1073.4
     - 75.6
     - 1164.7
     - 14.9
     - 0
     - 0
     - proved
     - 114

Earlier runs
~~~~~~~~~~~~

Every figure below comes from ``make -j2 pnr PNR_CORES=2`` on the development machine while other jobs shared it, so the wall times are only a guide. The run was made on the RTL before the valley search with steering, the soft slot checks, the parity event keys, the member deadlines, the scheduler and job-unit timing changes and the die-release fix. The sign-off run above repeats ``make pnr`` on the final RTL, which holds them. The port delays of the previous section apply. The scheduler and the policy were laid out in the first run with these delays, where their reference was already a flip-flop, and the other units in a second run after the macros were left out of the reference. The scheduler's proof was run once outside make, with the same job and inputs, while the other layouts took the machine. Hold buffers before are those of the same flow with the port delays given from the ideal edge (for the history cache counted after global route, where hold repair ends). Counts marked * come from an earlier RTL (before the round-robin search module). Cells are counted after the repairs of the flow, so they exceed the counts of synthesis by the buffers and hold cells added. The decoder arbiter was built without the soft path (``SOFT_EN=0``) in these runs and in the release 1.0 run above. Its layout with the soft path is given under Soft-step, syndrome-mask, first-op and AXI error fixes.

The valley tracker's row is newer. It comes from ``make synth-unit-valley``, ``make pnr-unit-valley`` (router threads 3) and ``make equiv-unit-valley`` on the RTL with the steering search and its start at the last table step, run alone on the shared machine. Its hold buffers with the port delays from the ideal edge were not counted again. Its proof takes the RTL's unknown values as don't care, because synthesis finds a read past the end of a row array in the register-file wrapper (``rrm_ram_1r1w_macro``), which the RTL before this change has too. The slowest setup path is in the fit engine, from its first action register to the scaled vertex, and the smallest hold margin is on the write of a stage-4 action into the action queue's macro.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - macros
     - hold buffers before
     - hold buffers after
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - DRC
     - unrouted nets
     - equivalence
     - layout wall time (s)
     - target
   * - ``rrm_timebase``
     - 199
     - 0
     - 0
     - 0
     - 1005.0
     - 91.4
     - 1619.5
     - 40.4
     - 0
     - 0
     - proved (1 s)
     - 52
     - ``make pnr-unit-timebase``
   * - ``rrm_regs``
     - 6,448
     - 0
     - 14
     - 0
     - 609.4
     - 88.8
     - 938.5
     - 41.4
     - 0
     - 0
     - proved with RTL unknowns free (7 s), on the RTL of this run. Proved again below
     - 64
     - ``make pnr-unit-regs``
   * - ``rrm_axi``
     - 6,501
     - 0
     - 71
     - 0
     - 1047.0
     - 81.3
     - 1147.1
     - 35.9
     - 0
     - 0
     - proved (4 s)
     - 61
     - ``make pnr-unit-axi``
   * - ``rrm_dec_arb``
     - 13,349
     - 0
     - 98
     - 0
     - 1153.6
     - 74.3
     - 1202.0
     - 33.8
     - 0
     - 0
     - proved with RTL unknowns free (7 s), on the RTL of this run. Proved again below
     - 72
     - ``make pnr-unit-dec_arb``
   * - ``rrm_health``
     - 18,926
     - 6
     - 437
     - 0
     - 1096.6
     - 69.7
     - 1178.3
     - 17.7
     - 0
     - 0
     - proved (10 s)
     - 90
     - ``make pnr-unit-health``
   * - ``rrm_cmd_build``
     - 26,901
     - 6
     - 1,362
     - 0
     - 1149.1
     - 74.8
     - 1200.3
     - 34.0
     - 0
     - 0
     - proved with RTL unknowns free (15 s), on the RTL of this run. Proved again below
     - 112
     - ``make pnr-unit-cmd_build``
   * - ``rrm_jobs``
     - 30,744
     - 21
     - 1,907
     - 51
     - 624.4
     - 71.7
     - 1121.8
     - 20.9
     - 0
     - 0
     - proved with RTL unknowns free (29 s), on the RTL of this run. Proved again below
     - 147
     - ``make pnr-unit-jobs``
   * - ``rrm_valley``
     - 78,886
     - 69
     - not repeated
     - 858
     - 959.1
     - 36.1
     - 1582.4
     - 14.6
     - 0
     - 0
     - proved with RTL unknowns don't care (173 s), on the RTL of this run. Proved again below
     - 315
     - ``make pnr-unit-valley``
   * - ``rrm_policy``
     - 68,691
     - 45
     - 20,245*
     - 846
     - 1151.6
     - 44.4
     - 1721.5
     - 17.5
     - 0
     - 0
     - proved with RTL unknowns free (155 s), on the RTL of this run. Proved again below
     - 458
     - ``make pnr-unit-policy``
   * - ``rrm_xor``
     - 114,986
     - 6
     - 6,226*
     - 7
     - 994.1
     - 73.8
     - 1125.7
     - 15.5
     - 0
     - 0
     - proved with RTL unknowns free (84 s), on the RTL of this run. Proved again below
     - 456
     - ``make pnr-unit-xor``
   * - ``rrm_soft``
     - 116,492
     - 195
     - 12,740*
     - 1,157
     - 888.3
     - 46.9
     - 1531.1
     - 7.1
     - 0
     - 0
     - proved with RTL unknowns free (178 s), on the RTL of this run. Proved again below
     - 882
     - ``make pnr-unit-soft``
   * - ``rrm_die_sched``
     - 269,546
     - 14
     - 24,901*
     - 50
     - 255.2
     - 65.5
     - 757.9
     - 34.0
     - 0
     - 0
     - proved with RTL unknowns free (1,159 s), on the RTL of this run. Proved again below
     - 1,845
     - ``make pnr-unit-die_sched``
   * - ``rrm_hcache``
     - 89,248
     - 480
     - 19,378
     - 929
     - 386.8
     - 49.1
     - 1281.4
     - 15.2
     - 0
     - 0
     - proved (179 s)
     - 1,711
     - ``make pnr-unit-hcache``

Proofs on the padded RTL
------------------------

The nine proofs that left the RTL's unknowns free were run again on the RTL whose reads are padded or compared in place (see Equivalence), with the unknowns checked, on each unit's synthesized netlist (``make equiv-synth-<unit>``). Six of these units were also laid out again from that netlist and their routed netlists proved (``make pnr-unit-<unit> PNR_CORES=2``, then ``make equiv-unit-<unit>``), one at a time while other jobs shared the machine. The job unit, the valley tracker and the policy were not laid out again on this RTL. They changed again before the final RTL (the request registers of intake, the steering start, the policy's split and its soft-step drain), and their synthesized netlists were proved once more on the final RTL with the unknowns checked, in 11 s, 65 s and 23 s (``make equiv-synth-jobs``, ``equiv-synth-valley``, ``equiv-synth-policy``). Every proof below closed (exit 0). The new layouts met setup and hold at both corners with no DRC violation and no unrouted net.

.. list-table::
   :header-rows: 1

   * - unit
     - synthesized netlist
     - routed netlist
     - cells after layout
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - layout wall time (s)
   * - ``rrm_regs``
     - proved (9 s)
     - proved (6 s)
     - 6,973
     - 639.7
     - 89.3
     - 959.6
     - 41.4
     - 96
   * - ``rrm_dec_arb``
     - proved (9 s)
     - proved (9 s)
     - 13,349
     - 1153.6
     - 74.3
     - 1202.0
     - 33.8
     - 85
   * - ``rrm_cmd_build``
     - proved (17 s)
     - proved (16 s)
     - 26,871
     - 1139.5
     - 75.0
     - 1195.0
     - 34.0
     - 171
   * - ``rrm_jobs``
     - proved (29 s)
     - not laid out again
     -
     -
     -
     -
     -
     -
   * - ``rrm_valley``
     - proved (156 s)
     - not laid out again
     -
     -
     -
     -
     -
     -
   * - ``rrm_policy``
     - proved (72 s)
     - not laid out again
     -
     -
     -
     -
     -
     -
   * - ``rrm_xor``
     - proved (48 s)
     - proved (37 s)
     - 114,945
     - 925.9
     - 72.4
     - 1105.8
     - 22.2
     - 301
   * - ``rrm_soft``
     - proved (160 s)
     - proved (174 s)
     - 116,112
     - 907.1
     - 59.4
     - 1575.1
     - 8.1
     - 778
   * - ``rrm_die_sched``
     - proved (561 s)
     - proved (257 s)
     - 268,672
     - 301.5
     - 73.5
     - 782.4
     - 25.0
     - 681

Timing after layout
-------------------

Every unit meets setup and hold at both corners after route, with no DRC violation and no unrouted net, and every routed netlist was proved equal to its RTL, on the release's final RTL with the RTL's unknown values checked. The notes below come from the earlier runs. The final run differs from them most in the history cache, whose setup margin at the slow corner is 254.6 ps against 386.8 ps and whose hold buffers are 4,189 against 929, although its own files changed since those runs only for the keys of its parity events, and the register-file wrapper only for row counts that are not a power of two, which the cache does not use. We have not looked for the cause.

- With the port delays counted from the reference flip-flop, hold repair adds what the paths need. Hold buffers fell from 19,378 to 929 in the history cache, from 20,245 to 846 in the policy, from 24,901 to 50 in the scheduler, from 12,740 to 1,157 in the soft path, from 6,226 to 7 in XOR recovery, from 1,907 to 51 in the job unit, and to none from 1,362 in the command builder and from 437 in the health monitor (the counts before in the scheduler, the policy, the soft path and XOR recovery are from the RTL before the round-robin search module). The cells of these units fell with them (the cache from 106,039 to 89,248, the scheduler from 292,491 to 269,546).
- Setup margins grew where those buffers had sat on setup paths. In these runs the smallest was in the scheduler, 255.2 ps at the slow corner on the port-to-port path from ``usec_now`` to ``rm_ready`` (90.4 ps before, when eight hold buffers on ``usec_now[5]`` took 309 ps of it). The history cache has 386.8 ps (77.3 ps before).
- Where hold buffers were few before, the setup margin fell a little, because every input is now launched with the reference flip-flop's insertion delay: from 799.8 to 624.4 ps in the job unit and by about 30 ps in the registers and the timebase.
- Hold margins stay small but positive. In these runs the smallest was 7.1 ps in the soft path at the fast corner, on a write from the combiner's stage-2 data into a bank macro, as before. The macro's only timing view is typical, so its own hold and output delay do not follow the corner, and margins at macro pins are less certain than the others.
- The history cache took two attempts. In the first, the reference was a macro's clock pin, some 500 ps ahead of the cache's flip-flops. Hold repair still inserted 14,366 buffers, and the input path from ``upd_block[9]`` into the update queue missed hold by 4.5 ps at the slow corner after route (setup 369.7 ps, DRC 0). The second attempt, with a flip-flop as the reference, gave the figures above. The soft path also had a macro as the reference in the first run, which was stopped before route and run again.
- These runs time each unit against port budgets, not against its neighbours, so paths between units at the top level are still unconfirmed.

Gate-level simulation
---------------------

``make gls`` runs two tests on the synthesized netlist of the whole top, beside ``make pnr`` and also outside CI. The netlist is synthesized at a reduced size of the same RTL (16 dies, 128 contexts and 128 cache sets, ``GATE_PARAMETERS``), which keeps every RAM that maps to macros at the macro's 128 words or more, as at full size. The standard cells run on the platform's own simulation models and the register-file macros on the model in ``dv/gate``, because the PDK has none for them.

- ``make gls-test`` builds the C++ harness on the netlist, without the bound checkers, and runs the top-level tests ``main_path`` and ``quiet``. Every register starts at a random value.
- ``make gls-reset`` runs the netlist in four states from unknown values, holds reset for 8 cycles with the inputs idle, and checks that every valid and ready, ``s_apb_pready``, ``s_apb_pslverr`` and ``irq`` are known at the end of reset and for 256 cycles after it. The same bench without reset fails, as it should.

Results of ``make JOBS=3 gls`` on the development machine, at 16 dies, 128 contexts and 128 cache sets, on the RTL of release 1.1 while other runs shared the machine (12.8 minutes in all):

.. list-table::
   :header-rows: 1

   * - step
     - result
     - wall time
   * - synthesis of the top (``make gls-synth``)
     - 515,968 cells with 420 register-file macros (504,108 and 384 on the final RTL of release 1.0)
     - 2.5 minutes (11 minutes on a busier machine)
   * - build of the harness on the netlist
     - built
     - 22 s to 75 s
   * - ``make gls-test``
     - ``main_path`` passed (14,766 cycles, 23 completions, 8 of 8 warm reads hit, 4 table recoveries) and ``quiet`` passed (5,008 cycles)
     - 14 s to 50 s
   * - ``make gls-reset``
     - passed. All 17 control outputs were known from the first clock edge in reset and for 256 cycles after it
     - 3 s to 9 s

The full size was not simulated. ``make gls`` synthesizes only the reduced size, and the netlist of the whole block at full size (``make synth``) has not been run through the harness.

Not laid out
------------

Every unit of the block has been laid out on its own. The block as a whole has not, and no floorplan of the top level exists yet to place the units and route the channels between them. Paths from one unit to another, the clock tree of the whole block and the block's own pins are therefore not measured.
