Transmit shim
-------------

Each port has one TX shim between the MAC and the PCS. It is a delay line of exactly 12 cycles of its clock on the XGMII word (the edit engine): 4 lanes on ``i_clk`` at a 10 Gb/s port, 8 lanes on ``i_wide_clk`` at a 25 Gb/s port. The lane count is the parameter ``LANES`` of one RTL, and the rules below hold at both widths unless they name one. It walks the headers of every frame with the walker described in Receive parsing, timestamps the start character as it leaves towards the PCS, completes one-step and transparent messages in flight, and inserts the egress timestamps of two-step and request messages into the port's bank of the timestamp store. During a drain window it spoils the FCS of PTP event messages. It never drops, shortens or delays a frame beyond the 12 cycles, and it never changes control characters, the preamble, the frame length or the gaps between frames.

At 8 lanes the shim runs in the wide domain, with its configuration and drain state from configuration holds, the wide domain's time and lead buses, and its insertions and counter pulses sent through the port's crossing FIFO (Wide clock domain).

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
     - configuration. The shim reads ``global_cfg.clock_id``, ``port[PORT]`` (``enable``, ``sw_timestamps``, ``peer_enable``, ``tx_latency``, ``asymmetry``), ``ctx[PORT][i].role`` and ``tb[i]`` (``map_valid``, ``domain``, ``tc_mode``).
   * - ``i_drain``
     - in
     - drain windows: ``all`` after reset, ``tb[i]`` for time base i
   * - ``i_time_bus``
     - in
     - time bus from the time unit, registered once in the shim. At 8 lanes the shim takes the wide domain's lead bus here (Wide clock domain, Time copy), also registered once.
   * - ``i_ready``
     - in
     - 8 lanes only: the port is ready (Receive shim, Readiness). Tied high at 4 lanes.
   * - ``i_mac``
     - in
     - XGMII word from the MAC
   * - ``o_pcs``
     - out
     - XGMII word towards the PCS
   * - ``o_ins_valid``, ``o_ins``
     - out
     - timestamp insertion into the store, one cycle per frame, never stalled
   * - ``o_no_trailer``
     - out
     - one pulse per IPv6 one-step frame sent without compensation octets
   * - ``o_drained``
     - out
     - one pulse per frame whose FCS was spoiled in a drain window
   * - ``o_refused``
     - out
     - one pulse per frame that needed an edit, had no request set in the edit engine and left with its FCS inverted
   * - ``o_not_ready``
     - out
     - one pulse per PTP event message spoiled because the port was not ready (the engine's ``o_spoiled_not_ready``). Never pulses at 4 lanes.

Delay line
~~~~~~~~~~

With n counted from the first cycle after reset, ``o_pcs(n + 12)`` equals ``i_mac(n)`` for every n ≥ 0, except for the bytes that the edits below change (correctionField, originTimestamp, the UDP checksum, the IPv6 compensation octets and the FCS). ``o_pcs`` is idle in cycles 0 to 11. The walker takes ``i_mac`` directly, without a register.

Timestamp point
~~~~~~~~~~~~~~~

The shim registers its bus once. Let m be the cycle in which a start character is on ``o_pcs``, 12 cycles after the cycle n in which it was on ``i_mac``. At 4 lanes the shim latches the capture vector from its register of the time bus in cycle m, so the vector holds C(m − 1), D_0(m − 1) to D_3(m − 1) and E_0(m − 1) to E_3(m − 1) (see Time bases). At 8 lanes it latches the vector in cycle n from its register of the lead bus, which equals the wide domain's time bus exactly 12 cycles later in every cycle (Wide clock domain, Wide bus). The vector then holds the same values C(m − 1) to E_3(m − 1) of the wide time bus, and it is ready 12 cycles earlier, which the deadlines at 8 lanes need. ``tx_latency`` is the delay from ``o_pcs`` to the reference plane at the PHY's medium interface, so the egress time is the capture plus this latency. ``tx_latency`` and ``asymmetry`` are latched with the capture vector. A start character in lane 4 of an 8-lane word is 1.28 ns later than its word, and the lane offset Q of the RX shim chapter (83,886 units of 2^-16 ns for a lane-4 start, otherwise 0) is added to the capture.

All amounts are integers in units of 2^-16 ns, as in the RX shim chapter: a time D is (sec x 10^9 + ns) x 2^16 + floor(frac / 2^16), and the count is Cc = (ns x 2^16 + floor(frac / 2^16)) mod 2^64, the format of correctionField. ``tx_latency`` is unsigned 32 bits, written L. ``asymmetry`` is signed 32 bits, written A. For a frame of time base i:

* the egress time is T = D_i(m − 1) + Q + L, normalized, so ``ns`` stays below 10^9 and seconds carry modulo 2^48;
* the egress epoch is E_i(m − 1);
* the egress count is Ce = Cc(m − 1) + Q + L modulo 2^64.

Classification
~~~~~~~~~~~~~~

A frame is considered for edits and insertion when the walker finds an event message (see Receive parsing) whose domainNumber maps to a time base i through the domain table. The table, ``tc_mode``, the roles, ``peer_enable`` and the drain windows are read in the cycle in which the walker pulses ``o_type_valid``, and ``global_cfg.clock_id`` in the cycle in which it pulses ``o_hdr_valid``. At 8 lanes every field of ``i_cfg`` and ``i_drain`` and ``i_ready`` is latched in cycle n, as the RX shim chapter gives (Receive shim, Configuration at 8 lanes), and these reads take the latched copy.

The frame is own when its sourcePortIdentity equals {``global_cfg.clock_id``, PORT + 1} and either

* it is a Sync or Delay_Req and ``ctx[PORT][i].role`` is master or slave, or
* it is a Pdelay_Req or Pdelay_Resp, ``USE_P2P`` is 1 and ``peer_enable`` is set.

The frame is transparent when it is not own, ``USE_TC`` is 1, and ``tb[i].tc_mode`` is E2E with a Sync or Delay_Req, or P2P with a Sync. So a time base in a transparent mode still sends its own messages of a master or slave context unchanged by the transparent rule.

Edits are made only when the walker's ``o_early_drop`` is ``DROP_NONE`` in the cycle it reports domainNumber, so the IPv4 options, fragment, IPv6 extension, UDP length, versionPTP and messageLength checks that the header decides have passed. A frame that fails a check decided later (XGMII error, FCS, lengths against the frame) still leaves with its edits and is not inserted.

Edits
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - frame
     - edit
   * - own Sync, twoStepFlag clear
     - originTimestamp becomes (T.sec, T.ns) and correctionField gains T mod 2^16, the fractional nanoseconds of T, so originTimestamp plus correctionField is the egress time (IEEE 1588 Sync and Follow_Up format, notes on clause 9.5.10)
   * - own Pdelay_Resp, twoStepFlag clear
     - correctionField gains Ce. The CPU path has already written the Pdelay_Req's correctionField less its ingress count there and a zero body, so the field leaves carrying the turnaround time
   * - transparent Sync
     - correctionField gains Ce
   * - transparent Delay_Req (E2E)
     - correctionField gains Ce − A
   * - any other frame
     - none

correctionField is changed modulo 2^64. The UDP checksum, the IPv6 compensation octets and the FCS follow the rules of the edit engine chapter: a correction-only edit keeps the UDP checksum valid incrementally, an IPv4 checksum that arrives as zero stays zero, the checksum of an IPv4 one-step Sync becomes zero, an IPv6 one-step Sync keeps its checksum and has the two octets after the PTP message adjusted, and a bad FCS stays bad.

An IPv6 frame carries the compensation octets when its UDP length is at least messageLength + 10. They are the two bytes at PTP offset messageLength. An own one-step Sync over IPv6 without them is sent with its timestamp and a wrong checksum, and ``o_no_trailer`` pulses once.

Request timing
~~~~~~~~~~~~~~

The shim gives its requests to the edit engine for the frame whose start character was last on ``i_mac``, which the engine calls the head frame. With the walker on ``i_mac`` and its frame ending at the first control character, each decision below is about the head frame, except in the cycle in which the next start character is on ``i_mac``. Every request that would fall in that cycle is dropped, and a timestamp or an addend still waiting for its cycle is dropped at that start character. Cycles are counted from the start character on ``i_mac`` in cycle 0. The capture is latched in cycle K, which is 12 at 4 lanes and 0 at 8 lanes. The count is ready in cycle K + 3, the fraction of the egress time in cycle K + 2 and the whole egress time in cycle K + 4, and those of a time base two and four cycles after ``o_type_valid`` names it.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - request
     - cycle
   * - layout
     - with ``o_encap_valid``, and again with ``o_type_valid``, which adds the trailer when there is one
   * - spoil (drain)
     - with ``o_type_valid``
   * - spoil (not ready, 8 lanes only)
     - with ``o_type_valid``
   * - addend
     - the first cycle after ``o_type_valid`` that is at least cycle K + 3. For a one-step Sync that may be own, the first cycle that is at least cycle K + 2 and two cycles after ``o_type_valid``. A transparent Sync found to be own at ``o_hdr_valid`` sends the fraction again in that cycle. At 4 lanes that cycle is the addend deadline ``n_c + 8`` in every encapsulation, and the fraction is always ready by then. Over UDP it is also past ``n_s + 6``, and it meets the deadline because the overwrite is requested in the same cycle. At 8 lanes it meets both deadlines, with or without the overwrite in the same cycle (table below)
   * - correction apply
     - with ``o_hdr_valid``
   * - timestamp overwrite
     - the first cycle that is at least cycle K + 4, at least four cycles after ``o_type_valid`` and no earlier than ``o_hdr_valid``

At 4 lanes the addend comes in cycle 15 or later, because the capture is taken at the output. At 8 lanes every request meets its deadline (Edit engine, Request deadlines) in every encapsulation, tag count and start lane, which the table shows as the request's cycle and its deadline. The count addend is that of a transparent Sync or Delay_Req and of an own one-step Pdelay_Resp. The fraction is that of an own one-step Sync, and the fraction again that of a transparent Sync found to be own. The overwrite's deadline includes ``n_t + 4`` over IPv6, for a Sync of 44 octets with compensation octets, whose trailer is the earliest. A PTP message of the minimum length is assumed, and a longer one moves no field that a request touches except the trailer, which it moves later.

.. list-table:: Transmit requests at 8 lanes, cycle and deadline
   :header-rows: 1
   :widths: 13 6 8 12 12 12 13 12 12

   * - encapsulation
     - tags
     - start lane
     - layout
     - count addend
     - fraction
     - fraction again
     - correction apply
     - overwrite
   * - Ethernet
     - 0
     - 0
     - 3 / 5
     - 5 / 11
     - 6 / 11
     - 8 / 11
     - 8 / 13
     - 8 / 17
   * - Ethernet
     - 0
     - 4
     - 4 / 6
     - 6 / 12
     - 7 / 12
     - 8 / 12
     - 8 / 14
     - 9 / 17
   * - Ethernet
     - 1
     - 0
     - 4 / 6
     - 6 / 12
     - 7 / 12
     - 8 / 12
     - 8 / 14
     - 9 / 17
   * - Ethernet
     - 1
     - 4
     - 4 / 6
     - 6 / 12
     - 7 / 12
     - 9 / 12
     - 9 / 14
     - 9 / 18
   * - Ethernet
     - 2
     - 0
     - 4 / 6
     - 6 / 12
     - 7 / 12
     - 9 / 12
     - 9 / 14
     - 9 / 18
   * - Ethernet
     - 2
     - 4
     - 5 / 7
     - 7 / 13
     - 8 / 13
     - 9 / 13
     - 9 / 15
     - 10 / 18
   * - UDP/IPv4
     - 0
     - 0
     - 6 / 8
     - 9 / 12
     - 10 / 12
     - 11 / 12
     - 11 / 16
     - 12 / 16
   * - UDP/IPv4
     - 0
     - 4
     - 7 / 8
     - 9 / 12
     - 10 / 12
     - 12 / 15
     - 12 / 16
     - 12 / 16
   * - UDP/IPv4
     - 1
     - 0
     - 7 / 8
     - 9 / 12
     - 10 / 12
     - 12 / 15
     - 12 / 16
     - 12 / 16
   * - UDP/IPv4
     - 1
     - 4
     - 7 / 9
     - 10 / 13
     - 11 / 13
     - 12 / 13
     - 12 / 17
     - 13 / 17
   * - UDP/IPv4
     - 2
     - 0
     - 7 / 9
     - 10 / 13
     - 11 / 13
     - 12 / 13
     - 12 / 17
     - 13 / 17
   * - UDP/IPv4
     - 2
     - 4
     - 8 / 9
     - 10 / 13
     - 11 / 13
     - 13 / 16
     - 13 / 17
     - 13 / 17
   * - UDP/IPv6
     - 0
     - 0
     - 9 / 10
     - 11 / 14
     - 12 / 14
     - 14 / 17
     - 14 / 18
     - 14 / 18
   * - UDP/IPv6
     - 0
     - 4
     - 9 / 11
     - 12 / 15
     - 13 / 15
     - 14 / 15
     - 14 / 18
     - 15 / 18
   * - UDP/IPv6
     - 1
     - 0
     - 9 / 11
     - 12 / 15
     - 13 / 15
     - 14 / 15
     - 14 / 18
     - 15 / 18
   * - UDP/IPv6
     - 1
     - 4
     - 10 / 11
     - 12 / 15
     - 13 / 15
     - 15 / 18
     - 15 / 19
     - 15 / 19
   * - UDP/IPv6
     - 2
     - 0
     - 10 / 11
     - 12 / 15
     - 13 / 15
     - 15 / 18
     - 15 / 19
     - 15 / 19
   * - UDP/IPv6
     - 2
     - 4
     - 10 / 12
     - 13 / 16
     - 14 / 16
     - 15 / 16
     - 15 / 19
     - 16 / 19

A frame for which the engine has no request set (Edit engine, Request sets) is not edited. When it had an edit request, it leaves with its FCS inverted, and the engine's ``o_refused`` pulse is counted as ``TX_EDIT_REFUSED`` (Registers, Counters). Such a frame gives no ``o_drained`` pulse. Its insertion is made as usual.

The earliest edit request of the shim is the drain spoil with ``o_type_valid``, which comes in cycle 8 for an untagged Ethernet frame and later in every other encapsulation. The correction apply and the overwrite come in cycle 15 or later. A frame N is therefore refused only in this pattern: the frame before it (P) is an untagged Ethernet event message that is spoiled in a drain window in cycle 8 and ends by its word 8, N starts exactly 9 cycles after P, and the frame before P had an edit request and its last word in the cycle before P started. P is shorter than any legal frame, so only damaged input is refused. The frame after N always has a set, because the frame before P gives its set back after N's start.

At 8 lanes the earliest edit request is a spoil with ``o_type_valid``, in cycle 4 for an untagged Ethernet frame with a lane-0 start and later in every other case. A refusal of N in cycle m needs two frames that start in cycles m − 10 to m − 1, each with an edit request while it is the head frame (Edit engine, Request sets). With requests no earlier than cycle 4, this happens only in one pattern: the two frames are untagged Ethernet event messages with lane-0 starts in cycles m − 10 and m − 5, each spoiled in its cycle 4 and so no more than 5 words long before the next start, and the frame before them had an edit request and ended in the word of the start in cycle m − 10, with a terminate in lanes 0 to 3 and the start in lane 4. Such frames are runts on a damaged link. The frame after N has a set, because the frame that ended in cycle m − 10 gives its set back in cycle m + 1.

At 8 lanes a word with a terminate in lanes 0 to 3 and a start character in lane 4 ends the frame before it as an XGMII error (Receive parsing, Framing), so that frame is not inserted. Its edits are made, it keeps its own request set, and the new frame takes another, so no request reaches the other frame. The transmit side has no drop counter, so such a frame is counted only when it is refused a set.

Timestamp insertion
~~~~~~~~~~~~~~~~~~~

A frame whose walker drop reason is ``DROP_NONE``, whose message is an event message of a mapped time base i, and whose port has ``enable`` set, inserts at most one entry:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - frame
     - inserted when
     - ``consumer``
   * - own Sync with twoStepFlag set, own Delay_Req
     - always
     - ``CONS_XCHG``
   * - own Pdelay_Req, own Pdelay_Resp with twoStepFlag set
     - always
     - ``CONS_P2P``
   * - own Sync or Pdelay_Resp with twoStepFlag clear
     - never
     - 
   * - a frame that is not own, transparent or not
     - ``sw_timestamps`` is set
     - ``CONS_SW``

The insertion is one cycle of ``o_ins_valid``, three cycles after the word holding the frame's terminate is on ``i_mac``, so it precedes the frame's last word on ``o_pcs``. ``enable`` and ``sw_timestamps`` are read in the cycle before the insertion. At 8 lanes the insertion is written into the port's transmit crossing FIFO, and the store takes it from the FIFO's core side as a TX insert of the port (Wide clock domain, FIFO).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - field of ``o_ins``
     - value
   * - ``key.tx``
     - 1
   * - ``key.event_type``
     - messageType bits 1:0
   * - ``key.tb``
     - the time base i
   * - ``key.sequence_id``, ``key.source``
     - sequenceId and sourcePortIdentity of the message
   * - ``entry.ts``
     - T as {sec, ns, 16-bit fraction}
   * - ``entry.epoch``
     - the egress epoch
   * - ``entry.tc_edit``
     - 0
   * - ``entry.count``
     - Ce

Drain
~~~~~

A PTP event message has its FCS spoiled (inverted) when ``i_drain.all`` is set, or when its domainNumber maps to a time base i with ``i_drain.tb[i]`` set, with both read in the cycle in which the walker pulses ``o_type_valid``, as for classification. The header checks do not matter. The receiver drops such a frame, so no frame leaves with a time that a change of roles or transparent mode may have made wrong. Each spoiled frame gives one pulse on ``o_drained``, in the cycle in which its first FCS byte is on ``o_pcs``. Its edits and its insertion are made as usual.

Readiness
~~~~~~~~~

At 8 lanes the readiness rule of the RX shim chapter applies (Receive shim, Readiness). A frame that starts while its port is not ready has the FCS of a PTP event message spoiled with ``i_spoil_not_ready``, and no other edit and no insertion, whatever the configuration and the drain windows. Its pulse is on ``o_not_ready`` and is counted as ``TX_NOT_READY`` (Registers, Counters). It gives no ``o_drained`` pulse, even inside a drain window, so every spoiled frame is counted once. An own one-step Sync therefore never reaches a receiver with an originTimestamp of zero, and a transparent frame never reaches one without its egress addition.

Reset
~~~~~

The shim's reset is ``i_rst_n`` at 4 lanes and ``i_wide_rst_n`` at 8 lanes. While it is low, ``o_pcs`` is idle and ``o_ins_valid``, ``o_no_trailer``, ``o_drained``, ``o_refused`` and ``o_not_ready`` are zero. A frame cut by reset ends with an error column in the first reset cycle, and after reset every word from ``i_mac`` leaves as idle until the first start character, as the edit engine chapter specifies. A frame in progress when reset ends is therefore neither sent, edited, inserted nor counted, because the walker also waits for a start character. The interface chapter gives what a reset of the other domain does to an 8-lane shim (Clock and reset).

Build options
~~~~~~~~~~~~~

With ``USE_TC`` = 0 no frame is transparent. The readiness spoil of an 8-lane shim is kept in every build. With ``USE_P2P`` = 0 peer-delay messages are never own, so they are edited never and inserted only for software. With ``USE_IPV6`` = 0 IPv6 frames are not PTP and pass untouched.
