Peer delay
----------

The peer-delay unit (fz_p2p) runs the peer delay mechanism on every port whose ``cfg.port[p].peer_enable`` is set. On each such port it is both a requester, which sends Pdelay_Req on a timer and measures the mean link delay to the peer, and a responder, which answers every Pdelay_Req from the peer one-step or two-step. The unit exists only when ``USE_P2P`` is 1. The measured delay of port p is presented on ``o_link_delay[p]`` to the RX shim of that port, which adds it to Syncs in a P2P transparent time base, and to the exchange unit, which uses it in place of a Delay_Req exchange on a P2P slave context.

Every timestamp that the unit uses is the ``count`` of a store entry, the continuous count C less the port's RX latency or plus its TX latency, in units of 2^-16 ns modulo 2^64. A step or set-time of a time base never moves C, so the unit ignores step epochs and a step during an exchange does not disturb the measurement.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - port
     - dir
     - function
   * - ``i_cfg``
     - in
     - configuration. The unit reads ``global_cfg.clock_id``, ``port[p]`` (``peer_enable``, ``peer_two_step``, ``pdelay_interval``) and ``tb[0].map_valid``.
   * - ``i_time_bus``
     - in
     - time bus (not used, the times come from store entries)
   * - ``i_peer_msg_valid``, ``o_peer_msg_ready``, ``i_peer_msg``
     - in, out, in
     - Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up from the receive unit (``fz_msg_t``)
   * - ``i_note_valid``, ``o_note_ready``, ``i_note``
     - in, out, in
     - store notifications of own Pdelay_Req and two-step Pdelay_Resp egress timestamps
   * - ``o_lookup_valid``, ``i_lookup_ready``, ``o_lookup``
     - out, in, out
     - store lookups (client ``LOOKUP_P2P``)
   * - ``i_result_valid``, ``i_result``
     - in
     - lookup results, in request order, never stalled
   * - ``o_pdelay_req_valid``, ``i_pdelay_req_ready``, ``o_pdelay_req``
     - out, in, out
     - Pdelay_Req descriptors to the frame generator
   * - ``o_pdelay_resp_valid``, ``i_pdelay_resp_ready``, ``o_pdelay_resp``
     - out, in, out
     - Pdelay_Resp descriptors
   * - ``o_pdelay_resp_fu_valid``, ``i_pdelay_resp_fu_ready``, ``o_pdelay_resp_fu``
     - out, in, out
     - Pdelay_Resp_Follow_Up descriptors
   * - ``o_link_delay_valid[p]``, ``o_link_delay[p]``
     - out
     - mean link delay of port p, signed 32 bits in units of 2^-16 ns, and its valid bit

Every output handshake holds valid and data stable until ready. The port identity of port p is {``global_cfg.clock_id``, p + 1}.

Requester
~~~~~~~~~

Time base
^^^^^^^^^

Pdelay_Req is sent in time base 0, so it carries domainNumber ``cfg.tb[0].domain``, and a response is accepted only when the receive unit mapped it to time base 0. The link delay is a property of the link and not of a domain, and it is measured on C, so one time base suffices for all of them. Time base 0 must be mapped (``tb[0].map_valid`` set), because the shims timestamp only messages of a mapped domain. The peer must answer in that domain.

Launch
^^^^^^

Each port has a launch timer and a sequenceId counter. With N equal to ``pdelay_interval``, or 1,024 when ``pdelay_interval`` is below 1,024, the timer raises a launch request in the N-th cycle with ``peer_enable`` set and every N cycles after that. N is read each time the timer restarts. A request raised while ``tb[0].map_valid`` is clear is dropped. While ``peer_enable`` is clear the timer is held at its start and the port's requester state is cleared.

A raised request waits until the one-entry output register for Pdelay_Req descriptors is free, and waiting requests are served lowest port first. A request raised while the port's previous one still waits, or in the cycle it is served, is merged with it. A port whose ``peer_enable`` is cleared loses its waiting request. A port is launched when its descriptor enters that register. Its sequenceId counter then gains one, modulo 2^16, and the request it replaces is ended whatever its state, so a port has at most one outstanding request. The counters are zero after reset and are not cleared by ``peer_enable``.

