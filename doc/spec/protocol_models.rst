Protocol models
---------------

Exchange messages
~~~~~~~~~~~~~~~~~

The model of the exchange messages (``dv/model/murphi/exchange.m``, run by ``make model``) follows one master context and one slave context of fz_xchg over one link. Time advances in Sync intervals. In each interval the master launches one Sync, one-step or two-step at the model's choice, and may send the Follow_Up of a two-step Sync before the interval ends. The slave may launch one Delay_Req per interval. The store returns the Delay_Req's t3 as a hit or a miss, before or after the Delay_Resp arrives. The master answers every Delay_Req it receives. The link loses, duplicates and reorders every message, and a message, copies included, leaves the link two Sync intervals after it was sent. The slave applies the rules of the exchange chapter, with a sequenceId modulus of 4 and a pending limit of two Sync intervals. Every handler lists each state it can meet, and any other state is an error.

The model keeps, beside each message and each stored timestamp, the number of launches since the Sync or Delay_Req it belongs to. The hardware does not see these numbers. Every exchange that the slave forms is checked for:

* data: t1 and t2 belong to one Sync, and t3 and t4 to one Delay_Req, which is the latest launched;
* age: its Sync was launched at most four intervals before (pending limit plus link lifetime);
* order: no Sync or Delay_Req is used twice, and each exchange uses a later Sync and a later Delay_Req than the one before;
* bounds: no stored timestamp is held past the oldest launch the model can represent.

Three invariants hold in every state: the Sync half's fields are defined exactly while it is held, a waiting Sync half is the last accepted Sync, and an early Follow_Up is ahead of the last Sync. A liveness property requires that from every reachable state an exchange can still be formed, which rules out deadlock and any state from which the slave never again forms a measurement.

The model holds two messages on the link at once, explores 3,480,624 states in under two minutes and finds no error. With three messages the safety search finished without error (17.9 million states in three minutes), but the liveness proof did not finish within five minutes, so the model is kept at two. The model leaves out the following:

* step epochs, which the slave compares with a plain equality;
* sourcePortIdentity, requestingPortIdentity and the nanoseconds range, which are comparisons on a single message;
* a second master or slave on the link;
* peer delay, where the Delay_Req half is replaced by the link delay;
* the Follow_Up credit limit, which only delays a Sync launch;
* more than one store result in flight, because t3 returns long before the next Delay_Req launch.

Writing the model settled these rules of the exchange chapter:

* a copy of a message keeps the lifetime of the original, so duplicates do not extend how long a sequenceId can reappear;
* a store result for a Delay_Req that has been replaced is ignored, and it never ends the current request;
* a Delay_Req launch replaces its half whether or not it completed, and an exchange takes the latest of each half;
* the pending limit clears the last sequenceId as well, so the slave accepts a master that restarted its sequence.

The checks found the following, each now a directed top-level case:

* When a message can stay on the link longer than the pending limit (lifetime three intervals, limit two), a Follow_Up that outlives the age-out is kept as an early Follow_Up with no last sequenceId, and after wrap it completes a newer Sync with the same sequenceId, so t1 and t2 come from different Syncs. The pending limit must therefore be at least the number of Sync intervals a message can spend between the master and the slave.
* When a duplicate is given a fresh lifetime, a copy of an old Sync that arrives after the age-out is accepted as new, and its t1 is paired with the t2 of the late copy. This is the same limit seen from the Sync side.
* Without the pending limit, a Sync half or an early Follow_Up is held without bound.
* Without the rule that an early Follow_Up must be ahead of the last Sync, no exchange is formed from different Syncs at this size, because the pending limit clears the Follow_Up first. Both rules are kept. Without the first, a late Follow_Up can displace the early Follow_Up of the next Sync, which then loses its exchange (found by reasoning, not by the model).

Store bank and context pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model ``dv/model/murphi/store_pipeline.m`` (run by ``make model``) follows one bank of the timestamp store and the context pipeline of fz_xchg cycle by cycle, as the Timestamp store and Exchange chapters describe them. One rule is one clock cycle. It models the RX and TX inserts with the one-cycle wait of the TX insert, the two insert stages (compare and first free entry, then refuse or write), the lookup arbiter and the four-stage lookup pipeline whose compare waits while the bank's first insert stage holds an insert (the bank has one comparator), lookup with consume, duplicate and overflow refusal, aging by tick, flush by port disable, the one-port RAM whose read data is defined only in the cycle after a read, and the notifications to fz_xchg, each held as a pending flag on its entry with the entry indexes in insert order and released in the cycle after fz_xchg takes it. On the exchange side it models three stages (RAM read, read data, modify and write back) with the same-context interlock, the three event sources (store results, Sync messages from msg_rx and scheduler launches), one outstanding fz_xchg lookup, and the Delay_Req launch that leads to a TX insert.

