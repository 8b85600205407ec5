==============
Implementation
==============

The block is built for ASAP7 at 312.5 MHz. Synthesis runs at the slow corner (WC) with the memory macros of the RAM wrappers, and the whole block is placed and routed as one design through the stock OpenROAD-flow-scripts flow. The routed netlist is then proved equal to the RTL, and two tests are run on a gate-level netlist of the one-port block. The tool that runs each step is named in the Tools notes in ``tools/``. Every figure below names the make target that measured it and the RTL it was measured on. The release RTL is that of release 1.0. The present RTL is the RTL of this tree. Its synthesis, layout, equivalence and gate-level runs were made on the commit that brought the 1PPS input bound, and the commits after it change only assertion code inside ``ifndef SYNTHESIS``, which synthesis does not read, so its synthesized text is the same.

Synthesis
=========

``make synth`` synthesizes the default eight-port design with the constraints of ``syn/fz_top.sdc`` and writes the results and every failing endpoint to ``build/synth/``. The figures are taken before layout, with ideal clocks and wires estimated by fan-out.

.. list-table:: ``make synth`` on the present RTL
   :header-rows: 1
   :widths: 40 60

   * - figure
     - value
   * - worst slack
     - +11.3 ps, from the exchange's queue of finished notifications through the generator into the peer delay's request register (``g_p2p.u_p2p.u_req.request_r[3658]``)
   * - failing endpoints
     - none
   * - cells
     - 987,139
   * - registers
     - 238,885
   * - cell area
     - 163,875.7 µm²
   * - wall time, processor time, peak memory
     - 77 s, 172 s, 3.1 GB

The worst path moves between runs of nearly the same RTL. On earlier RTL the exchange context's job output gave −118.5 ps in one run and +93.2 ps in another, and the servo's integral product, a 16 x 17 product of the gain register and the error's high half in one cycle, gave −15.8 ps. The servo now forms its gain products from byte pieces in the decision cycle and adds the pieces in the next, which gives the same values in the same cycles (Servo, PI filter). ``make synth`` met the clock on every run made since, with +145.1 ps, +193.6 ps on the release RTL and +11.3 ps on the present RTL, whose worst path is the cross-unit path that Synthesis for layout describes.

``make synth-units`` synthesizes each unit of ``syn/units.tsv`` alone with the same script and constraints, with a fifth of the clock period as input and output delay on the unit's own ports, and writes ``build/synth-units/units.md``. The table below was measured on the RTL before the generator's transmit-buffer change, which adds a 32-bit register and a word multiplexer to ``fz_msg_gen``.

.. list-table:: ``make synth-units``, RTL before the generator's transmit-buffer change
   :header-rows: 1
   :widths: 18 16 8 12 12 14 12

   * - unit
     - module
     - copies
     - cells
     - registers
     - area (µm²)
     - worst slack (ps)
   * - timestamp store
     - ``fz_ts_store``
     - 1
     - 379,802
     - 83,246
     - 65,915.3
     - 963.5
   * - TX shim
     - ``fz_tx_shim``
     - 8
     - 17,263
     - 4,625
     - 2,712.1
     - 263.5
   * - RX shim
     - ``fz_rx_shim``
     - 8
     - 14,761
     - 4,262
     - 2,352.3
     - 172.9
   * - registers
     - ``fz_regs``
     - 1
     - 109,472
     - 25,098
     - 14,785.9
     - 420.6
   * - frame generator
     - ``fz_msg_gen``
     - 1
     - 53,441
     - 13,029
     - 7,952.6
     - 653.2
   * - peer delay
     - ``fz_p2p``
     - 1
     - 46,543
     - 12,547
     - 6,957.7
     - 121.0
   * - trapped-frame path
     - ``fz_msg_rx``
     - 1
     - 39,165
     - 10,925
     - 10,344.2
     - 490.4
   * - time bases
     - ``fz_phc``
     - 1
     - 32,040
     - 12,231
     - 5,228.6
     - 200.7
   * - exchange
     - ``fz_xchg``
     - 1
     - 32,105
     - 10,120
     - 7,476.6
     - 392.4
   * - servo
     - ``fz_servo``
     - 1
     - 23,279
     - 4,759
     - 3,351.4
     - 152.7
   * - 1PPS
     - ``fz_pps``
     - 1
     - 25,787
     - 9,958
     - 4,380.5
     - 373.3
   * - every copy of every unit
     -
     -
     - 997,826
     - 253,009
     - 166,908.7
     -

