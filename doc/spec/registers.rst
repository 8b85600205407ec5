Registers
=========

Software reaches the block through one AXI4-Lite slave with a 16-bit byte address and 32-bit data.
The register unit (fz_regs) holds the whole configuration, the time-base shadow registers and
command, the snapshot read-back, the event counters, the interrupt logic, the windows onto the
software receive queue and the two timestamp records, and the software transmit buffer. The C
header ``sw/fz_regs.h`` gives every address and field of this chapter under the same names.

All registers are 32 bits wide and word aligned. Address bits 1:0 are ignored. Fields are
unsigned unless marked signed, and bits not listed read as zero and ignore writes.

Bus interface
-------------

The write address and write data channels are independent: either may be accepted first, and a
write executes once both are held. ``o_axil_awready`` is high while no write address is held,
and ``o_axil_wready`` while no write data is held. A write executes in the cycle in which both
are held, no write response is waiting and no read executes, and ``o_axil_bvalid`` rises in
the next cycle. A read address is taken when no read is in progress. The read executes in the
cycle after it is taken, and ``o_axil_rvalid`` rises in the cycle after that. Each channel holds its response until
it is accepted, so at most one write and one read are in progress. ``i_axil_awprot`` and
``i_axil_arprot`` are ignored.

While ``i_rst_n`` is low every ready and valid output of the slave is low and nothing is taken.
An address or data held when reset asserts is discarded. A transfer offered in the first cycle
after reset is taken in that cycle.

=========================  ===================================================================
case                       response
=========================  ===================================================================
mapped address             OKAY
unmapped address           SLVERR. A write changes nothing, a read returns zero.
write to a read-only       OKAY, the write is ignored
read of a write-only       OKAY, zero
write to SWTX_SEND while   SLVERR, the write is ignored (see Software transmit buffer)
a request is held
=========================  ===================================================================

Byte strobes (``i_axil_wstrb``) select the byte lanes that a write changes in read-write
registers. In write-one-to-clear and command registers only the bits of enabled lanes act. A
write to the transmit buffer always writes the whole word.

A read and a write never execute in the same cycle. When both are ready the read executes
first and the write in the next cycle. The effect of a write is visible to every read that
executes after it.

Address map
-----------

==============  ==========================================  =============================
address         block                                       size
==============  ==========================================  =============================
0x0000          global registers                            0x0200
0x0400          time base *t* at 0x0400 + 0x80 x *t*         4 x 0x80
0x0800          port *p* at 0x0800 + 0x80 x *p*              ``NUM_PORTS`` x 0x80
0x0C00          context (*p*, *t*) at 0x0C00 + 0x20 x       ``NUM_PORTS`` x 4 x 0x20
                (4 x *p* + *t*)
0x1000          port counters at 0x1000 + 0x80 x *p*         ``NUM_PORTS`` x 0x80
0x1400          global counters                             0x40
0x1480          store status, port *p* at 0x1480 + 4 x *p*  ``NUM_PORTS`` x 4
0x8000          software transmit buffer                    0x400
==============  ==========================================  =============================

Every address not listed in the tables below is unmapped, including the blocks of ports at or
above ``NUM_PORTS`` and the unused offsets inside a block.

Global registers
----------------

===========  ===================  ======  ===========  ============================================
address      name                 access  reset        fields
===========  ===================  ======  ===========  ============================================
0x0000       ID                   RO      0x465A0100   31:16 0x465A, 15:8 major 1, 7:0 minor 0
0x0004       BUILD                RO      see text     7:0 ``NUM_PORTS``, 8 ``USE_TC``, 9 ``USE_P2P``,
                                                       10 ``USE_IPV6``, 19:16 number of time bases,
                                                       27:24 ``NUM_WIDE``
0x0008       CONTROL              WO      0            0 clear all counters (write 1)
0x000C       DRAIN_STATUS         RO      0x00000001   0 post-reset window, 7:4 window of time base
                                                       3 to 0 (``o_drain``)
0x0010       IRQ_STATUS           W1C     0            see Interrupts
0x0014       IRQ_ENABLE           RW      0            same bits as IRQ_STATUS
0x0018       IRQ_PENDING          RO      0            IRQ_STATUS and IRQ_ENABLE
0x0020       CLOCK_ID_HI          RW      0            31:0 ``clock_id`` 63:32
0x0024       CLOCK_ID_LO          RW      0            31:0 ``clock_id`` 31:0
0x0028       AGE                  RW      0x000A7A12   15:0 ``age_tick`` (31,250), 19:16 ``age_limit``
                                                       (10)
0x002C       DRAIN_CYCLES         RW      0x00080000   31:0 ``drain_cycles``
0x0030       FOLLOW_UP_TIMEOUT    RW      0x00080000   31:0 ``follow_up_timeout``
0x0034       PPS_IN_CTRL          RW      0x00000400   0 ``pps_in_enable``, 2:1 ``event_enable``,
                                                       15:8 ``pps_filter`` (4)
