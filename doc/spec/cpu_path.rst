CPU path
--------

The switch traps PTP frames to its CPU port, and the block receives them on the trapped-frame stream (``i_cpu_in_t*``). The receive unit (fz_msg_rx) parses and checks each frame, looks up the receive timestamp of an event message in the timestamp store and hands the message to the exchange unit, to the Delay_Resp responder, to the peer-delay unit or to software. The frame generator (fz_msg_gen) builds every frame that the block sends from descriptors issued by the exchange and peer-delay units, adds the frames that software writes into the transmit buffer, and sends them on the generated-frame stream (``o_cpu_out_t*``). The switch forwards each generated frame out of the port named in its side band.

Streams
~~~~~~~

Both streams are AXI4-Stream with 64-bit data. A frame runs from the first octet of the destination address through the last octet before the FCS, with no preamble and no FCS. Octet n of a frame is carried in beat n / 8 (integer division), in ``tdata[8*(n mod 8)+7 : 8*(n mod 8)]``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - signal
     - meaning
   * - ``tkeep[7:0]``
     - all ones on every beat but the last. On the last beat a run of ones from bit 0, one bit per valid octet.
   * - ``tlast``
     - set on the last beat of a frame
   * - ``tuser[2:0]``
     - trapped-frame stream: the ingress port (0 to 7), read on the first beat. Generated-frame stream: the egress port, on every beat of the frame.
   * - ``tuser[3]``
     - trapped-frame stream: start of frame, set on the first beat of every frame. Generated-frame stream: abort, set only on the abort beat described below.

While ``i_rst_n`` is low, ``o_cpu_in_tready`` and ``o_cpu_out_tvalid`` are low. The first transfer on the generated-frame stream after reset is a single beat with ``tlast`` set, ``tkeep`` zero, ``tdata`` zero and ``tuser`` equal to 0x8. It ends any frame that the reset cut in the switch, which drops a frame whose last beat has the abort bit. After reset the receive unit drops trapped-frame beats until one has the start-of-frame bit. Reset empties the software receive queue and every queue of both units. Descriptors and send requests that were taken but not fully sent are lost, and the busy bits of the transmit buffer are clear.

Receive unit
~~~~~~~~~~~~

Framing
^^^^^^^

A frame starts with a beat that has ``tuser[3]`` set and ends with the next beat that has ``tlast`` set. Its length in octets is eight times the number of beats before the last plus the number of ones in the last ``tkeep``. The ingress port is ``tuser[2:0]`` of the first beat. A beat that arrives outside a frame without the start-of-frame bit is dropped and counted nowhere. A frame is malformed at the stream level when:

* a beat with the start-of-frame bit arrives before its ``tlast``. The cut frame is malformed and the new beat starts the next frame. When that new beat also has ``tlast``, the one-beat frame is dropped and counted nowhere;
* a beat other than the last has ``tkeep`` not all ones, or the last beat has ``tkeep`` zero or not a run of ones from bit 0;
* it is shorter than 14 octets or longer than 2,048 octets.

``o_cpu_in_tready`` is low in reset, in the first cycle after it, and while the stream is stalled (see Stalls).

Parsing
^^^^^^^

Each frame is walked with the rules of the receive parser, except for two simplifications listed at the end of this section. After the source address come up to two VLAN tags: a first tag with TPID 0x8100 or 0x88A8, and a second tag with TPID 0x8100. The next EtherType selects the encapsulation.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - EtherType
     - rule
   * - 0x88F7
     - Ethernet encapsulation. The PTP message starts right after the EtherType.
   * - 0x0800
     - IPv4. A header whose version is not 4 or whose IHL is below 5, a protocol other than 17 (UDP), or a non-zero fragment offset makes the frame not PTP. Otherwise an IHL above 5 makes it malformed. Otherwise the UDP header follows the 20-octet IPv4 header, and the frame is PTP when its destination port is 319 (event) or 320 (general).
   * - 0x86DD
     - IPv6, only when ``USE_IPV6`` is 1. A version other than 6 makes the frame not PTP. A next header of 17 is followed by the UDP header at 40 octets, and the frame is PTP when its destination port is 319 or 320. A next header of 0, 43, 44 or 60 (extension headers) makes the frame malformed. Any other value makes the frame not PTP.
   * - other
     - not PTP. With ``USE_IPV6`` equal to 0, EtherType 0x86DD is in this row.

