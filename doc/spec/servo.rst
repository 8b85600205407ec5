Servo
-----

The servo (fz_servo) steers the four domain time bases from measurements. One datapath serves all four, and each time base keeps its state in registers: the window minima, the integrator, the lock and holdover status, the holdover count and the slew guard. For every measurement the servo checks the step epoch, applies an outlier gate against the window minimum, updates the minima of each direction, forms the offset estimate and then either steps, slews or runs a fixed-point PI filter that sets the rate word. Every value below is an integer, and every operation is stated with its rounding and saturation, so that a double-precision model of the same loop can follow it.

Measurements
~~~~~~~~~~~~

A time base's source is either one slave context (``tb[i].source_pps`` clear) or the 1PPS input (set). The servo takes measurements for time base i from the exchange unit (``i_meas``) when ``source_pps`` is clear and from the 1PPS unit (``i_pps_meas``) when it is set. A measurement from the other source, or for a time base whose ``servo_enable`` is clear, is taken and dropped without effect. When both inputs are valid, the 1PPS measurement is taken first.

The servo uses two fields of a measurement, ``master_to_slave`` and ``slave_to_master``, both in units of 2^-17 ns. For an exchange they are the two one-way terms, each of which includes the offset with opposite signs. A 1PPS measurement carries the offset θ of the time base at the 1PPS edge as ``master_to_slave = θ`` and ``slave_to_master = −θ``. Each field is limited to the 48-bit signed range: a value below −(2^47 − 1) becomes −(2^47 − 1) and a value above 2^47 − 1 becomes 2^47 − 1. These limited values are a and b below. The ``saturated`` flag has no further effect.

The datapath takes one measurement at a time and holds ``o_meas_ready`` and ``o_pps_meas_ready`` low while it works. A measurement takes at most 20 cycles. One that leads to a command then waits for the answer from the time unit and 12 more cycles, so that the command has reached the time bus before the next measurement is checked. This is far inside the 4,096 cycles between exchanges of one time base, and the exchange unit queues up to 16 measurements. The datapath is idle again in the 13th cycle after the answer, which for a measurement handed over in cycle t (see Epoch check) is t + 26 after a step or slew and t + 34 after a rate command. A measurement that waits is taken in that cycle, unless a holdover request or a 1PPS measurement goes first.

Epoch check
~~~~~~~~~~~

A measurement is handed over in cycle t, the cycle in which its valid and ready are both high, and the datapath checks it in cycle t + 1. A measurement that is dropped for its source, for ``servo_enable`` (see Measurements) or for a running slew guard (see Slew guard) is not counted. Any other is discarded and counted on ``o_epoch_discard`` when:

* its ``epoch`` differs from E_i(t + 1), the time base's epoch on the time bus in the cycle of the check,
* ``i_phase_change`` for its time base is asserted in any cycle from t − 11 to t + 1, because the time unit shows the new epoch of a step, set-time or slew on the bus only ten cycles after the pulse, or
* ``i_phase_change`` for its time base is asserted while the measurement is still in the datapath, from t + 2 to t + 4 when the gate rejects it, to t + 10 when the decision is a step, a slew or no command, and to t + 18 when it is a rate command. No command results from it.

A measurement discarded at the check, or by a phase change in cycles t + 2 to t + 5, has no effect. One discarded by a phase change from t + 6 on has already been accepted in cycle t + 5, so it has ended holdover and restarted the holdover count (see Holdover), and the phase change clears the window it entered. The epoch on the bus changes only ten cycles after a phase change, so E_i(t + 1) differs from E_i(t) only when the second condition holds. A log of E_i(t) therefore decides the check as well as E_i(t + 1).

Timeline
^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - cycle
     - step of a measurement handed over in cycle t
   * - t + 1
     - source, enable and epoch check
   * - t + 4
     - gate decision. A rejected measurement leaves the datapath.
   * - t + 5
     - window update of an accepted measurement
   * - t + 10
     - decision. With no command the measurement leaves the datapath.
   * - t + 12
     - step or slew command on ``o_cmd``
   * - t + 20
     - rate command on ``o_cmd``

Window
~~~~~~

The window of W exchanges (``window``, 7 bits) is kept as four sub-windows of S = floor(W / 4) accepted measurements each, with S = 1 when W is below 4. For each direction the time base holds the minimum of the sub-window being filled, with a count of its measurements, and the minima of the three sub-windows completed before it, newest first. Each of the eight minima has a valid bit. The window minimum of a direction is the least of its valid minima, and it is defined only when at least one is valid. Once three sub-windows have been completed, the window therefore covers the last 3S to 4S − 1 accepted measurements.

