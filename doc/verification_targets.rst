Targets and the servo model
===========================

Four top-level testbenches measure the stated targets of the requirements, and a double-precision model holds the servo to the Servo chapter. The targets are the requirements' figures. A test that misses one reports its figure and stays in the suite as a known issue.

Servo model
-----------

``dv/model/servo_model.py`` follows the Servo chapter step by step in NumPy double precision: epoch check, gate, four sub-window minima per direction, the offset estimate, the step, slew and PI decisions, lock and holdover. It keeps the integrator as a double and rounds nothing that the chapter does not round. It is used in two ways.

``servo_model.py compare LOG`` reads a log that a top-level testbench writes at the servo's boundaries: every measurement that the servo takes (``u_servo.i_meas`` when valid and ready, with the time base's epoch on the time bus in that cycle), every command that reaches the time unit (``u_phc.i_servo_cmd``), the time unit's answers, and every ``o_phase_change`` pulse. The configuration comes from the testbench's own register writes. The model is run on the logged measurements, and every command must agree with it: the decisions, step values and slew amounts bit for bit, and each rate word w within the chapter's bound −k x 2^-21 ≤ r − w < 1 + k x 2^-21 against the model's unrounded value r after k PI updates. A command that the model does not predict, a predicted command that never comes, an unparsed line or a log without its end record fails the comparison. A measurement taken within 36 cycles before or 24 cycles after a phase change that the servo did not cause is also a failure, because the epoch check cannot then be decided from the log, so the testbenches keep software commands away from measurements.

``servo_model.py closed-loop`` runs the model against a simulated master and link under the servo test conditions of the requirements: a Sync and a Delay_Req every 4,096 cycles, the master at +40 ppm and 200 µs away (ahead on odd seeds, behind on even ones), a 5 µs link, exponential delay variation of mean 100 ns per direction and 5 % outliers of 50 µs, timestamps in units of 2^-16 ns. It reports, per seed, the share of exchanges 513 to 1,512 whose time error lies within ±16 ns.

With the chapter's defaults (window 32, kp 2294, ki 10276, gate 1,000 ns, step threshold 5,000 ns, slew threshold 1,000 ns) the double model meets the target on every seed run: 40 of 40 seeds with integer rate words and 40 of 40 with real ones, lowest share 100 %, largest 99th percentile 12.5 ns and largest error 12.7 ns after exchange 512. Each run steps once and then stays in the PI filter. The same run with kp four times larger, or with ki zero, falls to 57 to 87 %, so the figure depends on the gains and the check can fail. These are model results and say nothing about the RTL, which the testbenches below measure.

Testbenches
-----------

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - testbench
     - stimulus
     - checks
   * - ``tb_servo_target``
     - Slave context on port 0, time base 0, Ethernet encapsulation. A master model at +40 ppm, 200 µs away, two-step on odd seeds and one-step on even seeds, sends a Sync half an interval after each Delay_Req of the block and answers every Delay_Req. Both link directions have a 5 µs delay, exponential variation of mean 100 ns and 5 % outliers of 50 µs. 1,512 measurements.
     - Time error sampled at every measurement the servo takes, within ±16 ns on at least 990 of measurements 513 to 1,512. Every servo command against the double model. Every Sync on its planned start edge, since the master's t1 assumes it.
   * - ``tb_servo_step``
     - As above for 64 measurements, then a software step of +300 µs through the shadow registers, written after a Delay_Req has left and before the Sync that completes its exchange arrives, then 128 more measurements. The first Delay_Req leaves before the first Sync, so until the step every exchange pairs a Delay_Req with the Sync that follows it. The discarded exchange keeps its Sync, and from then on a Sync pairs with the next Delay_Req.
     - Exactly one phase change from the command. No measurement after the step pairs timestamps across it (its path delay would be near 150 µs, against 5 µs plus at most two outliers of 50 µs). EPOCH_DISCARD reads 1. One servo step before the software step and exactly one after it, so the loop does not step again. The last 64 exchanges within ±16 ns. Every servo command against the double model.
   * - ``tb_burst``
     - Master contexts of time base 0 on all eight ports, Delay_Resp templates of UDP/IPv6 with two tags. 32 Delay_Req per port from 32 sources with one sequenceId, sent back to back on every port at once, 256 in all, each with its own correctionField.
     - Each Delay_Resp on the generated stream equal to the frame built from the model's t4 and the request, each answered exactly once, the last beat within 6,250 cycles (20 µs) of its request's start character on ``i_pcs_rx``. TS_DUPLICATE and TS_OVERFLOW read zero on every port.
   * - ``tb_follow_up``
     - 32 two-step master contexts (eight ports, four time bases) all due in the same cycle every 4,096 cycles, UDP/IPv6 with two tags, for 12 intervals, and a 512-octet software frame requested every 1,500 cycles.
     - Each Sync on ``o_pcs_tx`` has its Follow_Up on the generated stream, equal to the model's frame, with preciseOriginTimestamp plus correctionField equal to the egress time, and its last beat within 312 cycles of the Sync's start character on ``o_pcs_tx``.

The stream towards the switch is always ready in ``tb_burst`` and ``tb_follow_up``, as the targets state. The servo tests define the time error at one reference for both directions. The master model's link runs from its clock to the block's pins, with the RX and TX latencies zero. A port latches the bus value of the cycle before the start character, so the time base as seen by the ports in cycle n is the bus value of cycle n − 1, and that is what is compared with the master's time of cycle n. A test counts its exchanges from the first measurement that the servo takes after the post-reset drain window.

Results
-------

Each figure below was measured with seed 1 in the simulator named in ``tools/``, started from random state. The Verilator runs of these four testbenches have not been made yet. Times are wall-clock on a shared host under heavy load.

.. list-table::
   :header-rows: 1
   :widths: 22 26 30 22

   * - target
     - requirement
     - measured
     - make target
   * - servo
     - time error within ±16 ns on at least 99 % of exchanges 513 to 1,512
     - 1,000 of 1,000 within ±16 ns, 99th percentile 6.44 ns, largest 6.83 ns (two-step master, 200 µs ahead). One servo step, 138 measurements rejected by the gate. All 1,359 rate words and the step agree with the double model. 477 s.
     - ``make test TESTS=tb_servo_target TEST_TIMEOUT=2400``
   * - software step in mid-run
     - no exchange across the step reaches the servo, and the loop does not step again
     - one exchange discarded, none across the step taken, one servo step after the software step and none after it, last 64 exchanges within 6.00 ns. 168 s.
     - ``make test TESTS=tb_servo_step``
   * - Delay_Req burst
     - 256 Delay_Req answered, each response within 20 µs
     - 256 of 256 answered, worst 3,109 cycles (9.95 µs) from the request's start character to the response's last beat on the generated stream, no duplicate or overflow count. 74 s.
     - ``make test TESTS=tb_burst``
   * - Follow_Up latency
     - last beat within 312 cycles of its Sync's egress start
     - 384 of 384 Follow_Ups, worst 113 cycles, 33 software frames sent among them. 132 s.
     - ``make test TESTS=tb_follow_up``

With seed 2 (one-step master, 200 µs behind) ``tb_servo_step``, ``tb_burst`` and ``tb_follow_up`` also pass, with a worst recovered error of 10.63 ns, 3,109 cycles and 113 cycles. The seed 2 run of ``tb_servo_target`` was stopped after 171 measurements, all of them in agreement with the double model, and has no figure yet.

The servo target test runs 6.7 million cycles, which is past the per-test time-out of ``make test`` and beyond the ten minutes that all of CI aims at, so it is run on its own with the longer time-out and is listed in the known issues until it has a make target of its own.