A frame that ends before its EtherType, before the end of its IP header or before the end of its UDP destination port is not PTP. A PTP frame is malformed when any of these holds:

* the IPv4 more-fragments flag is set;
* IPv4: the UDP length differs from the IPv4 total length less 20. IPv6: the UDP length differs from the payload length;
* IPv4 or IPv6: the IP packet runs past the end of the frame (IP header offset plus total length, or plus 40 and payload length, exceeds the frame length);
* versionPTP (the low four bits of PTP octet 1) is not 2;
* messageLength is below the minimum for the messageType: 44 for Sync, Delay_Req, Follow_Up and Signaling, 54 for Pdelay_Req, Pdelay_Resp, Delay_Resp and Pdelay_Resp_Follow_Up, 64 for Announce, 48 for Management and 34 for any other type;
* UDP: messageLength plus 8 exceeds the UDP length. Ethernet: the PTP offset plus messageLength exceeds the frame length;
* the frame ends before the end of its UDP header or of the 34-octet PTP header.

A frame that is neither PTP nor malformed goes to software as it is, with no timestamp. The receive unit reads every field at a fixed offset for the encapsulation and tag count, so it differs from the receive parser in two cases. An IPv4 frame with version 4, protocol 17, a zero fragment offset and an IHL above 5 is malformed whatever its UDP ports. An IPv6 frame whose first next header is an extension header is malformed whatever follows. The switch traps neither kind of frame in normal operation.

A malformed frame pulses ``o_malformed[port]`` once, for the ingress port read from its first beat, and has no other effect: no lookup, no message and no queue entry. A frame with an ingress port of ``NUM_PORTS`` or more is malformed and counted nowhere.

Classification
^^^^^^^^^^^^^^

The domainNumber of a PTP frame is mapped to a time base through the domain table: the lowest index i with ``cfg.tb[i].map_valid`` set and ``cfg.tb[i].domain`` equal to domainNumber. The context is (ingress port, time base), with role ``cfg.ctx[port][i].role``. The first matching row below gives the destination.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - messageType
     - condition
     - destination
   * - any
     - not PTP, or ``cfg.port[port].enable`` clear, or domain not mapped
     - software
   * - Sync, Follow_Up, Delay_Resp
     - role slave
     - ``o_slave_msg``
   * - Delay_Req
     - role master
     - ``o_delay_req_msg``
   * - Pdelay_Req, Pdelay_Resp, Pdelay_Resp_Follow_Up
     - ``USE_P2P`` and ``cfg.port[port].peer_enable``
     - ``o_peer_msg``
   * - any other
     - 
     - software

Announce, Signaling, Management and reserved message types therefore go to software, and so does a timed message whose context role does not consume it (a Sync on a master or disabled context, for example). A frame on a port whose time base is in a transparent mode is classified the same way. Every frame for software is queued with all its octets as received, whatever its type, TLVs or length.

The destination does not depend on messageLength. A message for a hardware destination whose messageLength is above the minimum for its type carries TLVs after its body, which the hardware does not read. Such a message goes to its hardware destination as any other, and a copy of the frame also goes to software, with all its octets as received and with the receive timestamp of the message when it has one. The copy passes the token bucket and the room check of the software receive queue like any frame for software. When the copy is dropped, the drop is counted as for any frame for software, and the message still goes to its hardware destination.

Timestamp lookup
^^^^^^^^^^^^^^^^

A PTP event message (messageType 0 to 3) that comes from an enabled port, has a mapped domain and is not dropped looks up its receive timestamp, whatever its destination. The request on ``o_lookup`` carries the ingress port and the key: ``tx`` 0, ``event_type`` equal to messageType, ``tb`` the mapped time base, sequenceId and sourcePortIdentity. Lookups are issued in frame order, and a hit removes the entry from the store. No other frame is looked up.