An accepted measurement lowers the minima of the sub-window being filled to min(current, a) and min(current, b), or sets them to a and b if they were empty, and its count goes up by one. When the count reaches S, the three completed minima move one place older, the oldest is dropped, the filled sub-window becomes the newest completed one, and an empty sub-window starts.

The window is cleared (all valid bits, the count, the reject count and the count n of accepted measurements) when:

* ``i_phase_change`` is asserted for the time base (every step, set-time or slew, from software or the servo),
* the servo itself issues a step or slew for it,
* the time base enters holdover,
* W consecutive measurements have been rejected by the gate.

Gate
~~~~

With the window minima (ma, mb) defined and ``gate`` (ns) not zero, a measurement is rejected when a − ma > gate x 2^17 or b − mb > gate x 2^17. The comparison is exact. Only the upper side is gated, because a delay below the minimum lowers the minimum, which is what the filter needs, while outliers add delay. A rejected measurement changes nothing except the reject count, which is cleared by the next accepted measurement. When the reject count reaches W the window is cleared, so a lasting change of the path delay is followed. With no window minimum or with ``gate`` zero every measurement is accepted.

Offset estimate and decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After an accepted measurement updates the window, with ma and mb now the window minima,

  θ = floor((ma − mb) / 2)    (2^-17 ns, positive when the time base is ahead of its master)

and n, the number of accepted measurements since the last clear, goes up by one, saturating at 127. While n < S, no command is issued. Otherwise, with \|θ\| compared exactly against each threshold times 2^17:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - condition
     - action
   * - ``step_threshold`` ≠ 0 and \|θ\| ≥ ``step_threshold`` x 2^17
     - step by −θ, limited to a magnitude of (10^9 − 1) x 2^17. The step value has ``neg`` set when θ > 0, ``sec`` 0, ``ns`` = floor(m / 2^17) and ``frac`` = (m mod 2^17) x 2^15, where m is the limited magnitude. The window is cleared, the lock is lost and ``o_status.stepped`` pulses for one cycle.
   * - otherwise ``slew_threshold`` ≠ 0, ``tb[i].slew_bound`` ≠ 0, and either the time base is fresh or \|θ\| ≥ ``slew_threshold`` x 2^17
     - slew by −θ x 2^15 (2^-32 ns). The window is cleared and the lock is lost. When the time unit answers the command as done, the time base stops being fresh and its slew guard is loaded (see Slew guard).
   * - otherwise
     - PI filter, then a rate command

A larger offset than 10^9 − 1 ns is removed by several steps, each after the window has filled to S again.

A time base is fresh after reset and after every window clear, and it stops being fresh with the done answer to its own slew and with a PI update. So the first decision after a clear removes what is left of the offset by a slew, whatever its size, and the PI filter sees only the residual error. This matters because the filter turns a phase error into an excursion of the integrator, which then takes several loop time constants to unwind (see Loop dynamics). The phase change that the servo's own slew causes arrives with the done answer and does not make the time base fresh again. A dropped slew leaves it fresh.

Slew guard
~~~~~~~~~~

Measurements taken while a slew is still moving the time base would enter the window with part of the slew in them, so the servo holds them off. This applies to every slew of the time base, the servo's own and those that software writes through the time-base commands. The guard of a time base is a count in units of 2^-32 ns, zero after reset. When the time unit answers a slew of time base i as done, the guard is loaded with

  G = \|A\| + B x 2^(L + 1),

where A is the slew amount in units of 2^-32 ns, B is ``tb[i].slew_bound`` and L the limited ``interval_log2``, so that it covers the slew at the bound and two Sync intervals after it, during which an exchange can still hold a timestamp from before the slew ended. The load replaces a guard that is still running. The two sources are answered and loaded as follows:

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - source
     - answer and A
     - guard
   * - slew of the servo
     - ``i_cmd_done`` in cycle d, the cycle after the servo presented the command. A = −θ x 2^15, with B and L as the servo read them for the measurement. A servo slew that the time unit drops loads nothing.
     - G in cycle d + 1
   * - software command with the slew bit set for time base i, alone or with set_time, step or rate
     - ``o_sw_slew_done[i]`` of the time unit in cycle d, the cycle after the command register presented the command, which is also the cycle of its ``o_phase_change[i]`` pulse (see Time bases, Commands). A is the ``slew_value`` of the time base's shadow registers, and B and L are the values in the time base's configuration in cycle d − 1.
     - G in cycle d + 2. In cycle d + 1 the guard still runs down from its previous value.

