=======================
Fuzhou-PTP interface
=======================

Fuzhou-PTP is an IEEE 1588 version 2 timing block for eight Ethernet ports, of which the highest-numbered ``NUM_WIDE`` run at 25 Gb/s and the others at 10 Gb/s. It sits inline between each port's PCS and MAC, in both directions, and beside the switch's CPU port. Every frame crosses a per-port shim of exactly 12 cycles of its port's clock. The shims timestamp PTP event messages, edit correctionField and originTimestamp in flight and keep the UDP checksum and the FCS valid. PTP frames that the switch traps to its CPU port reach the block on an AXI4-Stream input, where they meet their timestamps and drive the timed protocol in hardware. Frames that the block builds leave on an AXI4-Stream output towards the CPU port, and the switch sends each one out of the port named in its side band. Software reaches the block through AXI4-Lite only.

This document specifies everything that can be observed at the block's ports and registers. The chapters included below specify each function in turn. Where two requests can meet on one address or resource, the chapter that owns the resource gives the outcome or states that the order is free.

Ports
=====

All ports are synchronous to ``i_clk`` except ``i_pps`` and ``i_event``, which are asynchronous, and ``i_wide_rst_n`` and the four wide XGMII ports, which are synchronous to ``i_wide_clk``.

.. list-table::
   :header-rows: 1
   :widths: 24 8 12 56

   * - port
     - dir
     - width
     - function
   * - ``i_clk``
     - in
     - 1
     - 312.5 MHz clock, the XGMII word rate of a 10 Gb/s port
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_wide_clk``
     - in
     - 1
     - 390.625 MHz clock (2.56 ns), the word rate of a 25 Gb/s port on the 64-bit XGMII
   * - ``i_wide_rst_n``
     - in
     - 1
     - synchronous reset of the wide domain, active low
   * - ``i_pcs_rx``
     - in
     - NUM_PORTS x 36
     - XGMII receive from the PCS, per port ``{data[31:0], ctrl[3:0]}``, lane 0 in ``data[7:0]`` and ``ctrl[0]``. The entries of wide ports are ignored.
   * - ``o_mac_rx``
     - out
     - NUM_PORTS x 36
     - XGMII receive towards the MAC, ``i_pcs_rx`` delayed by 12 cycles with edits. The entries of wide ports carry idle.
   * - ``i_mac_tx``
     - in
     - NUM_PORTS x 36
     - XGMII transmit from the MAC. The entries of wide ports are ignored.
   * - ``o_pcs_tx``
     - out
     - NUM_PORTS x 36
     - XGMII transmit towards the PCS, ``i_mac_tx`` delayed by 12 cycles with edits. The entries of wide ports carry idle.
   * - ``i_pcs_rx_wide``
     - in
     - WIDE_SLOTS x 72
     - 64-bit XGMII receive from the 25 Gb/s PCS, per wide port ``fz_xgmii_wide_t`` (``{data[63:0], ctrl[7:0]}``), lane 0 in ``data[7:0]`` and ``ctrl[0]``, already retimed to ``i_wide_clk`` by the PCS
   * - ``o_mac_rx_wide``
     - out
     - WIDE_SLOTS x 72
     - 64-bit XGMII receive towards the MAC, ``i_pcs_rx_wide`` delayed by 12 wide cycles with edits
   * - ``i_mac_tx_wide``
     - in
     - WIDE_SLOTS x 72
     - 64-bit XGMII transmit from the MAC
   * - ``o_pcs_tx_wide``
     - out
     - WIDE_SLOTS x 72
     - 64-bit XGMII transmit towards the PCS, ``i_mac_tx_wide`` delayed by 12 wide cycles with edits
   * - ``i_cpu_in_t*``
     - in
     - 64-bit data
     - AXI4-Stream of frames trapped by the switch, ``tvalid``, ``tdata[63:0]``, ``tkeep[7:0]``, ``tlast``, ``tuser[3:0]``
   * - ``o_cpu_in_tready``
     - out
     - 1
     - ready of the trapped-frame stream
   * - ``o_cpu_out_t*``
     - out
     - 64-bit data
     - AXI4-Stream of frames built by the block, ``tvalid``, ``tdata[63:0]``, ``tkeep[7:0]``, ``tlast``, ``tuser[3:0]``
   * - ``i_cpu_out_tready``
     - in
     - 1
     - ready of the generated-frame stream
   * - ``i_axil_*``, ``o_axil_*``
     - 
     - 16-bit address, 32-bit data
     - AXI4-Lite slave (``aw``, ``w``, ``b``, ``ar``, ``r`` channels, ``prot`` ignored)
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, active high
   * - ``i_pps``
     - in
     - 1
     - 1PPS input, asynchronous
   * - ``i_event``
     - in
     - 2
     - event timestamp inputs, asynchronous
   * - ``o_pps``
     - out
     - 4
     - 1PPS output of each domain time base

Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - parameter
     - default
     - meaning
   * - ``NUM_PORTS``
     - 8
     - number of ports, 1, 2, 4 or 8. Port-indexed arrays are read with indexes of full width, so other counts are refused at elaboration. Values below 8 exist for reduced-size layout only.
   * - ``TS_DEPTH``
     - 64
     - timestamp store entries per port
   * - ``USE_TC``
     - 1
     - transparent-clock correction
   * - ``USE_P2P``
     - 1
     - peer delay
   * - ``USE_IPV6``
     - 1
     - UDP/IPv6 encapsulation
   * - ``NUM_WIDE``
     - 4
     - number of 25 Gb/s ports, the highest-numbered ones (see Wide ports). 0 gives release 1.0's block.
   * - ``RESET_DRAIN_CYCLES``
     - 2^19
     - length of the post-reset drain window in cycles (Registers, Drain windows). The product keeps the default. The testbench builds the block with a short window, except for the tests of the window itself.

