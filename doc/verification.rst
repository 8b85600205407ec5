============
Verification
============

The block is verified at the top level by SystemVerilog testbenches that drive every port of ``fz_top`` and check every output against a transaction-level reference model. The model and the tests are written from the interface specification and its chapters, not from the RTL. Where the two disagree the specification decides, and the RTL or the specification is changed. Unit testbenches under ``dv/unit`` are described with their units.

Every testbench runs in Verilator (``--binary --timing --assert``), which also measures coverage, and in the simulator named in ``tools/``. No UVM is used. The environment is plain classes, and all of it is cycle based: once per clock edge the testbench module samples the block's outputs, hands them to the environment, and drives the inputs that the environment returns for the next edge. No class waits on an event, so both simulators run the same code in the same order.

Environment
===========

The environment is split into packages so that other testbenches (the servo target test, the Delay_Req burst and Follow_Up latency tests) can take the parts they need.

.. csv-table::
   :header-rows: 1
   :widths: 24 24 52

   "class or file", "package", "role"
   "``fz_frame``, ``fz_ptp_msg``", "``fz_frame_pkg``", "frame builder for Ethernet, UDP/IPv4 and UDP/IPv6 with zero, one or two VLAN tags and every PTP message type, with IPv4 options and fragments, IPv6 extension headers, the IPv6 event trailer, and length and checksum faults on request"
   "``parse_frame``, ``fz_parsed``", "``fz_frame_pkg``", "parser with its own IPv4 header and UDP checksum verification"
   "``crc32``, ``fcs_ok``, ``fz_pcap``", "``fz_frame_pkg``", "Ethernet CRC-32 and a pcap writer with nanosecond timestamps"
   "``fz_xgmii_gen``, ``fz_xgmii_mon``", "``fz_env_pkg``", "XGMII word source (preamble, terminate lane, gaps, error characters in a frame or in place of the terminate, earliest start cycle) and word sink that rebuilds frames with their start and terminate cycles and the gap before them"
   "``fz_pcs``, ``fz_mac_rx``", "``fz_env_pkg``", "fixed-latency PCS delay line and the MAC receive model, which checks and strips the FCS"
   "``fz_link``", "``fz_env_pkg``", "link with delay, exponential delay variation, outliers, loss, duplication and bit errors"
   "``fz_wide_gen``, ``fz_wide_mon``", "``fz_wide_env_pkg``", "64-bit XGMII word source of a 25 Gb/s port (starts in lane 0 or lane 4, on receive the shortest gap of at least 5 octets, on transmit a deficit idle count with gaps of 9 to 15 octets averaging 12, error characters, runts, frames ended by an error or by nothing, and a start in lane 4 of the word that holds the terminate before it) and word sink that rebuilds frames with their start word, start lane, start time (the time of the word's edge plus 0.32 ns a lane), the gap before them and their error characters"
   "``fz_wide_clock``, ``fz_wide_env``", "``fz_wide_env_pkg``", "wide clock drawn from the seed, exactly 5/4 of the core clock or with a period 100 ppm longer or shorter, from a starting phase also drawn from the seed, and the wide ports of one block with a source and a monitor on every wide input, a monitor on every wide output, the wide reset, word traces and two pcap files"
   "``fz_stream_src``, ``fz_stream_sink``", "``fz_env_pkg``", "CPU stream in driver (start-of-frame bit, random valid) and CPU stream out collector (random ready, abort beat)"
   "``fz_axil_host``", "``fz_env_pkg``", "AXI4-Lite host with a queue of reads and writes, a response timeout and tagged results"
   "``fz_axil_checker``", "``fz_env_pkg``", "AXI4-Lite protocol checker of the register port, both sides (see Invariants)"
   "``fz_time_history``, ``fz_pps_source``", "``fz_env_pkg``", "record of the time bus at the time unit's output, and a 1PPS source with jitter and glitches ahead of the edge"
   "``fz_top_env``", "``fz_top_env_pkg``", "one object per testbench that owns all of the above for eight ports, traces words, writes the pcap files, checks the outputs while reset is held and attaches to every frame the time bus value of the cycle before its start character"
   "``fz_switch``", "``fz_top_env_pkg``", "store-and-forward switch: PTP frames of a transparent domain are flooded, other PTP frames are trapped to the CPU stream no earlier than 16 cycles after their terminate, generated frames leave by their side band with PTP ahead of data, and frames with a bad FCS or an abort are dropped"
   "``fz_time_checker``", "``fz_top_env_pkg``", "time bus checker (see Invariants)"
   "``fz_partner_clock``, ``fz_master``", "``fz_partner_pkg``", "link-partner clock with its own offset, rate and drift, and a one-step or two-step master that sends Sync and Follow_Up timed from that clock, can hold or repeat a Follow_Up, and answers every Delay_Req with a Delay_Resp"
   "``fz_peer``", "``fz_partner_pkg``", "peer-delay link partner with its own clock and a link each way (delay, exponential variation, loss, duplication). It answers the block's Pdelay_Req one-step, or two-step with t2 and t3 in the bodies or with zero bodies, can add late copies of its previous answer, answers for another requester, follow-ups from another responder and follow-ups ahead of their response, can aim its turnaround so that the block's doubled delay lands on a chosen value, and as a requester measures the link from the block's answers"
   "``fz_slave``", "``fz_partner_pkg``", "slave link partner behind a master port: takes Sync and Follow_Up from the link, sends Delay_Req with its own sourcePortIdentity and correctionField, and computes its mean path delay from t1 to t4"
   "``fz_config_writer``, ``reset_config``", "``fz_regmap_pkg``", "writes a configuration structure through the register map, the servo registers of a time base on request (``servo``), reads every counter, and gives the configuration that holds after reset"

The testbench module includes ``fz_tb_harness.svh``, which declares the signals, instantiates the block, runs the cycle loop, holds the register port's protocol checker and gives the tasks ``run_edges`` and ``run_until_idle``, both under a cycle watchdog that ends the run with ``$fatal``. Cycles are counted as the specification counts them: cycle 0 follows the last edge that samples reset low, and the value of a signal in cycle n is the one the block samples, or the testbench reads, at the edge that ends that cycle.