The sum for a software slew is formed in two 32-bit pieces over cycles d and d + 1, which is why it is loaded a cycle later. When a servo slew and a software slew of the same time base would load the guard in the same cycle, the servo's load takes effect, because the servo's command reached the time unit after the software's. A software slew of amount zero loads the guard with B x 2^(L + 1), so it holds off measurements like any other slew, and with B also zero it clears the guard. Software set-time, step and rate commands without the slew bit do not load the guard.

In every cycle after a load the guard decreases by B and becomes zero once B covers what is left. A change of ``slew_bound`` reaches the guard one cycle after it reaches the time base's configuration. With B constant and the guard loaded with G in cycle e, the guard in cycle e + j is max(0, G − j x B). A measurement checked in a cycle in which its time base's guard is not zero is dropped without effect and is not counted, like one for a disabled servo. The holdover count is held at zero while the guard runs.

PI filter
~~~~~~~~~

The gains are per exchange and the Sync interval is taken as 2^L cycles, L = ``interval_log2`` limited to the range 8 to 31. With kp = ``kp`` (units of 2^-16) and ki = ``ki`` (units of 2^-24), all quantities integers, and I the time base's integrator in units of 2^-32 of a rate-word step (signed 64 bits, zero after reset):

#. e = θ limited to the signed 32-bit range.
#. p = kp x e, then P = p x 2^(31 − L) limited to the signed 64-bit range.
#. q = ki x e, then Q = q x 2^(23 − L) for L ≤ 23, and Q = floor(q / 2^(L − 23)) for L > 23.
#. I = I + Q, limited to the signed 64-bit range.
#. y = P + I, limited to the signed 64-bit range.
#. The rate word is floor(−y / 2^32), limited to the signed 32-bit range, and is sent as a rate command.

So a time base that is ahead (θ > 0) is slowed. In real terms the filter applies a rate correction of −(kp x e + Σ ki x e) nanoseconds per exchange, with e in nanoseconds, spread over the 2^L cycles of the interval. The integrator keeps its value through steps, slews, holdover and changes of the gains. A PI update takes effect in cycle t + 19, the cycle before its rate command is presented: the integrator and the lock count take their new values then, even if the time unit drops the command. The filter takes kp and ki as the time base's configuration holds them in cycle t + 10, the cycle of the decision.

Loop dynamics
~~~~~~~~~~~~~

With kp' = kp / 2^16 and ki' = ki / 2^24, the PI filter acting on a time error θ_k (ns) at exchange k gives

  θ_(k+1) = θ_k − kp' x θ_k − I_k,    I_k = I_(k−1) + ki' x θ_k,

whose characteristic equation is z^2 − (2 − kp' − ki') z + (1 − kp') = 0. With ki' near kp'^2 / 2 the two roots are complex with magnitude sqrt(1 − kp'), so the loop time constant is

  τ = 2 / kp' = 2^17 / kp exchanges,

57 exchanges (0.75 ms at 2^12 cycles per exchange) with the defaults. The window estimate lags a moving offset by about half of its span, which lowers the damping below the value that kp' and ki' alone give. This is why the configuration keeps kp' x W at most 1.3. A phase error handed to the filter decays with τ and first overshoots, so a step of a few hundred nanoseconds would stay outside ±16 ns for several τ. That is why the first decision after every window clear slews. After a clear, the time error is back within the error of the estimate no later than S + ceil(\|θ\| / (B x 2^L)) + 1 exchanges after the clear: S measurements form the estimate, and the slew then takes ceil(\|θ\| / (B x 2^L)) intervals. For a software step of 700 ns at the defaults that is 12 exchanges, well inside τ. The error of an estimate from S measurements is a few nanoseconds at the defaults but can reach a few tens of nanoseconds when the delay variation of the S exchanges is unusually one-sided, and the PI filter then removes the remainder with its time constant. The slew guard and the next S measurements follow before the next PI update, during which the rate word stays as it was.

Lock
~~~~

Each time base keeps a lock count. A PI update with \|θ\| ≤ ``lock_threshold`` x 2^17 adds one to it, and the update that brings it to 8 sets ``locked``. A PI update above the threshold sets the count to zero and clears ``locked``. Every window clear (see Window) also sets the count to zero and clears ``locked``, so the count restarts at each clear and the lock then needs 8 more consecutive updates within the threshold. A measurement discarded in flight (see Epoch check) is no update. A phase change in cycle t + 19 clears the count after the update, so the rate command still goes out with the lock count at zero.

Holdover
~~~~~~~~

