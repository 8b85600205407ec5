=============
Design review
=============

The plan was reviewed before design work by readers who had no part in it and who worked concrete cases through it. A second reading of the plan against the requirements added the cases marked R2. Each row gives the failing case, its severity, the fix now in the design, and the test or run that covers it. A test named here that does not exist yet, or that does not yet pass, is marked so in the last column and listed in the known issues of the README.

Findings
========

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - A transparent Sync is flooded to a port whose role for that time base is not transparent, or the roles change while the frame is in the switch. With ingress time subtracted at one port and egress time added only at transparent ports, the frame leaves with correctionField off by the uptime.
     - high
     - The transparent mode belongs to the time base and applies to every port, so every egress port completes what every ingress port started. A change of the mode or of a role opens the time base's drain window, in which TX shims spoil the FCS of its event messages, so a frame that crossed the change is dropped by its receiver instead of delivered with a wrong correction.
     - ``tb_tc``: copies flooded to several ports, a disabled port among them, each gain exactly their residence, roles are rewritten while copies wait in the switch, and frames in a drain window leave spoiled (passes in the simulator)
   * - 2
     - A P2P transparent port edits its own Pdelay_Req and the returning Pdelay_Resp, so the measured link delay is wrong at both ends.
     - high
     - Peer-delay messages are link-local. They are never transparent-edited and always follow the own-message rules.
     - ``tb_p2p_4``: Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up in two P2P transparent time bases pass unedited, and transit Syncs gain their residence, asymmetry and ingress link delay (passes)
   * - 3
     - One-step Pdelay_Resp with t3 in the body and only the fraction in correctionField makes a one-step requester measure half the turnaround too much.
     - high
     - The generator writes a zero body and correctionField equal to the Pdelay_Req's correctionField less its ingress count. The TX shim adds the egress count plus TX latency. The edit touches correctionField only, so the UDP checksum stays incremental.
     - ``tb_review_2``: the one-step Pdelay_Resp carries exactly the turnaround with a zero body, and ``tb_p2p_2``: one-step and two-step requester models on all eight ports measure their links within 0.01 ns (both pass)
   * - 4
     - An IPv4 Sync with UDP checksum zero crosses a transparent clock and leaves with a wrong non-zero checksum.
     - high
     - An IPv4 checksum that arrives zero stays zero. A computed zero is sent as 0xFFFF on IPv4 and IPv6.
     - ``tb_edit`` directed frames, and ``tb_tc`` decoded by tshark (both pass)
   * - 5
     - 32 two-step master contexts and eight two-step peer responders bunch their Syncs, and the last Follow_Up waits behind 15 to 39 frames of its class.
     - high
     - Follow_Up has the top class alone, in Sync egress order. The exchange unit gives the contexts distinct launch slots with a hardware minimum spacing, holds a two-step Sync while eight Follow_Ups are owed, and returns a credit on a timeout for a lost Sync.
     - ``tb_follow_up``: 32 two-step master contexts over IPv6 with two tags and software frames, worst 113 cycles, and ``tb_follow_up_peer``: the same with two-step peer responders on all eight ports (both pass)
   * - 6
     - The servo steps by the first offset, but the window still holds pre-step minima, so it steps again in a limit cycle. Exchanges that straddle a step are paired across it.
     - high
     - Every step, set-time or slew clears the time base's window minima and gate reference. Each time base has a step epoch kept with every timestamp, and exchanges whose timestamps carry different epochs are discarded. Servo defaults lie in the range that the loop analysis in the servo chapter supports.
     - ``tb_servo_target`` (``make servo-target``) and ``tb_servo_step``, both pass in the simulator
   * - 7
     - Reset in the middle of a generated frame leaves the switch with an open frame, and after reset the trapped-frame input parses the tail of a stalled frame as a new frame.
     - medium
     - Shims end a cut frame with an error character. The generated-frame stream sends one abort beat first after reset. The trapped-frame stream carries a start-of-frame bit, and beats are dropped after reset until one has it.
     - ``tb_reset`` (passes)
   * - 8
     - Sync 65534's Follow_Up is late, Sync 65535 replaces it, and the late Follow_Up later matches a new Sync 65534 with a t1 0.86 s old.
     - medium
     - An early Follow_Up is kept only if its sequenceId is ahead of the last Sync's in serial-number order. Pending entries are cleared by a newer Sync or after a programmed number of Sync intervals.
     - exchange-message model (``make model``), and ``tb_wrap`` (passes)
   * - 9
     - 32 slaves behind one port send Delay_Req with equal sequenceIds. A 16-bit tag of sourcePortIdentity collides, the second insert is refused as a duplicate and that Delay_Req is never answered.
     - medium
     - The store compares the full key, sourcePortIdentity included, and refuses an insert only on a full-key match.
     - ``tb_ts_store`` (equal sequenceIds from 32 sources, two of them colliding in a 16-bit CRC), ``tb_burst`` and ``tb_slaves`` (32 slave models behind one port, all pass)
   * - R2.1
     - Reserved header bytes that arrive non-zero from outside are taken for an in-frame carrier, and a frame gains several milliseconds of false residence. A genuine carrier of 2^-8 ns resolution is not exact.
     - high
     - No in-frame marker is used. The RX shim subtracts the full-width ingress count from correctionField and the TX shim adds the egress count, both in 2^-16 ns, and the reserved bytes are never touched.
     - ``tb_review_1`` (passes)
   * - R2.2
     - The CPU path adds ingress time back to a correctionField that was never reduced, so a Pdelay_Req gains the uptime and the neighbour measures a link delay of about minus five seconds.
     - high
     - The RX shim records with the timestamp whether it made a transparent edit and the exact amount it subtracted. The CPU path adds that amount back only for such entries, so only Sync and Delay_Req of a transparent time base are restored and peer-delay messages never are.
     - ``tb_review_2`` (passes)
   * - R2.3
     - Forwarded event messages on a transparent port are inserted into the store, fill the bank in microseconds, and lock out the port's own exchanges.
     - high
     - An RX timestamp is inserted only where a consumer exists: Sync on a slave context, Delay_Req on a master context, peer-delay messages on a port with peer delay enabled, and other event messages of a mapped domain only when the port's software-timestamp bit is set.
     - ``tb_review_3`` (passes)
   * - R2.4
     - Software steps the time base between t3 and the Delay_Resp, the exchange carries one epoch throughout and is applied after the step, so the correction is made twice. A P2P slave cannot see the step at all.
     - high
     - Every measurement carries its epoch, and the servo discards it unless the epoch equals the time base's current epoch. Peer delay is measured on the continuous count, and a two-step responder returns the turnaround in the Pdelay_Resp_Follow_Up correctionField with zero timestamps.
     - ``tb_review_4`` (passes)
   * - R2.5
     - Link asymmetry is applied only inside transparent corrections, so a slave with a known 200 ns asymmetry settles 100 ns off.
     - medium
     - The exchange unit adds the port's asymmetry on the Sync side and subtracts it on the Delay_Req side. Transparent clocks add the ingress port's asymmetry to a Sync and subtract the egress port's asymmetry from a Delay_Req.
     - ``tb_review_5`` (passes) and ``tb_e2e``
   * - R2.6
     - Frames held in the switch across a block reset leave with a residence computed from counts on both sides of the reset.
     - medium
     - For the drain window after reset, whose reset value exceeds the switch's maximum residence, every TX shim spoils the FCS of every PTP event message it passes.
     - ``tb_review_6`` (passes)