.. list-table:: Pdelay_Req descriptor
   :header-rows: 1
   :widths: 24 76

   * - field
     - value
   * - ``kind``, ``port``, ``tb``
     - ``GEN_PDELAY_REQ``, the port, 0
   * - ``sequence_id``
     - the counter before the increment, so the first Pdelay_Req of a port after reset carries 0
   * - ``log_interval``
     - 0x7F
   * - ``two_step``, ``correction``, ``count``, ``timestamp``, ``requesting``
     - zero

Matching
^^^^^^^^

The outstanding request of a port holds its sequenceId and, as they arrive, t1, the response and its follow-up. t1 comes from the store. The TX shim inserts the Pdelay_Req's egress timestamp with consumer ``CONS_P2P``, the store notifies the unit, and the unit looks up the entry with the notification's port and key. A result hit for the outstanding sequenceId gives t1, the entry's ``count``. A miss for the outstanding sequenceId ends the request. A result for any other sequenceId is discarded, which still frees the entry.

Messages from the receive unit are checked in the order below, and the first rule that applies decides. A discarded message changes nothing.

.. list-table:: Pdelay_Resp
   :header-rows: 1
   :widths: 50 50

   * - condition
     - action
   * - no request outstanding on the port, or sequenceId, ``tb`` (0) or requestingPortIdentity (the port identity) differs from the request
     - discard (late, stray or for another requester)
   * - a response was already accepted for the request
     - discard (duplicate)
   * - no RX timestamp (``rx_valid`` clear)
     - end the request
   * - otherwise
     - accept: t4 is ``rx.count``, and the correctionField, twoStepFlag, sourcePortIdentity and requestReceiptTimestamp (t2) are kept

.. list-table:: Pdelay_Resp_Follow_Up
   :header-rows: 1
   :widths: 50 50

   * - condition
     - action
   * - no request outstanding, or sequenceId, ``tb`` or requestingPortIdentity differs
     - discard
   * - no two-step response accepted, or sourcePortIdentity differs from the accepted response's
     - discard (early, or from another responder)
   * - a follow-up was already accepted
     - discard (duplicate)
   * - otherwise
     - accept: the correctionField and responseOriginTimestamp (t3) are kept

A follow-up that arrives before its response is discarded, and the exchange then does not complete. The receive unit delivers the messages of one port in frame order, and a peer sends the follow-up after the response, so this happens only when the link reorders them. The request is complete when it holds t1 and an accepted response, and with a two-step response also an accepted follow-up. A complete request is computed once and then ended, so later messages for it are discarded. An incomplete request ends when the next launch replaces it, and nothing else times it out.

Link delay
^^^^^^^^^^

All quantities are in units of 2^-16 ns. With ``cResp`` and ``cFu`` the correctionFields of the response and the follow-up, the turnaround is

  T = cResp  for a one-step response,

  T = cResp + cFu + B  for a two-step response,

where B is the peer's body turnaround (t3 − t2) x 2^16, with t2 and t3 taken from the message bodies as seconds and nanoseconds: B = ((sec3 − sec2) x 10^9 + (ns3 − ns2)) x 2^16. The block's own responder sends zero bodies, so B is zero against a peer of the same kind. The doubled delay is

  D = (t4 − t1) − T,

computed modulo 2^64 and taken as a signed 64-bit number, and the mean link delay is M = floor(D / 2), an arithmetic shift that rounds toward minus infinity. With t1 and t4 at the requester and t2 and t3 at the peer, this is the delay formula [(t2 − t1) + (t4 − t3)] / 2 of PTP message formats, chapter 4, section 4.7, written as [(t4 − t1) − (t3 − t2)] / 2, with the peer's turnaround t3 − t2 taken from the correctionFields and from the bodies that Analysis of IEEE 1588v2 message encapsulation and contents, sections 2.8 and 2.9, defines. A one-step response carries the turnaround in its correctionField and a zero body, so its body is not read.

The exchange is discarded, and the link delay keeps its value, when any of these holds:

* the response is two-step and ``ns2`` or ``ns3`` is 10^9 or more;
* the response is two-step and sec3 − sec2, modulo 2^48, is neither 0 nor 1, so a turnaround that spans more than one second boundary, or a peer clock stepped between t2 and t3, is not measured;
* M lies outside the signed 32-bit range, −2^31 to 2^31 − 1 (about ±32.7 µs).

A negative M is a valid result and is presented as it is. Each computed exchange that is not discarded writes M to ``o_link_delay[p]`` and sets ``o_link_delay_valid[p]``, at most 16 cycles after the message or lookup result that completed it. The value is held until the next good exchange. ``o_link_delay_valid[p]`` and ``o_link_delay[p]`` are zero after reset, and they are cleared in the cycle after any cycle in which ``peer_enable`` of the port is clear. The RX shim reads ``o_link_delay[p]`` whatever the valid bit says.