When the result hits, the message carries ``rx_valid`` 1 and the entry. The software copy of a message with TLVs carries the same entry in its record, from the same lookup. With ``USE_TC`` set and the entry's ``tc_edit`` flag set, the entry's ``count`` is added back to correctionField modulo 2^64 before the message is passed to a hardware destination, because the receive shim subtracted exactly that amount. A message for software keeps its frame octets as received, and the record carries the entry, ``tc_edit`` and ``count`` included, so software can restore the field itself.

Messages to hardware
^^^^^^^^^^^^^^^^^^^^

``o_slave_msg``, ``o_delay_req_msg`` and ``o_peer_msg`` each have a one-entry output register and a valid/ready handshake. The message (``fz_msg_t``) holds:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - field
     - content
   * - ``port``, ``tb``
     - ingress port and mapped time base
   * - ``msg_type``, ``sequence_id``, ``source``, ``flags``, ``log_interval``
     - messageType, sequenceId, sourcePortIdentity, flagField and logMessageInterval, as received
   * - ``correction``
     - correctionField, restored when the timestamp entry has ``tc_edit``
   * - ``body_sec``, ``body_ns``
     - PTP octets 34 to 39 and 40 to 43: originTimestamp, preciseOriginTimestamp, receiveTimestamp, requestReceiptTimestamp or responseOriginTimestamp, as received (``body_ns`` is not range checked)
   * - ``requesting``
     - PTP octets 44 to 53 (requestingPortIdentity) for Delay_Resp, Pdelay_Resp and Pdelay_Resp_Follow_Up, zero for every other type
   * - ``rx_valid``, ``rx``
     - the lookup hit and its entry. Zero for general messages and on a miss.

Messages leave in frame order on each output. A message waits in its output register until it is taken, and the frames behind it wait too.

Software receive queue
^^^^^^^^^^^^^^^^^^^^^^

Frames for software, copies included, pass a token bucket per ingress port and then enter the software receive queue. Malformed frames and messages for a hardware destination that carry no TLVs never touch the bucket. The bucket holds up to ``cfg.port[port].rate_burst`` tokens and is read in the cycle in which the frame is decided. A frame that finds the bucket empty is dropped and pulses ``o_rate_drop[port]``. A frame that passes the bucket but finds too little room in the queue is dropped and pulses ``o_queue_drop[port]``, and it takes no token. A frame that is queued takes one token. With ``rate_period`` zero the bucket is off and every frame passes it. With ``rate_burst`` zero and ``rate_period`` not zero every frame for software is dropped by the rate limit.

Each port has a period counter that is zero after reset and gains one every cycle. In a cycle in which ``rate_period`` is not zero and the counter plus one is at least ``rate_period``, the bucket gains one token unless it is full, and the counter restarts at zero. So with ``rate_period`` P unchanged since reset, the tokens come in cycles P − 1, 2P − 1 and so on after reset ends, and a token that finds the bucket full is lost, also when a frame takes a token in the same cycle. The bucket is full after reset. Lowering ``rate_burst`` takes effect on the next frame, and raising it adds no tokens.

The queue holds 8 KiB of frame data in 1,024 words of 64 bits, and up to 64 records. A frame of L octets uses ceil(L / 8) data words and one record. Room is checked as the frame is written: a frame is dropped for room when its data would overwrite a record that has not been released (see Resource conflicts), or when 64 records are held or in flight.

Software reads the queue through ``o_swq_valid``, ``i_swq_ready`` and ``o_swq_data``. Every cycle in which both valid and ready are high pops one 32-bit word. A record is eight metadata words followed by ceil(L / 4) frame words. Frame word k holds octets 4k to 4k+3, octet 4k in bits 7:0. Octets past the end of the frame in the last word are zero.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - word
     - bits
     - content
   * - 0
     - 11:0
     - frame length L in octets (14 to 2,048)
   * - 0
     - 18:16
     - ingress port
   * - 0
     - 19
     - the frame is a copy of a message that also went to its hardware destination
   * - 0
     - 20
     - the frame is PTP
   * - 0
     - 21
     - the domain is mapped (``tb`` is valid)
   * - 0
     - 23:22
     - time base ``tb``
   * - 0
     - 24
     - timestamp valid (lookup hit)
   * - 0
     - 25
     - ``tc_edit`` of the entry
   * - 0
     - 27:26
     - step epoch of the entry, bits 1:0
   * - 0
     - 31:28
     - messageType (zero when not PTP)
   * - 1
     - 15:0
     - timestamp seconds, bits 47:32
   * - 1
     - 31:16
     - timestamp fraction (2^-16 ns)
   * - 2
     - 31:0
     - timestamp seconds, bits 31:0
   * - 3
     - 29:0
     - timestamp nanoseconds
   * - 4
     - 31:0
     - entry count, bits 63:32
   * - 5
     - 31:0
     - entry count, bits 31:0
   * - 6
     - 31:0
     - step epoch of the entry, bits 63:32
   * - 7
     - 31:0
     - step epoch of the entry, bits 31:0

