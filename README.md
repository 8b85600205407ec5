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
| `fz_rx_shim` | 12-cycle RX shim: header walker (untagged, one or two tags; Ethernet, UDP/IPv4, UDP/IPv6), every parse check with a counter per drop reason, RX timestamps, transparent edit with the ingress link delay on P2P time bases | `tb_line_rate`, `tb_drops`, `tb_tc`, `tb_reset`, `tb_p2p_4`, `tb_review_*` |
| `fz_edit` | edit engine of both shims in three registered steps (decode, difference, apply): field overwrite, 64-bit correction add, incremental UDP checksum, zeroed IPv4 checksum, IPv6 trailer, FCS update by CRC difference, FCS spoil; two request sets held per frame, so a request never reaches another frame, and a frame that finds neither free is left unedited with its FCS spoiled and counted (TX_EDIT_REFUSED, RX_EDIT_REFUSED) | own bench `tb_edit` (with runt bursts), `tb_runts`, top-level tests |
| `fz_tx_shim` | 12-cycle TX shim: egress capture, one-step Sync and Pdelay_Resp edits, transparent edit, store inserts, drain window | `tb_tc`, `tb_master`, `tb_follow_up`, `tb_drain`, `tb_review_*` |
| `fz_ts_store` | one bank of 64 entries per port, full-key compare in flops with one comparator per bank shared by inserts and lookups, data in the RAM wrapper, duplicate, overflow, aging, flush, notifications, occupancy per bank (STORE_OCCUPANCY) | own benches `tb_ts_store`, `tb_ts_store_ports1`, `tb_ts_store_ports4`; `tb_burst`, `tb_corner_overflow`, `tb_overflow_same_cycle`, `tb_note_overflow`, `tb_note_load`, `tb_note_load_2`, `tb_note_load_3`, `tb_review_3` |
| `fz_msg_rx` | trapped-frame parser at 64 bits, timestamp lookup, correctionField restore, classification, untouched software copy of timed messages that carry TLVs, rate-limited software queue | `tb_swq`, `tb_swq_tlv`, `tb_e2e`, `tb_master` |
| `fz_msg_gen` | Sync, Follow_Up, Delay_Req, Delay_Resp and peer-delay frames from per-port templates, IPv4 header and IPv6 UDP checksums, strict-priority classes, abort beat | `tb_burst`, `tb_follow_up`, `tb_follow_up_peer`, `tb_swtx`, `tb_swtx_order`, `tb_gen_order`, `tb_gen_order_wait`, `tb_master` |
| `fz_xchg` | 32 contexts in a RAM with a same-context interlock, Sync launch slots and Follow_Up credits, stateless Delay_Resp responder, slave matching across wrap, exact meanPathDelay and offset, epoch-checked pairing, counts of Syncs and Delay_Reqs without a timestamp | own bench `tb_xchg_ctx`; `tb_e2e`, `tb_wrap`, `tb_slaves`, `tb_corner_*`, `tb_review_4`, `tb_review_5` |
| `fz_servo` | shared datapath: epoch check, outlier gate, sub-window minima, step, slew and PI filter, slew at the first decision after a window clear with a slew guard, holdover | `tb_servo_target`, `tb_servo_step`, `tb_servo_modes_*`, `tb_servo_sw_slew`, `tb_corner_negative*` against the NumPy model |
| `fz_p2p` | peer-delay requester on the continuous count with a counter per discard reason, link delay to +-1 ms with saturation, readable link delay; one-step or two-step responder | own benches `tb_p2p`, `tb_p2p_store`; `tb_p2p_1` to `tb_p2p_6`, `tb_peer`, `tb_follow_up_peer` |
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
| `make pnr` | the whole block synthesized with its units kept as modules, placed and routed as one block at both ASAP7 corners, the routed netlist proved equal to the source unit by unit, then the gate-level runs; `PNR_BUILD=fz_ports4` or `fz_ports2` lays out a reduced build, table in `build/pnr/<build>/summary.txt` (not in CI) |
| `make pnr-gates` | `tb_gate_reset` and `tb_e2e` on the synthesized one-port block, built with the testbench's short post-reset drain window |
| `make model` | the Murphi models in `dv/model/murphi/` |
| `make mutants` | the mutants of `dv/mutants/mutants.tsv` (deliberate test bugs) against their tests; `MUTANT_UNIT=` selects units |
| `make mutants-ci` | the mutant rows of the units listed in `CI_MUTANT_UNITS` (`dv/tests.mk`), as CI runs them |
| `make pcap-check PCAPS=...` | decodes captures with checksum and FCS checking, as every top-level test does (`scripts/check_pcap.py`), fails on any flagged frame |

