# Fuzhou-PTP

Fuzhou-PTP is an eight-port IEEE 1588 version 2 timing block for 10 Gb/s Ethernet. It sits on the XGMII of each port between PCS and MAC, timestamps every event message in hardware, runs as a one-step or two-step clock or as an end-to-end or peer-to-peer transparent clock, answers Delay_Req and peer-delay requests, and steers four domain time bases with a fixed-point servo. It is written in SystemVerilog for ASAP7 at 312.5 MHz.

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

The specification is `doc/interface.rst` with its chapters in `doc/spec/`. The register map is `doc/spec/registers.rst` and the C header is `sw/fz_regs.h`. Every unit below is instantiated in `fz_top`.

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
| `fz_pps` | 1PPS outputs per time base, synchronized, filtered and windowed 1PPS and event inputs with the synchronizer's mean delay (4.8 ns) removed, servo measurements from the 1PPS input | own bench `tb_pps_reset` (resets from random state), `tb_pps`, `tb_pps_in`, `tb_pps_edges_*`, `tb_corner_pps`, `tb_pps_servo`; the slice bench `tb_pps_loop` (`make pps-servo`) |
| `fz_regs` | AXI4-Lite registers, shadowed time-base commands, counters, interrupts, software queues and transmit buffer, the full 64-bit step epoch of each time base (TB_EPOCH_LO and TB_EPOCH_HI) and in every timestamp record | own benches `tb_regs`, `tb_regs_lean`; `tb_swq`, `tb_epoch_bits`, `tb_env_reset`, top-level tests |
| `fz_cdc_fifo`, `fz_cdc_hold` | clock-domain crossings of the 25 Gb/s ports, not yet in the block: a FIFO with Gray-coded pointers that a reset of either domain empties on both sides through a flush handshake, and a held register passed whole by a toggle handshake | own benches `tb_cdc_fifo`, `tb_cdc_fifo_read_first`, `tb_cdc_hold`; two-clock proofs |
| `fz_wide_time` | the wide domain's copy of the time bus, sampled every 16 core cycles and advanced 2.56 ns a wide cycle with a 25-cycle residue, with its lead bus 12 cycles ahead, reloads and readiness, not yet in the block | own bench `tb_wide_time` |
| `fz_edit`, `fz_hdr_walk`, `fz_rx_parse` at 8 lanes | the lane count, 4 or 8, as a parameter, with lane-4 starts and three request sets at 8 lanes; at 4 lanes proved equal to release 1.0 | `tb_edit_wide` (a listed known issue); the walker at 8 lanes by no committed bench |

The exchange messages and the store with the exchange pipeline are model-checked in Murphi (`make model`, `doc/spec/protocol_models.rst`). Design review findings are in `doc/design_review.rst`, the test plan and its results in `doc/verification.rst`, and synthesis, layout, equivalence and the gate-level runs in `doc/implementation.rst`. UDP/IPv4 frames that the block builds carry transportSpecific 1, as Analysis of IEEE 1588v2 message encapsulation and contents, section 2.1, gives for that encapsulation.

## Builds

Every build is linted and elaborated.

| build | file list | what it is for | top-level tests |
|---|---|---|---|
| default | `rtl/fz.f` | eight ports, transparent clock, peer delay and IPv6 | every other top-level test |
| lean | `rtl/fz_lean.f` | `USE_TC`, `USE_P2P` and `USE_IPV6` all 0 (interface chapter, Builds without options) | eight (`tb_lean_*`) |
| reduced ports | `rtl/fz_ports1.f`, `rtl/fz_ports2.f`, `rtl/fz_ports4.f` | `NUM_PORTS` 1, 2 and 4 for reduced-size layout (interface chapter, Reduced port counts) | line rate and an end-to-end exchange (`tb_ports*`), and the benches that the test plan places on a smaller block |

## Build and test

The test command that CI runs is `make ci`, which `.ci/run` calls after it has installed the packages that the tests use:

```
make ci
```

