Wide clock domain
-----------------

The 25 Gb/s ports run on ``i_wide_clk`` (390.625 MHz, 2.56 ns) with their own synchronous reset ``i_wide_rst_n``. The wide clock and ``i_clk`` are asynchronous, and each is assumed only to be within ±200 ppm of its nominal frequency. One unit, fz_wide_time, keeps a copy of the core time bus in the wide domain for every wide port. Everything else that passes between the two domains goes through one of three wrappers: fz_sync for single bits and Gray codes, fz_cdc_fifo for streams of entries and fz_cdc_hold for held values. This chapter specifies the three units at their ports and lists every signal that crosses.

In this chapter T_c is the period of ``i_clk`` and T_w the period of ``i_wide_clk``, nominally 3.2 ns and 2.56 ns. Core cycles are numbered from the core reset and wide cycles from the wide reset, each as the Time bases chapter numbers them: cycle 0 is the cycle after the last rising edge at which the reset is sampled low.

Package definitions
~~~~~~~~~~~~~~~~~~~

``fz_pkg`` holds the definitions that the wide units share.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - name
     - definition
   * - ``WIDE_LANES``
     - 8, the byte lanes of a wide XGMII word
   * - ``WIDE_SAMPLE_PERIOD``
     - 16, the core cycles between two samples of the core time bus
   * - ``fz_xgmii_wide_t``
     - ``{data[63:0], ctrl[7:0]}``, lane 0 in ``data[7:0]`` and ``ctrl[0]``
   * - ``XGMII_IDLE_WIDE_WORD``
     - eight idle lanes (``data`` 0x0707070707070707, ``ctrl`` 0xFF)

Synchronizer timing
~~~~~~~~~~~~~~~~~~~

fz_sync registers each bit twice in the receiving domain. A register output that changes at an edge e of one clock is first seen at the synchronizer output in the receiving cycle that starts at the second receiving edge strictly after e. A receiving edge that coincides with e samples the old value. Logic that acts on the synchronized value changes its own registers at the third receiving edge after e. Every latency below follows from this rule. In silicon a first flop that resolves late adds one receiving cycle to a crossing, and the figures below do not include it.

After its own reset a side holds its synchronizers at their reset value, so the first synchronized value that it can use is the one seen in its cycle 2.

Time copy
~~~~~~~~~

fz_wide_time samples the core time bus every ``WIDE_SAMPLE_PERIOD`` core cycles and keeps, in the wide domain, a running copy of the free-running counter F, the count C, the four domain time bases D0 to D3 and their epochs E0 to E3. The copy is published twice. ``o_lead_bus`` is the copy itself, and ``o_time_bus`` is the same bus exactly 12 wide cycles later. A wide TX shim latches the lead bus as a start character enters, so that its egress time is known 12 cycles before the frame leaves, and every other user registers ``o_time_bus`` once, as the narrow ports register the core bus.

.. list-table::
   :header-rows: 1
   :widths: 22 8 16 54

   * - port
     - dir
     - domain
     - function
   * - ``i_clk``, ``i_rst_n``
     - in
     - core
     - core clock and reset
   * - ``i_time_bus``
     - in
     - core
     - the core time bus at fz_phc's output (``fz_time_bus_t``)
   * - ``i_wide_clk``, ``i_wide_rst_n``
     - in
     - wide
     - wide clock and reset
   * - ``o_lead_bus``
     - out
     - wide
     - the copy (``fz_time_bus_t``)
   * - ``o_time_bus``
     - out
     - wide
     - ``o_lead_bus`` delayed by exactly 12 wide cycles
   * - ``o_ready``
     - out
     - wide
     - the copy is fresh (see Readiness)
   * - ``o_sample``
     - out
     - wide
     - pulse: a sample reaches ``o_lead_bus`` in this cycle
   * - ``o_reload``
     - out
     - wide
     - pulse, with ``o_sample``: the sample was loaded outright as a reload
   * - ``o_absorb``
     - out
     - wide
     - pulse, with ``o_sample``: at least one value of the sample is being absorbed
   * - ``o_stale``
     - out
     - wide
     - pulse: a core reset has been seen (first cycle of a low synchronized ready level)

Every value of the bus is kept. The shims read C, D and E. F is kept only so that the wide bus has the same meaning as the core bus.