Synthesis and `make elab` need `FLOW_HOME` to point at an OpenROAD-flow-scripts installation with
the ASAP7 platform. The tools that run each step and their versions are listed in `tools/`.

## Measured results

Each figure was measured on seed 1, starting from random state, by the make target given. Test
figures come from the simulator named in `tools/` unless the row says otherwise, and synthesis
figures are pre-layout, at the ASAP7 slow corner.

| target | requirement | measured | make target |
|---|---|---|---|
| shim latency and gaps | exactly 12 cycles, gaps unchanged, back-to-back minimum frames | 4,800 frames on all ports both ways, every one 12 cycles, no gap changed | `make test TESTS=tb_line_rate` |
| Delay_Req burst | 32 per port on 8 ports, each response within 20 us | 256 of 256 answered, worst 3,109 cycles (9.95 us), also on seed 2 | `make test TESTS=tb_burst` |
| Follow_Up latency | last beat within 312 cycles (1 us) of the Sync's egress | worst 108 cycles over 32 two-step master contexts | `make test TESTS=tb_follow_up` |
| Follow_Up latency with peer responders | as above, for Follow_Up and Pdelay_Resp_Follow_Up | worst 111 cycles (Follow_Up) and 173 cycles (Pdelay_Resp_Follow_Up) with two-step peer responders on all eight ports (126 and 154 cycles in Verilator) | `make test TESTS=tb_follow_up_peer` |
| many slaves | every Delay_Req answered within 20 us | 32 slaves behind one port with equal sequenceIds, each answered once, worst 92 cycles | `make test TESTS=tb_slaves` |
| servo | within +-16 ns on at least 99 % of exchanges 513 to 1,512 | 1,000 of 1,000 within +-16 ns, 99th percentile 5.75 ns, worst 6.00 ns, commands equal to the NumPy model (in Verilator, with its own start state: 1,000 of 1,000, 9.52 ns, 10.17 ns) | `make servo-target` |
| synthesis, 312.5 MHz, whole default design | no negative slack | 920,974 cells, 229,580 registers, 153,993 um2, worst slack +169.9 ps, no failing endpoint, on the RTL before notifications were held in the bank (not rerun since) | `make synth` |
| 1PPS-steered time base | within the servo chapter's bound once settled (-1.1 ns to +4.3 ns) | three-unit slice, 4 simulated seconds at 0.1 ppb, every measurement and command equal to the NumPy model, time error 0.1 to 0.3 ns at the settled edges | `make pps-servo` (simulator) |
| every test in both simulators | self-checking tests pass | 210 of 210 runs pass (105 benches, each in Verilator and the simulator), none listed as a known issue | `make test` |
| every bench in full in both simulators | self-checking tests pass | not met: 137 passed, 77 failed; all 107 benches passed in the simulator, and in Verilator 30 passed, 76 were not run because the shared build of the default block was stopped unfinished, and `tb_pps_loop` reached its wall-clock limit (verification chapter, Running) | `make regress` |
| coverage | 90 % of line points and 90 % of branch points of `rtl/`, every exclusion with its reason, every cover point of the test plan hit | 1,008 of 1,025 line points (98.3 %) and 1,234 of 1,268 branch points (97.3 %) over the 105 Verilator runs of the CI run below, 9 points excluded for 2 reasons; 321 of 324 cover points hit, the other three being the NOTE_OVERFLOW interrupt bins, since removed because no stimulus reaches them (the gate itself failed in that run, see below) | `make coverage` |
| formal proofs | each property proved, or bounded with its depth stated | 26 proved, 3 bounded (depths 28, 30 and 40), none failed, 481 s of processor time | `make formal` |
| CI time | about half an hour on eight cores, about 7,200 processor seconds | missed: 4,382 s (73 minutes) of wall time and 30,764 s of processor time on eight cores, of which `make test` took 4,052 s and 29,439 s | `.ci/run` |