`make ci` runs `make lint`, `make test`, `make elab`, `make coverage`, `make formal` and `make mutants-ci`, every step even after a failure, prints the wall and processor seconds of each step and their sums, and ends with the test step's line `N passed, M failed`. Synthesis and `make elab` need `FLOW_HOME` to point at an OpenROAD-flow-scripts installation with the ASAP7 platform. The tool that runs each step, and its version, is listed in `tools/README.rst`.

| target | what it does |
|---|---|
| `make lint`, `make lint-unit UNIT=fz_name` | Verilator `-Wall`, slang and the format check on every build, or on one module and the modules it instantiates |
| `make test` | unit and top-level benches from random initial state, each once in Verilator and in the simulator only where its file list has a line `// ci sims: verilator,simulator` (the servo target's full run, the reset benches, the benches that force their own register requests and those that carry the formal properties' assertions), the long ones shortened in Verilator (Verification, Runs in CI and in make regress); `TESTS=`, `SIMS=` and `SEEDS=` select, and `PLAN=1` lists the runs |
| `make regress` | every bench with its whole stimulus on its own block in both simulators, the long ones included (not in CI) |
| `make coverage`, `make coverage-full` | merges the Verilator coverage that `make test` left and fails below 90 % of the line or branch points of `rtl/` or on an unhit cover point not listed as a known issue, or runs in full what `make test` shortens and lists the points that only one of the two sets hits (not in CI) |
| `make servo-target`, `make pps-servo`, `make pps-servo-model` | the servo target test alone in the simulator (6.7 million cycles), the time unit, 1PPS unit and servo steered from an ideal 1PPS source (four simulated seconds in the simulator, three in Verilator, not in `make test`), and the 1PPS loop in the NumPy model over a sweep of oscillator errors |
| `make elab` | synthesis lint of every build: no latch, loop, undriven or multiply driven net |
| `make formal` | every SymbiYosys proof in `dv/formal/`, one verdict line per property; `FORMAL_JOBS=`, `FORMAL_TIMEOUT=`, `FORMAL_ONLY=` |
| `make synth`, `make synth-units` | synthesis at 312.5 MHz at the ASAP7 slow corner, of the whole design or of each unit alone |
| `make pnr`, `make pnr-gates-routed` | `make pnr-synth`, `make pnr-layout`, `make pnr-equiv` and `make pnr-gates`: the block laid out at both ASAP7 corners, the routed netlist proved equal to the source and the gate-level tests, with `PNR_BUILD=` selecting the build, or the gate-level tests on the routed netlist (neither in CI) |
| `make model` | the Murphi models in `dv/model/murphi/` |
| `make mutants`, `make mutants-ci` | the deliberate test bugs of `dv/mutants/mutants.tsv` against their tests, all rows or those of `CI_MUTANT_UNITS` |
| `make pcap-check PCAPS=...` | decodes captures with checksum and FCS checking, fails on any flagged frame |

## Release

This is release 1.0 with two mends to its RTL: a 1PPS pulse cut short by software ends in the first cycle of the cleared enable, and each timestamp record ends at its highest address, so a read in address order takes it whole (Registers, Timestamp records). The first parts of the 25 Gb/s ports followed: their specification, the crossing units and the wide time copy with their benches and proofs, and the edit engine and header walker with their lane count, proved unchanged at 4 lanes. The 25 Gb/s ports are not yet in the block (Known issues). Since then every assertion holds after a reset of one edge from any state (Verification, Assertions and short resets), and the delay from the 1PPS and event pins to their synchronizer is bounded and reported (Pulse per second, Timestamps). The present RTL went through `make synth` and one call of `make pnr` at eight ports: synthesis, layout meeting setup and hold at WC and BC with every net routed and no DRC violation, the routed netlist proved equal to the source, and the gate-level runs (`doc/implementation.rst`). Three benches now hold the servo's measurement handshake (Verification, Mutants). CI passes every check and misses its processor-time target, and in its last run, on a host that ran slower, also its 60 minutes on two cores.

