Receive shim
------------

Each port has one RX shim between the PCS and the MAC. It is a delay line of exactly 12 cycles on the 36-bit XGMII word. It timestamps the start character of every frame, walks and checks the headers as described in Receive parsing, subtracts the ingress time from correctionField of transparent event messages, and inserts an RX timestamp into the port's bank of the timestamp store at the end of a good frame that has a consumer. It never drops, shortens or delays a frame beyond the 12 cycles, and it never changes control characters, the preamble, the frame length or the gaps between frames.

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
     - time bus from the time unit, registered once in the shim
   * - ``i_link_delay``
     - in
     - the port's mean link delay from the peer-delay unit, signed, 2^-16 ns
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

Delay line
~~~~~~~~~~

With n counted from the first cycle after reset, ``o_mac(n + 12)`` equals ``i_pcs(n)`` for every n ≥ 0, except for the correctionField bytes of an edited frame, its UDP checksum and its FCS, and for the words replaced after reset (see Reset). ``o_mac`` is idle (0x07 on all lanes, control 0xF) in cycles 0 to 11.

Timestamp point
~~~~~~~~~~~~~~~

The shim registers the time bus once. In the cycle n in which a start character is on ``i_pcs``, it latches the capture vector from that register, so the vector holds C(n − 1), D_0(n − 1) to D_3(n − 1) and E_0(n − 1) to E_3(n − 1), the values that the time unit published in the cycle before (see Time bases). ``rx_latency`` is the delay from the start character at the reference plane (the PHY's medium interface) to ``i_pcs``, so the RX timestamp is the capture less this latency. Software sets it from the PHY's and PCS's fixed latencies.

All amounts below are integers in units of 2^-16 ns. A time D is taken as the total (sec x 10^9 + ns) x 2^16 + floor(frac / 2^16), and the count as Cc = (ns x 2^16 + floor(frac / 2^16)) mod 2^64, which is the format of correctionField. ``rx_latency`` is unsigned 32 bits, written L. ``asymmetry`` is signed 32 bits, written A, positive when the master-to-slave direction is the longer. ``i_link_delay`` is signed 40 bits (``fz_link_delay_t``), written P.

Time base
~~~~~~~~~

Once domainNumber is known, the domain table (see Receive parsing) gives the time base i. A frame whose domain is not in the table is neither timestamped nor edited.

RX timestamp
~~~~~~~~~~~~

For an event message of time base i:

* the timestamp is D_i(n − 1) − L, normalized, so ``ns`` stays below 10^9 and the seconds borrow when needed (modulo 2^48 seconds);
* the epoch is E_i(n − 1);
* the count is Cc(n − 1) − L modulo 2^64, unless the shim edited the frame (see below), in which case it is the amount N that it subtracted.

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

  N = Cc(n − 1) − L − A − P  for a Sync in P2P mode,

  N = Cc(n − 1) − L − A  for a Sync in E2E mode,

  N = Cc(n − 1) − L  for a Delay_Req in E2E mode,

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

A frame for which the engine has no request set (Edit engine, Request sets) is not edited. When it had a correction apply, it leaves with its FCS inverted, and the engine's ``o_refused`` pulse is counted as ``RX_EDIT_REFUSED`` (Registers, Counters). The walker read the frame before the engine, so its drop pulse and its insertion are made as for an edited frame, and an inserted entry of a frame that the MAC then drops ages out.

The correction apply is the only edit request of the shim, and it comes no earlier than 13 cycles after the start character on ``i_pcs`` (an untagged Ethernet frame). A refusal needs the previous frame to make an edit request within 8 cycles of its start (Edit engine, Request sets), so no receive frame is ever refused, and ``RX_EDIT_REFUSED`` always reads zero. The counter and the ``o_refused`` port are kept so that both shims report alike.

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

With n the cycle of the start character on ``i_pcs``, ``rx_latency`` and ``asymmetry`` are read in cycle n + 1 and ``i_link_delay`` in cycle n + 2. The domain table and ``tc_mode`` are read two cycles after the word holding domainNumber is on ``i_pcs``, and the insertion rules (``enable``, ``sw_timestamps``, ``peer_enable`` and the roles) in the cycle before the insertion.

Reset
~~~~~

While ``i_rst_n`` is low, ``o_ins_valid``, ``o_drop`` and ``o_refused`` are zero and nothing is latched. ``o_mac`` is idle, except that in the first reset cycle it carries an error column (0xFE in all four lanes, control 0xF) when the word it carried in the cycle before was inside a frame. The output is inside a frame from a word with a start character up to the word before the one holding its terminate. The line is cleared, so ``o_mac`` is also idle for the 12 cycles after reset.

When reset ends, every input word is replaced by idle until the first word with a start character in lane 0. That word passes, and frames pass normally from then on. So a frame that was in progress when reset ended reaches the MAC as idle up to and including its terminate, error or sequence words in the gap reach it as idle, and a frame that starts in the first cycle after reset is carried, parsed and timestamped normally. A frame that was in progress when reset ended is neither parsed, edited, timestamped nor counted. A frame gives its drop pulse and its insertion only when ``i_rst_n`` is high from the cycle of its start character through the third cycle after its terminate.

Build options
~~~~~~~~~~~~~

With ``USE_TC`` = 0 the shim makes no edit and ``entry.tc_edit`` is always 0. With ``USE_P2P`` = 0 peer-delay messages are inserted only for software (``sw_timestamps``). With ``USE_IPV6`` = 0 IPv6 frames are not PTP and pass untouched.