Per unit, each synthesized alone with the same script and constraints, and a fifth of the clock
period as input and output delay on the unit's own ports (`make synth-units`):

| unit | module | copies | cells | registers | area (um²) | worst slack (ps) |
|---|---|---:|---:|---:|---:|---:|
| timestamp store | `fz_ts_store` | 1 | 379,802 | 83,246 | 65,915.3 | 963.5 |
| TX shim | `fz_tx_shim` | 8 | 17,012 | 4,586 | 2,683.0 | 474.3 |
| RX shim | `fz_rx_shim` | 8 | 14,524 | 4,222 | 2,318.5 | 200.6 |
| registers | `fz_regs` | 1 | 104,420 | 24,140 | 14,165.6 | 465.0 |
| frame generator | `fz_msg_gen` | 1 | 53,488 | 13,029 | 7,946.7 | 714.2 |
| peer delay | `fz_p2p` | 1 | 46,543 | 12,547 | 6,957.7 | 121.0 |
| trapped-frame path | `fz_msg_rx` | 1 | 38,589 | 10,797 | 10,047.5 | 465.3 |
| time bases | `fz_phc` | 1 | 32,049 | 12,231 | 5,230.2 | 111.3 |
| exchange | `fz_xchg` | 1 | 32,105 | 10,120 | 7,476.6 | 392.4 |
| servo | `fz_servo` | 1 | 23,399 | 4,755 | 3,362.7 | 312.1 |
| 1PPS | `fz_pps` | 1 | 22,977 | 8,678 | 3,838.7 | 367.8 |
| every copy of every unit | | | 985,660 | 250,007 | 164,952.9 | |

The store's two full-key comparators per bank became one shared by inserts and lookups, which took
the store alone from 386,887 to 326,857 cells (`make synth TOP=fz_ts_store`, measured before the
step epoch grew to 64 bits, which the table above includes). The store's occupancy count (a
registered population count per bank) added 1,431 cells. The rows of the store, the time unit and
the servo were measured again after notifications came to be held in the bank and software slews
came to load the slew guard (`make synth-units SYNTH_UNITS="fz_ts_store fz_phc fz_servo"`); the
held notifications added 41,280 cells to the store, and the total row adds these three rows to the
earlier figures of the others. The time unit missed by 37.8 ps alone under the unit constraints above, on the path from the slew bound input through the compare with the pending slew to the pending amount's high word. That word now takes the same decrement on both sides of the compare, which leaves the slew bound off its path and the unit's port timing unchanged. Measured after that change alone, the unit met the clock with 346.8 ps to spare (`make synth-units SYNTH_UNITS=fz_phc`), and with the software slew answer alone with 111.3 ps (the row above); the two changes together were not synthesized alone. Both synthesis
figures were measured on the RTL before the store status read's one-port index mask, the last RTL
change, which adds no logic at eight ports.

With the units kept as modules (`make pnr-synth`), synthesis shared one adder between the servo's
gate difference of the slave-to-master term and its offset estimate, which both subtract the
slave-to-master window minimum, and chose the other operand by the stage register. That path, from
the stage register to bit 48 of the difference, missed the clock by 205.6 ps at eight ports and by
218.0 ps at two (`make pnr-synth PNR_BUILD=fz_ports2`). The gate differences now load in every
cycle, since only the gate decision reads them, so the adder can no longer be shared and every
result of the servo is unchanged. The two-port run then listed no failing endpoint in the servo,
and its worst slack, -53.7 ps, is a path that was already there and did not change. It runs from
the exchange's queue of finished notifications through the frame generator into the peer delay's
request register. At eight ports 144 endpoints fail on that path, by up to 75.2 ps. The eight-port
run has not been repeated since the change, and the figures at eight ports come from before it.
The servo alone now meets the clock with 312.1 ps to spare (the row above), against 150.7 ps
before.

