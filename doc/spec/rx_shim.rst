Receive shim
------------

Each port has one RX shim between the PCS and the MAC. It is a delay line of exactly 12 cycles of its clock on the XGMII word: 4 lanes on ``i_clk`` at a 10 Gb/s port, 8 lanes on ``i_wide_clk`` at a 25 Gb/s port. The lane count is the parameter ``LANES`` of one RTL, and the rules below hold at both widths unless they name one. It timestamps the start character of every frame, walks and checks the headers as described in Receive parsing, subtracts the ingress time from correctionField of transparent event messages, and inserts an RX timestamp into the port's bank of the timestamp store at the end of a good frame that has a consumer. It never drops, shortens or delays a frame beyond the 12 cycles, and it never changes control characters, the preamble, the frame length or the gaps between frames.

At 8 lanes the shim runs in the wide domain. Its configuration and link delay come from configuration holds, its time bus is the wide domain's time bus, and its insertions and counter pulses reach the store and the counters through the port's crossing FIFO (Wide clock domain, FIFO). Frames pass the shim whatever the state of the core domain.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 72

   * - port
     - dir
     - function
   * - ``i_cfg``
     - in
     - configuration. The shim reads ``port[PORT]`` (``enable``, ``sw_timestamps``, ``peer_enable``, ``rx_latency``, ``asymmetry``), ``ctx[PORT][i].role`` and ``tb[i]`` (``map_valid``, ``domain``, ``tc_mode``).
   * - ``i_time_bus``
     - in
     - time bus from the time unit, or at 8 lanes the wide domain's time bus, registered once in the shim
   * - ``i_link_delay``
     - in
     - the port's mean link delay from the peer-delay unit, signed, 2^-16 ns
   * - ``i_ready``
     - in
     - 8 lanes only: the port is ready (see Readiness). Tied high at 4 lanes.
   * - ``i_pcs``
     - in
     - XGMII word from the PCS (``i_pcs_rx`` of the port at the top level)
   * - ``o_mac``
     - out
     - XGMII word towards the MAC
   * - ``o_ins_valid``, ``o_ins``
     - out
     - timestamp insertion into the store, one cycle per frame, never stalled
   * - ``o_drop``
     - out
     - one pulse per PTP frame at the index of its drop reason (see Receive parsing)
   * - ``o_refused``
     - out
     - one pulse per frame that needed an edit, had no request set in the edit engine and left with its FCS inverted
   * - ``o_not_ready``
     - out
     - one pulse per PTP event message spoiled because the port was not ready (the engine's ``o_spoiled_not_ready``). Never pulses at 4 lanes.

Delay line
~~~~~~~~~~

With n counted from the first cycle after reset, ``o_mac(n + 12)`` equals ``i_pcs(n)`` for every n ≥ 0, except for the correctionField bytes of an edited frame, its UDP checksum and its FCS, and for the words replaced after reset (see Reset). ``o_mac`` is idle (0x07 on every lane, every control bit set) in cycles 0 to 11.

Timestamp point
~~~~~~~~~~~~~~~

The shim registers the time bus once. In the cycle n in which a start character is on ``i_pcs``, it latches the capture vector from that register, so the vector holds C(n − 1), D_0(n − 1) to D_3(n − 1) and E_0(n − 1) to E_3(n − 1), the values that its time bus carried in the cycle before (see Time bases, and Wide clock domain, Wide bus, for the wide bus). A word's time is the time of its lane 0. At 8 lanes a byte lane takes 0.32 ns, so a start character in lane 4 is 1.28 ns later than its word. The shim adds the lane offset Q to the capture, with Q = 83,886 units of 2^-16 ns (1.28 ns, rounded down) for a lane-4 start and Q = 0 for a lane-0 start and at 4 lanes. ``rx_latency`` is the delay from the start character at the reference plane (the PHY's medium interface) to ``i_pcs``, so the RX timestamp is the capture less this latency. Software sets it from the PHY's and PCS's fixed latencies.

All amounts below are integers in units of 2^-16 ns. A time D is taken as the total (sec x 10^9 + ns) x 2^16 + floor(frac / 2^16), and the count as Cc = (ns x 2^16 + floor(frac / 2^16)) mod 2^64, which is the format of correctionField. ``rx_latency`` is unsigned 32 bits, written L. ``asymmetry`` is signed 32 bits, written A, positive when the master-to-slave direction is the longer. ``i_link_delay`` is signed 40 bits (``fz_link_delay_t``), written P.

