Exchange protocol
-----------------

fz_xchg runs the delay request-response mechanism for every port and time base. Each of the 32 pairs is a context with its state in one RAM row. A master context launches Sync on its own schedule and has a Follow_Up built for every two-step Sync that leaves. A slave context matches Sync with Follow_Up, launches Delay_Req, matches Delay_Resp, and forms measurements for the servo. The Delay_Resp responder of a master context keeps no state and is described separately.

Contexts and events
~~~~~~~~~~~~~~~~~~~

The context of port ``p`` and time base ``t`` is row ``4p + t``. Its role is ``ctx[p][t].role`` (disabled, master or slave). The row records the role it was last updated under. An event that finds the configured role different from the recorded one first clears the row to its initial state (all halves empty, no last sequenceId, pending age and sequence counters zero, timers restarted from the current cycle) and then applies the event under the new role. A scheduler visit that clears a row acts on no timer. Every context is visited at least once per round of the scheduler (see below), so a role change is seen within one round, and a change that is written back before the context's next event is not seen at all. A disabled context ignores every event. After reset every row is in its initial state, so the first event of each context clears it.

Three kinds of event reach a context:

* a Sync, Follow_Up or Delay_Resp from msg_rx for a slave context;
* the store's result for the TX timestamp of the context's own Delay_Req;
* a scheduler visit.

A Delay_Req for a master context goes to the responder, and the TX timestamp of a two-step Sync goes to the Follow_Up path. Neither reads a context.

Events pass a read-modify-write pipeline of three stages: issue and RAM read, read data and comparisons, update and RAM write. An event whose context is in the second or third stage waits at issue, so each event sees the row as the previous event of that context left it. When several sources have an event ready, a store result is issued first, then a message, then a scheduler visit, and a waiting event never blocks an event of another context from a lower source. Events of one source are issued in their arrival order.

The pipeline issues an event only when every queue that the event may write has a free entry reserved for it, so the pipeline never stalls after issue. The queues are the Sync and Delay_Req descriptor queues (four entries each) and the measurement queue towards the servo (16 entries). A full queue holds back only the events that may write to it. A scheduler visit may launch into either descriptor queue, so it waits while either is full. Visits are at least a slot apart and the pipeline has three stages, so the previous visit's launch is already in its queue when a visit is issued, and one free entry is enough.

Configuration
~~~~~~~~~~~~~

Each context has the fields below (``ctx[p][t]``). The unit also reads the port's ``asymmetry`` and ``peer_enable``, the time base's ``source_port`` and ``source_pps``, and the global ``clock_id`` and ``follow_up_timeout``.

.. list-table:: Context configuration (fz_ctx_cfg_t)
   :header-rows: 1
   :widths: 26 12 62

   * - field
     - bits
     - meaning
   * - ``role``
     - 2
     - 0 disabled, 1 master, 2 slave (3 acts as disabled)
   * - ``two_step``
     - 1
     - master sends two-step Syncs
   * - ``sync_interval``
     - 32
     - cycles between Syncs (master) or between pending-age steps (slave)
   * - ``sync_phase``
     - 32
     - cycles from the event that cleared the row to the first Sync (master) or Delay_Req (slave)
   * - ``delay_req_interval``
     - 32
     - cycles between Delay_Reqs (slave)
   * - ``log_sync_interval``
     - 8
     - logMessageInterval of Sync and Follow_Up
   * - ``log_delay_req_interval``
     - 8
     - logMessageInterval of Delay_Resp
   * - ``pending_limit``
     - 4
     - Sync intervals without an accepted Sync before pending state is cleared, 0 for never
   * - ``parent``
     - 80
     - portIdentity of the master that a slave context follows

The port's ``asymmetry`` is a signed 32-bit value in units of 2^-16 ns, and ``follow_up_timeout`` is in cycles.

Schedule
~~~~~~~~

A 32-bit cycle counter runs from reset. The scheduler visits the contexts in turn, row 0 first, one visit per slot of ``SLOT_CYCLES`` (8) cycles, and moves to the next row only when the visit has been issued. While no visit waits at issue, every context is therefore visited once every 256 cycles (``8 x 4 x NUM_PORTS``), and no two visits share a slot. A visit compares the context's due times with the cycle counter in its second stage. A due time has been reached when the counter less the due time, taken as a signed 32-bit number, is zero or positive. Intervals must lie between 256 and 2^31 - 1 cycles. A due time that has been reached acts once per visit and is then advanced by one interval, so a context that was held back catches up one interval per visit.

