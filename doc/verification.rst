Verification
============

The design is verified against one transaction-level reference model in C,
which is written from the interface specification and called over DPI-C. The
SystemVerilog testbenches drive ``sc_top`` through its pins, feed every stream
nibble that the design receives to the model in the same order, and compare
chain contents, status and signatures with it. Where the model and the RTL
disagree, the interface specification decides which one is fixed. Unit
testbenches check each unit against reference code that is written in the
testbench from the specification. Every simulation runs in Verilator with
concurrent assertions on and from random initial state
(``+verilator+rand+reset+2``, fixed seed 1 unless stated).

Reference model
---------------

The model (dv/model) holds the ring generator and phase shifter, the CRC-16,
the frame receiver with all error rules and resume wait, the mask register,
the per-chain length cut-off, the compactor, the MISR and its compare, the
status counters, the TAP controller, stream builders for every frame type,
the GF(2) encoder and the compressor. The compressor follows the greedy
retargeting heuristic of *Design for Testability, Debugging and
Reliability* (chapter on the embedded compression architecture, section
"Heuristisches Retargeting-Werkzeug"):
it chooses the dictionary from the most frequent data words, encodes each
pattern greedily with dictionary, run-length and literal codewords, and
rewrites dictionary entries where that pays. It also holds the capture function of the testbench's CUT,
so the CUT model and the model compute responses with the same function. X
cells carry an unknown flag in the model and a random value in the CUT model,
and the model reports an error if an unknown bit would reach its MISR
unmasked. A leak in the RTL therefore shows as a signature mismatch.

The encoder solves each pattern's care bits, and the 16 mask bits of mask mode
new, for the 4 x (W + L) injected variables by incremental Gaussian
elimination over bit-packed rows, and checks each solution by simulating the
ring and phase shifter again.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - Testbench
     - Contents
   * - dv/unit/<unit>
     - one per unit (sync, afifo, xhs, tap, crc16, ring, xmask, cmp, misr,
       occ, cwdec, lpct, fdm) and one for CODEWORD frames through the
       receiver (cwframe), each against reference code in the testbench
   * - dv/tb
     - ``sc_top`` in two builds (short unequal chains of 20 to 32 cells with
       L = 32, long chains of 1,150 to 1,200 cells with L = 1,200), a TAP
       bus-functional model, a channel driver, a CUT model with X cells and
       defects, a functional-side model, an APB4 requester and the invariant
       monitors
   * - dv/tb_jtag
     - ``sc_top`` driven through its TAP pins against the model's TAP
       controller every TCK cycle, with a boundary-scan register model
   * - dv/tb_jtag/openocd
     - a remote_bitbang server around the Verilator model, scanned by OpenOCD

Tests
-----

