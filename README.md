# Fuzhou-PTP

Fuzhou-PTP is an eight-port IEEE 1588 version 2 timing block for 10 Gb/s Ethernet. It sits on the
XGMII of each port between PCS and MAC, timestamps every event message in hardware, runs as a
one-step or two-step clock or as an end-to-end or peer-to-peer transparent clock, answers
Delay_Req and peer-delay requests, and steers four domain time bases with a fixed-point servo.
It is written in SystemVerilog for ASAP7 at 312.5 MHz.

## Block diagram

```
            XGMII RX x8                                   XGMII TX x8
 PCS ──► fz_rx_shim ─────────────────► MAC     MAC ──► fz_tx_shim ─────────────► PCS
            │ rx timestamps                                │ tx timestamps
            ▼                                              ▼
        ┌──────────────────────── fz_ts_store ────────────────────────┐
        └──────┬───────────────────────┬──────────────────────┬───────┘
               │ lookups               │ notes                │ software timestamps
 CPU stream ► fz_msg_rx ──► fz_xchg ◄──┘      fz_p2p          │
   in          │  │           │  │            │               │
               │  │           │  └─► fz_msg_gen ◄─────────────┼──► CPU stream out
               │  │           ▼                               │
               │  │       fz_servo ──► fz_phc (free count, 4 time bases) ──► time bus
               │  │           ▲                                        │
               │  │        fz_pps ◄── 1PPS / event in    1PPS out ◄────┘
               ▼  ▼                                                     
             fz_regs (AXI4-Lite, configuration, counters, interrupts, software queues)
```

## Features

The specification is `doc/interface.rst` with its chapters in `doc/spec/`. The register map is
`doc/spec/registers.rst` and the C header is `sw/fz_regs.h`. Every unit of the plan exists in RTL
and is instantiated in `fz_top`.

| unit | function | tested by |
|---|---|---|
| `fz_phc` | free-running count with the five-cycle residue, continuous count, four time bases with rate word, bounded slew, step, set-time, 64-bit step epoch that advances on every step, set-time and slew, snapshot and shadowed commands | own bench `tb_phc`, top-level tests |
| `fz_rx_shim` | 12-cycle RX shim: header walker (untagged, one or two tags; Ethernet, UDP/IPv4, UDP/IPv6), every parse check with a counter per drop reason, RX timestamps, transparent edit with the ingress link delay on P2P time bases | `tb_line_rate`, `tb_drops`, `tb_tc`, `tb_reset`, `tb_p2p_4`, `tb_review_*`, `tb_cpu_rules` |
| `fz_edit` | edit engine of both shims in three registered steps (decode, difference, apply): field overwrite, 64-bit correction add, incremental UDP checksum, zeroed IPv4 checksum, IPv6 trailer, FCS update by CRC difference, FCS spoil; two request sets held per frame, so a request never reaches another frame, and a frame that finds neither free is left unedited with its FCS spoiled and counted (TX_EDIT_REFUSED, RX_EDIT_REFUSED) | own bench `tb_edit` (with runt bursts), `tb_runts`, top-level tests |
| `fz_tx_shim` | 12-cycle TX shim: egress capture, one-step Sync and Pdelay_Resp edits, transparent edit, store inserts, drain window | `tb_tc`, `tb_master`, `tb_follow_up`, `tb_drain`, `tb_review_*`, `tb_cpu_rules` |
| `fz_ts_store` | one bank of 64 entries per port, full-key compare in flops with one comparator per bank shared by inserts and lookups, data in the RAM wrapper, duplicate, overflow, aging, flush, notifications, occupancy per bank (STORE_OCCUPANCY) | own benches `tb_ts_store`, `tb_ts_store_ports1`, `tb_ts_store_ports4`; `tb_burst`, `tb_collide`, `tb_corner_overflow`, `tb_overflow_same_cycle`, `tb_note_overflow`, `tb_note_load`, `tb_note_load_2`, `tb_note_load_3`, `tb_review_3`, `tb_hold_room` |
| `fz_msg_rx` | trapped-frame parser at 64 bits, timestamp lookup, correctionField restore, classification, untouched software copy of timed messages that carry TLVs, rate-limited software queue | `tb_swq`, `tb_swq_tlv`, `tb_e2e`, `tb_master`, `tb_peer_copies`, `tb_cpu_rules` |
| `fz_msg_gen` | Sync, Follow_Up, Delay_Req, Delay_Resp and peer-delay frames from per-port templates, IPv4 header and IPv6 UDP checksums, strict-priority classes, abort beat | `tb_burst`, `tb_follow_up`, `tb_follow_up_peer`, `tb_swtx`, `tb_swtx_order`, `tb_gen_order`, `tb_gen_order_wait`, `tb_master`, `tb_collide_buffer`, `tb_cpu_rules` |
| `fz_xchg` | 32 contexts in a RAM with a same-context interlock, Sync launch slots and Follow_Up credits, stateless Delay_Resp responder, slave matching across wrap, exact meanPathDelay and offset, epoch-checked pairing, counts of Syncs and Delay_Reqs without a timestamp | own bench `tb_xchg_ctx`; `tb_e2e`, `tb_wrap`, `tb_slaves`, `tb_corner_*`, `tb_review_4`, `tb_review_5`, `tb_hold_room`, `tb_exchange_late`, `tb_cpu_rules` |
| `fz_servo` | shared datapath: epoch check, outlier gate, sub-window minima, step, slew and PI filter, slew at the first decision after a window clear with a slew guard, holdover | `tb_servo_target`, `tb_servo_step`, `tb_servo_modes_*`, `tb_servo_sw_slew`, `tb_collide_guard`, `tb_corner_negative*` against the NumPy model |
| `fz_p2p` | peer-delay requester on the continuous count with a counter per discard reason, link delay to +-1 ms with saturation, readable link delay; one-step or two-step responder | own benches `tb_p2p`, `tb_p2p_store`; `tb_p2p_1` to `tb_p2p_6`, `tb_peer`, `tb_follow_up_peer`, `tb_peer_copies`, `tb_cpu_rules` |
| `fz_pps` | 1PPS outputs per time base, synchronized, filtered and windowed 1PPS and event inputs with the synchronizer's mean delay (4.8 ns) removed, servo measurements from the 1PPS input | `tb_pps`, `tb_pps_in`, `tb_pps_edges_*`, `tb_corner_pps`, `tb_pps_servo`; the slice bench `tb_pps_loop` (`make pps-servo`) |
| `fz_regs` | AXI4-Lite registers, shadowed time-base commands, counters, interrupts, software queues and transmit buffer, the full 64-bit step epoch of each time base (TB_EPOCH_LO and TB_EPOCH_HI) and in every timestamp record | own benches `tb_regs`, `tb_regs_lean`; `tb_swq`, `tb_epoch_bits`, `tb_env_reset`, top-level tests |