Synthesis for layout
--------------------

``make pnr-synth`` synthesizes the block for the layout with its units kept as modules. The units of ``PNR_ALONE_UNITS`` (the timestamp store) are boxes in the block's run and are synthesized alone at the parameters of their instances, and each unit's netlist is then placed into the block netlist unchanged. The store is built this way because the checker needs synthesis stages of a size it can read to prove the store (Equivalence).

.. list-table:: ``make pnr-synth PNR_BUILD=fz`` on the present RTL
   :header-rows: 1
   :widths: 30 14 16 14 14

   * - run
     - cells
     - worst slack
     - wall time
     - peak memory
   * - block, store as a box
     - 645,227
     - +23.6 ps
     - 58 s
     - 5.3 GB
   * - timestamp store alone
     - 379,802
     - +963.5 ps
     - 32 s
     - 2.6 GB

The block's worst path runs from the exchange's queue of finished notifications through the frame generator into the peer delay's request register. With every unit in one run the same path missed the clock by 75.2 ps at eight ports and by 53.6 ps at two, and layout repaired it. Synthesis times the box's pins with its own estimates, so paths through the store's ports are timed whole only in layout.

Layout
======

``make pnr`` runs ``make pnr-synth``, ``make pnr-layout``, ``make pnr-equiv`` and ``make pnr-gates`` in turn. ``make pnr-layout`` takes the netlist through the stock OpenROAD-flow-scripts flow on ASAP7 as one block. ``PNR_BUILD`` selects the build of ``rtl/`` (``fz`` for the default eight-port block, ``fz_ports4``, ``fz_ports2``). The router optimizes at the slow corner (WC) and reports both corners (WC and BC).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - file
     - contents
   * - ``syn/config.mk``
     - the flow's settings
   * - ``syn/layout.sdc``
     - the layout constraints
   * - ``syn/pins.tcl``
     - pin placement
   * - ``syn/reset_timing.tcl``
     - the reset's timing after placement
   * - ``syn/layout_report.tcl``
     - runs after the flow's final report and writes the cells, area, utilization, macros, worst and total negative slack for setup and hold at each corner, the three worst paths, the delay of each 1PPS and event input to its synchronizer at each corner and the unrouted nets
   * - ``scripts/pnr_report.py``
     - reads those reports, the router's DRC report and the equivalence results into ``build/pnr/<build>/summary.txt``, and fails on a missing or unparsed report

The floorplan sizes the core for 50 % cell utilization with a placement density of 0.60. The memory macros of the RAM wrappers are placed with a halo of 2 µm. The PCS side of every port has its pins on the left edge of the die, the MAC side on the right, the CPU streams and the register bus along the top, and the 1PPS and event pins together on the bottom.

Every input and output is timed against a virtual copy of the clock with a maximum delay of 640 ps (a fifth of the period) and a minimum of 0. From detailed placement on, the virtual clock's latency follows the block's clock tree. Setup keeps 50 ps of clock uncertainty for the source's jitter and the extraction error, and hold keeps 20 ps, since launch and capture share one edge. Hold is repaired with 5 ps to spare, last on the extracted wires of the routed design, after which the changed nets are routed again and the design rules checked again. The reset is not timed until placement has buffered it, and is then timed as data. ``i_pps`` and ``i_event`` are asynchronous and enter the 1PPS unit through a two-flop synchronizer, so they have no input delay. Because their delay to the synchronizer's first flop adds to every timestamp of their edges (Pulse per second, Timestamps), each is bounded by a maximum delay of 100 ps from the pin to that flop, counted as a data path without the clock's latency and with no hold check. Their pins are placed together on the bottom edge with the 1PPS outputs, and the layout report gives each delay at both corners.

The flow times both corners in one mode, so the virtual clock has one latency for both: the fast tree's arrival as its early value and the slow tree's as its late value (404.4 ps and 784.1 ps at eight ports). Output hold at BC and input hold at WC are therefore checked against the other corner's tree, which is pessimistic by the difference of the trees (about 330 ps at eight ports). The layouts meet it with hold buffers, and a mode for each corner would remove that padding.

Results
-------