.. list-table::
   :header-rows: 1

   * - Make target
     - What it checks
   * - ``unit-*``
     - each unit against its reference, with random stimulus, resets in
       mid-traffic and an access in the first cycle after each reset
   * - ``model-test``
     - the model's pieces against hand-worked values (CRC check value
       ``16'h29b1``, ring and MISR steps, frames, error paths, saturation)
   * - ``polys-check``
     - with galois: the ring's characteristic polynomial, computed from its
       transition matrix, is primitive of degree 64 and equals the table; the
       MISR polynomial is primitive; ring and MISR sequences match the model
   * - ``encoder-sample``
     - the encoder target on 40 patterns per density
   * - ``top-short-linear_chan``, ``top-long-linear_chan``
     - LINEAR patterns from the channels, chain data equal to the model bit
       for bit before every capture, status and signature equal to the model
   * - ``top-short-linear_tap``, ``top-long-linear_tap``
     - the same with frames sent through CWDATA (TAP-only patterns)
   * - ``top-short-mask_modes``
     - hold, new, full and CONTROL MASK with X cells in the CUT
   * - ``top-short-mask_new_encoded``
     - mask bits solved by the encoder with the load and latched from the
       ring
   * - ``top-short-compare_pass``, ``top-short-compare_fail``
     - signature compare pass, and fail with the right first failing index
       and mismatch count for an injected defect
   * - ``top-short-crc_retry``
     - CRC error: capture suppressed, pattern not counted, MISR held through
       the next masked unload, frames in flight dropped, wrong RESUME refused,
       resend gives the error-free signature
   * - ``top-short-load_corrupt_retry``
     - corrupted load nibble near the end of a load on chains shorter than L,
       then retry; the signature equals the error-free one
   * - ``top-short-control_crc``
     - CONTROL CRC error: nothing committed, resume wait, resend
   * - ``top-short-tap_abort``
     - TAP reset in the middle of a TAP-sourced load: the previous response is
       compacted in full and the final signature equals the error-free one
   * - ``top-short-trst_mid``, ``top-short-core_reset_mid``,
       ``top-short-core_reset_tap``
     - TRST alone and core reset alone in mid-traffic, followed by an access
       in the first cycle after the reset ends
   * - ``top-short-ack_drop``
     - quiesce acknowledge falling while the tester owns the path
   * - ``top-short-random_mix``
     - random streams with errors, a slow TAP source and resets under traffic
   * - ``top-long-period``
     - the linear pattern period with continuous channels against L + C + 8
   * - ``top-long-encoded``
     - encoded patterns at 2% and 3% care bits through the RTL, chains checked
       bit for bit
   * - ``jtag-idcode``, ``jtag-tlr_walk``, ``jtag-random_walk``
     - IDCODE, BYPASS, IR capture, five TMS high from each of the 16 states,
       a random TMS walk against the model
   * - ``jtag-bsr``
     - SAMPLE/PRELOAD and EXTEST against the boundary-scan register model
   * - ``jtag-config``, ``jtag-status``, ``jtag-cwdata``
     - register access, refusals, dropped flag, STATUS snapshots, CWDATA
       capture bits
   * - ``jtag-trst_*``, ``jtag-rst_*``, ``jtag-both_resets``
     - resets of one domain alone and of both, in mid-access and in
       mid-stream, each followed by an ordinary access; a core reset never
       repeats a TAP write; the CUT reset window after a core reset
   * - ``jtag-openocd``
     - OpenOCD scans BYPASS, IDCODE, VERSION through CONFIG and STATUS
   * - ``top-short-cw_chains``, ``top-long-cw_chains``, ``top-short-cw_tap``
     - ATPG-like pattern sets with zero, one and repeat fill, compressed by
       the model's greedy retargeting compressor into CODEWORD frames for the
       chains, from the channels and through CWDATA, MASK codewords hiding X
       sources, chains bit for bit
   * - ``top-short-cw_ring``
     - encoded patterns played into the ring injectors by CODEWORD frames,
       mask mode new
   * - ``top-short-cw_corners``
     - a dictionary write in the middle of a load and runs across load
       boundaries (the test fails if either never happens)
   * - ``top-short-cw_crc_last``, ``top-short-cw_crc_last_tap``,
       ``top-short-cw_crc_length``
     - a CRC error on a load's last codeword, including a corruption that
       changes the codeword's length, with frames in flight, RESUME and a
       resend that gives the error-free signature
   * - ``top-short-cw_trst``, ``top-short-cw_core_reset``
     - TRST in Shift-DR with data in the decoder, and a core reset in a
       CODEWORD frame
   * - ``top-short-cw_long_run``, ``top-short-cw_random_mix``
     - 2,048-bit runs at the channel rate, and random mixes of every frame
       type with errors and source changes
   * - ``top-short-abort_zero_fill``, ``top-short-stale_resume``,
       ``top-short-resume_after_commit``, ``top-short-resume_hunt``
     - the cases that the protocol models found
   * - ``unit-cwframe``
     - CODEWORD frames through the receiver and the real decoder on long
       worst-case streams; prints the backpressure cycles of the decoder and
       the receiver, which must be 0
   * - ``compress-sample``
     - the compressor on ATPG-like sets, with an independent check of the
       rate rule on every stream and the decoded loads read back
   * - ``unit-fdm``, ``jtag-fdm_*``
     - every partition with a value outside its table, every parity input,
       alarm latency, latching and release by reset only, at unit level and
       through the pins
   * - ``fdm-table-hash``
     - the committed table of reachable values was made from the current RTL
   * - ``tables-check``, ``regs-check``
     - the constant tables match their generator, and the register header
       matches the package

Invariants
----------