The number of domain time bases is fixed at four. The build with ``USE_TC``, ``USE_P2P`` and ``USE_IPV6`` all 0 is linted and tested beside the default build.

Reduced port counts
-------------------

Builds with ``NUM_PORTS`` of 1, 2 and 4 are linted and elaborated beside the default build. Their file lists are ``rtl/fz_ports1.f``, ``rtl/fz_ports2.f`` and ``rtl/fz_ports4.f``, which set the parameter and read the default file list, and ``make lint`` and ``make elab`` take them with the other builds. The XGMII ports, the shims, the store banks, the exchange contexts, the peer-delay state and the per-port counters scale with ``NUM_PORTS``. The quantities that change with the port count are these:

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - quantity
     - 1 port
     - 2 ports
     - 4 ports
     - 8 ports
   * - exchange contexts (port and time base)
     - 4
     - 8
     - 16
     - 32
   * - longest time between two scheduler visits of a context, cycles (``8 x 4 x NUM_PORTS``)
     - 32
     - 64
     - 128
     - 256
   * - timestamp store banks
     - 1
     - 2
     - 4
     - 8
   * - timestamp store entries in all (``TS_DEPTH`` 64 per bank)
     - 64
     - 128
     - 256
     - 512
   * - mapped port, context and port counter blocks
     - 1
     - 2
     - 4
     - 8
   * - wide ports in the tested build (``NUM_WIDE``)
     - 1
     - 1
     - 2
     - 4
   * - BUILD register, default options and the tested ``NUM_WIDE``
     - 0x01040701
     - 0x01040702
     - 0x02040704
     - 0x04040708

Everything else is the same at every port count:

* the register map. Every block keeps its address and size, and the blocks of ports at or above ``NUM_PORTS`` are unmapped, as the Registers chapter states for any unmapped address. Port fields stay three bits wide (SWTX_SEND egress port, software timestamp port, time base source port).
* the C header ``sw/fz_regs.h``. ``FZ_MAX_PORTS`` stays 8 and the port macros keep their addresses, so software reads the port count from BUILD bits 7:0 and must not address a port at or above it.
* the configuration type ``fz_cfg_t``, which holds eight ports. The entries of ports at or above ``NUM_PORTS`` are never written and stay at their reset values.
* the timestamp store's depth per bank, its three lookup clients and single lookup pipeline, and its queue depths (four notifications and two software timestamps per port, four per output).
* the four time bases, the exchange's interval limits, its eight Follow_Up credits and its queue depths.

