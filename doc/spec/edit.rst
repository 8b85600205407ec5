Edit engine
-----------

Both port shims pass XGMII through one edit engine, ``fz_edit``. The engine is a delay line of exactly 12 cycles of its clock on the XGMII word. Its parameter ``LANES`` gives the width: 4 lanes (36-bit ``fz_xgmii_t``) on the 10 Gb/s ports, clocked by ``i_clk``, and 8 lanes (72-bit ``fz_xgmii_wide_t``) on the 25 Gb/s ports, clocked by ``i_wide_clk``. One RTL serves both widths, and every rule of this chapter holds at both unless it names a width. Fields of a frame are changed in place as the frame moves through it: bytes are overwritten at given offsets, a signed amount is added to correctionField, the UDP checksum is kept valid and the FCS is updated. Preamble, control characters, frame length and gaps are never changed, and no frame is dropped. The shim that instantiates the engine decides which edits a frame receives. The engine only applies them.

Frame positions
~~~~~~~~~~~~~~~

At 4 lanes a start character is always in lane 0. At 8 lanes it is in lane 0 or lane 4. The word that holds the start character is word 0 of the frame. The start character takes the place of the first preamble octet, so the preamble and the start frame delimiter fill the seven lanes after it. Offsets in this chapter are frame byte offsets with destination address byte 0 at offset 0. With ``W`` the lane count and ``s`` the lane of the start character, byte ``b`` is in lane ``(s + 8 + b) mod W`` of word ``floor((s + 8 + b) / W)``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - width and start
     - byte ``b``
   * - 4 lanes
     - lane ``b mod 4`` of word ``2 + floor(b / 4)``
   * - 8 lanes, start in lane 0
     - lane ``b mod 8`` of word ``1 + floor(b / 8)``
   * - 8 lanes, start in lane 4
     - lane ``(b + 4) mod 8`` of word ``1 + floor((b + 4) / 8)``

Lane 0 is ``data[7:0]`` and ``ctrl[0]``.

Timing is stated in cycles relative to the frame: word ``n`` is at the input ``i_word`` in cycle ``n``, at stage ``k`` of the line in cycle ``n + k`` and on ``o_word`` in cycle ``n + 12``.

The last three steps of the line make the edits, each starting from registers:

1. From stage 9 to stage 10 the word is decoded. The engine finds the lanes that hold data bytes and FCS bytes, and for each data lane the field byte it would take and the request slot of its frame.
2. From stage 10 to stage 11 the field bytes of the requested edits are chosen and exclusive-ored with the arriving bytes, which gives the word's difference.
3. From stage 11 into the output register the difference is applied, the CRC of the difference is advanced and the FCS bytes are corrected.

The request slots give step 2 each edit as it will stand one cycle later, so a request takes effect as though every edit were made in step 3, and the deadlines below count from that step.