Bits 27:25 of word 0 and words 1 to 7 are zero when the timestamp is not valid, which is always the case for a general message and for a frame that is not PTP. All other bits are zero. A record becomes readable only after its lookup has returned, and the record of a copy only once its message has entered the output register of its hardware destination. Records are read in frame order. A pop and a new record in the same cycle never conflict: the pop takes the oldest readable word, and the new record is readable from the next cycle at the earliest.

Stalls
^^^^^^

A frame is decided four cycles after its last beat is accepted. A frame that is not dropped then joins the decided queue (eight entries), leaves it in order when its lookup is issued or when it needs none, and waits in the lookup queue (four entries) for its result. The oldest frame of the lookup queue moves on when its destination can take it: a hardware output register that is empty or being emptied, or the software queue, which always can. ``o_cpu_in_tready`` is a register that reset clears. It is low in the first cycle after reset and in the cycle after the decided queue holds four or more frames. The queue fills only while a hardware destination holds a message or the store holds back lookups, so software frames and drops never stall the stream.

Frame generator
~~~~~~~~~~~~~~~

Descriptors
^^^^^^^^^^^

Each source offers descriptors (``fz_gen_desc_t``) on its own valid/ready handshake. The generator takes a descriptor in the cycle it selects it, so ready depends on valid.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - field
     - use
   * - ``kind``
     - message to build (one of the seven kinds below). A descriptor must arrive on the input of its kind.
   * - ``port``
     - egress port. It selects the header template ``cfg.port[port].template_hdr`` and sets ``tuser[2:0]`` and portNumber (``port`` + 1).
   * - ``tb``
     - time base. domainNumber is ``cfg.tb[tb].domain``, read when the descriptor is taken.
   * - ``sequence_id``
     - sequenceId
   * - ``two_step``
     - twoStepFlag for Sync and Pdelay_Resp. Ignored for every other kind.
   * - ``log_interval``
     - logMessageInterval
   * - ``correction``, ``count``
     - input to correctionField, by kind below. ``count`` must be zero for the kinds that do not use it.
   * - ``timestamp``
     - body timestamp of Follow_Up and Delay_Resp
   * - ``requesting``
     - requestingPortIdentity of Delay_Resp, Pdelay_Resp and Pdelay_Resp_Follow_Up

Message contents
^^^^^^^^^^^^^^^^

Every message has the common header of In-depth analysis of the ten IEEE 1588v2 message formats, section 2, with these values: transportSpecific 1 on UDP/IPv4 and 0 on UDP/IPv6 and Ethernet (Analysis of IEEE 1588v2 message encapsulation and contents, section 2.1), versionPTP 2 with the upper four bits of octet 1 zero, octet 5 zero, the four reserved octets 16 to 19 zero, sourcePortIdentity {``cfg.global_cfg.clock_id``, ``port`` + 1}. flagField is zero except twoStepFlag (bit 1 of octet 6) where stated. Arithmetic on correctionField is modulo 2^64, and t.frac below is the ``frac`` field (2^-16 ns) of ``timestamp``.