`make elab` passes on all five builds with no warning. `make lint` passes on all five builds with the format check.

The mutant table `dv/mutants/mutants.tsv` (deliberate test bugs) holds 30 rows drawn by
`scripts/mutants.py`. Every unit is now in `CI_MUTANT_UNITS`, and `make mutants-ci` killed 29 of
the 30 rows. Row 22 survives and is waived, because it is proved equivalent. Row 15 is killed by
`tb_swq`, which reads the rate-drop counters, and row 20 (the peer-delay unit's store lookups) by
the unit bench `tb_p2p_store`, which drives the store traffic that no top-level test reaches.

The last full `.ci/run` (clean clone, empty home folder, eight-core host, seed 1) took 4,382 s of
wall time and 30,764 s of processor time. Lint (101 s), 210 of 210 test runs (4,052 s of wall time;
20,281 s of processor time in Verilator runs, 5,163 s in Verilator builds and 3,976 s in simulator
runs), elab on the five builds (3 s), `make formal` (109 s) and the 30 mutant rows (100 s, 29 killed
and row 22 waived) passed. `make coverage` failed, because one row of `dv/coverage_exclusions.tsv`
named a line of the servo that had moved, and the gate would then have failed on the three
NOTE_OVERFLOW interrupt bins. The row was corrected and the bins removed (verification chapter,
Cover points), and `make coverage` over the same coverage files with the corrected row gave the
figures above. After that run the generator's software transmit buffers took write enables that are
low in reset, and mutant row 16 followed its moved line (`make mutants MUTANT_UNIT=fz_msg_gen`,
both rows killed; `tb_swtx`, `tb_swtx_order`, `tb_lean_master` and `tb_ports1_e2e` passed in the
simulator). `make ci` was not run on two cores.

## Layout

`make pnr` takes each unit of `syn/units.tsv` alone through synthesis and the stock
OpenROAD-flow-scripts flow on ASAP7 at 312.5 MHz, with the slow corner (WC) for optimization and
both corners (WC and BC) for the figures. The settings are in `syn/config.mk` and the constraints in
`syn/layout.sdc`. `syn/layout_report.tcl` runs after the flow's final report and writes the cells,
area, utilization, the worst setup and hold slack at each corner and the unrouted nets, and
`scripts/pnr_report.py` reads these with the router's DRC report and the equivalence result into
`build/pnr/summary.txt`. The routed netlist of every unit is proved equal to its source at the same
parameters, and a non-equivalent or undecided result fails `make pnr`. The tools of each step are
named in `tools/`.

The default design holds 920,974 cells, and a layout run here takes about 40,000, so the units are
laid out one at a time. A unit past 40,000 cells is laid out at a smaller size that its parameters
give:

| unit | module | laid out at | cells at that size | why |
|---|---|---|---:|---|
| RX shim | `fz_rx_shim` | as in the design | 14,524 | |
| TX shim | `fz_tx_shim` | as in the design | 17,012 | |
| servo | `fz_servo` | as in the design | 20,324 | |
| 1PPS | `fz_pps` | as in the design | 22,977 | |
| time bases | `fz_phc` | as in the design | 31,292 | |
| exchange | `fz_xchg` | as in the design | 32,105 | |
| trapped-frame path | `fz_msg_rx` | as in the design | 38,589 | |
| peer delay | `fz_p2p` | `NUM_PORTS` 4 | 29,371 | 46,543 cells at eight ports |
| frame generator | `fz_msg_gen` | `NUM_PORTS` 1, `USE_IPV6` 0 | 41,532 | 53,488 cells at eight ports, and again at four, since little of it scales with the ports. This is the smallest size its parameters give, still 4 % past the limit |
| registers | `fz_regs` | `NUM_PORTS` 1 | 39,746 | 104,420 cells at eight ports and 49,333 at two |
| timestamp store | `fz_ts_store` | `NUM_PORTS` 1, `TS_DEPTH` 32 | 33,838 | 338,522 cells at eight ports and 49,856 at one port with 64 entries per bank |

The cell counts are those of the synthesis that `make pnr` runs before the layout (slow corner,
no layout). The configuration bus reaches every unit whole (14,613 bits), so every unit has about
16,000 pins, most of which have no load. The die is sized by the pins, one 48 nm track apart on its
four edges with a quarter spare and 20 µm for the corners (259 µm square for the RX shim), which
leaves the cells at about 5 % of the core. That utilization says nothing of the density that the
units would have in the whole design.

The layout constraints time every input and output against the clock, with a maximum delay of
640 ps (a fifth of the period) on every input and output, a minimum of 0 on every output and a
minimum of 250 ps on every input. The inputs come from registers of neighbouring units on the same
clock tree, so they cannot change before that tree's insertion delay (about 220 ps at the slow
corner in these layouts) plus a clock-to-output delay. With a minimum of 0, hold repair on the RX
shim ran out of its buffer limit after 4,494 buffers and left -246 ps at the slow corner. The reset
is buffered at placement, so the layout constraints time it as data. Synthesis before the layout
uses `syn/fz_top.sdc`, where it is not timed. The only exception in the layout constraints is a
false path from `i_pps` and `i_event`, which enter the 1PPS unit through a two-flop synchronizer.

