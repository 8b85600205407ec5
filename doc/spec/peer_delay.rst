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
     - mean link delay of port p (``fz_link_delay_t``, signed 40 bits in units of 2^-16 ns) and its valid bit
   * - ``o_link_delay_saturated[p]``
     - out
     - the link delay of port p was limited to ±1 ms
   * - ``o_link_delay_count[p]``
     - out
     - number of results written to ``o_link_delay[p]``, modulo 256
   * - ``o_events[p]``
     - out
     - discard pulses of port p (``fz_peer_events_t``) for counters 19 to 26

Every output handshake holds valid and data stable until ready. The port identity of port p is {``global_cfg.clock_id``, p + 1}.

Requester
~~~~~~~~~

Time base
^^^^^^^^^

Pdelay_Req is sent in time base 0, so it carries domainNumber ``cfg.tb[0].domain``, and a response is accepted only when the receive unit mapped it to time base 0. The link delay is a property of the link and not of a domain, and it is measured on C, so one time base suffices for all of them. Time base 0 must be mapped (``tb[0].map_valid`` set), because the shims timestamp only messages of a mapped domain. The peer must answer in that domain.

Launch
^^^^^^

Each port has a launch timer and a sequenceId counter. With N equal to ``pdelay_interval``, or 1,024 when ``pdelay_interval`` is below 1,024, the timer raises a launch request in the N-th cycle with ``peer_enable`` set and every N cycles after that. N is read each time the timer restarts. A request raised while ``tb[0].map_valid`` is clear is dropped. While ``peer_enable`` is clear the timer is held at its start and the port's requester state is cleared.

A raised request waits until the one-entry output register for Pdelay_Req descriptors is free, and waiting requests are served lowest port first. A port whose request is complete and not yet computed (see Link delay) is skipped until it is computed, which takes at most seven cycles, so a complete exchange is never replaced. A request raised while the port's previous one still waits, or in the cycle it is served, is merged with it. A port whose ``peer_enable`` is cleared loses its waiting request. A port is launched when its descriptor enters that register. Its sequenceId counter then gains one, modulo 2^16, and the request it replaces is ended whatever its state, so a port has at most one outstanding request. The launch takes effect before any message or lookup result of the same cycle, which is checked against the new request. The counters are zero after reset and are not cleared by ``peer_enable``.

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

Messages from the receive unit are checked in the order below, and the first rule that applies decides. A discarded message changes nothing but its counter, which gains one (see Registers, port counters). The port identity is {``global_cfg.clock_id``, p + 1}, and a request is outstanding from its launch until the next launch, until ``peer_enable`` is cleared, or until it is ended as stated.

.. list-table:: Pdelay_Resp
   :header-rows: 1
   :widths: 50 30 20

   * - condition
     - action
     - counter
   * - ``tb`` is not 0, or requestingPortIdentity differs from the port identity
     - discard (foreign)
     - PDELAY_FOREIGN
   * - no request outstanding, the request was launched in this cycle, or sequenceId differs from the request
     - discard (late or stray)
     - PDELAY_RESP_LATE
   * - a response was already accepted for the request
     - discard (duplicate)
     - PDELAY_RESP_DUPLICATE
   * - no RX timestamp (``rx_valid`` clear)
     - end the request
     - PDELAY_RESP_LOST
   * - otherwise
     - accept: t4 is ``rx.count``, and the correctionField, twoStepFlag, sourcePortIdentity and requestReceiptTimestamp (t2) are kept
     - 

.. list-table:: Pdelay_Resp_Follow_Up
   :header-rows: 1
   :widths: 50 30 20

   * - condition
     - action
     - counter
   * - ``tb`` is not 0, or requestingPortIdentity differs from the port identity
     - discard (foreign)
     - PDELAY_FOREIGN
   * - no request outstanding, the request was launched in this cycle, sequenceId differs, or the request holds no accepted two-step response
     - discard (late, stray or ahead of its response)
     - PDELAY_FU_LATE
   * - sourcePortIdentity differs from the accepted response's
     - discard (from another responder)
     - PDELAY_FOREIGN
   * - a follow-up was already accepted
     - discard (duplicate)
     - PDELAY_FU_DUPLICATE
   * - otherwise
     - accept: the correctionField and responseOriginTimestamp (t3) are kept
     - 