Each time base keeps a holdover count of cycles. The count is zero in cycle t + 6 when a measurement handed over in cycle t is accepted, and zero in every cycle up to and including the one in which the first rate command since reset for the time base is presented. It is also zero in every cycle that follows one in which ``servo_enable`` is clear, the time base is in holdover or its slew guard is not zero. In every other cycle it goes up by one. So with T = ``holdover_timeout`` not zero, the time base requests holdover in cycle t + 6 + T, where t is the cycle in which its last accepted measurement was handed over, or in cycle c + T if that is later, where c is the cycle of its first rate command. A value of zero turns holdover off.

The request is served in the first cycle from then on in which the datapath is idle, the lowest-numbered time base first, and no measurement is taken in that cycle. Its rate command is presented three cycles later. The datapath is idle again 17 cycles after the cycle in which it served the request. So every measurement handed over in or after the cycle of the request finds the time base in holdover. A measurement handed over before it and accepted restarts the count, which withdraws the request, and one that is rejected or discarded does not. On entry the window is cleared, the lock is lost, ``holdover`` is set, and a rate command sets the rate word to floor(−I / 2^32) limited to the signed 32-bit range, the integrator alone. The time base then runs at its last frequency estimate.

Holdover ends with the window update (cycle t + 5) of the next accepted measurement, which is then processed as usual. ``holdover`` is shown in TB_STATUS, and its rise sets the time base's HOLDOVER interrupt bit (see Registers).

Commands and status
~~~~~~~~~~~~~~~~~~~

Each command is presented on ``o_cmd`` with ``valid`` for one cycle and carries one of step, slew or rate. The servo waits for ``i_cmd_done`` or ``i_cmd_dropped``. A dropped command (software wrote a command for the same time base in that cycle) is not repeated. The state updates of the measurement stand, and the next measurement starts again from the window, which the software command has cleared if it was a phase change.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - status (``o_status``)
     - meaning
   * - ``locked[i]``
     - level, lock as defined above
   * - ``holdover[i]``
     - level, time base i is in holdover
   * - ``stepped[i]``
     - one-cycle pulse in the cycle ``i_cmd_done`` answers a step of the servo for time base i
   * - ``o_epoch_discard``
     - one-cycle pulse per discarded measurement (see Epoch check)

Configuration
~~~~~~~~~~~~~

The fields are per time base (``tb[i].servo``). The defaults place the loop in the range that meets the servo target of the requirements (Sync every 4,096 cycles, master at +40 ppm, 200 µs initial offset, 5 µs link, exponential delay variation of mean 100 ns per direction, 5% outliers of 50 µs): a window of 16 to 64 exchanges, kp x W at most 1.3, ki near kp^2 / 2, and a loop time constant 2 / kp of 25 to 65 exchanges.

.. list-table::
   :header-rows: 1
   :widths: 22 10 14 54

   * - field
     - bits
     - default
     - meaning
   * - ``window``
     - 7
     - 32
     - W, exchanges in the window, in four sub-windows of floor(W / 4)
   * - ``interval_log2``
     - 5
     - 12
     - L, Sync interval of 2^L cycles, limited to 8 to 31
   * - ``kp``
     - 16
     - 2294
     - proportional gain per exchange, units of 2^-16 (0.035)
   * - ``ki``
     - 16
     - 10276
     - integral gain per exchange, units of 2^-24 (6.125 x 10^-4, kp^2 / 2)
   * - ``gate``
     - 32
     - 1000
     - gate above the window minimum, ns. 0 turns the gate off.
   * - ``step_threshold``
     - 32
     - 5000
     - ns. 0 turns stepping off.
   * - ``slew_threshold``
     - 32
     - 1000
     - ns. 0 turns slewing off.
   * - ``lock_threshold``
     - 16
     - 50
     - ns
   * - ``holdover_timeout``
     - 32
     - 65536
     - cycles without an accepted measurement. 0 turns holdover off.

With these defaults the slew bound of the time unit (``tb[i].slew_bound``) should be at least 2^28 (0.0625 ns per cycle), so that a slew of up to 5 µs ends within 20 exchanges.

1PPS source
~~~~~~~~~~~