Time base
~~~~~~~~~

Once domainNumber is known, the domain table (see Receive parsing) gives the time base i. A frame whose domain is not in the table is neither timestamped nor edited.

RX timestamp
~~~~~~~~~~~~

For an event message of time base i:

* the timestamp is D_i(n − 1) + Q − L, normalized, so ``ns`` stays below 10^9 and the seconds carry or borrow when needed (modulo 2^48 seconds);
* the epoch is E_i(n − 1);
* the count is Cc(n − 1) + Q − L modulo 2^64, unless the shim edited the frame (see below), in which case it is the amount N that it subtracted.

The timestamp carries no asymmetry correction. The exchange unit applies the port's asymmetry when it forms a measurement.

Transparent edit
~~~~~~~~~~~~~~~~

The transparent edit exists only with ``USE_TC`` = 1. The shim edits a frame when all of these hold:

* the frame is PTP and its message is an event message (see Receive parsing);
* its domain maps to a time base i whose ``tc_mode`` is E2E or P2P;
* the message is a Sync, or a Delay_Req with ``tc_mode`` E2E;
* none of the checks that the header decides by domainNumber has failed: IPv4 options, IPv4 fragment, IPv6 extension headers, the UDP length against the IP payload length, versionPTP, messageLength against the type and, over UDP, messageLength against the UDP length;
* the frame reaches at least PTP offset 19, four bytes past correctionField, and these bytes are read as Receive parsing describes. A shorter frame is not edited, so correctionField never overlaps the FCS position.

The port's ``enable`` bit and the contexts' roles do not matter, because the egress side completes the correction at any port that the frame leaves by. The shim subtracts from correctionField, modulo 2^64, the net amount

  N = Cc(n − 1) + Q − L − A − P  for a Sync in P2P mode,

  N = Cc(n − 1) + Q − L − A  for a Sync in E2E mode,

  N = Cc(n − 1) + Q − L  for a Delay_Req in E2E mode,

so correctionField gains the asymmetry (and the link delay in P2P mode) and loses the ingress time, which the TX shim adds back at egress. The reserved header bytes and every other byte keep their values. The UDP checksum and the FCS are updated as the edit engine chapter describes, so a frame with a bad FCS keeps a bad FCS. A frame that fails a check decided after domainNumber (XGMII error, FCS, the IP packet against the frame, messageLength against an Ethernet frame, or a frame shorter than the header) still leaves with the edit, and it is counted as dropped and not timestamped.

Request timing
~~~~~~~~~~~~~~

The shim gives its requests to the edit engine for the frame whose start character was last on ``i_pcs``, which the engine calls the head frame. The walker takes ``i_pcs`` registered once and its frame ends at the first control character, so a decision can still be about the previous frame in the cycle in which the next start character is on ``i_pcs`` and in the two cycles after it. Every request that would fall in those three cycles is dropped. With the walker's pulses counted on its own output, the requests are:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - request
     - cycle
   * - layout
     - with ``o_encap_valid``
   * - addend
     - the cycle after ``o_type_valid``
   * - correction apply
     - the cycle after ``o_corr_room``
   * - spoil (not ready, 8 lanes only)
     - with ``o_type_valid``

At 8 lanes every request meets its deadline (Edit engine, Request deadlines) in every encapsulation, tag count and start lane. The table gives, for each, the cycle of the request counted from the start character on ``i_pcs`` and its deadline. The layout's deadline is set by the UDP checksum over UDP and by correctionField over Ethernet, and the addend's and the apply's by the tighter of their two deadlines. A PTP message of the minimum length is assumed, and a longer one moves no field that a request touches.