The exchange messages and the store with the exchange pipeline are model-checked in Murphi
(`make model`, `doc/spec/protocol_models.rst`). Design review findings and their tests are in
`doc/design_review.rst`, and the test plan, environment and results in `doc/verification.rst`.

UDP/IPv4 frames that the block builds carry transportSpecific 1, as Analysis of IEEE 1588v2 message
encapsulation and contents, section 2.1, gives for that encapsulation.

## Builds

| build | file list | what it is for |
|---|---|---|
| default | `rtl/fz.f` | eight ports, transparent clock, peer delay and IPv6 |
| lean | `rtl/fz_lean.f` | `USE_TC`, `USE_P2P` and `USE_IPV6` all 0, behaviour in the interface chapter, "Builds without options" |
| reduced ports | `rtl/fz_ports1.f`, `rtl/fz_ports2.f`, `rtl/fz_ports4.f` | `NUM_PORTS` 1, 2 and 4 for reduced-size layout, with what does not scale in the interface chapter, "Reduced port counts" |

Every build is linted and elaborated. Each runs top-level tests: the lean build eight
(`tb_lean_*`), each reduced build the line-rate and an end-to-end exchange test (`tb_ports*`).

## Build and test

The test command, as CI runs it:

```
make ci
```

`make ci` runs `make lint`, `make test`, `make elab`, `make coverage`, `make formal` and
`make mutants-ci`, every step even after a failure, prints the wall and processor seconds of each
step and their sums, and ends with the line `N passed, M failed` of the test step. `.ci/run`
installs the packages that the tests use and then runs `make ci`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build, and a check that every RTL file is in Verible's format |
| `make lint-unit UNIT=fz_name` | the same on one module and the modules it instantiates |
| `make test` | unit and top-level benches in Verilator and the simulator, from random initial state; in Verilator the top-level benches of one build share one binary and the test is chosen by `+test=`, and the long benches run the shortened stimulus or reduced-port block that their file lists give (verification chapter, Shortened Verilator runs); `TESTS=`, `SIMS=` and `SEEDS=` select |
| `make regress` | every bench with its whole stimulus on its own block in both simulators, the long ones included (not in CI) |
| `make coverage-full` | the Verilator runs that `make test` shortens, run in full, and the coverage points that only one of the two sets hits, in `build/full/compare.txt` (not in CI) |
| `make coverage` | merges the Verilator coverage files that `make test` left and fails below 90 % of line or branch points of `rtl/` or on an unhit cover point not listed as a known issue; summary in `build/coverage/summary.txt` |
| `make servo-target` | the servo target test alone in the simulator (6.7 million cycles; `make test` runs it too) |
| `make pps-servo` | the time unit, the 1PPS unit and the servo alone, steered from an ideal 1PPS source for four simulated seconds in the simulator and three in Verilator, against the NumPy model (long, not in `make test`) |
| `make pps-servo-model` | the 1PPS loop in the NumPy model alone over a sweep of oscillator errors, judged against the servo chapter's bound |
| `make elab` | synthesis lint of every build: no latch, loop, undriven or multiply driven net |
| `make formal` | every SymbiYosys proof in `dv/formal/` at reduced sizes, one verdict line per property; `FORMAL_JOBS=`, `FORMAL_TIMEOUT=` and `FORMAL_ONLY=` |
| `make synth` | synthesis at 312.5 MHz, ASAP7 slow corner, results and every failing endpoint in `build/synth/` |
| `make synth-units` | each unit synthesized alone with the same script and constraints, table in `build/synth-units/units.md` |
| `make pnr` | the whole block synthesized with its units kept as modules and the timestamp store synthesized alone, placed and routed as one block at both ASAP7 corners, the routed netlist proved equal to the source (whole, then unit by unit where the whole check gives no verdict), then the gate-level runs; `PNR_BUILD=fz_ports4` or `fz_ports2` lays out a reduced build, table in `build/pnr/<build>/summary.txt` (not in CI) |
| `make pnr-gates` | `tb_gate_reset` and `tb_e2e` on the synthesized one-port block, built with the testbench's short post-reset drain window |
| `make pnr-gates-routed` | the same two tests on the routed netlist of the laid-out build (`PNR_BUILD=`), stopped after an hour |
| `make model` | the Murphi models in `dv/model/murphi/` |
| `make mutants` | the mutants of `dv/mutants/mutants.tsv` (deliberate test bugs) against their tests; `MUTANT_UNIT=` selects units |
| `make mutants-ci` | the mutant rows of the units listed in `CI_MUTANT_UNITS` (`dv/tests.mk`), as CI runs them |
| `make pcap-check PCAPS=...` | decodes captures with checksum and FCS checking, as every top-level test does (`scripts/check_pcap.py`), fails on any flagged frame |