0x0038       PPS_WINDOW           RW      0x000186A0   29:0 ``pps_window`` (100,000)
0x003C       PPS_IN_DELAY         RW      0            31:0 ``pps_in_delay``
0x0040       TB_COMMAND           WO      0            3:0 set_time, 7:4 step, 11:8 rate, 15:12 slew,
                                                       bit *t* of each group for time base *t*,
                                                       16 snapshot
0x0044       TB_STATUS            RO      0            3:0 locked, 7:4 holdover, 9:8 epoch bits 1:0
                                                       of time base 0, 11:10, 13:12, 15:14 of time
                                                       bases 1 to 3
0x0050       SNAP_FREE_SEC_HI     RO      0            15:0 snapshot of F, seconds 47:32
0x0054       SNAP_FREE_SEC_LO     RO      0            31:0 seconds 31:0
0x0058       SNAP_FREE_NS         RO      0            29:0 nanoseconds
0x005C       SNAP_FREE_FRAC       RO      0            31:0 fraction (2^-32 ns)
0x0060       SNAP_COUNT_NS_HI     RO      0            15:0 snapshot of C, nanoseconds 47:32
0x0064       SNAP_COUNT_NS_LO     RO      0            31:0 nanoseconds 31:0
0x0068       SNAP_COUNT_FRAC      RO      0            31:0 fraction (2^-32 ns)
0x0080       SWQ_DATA             RO      0            31:0 next word of the software receive queue
0x0084       SWQ_STATUS           RO      0            0 a word is available
0x0090       SW_TS_0 to SW_TS_10  RO      0            software transmit timestamp record, 11 words
 to 0x00B8
0x0100       SWTX_SEND            RW      0            9:0 length in octets, 12 buffer, 18:16 egress
                                                       port, 31 request pending (read only)
0x0104       SWTX_STATUS          RO      0            1:0 busy bit of buffer 1 and 0
0x0140       INPUT_TS_0 to        RO      0            1PPS and event timestamp record, 21 words
 to 0x0190   INPUT_TS_20
===========  ===================  ======  ===========  ============================================

BUILD reads the parameters of the instance, for example 0x04040708 for the default build with
eight ports, four of them wide. The registers of the wide ports are under Wide ports.

Units of the global fields: ``age_tick`` is in cycles per age tick of the timestamp store and
``age_limit`` in ticks, so the reset values age an entry out after about 1 ms. ``drain_cycles``
and ``follow_up_timeout`` are in cycles. ``pps_filter`` is in stable cycles, ``pps_window`` is a
half-width in ns, and ``pps_in_delay`` is in units of 2^-16 ns. The chapters of the units that
read them define their effect.

Time base registers
-------------------

Time base *t* has its block at 0x0400 + 0x80 x *t*. Offsets:

======  ===================  ======  ===========  ==================================================
offset  name                 access  reset        fields
======  ===================  ======  ===========  ==================================================
0x00    TB_MAP               RW      *t*          7:0 ``domain``, 8 ``map_valid`` (0)
0x04    TB_TC_MODE           RW      0            1:0 ``tc_mode`` (0 off, 1 E2E, 2 P2P). Zero and
                                                  read-only when ``USE_TC`` is 0. With ``USE_TC`` 1
                                                  a write starts the time base's drain window.
0x08    TB_SERVO_CTRL        RW      0x000C2000   0 ``servo_enable``, 1 ``source_pps``, 6:4
                                                  ``source_port``, 14:8 ``servo.window`` (32),
                                                  20:16 ``servo.interval_log2`` (12)
0x0C    TB_SERVO_GAIN        RW      0x282408F6   15:0 ``servo.kp`` (2294), 31:16 ``servo.ki``
                                                  (10276)
0x10    TB_SERVO_GATE        RW      1000         31:0 ``servo.gate``, ns
0x14    TB_STEP_THRESHOLD    RW      5000         31:0 ``servo.step_threshold``, ns
0x18    TB_SLEW_THRESHOLD    RW      1000         31:0 ``servo.slew_threshold``, ns
0x1C    TB_LOCK_THRESHOLD    RW      50           15:0 ``servo.lock_threshold``, ns
0x20    TB_HOLDOVER_TIMEOUT  RW      65536        31:0 ``servo.holdover_timeout``, cycles
0x24    TB_SLEW_BOUND        RW      0x10000000   30:0 ``slew_bound``, 2^-32 ns per cycle
0x28    TB_PPS_CTRL          RW      0            0 ``pps_enable``
0x2C    TB_PPS_COMPENSATION  RW      0            29:0 ``pps_compensation``, ns
0x30    TB_PPS_WIDTH         RW      31250000     31:0 ``pps_width``, cycles (100 ms)
0x34    TB_EPOCH_LO          RO      0            31:0 step epoch E\ :sub:`t` 31:0, see Step epoch
0x38    TB_EPOCH_HI          RO      0            31:0 step epoch E\ :sub:`t` 63:32, held by the last
                                                  read of TB_EPOCH_LO