.. list-table::
   :header-rows: 1

   * - Invariant
     - Where it is checked
   * - chain data equals the model bit for bit
     - CUT model before every capture, in every top-level test
   * - no X reaches the MISR once masks are set
     - model unknown flags with random X values in the CUT, compared through
       the signature, in the mask and random tests
   * - scan enable never rises without the quiesce acknowledge
     - concurrent assertion in sc_occ and port monitors in both top-level
       testbenches
   * - five TCK with TMS high reach Test-Logic-Reset
     - ``jtag-tlr_walk``, ``unit-tap`` and an assertion in sc_tap
   * - sc_fdm never fires without a fault
     - an assertion bound into ``sc_top`` in both top-level testbenches, on in
       every test that does not inject a fault

Mutants
-------

The mutant table holds deliberate test bugs: one-line faults drawn with
``shuf`` across the units, half in control logic, each applied to a copy of
the RTL and run against its catching unit test by ``make mutants``. Of the 32
rows, 31 are killed. M10 survives and is waived as equivalent, because the
changed comparison gives the same segment length at the only value where the
two differ.

Protocol models
---------------

The frame, CRC and RESUME exchange between tester and receiver is checked with
two Murphi models under ``make model`` (Rumur, outside CI). Their sizes,
findings and the decisions they forced are in the protocol models document.

LBIST testbench
---------------

The LBIST manager is verified at the pins of ``sc_top`` by its own testbench
in dv/tb_lbist, built once with Verilator (``make lbist-build``) and run once
per test with ``+test=<name>``. Every test is a make target ``lbist-<name>``,
and ``make lbist`` runs them all and prints the number passed and failed. The
build uses 128 unequal chains of 16 to 28 cells, and sessions load them with
L from 28 to 32, so the per-chain cut-off of the unload is exercised in every
session.

The testbench contains:

- an APB4 requester with setup and access phases, which fails a test on a
  wait state and returns ``PSLVERR`` to the test;
- the TAP bus-functional model of dv/tb for LBIST, CONFIG and STATUS scans;
- a functional side that acknowledges the quiesce request after a
  programmable delay or never, and drivers for ``i_wake_req`` and
  ``i_lbist_start``;
- a CUT model whose capture applies the model's capture function and the
  defects scheduled by pattern and run, with X cells in groups that every
  session masks;
- pin checks and the fault detection check of dv/common, bound into
  ``sc_top`` as in the other testbenches.

Expected values
~~~~~~~~~~~~~~~

Before a run, the test asks the LBIST session model for the signature and
checkpoints of every enabled session without defects and programs them as
EXPECT and the checkpoint table. It then schedules its defects in the model
and in the CUT and predicts each session from the model and the rules of the
interface specification: PASS or FAIL from the first run, and for a FAIL with
diagnosis enabled and the table tagged with the session, the re-run and its
first failing window. The prediction gives the order of runs that the CUT
must see, the RESULT of every session, STATUS, IRQ, ``o_irq``, ``o_fault``,
SIGNATURE, CHECKPOINT and PROGRESS. A session whose model signature lets an
unknown bit into the MISR stops the test, because its outcome would not be
defined. Nothing is compared with a value read from the design.

At the first pulse of every capture window the CUT compares each loaded cell
with the model's load bit for that pattern, so chain data equals the model bit
for bit in every session, re-run and abort. The CUT also fails a test on a
capture window with the wrong number of pulses, a capture before the load is
complete or after the flush, a pattern loaded but not captured, and a re-run
that goes on after the checkpoint that stops it.