The frame's data bytes are the bytes from offset 0 up to the last byte before the FCS. The FCS is the four bytes before the terminate character. Only data bytes of the edited fields and FCS bytes are ever changed, and only where their lane carries a data character (``ctrl`` bit clear).

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 6 18 54

   * - port
     - dir
     - type
     - function
   * - ``LANES``
     - param
     - int
     - 4 or 8, the lanes of the XGMII word. Other values are refused at elaboration.
   * - ``USE_IPV6``
     - param
     - bit
     - 1 includes the IPv6 trailer logic; 0 removes it, and a layout with ``csum = CSUM_IPV6`` must not be given
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - clock and synchronous active-low reset of the engine's domain (``i_wide_clk`` and ``i_wide_rst_n`` at 8 lanes)
   * - ``i_word``
     - in
     - ``fz_xgmii_t`` or ``fz_xgmii_wide_t``
     - XGMII word entering the line
   * - ``o_word``
     - out
     - ``fz_xgmii_t`` or ``fz_xgmii_wide_t``
     - XGMII word leaving the line, ``i_word`` of 12 cycles earlier with edits, driven from a register
   * - ``i_layout_valid``
     - in
     - 1
     - writes ``i_layout`` for the head frame
   * - ``i_layout``
     - in
     - ``fz_edit_layout_t``
     - offsets of the fields that requests may touch (table below)
   * - ``i_corr_valid``
     - in
     - 1
     - writes ``i_corr_addend`` for the head frame
   * - ``i_corr_addend``
     - in
     - ``fz_corr_t``
     - amount added to correctionField modulo 2^64, in units of 2^-16 ns
   * - ``i_corr_apply``
     - in
     - 1
     - requests the correctionField edit of the head frame with the addend last written
   * - ``i_ovr_valid``
     - in
     - 1
     - requests the overwrite of the head frame's 10-byte timestamp field with ``i_ovr_value``
   * - ``i_ovr_value``
     - in
     - 80
     - ``{seconds[47:0], nanoseconds[31:0]}``, written big-endian from ``ovr_off``
   * - ``i_spoil``
     - in
     - 1
     - requests that the head frame's FCS be inverted
   * - ``i_spoil_not_ready``
     - in
     - 1
     - requests that the head frame's FCS be inverted because its port is not ready. Only 8-lane shims drive it, and 4-lane shims tie it low.
   * - ``o_no_trailer``
     - out
     - 1
     - one-cycle pulse for an overwrite made on an IPv6 frame whose layout has no trailer, in the cycle in which the first timestamp byte is on ``o_word``
   * - ``o_spoiled``
     - out
     - 1
     - one-cycle pulse for each frame with a request set whose FCS was inverted by ``i_spoil`` and that had no ``i_spoil_not_ready``, in the cycle in which its first FCS byte is on ``o_word``
   * - ``o_spoiled_not_ready``
     - out
     - 1
     - one-cycle pulse for each frame with a request set whose FCS was inverted by ``i_spoil_not_ready``, in the cycle in which its first FCS byte is on ``o_word``
   * - ``o_refused``
     - out
     - 1
     - one-cycle pulse for each frame without a request set that had an edit request and whose FCS was inverted, in the cycle in which its first FCS byte is on ``o_word``

The head frame is the frame whose start character was at ``i_word`` most recently, the current cycle included. Every request applies to the head frame, so a request made in a cycle with a start character at ``i_word`` applies to that new frame. A request must be made while its frame is the head frame and no later than its deadline below. The requests of a frame are kept in its request set, described under Request sets.

.. list-table:: ``fz_edit_layout_t``
   :header-rows: 1
   :widths: 18 10 72

   * - field
     - bits
     - meaning
   * - ``csum``
     - 2
     - ``CSUM_NONE`` (Ethernet encapsulation or no checksum upkeep), ``CSUM_IPV4`` or ``CSUM_IPV6``
   * - ``csum_off``
     - 11
     - offset of the UDP checksum, even
   * - ``corr_off``
     - 11
     - offset of correctionField (8 bytes), even
   * - ``ovr_off``
     - 11
     - offset of the timestamp field (10 bytes), even
   * - ``trailer``
     - 1
     - the IPv6 frame carries two compensation octets after the PTP message
   * - ``trailer_off``
     - 11
     - offset of the compensation octets, even or odd

The fields that a frame's requests change must not overlap. An assertion flags a data lane that two requested fields would write.

Correction edit
~~~~~~~~~~~~~~~

When ``i_corr_apply`` has been requested, the 8 bytes at ``corr_off`` are read as a big-endian 64-bit number ``old`` and replaced by ``new = (old + addend) mod 2^64``. The carry ``c`` is bit 64 of ``old + addend``.

Timestamp overwrite
~~~~~~~~~~~~~~~~~~~

When ``i_ovr_valid`` has been requested, the 10 bytes at ``ovr_off`` are replaced by ``i_ovr_value``, most significant byte first (seconds, then nanoseconds). The engine does not check the value.

UDP checksum
~~~~~~~~~~~~

The checksum field is changed only when the frame has an apply or overwrite request and ``csum`` is not ``CSUM_NONE``. Ones' complement arithmetic below is modulo 65535 on 16-bit words aligned to even frame offsets. Because the UDP header starts at an even offset in every encapsulation, these are the checksum's own words. ``HC`` is the checksum as it arrives and ``~`` is the 16-bit complement.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - ``csum``
     - requests
     - checksum leaving the engine
   * - IPv4
     - overwrite
     - 0x0000
   * - IPv4
     - correction only
     - ``HC`` if ``HC`` is 0x0000, else the incremental result
   * - IPv6
     - correction only
     - the incremental result
   * - IPv6
     - overwrite
     - ``HC``, and the trailer is adjusted if the layout has one, otherwise ``o_no_trailer`` is pulsed and the checksum is left wrong