0x40    TB_SET_SEC_HI        RW      0            15:0 shadow ``set_value.sec`` 47:32
0x44    TB_SET_SEC_LO        RW      0            31:0 ``set_value.sec`` 31:0
0x48    TB_SET_NS            RW      0            29:0 ``set_value.ns``
0x4C    TB_SET_FRAC          RW      0            31:0 ``set_value.frac``, 2^-32 ns
0x50    TB_STEP_SEC_HI       RW      0            15:0 shadow ``step_value.sec`` 47:32, 31 ``neg``
0x54    TB_STEP_SEC_LO       RW      0            31:0 ``step_value.sec`` 31:0
0x58    TB_STEP_NS           RW      0            29:0 ``step_value.ns``
0x5C    TB_STEP_FRAC         RW      0            31:0 ``step_value.frac``, 2^-32 ns
0x60    TB_RATE              RW      0            31:0 shadow ``rate_word``, signed, 2^-32 ns per
                                                  cycle
0x64    TB_SLEW_HI           RW      0            31:0 shadow ``slew_value`` 63:32, signed
0x68    TB_SLEW_LO           RW      0            31:0 ``slew_value`` 31:0, 2^-32 ns
0x70    TB_SNAP_SEC_HI       RO      0            15:0 snapshot of D\ :sub:`t`, seconds 47:32
0x74    TB_SNAP_SEC_LO       RO      0            31:0 seconds 31:0
0x78    TB_SNAP_NS           RO      0            29:0 nanoseconds
0x7C    TB_SNAP_FRAC         RO      0            31:0 fraction, 2^-32 ns
======  ===================  ======  ===========  ==================================================

The servo defaults lie in the range that meets the servo target: a window of 32 exchanges, kp of
0.035 (kp x window 1.12), ki of kp^2 / 2 and a Sync interval of 4,096 cycles. The slew bound of
2^28 (0.0625 ns per cycle) lets a slew of 5 µs end within 20 exchanges at that interval.

Time-base commands
~~~~~~~~~~~~~~~~~~

The shadow registers are ``o_shadow`` as written. They have no effect of their own. A write to
TB_COMMAND presents its bits on ``o_sw_cmd`` for exactly one cycle, the cycle in which the write
executes, and all shadow values of that moment go with it. Bits of several time bases in one
write take effect in the same cycle, and a snapshot may share the write. A write of zero presents
nothing. The time-base chapter gives the timing and the precedence inside one command
(set_time over step).

The snapshot registers show ``i_snapshot``, which the time unit loads on the snapshot command
and holds until the next one. They are zero after reset. Because the values change only on a
command, a snapshot read over several bus reads is consistent.

Port registers
--------------

Port *p* has its block at 0x0800 + 0x80 x *p*. Offsets:

======  ====================  ======  ===========  ==================================================
offset  name                  access  reset        fields
======  ====================  ======  ===========  ==================================================
0x00    PORT_CTRL             RW      0            0 ``enable``, 1 ``sw_timestamps``, 2
                                                   ``peer_enable``, 3 ``peer_two_step``. Bits 2 and 3
                                                   are zero and read-only when ``USE_P2P`` is 0.
0x04    PORT_PDELAY_INTERVAL  RW      312500000    31:0 ``pdelay_interval``, cycles (1 s)
0x08    PORT_RX_LATENCY       RW      0            31:0 ``rx_latency``, 2^-16 ns
0x0C    PORT_TX_LATENCY       RW      0            31:0 ``tx_latency``, 2^-16 ns
0x10    PORT_ASYMMETRY        RW      0            31:0 ``asymmetry``, signed, 2^-16 ns
0x14    PORT_RATE_LIMIT       RW      0x10000C35   23:0 ``rate_period`` (3125 cycles), 31:24
                                                   ``rate_burst`` (16)
0x18    TPL_CTRL              RW      0x00010001   1:0 ``encap`` (1, Ethernet), 3:2 ``vlans``, 9:4
                                                   ``dscp``, 23:16 ``ttl`` (1)
0x1C    TPL_OUTER_TAG         RW      0x81000000   31:16 ``outer_tpid``, 15:0 ``outer_tci``
0x20    TPL_INNER_TCI         RW      0            15:0 ``inner_tci``
0x24    TPL_SRC_MAC_HI        RW      0            15:0 ``src_mac`` 47:32
0x28    TPL_SRC_MAC_LO        RW      0            31:0 ``src_mac`` 31:0
0x2C    TPL_DST_MAC_HI        RW      0x0000011B   15:0 ``dst_mac`` 47:32
0x30    TPL_DST_MAC_LO        RW      0x19000000   31:0 ``dst_mac`` 31:0 (01-1B-19-00-00-00)
0x34    TPL_PEER_MAC_HI       RW      0x00000180   15:0 ``dst_mac_peer`` 47:32
0x38    TPL_PEER_MAC_LO       RW      0xC200000E   31:0 ``dst_mac_peer`` 31:0 (01-80-C2-00-00-0E)
0x3C    TPL_IPV4_SRC          RW      0            31:0 ``ipv4_src``
0x40    TPL_IPV4_DST          RW      0xE0000181   31:0 ``ipv4_dst`` (224.0.1.129)
0x44    TPL_IPV4_PEER         RW      0xE000006B   31:0 ``ipv4_dst_peer`` (224.0.0.107)
0x48    TPL_IPV6_SRC_0 to 3   RW      0            ``ipv6_src``, word *k* at 0x48 + 4 x *k* holds bits
                                                   127 − 32 x *k* to 96 − 32 x *k*