Responder
~~~~~~~~~

A Pdelay_Req from the receive unit is answered when the port's ``peer_enable`` is still set and the message carries an RX timestamp (``rx_valid``). Otherwise it is dropped without a response. The responder keeps no state for one-step answers and never waits on the requester of the same port. Pdelay_Resp descriptors pass a four-entry queue. ``o_peer_msg_ready`` is low while that queue is full, whatever the type of the message offered, so the receive unit holds every peer message until the generator takes a response. The port's ``peer_two_step`` is read when the Pdelay_Req is taken.

.. list-table:: Responder descriptors (fields not listed are zero)
   :header-rows: 1
   :widths: 20 27 26 27

   * - field
     - one-step Pdelay_Resp
     - two-step Pdelay_Resp
     - Pdelay_Resp_Follow_Up
   * - ``port``, ``tb``, ``sequence_id``
     - of the Pdelay_Req
     - of the Pdelay_Req
     - of the Pdelay_Req
   * - ``two_step``
     - 0
     - 1
     - 0
   * - ``log_interval``
     - 0x7F
     - 0x7F
     - 0x7F
   * - ``correction``
     - Pdelay_Req correctionField
     - 0
     - Pdelay_Req correctionField + Pdelay_Resp TX entry ``count``, modulo 2^64
   * - ``count``
     - Pdelay_Req ``rx.count``
     - 0
     - Pdelay_Req ``rx.count``
   * - ``requesting``
     - Pdelay_Req sourcePortIdentity
     - Pdelay_Req sourcePortIdentity
     - Pdelay_Req sourcePortIdentity

The frame generator writes correctionField = ``correction`` − ``count`` and zero body timestamps (see CPU path). A one-step Pdelay_Resp leaves the TX shim with the egress count added, so it carries the Pdelay_Req's correctionField plus the turnaround. A two-step Pdelay_Resp leaves with correctionField zero, and its follow-up carries the same sum, so the peer finds the turnaround in the correctionFields with both bodies zero, as the two-step formula allows.

For a two-step answer the responder keeps a record of the Pdelay_Req (time base, sequenceId, requestingPortIdentity, correctionField and ``rx.count``) in the port's table of two records. A record goes into an entry with the same time base and sequenceId if there is one, otherwise into a free entry, otherwise into the entry written earlier, whose follow-up is then never sent. The TX shim inserts the two-step Pdelay_Resp's egress timestamp with ``CONS_P2P``, and the unit looks it up on the notification. A result hit that matches a record of the notification's port by time base and sequenceId produces the Pdelay_Resp_Follow_Up and frees the record. A miss frees the matching record without a follow-up, and a hit that matches no record produces nothing. Records have no age limit and are cleared while the port's ``peer_enable`` is clear.

Store traffic
~~~~~~~~~~~~~

Every notification of a TX Pdelay_Req or Pdelay_Resp entry becomes a lookup of the notification's port and key, and a notification of any other kind is taken and dropped. At most four lookups are outstanding, and a notification waits while four are. A Pdelay_Resp lookup also needs a free place among the four follow-ups that may be in flight or queued, counted from its lookup until its follow-up is taken by the generator, so a result is never lost for want of room. Follow-ups leave in the order of their results.

Limits
~~~~~~

The unit has no counters. Discarded messages, ended requests and discarded exchanges show only in that ``o_link_delay`` keeps its last value.

The link delay is limited to about ±32.7 µs by the 32-bit interface in units of 2^-16 ns, which is about 6.5 km of fibre. A longer link is never valid.

Complete requests of several ports are computed one per cycle, lowest port first, so a request can wait up to seven cycles. A launch of its port in that time replaces it before it is computed, and that exchange is lost. With launches at least 1,024 cycles apart this needs an exchange to complete in the last few cycles of an interval.

A late Pdelay_Resp from a request that is 2^16 launches old has the outstanding sequenceId again. With the default interval of one second this needs a message to live for 18 hours.

Reset
~~~~~

Reset clears every request, record, queue, timer and sequenceId counter, and the link delays and their valid bits. While ``i_rst_n`` is low ``o_peer_msg_ready``, ``o_note_ready`` and every output valid are low.