.. list-table:: Context timers
   :header-rows: 1
   :widths: 18 26 56

   * - role
     - timer
     - action when reached
   * - master
     - Sync, first due ``sync_phase`` cycles after the event that cleared the row, then every ``sync_interval``
     - launch a Sync; a two-step Sync is held while eight Follow_Ups are owed, with its due time left unchanged, so a later visit launches it
   * - slave
     - pending age, first due ``sync_interval`` cycles after the event that cleared the row, then every ``sync_interval``
     - the pending age gains one; at ``pending_limit`` (when it is not zero) the Sync half, the early Follow_Up and the last Sync sequenceId are cleared and the pending age restarts at zero
   * - slave, peer delay off on the port
     - Delay_Req, first due ``sync_phase`` cycles after the event that cleared the row, then every ``delay_req_interval``
     - launch a Delay_Req with the next sequenceId and replace the Delay_Req half

A pending age below 15 gains one and stays at 15. Launch happens when the descriptor enters its queue, in the update stage of the visit. The phase spreads the launches of contexts that share an interval. Because visits are at least 8 cycles apart and each visit launches at most one frame, launches of different contexts are at least ``SLOT_CYCLES`` apart.

Descriptors
~~~~~~~~~~~

Every descriptor carries the port and time base of its context. Fields not listed are zero.

.. list-table:: Descriptor fields
   :header-rows: 1
   :widths: 14 14 12 14 22 24

   * - kind
     - sequence_id
     - two_step
     - log_interval
     - correction
     - timestamp, requesting
   * - Sync
     - context Sync counter
     - ``ctx.two_step``
     - ``log_sync_interval``
     - 0
     - 0, 0
   * - Follow_Up
     - of the Sync
     - 0
     - ``log_sync_interval``
     - 0
     - Sync egress timestamp with its fraction, 0
   * - Delay_Req
     - context Delay_Req counter
     - 0
     - 0x7F
     - 0
     - 0, 0
   * - Delay_Resp
     - of the Delay_Req
     - 0
     - ``log_delay_req_interval``
     - Delay_Req correctionField as received
     - t4 with its fraction, Delay_Req sourcePortIdentity

The message generator splits ``timestamp`` into seconds and nanoseconds for the body, adds the fraction to correctionField for a Follow_Up and subtracts it for a Delay_Resp, as the Follow_Up rule and the master's Delay_Resp steps of IEEE 1588 Sync and Follow_Up format (notes on clauses 9.5.10 and 11.3) require. The Sync and Delay_Req counters of a context start at zero and gain one, modulo 2^16, for every launched frame.

Follow_Up path
~~~~~~~~~~~~~~

Two-step Syncs are owed a Follow_Up. A global count of owed Follow_Ups gains one when a two-step Sync is launched and loses one when the generator reports a Follow_Up sent (``i_follow_up_sent``) or when the oldest owed credit times out. Credits are returned oldest first in both cases. A credit times out between ``follow_up_timeout`` and ``follow_up_timeout + 4`` cycles after its launch, and a credit returned by timeout is counted (``o_follow_up_timeout``). When a report and the timeout of the oldest credit fall in one cycle, that credit alone returns, as sent, and ``o_follow_up_timeout`` does not pulse, so the counter FOLLOW_UP_TIMEOUT does not gain. A report that finds no credit recorded is ignored. A two-step Sync is launched only while fewer than eight are owed. Because credits are matched to reports by age alone, a lost Sync's credit can be returned by a later Sync's report, and the later credit then times out, so the timeout count is the number of credits returned by timeout rather than the number of lost Syncs.