0x58    TPL_IPV6_DST_0 to 3   RW      FF0E::181    ``ipv6_dst``, same order
0x68    TPL_IPV6_PEER_0 to 3  RW      FF02::6B     ``ipv6_dst_peer``, same order
0x78    PORT_PEER_STATUS      RO      0            0 link delay valid, 1 link delay saturated, 15:8
                                                   result count, 31:24 link delay 39:32
0x7C    PORT_LINK_DELAY       RO      0            31:0 link delay 31:0
======  ====================  ======  ===========  ==================================================

When ``USE_IPV6`` is 0 the three IPv6 address groups read zero and ignore writes. The template
fields are used as the message generator chapter describes.

PORT_PEER_STATUS and PORT_LINK_DELAY show the link delay of the port as the peer-delay unit
presents it in the cycle in which the read executes: ``o_link_delay_valid[p]``,
``o_link_delay_saturated[p]``, ``o_link_delay_count[p]`` and the signed 40-bit
``o_link_delay[p]`` in units of 2^-16 ns, which the peer delay chapter defines. Both registers
read zero when ``USE_P2P`` is 0, and writes are ignored.

The two words of the link delay are read one at a time, and a new result can land between them.
To read a consistent value, software reads PORT_PEER_STATUS, then PORT_LINK_DELAY, then
PORT_PEER_STATUS again, and repeats the three reads when the result count differs between the
two status reads. Every result needs its own Pdelay_Req, and a port launches one at most every
1,024 cycles, so 256 results of one port take more than 250,000 cycles (0.8 ms) and the count
cannot come back to the same value between two reads closer than that.

Context registers
-----------------

The context of port *p* and time base *t* has its block at 0x0C00 + 0x20 x (4 x *p* + *t*).
Offsets:

======  ======================  ======  ===========  ================================================
offset  name                    access  reset        fields
======  ======================  ======  ===========  ================================================
0x00    CTX_ROLE                RW      0            1:0 ``role`` (0 disabled, 1 master, 2 slave). A
                                                     write starts the drain window of time base *t*.
0x04    CTX_CTRL                RW      0x0400FD00   0 ``two_step``, 15:8 ``log_sync_interval``
                                                     (−3), 23:16 ``log_delay_req_interval`` (0),
                                                     27:24 ``pending_limit`` (4)
0x08    CTX_SYNC_INTERVAL       RW      39062500     31:0 ``sync_interval``, cycles (1/8 s)
0x0C    CTX_SYNC_PHASE          RW      0            31:0 ``sync_phase``, cycles
0x10    CTX_DELAY_REQ_INTERVAL  RW      312500000    31:0 ``delay_req_interval``, cycles (1 s)
0x14    CTX_PARENT_CLOCK_HI     RW      0            31:0 ``parent.clock_id`` 63:32
0x18    CTX_PARENT_CLOCK_LO     RW      0            31:0 ``parent.clock_id`` 31:0
0x1C    CTX_PARENT_PORT         RW      0            15:0 ``parent.port_num``
======  ======================  ======  ===========  ================================================

The two log-interval fields are signed 8-bit values as they go into logMessageInterval.

Drain windows
-------------

A drain window makes the TX shims spoil the FCS of PTP event messages, so that frames timed
across a change are dropped by the receiver rather than delivered with a wrong time. There is a
post-reset window for the whole block and one window per time base, shown on ``o_drain`` and in
DRAIN_STATUS.

Each window is a down-counter. The post-reset counter is loaded by reset with the parameter
``RESET_DRAIN_CYCLES`` of ``fz_top`` (2^19 by default), so ``o_drain.all`` is high during reset and
for exactly ``RESET_DRAIN_CYCLES`` cycles after it. With cycle 0 the first cycle after reset, as
the Time bases chapter counts cycles, these are cycles 0 to ``RESET_DRAIN_CYCLES`` − 1. The
product is built with the default. A shorter window exists for simulation only and must not be taped out, because the post-reset window
must exceed the switch's maximum residence as DRAIN_CYCLES does. The counter of time
base *t* is zero after reset and is loaded with the value of DRAIN_CYCLES in the cycle in which a
write to TB_TC_MODE of *t* (only when ``USE_TC`` is 1), or to CTX_ROLE of any context of *t*,
executes, whatever value is written. ``o_drain.tb[t]`` is high from the next cycle for DRAIN_CYCLES cycles. A write during a
window restarts it, and a load wins over the count in the same cycle. A DRAIN_CYCLES value of
zero gives no window. Changing DRAIN_CYCLES does not affect a window that is running. The reset
value of DRAIN_CYCLES (2^19 cycles, 1.68 ms) exceeds the switch's maximum residence of 1 ms.