The incremental result uses the identity that a 64-bit field's contribution to the ones' complement sum is its value modulo 65535, so the correction edit changes the sum by ``D = addend - c`` (modulo 65535). With ``R = (~HC + D) mod 65535``, the new checksum is 0xFFFF when ``R`` is 0 and ``~R`` otherwise, so a checksum that computes to zero is sent as 0xFFFF. If ``HC`` was correct for the arriving frame, the result equals the checksum recomputed over the edited frame from scratch, and a wrong checksum stays wrong by the same amount.

When a timestamp overwrite occurs on IPv6, the checksum field keeps its value and the two compensation octets absorb the change. Let ``D`` be the change of the ones' complement sum made by the edits of the frame, that is the sum of the five new timestamp words less the five old ones, plus ``addend - c`` when a correction edit is also applied. If the trailer offset is odd, ``D`` is byte-swapped first, because the octets then straddle two checksum words. With ``T`` the trailer as it arrives, the new trailer is ``T`` when ``D`` is 0 modulo 65535, and otherwise the value in 0x0001 to 0xFFFF that is congruent to ``T - D``, so a result of 0 modulo 65535 is sent as 0xFFFF.

FCS
~~~

The engine runs CRC-32 over the difference between the edited and the arriving data bytes (their bitwise exclusive or, zero where nothing changed), with initial value zero, the reflected Ethernet polynomial and no final inversion, and exclusive-ors the result into the FCS bytes, least significant byte into the first FCS byte. By the linearity of the CRC, a correct FCS becomes the FCS of the edited frame, and a wrong FCS stays wrong by the same pattern. A frame with ``i_spoil`` or ``i_spoil_not_ready`` requested has its resulting FCS inverted (exclusive or with 0xFFFFFFFF) once, and causes one pulse, on ``o_spoiled_not_ready`` when ``i_spoil_not_ready`` was among the requests and on ``o_spoiled`` otherwise. The FCS bytes that are changed or inverted are those in the word that holds destination address byte 0 or later (word 2 at 4 lanes, word 1 at 8 lanes), and only in lanes that carry a data character.

Request deadlines
~~~~~~~~~~~~~~~~~

Each request must be made no later than the cycle given below, measured from the frame's words. ``n_c``, ``n_o``, ``n_s``, ``n_t`` and ``n_f`` are the words holding the first byte of correctionField, of the timestamp field, of the UDP checksum, of the compensation octets and of the FCS. At 8 lanes the engine takes the arriving field bytes one stage later than at 4 lanes, so the layout may come one cycle later. A request made after its deadline gives an undefined result for that frame and is flagged by an assertion. The trailer's arithmetic needs the overwrite, the addend and the apply six cycles before the compensation octets reach the select stage. At 4 lanes the octets are at least 11 words behind the checksum, so ``n_t + 4`` is never the earliest deadline there, while at 8 lanes they can be 5 words behind it and ``n_t + 4`` is then ``n_s + 9``. The layout and the addend may be written again before their deadlines, and the last value written counts. A frame is edited only after its layout has been written, and ``i_corr_apply`` and ``i_corr_valid`` may come in either order.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - request
     - latest cycle
   * - layout
     - ``n + 1`` at 4 lanes and ``n + 2`` at 8 lanes, for the lowest word ``n`` among the fields that the frame's requests touch. A later write may add the trailer, by ``n_t + 1`` at 4 lanes and ``n_t + 2`` at 8 lanes, and must keep the other fields
   * - addend (``i_corr_valid``)
     - ``n_c + 8``, and ``n_s + 6`` when ``csum`` is not ``CSUM_NONE`` and no overwrite has been requested. An overwrite requested in the same cycle as the addend counts as requested. With an overwrite on a layout with a trailer, also ``n_t + 2`` at 4 lanes and ``n_t + 4`` at 8 lanes
   * - ``i_corr_apply``
     - ``n_c + 10``, and ``n_s + 10`` when ``csum`` is not ``CSUM_NONE``. With an overwrite on a layout with a trailer, also ``n_t + 4``
   * - ``i_ovr_valid``
     - ``n_o + 10``, and ``n_s + 10`` when ``csum`` is not ``CSUM_NONE``. On a layout with a trailer, also ``n_t + 4``
   * - ``i_spoil``, ``i_spoil_not_ready``
     - ``n_f + 10``

Request sets
~~~~~~~~~~~~

