Design review
=============

Each row below gives a failing case of the design, its severity, the fix in
the design, or the reason there is none, and the tests that cover it. The DR
rows concern the stream receiver, the TAP and APB4 access, the clock-domain
crossings and resets, the scan-path ownership, the LBIST manager, the fault
detection and the timing of synthesis and layout. The LW rows concern the
memory BIST. The findings LW-6 and LW-8 to LW-10 concern launch-on-shift,
toggle-limited shift and top-up reseeding, which are not built, so they have
no row yet. The cases of the retry exchange that the protocol models give are
listed with their tests in *Protocol models*, section "Test cases".

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-1
     - TRST at nibble 300 of a 1,000-nibble TAP frame arms a skip of 700
       nibbles that never arrive, so the resent frame is swallowed and the
       receiver locks inside its payload.
     - high
     - A TAP abort clears the receiver and goes straight to resume wait, where
       only a RESUME frame after two IDLE nibbles is recognized. Skipping by
       length is used only where the rest of the frame will still arrive.
     - ``make top-short-tap_abort``, ``make top-short-cw_trst``,
       ``make unit-cwframe``
   * - DR-2
     - ``i_rst_n`` alone zeroes the FIFO read pointer while the write pointer
       stays at 13, or TRST alone flips a request toggle, so stale nibbles or
       a phantom register write appear.
     - high
     - Each side resets only its own pointers and toggles. The other side
       ignores the crossing while the synchronized reset indication is set and
       then realigns to the synchronized value without a transfer.
     - ``make unit-afifo``, ``make unit-xhs``, ``make jtag-trst_config``,
       ``make jtag-trst_cwdata``, ``make jtag-rst_config``,
       ``make jtag-rst_cwdata``, ``make top-short-trst_mid``,
       ``make top-short-core_reset_mid``, ``make top-short-core_reset_tap``
   * - DR-3
     - Pattern 13 fails its CRC while 14 and 15 are already streaming, and
       they are captured before 13 is resent, so the MISR order and the first
       failing index are wrong on a good die.
     - high
     - After an error the receiver drops every frame until a RESUME frame
       whose counts match the receiver's. The RESUME carries a CRC-16 over
       its counts, and a dropped payload ends the wait with a probability of
       at most 2^-40 at each position. The capture count wraps modulo 65,536
       and keeps the order protected for any number of patterns.
     - ``make top-short-crc_retry``, ``make top-short-random_mix``,
       ``make top-short-false_resume``, ``make top-short-false_resume_zero``,
       ``make top-short-resume_soak``, ``make top-short-capture_wrap``,
       ``make unit-lpct``, ``make model`` (frame retry model)
   * - DR-4
     - The 1,200 masked shifts after a suppressed capture still advance the
       MISR, so every later expected signature fails after one channel bit
       error.
     - high
     - The MISR holds through every unload without a captured response,
       including the first unload after taking the path.
     - ``make top-short-crc_retry``, ``make unit-misr``
   * - DR-5
     - A quiesce timeout aborts the session and the controlled reset sequence
       resets a chirp sequencer that never quiesced.
     - high
     - The reset sequence runs only if scan enable rose in the session.
       The quiesce timeout counts exactly from ``o_quiesce_req`` and drops
       the request before an acknowledge can raise scan enable.
     - ``make lbist-dr5_quiesce_timeout``, ``make lbist-ack_drop``,
       ``make unit-lbist_seq``, ``make unit-occ``
   * - DR-6
     - A wake request during the diagnosis re-run turns FAIL into ABORTED, a
       defect after the last checkpoint is reported as not reproduced, and one
       checkpoint table is compared against the wrong session.
     - high
     - FAIL latches at the first mismatch and nothing clears it. The final
       signature is the last window. The table carries its session index.
     - ``make lbist-dr6_first_fail_latched``, ``make lbist-dr6_window``,
       ``make lbist-dr6_tail_window``, ``make lbist-dr6_short_session``,
       ``make lbist-dr6_not_reproduced``, ``make lbist-dr6_rerun_abort``,
       ``make lbist-dr6_other_tag``, ``make lbist-dr6_diag_off``
   * - DR-7
     - A sparse pattern coded at 51:1 brings stream bits faster than the
       chains can take the decoded data, and the backlog grows with every
       pattern.
     - high
     - The stream obeys a rate rule, the compressor pads, and a FIFO overflow
       is a load error.
     - ``make unit-cwframe`` (zero backpressure cycles on worst-case
       streams), ``make top-short-cw_long_run``, ``make compress-sample``
       (rate rule checked on every compressed stream)
   * - DR-8
     - A multi-nibble LINEAR header squeezes the warm-up to 2 to 6 nibbles,
       or a 16-nibble warm-up breaks the L + C + 8 period budget.
     - medium
     - A one-nibble header from a distance-2 code, and the next frame's
       header and warm-up overlap the CRC check and capture, so W = C + 3
       fits the budget.
     - ``make top-long-period``, ``make top-short-period_single``,
       ``make encoder-sample``
   * - DR-9
     - A new mask in linear mode needs a CONTROL frame of at least 12
       nibbles, so the pattern takes L + 17 or more.
     - medium
     - The LINEAR header can take the mask from 16 phase-shifter outputs at
       the last load step, solved by the encoder with the load.
     - ``make top-short-mask_new_encoded``, ``make top-short-mask_modes``
   * - DR-10
     - Injector data for a linear pattern, codeword-compressed for TDI,
       decodes into 38 slices and is refused as a load underflow.
     - medium
     - A CODEWORD frame names its destination, chains or ring injectors.
     - ``make top-short-cw_ring``, ``make top-short-cw_random_mix``
   * - DR-11
     - CODEWORD load 10 fails after 500 of 1,200 shifts. The 700 slices of
       response 9 still in the chains are never compacted, so the signature
       depends on where the error fell.
     - high
     - A load error before the last load shift runs the remaining shifts
       with zero slices, so the previous response is unloaded in full. Only
       the capture is suppressed and only the next unload is masked.
     - ``make top-short-tap_abort`` (TAP reset in mid-load of a LINEAR
       frame), ``make top-short-cw_trst`` (TRST in the second load of a
       CODEWORD frame), ``make model`` (variant without the zero-slice
       finish fails)
   * - DR-12
     - Load 10 fails its CRC while a CONTROL frame with an expected signature
       is in flight, so the compare runs on a MISR without response 10. A bad
       CONTROL frame that should have masked an X group lets X into the MISR.
     - high
     - Every frame, load and control error leads to resume wait. RESUME
       carries the control commit count beside the pattern index, and a
       control error does not mask the next unload.
     - ``make top-short-control_crc``, ``make top-short-crc_retry``,
       ``make model``
   * - DR-13
     - A chain of 1,170 cells passes the first 30 bits of load 10 through to
       the MISR before the CRC nibbles arrive, so a corrupted and later
       resent load still changes the signature.
     - high
     - Unload bits at or beyond a chain's own length are forced to zero, from
       the ``CHAIN_LENGTHS`` parameter, in the RTL and in the model. The
       testbench CUT has unequal chains.
     - ``make top-short-load_corrupt_retry``, ``make unit-xmask``
   * - DR-14
     - After one TAP register write, TCK stops and ``i_rst_n`` pulses. The
       core's toggle copy resets while the TAP's stays, so the core repeats
       the write and starts an unrequested test.
     - high
     - On leaving reset the core loads its read pointer and toggle copies from
       the synchronized TAP values before it takes any transfer.
     - ``make jtag-rst_no_repeat``, ``make unit-xhs``, ``make unit-afifo``
   * - DR-15
     - A core reset during a test returns the CUT to functional mode with
       pseudo-random scan data in its flops.
     - high
     - ``o_cut_rst_n`` is low while the core is in reset and for 16 cycles
       after, with scan enable low and the CUT clock running.
     - ``make jtag-rst_cut``, ``make top-short-core_reset_mid``,
       ``make unit-occ``
   * - DR-16
     - The reset indication asserted without synchronization reaches
       synchronous flops with a setup violation, so some flops see it and
       others do not.
     - medium
     - Reset indications are asserted and released through synchronizer
       flops (two stages) and pointers and toggles use three stages, so the
       indication never arrives after a pointer movement of the same reset.
       A domain's own reset is still asserted at once into its synchronous
       flops, because every one of them is reset while it lasts and none
       keeps running on a half-reset state.
     - ``make unit-afifo``, ``make unit-xhs``, ``make unit-sync``
   * - DR-17
     - A wake request or CTRL.STOP in the first cycle of a quiesce request,
       with ``i_quiesce_ack`` at the first or second edge of
       ``o_quiesce_req``, lets ``o_scan_en`` rise, and the controlled reset
       sequence then resets a CUT that never left functional mode.
     - high
     - The sequencer withdraws its request in the cycle of the abort once the
       clock controller holds it, so an abort taken at or before the edge of
       the acknowledge wins. The rule is given in cycles in the specification.
     - ``make lbist-abort_before_ack`` (50 pairings at the pins),
       ``make unit-lbist_seq``
   * - DR-18
     - With QUIESCE_TIMEOUT = 1, a run whose request meets the tester's in
       the same cycle ends with cause QUIESCE instead of REFUSED.
     - medium
     - The quiesce timeout counts only edges at which the clock controller
       holds the request for the run.
     - ``make lbist-timeout_one_meets_tester``, ``make unit-lbist_seq``
   * - DR-19
     - A run times out three cycles before the tester asks for the path. The
       tester takes the path after the run's release, and the run stays busy
       until the tester gives the path back.
     - medium
     - The run also ends when the clock controller has given the path to the
       tester. The holder codes of the two owners differ in two bits, so one
       flip cannot end a run early.
     - ``make lbist-timeout_one_meets_tester``
   * - DR-20
     - The tester writes CTRL.CLEAR through CONFIG during an LBIST session.
       The clear resets the session's MISR, so a good die fails. A MASK write
       or a leftover CONTROL effect can reach the LBIST path the same way.
     - high
     - While the LBIST manager holds the path, CTRL.CLEAR and MASK writes are
       refused with the error bit, channel data and pending CONTROL effects
       are dropped, and each refusal sets the refused flag of STATUS.
     - ``make lbist-tester_blocked``, ``make lbist-tester_clear_during_run``,
       ``make unit-lpct``
   * - DR-21
     - A flip of ``second_pulse_r`` in the clock controller or of the
       sequencer's ``capture_start_r`` drops or adds a capture pulse, which no
       stuck-at signature shows, so the session reports PASS.
     - high
     - ``sc_fdm_capture`` counts the pulses of the CUT clock gate in every
       capture window against the holder's configuration and requires a whole
       load before an LBIST capture. A difference sets the alarm.
     - ``make unit-fdm_capture``, ``make lbist-fdm_second_pulse``,
       ``make lbist-fdm_capture_start``, ``make fault-campaign``
   * - DR-22
     - A flip of ``lbist_blocked_r`` or ``refused_seen_r`` reports the run done
       about 36 cycles before the CUT reset sequence ends, and a flip of
       ``cut_rst_n_r`` releases the CUT early.
     - high
     - Two counters time the CUT reset and ``o_cut_rst_n`` rises only when both
       have ended. A refusal ends the run only when the holder confirms it.
       A disagreement of the counters sets the alarm.
     - ``make unit-lbist_seq``, ``make unit-occ``, ``make unit-fdm``,
       ``make formal`` (clock controller), ``make fault-campaign``
   * - DR-23
     - ``chain_last_r`` and ``chain_response_r`` of the sequencer are in no
       partition, because the proof of LB_LOAD with them does not finish, so
       their flips are never checked.
     - low
     - The partition LB_CAPTURE holds them with the capture request flags,
       and its proof takes seconds.
     - ``make fdm-table``, ``make jtag-fdm_lb_capture``
   * - DR-24
     - The hold, settle and blocked logic of a crossing side is written twice,
       in ``sc_xhs`` and ``sc_afifo``, so a change to one copy can make the
       FIFO and the handshakes realign at different times after one reset.
     - low
     - One unit, ``sc_xside``, serves every crossing side.
     - ``make formal`` (FIFO and handshakes), ``make unit-afifo``,
       ``make unit-xhs``
   * - DR-25
     - The input FIFO overflows inside a CONTROL payload. Nothing showed that
       the frame then commits nothing and leaves the next unload as it was.
     - medium
     - The overflow is a load error that commits nothing and leaves the next
       unload as it was, and the receiver waits for RESUME, as specified.
     - ``make top-short-overflow_in_control``, ``make model-test``
   * - DR-26
     - A TAP write of TABLE_INDEX in the setup phase of an APB read of
       TABLE_DATA makes ``o_prdata`` come from the RAM output in the same
       cycle. Clock latency, the RAM's 5.1 ns access and the read mux then
       exceed the output budget at the slow corner after routing.
     - high
     - A read of TABLE_DATA takes one wait state. Its first access cycle
       captures the entry into a register, which drives ``o_prdata`` in the
       second, so no RAM output reaches a port.
     - ``make unit-lbist_regs``, ``make lbist-regs_table``, ``make synth``,
       ``make pnr``
   * - DR-27
     - On a CUT with a defect, a flip of the sequencer's
       ``final_equal_valid_r`` before the final compare lets the session be
       decided from the compare of the previous session, or from the reset
       value, so the detected defect reads PASS.
     - high
     - The final compare reads "not equal" after a core reset and at every
       seed load, so a compare flag raised too early gives FAIL.
     - ``make lbist-stale_final_compare``, ``make fault-campaign`` (no flip
       of ``final_equal_valid_r`` ends in a reported pass)
   * - DR-28
     - A flip of the sequencer's ``capture_pending_r`` while no capture is
       requested, in the quiesce state or after a session, leaves the run in
       NEXT waiting for a capture that never completes. The watchdog counts
       only within a session and LB_CAPTURE does not see the state, so the
       run never ends, with ``o_scan_en`` high and no CUT reset.
     - high
     - The wait in NEXT is limited to 255 cycles, far above the longest
       drain of a fault-free run. At the limit the run aborts with cause
       WATCHDOG. A partition of the flag with the state bits was not taken,
       because a re-run stopped at a checkpoint mismatch enters NEXT with its
       capture still in flight. The flag is legal there, so the partition
       would catch only the quiesce case.
     - ``make lbist-fdm_capture_pending``, ``make fault-campaign`` (every
       run ends)
   * - DR-29
     - A flip of the clock controller's ``quiesce_req_r`` after the end of a
       run's release, in the cycle in which the path is free and the LBIST
       sequencer still waits for it in RELEASE, leaves ``o_quiesce_req`` high
       for good when no state without a holder drives it low. The sequencer
       never sees the path idle, so the alarm is set but STATUS.BUSY and the
       path are held until the next core reset.
     - high
     - The quiesce request and scan enable are loaded from the next state at
       every edge, and the holder and release flag are cleared while the path
       is free, so a flip of any of them while the path is free is undone at
       the next edge and the alarm reports it. An illegal state code releases
       the path through the release state. The LBIST sequencer and the
       memory BIST run control (``request_r``, ``busy_r``) clear their busy
       flag and path request while idle, and the memory BIST sequencer
       returns an illegal ``state_r`` code to idle.
     - ``make lbist-fdm_quiesce_request``, ``make lbist-fdm_idle_flags``,
       ``make top-short-mbist_quiesce_flip``, ``make mbist-idle_request_flip``,
       ``make mbist-idle_busy_flip``, ``make mbist-seq_state_flip``,
       ``make unit-occ``,
       ``make formal`` (clock controller), ``make fault-campaign`` (every
       flip of ``u_occ.quiesce_req_r`` detected and its run ended)
   * - DR-30
     - The APB4 read data leave the block in the cycle of the access, through
       the read multiplexer of a page and the page merge, so the routed core
       clock of the layout with the memory BIST misses its setup target at
       ``o_prdata`` at the slow corner.
     - high
     - The completer answers every read with exactly one wait state and
       drives ``o_prdata``, ``o_pready`` and ``o_pslverr`` from flops. Writes
       keep no wait state, so their verdict is taken in the setup phase,
       where a start event counts as a run in progress. TABLE_DATA reads fit
       the same wait state, because the entry is read ahead.
     - ``make top-short-apb_waits``, ``make unit-lbist_regs``,
       ``make unit-mbist_regs``, ``make synth``
   * - DR-31
     - The tester clears ATE_EN in the cycle of a pattern's CRC decision or
       the next one. The capture count went up at the decision, which reaches
       the clock controller two cycles later, the receiver dropped the
       decision in flight, and the clock controller released the path from
       the fall settle without a capture pulse. STATUS then counted a
       pattern whose capture never happened, and the tester resumed after
       it.
     - high
     - The clock controller reports the last capture pulse of a taken
       decision, and the capture count of the tester's path and
       PROGRESS.PATTERNS both count that pulse, for LINEAR, CODEWORD and
       LBIST loads alike. A take decision after the last load shift is owed
       to the clock controller, which holds the release for it while the
       tester still owns the path. The RESUME compare waits for the captures
       in flight.
     - ``make top-short-release_sweep`` (ATE_EN cleared in every cycle around
       the decision, LINEAR and CODEWORD, single and double pulse),
       ``make unit-lpct``, ``make unit-occ``
   * - DR-32
     - TRST is not driven in the car. At power-up only ``i_por_n`` and
       ``i_rst_n`` were asserted, and the TAP controller, the instruction
       register, the instrument network with its parity flop and the TAP
       sides of the crossings kept their random state. ``o_fault`` rose with
       a false parity alarm, ``o_tdo_en`` was high when the controller woke
       in Shift-DR, and an instruction of all zeros selected EXTEST.
     - high
     - ``i_por_n`` resets the whole TAP domain together with TRST, at once
       and without TCK, and is released as TRST is. A core reset alone still
       leaves the TAP domain as it is.
     - ``make top-short-power_up-1`` to ``-8`` (eight random initial
       states), ``make gls-synth-power_up`` (from X on the netlist),
       ``make unit-tap``, ``make unit-ijtag``
   * - DR-33
     - Synthesis merges flops that load the same value. The stage pulse of
       the memory BIST register file and its second copy became one flop, so
       check 20 of the fault detection was constant 0 in the gates. Equal
       flops of the partitions LB_SESSION, SEQ_CAPTURE, MB_CTL_RUN and
       MB_FUSE_READ were merged too, so one flip changed two flops of a
       partition together.
     - high
     - One flop of each such pair holds the complement, and the three equal
       pulses of LB_SESSION get distinct inputs. ``make synth`` and ``make
       pnr-check`` check the synthesized netlists: both flops of every copy
       check and every partition flop exist as flops of their own, and no
       comparison is constant.
     - ``make synth``, ``make pnr-check``, ``make unit-mbist_regs``
   * - DR-34
     - A wake request or STOP taken after the last capture pulse of pattern
       ``k``, during the rise settle, released the path before the clock
       controller reported the capture window closed. PROGRESS.PATTERNS read
       ``k - 1`` although the CUT had received ``k`` captures.
     - medium
     - PROGRESS.PATTERNS counts a capture at its last pulse (DR-31).
     - ``make lbist-abort_progress`` (468 aborts from the last pulse to the
       next shift), ``make unit-lbist_seq``
   * - DR-35
     - The owner decode ``owner == OWNER_ATE`` fed the TCK synchronizer as
       a gate of two flops. When the owner switched from none to the memory
       BIST, the decode could pulse and the TAP saw the tester as owner for
       one TCK cycle.
     - medium
     - The decode is a flop of the core clock, which the synchronizer
       samples. ``make synth`` checks that the first stage of every
       synchronizer is fed from a flop, a constant or a port.
     - ``make synth``
   * - DR-36
     - The March sequencer held the write data of its request as the
       background bit repeated over 64 flops. Synthesis merged them into
       three flops standing for 24, 8 and 32 bits of the request parity
       group, so a flip of any of them changed an even number of the group's
       bits, and check 23 (sequencer check error) missed it in the gates.
     - high
     - The request stores its write data as one bit, the background value of
       the operation, and the sequencer widens it to the memory width at its
       output. The request range check covers the address only. The netlist
       check of ``make synth`` and ``make pnr-check`` fails when one flop
       holds an even number of bits of a parity group.
     - ``make synth``, ``make pnr-check``
   * - DR-37
     - TRST and the power-on reset were combined in ``sc_top`` and again in
       ``sc_tap``. Synthesis made one ``sg13g2_and2_1`` of the two, which
       drove about 540 reset pins with 17.8 ns of slew, and the recovery
       checks of ``make synth`` failed by 1.460 ns at the slow corner.
     - medium
     - ``sc_top`` builds the TAP-domain reset once, in the reset cell wrapper
       ``sc_rst_and``, and ``sc_tap`` takes it as its only reset. The SG13G2
       version of the wrapper is a library AND gate followed by
       ``sg13g2_buf_16``, which keeps the reset out of the mapped logic and
       free of glitches and drives its reset pins. Recovery at the
       TAP-domain flops is +12.793 ns.
     - ``make synth-check``
   * - DR-38
     - The checkpoint RAM macro needs about 1 ns of hold time at its inputs
       at the slow corner, more than a path from a flop through a few gates
       gives, so hold at the macro inputs fails without added delay.
     - medium
     - The SG13G2 RAM wrapper puts one delay cell (``sg13g2_dlygate4sd3_1``)
       on each of the 75 macro inputs, and the layout keeps them through the
       removal of the synthesis buffers (syn/pnr/keep.tcl).
     - ``make synth-check`` (+0.062 ns at the macro inputs), ``make pnr``
       with ``make pnr-check`` (layout run 13: +0.146 ns at the slow corner
       and +0.063 ns for the core clock at the fast corner, the macro inputs
       included)
   * - LW-1
     - The memories are clocked from ``o_cut_clk``. During an LBIST shift only
       every second pulse reaches them, so half the March operations are lost
       and good memories fail. With a free-running memory clock the CUT
       captures MBIST read data and LBIST fails.
     - high
     - The memory BIST is a third owner of the scan path. It asks the clock
       controller for the path, runs the quiesce handshake and tests only
       while it holds the path with the acknowledge, and the collars' test
       selects stay low otherwise. A request refused because the tester or
       LBIST holds the path sets STATUS.REFUSED and runs nothing. The clock
       controller keeps the CUT clock passing and scan enable low while the
       memory BIST holds the path, and releases it without a CUT reset.
       Requests in one cycle are taken in the order tester, memory BIST,
       LBIST. LBIST and the tester are refused while the memory BIST holds
       the path, and the memory BIST while either of them does.
     - ``make unit-occ``, ``make formal-sc_occ-ownership``,
       ``make formal-sc_occ-pulses``, ``make formal-sva-occ`` and
       ``make unit-fdm_capture`` (clock controller and capture pulse check);
       ``make mbist-refused``, ``make mbist-ack_lost``,
       ``make mbist-wake_quiesce`` (memory BIST against a clock controller
       stub); ``make top-short-mbist_lbist_refused``,
       ``make top-short-mbist_refused``, ``make top-short-mbist_keyon``,
       ``make top-short-mbist_start_tie``,
       ``make top-short-mbist_quiesce_timeout`` (at the pins of ``sc_top``,
       with scan enable and the chain inputs checked quiet in every
       top-level memory BIST test)
   * - LW-2
     - An alarm is cleared by ``i_rst_n`` while the back end runs. The repair
       words reset to no repair, both defective rows are in use until the
       fuse reload, and the soft repair is gone until the next key-on, with
       no fault raised.
     - high
     - The repair words and their parity bits are reset only by
       ``i_por_n``, after which the fuse record is loaded. A core reset keeps
       them and their parity check. Register writes to repair words are
       staged and applied at the start of the next run.
     - ``make mbist-core_reset``, ``make mbist-staged_write``,
       ``make unit-mbist_fuse``, ``make top-short-mbist_core_reset``,
       ``make top-short-mbist_staged``
   * - LW-3
     - Three stuck IOs overflow every sub-analyzer early in run 1. A wake
       request then aborts the run, the memory reports ABORTED, the fault line
       stays low and the back end uses a memory with known bad cells.
     - high
     - FAIL latches as soon as every sub-analyzer of a memory has overflowed,
       and an abort never changes it. An abort after fails that no verified
       repair covers reports ABORTED WITH FAILS. Both drive the fault line.
     - ``make mbist-wake_overflow``, ``make mbist-wake_fails``,
       ``make mbist-wake_verify``, ``make mbist-overflow_fail``,
       ``make top-short-mbist_abort_overflow``,
       ``make top-short-mbist_abort_fails``,
       ``make top-short-mbist_wake_overflow``
   * - LW-4
     - A retargeter shifts the last value back into the register-access TDR
       when it passes through or closes SIB_MBIST. The Update-DR re-sends an
       old REPAIR write over a verified soft repair, or an old START.
     - high
     - The TDR issues an access only when its tag bit differs from the tag of
       the last accepted access. SIB_MBIST hosts the TDR, the ICL describes
       the tag and the PDL procedures flip it for each access.
     - ``make unit-mbist_tdr`` (scans with the same tag issue nothing, a
       flipped tag issues exactly one access); ``make unit-ijtag``
       (pass-through scans and closing SIB_MBIST with the TDR on the path);
       ``make top-short-mbist_ijtag`` (scans through the open TDR and the
       closing scan after a staged write issue nothing),
       ``make top-short-mbist_ijtag_record`` (scans with the accepted tag
       after a tester run start nothing)
   * - LW-5
     - The fuse maps spare row 0 over row 37. A field fail read at row 37
       lies in the spare row, but the analysis treats it as covered,
       allocates nothing, and the verify run fails a repairable memory.
     - medium
     - Spares used by the repair in use count as used but cover nothing: a
       fail at a replaced row needs a spare IO, a fail in a replaced IO needs
       a spare row. The reference model uses the same rule, and the random
       fail maps include maps that start from a fuse repair and maps with
       faulty spares.
     - ``make mbist-lw5_fuse_row``, ``make mbist-faulty_spare``,
       ``make unit-mbist_bira``, ``make model-mbist``,
       ``make top-short-mbist_fuse_row``, ``make top-short-mbist_fuse_status``,
       ``make top-short-mbist_faulty_spare``
   * - LW-7
     - One analyzer serves the memories in turn. A retention fail in the last
       read element of memory 0 reaches the analyzer about six cycles after
       its read, when memory 1 has already started and the analyzer has been
       cleared. Memory 0 loses the fail, so its verify run fails a repairable
       memory, and memory 1 gets a phantom fail that wastes a spare or
       overflows.
     - high
     - A memory-end marker travels down the compare pipeline with the last
       operation of each memory. The result register of the memory is written
       and the analyzer is loaded with the next memory's repair word when the
       marker leaves the compare stage, with no gap between memories. Every
       fail word carries its memory index, and a fail word or marker of
       another memory raises the analysis check of the fault detection.
     - ``make mbist-switch_fails`` (a fail in the last read of each memory
       and in the first read of the next, for every pair of consecutive
       memories that a selection can give, with March C- and with a read-only
       element in both address orders); ``make mbist-switch_abort`` (a wake
       request in each cycle from 8 before to 8 after the last read of
       memories 0, 1 and 2); ``make mbist-analysis_check`` (a fail word
       with the index of another memory raises the analysis check);
       ``make mbist-verify_split``,
       ``make top-short-mbist_unrepairable``,
       ``make top-short-mbist_each_result`` (repair decision of each memory
       with the shared analyzer); ``make model-mbist``