Counters
--------

Every event pulse of ``i_port_events`` and ``i_global_events`` has a 32-bit counter that gains
one in the cycle after each cycle in which the pulse is high. Counters wrap from 0xFFFFFFFF to
zero, so software takes differences modulo 2^32. A read does not change a counter. Writes are
ignored. Writing 1 to CONTROL bit 0 clears every counter in the cycle in which the write
executes, and an event in that cycle is lost.

Port *p* counter *k* is at 0x1000 + 0x80 x *p* + 4 x *k*:

===  =====================  ====================================================================
*k*  name                   event
===  =====================  ====================================================================
0    DROP_NONE              PTP frame that passed every receive check (``rx_drop`` bit 0)
1    DROP_XGMII             receive frame dropped for an XGMII error character
2    DROP_FCS               bad FCS
3    DROP_VERSION           versionPTP not 2
4    DROP_LEN_FRAME         messageLength against the frame
5    DROP_LEN_TYPE          messageLength against the message type
6    DROP_DOMAIN            unmapped domain
7    DROP_IPV4_OPT          IPv4 options
8    DROP_IPV4_FRAG         IPv4 fragment
9    DROP_UDP_LEN           UDP length
10   DROP_IPV6_EXT          IPv6 extension header
11   TS_DUPLICATE           store insert refused as duplicate
12   TS_OVERFLOW            store insert refused, bank full
13   TS_AGED                store entry aged out
14   SW_RATE_DROP           frame or copy for software dropped by the rate limit
15   SW_QUEUE_DROP          frame or copy for software dropped, queue full
16   CPU_MALFORMED          malformed frame on the CPU stream
17   TX_NO_TRAILER          IPv6 one-step frame without compensation octets
18   TX_DRAINED             event message whose FCS was spoiled in a drain window
19   PDELAY_RESP_LOST       peer-delay request ended without a usable Pdelay_Resp
20   PDELAY_RESP_LATE       Pdelay_Resp with no outstanding request of its sequenceId
21   PDELAY_RESP_DUPLICATE  second Pdelay_Resp for one request
22   PDELAY_FU_LOST         request ended with a two-step Pdelay_Resp and no follow-up
23   PDELAY_FU_LATE         Pdelay_Resp_Follow_Up without a two-step response for its sequenceId
24   PDELAY_FU_DUPLICATE    second Pdelay_Resp_Follow_Up for one request
25   PDELAY_FOREIGN         peer-delay response for another requester or from another responder
26   PDELAY_BODY_DISCARD    two-step exchange discarded for its body timestamps
27   RX_EDIT_REFUSED        receive frame with an edit request, no request set and its FCS inverted
28   TX_EDIT_REFUSED        transmit frame with an edit request, no request set and its FCS inverted
29   RX_NOT_READY           PTP event message spoiled at a wide RX shim, port not ready
30   TX_NOT_READY           PTP event message spoiled at a wide TX shim, port not ready
31   WIDE_FIFO_REFUSED      run of writes refused by a full crossing FIFO of the port's shims
===  =====================  ====================================================================

Counters 19 to 26 count the peer-delay discards that the peer delay chapter defines, with the
precedence given there. They read zero when ``USE_P2P`` is 0. Counters 29 to 31 count events of
the wide ports and read zero on a 10 Gb/s port (see Wide ports).

Global counter *k* is at 0x1400 + 4 x *k*:

===  ==================  =====================================================================
*k*  name                event
===  ==================  =====================================================================
0    SERVO_CMD_DROPPED   servo command dropped for a software command on the same time base
1    EPOCH_DISCARD       measurement or exchange discarded for a step epoch mismatch
2    IDENTITY_DISCARD    message from another than the parent or for another requester
3    NS_RANGE_DISCARD    timestamp with nanoseconds of 10^9 or more
4    FOLLOW_UP_TIMEOUT   Follow_Up credit returned by timeout
5    NOTE_OVERFLOW       store notification lost
6    SW_TS_OVERFLOW      software transmit timestamp lost
7    PPS_REJECTED        1PPS edge rejected
8    EVENT_REJECTED      event input edge rejected
9    SYNC_NO_TS          Sync for a slave context discarded without an RX timestamp
10   DELAY_REQ_NO_TS     Delay_Req for a master context dropped without an RX timestamp
===  ==================  =====================================================================

Store status
------------

The store status block shows how full each bank of the timestamp store is. Port *p* has one
register at 0x1480 + 4 x *p*:

