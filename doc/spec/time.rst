Time bases
----------

The time unit (fz_phc) keeps one free-running counter F, one continuous count C and four domain time bases D0 to D3. Every cycle it publishes all six values and the step epoch of each domain time base on the time bus. Each domain time base is D = F + O, where the offset O is steered by a rate word, a bounded slew, steps and set-time commands from software and from the servo. All arithmetic is exact in units of 2^-32 ns, and all additions are split into 32-bit pieces. Each piece carries into the next one a cycle later, and skew registers align the pieces before they reach the bus, so every bus value is a consistent time.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - value
     - fields
     - meaning
   * - time (F, D)
     - ``sec[47:0]``, ``ns[29:0]``, ``frac[31:0]``
     - ``ns`` is always below 10^9. ``frac`` is in units of 2^-32 ns.
   * - count (C)
     - ``ns[47:0]``, ``frac[31:0]``
     - nanoseconds since reset, modulo 2^48. It never wraps at 10^9.
   * - signed time (step)
     - ``neg``, ``sec[47:0]``, ``ns[29:0]``, ``frac[31:0]``
     - sign and magnitude. ``ns`` must be below 10^9.
   * - rate word
     - signed 32 bits
     - added to O every cycle, in units of 2^-32 ns per cycle (one unit is about 7.3 x 10^-11 of the nominal rate)
   * - slew amount
     - signed 64 bits
     - in units of 2^-32 ns
   * - step epoch
     - 64 bits
     - advances by one on every step, set-time and slew

For the arithmetic below, a time is taken as the integer T = (sec x 10^9 + ns) x 2^32 + frac, in units of 2^-32 ns. Time-base arithmetic is modulo M = 2^48 x 10^9 x 2^32, and a total is shown on the bus in the normalized form sec = floor(T / (10^9 x 2^32)), ns = floor(T / 2^32) mod 10^9, frac = T mod 2^32, for T in [0, M). A count is the integer (ns x 2^32 + frac) modulo 2^80. A signed time is ±((sec x 10^9 + ns) x 2^32 + frac), negative when ``neg`` is set.

Cycle numbering
~~~~~~~~~~~~~~~

Cycle 0 is the cycle that follows the last rising clock edge at which ``i_rst_n`` is sampled low. Cycle n is the n-th cycle after it. Every value below is the value on the time bus (``o_time_bus``) in cycle n, written F(n), C(n), D_i(n) and E_i(n) for the epoch. The time bus is a register output. Each port registers it once more, so the ports see every value one cycle later than the bus.

Free-running counter and count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The counter starts at zero and advances 3.2 ns per cycle on average. The increment u(n) from cycle n to cycle n + 1 is 3 ns and 0x33333333 fraction units, and one more fraction unit when n mod 5 is 3, so five consecutive increments are exactly 16 ns:

* F(n) = 0 for n ≤ 4 (the four-cycle pipeline from the counter to the bus fills after reset),
* F(n + 1) = F(n) + u(n) for n ≥ 4, with u(n) = 0x3_3333_3333 + [n mod 5 = 3],

so F(n) = floor((n − 4) x 2^36 / 5) for n ≥ 4. The first non-zero value, in cycle 5, is 3 ns and 0x33333333, and F(9) is exactly 16 ns. Nanoseconds wrap at 10^9 into seconds, and seconds wrap at 2^48.

The count C has the same increments and the same start, without the wrap at 10^9: C(n) = F(n) taken as a total, modulo 2^80. Because it is never stepped, C is the reference for every residence and turnaround time.

Domain time bases
~~~~~~~~~~~~~~~~~

Each time base i holds an offset O_i, so that D_i(n) = F(n) + O_i(n) modulo M. O is a signed total in the same units, which is never seen on its own. After reset O_i = 0, so D_i(n) = F(n) until the first command. For n ≥ 4 each cycle's increment of a time base is

  D_i(n + 1) = D_i(n) + u(n) + x_i(n),

where x_i(n) is the increment of O_i from cycle n to n + 1:

* in an ordinary cycle x_i(n) = r_i(n) + s_i(n), the rate word in force plus the slew increment,
* in the step cycle of a step command x_i(n) = S, the step amount, with neither the rate word nor the slew applied,
* in the step cycle of a set-time command the rule does not apply, and D_i(n + 1) = V, the written time.