Arithmetic notation
^^^^^^^^^^^^^^^^^^^

Times and counts are the integers of the Time bases chapter, in units of 2^-32 ns. A time (F, D) is taken modulo M = 2^48 x 10^9 x 2^32 and a count (C) modulo 2^80. The difference of two values is reduced modulo the same modulus and taken as a signed number in the half-open range [−M/2, M/2), or [−2^79, 2^79) for a count. Each value is shown on the bus in its normalized form, so ``ns`` is always below 10^9 in F and D.

The nominal advance of the copy is

  N(j) = floor(j x 2^38 / 25),

so that 25 wide cycles make exactly 64 ns (2^38 units). The increment N(j + 1) − N(j) is 2 ns and 0x8F5C28F5 fraction units (0x2_8F5C_28F5 in all) when j mod 25 is one of 0, 4, 8, 12, 16 or 20, and one unit more (0x2_8F5C_28F6) for the other 19 values of j mod 25.

Core side
^^^^^^^^^

The core side samples the bus in core cycles k = 15 + 16 m, m = 0, 1, 2 and so on, counted from the core reset. It holds, for the sample of cycle k,

* S_F = F(k) + K, S_C = C(k) + K and S_Dt = D_t(k) + K for t = 0 to 3, with K = 54 ns exactly,
* the epochs E_t(k) unchanged,
* a reload mark, set for the first sample after the core reset (m = 0) and clear for every later one.

K is a whole number of nanoseconds, so the fraction fields of the held values equal those of the bus. The held register takes its pieces over three core cycles and is complete at the rising edge that ends cycle k + 2. The sample flag toggles at that same edge. The held value then stays unchanged until the edge that ends cycle k + 16.

The core side also drives a ready level. It is low from the first edge at which ``i_rst_n`` is sampled low and rises at the edge that ends core cycle 15, two core cycles before the flag toggles for the first sample. Even a reset of one cycle thus keeps it low for 17 core cycles, longer than any synchronizer can miss. The flag itself is cleared by the core reset. A flag change that a core reset causes carries no sample, and the wide side ignores it.

Taking a sample
^^^^^^^^^^^^^^^

The flag and the ready level cross through fz_sync. A sample is taken in wide cycle c, the take cycle, when the synchronized flag in cycle c differs from its value in cycle c − 1, provided c ≥ 3 after the wide reset. In cycles 0 to 2 after a wide reset no sample is taken, so the edge detector starts from the synchronized flag. A flag that toggled before the wide reset ended is therefore not mistaken for a new sample, and only the first real change after cycle 2 takes one.

Take cycles follow the flag by a fixed latency. If the flag toggles at core edge τ and the first wide edge strictly after τ is at τ + δ, with 0 < δ ≤ T_w, then cycle c starts at τ + δ + T_w. The held value has then been stable for more than one wide cycle, and the wide side uses it only in cycles c to c + 5, long before the core side changes it. With both clocks within ±200 ppm, two take cycles are 19, 20 or 21 wide cycles apart.

The copy
^^^^^^^^

For each value X of the bus (F, C or D_t) the lead bus shows L(t) in wide cycle t. After a wide reset

* L(t) = 0 for t ≤ 4, and
* in every cycle that no sample changes, L(t + 1) = L(t) + N(t − 3) − N(t − 4) − a(t),

where a(t) is the absorb step defined below, zero when no absorb is running. Until the first sample is applied the copy is just this count from zero, and E_t is zero. The increments are those of N with its phase fixed by the wide reset, so any 25 consecutive cycles without a sample or an absorb advance every value by exactly 64 ns.

A sample taken in cycle c is compared with the lead bus in cycle s = c + 4 and applied in cycle n = c + 11. Its target for value X in cycle t ≥ s is

  T(t) = S_X + N(t − 4) − N(s − 4),

and its lead over the copy is λ = L(s) − S_X, a signed difference as above. The sample is applied to every value at once, in cycle n, by the first rule that holds:

#. Reload (see Reloads): every value is loaded outright, L(n) = T(n), and no absorb runs.
#. For D_t only, the sample's E_t differs from the E_t on the lead bus in cycle s: D_t is loaded outright, L(n) = T(n).
#. λ ≤ 0 (the copy lags or agrees): L(n) = T(n), a forward move or none.
#. 0 < λ < 20 ns (2^32 x 20 units): the lead is absorbed. L(n) follows the rule for a cycle without a sample, and from cycle n the absorb runs with a pending lead P(n) = λ.

An absorb reduces the advance of the value and never stops it. With A = 2 ns (2^33 units) and P the pending lead,

* a(t) = min(P(t), A) and P(t + 1) = P(t) − a(t),

so each step while an absorb runs is at least N(t − 3) − N(t − 4) − A ≥ 0.56 ns, and a lead below 20 ns is taken up in at most 10 cycles. After it, L(t) = T(t) again. The next sample is compared no earlier than cycle c + 23, so an absorb has always ended before the next comparison.

A lead of 20 ns or more in any value of F, C or a D_t whose epoch is unchanged makes the whole sample a reload. Within the clock and rate ranges of this chapter it does not arise (see Error bound), so it is a defence rather than a mode.

In cycle n the lead bus also takes every epoch E_t of the sample. Together, the copy never moves backward except in cycle n of a reload, and for D_t in cycle n of a sample whose E_t differs from the copy's.

Reloads
^^^^^^^

A sample is a reload when any of the following holds:

* it is the first sample taken since the wide reset,
* it carries the reload mark, which the first sample after every core reset does,
* its lead is 20 ns or more in some value, as above.

``o_reload`` pulses in cycle n of a reload, together with ``o_sample``.

Wide bus
^^^^^^^^

``o_time_bus`` in wide cycle t is ``o_lead_bus`` of cycle t − 12, every field, in every cycle t ≥ 12 after the wide reset. In cycles 0 to 11 it is zero. A sample therefore reaches ``o_time_bus`` in cycle c + 23.

Readiness
^^^^^^^^^

``o_ready`` is low in reset. It rises in the cycle in which a reload reaches ``o_time_bus`` (cycle c + 23 of a reload taken in cycle c), provided that the synchronized core ready level was high in every cycle from c to c + 22. It falls in the cycle after the synchronized ready level is first seen low and stays low until the next reload reaches the wide bus under the same condition. The ready level rises well before the flag for the first sample after a core reset, so that reload always finds it high.

``o_stale`` pulses in the first cycle in which the synchronized ready level is low after being high. ``o_ready`` is then low from the next cycle.

A core reset alone is seen by the wide side at most three wide cycles after the first core edge of the reset, and ``o_ready`` is low one cycle later. The first sample after the core reset is held at the edge that ends core cycle 17, so ``o_ready`` rises again at most 57.6 + 5.12 + 23 x 2.56 = 121.6 ns after the core reset ends. After a wide reset alone the first sample is taken between cycles 3 and 23, so ``o_ready`` rises at the latest in wide cycle 46. The copy is within the bound below from the cycle in which ``o_ready`` rises.

A wide port is ready when ``o_ready`` is high and its configuration hold's ``o_dst_valid`` is high.

Status pulses
^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - pulse
     - cycle in which it is high
   * - ``o_sample``
     - cycle n = c + 11 of every sample taken
   * - ``o_reload``
     - cycle n of a reload
   * - ``o_absorb``
     - cycle n of a sample that is not a reload and starts an absorb in at least one value
   * - ``o_stale``
     - first cycle in which the synchronized core ready level is low after being high

Error bound
^^^^^^^^^^^

The error of the copy is e(t) = W(t) − X(t), where W(t) is a value on ``o_time_bus`` and X(t) the same value on the core bus at fz_phc's output, each as its register holds it at the instant t. It is bounded as follows.

*Step 1, the crossing.* Let the flag toggle at core edge τ, which starts core cycle k + 3, so the core bus shows C(k + 3) = C(k) + 9.6 ns from τ (residue units aside). The wide bus first shows the sample in cycle c + 23, which starts at τ + δ + 24 T_w, and there it shows L(c + 11) = T(c + 11) = S_C + N(c + 7) − N(c), that is C(k) + 54 + 17.92 ns. The core bus, interpolated linearly between its own edges, shows C(k) + 9.6 + δ + 61.44 ns at that instant. The offset of the wide bus from the interpolated core bus is therefore

  ê = 54 + 17.92 − 9.6 − 61.44 − δ = 0.88 − δ ns,

