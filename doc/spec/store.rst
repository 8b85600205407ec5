Timestamp store
---------------

The timestamp store (fz_ts_store) holds the timestamps that the shims capture until the unit that needs each one takes it. It has one bank per port, ``NUM_PORTS`` banks of ``TS_DEPTH`` entries (64 by default). A bank keeps the key of every entry in flops and compares all keys in parallel, and keeps the entry data in a one-port RAM, so a lookup reads at most one RAM row. Each bank has one full-key comparator, which serves the duplicate check of an insert and the key compare of a lookup in turn, with the insert first. Each timestamp goes to exactly one consumer: a lookup that hits removes the entry, and a key can be stored only once at a time.

Each bank takes inserts from its port's RX and TX shims. Lookups come from three clients (msg_rx, fz_xchg and fz_p2p) through one arbiter and one lookup pipeline shared by all banks. Entries that a hardware unit must fetch without a message to prompt it are announced by a notification. Egress timestamps of frames that software sent go to the software timestamp queue instead of a bank. Only the number of banks and of port queues follows ``NUM_PORTS``. The depth of a bank, the three lookup clients, the single lookup pipeline and the output queues are the same at every port count.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - port
     - dir
     - function
   * - ``i_cfg``
     - in
     - configuration. The store reads ``global_cfg.age_tick``, ``global_cfg.age_limit`` and ``port[p].enable``.
   * - ``i_rx_ins_valid[p]``, ``i_rx_ins[p]``
     - in
     - insert from the RX shim of port p (``fz_ts_insert_t``), never stalled
   * - ``i_tx_ins_valid[p]``, ``i_tx_ins[p]``
     - in
     - insert from the TX shim of port p, never stalled
   * - ``i_lookup_valid[c]``, ``o_lookup_ready[c]``, ``i_lookup[c]``
     - in, out, in
     - lookup request of client c (``fz_ts_lookup_t``: port and key), valid/ready
   * - ``o_result_valid[c]``, ``o_result[c]``
     - out
     - lookup result of client c (``fz_ts_result_t``: hit and entry), one cycle, no backpressure
   * - ``o_note_xchg_valid``, ``i_note_xchg_ready``, ``o_note_xchg``
     - out, in, out
     - notifications for fz_xchg (``fz_ts_note_t``: port and key), valid/ready
   * - ``o_note_p2p_valid``, ``i_note_p2p_ready``, ``o_note_p2p``
     - out, in, out
     - notifications for fz_p2p, valid/ready
   * - ``o_sw_valid``, ``i_sw_ready``, ``o_sw``
     - out, in, out
     - software timestamp queue (``fz_ts_sw_t``: port, key and entry), valid/ready
   * - ``o_duplicate[p]``
     - out
     - one pulse per insert refused as a duplicate in bank p
   * - ``o_overflow[p]``
     - out
     - one pulse per insert refused because bank p was full
   * - ``o_aged[p]``
     - out
     - one pulse per entry of bank p freed by aging
   * - ``o_note_overflow``
     - out
     - one pulse per notification lost because its order queue was full, an error that legal use cannot cause (see Queues)
   * - ``o_sw_overflow``
     - out
     - one pulse per software timestamp lost because its queue was full
   * - ``o_occupancy[p]``
     - out
     - occupancy of bank p (``fz_ts_occupancy_t``), see Occupancy

The client index c is ``LOOKUP_MSG_RX`` (0), ``LOOKUP_XCHG`` (1) or ``LOOKUP_P2P`` (2). Every data output is zero while its valid is low. A client must hold ``i_lookup_valid`` and ``i_lookup`` stable until ``o_lookup_ready`` is high, and must accept every result in the cycle it is presented. All ready signals are low while ``i_rst_n`` is low.

Key and entry
~~~~~~~~~~~~~

An entry is found by its full key of 101 bits. Two keys are equal only when every field is equal, so equal sequenceIds from different sources, or from one source in different directions, event types or time bases, never meet.

.. list-table:: Key (``fz_ts_key_t``)
   :header-rows: 1
   :widths: 22 10 68

   * - field
     - bits
     - meaning
   * - ``tx``
     - 1
     - 1 for an egress timestamp, 0 for an ingress timestamp. RX inserts must carry 0 and TX inserts 1.
   * - ``event_type``
     - 2
     - Sync, Delay_Req, Pdelay_Req or Pdelay_Resp (``fz_event_e``)
   * - ``tb``
     - 2
     - time base index
   * - ``sequence_id``
     - 16
     - sequenceId of the message
   * - ``source``
     - 80
     - sourcePortIdentity of the message (clockIdentity and portNumber)