The master test writes its slave link partner (Delay_Req only) inline. A host that services the software queue, and finds the record that holds a given frame, is written in ``tb_swq_host.svh``, which ``tb_swq`` and the other tests that read the queue include. Set-up, frame and register helpers used by several tests are in ``fz_tb_tasks.svh`` (start of the block, common configuration, FCS handling, expected residence time, the generator's Follow_Up descriptor and register reads). ``own_sync_frame`` in ``fz_top_env_pkg`` builds a context's own two-step Sync as the frame generator sends it, with its FCS, from the configuration, port, time base and sequenceId, for the tests that send the block's own Syncs from the MAC side (``tb_hold_room``, ``tb_exchange_late`` and ``tb_note_overflow``). Tests that run slave exchanges against a partner master also include ``fz_tb_exchange.svh``, in which the master answers each Delay_Req and the exchange for the model is built from the master's messages and the predicted timestamps. The peer-delay tests include ``fz_tb_peer.svh``, which stops the requesters, reads the counters and checks each port's peer-delay discard counters against its requester model. These files use the configuration, models and writer that the test declares ahead of the include. The servo's NumPy model is run by the servo testbench and is described under Targets and the servo model.

Reference model
===============

``dv/model/fz_model_pkg.sv`` holds the model. It predicts, bit for bit:

* the time of every cycle from the Time bases chapter (free-running time and count, in units of 2^-32 ns, with the 3 ns plus 0x33333333 increment and the fifth-cycle residue);
* the receive shim's decision for every frame: PTP recognition, the drop reason by the order of the Receive parsing chapter, the time base from the domain table, the transparent edit and its net amount, and the store insertion with its key and entry;
* the transmit shim's decision: own and transparent frames, the one-step Sync timestamp and fraction, the one-step Pdelay_Resp and transparent corrections, the drain window's spoiled FCS and the insertion with its consumer;
* the edit engine's byte changes: correctionField modulo 2^64, the incremental UDP checksum with a zero IPv4 checksum kept and a computed zero sent as 0xFFFF, the zeroed IPv4 checksum of a one-step Sync, the IPv6 compensation octets, and the FCS corrected by the CRC of the change so that a bad FCS stays bad;
* the header fields that the walker reads, four-byte group by four-byte group, so that a runt is recognized, dropped, timestamped and edited only as far as its groups were read (``read_view``);
* the edit engine over a whole word stream (``fz_line_model``): frames as the Request sets section bounds them, each shim request at the cycle that the shim chapters' Request timing gives and dropped at the next start, the two request sets taken, given back and held through ten cycles after a frame's last word, the edits of short and cut frames with control lanes left alone, and the FCS of a refused frame inverted, with the refused and spoiled pulses that the counters take;
* the frame generator's Sync, Follow_Up, Delay_Req, Delay_Resp and peer-delay frames from a descriptor and the egress port's template (``gen_frame``);
* the exchange unit's measurement (master to slave, slave to master, delay and offset in 2^-17 ns, with saturation) from t1 to t4, the correction fields and the asymmetry, and the slave context's matching of Sync, Follow_Up and Delay_Resp across sequenceId wrap (``fz_slave_model``), and the measurement of a slave context on a peer-delay port with the port's link delay in place of t3 and t4;
* the peer-delay requester of one port (``fz_peer_requester_model``): matching of Pdelay_Resp and Pdelay_Resp_Follow_Up in the precedence of the Peer delay chapter with the seven discard counters, the turnaround from correctionFields and bodies, the body checks, and the mean link delay limited to 1 ms;
* the software receive queue's record metadata for a frame and its store entry (``swq_meta``), and the frames that a port's token bucket admits from their decision cycles (``bucket_admits``).

The model reads the time from the time bus (``u_phc.o_time_bus``), which the specification defines as a boundary, at the cycles that the shim chapters give for their capture registers.

The model takes the minimum messageLength of each message type from the design's own package (``fz_min_msg_len`` of ``fz_pkg``), so a wrong entry there would go unseen by the benches that rely on the model. ``tb_cpu_rules`` and ``tb_malformed`` hold their own tables from the Receive parsing chapter and check those lengths at the ports.

Invariants
==========

.. csv-table::
   :header-rows: 1
   :widths: 40 60

   "invariant", "checker"
   "Time never runs backward except by a commanded step.", "``fz_time_checker``, in every top-level test, compares every cycle's free-running time and count with the formula of the Time bases chapter, checks that nanoseconds stay below 10^9, and checks that each domain time base grows in every cycle of an unchanged epoch. An epoch may change only by one, and only in the cycle ten cycles after ``o_phase_change`` of the time unit pulsed for that time base, which is the step cycle of a step or set-time. Until the first command each domain time base must equal the free-running time."
   "preciseOriginTimestamp plus correctionField equals the captured Sync egress time.", "the environment, at the end of every top-level test, takes every Follow_Up that the block generates with its own port identity, finds the last two-step Sync with the same sequenceId, domainNumber and identity that left the same port before it, and compares preciseOriginTimestamp plus correctionField, in 2^-16 ns, with the Sync's egress time from the time bus value of the cycle before its start character plus the TX latency. A Follow_Up without such a Sync fails. The TX latency and the domain table are replayed from the register writes that the test made since the last reset. The master test also holds a one-step Sync's originTimestamp plus correctionField to the same rule."
   "Every transparent-clock frame gains exactly its residence time, with length and all other bytes unchanged.", "the environment, at the end of every top-level test, pairs each frame on ``o_mac_rx`` and ``o_pcs_tx`` with the input frame 12 cycles earlier, and for every whole frame (terminated, at least 64 octets, no error character) that the model edits as transparent it requires the output to equal the model's frame byte for byte (correctionField less the ingress count on receive, plus the egress count on transmit, the UDP checksum and the FCS as the Edit engine chapter gives). On transmit an FCS that is exactly inverted is also accepted while a drain window may be open. A Sync of a P2P time base is left out on receive, because the link delay it loses is not observed at the boundary. Runts and frames with error characters are left to ``tb_runts``, which compares every word with the edit engine's rules for short frames and request sets. A whole frame that the test's model finds refused a request set must instead leave unedited with its FCS inverted. ``check_residence`` in the transparent clock test also compares each copy with the frame that entered, with correctionField gaining the egress count less the ingress count computed from the time formula (not from the bus), plus both latencies and the asymmetry."
   "No malformed frame alters any state but its drop counter.", "the drop test reads every counter, checks that the shim passes the frame unchanged, and sends after a malformed event message a good one with the same store key, which must not be refused as a duplicate. It then sends each malformed kind once more, alone, through ``check_malformed`` of ``fz_tb_state.svh``, which reads every port and global counter and DRAIN_STATUS, IRQ_STATUS, TB_STATUS and SWQ_STATUS before and after the frame and requires every register but the model's drop counter to keep its value and that counter to gain one. The registers read include STORE_OCCUPANCY of every bank, so the store's occupancy is compared as well."
   "The register port keeps the AXI4-Lite rules on both sides.", "``fz_axil_checker``, which the harness gives every test that includes it, samples the port at every clock edge at which ``i_rst_n`` is high, whoever drives the requests (the host, or a test that forces its own). The bench's side (master) must keep ``awvalid``, ``wvalid``, ``arvalid``, ``bready`` and ``rready`` known, the address, data and strobe known while their valid is high, and every valid high with its payload unchanged until its handshake. The block's side (slave) must keep its readies, ``bvalid`` and ``rvalid`` known and the response and read data known and unchanged while their valid waits. It may answer only a write whose address and data were both taken at an earlier edge, or a read whose address was, oldest first, and only with OKAY or SLVERR (Registers chapter, Bus interface). A violation is reported with ``$error``, which fails the test, and at the end the checker prints the writes and reads it saw answered. A reset empties its state, since an address or data held at reset is discarded. The checker does not judge when the block takes a request or raises its response, the read data against the register map, or ``awprot`` and ``arprot``, which the harness ties to zero. Verilator is two-state, so the rules on unknown values act only in the simulator, which is also the one that takes an unknown valid as low without a warning."

Each rule of the checker has been made to fire in the simulator on a scratch bench of the one-port block, which is not kept in the project, by forcing the request or the block's outputs (unknown valids, readies, payloads and responses, a request or response withdrawn or changed before its ready, a response with no request, and the codes 01 and 11). Every case failed the run with the rule it aimed at, and the same bench without a forced case passed. A copy of ``tb_collide_guard`` whose forced request register has no initial value fails in the simulator at the first edge of the force (cycle 2,058) on an unknown ``awvalid``, ``wvalid``, ``bready``, ``arvalid`` and ``rready`` (Requests that meet in one cycle).

The line-rate tests (``tb_line_rate``, ``tb_lean_line_rate``, ``tb_ports1_line_rate``, ``tb_ports2_line_rate`` and ``tb_ports4_line_rate``) make no register access, so there the checker judges only that the valids and readies stay known. The unit benches of the register unit and ``tb_env`` do not run the checker.

Assertions and short resets
===========================

Every reset is synchronous, so a reset that a flop on the same clock releases is low at the edge that samples it and already high when the checks of that edge are judged. A property whose disable condition is only the reset's present level then judges, at the edge of a one-edge reset, the state from before the reset (the power-up state after a power-up reset of one edge), and a ``|=>`` started there judges its consequent after the reset. Every module therefore declares, in its assertion block, one ``let`` per reset that is true while the reset is low or its sampled value is low (``in_reset`` for ``i_rst_n``, and ``in_wide_reset``, ``in_wr_reset``, ``in_rd_reset``, ``in_src_reset``, ``in_dst_reset`` and ``in_replay_reset`` in the wide-domain units), and every property is disabled by it. A check that reads registers which are not reset, or a ``$past`` value, is also held off until they hold values from after the reset: ``a_adjusted_ns`` of ``fz_pps`` by three cycles, and the ``$past`` checks of ``fz_wide_time`` by its cycle count.

Every assertion of ``rtl/`` was read for this after a reset of one, two or three edges of either domain from random power-up state, and each unit was run alone on scratch benches from random state with such resets in both simulators. The register, queue, shim and wide-domain units were also run with the reset released at the rising edge. Those benches are not kept. The kept benches that exercise these resets are ``tb_short_reset`` (the one-port block), ``tb_pps_reset`` and ``tb_pps_reset_rise`` (the 1PPS unit), and the crossing and time copy benches (Crossing units). Verilator judges a property at the release edge as if its disable condition were sampled, so only the simulator's runs show a fault of the release edge. The other unit benches and the top-level harness hold the reset for more than one edge.

Packet captures
===============

Each top-level test writes ``<test>_xgmii.pcap`` (frames on ``o_mac_rx`` and ``o_pcs_tx``, FCS included) and ``<test>_cpu.pcap`` (frames on the CPU stream out, no FCS). ``scripts/check_pcap.py`` decodes them with tshark, with FCS, IPv4 and UDP checksum checking on, and fails on a malformed frame, an expert error, a bad checksum or FCS, a frame that tshark did not decode, a line it cannot parse, or any error running tshark. A frame that the testbench made faulty on purpose (a drop test frame, a frame cut by reset, a frame spoiled in a drain window) is listed with its reason in ``<file>.pcap.bad`` and left out. The environment self-check also writes two frames with a bad FCS and a bad UDP checksum to ``tb_env_negative.pcap``, and the run fails unless the script rejects them.

Running
=======

Every ``dv/top/tb_NAME.f`` and every ``dv/unit/<unit>/tb_NAME.f`` is a test of ``make test`` (``make test TESTS=tb_NAME SEEDS="1 2"`` runs one), and every test runs in both simulators. The simulator named in ``tools/`` compiles each test on its own, and so does Verilator for the unit tests and ``tb_env``. Verilator builds the other top-level tests together. The tests that include the harness and take the same block file list and build parameters share one binary, which holds a single instance of the block under a generated wrapper (``tb_shared``) and every test module beside it. ``+test=NAME`` picks the module that runs, and the others keep their clocks still. The build parameters are the ones that the harness declares (``NUM_PORTS``, ``USE_TC``, ``USE_P2P``, ``USE_IPV6`` and ``RESET_DRAIN_CYCLES``). A test that defines one of the harness's macros (``FZ_NUM_PORTS`` and the like) before the include, or whose file list carries ``-G`` lines (``-f rtl/fz_lean.f`` for the lean build), joins the shared build of those parameters. Five shared builds result: the default block, the lean block and the blocks of one, two and four ports. A test module that Verilator cannot compile stops the whole shared build it belongs to. A shared build is made again only when a file under ``rtl/`` or ``dv/`` has changed.

Builds and runs share a budget of ``TEST_JOBS`` cores. It defaults to ``nproc``, which follows the processor affinity, so ``taskset -c 0,1 make test`` works on two. A run is one process and holds one core. A build holds the cores it compiles on, at most ``VERILATOR_JOBS``, and ``VERILATOR_BUILDS=1`` allows one build at a time on a host short of memory. The work that leads to the longest time limit goes first. A build keeps the job count it started with, so a large build started while long runs hold the other cores compiles on one core. Every build compiles the same Verilator runtime library, which ``ccache`` (when installed) keeps in ``build/ccache`` and compiles once. The runner writes the wall and processor seconds of every build and run to ``build/test/times.tsv`` and prints the processor seconds of each simulator's builds and runs, which stay meaningful on a loaded host. A Verilator build keeps only its binary. Once the binary is linked, the runner deletes the generated C++, the objects and the precompiled headers in the build's ``obj`` folder, which come to several hundred megabytes for a shared build of the block, and ``VERILATOR_KEEP_OBJECTS=1`` keeps them.

A test passes only when the simulation exits normally, reports no error and prints ``tb_NAME: N checks passed`` with N above zero, within its wall-clock limit. The testbench runs the pcap check itself before it prints its result, so a bad report fails the test. Packet captures go to ``build/top/<simulator>/tb_NAME.seedN`` unless ``+outdir=DIR`` is given. A failing test that ``dv/known_issues.txt`` lists, for one simulator or for both, is reported as a known issue with the reason written there and is not counted as a failure. Any other failure fails ``make test``.

Lines at the head of a file list steer the runner.

.. csv-table::
   :header-rows: 1
   :widths: 36 64

   "line", "effect"
   "``// top: MODULE``", "top module, where it is not the file's name"
   "``// dut: MODULE``", "module started from random state"
   "``// sims: NAME[,NAME]``", "simulators of a unit test (top-level tests run in both)"
   "``// long:``", "left out of ``make test`` unless named or ``LONG=1`` is given"
   "``// args NAME: WORDS``", "plusargs added to the runs in simulator NAME"
   "``// block NAME: FILELIST``", "in simulator NAME, the block's file list under ``rtl/`` is replaced by FILELIST, and a top-level test joins that block's shared build"
   "``// timeout: SECONDS``", "wall-clock limit in both simulators"
   "``// timeout NAME: SECONDS``", "wall-clock limit in simulator NAME"
   "``// timeout NAME full: SECONDS``", "wall-clock limit in simulator NAME with ``FULL=1``"

``FULL=1`` leaves out the ``args`` and ``block`` lines, so every bench runs its whole stimulus on its own block. ``make regress`` runs ``make test`` with ``FULL=1`` and ``LONG=1`` into ``build/regress``, which is every bench in full in both simulators, ``tb_pps_loop`` included. It is not part of CI. ``tb_pps_loop`` runs 625,008,283 cycles in Verilator, so ``make regress`` builds it there as ``make pps-servo`` does, at ``-O3`` and without coverage (``VERILATOR_OPTIMISED`` in ``dv/tests.mk``), in a runner of its own into ``build/regress/optimised``. That runner takes one of the ``TEST_JOBS`` cores beside the runner of the other benches, and its summary is printed after theirs. In that build the bench passed in Verilator with seed 1 (30 checks, 3 simulated seconds in 1,152 s of wall time and 1,142 s of processor time, 542,626 cycles a second, against about 16,000 with coverage at ``-O0``), run by hand with the command of that runner limited to Verilator.

Wall-clock limits
-----------------

The cycle watchdog of each testbench is the guard against a hang, and it fails the test at a fixed cycle whatever the host's load. The wall-clock limit only stops a run that hangs outside simulated time, so it is set well above the run's time. A bench without a ``timeout`` line takes ``TEST_TIMEOUT`` (600 s), and a line below ``TEST_TIMEOUT`` is raised to it, so ``TEST_TIMEOUT`` on the command line raises every limit. A limit is three times the larger of the wall and processor seconds that the bench took in the run described under CI, rounded up to a whole minute, and a bench carries a line only where that exceeds ``TEST_TIMEOUT``. Five runs in the simulator needed one (``tb_corner_negative_tb1`` to ``tb_corner_negative_tb3``, ``tb_cov_roles`` and ``tb_cov_servo_tb1``, 780 to 2,460 s). The Verilator runs of that measurement had not ended when the limits were set. The servo benches keep their earlier limit of 1,200 s and ``tb_servo_target`` its 3,600 s, and their Verilator runs on the one-port block took at most 103 s (see Shortened Verilator runs). The Verilator runs of the other top-level tests have not been measured since the drain window became short, so ``TEST_TIMEOUT`` is not yet checked against them. In ``make regress`` every limit is at least 3,600 s (``REGRESS_TIMEOUT``). Every run without a longer limit of its own has passed within 1,200 s in its simulator, so this is at least three times its time. Three benches carry limits for full runs (``timeout NAME full``): ``tb_servo_target`` 10,800 s and ``tb_p2p_6`` 5,400 s in both simulators, three times the limits within which they passed (``tb_servo_target`` took 2,737 s of wall time on eight ports in Verilator and ``tb_p2p_6`` 485 s of processor time), and ``tb_pps_loop`` 6,000 s in the simulator, three times the 1,981 s of wall time of its last run there, and 11,760 s in Verilator, three times the 3,906 s that its 625,008,283 cycles take at the slowest pace seen for the optimised build (160,000 cycles a second, Speed). After its summary the runner lists every run and build that took more than a third of its limit (``margin under three``), which marks a limit to raise. A build is stopped after ``BUILD_TIMEOUT`` (10,800 s), because the shared build of the default block ran past 2,700 s of wall time with two jobs on the loaded host.

The limits were set from simulator runs. The Verilator runs of the top-level tests with the short drain window have not been checked against ``TEST_TIMEOUT``, and no limit was checked against the full Verilator runs on eight ports of ``make regress``, four of which took more than a third of their limit in processor time (Results, make regress). After its summary the runner lists every run and build that took more than a third of its limit (``margin under three``), which marks a limit to raise. A build is stopped after ``BUILD_TIMEOUT`` (10,800 s), because a shared build of the default block has run past 2,700 s of wall time on two jobs of a loaded host.

Verilator builds
----------------

A cycle of the block costs Verilator several times what it costs the simulator. Verilator evaluates the clocked logic of every unit in every cycle, busy or idle, and the servo tests send one exchange every 4,096 cycles, so most of their cycles are idle. A profile of ``tb_servo_target`` built alone in Verilator (``perf record`` at 499 samples a second) put 82 % of the processor time in the block's clocked logic, 6 % in sampling the assertions, 5 % in the testbench and 3 % in Verilator's runtime library. Of the clocked logic, the eight ports' shims took 43 % of the samples and the timestamp store's banks 31 %, whose per-entry loops Verilator unrolls with the line and branch counters of each entry inside. The model of the one-port block is a fifth of the C++ of the default block (9.5 MB against 44.4 MB, as ``make lint`` reports them).

The table gives the first 64 exchanges of ``tb_servo_target``, with the earlier post-reset window of 524,288 cycles (about 787,000 cycles in all), in three builds of the bench alone. Each was built and run once by hand with the Verilator command of ``make test`` of that time, on a loaded host, and no make target measures these figures.

.. csv-table::
   :header-rows: 1
   :widths: 52 16 16 16

   "Verilator build of ``tb_servo_target``", "build (cpu s)", "run (cpu s)", "cycles per cpu s"
   "``OPT_FAST=-O1 OPT_SLOW=-O0``, line coverage", "506", "162", "4,860"
   "as above, without coverage", "315", "149", "5,270"
   "``OPT_FAST=-O2`` and Verilator's ``-O3``, line and user coverage", "993", "190", "4,150"

The larger code at ``-O2`` ran no faster and took twice as long to build, so the shared builds are compiled at ``-O1`` (``-O0`` for the code that runs once). A unit bench built alone is a different case. Its testbench drives the unit from module tasks, which Verilator inlines at every call, and ``tb_ts_store`` holds 35 MB of C++ in its initial process alone. The table gives one build and run of ``tb_ts_store`` at each level, each made once by hand with the command of ``make test`` and a build folder of its own, on a loaded host.

.. csv-table::
   :header-rows: 1
   :widths: 52 16 16 16

   "Verilator build of ``tb_ts_store``", "build (cpu s)", "run (cpu s)", "together"
   "``OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1``", "788", "4", "792"
   "``OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1``", "267", "42", "309"

A build of one bench is therefore compiled at ``-O0`` (``VERILATOR_BENCH_CFLAGS``), with the runtime library at ``-O1``, and the shared builds at ``-O1`` (``VERILATOR_CFLAGS``). The other unit benches have not been measured at both levels. Verilator groups its C++ into as many files as the build has jobs, so a build on two jobs compiles two very large files, and whether a fixed number of groups (``--output-groups``) is cheaper has not been measured. The unit benches keep Verilator's inlining, because their tasks reach the module's variables by hierarchical reference, and ``tb_ts_store`` does not build with ``-fno-inline-funcs`` (28 errors).

The gate reads the line and branch points of ``rtl/`` and the testbench's cover points only. ``dv/coverage_scope.vlt`` turns line coverage off in the testbench, in the shared builds' wrappers and in Verilator's own std package, and the covergroups and cover statements, which are user coverage, are still counted. This took the coverage counters of ``tb_ts_store`` from 87,634 to 35,203.

The compiler cache pays only for Verilator's runtime library (``verilated``, ``verilated_cov``, ``verilated_covergroup``, ``verilated_threads`` and ``verilated_timing``), because the model's own files differ from one file list to the next and are compiled in every build. ``.ci/run`` installs ccache, and the cache starts empty in a clean build folder.

Processor seconds are a fair measure of a run on a loaded host, but not of a build. ``tb_ts_store`` built with the flags of ``make test`` (no compiler cache) at a load average of 30 to 40 took 720 s of processor time to build and 45 s to run, against 267 s and 42 s in the table above. Build figures are therefore compared only between builds made side by side on the same host.

Shortened Verilator runs
------------------------

The simulator runs every bench in full in CI. In Verilator, which is there for coverage, the servo benches run on the one-port block (``// block verilator: rtl/fz_ports1.f``), since their subject is one time base steered through port 0 and does not depend on the port count, and ``tb_servo_target`` also stops after its first 128 exchanges (``// args verilator: +exchanges=128``). That run still checks every servo command against the double-precision model and every Sync's edge, and it writes ``servo target not judged`` to its log, since the simulator's full run judges the target. ``tb_malformed`` and ``tb_collide`` run on the one-port block in Verilator too.

.. csv-table::
   :header-rows: 1
   :widths: 40 30 30

   "bench", "Verilator in CI", "the simulator in CI"
   "``tb_servo_target``", "one port, 128 of 1,512 exchanges", "eight ports, 1,512 exchanges"
   "``tb_servo_modes_1`` to ``tb_servo_modes_7``, ``tb_cov_servo_tb1`` to ``tb_cov_servo_tb3``, ``tb_servo_step``, ``tb_servo_sw_slew``", "one port, whole stimulus", "eight ports, whole stimulus"
   "``tb_malformed``", "one port, whole stimulus (1,854 checks)", "eight ports, whole stimulus (10,447 checks)"
   "``tb_collide``", "one port, whole stimulus", "eight ports, whole stimulus"
   "``tb_servo_pps_first``, ``tb_servo_hold_first``", "one port, whole stimulus", "not run in CI (eight ports, whole stimulus, in ``make regress``)"

On the one-port block in Verilator (``make test TESTS="tb_servo_* tb_cov_servo_* tb_ports1_*" SIMS=verilator``, seed 1) the shared build took 345 s of processor time, ``tb_servo_target`` 24 s and the other servo benches 28 to 102 s each, against 450 to 800 s on eight ports.

The five negative path delay benches (``tb_corner_negative``, ``tb_corner_negative_tlv`` and ``tb_corner_negative_tb1`` to ``tb_corner_negative_tb3``) run on eight ports in Verilator, although their subject is one slave context on port 0 that steers one time base. On the one-port block all five pass in 14 to 15 s of processor time each, but the eight-port run of ``tb_corner_negative_tb2`` hits 44 line and branch points of ``rtl/`` that its one-port run misses, in the edit units, the header walker, the peer-delay units, the receive parser, the exchange context and the servo, and 40 of them are hit by none of the five one-port runs. Whether the other runs of ``make test`` hit them has not been measured, so these benches move only once ``make coverage`` passes on a whole ``make test`` with them on the one-port block.

``make coverage-full`` runs the benches that a line shortens in Verilator, in full and on their own block, into ``build/full``, and compares the two sets of runs, each merged with the other Verilator runs of ``make test`` (which must have run). It writes the line, branch and cover points that only one of the two sets hits to ``build/full/compare.txt``. It does not check that ``rtl/`` is unchanged since the runs that it compares, and it counts the coverage of failed runs. It has not been run, so the points that only the full Verilator runs hit are not known. The full runs are the same commands as the Verilator runs of those benches in ``make regress``, where all fifteen passed (Results), but their coverage has not been compared with that of the shortened runs.

CI
--

``make ci`` runs ``make lint`` (Verilator and slang on the five builds, and the format check, side by side on ``LINT_JOBS`` cores), ``make test``, ``make elab`` (design rules of synthesis on the five builds), ``make coverage``, ``make formal`` and ``make mutants-ci``, each even after an earlier one has failed. It writes the wall and processor seconds of each step, counting every process that the step waited for, to ``build/ci-STEP.time``, prints them after the step and prints their sums before the tests' summary line ``N passed, M failed``. ``.ci/run`` installs the packages and runs ``make ci``.

CI has a hard limit of 120 minutes, and a CI machine may have two cores. ``make ci`` must therefore spend at most about 5,000 processor seconds on the eight-core host and end within 60 minutes on two cores (``taskset -c 0,1 .ci/run``). Both are missed (Results). The runner deletes a Verilator build's objects once its binary is linked (Running), and the build folder of a whole ``make test`` peaked at 0.91 GB (Results, One make test on two cores).

Post-reset drain window
-----------------------

The block's post-reset drain window lasts ``RESET_DRAIN_CYCLES`` cycles, 2^19 in the product. The testbench builds the block with a window of 1,024 cycles (``SHORT_RESET_DRAIN`` in ``fz_top_env_pkg``), so a test that waits for the end of the window before its traffic waits about 2,000 cycles instead of 525,000. The harness parameter ``RESET_DRAIN_CYCLES`` holds the length that the block was built with. Every wait for the end of the window (``wait_reset_drain``), every watchdog and every prediction of a frame spoiled by the window is derived from it, and so is the environment's allowance for spoiled transparent frames.

The testbench predicts that the post-reset window spoils an event message when the shim reads the window for it in a cycle below ``RESET_DRAIN_CYCLES``, counted from the first cycle after reset (``reset_drain_for`` in the harness). It takes that cycle from the Transmit shim chapter (Classification), which reads the drain windows when the walker pulses ``o_type_valid``, one cycle after the word that completes PTP octets 4 to 7 (Receive parsing chapter). The Drain section of that chapter names the same cycle.

A test of the window carries ``+define+FZ_DEFAULT_DRAIN`` in its file list. The simulator compiles every test on its own, and there the block of such a test keeps its default length while the testbench expects the registers chapter's 2^19 cycles, so the product's window is checked against a value that does not come from the design. Verilator builds the same test with the other top-level tests around one block, whose window is the short one, and runs the same stimulus against 1,024 cycles. A second Verilator build of the whole block for these tests would cost several hundred processor seconds.

.. csv-table::
   :header-rows: 1
   :widths: 22 12 12 54

   "test", "simulator", "Verilator", "why"
   "``tb_drain``", "2^19", "1,024", "The window is its subject. Each run checks that the event messages for which the shim reads the window in its last cycle leave spoiled and those read in the next cycle leave intact, in four encapsulations, so the default length is checked to the cycle in the simulator and the short one in Verilator."
   "``tb_tc``", "2^19", "1,024", "Copies forwarded inside the window must leave spoiled and count in TX_DRAINED. With the short window the first copies leave after it."
   "``tb_review_6``", "2^19", "1,024", "Frames released about 150,000 cycles after a reset must leave spoiled. With the short window they must leave intact."
   "``tb_cov_tags``, ``tb_cov_roles``", "2^19", "1,024", "The whole run lies inside the default window, which DRAIN_STATUS must show. With the short window DRAIN_STATUS must show it closed, and the time-base windows that the configuration opens still spoil every event message of a mapped domain."
   "``tb_runts``", "2^19", "1,024", "Its first phase must end inside the window, where drain spoils leave frames behind them without a request set, and the run fails unless the model predicts refusals and drain spoils. The short window ends before the configuration does, so both phases run after it and neither case is checked there."
   "every other top-level test", "1,024", "1,024", "It waits for the end of the window before the frames it judges, or it judges them with the window's length."

The tests of the DRAIN_DONE interrupt (``tb_swq``, ``tb_peer`` and ``tb_corner_negative_tb1`` to ``tb_corner_negative_tb3``) run the short window, since the interrupt is raised when the window ends, whatever its length. The unit test ``tb_regs`` checks ``o_drain.all`` of ``fz_regs`` at its default of 2^19 in every cycle.

The table gives the processor seconds of ``tb_corner_epoch4``, which is mostly the window, with the block's default window and with the short one, each run twice by ``make test TESTS=tb_corner_epoch4 SIMS=simulator`` on a loaded host (the runner's ``times.tsv``). The simulator's figure includes its compilation of the test.

.. csv-table::
   :header-rows: 1
   :widths: 40 30 30

   "run of ``tb_corner_epoch4``", "window of 2^19 cycles (cpu s)", "window of 1,024 cycles (cpu s)"
   "simulator", "43.2, 47.7", "21.3, 21.9"
   "Verilator", "not measured", "not measured"

The Verilator figures were not measured, because Verilator builds of the whole block for them did not finish on that host. At the 4,350 cycles per processor second of ``tb_servo_target``, a window of 2^19 cycles would cost Verilator about 120 processor seconds per test that waits it out, which is an estimate and not a measurement.

Runs in CI and in make regress
==============================

``make test``, which CI runs, runs every bench once in Verilator, whose runs give the coverage that ``make coverage`` judges. A bench also runs in the simulator only where its file list holds the line ``// ci sims: verilator,simulator``. The runner stops before the first build if such a line leaves out Verilator or names a simulator that the Makefile does not define. ``make regress`` runs every bench with its whole stimulus on its own block in both simulators, ``tb_pps_loop`` included, and is run before each release. ``SIMS=`` and ``ALL_SIMS=1`` name the simulators in place of these lines, so ``make test TESTS=tb_drain SIMS=simulator`` runs that bench in the simulator. ``make test PLAN=1`` prints every run that the same command would make, with its build and what shortens it, and runs nothing.

A simulator run stays in CI for one of three reasons:

* The bench starts from unknown state or judges unknown values. The simulator is four-state and starts only the block from random state, so only there can an unknown value reach the block's ports, which the reset benches, the units' ``$isunknown`` assertions and the register port checker's rules on unknown valids and payloads judge (Invariants).
* The bench carries the concurrent assertion of a formal property (Formal proofs). Each such assertion runs in the simulator in at least one bench of CI that drives its unit.
* The bench measures a target under Measured results in the README, and Verilator runs it shortened. The simulator's run is then the full measurement.

A unit bench's line ``// params NAME: -GNAME=VALUE`` sets parameters of its top module in simulator NAME, and ``FULL=1`` leaves it out, as it does the ``args`` and ``block`` lines (Running). Benches whose file lists come to the same files, defines and parameters around the same top module share one build. ``tb_ts_store`` therefore runs in Verilator on four ports from the build of ``tb_ts_store_ports4``, which is then the same simulation as that of ``tb_ts_store_ports4``. Its eight-port store is still simulated in CI, by the simulator's run of ``tb_ts_store`` and by the top-level tests of the default block. ``make coverage`` gave the same 1,030 of 1,043 line points, 1,292 of 1,314 branch points and 321 of 321 cover points with the four-port run as with the eight-port one.

Every build holds ``VERILATOR_JOBS`` cores, at most ``TEST_JOBS``. It starts on all of them as soon as one core is free, and no other build or run starts until the cores it took are free again, so a build never compiles on fewer cores than it was given. A bench built alone keeps its C++ in two groups (``VERILATOR_BENCH_GROUPS``), because Verilator splits a model into one group per job and a unit bench built on six jobs took about twice the processor time of the same bench built on one or two.

.. list-table::
   :header-rows: 1
   :widths: 24 20 18 38

   * - bench
     - Verilator in CI
     - simulator in CI
     - why the simulator runs it in CI
   * - ``tb_servo_target``
     - one port, 128 of 1,512 exchanges
     - eight ports, full
     - The servo target, which the shortened run does not judge. The full run also carries ``a_meas_queue_room`` of ``fz_xchg`` with measurements taken by the servo.
   * - ``tb_reset``, ``tb_env_reset``, ``tb_lean_reset``
     - full
     - full
     - Reset benches, from unknown testbench state, on the default and lean blocks.
   * - ``tb_short_reset``
     - full, one port
     - full, one port
     - Six blocks from random power-up state, released from resets of one to three edges.
   * - ``tb_collide_buffer``, ``tb_collide_guard``
     - full, one port
     - full, one port
     - They force AXI4-Lite requests of their own onto the pins, which the register port checker holds to known valids only in the simulator.
   * - ``tb_fifo``
     - full
     - full
     - ``a_order`` and ``a_ready_full`` of ``fz_fifo``.
   * - ``tb_edit``
     - full
     - full
     - ``a_framing_kept``, ``a_no_edit_delay`` and ``a_unrequested_kept`` of ``fz_edit``.
   * - ``tb_edit_wide``
     - full
     - full
     - The same assertions of ``fz_edit`` at 8 lanes, which no other bench of CI builds.
   * - ``tb_phc``
     - full
     - full
     - ``a_time_ns_range`` and ``a_forward`` of ``fz_phc_base``.
   * - ``tb_regs``
     - full
     - full
     - ``a_one_response``, ``a_bvalid_stable``, ``a_rvalid_stable`` and ``a_no_unrequested`` of ``fz_regs``.
   * - ``tb_xchg_ctx``
     - full
     - full
     - ``a_one_in_flight``, ``a_interlock``, ``a_applied_once`` and ``a_pending_bound`` of ``fz_xchg_ctx``.
   * - ``tb_ts_store``
     - four ports, the build of ``tb_ts_store_ports4``
     - eight ports, full
     - The assertions of ``fz_ts_bank`` (``a_key_unique``, ``a_hit_key``, ``a_hit_data``, ``a_owner``, ``a_consume_once``, ``a_held``, ``a_note_after_entry``, ``a_order_room``, ``a_occupancy``, ``a_read_taken``), ``fz_ts_store`` (``a_note_order``, ``a_note_place``, ``a_note_queued``, ``a_no_note_overflow``, ``a_compare_wait_bound``, ``a_result_one_client``) and ``fz_ts_merge`` (``a_order``, ``a_one_grant``, ``a_serve``) at the product's eight ports.
   * - ``tb_follow_up``
     - full
     - full
     - ``a_fifo_room`` and ``a_owed_matches`` of ``fz_xchg_credit``, with 32 two-step master contexts owing Follow_Ups.
   * - ``tb_gen_order_wait``
     - full
     - full
     - ``a_stream_stable``, ``a_frame_ends`` and ``a_sw_served`` of ``fz_msg_gen``, with a software request waiting behind 64 frames.
   * - ``tb_swq``
     - full
     - full
     - ``a_bucket_bound`` of ``fz_msg_rx``, with a port's token bucket on.
   * - ``tb_cdc_fifo``
     - full
     - full
     - The assertions of ``fz_cdc_fifo`` behind the two-clock proofs of its order and readiness, from random state under both resets.
   * - ``tb_cdc_hold``
     - full
     - full
     - The assertions of ``fz_cdc_hold`` behind the proof that a value is taken whole.
   * - ``tb_pps_reset``, ``tb_pps_reset_rise``
     - full
     - full
     - The assertions of ``fz_pps`` (``a_adjusted_ns`` among them) from random power-up state under resets of one to three cycles and a later one.
   * - ``tb_servo_modes_1`` to ``tb_servo_modes_7``, ``tb_cov_servo_tb1`` to ``tb_cov_servo_tb3``, ``tb_servo_step``, ``tb_servo_sw_slew``, ``tb_malformed``, ``tb_collide``
     - one port, whole stimulus
     - not run
     - Moved to ``make regress``, which runs them on eight ports in both simulators. CI runs none of them on eight ports.
   * - every other bench
     - full, on its own block
     - not run
     - Moved to ``make regress``. The targets of ``tb_line_rate``, ``tb_burst``, ``tb_follow_up_peer`` and ``tb_slaves`` are measured in CI by their full Verilator runs.

Every top-level bench of the table includes the harness around the whole block, so every assertion of the block's units also runs in the simulator in each of them. The mutant runs of ``make mutants-ci`` stay in the simulator, and every row stays in CI. Where a row's test has no simulator run in ``make test`` (``tb_peer``, ``tb_master``, ``tb_tc``, ``tb_e2e``, ``tb_wrap``, ``tb_p2p_store``, ``tb_servo_step``, ``tb_pps_in``, ``tb_servo_modes_7``, ``tb_servo_modes_1`` and ``tb_servo_busy``), the mutant runner runs its baseline in the simulator itself. No test, cover point or mutant row leaves CI, and the coverage gate judges the same Verilator runs as before, one per bench.

Coverage
========

Verilator builds every test with line coverage, and each of its runs writes ``coverage_<seed>.dat`` beside the run's log in ``build/test/verilator/<test>/``. A line point is a block of statements and a branch point is one arm of an ``if``, ``case`` or conditional operator, so the figures count blocks and arms rather than source lines. ``make coverage`` runs no simulation. ``scripts/coverage.py`` reads the files that ``make test`` left, merges every point of ``rtl/`` over all instances, builds and runs (a point is hit when any of them counted it), and writes the share hit per unit, every excluded point per reason, every unhit point and every cover point to ``build/coverage/summary.txt``. A coverage file more than a minute older than the log of its run was left by an earlier run (Verilator writes the file just before the last lines of the log). It is left out, and the summary lists it.

The gate passes when at least 90 % of the line points and 90 % of the branch points of ``rtl/`` are hit (``COVERAGE_LINE_TARGET`` and ``COVERAGE_BRANCH_TARGET`` in the Makefile) and every cover point of the testbench is hit or listed as a known issue. It fails when any of these holds:

- no coverage file is found, or a file does not begin with Verilator's header line, ends inside a line or holds a line that cannot be parsed
- a file under ``rtl/`` changed after the oldest run that wrote a coverage file, since its points then name the old lines
- a row of the exclusion file is malformed, its line no longer holds the text that the row gives, it matches no point, or it excludes a point that a run hit
- a covergroup declared under ``dv/`` left no points, because the build lacked ``--coverage-user`` or no test constructed it
- a build log holds Verilator's ``COVERIGN`` warning, which marks a cover construct that Verilator ignored
- an illegal bin was hit, a cover point was not hit and is not listed as a known issue, or a ``cover:`` line of the known issues names no cover point

Every excluded point is listed in ``dv/coverage_exclusions.tsv``, one row per line or range of lines, with the file, the kind of point (line, branch or both), a piece of the line's text and the reason. Only points that no legal stimulus can reach are excluded.

Verilator counts the bins of every covergroup when it builds with ``--coverage-user``, but ``get_coverage()`` returns 0 there, so the script reads the bins from the coverage files. A bin is named ``<group>.<coverpoint>.<bin>``, a cross bin ``<group>.<cross>.<bin>_x_<bin>`` and a cover statement ``<module>.<label>``. Bins of one covergroup are merged over its instances, and ignore, illegal and default bins are not counted. An unhit bin listed in ``dv/known_issues.txt`` as ``cover:<name> <reason>`` is printed as a known issue and does not fail the gate. A bin that no legal stimulus reaches is taken out of its covergroup, with the reason in the test plan, so the script keeps no waivers of its own.

Formal proofs
=============

SymbiYosys proves, at small sizes, the properties that random simulation reaches least often: those of the store, the queues and the exchange context pipeline, and those of the edit engine, the time unit, the generator, the registers and the software queue's token bucket. Each property is proved on the unit's own RTL, wrapped in a harness that sets the reduced parameters, drives every input freely within the unit's input rules, and holds symbolic values and the reference state of the property. The same property is written as a concurrent assertion at the end of the unit, with its own reference state, and runs in every simulation of the unit, unit benches and top-level tests alike.

Each proof is one file ``dv/formal/<unit>__<property>.sby`` with a ``# property:`` line, and a bounded proof also has a ``# depth: N`` line giving the depth and why it covers the unit's longest path. The harness of a unit is ``dv/formal/<unit>_formal.sv``, and one define per property selects its assertions. Yosys reads the RTL and the harness with ``read_slang`` and ``SYNTHESIS`` defined, so the units' simulation assertions are left out. The harness reaches the unit's registers by hierarchical name and states each property as immediate assertions, in a clocked block or, for the bank's notification proofs, in a combinational block. Yosys checks a clocked assertion one step late, so a k-induction of depth 1 assumes nothing of it, and these proofs check the values of the current step to make depth 1 a plain induction. The paths in ``[files]`` are relative to the project root, from which every proof runs. Assertions that an induction needs besides the property (lemmas) are proved in the same run.

``make formal`` (``scripts/formal.py``) runs every file in ``build/formal/<name>/``, ``FORMAL_JOBS`` at a time (all cores by default) and each for at most ``FORMAL_TIMEOUT`` seconds of wall-clock time (300). It prints one line per property, ``proved`` for a full proof (``mode prove``), ``bounded at depth N`` for a bounded one (``mode bmc``) or ``failed`` with the reason, and then the processor time of all proofs and the counts. Anything but a pass of SymbiYosys is a failure: a counterexample, a failed induction step, a time-out, a parse error, a missing tool or a file without its ``# property:`` line or with a depth line that differs from its options. A proof whose file has a ``# known issue:`` line and that ends in a counterexample is printed as a known issue with that line's reason and is not counted as failed. Any other outcome of such a proof, a pass included, counts as usual. ``FORMAL_ONLY="names or globs"`` runs a few. ``build/formal/summary.tsv`` holds the verdicts and processor seconds.

Unbounded proofs of the store, the queues and the exchange context use k-induction of depth 4 (depth 1 for the bank's notification proofs) with the SMT solver yices (bitwuzla where the table names it), or property-directed reachability (abc pdr) where the state is narrow. The harnesses assume what the units' own input assertions state:

* timestamp bank: inserts of one shim at least three cycles apart, the direction bit clear on RX inserts and set on TX inserts, a lookup compare only while insert stage 1 is empty, and the read in the cycle after the compare when it hit, as the store drives it. The proofs of key uniqueness, lookup data, entry ownership and occupancy let the releases of held entries arrive at any time for any index. The notification proofs put the store's output queue of four (``fz_ts_merge`` at one port) after each port stage and release an entry in the cycle after its notification is taken, as the store does
* timestamp store: the same insert rules for every port, and a lookup request stays offered, unchanged, until it is taken
* store queue merge: an offered item stays offered, unchanged, until it is taken
* exchange context: the port field of a request names a port of the build, and the servo takes only measurements that were sent
* Follow_Up credits: a credit is taken only while the count is not full

With one port the exchange context RAM holds four rows of 963 bits, which stay in flops, so its proofs run on the RTL RAM. Its flop form returns the old row to a read that meets a write of the same row, so a lost update shows as a stale row. With the interlock against the third stage removed from a copy of the unit, the proof of ``one_in_flight`` with a base case of depth 6 finds that counterexample.

Properties of the store, the queues and the exchange context
-------------------------------------------------------------

.. csv-table::
   :header-rows: 1
   :widths: 14 38 18 12 18

   "unit", "property", "parameters", "proof", "assertion in the unit"
   "fz_fifo", "every item leaves after exactly the items pushed before it, with its own data (nothing lost, nothing repeated, order kept), for one tracked item of any position", "WIDTH 8, DEPTH 4, 3 and 2", "proved, abc pdr", "``a_order``"
   "fz_fifo", "ready is low exactly while DEPTH items are held, and the count output is the occupancy", "WIDTH 8, DEPTH 4", "proved, abc pdr", "``a_ready_full``"
   "fz_ts_bank", "no two valid entries hold the same full key", "TS_DEPTH 4, order queues of 4, port stages of 2, software queue of 2", "proved, k-induction 4", "``a_key_unique`` checks every insert write against the valid entries, which with the keys held by ``a_owner`` is the same property"
   "fz_ts_bank", "a lookup hit reads back the entry stored under its key, with one symbolic key and the symbolic entry that every insert under it carries", "as above", "proved, k-induction 4", "``a_hit_key``, ``a_hit_data``"
   "fz_ts_bank", "a stored entry stays valid with its key and data until exactly one of a lookup hit (after which it is read once), aging or a flush. An entry with a pending notification does not age, and once freed it is held, neither compared nor free, until the one release of its index", "as above", "proved, k-induction 4", "``a_owner``, ``a_consume_once``, ``a_held``"
   "fz_ts_bank", "a notification offered by the port stage or the output queue names an entry that has been valid since its write, with the port and the key of that entry (one symbolic entry)", "as above, with an output queue of 4 per destination", "proved, k-induction 1 (bitwuzla)", "``a_note_after_entry`` at the port stage"
   "fz_ts_bank", "every pending entry has exactly one place in its order queue, its port stage or the output queue, or is being released in the cycle after its notification was taken, and each destination takes the notifications in insert order (nothing lost, nothing repeated)", "as above", "proved, k-induction 1", "``a_note_order``, ``a_note_place`` and ``a_note_queued`` in fz_ts_store"
   "fz_ts_bank", "an order queue is never full when a notification is pushed into it", "as above", "proved, k-induction 1", "``a_order_room``"
   "fz_ts_bank", "``o_note_overflow`` of the bank never pulses", "as above", "proved, k-induction 1", "``a_no_note_overflow`` in fz_ts_store, on the store's output"
   "fz_ts_bank", "the occupancy output equals the number of entries stored, taken or held one cycle earlier", "TS_DEPTH 4", "proved, k-induction 4", "``a_occupancy``"
   "fz_ts_store", "a lookup's result reaches its own client by the sixth cycle after the lookup is taken, a hit carries the entry stored under the looked-up port and key (symbolic port, key and entry), and the RAM read of a hit never meets an insert write of its bank", "NUM_PORTS 1 and 2 (one and two banks), TS_DEPTH 4", "proved, k-induction 4 (bitwuzla)", "in parts: ``a_compare_wait_bound`` and ``a_result_one_client`` in fz_ts_store, ``a_read_taken`` and ``a_hit_data`` in fz_ts_bank"
   "fz_ts_merge", "items leave the merged queue once each, with their data, in the order they were taken, and at most one port is served per cycle", "NUM_PORTS 2, WIDTH 8, DEPTH 4", "proved, abc pdr", "``a_order``, ``a_one_grant``"
   "fz_ts_merge", "an offered item is taken whenever the output queue has room, and a waiting port is passed over by fewer items than there are ports", "NUM_PORTS 2 and 3, DEPTH 4", "proved, abc pdr", "``a_serve``"
   "fz_xchg_ctx", "no two read-modify-writes of one context are in flight together, and every read of a context returns the row last written to it", "NUM_PORTS 1 (four contexts)", "proved, k-induction 4", "``a_one_in_flight``, ``a_interlock``"
   "fz_xchg_ctx", "every event taken is written back exactly once, two cycles later, to its own context with its own kind, at most one event is taken per cycle, and nothing else is written", "NUM_PORTS 1", "proved, k-induction 4", "``a_applied_once``"
   "fz_xchg_ctx", "measurements sent towards the servo and not yet taken never exceed the 16 places of the measurement queue", "NUM_PORTS 1, MEAS_DEPTH 16", "proved, k-induction 4", "``a_pending_bound``, and ``a_meas_queue_room`` in fz_xchg"
   "fz_xchg_credit", "a Follow_Up deadline is never pushed into a full deadline queue, the queue holds one deadline per owed credit, and credits run out only at eight owed", "FOLLOW_UP_CREDITS 8", "proved, abc pdr", "``a_fifo_room``, ``a_owed_matches``"

The bank's port stage and software queue depths, the store's output queue depth, the measurement queue depth, the descriptor queue depth and the number of Follow_Up credits are package constants or local parameters, so they are proved at their real values. Bank depth (and with it the order queues), port count, queue depth and width are module parameters and take the reduced values above. No parameter was added to the RTL. The notification proofs of the bank compare the chain of order queue, port stage and output queue of each destination with a reference queue of entry indexes in insert order, and count the places of every entry. The four of them share these lemmas, so each proves the place property too.

Each of these assertions has been negated in a copy of the RTL, and in the simulator ``tb_ts_store_ports1`` then failed on each one of the bank and the merge, ``tb_xchg_ctx`` on both of the context and ``tb_fifo`` on the queue's ``a_order`` (the queue's ``a_ready_full`` was not tried). The notification assertions (``a_held``, ``a_note_after_entry``, ``a_note_order``, ``a_note_place`` and ``a_note_queued``) were negated together, and ``tb_ts_store_ports1`` reported each of them. These negated copies were run in the simulator only. The assertions compare keys only in the cycles that need them. In the simulator ``tb_burst`` took 35 s with them against 32 s without, and ``tb_ts_store`` 24 s against 14 s (seed 1, before the notification assertions), where a form that compared every pair of valid keys in every cycle took 120 s for ``tb_burst``.

Properties of the edit engine, time unit, generator, registers and software queue
-----------------------------------------------------------------------------------

Each property below is proved by SymbiYosys on the unit's own RTL, read with ``read_slang``, inside a harness in ``dv/formal/<unit>_formal.sv`` that sets the reduced parameters, leaves every input free except for the stated assumptions, and holds the shadow state. The harness states the property as immediate assertions. Reset is assumed in the first cycle only, and the harness may take it again at any later cycle. The same property stands as a concurrent assertion at the end of the unit, so it is checked in every top-level test in both simulators.

.. csv-table::
   :header-rows: 1
   :widths: 12 34 14 16 24

   "unit", "property", "parameters", "proof", "assertion in the unit"
   "``fz_regs``", "Each write address with its data and each read address taken is answered exactly once. A whole write waits at most two cycles and a read one cycle for its response once no earlier response of its kind is outstanding (``fz_regs__one_response``).", "``NUM_PORTS`` = 2", "unbounded (abc pdr)", "``a_one_response``"
   "``fz_regs``", "``bvalid`` and ``rvalid`` stay high with ``bresp`` and ``rresp`` unchanged until taken (``fz_regs__response_held``).", "``NUM_PORTS`` = 2", "unbounded (abc pdr)", "``a_bvalid_stable``, ``a_rvalid_stable`` (with ``rdata``)"
   "``fz_regs``", "``rdata`` and ``rresp`` stay unchanged while ``rvalid`` is high and ``rready`` low (``fz_regs__rdata_held``).", "``NUM_PORTS`` = 2, read multiplexer output cut", "unbounded (abc pdr)", "``a_rvalid_stable``"
   "``fz_regs``", "``bvalid`` is high only while a write address and its data are taken and not yet answered, and ``rvalid`` only while a read address is (``fz_regs__no_unrequested``).", "``NUM_PORTS`` = 2", "unbounded (abc pdr)", "``a_no_unrequested``"
   "``fz_phc_base``", "``o_time`` nanoseconds stay below 10^9 under any commands whose set-time and step values have nanoseconds below 10^9, as the time unit gives them (``fz_phc_base__ns_range``).", "none (one time base)", "unbounded (abc pdr)", "``a_time_ns_range``"
   "``fz_phc_base``", "With no set-time or step in the last 12 cycles, ``o_time`` is greater than in the cycle before, except where the seconds wrap modulo 2^48 (``fz_phc_base__forward``).", "none", "bounded, depth 30", "``a_forward``"
   "``fz_msg_gen``", "A beat offered on the generated-frame stream stays offered, with ``tdata``, ``tkeep``, ``tlast`` and ``tuser`` unchanged, until ``tready`` takes it (``fz_msg_gen__stream_held``).", "``NUM_PORTS`` = 2, ``USE_IPV6`` = 0", "unbounded (abc pdr)", "``a_stream_stable``"
   "``fz_msg_gen``", "Every frame on the generated-frame stream ends with ``tlast`` within 64 beats: a beat offered after 63 beats of its frame were taken carries ``tlast`` (``fz_msg_gen__frame_ends``).", "``NUM_PORTS`` = 2, ``USE_IPV6`` = 0", "unbounded (k-induction 2, yices)", "``a_frame_ends``"
   "``fz_msg_gen``", "While a software request waits at the head of its queue and 64 frames of other classes have been taken since it got there, no descriptor of the second or third class is taken, and the request is taken in every cycle in which no frame is taken and unsent and no Follow_Up descriptor is offered (``fz_msg_gen__sw_served``).", "``NUM_PORTS`` = 2, ``USE_IPV6`` = 0", "unbounded (k-induction 2, yices)", "``a_sw_served``"
   "``fz_msg_rx``", "On every port whose bucket is on, the frames that pass the bucket in any window of cycles are at most ``rate_burst`` plus the tokens that the period counter gives in the window's earlier cycles. Lowering ``rate_burst`` starts every window again (``fz_msg_rx__bucket``).", "``NUM_PORTS`` = 2, tokens of 8 bits and period counters of 24 bits as in the unit, parser and software queue cut", "unbounded (k-induction 2, yices)", "``a_bucket_bound``"
   "``fz_edit``", "Under any requests, the control bits of every output word and the characters on its control lanes, starts and terminates included, are those of the word taken 12 cycles earlier (``fz_edit__framing_kept``).", "``USE_IPV6`` = 0", "unbounded (abc pdr)", "``a_framing_kept``"
   "``fz_edit``", "Every word of a frame that has had no request when the word leaves equals the word taken 12 cycles earlier, FCS included, for every input sequence, starts in consecutive cycles among them (``fz_edit__unrequested_kept``).", "``USE_IPV6`` = 0", "bounded, depth 24 (abc bmc3)", "``a_unrequested_kept``"
   "``fz_edit``", "With no request since reset, every output word equals the word taken 12 cycles earlier (``fz_edit__no_edit_delay``).", "``USE_IPV6`` = 0", "bounded, depth 28", "``a_no_edit_delay``"

The word taken is the input word, or an idle word up to the first start after reset, as the Edit engine chapter gives. ``fz_edit`` is the smallest module that holds the 12-cycle line, since ``fz_edit_frame`` only keeps the requests of one frame.

The depth of the time base proof covers a set-time in cycle 1 to any value, which reaches ``o_time`` by cycle 11 (four command stages, the offset stage, four load stages and the skew), followed by 16 checked cycles in which every rate and slew command given from cycle 2 reaches the output. The depth of the edit engine proof without requests covers two passes of the 12-word line after reset. Without requests the RTL loads no slot, select, difference or CRC register, so the output depends only on the words in the line. Both are bounded because abc pdr did not finish on them within five to seven minutes of wall-clock time on a shared host. The proof of frames without requests makes no assumption on the spacing of start characters. A word checked in step 24 entered the line in step 12, so every frame that started before it, up to 11 of them one cycle apart, has taken, kept, given back or been refused a request set inside the trace. The same harness on the earlier design, whose two sets served alternate frames, fails at step 15, where after four starts within 12 cycles a spoil request for the fifth frame inverted an FCS byte of the first (Design review, L4). abc pdr gave no result on the property within 10 minutes on a shared host, so the proof is bounded.

In simulation the engine numbers frames at their start and keeps, for each, whether it has had a request and whether it has had an edit request (``i_corr_apply``, ``i_ovr_valid`` or ``i_spoil``) while it was the head frame. ``a_no_edit_delay`` checks every gap word and every word of a frame without an edit request, and ``a_unrequested_kept`` every word of a frame without any request, for every frame of the run. Each engine prints at the end of every run how many frames left with every word checked by each assertion. In ``tb_line_rate`` (``make test TESTS=tb_line_rate SIMS=simulator``, seed 1) each of the 16 engines checks 299 frames with both assertions, 4,784 in all, since that traffic carries no request. In ``tb_follow_up`` (same command, seed 1) ``a_no_edit_delay`` checked 793 frames and ``a_unrequested_kept`` 30, all in the transmit engines, and the receive engines checked none.

Cut points and lemmas
~~~~~~~~~~~~~~~~~~~~~

Two proofs of this group cut part of the unit. A cut signal is free in every cycle, so the proof covers more behaviour than the unit has, and a pass still holds for the unit. The proof of ``rdata`` held cuts ``exec_data``, the output of the register read multiplexer, in the proof script (``cutpoint``) before ``prep``. The property does not depend on the value read, and with the whole multiplexer the model took 4.5 minutes to build, most of it in Yosys' ``check`` pass. The bucket proof reads ``fz_msg_rx_parse``, ``fz_msg_rx_swq`` and ``fz_ram_1r1w`` as black boxes and cuts their outputs (``cutpoint -blackbox``), so a decided frame of any port, type, tag and queue room may come in any cycle. It assumes only that a good decided frame names a port of the build, which the parser guarantees. ``dv/formal/fz_macro_boxes.sv`` holds port-only modules of the register file macros, so that the RAM wrapper's macro branch elaborates before it is cut.

The three k-inductions state their lemmas in the harness, and every lemma is proved with the property. The tlast proof keeps, beside each entry of the output queue, the place in its frame of the beat in that entry, and ties these places to the frame count at the stream, the beat counter, the stage register and the queue's pointers. It therefore covers the whole path from the slot to the stream and does not rest on the proofs of ``fz_fifo``. The service proof ties the generator's own count to the harness count, and the round-robin pointers to their three legal values. The bucket proof keeps the largest excess of passed frames over tokens of any window ending in the current cycle, and proves that this excess plus the tokens in the bucket never exceeds ``rate_burst`` and that the harness's period counter equals the unit's. The bound is a limit, not the exact behaviour: the unit also loses a token that comes while the bucket is full and a frame takes one in the same cycle, which the bound allows. The exact admissions are checked in simulation by ``tb_swq`` against the model's bucket.

Each proof of this group has been shown able to fail in a scratch copy of the tree that was not committed:

.. csv-table::
   :header-rows: 1
   :widths: 24 52 24

   "proof", "change in the copy", "result"
   "``fz_regs__rdata_held``", "``rdata_r`` loaded from the read multiplexer in every cycle", "counterexample at step 4 (abc pdr)"
   "``fz_msg_gen__frame_ends``", "software frames never end (no ``tlast`` and no end of the slot), lemmas removed, bounded run of depth 80 with abc bmc3", "counterexample at step 68, a software frame of 64 beats without ``tlast``"
   "``fz_msg_gen__sw_served``", "replies taken ahead of a forced software request, with the count of 64 lowered to 2 in the package and the harness, bounded run of depth 20", "counterexample at step 4, a reply taken after two frames"
   "``fz_msg_rx__bucket``", "a frame takes no token while the bucket holds one token only, lemmas removed, bounded run of depth 10", "counterexample at step 2, two frames through a bucket of one token"
   "``fz_ts_store__lookup_banks2``", "a hit's data read from bank 0 whatever its bank", "induction step failed at depth 4, and a bounded run of depth 11 gave a hit with the wrong entry at step 8"

The concurrent assertions ``a_bucket_bound`` and ``a_sw_served`` were negated in a copy of the RTL, and in the simulator ``tb_swq`` then failed on ``a_bucket_bound`` (ports 1, 3 and 4) and ``tb_gen_order_wait`` on ``a_sw_served``. ``a_rvalid_stable`` and ``a_frame_ends`` were in the units before these proofs and were not negated again, and the negated copies were run in the simulator only.

Results of the proofs
---------------------

The results of the CI run are given under Results. The table gives the processor seconds of every proof in one ``make formal FORMAL_JOBS=2`` on a shared eight-core host at a load average of 32 to 49 (``build/formal/summary.tsv``), made before the CI run, when the edit engine's proof of frames without requests was bounded at depth 40 (it is now bounded at depth 24 and took 43 s alone) and the one-bank store lookup ran on yices. The three edit engine proofs took 131 s together in ``make formal FORMAL_ONLY='fz_edit*' FORMAL_JOBS=2``.

==============================  ==========================================  =============================  ===============================================
proof                           size                                        result                         processor seconds
==============================  ==========================================  =============================  ===============================================
``fz_edit__framing_kept``       USE_IPV6 0                                  proved                         37
``fz_edit__no_edit_delay``      USE_IPV6 0                                  bounded at depth 28            15
``fz_edit__unrequested_kept``   USE_IPV6 0                                  bounded at depth 40            118
``fz_fifo__order``              WIDTH 8, DEPTH 4                            proved                         2
``fz_fifo__order_depth2``       WIDTH 8, DEPTH 2                            proved                         1
``fz_fifo__order_depth3``       WIDTH 8, DEPTH 3                            proved                         8
``fz_fifo__ready``              WIDTH 8, DEPTH 4                            proved                         1
``fz_msg_gen__frame_ends``      NUM_PORTS 2, USE_IPV6 0                     proved                         11
``fz_msg_gen__stream_held``     NUM_PORTS 2, USE_IPV6 0                     proved                         58
``fz_msg_gen__sw_served``       NUM_PORTS 2, USE_IPV6 0                     proved                         9
``fz_msg_rx__bucket``           NUM_PORTS 2, parser and software queue cut  proved                         2
``fz_phc_base__forward``        one time base                               bounded at depth 30            28
``fz_phc_base__ns_range``       one time base                               proved                         14
``fz_regs__no_unrequested``     NUM_PORTS 2                                 proved                         23
``fz_regs__one_response``       NUM_PORTS 2                                 proved                         24
``fz_regs__rdata_held``         NUM_PORTS 2, read multiplexer cut           proved                         26
``fz_regs__response_held``      NUM_PORTS 2                                 proved                         24
``fz_ts_bank__data``            TS_DEPTH 4                                  proved                         42
``fz_ts_bank__key_unique``      TS_DEPTH 4                                  proved                         4
``fz_ts_bank__note``            TS_DEPTH 4                                  proved                         14
``fz_ts_bank__note_overflow``   TS_DEPTH 4                                  proved                         11
``fz_ts_bank__occupancy``       TS_DEPTH 4                                  proved                         2
``fz_ts_bank__order_room``      TS_DEPTH 4                                  proved                         10
``fz_ts_bank__owner``           TS_DEPTH 4                                  proved                         19
``fz_ts_bank__place``           TS_DEPTH 4                                  proved                         9
``fz_ts_merge__order``          NUM_PORTS 2, WIDTH 8, DEPTH 4               proved                         3
``fz_ts_merge__serve``          NUM_PORTS 2, DEPTH 4                        proved                         1
``fz_ts_merge__serve_ports3``   NUM_PORTS 3, DEPTH 4                        proved                         1
``fz_ts_store__lookup``         NUM_PORTS 1, TS_DEPTH 4                     proved                         99 (yices, since moved to bitwuzla, 27 s alone)
``fz_ts_store__lookup_banks2``  NUM_PORTS 2, TS_DEPTH 4                     proved                         43
``fz_xchg_credit__room``        FOLLOW_UP_CREDITS 8                         proved                         45
``fz_xchg_ctx__applied_once``   NUM_PORTS 1                                 proved                         5
``fz_xchg_ctx__meas_room``      NUM_PORTS 1, MEAS_DEPTH 16                  proved                         5
``fz_xchg_ctx__one_in_flight``  NUM_PORTS 1                                 failed (time-out after 300 s)  64 (proved in 22 s when run alone)
==============================  ==========================================  =============================  ===============================================

``make formal`` limits each proof by wall-clock time (``FORMAL_TIMEOUT``, 300 s), so a heavily shared host fails proofs that finish well within it on free cores, as ``fz_xchg_ctx__one_in_flight`` did in the run above. At load averages above 80 even the processor seconds of a proof rise, and proofs that take 1 to 2 s on free cores (``fz_fifo__order_depth2``, ``fz_msg_rx__bucket``) took over 30 s and reached the limit. No proof has found a counterexample in the design. The counterexamples seen while the harnesses were written came from the harnesses. The bank's notification proof runs on bitwuzla, because with yices it did not finish within the limit, where bitwuzla proves it in 15 s.

Limits of the proofs
--------------------

* The store lookup is proved with one and two banks of four entries, not with the eight banks of the default build. With yices the two-bank induction did not finish within 360 s of wall-clock time and the one-bank proof took 58 to 99 s, against 43 s and 27 s with bitwuzla, so both run on bitwuzla.
* ``fz_fifo`` is proved in its flop form. Its RAM form, which a queue of more than 4,096 bits takes, maps to macros under synthesis and has no model in the proofs. Its ``a_order`` and ``a_ready_full`` assertions run in simulation in both forms, and ``tb_fifo`` has one configuration in the RAM form.
* Queues and the merge are proved with 8-bit items. Their logic moves data without looking at it, so the width does not change the argument, but the proofs do not cover other widths.
* Every proof starts from reset. Behaviour from an arbitrary state before the first reset is not covered.
* The harnesses read the units' internal registers by name. A renamed register makes its proof fail to parse, which ``make formal`` reports as a failure.
* The notification proofs cover one bank with the store's output queue at one port. The merge of several ports is proved on its own, and the store's ``a_note_order``, ``a_note_place`` and ``a_note_queued`` check the whole chain of every port in simulation only. The store's ``o_note_overflow`` pulse counter is not in a proof, and its ``a_no_note_overflow`` runs in simulation.
* The bank proofs other than those on notifications let the release of a held entry arrive at any time, which covers more than the store can do but does not tie a release to a taken notification. The place proof ties them.
* The store lookup's assertion in simulation is split: ``a_compare_wait_bound`` bounds the wait that makes the six cycles, ``a_result_one_client`` the routing, and the bank's ``a_read_taken`` and ``a_hit_data`` the read and its data. The client of a result and its six-cycle bound are not checked in one assertion.

The following properties are not proved:

* every byte outside the requested fields unchanged within a frame that has requests (``fz_edit``), which needs a model of the frame offsets. The control lanes, the frames without requests and the exact delay without requests are proved.
* the order, loss and duplication of records in the software queue (``fz_msg_rx_swq``). The queue's output buffer is an ``fz_fifo`` in flops (four entries), but its metadata queue is built on a memory, which ``read_slang`` elaborates with the macro branch of ``fz_ram_1r1w``, and its frame data sit in a memory of 1,024 words addressed by pointers of the unit.
* any property of the servo, which has no proof and is held to the double-precision model in simulation (Targets and the servo model).

Test plan
=========

.. csv-table::
   :header-rows: 1
   :widths: 16 40 24 20

   "test", "what it checks", "covers", "cover points"
   "``tb_env``", "builder against parser for every message type and encapsulation, CRC check value, model arithmetic against the parser's independent checksum (receive edit, one-step Sync over IPv4 and IPv6), XGMII and stream round trips, pcap through tshark, and rejection of the negative pcap", "the environment itself", "every message type, 0 to 2 tags, all encapsulations"
   "``tb_line_rate``", "300 frames each way on every port, 60 % at the minimum gap, mostly 64 octets, some that only resemble PTP. Every output word equals the input word 12 cycles earlier, idle in cycles 0 to 11, and every frame's latency, bytes and preceding gap are measured and reported", "requirement targets (shim latency, gaps), Receive shim and Transmit shim chapters (Delay line)", "minimum gap, terminate lanes 0 to 3, tagged frames"
   "``tb_drops``", "every drop reason on every port (XGMII error inside and in place of the terminate, FCS, bit errors, versionPTP, short header, messageLength against type and frame, domain, IPv4 options and fragment, UDP length, IP packet past the frame, IPv6 extension headers), plus good, general and non-PTP frames. Output unchanged word for word, every port and global counter read over AXI4-Lite against the model, no duplicate insert from a good frame that follows a bad one with the same key. Each malformed frame is sent alone, and every port counter, every global counter, the status registers and STORE_OCCUPANCY of every bank must read as before it except its own drop counter, which gains one. Every one of these reads must be answered OKAY, and no measurement may reach the servo while the frame passes", "Receive parsing chapter, invariant on malformed frames", "each drop reason on each port, all encapsulations"
   "``tb_runts``", "on every port both ways, 80 bursts of one to six runts of 1 to 15 words and crowds of runts nine or ten words apart ahead of a whole Sync (with and without a terminate, with error characters, starts two words apart, a start with no terminate, a terminate with no start) between one-step, two-step and transparent Syncs over Ethernet, UDP/IPv4 and UDP/IPv6, half inside the post-reset drain window. Every word on ``o_mac_rx`` and ``o_pcs_tx`` equals the model of the shims' requests and the edit engine's two request sets, every data and control lane, and every port counter (drop reasons, ``TX_DRAINED``, ``TX_NO_TRAILER``, ``RX_EDIT_REFUSED``, ``TX_EDIT_REFUSED``), every global counter and STORE_OCCUPANCY read over AXI4-Lite equal the model. The run fails unless the model predicts refusals, drain spoils and edits with a set", "Edit engine chapter (Request sets, Short frames, FCS), Receive shim and Transmit shim chapters (Request timing, Drain), Receive parsing chapter (Framing, drop reasons of runts), invariant on malformed frames", "runts of every length, refused frames, cut frames with a spoil request"
   "``tb_malformed``", "on every port in both directions, event and general messages of every type over Ethernet (untagged, one tag, two tags), UDP/IPv4 and UDP/IPv6, each with one fault that a receive check names: versionPTP, messageLength below its type or past the frame or UDP length, an unmapped domain, IPv4 options, a first IPv4 fragment, a UDP length that differs from the IP payload, IPv6 extension headers, an error character inside the frame or in place of the terminate, a frame cut inside its common header or inside the body under a correct FCS, and a wrong FCS. Other frames stop being PTP through a changed EtherType (also a length below 0x0600), an unknown outer TPID, an inner 0x88A8 tag or a third tag, the IP protocol, the UDP destination port, the IP version, a later IPv4 fragment or an IHL below 5. Each of 120 rounds sends one frame per port and direction, and the message type and time base turn with the port, so every fault meets every message type. After each round every port and global counter, DRAIN_STATUS, IRQ_STATUS, IRQ_PENDING, TB_STATUS, SWQ_STATUS, SWTX_STATUS, the first word of both timestamp records, PORT_PEER_STATUS and PORT_LINK_DELAY of every port, TB_EPOCH_LO of every time base and STORE_OCCUPANCY of every bank must read as before, except the receive drop counter of the model's reason, which gains exactly one (none for a frame that is not PTP). The reason that the chapter gives for each fault must agree with the model's. Every frame must leave 12 cycles later equal to the receive or transmit model's frame, including the transparent edit of an E2E time base where the model makes one (a bad FCS stays bad), and a frame with an error character must leave as it entered. No measurement may reach the servo and no frame may appear on the generated stream. Three rounds of good frames then show that a received Sync raises DROP_NONE and STORE_OCCUPANCY, a Follow_Up raises DROP_NONE, and a transmitted Sync fills the software timestamp record. Frames with an error character are sent only in a time base without transparent edits, because the model does not predict edits past an error character, and the CPU path does not see these frames, so CPU_MALFORMED is not exercised here. No context has a role, so the check that nothing reaches the servo cannot be provoked here. ``tb_env_link`` sends damaged frames to a slave with the servo enabled", "Receive parsing chapter (Recognition, Checks and drop reasons), Receive shim chapter (Transparent edit, Timestamp insertion), Transmit shim chapter (Classification, Timestamp insertion), invariant on malformed frames", "each drop reason and each change that stops a frame being PTP, in every encapsulation, on every port, both ways"
   "``tb_tc``", "end-to-end transparent time base, Syncs and Delay_Reqs in every encapsulation flooded from port 0 to seven ports with random residence, roles rewritten while copies wait in the switch, a disabled port among the egress ports. Every output frame equals the model, every copy gains exactly its residence, zero IPv4 checksums stay zero, and one IPv4 and one IPv6 copy are planned so that the updated checksum computes to zero and must leave as 0xFFFF. Copies inside the post-reset drain window (with the default window) must leave with the FCS spoiled and be counted", "design review findings 1 (as changed to a per-time-base mode) and 4, transparent-clock invariant, drain window", "zero checksum kept, 0xFFFF sent, drain spoil, 0 to 2 tags"
   "``tb_reset``", "six resets at random points inside traffic on all ports both ways, on the CPU stream in (frame continued or abandoned across the reset, a new frame in cycle 0) and on AXI4-Lite. Outputs quiet while reset is held, the error character in the first reset cycle for a cut frame, the resynchronizing rule after reset word for word, no partial frame ending in a terminate, the abort beat as the first generated transfer, and a read offered in the first cycle after reset answered", "design review finding 7, Clock and reset section of the interface", "frame cut on output, input frame in progress at release, access in cycle 0"
   "``tb_short_reset``", "six one-port blocks in one run, every flip-flop from a random power-up value, released from resets of one, two and three edges with every input idle, then reset for one edge in mid-operation (after register writes, with a frame on each XGMII input cut by the reset at one of six points and a register access taken in the last cycle before it). While reset is held every ready, valid, ``o_irq`` and ``o_pps`` must be low, and every output must be known after the first reset edge. Both XGMII outputs are compared word for word with the reset rules (error column for a cut frame, idle until a start, 12 cycles of latency). After each reset a trapped frame of one beat from port 0 (eight octets, so malformed for its length and only counted) is offered from cycle 0 until it is taken. ``o_cpu_in_tready`` must be low in cycle 0 and high in every later cycle, and the beat must be taken in cycle 1. The first generated transfer must be the abort beat (by cycle 100, with ``i_cpu_out_tready`` random), no other beat may follow, and held beats must not change. A read of ID offered in cycle 0 must be taken in it, and every access must be answered two cycles after it is taken, with the reset values of ID, BUILD (bits 27:24 not judged), AGE, DRAIN_STATUS, IRQ_ENABLE, CLOCK_ID, TB_PPS_CTRL and TB_PPS_WIDTH, SLVERR and zero from an unmapped port, and written values read back. DRAIN_DONE must drive ``o_irq`` from cycle ``RESET_DRAIN_CYCLES`` + 2 until two cycles after its clear executes, and two 1PPS outputs, given a compensation that puts the threshold 2 to 6 µs after reset, must pulse in exactly the cycles that the free-running counter's formula gives. The units' assertions run throughout. Runs in CI in Verilator and in the simulator. Before the assertions stood down at an edge that samples the reset low (Assertions and short resets), the simulator also reported about 80 assertions at the release edge of a reset of one edge from random state and several more in cycles 0 to 5", "Interface (Clock and reset), CPU path (Streams, Framing, Stalls), Registers (Bus interface, Global registers, Drain windows, Interrupts), Pulse per second (1PPS outputs)", "reset of one edge from random state, frame cut at the output's start word"
   "``tb_e2e``", "one slave context on port 0 against a master with its own offset and a 40 ppm rate, one-step and two-step, over Ethernet, UDP/IPv4 and UDP/IPv6 with zero, one and two tags (18 phases of two exchanges). Every Delay_Req on the generated stream and on the link equals the frame built from the port's template, and every measurement taken by the servo equals the model's, computed from t1 and t4 in the master's frames, t2 and t3 from the time bus at the shims' capture cycles, the correction fields and the asymmetry", "requirement corner case on negative correctionField and negative path delay, Exchange protocol chapter (Measurements), CPU path chapter (Message contents)", "negative Sync and Follow_Up correctionField, a Delay_Resp correction that makes the path delay negative, an asymmetry that makes master to slave negative"
   "``tb_master``", "four master contexts (two-step on ports 0 and 2, one-step on 1 and 3) over Ethernet, UDP/IPv4 and UDP/IPv6 with zero to two tags, each answering a slave link partner's Delay_Req. Every generated Sync, Follow_Up and Delay_Resp equals the frame the model builds from the descriptor rules and the template, every frame on the link equals the transmit model's output, and the Follow_Up and one-step Sync timestamps satisfy the Follow_Up invariant. Once the traffic has ended and every Delay_Req and two-step Sync entry has been fetched, STORE_OCCUPANCY of every bank must read zero", "Follow_Up invariant, Timestamp store chapter (Occupancy), CPU path chapter (Message contents), Transmit shim chapter (Edits), the master's Delay_Resp steps", "one-step and two-step, negative Delay_Req correctionField, all encapsulations"
   "``tb_wrap``", "a two-step master whose sequenceId wraps: Sync 65534 with its Follow_Up lost, a late Follow_Up 65534 after Sync 65535, a held Follow_Up that completes a waiting Sync, a Follow_Up from a foreign clock, a duplicate one-step Sync, and a held Follow_Up released after the pending age has cleared the context. The slave context model (``fz_slave_model``) is fed the frames in wire order and must give exactly the measurements the servo takes and the identity discard count", "design review finding 8, requirement corner case on wrap, the exchange message model's first, second, third and sixth cases. The fourth and fifth cases (t3 after the Delay_Resp, a t3 miss, a stale t3) are driven by ``tb_exchange_late``.", "late, lost, early, duplicate and foreign messages across the wrap, and a two-step Sync whose body nanoseconds are out of range, which must not be discarded because its body is not used"
   "``tb_exchange_late``", "a slave context on port 0 of the two-port block, restarted for each case, takes one one-step Sync from its parent, and its first Delay_Req is kept in the switch. The generated stream is then held, twelve own two-step Syncs of a master context leave port 1, and the Delay_Req is let go, so its t3 waits in the store (see Late, missing and stale TX timestamps). STORE_OCCUPANCY of port 0 must read 1 while the stream is held and 0 once it moves, and every held Sync must get its Follow_Up, equal to the model's, after the release. Case 1: the parent's Delay_Resp and a copy of it arrive while t3 is held, IDENTITY_DISCARD must gain exactly one during the hold, no measurement may reach the servo before the release, and one after it. Case 2: port 0 is disabled for a few cycles while the entry is held, and a Delay_Resp sent after the release must count as an identity discard with no measurement. Case 3: the hold lasts past the next Delay_Req launch, and the measurement must pair the Sync with Delay_Req 1 and its response. Case 4, without a hold: the switch sends Delay_Req 0 twice before the Delay_Resp. In every case each Delay_Req equals the generator's frame, and the measurements and IDENTITY_DISCARD equal ``fz_slave_model`` fed in the order that the case sets. TS_DUPLICATE, TS_OVERFLOW, TS_AGED, NOTE_OVERFLOW and EPOCH_DISCARD must read zero at the end", "the exchange message model's fourth and fifth cases, Exchange protocol chapter (Slave: Delay_Req and Delay_Resp), Timestamp store chapter (Queues, Port disable, Occupancy)", "t3 after the Delay_Resp, t3 missed after a port disable, stale t3 after a launch, second t3 for one request, second Delay_Resp while t3 is held"
   "``tb_peer``", "the peer-delay responder on every port, one-step on even ports and two-step on odd ones, with templates in every encapsulation. Six Pdelay_Req per port from peers with random identities, sequenceIds and correctionFields (some negative), taken by the switch to the CPU port. Every Pdelay_Resp and Pdelay_Resp_Follow_Up on the generated stream equals the frame built from the responder's descriptor (Peer delay chapter, Responder) and the port's template, and every Pdelay_Resp on the link equals the transmit model's output. The follow-up's correctionField is the request's plus the response's TX count less the request's RX count", "Peer delay chapter (Responder), CPU path chapter (Message contents), Transmit shim chapter (Edits)", "one-step and two-step answers, negative correctionField, every encapsulation"
   "``tb_peer_copies``", "a two-step responder and the requester on port 1 of the two-port block, with the port's token bucket off. A peer sends a Pdelay_Req with a 12-octet organization extension TLV and one without, and answers the block's first Pdelay_Req two-step with a Pdelay_Resp and a Pdelay_Resp_Follow_Up that carry TLVs. Each Pdelay_Req must be answered with a Pdelay_Resp and a follow-up equal to the responder's descriptors, PORT_PEER_STATUS and PORT_LINK_DELAY must show the requester model's result from the answers with TLVs, and counters 19 to 26 the model's counts. The three messages with TLVs must reach software byte for byte, with record word 0 bit 19 set and, for the two event messages, the looked-up receive entry in the record, and the Pdelay_Req without TLVs must not. The token bucket and the queue's room check are not exercised on these copies (``tb_swq_tlv`` does so for Delay_Req)", "CPU path chapter (Classification, Software receive queue), Peer delay chapter (Responder, Matching, Link delay)", "copies of Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up"
   "``tb_pps``", "each time base set by software a few microseconds before a second boundary, with compensation zero, small, and above 10^9 (taken as 999,999,999), widths of zero and random, and one output disabled. Every cycle of ``o_pps`` equals the waveform computed from the time bus history by the crossing rule, including the crossing that the set-time itself makes", "Pulse per second chapter (1PPS outputs), Time bases chapter (set-time and epoch)", "crossing by set-time and by the second boundary, width zero, compensation clamp, disabled output"
   "``tb_pps_in``", "every time base takes its time from the 1PPS input (window off, glitch filter 3, random board delay), two set just before a second boundary and two just after. Six edges on ``i_pps``, and each measurement that the 1PPS unit hands to the servo (``i_pps_meas`` of ``u_servo``) equals the chapter's measurement from the bus time of the cycle in which the synchronized level first shows, less 314,573 and the board delay. That cycle is searched one to four cycles after the pin, and every edge must match at the same one", "Pulse per second chapter (Inputs, Timestamps, Reports)", "offsets on both sides of the second, board delay"
   "``tb_pps_servo``", "time bases 0 and 1 take their time from the 1PPS input with the settings of the Servo chapter's table, written through the registers, and are set 200 µs before a second boundary, 700 ns ahead of true time and 3,000 ns behind it. One edge at the true second. Each measurement and command equals the servo model's, the slew and the step appear on the time bus exactly as the Time bases chapter gives, and TB_STATUS, IRQ_STATUS and EPOCH_DISCARD read as specified (see A time base steered from the 1PPS input)", "Servo chapter (Measurements, Offset estimate and decision, 1PPS source), Pulse per second chapter (Reports), Time bases chapter (Slew, Step, Step epoch), Registers chapter (TB_STATUS, STEPPED)", "fresh slew of a time base ahead, step of a time base behind, one edge for two time bases"
   "``tb_pps_loop``", "unit slice of the time unit, the 1PPS unit and the servo over several simulated seconds (``make pps-servo``, not in the default run). Every measurement and command against the servo model, and the time error at every edge once the first slew has ended within the Servo chapter's bound", "Servo chapter (1PPS source, Slew guard, PI filter, Double-precision model), Pulse per second chapter (Inputs, Timestamps, Expected-second window)", "slew guard dropping the next edge, PI updates at L = 28, oscillator error of ±10^-10"
   "``tb_pps_reset``", "96 instances of the 1PPS unit alone (``dv/unit/pps``), each from its own random power-up state, in four groups of 24: a reset of one, two or three cycles, and a reset of one cycle followed by a second one in mid-operation, taken while a report and a measurement wait with their readies low and output 0 is in a pulse. The time bus runs at 3.2 ns a cycle, and the configuration is the registers' reset values until the outputs and then the input are switched on. From the cycle after each reset no valid or reject pulse may appear without an edge, and every output equals the crossing rule's waveform. One edge on ``i_pps`` after each reset must give one report with the chapter's four timestamps and epochs and one measurement per time base with ``source_pps``, the level seen two (or three) cycles after the pin. A waiting report or measurement must stay unchanged until the reset and must not reappear after it. The unit's own assertions run throughout. The inputs change at the falling clock edge, and ``tb_pps_reset_rise`` runs the same bench with every input changed just after the rising edge", "Interface chapter (Clock and reset), Pulse per second chapter (1PPS outputs, Inputs, Timestamps, Reports)", "resets of one to three cycles from power-up, a reset with a report, a measurement and a pulse pending, timestamps that borrow into the seconds and across their wrap"
   "``tb_drain``", "nine kinds of frame on the transmit path of every port: Sync of a mapped domain, Sync, Delay_Req over UDP/IPv4, Pdelay_Req over UDP/IPv6 and a tagged Pdelay_Resp of an unmapped domain, a Follow_Up, a Sync sent to UDP port 320, a Sync with versionPTP 1, and a frame that is not PTP. One round goes unconfigured from the first cycles after reset, and three rounds in random order follow the configuration, inside the post-reset window where it leaves room (the default window) and after it otherwise. At the window's end, four event messages (L2, UDP/IPv4, UDP/IPv6, one VLAN tag) are timed so that the shim reads the window for them in its last cycle, and four more so that it reads it in the cycle after. Every frame on the link equals the transmit model's output, its FCS is spoiled exactly when the model spoils it, the first four leave spoiled and the second four intact, DRAIN_STATUS shows the windows, and TX_DRAINED of every port equals the model's count", "Transmit shim chapter (Drain), Registers chapter (Drain windows)", "event messages of an unmapped domain and with failed header checks spoiled, general messages and port 320 kept"
   "``tb_cov_tags``", "every tag depth (none, one, two) with every encapsulation and event message (Sync, Delay_Req, Pdelay_Req, Pdelay_Resp) into both shims of each port in turn, with no edit asked for, and every drop reason in each encapsulation that can carry it. The receive output must equal the input 12 cycles earlier word for word, every transmit frame must equal the transmit model's output (its FCS spoiled, since the run lies inside the time-base drain windows that the configuration opens and, with the default window, inside the post-reset window, which DRAIN_STATUS must show), and the ten receive counters of every port must read the model's counts", "Receive parsing chapter, Receive shim and Transmit shim chapters (Delay line, Drain)", "tag depth by encapsulation and event message through each shim, drop reason by encapsulation"
   "``tb_cov_roles``", "every port a master of one time base (one-step on even ports and two-step on odd ones, changed over halfway), a slave of a second, and a transit port of an end-to-end and a peer-to-peer transparent time base, with port templates in every encapsulation and tag depth. Every one-step Sync must carry its egress time and every Follow_Up the egress time of its Sync, every port must send at least three one-step Syncs, Follow_Ups and Delay_Reqs, and each transit frame must leave the seven other ports with the transparent-clock invariant. Own one-step Syncs from the switch side over UDP/IPv4 (non-zero checksum) and over UDP/IPv6 without compensation octets must be counted by TX_NO_TRAILER as the model gives", "Transmit shim chapter (Edits), CPU path chapter (Message contents), Follow_Up and transparent-clock invariants", "every time base role on every port, every checksum case of the transmit shim"
   "``tb_cov_store``", "one bank filled with 70 Delay_Req timestamps that no consumer takes: STORE_OCCUPANCY must read 64, TS_OVERFLOW 6 and TS_DUPLICATE 0, and the TS_OVERFLOW interrupt must be raised and cleared by a write of one. Disabling the port must empty the bank without an aging count. On another port a slave's own Delay_Req leaves one cycle after a partner's Delay_Req arrives, with the offset swept by one cycle either way, so that the RX and the TX insert of one bank fall in the same cycle (checked on the monitors' terminate cycles), and the bank must keep every partner entry with no insert refused", "Timestamp store chapter (Insert, Port disable, Occupancy), Registers chapter (Interrupts)", "full bank, overflow, flush, RX and TX insert in one cycle"
   "``tb_cov_exchange``", "a slave context gets a Delay_Resp from its parent for another requester, then two exchanges, the first with a software step between the Sync and the Delay_Req. IDENTITY_DISCARD and EPOCH_DISCARD must each gain exactly one. A master context answers a requester whose sequenceId wraps from 0xFFFF to 0, and both Delay_Resps must carry the request's sequenceId and requestingPortIdentity. Six software frames of 512 octets are then sent 10 to 60 cycles after a Delay_Req each, and every one must appear on the generated stream as written, beside the six Delay_Resps. Last, the generated stream is held while a master context launches a Sync and a Delay_Req arrives, and on release the Delay_Resp must leave in the cycle after the Sync's last beat", "Exchange protocol chapter (Delay_Resp, Exchange), Time bases chapter (Step epoch), CPU path chapter (Arbitration and output)", "response for another requester, epoch mismatch, wrap of the requester's sequenceId, a response right behind a software frame and behind an event message"
   "``tb_cov_irq``", "a software transmit timestamp record and an input record of each event input. SW_TS and INPUT_TS must stay set after a write of one while the record is held and every word below the last has been read, and clear on a write of one once its last word has been read, and each record must carry its sequenceId, port or source. A reset is then asserted while an AXI4-Lite access is outstanding, and ID must read 0x465A0100 after it", "Registers chapter (Interrupts, Timestamp records), Pulse per second chapter (Reports), Clock and reset section of the interface", "level interrupts cleared, both event inputs, reset with an access outstanding"
   "``tb_cov_servo_tb1`` to ``tb_cov_servo_tb3``", "``tb_servo_modes_1`` (holdover and its end) on time bases 1, 2 and 3, with all of its checks", "as ``tb_servo_modes_1``", "every servo decision on time bases 1 to 3"
   "``tb_collide``", "requests that meet on one register or resource, each placed by cycle with accesses driven straight onto the AXI4-Lite pins. A read of DROP_NONE and a write of CONTROL bit 0 executed two cycles before to two after the counter's pulse (four cycles after a good frame's terminate), a read and a write of CLOCK_ID_LO offered up to two cycles apart, and a write of one to DRAIN_DONE executed three cycles before to two after its condition in cycle ``RESET_DRAIN_CYCLES``. After further resets ``o_irq`` must first be high in cycle ``RESET_DRAIN_CYCLES`` + 2, DRAIN_STATUS bit 0 must read one in cycle ``RESET_DRAIN_CYCLES`` − 1 and zero in the next, and DRAIN_DONE zero in cycle ``RESET_DRAIN_CYCLES`` and one in the next. A CTX_ROLE write restarts a drain window two cycles before to two after its last cycle with DRAIN_STATUS read in the last cycle of the new window and the one after. One TB_COMMAND write carries a snapshot, a set-time and a step of time base 0 and a step of time base 1, and TB_EPOCH_LO is read two cycles before to two after a step reaches the bus. SWQ_DATA is read back to back at three phases while records arrive. Every outcome is the Registers or Time bases chapter's, and the set-time, step and snapshot values come from the time unit's arithmetic and the time bus. Every software frame and record must arrive whole and in order.

   For SWTX_SEND the generated stream is held and requests are written until one is held. That must be the fourth, since the generator keeps one frame taken and unsent and two requests pending, and a further write must be refused with SLVERR. After the release one more write is made in each of 64 cycles, and SWTX_SEND is read in the cycle after each write. A write executed up to the cycle after frame 0's first beat must be refused, one executed after frame 1's first beat must be accepted, the refused writes must all come before the accepted ones and meet them in adjacent cycles, and every accepted request must be sent as written. Bit 31 must read one after every accepted write, and it must read zero after exactly one write, the last one refused, which is the write that met the generator's take of the held request.

   Four cases then reach other units. Port 0 becomes a master of time base 0, which is made end-to-end transparent, and own one-step Syncs over UDP/IPv4 and UDP/IPv6 must leave as the transmit model edits an own one-step Sync. A reset sets ``age_tick`` to 512 and ``age_limit`` to 2 before the first tick, and Syncs of port 0 with software timestamps insert entries that no lookup takes. An entry written two cycles before to two after a tick must expire at the second tick after its write when written before the tick and at the third otherwise, read on STORE_OCCUPANCY in the cycles after the expiry and on TS_AGED. A second insert of one key compared two cycles before to two after the tick that expires the first must be refused as a duplicate exactly when it is compared no later than that tick. A port disable executed from four cycles before to one after the insert's decision must leave the entry visible on STORE_OCCUPANCY in the first cycle that can show it exactly when the port is still enabled in the decision cycle. Each sweep must contain its collision (see Requests that meet in one cycle). In Verilator the bench runs on the one-port block (``// block verilator: rtl/fz_ports1.f``), since it uses port 0 alone", "Registers chapter (Bus interface, Concurrent requests, Drain windows, Counters, Interrupts, Step epochs, Software transmit buffer, Store status), Time bases chapter (Commands, Snapshot), CPU path chapter (Software queue, Software frames, Arbitration and output), Edit engine chapter (Request deadlines), Transmit shim chapter (Request timing, Edits), Timestamp store chapter (Aging, Port disable, Occupancy, Requests that meet)", "read and write offered together, clear and increment in one cycle, write of one and set in one cycle, window restarted in its last cycle, set-time with step, snapshot with commands"
   "``tb_collide_buffer``", "word 12 of transmit buffer 0 is written in each of 40 cycles after a send request of 64 octets, over the generator's read of the word. The frame must carry the word whole, old or new, and every other octet as written, the new word while the write comes early and the old one after that, with the two outcomes in adjacent cycles. It runs on the one-port block in both simulators (see Requests that meet in one cycle)", "CPU path chapter (Resource conflicts, Software frames)", "none of its own"
   "``tb_collide_guard``", "the servo bench on the one-port block in both simulators, with quiet links, a master 300 ns from the time base (ahead of it on seed 1, behind it on seeds 2 and 3), a window of one, no step threshold, no gate and ``interval_log2`` 8. The first measurement after reset makes the servo slew in cycle t + 12, and a software slew of 1,000 ns is executed on the pins in cycle t + 11, so both slews load the guard in cycle t + 14. The servo's command (amount −θ x 2^15 from the measurement), the command's execution, both answers and the cycle of both loads are checked. Every measurement checked inside the servo's guard must give no command, and every later one with its epoch current must give a command in cycle t + 12 or t + 20. At least one of those must lie inside the guard that the software slew would have loaded. Every servo command must agree with the double-precision model", "Servo chapter (Slew guard, Epoch check, Timeline), Time bases chapter (Commands)", "none of its own"
   "``tb_servo_busy``", "four time bases, each steered by its own slave context on its own port of the four-port block, complete their exchanges with Delay_Resps one cycle apart, so that three measurements wait while the servo works, in four rounds that rotate the order of arrival. Time bases 0 and 2 step on every measurement (window of one, step threshold 1,000 ns), and 1 and 3 end theirs in a rate command at its limit (kp 65,535, ki 0, the estimate taken from the window of the last three rounds). Each round reads TB_EPOCH_LO and TB_EPOCH_HI, the STEPPED bits, the snapshot time of each stepped time base against its master (within the timestamp rounding) and the rate of every time base from two snapshots, and the run ends with SERVO_CMD_DROPPED and EPOCH_DISCARD at zero. At the servo's boundary every measurement must be handed over once and in the order of arrival, its command presented in t + 12 or t + 20 and answered in the next cycle, ``o_meas_ready`` must be low until 12 cycles after the answer, and a waiting measurement must be taken 13 cycles after it. Every servo command must agree with the double-precision model, and a round in which no measurement waited fails", "Servo chapter (Measurements, Timeline, Commands and status), Exchange protocol chapter (Measurements)", "none of its own"
   "``tb_servo_pps_first``", "on the one-port block, time base 1 is steered from the 1PPS input, with the expected-second window off and an edge every 2,048 cycles, and time base 0 from a slave context on port 0. Both have a window of one, no gate, slew or holdover, and a step threshold that every measurement exceeds. Two calibration trials, which must agree, measure when each measurement reaches the servo, and 61 trials then place the 1PPS measurement from 30 cycles before to 30 cycles after the exchange measurement. Every trial must step each time base once (TB_EPOCH_LO and TB_EPOCH_HI, STEPPED) and report its edge. The exchange measurement, and the 1PPS measurement as its step command less 12 cycles, must be handed over in the cycles that the Servo chapter gives, the 1PPS measurement first when both are valid together and a waiting one 26 cycles after the other. The run fails unless both became valid in one cycle and a waiting exchange measurement was valid in the last busy cycle and in the first idle one", "Servo chapter (Measurements, Timeline), Pulse per second chapter (Expected-second window, Reports)", "none of its own"
   "``tb_servo_hold_first``", "on the one-port block, time base 0 runs PI updates on a slave context with a holdover timeout of 4,400 cycles and then falls silent, and a measurement of time base 1, or of time base 0 itself, is placed to become valid from two cycles before to three cycles after the request cycle, one trial per cycle. Each trial is judged by the cycle in which its measurement is seen valid. One handed over before the request withdraws it, and one valid in or after it must wait for the serve and the 17 cycles that follow. Every trial reads TB_STATUS, IRQ_STATUS (HOLDOVER and STEPPED), and for time base 1 TB_EPOCH_LO, TB_EPOCH_HI and its snapshot against its master within the timestamp rounding. At the servo's boundary no measurement may be taken in the serve cycle, the holdover rate command must come three cycles after the serve, and the waiting measurement must be handed over once, 17 cycles after it. Every servo command must agree with the double-precision model, and the run fails unless each set of trials has a measurement handed over before the request, one valid in the serve cycle and one valid while the servo works", "Servo chapter (Holdover, Measurements, Timeline)", "none of its own"
   "``tb_spec_rules``", "on the one-port block, without traffic. Every register of the block reads the value of its table after reset, the snapshot and epoch registers included, TB_EPOCH_HI before TB_EPOCH_LO, and DRAIN_STATUS and IRQ_STATUS inside the post-reset window. 31 unmapped addresses (unused offsets, the blocks of port 1, counter 29, global counter 11, STORE_OCCUPANCY of port 1 and addresses past the map) answer SLVERR and read zero, 20 writes of read-only registers and counters answer OKAY, and every register reads its reset value again after them. Address bits 1:0 are ignored, the transmit buffer reads zero after a write, 42 read-write registers written with ones keep exactly their listed bits, and strobes act per lane in TB_GATE, IRQ_STATUS and TB_COMMAND. A model of time bases 1 to 3 from the Time bases chapter, driven only by the commands written, must equal the time bus in every cycle (19,191 cycles) through a TB_COMMAND of zero, a step and set-time in a disabled lane beside a snapshot in an enabled one, a set-time with nanoseconds of 10^9, a rate word, a slew held at a bound of zero and run at a new bound, a step inside a slew, a set-time that ends a slew, and a set-time with a rate and a slew in one command. o_pps of time base 2 must follow the crossing rule, end its pulse in the first cycle in which ``pps_enable`` is clear and stay low after the enable returns. Pulses of the three inputs while they are disabled must give no record, no measurement and no count, and a pulse of one cycle on event 0 must be ignored with ``pps_filter`` 2 and reported with ``pps_filter`` 0. One 1PPS edge reaches time base 0 (servo enabled, window 4), which must change phase once, and time base 3 (``source_pps`` set, servo disabled), which must not change at all, with EPOCH_DISCARD zero", "Registers chapter (Bus interface, Address map, Global registers, Time base registers, Port registers, Context registers, Time-base commands, Counters, Step epochs), Time bases chapter (Rate word, Slew, Step, Set-time, Step epoch, Command timing, Snapshot), Servo chapter (Measurements), Pulse per second chapter (1PPS outputs, Inputs, Configuration)", "none of its own"
   "``tb_cpu_rules``", "the two-port block, with the bench's own model of the receive unit written from the CPU path chapter. Forty frames enter the trapped-frame stream, one for each rule: 2,048 and 2,049 octets, a middle beat with ``tkeep`` 0x7F, a last beat with ``tkeep`` 0 and 0x2F, ingress ports 3, 5 and 6, IPv4 with IHL 6 (also to UDP port 5000 and with protocol 6), a first and a later IPv4 fragment, IPv6 with a hop-by-hop header and with next header 6, UDP lengths that differ from the IP payload, IP packets that run past the frame, frames cut inside the UDP header and the PTP header, messageLength one below the minimum of six types and at the minimum of three, past an Ethernet frame and inside its padding, a domain held by two table entries and by an invalid one, a Delay_Req and a Sync for a context of role 3, and a Pdelay_Req with peer delay off. Every frame for software must be one record, in order, byte for byte and with the chapter's metadata, CPU_MALFORMED of each port must equal the model's count, and nothing may be generated. A Delay_Req for a master context must go to software while its port is disabled, and to the responder once the port is enabled, where DELAY_REQ_NO_TS counts it. Send requests of 0, 513 and 1,023 octets must be answered OKAY, leave SWTX_SEND bit 31 and SWTX_STATUS clear and send nothing, and a following request of 64 octets must leave as written. Port 0 then receives a Sync, Delay_Req, Pdelay_Req, Pdelay_Resp and Follow_Up under no role, a master and a slave context, peer delay on and software timestamps on, and STORE_OCCUPANCY must follow the insertion table of the Receive shim chapter. A Sync to UDP port 320, a Sync of an unmapped domain and a repeated key must leave no entry, TS_DUPLICATE must gain one, and a disabled port must empty its bank. Ten event messages leave port 1 of an E2E time base with the port's own identity, port 0's and another clockIdentity, under a master and a disabled context and with peer delay off and on. Each must be own, transparent or neither as the Transmit shim chapter classifies it, and leave equal to the transmit model. The requester of port 1 then runs with ``pdelay_interval`` 300 and a template with ``vlans`` 3. Its Pdelay_Reqs must leave exactly 1,024 cycles apart, each equal to the generator's frame with two tags, none may leave while time base 0 is unmapped, its timer must run on meanwhile, and its sequenceIds must count on from 0 across a cleared ``peer_enable``. Pdelay_Resps without an RX timestamp, mapped to time base 1, for port 0's identity, for another sequenceId and for the outstanding request, and then a Pdelay_Resp_Follow_Up, must raise PDELAY_FOREIGN by two and PDELAY_RESP_LATE, PDELAY_RESP_LOST and PDELAY_FU_LATE by one. PDELAY_RESP_LOST must count each request that a launch replaced without a response once, and a Pdelay_Req without an RX timestamp must get no answer. With the switch model on, a slave context of port 0 runs four exchanges with a one-step master while port 1 is the source of its time base for the first two. No measurement may reach the servo until the source moves to port 0, and the last two must equal the model's. A Sync of the domain that time bases 1 and 2 share, received on port 1 with software timestamps on, must reach software with the receive timestamp of time base 1. The context of role 3 then becomes a master with a Sync interval of 256 cycles, and its one-step Syncs must leave exactly 256 cycles apart as the generator builds them. After its role is written to disabled and back to master, their sequenceIds must start again at 0. Next, the generated stream is held until the generator has taken three of those Syncs, a Delay_Req of time base 1 arrives for the master context of port 0, and time base 1 is remapped to another domain once the Delay_Req has been trapped. After the release the Delay_Resp must carry the new domainNumber and equal the generator's frame from the model's RX timestamp. Time base 3 is then set to 10 µs before second 8, and a Sync of its domain arrives at port 1, whose ``rx_latency`` is 0xFFFFFFFF, less than 65,536 ns after that second. Its record must carry a timestamp in second 7 and equal the model's. Last, port 1 sends two own one-step Syncs with ``tx_latency`` 0xFFFFFFFF, one of the domain that time bases 1 and 2 now share, where only time base 1 has a master context on the port, and one of time base 3, set to leave less than 65,536 ns before second 10. Both must be own, equal the transmit model, and the second must carry an originTimestamp in second 10. Last, the stream is held again behind three Syncs taken by the generator, and 14 Delay_Reqs arrive for the master context of port 0. ``o_cpu_in_tready`` must first fall once 11 or 12 of them have been trapped, and after the release each must be answered once, equal to the model's Delay_Resp. The slave context of port 0 then runs two exchanges with a master 50,000 s ahead of it, and both measurements must equal the model's with both one-way terms saturated (master to slave −2 x (2^61 − 1), slave to master 2 x (2^61 − 1)). Four frames of 2,048 octets and one of 60 enter the trapped-frame stream for software while software reads nothing. SW_QUEUE_DROP must gain exactly one, the four must be read back byte for byte, and a frame sent once the queue has been read must be queued", "CPU path chapter (Framing, Parsing, Classification, Stalls, Software receive queue, Message contents, Encapsulation, Software frames), Receive parsing chapter (Domain table), Receive shim chapter (RX timestamp, Timestamp insertion), Timestamp store chapter (Insert, Port disable), Transmit shim chapter (Timestamp point, Classification, Edits), Exchange protocol chapter (Contexts and events, Configuration, Schedule, Measurements, Delay_Resp responder), Peer delay chapter (Launch, Matching, Responder)", "none of its own"

The benches that use the stand-in under ``dv/top/selfcheck`` (an ideal delay line with the block's ports, an abort beat after reset and a simple register responder) check the testbench code itself. They are not part of ``make test``.

``tb_wide_standin`` (``dv/top/selfcheck/wide_standin.f``) checks the wide environment against ``fz_standin_wide_top``, which holds the stand-in and adds the wide ports of the interface chapter, each an ideal delay of 12 wide cycles. Every wide port is driven both ways. On receive it carries frames of lengths 3 modulo 4 at line rate behind 5-octet gaps, back-to-back minimum frames in lane 4 and then in lane 0, mixed frames at the shortest legal gap, and then runts, error characters and starts that share the word of a terminate. On transmit it carries mixed frames and frames of 64 to 67 octets under the deficit idle count, and then the same damaged input. The bench requires every frame to leave 12 wide cycles and 12 wide periods later in the same lane, byte for byte, with its gap and error characters, and every output word to equal the input word 12 cycles earlier. It also holds the source to the chapters' figures with constants of its own: starts only in lanes 0 and 4, no legal receive gap below 5 octets and every back-to-back one the shortest legal, minimum frames 10 words apart, transmit gaps of 9 to 15 octets with a deficit that spans at most 3 over a run, gaps below 5 octets only before a start that shares its word, and start times that follow the drawn clock. The narrow entries of the wide ports must stay idle while frames enter them, and both pcap files (``tb_wide_standin_wide.pcap`` of the outputs and ``tb_wide_standin_wide_in.pcap`` of the inputs) must decode clean, while a copy of one frame with a broken FCS must be rejected. Its file list begins with a time scale of 1 ns with a precision of 1 fs, which every file of the bench then takes, because the wide period and its 100 ppm offsets are whole numbers of femtoseconds only. It has its own cycle watchdog (400,000 wide edges), and it does not assert a wide reset after the first one.

Rules of the registers, time bases, servo and 1PPS chapters
-----------------------------------------------------------

The normative rules of the Registers, Time bases, Servo and Pulse per second chapters were listed and each was looked up in this test plan, the later sections of this chapter, the benches' sources under ``dv/top`` and the unit benches ``tb_regs`` and ``tb_phc``. The look-up read the benches' descriptions and searched their sources for the registers and signals that each rule names. It did not rerun the benches. A unit bench checks the unit alone, and a rule that only a unit bench checks is named as such. Rules that a chapter states again in another form, and statements that hold by argument rather than in a cycle of the block (an epoch that never wraps), are not listed.

.. csv-table::
   :header-rows: 1
   :widths: 38 24 38

   "rule", "chapter (section)", "checked by"
   "handshakes of the five channels and the cycles in which a write and a read execute and answer", "Registers (Bus interface)", "``tb_collide`` (execution cycle of every access it places), ``tb_regs`` (random delays on every channel)"
   "outputs of the slave low in reset, a transfer offered in the first cycle after reset taken then", "Registers (Bus interface)", "``tb_reset``, ``tb_env_reset``, ``tb_cov_irq``, and the environment's check of the outputs during reset"
   "SLVERR for an unmapped address, a read returning zero and a write changing nothing, also for ports at or above ``NUM_PORTS``", "Registers (Bus interface, Address map)", "``tb_regs`` (eight ports), ``tb_regs_lean`` (five ports), ``tb_spec_rules`` (one port, every register read again after the writes)"
   "OKAY for a write of a read-only register, which changes nothing, and zero for a read of a write-only register", "Registers (Bus interface)", "``tb_regs``, ``tb_spec_rules``"
   "byte strobes in read-write, write-one-to-clear and command registers", "Registers (Bus interface)", "``tb_regs`` (random strobes, a command in lane 0 alone), ``tb_spec_rules`` (TB_GATE, IRQ_STATUS, and TB_COMMAND with lane 0 off on the time bus)"
   "a read and a write never in one cycle, the read first", "Registers (Bus interface)", "``tb_collide``"
   "address bits 1:0 ignored", "Registers (introduction)", "``tb_spec_rules``"
   "reset value of every register, BUILD from the parameters", "Registers (Global, Time base, Port and Context registers)", "``tb_regs``, ``tb_spec_rules`` (one port), ``tb_lean_p2p`` (BUILD without options)"
   "bits not listed read zero and ignore writes", "Registers (introduction and tables)", "``tb_regs`` (model of every field), ``tb_spec_rules`` (42 registers)"
   "TB_COMMAND presents its bits for one cycle with the shadow values, a write of zero presents nothing", "Registers (Time-base commands)", "``tb_regs``, ``tb_collide``, ``tb_spec_rules`` (on the time bus)"
   "snapshot registers zero after reset and loaded only by a snapshot command", "Registers (Time-base commands), Time bases (Snapshot)", "``tb_regs``, ``tb_collide`` (values of a command cycle), ``tb_spec_rules``"
   "link delay registers, and the registers that read zero without ``USE_P2P`` or ``USE_IPV6``", "Registers (Port registers)", "``tb_p2p_1`` to ``tb_p2p_6``, ``tb_lean_p2p``, ``tb_lean_ipv6``"
   "post-reset drain window of exactly ``RESET_DRAIN_CYCLES`` cycles, time-base windows started and restarted by CTX_ROLE and TB_TC_MODE writes", "Registers (Drain windows)", "``tb_drain``, ``tb_collide``, ``tb_regs``, ``tb_lean_tc``"
   "DRAIN_CYCLES of zero gives no window, and a change of DRAIN_CYCLES leaves a running window alone", "Registers (Drain windows)", "``tb_regs`` only (unit)"
   "counter gains one in the cycle after its pulse, read and clear against an increment, writes ignored", "Registers (Counters, Concurrent requests)", "``tb_collide``, ``tb_regs``, ``tb_spec_rules`` (writes), and every counter against the model in at least one bench (Links, the software queue and counters)"
   "STORE_OCCUPANCY in the cycle of the read", "Registers (Store status)", "``tb_collide``, ``tb_master``, ``tb_cov_store``"
   "an interrupt bit set in the cycle after its condition, ``o_irq`` in the cycle after, a clear meeting a set, IRQ_PENDING", "Registers (Interrupts, Concurrent requests)", "``tb_collide`` (DRAIN_DONE), ``tb_swq``, ``tb_regs``"
   "each interrupt bit raised, masked and cleared, level bits held while their level holds", "Registers (Interrupts)", "the benches of ``cg_irq`` (Cover points), ``tb_cov_irq``, ``tb_swq``. NOTE_OVERFLOW is never raised (below)"
   "software receive queue window, timestamp record buffers, record epoch words", "Registers (Software receive queue, Timestamp records, Step epochs)", "``tb_swq``, ``tb_cov_irq``, ``tb_collide``, ``tb_epoch_bits``, ``tb_record_order``, ``tb_pps_edges_2`` and ``tb_pps_edges_3``, ``tb_regs``"
   "TB_EPOCH_LO as the bus shows it, TB_EPOCH_HI held by the last read of TB_EPOCH_LO and zero before the first", "Registers (Step epochs)", "``tb_collide`` (reads around a step), ``tb_regs``, ``tb_spec_rules`` (zero after reset)"
   "transmit buffer writes, a request held until taken, bit 31, SLVERR while held, reads of the window zero", "Registers (Software transmit buffer)", "``tb_swtx``, ``tb_collide``, ``tb_collide_buffer``, ``tb_regs``, ``tb_spec_rules`` (read after a write)"
   "free-running time and count by the formula, nanoseconds below 10^9, domain times equal to F until the first command and growing in every cycle that is not a step cycle", "Time bases (Free-running counter and count, Domain time bases)", "``fz_time_checker`` in every top-level bench, ``tb_phc``"
   "software rate word used from the step cycle on", "Time bases (Rate word, Command timing)", "``tb_spec_rules``, ``tb_phc``. The servo's rate words: ``tb_servo_modes_1`` to ``tb_servo_modes_7``"
   "slew increments of at most ``slew_bound`` that end exactly, held at a bound of zero, a new bound from the increment of cycle n + 7", "Time bases (Slew)", "``tb_servo_modes_1`` to ``tb_servo_modes_7`` and ``tb_pps_servo`` (servo slews), ``tb_spec_rules`` (a software slew of each sign, the bound of zero, the new bound), ``tb_phc``"
   "a step cycle neither applies nor consumes the slew, a set-time clears the pending slew unless it carries one", "Time bases (Slew)", "``tb_spec_rules``"
   "step and set-time at a + 11, set_time over step, a step of zero, a step whose nanoseconds are 10^9", "Time bases (Step, Set-time, Command timing)", "``tb_collide``, ``tb_epoch_bits``, ``tb_corner_residence``, ``tb_servo_step``"
   "a set-time whose nanoseconds are 10^9 is ignored", "Time bases (Set-time)", "``tb_spec_rules``"
   "the epoch advances once per command that carries a step, set-time or slew, and not for a rate word", "Time bases (Step epoch)", "``tb_epoch_bits``, ``tb_spec_rules`` (set-time with rate and slew), ``fz_time_checker``. The carry into the high word: ``tb_phc`` only (forced)"
   "a servo command dropped exactly when software commands the same time base in that cycle", "Time bases (Commands)", "``tb_pps_edges_4``, ``tb_phc``"
   "commands of consecutive cycles, commands for several time bases in one cycle from both sources, value fields of clear action bits ignored, ``o_sw_slew_done`` and ``o_sw_slew_amount``", "Time bases (Commands, Command timing)", "``tb_phc`` only (unit). ``tb_collide`` writes commands for two time bases in one write"
   "a measurement for a time base whose servo is disabled has no effect and is not counted", "Servo (Measurements, Epoch check)", "``tb_spec_rules`` (1PPS)"
   "one-way terms limited to the 48-bit signed range", "Servo (Measurements)", "``tb_servo_modes_6``"
   "epoch check and discards, window, gate, estimate, step and slew values, fresh time base, PI filter and its limits, lock, holdover", "Servo (Epoch check to Holdover)", "the double-precision model in every servo bench (Targets and the servo model), ``tb_servo_modes_1`` to ``tb_servo_modes_7``, ``tb_servo_step``, ``tb_review_4``, ``tb_cov_exchange``, ``tb_corner_negative`` and its three time-base variants"
   "slew guard of the servo's and of software slews, and their meeting", "Servo (Slew guard)", "``tb_servo_sw_slew``, ``tb_collide_guard``, ``tb_pps_loop``"
   "one measurement at a time with ``o_meas_ready`` low while the datapath works, the 1PPS measurement first when both are valid, no measurement taken in the cycle that serves a holdover request, and a waiting measurement taken in the 13th cycle after the answer", "Servo (Measurements, Holdover)", "``tb_servo_busy``, ``tb_servo_pps_first``, ``tb_servo_hold_first``"
   "``stepped`` on the servo's own step, ``locked`` and ``holdover`` in TB_STATUS and the interrupts", "Servo (Commands and status), Registers (Interrupts)", "``tb_servo_modes_1``, ``tb_pps_servo``, ``tb_pps_edges_4``, ``tb_corner_negative`` and its variants"
   "1PPS source and the bound at the edges", "Servo (1PPS source)", "``tb_pps_servo`` (first decision), ``tb_pps_loop`` (``make pps-servo``, outside CI), ``make pps-servo-model``"
   "crossing rule, compensation and its clamp, one pulse per forward move, none for a backward one, width of at least one cycle, a crossing during a pulse restarting it", "Pulse per second (1PPS outputs)", "``tb_pps``, ``tb_pps_edges_1``, ``tb_spec_rules``"
   "an output low while ``pps_enable`` is clear, a pulse in progress ending at once", "Pulse per second (1PPS outputs)", "``tb_pps`` (output disabled throughout), ``tb_spec_rules`` (disabled during a pulse)"
   "inputs ignored while disabled, a filter of zero taken as one", "Pulse per second (Inputs)", "``tb_spec_rules`` (pulses of all three inputs while disabled, one event pulse of one cycle)"
   "synchronizer, glitch filter, timestamp less 314,573 and ``pps_in_delay``, expected-second window, reports and their drops, measurements for the time bases with ``source_pps``", "Pulse per second (Inputs, Timestamps, Expected-second window, Reports, Counters)", "``tb_pps_in``, ``tb_pps_edges_2``, ``tb_pps_edges_3``, ``tb_pps_edges_4``, ``tb_pps_servo``, ``tb_corner_pps``"
   "defaults of the 1PPS, servo and time-base fields", "Pulse per second (Configuration), Servo (Configuration)", "``tb_regs``, ``tb_spec_rules`` (read through the block)"

The slew bound rule is read with the Registers chapter's rule that the register unit drives a new value from the cycle after the write executes. For a write that executes in cycle e the time unit's field changes in cycle e + 1, and the new bound applies from the increment of cycle e + 8, which the block does. A copy of ``tb_spec_rules`` that expects it from cycle e + 7 fails.

No check covers the following rules.

.. csv-table::
   :header-rows: 1
   :widths: 44 24 32

   "rule", "chapter (section)", "why it is not checked"
   "counters wrap from 0xFFFFFFFF to zero", "Registers (Counters)", "no bench reaches 2^32 events or forces a counter"
   "NOTE_OVERFLOW counts and sets its interrupt bit", "Registers (Global counters, Interrupts)", "no stimulus makes a notification lost (Store notifications and occupancy)"
   "the generator discards a software request of length zero or above 512", "Registers (Software transmit buffer)", "no top-level bench writes such a length. ``tb_regs`` checks only that the register unit presents it"
   "BUILD of the default eight-port block and of the two-port and four-port blocks", "Registers (Global registers)", "read at the top level only on the one-port block and the block without options"
   "DRAIN_CYCLES of zero and a change during a running window, at the top level", "Registers (Drain windows)", "only the unit bench ``tb_regs``"
   "commands for several time bases from both sources in one cycle, value fields of clear action bits, ``o_sw_slew_done``, at the top level", "Time bases (Commands)", "only the unit bench ``tb_phc``"
   "a measurement from the source that ``source_pps`` does not name is dropped", "Servo (Measurements)", "no bench hands the servo a measurement of the other source"
   "``o_meas_ready`` low while the datapath works on a measurement that ends without a command (a gate reject, a discard or a decision without a command)", "Servo (Measurements, Timeline)", "no bench has a measurement wait behind one. ``tb_servo_busy``, ``tb_servo_pps_first`` and ``tb_servo_hold_first`` have measurements wait behind steps, rate commands and the entry into holdover"
   "no 1PPS measurement taken in the cycle that serves a holdover request", "Servo (Holdover)", "no bench has a 1PPS measurement valid in that cycle (Mutants)"
   "after a dropped servo command the state updates stand and a dropped slew leaves the time base fresh", "Servo (Commands and status, Offset estimate and decision)", "``tb_pps_edges_4`` provokes drops but does not compare its servo commands with the double-precision model"
   "a phase change in cycle t + 19 clears the lock count after the update", "Servo (Lock)", "no bench places a phase change in that cycle"
   "the width of a pulse is the one configured in cycle n − 1", "Pulse per second (1PPS outputs)", "no bench changes ``pps_width`` next to a crossing"
   "the filter of a disabled input held at level zero, and the expected-second flag cleared while the 1PPS input is disabled", "Pulse per second (Inputs, Expected-second window)", "no bench enables an input while its pin is high or disables the 1PPS input between two edges"
   "the expected-second flag cleared from cycle n + 5 after 10^9 + w ns", "Pulse per second (Expected-second window)", "not reached in the runs (Pulse per second)"
   "one measurement register per time base that a newer edge overwrites, waiting measurements offered in order of time base", "Pulse per second (Reports)", "no bench holds the servo's 1PPS input back"
   "the first flip-flop of the synchronizer resolving late", "Pulse per second (Inputs)", "metastability is not modelled in simulation"

``tb_spec_rules`` passes in both simulators. The pulse of time base 2 at the second boundary starts in cycle 17,613, and PPS_CTRL of the time base is written with zero so that the write executes in cycle 18,105. ``pps_enable`` is clear from cycle 18,106, and ``o_pps[2]`` is low from that cycle on, as the Pulse per second chapter (1PPS outputs) requires, because the 1PPS unit takes the enable as it will stand after the write. The bench fails on the release 1.0 RTL, which drove the output high for one cycle more.

Each check of the bench has been made to fail once in the simulator, with seed 1, on a copy with a wrong expected value or with the event removed, never committed, and each copy failed on the check it was meant for.

The 1PPS output case runs last, because Verilator stops a run at its first failed check, so the other checks still run there. With seeds 1 and 2 in the simulator the bench passes 207 checks and fails the one above. In Verilator every check before the last case passes, and the run fails the same check in cycle 18,106 and stops there, so only the closing check over the whole run does not run in Verilator.

Rules of the shim, store, CPU path and exchange chapters
--------------------------------------------------------

Each normative rule of the Receive shim, Transmit shim, Edit engine, Receive parsing, Timestamp store, CPU path, Exchange protocol and Peer delay chapters (a value, a limit, a counter, an order, a field edit, a refusal or a side effect) was looked up in this test plan and in the sources of the top-level benches. A rule is covered where a check of a bench compares what the rule gives, and the first table names the benches whose checks were found. The unit benches of the edit engine, the store, the exchange unit and the peer-delay unit are named where their own chapter says that they check the rule. Their sources were not read for this table, and no bench but ``tb_cpu_rules`` was run for it.

.. csv-table:: Rules and the checks that cover them
   :header-rows: 1
   :widths: 26 44 30

   "chapter (section)", "rule", "check"
   "Receive shim, Transmit shim (Delay line)", "12 cycles of delay, idle output in cycles 0 to 11, no frame dropped, gaps kept", "``tb_line_rate``"
   "Receive shim (Timestamp point, RX timestamp)", "timestamp, epoch and count of the capture less ``rx_latency``, with the seconds borrowed after a second boundary", "``tb_e2e`` (measurements), ``tb_swq`` and ``tb_epoch_bits`` (records), ``tb_cpu_rules`` (the borrow)"
   "Receive shim (Transparent edit), Peer delay (Use of the link delay)", "the frames that are edited, and the net amount with the asymmetry and the link delay", "``tb_tc``, ``tb_p2p_4``, ``tb_p2p_6``, transparent-clock invariant"
   "Receive shim (Transparent edit)", "a frame that fails a later check leaves with its edit, a bad FCS stays bad", "``tb_malformed``"
   "Receive shim, Transmit shim (Request timing), Edit engine (Request sets, Short frames)", "request cycles, refused frames, RX_EDIT_REFUSED and TX_EDIT_REFUSED", "``tb_runts``, ``tb_edit``"
   "Receive shim (Timestamp insertion)", "insertion by message, role, ``sw_timestamps``, ``peer_enable`` and ``enable``, none for a general message, UDP port 320 or an unmapped domain", "``tb_cpu_rules``, ``tb_malformed``"
   "Receive shim (Timestamp insertion)", "insertion four cycles after the terminate", "``tb_collide`` (the tick sweeps are placed from it)"
   "Receive shim, Transmit shim, Edit engine (Reset)", "error column in the first reset cycle, idle until the first start", "``tb_reset``, ``tb_env_reset``, ``tb_edit``"
   "Transmit shim (Classification)", "own by {``clock_id``, PORT + 1} with a master or slave context, or with ``peer_enable`` for peer-delay messages, and transparent otherwise", "``tb_cpu_rules``, ``tb_collide``"
   "Transmit shim (Timestamp point, Edits)", "one-step Sync with the seconds carried past a boundary, own one-step Pdelay_Resp, transparent Sync and Delay_Req", "``tb_master``, ``tb_cov_roles``, ``tb_peer``, ``tb_p2p_2``, ``tb_tc``, ``tb_cpu_rules``, Follow_Up and transparent-clock invariants"
   "Transmit shim (Edits), Edit engine (UDP checksum)", "IPv4 checksum of a one-step Sync zeroed, a zero checksum kept, 0xFFFF for a computed zero, the IPv6 compensation octets and TX_NO_TRAILER", "``tb_cov_roles``, ``tb_tc``, ``tb_edit``"
   "Transmit shim (Timestamp insertion)", "the consumer of each insert", "``tb_master`` and ``tb_e2e`` (exchange), ``tb_peer`` and ``tb_p2p_1`` (peer delay), ``tb_swq`` and ``tb_epoch_bits`` (software)"
   "Transmit shim (Drain)", "FCS spoiled in a window, TX_DRAINED", "``tb_drain``, ``tb_tc``, ``tb_cov_tags``"
   "Edit engine (every section)", "field edits, checksum, trailer, FCS, deadlines and request sets", "``tb_edit``, ``tb_edit_no_ipv6``, ``tb_edit_wide``"
   "Receive parsing (Framing, Recognition, Checks and drop reasons)", "PTP recognition and the first failed check", "``tb_drops``, ``tb_malformed``, ``tb_cov_tags``, ``tb_runts``"
   "Receive parsing (Domain table), CPU path (Classification)", "the lowest valid entry that holds the domain, in the receive unit, in the key of the receive shim's insert and in the transmit shim's classification", "``tb_cpu_rules``"
   "Timestamp store (Insert)", "duplicate and full-bank refusals, their counters and interrupt, RX ahead of TX in one cycle", "``tb_cov_store``, ``tb_corner_overflow``, ``tb_overflow_same_cycle``, ``tb_swq``, ``tb_cpu_rules``"
   "Timestamp store (Aging, Port disable, Occupancy, Requests that meet)", "tick cycles, expiry, flush, the count and its cycles, and the meetings that show at the ports", "``tb_collide``, ``tb_cov_store``, ``tb_master``, ``tb_exchange_late``, ``tb_cpu_rules``"
   "Timestamp store (Queues)", "notifications held in the bank, none lost under a held stream", "``tb_note_load``, ``tb_note_overflow``, ``tb_hold_room``"
   "Timestamp store (every section)", "cycle by cycle against a reference", "``tb_ts_store`` and its runs on one and four ports"
   "CPU path (Streams)", "the abort beat after reset, beats dropped until a start bit", "``tb_reset``, ``tb_env_reset``"
   "CPU path (Framing)", "a start bit before ``tlast``, a beat without a start, under 14 octets", "``tb_swq``"
   "CPU path (Framing)", "``tkeep`` of a middle and a last beat, over 2,048 octets, an ingress port of ``NUM_PORTS`` or more", "``tb_cpu_rules``"
   "CPU path (Parsing)", "versionPTP", "``tb_swq``"
   "CPU path (Parsing)", "IHL above 5 whatever the UDP ports, fragments, IPv6 extension headers, UDP and IP lengths, cut frames, messageLength against its type and the frame", "``tb_cpu_rules``"
   "CPU path (Classification)", "destination by type and role, an unmapped domain, copies of messages with TLVs", "``tb_swq``, ``tb_swq_tlv``, ``tb_peer_copies``, ``tb_corner_negative_tlv``"
   "CPU path (Classification)", "a disabled port, role 3, peer delay off", "``tb_cpu_rules``"
   "CPU path (Stalls)", "the stream backs up behind a hardware destination that holds its message, and no frame is lost", "``tb_cpu_rules``"
   "CPU path (Timestamp lookup)", "lookup of event messages, correctionField restored for hardware", "``tb_review``, ``tb_swq``"
   "CPU path (Software receive queue)", "token bucket, 64 records, 1,024 words of data, record words", "``tb_swq``, ``tb_swq_tlv``, ``tb_epoch_bits``, ``tb_cpu_rules``"
   "CPU path (Message contents, Encapsulation)", "every kind from its descriptor and the template", "``tb_master``, ``tb_e2e``, ``tb_peer``, ``tb_p2p_1``, ``tb_cpu_rules`` (``vlans`` 3 taken as 2, the domain of a remapped time base)"
   "CPU path (Software frames)", "sent as written, busy bits, pending requests, length 0 or above 512 discarded", "``tb_swtx``, ``tb_collide``, ``tb_collide_buffer``, ``tb_cpu_rules``"
   "CPU path (Arbitration and output)", "strict priority, round robin, the 64-frame rule", "``tb_gen_order``, ``tb_gen_order_wait``, ``tb_swtx_order``, ``tb_cov_exchange``"
   "Exchange protocol (Contexts and events, Configuration, Schedule)", "launches per interval, role 3 taken as disabled, the Sync counter cleared by a role change", "``tb_hold_room``, ``tb_gen_order_wait``, ``tb_cpu_rules``"
   "Exchange protocol (Follow_Up path)", "eight owed Follow_Ups, credits returned by report and by timeout", "``tb_hold_room``, ``tb_corner_overflow``, ``tb_overflow_same_cycle``, ``tb_note_load``"
   "Exchange protocol (Slave: Sync and Follow_Up)", "serial order, parent, nanoseconds range, pending age, SYNC_NO_TS", "``tb_wrap``, ``tb_corner_wrap``, ``tb_corner``, ``tb_env_link``"
   "Exchange protocol (Slave: Delay_Req and Delay_Resp)", "t3 results, misses and stale results, identity discards", "``tb_exchange_late``, ``tb_cov_exchange``"
   "Exchange protocol (Measurements)", "E2E and P2P measurements, epoch discards", "``tb_e2e``, ``tb_corner_epoch4``, ``tb_corner_epoch5``, ``tb_cov_exchange``, ``tb_p2p_1``, ``tb_xchg_ctx``"
   "Exchange protocol (Measurements)", "an exchange reaches the servo only from the source port of its time base, and one-way terms of timestamps 32,768 s or more apart saturate", "``tb_cpu_rules``"
   "Exchange protocol (Delay_Resp responder)", "answer from the RX timestamp, DELAY_REQ_NO_TS", "``tb_master``, ``tb_slaves``, ``tb_swq_tlv``, ``tb_swq``, ``tb_cpu_rules``"
   "Peer delay (Launch)", "sequenceIds from 0, the interval of at least 1,024 cycles, no launch while time base 0 is unmapped, counters kept across ``peer_enable``", "``tb_p2p_1``, ``tb_cpu_rules``"
   "Peer delay (Matching)", "precedence of the discards and their counters", "``tb_p2p_1``, ``tb_p2p_3``, ``tb_p2p_5``, ``tb_peer_copies``, ``tb_p2p``, and ``tb_cpu_rules`` for a time base other than 0, a response without an RX timestamp and a follow-up after it"
   "Peer delay (Link delay)", "formula, body discards, the ±1 ms limit, outputs cleared with ``peer_enable``", "``tb_p2p_1``, ``tb_p2p_6``, ``tb_p2p``"
   "Peer delay (Responder)", "one-step and two-step descriptors, both records in use, no answer without an RX timestamp", "``tb_peer``, ``tb_p2p_2``, ``tb_follow_up_peer``, ``tb_cpu_rules``"

The rules below have no top-level check. Where a unit bench covers one, it is named.

.. csv-table:: Rules that no top-level check covers
   :header-rows: 1
   :widths: 26 44 30

   "chapter (section)", "rule", "why no check"
   "Receive shim (Timestamp insertion)", "``rx_latency`` and ``asymmetry`` read in cycle n + 1, the link delay in n + 2, the domain table and ``tc_mode`` with ``o_type_valid``, the insertion rules in the cycle before the insertion", "no bench writes these registers while a frame is in the shim"
   "Transmit shim (Timestamp point, Classification, Timestamp insertion)", "``tx_latency`` and ``asymmetry`` latched with the capture, the table and roles read with ``o_type_valid``, ``clock_id`` with ``o_hdr_valid``, ``enable`` and ``sw_timestamps`` in the cycle before the insertion, and the insertion three cycles after the terminate", "as above, and the TX insertion is seen only through the store"
   "Timestamp store (Lookup)", "a result four to six cycles after the lookup is accepted, and the waits at the compare", "the lookup shows at no port (``tb_ts_store`` only)"
   "Timestamp store (Requests that meet)", "an insert write and a lookup compare of one key, a lookup compare and a port disable, two lookups of one key, a tick and the release of a pending entry", "see Requests that meet in one cycle (``tb_ts_store`` only)"
   "CPU path (Stalls)", "``o_cpu_in_tready`` low in the cycle after four frames wait in the decided queue", "``tb_cpu_rules`` checks only the number of frames trapped before the fall, since the decision cycle shows at no port"
   "CPU path (Latency)", "the first beat 12 cycles after the take, the last beat of 16 after 27, the Follow_Up bound of 235 cycles", "the take shows at no port. The requirement's Follow_Up latency is measured by ``tb_follow_up``"
   "CPU path (Encapsulation)", "a generated IPv6 UDP checksum that computes to zero is sent as 0xFFFF", "no bench is known to reach it"
   "Exchange protocol (Contexts and events)", "a role change clears the row, except for the Sync counter that ``tb_cpu_rules`` shows starting again at zero", "no check of the slave's halves, last sequenceId and pending age after a role change was found"
   "Exchange protocol (Contexts and events)", "issue order of results, messages and visits, the interlock and the queue reservations", "the chapter leaves them to the top-level benches, and none checks them directly"
   "Exchange protocol (Follow_Up path)", "a report and the timeout of its credit in one cycle", "see Requests that meet in one cycle"
   "Peer delay (Responder)", "a third two-step Pdelay_Req overwrites the record written earlier, whose follow-up is never sent", "``tb_peer`` fills both records and no more"
   "Peer delay (Launch, Limits)", "a request raised in the cycle it is served, a launch and a message in one cycle, complete requests of several ports computed lowest port first", "these show at no port"

``tb_cpu_rules`` takes every expected value from the chapters. Its model of the receive unit applies the framing, parsing and classification rules in the chapter's order to each trapped frame, on the configuration in force when the frame is sent, and gives the frame's fate, its record metadata (``swq_meta``, with no timestamp, since no frame of the bench passes a receive shim) and its malformed count. The insertion table and the transmit classification are the bench's own from the shim chapters, and the transmit model gives only the edited bytes. The Pdelay_Reqs come from ``gen_frame`` on a copy of the configuration with two tags. The counts of the peer-delay requester follow from the launches seen on the generated stream, with the launch that a cleared ``peer_enable`` separates left uncounted. The measurements come from ``expect_exchanges`` of ``fz_tb_exchange.svh`` on the exchanges made after the source moved, and the shared domain's record from ``swq_meta`` with the receive model's entry. The bench does not check when the generator takes a descriptor, only that the latency is the same for every Pdelay_Req. It does not show that the halves of an exchange from another source are cleared rather than kept, since the next Sync and Delay_Req replace them in either case. The stall is expected after 11 trapped frames by the chapter's sizes (a responder queue of two, the output register, a lookup queue of four and four frames in the decided queue), or after 12 if the responder's descriptor output is a register of its own, which the Exchange protocol chapter leaves open. The simulator showed 12. The stream source of the environment can give a beat a ``tkeep`` of the bench's choice (``keep_override`` of ``fz_stream_frame``).

Each check of the rules has been shown to fail once in the simulator on a copy of the bench with a wrong expected value or without the hold, never committed, and each copy failed on the check it was meant for. The checks that only confirm the stimulus (frames sent and seen, captures placed near a second, messages judged before the next launch, the Delay_Req trapped before the remap), the zero software drop counters, the OKAY answers to the send requests and the empty generated stream after the trapped frames have not been made to fail.

With seeds 1 to 3 the bench passes 373 checks in each simulator over 103,305 cycles, so it adds no known issue.

Cover points
============

The cover points of the test plan are the covergroups of the class ``fz_cover`` in ``dv/top/fz_cover_pkg.sv``. The harness makes one object for the test that runs, in a process of its own so that the test's random draws are not disturbed, and calls it at every clock edge after the environment has taken the block's outputs. Every bin is sampled from what the block did at its ports: the frames that the XGMII monitors saw enter and leave each shim, the AXI4-Lite accesses as they completed, the time bus, the generated-frame and trapped-frame streams, ``o_irq`` and the 1PPS pin. A register read samples only what changed since the previous read of the same register, and a reset clears the remembered values as the block clears its own. Where a bin needs a classification (drop reason, encapsulation, whether a frame inserts a timestamp), it comes from the reference model applied to the frame as the input monitor saw it, with the configuration replayed from the completed register writes.

Verilator counts the bins with ``--coverage-user`` in each run's coverage file, under the covergroup's name with a ``__vlAnonCG_`` prefix. In either simulator, ``+cover_log`` writes every sampled value of a run with its count to ``cover_samples.txt`` in the test's output folder.

.. csv-table::
   :header-rows: 1
   :widths: 13 17 24 26 20

   "feature", "covergroup and point", "bins", "sampled from", "hit by (seed 1)"
   "receive parsing", "``cg_rx_drop.cp_drop_encap``", "each drop reason with each encapsulation that can carry it (23)", "a gain of the port's drop counter on a read, for the frames that entered the port since the last read and that the reference parser drops for that reason", "``tb_drops`` and ``tb_cov_tags``, each all 23"
   "both shims", "``cg_rx_shim_tags.x_tags_encap_event``, ``cg_tx_shim_tags.x_tags_encap_event``", "no tag, one tag, two tags by Ethernet, UDP/IPv4, UDP/IPv6 by Sync, Delay_Req, Pdelay_Req, Pdelay_Resp (36 each)", "event messages that pass the receive checks, on ``o_mac_rx`` as they left the RX shim and on ``i_mac_tx`` for each frame that left the TX shim on ``o_pcs_tx`` 12 cycles later", "``tb_cov_tags`` all, ``tb_drops``, ``tb_tc``, ``tb_cov_roles``, ``tb_e2e``, ``tb_master`` and others in part"
   "time base roles", "``cg_role.x_port_role``", "port 0 to 7 by one-step master, two-step master, slave, end-to-end transparent, peer-to-peer transparent (40)", "on ``o_pcs_tx``: an own Sync whose originTimestamp the shim wrote, an own Follow_Up, an own Delay_Req of a slave context, and a foreign Sync or Delay_Req whose correctionField the shim changed in a time base of that transparent mode", "``tb_cov_roles`` all, ``tb_master``, ``tb_tc``, ``tb_e2e``, ``tb_swtx`` and others in part"
   "TX checksum", "``cg_tx_checksum.cp_case``", "incremental on UDP/IPv4 and UDP/IPv6, IPv4 zeroed, IPv4 arriving zero, IPv6 with compensation octets, IPv6 without (6)", "UDP event messages whose correctionField or timestamp the TX shim changed, from the checksum before and after and the UDP length against messageLength", "``tb_cov_roles`` all, ``tb_tc``, ``tb_master``, ``tb_review_1``, ``tb_peer`` in part"
   "timestamp store", "``cg_store.cp_event``", "hit, miss, duplicate, overflow, aged, flush, full bank, RX and TX insert in one cycle, lookup behind an insert (9)", "TS_DUPLICATE, TS_OVERFLOW, TS_AGED, SYNC_NO_TS and DELAY_REQ_NO_TS gains, STORE_OCCUPANCY of 64, and of 0 after a port disable that found it above 0, and the signs listed below", "hit: ``tb_burst``, ``tb_cov_roles``. Miss and duplicate: ``tb_swq``, ``tb_corner_wrap``. Overflow: ``tb_cov_store``, ``tb_corner_overflow``, ``tb_hold_room``. Aged: ``tb_note_overflow``, ``tb_corner_overflow``. Flush, RX and TX in one cycle: ``tb_cov_store``. Full bank: ``tb_cov_store``, ``tb_hold_room``. Lookup behind an insert: ``tb_burst``, ``tb_gen_order``, ``tb_p2p_1``"
   "exchange", "``cg_exchange.cp_event``", "sequenceId wrap received at a slave, wrap of the requester's sequenceId in a Delay_Resp, late Follow_Up, lost Follow_Up, response for another requester, nanoseconds of 10^9 or more, epoch mismatch, Follow_Up credit returned by timeout (8)", "frames entering slave ports and own Delay_Resps leaving, confirmed by gains of IDENTITY_DISCARD and NS_RANGE_DISCARD, and the gains of EPOCH_DISCARD and FOLLOW_UP_TIMEOUT", "wrap at a slave, late and lost Follow_Up: ``tb_wrap``, ``tb_corner_wrap``. Nanoseconds: ``tb_corner_wrap``. Requester's wrap, other requester: ``tb_cov_exchange``. Epoch mismatch: ``tb_cov_exchange``, ``tb_review_4``. Credit timeout: ``tb_corner_overflow``, ``tb_hold_room``"
   "servo", "``cg_servo.x_tb_decision``", "time base 0 to 3 by step, slew, rate, locked, outlier, holdover entered, holdover left, window cleared (32)", "the time bus, TB_STATUS and IRQ_STATUS as listed below", "``tb_servo_modes_1`` all eight of time base 0, and ``tb_cov_servo_tb1`` to ``tb_cov_servo_tb3`` all eight of their time base. ``tb_corner_negative_tb1`` to ``tb_corner_negative_tb3`` and ``tb_pps_servo`` in part"
   "1PPS and event inputs", "``cg_pps_input.cp_event``", "1PPS accepted, 1PPS rejected, glitch, event 0, event 1, event rejected (6)", "the source of each INPUT_TS record read, gains of PPS_REJECTED and EVENT_REJECTED, and pulses on ``i_pps``", "``tb_pps_edges_2`` all but event rejected, which ``tb_pps_edges_3`` hits. ``tb_corner_pps``, ``tb_cov_irq`` in part"
   "generated stream", "``cg_gen_held.cp_index``", "beat 0 to 15 of a frame held by ``i_cpu_out_tready`` low, and any later beat (17)", "``o_cpu_out_tvalid`` high with ready low, at the beat count of the frame", "``tb_swtx`` and ``tb_swtx_order`` all, ``tb_env_reset`` beats 0 to 15"
   "generated stream", "``cg_gen_preempt.cp_pair``", "Follow_Up after a response, an event message or a software frame, a response after an event message or a software frame, an event message after a software frame (6)", "class of each generated frame against the frame before it, when it starts within one cycle of that frame's last beat", "``tb_swtx``, ``tb_swtx_order`` and ``tb_follow_up`` the pairs with an event message or a software frame behind a Follow_Up or an event message. ``tb_master`` a response after an event message and a Follow_Up after a response. ``tb_cov_exchange`` a response after a software frame and after an event message"
   "software queue", "``cg_swq.cp_port``", "rate-limit drop (1)", "a gain of SW_RATE_DROP on any port", "``tb_swq``, ``tb_swq_tlv``"
   "interrupts", "``cg_irq.x_bit_action``", "bits 0 to 11 except NOTE_OVERFLOW (bit 7), and the four per-time-base groups (LOCKED, LOCK_LOST, HOLDOVER, STEPPED), by raised and cleared (30)", "IRQ_STATUS reads and writes of one", "SWQ, SWTX_DONE, SW_QUEUE_DROP, SW_TS_OVERFLOW: ``tb_swq``. SW_TS and INPUT_TS cleared: ``tb_cov_irq``. TS_OVERFLOW: ``tb_cov_store``, ``tb_corner_overflow``, ``tb_hold_room``. SERVO_CMD_DROPPED: ``tb_pps_edges_4``. PPS_REJECTED: ``tb_corner_pps``. EVENT_REJECTED: ``tb_pps_edges_3``. DRAIN_DONE, LOCKED, LOCK_LOST, HOLDOVER: ``tb_corner_negative_tb1`` to ``tb_corner_negative_tb3``. STEPPED: ``tb_servo_modes_1``, ``tb_pps_edges_4``"
   "interrupts", "``cg_irq_pin.cp_level``", "``o_irq`` rising and falling (2)", "the pin", "``tb_swq``, ``tb_note_overflow``, ``tb_pps_edges_3`` and others"
   "reset", "``cg_reset_cut.cp_interface``", "a frame in progress on ``i_pcs_rx``, ``i_mac_tx``, ``o_mac_rx``, ``o_pcs_tx``, the trapped-frame stream, the generated-frame stream, and an AXI4-Lite access outstanding, when ``i_rst_n`` falls (7)", "the monitors and the register host in the cycle in which reset is asserted", "``tb_env_reset`` all but the access, which ``tb_cov_irq`` hits. ``tb_reset`` the four XGMII interfaces"

The last column comes from runs of seed 1 in the simulator with ``+cover_log``, of the eight cover tests and 58 of the other top-level tests, all of which passed, and of ``tb_hold_room`` on its own. Every bin of the table was hit in those runs. Not run this way were ``tb_servo_target``, ``tb_p2p_3``, ``tb_p2p_5``, ``tb_p2p_6``, ``tb_follow_up_peer``, ``tb_line_rate``, ``tb_corner_negative_tlv``, the runs on one, two and four ports, and the runs without options other than ``tb_lean_tc`` and ``tb_lean_ipv6``. The servo bins come only from runs made after the servo cover point was changed to read the time bus to 2^-32 ns (``tb_servo_modes_1``, the three ``tb_cov_servo`` tests, ``tb_corner_negative_tb1`` to ``tb_corner_negative_tb3``, ``tb_pps_servo`` and ``tb_pps_edges_4``), since a bus rounded to 2^-16 ns shows the rounding as rate changes.

``make coverage`` judges the cover points over the Verilator runs of CI (Results). The two simulators draw different random values, so a bin that depends on the timing of the generated stream can be hit in one and not in the other (beat 15 of ``cg_gen_held`` has been). ``tb_cov_exchange`` stalls the stream to hit the pair of a response after an event message in ``cg_gen_preempt`` whatever the draw.

Bins that no port shows directly
--------------------------------

Some events of the table have no sign of their own at the block's ports. Each is sampled from the nearest consequence that the specification gives, and the bin shows that the stimulus reached the condition, not that the block decided it as specified. The checks of the tests that hit them stay the proof.

.. csv-table::
   :header-rows: 1
   :widths: 26 74

   "bin", "what is sampled instead"
   "store ``lookup_behind_insert``", "a trapped frame whose last beat is accepted in cycle c, on a port whose bank takes an insert in cycles c + 4 to c + 8. The frame is decided four cycles after its last beat and looks up its timestamp after that, so its lookup can meet the insert's compare. The cycle of the lookup itself is not visible."
   "store ``rx_tx_same_cycle``", "an RX insert four cycles after the terminate on ``i_pcs`` and a TX insert three cycles after the terminate on ``i_mac`` of the same port in the same cycle, both frames inserting by the reference model's rules. The cycles are the shim chapters' own, and ``tb_cov_store`` checks that the bank kept the entries."
   "store ``hit`` and ``miss``", "an own Follow_Up or Delay_Resp leaving ``o_pcs_tx`` (its timestamp came from a hit), and a gain of SYNC_NO_TS or DELAY_REQ_NO_TS (a lookup that missed)"
   "servo ``step``, ``slew`` and ``rate``", "an epoch advance of a servo-enabled time base on the time bus with a jump of more than 1 ns (step) or with an ordinary increment (slew), and a change of the per-cycle offset increment with no epoch advance and no slew running (rate). A phase change within 40 cycles of a TB_COMMAND write is taken as the software's. The rate bin also takes the rate command of holdover entry, so ``locked`` (TB_STATUS or the LOCKED interrupt, which needs eight PI updates within the lock threshold) stands for the PI decision."
   "servo ``outlier``", "a master-to-slave term of the servo's source port, from the time bus at the Sync's start character, its originTimestamp or the Follow_Up's preciseOriginTimestamp and correctionField, that exceeds the least of the last W such terms by more than ``gate``. The gate's own decision is not visible."
   "servo ``window_clear``", "every epoch advance of a servo-enabled time base, since the Servo chapter clears the window on every phase change. The clear after W consecutive rejections has no sign of its own."
   "servo ``holdover_in`` and ``holdover_out``", "TB_STATUS holdover rising or falling between two reads, and the HOLDOVER interrupt"
   "exchange ``late_follow_up`` and ``lost_follow_up``", "a Follow_Up entering a slave port behind the last Sync's sequenceId, and a two-step Sync followed by the next Sync with no Follow_Up between them. The block counts neither."
   "exchange ``other_requester`` and ``ns_range``", "a gain of IDENTITY_DISCARD or NS_RANGE_DISCARD after a Delay_Resp for another requestingPortIdentity, or a message with nanoseconds of 10^9 or more, entered a slave port"
   "1PPS ``glitch``", "a pulse on ``i_pps`` shorter than ``pps_filter`` cycles while the input is enabled"
   "generated stream ``cg_gen_preempt``", "a frame of a higher class whose first beat follows the last beat of a lower-class frame within one cycle. When the lower class's descriptor was taken is not visible, so the bin shows the classes meeting under load rather than the arbitration decision."
   "interrupt ``cleared``", "a read that finds the bit low after a read that found it high and a write of one to it in between"

NOTE_OVERFLOW (interrupt bit 7) is left out of ``cg_irq``, because a notification waits in its bank until it is taken and no stimulus, legal or forced at the store's handshake, makes the count move (Timestamp store, Queues, and the proofs ``fz_ts_bank__note_overflow`` and ``fz_ts_bank__order_room``). The drop reasons that an encapsulation cannot carry are left out of ``cg_rx_drop``: IPv4 options and fragments exist only in UDP/IPv4, a UDP length only in UDP/IPv4 and UDP/IPv6, and extension headers only in UDP/IPv6. The block's own sequenceIds (Sync, Delay_Req, Pdelay_Req) wrap only after 65,536 launches of one context. At the fastest schedule, one visit every 256 cycles, that is 16.8 million cycles (2.1 million on the one-port build), which no test of the suite runs, so the wrap bin is taken on the requester's sequenceId that a master's Delay_Resp carries, and on a Sync received at a slave.

Targets and the servo model
===========================

Four top-level testbenches measure the stated targets of the requirements, and a double-precision model holds the servo to the Servo chapter. The targets are the requirements' figures. A test that misses one reports its figure and stays in the suite as a known issue.

Servo model
-----------

``dv/model/servo_model.py`` follows the Servo chapter step by step in NumPy double precision: epoch check, gate, four sub-window minima per direction, the offset estimate, the step, slew and PI decisions, lock and holdover. It keeps the integrator as a double and rounds nothing that the chapter does not round. It is used in two ways.

``servo_model.py compare LOG`` reads a log that a top-level testbench writes at the servo's boundaries: every measurement that the servo takes (``u_servo.i_meas`` when valid and ready, with the time base's epoch on the time bus in that cycle), every command that reaches the time unit (``u_phc.i_servo_cmd``), the time unit's answers, and every ``o_phase_change`` pulse. The configuration comes from the testbench's own register writes. The model is run on the logged measurements, and every command must agree with it: the decisions, step values and slew amounts bit for bit, and each rate word w within the chapter's bound −k x 2^-21 ≤ r − w < 1 + k x 2^-21 against the model's unrounded value r after k PI updates. A command that the model does not predict, a predicted command that never comes, an unparsed line or a log without its end record fails the comparison. The model applies the Servo chapter's epoch check exactly: a measurement is discarded when its epoch differs from the logged bus epoch or a phase change falls 11 cycles before to 1 cycle after its hand-over, and a phase change while it is still in the datapath (to 4, 10 or 18 cycles after, by the decision it reached) cancels it, after its window update when the phase change comes 6 or more cycles after the hand-over. Holdover is requested when the chapter's holdover count reaches the timeout, counted from 6 cycles after the last accepted measurement, from the first rate command, from the cycle the servo was enabled and from the end of a slew guard, and every measurement handed over from then on finds the time base in holdover. A time base is fresh after every window clear, so its first decision that is not a step slews, and the done answer to the servo's own slew loads the slew guard, during which measurements are dropped without a count. The config record carries ``slew_bound``, which the guard needs. With ``--decisions FILE`` the comparison also writes every measurement that reached the decision, with its estimate θ, the decision and whether the time base was fresh, so that a test can confirm that its stimulus met the threshold it aims at. With ``--holdover-exact`` every holdover rate command must also be presented exactly three cycles after the model's holdover request, as the Holdover section gives for an idle datapath. Without it the comparison matches commands in order only, so a holdover that comes late passes.

A log may also carry a ``pps`` record for each 1PPS edge and time base, with the time base and its epoch in the cycle in which the synchronized input first shows the edge. The model then forms the Pulse per second chapter's measurement from it in integers (truncation to 2^-16 ns, less 314,573 and ``pps_in_delay``, distance to the nearest second), and the next 1PPS measurement that the servo takes for that time base must equal it in epoch and both one-way terms. An edge without its measurement, or a measurement without its edge, fails the comparison.

``servo_model.py closed-loop`` runs the model against a simulated master and link under the servo test conditions of the requirements: a Sync and a Delay_Req every 4,096 cycles, the master at +40 ppm and 200 µs away (ahead on odd seeds, behind on even ones), a 5 µs link, exponential delay variation of mean 100 ns per direction and 5 % outliers of 50 µs, timestamps in units of 2^-16 ns. It reports, per seed, the share of exchanges 513 to 1,512 whose time error lies within ±16 ns.

With the chapter's defaults (window 32, kp 2294, ki 10276, gate 1,000 ns, step threshold 5,000 ns, slew threshold 1,000 ns), the fresh slew and the slew guard, the double model meets the target on every seed run: 40 of 40 seeds with integer rate words and 40 of 40 with real ones, lowest share 100 %, largest 99th percentile 12.4 ns and largest error 12.9 ns after exchange 512. Each run steps once, slews once at its first decision after the step and then stays in the PI filter. The same run with kp four times larger falls to 36 to 82 % and with ki zero to 56 to 86 % (seeds 1 to 10), so the figure depends on the gains and the check can fail. These are model results and say nothing about the RTL, which the testbenches below measure.

Testbenches
-----------

.. csv-table::
   :header-rows: 1
   :widths: 18 42 40

   "testbench", "stimulus", "checks"
   "``tb_servo_target``", "Slave context on port 0, time base 0, Ethernet encapsulation. A master model at +40 ppm, 200 µs away, two-step on odd seeds and one-step on even seeds, sends a Sync half an interval after each Delay_Req of the block and answers every Delay_Req. Both link directions have a 5 µs delay, exponential variation of mean 100 ns and 5 % outliers of 50 µs. 1,512 measurements.", "Time error sampled at every measurement the servo takes, within ±16 ns on at least 990 of measurements 513 to 1,512. Every servo command against the double model. Every Sync on its planned start edge, since the master's t1 assumes it."
   "``tb_servo_step``", "As above for 64 measurements, then a software step of +300 µs through the shadow registers, written after a Delay_Req has left and before the Sync that completes its exchange arrives, then 128 more measurements. The first Delay_Req leaves before the first Sync, so until the step every exchange pairs a Delay_Req with the Sync that follows it. The discarded exchange keeps its Sync, and from then on a Sync pairs with the next Delay_Req.", "Exactly one phase change from the command. No measurement after the step pairs timestamps across it (its path delay would be near 150 µs, against 5 µs plus at most two outliers of 50 µs). EPOCH_DISCARD reads 1. One servo step before the software step and exactly one after it, so the loop does not step again. The last 64 exchanges within ±16 ns. Every servo command against the double model."
   "``tb_burst``", "Master contexts of time base 0 on all eight ports, Delay_Resp templates of UDP/IPv6 with two tags. 32 Delay_Req per port from 32 sources with one sequenceId, sent back to back on every port at once, 256 in all, each with its own correctionField.", "Each Delay_Resp on the generated stream equal to the frame built from the model's t4 and the request, each answered exactly once, the last beat within 6,250 cycles (20 µs) of its request's start character on ``i_pcs_rx``. TS_DUPLICATE and TS_OVERFLOW read zero on every port."
   "``tb_follow_up``", "32 two-step master contexts (eight ports, four time bases) all due in the same cycle every 4,096 cycles, UDP/IPv6 with two tags, for 12 intervals, and a 512-octet software frame requested every 1,500 cycles.", "Each Sync on ``o_pcs_tx`` has its Follow_Up on the generated stream, equal to the model's frame, with preciseOriginTimestamp plus correctionField equal to the egress time, and its last beat within 312 cycles of the Sync's start character on ``o_pcs_tx``."

The stream towards the switch is always ready in ``tb_burst`` and ``tb_follow_up``, as the targets state. The servo tests define the time error at one reference for both directions. The master model's link runs from its clock to the block's pins, with the RX and TX latencies zero. A port latches the bus value of the cycle before the start character, so the time base as seen by the ports in cycle n is the bus value of cycle n − 1, and that is what is compared with the master's time of cycle n. A test counts its exchanges from the first measurement that the servo takes after the post-reset drain window.

Directed tests of transparent timing, restore, drain and steps
==============================================================

Six directed top-level tests check the rules that govern transparent time bases, the restored correctionField, timestamp insertion for transit messages, steps during an exchange, asymmetry and the post-reset drain window. They share one testbench source (``dv/top/tb_review.sv``), which takes its case from the macro ``REVIEW_CASE`` and its module name from ``REVIEW_TOP`` at compile time. Each case has its own file list ``dv/top/tb_review_<n>.f`` and is registered by name, so it runs and is listed as a known issue on its own. They reuse the top-level environment, the reference model and the link-partner master. Every expected value comes from the model, from the cycle number through the model of the continuous count, or from the partner's clock, never from the design. Each case waits for the post-reset drain window to end before the frames it judges, except where the window is the subject.

Run one case, or all six, with::

   make test TESTS=tb_review_1
   make test TESTS='tb_review_*'

Cases
-----

.. csv-table::
   :header-rows: 1
   :widths: 14 56 30

   "test", "stimulus and checks", "rule"
   "``tb_review_1``", "Six Syncs (Ethernet, UDP/IPv4, UDP/IPv6, one- and two-step) enter a port whose contexts are disabled and are flooded to the seven other ports. In a time base with transparent mode off, with reserved bytes 0x80000000 and correctionField 0, every copy must leave byte for byte unchanged, FCS included. In an E2E transparent time base, with reserved bytes 0x00000001, correctionField must gain exactly the egress count plus the egress TX latency less the ingress count plus the ingress RX latency (2^-16 ns, fraction included), every byte outside correctionField, the UDP checksum and the FCS must be unchanged, and the checksum and FCS must be valid.", "Receive shim (Transparent edit), Transmit shim"
   "``tb_review_2``", "A Pdelay_Req with correctionField 0 arrives at a port with peer delay enabled (one-step) in a P2P transparent time base about 2.3 ms after reset. The one-step Pdelay_Resp leaving the port must carry exactly the turnaround (egress count plus TX latency less the ingress count less RX latency), zero body timestamps and a valid FCS. Then a slave context on another port, made the source of its E2E transparent time base through TB_SERVO_CTRL, runs three exchanges with a master whose Syncs carry a correctionField of 7,000,000. Every measurement at the servo input must equal the model's, which uses the correctionField as it arrived.", "CPU path (restore), Peer delay (Responder)"
   "``tb_review_3``", "Three bursts of 64 back-to-back minimum-size (64-byte) Delay_Req in an E2E transparent time base enter a port (context disabled, software timestamps off) while the port's slave context in another time base runs three exchanges. The model must predict no insertion for any transit frame, TS_OVERFLOW and TS_DUPLICATE must read zero on every port, and every measurement must equal the model's.", "Receive shim (Insertion), Timestamp store"
   "``tb_review_4``", "The slave is placed 200 us ahead of the master with the servo enabled. Software steps the time base by −200 us after the first Delay_Req has left and before its Delay_Resp arrives, then four more exchanges run. The step must land inside that interval, the time base must change phase exactly once, the servo must issue no step, and every measurement reaching the servo with the pre-step epoch must be counted in EPOCH_DISCARD.", "Time bases (Step epoch), Servo (Epoch check)"
   "``tb_review_5``", "A slave port with 5,100 ns from master to slave, 4,900 ns back, RX and TX latency zero and asymmetry +100 ns runs four exchanges (two-step master on odd seeds). Every measurement must equal the model's bit for bit. Its offset must be within 2 ns of the true offset, taken from the time bus and the partner's clock at the Sync and Delay_Req start characters, and its mean path delay within 2 ns of 5,000 ns.", "Exchange protocol (Measurement)"
   "``tb_review_6``", "A transparent Sync (UDP/IPv4, E2E time base) and an own one-step Pdelay_Resp are first sent outside any drain window, where they must leave with a valid FCS and equal the model. The same two frames are then queued in the switch model, the block is reset, the configuration is written again, and the frames leave about 150,000 cycles after reset. With the default window both must leave with a spoiled FCS, equal the model with the post-reset window set, and count once each in TX_DRAINED. With the short window they leave after it, must equal the model with a valid FCS, and are not counted.", "Transmit shim (Drain), Registers"

Corner cases and the step epoch
===============================

Eleven top-level tests check corner cases of the requirements. Six share one testbench source (``dv/top/tb_corner.sv``), which takes its case from the macro ``CORNER_CASE``, the number of steps from ``CORNER_STEPS`` and its module name from ``CORNER_TOP``. The negative path delay test (``dv/top/tb_corner_negative.sv``) reuses the servo testbench's log and double-precision comparison. Slave contexts are predicted by ``fz_slave_model``, fed in wire order from the monitors, and every frame by the shim models, so no expected value is taken from the design.

.. csv-table::
   :header-rows: 1
   :widths: 20 50 30

   "test", "stimulus and checks", "rule"
   "``tb_corner_residence``", "In three rounds (UDP/IPv4 two-step Sync, UDP/IPv6 one-step Sync with a negative correctionField, Ethernet Delay_Req with two tags) software sets an E2E transparent time base 10 µs before a second boundary, a frame enters port 0 and the switch holds it for 3,000 cycles, and software steps the time base (+0.25 s, −1 s, −700 ns) while the frame is held and after the boundary has passed. Each of the seven copies must equal the shim models and gain in correctionField exactly the residence on the continuous count plus both latencies, with a valid FCS and UDP checksum. The test also checks that the step fell inside the residence and after the boundary.", "Time bases (Step), Receive shim (Transparent edit), Transmit shim"
   "``tb_corner_wrap``", "A slave context across the sequenceId wrap with ``pending_limit`` 0. Two-step master: Syncs 65532 and 65533, Sync 65534 with its Follow_Up held, Sync 65535 whose Follow_Up is lost, Sync 0 followed by the late Follow_Up of 65534, Sync 1 with a lost Follow_Up, Syncs 2 and 3. One-step master after a context restart: Syncs 65533 and 65534, 65535 lost, Sync 0 followed by a late copy of 65534, Sync 1 followed by a late copy of 0, a Sync from the parent with 1,000,000,007 ns in its body, Sync 2 sent twice back to back. Every measurement, IDENTITY_DISCARD and NS_RANGE_DISCARD must equal the model, and the copy of Sync 2, whose insert finds the first entry still stored, must count once in TS_DUPLICATE and once in SYNC_NO_TS.", "Exchange protocol (Slave: Sync and Follow_Up)"
   "``tb_corner_negative``", "A slave port whose RX and TX latencies are set 3 µs above the true ones (zero), with asymmetry +1 µs, a master whose Syncs carry −200 ns and whose Delay_Resps carry −100 ns in correctionField, and a 500 ns link each way. Twelve exchanges with a two-step master, then twelve with a one-step master, with the servo enabled (window 4). Every measurement must equal the model bit for bit and have a negative path delay (about −4.7 µs), the servo's first decision must slew, since the time base is fresh, every later command must be a rate command, and every command must agree with the double-precision model. The slave starts 965 ns ahead, so the estimate lies within the lock threshold and the loop locks. When the exchanges stop, TB_STATUS must show holdover without lock, and the LOCKED, LOCK_LOST and HOLDOVER interrupts of the time base are raised, masked and cleared. The holdover command itself is left to the servo tests.", "Exchange protocol (Measurements), Servo (Gate, PI filter)"
   "``tb_corner_negative_tlv``", "The same test (macro ``NEGATIVE_TLV``, bucket off on the port) with a 10-octet organization extension TLV after the body of every Sync, Follow_Up and Delay_Resp of the master. The measurements and servo commands must still equal the models, so the slave context used every message, and after the run every message of the master must be read from the software queue byte for byte as a copy: record word 0 bit 19 set, and for a Sync the entry that the model's receive timestamp gives (60 copies with seed 1).", "CPU path (Classification, Software receive queue), Exchange protocol (Measurements)"
   "``tb_corner_negative_tb1`` to ``tb_corner_negative_tb3``", "The same test on time base 1, 2 or 3 (macro ``SERVO_TB``, module name from ``NEGATIVE_TOP``), so the LOCKED, LOCK_LOST and HOLDOVER interrupts are raised, masked and cleared for every time base.", "Registers (Interrupts), Servo (Gate, PI filter)"
   "``tb_corner_overflow``", "Aging off, every port's bank filled with 64 ingress timestamps that no consumer takes, then two-step master contexts on all eight ports started together. The first Sync of each port must be refused and counted once in TS_OVERFLOW, must get no Follow_Up, and its credit must return by timeout (FOLLOW_UP_TIMEOUT reads 8), and the TS_OVERFLOW interrupt must be raised, masked and cleared. The fill is then aged out (TS_AGED reads 64 on each port), and the next two rounds of Syncs must each have their Follow_Up equal to the frame built from the model's egress time. No Follow_Up may appear that does not match its Sync.", "Timestamp store (Insert), Exchange protocol (Follow_Up path)"
   "``tb_corner_pps``", "The 1PPS input with a filter of 4 cycles and a window that accepts edges 100 µs to about 2 s apart, one time base set to another time. A clean edge, an edge after a 3-cycle glitch that ends 3 cycles before it, an edge that drops out for two cycles after two high ones, a 10-cycle glitch 16 µs after that edge, a 3-cycle glitch later, and a clean edge. Each accepted edge must give one record equal to the four time bases in the bus cycle in which the synchronized level first showed (two cycles after the pin, after the dropout for the third edge), less the input delay, with epoch 1 for the time base that was set and 0 for the others. The whole record is read in address order. The glitches must give no record, and the long one must be counted once in PPS_REJECTED. The INPUT_TS and PPS_REJECTED interrupts are raised, masked and cleared.", "Pulse per second (Inputs, Expected-second window), Registers (Timestamp records)"
   "``tb_corner_epoch4``, ``tb_corner_epoch5``", "A slave context runs four exchanges with a two-step master and four with a one-step master, the Sync of each exchange ahead of its Delay_Req. Between the second Sync's t2 and the second Delay_Req's t3 software steps the time base four times (or five) by +20 µs. No measurement at the servo input may pair timestamps across the steps (path delay more than 5 µs from the 1 µs link), and the measurements and EPOCH_DISCARD must equal the model, which tells the two sides of a burst apart whatever the number of steps. The expected epoch of each measurement is the number of steps before it.", "Time bases (Step epoch), Exchange protocol (Measurements)"

The sequenceId wrap is covered in part by ``tb_wrap``: a two-step master from 65532 with a held Follow_Up released after the next Sync (before the wrap), a held Follow_Up released after a Follow_Up from another clock at sequenceId 0, a one-step Sync and its duplicate after the wrap, and the pending-age clear. ``tb_corner_wrap`` adds a Follow_Up lost at the wrap with the previous Follow_Up arriving after Sync 0, and a one-step master across the wrap with a lost Sync and late copies of the previous Sync. ``tb_e2e`` already includes exchanges with a negative path delay, without the servo.

Late, missing and stale TX timestamps
=====================================

The exchange unit takes a store notification only while one of its four lookups is free, and a lookup whose hit becomes a Follow_Up descriptor keeps its place until the generator takes that descriptor (Exchange protocol, Follow_Up path, and Timestamp store, Queues). While ``i_cpu_out_tready`` is low the generator takes at most three frames (CPU path, Arbitration and output). ``tb_exchange_late`` therefore holds the generated stream and sends twelve own two-step Syncs out of port 1, more than the seven Follow_Ups that these places hold, before the switch model lets the slave's Delay_Req out of port 0. The Delay_Req left the generator before the hold, and the switch keeps it until the Syncs have passed. Its notification then waits in bank 0 until the stream moves, which STORE_OCCUPANCY shows as one entry.

The cycle in which the context takes the held result is not seen at any pin, so each case fixes the order of events through what the ports show. In case 1 the copy of the Delay_Resp counts as an identity discard during the hold only if the first response was taken before t3. In case 2 the Delay_Resp is sent after the stream has drained and STORE_OCCUPANCY has fallen to zero, so the miss comes first. In case 3 the next launch is due 3,000 cycles after the first and the hold ends 3,600 cycles after the first Delay_Req's first beat, which leaves room for the scheduler's round of 64 cycles (Exchange protocol, Schedule). Had the launch come after the stale result, the measurement would pair the first Delay_Req's t3 and t4 and differ from the model's.

At the top level a lookup of a Delay_Req's TX entry misses only after a port disable. No other client looks up that key (the receive unit looks up keys with ``tx`` 0 and the peer-delay unit only peer-delay keys), a pending entry does not age (Timestamp store, Aging), and an insert refused as a duplicate or for a full bank makes no notification, so the context gets no result at all. The bench does not check how many Follow_Ups the generator and the exchange unit take before notifications wait, only that the Delay_Req's entry stays in its bank.

``fz_slave_model`` ignores a second result for the outstanding request, as the Exchange protocol chapter (Slave: Delay_Req and Delay_Resp) states. Case 4 is the only bench case that gives a request two results.

The checks of both benches have been made to fail once on scratch copies of the bench or the model, which were not kept, and each copy failed on the check it was meant for. The checks that the stimulus happened (a frame generated or seen on the link) and EPOCH_DISCARD's zero have not been made to fail.

In the simulator ``tb_exchange_late`` passes 101 checks and ``tb_peer_copies`` 59 on seeds 1 to 4 (``make test TESTS="tb_exchange_late tb_peer_copies" SIMS=simulator``), and both pass in Verilator with seed 1.

Runts and request sets
----------------------

``tb_runts`` drives every port both ways with raw XGMII words, so that it can place start characters two words apart, leave a frame without a terminate, put error characters anywhere and send a terminate with no start. Each of its two phases has 40 bursts per port and direction. A burst is a whole Sync (the port's own one-step Sync on transmit, a link partner's Syncs on receive, transparent Syncs of an E2E time base both ways), one to six runts of 1 to 15 words cut from such Syncs, sometimes a stray terminate, sometimes two or three runts nine or ten words apart, and sometimes a whole Sync right behind the last runt. Runts nine or ten words apart are the spacing at which two spoil requests leave the next frame without a request set. The first phase runs inside the post-reset drain window, so every event message towards the PCS that reaches domainNumber carries a spoil request. The second runs after it, where one-step and transparent frames carry their edits. No frame starts within 4,000 cycles of the end of the window.

The model frames each stream as Receive parsing does, makes each shim's requests at the cycles of the Request timing sections of the shim chapters, and runs the edit engine's two request sets over the whole stream (``fz_line_model``). Every word on ``o_mac_rx`` and ``o_pcs_tx`` after reset must equal the model's, and port counters 0 to 28, the global counters and STORE_OCCUPANCY of every bank are read at the end against it. The master contexts never launch and no frame is inserted, so the store and the generated stream stay empty. Runts, cut frames and frames left with a bad FCS on purpose are listed for the capture check, and every other frame must decode clean.

With seed 1 in the simulator (``make test TESTS=tb_runts SIMS=simulator``) the bench sends 2,756 runts towards the MAC and 2,782 towards the PCS, the model gives requests to 2,048 frames, and all 979 checks pass. The run simulates 533,000 cycles, most of them the idle end of the drain window.

Links, the software queue and counters
======================================

Six top-level tests cover the environment's faulty links, resets in mid-traffic and the software side of the CPU path.

.. csv-table::
   :header-rows: 1
   :widths: 16 54 30

   "test", "stimulus and checks", "rule"
   "``tb_env_link``", "A slave context exchanges with a master whose clock runs at +40 ppm and drifts by 20 ppm per ms, two-step for 15 measurements and one-step for 15 more, with the servo enabled (window 4). On the link from the master every fifth frame gets one bit flipped and every seventh other frame arrives twice, the copy 600 cycles later. Then 48 transparent Sync and Delay_Req frames (three encapsulations) enter another port of an E2E time base through the same faults. Every measurement must equal the model fed with the frames in wire order, every servo command must agree with the double-precision model, every frame towards the switch must equal the receive model (a bad FCS stays bad), every transparent copy must equal the transmit model's edit of one good frame, the copies must number seven per good frame, and counters 0 to 12 of every port must equal the model of every frame that entered. Eight more frames of the same kinds, six on the transparent port and two on the slave's port, then get one bit flipped as the link flips it and are sent alone. Each must change nothing that the registers show except its drop counter, which must gain exactly one, and must hand no measurement to the servo (the malformed-frame check of the drop tests). A flip that leaves the model no PTP frame is drawn again, up to 64 times, because such a frame reaches no PTP counter.", "Receive parsing (Checks), Exchange protocol, Transmit shim"
   "``tb_swq``", "General, TLV-carrying (Announce, Signaling with an organization TLV, Management), reserved-type, unmapped-domain and event messages enter two ports and are trapped by the switch, a Sync twice back to back, and a frame of no protocol comes straight from the switch. A host model reads the queue through SWQ_STATUS and SWQ_DATA. Each record must hold the frame byte for byte as it entered, with the metadata and receive timestamp of the CPU path chapter from the receive model (the second copy of the Sync has none, and counts once in TS_DUPLICATE). A Delay_Req sent twice back to back into a master context must be answered once, with the model's Delay_Resp, and the copy must count in TS_DUPLICATE and DELAY_REQ_NO_TS. A 10-octet frame and a PTP frame with versionPTP 1 must count in CPU_MALFORMED, beats without a start bit must be dropped uncounted, and a frame cut by the next start must count once while the next frame reaches software. Twenty frames about 400 cycles apart into a bucket of 3 tokens that gains one every 3,125 cycles (the reset period) must be admitted exactly as the model's bucket admits them, the rest counted in SW_RATE_DROP, and 70 frames into a queue that is not read must leave 64 records and count 6 in SW_QUEUE_DROP. A one-step IPv6 Sync of the port's own identity, sent by software without compensation octets, must equal the transmit model and count in TX_NO_TRAILER. Ten Delay_Req leave a port with software timestamps on while no record is read: the first seven records (record buffer, output queue and port queue) must equal the transmit model's key and entry, and the other three count in SW_TS_OVERFLOW. The DRAIN_DONE, SWQ, SW_TS, SWTX_DONE, SW_QUEUE_DROP and SW_TS_OVERFLOW interrupts are each raised, masked and cleared (IRQ_STATUS, IRQ_ENABLE, IRQ_PENDING and ``o_irq``), and the level sources stay set while their level holds. Every port and global counter is then read and compared with the model.", "CPU path (Receive unit, Software receive queue), Registers (Counters, Interrupts, Software transmit buffer), Transmit shim"
   "``tb_swq_tlv``", "A master context on port 2 receives eight Delay_Reqs 3,000 cycles apart (Ethernet and UDP/IPv4, zero to two tags), those with an even sequenceId carrying an organization extension TLV. Every Delay_Req must be answered by a Delay_Resp equal to the model's, built from the model's receive timestamp. Each one with a TLV must also reach software byte for byte, with record word 0 bit 19 set and the looked-up entry in its record as the model gives it, and none without TLVs may. Then the port's bucket is emptied (burst 0, period 3,125), three more Delay_Reqs with TLVs must still be answered while their copies are dropped, and SW_RATE_DROP must read 3 and SW_QUEUE_DROP 0. Copies of messages for a slave context are checked in ``tb_corner_negative_tlv``, and copies of peer-delay messages in ``tb_peer_copies``.", "CPU path (Classification, Receive unit, Software receive queue)"
   "``tb_env_reset``", "Three resets, each while a 512-octet software frame is on the generated stream (ready 20 %), a 900-octet frame is on the trapped-frame stream, 1,500-octet frames are on both XGMII inputs of four ports and reads are queued. In the first cycle after each reset the environment offers an Announce on one receive input, a frame on one transmit input, a frame on the trapped-frame stream and a write of IRQ_ENABLE. Both XGMII frames must leave untouched 12 cycles later, the receive one counted once under its drop reason, the write must be taken in that cycle and read back, the generated stream must open with the abort beat, and the stream frame must reach software as a frame of no protocol. The environment checks every output while reset is held.", "Interface (Clock and reset), Registers (Bus interface), CPU path (Streams)"
   "``tb_swtx``", "Two-step master contexts on all eight ports (three encapsulations, zero to two tags) send a Sync every 300 cycles, which keeps the generator busy, while software sends 14 frames of 60 to 512 octets through both transmit buffers to random ports, with the stream ready 60 % of the cycles. Every generated frame must be a Sync equal to the model's, a Follow_Up equal to the frame built from its Sync's egress time, or the next software frame exactly as written and to its port, in request order. No beat may have a sparse ``tkeep``, and no software request may wait behind more than 64 frames of the second and third classes (plus the three taken ahead of it). Syncs that leave within 100 cycles of the contexts being disabled need no Follow_Up, because a Sync is the port's own only while its context has a role.", "CPU path (Software frames, Arbitration and output)"
   "``tb_swtx_order``", "The same test (macro ``SWTX_ORDER``) with one more software request, written once the stream has been held for 900 cycles, so three frames are taken and Syncs of the eight masters wait. The stream is released 900 cycles later. A software request is taken only when no frame is taken and unsent, and strict priority serves a waiting Sync first, so the held software frame must leave after the three frames taken while the stream was held and after at least one Sync. The order between Follow_Ups and the second and third classes is not checked here, because the cycle in which a Follow_Up descriptor is offered is not seen outside the block. ``tb_gen_order`` checks it with every descriptor offered long before the release.", "CPU path (Arbitration and output)"

The frames that the token bucket admits are predicted exactly from their decision cycles and the period counter's phase since reset, as the CPU path chapter gives them. Port counter 0 counts good PTP frames, as the Receive parsing and Registers chapters give.

Every port counter and every global counter is read over AXI4-Lite and compared with the model in at least one top-level test. SERVO_CMD_DROPPED is provoked and compared in ``tb_pps_edges_4`` and EVENT_REJECTED in ``tb_pps_edges_3``. NOTE_OVERFLOW must read zero in ``tb_note_overflow`` and equal the notifications never taken under load in ``tb_note_load`` (see Store notifications and occupancy). Legal traffic cannot make it count, so its count and its interrupt bit are never seen set at the top level. The interrupt bits SERVO_CMD_DROPPED, EVENT_REJECTED and STEPPED (time base 2) are raised, masked and cleared by the two 1PPS edge tests. The LOCKED, LOCK_LOST and HOLDOVER bits are checked for time base 0 in ``tb_corner_negative`` and for time bases 1 to 3 in ``tb_corner_negative_tb1`` to ``tb_corner_negative_tb3``.

Store notifications and occupancy
=================================

Only an own event message that leaves a transmit shim makes a store notification: a two-step Sync or a Delay_Req for fz_xchg, and a Pdelay_Req or a two-step Pdelay_Resp for fz_p2p (Transmit shim, Timestamp insertion). Every receive timestamp is stored for the receive unit, which looks it up itself, so a Delay_Req received for a master context makes none. Own frames are built by the frame generator, one frame of at least eight beats at a time on one stream for all ports, and the switch holds each for at most 385 cycles. All ports together therefore see at most one own event message per eight cycles on average, in bursts that the switch's delay allows. The chapters give no intake rate of the two destinations from which a loss could be predicted for such traffic, only that each takes a notification while fewer than four of its lookups are outstanding. A notification waits in its bank until its destination takes it, so none can be lost (Timestamp store, Queues). ``tb_note_load`` measures how many notifications legal traffic keeps waiting and checks that none is lost, and ``tb_note_overflow`` holds fz_xchg back for longer than the queues outside the bank could cover. ``tb_hold_room`` measures the room that waiting notifications leave in a bank, and the Follow_Up credits that time out while the stream is held.

The tests watch the notification handshakes between the store and its destinations inside ``fz_top`` (``note_xchg_valid``, ``note_xchg_ready`` and ``note_xchg``, and the same for ``note_p2p``). Every expected notification comes from the transmit model's insert and consumer for each frame on the link.

.. csv-table::
   :header-rows: 1
   :widths: 16 54 30

   "test", "stimulus and checks", "rule"
   "``tb_note_load``, ``tb_note_load_2``, ``tb_note_load_3``", "One source (``dv/top/tb_note_load.sv``), the case from ``NOTE_LOAD_CASE``, and each case draws its traffic from a seed of its own. All 32 contexts are busy at the shortest interval (256 cycles): on every port time bases 0 and 1 are two-step masters and 2 and 3 are slaves. Ports 4 to 7 run peer delay with two-step answers and an own Pdelay_Req every 1,024 cycles, and their slaves launch no Delay_Req. Peer delay is turned on after the interval has been written, since the launch timer reads the interval only when it restarts. A peer on each of these ports sends a Pdelay_Req 300 to 1,000 cycles after the follow-up of its previous one, because the responder keeps two records of two-step requests and drops the follow-up of an overwritten one. A partner sends a Delay_Req for a master context on each of ports 0 to 3 every 900 to 1,100 cycles. The templates give the shortest frames (untagged Ethernet). The switch holds one generated frame in four for a random time of up to 385 cycles, and keeps every frame of the last 385 cycles before a hold until the hold starts, so that the own event messages of each port reach its link in one burst while the stream is held. The stream is held three times for 10,000 cycles (39 Sync intervals), with 3,000 cycles of flow before each hold and 6,000 after the last. Partner requests stop 3,000 cycles before the end. Every notification queued before the stop must be taken by its destination, which counts when a transfer on the handshake carries its port and key. NOTE_OVERFLOW, FOLLOW_UP_TIMEOUT and the TS_OVERFLOW counter of every port must read zero, and IRQ_STATUS must show neither NOTE_OVERFLOW nor TS_OVERFLOW. Every two-step Sync sent before the stop must have a Follow_Up equal to the model, every partner Delay_Req a Delay_Resp equal to the model, and every peer's Pdelay_Req a Pdelay_Resp on its link and a Pdelay_Resp_Follow_Up on the stream, both equal to the model. The test reports the most notifications of one port that waited at once.", "Timestamp store (Queues), Exchange protocol (Follow_Up path), Peer delay (Launch, Responder, Store traffic)"
   "``tb_note_overflow``", "A two-step master context on port 5 launches nothing of its own. The test forces ``note_xchg_ready`` (as the store sees it) and ``note_xchg_valid`` (as fz_xchg sees it) low, so neither side sees a transfer, and sends 13 own two-step Syncs on the port's transmit input, more than the six places of the port stage and the output queue. NOTE_OVERFLOW must read zero while held and after the release, no notification may be taken while held and exactly 13 after. STORE_OCCUPANCY must read 13 for the port while held, also after 2,500 cycles of aging (limit 1, tick 1,000) during the hold, since pending entries do not age, and zero once the notifications have been taken. All 13 Syncs must get Follow_Ups equal to the model after the release, with no TS_AGED count and no Follow_Up credit timed out. Then the context launches Syncs every 3,000 cycles and a partner's Delay_Reqs arrive, and every generated Sync, Follow_Up and Delay_Resp must equal the model, NOTE_OVERFLOW must stay at zero and every bank must end empty.", "Timestamp store (Queues, Occupancy), Registers (Global counters, Interrupts, Store status)"
   "``tb_hold_room``", "On the one-port block with aging off, the stream is held twice. In the first hold a two-step master context of time base 1 that launches nothing gets 20 own two-step Syncs on the port's transmit input. The generator takes three of their Follow_Ups and fz_xchg keeps four lookups, so STORE_OCCUPANCY must read the other 13 and the bank has room for 51 more. A partner then sends 56 Delay_Reqs for that master context, whose trapped copies the switch keeps until the release, and two more own Syncs follow. STORE_OCCUPANCY must read 64, TS_OVERFLOW 7, TS_DUPLICATE and NOTE_OVERFLOW zero, the TS_OVERFLOW interrupt is raised, masked and cleared, and no frame may leave the stream. After the release the 20 Syncs stored must get Follow_Ups equal to the model, in the order of the Syncs on the link, and the two refused none. The first 51 Delay_Reqs must get Delay_Resps equal to the model in request order, with the receive timestamps of the model, and the last five none. DELAY_REQ_NO_TS must read 5, FOLLOW_UP_TIMEOUT zero and STORE_OCCUPANCY zero. In the second hold a two-step master of time base 0 (Sync interval 256 cycles, ``follow_up_timeout`` 2,500 cycles) runs until four Syncs have their Follow_Ups, and the stream is held for 6,000 cycles while the switch sends each generated frame 380 cycles after it leaves the stream. FOLLOW_UP_TIMEOUT is read before the first credit can time out and between the later timeout windows, and each read must equal the credit model, while STORE_OCCUPANCY reads zero. After the release the seven held Syncs and eight more, one per free credit, must leave before the first Follow_Up, and the next Sync only after that Follow_Up's report, so 15 Syncs are owed a Follow_Up at once. Every Sync must equal the model, every Sync on the link up to 960 cycles before the last counter read must have exactly one Follow_Up equal to the model, in Sync order, and FOLLOW_UP_TIMEOUT must still read the model's count.", "Timestamp store (Insert, Occupancy, Queues), Exchange protocol (Schedule, Follow_Up path, Delay_Resp responder), CPU path (Arbitration and output), Registers (Counters, Interrupts, Store status)"

These tests run in Verilator and in the simulator. ``tb_note_overflow`` forces and releases its two internal nets on a falling clock edge, and both simulators must give the same counts.

The waits come from the held stream: a Follow_Up result of fz_xchg cannot leave while the generator is stopped, its four lookups stay outstanding, and Syncs and Delay_Reqs that the switch still holds keep arriving. A store that queued notifications outside the bank lost one under this load (Design review, L1).

Room and credits under a held stream
------------------------------------

``tb_hold_room`` watches no internal net. Its expected values come from the chapters' sizes and rules, applied to what the ports show.

In the first hold the number of notifications left waiting in the bank is the number of own two-step Syncs less the three frames that the generator takes while no beat can leave (CPU path, Arbitration and output) and the four lookups that fz_xchg keeps outstanding while its Follow_Up descriptors cannot leave (Exchange protocol, Follow_Up path, and Timestamp store, Queues). The room for other inserts is the bank depth less those entries, and the inserts past it are refused in their arrival order, because nothing frees an entry while the stream and the trapped copies are held. The Syncs enter on the transmit input rather than from the generator, since Syncs that the block launches reach the link during a hold only when the switch kept them from before it, as in ``tb_note_load``, and their number then depends on the switch's timing.

The credit model of the second hold applies the Follow_Up path's rules: one credit per launch of a two-step Sync, returned oldest first by a report (the cycle after a Follow_Up's last beat) or by a timeout between ``follow_up_timeout`` and ``follow_up_timeout`` + 4 cycles after the launch, and no launch while eight are owed. A launch shows at no port. Before the hold the generator is idle, so a launch is taken to lie 12 to 20 cycles before its Sync's first beat: the 12 cycles are the CPU path chapter's latency, and the 8 cycles allowed for the take are an assumption of the bench, which the chapters do not bound. While the stream is held, the launches follow the schedule at exact intervals, three into the generator and four into the Sync queue (Exchange protocol, Contexts and events), after which the scheduler waits. A read of FOLLOW_UP_TIMEOUT or a count that falls within 16 cycles of a possible timeout is undecided and fails the bench, so the reads are placed 128 cycles away from every window. After the release, the Syncs ahead of the first Follow_Up are the held ones and one per free credit, provided the catch-up, one launch per scheduler visit (every 32 cycles on one port), ends well before that Follow_Up, which the bench also requires. Held credits left at the release are replayed against the reports that follow. For a credit launched after the release the model uses a bound: a report finds no credit only while fewer credits are owed than Syncs wait for their Follow_Up, so owed credits never outnumber those Syncs, and with Follow_Ups in Sync order a credit is returned by its own Sync's report at the latest. No such credit times out when that report comes within the timeout of the earliest launch that the schedule allows, which the bench checks for every Sync.

