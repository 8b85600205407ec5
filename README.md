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
and is instantiated in `fz_top`:

| unit | function | tested by |
|---|---|---|
| `fz_phc` | free-running count with the five-cycle residue, continuous count, four time bases with rate word, bounded slew, step, set-time, step epoch, snapshot and shadowed commands | own bench `tb_phc`, top-level tests |
| `fz_rx_shim` | 12-cycle RX shim: header walker (untagged, one or two tags; Ethernet, UDP/IPv4, UDP/IPv6), every parse check with a counter per drop reason, RX timestamps, transparent edit | `tb_line_rate`, `tb_drops`, `tb_tc`, `tb_reset`, `tb_review_*` |
| `fz_edit` | edit engine of both shims: field overwrite, 64-bit correction add, incremental UDP checksum, zeroed IPv4 checksum, IPv6 trailer, FCS update by CRC difference, FCS spoil | own bench `tb_edit`, top-level tests |
| `fz_tx_shim` | 12-cycle TX shim: egress capture, one-step Sync and Pdelay_Resp edits, transparent edit, store inserts, drain window | `tb_tc`, `tb_master`, `tb_follow_up`, `tb_review_*` |
| `fz_ts_store` | eight banks of 64 entries, full-key compare in flops, data in the RAM wrapper, duplicate, overflow, aging, flush, notifications | own bench `tb_ts_store`, `tb_burst`, `tb_review_3` |
| `fz_msg_rx` | trapped-frame parser at 64 bits, timestamp lookup, correctionField restore, classification, rate-limited software queue | top-level tests |
| `fz_msg_gen` | Sync, Follow_Up, Delay_Req, Delay_Resp and peer-delay frames from per-port templates, IPv4 header and IPv6 UDP checksums, strict-priority classes, abort beat | `tb_burst`, `tb_follow_up`, `tb_e2e`, `tb_master` |
| `fz_xchg` | 32 contexts in a RAM with a same-context interlock, Sync launch slots and Follow_Up credits, stateless Delay_Resp responder, slave matching across wrap, exact meanPathDelay and offset | `tb_e2e`, `tb_wrap`, `tb_servo_*`, `tb_review_4`, `tb_review_5` |
| `fz_servo` | shared datapath: epoch check, outlier gate, sub-window minima, step, slew and PI filter, holdover | `tb_servo_target`, `tb_servo_step` against the NumPy model |
| `fz_p2p` | peer-delay requester on the continuous count and one-step or two-step responder | `tb_review_2` (responder only) |
| `fz_pps` | 1PPS outputs per time base, synchronized, filtered and windowed 1PPS and event inputs | no test in the repository yet |
| `fz_regs` | AXI4-Lite registers, shadowed time-base commands, counters, interrupts, software queues and transmit buffer | own bench `tb_regs`, top-level tests |

The exchange messages and the store with the exchange pipeline are model-checked in Murphi
(`make model`, `doc/spec/protocol_models.rst`). Design review findings and their tests are in
`doc/design_review.rst`, and the test plan and environment in `doc/verification.rst`.

UDP/IPv4 frames that the block builds carry transportSpecific 1, as Analysis of IEEE 1588v2 message
encapsulation and contents, section 2.1, gives for that encapsulation.

## Build and test

The test command, as CI runs it:

```
make ci
```

`make ci` runs `make lint`, `make test`, `make elab` and `make mutants`, every step even after a
failure, and ends with the line `N passed, M failed` of the test step.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and the lean build (`rtl/fz.f`, `rtl/fz_lean.f`) |
| `make lint-unit UNIT=fz_name` | the same on one module and the modules it instantiates |
| `make test` | unit benches in Verilator and the simulator, top-level benches in the simulator, from random initial state; `TESTS=`, `SIMS=` and `ALL_SIMS=1` select |
| `make servo-target` | the servo target test alone (6.7 million cycles; `make test` runs it too) |
| `make elab` | synthesis lint of both builds: no latch, loop, undriven or multiply driven net |
| `make synth` | synthesis at 312.5 MHz, ASAP7 slow corner, results in `build/synth/` |
| `make model` | the Murphi models in `dv/model/murphi/` |
| `make mutants` | the mutants of `dv/mutants/mutants.tsv` (deliberate test bugs) against their tests, `MUTANT_UNIT=` selects one unit |
| `make pcap-check PCAPS=...` | decodes captures with checksum and FCS checking, fails on any flagged frame |