A request that is replaced by a launch before it was computed pulses PDELAY_RESP_LOST when it holds no accepted response, and PDELAY_FU_LOST when it holds a two-step response and no follow-up. A request that lacks only t1 pulses neither, because the store counts why the entry was missing. A request ended by a Pdelay_Resp without an RX timestamp has already been counted by that message, so each request is counted as lost at most once. Clearing ``peer_enable`` ends the request without a count.

A follow-up that arrives before its response is discarded as late, and the exchange then does not complete. The receive unit delivers the messages of one port in frame order, and a peer sends the follow-up after the response, so this happens only when the link reorders them. The request is complete when it holds t1 and an accepted response, and with a two-step response also an accepted follow-up. A complete request is computed once and stays outstanding as computed until the next launch, so a second response or follow-up for it is counted as a duplicate.

Link delay
^^^^^^^^^^

All quantities are in units of 2^-16 ns. With ``cResp`` and ``cFu`` the correctionFields of the response and the follow-up, the turnaround is

  T = cResp  for a one-step response,

  T = cResp + cFu + B  for a two-step response,

where B is the peer's body turnaround (t3 − t2) x 2^16, with t2 and t3 taken from the message bodies as seconds and nanoseconds: B = ((sec3 − sec2) x 10^9 + (ns3 − ns2)) x 2^16. The block's own responder sends zero bodies, so B is zero against a peer of the same kind. The doubled delay is

  D = (t4 − t1) − T,

computed modulo 2^64 and taken as a signed 64-bit number, and the mean link delay is M = floor(D / 2), an arithmetic shift that rounds toward minus infinity. With t1 and t4 at the requester and t2 and t3 at the peer, this is the delay formula [(t2 − t1) + (t4 − t3)] / 2 of PTP message formats, chapter 4, section 4.7, written as [(t4 − t1) − (t3 − t2)] / 2, with the peer's turnaround t3 − t2 taken from the correctionFields and from the bodies that Analysis of IEEE 1588v2 message encapsulation and contents, sections 2.8 and 2.9, defines. A one-step response carries the turnaround in its correctionField and a zero body, so its body is not read.

The exchange is discarded, and the link delay keeps its value, when either of these holds:

* the response is two-step and ``ns2`` or ``ns3`` is 10^9 or more;
* the response is two-step and sec3 − sec2, modulo 2^48, is neither 0 nor 1, so a turnaround that spans more than one second boundary, or a peer clock stepped between t2 and t3, is not measured.

A discarded exchange pulses ``o_events[p].body_discard`` (PDELAY_BODY_DISCARD) once, in the cycle in which a good exchange would have written its result, unless ``peer_enable`` of the port is clear in the cycle before.

The presented link delay is M limited to ±1 ms, that is to the range −65,536,000,000 to 65,536,000,000 (10^6 ns x 2^16). A larger M is presented as 65,536,000,000 and a smaller one as −65,536,000,000, with the valid bit set as for any other result, and ``o_link_delay_saturated[p]`` set. A negative M within the range is a valid result and is presented as it is, with ``o_link_delay_saturated[p]`` clear. Each computed exchange that is not discarded writes the limited M to ``o_link_delay[p]``, sets ``o_link_delay_valid[p]``, writes ``o_link_delay_saturated[p]`` and adds one to ``o_link_delay_count[p]`` modulo 256, all in the same cycle and at most 16 cycles after the message or lookup result that completed it. The values are held until the next good exchange. All four outputs are zero after reset, and they are cleared in the cycle after any cycle in which ``peer_enable`` of the port is clear. The RX shim reads ``o_link_delay[p]`` whatever the valid bit says. Software reads all four in PORT_PEER_STATUS and PORT_LINK_DELAY (see Registers).