Protocol models
===============

The exchange messages and one store bank with the exchange context pipeline are model-checked as the protocol models chapter describes (``make model``). Each row below is a fault that the model showed when the protection was taken out, and the protection now in the design.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - M1
     - An RX and a TX insert one cycle apart are given the same free entry, and one timestamp overwrites the other.
     - high
     - The entry that the second insert stage is writing is excluded from the free search.
     - store model, and a directed case in ``tb_ts_store`` (passes)
   * - M2
     - An entry freed when its key matches, before its row is read, is taken by a new insert, and the lookup returns the new insert's data.
     - high
     - An entry stays reserved until its row has been read.
     - store model. The case needs a read that waits behind insert writes, which the shared key comparator removed, so the model no longer reaches it and ``tb_ts_store`` has no directed case for it. The reservation is kept.
   * - M3
     - A lookup and the age expiry of the same entry in one cycle lose the row.
     - medium
     - The lookup takes precedence over aging in the same cycle.
     - store model, and a directed case in ``tb_ts_store`` (passes)
   * - M4
     - An interlock that covers only the read stage of the context pipeline lets an event read a row that the previous event of the same context has not yet written.
     - high
     - The interlock covers the read and read-data stages.
     - store and pipeline model only. No RTL test reaches the hazard on purpose yet.
   * - M5
     - A Delay_Req sequenceId reused while the old entry is still in the store makes a lookup miss or take the wrong entry.
     - medium
     - The store chapter requires the age limit to be shorter than the reuse time of a sequenceId.
     - store model only
   * - M6
     - A Follow_Up or a duplicate Sync that lives in the network longer than the pending limit is taken as new, and t1 and t2 come from different Syncs.
     - medium
     - The exchange chapter requires the pending limit to cover the longest message lifetime. The rule cannot be enforced in hardware.
     - exchange model, and ``tb_wrap`` (a held Follow_Up released after the pending limit has cleared the context) and ``tb_corner_wrap`` (late Follow_Ups and late one-step Sync copies across the sequenceId wrap with a pending limit of 0), which hold every measurement to the model. ``tb_corner_wrap`` passes in both simulators.