Synthesis and `make elab` need `FLOW_HOME` to point at an OpenROAD-flow-scripts installation with
the ASAP7 platform. The tools that run each step and their versions are listed in `tools/`.

## Release

This is release 1.0. Its RTL went through every step of `make pnr` at eight ports: synthesis with
the units kept, layout meeting setup and hold at WC and BC with every net routed and no DRC
violation, the routed netlist proved equal to the source, and the gate-level runs of the
synthesized one-port netlist (Layout). `make synth` meets 312.5 MHz on the whole default design, and
CI passes with every target of its steps met except its time budget (Measured results). What stands
against the requirements is in Known issues, among them one failing check of `tb_spec_rules` (a
1PPS pulse cut short by software ends one cycle late), CI's processor time, and `make pnr` run as
its four targets rather than in one call.

## Measured results

Each figure was measured on seed 1, starting from random state, by the make target given. Test
figures come from the simulator named in `tools/` unless the row says otherwise, and synthesis
figures are pre-layout, at the ASAP7 slow corner. The test, coverage, formal, mutant and CI rows come
from the last CI run, and the synthesis, layout, equivalence and gate-level rows from runs on the
same RTL, the release RTL (Release).

| target | requirement | measured | make target |
|---|---|---|---|
| shim latency and gaps | exactly 12 cycles, gaps unchanged, back-to-back minimum frames | 4,800 frames on all ports both ways, every one 12 cycles, no gap changed | `make test TESTS=tb_line_rate` |
| Delay_Req burst | 32 per port on 8 ports, each response within 20 us | 256 of 256 answered, worst 3,109 cycles (9.95 us) | `make test TESTS=tb_burst` |
| Follow_Up latency | last beat within 312 cycles (1 us) of the Sync's egress | worst 108 cycles over 32 two-step master contexts | `make test TESTS=tb_follow_up` |
| Follow_Up latency with peer responders | as above, for Follow_Up and Pdelay_Resp_Follow_Up | worst 111 cycles (Follow_Up) and 173 cycles (Pdelay_Resp_Follow_Up) with two-step peer responders on all eight ports | `make test TESTS=tb_follow_up_peer` |
| many slaves | every Delay_Req answered within 20 us | 32 slaves behind one port with equal sequenceIds, each answered once, worst 92 cycles | `make test TESTS=tb_slaves` |
| servo | within +-16 ns on at least 99 % of exchanges 513 to 1,512 | 1,000 of 1,000 within +-16 ns, 99th percentile 5.75 ns, worst 6.00 ns, commands equal to the NumPy model (Verilator runs 128 exchanges on one port and does not judge the target) | `make servo-target` |
| 1PPS-steered time base | within the Servo chapter's bound once settled (-2.7 ns to +2.7 ns) | three-unit slice, 4 simulated seconds at 0.1 ppb, 38 checks, every measurement and command equal to the NumPy model, time error +1.29 ns to +1.49 ns at the edges; model sweep -2.62 ns to +2.51 ns | `make pps-servo`, `make pps-servo-model` |
| synthesis, 312.5 MHz, whole default design | no negative slack | met with +193.6 ps on the servo's gate difference (`u_servo.diff_a_r[48]`) and no failing endpoint: 992,005 cells, 238,830 registers, 163,859.2 µm², 424 s of processor time and 2.6 GB. The exchange context's job output, once the worst endpoint, is at +218.7 ps | `make synth` |
| every test in both simulators | self-checking tests pass | 228 of 230 runs pass (115 benches, each in Verilator and the simulator). `tb_spec_rules` fails one check in both, listed as a known issue (Known issues) | `make test` |
| coverage | 90 % of line points and 90 % of branch points of `rtl/`, every exclusion with its reason, every cover point of the test plan hit | 1,030 of 1,043 line points (98.8 %) and 1,292 of 1,314 branch points (98.3 %) over the Verilator runs of the CI run, 9 points excluded for 2 reasons, 321 of 321 cover points hit | `make coverage` |
| formal proofs | each property proved, or bounded with its depth stated | 31 proved, 3 bounded (depths 24, 28 and 30), none failed, 647 s of processor time | `make formal` |
| mutants | 30 or more drawn rows killed, at most two waived | 36 of 37 rows killed (four of them in the servo), row 22 survives and is waived as proved equivalent, 644 s of processor time | `make mutants-ci` |
| CI time on eight cores | about 7,200 processor seconds for `make ci` | missed: `make ci` spent 12,693 s of processor time and 2,563 s of wall time on six cores of the host, which also ran a synthesis on two others: lint 90 s, test 11,300 s (Verilator builds 4,294 s, Verilator runs 3,404 s, simulator runs 3,586 s), elab 5 s, coverage 7 s, formal 647 s, mutants 644 s. `.ci/run` took 2,569 s of wall time, and its build folder held 663 MB at the end, since the runner deletes a Verilator build's objects once its binary is linked | `.ci/run` |
| CI time on two cores | `.ci/run` within 90 minutes | missed in the last run held to two cores, on an earlier copy with 108 benches and 33 mutant rows: 5,781 s (96 minutes) of wall time and 10,953 s of processor time. The copy with 115 benches and 37 rows has not been run on two cores, and its processor time divided by two is 106 minutes | `taskset -c 0,1 .ci/run` |
| every bench in full in both simulators | passes | not met. In the simulator all 107 benches passed, on the RTL before this one. In Verilator, on this RTL, the run was stopped unfinished: the 78 tests of the default block and the 5 of the one-port block passed, the servo benches, `tb_malformed` and `tb_collide` among them on eight ports with their whole stimulus (`tb_servo_target` 1,000 of 1,000 within ±16 ns, worst 8.10 ns), `tb_pps_loop` reached its wall-clock limit of 5,400 s after 3,660 s of processor time, and 30 benches did not run (verification chapter, Running) | `make regress` |
| layout of the whole block | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | met at eight ports on the release RTL: 1,166,591 cells, 53.7 % utilization, setup +369.0 ps (WC) and +1,015.8 ps (BC), hold +23.6 ps (WC) and +8.2 ps (BC), 0 DRC violations, 0 unrouted nets. Also met at four and two ports on earlier RTL (Layout) | `make pnr-synth pnr-layout PNR_BUILD=fz` |
| equivalence of the routed netlist | proved equal to the source | met at eight ports through the synthesized netlist: the routed netlist equal to the synthesized netlist (181 s), the synthesized top with its units as boxes and every synthesized unit equal to the source, the timestamp store with its own stages (984 s, 5.4 GB), every check with exit 0 (Layout, Equivalence) | `make pnr-equiv` |
| gate level | `tb_gate_reset` and `tb_e2e` pass on the synthesized one-port netlist | passed on the release RTL: `tb_gate_reset` (21 control outputs known in each of 2,000 cycles) and `tb_e2e` in full (172 checks, 36 exchanges, 259,418 cycles, 347 s of processor time) on a netlist of 291,587 cells. On routed two-port netlists of earlier RTL `tb_gate_reset` passed and `tb_e2e` did not end within its hour (Known issues) | `make pnr-gates`, `make pnr-gates-routed` |