A frame runs from its start character up to and including the first terminate character after it. Its words are the start word, the word of that terminate and every word between, so the start word may also be the last word. When another start character comes first, the frame ends before it: with the word before that start, or with lanes 0 to 3 of the start word when the start is in lane 4. At 8 lanes one word can therefore hold the last bytes of a frame, in lanes 0 to 3, and a lane-4 start of the next frame. Such a word is the last word of the first frame and word 0 of the second. A word with start characters in both lane 0 and lane 4 starts two frames: the one in lane 0 ends with lanes 0 to 3 as a runt that takes no set and never becomes the head frame, and the one in lane 4 is word 0 of the next frame. A start character in any other lane is not a start. A terminate and a start in one word leave a gap of at most 4 octets, and the receive side of a legal link sees gaps of 5 octets or more, so the engine meets such words only from damaged links. Words between frames are gap words. The edit requests are ``i_corr_apply``, ``i_ovr_valid``, ``i_spoil`` and ``i_spoil_not_ready``. A layout or an addend alone changes nothing and is not an edit request.

The engine keeps two request sets at 4 lanes and three at 8 lanes. Each frame takes a set in the cycle in which its start character is at ``i_word``, and the set then holds every request made for the frame. A set stays held by its frame as follows:

* A frame that has had no edit request by the next start character gives its set back in the cycle of that start character, and its words from then on are treated as words of a frame without a set. Because such a frame has no edit, its output does not change.
* A frame with an edit request holds its set through cycle ``e + 10``, where ``e`` is the cycle in which its last word was at ``i_word``, because the select stage reads the set until then.

A start character in cycle ``m`` takes a set that no frame holds in cycle ``m``, after the set of the previous frame has been given back if it is given back in that cycle. When no set is free, the new frame has no set. The previous frame's last word is at ``i_word`` no later than cycle ``m - 1``, or in cycle ``m`` when it shares the start word.

At 4 lanes a frame whose start character comes at least 10 cycles after the previous one always has a set. Every frame that can carry a PTP event message is longer than that, so legal traffic never meets a frame without a set. More exactly, a frame that starts in cycle ``m`` can be refused only when the previous frame started in cycle ``m - 9`` or later and either had an edit request by cycle ``m - 1`` or had no set itself. A run of refused frames therefore always begins after a frame that made an edit request within 8 cycles of its start character.

At 8 lanes every set held in cycle ``m`` belongs to a frame whose last word was at ``i_word`` in cycle ``m - 10`` or later. A frame that starts in cycle ``m`` can therefore be refused only when two frames started in cycles ``m - 10`` to ``m - 1`` and the earlier of them made an edit request before the next start character. Legal frames start at least 10 cycles apart (see Set count), so only damaged input is refused.

Which frames can meet these conditions depends on how early the shim makes its requests, and each shim chapter says so under Request timing.

All requests made for a frame without a set are ignored, and none of its bytes is edited. When such a frame has an edit request while it is the head frame, its FCS bytes are inverted where ``i_spoil`` would invert them, ``o_refused`` pulses once in the cycle in which its first FCS byte is on ``o_word``, and neither ``o_spoiled`` nor ``o_spoiled_not_ready`` pulses. The receiver then drops the frame, so it cannot leave with a wrong time or with another frame's edit. A frame whose terminate character is in the word of destination address byte 0 (word 2 at 4 lanes, word 1 at 8 lanes) still has the bytes before it in that word inverted, but gives no pulse, because a pulse is given only for a frame whose terminate comes after that word. At 8 lanes the first FCS byte can be in the terminate's own word, and the pulse then comes in that word. A frame whose terminate comes before that word, or with no terminate, has nothing inverted and gives no pulse. The shims count the pulses in the port counters ``RX_EDIT_REFUSED`` and ``TX_EDIT_REFUSED`` (Registers, Counters), so a refused frame without an FCS is not counted. Such a frame was cut short or lost its terminate, and the receiver drops it without the inverted FCS.

Set count
~~~~~~~~~

Starts one cycle apart can put a frame's word at every stage from 0 to 10 while each of those frames still needs its set, so a line that never refused would need eleven sets. Each set holds the layout, the addend, the timestamp and the checksum and trailer arithmetic of a frame, and the engine is instantiated in both shims of every port. A few sets and a refusal cost far fewer cells and keep a single rule for verification. The count at each width follows from the closest starts of legal frames.

At 4 lanes starts are in lane 0 only, so legal frames of at least 64 octets start at least 80 octets (20 words) apart, far above the 10 cycles that two sets need.