The bench does not check the notification handshake itself (``tb_note_load`` and ``tb_note_overflow`` do), the meeting of a report and a timeout in one cycle, which no test drives (Requests that meet in one cycle), aging of held entries (``tb_note_overflow``), or more than one port. Every check of the bench has been made to fail once on a scratch copy with a wrong expected value or with the event removed. Copies with another hold or timeout pass, since the expected values follow the model.

In the simulator (``make test TESTS=tb_hold_room SIMS=simulator``) the bench passes with seeds 1 to 4, with 190 checks each, and the FOLLOW_UP_TIMEOUT reads give 0 to 7, one more for each credit, at cycles 2,550 to 4,342 of the hold. In Verilator, seed 1, it passes with the same 190 checks and the same reads on the shared build of the one-port block.

Generator order, simultaneous inserts and epoch bits
====================================================

Four top-level tests share ``dv/top/tb_proto.sv``, which takes its case from ``PROTO_CASE`` and its module name from ``PROTO_TOP``. The switch model holds each frame from the CPU port for 385 cycles, the most that the interface allows for PTP frames, so the egress of a generated frame, and every descriptor that follows from it, comes well after the frames around it have left the stream.

.. csv-table::
   :header-rows: 1
   :widths: 20 50 30

   "test", "stimulus and checks", "rule"
   "``tb_gen_order``", "Port 0 carries two-step masters of time bases 0 and 1 and peer delay, and port 1 slaves of time bases 2 and 3, whose Delay_Reqs need a port with peer delay off. Two Syncs and a two-step Pdelay_Resp leave, then the stream is held for 3,600 cycles. While it is held, two Pdelay_Reqs (answered one-step) and two Delay_Reqs arrive 40 cycles apart, the Follow_Ups and the Pdelay_Resp_Follow_Up of the frames that left become due, the next Syncs, both Delay_Reqs and the port's own Pdelay_Req are launched, and software sends two frames. The 14 frames that leave after the release must come in the order of ``fz_gen_order_model``: the three taken first in arrival order, then Follow_Ups in arrival order, the second class, the third class, each round robin from the kind served last, and the software frames in request order. Syncs must equal the model's frames and every Follow_Up must carry its Sync's egress time.", "CPU path (Arbitration and output), Exchange protocol (Schedule, Follow_Up path), Peer delay (Responder)"
   "``tb_gen_order_wait``", "A software request behind a generator that never stands idle. Every context of every port is a one-step master with a Sync interval of 256 cycles, and a partner's Delay_Reqs arrive on every port (30 each, 40 cycles apart), so the second and third classes are always offered. With the stream held and nothing else offered, a first software request is taken at once, and a second one then waits behind it. The load starts while the stream is still held, and the stream is released 2,000 cycles later. The model replays the frames that left in their order, each offered just before its take, with the second request waiting from the start. The second software frame must leave where the model places it, after exactly 64 frames of other classes, and the stream must run back to back from the release to the frame before it, so that the generator always held a frame taken and unsent and only the 64-frame rule can have sent the request.", "CPU path (Arbitration and output)"
   "``tb_overflow_same_cycle``", "The exchange chapter (Schedule) keeps launches of different contexts at least 8 cycles apart, and the generator sends one frame at a time, so eight Syncs never leave the block in one cycle. The switch can still send them into their ports in one cycle, and this test does so. Eight two-step masters of time base 0 with one phase launch a Sync each in four rounds 30,000 cycles apart, and the switch holds the eight Syncs of a round until the last has left the stream and sends them all in one cycle, at most 385 cycles after the first left (checked on every port's transmit input). Before round 0 every bank is filled with 64 ingress timestamps of another time base, before round 2 the banks of the even ports, and each fill is aged out after its round. Each refused insert must count once in its port's TS_OVERFLOW, FOLLOW_UP_TIMEOUT must gain one per refused Sync, the TS_OVERFLOW interrupt is raised, masked and cleared, TS_AGED must count every fill, and every Sync into a free bank must have a Follow_Up equal to the frame built from the model's egress time, with none for a refused Sync. Eight Syncs in every round show that the credits came back.", "Timestamp store (Insert), Exchange protocol (Schedule, Follow_Up path)"
   "``tb_epoch_bits``", "Ten stages on time base 0. In each one a Sync enters port 2 (software timestamps on, no slave context) and reaches software with its receive timestamp, and a Delay_Req from the switch leaves port 3 (software timestamps on) and gives a software transmit timestamp record. Then software writes one command: a step of zero with either sign, a slew, a rate word, or a step whose nanoseconds are 10^9, in an order that makes eight phase changes. TB_STATUS must show the low two bits of the model's epoch after every stage, and each record must equal the model, with the entry's epoch equal to the number of phase changes before it. Software then takes a record's age as TB_STATUS bits less record bits modulo 4. That must be right for every record fewer than four phase changes old, and exactly the records four or eight phase changes old must look current.", "Time bases (Step epoch), Registers (TB_STATUS, Timestamp records), CPU path (Software receive queue)"
   "``tb_record_order``", "Two records wait in each record buffer. Before each record every time base takes t + 1 phase changes (t + 2 for the second record), so the two records differ in every epoch and none is zero. Each record is a Delay_Req leaving port 3 (software timestamps on), of time base 0 and then 1, and an edge of the 1PPS input and then of event 0. With the first records held, 0x00C0 to 0x00F0 must answer SLVERR, read zero and leave the records held. Software then reads each buffer in address order in one run of reads: the first record, word 0, the second record, word 0, and every word once more. Each record must equal the transmit model or the 1PPS model (the time bus two cycles after the pin) with its own epochs, word 0 after the last word must show the second record and then zero, and every word must read zero once both have left. SW_TS_OVERFLOW, PPS_REJECTED and EVENT_REJECTED must read zero.", "Registers (Timestamp records, Step epochs, Bus interface)"