With ``source_pps`` set, the servo takes one measurement per accepted 1PPS edge, one every 312,500,000 cycles. L = 28 is the nearest setting, and the gains then act 1.16 times as strongly as for an exact interval. Each reading is the time error at the edge plus the quantization error of the synchronizer, which lies between −1.6 ns and +1.6 ns because the timestamp removes the mean delay of the synchronizer (see Pulse per second, Timestamps). Because a = 2θ and b = −2θ, the window minima are the lowest and the highest reading, and the estimate is their midpoint. The loop drives that midpoint to zero, which leaves the time error at the edges between −1.6 ns and +1.6 ns. When the oscillator error moves the edge slowly through the cycle, a reading jumps by 3.2 ns each time the edge crosses a clock edge, and the loop answers the jump with an excursion of the time error. The slower the crossing, the larger the excursion, up to about 1 ns on either side. The model sweep of ``make pps-servo-model`` (oscillator errors from ±0.001 to ±1,000 ppb, four initial phases, 4,000 s each, the last 2,000 s judged) reaches −2.62 ns and +2.51 ns. The bound for a time base steered from the 1PPS input is taken as −2.7 ns to +2.7 ns at every edge once the loop has settled, for an edge source without jitter, a constant oscillator frequency and a ``pps_in_delay`` equal to the delay of the board and the die (Pulse per second, Timestamps). Jitter of the source adds the midpoint error of its readings over the window.

The defaults are set for exchanges every 4,096 cycles and do not suit this source. With them an oscillator error of about 1 ppm already carries the time base past the step threshold within one sub-window, so every decision steps and the integrator never learns the frequency, and the holdover timeout of 65,536 cycles expires between edges. A 1PPS source needs these settings:

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - field
     - value
     - reason
   * - ``interval_log2``
     - 28
     - 2^28 cycles is the nearest power of two to one second
   * - ``window``
     - 4
     - S = 1, so every edge is a decision and the window spans 3 to 4 s
   * - ``kp``
     - 32,768
     - 0.5 per exchange
   * - ``ki``
     - 65,535
     - the largest, about 2^-8 per exchange
   * - ``gate``
     - 0
     - the expected-second window of the 1PPS unit already removes outlying edges
   * - ``step_threshold``
     - 0, or above the slew threshold
     - for an oscillator error y, so that the drift of one second is never stepped
   * - ``slew_threshold``
     - 2.5 x \|y\| x 10^9 ns or more, not 0
     - only the first decision after a clear slews
   * - ``holdover_timeout``
     - 10^9 or more
     - at least three seconds without an edge

The slew guard of the first slew after a clear lasts about 2^29 cycles (see Slew guard), so the edge after that slew is dropped and the first PI decision sees two seconds of drift. A slew threshold below 2 x \|y\| x 10^9 ns therefore makes every second edge slew again, which clears the window each time, and the integrator never runs. The factor 2.5 leaves room for the filter's transient. With a large oscillator error the transient can still cross the threshold a few times, and each crossing is a slew that clears the window and restarts the lock count (in the model, 2 to 98 slews and settling between 1,440 and 1,860 s at 40 ppm, for slew thresholds from 100 µs to 4 ms).

ki cannot exceed about 2^-8 per exchange, so the integrator learns a frequency error with a time constant of about kp' / ki' = 128 exchanges (see Loop dynamics). The time base takes of the order of 1,000 s to settle from an error of 1 ppm, and 2,000 s from 40 ppm.

Double-precision model
~~~~~~~~~~~~~~~~~~~~~~

A model that follows this chapter in double precision, fed with the measurements that the servo took, reproduces every decision, every step and slew value and the integrator exactly, and the rate words to within a rounding bound. The argument is as follows. Every input is an integer below 2^48 in magnitude. The window, the gate, θ and the thresholds are comparisons and differences of such integers, which double precision holds exactly, so the decisions and the step and slew values agree bit for bit. In the PI filter, p and q are products below 2^47 in magnitude and are exact. P is exact before it is limited. For L ≤ 23, Q is exact and the integrator is a sum of integers. A double holds an integer exactly up to 2^53, so the model is exact while \|I\| stays below 2^53, which is a rate word of 2^21 (about 150 ppm). Beyond that each addition rounds by at most half a unit in the last place, 2^-22 of a rate-word step for \|I\| < 2^63, so after k updates the model's integrator is within k x 2^-22 of the servo's. For L > 23 the servo rounds Q down in every update, by less than one unit of 2^-32 of a step. The only other rounding is the final floor. The slew guard can exceed 2^53, so a model keeps it as an integer, as it does the cycle numbers.

Let r be the model's rate word before rounding, −(P + I) / 2^32 computed in double precision, and w the servo's. Then, unless either is limited,

  −k x 2^-21 ≤ r − w < 1 + k x 2^-21

in rate-word steps, where k is the number of PI updates since reset. A test of the servo against the model checks this bound for every rate command and checks all other outputs for equality. Where r lies outside the signed 32-bit range, w must be the limit on the same side.