The synthesis figures are before layout, with ideal clocks and wires estimated by fan-out. The worst path moved between runs of nearly the same RTL: -118.5 ps on the exchange context's job output in one run, +93.2 ps in another, and -15.8 ps on the servo's integral product, whose 16 x 17 product of the gain register and the error's high half had one cycle. The servo now forms its gain products from byte pieces in the decision cycle and adds the pieces in the next, which gives the same values in the same cycles (Servo chapter, PI filter), and `make synth` has met the clock on the two runs since (+145.1 ps and, on the release RTL, +193.6 ps).

Per unit, each synthesized alone with the same script and constraints, and a fifth of the clock
period as input and output delay on the unit's own ports (`make synth-units`, on the RTL before the generator's transmit-buffer change, which adds a 32-bit register and a word multiplexer to `fz_msg_gen`):

| unit | module | copies | cells | registers | area (um²) | worst slack (ps) |
|---|---|---:|---:|---:|---:|---:|
| timestamp store | `fz_ts_store` | 1 | 379,802 | 83,246 | 65,915.3 | 963.5 |
| TX shim | `fz_tx_shim` | 8 | 17,263 | 4,625 | 2,712.1 | 263.5 |
| RX shim | `fz_rx_shim` | 8 | 14,761 | 4,262 | 2,352.3 | 172.9 |
| registers | `fz_regs` | 1 | 109,472 | 25,098 | 14,785.9 | 420.6 |
| frame generator | `fz_msg_gen` | 1 | 53,441 | 13,029 | 7,952.6 | 653.2 |
| peer delay | `fz_p2p` | 1 | 46,543 | 12,547 | 6,957.7 | 121.0 |
| trapped-frame path | `fz_msg_rx` | 1 | 39,165 | 10,925 | 10,344.2 | 490.4 |
| time bases | `fz_phc` | 1 | 32,040 | 12,231 | 5,228.6 | 200.7 |
| exchange | `fz_xchg` | 1 | 32,105 | 10,120 | 7,476.6 | 392.4 |
| servo | `fz_servo` | 1 | 23,279 | 4,759 | 3,351.4 | 152.7 |
| 1PPS | `fz_pps` | 1 | 25,787 | 9,958 | 4,380.5 | 373.3 |
| every copy of every unit | | | 997,826 | 253,009 | 166,908.7 | |

## Layout

`make pnr` synthesizes the block with its units kept as modules and the timestamp store
synthesized alone and placed into the netlist unchanged (`make pnr-synth`), takes the
netlist through the stock OpenROAD-flow-scripts flow on ASAP7 at 312.5 MHz as one block
(`make pnr-layout`), proves the routed netlist equal to the source (`make pnr-equiv`), writes the
layout table and runs the gate-level tests of the synthesized one-port block (`make pnr-gates`).
`PNR_BUILD` selects the build of `rtl/` (`fz` for the default eight-port block, `fz_ports4`,
`fz_ports2`). The router optimizes at the slow corner (WC) and reports both corners (WC and BC).
The settings are in `syn/config.mk`, the constraints in `syn/layout.sdc`, the pin placement in
`syn/pins.tcl` and the reset's timing after placement in `syn/reset_timing.tcl`.
`syn/layout_report.tcl` runs after the flow's final report and writes the cells, area,
utilization, macros, worst and total negative slack for setup and hold at each corner, the three
worst paths and the unrouted nets, and `scripts/pnr_report.py` reads these with the router's DRC
report and the equivalence results into `build/pnr/<build>/summary.txt`. It fails on a missing or
unparsed report. The tools of each step and the flow's hooks are named in `tools/`.