===========================  ===============  ======  ======  ==========================================
address                      name             access  reset   fields
===========================  ===============  ======  ======  ==========================================
0x1480 + 4 x *p*             STORE_OCCUPANCY  RO      0       7:0 occupancy of bank *p*, 0 to
                                                              ``TS_DEPTH`` (64)
===========================  ===============  ======  ======  ==========================================

STORE_OCCUPANCY returns ``o_occupancy[p]`` of the timestamp store as the store presents it in the
cycle in which the read executes. The timestamp store chapter (Occupancy) defines the count and
the cycle in which each insert, lookup, tick and port disable reaches it. Writes are ignored, and
the registers of ports at or above ``NUM_PORTS`` are unmapped.

Wide ports
----------

The readiness of the wide ports is shown in one global register:

=======  ===========  ======  =====  ==============================================================
address  name         access  reset  fields
=======  ===========  ======  =====  ==============================================================
0x01A0   WIDE_STATUS  RO      0      0 ready, the wide domain's time copy is valid
=======  ===========  ======  =====  ==============================================================

WIDE_STATUS bit 0 is ``o_ready`` of the wide domain's time copy, passed through the synchronizer
into the core domain (Wide clock domain, Readiness, and Signals that cross), so a read shows the
level of two to three core cycles before. It is zero while either domain is in reset, until the
copy has taken a reload after the later of the two resets, and always when ``NUM_WIDE`` is 0. A
wide port is ready when ``o_ready`` is high and the port's configuration has crossed. After either
reset the configuration hold is valid well before ``o_ready`` rises, by wide cycle 13 against 26
after a wide reset and within 35 ns against 119 ns after a core reset, so bit 0 gives the
readiness of every wide port. Interrupt bits WIDE_READY and WIDE_NOT_READY report each change
(see Interrupts).

Counters 29 and 30 of a wide port count the frames that its shims spoiled because the port was not
ready (Receive shim and Transmit shim, Readiness), one per frame. The pulses reach the counters
through the shim's crossing FIFO (Wide clock domain, FIFO). A pulse that was in a FIFO when either
domain was reset is lost, and so are the pulses of frames spoiled during a core reset and until
the FIFO accepts writes again, at most 38.5 ns after the core reset ends.

Counter 31 counts refusals of the port's two crossing FIFOs. The wide side of each FIFO sets a
refusal flag when it refuses a write because the FIFO is full, and sends the flag with the next
entry that it accepts. The core side counts one in each cycle in which an entry with the flag
leaves either FIFO of the port. The counter therefore counts runs of refused writes rather than
each write, and two runs that reach the core in the same cycle from the RX and the TX FIFO count
once. A full FIFO cannot arise from legal traffic, so the counter reads zero in normal operation.
Writes refused while a FIFO flushes after a reset set no flag. The counters of a wide port are
reset by ``i_rst_n`` and cleared by CONTROL bit 0 like every other, and a wide reset alone leaves
them as they are.

The configuration that the wide shims read, the drain windows and each wide port's link delay
reach the wide domain through configuration holds (Wide clock domain, Held register). A write that
executes in core cycle w drives its new value from cycle w + 1, so the value changes at the edge
that ends cycle w. The hold shows it at its wide side by the 10th wide edge after that edge, at
most 25.6 ns (8 core cycles) later. A wide shim latches its configuration with each start
character (Receive shim, Configuration at 8 lanes), so every frame whose start character is on a
wide shim's input in a wide cycle that begins at that 10th wide edge or later uses the new value,
and every frame whose start character came before the edge that ends cycle w uses the old one. A
frame that starts between uses one of the two values, never a mix of both. The same latency
applies to a drain window that a write starts and to a new link delay.

Interrupts
----------

IRQ_STATUS bits are set by hardware and cleared by writing one. A bit is set in the cycle after
its condition. A condition marked level sets its bit in every cycle in which it holds, so the bit
cannot be cleared while it holds. When a write of one and a set meet in the same cycle the bit
stays set. ``o_irq`` is high in the cycle after any bit of IRQ_STATUS and IRQ_ENABLE are both
set, and low in reset.

======  =================  ===============================================================
bit     name               condition
======  =================  ===============================================================
0       SWQ                level: the software receive queue offers a word
1       SW_TS              level: a software transmit timestamp record is held
2       INPUT_TS           level: a 1PPS or event timestamp record is held
3       SWTX_DONE          a busy bit of the transmit buffer falls
4       TS_OVERFLOW        a store insert is refused for a full bank, any port
5       SW_QUEUE_DROP      a software frame is dropped for a full queue, any port
6       SERVO_CMD_DROPPED  a servo command is dropped
7       NOTE_OVERFLOW      a store notification is lost
8       SW_TS_OVERFLOW     a software transmit timestamp is lost
9       PPS_REJECTED       a 1PPS edge is rejected
10      EVENT_REJECTED     an event input edge is rejected
11      DRAIN_DONE         cycle ``RESET_DRAIN_CYCLES`` after reset, the first in which
                           ``o_drain.all`` is low (see Drain windows)