.. list-table::
   :header-rows: 1
   :widths: 17 8 8 8 29 30

   * - kind
     - type
     - length
     - control
     - correctionField
     - body (octets 34 onward)
   * - Sync
     - 0x0
     - 44
     - 0
     - ``correction``
     - originTimestamp zero. twoStepFlag = ``two_step``. With ``two_step`` clear the TX shim writes the timestamp on the way out.
   * - Delay_Req
     - 0x1
     - 44
     - 1
     - ``correction``
     - originTimestamp zero
   * - Pdelay_Req
     - 0x2
     - 54
     - 5
     - ``correction``
     - originTimestamp zero, 10 reserved octets zero
   * - Pdelay_Resp
     - 0x3
     - 54
     - 5
     - ``correction`` - ``count``
     - requestReceiptTimestamp zero, requestingPortIdentity. twoStepFlag = ``two_step``.
   * - Follow_Up
     - 0x8
     - 44
     - 2
     - ``correction`` + t.frac
     - preciseOriginTimestamp = ``timestamp.sec``, ``timestamp.ns``
   * - Delay_Resp
     - 0x9
     - 54
     - 3
     - ``correction`` - t.frac
     - receiveTimestamp = ``timestamp.sec``, ``timestamp.ns``, requestingPortIdentity
   * - Pdelay_Resp_Follow_Up
     - 0xA
     - 54
     - 5
     - ``correction`` - ``count``
     - responseOriginTimestamp zero, requestingPortIdentity

These rules carry out the reference documents as follows, and the sources must fill the descriptors to match:

* Follow_Up: ``timestamp`` is the Sync egress time and ``correction`` the correctionField of its Sync, so preciseOriginTimestamp plus correctionField equals the Sync egress time including its fractional nanoseconds (IEEE 1588 Sync and Follow_Up format, section 9.5.10). The sequenceId is the Sync's.
* Delay_Resp: sequenceId, ``tb`` (hence domainNumber), ``requesting`` and ``correction`` come from the Delay_Req, and ``timestamp`` is t4. receiveTimestamp carries t4 without its fraction, and the fraction is subtracted from correctionField (IEEE 1588 Sync and Follow_Up format, section 11.3 c).
* One-step Pdelay_Resp: ``correction`` is the Pdelay_Req's correctionField and ``count`` its ingress count (the store entry's ``count``). The TX shim adds the egress count plus the TX latency, so the field leaves carrying the turnaround time.
* Two-step Pdelay_Resp: ``correction`` and ``count`` zero. The Pdelay_Resp_Follow_Up then carries the turnaround in correctionField with both body timestamps zero: ``correction`` = Pdelay_Req correctionField plus the egress count of the Pdelay_Resp, ``count`` = ingress count of the Pdelay_Req.
* The time base index and domain map are read when the descriptor is taken. A Delay_Resp whose time base was remapped since its Delay_Req carries the new domainNumber.

Encapsulation
^^^^^^^^^^^^^

The template of the egress port selects the encapsulation: ``ENCAP_IPV4`` gives UDP/IPv4, ``ENCAP_IPV6`` gives UDP/IPv6 when ``USE_IPV6`` is 1, and every other value gives Ethernet. Peer-delay messages (Pdelay_Req, Pdelay_Resp, Pdelay_Resp_Follow_Up) use ``dst_mac_peer``, ``ipv4_dst_peer`` and ``ipv6_dst_peer``. Every other message uses ``dst_mac``, ``ipv4_dst`` and ``ipv6_dst``. Event messages (Sync, Delay_Req, Pdelay_Req, Pdelay_Resp) use UDP port 319 and general messages port 320, as both source and destination port. Multi-octet fields are sent most significant octet first.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - section
     - octets
     - content
   * - destination, source
     - 12
     - destination address as above, ``src_mac``
   * - tags
     - 4 x ``vlans``
     - ``vlans`` 1: TPID ``outer_tpid``, TCI ``outer_tci``. ``vlans`` 2: the same, then TPID 0x8100 and TCI ``inner_tci``. ``vlans`` 3 is taken as 2.
   * - EtherType
     - 2
     - 0x88F7, 0x0800 or 0x86DD
   * - IPv4 header
     - 20
     - 0x45, {``dscp``, 00}, total length (28 + messageLength), identification 0, flags and fragment offset 0, TTL ``ttl``, protocol 17, header checksum, ``ipv4_src``, destination
   * - IPv6 header
     - 40
     - 0x6, traffic class {``dscp``, 00}, flow label 0, payload length (8 + messageLength, plus 2 for event messages), next header 17, hop limit ``ttl``, ``ipv6_src``, destination
   * - UDP header
     - 8
     - source port, destination port, length (equal to the IP payload), checksum
   * - PTP message
     - messageLength
     - as above
   * - trailer
     - 2
     - IPv6 event messages only: two octets of zero, counted in the UDP length and not in messageLength
   * - padding
     - 
     - zero octets up to a frame length of 60, which only untagged Ethernet frames need