``fz_gen_order_model`` applies every arbitration rule of the CPU path chapter, the 64-frame rule for a waiting software request included. In the simulator (``make test TESTS="tb_gen_order tb_gen_order_wait" SIMS=simulator``) ``tb_gen_order`` passes with 49 checks and ``tb_gen_order_wait`` with 16. There the second software frame leaves 65th after the hold, behind the first one and 64 frames of the second and third classes, with its first beat 585 cycles after the release.

Requests that meet in one cycle
===============================

Where two requests can meet on one address or resource, the chapter that owns the resource gives the outcome. ``tb_collide`` places the register unit's own pairs on the AXI4-Lite pins (see the test plan), and the pairs of the other units are placed from the block's ports where the specification gives the cycle of both events there. The bench then either drives the two events into one cycle directly, or sweeps one request over a window of cycles around the other and checks the chapter's outcome in every trial, so that one trial must be the collision. A sweep checks the rule only where the other event's cycle is known, from the specification or from a read that shows it. Otherwise a block that settled the meeting the other way would give the same outcomes with the step one cycle earlier, and no check could fail.

.. csv-table::
   :header-rows: 1
   :widths: 24 20 56

   "requests in one cycle", "rule", "test"
   "a SWTX_SEND write and the generator's take of the held request", "Registers (Software transmit buffer, Concurrent requests)", "``tb_collide``. The take shows at no pin, but SWTX_SEND bit 31 reads one up to and including the take cycle. A read in the cycle after each swept write must find bit 31 clear in exactly one trial, whose write met the take, and that write must be refused and the next accepted. In the simulator with seed 1 the take fell 6 cycles after frame 0's first beat."
   "the overwrite and the addend of an own one-step Sync over UDP in a transparent time base", "Edit engine (Request deadlines), Transmit shim (Request timing)", "``tb_collide``. The shim itself sends the fraction again and requests the overwrite in the cycle of ``o_hdr_valid``, past the addend's checksum deadline, so every such frame meets the rule. One frame over UDP/IPv4 with a non-zero checksum and one over UDP/IPv6 with compensation octets must equal the transmit model. The cycle of the two requests is inside the shim and is not observed."
   "the servo's slew and a software slew loading the slew guard", "Servo (Slew guard)", "``tb_collide_guard``. Both loads are placed in one cycle from the measurement handed over at the servo's boundary (Observation points). With seed 1 the servo's guard ended 5,331 cycles after that measurement, where the software slew's would have ended after 16,526, and one measurement fell inside the first and three more inside the second."
   "a transmit buffer word written and read", "CPU path (Resource conflicts)", "``tb_collide_buffer``. The read shows at no pin, so the write is swept over 40 cycles and the outcomes must change from new to old in adjacent trials."
   "an insert write and an age tick", "Timestamp store (Aging, Requests that meet)", "``tb_collide``. Ticks fall in cycles k x ``age_tick`` from reset, and an RX insert is written six cycles after the terminate enters the shim."
   "an insert compare and the tick that expires the same key", "Timestamp store (Insert, Requests that meet)", "``tb_collide``. The compare is the cycle before the insert is written."
   "an insert decision and a port disable", "Timestamp store (Port disable)", "``tb_collide``. The disable takes effect in the cycle after its write executes."
   "an insert write and a lookup compare of the same key", "Timestamp store (Requests that meet)", "none. The exchange and peer delay look up an entry only on its notification, which is queued when the entry is written. The receive unit looks up a trapped frame, which the switch presents no earlier than 16 cycles after its terminate left the RX shim (Streams to the CPU port), long after the insert. The receive unit's latency from a trapped frame to its lookup is not specified either."
   "a lookup compare and a port disable, or two lookups of one key", "Timestamp store (Requests that meet)", "none. No chapter gives the cycle of a lookup at a port: the receive unit's latency from a trapped frame is not specified, and the exchange and peer delay take a notification as soon as a lookup slot is free."
   "an age tick and the release of a pending entry", "Timestamp store (Queues, Requests that meet)", "none. The release follows the destination's take of the notification, which shows at no port."
   "a Follow_Up report and the timeout of its credit", "Exchange protocol (Follow_Up path)", "none. The report's cycle follows from the pins (the cycle after the Follow_Up's last beat), but the launch shows at no pin and the timeout may fall anywhere from ``follow_up_timeout`` to ``follow_up_timeout`` + 4 cycles after it. A sweep would find the step from no FOLLOW_UP_TIMEOUT gain to one gain, and a block that counted the meeting as a timeout would give the same step one cycle earlier, still inside the window."
   "a peer-delay request raised in the cycle it is served", "Peer delay (Launch)", "none. A request is served when its descriptor enters the one-entry output register, which shows at no port. The CPU path gives the first beat 12 cycles after the generator takes a descriptor only with the stream ready and nothing ahead (Latency), and not the cycle in which the register is refilled after a take."
   "a launch and a message or lookup result of the port", "Peer delay (Launch)", "none. Neither the launch nor the cycle in which the receive unit or the store hands peer delay a message or result shows at a port."