## Measured results

Each figure was measured with seed 1, from random initial state, by the make target given. The test, coverage, formal, mutant and CI rows come from one `.ci/run` held to two cores on a clean clone of the final RTL, where each bench runs once in Verilator and the simulator runs only the benches that need it (Verification, Runs in CI and in make regress). The synthesis, layout, equivalence and gate-level rows come from `make synth` and one call of `make pnr PNR_BUILD=fz` on the present RTL, whose later commits change only assertion code that synthesis does not read (Implementation).

| target | requirement | measured | make target |
|---|---|---|---|
| shim latency and gaps | exactly 12 cycles, gaps unchanged, back-to-back minimum frames | 4,800 frames on all ports both ways, every one 12 cycles, 4,784 gaps unchanged (Verilator) | `make test TESTS=tb_line_rate` |
| Delay_Req burst | 32 per port on 8 ports, each response within 20 us | 256 of 256 answered, worst 3,109 cycles (9.95 us) (Verilator) | `make test TESTS=tb_burst` |
| Follow_Up latency | last beat within 312 cycles (1 us) of the Sync's egress | worst 108 cycles over 32 two-step master contexts (simulator) | `make test TESTS=tb_follow_up` |
| Follow_Up latency with peer responders | as above, for Follow_Up and Pdelay_Resp_Follow_Up | worst 141 cycles (Follow_Up) and 155 cycles (Pdelay_Resp_Follow_Up), two-step responders on all ports (Verilator) | `make test TESTS=tb_follow_up_peer` |
| many slaves | every Delay_Req answered within 20 us | 32 slaves behind one port with equal sequenceIds, each answered once, worst 92 cycles (Verilator) | `make test TESTS=tb_slaves` |
| servo | within +-16 ns on at least 99 % of exchanges 513 to 1,512 | 1,000 of 1,000 within +-16 ns, 99th percentile 5.75 ns, worst 6.00 ns, commands equal to the NumPy model (simulator, full run in CI) | `make servo-target` |
| 1PPS-steered time base, RTL | within -2.7 ns to +2.7 ns once settled (Servo, 1PPS source) | three-unit slice, 4 simulated seconds at 0.1 ppb, 38 checks, +1.29 ns to +1.49 ns at the edges | `make pps-servo` |
| 1PPS-steered time base, model | as above | -2.62 ns to +2.51 ns over the sweep of oscillator errors | `make pps-servo-model` |
| synthesis, whole default design | no negative slack at 312.5 MHz | +11.3 ps, no failing endpoint, 987,139 cells, on the present RTL (Implementation, Synthesis) | `make synth` |
| every test, as CI runs it | self-checking tests pass | 146 of 148 runs pass (127 benches in Verilator, 21 of them also in the simulator); `tb_edit_wide` fails in both as a listed known issue | `make test` |
| coverage | 90 % of line and of branch points of `rtl/`, every cover point hit | 98.0 % of 1,146 line points, 97.6 % of 1,502 branch points, 9 points excluded for 2 reasons, 321 of 321 cover points | `make coverage` |
| formal proofs | each property proved, or bounded with its depth stated | 32 proved, 8 bounded (depths 24 and 28 for the edit engine at 4 and at 8 lanes, 30 for a time base, 40 for the crossing FIFO), none failed, 1,089 s of processor time | `make formal` |
| mutants | 30 or more drawn rows killed, at most two waived | 43 of 44 killed (rows 1 to 43 drawn, row 44 a reported fault), row 22 waived as proved equivalent, 935 s of processor time | `make mutants-ci` |
| CI processor time | `make ci` at most about 5,000 processor seconds | missed: 10,384 s on two cores of the host, 5,488 s of wall time (lint 74, test 8,276, elab 6, coverage 5, formal 1,089, mutants 935), on a host that ran the unchanged default-block build and the same proofs at 1.4 and 1.9 times the processor time of the previous run, which took 6,413 s (Verification, CI run of the current RTL) | `taskset -c 0,1 .ci/run` |
| CI on two cores | `.ci/run` within 60 minutes on two cores | missed: 91 min 33 s of wall time for `.ci/run` on a clean clone of the current RTL and tests with an empty home folder, every step passed, `make ci` 5,488 s of wall time; the previous commit took 56 min 28 s on the same cores when the host ran faster (Verification, CI run of the current RTL) | `taskset -c 0,1 .ci/run` |
| every bench in full in both simulators | passes | met: 240 of 242 runs pass (121 benches in both simulators with their whole stimulus, `tb_pps_loop` included), and `tb_edit_wide` fails in both as a listed known issue, in 2,381 s of wall time on six cores, on the RTL before the short-reset benches and the assertions' sampled reset, not run since (Verification, make regress) | `make regress` |
| layout of the whole block | every net routed, no DRC violation, no negative slack at WC and BC | met at eight ports: setup +36.0 ps (WC) and +67.9 ps (BC), both on the 1PPS and event inputs' bound, hold +24.5 ps (WC) and +8.2 ps (BC), 1,162,695 cells, 0 DRC violations, 0 unrouted nets (Implementation, Layout) | `make pnr PNR_BUILD=fz` |
| 1PPS and event inputs to their synchronizer | at most 100 ps from pin to first flop (layout constraints) | met: 42.5 ps to 46.6 ps at WC and 23.6 ps to 26.0 ps at BC (Implementation, Layout) | `make pnr PNR_BUILD=fz` |
| equivalence of the routed netlist | proved equal to the source | met through the synthesized netlist, every link with exit 0; the flat check has no verdict within its 9 GB (Implementation, Equivalence) | `make pnr PNR_BUILD=fz` |
| gate level, synthesized netlist | `tb_gate_reset` and `tb_e2e` pass on the one-port netlist | both pass: `tb_gate_reset` with 21 control outputs known in each of 2,000 cycles, `tb_e2e` in full with 172 checks (Implementation, Gate level) | `make pnr PNR_BUILD=fz` |
| gate level, routed netlist | the same two tests pass on the routed netlist | not met on routed two-port netlists of earlier RTL, not run since | `make pnr-gates-routed` |