Results of `make pnr PNR_UNITS=...` (every unit run separately, the table from
`scripts/pnr_report.py`; slack in ps):

| unit | cells | area (µm²) | utilization | setup WC | hold WC | setup BC | hold BC | DRC | unrouted | equivalence |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|
| `fz_rx_shim` | 25,942 | 3,303.0 | 5.3 % | +556.9 | +75.9 | +1,568.6 | +15.2 | 0 | 0 | equivalent |
| `fz_tx_shim` | 25,717 | 3,424.5 | 5.6 % | +838.1 | +50.9 | +1,698.8 | +13.2 | 0 | 0 | equivalent |
| `fz_servo` | 30,853 | 3,785.9 | 5.8 % | +584.1 | +61.9 | +1,287.2 | +16.3 | 0 | 0 | equivalent |
| `fz_pps` | 40,534 | 5,227.3 | 8.2 % | +773.5 | +60.9 | +1,676.8 | +12.1 | 0 | 0 | equivalent |
| `fz_phc` | 71,512 | 8,559.2 | 11.4 % | +803.5 | +62.0 | +1,692.4 | +8.3 | 0 | 0 | equivalent |
| `fz_xchg` | 72,463 | 11,367.7 | 13.0 % | +702.1 | +30.8 | +1,563.3 | -0.6 | 0 | 0 | equivalent |
| `fz_msg_rx` | 66,155 | 12,498.8 | 18.2 % | +890.2 | +54.3 | +1,672.0 | +10.6 | 0 | 0 | equivalent |

The cells after layout include the input buffers, the clock tree and the hold buffers, and leave
out fill and tap cells. Hold buffers are most of what the layout adds, because the hold checks keep
the 50 ps clock uncertainty and the inputs' minimum delay is close to the trees' insertion delay.
The flow's repair after the clock tree inserted 4,499 in the RX shim and stopped at its limit of a
fifth of the cells. A second repair with a larger budget (`syn/hold_repair.tcl`) was added after
the 1PPS unit's first run missed hold at the fast corner by 7.8 ps (reg-to-reg, 37,273 cells,
every other figure met). The RX shim, the TX shim and the servo ran before it and the time unit
with it, where the two repairs inserted 8,561 and 27,178 buffers, so the time unit's layout holds
71,512 cells. The 1PPS unit's row is its second run, with the second repair.

The exchange misses hold at the fast corner by 0.6 ps on its first run, with every other figure
met (`make pnr PNR_UNITS=fz_xchg`). Its second attempt was not run for lack of time.

