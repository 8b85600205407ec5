Receive parsing
---------------

Every RX shim walks the headers of each frame word by word as it enters from the PCS, recognizes PTP messages, extracts the common header and checks the frame. The walk never stalls or changes the frame. Its results decide whether the RX timestamp unit edits correctionField and inserts a timestamp into the store, and each PTP frame produces exactly one pulse on the port's drop vector, which the counters take (a frame that starts while a wide port is not ready excepted, see Receive shim, Readiness). The same header walker runs in the TX shims, at 4 lanes on the 10 Gb/s ports and at 8 lanes on the 25 Gb/s ports, and the CPU path applies the same field rules at 64 bits.

Framing
~~~~~~~

A frame begins with a start character (0xFB with its control bit set) in lane 0, or at 8 lanes in lane 0 or lane 4. The start character and the seven lanes after it hold the preamble and SFD, which are not checked. Frame byte k, counted from the first byte of the destination address, is in the lane and word that Edit engine, Frame positions, gives: at 4 lanes in lane k mod 4 of the word that follows the start word by 2 + floor(k / 4) words. The frame ends at the first control character after the start character:

* a terminate character (0xFD) in lane j ends the frame normally, and the bytes in lanes below j are its last bytes;
* any other control character (error 0xFE, idle, sequence, or a start character) ends the frame with an XGMII error. A start character that ends a frame this way also begins the next frame, which is walked like any other. After any other ending character the bytes up to the next start character are ignored.

At 8 lanes a word can hold a terminate in lanes 0 to 3 and a start character in lane 4. The gap between the two frames is then at most 4 octets, shorter than any gap of a legal link, so the word is damaged input. The frame that the terminate ends is ended with an XGMII error although its terminate is in place, and the start character begins the next frame, which is walked like any other.

Header bytes are read in four-byte groups that begin at offsets 2 modulo 4, so at 4 lanes every group is completed by lanes 0 and 1 of an XGMII word, and at 8 lanes by lane 1 or lane 5. A group is read only when every lane of the word that completes it carries a data character. A byte that shares its word with the ending control character, or whose group is completed by that word, is therefore never read, and a field that is not read counts as absent.

The frame length is the number of bytes from the destination address through the FCS, saturating at 65,535. The FCS is correct when the IEEE 802.3 CRC-32 over all these bytes, FCS included, leaves the usual residue. Words outside a frame are ignored, and a frame that ends inside its preamble has length zero and is not PTP.

Recognition
~~~~~~~~~~~

Byte offsets below are from the first byte of the destination address. After the source address the walker accepts up to two VLAN tags: an outer tag with TPID 0x8100 or 0x88A8, and an inner tag with TPID 0x8100. The EtherType after the tags (at offset 12 + 4v, where v is the number of tags) selects one of the three encapsulations of Analysis of IEEE 1588v2 message encapsulation and contents, section 1:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - EtherType
     - the frame is PTP when
   * - 0x88F7
     - always. The PTP message starts at offset 14 + 4v.
   * - 0x0800
     - the IP version is 4, IHL is 5 or more, the fragment offset is zero, the protocol is 17 (UDP), and the UDP destination port is 319 or 320. The UDP header starts at 4 x IHL bytes after the IP header, so options are skipped.
   * - 0x86DD
     - ``USE_IPV6`` is 1, the IP version is 6, and after the fixed header and any chain of hop-by-hop (0), routing (43), fragment (44) and destination-options (60) headers, each 8 x (Hdr Ext Len + 1) bytes long, the next header is 17 (UDP) with destination port 319 or 320.
   * - any other
     - never. A third tag, an inner tag with TPID 0x88A8, and an EtherType below 0x0600 all fall here.

A frame that is not PTP passes the shim untouched and is not counted. This includes IPv4 fragments other than the first, IPv4 headers with IHL below 5, every IPv6 frame when ``USE_IPV6`` is 0, UDP to other ports, and a frame in which the EtherType, any IP header field needed to reach the UDP header, or the UDP destination port is absent. The UDP source port, the IPv4 header checksum and the UDP checksum are not checked.

A PTP message is an event message when its messageType is 0 to 3 (Sync, Delay_Req, Pdelay_Req, Pdelay_Resp) and it arrived over Ethernet or to UDP port 319. An event messageType that arrives to UDP port 320 is handled as a general message. Only event messages are timestamped or edited.

Common header fields
~~~~~~~~~~~~~~~~~~~~

The walker extracts these fields of the 34-byte common header (Analysis of IEEE 1588v2 message encapsulation and contents, section 2.1, and PTP message formats, chapter 4, section 4.1). Offsets are from the first byte of the PTP message.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - offset
     - field
     - use
   * - 0
     - messageType (bits 3:0)
     - message class, minimum length, timestamp and edit rules. transportSpecific (bits 7:4) is ignored.
   * - 1
     - versionPTP (bits 3:0)
     - must be 2. minorVersionPTP (bits 7:4) is ignored.
   * - 2
     - messageLength
     - checked against the type and the frame
   * - 4
     - domainNumber
     - mapped to a time base
   * - 6
     - flagField
     - not used by the RX shim
   * - 8
     - correctionField
     - edited in a transparent time base
   * - 20
     - sourcePortIdentity
     - part of the store key
   * - 30
     - sequenceId
     - part of the store key
   * - 33
     - logMessageInterval
     - not used by the RX shim

Checks and drop reasons
~~~~~~~~~~~~~~~~~~~~~~~