The sweeps of ``tb_collide`` also check the cycle at which each other event is expected: the insert's cycle from the terminate seen on ``i_pcs_rx``, the disable's and the reads' execution from the pins, and the expiry on STORE_OCCUPANCY one and four cycles after it (one and six in the duplicate case, where the second entry is written later).

The generator hands the written word to the frame in place of the RAM's output when a write meets the read of its word, because the RAM wrapper returns an undefined word then. In the simulator, which starts the design from random state, such a word followed the seed (``0xFA47D5EC`` with seed 1, ``0xB9A54FA5`` with seed 2), and a run without the random start gave ``0x00000000``. A scratch copy of the generator whose bypass word never takes the meeting write fails ``tb_collide_buffer`` on the word written four cycles after the first beat.

Each check of these sweeps and of the guard bench has been shown to fail once in the simulator on a copy of the bench with a wrong expected value, never committed, and each copy failed on the check it was meant for.

In the simulator with seed 1, ``tb_collide`` passes with 3,031 checks (also with seed 2), ``tb_collide_buffer`` with 336 and ``tb_collide_guard`` with 22 (both also with seeds 2 and 3).

``tb_collide_guard`` forces a request register of its own onto the AXI4-Lite pins to write TB_COMMAND, and that register starts at zero. Without an initial value it starts unknown in the simulator, which takes the valid bits as low, and random in Verilator, which with seed 1 sets ``awvalid``, ``arvalid`` and ``rready`` with unmapped addresses. The slave then holds a stray write address from the force on, pairs the TB_COMMAND data with it and takes a read every three cycles, so the write executes in cycle t + 12 rather than t + 11. The block follows the Registers chapter (Bus interface) in both cases, and the harness's protocol checker reports the unknown valid in the simulator (Invariants). Copies of the bench that expect the execution in cycle t + 10 or t + 12, or that force the request with ``arvalid`` and ``rready`` set, fail that check with seed 1 in the simulator.