A port index at or above ``NUM_PORTS`` in a message or request is handled as the chapters state: a trapped frame is malformed, a store lookup misses, and a time base whose ``source_port`` is at or above ``NUM_PORTS`` receives no measurement from any exchange, because no context of that port exists.

Wide ports
----------

Ports ``NUM_PORTS`` − ``NUM_WIDE`` to ``NUM_PORTS`` − 1 are the wide ports. Each runs at 25 Gb/s on the 64-bit XGMII of the wide XGMII ports, with 8-lane RX and TX shims in the wide domain, and keeps its port number everywhere else: its store bank, its exchange contexts, its peer-delay state, its port registers and counters and the port field of the CPU streams are those of the same index at 10 Gb/s. Wide port p uses slot p − (``NUM_PORTS`` − ``NUM_WIDE``) of the wide XGMII ports. The wide XGMII ports have ``WIDE_SLOTS`` = ``NUM_WIDE`` entries, or one when ``NUM_WIDE`` is 0, so that no port of the top level has zero width. The inputs of an unused slot are ignored and its outputs carry idle.

``NUM_WIDE`` may be 0, ``NUM_PORTS`` / 2 rounded up, or ``NUM_PORTS``. Other values are refused at elaboration.

.. list-table::
   :header-rows: 1
   :widths: 16 28 56

   * - ``NUM_PORTS``
     - allowed ``NUM_WIDE``
     - wide ports in the tested build
   * - 1
     - 0, 1
     - port 0
   * - 2
     - 0, 1, 2
     - port 1
   * - 4
     - 0, 2, 4
     - ports 2 and 3
   * - 8
     - 0, 4, 8
     - ports 4 to 7 in the default and lean builds, and all eight in the all-wide build

``NUM_WIDE`` 0 is release 1.0's block of 10 Gb/s ports, with the same behaviour at every port. The wide domain is then empty, ``i_wide_clk`` and ``i_wide_rst_n`` are ignored, and BUILD bits 27:24 read 0. The build with ``NUM_WIDE`` 8 and the lean build at the default ``NUM_WIDE`` are linted, elaborated and tested beside the default build, and the reduced builds keep half of their ports wide, rounded up, as the table of Reduced port counts gives.

The two clocks and their resets, the crossings between the domains and the first cycles after each reset are given under Clock and reset, and the wide domain's time copy, readiness and crossings in the Wide clock domain chapter.

Builds without options
----------------------

Leaving an option out removes its function and nothing else. No frame is altered and no state changes except as the table states. The rules of each option hold on their own, so they also give the build with all three at 0.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - input
     - outcome when the option is 0
   * - UDP/IPv6 PTP frame at a shim (``USE_IPV6`` 0)
     - not PTP: it leaves the RX or TX shim untouched, after the usual 12 cycles, with no timestamp, no store entry and no counter. DROP_IPV6_EXT and TX_NO_TRAILER never count.
   * - UDP/IPv6 PTP frame on the trapped-frame stream (``USE_IPV6`` 0)
     - not PTP: it goes to software untouched, with record word 0 bits 20 and 24 clear, no lookup and no message to hardware. It passes the rate limit and the queue like any software frame, so it can count only in SW_RATE_DROP or SW_QUEUE_DROP.
   * - IPv6 template or registers (``USE_IPV6`` 0)
     - a template with ``encap`` ``ENCAP_IPV6`` builds Ethernet frames. The TPL_IPV6 registers read zero and ignore writes.
   * - time base programmed transparent (``USE_TC`` 0)
     - TB_TC_MODE reads zero and ignores writes, and a write to it starts no drain window. Every time base behaves as ``tc_mode`` off: no shim edits a correctionField as transit, ``tc_edit`` of every store entry is 0, and the receive unit never restores a correctionField.
   * - Pdelay_Req, Pdelay_Resp or Pdelay_Resp_Follow_Up received (``USE_P2P`` 0)
     - the RX shim passes it untouched and inserts a timestamp of an event message only for software (``sw_timestamps``). On the trapped-frame stream it goes to software with the looked-up timestamp, if any, and no response or link delay is produced.
   * - own Pdelay_Req or Pdelay_Resp sent by software (``USE_P2P`` 0)
     - never own at the TX shim: it leaves untouched and is inserted only for software (``sw_timestamps``).
   * - peer-delay registers (``USE_P2P`` 0)
     - PORT_CTRL bits 2 and 3 (``peer_enable``, ``peer_two_step``) read zero and ignore writes. PORT_PDELAY_INTERVAL and the TPL_PEER registers keep their storage and have no effect. Port counters 19 to 26, PORT_PEER_STATUS and PORT_LINK_DELAY read zero, the link delay of every port is zero and never valid, and no Pdelay_Req, Pdelay_Resp or Pdelay_Resp_Follow_Up is generated. With ``USE_TC`` 1, a Sync in a P2P transparent time base gains its residence and asymmetry and no link delay.
   * - BUILD register
     - bits 8, 9 and 10 read ``USE_TC``, ``USE_P2P`` and ``USE_IPV6``.