The lean build leaves out the transparent clock, peer delay and IPv6 (`USE_TC`, `USE_P2P` and
`USE_IPV6` all 0). Its file list sets those parameters of the top module, so a top-level testbench
that uses it declares the same three parameters and passes them down.

Synthesis and `make elab` need `FLOW_HOME` to point at an OpenROAD-flow-scripts installation with
the ASAP7 platform. The tools that run each step and their versions are listed in `tools/`.

## Measured results

Each figure was measured on seed 1 in the simulator named in `tools/`, starting from random state,
by the make target given.

| target | requirement | measured | make target |
|---|---|---|---|
| shim latency and gaps | exactly 12 cycles, gaps unchanged, back-to-back minimum frames | 4,800 frames on all ports both ways, every one 12 cycles, no gap changed | `make test TESTS=tb_line_rate` |
| Delay_Req burst | 32 per port on 8 ports, each response within 20 us | 256 of 256 answered, worst 3,109 cycles (9.95 us) | `make test TESTS=tb_burst` |
| Follow_Up latency | last beat within 312 cycles (1 us) of the Sync's egress | worst 113 cycles over 384 Follow_Ups of 32 two-step contexts | `make test TESTS=tb_follow_up` |
| servo | within +-16 ns on at least 99 % of exchanges 513 to 1,512 | 1,000 of 1,000, 99th percentile 6.44 ns, worst 6.83 ns | `make servo-target` |
| synthesis, 312.5 MHz, ASAP7 slow corner | no negative slack | 916,399 cells, 214,733 registers, 152,243 um2, worst slack -148 ps (missed) | `make synth` |

The synthesis figure is from the design before the peer-delay unit was added. Place and route
(`make pnr`), coverage and formal proofs are not built yet.

## Known issues

- Synthesis misses 3.2 ns by 148 ps after two runs (`make synth`). Every failing path is in the
  edit engine of the RX shims: a high-fanout slot select, two adder stages and the checksum and FCS
  XOR tree in one stage. The fix is another pipeline stage in `fz_edit`.
- `tb_review_2`: a slave context on port 1 of an end-to-end transparent time base forms no
  measurement, where the model expects three. Not yet diagnosed between the testbench and the
  exchange path. Listed in `dv/known_issues.txt`.
- Top-level benches run only in the simulator by default, because a Verilator build of the whole
  block takes minutes per bench (`make test ALL_SIMS=1` runs both). So no line or branch coverage
  is measured yet. Each Verilator run that has not passed is listed in `dv/known_issues.txt`.
- Not yet tested at the top level: peer delay on a P2P transparent time base (design review finding
  2) and the requester's link delay (finding 3), the 1PPS unit, the exchange model's cases with a held store, and builds with
  fewer than eight ports. The Follow_Up latency test has no peer responders in its load.
- The reference model applies the post-reset drain only to messages of a mapped domain, while the
  TX shim chapter spoils every event message. The tests do not reach the difference.
- The Servo chapter does not yet state the cycle of the epoch check, the cycle from which holdover
  is counted, or whether the lock count restarts at a window clear.
- The peer-delay unit has no discard counters, and its link delay is limited to about +-32.7 us.
  The exchange unit counts no Sync without an RX timestamp and no Delay_Req without t4. The 2-bit
  step epoch cannot tell apart timestamps four steps apart.
- After a software step smaller than the slew threshold the PI loop recovers slowly (a scratch run
  with a 700 ns step had 187 of 1,000 exchanges outside +-16 ns).
- The design is about 916,000 cells, with the store alone about 376,000, so layout must run at
  reduced size or unit by unit. Only 10 of the 30 mutants are drawn, for the units with their own
  benches. The others join as their units' tests are completed.