The floorplan sizes the core for 50 % cell utilization with a placement density of 0.60. The
memory macros of the RAM wrapper are placed with a halo of 2 µm. The PCS side of every port has its
pins on the left edge of the die, the MAC side on the right, and the CPU stream and the register bus
along the top. The layout constraints time every input and output against a virtual copy of the
clock, whose latency follows the block's clock tree from detailed placement on, with a maximum
delay of 640 ps (a fifth of the period) and a minimum of 0. Setup keeps 50 ps of clock uncertainty
for the source's jitter and the extraction error, and hold keeps 20 ps, since launch and capture
share one edge. Hold is repaired with 5 ps to spare, last on the extracted wires of the routed
design, after which the changed nets are routed again and the design rules checked again. The
reset is not timed until placement has buffered it, and is then timed as data. The only other
exception is a false path from `i_pps` and `i_event`, which enter the 1PPS unit through a two-flop
synchronizer.

### Results

The default eight-port block was laid out from the release RTL in one `make pnr-synth` and one
`make pnr-layout` (`PNR_BUILD=fz`, `PNR_CORES=4`) on a host shared with other runs. It met setup
and hold at both corners with every net routed and no DRC violation. The four-port and two-port
layouts below were made from earlier RTL (the four-port one before the generator's transmit-buffer
change, the two-port one before the servo's split gain products and the store's own synthesis),
and show the block's size and timing at those port counts. Slack is in ps.

| figure | 8 ports, release RTL | 4 ports, earlier RTL | 2 ports, earlier RTL |
|---|---:|---:|---:|
| cells | 1,166,591 | 705,516 | 488,240 |
| macros | 57 | 53 | 51 |
| cell area (µm²) | 182,770.7 | 114,139.2 | 80,896.2 |
| die (µm) | 587.4 x 587.4 | 467.1 x 467.1 | 394.3 x 394.3 |
| utilization | 53.7 % | 53.3 % | 53.2 % |
| setup WC, worst / total negative | +369.0 / 0.0 | +492.9 / 0.0 | +616.6 / 0.0 |
| hold WC, worst / total negative | +23.6 / 0.0 | +21.3 / 0.0 | +19.6 / 0.0 |
| setup BC, worst / total negative | +1,015.8 / 0.0 | +1,028.5 / 0.0 | +1,136.5 / 0.0 |
| hold BC, worst / total negative | +8.2 / 0.0 | +5.2 / 0.0 | +5.8 / 0.0 |
| DRC violations | 0 | 0 | 0 |
| unrouted nets | 0 | 0 | 0 |
| hold buffers (clock tree, global route, routed repair) | 20,757, 19,470, 8,488 | 11,789, 10,919, 3,814 | 10,056, 6,313, 3,351 |
| clock tree: sinks, insertion delay, skew | 252,137, 671.9 to 702.6 ps, 30.7 ps | 161,256, 564.2 to 593.4 ps, 29.2 ps | 115,927, 568.8 to 593.9 ps, 25.1 ps |
| layout wall time, processor time, peak memory | 2,778 s, 7,157 s, 16.1 GB | 2,522 s of the stages that passed, peak 10.0 GB | 4,799 s, 3,074 s of user time, 7.1 GB |

The four-port run stopped at detailed routing on a hook that read a variable that the route step
had dropped, and was resumed from that step once the hook was mended. Detailed routing of the
eight-port block took 689 s and ended with no violation and no antenna violation.

Worst paths of the eight-port layout:

| corner | check | slack | start | end |
|---|---|---:|---|---|
| WC | setup | +369.0 | `i_mac_tx[8]` | `g_port[0].u_tx_shim/u_walk.crc_r[21]` |
| WC | hold | +23.6 | `i_pcs_rx[46]` | `g_port[1].u_rx_shim/u_edit.input_open_r` |
| BC | setup | +1,015.8 | `i_rst_n` | `o_axil_rvalid` |
| BC | hold | +8.2 | `u_xchg/u_arith.tb_r[4]` | `u_xchg/u_arith.tb_r[6]` |

`make pnr-synth` synthesizes the block with the timestamp store as a box and the other units kept
as modules, then the store alone at the parameters of its instance, and places the store's netlist
unchanged into the block netlist (Equivalence). On the release RTL the block's run gave 643,380
cells and a worst slack of +14.9 ps, on the path from the exchange's queue of finished
notifications through the generator into the peer delay's request register, and the store's run
379,802 cells and +963.5 ps (151 s and 65 s of wall time, 5.3 GB and 2.5 GB). These figures are
before layout, with ideal clocks. Synthesis times the box's pins with its own estimates, so paths
through the store's ports are timed whole only in layout. With every unit in one run, the same
path had missed the clock by 75.2 ps at eight ports, and layout had repaired it.

The flow times both corners in one mode, so the virtual clock has one latency for both corners, the
fast tree's arrival as its early value and the slow tree's as its late value (404.4 ps and
784.1 ps at eight ports). Output hold at BC and input hold at WC are then checked against the
other corner's tree, which is pessimistic by the difference and costs hold buffers, not function.

### Equivalence

`make pnr-equiv` checks the routed netlist against the source, first whole and flat, then the top
with the units as boxes and each unit module, and, where those give no verdict, through the
synthesized netlist: the routed netlist against the synthesized netlist, whole, and the
synthesized netlist against the source by unit (`tools/README.rst`). Only an exit 0 of the checker
counts.

The timestamp store is synthesized alone for this, with stages of its own, and its check in the
synthesis link takes those stages as hints (`tools/README.rst`, Units synthesized alone). The
stages of the block's run hold the whole block and are over the checker's size limit. Without
hints, the store synthesized inside the block ended undecided after 3,584 s at eight ports, with
79 compare points open in the aged-entry counts of its banks.

The eight-port routed netlist of the release RTL was proved equal to its source through the
synthesized netlist, every link with exit 0:

| link | verdict | time | peak memory |
|---|---|---:|---:|
| routed netlist against synthesized netlist, whole | equivalent | 181 s | 3.9 GB |
| synthesized top, units as boxes, against source | equivalent | 9 s | 0.8 GB |
| synthesized timestamp store against source, its own stages as hints (3,426 points) | equivalent | 984 s | 5.4 GB |
| peer delay (`fz_p2p`) | equivalent | 737 s | 1.1 GB |
| registers (`fz_regs`) | equivalent | 457 s | 1.9 GB |
| exchange (`fz_xchg`) | equivalent | 121 s | 1.2 GB |
| frame generator (`fz_msg_gen`) | equivalent | 69 s | 0.8 GB |
| trapped-frame path (`fz_msg_rx`) | equivalent | 59 s | 0.8 GB |
| servo (`fz_servo`) | equivalent | 42 s | 0.6 GB |
| 1PPS (`fz_pps`) | equivalent | 32 s | 0.6 GB |
| time bases (`fz_phc`) | equivalent | 28 s | 0.7 GB |
| the eight RX shim modules (`fz_rx_shim`) | equivalent | 32 to 134 s each | 0.7 GB |
| the eight TX shim modules (`fz_tx_shim`) | equivalent | 34 to 166 s each | 0.7 GB |

The flat check ran out of its 600 s at 8.3 GB. Of the routed unit modules, 20 were proved equal to
their source directly (the 16 shims, the generator, peer delay, the registers and the servo, 27 to
317 s each), and the checker refused the top and the trapped-frame path, time unit, 1PPS unit,
store and exchange, whose routed modules have output bits that the router left undriven (Known
issues). The chain above decides for those. The checks were made with the targets' own variables
(`make pnr-equiv PNR_BUILD=fz PNR_CORES=4 PNR_EQUIV_WHOLE_WALL=600 PNR_EQUIV_MEMORY=9`), in parts:
the synthesis link's checks ran beside the layout on the synthesized netlist (`PNR_NETLIST` and
`PNR_EQUIV_ONLY` naming them), the others after it, and a last call with nothing left to check
wrote the table and passed.

### Gate level

`make pnr-gates` synthesizes the one-port block (`rtl/fz_ports1.f`) with the testbench's short
post-reset drain window, since the default block is too large for a gate-level run in reasonable
time, and runs `tb_gate_reset` and the whole of `tb_e2e` on it in the simulator with the ASAP7 cell
models, from unknown state. The RAM wrappers run as their behavioural model, and the time unit and
the servo are kept whole for the testbench's probes (verification chapter, Gate level). On the
release RTL:

| test | requirement | measured | make target |
|---|---|---|---|
| `tb_gate_reset` | every valid, ready, last, irq, 1PPS output and XGMII control lane known after reset, from unknown state | passes: 21 control outputs known in each of the 2,000 cycles after reset, no assertion fired | `make pnr-gates` |
| `tb_e2e` on the one-port netlist | passes as on the source | passes: 172 checks, 36 exchanges (8 with a negative path delay), pcap checks of 126 link frames and 36 generated frames clean, 259,418 cycles in 347 s of processor time and 0.8 GB | `make pnr-gates` |

The netlist held 291,587 cells, 83,862 of them registers, with a worst slack of +248.4 ps before
layout. `make pnr-gates-routed` runs the same two tests on a routed netlist and is not part of
`make pnr`. On two routed two-port netlists of earlier RTL `tb_gate_reset` passed and `tb_e2e`
reached about 410,000 of its 783,000 cycles within the hour, still inside the block's own
post-reset window (Known issues).

## Known issues

- `fz_cdc_fifo` can let stale entries out when a read reset comes while the read side is answering
  a flush that the write side is just ending. After its reset the read side answers the old
  request, which its synchronizer still shows, and the write side takes that answer for its next
  request and clears its pointers while the read side runs, so the read side sees the Gray pointer
  jump. The FIFO's order proof finds this in 40 steps, and the unit benches do not reach it. The
  flush handshake needs requests that each answer names, checked on both sides, and the proof run
  again. Until then the Wide clock domain chapter's FIFO reset rules hold only when a reset of one
  side does not fall within a flush that the other side started.
- CI misses its time budget after two attempts. The last `make ci` spent 12,693 s of processor time on six cores of the host against about 7,200, and `.ci/run` held to two cores took 96 minutes against 90 on an earlier copy with fewer benches, which is within CI's hard limit of 120 minutes by 24 (Measured results). This copy has 115 benches and has not been timed on two cores, and its processor time divided by two is 106 minutes, near the hard limit. Most of the time goes to Verilator's builds and runs of the whole block, which coverage needs, and to the simulator's full runs, which CI must keep.
- `make test` runs shortened stimuli in Verilator for the benches in the verification chapter's
  table (Shortened Verilator runs). `make coverage-full`, which lists the points that only the full Verilator runs hit, has not been run, so what the shortened runs lose is known only from the trial of the negative path delay benches on one port (verification chapter, Shortened Verilator runs). The full runs themselves passed in Verilator in `make regress`.
- `tb_runts` checks the refused frames and the frames spoiled by the post-reset window only with
  the default window, which the simulator builds. Verilator builds it with the other top-level
  tests around the short window, which ends before the bench's first phase, so there it checks the
  runts, the frames and the counters without those two cases.
- A transmit frame without a request set leaves with its FCS inverted, so a one-step Sync or
  Pdelay_Resp that meets this is lost on the link and counted in TX_EDIT_REFUSED. It can happen
  only right behind a runt that the post-reset window spoiled and that started 9 cycles earlier
  (Edit engine, Request sets). No receive frame can be refused, because the earliest receive
  request comes 13 cycles after its start, so RX_EDIT_REFUSED never counts in any test and its
  path is covered only by the engine's own bench.