A slave context on a port of a build without peer delay always uses the Delay_Req exchange, because ``peer_enable`` reads zero.

Clock and reset
===============

The block has two clock domains. The core domain runs on ``i_clk`` and is reset by ``i_rst_n``. It holds every other unit and the shims of the 10 Gb/s ports. The wide domain runs on ``i_wide_clk`` and is reset by ``i_wide_rst_n``. It holds the 8-lane shims of the wide ports, the wide domain's time copy and the wide side of every crossing. Each reset is synchronous to its own clock and resets its own domain only, and either can be asserted at any time, alone or with the other.

The block assumes only that each clock is within ±200 ppm of its nominal frequency, 312.5 MHz for ``i_clk`` and 390.625 MHz for ``i_wide_clk``. It assumes no phase relation, so a wide clock derived from the same reference as ``i_clk`` (exactly 5/4 of it, at a fixed phase) and a wide clock from another oscillator (with a slowly slipping phase) are both served. Signals pass between the domains only through the crossings that the Wide clock domain chapter lists (Signals that cross).

While ``i_rst_n`` is low:

* every narrow XGMII output carries idle (0x07 on all lanes, control 0xF), and an output that was inside a frame when reset was asserted carries an error column (0xFE on all lanes, control 0xF) in the first reset cycle, so the cut frame is never taken as good;
* ``o_cpu_in_tready``, ``o_axil_awready``, ``o_axil_wready`` and ``o_axil_arready`` are low, ``o_cpu_out_tvalid``, ``o_axil_bvalid`` and ``o_axil_rvalid`` are low, and no transfer is accepted or started;
* ``o_irq`` and ``o_pps`` are low.

While ``i_wide_rst_n`` is low, every wide XGMII output carries idle (0x07 on all eight lanes, control 0xFF), and an output that was inside a frame when reset was asserted carries an error column (0xFE on all eight lanes, control 0xFF) in the first reset cycle.

When ``i_rst_n`` goes high:

* every narrow XGMII input word is replaced by idle until the first word with a start character in lane 0, so a frame in progress when reset ends is passed as idle through its terminate and no shim emits a partial frame;
* the trapped-frame stream drops beats until one has the start-of-frame bit (``tuser[3]``) set;
* the first transfer on the generated-frame stream is a single beat with ``tlast`` set, ``tkeep`` zero and the abort bit (``tuser[3]``) set, which closes any frame that the reset cut in the switch;
* every register holds its reset value, and the post-reset drain window of the transmit shims starts, at the narrow and the wide ports alike (see the TX shim chapter and Registers, Drain windows).

When ``i_wide_rst_n`` goes high, every wide XGMII input word is replaced by idle until the first word with a start character in lane 0 or lane 4 (lanes 0 to 3 of a word with a lane-4 start are replaced too), so a frame in progress is passed as idle through its terminate.

The first cycle after a reset ends is an ordinary cycle on every interface of its domain, except that ``o_cpu_in_tready`` is still low. A transfer offered in that cycle is accepted by the usual handshake rules.

Reset of one domain
-------------------