Use of the link delay
~~~~~~~~~~~~~~~~~~~~~

The link delay of a port is the delay of the link on which that port receives. Two users read it.

Transparent clock. With ``USE_TC`` 1, every Sync that enters port p in a time base whose ``tc_mode`` is P2P, and that meets the edit conditions of the RX shim chapter, leaves any port q with its correctionField increased, modulo 2^64, by exactly

  (Ce_q − Ci_p) + A_p + P_p,

where Ci_p is its ingress count (Cc − ``rx_latency``) at port p, Ce_q its egress count (Cc + ``tx_latency``) at port q, as the shim chapters define them, A_p the ``asymmetry`` of port p and P_p the value of ``o_link_delay[p]`` that the RX shim reads. This holds for a one-step and a two-step Sync alike. The Follow_Up of a two-step Sync is a general message and passes unchanged, so the slave finds the whole correction in the Sync. P_p is zero while ``peer_enable`` of port p is clear and until its first result. Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up are never transparent in any ``tc_mode``: no shim edits them as transit frames, and only an own one-step Pdelay_Resp gains its egress count, as the TX shim chapter states.

Slave. A slave context on a port with ``peer_enable`` set launches no Delay_Req and forms a measurement of kind P2P from each complete Sync half (a one-step Sync, or a two-step Sync and its Follow_Up) while ``o_link_delay_valid[p]`` is set, with offset ms − P_p, as the exchange chapter gives.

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

Discarded messages, requests that end without a result and exchanges discarded for their body timestamps are counted as stated above.

The link delay saturates at ±1 ms, about 200 km of fibre, so every fronthaul or backhaul span is measured exactly. A saturated value is wrong by the excess, which the saturated bit shows.

Complete requests of several ports are computed one per cycle, lowest port first, so a request can wait up to seven cycles. The launch of its port waits for it in that time.

A late Pdelay_Resp from a request that is 2^16 launches old has the outstanding sequenceId again. With the default interval of one second this needs a message to live for 18 hours.

Reset
~~~~~

Reset clears every request, record, queue, timer and sequenceId counter, and the link delays and their valid bits. While ``i_rst_n`` is low ``o_peer_msg_ready``, ``o_note_ready`` and every output valid are low.

Testbenches
~~~~~~~~~~~

The unit has two testbenches of its own, run by ``make test`` in both simulators. Both drive the store interface as the Timestamp store chapter allows it, with notification data zero while its valid is low.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - testbench
     - stimulus and checks
   * - ``tb_p2p``
     - One port against a store that answers every lookup in the next cycle. One-step and two-step exchanges with the link delay from the formula of Link delay, its saturation at ±1 ms, the discard rules of Matching with their counters, the body discards, and the responder descriptors of a one-step and two-step answer, with carries in the follow-up correction.
   * - ``tb_p2p_store``
     - Four ports against a store model that keeps entries by port and key, removes an entry on a hit and returns results in order four to six cycles after acceptance, with a lookup ready that is low at random. It checks the rules of Store traffic in every cycle: a lookup is raised only for the TX Pdelay_Req or Pdelay_Resp notification at the head, with its port and key, and is accepted exactly when that notification is taken. Notifications of other kinds (Sync, Delay_Req, and RX keys) are taken without a lookup. No lookup is raised while four are outstanding unless a result is presented in that cycle, and no Pdelay_Resp lookup is raised while four follow-up places are held unless a follow-up is taken in that cycle. Every responder descriptor and follow-up is compared in order with the Responder table. Directed cases hold four lookups whose results wait two cycles behind two more notifications, and hold the follow-ups back while five two-step answers wait for their lookups, with a Pdelay_Req notification between the fourth and fifth that must pass. A random phase of 30,000 cycles then mixes notifications of every kind, one-step and two-step peer requests, and varying ready levels of the store, the responder queue and the follow-ups.