Not laid out for lack of time, each with the command that runs it: the peer delay (`make pnr
PNR_UNITS=fz_p2p`), the frame generator (`make pnr PNR_UNITS=fz_msg_gen`), the
registers (`make pnr PNR_UNITS=fz_regs`) and the store (`make pnr PNR_UNITS=fz_ts_store`). Their
sizes above come from the synthesis step alone (`make pnr-synth PNR_UNITS=...`).

### Gate level

The synthesized one-port block (`rtl/fz_ports1.f`, 279,276 cells with the RAM wrappers as boxes)
runs in the simulator with the ASAP7 cell models, since the default block is too large for a
gate-level run in reasonable time. The RAM wrappers run as their behavioural model, and the time
unit and the servo are kept whole for the testbench's probes (verification chapter, Gate level).

| test | requirement | measured | make target |
|---|---|---|---|
| `tb_gate_reset` | every valid, ready, last, irq, 1PPS output and XGMII control lane known after reset, from unknown state | passes: 21 control outputs known in each of the 2,000 cycles after reset, no assertion fired | commands of `make pnr-gates`, run by hand without `tb_e2e` |
| `tb_e2e` on the one-port netlist | passes as on the source | not finished: stopped after 81 minutes of wall time (29 minutes of processor time) on a heavily loaded host, with no check reported by then | `make pnr-gates` |

The reset test and `tb_e2e` were run by hand with the commands of `make pnr-gates` on the netlist
that its synthesis writes, from the same sources and options.

## Known issues

- CI is far over its budget: `.ci/run` took 4,382 s (73 minutes) and 30,764 s of processor time on
  eight cores, against half an hour and about 7,200 s. Two cores were not measured, and at this
  processor time a two-core machine would pass the hard limit of 120 minutes. Verilator runs took
  20,281 s, about twice the last landing's, because the suite grew from 93 to 105 benches (the
  cover tests, three notification load cases, the software slew and generator order tests), every
  top-level test now samples the cover points, and the store's and queues' new assertions run in
  every cycle. About 5,900 s of the earlier Verilator figure was the post-reset drain window of
  524,288 cycles that 49 top-level benches wait out, which Verilator evaluates in full. Faster C++
  (`OPT_FAST=-O2`) did not run faster and doubled the build. `tb_servo_target` can stop after its
  first exchanges in Verilator (`+exchanges=N`), but `make test` still runs it in full there (2,679 s
  of processor time), because the merged coverage of a full and a shortened Verilator run has not
  been compared. On a loaded host the Verilator build of the default block can pass
  `BUILD_TIMEOUT` (2,700 s), and every test of that group then fails as "build timed out".
- Synthesis with the units kept as modules misses the clock on the path from the exchange's queue
  of finished notifications through the frame generator into the peer delay's request register, by
  75.2 ps at eight ports (144 endpoints) and 53.7 ps at two (`make pnr-synth`). The path crosses
  three units and is not yet mended.
- The two-port layout misses hold at the fast corner (BC) by 29.0 ps, 215.9 ps in total, on the TX
  shims' outputs (`o_pcs_tx`), in the layout flow of `make pnr PNR_BUILD=fz_ports2` resumed at
  detailed placement from an earlier run's placement. The ports' virtual clock follows the clock
  tree, but the flow times both corners in one mode, so it has one latency for both: the fast
  corner's arrival as its early value and the slow corner's as its late value. An output's hold
  check at BC then launches on the fast tree and captures at the slow tree's arrival, which is
  pessimistic by the difference of the two trees (about 200 ps). A mode for each corner would give
  each its own latency and has not been set up. The run's other figures met (setup +468.7 ps at WC
  and +1,110.3 ps at BC, hold +6.0 ps at WC, no DRC violation, no unrouted net), and its
  equivalence step was not run.
- The servo has no rows in the mutant table and no formal proof, so `make mutants MUTANT_UNIT=fz_servo`
  judges nothing and `make formal FORMAL_ONLY='fz_servo*'` finds no proof.
