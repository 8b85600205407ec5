Pulse per second
----------------

The pulse-per-second unit (fz_pps) drives one 1PPS output per domain time base and timestamps the 1PPS input and the two event inputs. The inputs are asynchronous. They pass the synchronizer, a glitch filter and, for the 1PPS input, a window around the expected edge. An accepted rising edge is timestamped in all four time bases and reported to software. Where a time base takes its time from the 1PPS input, the edge also becomes a measurement for the servo.

1PPS outputs
~~~~~~~~~~~~

Output i follows time base i on the time bus. With c the compensation (``tb[i].pps_compensation``, ns, values of 10^9 or more taken as 999,999,999), the threshold is h = 10^9 − c for c > 0 and h = 0 for c = 0. A crossing of time base i happens in bus cycle n when, with D_i(n) = (s, ns, frac) and D_i(n − 1) = (s', ns', frac'):

* s = s' and ns' < h ≤ ns,
* s = s' + 1 (modulo 2^48) and (ns' < h or ns ≥ h), or
* s > s' + 1, a forward jump of two seconds or more.

So the pulse starts when the time base first reaches each second boundary less c, and with c = 0 it starts on the change of second. Only a forward move of the time base crosses a threshold, and one move starts at most one pulse:

* In ordinary cycles the time base advances by 2.2 to 4.2 ns, so it crosses each threshold exactly once. A rate change or a slew only changes when that happens.
* A forward step or set-time that passes one or more thresholds starts one pulse, in the cycle after the bus shows the new time.
* A backward step or set-time starts no pulse, even across a second boundary. A threshold that the time base passes again after it starts another pulse when it is reached, because the time base then shows that second boundary again.

The pulse starts in cycle n + 1, where n is the first bus cycle at or past the threshold, so D_i(n − 1) < (k, h) ≤ D_i(n) for the second k. In the cycle in which ``o_pps[i]`` rises, the time base therefore reads between one and two increments past the threshold, more than 2.2 ns and at most 8.4 ns (3.2 ns to 6.4 ns at the nominal rate), unless a step or set-time made the crossing.

``o_pps[i]`` is high from cycle n + 1 for W = max(``tb[i].pps_width``, 1) cycles, where W is the width configured in cycle n − 1. A crossing while the pulse is high starts the W cycles again from the cycle after it. While ``tb[i].pps_enable`` is clear the output is low, and a pulse in progress ends at once. The pulse leaves one cycle after the bus shows the crossing, so the compensation should cover this cycle (3.2 ns) and the delay of the board.

Inputs
~~~~~~

``i_pps`` and ``i_event[1:0]`` pass the synchronizer, two flip-flops per input. A level that a pin holds at the clock edge that ends cycle m is shown by the synchronized input in cycle m + 2, or in cycle m + 3 when the first flip-flop resolves late. A testbench that changes a pin at a clock edge, so that the level holds through cycle m, therefore sees it synchronized in cycle m + 2. The glitch filter of each input holds an accepted level, zero after reset. When the synchronized input differs from the accepted level in F = max(``pps_filter``, 1) consecutive cycles, the accepted level takes the new value. A change that lasts fewer than F cycles is ignored. The 1PPS input is ignored while ``pps_in_enable`` is clear and event input j while ``event_enable[j]`` is clear, and their filters are held at level zero.

A rising edge of the accepted level is an edge of the input. Its time is the bus time of the first of the F cycles, the cycle in which the synchronized input first showed the new level, so the filter delay does not enter the timestamp.

Timestamps
~~~~~~~~~~

With k the cycle in which the synchronized input first shows the new level, the timestamp of the edge in time base i is

  t_i = trunc(D_i(k)) − d,    d = 314,573 + ``pps_in_delay``,

where trunc keeps D_i(k) to 2^-16 ns (the stored-timestamp format {48-bit seconds, 30-bit nanoseconds, 16-bit fraction}) and d is in units of 2^-16 ns. ``pps_in_delay`` (32 bits, units of 2^-16 ns) covers the board and the die. Besides the board's delay it must include the delay on the die from the pin to the first flip-flop of the synchronizer. The layout bounds that delay at 100 ps, and in the block as laid out it is 42.5 ps to 46.6 ps at the slow corner and 23.6 ps to 26.0 ps at the fast corner, depending on the pin (``make pnr``, Implementation, Layout). The clock reaches that flip-flop 405 ps (earliest, fast corner) to 702 ps (latest, slow corner) after ``i_clk``. How this differs from the clock's arrival at the time unit's registers is not reported, so it is not part of these figures. The subtraction borrows from nanoseconds into seconds, so the result is normalized, and seconds wrap at 2^48. The step epoch of each time base in cycle k is kept with the timestamp.