At 8 lanes a minimum frame of 64 octets with its start character, preamble and SFD fills exactly 9 words, so its terminate is in word 9. The next start comes at least 5 octets after the terminate and must be in lane 0 or 4, so legal starts are at least 80 octets (10 words) apart, and every frame of 64 to 67 octets ends in word 9. A frame that starts in cycle ``m`` and has an edit request holds its set through cycle ``m + 19``, and the start two frames later is in cycle ``m + 20`` or later. More generally, for every legal frame the start two frames later comes at least 11 cycles after its last word, and in back-to-back minimum frames it comes exactly 11 cycles after it. Two sets would therefore carry legal traffic with no cycle to spare: a hold one cycle longer would refuse every third frame with an edit request. The engine keeps three sets at 8 lanes, so that a refusal needs two starts within ten cycles, which only frames of at most 9 words give.

Short frames
~~~~~~~~~~~~

Only data bytes are changed. When a frame's data bytes end before the end of correctionField, of the timestamp field or of the compensation octets, that field keeps its arriving bytes, and a correction left out this way causes no checksum change. The engine learns the frame end only after it has decided the checksum of an overwrite request, so an IPv4 checksum is still set to 0x0000 (which is always valid), and an IPv6 checksum is still left unchanged with no trailer written, which leaves it wrong if correctionField was changed. A field byte that arrives as a control character is not changed either, and the UDP checksum of such a frame is not kept valid. The FCS is updated for the bytes that did change, so a correct FCS stays correct.

A frame that the next start character ends has no FCS, and its data bytes run to the end of its last word, or to lane 3 of the start word when a lane-4 start ends it. It is treated as a short frame whose data bytes end there: a field that runs past its last word keeps its arriving bytes, with the checksum consequences above, and the fields before that are edited as usual. Error, idle and other control characters inside a frame do not end it, and only their lanes are left unchanged.

Reset
~~~~~

While ``i_rst_n`` is low the output register is loaded with idle words (0x07 in every lane, every ``ctrl`` bit set), and the line and all requests are cleared. The output is inside a frame from a word with a start character that no terminate follows in the same word, up to the word before the one holding its terminate. If ``o_word`` is inside a frame at the first clock edge of a reset, the output register is loaded with an error column instead (0xFE in every lane, every ``ctrl`` bit set), so the cut frame ends with error characters in the first reset cycle.

After reset every input word is replaced by an idle word until the first word with a start character, which passes, and from then on frames pass normally. When that start is in lane 4, lanes 0 to 3 of its word are replaced by idle. So a frame in progress when reset ends leaves as idle up to and including its terminate, error or sequence words in the gap leave as idle, and a frame that starts in the first cycle after reset is carried normally.

Testbench
~~~~~~~~~

The engine has its own testbench, ``tb_edit``, run by ``make test`` in both simulators, and again as ``tb_edit_no_ipv6`` on the engine built with ``USE_IPV6`` = 0 and without IPv6 frames. It drives back-to-back frames (Ethernet, UDP over IPv4 and IPv6, zero to two VLAN tags, minimum-size frames with no idle word between them, odd message lengths, good and bad UDP checksums, IPv4 checksums of zero, good and bad FCS) with random requests placed anywhere inside their deadlines, and resets in mid-traffic. A reference inside the testbench applies the rules of this chapter to each frame and recomputes the UDP checksum, the compensation octets and the CRC-32 of the edited frame from scratch, and every output word and event pulse is compared bit for bit. Directed frames make the checksum and the trailer compute to zero, keep a zero trailer on a zero change, keep a zero IPv4 checksum, end the data inside the edited fields, and put an error character among the FCS bytes. Bursts of one to six runts (1 to 15 words, with and without a terminate, some with an error character, starts down to one cycle apart) come before about one frame in seven, and each runt may have a spoil request or a layout alone. The testbench keeps the two request sets by the rule of Request sets, so a frame or runt without a set is expected unchanged apart from its inverted FCS and its ``o_refused`` pulse. The run fails if any of these cases is not reached, among them a frame with edits and a runt with a spoil refused a set, and a frame edited right after a runt.

The bench covers 4 lanes only. An 8-lane bench, ``tb_edit_wide``, is planned with the same reference at 8 lanes, lane-4 starts, three request sets, back-to-back minimum frames 10 words apart with an edit request on every frame, words holding a terminate and a start, and the readiness spoil. It is not yet written.