The eight-port block was laid out from the present RTL by one call of ``make pnr PNR_BUILD=fz PNR_CORES=4 PNR_EQUIV_WHOLE_WALL=600 PNR_EQUIV_MEMORY=9``, which ran synthesis, layout, equivalence and the gate-level runs and passed, and earlier from the release RTL by ``make pnr-synth`` and ``make pnr-layout`` with the same settings. The four-port layout was made from RTL before the generator's transmit-buffer change, and the two-port layout from RTL before the servo's split gain products and the store's own synthesis. Those two show the block's size and timing at their port counts. Slack is in ps.

.. list-table:: ``make pnr`` and ``make pnr-layout``
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - figure
     - 8 ports, present RTL
     - 8 ports, release RTL
     - 4 ports, earlier RTL
     - 2 ports, earlier RTL
   * - cells
     - 1,162,695
     - 1,166,591
     - 705,516
     - 488,240
   * - macros
     - 57
     - 57
     - 53
     - 51
   * - cell area (µm²)
     - 182,434.7
     - 182,770.7
     - 114,139.2
     - 80,896.2
   * - die (µm)
     - 587.6 x 587.6
     - 587.4 x 587.4
     - 467.1 x 467.1
     - 394.3 x 394.3
   * - utilization
     - 53.7 %
     - 53.7 %
     - 53.3 %
     - 53.2 %
   * - setup WC, worst / total negative
     - +36.0 / 0.0
     - +369.0 / 0.0
     - +492.9 / 0.0
     - +616.6 / 0.0
   * - hold WC, worst / total negative
     - +24.5 / 0.0
     - +23.6 / 0.0
     - +21.3 / 0.0
     - +19.6 / 0.0
   * - setup BC, worst / total negative
     - +67.9 / 0.0
     - +1,015.8 / 0.0
     - +1,028.5 / 0.0
     - +1,136.5 / 0.0
   * - hold BC, worst / total negative
     - +8.2 / 0.0
     - +8.2 / 0.0
     - +5.2 / 0.0
     - +5.8 / 0.0
   * - DRC violations
     - 0
     - 0
     - 0
     - 0
   * - unrouted nets
     - 0
     - 0
     - 0
     - 0
   * - hold buffers (clock tree, global route, routed repair)
     - 18,912, 19,959, 7,380
     - 20,757, 19,470, 8,488
     - 11,789, 10,919, 3,814
     - 10,056, 6,313, 3,351
   * - clock tree: sinks, insertion delay, skew
     - 252,137, 720.7 to 749.4 ps, 28.7 ps
     - 252,137, 671.9 to 702.6 ps, 30.7 ps
     - 161,256, 564.2 to 593.4 ps, 29.2 ps
     - 115,927, 568.8 to 593.9 ps, 25.1 ps
   * - layout wall time, processor time, peak memory
     - 1,664 s, 3,997 s, 17.9 GB
     - 2,778 s, 7,157 s, 16.1 GB
     - 2,522 s of the stages that passed, peak 10.0 GB
     - 4,799 s, 3,074 s of user time, 7.1 GB

The routing stage of the present layout took 287 s and ended with no DRC violation and no antenna violation.

.. list-table:: Worst paths of the eight-port layout, present RTL
   :header-rows: 1
   :widths: 8 8 12 32 40

   * - corner
     - check
     - slack
     - start
     - end
   * - WC
     - setup
     - +36.0
     - ``i_event[1]``
     - ``u_pps/u_sync.meta_r[2]``
   * - WC
     - hold
     - +24.5
     - ``i_pcs_rx[234]``
     - ``g_port[6].u_rx_shim/walk_word_r[18]``
   * - BC
     - setup
     - +67.9
     - ``i_event[1]``
     - ``u_pps/u_sync.meta_r[2]``
   * - BC
     - hold
     - +8.2
     - ``u_phc/g_base[1].u_base.load1_sec_r[9]``
     - ``u_phc/g_base[1].u_base.load2_sec_r[9]``

The worst setup paths at both corners are the three 1PPS and event inputs against their bound of 100 ps. The report lists only the three worst paths of each check, so the worst setup slack of the clocked paths is not recorded for this layout. The layout of the two mends, whose RTL differed only by the lane parameter that the equivalence checker proved to leave the block unchanged at 4 lanes, had +365.1 ps at WC and +947.4 ps at BC, both from ``i_rst_n`` to ``o_cpu_out_tlast``. The four-port and two-port blocks have not been laid out from the release RTL.