The constant 314,573 is 4.8 ns rounded to the nearest unit, the mean delay of the synchronizer. A pin edge that falls a time u into cycle m (0 ≤ u < 3.2 ns) is shown in cycle k = m + 2, which starts 6.4 ns − u after the edge at the nominal rate, so the delay lies between 3.2 ns and 6.4 ns. Removing its mean centres the error: t_i is the time base at the instant of the edge plus 1.6 ns − u, which lies between −1.6 ns and +1.6 ns. To this come the departure of the increments of cycles m and m + 1 from 6.4 ns (their rate word and slew, about 10^-3 ns at 150 ppm without a slew), the truncation to 2^-16 ns and the rounding of the constant (3 x 10^-6 ns). When the first flip-flop resolves late, k = m + 3 and t_i is 3.2 ns later still.

Expected-second window
~~~~~~~~~~~~~~~~~~~~~~

For the 1PPS input with w = ``pps_window`` (ns, below 10^9) not zero, the unit keeps the time of the last accepted edge as the low 32 bits of C in that cycle, and a flag that an edge is expected. An edge is accepted when no edge is expected, or when its distance from the last accepted edge, taken on the low 32 bits of C modulo 2^32, lies between 10^9 − w and 10^9 + w inclusive. Otherwise it is rejected and counted on ``o_pps_rejected``. Accepting an edge sets the flag. The flag is cleared after reset and while the input is disabled. It is also cleared from cycle n + 5 on, where n is the first cycle in which C(n) less the last accepted edge's count, modulo 2^32, exceeds 10^9 + w. So after a missing pulse the next edge is accepted. An edge is judged F + 3 cycles after its cycle k, so with F ≥ 2 an edge later than 10^9 + w finds the flag already cleared and is accepted as the first after a gap. With w = 0 every edge is accepted and the flag plays no part. Event inputs have no window. The distance is measured on the count, which runs on the local oscillator, so w must exceed the oscillator's error over one second. The default of 100 µs covers 100 ppm.

Reports
~~~~~~~

Every accepted edge is reported on ``o_input_ts`` with its source (0 for 1PPS, 1 and 2 for events 0 and 1) and its timestamps in the four time bases. Each input has one report register. An accepted edge that finds its input's register full, even if it is read in the same cycle, is dropped and counted (``o_pps_rejected`` for the 1PPS input, ``o_event_rejected`` for the events). When several registers are full, the lowest source goes first.

An accepted 1PPS edge also becomes a servo measurement for every time base i with ``tb[i].source_pps`` set. With t the edge's timestamp in time base i, the offset θ (2^-16 ns) is t's nanoseconds and fraction taken as ns x 2^16 + frac when ns < 5 x 10^8, and (ns − 10^9) x 2^16 + frac otherwise, so θ is the distance to the nearest second, positive when the time base is ahead of the 1PPS input (its second began before the edge). The servo then slows it. The measurement (fz_meas_t, units of 2^-17 ns) has ``tb`` i, ``kind`` PPS, ``epoch`` the epoch kept with t, ``saturated`` 0, ``master_to_slave`` 2θ, ``slave_to_master`` −2θ, ``delay`` 0 and ``offset`` 2θ. Each time base has one measurement register, which a newer edge overwrites. Waiting measurements are offered in order of time base. The settings that the servo needs for this source, and the bound to which it then holds the time base at the edges, are given in the Servo chapter (1PPS source).

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - pulse
     - counts
   * - ``o_pps_rejected``
     - 1PPS edges outside the window, and accepted 1PPS edges dropped because the report register was full
   * - ``o_event_rejected``
     - accepted event edges dropped because the report register was full. When both events drop in the same cycle the pulse counts one.

Configuration
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 10 14 50

   * - field
     - bits
     - default
     - meaning
   * - ``tb[i].pps_enable``
     - 1
     - 0
     - enables output i
   * - ``tb[i].pps_compensation``
     - 30
     - 0
     - ns before the second boundary
   * - ``tb[i].pps_width``
     - 32
     - 31,250,000
     - pulse width in cycles (100 ms)
   * - ``pps_in_enable``
     - 1
     - 0
     - enables the 1PPS input
   * - ``event_enable``
     - 2
     - 0
     - enables the event inputs
   * - ``pps_filter``
     - 8
     - 4
     - stable cycles needed by the glitch filter
   * - ``pps_window``
     - 30
     - 100,000
     - half-width of the expected-second window, ns. 0 turns the window off.
   * - ``pps_in_delay``
     - 32
     - 0
     - input delay of the board and the die, 2^-16 ns