15:12   LOCKED             ``locked`` of time base 3 to 0 rises
19:16   LOCK_LOST          ``locked`` of time base 3 to 0 falls
23:20   HOLDOVER           ``holdover`` of time base 3 to 0 rises
27:24   STEPPED            ``stepped`` of time base 3 to 0 rises
28      WIDE_READY         WIDE_STATUS bit 0 rises
29      WIDE_NOT_READY     WIDE_STATUS bit 0 falls
======  =================  ===============================================================

TB_STATUS shows ``locked`` and ``holdover`` as they are.

Software receive queue
----------------------

SWQ_DATA is a window onto the word stream of the software receive queue. A read of SWQ_DATA
while a word is offered returns that word and pops it, in the cycle in which the read executes.
A read while no word is offered returns zero and pops nothing. SWQ_STATUS bit 0 shows whether a
word is offered. The record format (eight metadata words, then the frame) is given in the CPU path
chapter.

Timestamp records
-----------------

Software transmit timestamps and 1PPS or event timestamps reach software through one record
buffer each. A buffer loads the next record from its source in the cycle after it becomes empty
and holds it until a read of the record's last word executes, which empties the buffer in that
cycle. The last word is the highest address of the record, and every other word of the record,
the step epochs included, lies below it in one block. A record read in address order is therefore
read whole before the buffer empties. Words may be read in any order and any number of times
before the last one. Word 0 bit 31 shows whether a record is held. While none is held every word
reads zero, and a read of the last word has no effect. A record leaves as a whole, and the source
queues further records behind the buffer.

Software transmit timestamp record (SW_TS_0 at 0x0090 to SW_TS_10 at 0x00B8, last word SW_TS_10):

====  =======  ==================================================================================
word  address  fields
====  =======  ==================================================================================
0     0x0090   31 valid, 30:28 port, 27 ``tx``, 26:25 ``event_type``, 24:23 time base, 22:21
               epoch bits 1:0, 20 ``tc_edit``, 15:0 sequenceId
1     0x0094   sourcePortIdentity clockIdentity 63:32
2     0x0098   clockIdentity 31:0
3     0x009C   31:16 sourcePortIdentity portNumber, 15:0 timestamp seconds 47:32
4     0x00A0   timestamp seconds 31:0
5     0x00A4   29:0 timestamp nanoseconds
6     0x00A8   15:0 timestamp fraction, 2^-16 ns
7     0x00AC   step epoch 63:32
8     0x00B0   step epoch 31:0
9     0x00B4   ``count`` 63:32
10    0x00B8   ``count`` 31:0, last word
====  =======  ==================================================================================

1PPS and event timestamp record (INPUT_TS_0 at 0x0140 to INPUT_TS_20 at 0x0190, last word
INPUT_TS_20). The edge is timestamped in all four time bases, each with the step epoch that the
time base had in the cycle of the timestamp (Pulse per second, Timestamps):

=============  =========================  ===========================================================
word           address                    fields
=============  =========================  ===========================================================
0              0x0140                     31 valid, 1:0 ``source``
1 + 3 x *t*    0x0144 + 0x0C x *t*        31:16 fraction (2^-16 ns), 15:0 seconds 47:32 of time base
                                          *t*
2 + 3 x *t*    0x0148 + 0x0C x *t*        seconds 31:0 of time base *t*
3 + 3 x *t*    0x014C + 0x0C x *t*        29:0 nanoseconds of time base *t*
13 + 2 x *t*   0x0174 + 8 x *t*           step epoch 63:32 of time base *t*
14 + 2 x *t*   0x0178 + 8 x *t*           step epoch 31:0 of time base *t*, word 20 (0x0190) is the
                                          last word
=============  =========================  ===========================================================

Step epochs
-----------

TB_EPOCH_LO of time base *t* returns bits 31:0 of the step epoch E\ :sub:`t` as the time bus
shows it in the cycle in which the read executes, and the same read loads bits 63:32 of that value
into a register of time base *t*, which TB_EPOCH_HI returns. A read of TB_EPOCH_LO followed by a
read of TB_EPOCH_HI therefore gives one value of the 64-bit epoch, whatever phase changes take
effect between the two reads. TB_EPOCH_HI reads zero after reset until the first read of
TB_EPOCH_LO. A command written to TB_COMMAND takes effect on the bus 11 cycles after the write
executes (Time bases, Command timing), so a read that executes earlier returns the epoch from
before the command.

Every record that carries a timestamp of a time base also carries the full 64-bit epoch of that
timestamp: words 7 and 8 of the software transmit timestamp record, words 13 to 20 of the 1PPS
and event record, and metadata words 6 and 7 of the software receive queue's record (CPU path,
Software receive queue). The two-bit epoch fields of TB_STATUS and of word 0 of the records are
bits 1:0 of the same values. They are kept for existing software and tell apart only timestamps
fewer than four phase changes apart.