## Known issues

Each line gives the issue, its reason and the section that holds the details. `dv/known_issues.txt` holds the failing benches and unhit cover points in the form that `make test` and `make coverage` read.

- `make ci` spends 10,384 processor seconds against about 5,000, and `.ci/run` took 91 min 33 s on two cores against 60 minutes, in a run on a host that ran unchanged builds and proofs 1.4 to 1.9 times slower than the previous run (6,413 s and 56 min 28 s), because Verilator's builds and runs of the whole block, which coverage needs, take most of it (Measured results).
- What the shortened Verilator runs lose in coverage is not known, because `make coverage-full` has not been run (Verification, Shortened Verilator runs).
- `tb_runts` checks refused and drain-spoiled frames only in the simulator, because Verilator builds it with the short drain window (Verification, Post-reset drain window).
- A one-step Sync or Pdelay_Resp 9 cycles behind a drain-spoiled runt is refused a request set and lost on the link, because both sets are held (Edit engine, Request sets).
- RX_EDIT_REFUSED never counts in a top-level test, because no receive frame can be refused, so its path is covered only by `tb_edit` (Receive shim, Request timing).
- ID still reads version 1.0 although the timestamp records have moved, because the version changes with the release that brings the 25 Gb/s ports, so software cannot yet tell the two layouts apart (Registers, Layout changes).
- The crossing FIFO's reset rules are proved only to depth 40, because the complete proofs of its flush handshake did not end within 900 s, so a series of resets is checked only in simulation (Verification, Crossing units).
- The flush id of `fz_cdc_fifo` and its echo are not reset, so a four-state simulation that starts them unknown never ends the first flush, and a gate-level run of a block with wide ports from unknown state would need them reset (Wide clock domain, FIFO).
- The crossing units, the wide time copy and the 8-lane shim parts are not yet instantiated in `fz_top`, so the 25 Gb/s ports are specified but not yet built into the block (interface chapter, Wide ports).
- `tb_edit_wide` fails in both simulators, because the 8-lane engine's layout-deadline assertion is stricter than Request deadlines and a one-word lane-4 frame behind a shared word holds no set (Verification, Edit engine and header walker at 8 lanes).
- A bench listed in `dv/known_issues.txt` is reported as a known issue whatever ends its run, a failed build, a time-out or a check other than the listed one included, because `make test` does not match the failure against the listed reason, so a new fault in `tb_edit_wide` would not fail CI (Verification, Running).
- A fault of an assertion at the edge that releases a reset of one edge shows only in the simulator, because Verilator judges such a property as if its disable condition were sampled (Verification, Assertions and short resets).
- Two assertions restate the logic beside them and cannot fail (`a_crossing_forward` of `fz_pps`, `a_done_or_dropped` of `fz_phc`), because each checks a signal against the expression that drives it.
- The clock's arrival at the 1PPS synchronizer against its arrival at the time unit's registers is not reported by the layout, so `pps_in_delay` can include only the pin's data delay that the layout gives (Pulse per second, Timestamps).
- Several cover points are proxies, because no port shows the event itself (Verification, Bins that no port shows directly).
- The block's own sequenceId wrap is not covered, because it needs 65,536 launches of one context, 16.8 million cycles (Verification, Bins that no port shows directly).
- Covergroup bins are merged over ports, because Verilator names bins by covergroup and not by instance (Verification, Coverage).
- Two properties have no proof, because the edit engine's bytes outside the requested fields need a model of frame offsets and the software queue keeps its records in memories (Verification, Limits of the proofs).
- Eight proofs are bounded (depths 24 and 28 for the edit engine at 4 and at 8 lanes, 30 for a time base, 40 for the crossing FIFO), because complete proofs did not finish within minutes (Verification, Formal proofs).
- Two proofs cut part of their unit, so they say nothing about the cut logic (Verification, Cut points and lemmas).
- Proofs can fail on a heavily shared host, because `make formal` limits each by wall-clock time, 300 s (Verification, Results of the proofs).
- `fz_fifo` is proved in its flop form only and queues with 8-bit items, because the RAM form maps to macros with no model in the proofs (Verification, Limits of the proofs).
- Renaming an internal register that a proof harness reads breaks that proof, because the harnesses reach those registers by name (Verification, Limits of the proofs).
- The lossless notification rule is proved for one bank of four entries, and the merge of ports and the store's `o_note_overflow` counter are checked in simulation only, because the proofs run at reduced sizes (Verification, Limits of the proofs).
- NOTE_OVERFLOW and its interrupt bit are never seen set, because legal traffic cannot raise them (Timestamp store, Queues).
- A long hold of the generated stream narrows the room in a port's bank until a full bank refuses inserts, because waiting entries are not free (Timestamp store, Queues).
- Room and credits under a held stream are measured on the one-port block only, because launched Syncs reach the link during a hold only if the switch kept them (Verification, Room and credits under a held stream).
- A software slew loads the slew guard one cycle later than the servo's own slew, because its sum is formed in two 32-bit pieces (Servo, Slew guard).
- A 1PPS-steered time base is simulated at the top level only through its first decisions, because one second is 312.5 million cycles (Verification, A time base steered from the 1PPS input).
- `tb_servo_modes_6` with seed 3 fails in Verilator on the one-port block, because its check does not count a gate reject just before the jump (Verification, Servo modes).
- Links of about 1 ms are simulated only at the positive end, because a link cannot have a negative delay (Verification, Peer delay tests).
- A link delay beyond ±1 ms is presented saturated, wrong by the excess and flagged in PORT_PEER_STATUS, because the result is limited to that range (Peer delay, Link delay).
- Mutant row 20 is killed only by the unit bench `tb_p2p_store`, because no top-level traffic reaches its conditions (Verification, Mutants).
- A fault that lets the servo take a 1PPS measurement in the cycle that serves a holdover request, and so lose it, passes every bench, because no bench has a 1PPS measurement valid in that cycle (Verification, Mutants).
- The 64-frame rule for a waiting software request is reached only behind one-step Syncs and Delay_Resps, because `tb_gen_order_wait` offers no Follow_Ups (Verification, Generator order, simultaneous inserts and epoch bits).
- `tb_malformed` sends error characters only to a time base without transparent edits and no damaged frame through the CPU port, because the model does not predict edits past an error character (Verification, Test plan).
- At 4 lanes a control character in lanes 1 to 3 of a start word does not end the frame, because the walker looks for a frame's end only from the word after its start, so such a frame is walked, counted and timestamped like any other (Receive parsing, Framing).
- The header walker and the receive parse checks at 8 lanes are run by no committed bench, because the 8-lane benches are not yet written, and no shim instantiates them at 8 lanes yet (Receive parsing, Header walker).
- Seven pairs of requests that the specification orders in one cycle are placed by no test, because one of the two events shows at no port (Verification, Requests that meet in one cycle).
- The servo has no formal proof, because none has been written, and it is held to the NumPy model in simulation only (Verification, Targets and the servo model).
- `make coverage-full` counts the coverage of failed runs and does not check that `rtl/` is unchanged since the runs it compares, so its list can mix failed or stale runs (Verification, Shortened Verilator runs).
- `NUM_PORTS` must be 1, 2, 4 or 8, because port-indexed arrays are read with indexes of full width (interface chapter, Parameters).
- Only the eight-port block has been laid out from the current RTL of the timed path, because the four-port and two-port layouts predate it (Implementation, Layout).
- Output hold at BC and input hold at WC are pessimistic by about 330 ps, because the flow times both corners in one mode (Implementation, Layout).
- Paths through the timestamp store's ports are timed whole only in layout, because synthesis times the boxed store with its own estimates (Implementation, Synthesis).
- The proof of the routed netlist goes through the synthesized netlist for five units and the top, because the router leaves unit ports undriven where nothing reads their outputs (Implementation, Equivalence).
- The flat equivalence check of the routed netlist has no verdict, because it is held to 600 s and 9 GB, so the proof rests on the chain through the synthesized netlist (Implementation, Equivalence).
- Two calls of `make pnr-equiv` at once in one build folder share one log file, and the later call empties it (Implementation, Equivalence).
- `make pnr-gates-routed` fails, because `tb_e2e` does not leave the post-reset window within the hour and probes unit ports that the layout left undriven (Implementation, Gate level).
- The gate-level runs use the synthesized netlist with no delays and the RAM wrappers' behavioural model, because the macros have no simulation model (Implementation, Gate level).
- The equivalence checker's control rule gives no clock-crossing sign-off, because it is a best-effort guard (Implementation, Equivalence).
- Unknown AXI4-Lite valids are checked only in the simulator's top-level tests, because Verilator is two-state and the unit benches of the register unit and `tb_env` do not run the checker (Verification, Invariants).
- The 1PPS input's expected-flag clearing after 10^9 + w ns and the servo's commands in `tb_pps_edges_2` are not checked, because no run reaches the first and the bench does not compare the second (Verification, Pulse per second).
- Design review rows M2, M4 and M5 are reached by the Murphi models only, because no RTL test drives those hazards on purpose, though the proof `fz_xchg_ctx__one_in_flight` covers M4's interlock (Design review, Protocol models).
- `tb_exchange_late` sees the order of events at the context only through their outcomes and misses a t3 only after a port disable, because neither shows at a port (Verification, Late, missing and stale TX timestamps).
- A wrong minimum messageLength in `fz_pkg` would go unseen by the benches that use the reference model, because the model takes those lengths from the design's package (Verification, Reference model).
- Some rules of the specification have no check, because no bench reaches or observes them (Verification, the two Rules sections of the test plan).