Peer delay tests
================

Six top-level tests check the peer-delay unit against ``fz_peer`` link partners on all eight ports. The first five share ``dv/top/tb_p2p.sv``, which takes its case from ``P2P_CASE`` and its module name from ``P2P_TOP``, with one file list ``dv/top/tb_p2p_<n>.f`` per case. ``tb_p2p_6`` has a source of its own. The tests read the link delay where the specification lets a testbench see it: through the port's link delay registers, whose result count shows every result written, in the measurements that a slave context on a peer-delay port hands to the servo (delay = 2L), and in the correctionField of transit Syncs of a P2P time base.

.. csv-table::
   :header-rows: 1
   :widths: 14 56 30

   "test", "stimulus and checks", "rule"
   "``tb_p2p_1``, ``tb_p2p_3``", "Requesters on all eight ports every 6,000 cycles, one-step peers on ports 0 to 3 and two-step peers on 4 to 7, over links of 10 ns to 2.1 µs, one asymmetric, some with exponential variation, loss and duplication, one peer at +40 ppm, late copies of the previous answer, answers for another requester, follow-ups from another responder, follow-ups ahead of their response, lost follow-ups and follow-ups whose responseOriginTimestamp is past the second. Duplicates, swaps and lost follow-ups also come on every N-th answer, so that every kind occurs in every run. The port 3 peer aims its turnaround so that the doubled delay is exactly twice the 1 ms limit, one and two more, far beyond it, the same below, the old 32-bit ends, a negative and an ordinary value. Every Pdelay_Req equals the generator's frame with sequenceIds from 0, and is inserted for the peer-delay unit. Four ports are slave contexts of the four time bases (ports 0 to 3 in case 1, 4 to 7 in case 3), fed a one-step or two-step Sync in the middle of each interval, and every measurement the servo takes from them equals the model's bit for bit, link delay and offset included. Both ends of the range must reach the servo exactly, and at least four results must saturate. In the middle of every interval PORT_PEER_STATUS, PORT_LINK_DELAY and PORT_PEER_STATUS again are read on every port, and must show the model's valid bit, saturated bit, result count modulo 256 and 40-bit link delay, unchanged between the two status reads. Counters 19 to 26 of every port must read the model's counts after the requesters are stopped, and each of the eight must have counted at least once. On ports with a nominal-rate peer every measured link delay must lie within 0.01 ns of a delay the link drew.", "Peer delay (Launch, Matching, Link delay, Use of the link delay), Exchange protocol (Measurements), Registers (port registers, port counters)"
   "``tb_p2p_2``", "Responders on all eight ports at once, one-step on ports 0 to 3 and two-step on 4 to 7, each answering a requesting peer every 3,000 cycles over links of 200 ns to 5 µs, peers at 0 to 70 ppm. Every Pdelay_Resp on the link and every Pdelay_Resp_Follow_Up on the generated stream equals the model built from the Pdelay_Req's RX entry and the Pdelay_Resp's TX entry. The peer's own link delay, computed from its clock and the block's answers, must lie within 0.01 ns of the link's delay plus the error its clock rate makes over the round trip, so a one-step requester checks the one-step Pdelay_Resp. Every follow-up's last beat must be within 312 cycles of its Pdelay_Resp's start character on the link.", "Peer delay (Responder), CPU path (Message contents), design review findings 3 and 5"
   "``tb_p2p_4``", "Two time bases in P2P transparent mode: the peer-delay domain and a transit domain that the switch floods. All eight ports measure their links and answer their peers, and every interval a one-step or two-step upstream Sync enters one port in turn and is flooded to the seven others. Every copy equals the receive and transmit models, and its correctionField must gain exactly the egress count less the ingress count, both latencies, the ingress port's asymmetry and the link delay that the model holds for the ingress port, computed from the cycle numbers. Two-step Follow_Ups pass unchanged. Every Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up from a peer reaches the MAC as it arrived, the block's own Pdelay_Req leaves as generated and its Pdelay_Resp equals the own-message model, in both P2P time bases.", "Peer delay (Use of the link delay), Receive shim and Transmit shim (transparent edits), design review finding 2"
   "``tb_p2p_5``", "Case 1 with drifting peer clocks: the one-step peer on port 0 and the two-step peer on port 4 drift by 20 ppm per ms, and the two-step peer on port 5, with zero bodies, starts at −25 ppm and drifts by −20 ppm per ms. All checks of case 1 hold, and the drifting ports are left out of the true-delay check as the +40 ppm port is.", "as ``tb_p2p_1``"
   "``tb_p2p_6``", "Links of about 1 ms each way, 312,500 cycles, on all eight ports: one-step peers on ports 0 to 3 and two-step peers with t2 and t3 in the bodies on 4 to 7, over the same four links (999,990 ns both ways, 1,000,000 and 999,999.9 ns, 1,000,400 ns both ways, which is past the range, and 999,200 and 1,000,700 ns). The requesters are enabled during the post-reset drain window with an interval of 700,000 cycles, so the first Pdelay_Req of every port leaves after the window and each port completes one exchange before its second launch. PORT_PEER_STATUS and PORT_LINK_DELAY must show the model's valid bit, saturated bit, result count and link delay before the exchange, after it and after ``peer_enable`` is cleared. The model's link delay must lie within 0.01 ns of the links' mean, limited to 1 ms, and the 1,000,400 ns links must saturate while the 999,990 ns links do not. A one-step or two-step Sync of a P2P transparent time base then enters each port in turn, and each of its seven copies must equal the receive and transmit models, with the correctionField gain of ``tb_p2p_4``, which here includes link delays above 2^32 units. Counters 19 to 26 must read the model's counts, zero on every port.", "Peer delay (Launch, Link delay, Use of the link delay), Registers (port registers, port counters)"

``tb_follow_up_peer`` is ``tb_follow_up`` built with ``FOLLOW_UP_PEERS``: the same 32 two-step master contexts and software frames, with two-step peer-delay responders on all eight ports in the load. A peer on every port sends a Pdelay_Req in each Sync interval, within 400 cycles of the Sync burst. Besides every check of ``tb_follow_up``, each Pdelay_Resp on the link must have its Pdelay_Resp_Follow_Up on the generated stream, equal to the model, with its last beat within 312 cycles of the Pdelay_Resp's start character on ``o_pcs_tx``.

The links of ``tb_p2p_1`` to ``tb_p2p_5`` are at most a few microseconds long, and there both ends of the ±1 ms range are reached through the peer's turnaround. Only ``tb_p2p_6`` runs links of about 1 ms, and only at the positive end, since a link cannot have a negative delay. The servo is disabled in them, so its decisions are not checked here.

Master role with many slaves
============================

``tb_slaves`` runs master contexts of one time base on all eight ports, two-step on even ports and one-step on odd ones, every 8,192 cycles. Port 0 has 32 slave link partners (``fz_slave``) behind it, with their own clocks and path delays and distinct sourcePortIdentities, and every other port has one. Each slave takes every Sync and Follow_Up that leaves its port, and all slaves of a port send a Delay_Req 2,000 cycles after each Sync, so the 32 requests of port 0 arrive back to back with equal sequenceIds. Every Delay_Req must be answered exactly once on the generated stream by the frame the model builds from its RX timestamp (its own requestingPortIdentity, sequenceId, t4 and correctionField), with the last beat within 6,250 cycles (20 µs) of the request's start character, and every Delay_Resp on the link must be taken by exactly one slave. Every Follow_Up must carry its Sync's egress time in preciseOriginTimestamp plus correctionField, and every one-step Sync in originTimestamp plus correctionField. Each slave's mean path delay, computed from t1 to t4 as received, must lie within 0.01 ns of its path.

Servo modes
===========