Because the rate word and the slew increment are each below 0.5 ns in magnitude, every ordinary increment of D lies between 2.2 ns and 4.2 ns, so a time base moves backward only through a step or a set-time command. Nanoseconds never reach 10^9 in F, D or any timestamp taken from them, because every piece is kept normalized as it is added.

Rate word
^^^^^^^^^

The rate word r_i is zero after reset. A rate command replaces it. The new word is used in every ordinary cycle from the command's step cycle on (see Command timing). A rate word of +549,756 is close to +40 ppm (3.2 ns x 40 x 10^-6 x 2^32 = 549,755.8).

Slew
^^^^

A slew moves O by a signed amount spread over many cycles, at most ``slew_bound`` (the time base's configuration field, 31 bits, in units of 2^-32 ns per cycle) in each. The time base keeps a pending amount P_i, zero after reset. A slew command replaces P_i with the command's amount in the command's step cycle. Then in every ordinary cycle n, with B the value of ``slew_bound``:

* if P_i = 0, s_i(n) = 0,
* if \|P_i\| ≥ B, s_i(n) = sign(P_i) x B and P_i decreases in magnitude by B,
* otherwise s_i(n) = P_i and P_i becomes 0.

So a slew ends exactly: the increments add up to the commanded amount, and the last one is the remainder. With B = 0 the pending amount is held and nothing is applied. A step cycle neither applies nor consumes the slew. A set-time command clears P_i, unless the same command carries a slew, whose amount then replaces P_i. A change of ``slew_bound`` applies from the increment of cycle n + 7 when the field changes in cycle n, which is the cycle after the write executes.

Step
^^^^

A step adds a signed time S to O in one cycle, the step cycle. Software may step by any amount that the signed format holds. The servo steps by at most 10^9 − 1 ns per command and issues several commands for a larger offset. A step whose ``ns`` field is 10^9 or more is ignored: D follows the ordinary rule in that cycle and the epoch does not advance. A step of zero magnitude, with either sign, is applied like any other and advances the epoch.

Set-time
^^^^^^^^

A set-time command makes D_i equal the written time V in the cycle after its step cycle: D_i(k + 1) = V, where k is the step cycle. From then on the ordinary rule applies. A set-time whose ``ns`` field is 10^9 or more is ignored in the same way as such a step.

Step epoch
^^^^^^^^^^

E_i counts the phase changes of time base i. It is zero after reset and advances by one with every command that applies a step, a set-time or a slew to time base i, once per command whichever of these it carries. The new epoch appears on the bus in cycle k + 1, together with the stepped or written time, or with the first increment of a slew. Rate commands, and steps and set-times that are ignored for their ``ns`` field, leave it unchanged. So the epoch advances exactly when ``o_phase_change[i]`` is asserted, ten cycles later.

The epoch never wraps. At most one command per time base takes effect in a cycle, so 2^64 advances take at least 2^64 cycles, which is over 1,800 years at 312.5 MHz, and reset clears the epochs together with every timestamp that the block holds. Two timestamps of time base i therefore carry equal epochs exactly when no step, set-time or slew of time base i took effect between the bus cycles in which they were taken. The argument needs no bound on how long a timestamp is held in the store, a context or a queue, and it holds for any number of commands. The units rely on it as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - unit
     - use of the epoch
   * - exchange
     - pairs t2 with t3 only when their epochs are equal, and a measurement carries that epoch
   * - servo
     - applies a measurement only when its epoch equals the time base's epoch on the bus at the check and no phase change of the time base is on its way to the bus, and clears the window minima that earlier measurements left on every phase change (Servo, Epoch check and Window)
   * - 1PPS
     - a measurement carries the epoch of its edge to the servo's check
   * - peer delay
     - uses counts of C alone, which no command moves, so it holds no timestamp of a time base

A measurement is thus never formed from timestamps on both sides of a phase change, nor applied after a phase change that followed its timestamps. Software reads the full epoch of each time base (TB_EPOCH_LO and TB_EPOCH_HI) and the full epoch of every timestamp that reaches it in a record, so it can tell a current timestamp from one taken before any number of phase changes (Registers, Step epochs).

Commands
~~~~~~~~

Commands reach the time unit from two sources.

Software writes the values into its time base's shadow registers and then writes the command register, which presents ``i_sw_cmd`` for one cycle. The command carries per time base the bits set_time, step, rate and slew, and one snapshot bit. In that cycle the unit takes the values of ``i_shadow`` (``set_value``, ``step_value``, ``rate_word``, ``slew_value``) for every time base whose bits are set. Commands for several time bases in one write take effect in the same cycle.

The servo presents ``i_servo_cmd`` with ``valid`` set for one cycle, naming one time base and any of step, rate and slew. The unit answers in the next cycle with a one-cycle pulse on ``o_servo_cmd_done`` if it took the command, or on ``o_servo_cmd_dropped`` if it dropped it. A servo command is dropped exactly when, in the same cycle, ``i_sw_cmd`` has any of set_time, step, rate or slew set for the same time base. The software command is then applied and the servo command has no effect at all. Commands for different time bases in the same cycle are all applied. The value fields of a command (``step_value``, ``rate_word``, ``slew_value``) whose action bit is clear are ignored and may hold any value.

Within one command, set_time takes precedence over step, and step is then ignored, also when the set-time is ignored for its ``ns`` field. A command that applies a step or set-time uses its step cycle for that, and its rate word and slew amount apply from the following cycle on. Otherwise its rate word and slew amount apply from the step cycle on. A step or set-time that is ignored for its ``ns`` field counts as absent here.

``o_phase_change[i]`` is asserted for one cycle, the cycle after the command is presented, when a step, set-time or slew command for time base i is taken (from either source, and for step and set-time only when the ``ns`` field is valid). The servo uses it to clear the time base's window.

The unit answers a software command whose slew bit is set for time base i as done in the cycle after the command is presented, with a one-cycle pulse on ``o_sw_slew_done[i]``, and from that cycle until the next software slew of the time base ``o_sw_slew_amount[i]`` holds the command's ``slew_value`` (signed, 64 bits, 2^-32 ns). The servo loads its slew guard from them (Servo, Slew guard), as it does from ``o_servo_cmd_done`` for its own slews.

Command timing
^^^^^^^^^^^^^^

A command presented in cycle a has its step cycle k = a + 10. So the first bus value that it changes is D_i(a + 11), together with E_i(a + 11) for a step or set-time. Commands presented in consecutive cycles take effect in consecutive cycles, each on the result of the one before.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - command in cycle a
     - effect on the bus
   * - set-time V
     - D_i(a + 11) = V, E_i(a + 11) = E_i(a + 10) + 1, P_i cleared
   * - step S
     - D_i(a + 11) = D_i(a + 10) + u(a + 10) + S, E_i(a + 11) = E_i(a + 10) + 1
   * - rate R
     - x_i(n) uses R for ordinary n ≥ a + 10 (n ≥ a + 11 with a step or set-time that the command applies)
   * - slew P
     - P_i = P before the increment of cycle a + 10 (of cycle a + 11 with a step or set-time that the command applies), E_i(a + 11) = E_i(a + 10) + 1, once for the whole command
   * - snapshot
     - ``o_snapshot`` holds F(a), C(a) and D_0(a) to D_3(a) from cycle a + 1 until the next snapshot

Snapshot
~~~~~~~~

A snapshot latches F, C and the four domain times of one bus cycle, the cycle in which the command is presented, into ``o_snapshot``, so software reads a consistent set. It is zero after reset. A snapshot may come with time-base commands in the same write. It then holds the values from before any of them.

Checking a time base
~~~~~~~~~~~~~~~~~~~~

A model of the unit needs no knowledge of its pieces. It keeps for each time base the totals D_i and P_i, the rate word and the epoch as integers, computes u(n) from the cycle number, applies the commands at the cycles in the timing table and reduces every time modulo M and every count modulo 2^80. Its normalized results equal the bus fields bit for bit in every cycle. In addition, every bus value must satisfy ns < 10^9, C(n) = F(n) taken as a total modulo 2^80, and D_i(n + 1) > D_i(n) in every cycle that is not the step cycle of a step or set-time, wrap of seconds at 2^48 aside.

The unit's testbench, ``tb_phc``, is such a model, driven with random commands from both sources, collisions between them, 300 cycles of back-to-back steps and slews on every time base, and a reset in mid-run. It also checks that the epoch never moves by more than one per cycle, and that every software slew is answered on ``o_sw_slew_done`` in the next cycle with its amount. No run can reach 2^32 commands, so the testbench forces the epoch registers to random values a few below the carry out of the low word while reset is asserted in its second run, and fails unless every time base carries into the high word.