Pin checks
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - scan enable
     - ``o_scan_en`` rises only after ``i_quiesce_ack`` was high in the
       cycle before, and is high only under ``o_quiesce_req``
   * - CUT clock before the acknowledge
     - ``o_cut_clk`` pulses in every cycle of a request until the
       acknowledge
   * - controlled reset
     - after a run in which ``o_scan_en`` rose, ``o_cut_rst_n`` is low once,
       for exactly TIMING.RESET_CYCLES cycles with scan enable low, and ends
       before ``o_quiesce_req`` falls. A CUT edge follows every cycle of it,
       and the first of these edges comes at least FALL_SETTLE cycles after
       ``o_scan_en`` fell, as a capture pulse does. In every other run, while
       the tester owns the path and in functional mode it stays high
   * - core reset
     - ``o_cut_rst_n`` sampled low through edge 18 and high from edge 19, with the
       CUT clock running
   * - functional mode
     - ``o_scan_en`` and ``o_chain_si`` zero and the CUT clock running
   * - pacing
     - at most 2L + F + R + 8 cycles between the first shifts of consecutive
       patterns of a session
   * - abort
     - no shift or capture pulse later than four cycles after a wake request,
       STOP write, watchdog or alarm is seen, except the capture of a
       launch-capture pair in progress

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Make target
     - What it checks
   * - ``lbist-session_pass``
     - one session with double pulse and X cells, all registers and pins at
       the end, RUNNING, SESSION, PROGRESS and STATUS read in the middle
   * - ``lbist-four_sessions``
     - four sessions with different seeds, L, masks and pulse modes started
       by ``i_lbist_start``, then two of them started by CTRL.START with the
       others reading NONE
   * - ``lbist-first_unload_flush``
     - one-pattern sessions that pass and fail, a defect seen only in the last
       pattern that must fail through the flush, random CUT contents before
       the first load
   * - ``lbist-status_irq``
     - a run with no enabled session, IRQ write-1-to-clear, ``o_irq`` and
       IRQ_EN, CLEAR, ``o_fault`` after a FAIL and its clearing by the next
       start
   * - ``lbist-signature_checkpoint``
     - SIGNATURE and CHECKPOINT after 600 and 512 patterns, CHECKPOINT read
       in the middle of the session
   * - ``lbist-dr6_first_fail_latched``
     - RESULT reads FAIL and ``o_fault`` is high during the re-run, the run
       goes on with the next session, the table and TABLE_INDEX are kept
   * - ``lbist-dr6_window``, ``lbist-dr6_tail_window``,
       ``lbist-dr6_short_session``
     - the first failing window for a defect from pattern 600 of 1,000
       (window 2), only in pattern 990 of 1,000 (window 3) and in a session
       of 100 patterns (window 0)
   * - ``lbist-dr6_not_reproduced``, ``lbist-dr6_rerun_abort``,
       ``lbist-dr6_other_tag``, ``lbist-dr6_diag_off``
     - a first-run defect only, a wake request in the re-run (DIAG UNKNOWN,
       RESULT FAIL), a table tagged with another session or not valid and
       DIAG_EN clear (no re-run, DIAG NONE)
   * - ``lbist-wake_quiesce``, ``lbist-wake_load``, ``lbist-wake_flush``,
       ``lbist-wake_release``
     - a wake request before the acknowledge (no CUT reset), in a load, in
       the flush, in the fall settle and in the CUT reset of the release
   * - ``lbist-wake_pair``
     - a wake request seen one edge before, at and after the launch edge of a
       double pulse: the pair is never split and completes once launched
   * - ``lbist-wake_compare``
     - a wake request from the last flush shift on, in steps: the session
       reads PASS or ABORTED, and never ABORTED after a PASS at an earlier
       step
   * - ``lbist-watchdog``
     - the watchdog restarts for each session and for the re-run, and stops
       a session at its count
   * - ``lbist-stop``, ``lbist-dr5_quiesce_timeout``
     - STOP in a load and before the acknowledge, a quiesce timeout of 200
       cycles with the request held for exactly 201 cycles, ``o_cut_rst_n``
       never low and no CUT pulse in test mode, and an acknowledge first
       sampled at edge 200 (in time) and at edge 201 (too late)
   * - ``lbist-ack_drop``
     - the acknowledge withdrawn in mid-run and in the rise settle: cause
       QUIESCE and the controlled reset
   * - ``lbist-alarm_mid_session``, ``lbist-alarm_at_start``
     - an unlisted decoder partition value in mid-session and before a start:
       every RESULT reads FAIL with cause ALARM, ``o_fault`` high, no path
       request with the alarm set, the alarm kept by CLEAR and released by
       the core reset
   * - ``lbist-refused``, ``lbist-ate_en_during_run``
     - a start while the tester owns the path, and CTRL.ATE_EN written during
       a run (refused flag, no ownership until the request is withdrawn)
   * - ``lbist-regs_reset``, ``lbist-regs_pslverr``, ``lbist-regs_range``,
       ``lbist-regs_busy``
     - reset values through APB and the TAP, every refusal rule, range checks
       after unlisted bits are dropped, writes refused while busy
   * - ``lbist-regs_table``
     - 256 entries written through TABLE_INDEX and TABLE_DATA and read back,
       the index wrap, a staged low word that stores nothing, the staged
       word at 0 after a reset and a table read in the first cycle after a
       core reset
   * - ``lbist-regs_apb_tap_meet``
     - an APB access swept cycle by cycle across a TAP access to the same
       register, for a TAP read or write against an APB read or write
   * - ``lbist-regs_start_write``
     - a SEED_LO write in the cycle of ``i_lbist_start`` is used by the run
   * - ``lbist-regs_same_cycle``
     - BUSY clear, STATUS.DONE and IRQ.DONE found edge by edge and required
       at the same edge, and an IRQ write of 1 in the cycle before, of and
       after the end of the run
   * - ``lbist-core_reset_mid``, ``lbist-trst_mid``
     - a core reset in mid-session (CUT reset, path released, registers at
       reset, the APB access ending at edge 1 refused and the one ending at
       edge 2 ordinary), ``i_lbist_start`` held high through a core reset
       (no run), and TRST in mid-session (the run passes, the TAP access
       right after TRST is ordinary)