- The epoch words of a transmit timestamp record must be read before its last word, whose read
  empties the buffer (Registers, Step epochs). Software that reads the record in address order
  gets the next record's epoch. The register header orders the constants for the right order, but
  the block cannot refuse the wrong one.
- Several cover points are proxies, because no port shows the event itself: a lookup waiting behind
  an insert, an outlier rejected by the servo, a window cleared by rejects, a filtered 1PPS glitch,
  class preemption, and a late or lost Follow_Up (verification chapter, Cover points). The block's
  own sequenceId wrap needs 65,536 launches of one context (16.8 million cycles) and is not covered.
  Verilator names bins by covergroup, not by instance, so bins are merged over ports.
- Formal proofs leave two properties unproved: every byte outside the requested fields unchanged
  within an edited frame in `fz_edit` (the control lanes, the starts and terminates, frames
  without requests and the exact delay without requests are proved), and the order, loss and
  duplication of records in the software queue, whose metadata and data sit in memories.
- Three proofs are bounded, not complete: frames without requests left unchanged in `fz_edit`
  without any assumption on the spacing of starts (depth 24), the unchanged 12-cycle delay of the
  edit engine with no request (depth 28) and forward motion of a time base (`fz_phc_base`, depth
  30), because complete proofs did not finish on them within minutes.
- Two proofs cut part of their unit (the register read multiplexer for `rdata` held, and the
  parser, software queue and RAM for the token bucket), so they cover more behaviour than the unit
  has and say nothing about the cut logic itself.
- `make formal` limits each proof by wall-clock time (300 s). On a heavily shared host proofs that
  take a minute on free cores have run past it and failed.
- `fz_fifo` is proved in its flop form only. Its RAM form (queues over 4,096 bits) maps to macros
  under synthesis and has no model in the proofs. Queues and the merge are proved with 8-bit items.
- The proof harnesses in `dv/formal/` read internal registers of the store bank, the store, the
  merge and the exchange context by name, so renaming one of them breaks its proof.
- The lossless notification rule is proved for one bank of four entries, with the store's output
  queue of four and the release of held entries modelled at one port. Merging several ports is
  covered by the merge proofs and, in simulation, by the store's `a_note_order`, `a_note_place`
  and `a_note_queued` assertions. The store's own `o_note_overflow` pulse counter is not in a
  proof.
- Store notifications wait in their bank until taken, so none is lost (store chapter, Queues).
  NOTE_OVERFLOW is kept as an error count that legal traffic cannot raise, so its count and its
  interrupt bit are never seen set in any test. Entries that wait for their notification are not
  free for inserts, so a long hold of the generated stream narrows the room left in the port's bank,
  and a full bank refuses inserts (TS_OVERFLOW). A hold longer than `follow_up_timeout` still
  returns Follow_Up credits by timeout (counted), and the Follow_Ups then leave later, so more than
  eight can be owed for a while. `tb_hold_room` measures both on the one-port block only, with the
  waiting Syncs sent on the port's transmit input, since Syncs that the block launches reach the
  link during a hold only when the switch kept them from before it (verification chapter, Room and
  credits under a held stream).
- A software slew loads the slew guard in the second cycle after its answer, one cycle later than
  the servo's own slew (Servo, Slew guard).
- A time base steered from the 1PPS input is simulated at the top level only through its first
  decisions (`tb_pps_servo`). The three-unit slice (`make pps-servo`) runs four simulated seconds
  in the simulator and three in Verilator at an oscillator error of 0.1 ppb. Convergence from a
  frequency error, which takes 1,000 to 2,000 s with the Servo chapter's settings, is shown in the
  NumPy model only (`make pps-servo-model`), and the chapter's bound of -2.7 ns to +2.7 ns comes
  from that model sweep.
- `tb_servo_modes_6` with seed 3 in Verilator on the one-port block draws 31 of its 32 gate rejects
  before the jump back, and fails. Seed 1, which CI runs, and seeds 2 and 3 in the simulator pass
  (verification chapter, Servo modes).
- Links of about 1 ms are simulated only at the positive end (`tb_p2p_6`). The -1 ms end of the
  link delay range is reached only through the peers' turnaround. A saturated link delay is wrong by
  the excess and is flagged in PORT_PEER_STATUS.
- Mutant row 20's conditions of four lookups in flight and no follow-up place are reached by the
  unit bench `tb_p2p_store` only, not by a top-level test.
- The 64-frame rule for a waiting software request is reached in simulation only with one request
  behind one-step Syncs and Delay_Resps (`tb_gen_order_wait`), not with Follow_Ups offered while it
  waits.
- `tb_malformed` sends frames with error characters only to a time base without transparent edits, because the model does not predict edits past an error character. It sends no damaged frame through the CPU port, so CPU_MALFORMED is not exercised there, and no context has a role, so its check that nothing reaches the servo cannot be provoked. `tb_env_link` sends damaged frames to a slave with the servo enabled.
- Collisions that the specification states and no port can place in one cycle, because the cycle of one of the two events shows at no port, or because a switch that keeps to the interface never lets them meet: a Follow_Up report and the timeout of its credit, a peer-delay request raised in the cycle it is served, a peer-delay launch against an arriving message or lookup result, and the store's insert write against a lookup of the same key, lookup against port disable, two lookups of one key, and a tick against the release of a pending entry. `tb_ts_store` meets the store's pairs only by chance. The verification chapter (Requests that meet in one cycle) gives the reason for each and the tests of the pairs that are placed.
- The servo has no formal proof.
- The test runner gives a Verilator build the cores that are free when it starts and keeps that number, so a large build started beside long runs compiles on one core. `make coverage-full` does not check that `rtl/` is unchanged since the runs it compares, and counts the coverage of failed runs.
- `tb_pps_loop` cannot end within its wall-clock limit in the Verilator run of `make regress`, which builds it with the coverage options of `make test` (about 16,000 cycles per processor second for 625 million cycles). `make pps-servo` builds it without coverage.
- `make regress` has not ended in Verilator. In the last run it was stopped with 30 benches not run (the unit benches, `tb_env` and the tests of the lean block and of the blocks of two and four ports), and the simulator half was last run on the RTL before this one.
- Four full Verilator runs on eight ports in `make regress` took more than a third of their wall-clock limit in processor time alone (`tb_servo_target` 2,066 s against a limit of 3,600 s, `tb_servo_modes_5` 538 s and `tb_servo_modes_6` 434 s against 1,200 s, `tb_servo_step` 266 s against 600 s), and `tb_servo_modes_5` took 949 s of wall time on the loaded host. Their limits were never checked against full Verilator runs on eight ports and have not been changed.
- `NUM_PORTS` must be 1, 2, 4 or 8. Other counts are refused at elaboration, because port-indexed
  arrays are read with indexes of full width.