.. list-table:: Receive requests at 8 lanes, cycle and deadline
   :header-rows: 1
   :widths: 16 8 10 22 22 22

   * - encapsulation
     - tags
     - start lane
     - layout
     - addend
     - correction apply
   * - Ethernet
     - 0
     - 0
     - 4 / 5
     - 6 / 11
     - 8 / 13
   * - Ethernet
     - 0
     - 4
     - 5 / 6
     - 7 / 12
     - 8 / 14
   * - Ethernet
     - 1
     - 0
     - 5 / 6
     - 7 / 12
     - 8 / 14
   * - Ethernet
     - 1
     - 4
     - 5 / 6
     - 7 / 12
     - 9 / 14
   * - Ethernet
     - 2
     - 0
     - 5 / 6
     - 7 / 12
     - 9 / 14
   * - Ethernet
     - 2
     - 4
     - 6 / 7
     - 8 / 13
     - 9 / 15
   * - UDP/IPv4
     - 0
     - 0
     - 7 / 8
     - 10 / 12
     - 11 / 16
   * - UDP/IPv4
     - 0
     - 4
     - 8 / 8
     - 10 / 12
     - 12 / 16
   * - UDP/IPv4
     - 1
     - 0
     - 8 / 8
     - 10 / 12
     - 12 / 16
   * - UDP/IPv4
     - 1
     - 4
     - 8 / 9
     - 11 / 13
     - 12 / 17
   * - UDP/IPv4
     - 2
     - 0
     - 8 / 9
     - 11 / 13
     - 12 / 17
   * - UDP/IPv4
     - 2
     - 4
     - 9 / 9
     - 11 / 13
     - 13 / 17
   * - UDP/IPv6
     - 0
     - 0
     - 10 / 10
     - 12 / 14
     - 14 / 18
   * - UDP/IPv6
     - 0
     - 4
     - 10 / 11
     - 13 / 15
     - 14 / 19
   * - UDP/IPv6
     - 1
     - 0
     - 10 / 11
     - 13 / 15
     - 14 / 19
   * - UDP/IPv6
     - 1
     - 4
     - 11 / 11
     - 13 / 15
     - 15 / 19
   * - UDP/IPv6
     - 2
     - 0
     - 11 / 11
     - 13 / 15
     - 15 / 19
   * - UDP/IPv6
     - 2
     - 4
     - 11 / 12
     - 14 / 16
     - 15 / 20

A frame for which the engine has no request set (Edit engine, Request sets) is not edited. When it had a correction apply, it leaves with its FCS inverted, and the engine's ``o_refused`` pulse is counted as ``RX_EDIT_REFUSED`` (Registers, Counters). The walker read the frame before the engine, so its drop pulse and its insertion are made as for an edited frame, and an inserted entry of a frame that the MAC then drops ages out.

At 4 lanes the correction apply is the only edit request of the shim, and it comes no earlier than 13 cycles after the start character on ``i_pcs`` (an untagged Ethernet frame). A refusal needs the previous frame to make an edit request within 8 cycles of its start (Edit engine, Request sets), so no receive frame is ever refused.

At 8 lanes the earliest edit request is the spoil of a port that is not ready, 5 cycles after the start character (untagged Ethernet, lane-0 start), and the earliest correction apply comes in cycle 8. A refusal in cycle m needs two frames that start in cycles m − 10 to m − 1 and both hold a set in cycle m, so each made an edit request while it was the head frame, at least 5 cycles after its start. The request of the earlier frame must come before the later one starts, so the later one starts in cycle m − 4 or later, and its own request cannot come before cycle m + 1, when it is no longer the head frame. So no receive frame is refused at either width, and ``RX_EDIT_REFUSED`` always reads zero. The counter and the ``o_refused`` port are kept so that both shims report alike.

A word with a terminate in lanes 0 to 3 and a start character in lane 4 ends the frame before it with ``DROP_XGMII`` (Receive parsing, Framing), so that frame is counted in port counter ``DROP_XGMII`` when it is PTP and is not timestamped. The new frame takes its own request set, and the requests of the three cycles from its start are dropped as above, so no request made for one of the two frames reaches the other.

Timestamp insertion
~~~~~~~~~~~~~~~~~~~

A frame whose drop reason is ``DROP_NONE``, whose message is an event message, and whose port has ``enable`` set inserts one entry into the store when one of these holds for its time base i:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - message
     - inserted when
   * - Sync
     - ``ctx[PORT][i].role`` is slave, or ``sw_timestamps`` is set
   * - Delay_Req
     - ``ctx[PORT][i].role`` is master, or ``sw_timestamps`` is set
   * - Pdelay_Req, Pdelay_Resp
     - ``USE_P2P`` is 1 and ``peer_enable`` is set, or ``sw_timestamps`` is set