A store notification of a two-step Sync egress timestamp becomes a lookup of that entry (the notification's port and key). A hit becomes a Follow_Up descriptor. A miss produces nothing, and its credit returns by timeout. This path reads no context and never waits for the context pipeline, and Follow_Up descriptors leave in notification order. At most four lookups are outstanding, and a notification waits while four are.

A notification of a Delay_Req egress timestamp becomes a lookup in the same way, and its result, hit or miss, becomes an event for the context. Results of both kinds share one queue and leave it in lookup order. A notification of any other event type is accepted and dropped.

Slave: Sync and Follow_Up
~~~~~~~~~~~~~~~~~~~~~~~~~

A slave context holds a Sync half, an early Follow_Up and the sequenceId of the last accepted Sync. The Sync half is empty, waiting for its Follow_Up, or complete. A complete half holds t1, t2, t2's step epoch and the sum of the Sync and Follow_Up correctionFields.

Sequence numbers compare in serial-number order modulo 2^16: ``a`` is ahead of ``b`` when ``(a - b) mod 2^16`` lies in 1 to 32767. Equal numbers, and numbers exactly 32768 apart, are not ahead of each other.

A message for a context whose role is not slave is taken and dropped without a count. Every Sync, Follow_Up and Delay_Resp for a slave context is first checked as follows, and the first failing check decides:

1. its sourcePortIdentity must equal ``ctx.parent``, or it is discarded and counted as an identity discard;
2. its body nanoseconds must be below 10^9, or it is discarded and counted as a range discard (for a Sync the check applies to a one-step Sync only);
3. a Sync must carry an RX timestamp (``rx_valid``), or it is discarded and counted (``o_sync_no_ts``).

.. list-table:: Sync and Follow_Up handling
   :header-rows: 1
   :widths: 24 30 46

   * - message
     - condition
     - action
   * - Sync
     - a last sequenceId is held and the Sync's is not ahead of it
     - discard (late or duplicate)
   * - Sync, one-step
     - otherwise
     - last sequenceId := the Sync's, pending age := 0, Sync half := complete with t1 = body, t2 = RX timestamp and the Sync's correctionField; an early Follow_Up that is not ahead of the Sync is dropped
   * - Sync, two-step
     - otherwise, an early Follow_Up with the same sequenceId is held
     - last sequenceId, pending age as above; Sync half := complete with t1 = Follow_Up body and the two correctionFields; early Follow_Up dropped
   * - Sync, two-step
     - otherwise
     - last sequenceId, pending age as above; Sync half := waiting; an early Follow_Up that is not ahead of the Sync is dropped
   * - Follow_Up
     - the Sync half waits and the sequenceIds are equal
     - Sync half := complete
   * - Follow_Up
     - no last sequenceId is held, or the Follow_Up's is ahead of it
     - early Follow_Up := this one, replacing any held
   * - Follow_Up
     - otherwise
     - discard (late or duplicate)

A Sync that is accepted always replaces the Sync half, so a complete half that has not been used is lost when a newer Sync arrives. Sync and Follow_Up also need no particular order on the link: the Follow_Up of the latest Sync completes the half whichever arrives first.

A late Follow_Up can never complete a newer Sync with the same sequenceId after wrap, because it is kept only while it is ahead of the last Sync, and the pending age clears it and the last sequenceId after ``pending_limit`` Sync intervals without an accepted Sync. Clearing the last sequenceId lets the slave follow a master that restarted its sequence. Both rules hold only if ``pending_limit`` is at least the number of Sync intervals that a message can spend between the master and the slave. A message older than that, such as a duplicate Sync delayed past the age-out, is accepted as new. With ``pending_limit`` zero nothing ages out.

Slave: Delay_Req and Delay_Resp
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A slave context on a port with peer delay off holds one Delay_Req half: the outstanding sequenceId, t3 with its epoch when it has arrived, and t4 and the Delay_Resp correctionField when the response has arrived. Launching a Delay_Req replaces the half, whether or not the previous one completed or was used.

The TX timestamp result of the outstanding Delay_Req stores t3 with its epoch. A miss for the outstanding request ends it without t3, and a later response to it is an identity discard. A result for any other sequenceId, or a second result for the same request, is ignored, so a late result never ends a newer request.

A Delay_Resp that passed the common checks is accepted only if the port has peer delay off, a request is outstanding, its sequenceId equals the outstanding one, and its requestingPortIdentity equals the port's own identity. Otherwise it is discarded and counted as an identity discard. An accepted response stores t4 and its correctionField. The half is complete when it has both t3 and the response, in either order. A second response to the same request is an identity discard.

Measurements
~~~~~~~~~~~~

An exchange is formed when the second of the two halves completes: one complete Sync half and one complete Delay_Req half, neither used before. Both halves are then cleared, and the last sequenceId stays. If t2 and t3 carry different step epochs, the exchange is discarded and counted (``o_epoch_discard``), the half that was already waiting is cleared, and the one that just completed stays for the next exchange.

Each half keeps the full 64-bit epoch of its timestamp. Because the epoch of a time base never wraps (Time bases, Step epoch), equal epochs mean that no step, set-time or slew of the time base took effect between t2 and t3, however long either half waited in the store or in the context. So a formed exchange never straddles a phase change, and one that did is always discarded. The measurement carries the common epoch, and the servo discards it if a phase change took effect after its timestamps were taken. A measurement of a peer-delay slave context carries the epoch of t2, and its link delay, which is measured on the continuous count, needs none.

A slave context on a port with peer delay on (``port.peer_enable``) launches no Delay_Req. It forms an exchange from every complete Sync half while the port's link delay is valid (``i_link_delay_valid``), with the link delay ``L`` (signed, 2^-16 ns) in place of the Delay_Req half. Without a valid link delay the half stays until it is replaced.

An exchange goes to the arithmetic only when its context is the source of its time base (``tb[t].source_pps`` clear and ``tb[t].source_port`` equal to the port). Otherwise its halves are cleared and nothing is sent. The measurement queue has 16 entries, and while it has no place for an exchange that a message or store result could form, those events wait at issue.

With all times in units of 2^-16 ns and ``A`` the port's asymmetry (signed, 2^-16 ns, positive when master to slave is the longer direction), the one-way terms are:

* master to slave ``ms = (t2 - t1) - cSync - cFollowUp - A``, where ``cFollowUp`` is zero for a one-step Sync;
* slave to master ``sm = (t4 - t3) - cDelayResp + A``.

These are the two brackets of the slave's meanPathDelay formulas for one-step and two-step masters (IEEE 1588 Sync and Follow_Up format, notes on clause 11.3, step d) with the asymmetry correction of steps b2 and b3ii applied in place of the message edits, so that ``meanPathDelay = (ms + sm) / 2`` and ``offsetFromMaster = (ms - sm) / 2``, as in PTP message formats, chapter 4, section 4.7. A timestamp difference is ``((secA - secB) x 10^9 + (nsA - nsB)) x 2^16 + (fracA - fracB)``, where t1 and t4 come from message bodies and have fraction zero.

Each one-way term is exact unless it saturates. If ``|secA - secB|`` is 32768 or more, the term is ``+/-(2^61 - 1)`` with the sign of the seconds difference. Otherwise the exact term is limited to the range ``-(2^61 - 1)`` to ``2^61 - 1``. Either case sets ``saturated``.

.. list-table:: Measurement (fz_meas_t), all values signed two's complement in units of 2^-17 ns
   :header-rows: 1
   :widths: 20 40 40

   * - field
     - end-to-end (kind E2E)
     - peer delay (kind P2P)
   * - ``tb``
     - time base of the context
     - same
   * - ``kind``
     - 0
     - 1
   * - ``epoch``
     - step epoch of t2 (equal to that of t3)
     - step epoch of t2
   * - ``saturated``
     - a one-way term saturated
     - the Sync term saturated
   * - ``master_to_slave``
     - ``2 ms``
     - ``2 ms``
   * - ``slave_to_master``
     - ``2 sm``
     - ``2 (2L - ms)``
   * - ``delay``
     - ``ms + sm``
     - ``2L``
   * - ``offset``
     - ``ms - sm``
     - ``2 (ms - L)``

In both kinds ``delay = (master_to_slave + slave_to_master) / 2`` and ``offset = (master_to_slave - slave_to_master) / 2`` hold exactly, so the halving never rounds. No field can overflow after saturation. Measurements leave in the order their exchanges were formed, at most one per cycle.

Delay_Resp responder
~~~~~~~~~~~~~~~~~~~~

A Delay_Req for a master context becomes a Delay_Resp descriptor (see the table above) without reading the context. The responder is a two-entry queue in front of the descriptor output, so it accepts a Delay_Req every cycle while the generator accepts descriptors, and Delay_Resp descriptors leave in request order. A message is taken and dropped without a response when its context's role is not master, it is not a Delay_Req, or it carries no RX timestamp. A Delay_Req for a master context that is dropped for want of an RX timestamp is counted (``o_delay_req_no_ts``). The epoch of t4 is not checked, because t4 is only reported.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - pulse
     - counts
   * - ``o_identity_discard``
     - Sync, Follow_Up or Delay_Resp from a source other than the parent, and Delay_Resp for no outstanding request, another sequenceId or another requestingPortIdentity
   * - ``o_ns_range_discard``
     - one-step Sync, Follow_Up or Delay_Resp with body nanoseconds of 10^9 or more
   * - ``o_epoch_discard``
     - exchanges whose t2 and t3 step epochs differ
   * - ``o_follow_up_timeout``
     - Follow_Up credits returned by timeout
   * - ``o_sync_no_ts``
     - Sync for a slave context that passed the identity and range checks but carries no RX timestamp
   * - ``o_delay_req_no_ts``
     - Delay_Req for a master context that carries no RX timestamp, so no t4

Each pulse is one cycle long per event. Two events of one counter never fall in the same cycle.

Limits
~~~~~~

A slave context accepts messages from its configured parent only, so master selection in software must write ``ctx.parent`` before messages can be matched. Message-level behaviour was model-checked as described in the protocol models chapter.

Testbench
~~~~~~~~~

``tb_xchg_ctx`` drives the context pipeline and the responder directly. It runs complete exchanges on one slave context whose t2 and t3 epochs are equal, whose t3 epoch is ahead by 1, 2, 4, 5, 8, 2^13, 2^26, 2^39 or 2^52, or whose t2 epoch is ahead by 4, 2^33 or 2^63. Each exchange is run in four arrival orders, so that a Sync, a Follow_Up, a store result and a Delay_Resp each complete the second half. A model of the two halves predicts every measurement, its epoch and every epoch discard from the rules above. It also checks the counts of a Sync without an RX timestamp and of a Delay_Req without t4, that neither count is made for a message that fails an earlier check or belongs to another role, and that the nanoseconds range applies to the body of a one-step Sync but not of a two-step one. Messages arrive one at a time, so the interlock and the queue reservations are left to the top-level tests.