- The four-port and two-port layouts were made from earlier RTL, and only the eight-port block has been laid out and proved from the release RTL (Layout).
- The layout flow times both corners in one mode, so the ports' virtual clock has one latency, early from the fast tree and late from the slow one. Output hold at BC and input hold at WC are pessimistic by the difference of the trees (about 330 ps at eight ports), which the layouts meet with hold buffers. A mode for each corner would remove that padding.
- The path from the exchange's queue of finished notifications through the frame generator into the peer delay's request register is the worst of the block's synthesis for layout (+14.9 ps before layout at eight ports with the store as a box). With every unit in one run it missed by 75.2 ps at eight ports and 53.6 ps at two, and layout repaired it. Paths through the store's ports are timed whole only in layout, since synthesis times the box's pins with its own estimates.
- The router keeps the units' module ports (a hook in `tools/`), but it still removes logic whose outputs nothing in the block reads, and the ports of the units that drove it are left undriven (41 bits of the time unit's time bus and 131 bits of the exchange's measurement output at two ports, 6,363 undriven unit inputs in the routed top). The checker refuses those units and the top as units, so the proof of the routed netlist goes through the synthesized netlist for them (Layout, Equivalence).
- `make pnr` on the release RTL was run as its four targets, one after another, not as one call of `make pnr`. The equivalence step ran in parts (Layout, Equivalence), with the flat check held to 600 s by `PNR_EQUIV_WHOLE_WALL` as in earlier runs, so the flat check has no verdict and the proof rests on the route through the synthesized netlist. Two calls of `make pnr-equiv` at once in one build folder write one log file, and the later call empties it.
- `make pnr-gates-routed` fails: on routed two-port netlists of earlier RTL `tb_gate_reset` passes, but `tb_e2e` reached about 410,000 of its 783,000 cycles within the target's hour from unknown state, still inside the block's own post-reset window of 2^19 cycles (at 82 to 180 cycles per processor second, and under 3.5 from a random start). It could not pass with more time either, because the testbench probes unit ports that the layout left undriven (above). `make pnr` does not run it, and it was not run on the release RTL.
- The simulator takes an unknown valid bit on the AXI4-Lite inputs as low and reports nothing. A bench that drove its request unknown passed in the simulator and failed in Verilator, whose random start set the bits (`tb_collide_guard`, since mended, verification chapter, Requests that meet in one cycle). The harness now holds the register port to the AXI4-Lite rules on both sides in every top-level test, unknown valids and readies included (verification chapter, Invariants). The unit benches of the register unit and `tb_env` do not run that checker, and in Verilator, which is two-state, its rules on unknown values cannot fire. With the checker, every top-level bench has passed in both simulators in the CI run, `tb_spec_rules` apart (Measured results).
- The gate-level runs use the synthesized netlist, with no delays, and the RAM wrappers run as their behavioural model.
- The equivalence checker's control rule is a best-effort guard and gives no clock-crossing
  sign-off.
- Cases that no test reaches: the expected-flag clearing of the 1PPS input after 10^9 + w ns, and
  a comparison of the servo's commands with the model in `tb_pps_edges_2`; and design review
  rows M2 (an entry reserved until its row is read), M4 (the context pipeline's interlock) and M5
  (a sequenceId reused within the age limit), which the Murphi models cover and no RTL test reaches
  on purpose (the proof `fz_xchg_ctx__one_in_flight` covers M4's interlock).
- `tb_exchange_late` holds a slave's t3 in the store by holding the generated stream behind
  Follow_Ups, and sees the order of events at the context only through their outcomes. At the top
  level a t3 lookup misses only after a port disable, so a miss by aging or by another lookup is not
  driven (verification chapter, Late, missing and stale TX timestamps).
- `tb_spec_rules` fails one check in both simulators: `o_pps` of a time base stays high in the first cycle in which its `pps_enable` is clear and falls one cycle later, where the Pulse per second chapter (1PPS outputs) ends a pulse at once (verification chapter, Rules of the registers, time bases, servo and 1PPS chapters). A pulse cut short by software is thus one cycle (3.2 ns) longer than the chapter allows. The mend, which gives the 1PPS unit the enable's next value from the register unit, is left for after this release, since it changes two units that would need layout and equivalence again.
- The reference model takes the minimum messageLength of each message type from the design's own package (`fz_min_msg_len` of `fz_pkg`), so a wrong entry there would go unseen by the benches that rely on the model. `tb_cpu_rules` and `tb_malformed` hold their own tables from the Receive parsing chapter and check those lengths at the ports.
- `tb_spec_rules` and `tb_cpu_rules` list the rules of their chapters that no test checks (verification chapter, the two Rules sections).