.. list-table:: Entry (``fz_ts_entry_t``), one RAM row of 223 bits
   :header-rows: 1
   :widths: 22 10 68

   * - field
     - bits
     - meaning
   * - ``ts``
     - 94
     - timestamp in the time base: seconds, nanoseconds and 2^-16 ns
   * - ``epoch``
     - 64
     - step epoch of the time base at capture
   * - ``tc_edit``
     - 1
     - the RX shim edited correctionField of this frame
   * - ``count``
     - 64
     - the amount the RX shim subtracted when ``tc_edit`` is set, otherwise the continuous count at capture, in 2^-16 ns

The store returns the entry exactly as it was inserted.

Consumers
~~~~~~~~~

Every insert names its consumer (``fz_consumer_e``), which decides where the timestamp goes.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - consumer
     - handling
   * - ``CONS_STORE``
     - stored, and kept until a lookup takes it (msg_rx looks up every RX timestamp this way)
   * - ``CONS_XCHG``
     - stored, and a notification with the port and key is queued for fz_xchg
   * - ``CONS_P2P``
     - stored, and a notification is queued for fz_p2p
   * - ``CONS_SW``
     - not stored and not compared. Port, key and entry are queued for software.

A notification is queued only when its entry is stored, in the same cycle as the entry becomes visible to lookups. Until its destination takes the notification the entry is pending, and a pending entry does not age (see Queues), so a lookup issued on a notification finds the entry unless another lookup took it or its port was disabled in between. Notifications of one port keep their insert order. Notifications and software timestamps of different ports are merged round robin, and their order across ports is free.

Insert
~~~~~~

An insert passes two stages in its bank. In the first, its key is compared with every stored key and the lowest free entry is chosen. In the second, it is refused or written. When the RX and TX shims of a port insert in the same cycle, the RX insert goes first and the TX insert follows one cycle later, so no insert waits more than one cycle. A shim presents at most one insert in any three consecutive cycles (a minimum frame takes 21 cycles). The inserts of a wide port come from the core side of its two crossing FIFOs, on the same two inputs (Wide clock domain, FIFO). At 8 lanes a frame that inserts covers at least 70 octets with its preamble, so inserting frames start at least 9 wide cycles (7.2 core cycles) apart, and the FIFO keeps them at least three core cycles apart as well.

The second stage handles an insert in this order of precedence:

#. If ``port[p].enable`` is low in that cycle, the insert is discarded, without any count, notification or software entry.
#. A ``CONS_SW`` insert goes to the software queue.
#. If an entry with the same full key was stored at the start of the compare cycle, the insert is refused and ``o_duplicate[p]`` pulses. The first timestamp stays.
#. If no entry was free at the start of the compare cycle, not counting one that the insert ahead of it writes in that cycle, the insert is refused and ``o_overflow[p]`` pulses. The register unit counts it and raises its interrupt.
#. Otherwise the entry is written, its age is zero, and a notification is queued for ``CONS_XCHG`` and ``CONS_P2P``.

An entry that a lookup has taken but not yet read (two cycles) is neither free nor compared. An entry freed while its notification is pending is held: it is not compared and not free until the notification is taken (see Queues). An insert presented in cycle t without waiting is decided in cycle t+2, and a lookup accepted in cycle t+2 or later finds it. An insert that waited is one cycle later. ``o_duplicate`` and ``o_overflow`` pulse in the cycle after the decision.

Lookup
~~~~~~

Lookups from the three clients are granted round robin, starting after the client served last, one per cycle for all banks together, and pass one pipeline: the key is compared with the bank's keys, a hit takes the entry, the entry's RAM row is read, and the result is presented. A lookup accepted in cycle c presents its result in cycle c+4 unless it waits at the compare.

A lookup waits in the compare stage for every cycle in which the first insert stage of its bank holds an insert, because that insert uses the bank's comparator. A lookup for a port of ``NUM_PORTS`` or more never waits. Since a shim inserts at most once in three cycles, the first insert stage of a bank is busy in at most two consecutive cycles, so a lookup waits at most two cycles and presents its result by cycle c+6. A new lookup is accepted only in a cycle in which the compare stage is empty or its lookup compares, so a request also waits while the lookup ahead of it waits. The shared comparator therefore adds up to two cycles (6.4 ns) to a lookup, hit or miss. In exchange the RAM read of a hit never meets an insert write, because the insert that writes a bank in the read cycle held the bank's first insert stage in the compare cycle, and no lookup compared then. Results reach each client in the order of its requests.