.. list-table:: 1PPS and event inputs to the synchronizer's first flop, present RTL (``make pnr``)
   :header-rows: 1
   :widths: 16 10 18 18 38

   * - input
     - corner
     - delay
     - slack to 100 ps
     - clock at the flop, earliest to latest
   * - ``i_pps``
     - WC
     - 44.7 ps
     - +41.7 ps
     - 405.5 to 702.1 ps
   * - ``i_pps``
     - BC
     - 26.0 ps
     - +68.3 ps
     - 405.5 to 702.1 ps
   * - ``i_event[0]``
     - WC
     - 42.5 ps
     - +40.6 ps
     - 404.5 to 700.1 ps
   * - ``i_event[0]``
     - BC
     - 23.6 ps
     - +69.2 ps
     - 404.5 to 700.1 ps
   * - ``i_event[1]``
     - WC
     - 46.6 ps
     - +36.0 ps
     - 404.5 to 700.1 ps
   * - ``i_event[1]``
     - BC
     - 24.7 ps
     - +67.9 ps
     - 404.5 to 700.1 ps

The delay runs from the pin to the data pin of the flop. The slack is taken against the bound less the flop's setup time. The clock's arrival is the earliest and latest over both corners, since the timer gives a pin's arrival over all corners at once, and its difference from the arrival at the time unit's registers is not reported.

Equivalence
===========

``make pnr-equiv`` proves the routed netlist equal to the source. It checks the whole block flat first, then the top with the units as boxes and each unit module at its instance's parameters. Where those give no verdict, it proves the routed netlist through the synthesized netlist that the layout read: the routed netlist against the synthesized netlist, whole, and the synthesized netlist against the source by unit. Only an exit 0 of the checker counts as a pass. Each check stops undecided after ``PNR_EQUIV_WALL`` seconds, the flat check after ``PNR_EQUIV_WHOLE_WALL``, and past ``PNR_EQUIV_MEMORY`` GB where that is given. The Tools notes (Chain through the synthesized netlist) give the conditions under which the links compose.

The timestamp store is checked in the synthesis link with the stages of its own run as hints (Tools, Units synthesized alone). The stages of the block's run hold the whole block and are over the checker's size limit, and without hints the store synthesized inside the block ended undecided after 3,584 s at eight ports, with 79 compare points open in the aged-entry counts of its banks.

The router removes logic whose outputs nothing in the block reads, even though the units keep their module ports, and the ports of the units that drove it are left undriven. At two ports 41 bits of the time unit's time bus and 131 bits of the exchange's measurement output were left undriven, and the routed top had 6,363 undriven unit inputs. The checker refuses those units and the top as units, so their proof goes through the synthesized netlist. The silicon is unaffected, since no logic reads those bits.

The one call of ``make pnr`` on the present RTL proved the routed netlist equal to its source through the synthesized netlist, every link with exit 0: the routed netlist against the synthesized netlist, whole (42 s, 3.9 GB), the synthesized top with its units as boxes against the source (3 s), and every synthesized unit against its source (the timestamp store with its own stages, 104 s and 6.3 GB, the registers 83 s, the others 6 to 82 s). The flat check stopped undecided after 355 s, when its memory limit of 9 GB ran out at 8.4 GB. Twenty routed unit modules were proved equal to their source directly (the 16 shims, the generator, peer delay, the registers and the servo, 6 to 84 s each), and the checker refused the top and the routed trapped-frame path, time unit, 1PPS unit, store and exchange for the undriven output bits described above, so the chain decides for those.

The eight-port routed netlist of the release RTL was proved equal to its source through the synthesized netlist, every link with exit 0:

.. list-table:: ``make pnr-equiv PNR_BUILD=fz PNR_CORES=4 PNR_EQUIV_WHOLE_WALL=600 PNR_EQUIV_MEMORY=9``, release RTL
   :header-rows: 1
   :widths: 52 16 16 16

   * - link
     - verdict
     - time
     - peak memory
   * - routed netlist against synthesized netlist, whole
     - equivalent
     - 181 s
     - 3.9 GB
   * - synthesized top, units as boxes, against source
     - equivalent
     - 9 s
     - 0.8 GB
   * - synthesized timestamp store against source, its own stages as hints (3,426 points)
     - equivalent
     - 984 s
     - 5.4 GB
   * - peer delay (``fz_p2p``)
     - equivalent
     - 737 s
     - 1.1 GB
   * - registers (``fz_regs``)
     - equivalent
     - 457 s
     - 1.9 GB
   * - exchange (``fz_xchg``)
     - equivalent
     - 121 s
     - 1.2 GB
   * - frame generator (``fz_msg_gen``)
     - equivalent
     - 69 s
     - 0.8 GB
   * - trapped-frame path (``fz_msg_rx``)
     - equivalent
     - 59 s
     - 0.8 GB
   * - servo (``fz_servo``)
     - equivalent
     - 42 s
     - 0.6 GB
   * - 1PPS (``fz_pps``)
     - equivalent
     - 32 s
     - 0.6 GB
   * - time bases (``fz_phc``)
     - equivalent
     - 28 s
     - 0.7 GB
   * - the eight RX shim modules (``fz_rx_shim``)
     - equivalent
     - 32 to 134 s each
     - 0.7 GB
   * - the eight TX shim modules (``fz_tx_shim``)
     - equivalent
     - 34 to 166 s each
     - 0.7 GB