``tb_servo_modes`` reuses the servo testbench of the target tests (slave context on port 0, master at +40 ppm and 200 µs away, 5 µs links) and its log, and every run ends with the comparison of every servo command against the double-precision model. Besides, a checker reads the time base from the time bus in every cycle: the offset D − F must grow by exactly the rate word in force (taken from the servo's commands ten cycles after they are presented), plus a slew increment of at most ``slew_bound``, except in the step cycle of a step. The slew increments of each slew must add up exactly to its commanded amount, and with no slew pending they must be zero. Each case has its own file list ``dv/top/tb_servo_modes_<n>.f``.

The master is placed behind the time base on seeds 2, 3, 6, 7 and so on. It is placed only once the time base has passed 200 µs, because the short post-reset drain window ends at about 6 µs and the master's time must not start below zero. Servo registers that change during a run are written 100 cycles after the measurement that ended the last exchange loop. The block decides that measurement with the old values, while the model applies a configuration record to every measurement from its cycle on, so a check fails any record logged less than 100 cycles after a measurement.

.. csv-table::
   :header-rows: 1
   :widths: 18 82

   "test", "stimulus and checks"
   "``tb_servo_modes_1``", "After 64 measurements the master neither sends Sync nor answers Delay_Req for 24 intervals, beyond the holdover timeout of 65,536 cycles. TB_STATUS must show holdover and IRQ_STATUS its HOLDOVER bit, the only command during the silence must be the holdover rate command, presented three cycles after the model's holdover request (``--holdover-exact``, since the silence leaves the datapath idle), and the time base must run at that rate word in every cycle. A copy of the servo that requests holdover one cycle late fails this check. When the master returns, holdover must end without a step. The window was cleared on entry, so the first decision slews what is left."
   "``tb_servo_modes_2``", "As case 1, but the master's time jumps by 20 µs during the silence. On return the servo must step exactly once."
   "``tb_servo_modes_3``", "Links without variation. The gate is turned off (``gate`` 0). After convergence software steps the time base so that it lies −5,100 ns, 4,900 ns, 1,050 ns and −950 ns from the master in turn (the step is the target less the time error that the time bus and the master's clock show at that moment), 48 measurements apart, each between a Delay_Req and its Sync, so the window is cleared and the servo's next decision sees the step alone. The decisions must be one step (then slews of whatever the step left, since the step's clear makes the time base fresh again) and slews only for the three others, each side of the 5,000 ns step threshold. The time base is fresh after each clear, so the first decision slews whatever lies below the step threshold and the 1,000 ns slew threshold is not exercised by these steps, and every slew must keep to the slew bound in every cycle and end exactly. With the gate on, the measurements taken during a long slew, or after a jump of the master's time, are rejected for a whole window, which is longer than the holdover timeout, so the time base enters holdover and drifts, and the PI filter's transient after a small offset lasts several time constants. Both leave residuals of some hundred nanoseconds at the next decision, with the model agreeing with every command, so the gate is off, each step aims at the offset from the time error, and the PI case comes last."
   "``tb_servo_modes_4``", "After convergence the links lose their variation, and software steps the time base by 800 ns, below the slew threshold, between a Delay_Req and its Sync. The servo must not step, and its first decision after the clear must slew. From exchange S + ceil(800 / 256) + 2 = 14 after the step, the Servo chapter's recovery bound (Loop dynamics) plus one exchange, 99 % of the next 57 exchanges must lie within ±16 ns. The links are quiet for this part because the Servo chapter bounds the recovery only to within the error of the estimate, and with variation an estimate from S measurements can miss by a few tens of nanoseconds. With variation, seed 1 in Verilator slewed 821.9 ns for the 800 ns step, and the PI filter then took the remaining 30 to 38 ns with its time constant (31 of 57 within 16 ns, worst 34.77 ns)."
   "``tb_servo_modes_5``", "Links without variation and the gate off, as in case 3. After convergence the master's time jumps five times, each right after a measurement and 48 to 80 measurements apart. A jump J moves one window minimum at once and leaves the other, so the first estimate after it is the time error before it less J / 2, and each jump is sized for an estimate of −1,500 ns, 5,100 ns, −4,900 ns, 1,050 ns and −950 ns. The window is not cleared by a jump of the master, so the first decision after it is not fresh. For each jump the double-precision model must show that decision as not fresh, with its estimate on the target's side of zero and of the thresholds, and decide slew, step, slew, slew and PI in turn, so that both sides of the step and of the slew threshold are met on a decision that is not fresh. No reject and no servo command may come between the jump and that decision (case 6 expects W rejects where it says so). The servo's command from that decision must be of the same kind alone, a step by the chapter's value of the model's estimate and a slew by −θ x 2^15. Before each jump TB_STATUS must show the lock exactly when the model's eight decisions before the read were PI updates within the lock threshold. Every slew of the servo must end exactly within the slew bound, checked cycle by cycle on the time bus."
   "``tb_servo_modes_6``", "Limits and switches of the decision, with the case 5 checks after each change. The master's time jumps 1.3 s ahead after the first measurement, beyond the one-way limit of 2^47 − 1 (2^-17 ns). The gate then rejects W measurements in a row, which clears the window, since no rate command has yet armed holdover. The first decision must be fresh, with both one-way terms limited, so that the model's estimate is exactly −(2^47 − 1), and the servo must step by the limit of 10^9 − 1 ns. The rejects, steps and slew that follow take up to about 63 measurements, and a jump into the empty window after that slew is not rejected, so the bench waits 64 measurements after the jump. After convergence holdover is turned off (``holdover_timeout`` 0) and the master's time jumps 1.3 s back, so W rejects clear the window again and the first decision must step by −(10^9 − 1) ns. With the gate then off and quiet links, ``step_threshold`` 0 turns a jump aimed at an estimate of 6,000 ns into a slew, and ``slew_threshold`` 0 with the step threshold back at 5,000 ns turns one aimed at −1,500 ns into a PI update. Neither of those two decisions is fresh."
   "``tb_servo_modes_7``", "The PI filter away from the defaults, with the gate off and quiet links. After convergence ``interval_log2`` is set to 31, above 23, so the integral term is rounded down, and a jump aimed at an estimate of −400 ns must give a PI update that is not fresh. Then ``interval_log2`` 5, which the servo takes as 8, kp and ki of 65,535 and both thresholds off, and a jump aimed at −20,000 ns, beyond the 32-bit limit of e. That decision must be a PI update, and at least one rate command after it must carry a limit of the rate word. Every rate word must agree with the double-precision model, which limits P, I, y and the rate word as the chapter does."

Cases 4 and 6 pass for seeds 1 to 3 in the simulator (``make test TESTS="tb_servo_modes_4 tb_servo_modes_6" SIMS=simulator SEEDS="1 2 3"``). In Verilator on the one-port block, case 4 passes for seeds 1 to 3 and case 6 for seeds 1 and 2. Case 6 fails on seed 3 there, with 31 rejects after the jump back where 32 are expected, while the model agrees with every command. The measurement just before that jump was a gate reject of its own, so the run of W rejects that clears the window began one measurement early, and the check does not count such a reject.

In the simulator (``make test TESTS=tb_servo_modes_5 SIMS=simulator``, 1,219,585 checks passed), the model's first decisions after the jumps aimed at −1,500 ns, 1,050 ns and −950 ns are a slew on −1,499.3 ns, a slew on 1,049.9 ns and a PI update on −948.5 ns, none of them fresh, and the servo's commands agree. So case 5 meets both sides of the slew threshold on decisions that are not the first after a window clear, and no further case is needed for that rule.

The servo forms its gain products in two cycles. The decision cycle forms the products of the error's two halves with the bytes of kp and ki from the time base's configuration, and the multiply cycle adds them, so every product, command and cycle is that of a single product (Servo, PI filter).

Software slews
--------------

The slew guard applies to every slew of a time base: when the time unit answers a slew as done, whether the servo's or one that software wrote, the guard is loaded by the formula of the Servo chapter's Slew guard section, with the software slew's amount (2^-32 ns) in place of \|θ\| x 2^15. The double-precision model takes the done answer of a software slew from a ``swslew`` record of the servo log, written in the cycle of the slew's phase change, and lists the measurements that a guard drops (``--guarded``). A software slew leaves the time base fresh, because only the done answer of the servo's own slew ends freshness.

``tb_servo_sw_slew`` runs the servo bench of the modes tests (default links and gate) and, after 64 measurements, writes a software slew of 2,500 ns and, 48 measurements later, one of −3,000 ns, each between a Delay_Req and its Sync. For each slew the guard's end is computed from the chapter's formula, and the model must drop exactly the measurements checked before it, at least one. No servo command may come from the slew's answer up to the model's first decision after the guard, which must be a slew of the software slew's sign between the slew and step thresholds, and the servo's next command must be that slew, −θ x 2^15. Every servo command must agree with the model.

Against a servo that loads the guard only for its own slews, the test fails in the simulator (Design review, L2). The model drops 11 and 13 measurements in the two guards and then decides slews of −2,489 ns and +3,005 ns, while such a servo answers each with a rate command, and the model comparison finds 6 differences (19 checks passed, 3 failed). The servo of the design passes the test in both simulators with 22 checks (Results).

Pulse per second
================

``tb_pps_edges`` checks the 1PPS outputs and the three inputs from the Pulse per second chapter. The model functions ``pps_crossing``, ``input_timestamp`` and ``pps_measurement`` are in ``fz_model_pkg``, and the testbench draws the input pins itself through the environment's ``input_levels``, keyed by the edge that drives them. Each case has its own file list ``dv/top/tb_pps_edges_<n>.f``.

.. csv-table::
   :header-rows: 1
   :widths: 14 86

   "test", "stimulus and checks"
   "``tb_pps_edges_1``", "All four outputs enabled, with compensations of 0, 1,000 ns, 999,999,999 ns and the 30-bit maximum (taken as 999,999,999), and widths of 1,000, 1, 0 (taken as 1) and 50,000 cycles. Set-time places every time base 30 µs before its threshold, then 20 µs before it followed by a step of 40 µs across it, then just past it followed by a step of 2 µs back across it (within one second for time base 1, into the previous second for the others), and finally with fast rate words 10 µs before it. Every cycle of every output must equal the waveform that the chapter's crossing rule gives from the time bus values, each crossing starting W cycles of high level in the next cycle (a forward jump of two seconds or more a cycle later) and a crossing during a pulse restarting it. The step back must start no pulse on any time base."
   "``tb_pps_edges_2``", "The 1PPS input every 20,000 cycles with jitter, a missing pulse, a 3-cycle and a 2-cycle glitch ahead of the edge (inside the filter's 4 cycles), an 8-cycle glitch 30 cycles ahead that is taken as the edge so the true edge falls outside the window, a 2-cycle low glitch inside a pulse, and a second pulse half a period after an edge. The window is 999,950,000 ns wide, so edges closer than 50 µs to the last accepted one are rejected. Event 0 and event 1 pulse between, event 1 with a 2-cycle glitch ahead and a pulse of exactly the filter's width, and once all three inputs rise in the same cycle. Software reads every record from INPUT_TS in address order, and each must come from the source and carry the four timestamps that the model gives from the time bus two cycles after the pin changed, less 4.8 ns and the input delay, with the epochs that the bus showed in that cycle, in order and lowest source first for the common edge. PPS_REJECTED must read the model's count of window rejects and EVENT_REJECTED zero. Time base 2 takes its time from the input with its servo enabled (window 4), and every 1PPS measurement the servo takes (``i_pps_meas`` of ``u_servo``) must equal the model's."
   "``tb_pps_edges_3``", "Event inputs only, and software reads no record while they pulse: event 0 six times 1,000 cycles apart, event 1 three times between them, and both once in the same cycle. The register buffer takes the first report and each input's report register holds the next of its own, so the model rejects the later edges, and the edges of one cycle count one rejection (7 in all). The EVENT_REJECTED interrupt (bit 10) must be set, leave ``o_irq`` low while masked, drive it once enabled and clear on a write of one. Software then reads the three records, which must come from the model's sources in order (the buffer first, then the report registers, lowest source first) with the model's four timestamps and the bus's epochs. EVENT_REJECTED must read the model's count and PPS_REJECTED zero."
   "``tb_pps_edges_4``", "Time base 2 follows the 1PPS input (16 edges 20,000 cycles apart, window 0) with its servo enabled, while software writes rate commands for time base 2 back to back in the first half of every period. The servo's commands are seen at the time unit's boundary (``i_servo_cmd``, ``o_servo_cmd_done`` and ``o_servo_cmd_dropped`` of ``u_phc``). A TB_COMMAND write executes in the cycle before its write response rises, and a servo command presented in that cycle must be answered by a drop in the next cycle, every other one by a done. At least one must meet a software command. SERVO_CMD_DROPPED must read the model's count, and the interrupts SERVO_CMD_DROPPED (bit 6) and STEPPED of time base 2 (bit 26, from a servo step that was taken) are raised, masked and cleared as in ``tb_pps_edges_3``."

Not done for the 1PPS unit: the servo's commands in ``tb_pps_edges_2`` are not compared with the double model. The expected-flag clearing after 10^9 + w ns is not reached in these runs.

Resets of the 1PPS unit
-----------------------

``tb_pps_reset`` checks that no assertion of ``fz_pps`` fails, and no output goes wrong, after resets of one to three cycles from random power-up state and after a reset in mid-operation. Every instance starts from a state of its own in both simulators: before the first clock edge the 96 instances showed 96 different output values in each. The testbench changes every input at the falling clock edge.

On the unit before ``a_adjusted_ns`` waited for the adjust stages to refill after a reset, the bench failed with each of the seeds 1 to 10 in both simulators on that assertion, at the edge that ends cycle 0 or cycle 1 after the reset. Between 6 and 14 of the 96 instances failed per run. They came from the resets of one cycle (about 1 in 7 of those instances) and of two cycles (about 1 in 12), and none from those of three cycles or from the reset in mid-operation. On the present unit it passed with seeds 1 to 3 in both simulators (``make test TESTS="tb_pps_reset tb_pps_reset_rise" SEEDS="1 2 3"``, where each file list names both simulators for CI).

``tb_pps_reset_rise`` changes every input just after the rising edge instead, as a flop on the same clock would drive them. Before the assertions stood down at an edge that samples the reset low (Assertions and short resets), 46 to 48 of the 48 instances with a reset of one cycle failed ``a_enable_low`` and ``a_report_epoch_past`` (with seed 1 also ``a_adjusted_ns``) in the simulator at the edge that samples the reset low, which judged the power-up state, and the instances reset in mid-operation failed ``a_report_held`` and ``a_meas_held`` at the edge that ends cycle 0. It now passes with seeds 1 to 3 in both simulators. Verilator reported none of these assertions before the change either.

A time base steered from the 1PPS input
---------------------------------------

One second of the 1PPS source is 312,500,000 cycles. The whole block runs a few thousand cycles a second in either simulator, so it is tested only up to the servo's first decision (``tb_pps_servo``). A slice of the three units on this path runs for several seconds (``tb_pps_loop``), and the servo model runs the loop for 4,000 s on its own.

``tb_pps_servo`` is a top-level test in ``make test``. After the configuration the block idles for 20,000 cycles, and the test reports the simulator's rate for them. Time bases 0 and 1 then take the settings of the Servo chapter's table for a 1PPS source through TB_SERVO_CTRL and the servo registers: ``source_pps`` set, window 4, ``interval_log2`` 28, kp 32,768, ki 65,535, gate 0, slew threshold 1,000 ns, lock threshold 50 ns and a holdover timeout of 10^9 cycles. Time base 0 has no step threshold and time base 1 one of 2,000 ns. PPS_IN_CTRL enables the input with the reset window and filter. A set-time places time base 0 700 ns ahead of true time and time base 1 3,000 ns behind it, 200 µs before a second boundary, and the pin rises at the true second about 62,500 cycles later. The test requires:

* one measurement per time base, equal to the model's from the time bus two cycles after the pin (see Servo model),
* the model's commands, a slew of time base 0 and then a step of time base 1, and a phase change of each in the cycle after its command,
* from the command's step cycle on, the offset of each time base from the free-running time moves by exactly the slew bound in every cycle until the slew amount is used up (the last increment the remainder), by the step amount in the step cycle, and by nothing in any other cycle,
* TB_STATUS 0x00000500 after the set-time and 0x00000A00 after the edge (epoch 1 and then 2 for both, no lock, no holdover), IRQ_STATUS with STEPPED set for time base 1 alone, and EPOCH_DISCARD zero.

``tb_pps_loop`` (``dv/unit/pps_servo``) holds the time unit, the 1PPS unit and the servo, wired as the interface and the Time bases chapter give: the time bus to the other two units, the 1PPS unit's measurement to the servo's 1PPS input, the servo's command to the time unit, and its done, dropped and phase-change outputs back to the servo. The exchange input is idle and the report output always ready. All four time bases take their time from the input with the table's settings, a step threshold of 0 (10,000 ns for time base 3), a PPS_WINDOW of 100,000 ns and a filter of 4. The testbench keeps true time: a cycle lasts 3.2 ns / (1 + y), with the oscillator error y = +10^-10 on odd seeds and −10^-10 on even ones. A set-time places the time bases 20 µs before a second boundary, +700 ns, −1,500 ns, 0 ns and −25,000 ns from true time plus a random fraction of a cycle, and the pin rises in the cycle that holds each true second. The test requires:

* every measurement and every command equal to the servo model's, the measurements from the time bus two cycles after the cycle that holds the edge,
* one measurement per edge and time base, no epoch discard and no rejected edge,
* a time error within −2.7 ns to +2.7 ns at every edge after the end of the servo's first slew of the time base, where the time error is the bus value in the cycle that holds the edge, plus the part of that cycle's increment before the edge, less the true second. A time base with no such edge fails the test.

With y = ±10^-10 the slew leaves the time base settled, and the edge moves through a whole cycle in 32 s. A larger error needs hundreds of seconds to settle (see below), far beyond the simulated seconds. The first edge gives a step for time base 3 and a slew for the others, the edge after a slew is dropped by the slew guard, and every later edge gives a PI update. The simulator runs 4 s and Verilator 3 s (``SECONDS`` in the testbench, ``+seconds=N`` to change it), each up to an hour on a loaded host. ``make pps-servo`` runs both, Verilator built with ``-O3`` and without coverage.

``servo_model.py pps-loop`` runs the same loop in the model alone: the plant advances in closed form between edges, each reading is the time base two cycles after the cycle that holds the edge less 4.8 ns, and rate words are rounded down as the servo rounds them. ``make pps-servo-model`` runs it for 4,000 s at each oscillator error of ±0.001, ±0.003, ±0.01, ±0.03, ±0.1, ±0.3, ±1, ±10 and ±1,000 ppb, from initial phases of 700.3, −1,501.7, 0.77 and 2.9 ns, with the slew threshold of the Servo chapter's table (2.5 x \|y\| x 10^9 ns, at least 1,000 ns). Every edge of the last 2,000 s of every run must lie within the chapter's bound, and it prints the range of those edges for each run and over all runs. No RTL runs these seconds.

Results of the 1PPS runs
~~~~~~~~~~~~~~~~~~~~~~~~

Every run below uses seed 1 (y = +10^-10), and seeds other than 1 have not been run. ``tb_pps_servo`` is in ``make test`` and its results are under Results.

.. csv-table::
   :header-rows: 1
   :widths: 30 22 48

   "run", "RTL", "result"
   "``make test TESTS=tb_pps_loop SIMS=simulator``, 4 simulated seconds", "release", "passed, 38 checks in 602 s of processor time, every measurement and command equal to the servo model, time errors +1.292 ns to +1.492 ns at the settled edges"
   "``make pps-servo SIMS=simulator``, 4 simulated seconds", "before the servo's split gain products", "passed, 38 checks, 937,508,283 cycles in 658 s of processor time. The time error at the judged edges was +1.2925 ns, +1.3925 ns and +1.4925 ns at edges 1 to 3 of every time base (edge 1 of time base 3 was logged with the same error but not judged), within −2.7 ns to +2.7 ns, and the synchronizer's error at those edges was the same amount negated"
   "``make pps-servo``, Verilator, 3 simulated seconds", "with a compensation of 6.4 ns", "625,008,283 cycles in about 3,300 s, every measurement and command equal to the servo model. The time errors belong to the earlier compensation and are not figures of the present design"

``tb_pps_loop`` has not been run to its end in Verilator with the present compensation of 4.8 ns (Results, make regress).

``make pps-servo-model`` passes against the chapter's bound of −2.7 ns to +2.7 ns. It prints "1PPS loop, model only: edges 2000 to 3999 of every run from -2.615 to 2.512 ns, PASS" after 15.5 processor-seconds. Every run is within the bound from second 1 on at the latest, except ±10 ppb (from second 289) and ±1,000 ppb (from second 789). The widest excursions come at the slowest crossings, −2.615 ns at +0.001 ppb and +2.512 ns at −0.01 ppb, and ±1 ppb stays within ±0.78 ns. The initial phase makes no difference after the first slew. The same sweep against the earlier compensation of 6.4 ns ranged from −1.015 ns to +4.112 ns, exactly 1.6 ns higher, as a shift of every reading by the change of the constant predicts.

Speed
~~~~~

The figures below were measured while the host ran other simulations and builds, at a load average of 37 to 75 on eight cores, so each is a range over the run and an idle host runs faster.

.. csv-table::
   :header-rows: 1
   :widths: 34 18 18 30

   "run", "simulator", "cycles a second", "make target"
   "whole block, configured and idle (first 20,000 cycles of ``tb_pps_servo``)", "the simulator", "2,735 to 3,042", "``make test TESTS=tb_pps_servo``"
   "the same, built alone with the flags of the shared build", "Verilator", "6,572", "``make test TESTS=tb_pps_servo`` prints it, measured here on the test built alone"
   "the three-unit slice (``tb_pps_loop``)", "the simulator", "300,000 to 1,600,000", "``make pps-servo``"
   "the three-unit slice (``tb_pps_loop``), ``-O3``", "Verilator", "160,000 to 335,000", "``make pps-servo``"

Builds without options and with fewer ports
===========================================

The main-path testbenches also run on the build with ``USE_TC``, ``USE_P2P`` and ``USE_IPV6`` all 0 and on builds with 1, 2 and 4 ports. Each such run has its own file list, which names the testbench module in a ``// top:`` line and takes the build from ``rtl/fz_lean.f`` or ``rtl/fz_ports<n>.f``. The harness writes the output files of a build other than the default one to a folder named after its port count and options, so one testbench on two builds never shares its files. The harness passes the build to the block, the environment and the model, so every expected value follows the build under test.

.. csv-table::
   :header-rows: 1
   :widths: 30 24 46

   "file lists", "testbench", "build and adaptation"
   "``tb_lean_line_rate``, ``tb_lean_drops``, ``tb_lean_reset``, ``tb_lean_master``, ``tb_lean_e2e``", "``tb_line_rate``, ``tb_drops``, ``tb_reset``, ``tb_master``, ``tb_e2e``", "without the three options. ``tb_e2e`` leaves out its UDP/IPv6 phases when the build has no IPv6, and ``tb_drops`` makes its faulty frames over Ethernet or UDP/IPv4 where it would pick UDP/IPv6, and marks faulty frames for the capture check as the decoder sees them, since the decoder takes UDP/IPv6 PTP whatever the build."
   "``tb_ports1_line_rate``, ``tb_ports2_line_rate``, ``tb_ports4_line_rate``, ``tb_ports1_e2e``, ``tb_ports2_e2e``, ``tb_ports4_e2e``", "``tb_line_rate``, ``tb_e2e``", "1, 2 and 4 ports with every option"

Three further tests (``dv/top/tb_lean.sv``, case from ``LEAN_CASE``) check what the build without options does with what it leaves out, as the interface's "Builds without options" section gives. Each one also checks that no frame through any shim is altered or delayed beyond its 12 cycles, and reads every port and global counter against the model.

.. csv-table::
   :header-rows: 1
   :widths: 16 84

   "test", "stimulus and checks"
   "``tb_lean_ipv6``", "UDP/IPv6 Syncs and Follow_Ups with zero to two tags into a port with software timestamps and a slave context, and UDP/IPv6 Delay_Req out of another. Every frame must pass both shims untouched, reach software as a frame of no protocol (record word 0 with bits 20 and 24 clear), give no software transmit timestamp and change no counter. The TPL_IPV6 registers must read zero after writes, and a master context with an IPv6 template must send Ethernet Syncs whose Follow_Ups equal the model's."
   "``tb_lean_tc``", "TB_TC_MODE must read zero after a write of E2E and start no drain window. Syncs and Delay_Reqs flooded by the switch as in a transparent domain must leave all seven ports untouched, and the same frames trapped to software must carry store entries with ``tc_edit`` 0 and the continuous count, equal to the model."
   "``tb_lean_p2p``", "PORT_CTRL bits 2 and 3 must read zero after writes of one, PORT_PDELAY_INTERVAL and the peer template registers must keep their values, and BUILD must read the port count with bits 8 to 10 clear. Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up into a port must reach software with the looked-up timestamp and produce no generated frame. An own Pdelay_Req sent through the software transmit buffer must leave untouched with a software transmit timestamp equal to the model, and counters 19 to 25 must read zero."

Edit engine and header walker at 8 lanes
========================================

The edit engine (``fz_edit``, ``fz_edit_frame``), the header walker (``fz_hdr_walk``) and the receive parse checks (``fz_rx_parse``) take the lane count, 4 or 8, as the parameter ``LANES``. The shims still instantiate them at 4 lanes. At 4 lanes each module was proved equal to the release 1.0 module by the equivalence checker, each release module synthesized at 3.2 ns and checked against the new RTL as ``tools/equiv.py`` drives the checker, every check with exit 0. The engine's check holds its new input ``i_spoil_not_ready`` low and leaves out its new output ``o_spoiled_not_ready``, which the 4-lane shims tie off. The walker was checked with ``USE_IPV6`` 1 and 0. These checks were run by hand in a build folder and are not a make target.

``tb_edit_wide`` runs the engine at 8 lanes, clocked at 2.56 ns, against a model of its own written from the Edit engine chapter. It covers every edit kind with lane-0 and lane-4 starts over every encapsulation and tag count, back-to-back minimum frames at the 5-octet gap with every frame edited, words with a terminate and a start, runt bursts, the refusal pattern and resets in mid-frame, and it compares every output word and event pulse. It fails in both simulators and is listed in ``dv/known_issues.txt`` for two disagreements with the chapter. The engine's assertion ``a_layout_in_time`` takes correctionField's word as the layout's deadline for every frame, where Request deadlines counts only the fields that the frame's requests touch, so it flags frames with an overwrite and no correction that the chapter allows (15 to 37 per seed over seeds 1 to 12, every one edited correctly). And a frame with a lane-4 start whose last word is its start word, behind a frame that ends in lanes 0 to 3 of that word, holds no set after its edit request, so a frame that starts within ten cycles while the other two sets are held is edited where Request sets refuses it (seeds 8 and 10 in the simulator). Verilator stops at the first failed assertion, near cycle 267, so in CI only the simulator compares the whole run.

The header walker and the receive parse checks at 8 lanes are run by no committed bench. The three engine proofs also run at ``LANES`` 8, each bounded (Formal proofs).

Crossing units
==============

The three units that cross between the core and the wide domain have unit benches in ``dv/unit/cdc`` and two-clock proofs in ``dv/formal``. The benches read the units at their ports only, and their models follow the Wide clock domain chapter and the Time bases chapter. Each bench holds several cases side by side, each with its own unit, its own pair of free-running clocks and its own stimulus, all drawn from the seed by a generator of the bench's own (``fz_cdc_tb_pkg``), so that both simulators draw the same stimulus. Clock periods are exact in femtoseconds: 3.2 ns for the core clock and 2.56 ns for the wide clock, the wide clock also at +100 ppm (2.559744 ns) and −100 ppm (2.560256 ns). At 5 to 4 one case starts both clocks on the same instant, so their edges coincide every 12.8 ns, and the other cases start each clock at a seed-chosen phase. At ±100 ppm the phase slips by 7.7 ns over a run, which passes every value of the 0.64 ns pattern of the two clocks. Each side is driven from its own clock and takes its resets at its own falling edge, and the units start from random state under a reset of both sides. Each bench stops with ``$fatal`` after 20 mismatches in a case or when its cycle watchdog on a separate 3.2 ns clock runs out, fails when its stimulus falls short of its targets, and prints one line per case with what it did.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - bench
     - what it checks
   * - ``tb_cdc_fifo``
     - ten cases: core writes with wide reads at 5 to 4 (aligned and two phases), at ±100 ppm and at DEPTH 4, and wide writes with core reads at 5 to 4 (aligned and a phase), at ±100 ppm and at DEPTH 16. Random valid and ready, in stretches that fill the FIFO, drain it or run at random rates. A reset of the write side alone, the read side alone or both every 1.6 µs, the second of a pair up to three core cycles after the first (write side first), with an offer and a read held up from the first cycle after each reset. The model keeps every accepted entry with its accept time and checks, at every edge: the head entry and its data, ``o_rd_valid`` high exactly when an entry accepted before the read edge two edges earlier is waiting, ``o_wr_ready`` low exactly when the write side has DEPTH entries more than the reads from before the write edge two edges earlier, ready and valid low in reset, entries from before a write reset leaving only up to the third read edge after its first low edge, entries in the FIFO or taken up to the third write edge after a read reset never leaving, and nothing left at the end. The first ready cycle after a write reset alone must lie in write cycles 11 to 13 for core writes and 13 to 15 for wide writes, and after a read reset alone no later than 40.4 ns or 38.5 ns after it ends. With both resets in one flush, or a reset while a flush runs, it must come no later than 18 T_wr + 18 T_rd after the later reset ends. In the cycle from the second write edge after a read reset, the second read edge after a write reset and the read cycles of the read side's own flush after a read reset (0 to 10 for core reads, 0 to 12 for wide reads) the model allows either level where an entry is waiting. In every case the first reset of the write side alone and the first of the read side alone that come with entries in flight are exactly one edge of their own clock long, and the bench fails unless each case had at least one such reset of each side.
   * - ``tb_cdc_fifo_read_first``
     - ``tb_cdc_fifo`` with the read side first in each pair of resets
   * - ``tb_cdc_hold``
     - eight cases, core to wide and wide to core at 5 to 4 (aligned and a phase) and at ±100 ppm, WIDTH 32. The source value changes in stretches of every cycle (faster than the handshake), at random rates and not at all, each change a new value. A reset of the source alone, the destination alone or both every 2.4 µs. Every value shown is one that the source input held at a source edge, never one older than the value shown before it, and shows by 6 T_dst + 3 T_src after the source edge that first took it. After a destination reset the reset value and a low ``o_dst_valid`` hold through cycle 2, and the first value shows by 6 T_dst + 3 T_src after cycle 3 begins. After a source reset ``o_dst_valid`` falls with the value unchanged, by 6 T_dst + 3 T_src after the source's cycle 0 begins, before anything newer shows, the first live value shows by 9 T_dst + 6 T_src after it, and a change shows by the later of that time and its own bound. With both resets the later reset's bound applies. ``o_dst_update`` is high exactly in a cycle whose value differs from the cycle before or in which ``o_dst_valid`` rises, and low in reset. In every case the first reset of the source alone and the first of the destination alone that come while the source value changes are exactly one edge of their own clock long, and the bench fails unless each case had at least one such reset of each side.
   * - ``tb_wide_time``
     - five cases at 5 to 4 (aligned and two phases) and at ±100 ppm. A model of the core time bus after the Time bases chapter (F and C with the five-cycle residue, four time bases with rate words up to 2^27 units, steps of up to 5,000 ns or 3 s either way, set-times, slews of up to 4,000 ns at bounds of 2^28 to 2^31 − 1 units, epochs) drives ``i_time_bus``. A model of the copy after the Wide clock domain chapter predicts ``o_lead_bus``, ``o_time_bus``, ``o_ready`` and the four pulses bit for bit in every wide cycle: the samples of core cycles 15 + 16 m with K added, take cycles from the synchronizer rule, compare and apply cycles, the residue of 25 cycles, the reload, epoch and absorb rules, the wide bus 12 cycles behind and readiness. A sample held before a core reset that the chapter lets be taken or not is settled by the unit's ``o_sample`` in its apply cycle. Beside the model, at every edge of either clock while ``o_ready`` is high, the wide bus must lie within −4.29 ns to 4.13 ns of the core bus for F and C, and for each D_t with equal epochs within that range widened by 39 (R + B) units over the last 40 core cycles, outside the cycles from a core reset to the fall of ``o_ready``. On the unit's own buses, ``o_time_bus`` must equal ``o_lead_bus`` of 12 cycles before (zero in cycles 0 to 11), C and F may move backward only at a reload and D_t only at a reload or an epoch change, every step outside a sample lies between the nominal increment less 2 ns and the nominal increment, and 25 cycles without a sample or absorb make exactly 64 ns. A reset of the core alone, the wide side alone or both every 3 µs, each wide reset released at a chosen phase of the core's 16-cycle sample period, and the bench fails unless the wide resets of its cases ended at all 16 phases. The first reset of the core alone in each case is one core edge long, and the first of the wide side alone one wide edge, released at no chosen phase. After the random resets each case makes eight directed runs with the commands stopped. Once ``o_ready`` has been high for 40 wide cycles, time base 1, or all four time bases, is stepped, and in the cycle in which ``o_sample`` brings the new epochs onto ``o_lead_bus``, or up to seven wide cycles later, the wide side is reset for one, two or three wide edges or the core for one core edge. Beside the model, each run checks that the reset lasted the edges meant. After a wide reset the lead bus must be zero through cycle 4 and carry zero epochs until the first sample, that sample must be a reload in cycle 14 or later with the stepped epochs, ``o_time_bus`` must be zero through cycle 11, and ``o_ready`` must rise exactly 12 cycles after the reload and by cycle 46. After a core reset the copy must run on with the stepped epochs, ``o_stale`` must pulse in a cycle that starts within three wide edges of the reset's edge with ``o_ready`` low in the next cycle, the first sample with the cleared epochs must be a reload, and ``o_ready`` must rise 12 cycles after it and no later than 18 T_c + 25 T_w (121.6 ns) after the reset's edge. After either reset ``o_ready`` must still be high 48 wide cycles later, with the copy held to its bound in that time, and the bench fails unless every case completed all eight runs.

To show that the checks can fail, wrong expectations were planted one at a time in scratch copies of the benches, none of which is part of the project, and each copy was run once in Verilator with seed 1, on the RTL before its last change. Every copy failed.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - planted expectation
     - first failing check
   * - an entry waiting from the first read edge after its write
     - read valid low with an entry waiting
   * - full at DEPTH − 1 entries
     - write ready high where the model expects it low
   * - held-register latency of 4 T_dst + 2 T_src
     - a value not shown by its deadline
   * - ``o_dst_update`` only on changed values, not on a rise of ``o_dst_valid``
     - update high with the value unchanged as valid rises
   * - K one unit above 54 ns
     - lead bus differs from the model at the first reload
   * - upper bound of the copy 2.79 ns in place of 4.13 ns
     - F off the core bus beyond the bound
   * - absorb step of 1 ns in place of 2 ns
     - lead bus differs from the model during an absorb

The one-edge resets of ``tb_wide_time`` were also run, from a scratch file list, against the time copy as it was before ``a_epoch_with_sample`` skipped the first cycle after a wide reset, with seed 1. Both simulators failed on that assertion. Verilator stopped at the first wide reset alone of one edge (case 3, at 2.05 µs), and the simulator reported 16 failures. In a scratch copy of the bench without the one-edge random resets, the assertion failed in exactly the ten directed runs with a wide reset of one edge and in none of the others, in both simulators. Every check of the bench itself passed in these runs, since the fault was in the assertion and not in the buses.

Results of the crossing benches
-------------------------------

Every bench was run with seeds 1, 2 and 3 in both simulators on the RTL that this chapter describes, and all passed. ``make test TESTS="tb_cdc_fifo tb_cdc_fifo_read_first tb_cdc_hold" SEEDS="1 2 3" TEST_JOBS=2 VERILATOR_JOBS=2`` and the same call with ``TESTS=tb_wide_time`` ran them in the simulators in which CI runs them, and the calls with ``SIMS=simulator`` added ``tb_cdc_fifo_read_first`` and ``tb_wide_time`` in the simulator. The table gives seed 1, with the runner's wall seconds of each run on a loaded host.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - bench
     - Verilator
     - simulator
   * - ``tb_cdc_fifo``
     - 538,181 checks, 13.4 s
     - 538,181 checks, 1.2 s
   * - ``tb_cdc_fifo_read_first``
     - 538,181 checks, 14.0 s
     - 538,181 checks, 1.4 s
   * - ``tb_cdc_hold``
     - 211,216 checks, 7.8 s
     - 211,216 checks, 1.0 s
   * - ``tb_wide_time``
     - 2,633,961 checks, 43.9 s
     - 2,633,792 checks, 4.4 s

Before the mend of ``a_epoch_with_sample``, ``tb_wide_time`` failed with seeds 2 and 3 in both simulators on that assertion while every check of the bench passed. The assertion compared the lead epoch of the first cycle after a wide reset with that of the cycle before it, which after a reset of exactly one wide edge is still the epoch from before the reset. With two or more reset edges the earlier cycle is itself in reset, so the assertion held. The assertion now skips the first cycle after a wide reset. The checks are counted per clock edge, so both FIFO benches count the same number. The two simulators count differently in the time copy's case whose clocks start aligned, where a rising edge of each clock falls on the same instant. With seed 1 the unit took one more of the samples held before a core reset in the simulator than in Verilator, which led to 5 fewer absorbs and 10 fewer residue checks there. In ``tb_cdc_hold`` a value was shown at most 19.2 ns after its source edge from wide to core (bound 26.88 ns) and 16.0 ns from core to wide (bound 24.96 ns), counted away from resets. In ``tb_wide_time`` with seed 1 each case applied 1,851 to 1,857 samples, 1,484 to 1,549 of them with an absorb, 40 reloads and 367 to 396 epoch loads, and in three cases the unit dropped one or two of the samples held before a core reset.

Proofs of the crossing units
----------------------------

The proofs run with ``multiclock on``, and each clock is a free input. A harness register counts the rising edges of each clock, and the harness assumes that neither clock rises more than twice between two rises of the other, which the two pairs of clocks in use (5 to 4 within ±200 ppm) meet with room to spare. The inputs of each side change only in a step in which its own clock rises, as a register of that side drives them. Both sides are held in reset for their first three edges, and each reset is a free input after that unless a proof says otherwise. Two cells that ``read_slang`` cannot express, a register on the proof's global clock and a free value, are read from ``dv/formal/fz_formal_cells.v`` with ``read_verilog -formal``. The order and hold proofs replace ``fz_sync`` with ``dv/formal/fz_sync_formal.sv``, in which a bit that changed in the step before a receiving edge may be taken at its old or its new value, as a metastable first flop resolves, so a crossing may take one receiving cycle more than the chapter's figures. That model also asserts that a synchronizer of the pointer width (three bits at DEPTH 4) changes one bit at a time or is cleared whole, which is how the proofs check that no half-changed Gray value can be taken. The harnesses see the units at their ports only.

.. list-table::
   :header-rows: 1
   :widths: 24 46 14 16

   * - proof
     - property
     - size
     - result
   * - ``fz_cdc_fifo__ready``
     - with no reset after the first, ``o_wr_ready`` is low exactly while the write side has DEPTH entries more than the reads seen two write edges later, from the end of the first flush, and ``o_rd_valid`` is high exactly while an entry accepted two read edges earlier is waiting (plain ``fz_sync``)
     - WIDTH 4, DEPTH 4
     - bounded at depth 40, smtbmc yices
   * - ``fz_cdc_fifo__order``
     - one tracked entry among others accepted before and after it: it leaves once, with its own data, after those before it and before those taken after it ahead of any write reset, it never leaves once a read reset follows its acceptance, nor after the fourth read edge after a write reset, and an entry taken in the first four write edges after a read reset's first low edge, or while the read side is in reset, may be kept or discarded
     - WIDTH 4, DEPTH 4
     - bounded at depth 40, smtbmc yices
   * - ``fz_cdc_hold__whole``
     - a symbolic value is shown at the destination only if the source input held it at a source edge, or as the reset value while ``o_dst_valid`` is low
     - WIDTH 3
     - proved, abc pdr

On the FIFO RTL before its flush id, both FIFO proofs were complete proofs with abc pdr. The ready proof was proved there (87 s of processor time), and the order proof found counterexamples in seconds, each with a reset that starts while the flush of an earlier reset is still running on at least one side: the read side handed out an entry twice, or one from a slot that no write filled. With the flush id of the present RTL, the order proof found no counterexample within 300 s, and neither proof finished within the 300 s of ``make formal``, so both now run as bounded proofs of 40 steps of the proof's global clock, about 20 rising edges of each clock at most. That covers the first reset, a later reset of either side with its flush, and entries on both sides of it, but not a series of resets or a FIFO filled after a long flush. The order proof at depth 40 took 46 s of processor time and the ready proof 47 s, on a loaded host. The reset rules of the FIFO chapter beyond that depth are checked only in simulation, in the two FIFO benches. ``scripts/formal.py`` also lets a proof file list a counterexample as a known issue (Formal proofs), which no proof of this section uses now.

To show that the proofs can fail, the ready proof with the reads seen one write edge later in place of two and the hold proof with a held register synchronized bit by bit (written for the purpose, not the unit) were run in scratch copies, and both found counterexamples. The order proof found counterexamples on the unit itself, above.


Gate level
==========

``make pnr-gates`` runs two tests on the synthesized one-port block (``rtl/fz_ports1.f``) in the simulator, with the ASAP7 cell models and no timing checks. The one-port build stands in for the default block, whose netlist is too large for a gate-level run in reasonable time. The RAM wrappers ``fz_ram_1p`` and ``fz_ram_1r1w`` are left as boxes in this synthesis and run as their behavioural model, since the macros have no simulation model. The time unit and the servo are kept whole, so that the testbench's probes of their ports still reach them. Everything else is the flat netlist. The netlist is synthesized with the testbench's short post-reset drain window (``SHORT_RESET_DRAIN``, 1,024 cycles, read from the testbench package), so that the model's predictions hold for it.

``make pnr-gates-routed`` runs the same two tests on the routed netlist of the laid-out block (``PNR_BUILD`` selects the build). There the memory macros are instances in the netlist, and ``dv/gate/fz_gate_macros.sv`` gives each macro name the RAM wrapper's behavioural model at the macro's size. The routed netlist keeps the block's own drain window of 2^19 cycles, so ``tb_e2e`` is built with ``FZ_DEFAULT_DRAIN`` and waits it out, and its run is stopped after an hour (``GATE_ROUTED_TIMEOUT``), which fails the target. It starts from unknown state with all 18 phases. A probe (``dv/gate/fz_gate_progress.sv``) prints the cycle count every 16,384 cycles. ``make pnr`` does not run this target.

.. csv-table::
   :header-rows: 1
   :widths: 20 80

   "test", "stimulus and checks"
   "``tb_gate_reset`` (``dv/gate``)", "The netlist starts from unknown state, with no random start, and every input idle (XGMII idle on every lane, no valid on any stream or AXI channel, every ready high). Reset is held for 16 cycles. In each of the 2,000 cycles after reset ends, every valid, ready and last output, ``o_irq``, every ``o_pps`` bit and every XGMII control lane (``o_mac_rx`` and ``o_pcs_tx``) must be 0 or 1. Any X or Z fails the test, which names the first outputs found. ``NUM_PORTS`` follows the netlist."
   "``tb_e2e`` on the netlist", "The one-port run of ``tb_e2e`` (``dv/top/tb_ports1_e2e.f``) with the netlist in place of the source, from unknown state as in ``tb_gate_reset``, with all 18 phases. ``GATE_E2E_ARGS=+tag_rotation`` shortens it for a slow host. That plusarg runs each encapsulation in both step modes with one tag count (none, one and two in turn), which gives 6 of the 18 phases and 12 exchanges, with the same checks in each phase. The shortened run still holds a negative Sync correctionField, a negative Follow_Up correctionField, a Delay_Resp correction that makes the path delay negative and the large asymmetry. The netlist's top module gets the block's parameters as unused declarations, so that the testbench instantiates it unchanged."

The gate-level runs are not part of CI and run only in the simulator, not in Verilator.

The generator holds ``tlast`` low while ``tvalid`` is low and keeps the write enables of its software transmit buffers low in reset, so that the netlist's outputs are known from unknown state (Design review, L3). ``tb_e2e`` starts from unknown state, because the random start runs the netlist at less than an eighth of the pace (``GATE_E2E_RANDOM=1`` gives it the random start). From the random start the netlist had not reached the first frame of ``tb_e2e`` (cycle 3,642) after more than 130 s of processor time, and ``tb_gate_reset`` had not finished its 2,016 cycles after more than 40 s, against about 5 s from unknown state. From unknown state ``tb_e2e`` runs at 600 to 800 cycles per processor second. The full stimulus is 259,418 cycles, against 89,149 with ``+tag_rotation`` (both counted on the source in the simulator with seed 1, where the shortened run passes with 64 checks).

The results of the release RTL are in the implementation chapter (Gate level). The table gives two runs of ``make pnr-gates`` on earlier RTL, first with ``+tag_rotation`` and then with all 18 phases, each on one core of a loaded host, with the times of the make target's own measurement. The synthesis and ``tb_gate_reset`` rows are those of the first run, and the second gave the same cell count and result in 133 s and 17 s of processor time.

.. csv-table::
   :header-rows: 1
   :widths: 24 44 12 10 10

   "step", "result", "cycles", "processor time", "wall time"
   "synthesis of the one-port block", "293,632 cells, 83,662 of them registers", "", "134 s", "319 s"
   "``tb_gate_reset``", "passed, 21 control outputs known in each of the 2,000 cycles after reset, no assertion fired", "2,016", "19 s", "48 s"
   "``tb_e2e`` with ``+tag_rotation``", "passed, 64 checks, 12 exchanges (2 with a negative path delay), pcap checks of 42 link frames and 12 generated frames clean", "89,149", "171 s", "442 s"
   "``tb_e2e``, all 18 phases", "passed, 172 checks, 36 exchanges (8 with a negative path delay), pcap checks of 126 link frames and 36 generated frames clean", "259,418", "344 s", "836 s"

The routed netlist's runs (``make pnr-gates-routed``) are given in the implementation chapter (Gate level).

Mutants
=======

``dv/mutants/mutants.tsv`` holds deliberate test bugs: one-line faults from a fixed list of operators, drawn by ``scripts/mutants.py draw`` with shuf and a fixed seed, half in control logic and half in data paths. Each row names the test meant to catch it. ``make mutants`` applies each row to a copy of ``rtl/`` (never to the product), starts the design from random state as ``make test`` does, and runs the row's test in the simulator. An error, a failed assertion or the testbench's cycle watchdog kills the mutant. A build error or a wall-clock time-out is no kill. A row's run ends at its first error (the simulator's option for that is named in ``tools/``), because one error kills the mutant, while a baseline runs every check. The rows run on ``TEST_JOBS`` cores, and the run prints its processor seconds. The early end saves little where a test finds the fault only in its closing checks: ``make mutants MUTANT_UNIT=fz_msg_gen`` (the baseline ``tb_master`` and rows 12 and 16) took 109 s of processor time with it and 102 s without it (``SIMULATOR_STOP=``) on a loaded host, since both rows first fail the check ``Delay_Resp seen``, which ``tb_master`` makes at its end. A row that survives needs a test that kills it or a proof that it is equivalent, and ``scripts/mutants.py equiv --id N`` tries the proof with Yosys (``equiv_simple`` and ``equiv_induct`` on the faulty module against the original). ``make ci`` runs the rows of the units in ``CI_MUTANT_UNITS`` (``dv/tests.mk``), which are the units whose rows are all killed or waived. Before the rows, each named test must pass on the unchanged design. A test that ``make test`` ran in the simulator with seed 1 and the same command, and that passed there while ``rtl/``, ``dv/`` and ``scripts/`` held exactly the same files (a digest in ``build/test/simulator/<test>/seed1.digest``), is judged from that run's log instead of being run again.

