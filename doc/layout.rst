Layout
======

We lay the block out unit by unit on ASAP7. Each unit's netlist from synthesis (``make synth-unit-<unit>``) goes through the OpenROAD flow scripts, with the router standing in for ``openroad``: floorplan, macro placement, tap cells and power grid, placement, clock tree, global route, detailed route, fill and a final extraction of parasitics. The whole block (643,280 cells with 812 register-file macros) is too large for one run on the development machine, and the units have not yet been put together into a floorplan of the top level.

Running it
----------

``make BUILD=<folder> pnr-unit-<unit>`` lays out one unit, and ``make pnr-units`` lays out the units listed in ``PNR_UNITS`` (every unit by default, about 40 minutes in all). Synthesis of the unit runs first if its netlist is missing or older than the RTL. ``PNR_CORES`` sets the router's threads (3 by default, since the development machine is shared). The flow's own results, logs and reports go to ``<folder>/pnr/unit/<unit>/flow``, and the figures below to ``<folder>/pnr/unit/<unit>/summary.txt``, which the target prints.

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
   * - ``setup_slack_WC_ps``, ``hold_slack_WC_ps``, ``setup_slack_BC_ps``, ``hold_slack_BC_ps``
     - worst slack in ps after detailed route, with the extracted parasitics and the clock tree propagated, at the slow corner (WC) and the fast corner (BC)
   * - ``drc_count``
     - violations the detailed route left
   * - ``wire_length_um``
     - routed signal and clock wire
   * - ``wall_time_s``
     - wall time of the layout, synthesis not included

A step of the flow that fails fails the target, and so does a figure that the reports lack or that is not a number. The final extraction refuses a layout with shorts, so a unit whose route leaves shorts gets no summary at all.

Settings
--------

Settings shared by every unit are in ``syn/pnr/common.mk``, and each unit's floorplan in ``syn/pnr/<unit>/config.mk``. ``syn/pnr/figures.tcl`` runs after the flow's final report and writes the figures.

- The constraints are those of synthesis (``syn/rrm_top.sdc``): a 3.125 ns clock, and 30% of the period at each data port for the logic outside the unit (5% for hold).
- Two corners are timed and repaired: WC (slow cells, 0.63 V, 100 C) and BC (fast cells, 0.77 V, 25 C). The register-file macro has a single timing view, so both corners read the same one, and its own timing does not change with the corner.
- Macros are placed by the flow's macro placer, with a halo of 12 um at the sides and 4 um at the top and bottom. Rows stop 5 um short of each macro.
- After macro placement, ``syn/pnr/macro_pin_access.tcl`` lays an M5 obstruction 0.06 um wide over the pin edge of every register-file macro, inside the macro. The macro's M4 pins are 0.024 um squares, 0.024 um in front of the ends of its own M4 supply rails. Without the obstruction, the router dropped the M4-to-M5 via inside a pin wherever an M5 track crossed it, the via's M4 landing came too close to the rails, and the route left hundreds of spacing faults and shorts along whole pin edges (49 on the command builder, 3,616 on the valley tracker, and 9,296 on the soft path when its route was stopped after 10 minutes). Whether a macro was hit depended on where the placer put it. With the obstruction the vias move just outside the macro. Neither wider halos (20 um, 448 faults on the command builder) nor routing up to M9 (1,861 on the valley tracker after seven iterations) cured it.
- The power grid is the platform's own: M1 and M2 rails in the rows, M5 and M6 straps at a pitch of 5.4 um, and each macro's M4 supply rails joined to the M5 straps.
- Routing uses M2 to M7.
- Utilization is set per unit. Units dominated by macros need a low figure, because the macros with their halos take most of the core. The timebase and AXI units have a fixed die, since the power grid (timebase) or the pins (AXI, 1,980 port bits on 690 um^2 of cells) set their size.

Results
-------