- The coverage gate failed in the last `.ci/run` on an exclusion row whose servo line had moved.
  With the row corrected, `make coverage` over that run's coverage files met both targets and left
  only the three NOTE_OVERFLOW interrupt bins unhit, which were then removed from the covergroup.
  The gate has not judged a whole run since those two changes.
- Several cover points are proxies, because no port shows the event itself: a lookup waiting behind
  an insert, an outlier rejected by the servo, a window cleared by rejects, a filtered 1PPS glitch,
  class preemption, and a late or lost Follow_Up (verification chapter, Cover points). The block's
  own sequenceId wrap needs 65,536 launches of one context (16.8 million cycles) and is not covered.
  Verilator names bins by covergroup, not by instance, so bins are merged over ports.
- The store lookup is proved (`make formal`) with one bank of four entries only. With two banks the
  proof did not finish within six minutes, so it is not part of `make formal`.
- `fz_fifo` is proved in its flop form only. Its RAM form (queues over 4,096 bits) maps to macros
  under synthesis and has no model in the proofs. Queues and the merge are proved with 8-bit items.
- The proof harnesses in `dv/formal/` read internal registers of the store bank, the store, the
  merge and the exchange context by name, so renaming one of them breaks its proof.
- Formal proofs of the registers, time base, edit engine and generator (verification chapter,
  Formal proofs) leave these properties unproved: `rdata` held with `rvalid` in `fz_regs` (the
  read multiplexer's model was not built within five minutes, so `a_rvalid_stable` checks it in
  simulation only); every byte outside the requested fields unchanged within an edited frame in `fz_edit` (the
  control lanes, the starts and terminates, frames without requests and the exact delay without
  requests are proved); the
  end of every generated frame with `tlast` within 64 beats and the
  service of a waiting software request within 64 frames of other classes in `fz_msg_gen`; the
  token bucket of frames for software in `fz_msg_rx`; and the order, loss and duplication of
  records in the software queue, whose metadata and data sit in memories.
- Three of these proofs are bounded, not complete: forward motion of a time base (`fz_phc_base`,
  depth 30), the unchanged 12-cycle delay of the edit engine with no request (`fz_edit`, depth 28)
  and frames without requests left unchanged (`fz_edit`, depth 40), because abc pdr did not finish
  on them within minutes. The last takes about 160 s of processor time alone, and the proofs of
  this group about 450 s together, over the five minutes aimed at.
- A request of the edit engine can change a frame that had none when frames start less than 13
  words apart: after four starts within 12 cycles, a spoil request for the fifth frame inverted an
  FCS byte of the first frame, which shares its set of requests (formal counterexample of
  `fz_edit__unrequested_kept` without its spacing assumption). The Edit engine chapter only makes
  a frame's edits certain when the frame and its gap last 12 words, so the proof assumes starts 13
  words apart. No directed test reproduces it yet.
- The lossless notification rule is proved (`make formal`) for one bank of four entries, with the
  store's output queue of four and the release of held entries modelled at one port. Merging
  several ports is covered by the merge proofs and, in simulation, by the store's `a_note_order`,
  `a_note_place` and `a_note_queued` assertions. The store's own `o_note_overflow` pulse counter is
  not in a proof. Only the bank's signal that feeds it is proved never to pulse.
- Store notifications wait in their bank until taken, so none is lost (store chapter, Queues).
  NOTE_OVERFLOW is kept as an error count that legal traffic cannot raise, so its count and its
  interrupt bit are never seen set in any test. Entries that wait for their notification are not
  free for inserts, so a long hold of the generated stream narrows the room left in the port's bank,
  and a full bank refuses inserts (TS_OVERFLOW). No top-level test measures that room. A hold
  longer than `follow_up_timeout` still returns Follow_Up credits by timeout (counted), and the
  Follow_Ups then leave later, so more than eight can be owed for a while.
- A software slew loads the slew guard in the second cycle after its answer, one cycle later than
  the servo's own slew (Servo, Slew guard).
- `make synth` of the whole default design was not rerun after notifications came to be held in the
  bank (41,280 more store cells in unit synthesis), after the time unit's and the servo's changes and
  after the generator's reset changes, so its row in the results is of the earlier RTL. The units
  that changed were synthesized alone (`make synth-units`) and meet the clock.