Later changes
=============

The rows below were found after the design was built, by directed tests, formal proofs, the gate-level run and a review of the code, and each changed the design or its specification. The lossless notification path was checked again with the store model and with the proofs of the store bank before it was merged.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - L1
     - The switch holds the generated stream for several frames while a port's own two-step Syncs and Delay_Reqs still leave. Their notifications fill the port's queue of four, one is lost, and its Sync gets no Follow_Up although the timestamp is in the store (``tb_note_load``, seed 2).
     - high
     - A notification is held in its bank as a pending flag on its entry, with the insert order kept in an order queue of ``TS_DEPTH`` places per destination. A pending entry is never written again and never ages, so a bank has at most ``TS_DEPTH`` notifications not yet taken and no queue can overflow (Timestamp store, Queues). NOTE_OVERFLOW stays as an error count.
     - ``tb_note_load``, ``tb_note_load_2`` and ``tb_note_load_3`` (three holds of 10,000 cycles with every context busy), ``tb_note_overflow``, ``tb_ts_store``, the store model, and the proofs ``fz_ts_bank__note``, ``__place``, ``__order_room`` and ``__note_overflow`` (all pass)
   * - L2
     - Software slews a time base that the servo steers. Measurements taken while the slew moves the time base enter the window with part of the slew in them, because only the servo's own slews loaded the slew guard.
     - medium
     - Every slew of a time base loads the guard, the servo's own and those written through the time-base commands (Servo, Slew guard).
     - ``tb_servo_sw_slew`` against the servo model (passes)
   * - L3
     - The generated stream's ``tlast`` is read from the output queue's array, which has no reset, so a netlist started from unknown state shows ``tlast`` unknown after reset while ``tvalid`` is low.
     - low
     - ``tlast`` is low while ``tvalid`` is low.
     - ``tb_gate_reset`` on the one-port netlist (``make pnr-gates``)
   * - L4
     - Frames whose start characters are fewer than 13 words apart share one set of edit requests in the edit engine, so a request for the fifth of five such frames changed the FCS of the first (counterexample of the proof ``fz_edit__unrequested_kept`` without its spacing assumption).
     - low
     - None at first, because legal XGMII traffic has frames and gaps of at least 21 words. L5 showed that such spacing does reach the shims, and its fix covers this case.
     - ``fz_edit__unrequested_kept``, which now makes no assumption on the spacing of starts (bounded, depth 24, as for L5)
   * - L5
     - Runts, fragments, frames cut by error characters and starts after a damaged block reach the shims from links that the switch does not control, so frames closer than 13 words do occur. A spoil, correction or overwrite request then reached a frame that shared its set, and a shim's decision about a frame cut by the next start was applied to the new frame (receive correction of a cut runt, ``tb_runts``). The walker also ignored a whole frame that began with the start character cutting the frame before it, so a transparent Sync there left without its correction.
     - high
     - Each frame takes one of the two sets at its start. A frame without an edit request gives its set back at the next start, and one with an edit request holds it until its last word has passed the select stage. A frame that finds neither set free is not edited, and an edit request for it inverts its FCS and is counted in RX_EDIT_REFUSED or TX_EDIT_REFUSED (Edit engine, Request sets). Frames cut by the next start are short frames. The shims drop a request decided about the previous frame (Transmit shim and Receive shim, Request timing). The header walker begins a frame at a start character that ends the frame before it (Receive parsing, Framing), so a frame right behind a cut frame is walked and edited instead of leaving unedited with a good FCS.
     - ``tb_runts`` (passes in the simulator, seed 1, 979 checks), ``tb_edit`` with runt bursts (passes), ``fz_edit__unrequested_kept`` without the spacing assumption (bounded, depth 24, passes)
   * - L6
     - A time base steered from the 1PPS input settles between 0 and 3.2 ns ahead of the edges. The synchronizer's delay from a pin edge to the cycle that shows it lies between 3.2 and 6.4 ns, and the timestamp removed the largest delay (6.4 ns), so every reading was up to 3.2 ns early and the loop centred the time base on the early side.
     - medium
     - The timestamp removes the mean delay, 4.8 ns (314,573 units of 2^-16 ns), so its error lies within ±1.6 ns (Pulse per second, Timestamps). The bound of the Servo chapter (1PPS source) moves from −1.1 to +4.3 ns to −2.7 to +2.7 ns.
     - ``tb_pps_servo``, which checks each reading against the time error at its edge, and ``tb_pps_in``, ``tb_pps_edges_*`` and ``tb_corner_pps`` against the new constant (pass in the simulator). The slice bench ``tb_pps_loop`` (``make pps-servo``) judges settled edges against −2.7 to +2.7 ns (passes in the simulator, seed 1), and ``make pps-servo-model`` reaches −2.62 to +2.51 ns.
   * - L7
     - Software saw only bits 1:0 of the 64-bit step epoch (TB_STATUS, the transmit timestamp record and the receive queue's record), so a record taken four or eight phase changes before it was read carried the same two bits as the time base and looked current (``tb_epoch_bits``). The 1PPS and event record carried no epoch at all.
     - medium
     - TB_EPOCH_LO and TB_EPOCH_HI give the full epoch of each time base, and every record carries the full epoch of its timestamps: words 7 and 8 of the transmit timestamp record, words 13 to 20 of the 1PPS and event record, and metadata words 6 and 7 of the receive queue's record (Registers, Step epochs). The epoch never wraps, so a record from before any number of phase changes differs from the epoch read afterwards. The two-bit fields stay.
     - ``tb_epoch_bits`` with receive, transmit and 1PPS records from 1 to 1,030 phase changes old against TB_EPOCH_LO and TB_EPOCH_HI, ``tb_regs`` and ``tb_regs_lean`` for the new words and the held high word across a carry, ``tb_swq`` and ``tb_swq_tlv`` for the longer receive record (all pass in the simulator)
   * - L8
     - The register header gave ``FZ_SW_TS_WORDS`` as 11, so software that read the transmit timestamp record in address order read word 8 first, which emptied the buffer, and words 9 and 10 then returned the epoch of the next record. With record A of epoch 5 held, record B of epoch 6 behind it and TB_EPOCH at 6, A was taken as current.
     - medium
     - Each record buffer ends at its highest address. The word whose read empties the buffer is the record's last and highest word, and every other word, the epochs included, sits below it in one block (Registers, Timestamp records). The transmit record keeps its 11 words at 0x0090 with the epoch in words 7 and 8, and the 1PPS and event record moves to 0x0140 to 0x0190 with its epochs in words 13 to 20. Software that reads a record in address order therefore reads it whole.
     - ``tb_record_order`` reads two queued records of each buffer in address order with differing epochs and checks each against the model (43 checks), and ``tb_epoch_bits`` (215 checks), ``tb_regs`` and ``tb_regs_lean`` read every record in address order. All pass in both simulators, seed 1.
   * - L9
     - A transmit frame refused a request set and then cut by a start character before any terminate has no FCS, so the engine gives no ``o_refused`` pulse, while the port tables and counters 27 and 28 said that every refused frame is counted.
     - low
     - ``o_refused``, ``RX_EDIT_REFUSED`` and ``TX_EDIT_REFUSED`` are defined as refused frames whose FCS was inverted, as the engine behaves. The RTL is unchanged.
     - ``tb_edit`` (refused runts with and without a terminate, each pulse compared with the chapter's rule, passes in the simulator, 52,189 checks)
   * - L10
     - The shim chapters claimed that frames of legal spacing always have a set, without saying which frames can be refused. A refusal at start ``m`` needs the previous frame to start at ``m - 9`` or later with an edit request by ``m - 1``. The earliest receive request comes 13 cycles after the start, so no receive frame is ever refused, and on transmit only a frame 9 cycles behind a drain-spoiled untagged runt can be.
     - low
     - Edit engine, Request sets, gives the condition, and each shim chapter gives its own case under Request timing. The receive chapter says that ``RX_EDIT_REFUSED`` always reads zero. No coverage exclusion was added, since the receive shim has no source line of its own for the refusal.
     - Reasoning from the request cycles of both shims, checked against the RTL. No run was made for this row.
   * - L11
     - Transmit shim, Drain, read the drain windows the cycle after the word holding domainNumber, one cycle before ``o_type_valid``, where Classification and the shim read them. That cycle decides both the spoil and which starts are refused.
     - low
     - Drain reads the windows with ``o_type_valid``. The RTL is unchanged.
     - ``tb_drain`` (passes in the simulator, seed 1, 674 checks). Its frames lie well inside or outside the windows, so it does not check the cycle in which a window is read
   * - L12
     - Transmit shim, Request timing, let a transparent Sync found to be own send its fraction again after the ``o_hdr_valid`` cycle. That cycle is the addend deadline ``n_c + 8`` in every encapsulation, and over UDP it is past ``n_s + 6`` too.
     - low
     - The fraction is sent again in the ``o_hdr_valid`` cycle only, where it is always ready, and Edit engine, Request deadlines, says that an overwrite requested in the same cycle counts as requested, as the engine's deadline assertion already takes it. The RTL is unchanged.
     - The engine's addend deadline assertion, active in every bench (read, no run made for this case)

25 Gb/s ports
=============

The plan for 25 Gb/s ports on a 64-bit datapath was reviewed before design work by a reader who had no part in it, with concrete cases worked through ordinary operation, limits, resets and budgets. Each fix below is in the specification. The crossing units have unit benches and proofs, and the block does not yet instantiate them, so no top-level test of these rows exists yet. Each row names what has run and the planned top-level test, and until that test exists and passes the row is open.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - W1
     - A transparent or one-step Sync, untagged Ethernet, leaves a wide port. At 8 bytes a word its correctionField is in words 3 and 4, so the addend must reach the edit engine by cycle 11, and over UDP/IPv4 the checksum word needs it by cycle 12, but a TX capture at the shim output, as at 10 Gb/s, gives the egress count only in cycle 15.
     - high (wrong correction or checksum on every wide port)
     - The 8-lane TX shim latches its capture as the start character enters, from a lead bus that equals the wide time bus exactly 12 wide cycles later, and the time copy applies every sample to the lead copy first (Transmit shim, Timestamp point, and Wide clock domain, Time copy). The request cycles and deadlines were recomputed for every encapsulation, tag count and start lane (Receive shim and Transmit shim, Request timing). The recomputation found two more limits at 8 lanes: the receive layout of a UDP frame whose destination port shares a word with its checksum came one cycle after the checksum was captured, and the IPv6 trailer bounds the overwrite, the addend and the apply at ``n_t + 4``, which can be ``n_s + 9``. The 8-lane engine takes field bytes one stage later, so its layout deadline is ``n + 2``, and the engine chapter gives the trailer deadline at both widths (Edit engine, Request deadlines).
     - Planned, not yet written: ``tb_wide_edits``, one-step Sync, one-step Pdelay_Resp and transparent Sync in every encapsulation and tag count with lane-0 and lane-4 starts, leaving wide ports, bit for bit against the model, and the environment's checker that the lead bus equals the wide bus 12 cycles later in every cycle. The deadline tables come from the request rules by calculation, with no run.
   * - W2
     - A wide reset pulses while time base 0 is transparent, and a Sync enters a wide RX port in the first cycle after it. The port is not ready for tens of wide cycles (up to 46, Wide clock domain, Readiness), the Sync leaves without its ingress subtraction, and a narrow TX shim adds about 2 s. An own one-step Sync leaving a wide port in that window is not recognized and leaves with originTimestamp zero.
     - high (wrong time)
     - While a wide port is not ready, both of its shims spoil the FCS of every PTP event message that starts, whatever the configuration, make no other edit and no insertion, and count the frame in ``RX_NOT_READY`` or ``TX_NOT_READY``. Readiness is latched with the configuration at the frame's start (Receive shim, Readiness). WIDE_STATUS and the interrupt bits WIDE_READY and WIDE_NOT_READY show it to software (Registers, Wide ports).
     - Planned, not yet written: ``tb_wide_reset_ready``, each reset alone in mid-traffic with a transparent Sync and an own one-step Sync entering a wide port in the first cycle after the reset ends, every such frame spoiled and counted and none leaving with a wrong time, and a register access in the same cycle.
   * - W3
     - A core reset alone clears the crossing FIFO's read pointer while the write pointer keeps 13, so the core replays 13 old entries (false counts, duplicates, a Follow_Up for a Sync from before the reset). A wide reset moves the Gray write pointer by three bits at once, and the core can sample a value that pops stale rows.
     - high (data corruption)
     - A reset of either domain empties the FIFO on both sides, its pointers never restart on one side alone, no half-changed Gray value is read, and no entry written before a reset is read after it (Wide clock domain, FIFO). The reset table of the interface chapter gives what each port sees meanwhile (Clock and reset, Reset of one domain).
     - Unit level: ``tb_cdc_fifo`` and ``tb_cdc_fifo_read_first`` reset each side alone and both in mid-traffic with a transfer in the first cycle after each reset, and check that no entry from before a reset is read after it (pass in both simulators, seed 1). The proofs ``fz_cdc_fifo__order`` and ``fz_cdc_fifo__ready`` are bounded at depth 40, and on the FIFO before its flush id the order proof found the replay of this row. Planned, not yet written: ``tb_wide_reset_counts``, in which every insertion and counter of the top-level reset tests is counted against the model.
   * - W4
     - The core toggles the sample flag, a wide reset ends 8 core cycles later, and the wide edge detector, reset to 0, takes the standing 1 as a new sample: the copy runs 25.6 ns (up to 48 ns) behind, and a one-step Sync or a slave's t2 carries that error.
     - high (wrong time)
     - After a wide reset the edge detector starts from the synchronized flag, so only a real edge takes a sample, and the first sample after the reset is loaded outright (Wide clock domain, Taking a sample and Reloads).
     - Unit level: ``tb_wide_time`` releases the wide reset at each of the 16 phases of the sample period and checks the copy against its model and the bound (passes in both simulators, seed 1). Planned, not yet written: ``tb_wide_reset_phase``, a wide reset ending at every phase of the 16-cycle sample period, with the copy within its bound from the first timestamp.
   * - W5
     - A core reset alone restarts every time base at zero with its epoch unchanged. The wide copy is 2 s ahead and may neither jump back nor absorb, so transparent frames between the domains gain or lose 2 s, or the "never backward" checker fails a correct design.
     - high (wrong time)
     - The first sample after each core reset is marked as a reload and loaded outright, and until it is taken the wide ports are not ready (Wide clock domain, Reloads, and Clock and reset, Reset of one domain). The checker allows a backward move only at a reload.
     - Unit level: ``tb_wide_time`` checks the reload after a core reset alone and after a wide reset alone, and that C moves backward only at a reload (passes in both simulators, seed 1). Planned, not yet written: ``tb_wide_core_reset``, a core reset alone under wide traffic, then transparent frames both ways between narrow and wide ports and a wide slave's first measurements against the model.
   * - W6
     - The time-copy bound of about ±1.3 ns ignores the core bus's own 3.2 ns steps and a slew, so a checker at that bound fails a correct copy.
     - medium
     - The Wide clock domain chapter derives the bound from the crossing, the core bus's steps, the rate word, a slew and the drift of both clocks, for C and for D_t separately, and the checker uses it.
     - Unit level: ``tb_wide_time`` holds both buses to the derived bound at every edge of either clock, at 5/4 and at ±100 ppm (passes in both simulators, seed 1). Planned, not yet written: the copy checker of the top-level environment at the derived bound, with the wide clock at exactly 5/4 of ``i_clk`` and at ±100 ppm.
   * - W7
     - A terminate and a start in one 64-bit word is a gap of at most 4 octets, below the 5 that the receive side can see, so it is not legal traffic, and the shims must still keep every request within its frame. The review took legal minimum frames as 9.625 words apart and a set as held for about 21 cycles, so two request sets would refuse every third frame with an edit request.
     - medium
     - Such words are damaged input. The frame that the terminate ends is ended as an XGMII error, counted in ``DROP_XGMII`` on receive and not inserted on either side, and the next frame takes its own request set (Receive parsing, Framing, and Edit engine, Request sets). The 8-lane engine keeps three sets. Counted exactly, starts fall only in lanes 0 and 4, so legal frames start at least 10 words apart, and a minimum frame holds its set for 20 cycles. Two sets would carry that with no cycle to spare, and the review's hold of one cycle more would refuse every third frame, which the third set rules out with a frame of margin (Edit engine, Set count).
     - Unit level: ``tb_edit_wide`` runs back-to-back minimum frames at the 5-octet gap with lane-4 starts, every one edited and none refused, and words with a terminate and a start, and it fails as a listed known issue on two other disagreements with the Edit engine chapter (Verification, Edit engine and header walker at 8 lanes). Planned, not yet written: ``tb_wide_line_rate``, back-to-back minimum frames at the 5-octet gap with lane-4 starts on every wide port both ways, every one edited and none refused, and ``tb_wide_runts``, runt bursts with a terminate and a start in one word.