A hit removes the entry, which is free again once its row has been read. A miss returns ``hit`` 0 and an entry of zeros. A lookup for a port of ``NUM_PORTS`` or more misses.

Aging
~~~~~

A tick counter restarts at zero after reset and counts cycles while ``global_cfg.age_tick`` is not zero. In the cycle after it reaches ``age_tick`` - 1 it returns to zero and a tick is applied to every bank, so with a constant ``age_tick`` a tick falls every ``age_tick`` cycles, the first one ``age_tick`` cycles after the first cycle out of reset. At a tick every stored entry that is not pending and whose age is ``age_limit`` - 1 is freed, and every other stored entry that is not pending adds one to its age. A pending entry keeps the age of zero that its write gave it. An entry without a notification therefore expires at the ``age_limit``-th tick after it was written, between (``age_limit`` - 1) x ``age_tick`` and ``age_limit`` x ``age_tick`` cycles after it was written. An entry with a notification that its destination takes in cycle c expires in the same way counted from cycle c + 2, the first cycle whose tick ages it. With ``age_limit`` or ``age_tick`` zero nothing expires.

Each expired entry gives one pulse on ``o_aged[p]``. Pulses leave one per cycle per bank, starting three cycles after the tick, so a tick that frees many entries is counted over several cycles. The entries themselves are free at once.

The age limit must be longer than the longest time a consumer needs to fetch an entry after it took the notification, or, for ``CONS_STORE``, after the insert. It must also be shorter than the time in which a source reuses a sequenceId for the same key, which at 65,536 messages per wrap is always the case for rates the block supports.

Port disable
~~~~~~~~~~~~

In every cycle in which ``port[p].enable`` is low, bank p frees every stored entry without counting it, every lookup to port p that is compared in that cycle misses, and every insert of port p decided in that cycle is discarded. A lookup that took its entry before the port was disabled completes with its hit. Notifications already queued are not withdrawn, and their lookups miss. Their entries stay held until the notifications are taken.

Occupancy
~~~~~~~~~

The occupancy of a bank is the number of its entries that are not free. It counts the stored entries, the entries that a lookup has taken and not yet read, and the held entries (freed while their notification is pending). It rises by one for each entry written, and falls when entries become free: by one when a lookup frees an entry without a pending notification, by the number of entries without one that a tick expires, by one when a held entry's notification is taken, and to the number of taken and held entries in a cycle in which the port is disabled. It lies between 0 and ``TS_DEPTH``.

``o_occupancy[p]`` in cycle t is the occupancy of bank p after the changes made in cycle t − 2. The changes are made in these cycles:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - change
     - cycle in which it is made
   * - entry written
     - the cycle in which the insert is decided
   * - entry freed by a lookup
     - the cycle before the lookup's result is presented (its compare moves the entry from stored to taken, which leaves the occupancy unchanged). An entry whose notification is pending is held instead, with no change.
   * - entries expired
     - the cycle in which the tick is applied
   * - stored entries freed by port disable
     - every cycle in which ``port[p].enable`` is low, except entries whose notification is pending, which are held
   * - held entry released
     - cycle c + 1, when the destination takes the entry's notification in cycle c

For example, an insert presented in cycle t without waiting is decided in cycle t+2 and raises ``o_occupancy[p]`` from cycle t+4, and a hit whose result is presented in cycle c lowers it from cycle c+1. The count is a registered population count of the entry states rather than a counter of events, because a tick can free every entry of a bank in one cycle. Reset clears it, and ``o_occupancy[p]`` is zero in the first two cycles after reset.

Queues
~~~~~~

A notification is held in its bank rather than in a queue of fixed depth. The entry of an insert that names ``CONS_XCHG`` or ``CONS_P2P`` is pending from the cycle in which the insert is written to the cycle after the one in which the destination takes the notification (valid and ready high). Each bank keeps the indexes of its pending entries in insert order, in one order queue per destination of ``TS_DEPTH`` places. The head of an order queue moves into a port stage of two places, which reads the key from the entry, and a round-robin merge moves one notification per cycle from the port stages into an output queue of four per destination. A notification whose insert is decided in cycle t is offered to its destination in cycle t + 3 at the earliest.