and since 0 < δ ≤ T_w it lies in [−1.68, 0.88) ns. This range of one wide cycle is the uncertainty of the crossing, and the offset stays the same in every later cycle of the sample, apart from drift. K = 54 ns is the mean delay from the sampled core cycle to the wide bus (54.4 ns) less 0.4 ns, which centres the error of the next step.

*Step 2, the two buses' own steps.* Between its edges the wide bus holds its value while true time moves on by up to one wide step (2.56 ns), and the core bus lags its interpolation by up to one core step (3.2 ns). So at any instant e(t) lies in (ê − 2.56, ê + 3.2), which is (−4.24, 4.08) ns.

*Step 3, drift.* The copy advances at 2.56 ns a wide cycle and the core bus at 3.2 ns a core cycle, so their rates differ by at most 400 ppm. A sample's offset is used for at most 115.2 ns after τ (a period of 16 core cycles plus the 24-cycle path to the wide bus and one wide cycle of jitter), which adds at most 0.05 ns either way. Residue units, below 10^-6 ns, are included in the rounding.

*Step 4, absorbs.* While an absorb runs, the copy lies between its new target and its old course, and it moves toward the target by at least 2 ns a cycle while drift moves it by picoseconds. Its error therefore stays within the range that either of them has.

The core bus restarts at zero in the first cycle of a core reset, and ``o_ready`` falls at most four wide cycles later, so the bound cannot hold in those cycles. It is stated for every instant at which ``o_ready`` is high, except from the first core edge of a core reset to the cycle in which ``o_ready`` falls.

So, for C and for F:

  −4.29 ns < e_C(t) < 4.13 ns.

