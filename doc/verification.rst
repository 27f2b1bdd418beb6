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
       ``16'h29b1``, ring and MISR steps, frames, error paths, saturation),
       the RESUME CRC (``16'hcc9c`` for zero counts, every single-bit CRC
       error and the former check nibble refused), a retry on both sides of
       the capture count wrap, and the compactor outputs of each shift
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
   * - ``top-short-false_resume``
     - after a load error, a CODEWORD frame in flight whose payload holds two
       IDLE nibbles, a RESUME header, the current capture and commit counts
       and the check nibble of the former RESUME format: resume wait holds on
       ``o_resp[0]`` and in STATUS until the real RESUME, and the final
       signature equals the model's error-free run
   * - ``top-short-false_resume_zero``
     - the same with both counts at zero and a payload of all-zero fields and
       CRC nibbles
   * - ``top-short-resume_soak``
     - LINEAR, CODEWORD and compare items with a CRC error in about a third
       of the patterns, each followed by one to three LINEAR or CODEWORD
       frames that the receiver drops, then RESUME and a resend; the final
       signature equals the model's error-free run
   * - ``top-short-capture_wrap``
     - 65,542 patterns with CRC errors at capture count 65,535 and at 2 after
       the wrap, a RESUME with the saturated count refused, STATUS capture
       count modulo 65,536, the final signature equal to the error-free run,
       and the first failing index of a later mismatch held at 65,535 (about
       100 s)
   * - ``top-short-diag_mode``
     - all 64 (SEL0, SEL1) pairs with X cells in masked groups, ``o_resp``
       against the model's compactor outputs of every shift, DIAG_EN cleared
       between patterns, then resume wait and fail on ``o_resp`` once DIAG_EN
       is clear
   * - ``top-short-cw_crc_missing``
     - a chain load followed by a codeword other than its CRC codeword: the
       next load's first data codeword (the CRC codeword dropped), one
       dictionary entry or run more than the load holds, and a PAD codeword.
       Each is a load error after all L slices, with the capture suppressed,
       the shift count of the model at the CUT and resume wait on
       ``o_resp[0]``. RESUME and a resend give the error-free signature.
   * - ``top-short-cw_ring_cross``
     - ring loads at W = 4 (144 bits) whose last segment, a literal, a
       dictionary entry or a run of 17 to 32 bits, crosses bit 128 of the
       slice buffer. The stream meets the rate rule, and every load is checked
       bit for bit in mask modes hold and new.
   * - ``top-short-cw_ring_run_end``
     - ring loads at W = 8 (160 bits) that end with runs of 33 to 64 bits,
       which cross bit 128. Such a run cannot meet the rate rule, whose ring
       bucket holds 32 bits, and the test fails if the rate check does not
       report it. Every load must still be bit for bit equal to the model.
   * - ``top-short-resume_trst``
     - TRST during a RESUME frame sent through CWDATA, once outside resume
       wait and once in resume wait after a load error. Each is a frame error
       that leaves the receiver in resume wait, and IDLE nibbles, a RESUME and
       a resend give the error-free signature.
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

The interface specification says that in diagnostic mode ``o_resp`` carries
the outputs "a fixed number of cycles after the shift" but gives no number.
``top-short-diag_mode`` therefore measures the latency on its first pattern
with a response, as the smallest delay at which every shift of the pattern
matches the model, and checks every later shift at that delay. It measures 2
cycles.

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

Code coverage
-------------

``make coverage`` measures the line and branch coverage of the files of
rtl/sc_top.f and the cover points of the corner cases. It builds every unit
testbench, both builds of the top-level testbench and the TAP-level testbench
again with Verilator ``--coverage-line --coverage-user`` into
``<build>/codecov``, so the ordinary builds are left as they are. The shared
builds and the unit tests run first, then every top-level and TAP-level test
runs on the shared builds with its own data file. ``verilator_coverage``
merges the data files, and scripts/coverage_report.py writes the table per RTL
file, the cover points and the exclusions to ``<build>/codecov/report.txt``.
Every missed line and arm is listed in ``uncovered.txt`` beside it, and the
annotated sources are in ``annotated/``. The OpenOCD test is left out, because
its harness is not built with the simulation flags.

The target fails when the lines or the branches of all RTL files together are
below 90%, when a test fails or leaves no data file, when a cover point is not
hit and when an exclusion no longer fits the data.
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
Formal
------

``make formal`` proves the clock-domain crossings, the clock controller and
the stream nibble source with SymbiYosys at small sizes, and then runs the same properties as
concurrent SVA in Verilator. It fails on any failed, undecided or timed-out
proof (``FORMAL_TIMEOUT``, 900 s per task). The proofs run in parallel under
``make -j``.