Every PTP frame is checked, and the first rule in the table that it fails gives its drop reason. A frame that fails a check is still passed to the MAC, but it changes no state other than its drop counter: no timestamp is inserted for it. The code is the value of ``fz_drop_e`` and the index of the pulse on the port's drop vector.

.. list-table::
   :header-rows: 1
   :widths: 6 18 76

   * - code
     - reason
     - the frame fails when
   * - 1
     - ``DROP_XGMII``
     - it ended with a control character other than a terminate, or at 8 lanes its terminate shares its word with the next start character (see Framing)
   * - 2
     - ``DROP_FCS``
     - its FCS is wrong
   * - 7
     - ``DROP_IPV4_OPT``
     - IPv4 with IHL above 5. PTP over IPv4 with options is recognized and counted, and not used.
   * - 8
     - ``DROP_IPV4_FRAG``
     - IPv4 with the more-fragments flag set (a first fragment)
   * - 10
     - ``DROP_IPV6_EXT``
     - IPv6 whose UDP header follows one or more extension headers
   * - 4
     - ``DROP_LEN_FRAME``
     - the frame length is below the PTP offset plus 38, so the common header is not followed by at least four more bytes
   * - 9
     - ``DROP_UDP_LEN``
     - the UDP length differs from the IP payload length (IPv4 total length less 4 x IHL, IPv6 payload length), or the IP packet (IPv4 total length, or 40 plus the IPv6 payload length) extends past the last byte before the FCS
   * - 3
     - ``DROP_VERSION``
     - versionPTP is not 2
   * - 5
     - ``DROP_LEN_TYPE``
     - messageLength is below the minimum for its messageType: 44 for Sync, Delay_Req, Follow_Up and Signaling, 54 for Pdelay_Req, Pdelay_Resp, Delay_Resp and Pdelay_Resp_Follow_Up, 64 for Announce, 48 for Management and 34 for the reserved types
   * - 4
     - ``DROP_LEN_FRAME``
     - over UDP, messageLength plus 8 exceeds the UDP length. Over Ethernet, the PTP offset plus messageLength plus 4 exceeds the frame length. Bytes after the message (padding, the IPv6 event trailer) are allowed.
   * - 6
     - ``DROP_DOMAIN``
     - domainNumber is not in the domain table (see below)

A frame that passes every check pulses code 0 (``DROP_NONE``), so the counter at index 0 counts good PTP frames. The pulse comes four cycles after the word holding the frame's ending control character is on ``i_pcs_rx``, in the same cycle as any timestamp insertion for the frame. A non-PTP frame gives no pulse.

Domain table
~~~~~~~~~~~~

The four time bases share one table, common to all ports. Entry i holds ``cfg.tb[i].map_valid`` and ``cfg.tb[i].domain``. A domainNumber maps to the lowest i whose entry is valid and holds that number. The table is read in the cycle of ``o_type_valid``, two cycles after the word that completes the group of domainNumber (PTP offsets 4 to 7) is on ``i_pcs_rx``, so a write to it applies to every frame for which it is read after the write.

Header walker
~~~~~~~~~~~~~

The walker module (fz_hdr_walk) is shared by the RX and TX shims. It takes one XGMII word of 4 or 8 lanes per cycle (parameter ``LANES``), and every output is registered. Every pulse below comes one cycle after the walker's input word named in it, at both widths. The RX shim feeds it the input word registered once.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - output
     - meaning
   * - ``o_start``
     - pulse, one cycle after a start character that begins a frame
   * - ``o_hdr``
     - encapsulation, VLAN count, UDP and PTP byte offsets, IP and UDP lengths, UDP checksum, and the common header fields. Each field is valid from the cycle after the word that completes its group and holds until the next frame reaches it.
   * - ``o_encap_valid``
     - pulse, one cycle after the word holding the PTP EtherType or the UDP destination port of a PTP frame. The encapsulation, the VLAN count, ``udp_off`` and, over Ethernet, ``ptp_off`` are valid. Over UDP the PTP message starts 8 bytes after ``udp_off``.
   * - ``o_type_valid``
     - pulse, one cycle after the word that completes the group of domainNumber (PTP offsets 4 to 7). messageType, versionPTP, messageLength, domainNumber, flagField, the offsets and the encapsulation are valid.
   * - ``o_corr_room``
     - pulse, one cycle after the word that completes the group of PTP offsets 16 to 19, so correctionField is followed by at least four bytes
   * - ``o_early_drop``
     - the first failed check among those decided by the header so far (IPv4 options and fragment, IPv6 extension headers, UDP length against the IP payload length, versionPTP, messageLength against the type, messageLength against the UDP length). Valid with ``o_type_valid``.
   * - ``o_hdr_valid``
     - pulse, one cycle after the word that completes the group of PTP offsets 32 to 35, when the whole common header has been read
   * - ``o_end``, ``o_ptp``, ``o_frame_len``, ``o_fcs_ok``, ``o_drop``
     - pulse two cycles after the word that ends the frame, with the PTP flag, the frame length, the FCS result and the drop reason by the table above without the domain check. ``o_drop`` is ``DROP_NONE`` for a frame that is not PTP.

The byte offset of each header section is 2 modulo 4, because the Ethernet header with its tags is 14 + 4v bytes long and every later section is a multiple of four bytes. At 4 lanes the walker therefore assembles each section word from lanes 2 and 3 of one XGMII word and lanes 0 and 1 of the next, and every field sits at a fixed position in these words. At 8 lanes a section word is either lanes 2 to 5 of one word or lanes 6 and 7 of one word and lanes 0 and 1 of the next. Which of the two it is depends on the start lane and on the section's offset modulo 8, so the 8-lane walker keeps both alignments.