A reset of one domain while the other runs does not stop the other domain's traffic. What each domain does meanwhile is given in the table, for a reset in mid-traffic with the other domain's clock and reset running. When both resets are asserted, each domain behaves as its own row gives, and the wide ports become ready after the later of the two ends. A wide port is ready when the wide domain's time copy is valid, which needs a reload taken after the later of the two resets and no core reset seen since, and the port's configuration has crossed since the later of the two resets (Wide clock domain, Readiness). While a wide port is not ready, both of its shims spoil the FCS of every PTP event message that starts and count it (Receive shim, Readiness), so no frame leaves a wide port with a time taken from a stale copy or a configuration at its reset values.

.. list-table::
   :header-rows: 1
   :widths: 10 18 18 18 18 18

   * - reset
     - wide XGMII ports
     - narrow XGMII ports
     - CPU streams
     - AXI4-Lite and ``o_irq``
     - crossings and wide time
   * - ``i_wide_rst_n`` alone
     - Outputs idle in reset, an open output frame ended with an error column in the first reset cycle. After reset a frame in progress at an input passes as idle up to its terminate, and a frame that starts in the first cycle after reset is carried with the usual 12 wide cycles. The ports are not ready until the time copy has taken a fresh sample and the configuration has crossed again, at the latest in wide cycle 46 after the reset (Wide clock domain, Readiness), and PTP event messages that start before are spoiled and counted in ``RX_NOT_READY`` and ``TX_NOT_READY``. The crossing FIFOs accept writes again by wide cycle 12, before the first pulse of a frame that starts in cycle 0.
     - No change. Frames pass, are timestamped and are edited as before. A transparent frame that entered a wide port before the reset keeps the ingress subtraction made then.
     - No change. A frame trapped from a wide port whose insertion was in a crossing FIFO when the reset came finds no timestamp, as for a lookup miss (CPU path, Timestamp lookup).
     - No change, and an access in the first cycle after the wide reset ends is taken as usual. Counters keep their values. Counter pulses of wide shims that were in a crossing FIFO are lost. WIDE_STATUS shows the wide ports not ready from the cycle in which the core side sees the wide reset until they are ready again.
     - The wide side of every crossing resets. The core side sees the reset through a synchronized flag, and each FIFO is emptied on both sides, so no insertion or counter pulse written before the reset reaches the store or a counter after it. The first sample after the reset is loaded outright, and the sample flag's edge detector starts from the synchronized flag, so only a sample toggled after the reset is taken. The configuration holds send their values again.
   * - ``i_rst_n`` alone
     - Not reset. Frames keep passing with 12 wide cycles of latency, and none is cut. The wide side sees the core reset through the core's ready level, which the core holds low from its reset until its first sample is held (at least 17 core cycles, so a one-cycle reset is seen), at most three wide cycles after the reset's first edge. From the cycle after, the time and configuration are stale and the ports are not ready, so PTP event messages that start are spoiled and counted, and nothing is inserted. A frame that started before is handled as usual, but its insertion and pulses are discarded by the FIFO flush. The first sample after the core reset is a reload, loaded outright, and the ports are ready again once it has reached the wide bus and the configuration has crossed, at most 121.6 ns after the core reset ends. Spoil pulses written while the FIFOs flush, up to 38.5 ns after the reset ends, are lost. The post-reset drain window then spoils event messages at the wide TX shims as at the narrow ones.
     - As given above: idle in reset with an error column for a cut frame, and after reset idle until the first start character.
     - As given above: no transfer in reset, the abort beat first after it, trapped beats dropped until a start-of-frame bit.
     - As given above: every ready and valid low in reset, every register at its reset value after it, and an access in the first cycle after reset taken as usual. WIDE_STATUS reads not ready until the wide ports are ready again.
     - The core side of every crossing resets, and each FIFO is emptied on both sides, so no entry written before the reset is read after it. The configuration holds send the reset values and then every value that software writes.

Streams to the CPU port
=======================