From the pins the testbench cannot tell in which cycle a TAP access reaches
the register file, so ``lbist-regs_apb_tap_meet`` checks that every outcome is
a serial order of the two accesses, that the order changes once in the sweep
and that it changes at the same APB cycle for every pairing. CHECKPOINT is
checked only after a run of at least two windows, as checkpoint W - 2 of the
last session or the stopping checkpoint of a re-run, and the end-of-run values
of SIGNATURE, CHECKPOINT and PROGRESS are not checked after an abort. RESULT
words are compared whole, WINDOW included.

Not run yet
-----------

Coverage, formal proofs of the ordering and ownership properties, the
place-and-route flow and gate-level simulation are not run yet. The LBIST
manager is not built, so its sessions, the review findings DR-5 and DR-6, the
LBIST coverage target and the fault-injection campaign have no test yet.

Fault-injection campaign
------------------------

The campaign measures what a single-event upset in a control flop does to an
LBIST run. The requirement is that at most 1% of the flips that change the
outcome end in a reported pass. The testbench is in dv/campaign and is built
once (``make fault-campaign-build``).

Every flip is one run of ``sc_top`` from its pins: a core reset, one or two
sessions programmed through APB4, a start by CTRL.START, the flip, polling of
STATUS until BUSY falls, and a readout of the four RESULT words, STATUS,
SIGNATURE and ``o_fault``. The CUT has 128 unequal chains of 5 to 12 cells and
captures through the reference model's capture function, with X cells in two
groups that every session masks. Sessions have 8 to 32 patterns and L from 12
to 16, so a run takes 550 to 2,900 cycles, the longest with a diagnosis
re-run. The fault detection check of dv/common is bound into ``sc_top``, and
the RTL assertions are on except from the flip to the next core reset.

Configurations
~~~~~~~~~~~~~~

Ten consecutive flips share one configuration, drawn from the seed name and
the configuration index: the session slots, seeds, N, L, single or double
capture pulse and masks, TIMING, a quiesce acknowledge after 2 to 12 cycles,
QUIESCE_TIMEOUT of 64 and WATCHDOG at twice the longest session. Half of the
configurations enable the diagnosis re-run and tag the table with one of their
sessions. Even configurations have a fault-free CUT, so every session passes.
Odd configurations add one stuck-at cell in an unmasked group, chosen so that
the LBIST session model fails at least one session. EXPECT is always the
model's signature of the fault-free CUT.

Each configuration first runs without a flip. This golden run must match the
prediction from the model and the interface specification: the RESULT word of
every session, STATUS, SIGNATURE, ``o_fault``, the pins after the run and the
CUT shift pulses, capture pulses and CUT reset cycles. Any difference stops
the campaign, so every golden outcome is checked against the model and none
is taken from the design.

Flips
~~~~~

A flip chooses a register with equal weight among the targets below, then one
of its bits, then a cycle from the CTRL.START write to the rise of ``o_irq``
in the golden run. At the falling edge of that cycle the testbench writes the
register with that bit inverted, and the register keeps the value until its
next update. The testbench reads the register back and stops if it does not
hold the inverted value. Before the first configuration, a flipped seed bit of
an idle session and a flipped sequencer state must each set the alarm, and a
core reset must clear it.