Each unit has a proof harness, ``formal/<unit>_props.sv``, which instantiates
the unit at reduced size, wires the reset indications as ``sc_top`` does,
states what the neighbouring logic guarantees as assumptions and states each
property as an immediate assertion over ghost registers. ``formal/<unit>.sby``
holds one task per group of properties and a cover task. The concurrent form
of every property is in ``formal/<unit>_sva.sv``, a module that you bind to
the unit in any testbench (``bind sc_afifo sc_afifo_sva u_sva (.*);``).

Clock model
~~~~~~~~~~~

The TCK and core domains are asynchronous, with no frequency ratio unless the
assumptions below give one. The clock ports are used as tick enables of the formal
step: ``formal/sc_tick_map.v``, applied after elaboration, turns every flop
into one that loads only in the steps in which its clock port is high, and an
asynchronous reset acts in the step in which it is asserted. Each domain
therefore advances in any subset of the steps, the same step as the other
domain included, which covers every order of edges. Metastability is not
modelled. The clock controller has one clock, which its harness alternates
from step to step so that the latch-based clock gate is part of the proof and
every CUT pulse is seen on ``o_cut_clk``.

Watched data
~~~~~~~~~~~~

The FIFO, handshake and nibble source harnesses send a filler value and two
watched values, FIRST before SECOND, each at most once and at points of the
stream that the solver chooses, and never a fourth value. The units never
look at the data, so this covers loss, duplication, corruption and reordering
of any stream. An
entry that is pending while either side sees its own reset or the peer
indication may be dropped. An entry that is pending while the core side,
which realigns, sees one must never be read afterwards, and on the TAP side
of a handshake the same holds for a TRST.