Frames on both streams run from the destination address through the last payload byte, with byte 0 in ``tdata[7:0]``. They carry no preamble and no FCS. ``tkeep`` is all ones on every beat except the last, where it is a contiguous run of ones from bit 0. On the trapped-frame stream ``tuser[2:0]`` holds the ingress port and ``tuser[3]`` is set on the first beat of every frame. On the generated-frame stream ``tuser[2:0]`` holds the egress port on every beat and ``tuser[3]`` is the abort bit. A frame whose last beat has the abort bit set must be dropped by the switch.

The switch that the block is designed for presents a trapped frame no earlier than 16 cycles after its terminate left the RX shim, sends PTP frames from the CPU port ahead of data, so their egress is delayed by at most one maximum-size frame (385 cycles), and holds no frame longer than 1 ms. The drain window's reset value relies on the last figure. For a frame from a wide port the earliest presentation is the same, 16 core cycles (51.2 ns) after its terminate left the wide RX shim.

The RX insertion of a frame must be in the store before the frame is presented. A wide RX shim writes its insertion into its crossing FIFO at the wide edge that ends the fourth cycle after the terminate entered the shim, and the core side of the FIFO gives the entry to the store's insert input in the cycle in which it waits there (Wide clock domain, FIFO, and Timestamp store, Insert). Counted from that write edge:

.. list-table::
   :header-rows: 1
   :widths: 62 38

   * - event
     - time after the FIFO write
   * - terminate on ``o_mac_rx_wide`` (7 wide cycles later)
     - 17.92 ns
   * - entry waiting at the FIFO's core side (second core edge after the write)
     - at most 6.4 ns, or 9.6 ns when a synchronizer's first flop resolves late
   * - insertion decided in the store, found by every lookup accepted from then on (two core cycles later)
     - at most 12.8 ns, or 16.0 ns
   * - earliest presentation on the trapped-frame stream (16 core cycles after the terminate)
     - 69.12 ns

The insertion is therefore in the store before the terminate leaves the RX shim, 0 core cycles after it, against 16 core cycles for the earliest presentation. A register between the FIFO and the store would add one core cycle and keep a margin of more than 15.

Roles and time bases
====================

The block keeps four domain time bases. A four-entry table maps a domainNumber to a time base and is common to all ports. A message of a domain that is not in the table is not timed and goes to software.

Each port and time base pair is a context with a role: disabled, master or slave. Each time base also has a transparent-clock mode (off, end-to-end or peer-to-peer), which applies to every port at once, because a forwarded frame must be corrected at ingress and at egress alike whichever ports it crosses. A frame is the block's own when its sourcePortIdentity equals the port's identity, the configured clockIdentity with portNumber equal to the port index plus one.

Observation points
==================

Two internal boundaries are part of this specification so that a testbench can observe them without depending on the rest of the implementation. The time bus is the output ``o_time_bus`` of instance ``u_phc`` inside ``fz_top`` (type ``fz_time_bus_t``), with the timing given in the time bases chapter. The measurements entering the servo are ``i_meas_valid``, ``o_meas_ready`` and ``i_meas`` of instance ``u_servo`` (type ``fz_meas_t``), with a transfer in every cycle in which valid and ready are both high. The servo's commands are observed at the time unit's inputs and outputs ``i_servo_cmd``, ``o_servo_cmd_done``, ``o_servo_cmd_dropped`` and ``o_phase_change`` of ``u_phc``, and its answers to software slews on ``o_sw_slew_done`` and ``o_sw_slew_amount``, with the timing given in the time bases chapter. The wide domain's time bus and lead bus are the outputs ``o_time_bus`` and ``o_lead_bus`` of instance ``u_wide_time`` (fz_wide_time) inside ``fz_top``, and its readiness is that instance's ``o_ready``, with the timing and the bound against the core time bus given in the Wide clock domain chapter.

Functions
=========

.. include:: spec/time.rst

.. include:: spec/wide_domain.rst

.. include:: spec/parse.rst

.. include:: spec/rx_shim.rst

.. include:: spec/edit.rst

.. include:: spec/tx_shim.rst

.. include:: spec/store.rst

.. include:: spec/cpu_path.rst

.. include:: spec/exchange.rst

.. include:: spec/peer_delay.rst

.. include:: spec/servo.rst

.. include:: spec/pps.rst

.. include:: spec/registers.rst