A pending entry is never written by an insert, so each pending entry has exactly one place in its order queue, its port stage or the output queue. A bank therefore has at most ``TS_DEPTH`` notifications that have not been taken, and an order queue cannot overflow, however long a destination holds its ready low and whatever the traffic. The bound needs no limit on the units that send the frames: a notification is made only by an insert that found a free entry, and an insert that finds none is refused and counted as a bank overflow. ``o_note_overflow`` is kept as an error count, and an assertion in the store checks that it never pulses.

A pending entry stays visible to lookups, and a lookup can take it. Aging leaves it alone while it is pending. An entry that a lookup or a port disable frees while it is pending is held, and a lookup issued on its notification later misses. Pending and held entries count in the occupancy and are not free for inserts, so a destination that holds its notifications back narrows the room left for the port's other timestamps. The exchange and peer-delay units take a notification as soon as one of their lookup slots is free. While the switch holds the generated stream (``i_cpu_out_tready`` low) their Follow_Up descriptors cannot leave, their slots stay full, and the notifications of the port's own two-step Syncs, Delay_Reqs, Pdelay_Reqs and two-step Pdelay_Resps that are still leaving wait in the bank. None is lost, and each is looked up once the stream moves again.

Each port also has its own software queue of two entries, merged into an output queue of four in the same way. When a port's software queue is full, the software timestamp is lost and ``o_sw_overflow`` pulses. Losses in several ports in one cycle give one pulse each over the following cycles.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests in one cycle
     - outcome
   * - RX and TX insert of one port
     - RX first, TX one cycle later. If one entry is free, RX takes it and TX overflows.
   * - insert compare and a lookup compare in one bank
     - the lookup waits. If the lookup's key is the insert's key and is stored, the insert is refused as a duplicate and the lookup then hits.
   * - insert compare and a tick that expires the same key
     - the entry expires, and the insert is refused as a duplicate
   * - insert write and a tick
     - the new entry does not age at this tick
   * - insert write and a lookup compare of the same key
     - the lookup misses
   * - insert and port disable
     - see Port disable
   * - lookup compare and a tick on the same entry
     - the lookup hits and the entry is not counted as aged
   * - lookup compare and port disable
     - the lookup misses
   * - two lookups of one key
     - the one accepted first hits, the other misses
   * - notification pushes of several ports
     - order across ports is free
   * - tick and the release of a pending entry
     - the entry does not age at this tick

Reset
~~~~~

Reset empties every bank, every queue and the lookup pipeline, clears every pending flag, the tick counter, every age and every occupancy, and holds all ready and valid outputs low.

Testbench
~~~~~~~~~

The store has its own testbench, ``tb_ts_store``, run by ``make test`` in both simulators. A reference inside the testbench applies the rules of this chapter cycle by cycle, with the stored set of each bank held in an associative array keyed by the full key. It predicts every ready, every result with its entry, and every duplicate and overflow pulse in its cycle, and checks each notification and software timestamp against its port's expected queue in order. It checks ``o_occupancy`` of every bank in every cycle against the model's count of stored and taken entries two cycles earlier, and fails unless some bank was shown full and the count was shown to fall by more than one in a cycle both at a tick and in a flush. The reference tracks every entry by its write, so that it knows which entries are pending and which are held, and releases a pending entry at the end of the cycle after the one in which its notification is taken. It fails if any notification is lost or ``o_note_overflow`` pulses, and unless some bank held more than eight notifications at once. Software queue losses are counted against ``o_sw_overflow``, and aged entries against ``o_aged``. The random phases insert from the RX and TX shims of all ports (RX and TX together included), look up from the three clients with waiting requests, hold the queues back, age entries, disable ports and reset the block in mid-traffic with requests waiting for the first cycle after reset. Directed cases cover the counterexamples of the store model (an RX and a TX insert one cycle apart into a bank with free entries, a lookup in the cycle of the tick that expires its entry), a lookup whose compare waits two cycles behind an RX and a TX insert of its bank, a lookup of a stored key that waits while a duplicate insert of that key is compared, a full bank, and Delay_Req keys with one sequenceId from 32 sources on one port, two of which collide in CRC-16/CCITT. The run fails if a directed case does not meet its collision. The same testbench also runs with ``NUM_PORTS`` of 1 and 4 (``tb_ts_store_ports1`` and ``tb_ts_store_ports4``). There the directed cases fold their ports into the smaller build, and one lookup in twenty of the random phases names an absent port, which must miss without waiting.