Rows 11 to 30 were drawn across the exchange, servo, frame generator, trapped-frame path, RX and TX shims, peer delay, 1PPS and register units (the servo drew no row). In runs of ``make mutants`` before the release, rows 11 and 27 were killed by ``tb_peer``, row 26 by ``tb_pps_in``, row 29 by ``tb_master`` and row 19 by ``tb_wrap`` (its two-step Sync whose body is out of range). Row 22 is proved equivalent and waived for that reason. Row 20 (the peer-delay unit's store lookups) survived every top-level test tried, including ``tb_peer`` with every port answering two-step at once. It raises a lookup for a notification of another kind, while four lookups are outstanding, for a Pdelay_Resp with no follow-up place, and from the notification data while valid is low. Legal top-level traffic gives no notification of another kind, since the TX shim names ``CONS_P2P`` only for own Pdelay_Req and two-step Pdelay_Resp, and the store drives zero notification data while valid is low. The other two conditions need five peer-delay egress timestamps within a lookup's latency, or four follow-ups held by the generator, and no top-level test is known to reach them. The row now names the unit bench ``tb_p2p_store``, whose directed cases reach the first three conditions, and ``make mutants MUTANT_UNIT=fz_p2p`` killed rows 11 and 20, so the peer-delay unit is in ``CI_MUTANT_UNITS``. Rows 31 to 33 were drawn by ``scripts/mutants.py draw --unit fz_edit --files rtl/fz_edit.sv --count 3`` after the request sets changed that file, and ``make mutants MUTANT_UNIT=fz_edit`` killed rows 5 to 7 and 31 to 33 with ``tb_edit``.

Rows 34 to 37 belong to the servo. By its share of the RTL lines it would hold about two of 30 rows, and it was given four, drawn by ``scripts/mutants.py draw --unit fz_servo --count 2``, once with ``--kind control`` and once with ``--kind data``. The rows were committed before any of them ran. They are deliberate test bugs, like every row of the file: ``make mutants MUTANT_UNIT=fz_servo`` killed all four, each test having passed on the unchanged design first, so the servo is in ``CI_MUTANT_UNITS``.
Rows 38 to 43 belong to the crossing units, two to each, drawn by ``scripts/mutants.py draw --unit UNIT --test TEST --count 1`` once with ``--kind control`` and once with ``--kind data`` for each unit. ``make mutants MUTANT_UNIT=fz_cdc_fifo,fz_cdc_hold,fz_wide_time TEST_JOBS=2`` killed all six, with every baseline passing, and the three units are in ``CI_MUTANT_UNITS``. Rows 38 and 43 were killed by the units' own assertions, which run in the benches.

Row 44 was not drawn. It is a fault of the servo's measurement handshake that was found outside the project to pass every test of CI, and it is kept as a row so that CI goes on judging it. It gives ``o_meas_ready`` an ``||`` in place of the first ``&&``, so the exchange unit's measurement is taken while the datapath works, in the cycle in which a 1PPS measurement is taken and in the cycle that serves a holdover request, and is lost. No bench had a measurement wait at the servo. Run on copies with the row applied, 31 benches that judge the servo's work passed, and a count on the unchanged design found no cycle in any of them in which a measurement was valid and not ready. Measurements came at least 3,865 cycles apart, the datapath was busy for at most 33 cycles, and no bench with exchange measurements had 1PPS measurements. ``tb_servo_busy``, ``tb_servo_pps_first`` and ``tb_servo_hold_first`` were written for it from the Servo chapter, and each kills the row in the simulator with checks at the ports (TB_EPOCH, STEPPED, TB_STATUS, snapshots) as well as at the servo's boundary, 86, 133 and 45 failed checks with seed 1 and without the early end. The row names ``tb_servo_busy``, the shortest of the three.

Five more faults of the same two lines were run on copies against the three benches, as a probe and not as rows: ``o_meas_ready`` without its 1PPS term (killed by ``tb_servo_pps_first``, where the servo's assertion ``a_take_one`` and the port checks fail), without its holdover term (killed by ``tb_servo_hold_first``) and without its idle term (killed by all three), and ``o_pps_meas_ready`` with ``||`` in place of ``&&`` (killed by ``tb_servo_pps_first`` and, among the older benches, by ``tb_pps_servo``). ``o_pps_meas_ready`` without its holdover term survives every bench, because none has a 1PPS measurement valid in the cycle that serves a holdover request. It is listed as a known issue. In each survivor's bench the changed ready differs from the original only in cycles in which its valid is low, so those runs are the same as the original's.

.. list-table::
   :header-rows: 1
   :widths: 8 44 18 30

   * - row
     - fault
     - test
     - first failing check
   * - 38
     - write ready high whenever the write side is out of reset (``&&`` to ``||``)
     - ``tb_cdc_fifo_read_first``
     - the FIFO's own check that write ready is low in reset
   * - 39
     - the read pointer's Gray code steps back in place of forward
     - ``tb_cdc_fifo_read_first``
     - read valid with nothing waiting
   * - 40
     - ``o_dst_update`` when a transfer brings the same value in place of a changed one
     - ``tb_cdc_hold``
     - update high with the value unchanged
   * - 41
     - the source's wait after its reset counts by two
     - ``tb_cdc_hold``
     - no live value within 9 T_dst + 6 T_src after a source reset
   * - 42
     - the lead bus's replay start condition inverted
     - ``tb_wide_time``
     - the wide bus in cycle 17 differs from the model
   * - 43
     - the nanosecond wrap of a copy's low piece subtracts its constant in place of adding it
     - ``tb_wide_time``
     - the copy's own check that nanoseconds stay below 10^9


.. csv-table::
   :header-rows: 1
   :widths: 8 44 18 30

   "row", "fault", "test", "first failing check"
   "34", "``less48`` never returns true (``||`` to ``&&``), so the window keeps earlier values in place of its minima", "``tb_servo_step``", "three servo steps after the software step, one expected"
   "35", "freshness is set in every cycle without a phase change or window clear, so every decision that does not step slews", "``tb_servo_step``", "the time error does not recover after the software step"
   "36", "above ``interval_log2`` 23 the integral term is shifted right by log2 + 23 in place of log2 − 23, which loses it", "``tb_servo_modes_7``", "rate words at ``interval_log2`` 31 outside the double-precision model's bound"
   "37", "the holdover count goes up by two in each cycle", "``tb_servo_modes_1``", "a holdover rate command that the double-precision model does not yet request"

The servo's rows add to the time of ``make mutants-ci``. On two cores of the loaded host (``TEST_JOBS=2``), with every baseline judged from the simulator's logs of ``make test``, ``make mutants-ci`` killed 36 of the 37 rows, row 22 waived, in 326 s of wall time and 632 s of processor time. The same run with the earlier unit list, given as ``CI_MUTANT_UNITS`` on the command line, killed 32 of 33 in 240 s and 464 s, so the four rows add about 85 s of wall time and 168 s of processor time.

Results
=======

Every CI run below is a run of ``.ci/run`` on a clean copy of the design with an empty home folder, with seed 1, held to some cores of the eight-core host with ``taskset`` while other work shared the host.

CI run of the current RTL
-------------------------

``.ci/run`` on a clean clone of the current RTL and tests, held to two cores (``taskset -c 0,1 .ci/run``) with an empty home folder, passed every step in 91 min 33 s of wall time. Its ``make ci`` took 5,488 s of wall time.

.. csv-table::
   :header-rows: 1
   :widths: 18 14 14 54

   "step", "wall (s)", "processor (s)", "result"
   "``make lint``", "39", "74", "passed on the five builds with the format check"
   "``make test``", "4,419", "8,276", "146 of 148 runs passed (127 benches in Verilator, 21 of them also in the simulator), and ``tb_edit_wide`` failed in both as a listed known issue"
   "``make elab``", "6", "6", "passed on the five builds"
   "``make coverage``", "5", "5", "passed: 1,123 of 1,146 line points (98.0 %), 1,466 of 1,502 branch points (97.6 %), 9 points excluded for 2 reasons, 321 of 321 cover points hit"
   "``make formal``", "549", "1,089", "32 proved, 8 bounded (depths 24, 24, 28, 28, 28, 30, 40 and 40), none failed"
   "``make mutants-ci``", "470", "935", "43 of 44 rows killed, row 22 survives and is waived as proved equivalent"
   "``make ci``", "5,488", "10,384", "over 60 minutes on two cores and over the target of about 5,000 processor seconds"

The previous run on the same two cores, of the commit before the three servo handshake benches and mutant row 44, passed in 56 min 28 s, with ``make ci`` at 3,386 s of wall time and 6,413 s of processor time (``make test`` 2,828 s and 5,319 s, ``make formal`` 288 s and 569 s, ``make mutants-ci`` 234 s and 465 s). The host ran slower in the run above. The Verilator build of the default block, whose files did not change, took 961 s of processor time against 690 s, and the same 40 proofs took 1,089 s against 569 s. The three new benches' Verilator runs took about 30 s of processor time together, and row 44 with its simulator baseline took 36 s in a run of its own against the bench's first version. The 60-minute target on two cores was thus met by the previous commit and missed by this run, and it has not been measured again on a quieter host.

CI run of the release RTL
-------------------------

``.ci/run`` on the release RTL, on six cores (``taskset -c 2-7``) while a synthesis ran on the other two, passed in 2,569 s of wall time. Its build folder held 663 MB at the end.

.. csv-table::
   :header-rows: 1
   :widths: 18 18 64

   "step", "processor (s)", "result"
   "``make lint``", "90", "passed on the five builds with the format check"
   "``make test``", "11,300", "228 of 230 runs passed (115 benches, each in Verilator and the simulator), and ``tb_spec_rules`` failed one check in both as a listed known issue. Verilator's builds took 4,294 s, its runs 3,404 s and the simulator's runs 3,586 s"
   "``make elab``", "5", "passed on the five builds"
   "``make coverage``", "7", "passed: 1,030 of 1,043 line points (98.8 %), 1,292 of 1,314 branch points (98.3 %), 9 points excluded for 2 reasons, 321 of 321 cover points hit"
   "``make formal``", "647", "31 proved, 3 bounded (depths 24, 28 and 30), none failed"
   "``make mutants-ci``", "644", "36 of 37 rows killed, row 22 survives and is waived as proved equivalent"
   "``make ci``", "12,693", "2,563 s of wall time, over the target of about 5,000 processor seconds"

This copy has not been run on two cores. Its processor time divided by two is 106 minutes, against the target of 60 and the hard limit of 120. Most of the time goes to Verilator's builds and runs of the whole block, which coverage needs, and to the simulator's full runs.

CI runs of an earlier copy
--------------------------

The tables below come from an earlier copy with 108 benches and 33 mutant rows, run once on six cores (``taskset -c 2-7``). Later commits changed the coverage exclusion row named below and the documents only.

.. csv-table::
   :header-rows: 1
   :widths: 16 16 16 52

   "step", "wall (s)", "processor (s)", "result"
   "``make lint``", "104", "104", "passed on the five builds with the format check"
   "``make test``", "2,585", "10,549", "216 passed, 0 failed (108 benches, each in Verilator and the simulator), none listed as a known issue. Verilator's builds took 4,250 s of processor time, its runs 3,095 s and the simulator's runs 3,186 s"
   "``make elab``", "0", "0", "failed, because the run's environment had been cleared and held no ``FLOW_HOME``. On the same copy with ``FLOW_HOME`` set it passed on the five builds in 6 s"
   "``make coverage``", "6", "5", "failed on the exclusion row of the servo's default stage arm, which the servo's timing changes had moved by four lines. With the row corrected, ``make coverage`` over the same coverage files passed: 1,025 of 1,040 line points (98.6 %) and 1,275 of 1,306 branch points (97.6 %) over 108 Verilator runs, 9 points excluded for 2 reasons, 321 of 321 cover points hit"
   "``make formal``", "158", "575", "31 proved, 3 bounded (depths 24, 28 and 30), none failed, 538 s of processor time in the proofs"
   "``make mutants-ci``", "126", "514", "32 of 33 rows killed, row 22 survives and is waived as proved equivalent"
   "all", "2,979", "11,748", "over the target of about 5,000 processor seconds"

The same copy, run at the same time on two other cores (``taskset -c 0,1 .ci/run``, with the job counts following the two cores), took 5,781 s (96 minutes) of wall time and 10,953 s of processor time for ``make ci``. ``make lint`` passed in 98 s, ``make test`` passed 216 runs and failed none in 5,136 s of wall time (Verilator's builds 3,804 s, its runs 3,089 s and the simulator's runs 2,889 s of processor time), ``make formal`` passed in 312 s and ``make mutants-ci`` in 223 s, and ``make elab`` and ``make coverage`` failed for the same two reasons as above. The target of 60 minutes is missed, and the hard limit of 120 minutes is met.

The runner shares the host's cores between builds and runs. The build holding the longest test (the default block) goes first, and the other builds take the cores that runs leave free. A build keeps the job count it started with, so in the six-core run the default block's shared build compiled on two jobs. The Verilator builds of that run:

.. csv-table::
   :header-rows: 1
   :widths: 52 16 16 16

   "Verilator build", "tests", "wall (s)", "processor (s)"
   "shared build of the default block (``rtl/fz.f``)", "63", "1,530", "1,454"
   "shared build without options (``rtl/fz_lean.f``)", "8", "915", "683"
   "shared build with 1 port", "17", "224", "526"
   "shared build with 2 ports", "2", "526", "332"
   "shared build with 4 ports", "2", "651", "453"
   "``tb_ts_store``, ``tb_ts_store_ports4`` and ``tb_ts_store_ports1``", "3", "305, 184, 73", "274, 160, 72"
   "``tb_env`` and the 12 other unit tests, each on its own", "13", "5 to 262", "4 to 73"

The check count of a test can differ between the simulators, since each draws its random stimulus from the seed with its own generator, and a test that runs on the one-port block in Verilator checks fewer items there.

==========================  =========  =========  =========  =========
test                        Verilator  checks     simulator  checks
==========================  =========  =========  =========  =========
``tb_burst``                passed     546        passed     546
``tb_collide``              passed     2,618      passed     2,618
``tb_corner_epoch4``        passed     20         passed     20
``tb_corner_epoch5``        passed     20         passed     20
``tb_corner_negative``      passed     55         passed     55
``tb_corner_negative_tb1``  passed     55         passed     55
``tb_corner_negative_tb2``  passed     55         passed     55
``tb_corner_negative_tb3``  passed     55         passed     55
``tb_corner_negative_tlv``  passed     596        passed     596
``tb_corner_overflow``      passed     84         passed     84
``tb_corner_pps``           passed     28         passed     28
``tb_corner_residence``     passed     132        passed     132
``tb_corner_wrap``          passed     24         passed     24
``tb_cov_exchange``         passed     16         passed     16
``tb_cov_irq``              passed     43         passed     43
``tb_cov_roles``            passed     1,531      passed     1,531
``tb_cov_servo_tb1``        passed     556,692    passed     556,727
``tb_cov_servo_tb2``        passed     556,825    passed     556,735
``tb_cov_servo_tb3``        passed     556,672    passed     556,743
``tb_cov_store``            passed     28         passed     28
``tb_cov_tags``             passed     115        passed     115
``tb_drain``                passed     660        passed     660
``tb_drops``                passed     1,088      passed     1,088
``tb_e2e``                  passed     172        passed     172
``tb_edit``                 passed     53,496     passed     52,189
``tb_edit_no_ipv6``         passed     50,631     passed     49,825
``tb_env``                  passed     11,217     passed     11,179
``tb_env_link``             passed     618        passed     617
``tb_env_reset``            passed     86         passed     86
``tb_epoch_bits``           passed     215        passed     215
``tb_fifo``                 passed     89,913     passed     89,949
``tb_follow_up``            passed     1,164      passed     1,164
``tb_follow_up_peer``       passed     1,358      passed     1,358
``tb_gen_order``            passed     49         passed     49
``tb_gen_order_wait``       passed     16         passed     16
``tb_lean_drops``           passed     1,082      passed     1,082
``tb_lean_e2e``             passed     118        passed     118
``tb_lean_ipv6``            passed     332        passed     332
``tb_lean_line_rate``       passed     14,433     passed     14,433
``tb_lean_master``          passed     438        passed     430
``tb_lean_p2p``             passed     299        passed     299
``tb_lean_reset``           passed     107        passed     119
``tb_lean_tc``              passed     352        passed     352
``tb_line_rate``            passed     14,433     passed     14,433
``tb_malformed``            passed     1,854      passed     10,447
``tb_master``               passed     510        passed     510
``tb_note_load``            passed     463        passed     473
``tb_note_load_2``          passed     463        passed     470
``tb_note_load_3``          passed     463        passed     470
``tb_note_overflow``        passed     90         passed     90
``tb_overflow_same_cycle``  passed     163        passed     163
``tb_p2p``                  passed     71         passed     71
``tb_p2p_1``                passed     628        passed     619
``tb_p2p_2``                passed     469        passed     469
``tb_p2p_3``                passed     626        passed     626
``tb_p2p_4``                passed     838        passed     838
``tb_p2p_5``                passed     628        passed     619
``tb_p2p_6``                passed     352        passed     352
``tb_p2p_store``            passed     13,422     passed     13,161
``tb_peer``                 passed     853        passed     853
``tb_phc``                  passed     2,520,000  passed     2,520,000
``tb_ports1_e2e``           passed     172        passed     172
``tb_ports1_line_rate``     passed     1,812      passed     1,812
``tb_ports2_e2e``           passed     172        passed     172
``tb_ports2_line_rate``     passed     3,615      passed     3,615
``tb_ports4_e2e``           passed     172        passed     172
``tb_ports4_line_rate``     passed     7,221      passed     7,221
``tb_pps``                  passed     14         passed     14
``tb_pps_edges_1``          passed     17         passed     17
``tb_pps_edges_2``          passed     199        passed     199
``tb_pps_edges_3``          passed     33         passed     33
``tb_pps_edges_4``          passed     56         passed     56
``tb_pps_in``               passed     40         passed     40
``tb_pps_servo``            passed     25         passed     25
``tb_ram``                  passed     65,741     passed     66,223
``tb_regs``                 passed     2,662,512  passed     2,662,547
``tb_regs_lean``            passed     2,655,232  passed     2,655,019
``tb_reset``                passed     107        passed     119
``tb_review_1``             passed     173        passed     173
``tb_review_2``             passed     25         passed     25
``tb_review_3``             passed     1,762      passed     1,762
``tb_review_4``             passed     14         passed     14
``tb_review_5``             passed     26         passed     26
``tb_review_6``             passed     38         passed     40
``tb_runts``                passed     1,017      passed     979
``tb_servo_modes_1``        passed     556,695    passed     556,719
``tb_servo_modes_2``        passed     556,883    passed     556,955
``tb_servo_modes_3``        passed     940,671    passed     940,671
``tb_servo_modes_4``        passed     13         passed     13
``tb_servo_modes_5``        passed     1,219,586  passed     1,219,586
``tb_servo_modes_6``        passed     1,077,306  passed     1,076,933
``tb_servo_modes_7``        passed     434,269    passed     434,269
``tb_servo_step``           passed     17         passed     17
``tb_servo_sw_slew``        passed     22         passed     22
``tb_servo_target``         passed     11         passed     12
``tb_slaves``               passed     2,030      passed     2,030
``tb_swq``                  passed     486        passed     486
``tb_swq_tlv``              passed     87         passed     87
``tb_swtx``                 passed     1,690      passed     1,797
``tb_swtx_order``           passed     2,074      passed     2,182
``tb_sync``                 passed     4,972      passed     4,970
``tb_tc``                   passed     1,322      passed     1,266
``tb_ts_store``             passed     994,811    passed     994,662
``tb_ts_store_ports1``      passed     248,748    passed     248,509
``tb_ts_store_ports4``      passed     569,587    passed     569,843
``tb_util``                 passed     60,801     passed     60,801
``tb_wrap``                 passed     21         passed     21
``tb_xchg_ctx``             passed     246        passed     246
==========================  =========  =========  =========  =========

The four target tests passed in both simulators. ``tb_burst`` and ``tb_follow_up`` gave the same figures in each, shown below.

.. csv-table::
   :header-rows: 1
   :widths: 20 28 34 18

   "target", "requirement", "measured", "make target"
   "Delay_Req burst", "256 Delay_Req answered, each response within 20 µs", "256 of 256 answered (546 checks), worst 3,109 cycles (9.95 µs) from the request's start character to the response's last beat on the generated stream", "``make test TESTS=tb_burst``"
   "Follow_Up latency", "last beat within 312 cycles of its Sync's egress start", "worst 108 cycles, 33 software frames requested among them", "``make test TESTS=tb_follow_up``"

``tb_follow_up_peer`` gave a worst of 111 cycles for the Follow_Ups and 173 cycles from a Pdelay_Resp's start character to the last beat of its follow-up in the simulator, and 141 and 155 cycles in Verilator. ``tb_servo_target`` gave 1,000 of 1,000 exchanges within ±16 ns in the simulator, with every servo command equal to the double model, a 99th percentile of 5.75 ns and a worst of 6.00 ns. In Verilator it ran on the one-port block and stopped after 128 exchanges, as Shortened Verilator runs gives, with every command equal to the model and the target not judged.

The coverage of the run is given above, per unit in ``build/coverage/summary.txt``. The lowest units are the header walker (96.9 % of line points and 93.8 % of branch points) and the servo (100 % and 90.5 %), whose unhit branches are saturation arms (the measurement limit, the PI terms and the rate word) that no test drives to their limits.

Not run for these results: seeds other than 1, ``make model``, synthesis (see the implementation chapter), ``make pps-servo`` and ``make pps-servo-model`` (see their own results), the stand-in benches under ``dv/top/selfcheck``, and ``servo_model.py closed-loop``.

One ``make test`` on two cores
------------------------------

One whole ``make test`` of an earlier copy, held to two cores (``taskset -c 4,5``), passed all 226 runs. The runner counted 9,867 s of processor time: 3,977 s in Verilator's builds (3,153 s of them in the five shared builds, each on two jobs), 3,126 s in Verilator's runs and 2,765 s in the simulator's runs. ``build/`` reached at most 0.91 GB, sampled every 10 s, of which 406 MB were the compiler cache and 483 MB Verilator's test builds, and held 569 MB at the end. That ``make test`` was made as eight invocations into one build folder, so its wall time does not stand for CI's. On the same two cores ``make lint`` took 171 s of wall time and 96 s of processor time with its checks side by side, against 201 s and 101 s with one check after another.

make regress
------------

``make regress`` ran to its end on the final RTL, on a clean clone with an empty home folder and six cores of the host (``taskset -c 2-7 make regress TEST_JOBS=6 VERILATOR_JOBS=6``), in 2,381 s of wall time and 12,002 s of processor time. Every bench ran with its whole stimulus on its own block in both simulators. 240 runs passed and none failed beyond the two runs of ``tb_edit_wide``, which failed as listed in ``dv/known_issues.txt`` (Edit engine and header walker at 8 lanes). ``tb_pps_loop``, built for Verilator as ``make pps-servo`` builds it, passed in both (30 checks in 1,123 s in Verilator, 38 checks in 364 s in the simulator), and ``tb_servo_target`` passed on eight ports in Verilator in 1,598 s of processor time. The runs took 7,837 s of processor time and the builds 2,636 s.

Earlier runs, before that one: no run had ended in both simulators on one RTL. Its simulator half was last run on the RTL before the release, with ``nice -n 15 make regress TEST_JOBS=3 VERILATOR_BUILDS=1 VERILATOR_JOBS=3`` on the shared eight-core host, and ended with ``137 passed, 77 failed`` after 6,422 s of wall time and 11,220 s of processor time (``build/regress/test/times.tsv``).

.. csv-table::
   :header-rows: 1
   :widths: 22 13 13 26 26

   "simulator", "passed", "failed", "of which build stopped", "processor seconds"
   "the simulator", "107", "0", "0", "4,865 (runs)"
   "Verilator", "30", "77", "76", "3,479 (runs), 2,876 (builds)"

Every bench passed in the simulator, ``tb_pps_loop`` included (4 simulated seconds, 763 s of processor time and 1,981 s of wall time). In Verilator the unit benches, ``tb_env`` and the tests of the lean block and of the blocks of one, two and four ports passed. The shared Verilator build of the default block, which 76 top-level benches need, was stopped unfinished, so those benches did not run in Verilator, and the processor time of the stopped build (about 700 s) is not in the table.

``tb_pps_loop`` fails in the Verilator half by its wall-clock limit of 5,400 s, not by its cycle watchdog. ``make regress`` builds it with the flags of ``make test`` (``-O0``, line and user coverage), which run about 16,000 cycles a processor second, where ``make pps-servo`` builds it at ``-O3`` without coverage. At that rate the 625,008,283 cycles of the 3 simulated seconds that it runs in Verilator need about 39,000 processor seconds.

The Verilator half has been run on the release RTL, with ``nice -n 10 taskset -c 6,7 make test BUILD=build/regress FULL=1 LONG=1 ALL_SIMS=1 SIMS=verilator TEST_JOBS=3 VERILATOR_JOBS=2 VERILATOR_BUILDS=1``, which is the command of ``make regress`` limited to Verilator, on two cores of the shared host. It was stopped unfinished after 8,146 s of wall time, so the runner printed no summary, and the figures below come from ``build/regress/test/times.tsv`` and the run logs. The simulator half was not run on the release RTL.

.. csv-table::
   :header-rows: 1
   :widths: 40 10 10 10 30

   "benches", "passed", "failed", "not run", "processor seconds"
   "the 78 tests of the default block", "78", "0", "0", "1,548 (build), 7,362 (runs)"
   "``tb_pps_loop``", "0", "1", "0", "64 (build), 3,660 (run)"
   "the 5 tests of the one-port block", "5", "0", "0", "281 (build), 22 (runs)"
   "the lean block and the blocks of two and four ports (14 tests), the other unit benches and ``tb_env`` (16)", "0", "0", "30", "none"

The shared build of the default block took 1,899 s of wall time on two jobs. Every one of its 78 tests passed in Verilator with its whole stimulus on eight ports, the benches that ``make test`` shortens there among them:

==================================  =========  =================
bench, eight ports, whole stimulus  checks     processor seconds
==================================  =========  =================
``tb_servo_target``                 12         2,066
``tb_servo_modes_1``                556,695    209
``tb_servo_modes_2``                556,883    178
``tb_servo_modes_3``                940,671    399
``tb_servo_modes_4``                13         211
``tb_servo_modes_5``                1,219,586  538
``tb_servo_modes_6``                1,077,306  434
``tb_servo_modes_7``                434,269    166
``tb_cov_servo_tb1``                556,905    197
``tb_cov_servo_tb2``                556,727    170
``tb_cov_servo_tb3``                556,632    210
``tb_servo_step``                   17         266
``tb_servo_sw_slew``                22         198
``tb_malformed``                    10,447     43
``tb_collide``                      3,031      27
==================================  =========  =================

``tb_servo_target`` judged the target and found 1,000 of 1,000 exchanges within ±16 ns, with a 99th percentile of 7.47 ns and a worst of 8.10 ns. The other 63 tests of the default block took 2 to 485 s of processor time each (``tb_p2p_6`` the most), 2,048 s together. ``tb_pps_loop`` reached its wall-clock limit of 5,400 s after 3,660 s of processor time, at cycle 67,108,864 of its 625,008,283. The 30 tests of the lean block and the blocks of two and four ports, the other unit benches and ``tb_env`` did not run.

Four of the full runs on eight ports took more than a third of their wall-clock limit in processor time alone: ``tb_servo_target`` (2,066 s of 3,600 s, 2,737 s of wall time), ``tb_servo_modes_5`` (538 s of 1,200 s, 949 s of wall time), ``tb_servo_modes_6`` (434 s of 1,200 s) and ``tb_servo_step`` (266 s of 600 s). These limits have not been changed (Wall-clock limits).