.. list-table::
   :header-rows: 1

   * - Targets
     - Registers
   * - every flop of the 20 fault detection partitions of ``sc_fdm_pkg``
     - 138 registers of ``sc_lpct_rx``, ``sc_lpct_seq``, ``sc_lpct_ctl``,
       ``sc_lpct_regs``, ``sc_lpct_src``, ``sc_lpct_slice``, ``sc_occ``,
       ``sc_cwdec``, ``sc_lbist_seq`` and ``sc_lbist_regs``. Of the RESULT
       registers only the 4-bit result codes, which form the partitions
   * - the parity-protected registers of the LBIST register file
     - the stored fields of CTRL, TIMING, QUIESCE_TIMEOUT, WATCHDOG and
       TABLE_TAG and the seven stored words of the four session descriptors,
       with their parity bits (44 registers)

Outcomes
~~~~~~~~

A flip changes the outcome when any value observed at the end of its run
differs from the golden run. The values are the four RESULT words, STATUS,
SIGNATURE, ``o_fault``, ``o_quiesce_req``, ``o_scan_en`` and ``o_cut_rst_n``
after the run, the numbers of CUT shift pulses and of capture pulses in test
mode, the cycles with ``o_cut_rst_n`` low, the cycles with ``o_scan_en`` high
and ``i_quiesce_ack`` low, and a ``PSLVERR`` during the readout.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rule
   * - no effect
     - every observed value equals the golden run
   * - detected
     - the outcome changed, and an enabled session reads FAIL or ABORTED,
       STATUS.ALARM is set or ``o_fault`` is high
   * - miss
     - the outcome changed, and every enabled session reads PASS with
       ``o_fault`` low
   * - no verdict
     - the outcome changed, and the run ended with none of the above
   * - never ended
     - STATUS.BUSY is still set twice the golden run length plus three
       WATCHDOG periods after the start

The figure is the number of misses divided by the number of flips that change
the outcome.

Running the campaign
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``make fault-campaign-sample``
     - 200 flips on the seed ``flips-sample``, part of ``make test``. It
       fails when a golden run differs from the model, a flip does not hold,
       the simulation stops early or times out, or a flip turns a defective
       CUT into a reported pass. It lists the other misses. It takes about 6
       seconds after the build.
   * - ``make fault-campaign``
     - 10,000 flips on the seed ``flips``, outside CI, in
       ``CAMPAIGN_JOBS`` processes (2 by default). It writes the page
       *Fault-injection campaign results* (dv/campaign/results.rst) and
       fails when the figure is above 1%. It takes about three minutes with
       two processes.
   * - ``make fault-campaign-replay CAMPAIGN_FLIP=<flip>``
     - one flip of the full campaign with its golden run, both printed, and
       the pins 2,000 cycles after the run

Results
~~~~~~~

``make fault-campaign`` measured 14 misses in 6,516 outcome-changing flips of
10,000, which is 0.21% against the target of at most 1%. None of the misses
is on a defective CUT, so no flip turned a detected defect into a pass. The
alarm decided 6,091 of the 6,502 detections. Counted over the 425
outcome-changing flips that did not set the alarm, the 14 misses are 3.3%.
The results page lists every miss and the counts by partition and register.

.. list-table::
   :header-rows: 1

   * - Register
     - Misses
     - What changed
   * - ``u_occ.lbist_blocked_r``, ``u_lbist.u_seq.refused_seen_r``
     - 10
     - STATUS.DONE and PASS are reported while ``o_cut_rst_n`` is still low
       and ``o_quiesce_req`` still high, about 36 cycles before the golden
       run ends. The controlled reset sequence then completes.
   * - ``u_occ.cut_rst_n_r``
     - 1
     - a flip during the controlled reset sequence releases the CUT reset
       after 1 of 14 cycles
   * - ``u_occ.second_pulse_r``
     - 1
     - a capture window of a double-pulse session gets one pulse
   * - ``u_lbist.u_seq.capture_start_r``
     - 1
     - a capture window of a single-pulse session gets two pulses
   * - ``u_lpct.u_regs.clear_r``
     - 1
     - the configuration register clear, flipped after the compare, sets the
       MISR and SIGNATURE to 0 while the LBIST manager owns the path

The CUT captures once per capture window whatever the number of pulses, as the
LBIST session model does, so the pulse count is the only trace of a split or
an extra pulse. The campaign flips only the registers in the table. Counters,
datapath registers, the checkpoint table and flops outside the partitions are
not flipped, and each flip is a single inversion, never a stuck flop.