The sizes are two entries, three timestamps in flight, two contexts and two lookup clients (msg_rx and fz_xchg). The keys are the Sync RX key of each context and the Delay_Req TX key of context 0 with two sequenceIds. An entry expires at the first tick. Each cycle carries at most one event from the environment, except that an RX and a TX insert can arrive together, and each shim inserts at most once in three cycles. A port disable lasts one cycle. Each timestamp carries a ghost identity and owner that the hardware does not have.

The checks are:

* ownership: a timestamp is taken by at most one lookup, an entry is freed only by its own lookup, aging or flush, an insert never overwrites a live entry, and the stored key set holds each key at most once;
* data: the RAM row read by a hit holds the timestamp that the lookup took, of the key it asked for, and an exchange is formed only from the context's own Sync timestamp and the TX timestamp of its outstanding Delay_Req;
* order: a lookup made on a notification misses only if its entry aged or was flushed, so a notification never overtakes its entry;
* notifications: the order queue never overflows, every pending entry is queued exactly once until its notification is taken, an insert never writes a pending entry, and a pending entry does not age;
* shared comparator: a lookup waits at most two cycles at the compare, and the RAM read of a hit never falls in the cycle of an insert write;
* context pipeline: each event reads the context row as the previous event of that context wrote it;
* deadlock: from every reachable state the pipelines can drain with every timestamp taken, refused, aged or flushed (a liveness property).

The model explores 1,435,331 states and finds no error, the liveness property included. On a loaded eight-core machine with the verifier held to two threads (``make model RUMUR="rumur --threads 2"``) it took 250 seconds. It leaves out the following:

* more than two entries, more than one bank and the round-robin merge of notifications across ports, which only adds latency;
* the fz_p2p client and ``CONS_P2P``, which behave as fz_xchg and ``CONS_XCHG``, and ``CONS_SW``, which bypasses the bank;
* aging beyond one tick and the pulse counting of aged entries;
* more than one outstanding lookup per client, so the order of results within one client is not checked;
* the Follow_Up path and the Delay_Resp half of an exchange, which the exchange model covers;
* timestamp values, epochs and the entry fields other than identity.

Each protection of the design has a switch in the model. With the switch cleared, the checker reports these counterexamples, and each is a directed case in the store testbench or in the fz_xchg tests:

* Without excluding the entry that the second insert stage is writing from the free search of the first stage, an RX insert and a TX insert one cycle apart both take entry 0, and the second overwrites the first.
* With a read stage that waits behind insert writes, as the store had with a comparator for lookups alone, a hit that frees its entry at the compare instead of after the read lets the entry be written again before its row is read, and the hit then returns another timestamp. With the shared comparator the read follows the compare at once, and the insert that could take the freed entry writes one cycle after the read. Clearing the switch then gives no counterexample (1,491,671 states, no error, with the RAM row of an entry kept until its read instead of dropped when the entry is freed, which the model otherwise does to save states). The design keeps the entry taken until its read data has been captured, which costs one state bit per entry, so the rule does not depend on the read never waiting.
* When a tick expires an entry in the same cycle as a lookup takes it, freeing it for aging loses the row under the lookup. The lookup takes precedence, and the entry is not counted as aged.
* With the interlock covering only the RAM read stage, a Sync event and a launch event of one context in consecutive cycles both read the row before the Sync's write, and the launch acts on a stale context. An interlock over the read and read-data stages is sufficient (1,352,101 states, no error), because the write-back completes before the next read of the same context.
* When a context reuses a Delay_Req sequenceId while an entry or pending notification of the earlier request with that key is still alive, its lookup can take or miss the wrong entry. The model assumes this never happens, and the Timestamp store chapter requires the age limit to be shorter than sequenceId reuse.

The model also showed that the first insert stage needs no duplicate bypass from the second. Two inserts one cycle apart in one bank come from different shims, and their keys differ in the direction bit, so the design has no such bypass, and the model runs without it.