*Step 5, the rate word and a slew.* Each ordinary increment of D_t is u + x, where x = r + s is the rate word plus the slew increment (Time bases). The copy advances D_t exactly as it advances C, so e_D(t) = e_C(t) − Σ x(j), summed over the core cycles j from the sampled cycle k to the cycle before the one the core bus shows at t. At most 39 core cycles lie in that span (36 for the sample period and the path to the wide bus, three for the core side's pipeline). With R the largest magnitude of the rate word and B the largest ``slew_bound`` in force over those cycles, \|Σ x\| ≤ 39 x (R + B) units. The bound holds only while the E_t shown on the two buses are equal, because a step or set-time moves D_t on the core bus at once and on the wide bus only with the next sample. So, under the same condition and while the epochs are equal:

  −4.29 ns − 39 (R + B) x 2^-32 ns < e_D(t) < 4.13 ns + 39 (R + B) x 2^-32 ns.

At reset values (R = 0, B = 2^28, 0.0625 ns a cycle) a slew at its bound adds 2.44 ns, and a rate word of 100 ppm (about 1,374,390) adds about 12.5 ps.

*The lead of a sample.* Two samples are 16 core cycles apart on the core bus and 19 to 21 wide cycles apart on the copy, so λ = (c' − c) x 2.56 − 51.2 − Σ x over 16 cycles, which is within ±2.56 ns plus 16 (R + B) units and drift. Since R + B is below 2^32 units, every lead is below 18.6 ns, inside the 20 ns limit. For C and F the lead never exceeds 2.61 ns.

The lead bus holds the same bound against the core bus of 12 wide cycles later, because it is the wide bus 12 cycles ahead. A checker holds ``o_time_bus`` to the bound and ``o_lead_bus`` to equality with ``o_time_bus`` 12 cycles later.

Resets of the time copy
^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - reset
     - effect
   * - wide reset
     - Both buses are zero, the copy restarts as above, no sample is taken in cycles 0 to 2, and the first sample taken is a reload. ``o_ready`` is low until it reaches ``o_time_bus``.
   * - core reset
     - The copy keeps running on its last sample. The wide side sees the low ready level and drops ``o_ready``. Samples held before the reset may still be taken and applied, and the first sample after the reset carries the reload mark and is loaded outright.
   * - both
     - As a wide reset. A sample held before the core reset is never taken after the wide reset ends, because its flag change is either before cycle 3 or ignored.

FIFO
~~~~

fz_cdc_fifo passes entries of ``WIDTH`` bits from a write domain to a read domain with valid/ready handshakes on both sides. ``DEPTH`` is a power of two and at least 4. The write pointer and the read pointer are kept in Gray code and cross through fz_sync, each side's own pointer changing by one bit per transfer.

.. list-table::
   :header-rows: 1
   :widths: 24 8 12 56

   * - port
     - dir
     - domain
     - function
   * - ``i_wr_clk``, ``i_wr_rst_n``
     - in
     - write
     - write clock and reset
   * - ``i_wr_valid``, ``o_wr_ready``
     - in, out
     - write
     - an entry is accepted at a write edge with both high
   * - ``i_wr_data``
     - in
     - write
     - the entry
   * - ``i_rd_clk``, ``i_rd_rst_n``
     - in
     - read
     - read clock and reset
   * - ``o_rd_valid``, ``i_rd_ready``
     - out, in
     - read
     - the head entry leaves at a read edge with both high
   * - ``o_rd_data``
     - out
     - read
     - the head entry, held while ``o_rd_valid`` is high and ``i_rd_ready`` low

Normal operation
^^^^^^^^^^^^^^^^

Accepted entries leave in order, each exactly once. An entry accepted at write edge e is waiting at the read side from the second read edge strictly after e, and ``o_rd_valid`` is high whenever an entry is waiting. A slot freed at read edge e is known to the write side from the second write edge strictly after e. The write side counts as full when it has accepted ``DEPTH`` entries more than the reads it knows of. ``o_wr_ready`` is low exactly when the write side counts as full or is flushing. The read side counts as empty when no entry is waiting, and ``o_rd_valid`` is low exactly when it counts as empty or is flushing. Both sides see the other's pointer late, so full and empty are each reported early and never late. A full FIFO refuses an entry rather than overwrite one, and the user counts the refusal. Entries that a read reset will discard still count toward full until the write side's flush starts, because the write side learns of the read reset only through the flush.

Resets
^^^^^^

A reset of either side alone empties the FIFO on both sides by a flush. During a flush both pointers are cleared to zero, and neither side uses the other's Gray pointer while it may be changing by more than one bit. A reset does not move a side's Gray pointer by itself. Each side clears its pointer only while the other side is known to ignore it, so a half-changed Gray value is never used.

The flush is driven by the write side through a flush id of two bits, which steps through the Gray sequence 00, 01, 11, 10. The odd steps (01 and 10) are requests, and the even steps mark a request done. The read side copies every id it sees into an echo, and the write side moves the id on only when it sees its own id echoed, so at most one step is ever in flight and each synchronized value is the old or the new id. The id and the echo are not reset, because a reset that moved the id could put two steps in flight. Any start value works: the write side waits until the echo equals the id before it steps, and the read side copies the first id it sees.

A flush runs as follows:

#. The write side sends a request. It stops taking entries and ignores the read pointer.
#. The read side sees the request, stops, clears its pointer and echoes the request.
#. The write side sees the echo, clears its pointer and sends done.
#. The read side sees done, echoes it and runs again.
#. The write side sees that echo and runs again.

Two levels start a flush:

* A write reset raises a stop level at its first low edge. The read side stops as soon as it sees it. At the end of its cycle 2 the write side sends its request and drops the stop level. If a step sent before the reset is still unanswered, the write side first waits for its echo. A request from before the reset is then cleared and marked done as usual, and a new request follows, so that every flush contains a request sent after the write reset.
* A read reset raises a reset notice. The write side sends a request as soon as it sees the notice, also when it sees it at the end of a flush, and the notice falls when the read side answers a request that it has seen since its reset. The read side runs again only once it has answered a request since it last stopped, whether it stopped for its own reset or for the stop level.

While its reset is low a side's ``o_wr_ready`` or ``o_rd_valid`` is low and it takes nothing. After its reset a side acts on the handshake from its cycle 2. The figures below are for the two pairs of clocks in use, both within ±200 ppm, and count cycles from cycle 0 after the reset ends. T_wr and T_rd are the write and read periods. In silicon each crossing of the handshake can take one receiving cycle more.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - event
     - wide writes, core reads
     - core writes, wide reads
   * - write reset alone, read port
     - Entries accepted before the reset may still leave until, at the latest, the third read edge after the reset's first low edge. From then on ``o_rd_valid`` is low until entries accepted after the flush arrive.
     - as for the other pair
   * - write reset alone, write port
     - ``o_wr_ready`` low until write cycle 13 to 15, whatever the length of the reset
     - ``o_wr_ready`` low until write cycle 11 to 13
   * - read reset alone, write port
     - Entries are still accepted until, at the latest, the third write edge after the read reset's first low edge, and are then discarded. ``o_wr_ready`` is then low until at most 38.5 ns after the read reset ends.
     - as for the other pair, with ``o_wr_ready`` low until at most 40.4 ns after the read reset ends
   * - read reset alone, read port
     - ``o_rd_valid`` low until entries accepted after the flush arrive. The read side's own flush ends in read cycle 7 to 10.
     - as for the other pair, the read side's flush ending in read cycle 8 to 12
   * - both resets, or a reset while a flush runs
     - The flush ends no later than 12 T_wr + 12 T_rd (69.2 ns) after the later reset ends. This allows four steps of the id, each a round trip of at most 3 T_wr + 3 T_rd: one still open when the reset ends, and at most three after it.
     - as for the other pair

No entry accepted before a reset of either side is read after the flush that the reset starts. An entry accepted after the write side's flush has ended is never lost to that flush. Entries still in the FIFO, or accepted before the write side has seen a read reset, are discarded.

Held register
~~~~~~~~~~~~~

fz_cdc_hold passes a value of ``WIDTH`` bits that changes rarely, such as a wide port's configuration or its peer link delay, from a source domain to a destination domain. The destination takes each value whole, never a mix of an old and a new value.

.. list-table::
   :header-rows: 1
   :widths: 24 8 14 54

   * - port
     - dir
     - domain
     - function
   * - ``i_src_clk``, ``i_src_rst_n``
     - in
     - source
     - source clock and reset
   * - ``i_src_data``
     - in
     - source
     - the value to pass
   * - ``i_dst_clk``, ``i_dst_rst_n``
     - in
     - destination
     - destination clock and reset
   * - ``o_dst_data``
     - out
     - destination
     - the latest value taken, ``RESET_VALUE`` after a destination reset until the first value
   * - ``o_dst_valid``
     - out
     - destination
     - a value has crossed since the later of the two resets
   * - ``o_dst_update``
     - out
     - destination
     - pulse in the first cycle in which ``o_dst_data`` shows a changed value or ``o_dst_valid`` rises

The source sends continuously. It registers ``i_src_data`` in a held register and toggles a request, and starts the next transfer as soon as it sees the destination's acknowledge of the last one. The destination takes the held register at each change of the synchronized request and returns the request's value as its acknowledge. The held register changes only when a transfer starts, which is after the destination has taken the previous one, so every value taken is one that the source held. ``o_dst_update`` pulses only when a transfer brings a different value or is the first valid one, so a steady source gives no pulses.

After a change of ``i_src_data`` at source edge e, ``o_dst_data`` shows the new value, or a later value of ``i_src_data``, at most 6 T_dst + 3 T_src after e: up to one round trip for a transfer that had just started without it, and the transfer that carries it. A value that is replaced before a transfer starts is never shown. That is 24.96 ns from the core to the wide domain, so the value shows by the 10th wide edge after e, and 26.88 ns from the wide to the core domain, by the 9th core edge after e. A port that takes its configuration at a frame's start therefore uses a register written in core cycle a from the wide cycle that starts about 25 ns after the write's core edge at the latest.

Each transfer carries a live bit. After a source reset the source waits three source cycles, until its synchronized acknowledge is usable, and sends one transfer with the live bit clear before it sends live ones. That transfer is acknowledged like any other, so the destination cannot miss it, and it clears ``o_dst_valid`` without changing ``o_dst_data``. A transfer taken with the live bit set sets ``o_dst_valid``.

After a destination reset ``o_dst_data`` is ``RESET_VALUE`` and ``o_dst_valid`` low. In cycles 0 to 2 nothing is taken, and in cycle 2 the destination sets its acknowledge to the synchronized request, so a request that changed before the reset ended is not taken with a held register that may be changing. The next transfer is then taken at its first real change.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - reset
     - effect at the destination
   * - source reset alone
     - ``o_dst_valid`` falls when the transfer with the live bit clear is taken, and rises with the first live transfer after it. ``o_dst_data`` keeps its value until then, except that a transfer that the source started before its reset may still be taken and shown. The destination may also take the last value it took once more before the cleared transfer, which leaves both outputs unchanged. With the source reset ending at the edge that starts source cycle 0, ``o_dst_valid`` falls at most 6 T_dst + 3 T_src after that edge, and the first live value shows at most 9 T_dst + 6 T_src after it (42.24 ns from the core to the wide domain, 44.16 ns from the wide to the core domain). A change of ``i_src_data`` shows by the later of this time and the bound above.
   * - destination reset alone
     - ``o_dst_data`` is ``RESET_VALUE`` and ``o_dst_valid`` low from cycle 0 until the first transfer taken after cycle 2, at most 6 T_dst + 3 T_src after cycle 3 begins.
   * - both
     - As the later of the two, with ``o_dst_valid`` rising only with a live transfer sent after the source reset.

Signals that cross
~~~~~~~~~~~~~~~~~~

Only the following signals pass between the core and the wide domain, each through the wrapper named. No other logic of the block may sample a signal of the other domain.

.. list-table::
   :header-rows: 1
   :widths: 30 14 22 34

   * - signal
     - direction
     - wrapper
     - note
   * - time sample held value (F, C, D0 to D3 with K added, E0 to E3, reload mark, valid)
     - core to wide
     - fz_wide_time's sample
     - complete at the flag's edge and unchanged for 14 core cycles after it
   * - time sample flag
     - core to wide
     - fz_sync, inside fz_wide_time
     - toggles once every 16 core cycles
   * - core ready level
     - core to wide
     - fz_sync, inside fz_wide_time
     - low for at least 17 core cycles at every core reset
   * - FIFO write pointer, Gray
     - write to read
     - fz_sync, inside fz_cdc_fifo
     - one bit changes at a time
   * - FIFO read pointer, Gray
     - read to write
     - fz_sync, inside fz_cdc_fifo
     - one bit changes at a time
   * - FIFO flush id, Gray
     - write to read
     - fz_sync, inside fz_cdc_fifo
     - one bit changes at a time, and only once the read side has echoed the last id
   * - FIFO stop level
     - write to read
     - fz_sync, inside fz_cdc_fifo
     - level, high from a write reset until the next request
   * - FIFO flush echo, Gray
     - read to write
     - fz_sync, inside fz_cdc_fifo
     - one bit changes at a time
   * - FIFO read reset notice
     - read to write
     - fz_sync, inside fz_cdc_fifo
     - level
   * - FIFO storage
     - write to read
     - fz_cdc_fifo
     - read only at slots that the write pointer has passed
   * - hold request toggle
     - source to destination
     - fz_sync, inside fz_cdc_hold
     - toggles once per transfer
   * - hold acknowledge toggle
     - destination to source
     - fz_sync, inside fz_cdc_hold
     - toggles once per transfer
   * - hold held register and live bit
     - source to destination
     - fz_cdc_hold
     - unchanged from the request's toggle until the acknowledge returns
   * - store inserts and per-frame counter events of each wide RX shim and each wide TX shim
     - wide to core
     - fz_cdc_fifo, one per shim
     - a wide reset flushes them, so nothing from before it reaches the store or a counter
   * - configuration of each wide port (enables, context roles, latencies, asymmetry, domain map, drain state)
     - core to wide
     - fz_cdc_hold, one per port
     - taken by the shims at a frame's start
   * - peer link delay of each wide port
     - core to wide
     - fz_cdc_hold, one per port
     -
   * - core time bus
     - core to wide
     - fz_wide_time
     - as its sample above
   * - wide domain ready (``o_ready``) for the status register
     - wide to core
     - fz_sync
     - level

The layout constraints declare the two clocks asynchronous. The held values (the time sample, each fz_cdc_hold register) and the FIFO storage are bounded by a maximum delay of one wide period (2.56 ns) from their source registers to the first register of the other domain, and each Gray pointer by a maximum delay of one period of the faster clock, so that no bit of a pointer arrives a cycle later than another. Each exception carries this reason in the constraint file.