A timestamp of time base *t* is current when no step, set-time or slew of *t* has taken effect on
the bus since the cycle in which it was taken. Software reads the record's epoch, then TB_EPOCH_LO
and TB_EPOCH_HI of its time base, and takes the timestamp as current exactly when the two 64-bit
values are equal. The epoch advances by one with every phase change and never wraps (Time bases,
Step epoch), so a record taken before any number of phase changes, from one upward, carries an
epoch below the one read, however long the record waited in the store, a queue or a record
buffer. A stale record therefore never compares equal, and a current one always does.

Layout changes
~~~~~~~~~~~~~~

The two timestamp records differ from release 1.0 as listed below. In release 1.0 the epoch words
lay above the last word of their record, so software that read a record in address order took the
epoch of the next record. Every other register address and field is as in release 1.0.

==========================================  ===================================================
this layout                                 release 1.0
==========================================  ===================================================
SW_TS_7 and SW_TS_8 hold the step epoch     SW_TS_7 and SW_TS_8 hold ``count``
SW_TS_9 and SW_TS_10 hold ``count``         SW_TS_9 and SW_TS_10 hold the step epoch
last word of the transmit record SW_TS_10   last word SW_TS_8 at 0x00B0
at 0x00B8
INPUT_TS_0 to INPUT_TS_12 at 0x0140 to      INPUT_TS_0 to INPUT_TS_12 at 0x00C0 to 0x00F0
0x0170
step epochs of the 1PPS and event record    INPUT_EPOCH_0 to INPUT_EPOCH_7 at 0x0140 to
in INPUT_TS_13 to INPUT_TS_20 at 0x0174     0x015C
to 0x0190
last word of the 1PPS and event record      last word INPUT_TS_12 at 0x00F0
INPUT_TS_20 at 0x0190
0x00C0 to 0x00F0 unmapped                   the 1PPS and event record
global registers block of 0x0200 bytes      0x0160 bytes
==========================================  ===================================================

Software transmit buffer
------------------------

The buffer window at 0x8000 holds two frames of up to 512 octets, buffer 0 at 0x8000 and buffer 1
at 0x8200. A write to 0x8000 + 4 x *k* presents ``o_swtx_write`` for one cycle with
``o_swtx_addr`` = *k* (bit 7 the buffer) and the written word. Word *k* of a buffer holds frame
octets 4 *k* to 4 *k* + 3, the first in bits 7:0. Reads of the window return zero.

A write to SWTX_SEND raises ``o_swtx_send_valid`` from the next cycle with the written length,
buffer and port, and holds it until the message generator takes the request
(``i_swtx_send_ready``). A request is held from the cycle after its write executes up to and
including the cycle in which the generator takes it, and bit 31 of SWTX_SEND reads one while it
is held. A write to SWTX_SEND while a request is held is refused with SLVERR and changes nothing.
The generator takes a request only while fewer than two are pending in it (CPU path, Software
frames). It discards a request of length zero or above 512 and sends every other as written. SWTX_STATUS
shows ``i_swtx_busy``, and software must not write a buffer whose busy bit is set. Interrupt bit
SWTX_DONE tells when a buffer becomes free.

Concurrent requests
-------------------

==================================  ==============================================================
requests that meet                  outcome
==================================  ==============================================================
counter read and increment in one   the read returns the value before the increment, and the
cycle                               increment is kept
counter clear and increment in one  the counter is zero, the increment is lost
cycle
several increments of one counter   impossible, each counter has one pulse input
IRQ_STATUS clear and set of one     the bit stays set
bit in one cycle
SWQ_DATA pop and word arrival       no conflict: the read pops the word offered in its cycle, and a
                                    word offered later waits for a later read
record last-word read and record    no conflict: the buffer loads only when empty, in the cycle
arrival                             after the last-word read at the earliest
TB_COMMAND and a servo command for  software wins: the servo command is dropped, has no effect and
the same time base in one cycle     is counted (SERVO_CMD_DROPPED). The time unit decides this.
TB_COMMAND and a shadow write       impossible, one write executes per cycle. A command uses the
                                    shadow values written by earlier writes.
drain window load and count in one  the load wins
cycle
register write and hardware update  only IRQ_STATUS, the counters and the drain counters have
of the same field                   both, and the rows above give the outcome. Every other
                                    register is changed by software alone.
read and write of one register      never in one cycle, the read executes first
configuration change while a unit   each unit's chapter says in which cycle it samples its fields.
uses it                             The register unit drives a new value from the cycle after
                                    the write executes.
SWTX_SEND while a request is held   SLVERR, the earlier request stands. In the cycle in which
                                    the generator takes the held request, that request is taken
                                    and the write is refused.
==================================  ==============================================================

Reset
-----

``i_rst_n`` resets every register of this chapter to the value in its table, empties both record
buffers, drops a held send request, loads the post-reset drain counter with ``RESET_DRAIN_CYCLES`` and clears the
time-base drain counters. The shadow registers are zero after reset. ``i_wide_rst_n`` resets no register of this chapter.