Assumptions
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Measure
     - What Verilator counts
   * - Line
     - a source line spanned by a line or branch point, that is a statement
       in an always block, function or task. Continuous assignments and
       declarations carry no point. A line is covered when a point that spans
       it was hit in any instance.
   * - Branch
     - each arm of an ``if``, an absent ``else`` included, and of ``?:``
       inside procedural code (Verilator's branch points), and each arm of an
       ``if``/``else if`` chain and each case item, ``default`` included
       (line points that Verilator marks ``elsif``, ``if``, ``else`` and
       ``case``). An arm is covered when it was taken in any instance.
   * - Cover point
     - a ``cover property`` of dv/common/tb_cover_points.sv, which is bound
       into every ``sc_top`` of the coverage builds, counted over all tests

Exclusions
^^^^^^^^^^

Each exclusion is a line of dv/coverage_waivers.txt with its reason. Four
kinds are allowed:

- ``assertions``: an ```ifndef SYNTHESIS`` block. Verilator gives every named
  property declaration a line point that it never counts.
- ``elaboration``: a constant function that is only evaluated into a
  parameter, so it never runs in simulation.
- ``unreachable``: a default arm that no legal state or input reaches. The
  target fails if such an arm is hit, so the reason is checked on every run.
- ``pending``: a cover point of a unit that is not built yet. The target fails
  if it is hit, so the entry is removed when the unit lands.

An exclusion that matches no point also fails the target.

Results
^^^^^^^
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
   * - Assumption
     - Reason
   * - The TAP sends no CWDATA nibble and no register request from
       Test-Logic-Reset or in the 8 TCK cycles after it
     - Shift-DR is four TCK cycles after Test-Logic-Reset and a nibble takes
       four more. A register request takes longer.
   * - A TAP-side reset (TRST or Test-Logic-Reset) lasts at least three core
       cycles, and in the handshake harness so does TRST alone
     - the TAP reset length given in *Known issues*
   * - In the response direction of the handshake, at least three core edges
       lie between two TCK edges
     - TCK runs at up to 20 MHz and the core clock at 80 MHz, so the failing
       case below lies inside the specification
   * - The capture settings of ``sc_occ`` change only while the path is idle
     - the configuration never changes under a running stream

Proofs
~~~~~~

All proofs are unbounded (``abc pdr``). The cover tasks are bounded
(``smtbmc``, 60 steps, 50 for ``sc_xhs``) and only show that the assumptions
leave each case reachable: both watched entries delivered, FIRST dropped by a
reset of each side with SECOND delivered, a full FIFO, each progress bound
reached exactly, a change of owner and a launch-capture pair. The times were
measured by ``make -j3 formal`` on a loaded 8-core machine. The whole target
took 3 min 38 s, and 6 min 40 s in a second run under heavier load. A third
run, with the nibble source proofs added, took 8 min 11 s. Most of the time
goes to the FIFO progress proof, which took between 218 s and 491 s. As a hand-run check, a copy of the FIFO without
the read pointer realignment fails ``entries`` and ``formal-sva-afifo``, and a
copy of the clock controller that raises scan enable without the acknowledge
fails ``ownership`` and the simulation.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured by ``make coverage``
   * - Lines of rtl/sc_top.f
     - at least 90%
     - 1,632 of 1,635 (99.8%)
   * - Branches of rtl/sc_top.f
     - at least 90%
     - 712 of 714 (99.7%)
   * - Excluded points
     -
     - 58 (42 in assertion blocks, 14 in constant functions, 2 unreachable
       default arms)
   * - Cover points hit
     - all
     - 12 of 13 (one pending)
   * - Run time from a clean build folder
     - ten minutes with ``-j8``
     - 6 min 52 s with ``-j3`` on a shared 8-core machine, most of it in the
       17 Verilator builds

Without the exclusions the figures are 1,661 of 1,762 lines (94.3%) and 720
of 728 branches (98.9%). Every line and arm that is not excluded is covered
apart from two default arms, which no legal state reaches:
   * - Task
     - Size
     - Properties
     - Result
     - Time
   * - ``sc_afifo entries``
     - 2-bit data, depth 4, three-stage synchronizers, reset styles of
       ``sc_top``
     - no phantom or repeated entry; nothing read after a reset seen by the
       read side dropped it; order kept; nothing lost except across a reset
     - pass
     - 174 s
   * - ``sc_afifo progress``
     - as above
     - a live entry is read within SYNC_STAGES + DEPTH - 1 = 6 read cycles
       with the reader ready
     - pass
     - 218 s
   * - ``sc_afifo level``
     - as above
     - no read from empty and no write into full, until the first reset after
       start-up
     - pass
     - 17 s
   * - ``sc_xhs req_transfers``
     - 2-bit data, TAP to core (the register request crossing)
     - delivered once with its data; nothing delivered after a reset seen by
       the core dropped it; order kept; nothing lost except across a reset
     - pass
     - 4 s
   * - ``sc_xhs req_progress``
     - as above
     - a live request is delivered within SYNC_STAGES + 1 = 4 core cycles
     - pass
     - 7 s
   * - ``sc_xhs rsp_transfers``
     - 2-bit data, core to TAP (the response and STATUS snapshot crossings)
     - as for the requests, with TRST as the TAP-side drop
     - fail
     - 4 s
   * - ``sc_xhs rsp_progress``
     - as above
     - a live transfer is delivered within SYNC_STAGES + 3 = 6 TCK cycles
       (the hold after a core reset indication and the take)
     - fail
     - 4 s
   * - ``sc_occ ownership``
     - package sizes
     - at most one owner, and only while it requests the path; the owner
       changes only through idle; ``o_scan_en`` rises only after
       ``i_quiesce_ack`` in the previous cycle and is high only with
       ``o_quiesce_req``
     - pass
     - 1 s
   * - ``sc_occ pulses``
     - as above
     - shift pulses at least two cycles apart; with scan enable high in a test
       the CUT clock pulses exactly with ``o_shift_pulse``; at most one
       launch-capture pair per capture window, never split except by a core
       reset
     - pass
     - 1 s
   * - ``sc_occ progress``
     - as above
     - a slice on an owned path, with scan enable high for RISE_SETTLE cycles
       and no capture start, is shifted within SHIFT_BOUND = 2 cycles
     - pass
     - 2 s
   * - ``sc_lpct_src nibbles``
     - channel FIFO depth 4
     - every channel nibble sampled every second cycle reaches the receiver
       once and in order, or is lost only with ``o_overflow`` after its sample
       or ``o_overrun`` while it waits, or is cleared by reset or loss of
       ownership and never delivered after that
     - pass
     - 26 s
   * - ``sc_lpct_src progress``
     - as above
     - a live nibble on the selected channel path reaches the receiver within
       CHAN_FIFO_DEPTH - 1 = 3 ready cycles
     - pass
     - 42 s

The clock controller is being extended with the LBIST reset sequence. Its
harness connects the ports by name and keeps the ghost state apart from the
port list, so a new port needs one line in the instance and one input.

Failing proofs
~~~~~~~~~~~~~~

The core-to-TAP handshake breaks when the TAP enters Test-Logic-Reset without
TRST while a transfer is in flight. The core sees the indication, realigns
once it falls and loads its request toggle from the synchronized acknowledge.
The TAP side is not reset, keeps the earlier toggle in its synchronizer and
does not always see the settled flag low, so it takes the stale toggle and
then the reverted one. In the counterexample of ``rsp_transfers`` (with
three core edges between TCK edges) FIRST is sent as the TAP enters
Test-Logic-Reset for one TCK cycle, is delivered, and is delivered again a few
TCK cycles later. In ``rsp_progress`` the core realigns to an acknowledge that
has not crossed yet, its next transfer returns the toggle to the TAP's value
and is never delivered. ``formal-sva-xhs_rsp`` shows the loss in simulation at
20 MHz TCK. At the top level ``sc_tap`` takes a response only while it awaits
one, which Test-Logic-Reset clears, so the repeated or lost transfer is a
response it ignores or a STATUS snapshot that is repeated or skipped.

SVA in simulation
~~~~~~~~~~~~~~~~~

``make formal-sva`` binds the SVA modules into small testbenches under
``formal/sim`` (``sc_top`` sizes: 4-bit data and depth 8 for the FIFO, 8-bit
data for the handshake) with random traffic, random one-sided and two-sided
resets and TCK between 20 MHz and about 8 MHz, for about 40,000 core cycles. The
FIFO and handshake assertions compare every delivery with the accepted stream
by sequence number, as the ghost state of the proofs does. Each testbench
fails if any property was never exercised.

.. list-table::
   :header-rows: 1

   * - Place
     - Missed case
   * - sc_occ, the ``default`` arm of the phase case (line 258)
     - Its ``unreachable`` exclusion names line 257, so it matches no point
       and the arm counts as missed.
   * - sc_lpct_rx, the ``default`` arm of the state case (line 490)
     - Its ``unreachable`` exclusion names line 473, so it matches no point
       and the arm counts as missed.

Both exclusions name the lines that the arms had in an earlier version of the
RTL. The target fails on the two entries that match no point until they name
the new lines.

Cover points
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
     - Hits
   * - ``c_dict_write_mid_load``
     - dictionary write while a load is partly decoded
     - 3,489
   * - ``c_rewritten_entry_used``
     - an entry rewritten in the current load is decoded later in that load
     - 24,414
   * - ``c_run_across_load``
     - a held run gives the first segment of the next load
     - 35
   * - ``c_run_through_capture``
     - a run is held while the capture window is open
     - 919
   * - ``c_trst_shift_dr_with_data``
     - TRST falls in Shift-DR with CWDATA selected while the stream FIFO, the
       decoder window or its output holds data
     - 1
   * - ``c_crc_mismatch_codeword_load``
     - the CRC of a CODEWORD load does not match
     - 9
   * - ``c_last_codeword_overflow``
     - the last codeword of a load changed its length and overflows the load
     - 1
   * - ``c_crc_codeword_missing``
     - the codeword after the one that completes a load is not its CRC
       codeword
     - 4
   * - ``c_wake_launch_capture``
     - wake request between the launch and the capture pulse of an LBIST
       pattern
     - 0, pending until the LBIST manager is built
   * - ``c_control_beside_run``
     - PAD, MASK or DICT_WRITE decoded beside a held run
     - 1,504
   * - ``c_crc_beside_run``
     - CRC codeword taken early beside the run that completes the load
     - 3
   * - ``c_nibble_in_capture``
     - a payload nibble taken while the capture window is open
     - 676
   * - ``c_longest_run``
     - a run of 2,048 bits decoded
     - 5

Adding a testbench
^^^^^^^^^^^^^^^^^^

A make fragment adds its own testbench to the flow through three lists, which
``make coverage`` reads only when it runs, so the order of the includes does
not matter:

- ``CODECOV_BUILDS``: a build shared by several tests, as a file target
  relative to the build folder (``lbist/sim``, for example);
- ``CODECOV_TESTS``: the test targets run on those builds;
- ``CODECOV_UNIT_TESTS``: test targets that build their own testbench.

Each test target must pass ``$(SIM_RUN_FLAGS)`` to its simulation, and a
build that contains ``sc_top`` must add ``$(TOP_BINDS)`` to its sources, so
the cover points are bound into it.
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
   * - Make target
     - Result
   * - ``formal-sva-afifo``
     - pass: 2,810 reads checked, 6 after a drop, 720 writes checked for
       full, 6,264 waiting cycles
   * - ``formal-sva-xhs_req``
     - pass: 951 requests delivered, 2 after a drop, 3,861 waiting cycles
   * - ``formal-sva-xhs_rsp``
     - fail: a live transfer skipped at 95.14 us, as in ``rsp_progress``
   * - ``formal-sva-occ``
     - pass: 60 changes of owner, 934 rises of scan enable, 9,323 shift
       pulses, 993 capture pulses, 9,056 waiting cycles
   * - ``formal-sva-lpct_src``
     - pass: 16,889 channel nibbles delivered, 23 overflows, 679 waiting
       cycles

``o_overrun`` also flags a dropped TAP nibble, so the nibble source proof
would accept a channel nibble lost in the same cycle as a TAP drop.
``sc_cwdec`` has no proof yet. The nibble source times are from the third run.

Not run yet
-----------

Formal proofs of the ordering and ownership properties, the place-and-route
flow and gate-level simulation are not run yet. The LBIST
Coverage, the place-and-route flow and gate-level simulation are not run
yet. The LBIST
manager is not built, so its sessions, the review findings DR-5 and DR-6, the
LBIST coverage target and the fault-injection campaign have no test yet.