The flat check is held to 600 s, and every check to 9 GB, to bound their time and memory on the shared host. The flat check reached that limit at 8.3 GB and has no verdict, so the proof rests on the chain through the synthesized netlist. Of the routed unit modules, 20 were proved equal to their source directly (the 16 shims, the generator, peer delay, the registers and the servo, 27 to 317 s each). The checker refused the top and the routed trapped-frame path, time unit, 1PPS unit, store and exchange, whose output bits the router left undriven, and the chain decides for those. The synthesis link's checks were run on the synthesized netlist (``PNR_NETLIST`` and ``PNR_EQUIV_ONLY`` naming them) and the others on the routed netlist, in separate calls of ``make pnr-equiv``, and a last call wrote the table.

Two calls of ``make pnr-equiv`` at once in one build folder write one log file, and the later call empties it. The checker's control rule is a best-effort guard in every check and gives no clock-crossing sign-off.

Gate level
==========

``make pnr-gates`` synthesizes the one-port block (``rtl/fz_ports1.f``) with the testbench's short post-reset drain window and runs ``tb_gate_reset`` and the whole of ``tb_e2e`` on it in the simulator, with the ASAP7 cell models and no delays, from unknown state. The default block is too large for a gate-level run in reasonable time. The RAM wrappers run as their behavioural model, because the macros have no simulation model, and the time unit and the servo are kept whole for the testbench's probes (Verification, Gate level).

On the present RTL, within the same call of ``make pnr``, ``tb_gate_reset`` passed with 21 control outputs known in each of the 2,000 cycles after reset (7 s of processor time), and ``tb_e2e`` passed in full with 172 checks, its pcap checks of 126 link frames and 36 generated frames clean (176 s of processor time, 0.8 GB). The release RTL gave the figures below.

.. list-table:: ``make pnr-gates`` on the release RTL
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - requirement
     - measured
   * - ``tb_gate_reset``
     - every valid, ready, last, irq, 1PPS output and XGMII control lane known after reset, from unknown state
     - passes: 21 control outputs known in each of the 2,000 cycles after reset, no assertion fired
   * - ``tb_e2e`` on the one-port netlist
     - passes as on the source
     - passes: 172 checks, 36 exchanges (8 with a negative path delay), pcap checks of 126 link frames and 36 generated frames clean, 259,418 cycles in 347 s of processor time and 0.8 GB

The netlist held 291,587 cells, 83,862 of them registers, with a worst slack of +248.4 ps before layout.

``make pnr-gates-routed`` runs the same two tests on the routed netlist of the laid-out build and is not part of ``make pnr``. It fails. It was run with ``PNR_BUILD=fz_ports2`` on two routed two-port netlists of earlier RTL, each test on two cores. ``tb_gate_reset`` passed on both, with 29 control outputs known in each of the 2,000 cycles after reset (52 s and 49 s of processor time, 1.4 GB). ``tb_e2e`` did not end. From unknown state the netlist ran at 82 to 180 cycles per processor second and reached about 410,000 cycles of the block's own post-reset window of 2^19 cycles when the hour ran out (3,628 s of processor time, 1.5 GB), so no phase of the test ran. From a random start it ran under 3.5 cycles per processor second. The whole run is about 783,000 cycles, which at that pace needs 4,900 to 9,500 s. It cannot pass with more time either, because the testbench probes unit ports that the layout left undriven (41 bits of the time unit's ``o_time_bus`` and 131 bits of the exchange's ``o_meas``, Equivalence), and its probe of the time bus reports errors from the first cycle. The target has not been run on the release RTL.