The IPv4 header checksum is computed. The UDP checksum is zero on IPv4. On IPv6 it is computed over the pseudo-header, the UDP header and the payload with the trailer, and a result of zero is sent as 0xFFFF. The TX shim keeps the checksum valid when it edits a one-step frame, through the trailer. The longest frame (UDP/IPv6, two tags, a 54-octet event message) has 126 octets, 16 beats.

Software frames
^^^^^^^^^^^^^^^

The transmit buffer holds two frames of up to 512 octets. ``i_swtx_write`` writes ``i_swtx_data`` into word ``i_swtx_addr`` (bit 7 selects the buffer, bits 6:0 the word). Word k of a buffer holds frame octets 4k to 4k+3, octet 4k in bits 7:0. A send request (``i_swtx_send_valid``) names the buffer, the length in octets (1 to 512) and the egress port. It is taken when ``o_swtx_send_ready`` is high, and it sets ``o_swtx_busy`` for its buffer. The ready is high in every cycle in which fewer than two requests are pending. A request is pending from the cycle after it is taken up to and including the cycle in which the generator takes it for sending (Arbitration and output). The ready is therefore low in a cycle in which the generator takes one of two pending requests, and rises in the next. While a software frame is taken and not fully sent, two more requests can be pending, so the generator holds at most three requests at once. The bit clears in the cycle after the last beat of the frame has been read from the buffer. A request with length 0 or above 512 is taken and discarded. It is never pending and does not set the busy bit. Software must not write a buffer while its busy bit is set. A write to a busy buffer can appear in the frame being sent. The frame is sent as written, without padding or checks.

Arbitration and output
^^^^^^^^^^^^^^^^^^^^^^

Descriptors are served by class in strict priority:

#. Follow_Up, in the order the descriptors arrive;
#. Pdelay_Resp_Follow_Up, Delay_Resp and Pdelay_Resp, in round-robin order;
#. Sync, Delay_Req and Pdelay_Req, in round-robin order;
#. software frames, in the order of their requests.

A software request that is pending while 64 frames of other classes have been taken is served next, ahead of every class except Follow_Up, and the count restarts. Until it is taken no descriptor of the second and third classes is taken, and it is taken once no frame is taken and unsent and no Follow_Up descriptor is offered. The generator takes a descriptor when fewer than three frames are taken and not yet fully sent, and a software request only when no frame is taken and unsent. Frames leave in the order they are taken, one beat per cycle while ``i_cpu_out_tready`` is high, back to back. ``o_follow_up_sent`` pulses for one cycle in the cycle after the last beat of a Follow_Up is accepted.

Latency
^^^^^^^

With the stream ready and nothing ahead of it, the first beat of a frame is accepted 12 cycles after its descriptor is taken, and the last beat of a 16-beat frame 27 cycles after. A Follow_Up descriptor waits at most for the frame being sent, the two frames already taken and the Follow_Ups ahead of it. Only the first of these can be a software frame (64 beats), and the others have at most 16 beats. With seven Follow_Ups ahead this gives 64 + 32 + 112 + 27 = 235 cycles from the descriptor to the last beat.

Resource conflicts
^^^^^^^^^^^^^^^^^^

* Configuration written while a frame is in flight: the template, ``clock_id`` and domain table are read once when a descriptor is taken, so a frame is built from one consistent set of values. The receive unit reads the domain table, roles and port bits in the cycle it decides a frame.
* Software queue: a pop and the arrival of a record never conflict (see above). A record's data words and its place among the 64 records are released when its last frame word enters the four-word output buffer that holds the word SWQ_DATA offers. Frame words enter it in pairs, only while it holds at most two words, so with software not reading, a record is released once at most four of its words are unread, or three when ceil(L / 4) is odd.
* Transmit buffer: a write and a read of one buffer in the same cycle give the frame either value. Software avoids this through ``o_swtx_busy``.