- The edit engine's assertions `a_no_edit_delay` and `a_unrequested_kept` stop checking in
  simulation after the first request since reset and after two starts fewer than 13 words apart, and
  how often they check in the testbenches was not measured.
- The exchange misses hold at the fast corner by 0.6 ps after layout (`make pnr PNR_UNITS=fz_xchg`,
  first run, second attempt not run), so `make pnr` fails on it.
- The layout (`make pnr`) is run unit by unit, each unit alone in a die sized for its 16,000 pins
  (about 5 % utilization), so no layout of the whole block exists, and the wiring between units and
  the block's density are not measured. Units not yet laid out are listed under Layout.
- The frame generator is laid out at 41,532 cells (`NUM_PORTS` 1, `USE_IPV6` 0), past the 40,000
  that a layout run here takes, because its parameters give nothing smaller.
- Hold buffers are most of the cells that layout adds (27,178 in the time unit's second repair
  alone), because the hold checks keep the full 50 ps clock uncertainty and the inputs' minimum
  delay is close to the units' clock insertion delay. The time unit and the exchange hold about
  72,000 cells after layout, past the 40,000 that a run here is sized for.
- The minimum input delay of the layout constraints (250 ps) stands for the insertion delay of a
  neighbouring unit's clock tree plus a clock-to-output delay. It is an estimate from the units'
  own trees, not a figure from a layout of the whole block.
- The gate-level reset test (`tb_gate_reset`) has passed only in a run by hand of the commands of
  `make pnr-gates` (the synthesis and the reset run, without `tb_e2e`), not through the make target.
- The gate-level `tb_e2e` on the one-port netlist has not finished: it was stopped after 81
  minutes (29 minutes of processor time) on a loaded host, so no functional test has passed on a
  netlist yet.
- The gate-level runs use the synthesized netlist, not the routed one, with no delays, and the RAM
  wrappers run as their behavioural model.
- The equivalence proofs run in mode `replace` with registers free. The checker's control rule is a
  best-effort guard and gives no clock-crossing sign-off. The servo's reference holds an x constant,
  so its proof lets that x take any value (`golden_x: dont_care`).
- A time base steered by the servo from the 1PPS input is simulated at the top level only through
  its first decisions (`tb_pps_servo`). The three-unit slice `tb_pps_loop` (`make pps-servo`) runs
  four simulated seconds in the simulator and three in Verilator at an oscillator error of 0.1 ppb.
  Convergence from a frequency error, which takes about 1,000 to 2,000 s with the chapter's
  settings, is shown in the NumPy model only (`make pps-servo-model`), and the chapter's bound of
  -1.1 ns to +4.3 ns comes from that model sweep. A time base steered from 1PPS sits 0 to 3.2 ns
  ahead, because the synchronizer compensation removes the largest synchronizer delay rather than
  the mean.
- Links of about 1 ms are simulated only at the positive end (`tb_p2p_6`). The -1 ms end of the
  link delay range is reached only through the peers' turnaround. A saturated link delay is wrong by
  the excess and is flagged in PORT_PEER_STATUS.
- Mutant row 20's conditions of four lookups in flight and no follow-up place are reached by the
  unit bench `tb_p2p_store` only, not by a top-level test.
- Software sees only the low two bits of the 64-bit step epoch (TB_STATUS and the timestamp
  records), so a record four or eight phase changes old looks current (`tb_epoch_bits`).
- The 64-frame rule for a waiting software request is reached only with one request behind one-step
  Syncs and Delay_Resps (`tb_gen_order_wait`), not with Follow_Ups offered while it waits.
- `tb_env_link` sends damaged frames alone only where the flipped bit leaves a PTP frame; a flip
  that turns a frame into other traffic is not shown to leave every counter alone.
- `NUM_PORTS` must be 1, 2, 4 or 8. Other counts are refused at elaboration, because port-indexed
  arrays are read with indexes of full width.