Every figure below comes from ``make BUILD=<folder> PNR_CORES=3 pnr-unit-<unit>`` on the development machine while other jobs shared it (``PNR_CORES=2`` for the soft path), so the wall times are only a guide. No unit left a violation after detailed route or a row piece without a tap. Cells are counted after the repairs of the flow, so they exceed the counts of synthesis by the buffers and hold cells added. The decoder arbiter is built as synthesis builds it, without the soft path (``SOFT_EN=0``).

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - macros
     - core (um^2)
     - utilization
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - DRC
     - wire (mm)
     - wall time (s)
     - measured by
   * - ``rrm_timebase``
     - 199
     - 0
     - 665
     - 3.4%
     - 1035.4
     - 91.4
     - 1637.3
     - 40.4
     - 0
     - 0.4
     - 29
     - ``make pnr-unit-timebase``
   * - ``rrm_regs``
     - 6,464
     - 0
     - 1,923
     - 43.0%
     - 642.1
     - 87.0
     - 954.5
     - 41.1
     - 0
     - 22.6
     - 39
     - ``make pnr-unit-regs``
   * - ``rrm_axi``
     - 6,572
     - 0
     - 4,326
     - 19.3%
     - 1063.6
     - 78.2
     - 1157.3
     - 36.0
     - 0
     - 26.1
     - 41
     - ``make pnr-unit-axi``
   * - ``rrm_dec_arb``
     - 13,443
     - 0
     - 4,648
     - 41.7%
     - 1166.4
     - 72.4
     - 1208.0
     - 31.4
     - 0
     - 54.9
     - 44
     - ``make pnr-unit-dec_arb``
   * - ``rrm_health``
     - 19,368
     - 6
     - 10,394
     - 42.2%
     - 1083.6
     - 36.6
     - 1181.9
     - 17.7
     - 0
     - 87.5
     - 50
     - ``make pnr-unit-health``
   * - ``rrm_cmd_build``
     - 28,331
     - 6
     - 11,519
     - 47.7%
     - 1075.0
     - 18.7
     - 1162.3
     - 34.0
     - 0
     - 135.4
     - 43
     - ``make pnr-unit-cmd_build``
   * - ``rrm_jobs``
     - 32,670
     - 21
     - 21,431
     - 47.4%
     - 799.8
     - 59.1
     - 1047.6
     - 22.2
     - 0
     - 233.4
     - 134
     - ``make pnr-unit-jobs``
   * - ``rrm_valley``
     - 89,121
     - 69
     - 63,540
     - 47.9%
     - 742.1
     - 32.0
     - 1551.1
     - 10.5
     - 0
     - 859.6
     - 351
     - ``make pnr-unit-valley``
   * - ``rrm_policy``
     - 84,731
     - 45
     - 47,394
     - 49.4%
     - 933.6
     - 40.7
     - 1588.9
     - 14.5
     - 0
     - 514.0
     - 203
     - ``make pnr-unit-policy``
   * - ``rrm_xor``
     - 121,299
     - 6
     - 34,828
     - 53.8%
     - 859.8
     - 55.6
     - 1059.5
     - 17.9
     - 0
     - 575.8
     - 282
     - ``make pnr-unit-xor``
   * - ``rrm_soft``
     - 132,264
     - 195
     - 190,446
     - 37.0%
     - 625.9
     - 50.8
     - 1466.6
     - 8.4
     - 0
     - 2296.0
     - 1142
     - ``make pnr-unit-soft``
   * - ``rrm_die_sched``
     - 292,491
     - 14
     - 75,771
     - 55.1%
     - 90.4
     - 37.6
     - 684.9
     - 34.0
     - 0
     - 1950.5
     - 438
     - ``make pnr-unit-die_sched``
   * - ``rrm_hcache``
     - 106,039
     - 480
     - 550,625
     - 26.1%
     - 77.3
     - 50.1
     - 1164.8
     - 22.9
     - 0
     - 3818.6
     - 565
     - ``make pnr-unit-hcache``

Not laid out
------------

Every unit of the block has been laid out on its own. The block as a whole has not, because it is too large for one run on the development machine, and no floorplan of the top level exists yet to place the units and route the channels between them. Paths from one unit to another, the clock tree of the whole block and the block's own pins are therefore not measured.

Timing after layout
-------------------

Every unit laid out meets setup and hold at both corners after route.

- The smallest setup margin is in the history cache, 77.3 ps at the slow corner, from the ``s_erase_valid`` input to a register of the update queue (``u_update.u_queue``). The 480 macros give this unit a core of 742 um on a side at 26% utilization, its clock tree has 548 ps of setup skew and an insertion delay near 1 ns, and the path runs through 79 hold buffers.
- The next smallest is in the die scheduler, 90.4 ps at the slow corner, on the path from the ``usec_now`` input through a carry chain to the ``rm_ready`` output. Such port-to-port paths carry a 30% budget at each end, so they leave 40% of the period (1,250 ps) to the unit. Eight buffers that the flow added on ``usec_now[5]`` to meet hold take 309 ps of it. They are there because the port delays are given against the ideal clock while the registers inside see the clock tree, whose insertion delay reaches 449 ps at the slow corner in this unit, so a 5% minimum input delay falls short of hold. The next smallest margin is in the registers, 642.1 ps, from the APB address input to the read data output.
- Hold repair adds many buffers where the clock tree is deep or skewed. Counted as the instances named as hold buffers in the routed netlists of these runs, they are 16,780 of 84,731 cells in the policy, 19,378 of 106,039 in the history cache, 24,901 of 292,491 in the die scheduler, 18,448 of 132,264 in the soft path, 11,789 of 89,121 in the valley tracker and 6,226 of 121,299 in XOR recovery, and under 100 in the registers, AXI master and decoder arbiter. Setup skew is 548 ps in the history cache, 295 ps in the die scheduler, 266 ps in the valley tracker and 229 ps in the policy, and under 20 ps in the units without macros.
- Hold margins are small but positive everywhere, 8 to 34 ps at the worse corner of each unit with macros and 31 to 41 ps in the others. The smallest is 8.4 ps in the soft path at the fast corner, on a write from the registered soft request into the wait list's job macro. In the policy it is 13.6 ps at the slow corner, from a macro's read data to a request buffer register. The macro's only timing view is typical, so its own hold and output delay do not follow the corner, and margins at macro pins are less certain than the others.
- Synthesis estimated misses for the full design with its wide nets unbuffered, in XOR recovery (-414.0 ps), the policy (-129.8 ps) and the soft path (-42.3 ps). After route, the XOR recovery unit alone meets setup at the slow corner by 859.8 ps, the policy by 788.9 ps and the soft path by 625.9 ps. These runs time each unit against port budgets, not against its neighbours, so paths between units at the top level are still unconfirmed.