The insertion is one cycle of ``o_ins_valid``, four cycles after the word holding the terminate is on ``i_pcs``, in the same cycle as the frame's pulse on ``o_drop``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - field of ``o_ins``
     - value
   * - ``key.tx``
     - 0
   * - ``key.event_type``
     - messageType bits 1:0
   * - ``key.tb``
     - the time base i
   * - ``key.sequence_id``, ``key.source``
     - sequenceId and sourcePortIdentity of the message
   * - ``entry.ts``, ``entry.epoch``, ``entry.count``
     - as under RX timestamp
   * - ``entry.tc_edit``
     - 1 when the shim edited the frame, so the CPU path restores correctionField by adding ``entry.count`` back
   * - ``consumer``
     - ``CONS_STORE``

With n the cycle of the start character on ``i_pcs``, ``rx_latency`` and ``asymmetry`` are read in cycle n + 1 and ``i_link_delay`` in cycle n + 2. The domain table and ``tc_mode`` are read in the cycle of ``o_type_valid``, two cycles after the word that completes the group of domainNumber (PTP offsets 4 to 7) is on ``i_pcs``, and the insertion rules (``enable``, ``sw_timestamps``, ``peer_enable`` and the roles) in the cycle before the insertion.

At 8 lanes the insertion is written into the port's receive crossing FIFO, and the store takes it from the FIFO's core side on the same insert path as a 4-lane insertion (Wide clock domain, FIFO). The interface chapter gives the cycle by which it is in the store.

Configuration at 8 lanes
~~~~~~~~~~~~~~~~~~~~~~~~

At 8 lanes the shim latches, in cycle n of the start character on ``i_pcs``, every field of ``i_cfg`` that it reads, ``i_link_delay`` and ``i_ready``, and every read of these for the frame, in the cycles given above, takes the latched copy. Each configuration hold changes its output whole in one cycle (Wide clock domain, Held register), so every frame is handled with one consistent set of values, either all from before a register write or all from after it. Registers, Wide ports, gives the cycles from a register write to the first frame that uses it.

Readiness
~~~~~~~~~

A wide port is ready when the wide domain's time is valid and the port's configuration has crossed since the later of the two resets (Wide clock domain, Readiness), which the shim sees on ``i_ready``. A frame that starts while its port is not ready is handled as follows, whatever the configuration and the header checks:

* when the walker finds a PTP event message (Receive parsing, Recognition), the shim requests ``i_spoil_not_ready`` with ``o_type_valid``, so the frame leaves with its FCS inverted and the receiver drops it;
* the shim makes no other edit request, no insertion and no drop pulse;
* each spoiled frame gives one pulse on ``o_not_ready``, in the cycle in which its first FCS byte is on ``o_mac``, which is counted as ``RX_NOT_READY`` (Registers, Counters).

Every other frame passes untouched. The rule keeps a transparent Sync from leaving without its ingress subtraction, and an event message from being timestamped on a time copy that is not yet valid. A frame keeps the readiness it had at its start, so a frame that began while its port was not ready stays spoiled when the port becomes ready during it.

Reset
~~~~~

The shim's reset is ``i_rst_n`` at 4 lanes and ``i_wide_rst_n`` at 8 lanes. While it is low, ``o_ins_valid``, ``o_drop``, ``o_refused`` and ``o_not_ready`` are zero and nothing is latched. ``o_mac`` is idle, except that in the first reset cycle it carries an error column (0xFE in every lane, every control bit set) when the word it carried in the cycle before was inside a frame. The output is inside a frame as the edit engine chapter defines it (Edit engine, Reset). The line is cleared, so ``o_mac`` is also idle for the 12 cycles after reset.

When reset ends, every input word is replaced by idle until the first word with a start character, in lane 0 or at 8 lanes in lane 4 (whose lanes 0 to 3 are then replaced by idle). That word passes, and frames pass normally from then on. So a frame that was in progress when reset ended reaches the MAC as idle up to and including its terminate, error or sequence words in the gap reach it as idle, and a frame that starts in the first cycle after reset is carried, parsed and timestamped normally. A frame that was in progress when reset ended is neither parsed, edited, timestamped nor counted. A frame gives its drop pulse and its insertion only when the shim's reset is high from the cycle of its start character through the third cycle after its terminate. The interface chapter gives what a reset of the other domain does to an 8-lane shim (Clock and reset).

Build options
~~~~~~~~~~~~~

With ``USE_TC`` = 0 the shim makes no transparent edit and ``entry.tc_edit`` is always 0. The readiness spoil of an 8-lane shim is kept in every build. With ``USE_P2P`` = 0 peer-delay messages are inserted only for software (``sw_timestamps``). With ``USE_IPV6`` = 0 IPv6 frames are not PTP and pass untouched.
