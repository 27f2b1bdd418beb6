Verification
============

The design is verified against one transaction-level reference model in C,
which is written from the interface specification and called over DPI-C. The
SystemVerilog testbenches drive ``sc_top`` through its pins, feed every stream
nibble that the design receives to the model in the same order, and compare
chain contents, status and signatures with it. Where the model and the RTL
disagree, the interface specification decides which one is fixed. Unit
testbenches check each unit against reference code that is written in the
testbench from the specification. Every simulation except the gate-level
ones runs in Verilator with concurrent assertions on and from random initial
state (``+verilator+rand+reset+2``, fixed seed 1 unless stated).

``make test`` runs every test target of this document that is part of CI.
Tests that fail at present are listed with their reasons in *Known issues*.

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
rewrites dictionary entries where that pays. It also holds the capture
function of the testbench's CUT, so the CUT model and the model compute
responses with the same function. X cells carry an unknown flag in the model
and a random value in the CUT model, and the model reports an error if an
unknown bit would reach its MISR unmasked. A leak in the RTL therefore shows
as a signature mismatch.

The encoder solves each pattern's care bits, and the 16 mask bits of mask mode
new, for the 4 x (W + L) injected variables by incremental Gaussian
elimination over bit-packed rows, and checks each solution by simulating the
ring and phase shifter again.

The network model (dv/model/sc_ijtag_model.c) holds the shift and update
cell of every SIB and the TDR of each instrument on the network ports, and
steps them per TCK inside the TAP model, so the TAP-level testbench knows every
TDO bit and every network pin under the IJTAG instruction. It takes the
topology from the generated dv/model/sc_ijtag_net.h and the instrument
register lengths from dv/tests/cases/instruments.txt. The retargeter
(dv/model/sc_ijtag_retarget.c) turns PDL accesses into IR and DR scans with
the expected TDO bits and a care mask. dv/model/README.rst gives the PDL
subset and the instrument models.

The LBIST session model (dv/model/sc_lbist_model.c) runs a session with the
same capture function and with defects scheduled by pattern and run. It gives
the signature, the checkpoint of every window, the loaded bit of every cell,
the number of unknown bits that reach the MISR and the first failing window of
a re-run against a checkpoint table.

.. list-table::
   :header-rows: 1

   * - Make target
     - What it checks
   * - ``model-test``
     - the model's pieces against hand-worked values (CRC check value
       ``16'h29b1``, ring and MISR steps, frames, error paths, saturation),
       the RESUME CRC (``16'hcc9c`` for zero counts, every single-bit CRC
       error and a RESUME closed by one check nibble instead of the CRC
       refused), a retry on both sides of the capture count wrap, an input
       FIFO overflow in a LINEAR load, a CONTROL and a RESUME frame and
       between frames, and the compactor outputs of each shift
   * - ``model-lbist``
     - the session model's self-test, then short sessions against a plain
       Python reference written from the specification, which must give the
       same windows, checkpoints, signature, leak count and loaded cells
   * - ``model-ijtag``
     - network paths, cell order and captures worked out by hand from the
       topology table, PDL input the retargeter must refuse (wrong expected
       values, unknown names, values wider than the register, a group that
       closes a SIB before its own target is reached), then every PDL case
       of dv/tests/cases and a random stream of 400 groups executed on the
       TAP model, with every scanned bit compared and the retargeter's
       network state checked against the TAP model's after each operation.
       The memory BIST TDR's check field is compared with the check values
       of the CRC-8/AUTOSAR specification and with words worked out apart
       from the model, and a corrupted check field and every scan of 0 to 47
       shifts must issue nothing
   * - ``model-mbist``
     - the memory BIST model: streams of every algorithm, order and
       background, every fault kind on hand-worked accesses, fault-free runs,
       the detection table of each algorithm and fault class, the six
       sub-analyzers against the exhaustive search on 10,000 random fail maps
       per geometry with a passing verify run after every repair, fuse-repaired
       rows and IOs, and the fuse record with its CRC
   * - ``model-mbist-mem``
     - the testbench memories, driven with the stream of every built-in
       algorithm, against the model's own March run on the same faults
   * - ``polys-check``
     - with galois: the ring's characteristic polynomial, computed from its
       transition matrix, is primitive of degree 64 and equals the table. The
       MISR polynomial is primitive, and ring and MISR sequences match the
       model.
   * - ``encoder-sample``
     - the encoder target on 40 patterns per density
   * - ``compress-sample``
     - the compressor on ATPG-like sets, with an independent check of the
       rate rule on every stream and the decoded loads read back
   * - ``tables-check``, ``regs-check``
     - the constant tables, and the phase shifter rows of the ring table in
       the *Interface specification*, match their generator. Every define of the
       register header matches the RTL as slang elaborates it (package
       constants and codes, the STATUS layout, and the fields of the TAP data
       registers, the CONFIG registers and the LBIST register file as each
       module slices its write data and builds its read data). A define
       without an RTL value fails the check unless the script lists it as an
       exception with its reason.

Unit testbenches
----------------

Each unit has its own testbench in dv/unit/<unit>, run by ``make
unit-<unit>`` (``make units`` runs them all): sync, afifo, xhs, tap, crc16,
ring, xmask, cmp, misr, occ, cwdec, lpct, fdm, lbist_regs and lbist_seq. A
further testbench (cwframe) sends CODEWORD frames through the receiver, and
one more (fdm_capture) runs the capture pulse check on its own and behind the
clock controller. Each one checks against reference code in the testbench. The
hold and realignment logic that both crossings share (``sc_xside``) is tested
through the afifo and xhs testbenches, which also require the flag output of
a side without a blocked flag (the FIFO's write side and the TAP source of
the request handshake) to stay low.

The instrument network testbench (dv/unit/ijtag, ``make unit-ijtag``) builds
``sc_tap``, ``sc_ijtag`` with its SIBs and two synchronizers of ``sc_top``:
the core reset synchronizer and the one that carries the parity error of the
network into the core. They are wired as ``sc_top`` wires them, the core side
of the TAP is tied idle, and eight instrument models with registers of 1 to
16 bits sit on the ports. The testbench drives the TAP pins and keeps its own
reference of the TAP controller, the instruction register, every SIB cell and
every instrument register. Before each rising TCK edge it checks the
selects, the capture, shift and update enables, the instruments' reset, the
scan input of each selected port and TDO, and after each scan it compares
every SIB cell and instrument register with the reference. The parity check
requires the parity error at the input of the fault detection unit within 40
core cycles and never without a fault. The path from that input to
``o_fault``, its latch and its clear by a core reset are checked through
``sc_top`` by ``jtag-ijtag_parity``, and the network pins of ``sc_top`` by
every ``jtag-*`` test (`TAP-level testbench`_).

Every TCK cycle of the network testbench runs in one process, which the scan
tasks call through a request count. Verilator inlines a task at each call, so
a direct call of the cycle task from each scan task would copy the pin check
into every call site and make the coverage build of the testbench very slow.

.. list-table::
   :header-rows: 1

   * - Make target
     - What it checks
   * - ``unit-*``
     - each unit against its reference, with random stimulus, resets in
       mid-traffic and an access in the first cycle after each reset
   * - ``unit-cwframe``
     - CODEWORD frames through the receiver and the real decoder on long
       worst-case streams. It prints the backpressure cycles of the decoder
       and the receiver, which must be 0.
   * - ``unit-lpct``
     - besides the frames and errors, CONFIG writes of CTRL.CLEAR and MASK in
       the last cycle of an LBIST hold (refused, no effect) and in the first
       cycle after it (accepted), channel nibbles during a hold (only a
       nibble other than IDLE sets the refused flag), and the MASK, compare
       and MISR_RESET effects of a committed CONTROL frame dropped and flagged
       when the hold starts before they are applied
   * - ``unit-misr``
     - MISR steps and compares, saturating counters, and checkpoints: 600
       one-shift patterns after a signature clear, none while checkpoints are
       disabled, the window restarting at a signature clear, and 80,000
       random cycles with checkpoints
   * - ``unit-occ``
     - 3,000 sessions with a release, an acknowledge drop, a competing
       request or a reset at random points, against a timing model of the
       clock controller. The CUT reset sequence after an LBIST release is
       measured on the pin against its programmed length, and the CUT reset
       after every core reset against its fixed length. Then each flop of
       the two CUT reset timers is flipped once in a reset sequence, and
       ``o_cut_rst_n`` must still follow the model while ``o_check_error``
       flags the disagreement, which it must never do without a flip.
       Last, ``cut_hold_r`` is flipped high outside a reset sequence, after
       the power-on one. Its timer has already counted the power-on length, so
       ``o_cut_rst_n`` must be high at every edge, and ``o_check_error`` must
       be high before the next edge.
   * - ``unit-lbist_regs``
     - the LBIST register file behind the APB4 completer against a model of
       the register map: reset values, every stored word, range checks,
       refusals while busy, APB and TAP accesses in the same cycle, TAP
       accesses that run at once beside a transfer to another page or to a
       misaligned address, the checkpoint table from both ports,
       TABLE_DATA reads in the first cycle after each kind of index or entry
       change (a TAP change in the setup phase of an APB read among them) and
       during runs while the sequencer reads the table, one wait state for
       every read and none for a write, the verdict of the setup phase
       against BUSY and the start event, TAP changes held behind the first
       access cycle of a TABLE_DATA read, runs that start in the cycle after
       a table write,
       run ends against IRQ clears, CLEAR and starts in the same cycle,
       parity errors, and 400,000 cycles of random APB, TAP and sequencer
       traffic
   * - ``unit-apb_requester``
     - the APB4 requester of ``sc_top_if`` (section `APB4 requester`_) against
       a completer in the testbench that inserts 0 to 3 wait states by address,
       holds ``PREADY`` high outside the access phase as ``sc_apb_fe`` does,
       and refuses the upper half of the address space: 400 random transfers
       with strobes, back to back or 1 ns after an edge, the request held from
       the setup phase to the end of the access phase, ``PSTRB`` 0 in reads,
       every APB input 0 after each transfer, the wait states, refusal and read
       data of each transfer, and the requester's counts. It has no reset.
   * - ``unit-ijtag``
     - a one-bit path after TRST, SIB_EXT opened, four SIBs opened at one
       Update-DR, a closed segment that keeps its SIBs and instruments,
       IDCODE and BYPASS with SIBs open and the path found as it was left,
       five TMS high, register accesses through SIB_MBIST with pass-through
       and closing scans, five TMS high from Shift-DR with the other tag in
       the TDR's tag cell after 50 and after 31 shifts, each rejected by the
       TDR, 600 random steps (seed 1687) of scans of random length,
       pauses, SIB writes, instruction changes and resets, and a flipped SIB
       update cell and a flipped parity flop, each raising the parity error
   * - ``unit-lbist_seq``
     - the LBIST sequencer with the real ring, mask, compactor, MISR and
       clock controller against reference arithmetic in the testbench:
       passing and failing sessions, the flush of a one-pattern session,
       diagnosis re-runs and their windows, wake requests in every phase and
       between launch and capture, the quiesce timeout, watchdog, stop,
       alarm, refusal and start conditions. A wake and a stop are placed in
       each request cycle from the one before ``o_quiesce_req`` rises to cycle
       3, against a first acknowledge at edges 1 to 3. A tester request one
       cycle before, in and after the run's first request cycle meets a
       quiesce timeout of 1, and a tester request in that cycle meets a wake
       or a stop in the same cycle. ``lbist_blocked_r``, ``refused_seen_r``,
       ``cut_rst_n_r``, the top bit of the CUT reset counter and the clock
       controller's ``holder_r`` (to OWNER_NONE, with the assertions off) are
       each flipped early in the CUT reset sequence, and the reset length and
       the cycle of done must equal those of the same run without the flip. A
       cycle watchdog fails the test after 2,000,000 cycles, about three times
       its length.

Pins of sc_top
--------------

Every testbench of ``sc_top`` connects it in the same way. The interface
``sc_top_if`` (dv/common/sc_top_if.sv) holds one signal for each port, named
after the port without its ``i_`` or ``o_`` prefix, and
dv/common/sc_top_ports.svh connects every port except ``i_clk`` to the signal
of that name in the interface instance ``tb_if``. The testbench names the
instance of ``sc_top``, sets its parameters and connects its own clock, so each
testbench keeps its ``CHAIN_LENGTHS`` and its hierarchical paths into
``u_dut`` (``dut`` in the TAP-level testbench). An input that a testbench
does not drive is tied to a constant by an assignment to its signal. The
TAP-level testbench includes the same declarations (dv/common/sc_top_pins.svh)
in its own interface, which also holds its pin checkers. The gate-level
testbench uses the same files in Icarus Verilog and compiles rtl/sc_pkg.sv for
the widths.

The testbenches that run ``sc_top`` without memories (the LBIST testbench, the
LBIST fault-injection campaign and the session on the scan-stitched CUT)
include dv/common/sc_top_lbist.svh in place of their own instance. It declares
``u_dut`` with the ``CHAIN_LENGTHS`` of the including testbench, drives
``i_por_n`` from the core reset and leaves the memory BIST ports without
collars or a fuse box.

When you add a port to ``sc_top``, add its signal to dv/common/sc_top_pins.svh
and its connection to dv/common/sc_top_ports.svh, and tie it off in each
testbench that does not drive it, or in dv/common/sc_top_lbist.svh for the
testbenches that include it.

APB4 requester
--------------

The interface ``sc_top_if`` also holds the APB4 requester that the top-level,
LBIST, gate-level and CUT session testbenches share. A transfer drives its
setup phase at the time of the call and raises ``PENABLE`` 1 ns after the next
rising edge. It samples ``PREADY``, ``PRDATA`` and ``PSLVERR`` at each falling
edge of the access phase and ends 1 ns after the rising edge that completes
it, with every APB input back at 0. Call ``apb_align`` first where a transfer
should start 1 ns after the next rising edge. The requester runs in Verilator
and in Icarus Verilog.

.. list-table::
   :header-rows: 1

   * - Task or function
     - Use
   * - ``apb_idle``
     - drives 0 on every APB input, called by each testbench at time 0
   * - ``apb_align``
     - waits until 1 ns after the next rising edge
   * - ``apb_transfer``
     - one transfer with its strobes, returning ``PRDATA``, ``PSLVERR`` and
       the number of wait states
   * - ``apb_write``, ``apb_read``
     - a full-word transfer that fails the test when it is refused
   * - ``apb_read_expect``
     - a read whose value under a mask must equal the expected value
   * - ``apb_start``, ``apb_wait_ready``, ``apb_end``
     - the three steps of ``apb_transfer``, for a testbench that asks its
       register model for the wait states in the first access cycle and for
       the outcome in the last one

.. list-table::
   :header-rows: 1

   * - Setting
     - Default
     - Meaning
   * - ``apb_name``
     - ``apb``
     - prefix of every message, the test name (``tb_cut_session`` in the CUT
       session testbench)
   * - ``apb_wait_limit``
     - 16
     - wait states after which the test fails (4 in the gate-level testbench)
   * - ``apb_log``
     - 0
     - prints one line for each call of ``apb_transfer`` (1 in the gate-level
       testbench)
   * - ``apb_transfers``, ``apb_wait_states``
     - 0
     - counts of completed transfers and wait states, which the LBIST
       testbench prints at the end of each test

The requester fails the test on a time-out and on an unknown ``PREADY``,
``PSLVERR`` or read value of an accepted read. The number of wait states is
checked by each testbench against its own rule. The top-level and LBIST
testbenches take it from the register model in the first access cycle, and the
CUT session testbench from the direction of the transfer. Verilator cannot write a string of an
interface through a virtual interface, so set ``apb_name`` in the module that
holds the instance ``tb_if``.

The unit testbenches of the two register files drive the completer once a
cycle from a random schedule and check it in the middle of each cycle. They
share the class ``apb_schedule`` of dv/common/sc_tb_apb_pkg.sv, which queues
the transfers and steps their setup and access phases. Each testbench draws the
gaps between transfers and the idle values of the bus from its own generator.

Top-level testbench
-------------------

The testbench in dv/tb drives ``sc_top`` in two builds. The short build has
unequal chains of 20 to 32 cells with L = 32, and the long build has chains of
1,150 to 1,200 cells with L = 1,200. The testbench contains a TAP
bus-functional model, a channel driver, a CUT model with X cells and defects,
a functional-side model, an APB4 requester, the invariant monitors, and the
memories, collars and fuse box on the memory BIST ports. Each test is a make
target ``top-short-<name>`` or ``top-long-<name>``, and ``make top`` runs them
all. The memory BIST tests are listed in section `Memory BIST through
sc_top`_.

.. list-table::
   :header-rows: 1

   * - Make target
     - What it checks
   * - ``top-short-linear_chan``, ``top-long-linear_chan``
     - LINEAR patterns from the channels, chain data equal to the model bit
       for bit before every capture, status and signature equal to the model
   * - ``top-short-linear_tap``, ``top-long-linear_tap``
     - the same with frames sent through CWDATA (TAP-only patterns)
   * - ``top-short-config_access``
     - reset values and field widths of the configuration registers,
       unlisted addresses and values out of range refused, the LBIST register
       file reached through the TAP, and the test parameters locked while
       ATE_EN is set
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
       then retry. The signature equals the error-free one.
   * - ``top-short-control_crc``
     - CONTROL CRC error: nothing committed, resume wait, resend
   * - ``top-short-tap_abort``
     - TAP reset in the middle of a TAP-sourced load. The previous response
       is compacted in full and the final signature equals the error-free
       one.
   * - ``top-short-trst_mid``, ``top-short-core_reset_mid``,
       ``top-short-core_reset_tap``
     - TRST alone and core reset alone in mid-traffic, followed by an access
       in the first cycle after the reset ends
   * - ``top-short-power_up-1`` to ``top-short-power_up-8``
     - a power-up from the random initial state of seeds 1 to 8 with
       ``i_trst_n`` high and TCK low throughout, and ``i_rst_n`` and
       ``i_por_n`` low together for 10 cycles with a blank fuse box. Because
       Verilator has no X, both resets are driven high for the first 1 ns, so
       that an asynchronous reset sees them fall. In each of the 200 cycles
       after the release ``o_tdo_en``, ``o_bsr_*`` and ``o_ijtag_sel`` must be
       low, ``o_ijtag_reset`` high and ``o_fault`` low, and LBIST STATUS must
       then read its reset value 0 over APB4, with the memory BIST alarm and
       parity flags clear. TCK then starts without TRST or a TMS-high clock,
       and the first DR scan from Test-Logic-Reset must shift out the IDCODE
       ``32'h1a5c_c54b`` and after it the bits shifted in, with ``o_tdo_en``
       high at exactly its 64 shifts. TAP STATUS shows no alarm or fail, an
       LBIST session of 32 patterns passes with the model's signature, and a
       March C- run of memory 3 passes.
   * - ``top-short-ack_drop``
     - quiesce acknowledge falling while the tester owns the path
   * - ``top-short-random_mix``
     - random streams with errors, a slow TAP source and resets under traffic
   * - ``top-long-period``, ``top-short-period_single``
     - the linear pattern period with continuous channels against L + C + 8,
       with the default capture settings and with a single capture pulse and
       a warm-up of 6
   * - ``top-long-encoded``
     - encoded patterns at 2% and 3% care bits through the RTL, chains checked
       bit for bit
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
   * - ``top-short-cw_trst``, ``top-short-cw_core_reset``
     - TRST in Shift-DR with data in the decoder, and a core reset in a
       CODEWORD frame
   * - ``top-short-cw_long_run``, ``top-short-cw_random_mix``
     - 2,048-bit runs at the channel rate, and random mixes of every frame
       type with errors and source changes
   * - ``top-short-abort_zero_fill``, ``top-short-overflow_in_control``,
       ``top-short-stale_resume``, ``top-short-resume_after_commit``,
       ``top-short-resume_hunt``
     - the cases that the protocol models found. The overflow of the channel
       FIFO is forced by holding the link to the receiver (dv/tb/sc_tb_stall.sv)
   * - ``top-short-false_resume``
     - after a load error, a CODEWORD frame in flight whose payload holds two
       IDLE nibbles, a RESUME header, the current capture and commit counts
       and one check nibble in place of the CRC. Resume wait holds on
       ``o_resp[0]`` and in STATUS until the real RESUME, and the final
       signature equals the model's error-free run.
   * - ``top-short-false_resume_zero``
     - the same with both counts at zero and a payload of all-zero fields and
       CRC nibbles
   * - ``top-short-resume_soak``
     - LINEAR, CODEWORD and compare items with a CRC error in about a third
       of the patterns, each followed by one to three LINEAR or CODEWORD
       frames that the receiver drops, then RESUME and a resend. The final
       signature equals the model's error-free run.
   * - ``top-short-apb_waits``
     - the APB4 timing of section "APB4 completer" of the interface
       specification, counted at the pins by a monitor of its own: one wait
       state for every read and none for a write on page 0, on page 1 and on
       unmapped pages (refused with ``PSLVERR``), transfers back to back with
       each setup phase in the cycle after ``PREADY``, read data equal to the
       values the test wrote and to the LBIST register model (table entries
       included), a core reset asserted between the setup phase and the
       access phase of a write and refusing the next read at once, and a
       write, a memory BIST read and a TABLE_DATA read each in the first
       cycle after a core reset
   * - ``top-short-resume_trst``
     - TRST during a RESUME frame sent through CWDATA, once outside resume
       wait and once in resume wait after a load error. Each is a frame error
       that leaves the receiver in resume wait, and IDLE nibbles, a RESUME and
       a resend give the error-free signature.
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
   * - ``top-short-release_sweep``
     - CTRL.ATE_EN cleared by a CONFIG write held in Pause-DR, with its
       Update-DR moved one cycle at a time so that the write reaches the core
       in every cycle from before the last load shift of the third pattern to
       past its capture window (L = 2, W = 6, FALL_SETTLE 15, RISE_SETTLE 2),
       for LINEAR and CODEWORD loads with single and double pulses. The
       sweep is placed by the delay from Update-DR to the fall of
       ``o_scan_en``, measured first on a release after the last capture,
       and each point starts from a reset. After each release the STATUS
       capture count must equal the capture windows at the CUT, each with its
       one or two pulses, and the captured loads must be the model's first
       ones in order.

The interface specification says that in diagnostic mode ``o_resp`` carries
the outputs "a fixed number of cycles after the shift" but gives no number.
``top-short-diag_mode`` therefore measures the latency on its first pattern
with a response, as the smallest delay at which every shift of the pattern
matches the model, and checks every later shift at that delay. It measures 2
cycles.

TAP-level testbench
-------------------

The testbench in dv/tb_jtag drives ``sc_top`` through its TAP pins and checks
it against the model's TAP controller in every TCK cycle, with a
boundary-scan register model. dv/tb_jtag/openocd wraps the Verilator model in
a remote_bitbang server that OpenOCD scans. Each test is a make target
``jtag-<name>`` of ``make test``, and ``make jtag`` runs them all one after
another and lists the failures. The ``jtag-fdm_*`` tests are
described under `Fault detection flow`_.

The ``jtag-ijtag_*`` tests run a PDL case of dv/tests/cases (or, for
``ijtag_random``, a random stream) through the retargeter and execute its
scans. Eight instrument models (dv/tb_jtag/tb_jtag_instr.sv) sit on the
network ports with TDRs of 1, 3, 7, 12, 16, 24, 33 and 40 bits. Every scanned
bit that the retargeter cares about is compared, and after each ``iApply`` the
update register and update count of every instrument and the SIB update cells
(``u_ijtag.update_r``) are compared with the model. In every TAP-level test
the network pins are checked against the model before each rising TCK edge:
the selects, the capture, shift and update enables, the reset, and the scan
data into each selected port. The network tests count their mismatches,
report them with the number of checks at the end and then fail.

.. list-table::
   :header-rows: 1

   * - Make target
     - What it checks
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
       mid-stream, each followed by an ordinary access. A core reset never
       repeats a TAP write, and the CUT reset window after a core reset is
       checked.
   * - ``jtag-ijtag_access``
     - every instrument written and read, in one group and one at a time,
       all ones, all zeros, a read and a write of the same register in one
       scan
   * - ``jtag-ijtag_nested``
     - SIB_EXT, then SIB_INST3 opened from reset by a read, one scan that
       writes INST3 and opens three more leaves, one scan that opens four
       leaves and writes an open instrument, SIB_EXT closed with every leaf
       open and reopened
   * - ``jtag-ijtag_close``
     - a SIB closed in a scan that passes through its segment, and together
       with a write of its instrument, the values kept while closed
   * - ``jtag-ijtag_sib_capture``
     - the SIB states read by capture after reset, with SIB_EXT alone open,
       with alternate leaves open and swapped in one scan, and the leaf states
       kept behind a closed SIB_EXT
   * - ``jtag-ijtag_reset``
     - five TMS high from Run-Test/Idle and in Shift-DR, TRST in Shift-DR and
       between scans, each with segments open and followed by an access that
       finds every SIB closed and every instrument at reset
   * - ``jtag-ijtag_ir_change``
     - IDCODE, BYPASS, SAMPLE/PRELOAD and an unused code loaded with SIBs
       open, then the path and the instruments found as they were left
   * - ``jtag-ijtag_parity``
     - one SIB update cell flipped by a force: ``o_fault`` within 8 core
       cycles, kept through a TAP reset, STATUS alarm and fail set, cleared
       by a core reset, then a clean run of the ``ijtag_access`` case
   * - ``jtag-ijtag_random``
     - 300 random groups (seed 1687) of reads and writes of instruments and
       SIBs, with instruction changes, resets and aborted scans, every third
       scan paused in Pause-DR half way
   * - ``jtag-ijtag_walk``
     - 16,000 cycles of random TMS and TDI with IJTAG as the main
       instruction, so SIBs open and close at random, every pin checked
       against the model and the instruments compared at the end. The
       testbench detaches the memory BIST TDR for this test by a force on its
       select and scan output, because random scans through it would issue
       random register accesses that the model does not predict; SIB_MBIST
       still opens and closes at random with a segment that reads 0
   * - ``jtag-openocd``
     - OpenOCD scans BYPASS, IDCODE, VERSION through CONFIG and STATUS, then
       opens SIB_EXT and SIB_INST6, writes the 33-bit instrument and reads it
       back twice

LBIST testbench
---------------

The LBIST manager is verified at the pins of ``sc_top`` by its own testbench
in dv/tb_lbist, built once with Verilator (``make lbist-build``) and run once
per test with ``+test=<name>``. Every test is a make target ``lbist-<name>``,
and ``make lbist`` runs all 48 of them and prints the number passed and
failed. The build uses 128 unequal chains of 16 to 28 cells, and sessions load
them with L from 28 to 32, so the per-chain cut-off of the unload is exercised
in every session.

The testbench contains:

- the APB4 requester of ``sc_top_if`` (section `APB4 requester`_), with a
  check that fails a test whose wait states differ from the rule of the
  register file, and changing ``PWDATA`` on reads and ``PPROT`` on every
  transfer;
- the TAP bus-functional model of dv/tb for LBIST, CONFIG and STATUS scans;
- a functional side that acknowledges the quiesce request after a
  programmable delay, in the cycle the request rises, or never, and drivers
  for ``i_wake_req`` and ``i_lbist_start``;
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

The pin checks watch ``sc_top`` in every test.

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
       the tester owns the path and in functional mode it stays high.
   * - core reset
     - ``o_cut_rst_n`` sampled low through edge 18 and high from edge 19,
       with the CUT clock running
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

The ``lbist-dr5_*`` and ``lbist-dr6_*`` tests cover the findings DR-5 and DR-6
of *Design review*, ``lbist-stale_final_compare`` covers DR-27 and
``lbist-fdm_capture_pending`` covers DR-28, and ``lbist-fdm_quiesce_request``
and ``lbist-fdm_idle_flags`` cover DR-29.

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
       double pulse. The pair is never split and completes once launched, its
       two pulses come on consecutive cycles, and one controlled CUT reset of
       RESET_CYCLES edges starts after the capture pulse.
   * - ``lbist-wake_compare``
     - a wake request from the last flush shift on, in steps. The session
       reads PASS or ABORTED, and never ABORTED after a PASS at an earlier
       step.
   * - ``lbist-watchdog``
     - the watchdog restarts for each session and for the re-run, and stops
       a session at its count
   * - ``lbist-stop``, ``lbist-dr5_quiesce_timeout``
     - STOP in a load and before the acknowledge, a quiesce timeout of 200
       cycles with the request held for exactly 201 cycles, ``o_cut_rst_n``
       never low and no CUT pulse in test mode, and an acknowledge first
       sampled at edge 200 (in time) and at edge 201 (too late)
   * - ``lbist-ack_drop``
     - the acknowledge withdrawn in mid-run and in the rise settle, giving
       cause QUIESCE and the controlled reset
   * - ``lbist-abort_progress``
     - a wake request and a STOP taken at every edge from the one after the
       last pulse of capture 1, 3 and 5 of a five-pattern session to the one
       after the first shift of the next load, single and double pulse, with
       RISE_SETTLE 1, 3, 7 and 15. PROGRESS.PATTERNS equals the capture
       windows counted at the CUT pins, no capture follows, the session reads
       ABORTED with the abort's cause and one controlled reset follows.
   * - ``lbist-alarm_mid_session``, ``lbist-alarm_at_start``
     - an unlisted decoder partition value in mid-session and before a start.
       Every RESULT reads FAIL with cause ALARM, ``o_fault`` is high, no path
       is requested with the alarm set, and the alarm is kept by CLEAR and
       released by the core reset.
   * - ``lbist-fdm_second_pulse``, ``lbist-fdm_capture_start``
     - upsets of the capture flops by a write from the testbench. The
       second-pulse flop flipped at the first pulse of a double-pulse and of
       a single-pulse window, and the sequencer's capture start raised in the
       cycle a capture completes, each set the alarm exactly two edges after
       the window closes, and the run aborts with cause ALARM. The capture
       start cleared in the cycle of its request stops the session until the
       watchdog aborts it, with the alarm low.
   * - ``lbist-fdm_capture_pending``
     - the sequencer's capture pending flag raised while no capture is
       requested: in QUIESCE, in NEXT after the first of three sessions and
       in NEXT after the last. The drain limit aborts the run with cause
       WATCHDOG. Every session not yet run reads ABORTED, a session that has
       ended keeps PASS, and ``o_quiesce_req`` falls 255 to 319 cycles after
       the flip, after exactly one CUT reset sequence, with the alarm and
       ``o_fault`` low. A copy of the RTL without the drain limit never
       ends the first case, so the test fails on it.
   * - ``lbist-fdm_quiesce_request``
     - the clock controller's quiesce request flipped high in the cycle in
       which the path is free again and the sequencer still waits in
       RELEASE, 3 cycles before the interrupt of the same run without the
       flip. ``o_quiesce_req`` is low from the first edge after the flip, the
       busy flag behind STATUS.BUSY from the third and the alarm is set at
       the second, and the run ends with every RESULT FAIL with cause ALARM.
       A copy of the RTL that holds the request in the idle state never ends
       the run, so the test fails on it.
   * - ``lbist-fdm_idle_flags``
     - the sequencer's busy flag and path request flipped while no run is in
       progress. Busy is low again from the first edge, the request raises
       ``o_quiesce_req`` for one cycle and ``o_scan_en`` never, STATUS.BUSY
       reads 0 and the alarm is set at the second edge in both cases. After
       a core reset a run of three sessions passes.
   * - ``lbist-stale_final_compare``
     - the sequencer's ``final_equal_valid_r`` forced high for one edge
       between the seed load and the final compare of a session that the
       model fails: the first session after a core reset (in a load), the
       second session of a run whose first session passes (in the flush),
       and a session run again after a passing run, with a defect added
       (in its first load). The session must never read PASS. It reads FAIL
       with cause MISMATCH, or FAIL with cause ALARM if the alarm is set,
       and ``o_fault`` is high.
   * - ``lbist-refused``, ``lbist-ate_en_during_run``
     - a start while the tester owns the path, and CTRL.ATE_EN written during
       a run (refused flag, no ownership until the request is withdrawn)
   * - ``lbist-tester_blocked``
     - CONFIG writes of CTRL.CLEAR and MASK in the middle session of a run,
       each refused with the error bit, then a CONTROL frame (MASK,
       MISR_RESET and a compare) through CWDATA, dropped with the CWDATA
       overrun bit, and on the channels, which sets the refused flag. Every
       session passes with the model's signature, the mask register keeps the
       session's mask, STATUS shows no compare and no fail, and a CTRL.CLEAR
       after the run is accepted and clears the flag and the MISR
   * - ``lbist-abort_before_ack``
     - a wake request and a STOP taken at request edges 0 to 4 against an
       acknowledge first sampled at edges 1 to 5, 50 runs. An abort taken at
       the acknowledge's edge or earlier drops ``o_quiesce_req`` at its own
       edge (edge 1 at the earliest), leaves ``o_scan_en`` low and
       ``o_cut_rst_n`` high and gives the CUT no test pulse. A later abort
       finds ``o_scan_en`` risen at the acknowledge's edge and is followed by
       one controlled reset. Every run reports ABORTED with the abort's
       cause.
   * - ``lbist-timeout_one_meets_tester``
     - QUIESCE_TIMEOUT = 1 and a CONFIG write of CTRL.ATE_EN against
       CTRL.START, the start swept from three cycles before the tie to three
       after it. From the tie on, the run ends with cause REFUSED and the
       tester owns the path. A run one cycle ahead ends with cause QUIESCE and
       the tester stays refused. Every run is reported done while the tester
       still holds the path, and the winner changes once along the sweep.
   * - ``lbist-tester_clear_during_run``
     - a CONTROL frame through CWDATA (MASK 0, MISR_RESET and a wrong
       EXPECT) and CTRL.CLEAR of the configuration registers during a session,
       each alone and both. The session keeps the model's signature and PASS,
       the same as without the commands, and the dropped frame neither commits
       nor compares.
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

Two ownership requests are taken to meet in one cycle when each of them,
made alone, first shows ``o_quiesce_req`` high at the same edge.
``lbist-timeout_one_meets_tester`` measures both latencies in a run of each
request alone, starting the tester's scan just after a core clock edge so that
its crossing takes the same number of cycles every time, and checks in every
swept run that the first request rose at the measured edge. The abort tests
number the edges of a request as the quiesce timeout does, edge 1 being the
first edge that samples ``o_quiesce_req`` high. A signal that changes at edge
``n`` is first sampled with its new value at edge ``n + 1``.

From the pins the testbench cannot tell in which cycle a TAP access reaches
the register file, so ``lbist-regs_apb_tap_meet`` checks that every outcome is
a serial order of the two accesses, that the order changes once in the sweep
and that it changes at the same APB cycle for every pairing. CHECKPOINT is
checked only after a run of at least two windows, as checkpoint W - 2 of the
last session or the stopping checkpoint of a re-run. After an abort the
end-of-run values of SIGNATURE and CHECKPOINT are not checked, and PROGRESS
only by ``lbist-abort_progress``. RESULT words are compared whole, WINDOW
included.

Invariants
----------

.. list-table::
   :header-rows: 1

   * - Invariant
     - Where it is checked
   * - chain data equals the model bit for bit
     - CUT model before every capture, in every top-level and LBIST test
   * - no X reaches the MISR once masks are set
     - model unknown flags with random X values in the CUT, compared through
       the signature, in the mask and random tests and in every LBIST session
   * - scan enable never rises without the quiesce acknowledge
     - concurrent assertion in sc_occ, port monitors in the top-level and
       TAP-level testbenches and the pin checks of the LBIST testbench
   * - five TCK with TMS high reach Test-Logic-Reset
     - ``jtag-tlr_walk``, ``unit-tap`` and an assertion in sc_tap
   * - sc_fdm never fires without a fault, and ``o_fault`` is high whenever
       the alarm is set
     - assertions bound into ``sc_top`` in the top-level, TAP-level and LBIST
       testbenches, on in every test that does not inject a fault

Memory BIST testbenches
-----------------------

Each memory BIST unit has its own testbench in dv/unit, and ``sc_mbist`` as a
whole is tested by a subsystem testbench in dv/mbist. Expected values come
from the memory BIST model (``make model-mbist``) over DPI, or from reference
code in the testbench written from the register map and the TDR format.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``unit-mbist_collar``
     - two collars (4,096 x 64 and 2,048 x 24) with random functional and test
       traffic and core resets, against an array memory: the mux, the
       latency of 3 cycles, read data zero without a test read
   * - ``unit-mbist_seq``
     - every request, select and expected read, cycle by cycle, against the
       model's operation stream: every built-in algorithm on each memory and
       on all four, every background and order, 240 user algorithms with
       pauses, aborts, chained runs and resets; the cycle count from start to
       done is the number of operations plus the pauses plus 2. The flop
       checks: every bit of the 33 checked registers (the request split into
       its four fields) and of the six parity flops flipped in a run, in a
       retention pause and while idle, each reported by its own parity group
       and raising the check error in the next cycle (475 flips with the
       error flop itself), 13 corruptions that keep the parity and
       raise exactly their range or consistency check, a pause held through
       its next value without an error, and no check error in the 8,010,131
       cycles without a flip
   * - ``unit-mbist_cmp``
     - fail words, memory-end markers, counts, first fail and idle every
       cycle against the model, including a fail on every read with
       saturated counts and a marker dropped by a reset
   * - ``unit-mbist_bira``
     - 10,000 random fail maps per geometry from the model's March runs
       (cells, rows, IOs and mixed, a third from a fuse repair and a third
       with faults in used spares), one map of each memory per run of the
       shared analyzer, with each memory's marker on its last fail word or
       after it and the next memory's first fail word in the next cycle: the
       repairable decision against the model's exhaustive search, the repair
       word and every sub-analyzer's overflow against the model's
       sub-analyzers after every fail word, and every result register at the
       end of the run; hand cases for LW-5, for one word taking several
       spares, for back-to-back memories and for fail words and markers of
       another memory, and every bit of the result registers, the initial
       repair and the analysis control flipped against its check
   * - ``unit-mbist_fuse``
     - blank, programmed, corrupt and CRC-damaged records with random wait
       cycles, against the model's record build and parse; core resets in
       use, forced repair bits for the parity check, staged and soft writes
   * - ``unit-mbist_regs``
     - every register over APB4 and over the TDR port against a register
       model in the testbench, the refusal rules, one wait state for every
       read and none for a write, the verdict of the setup phase against the
       run guard and the start event, APB4 and TDR on one word in one cycle,
       repair staging, IRQ and a forced parity error per register
   * - ``unit-mbist_tdr``
     - scans through the TDR with three unrelated pairs of TCK and core
       clock: accesses, scans with the same tag that issue nothing, dropped
       accesses, TAP and core resets. For each pair, every count of 0 to 47
       shifts ends once in Update-DR and once in five TMS high, with a new
       tag and, from 8 shifts on, a matching check field; every single bit
       outside the tag is flipped in a whole word; and 300 scans 1 to 16
       bits longer than the word leave it misaligned. None may reach the
       core unless the testbench's own CRC-8/AUTOSAR, checked against the
       specification's check values, finds the check field matching, and
       each rejection must show in the next capture only
   * - ``mbist-<test>``
     - ``sc_mbist``, four collars, four model memories with faults and spares
       (dv/mbist/tb_mbist_collars.sv), the fuse box and a stub of the clock
       controller; 30 tests from a fault-free run to repairs, overflows,
       faulty spares, fuse records, wake requests, timeouts, refusals, the
       alarm, 46 random fail maps, the switch between memories and control
       flops flipped while idle, and 12 tests of the detection of single
       faults, each compared with the model's fail words, counts, repair
       words and results

The subsystem testbench is built once (``make mbist-build``) and run once per
test with ``+test=<name>``. ``make mbist`` runs all of them. The fault-free
run of March C- over the four memories issues 104,960 operations, ten per
word, without a gap, as the model's stream does.

Every test takes its expected results from the model's run control
(``sc_mbist_session``), which decides the repair of each memory on its own.
Four tests aim at the switch of the shared analyzer from one memory to the
next, where the fail words of the memory that ends are still in the compare
pipeline when the next memory starts.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``mbist-switch_fails``
     - every memory of the selection fails in its first and in its last
       read, so a fail of each memory's last read meets one of the next
       memory's first read at each switch. The selections 1111, 0101, 1001
       and 1010 give every pair of consecutive memories (0 and 1, 0 and 2,
       0 and 3, 1 and 2, 1 and 3, 2 and 3), and so every pair of geometries
       that can follow each other (4,096 x 32 twice, then 2,048 x 24 or
       256 x 64, and 2,048 x 24 then 256 x 64). Memories run in ascending
       index order and the other geometries occur once, so the other five
       ordered pairs cannot occur. Each selection runs up(r0), where the
       first and last operations of a memory are reads in consecutive
       cycles, in both address orders, and March C-. Results, fail counts,
       repair words, flags, every fail word and the operation count of both
       runs are compared with the model
   * - ``mbist-switch_abort``
     - a wake request in each cycle from 8 before to 8 after the last read
       of the first memory, for the switches from memory 0 to 1, 1 to 2 and
       2 to 3 under up(r0), once with a fail in that last read and once
       without, and always with a fail in the first read of the next memory
       (102 runs). The model runs the operations that the run issued and
       applies the abort rule of the memory BIST chapter: PASS for a memory
       tested completely without a fail, ABORTED WITH FAILS after a fail,
       ABORTED otherwise. At most 3 operations may follow the wake request
   * - ``mbist-verify_split``
     - memory 0 starts from a fuse repair and overflows, memories 1 and 3
       are repairable and memory 2 passes: memories 1 and 3 get their soft
       repair and are verified alone (twice the operations of run 1), memory
       0 reports FAIL and keeps its fuse repair word, and the fault line is
       high
   * - ``mbist-analysis_check``
     - the first fail word of memory 1 reaches the analyzer with the index
       of memory 0 (forced at the analyzer's input for one cycle): the
       analysis check bit of ``o_parity_error`` must rise with the word or
       within 8 cycles after it,
       and no check bit may be set before

Detection
~~~~~~~~~

``make mbist-detection`` measures the detection target of the architecture on
the RTL, on each of the four memories. Coupling between physical neighbours
and the row and column backgrounds depend on the words per row, so every
geometry is measured on its own. The test injects one fault at a time into
the memory under test and runs every built-in algorithm on it with repair
disabled, so only run 1 takes place. The faults are drawn from a fixed seed
(``5eed0de7`` plus the memory index, or ``+seed=<n>`` plus the index): 12 per
class of the model, 132 per memory, at random cells, with random values and,
for coupling faults, a random physical neighbour as the aggressor. The
neighbour is taken from the model's geometry table for the memory under test
(``sc_mbist_neighbour``). The test classifies every pair again on the
geometry of ``sc_mbist_pkg`` and fails on a pair that is not adjacent there.

A repair word is staged before the first run (spare row 0 for row 37, spare
IO 0 for bit 21), and 2 faults of each class sit in a spare in use, where the
run reaches them through the repair: one in spare row 0 and one in spare IO 0,
or both in spare row 0 for the address faults, which name whole words. Cells
that the repair hides are never chosen. The background cycles through all four
and the address order through column-fast, row-fast and descending with the
fault, and the memory starts each run from the same random contents as its
reference.

Each run is compared with the model's run of the same algorithm on a
reference memory that holds the same fault: detected or not, the fail count of
run 1, every fail word into the analyzer, the first-fail record with its mask,
the memory's result and the fault line. Any difference fails the test and is
printed as a case with the memory, the fault and its background and order, the
algorithm, the expected and the seen value. A run that does not end within
the run limit stops the test. The test also requires March SS to detect every
fault but the retention faults, the checkerboard to detect every retention
fault, and no other algorithm to detect one.

A retention fault holds for 22 cycles per word plus 268, which is one whole
March SS run (the longest that a march can leave a cell unwritten) and a
margin. The retention class runs with a pause of the hold plus 356 cycles less
one pass over the memory, so that the checkerboard reads each cell 356 cycles
after its hold has run out. Both margins are far more than the few cycles by
which the RTL reaches a pause later than the model, so that difference
cannot change a result. The other classes do not depend on time, and their
runs use a pause of 16 cycles, which keeps the 4,096-word memories fast.

.. list-table::
   :header-rows: 1

   * - Memory
     - Words x bits
     - Words per row
     - Hold (cycles)
     - Retention pause (cycles)
   * - 0 and 1
     - 4,096 x 32
     - 8
     - 90,380
     - 86,640
   * - 2
     - 2,048 x 24
     - 4
     - 45,324
     - 43,632
   * - 3
     - 256 x 64
     - 2
     - 5,900
     - 6,000

The test is split into twelve targets, three per memory, so that ``make -j``
runs them side by side and no single target runs for long.
``mbist-detection_m<memory>_<part>`` runs one part of the classes on one
memory. Each part draws the faults of every class from the seed and runs only
its own, so the three parts of a memory run exactly the faults of one whole
run. ``mbist-detection_m<memory>`` runs the three parts of a memory and sums
their runs, and ``mbist-detection`` runs all twelve (for example ``make -j8
mbist-detection``).

.. list-table::
   :header-rows: 1

   * - Part
     - Classes
     - Runs per memory
   * - 1
     - stuck-at, transition, address with no access, address alias
     - 192
   * - 2
     - address with multiple access, inversion, idempotent and state coupling
     - 192
   * - 3
     - read destructive, deceptive read destructive, retention
     - 144

All 528 runs of each memory agree with the model, 12 of 12 in every class and
algorithm, with identical fail words (``make mbist-detection``, and ``make
mbist-detection_m0`` to ``mbist-detection_m3`` for one memory each). March SS
detects every fault of the ten static classes on every memory and misses only
the retention class, because it has no pause (listed in *Known issues*). The
faults detected, RTL and model alike, are given as memory 0 / 1 / 2 / 3:

.. list-table::
   :header-rows: 1

   * - Class
     - MATS+
     - March C-
     - March SS
     - Checkerboard
   * - stuck-at
     - 12 / 12 / 12 / 12
     - 12 / 12 / 12 / 12
     - 12 / 12 / 12 / 12
     - 12 / 12 / 12 / 12
   * - transition
     - 9 / 8 / 6 / 10
     - 12 / 12 / 12 / 12
     - 12 / 12 / 12 / 12
     - 10 / 9 / 9 / 8
   * - address, no access
     - 12 / 12 / 12 / 12
     - 12 / 12 / 12 / 12
     - 12 / 12 / 12 / 12
     - 12 / 12 / 12 / 12
   * - address, alias
     - 12 / 12 / 12 / 12
     - 12 / 12 / 12 / 12
     - 12 / 12 / 12 / 12
     - 8 / 5 / 8 / 6
   * - address, multiple access
     - 9 / 12 / 11 / 12
     - 12 / 12 / 12 / 12
     - 12 / 12 / 12 / 12
     - 9 / 11 / 6 / 6
   * - inversion coupling
     - 10 / 6 / 9 / 9
     - 12 / 12 / 12 / 12
     - 12 / 12 / 12 / 12
     - 8 / 2 / 7 / 4
   * - idempotent coupling
     - 9 / 3 / 9 / 5
     - 12 / 12 / 12 / 12
     - 12 / 12 / 12 / 12
     - 3 / 2 / 0 / 1
   * - state coupling
     - 11 / 12 / 11 / 7
     - 12 / 12 / 12 / 12
     - 12 / 12 / 12 / 12
     - 8 / 11 / 7 / 11
   * - read destructive
     - 12 / 12 / 12 / 12
     - 12 / 12 / 12 / 12
     - 12 / 12 / 12 / 12
     - 12 / 12 / 12 / 12
   * - deceptive read destructive
     - 0 / 0 / 0 / 0
     - 0 / 0 / 0 / 0
     - 12 / 12 / 12 / 12
     - 0 / 0 / 0 / 0
   * - retention
     - 0 / 0 / 0 / 0
     - 0 / 0 / 0 / 0
     - 0 / 0 / 0 / 0
     - 12 / 12 / 12 / 12


The coupling pairs follow the geometry. Of the 36 coupling faults of each
memory, the pairs are placed as follows.

.. list-table::
   :header-rows: 1

   * - Memory
     - Same bit, neighbouring words of a row
     - Neighbouring bits, where a row passes to the next bit
     - Neighbouring rows
   * - 0
     - 14
     - 6
     - 16
   * - 1
     - 19
     - 2
     - 15
   * - 2
     - 18
     - 4
     - 14
   * - 3
     - 8
     - 15
     - 13

The twelve parts ran side by side in 963 s (``make -j8 mbist-detection`` on a
machine loaded by other jobs). Each part's simulated cycles and Verilator CPU
time are:

.. list-table::
   :header-rows: 1

   * - Memory
     - Cycles of parts 1, 2, 3
     - CPU time of parts 1, 2, 3
   * - 0
     - 8,094,486, 8,094,486, 8,149,842
     - 247 s, 247 s, 249 s
   * - 1
     - 8,094,486, 8,094,486, 8,149,842
     - 247 s, 247 s, 250 s
   * - 2
     - 4,064,022, 4,064,022, 4,094,802
     - 127 s, 125 s, 125 s
   * - 3
     - 537,366, 537,366, 546,642
     - 16 s, 18 s, 18 s

Coverage (``make coverage``) runs the three parts of memory 3 only.

The analyzers are also proved: ``formal-sc_mbist_bira-invariant`` (k-induction
with bitwuzla, unbounded, at 4 rows of 4-bit words) shows an invariant of the
six sub-analyzers, and ``formal-sc_mbist_bira-decision`` shows that with it
they decide repairability exactly like an exhaustive search under the same
rules; ``formal-sva-mbist_bira`` runs the same properties in simulation.

Memory BIST through sc_top
~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level testbench also tests the memory BIST at the pins of ``sc_top``,
in its short build. dv/tb/sc_tb_mem_side.sv places the collars and model
memories of dv/mbist/tb_mbist_collars.sv and clocks them from ``o_cut_clk``,
as the memories are clocked on the chip, with the collars' functional ports
idle. The collar inputs and the read data cross through copies taken in the
low phase of ``i_clk``, which gives the timing of a balanced clock tree
without a race between ``i_clk`` and the gated clock. The fuse box of
dv/mbist/tb_mbist_fuse_box.sv answers the word-serial read port three cycles
after each request, from a record that the test sets: blank, built by the
model from four repair words, or damaged. The test drives ``i_por_n`` and
``i_mbist_start``, and the functional-side model drives ``i_wake_req``,
``i_quiesce_ack`` and ``i_lbist_start`` for it. To raise the fault detection
alarm in a run, tb_top flips one SIB update cell of the network by a force
on request of the test, which sets the network's parity alarm. Every
assertion is off from the flip until a TAP reset has restored the cell,
about 30 cycles, because the network's own assertions reject the flipped
cell and Verilator's ``$assertoff`` acts on all assertions whatever its
scope. The alarm check of dv/common stays off until a core reset has cleared
the alarm.

Expected values come from the memory BIST model over DPI. A test injects
each fault into the memory behind the collar and into a reference memory of
the model, and the model runs the March algorithm, the redundancy analysis,
the soft repair and the verify run as the memory BIST chapter describes. The
test compares every RESULT, both fail counts, the first-fail record, the
repair words at ``o_mem_repair`` and in REPAIR, STATUS.FAIL and ``o_fault``
with it. Every operation at ``o_mem_test_req`` and ``o_mem_test_select`` is
compared with the model's operation stream (memory, address, read or write,
write data within the memory width), and at the end of a complete run the
number of operations of each memory must equal the stream's. The LBIST
sessions of these tests take EXPECT from the LBIST session model, and the
CUT model compares every load with the model's load bits. The run through
SIB_MBIST executes a PDL case of dv/tests/cases retargeted by the network
model, which steps its TAP model on the TAP pins, and compares every scanned
bit that the retargeter cares about.

``make top-mbist`` runs the 24 tests below, which are also part of ``make
top`` and ``make test``.

The memory side checks the rules below in every test of the build. The
fault detection alarm check of dv/common is bound into ``sc_top`` as in the
other tests, and at the end of each memory BIST test STATUS.ALARM and
STATUS.PARITY of the memory BIST and the alarm bit of the TAP STATUS
register must be clear.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - scan path
     - ``o_scan_en`` low and ``o_chain_si`` zero while a test select or a
       test request is high, and while the test expects the memory BIST to
       hold the path
   * - test select
     - high only in the cycle after one with ``o_quiesce_req`` and
       ``i_quiesce_ack`` high, and a test request goes to exactly one selected
       memory
   * - fault line
     - ``o_fault`` low unless the test expects a fault
   * - fuse port
     - request and address held until the box answers, address inside the
       record

.. list-table::
   :header-rows: 1

   * - Make target
     - What it checks
   * - ``top-short-mbist_pass``
     - a run from the APB4 page (``12'h100``) over the four fault-free
       memories: every memory PASS, March C- at ten operations per word
       (104,960 operations), no fault and no alarm
   * - ``top-short-mbist_repair``
     - stuck IO, stuck cells, a stuck row and a transition fault in memories
       2 and 3: both REPAIRED with the model's repair words, a clean verify
       run, and the record for the tester equal to the model's record of the
       new repair words
   * - ``top-short-mbist_unrepairable``
     - three stuck IOs in memory 3 and a repairable cell in memory 2: memory
       3 FAIL with every sub-analyzer overflowed and its repair word kept,
       memory 2 REPAIRED by its own soft repair and a verify run over memory
       2 alone, the fault line and the interrupt
   * - ``top-short-mbist_keyon``
     - key-on: both resets, a programmed fuse record loaded onto
       ``o_mem_repair``, a run from ``i_mbist_start`` with the reset
       configuration over four memories with faults (every memory REPAIRED,
       one of them on top of its fuse repair), no second run while the pin
       stays high, then an LBIST session from ``i_lbist_start`` that passes
       with the model's signature
   * - ``top-short-mbist_lbist_refused``
     - while the memory BIST runs: LBIST from CTRL.START and from
       ``i_lbist_start`` ends ABORTED with cause REFUSED and loads nothing,
       the tester's ATE_EN request is refused (STATUS refused set, path not
       owned), and the memory BIST run goes on to PASS with every operation
       of the model's stream
   * - ``top-short-mbist_refused``
     - while an LBIST session runs: a memory BIST run from CTRL.START and from
       ``i_mbist_start`` is refused (STATUS.REFUSED, every result NOT RUN, no
       operation, no fault), CTRL.CLEAR clears the flag, and the LBIST
       session passes with the model's signature
   * - ``top-short-mbist_core_reset``
     - a soft repair of memory 3, then ``i_rst_n`` alone: ``o_mem_repair``
       unchanged in every cycle, REPAIR unchanged, STATUS.PARITY clear, and
       the next run PASS with the kept repair. Then ``i_por_n`` with a
       programmed record loads the record's words, and a run passes with them
   * - ``top-short-mbist_staged``
     - a repair word staged while idle takes effect at the start of the next
       run, one staged during a run only at the start of the run after it,
       and that run passes memory 2 because the staged word covers its fault
   * - ``top-short-mbist_abort_overflow``
     - three stuck IOs overflow every sub-analyzer of memory 2: FAIL is
       latched while the run is busy, a wake request then aborts the run,
       memory 2 stays FAIL, memory 3 is ABORTED and untested, and the fault
       line is high
   * - ``top-short-mbist_abort_fails``
     - a wake request after the first fail of run 1, and one in the verify
       run: ABORTED WITH FAILS both times, the fault line high, no repair
       word from the aborted run 1 and the soft repair kept after the aborted
       verify run
   * - ``top-short-mbist_fuse_row``
     - the fuse record maps spare row 0 over row 37 of memory 3, and a cell
       of spare row 0 fails in the field: REPAIRED with a spare IO as the
       model decides, a clean verify run, and the record for the tester equal
       to the model's before and after
   * - ``top-short-mbist_fuse_status``
     - a blank box (no repair, no error, no fault), a record with a flipped
       data bit and one with a corrupt marker (CRC error in FUSE_STATUS and
       STATUS, no repair, fault line), then a programmed record (its words
       loaded, fault line low)
   * - ``top-short-mbist_ijtag``
     - dv/tests/cases/top_mbist_run.pdl through the network: CONFIG written
       and read back and START written through the TDR behind SIB_MBIST, a
       run that repairs memory 3, then a repair word staged through the TDR
       and applied by a run from the APB4 page. The scans that then pass
       through the open TDR and the one that closes SIB_MBIST shift the
       staged write back with its tag and must issue nothing: no run, no
       staged word, no repair word change
   * - ``top-short-mbist_faulty_spare``
     - two cell fails in row 150 of memory 2 take spare row 0, whose bit 9 is
       stuck in every word: the verify run fails, memory 2 FAIL with both
       fail counts and the applied soft repair as the model gives them,
       fault line high
   * - ``top-short-mbist_wake_overflow``
     - a repairable fail in memory 2, then three stuck IOs overflow every
       sub-analyzer of memory 3 and a wake request aborts the run: memory 3
       stays FAIL, memory 2 (tested completely, its count equal to the
       model's) reports ABORTED WITH FAILS, no repair word changes, fault
       line high
   * - ``top-short-mbist_quiesce_timeout``
     - ``i_quiesce_ack`` held low with QUIESCE_TIMEOUT 40: ``o_quiesce_req``
       high for 40 to 44 cycles, no operation, the selected memories ABORTED
       and the others NOT RUN, no fault; the same run then passes with the
       acknowledge
   * - ``top-short-mbist_start_tie``
     - ``i_lbist_start`` and ``i_mbist_start`` rise in the same cycle: the
       memory BIST takes the path as the ownership order gives (REFUSED
       clear, memory 3 REPAIRED as the model gives), the LBIST run ends
       ABORTED with cause REFUSED and loads nothing, and a later LBIST run
       passes with the model's signature
   * - ``top-short-mbist_user_algorithm``
     - up(w0); up(r0, w1, r1); pause, down(r1, w0); up(r0) loaded over the
       APB4 page, column stripes and row-fast, over memories 1 and 2 with a
       stuck-at and a transition fault: both REPAIRED as the model gives,
       every operation of both runs equal to the model's stream, 7 per word
   * - ``top-short-mbist_all_reads_fail``
     - up(w1); up(r0 x6) over memories 1 and 3, so every read fails: fail
       counts of 6 per word and the first-fail record equal to the model's,
       both memories FAIL, and the 30,464 operations in as many consecutive
       cycles
   * - ``top-short-mbist_alarm``
     - a SIB update cell flipped while memory 1 is tested, after a
       repairable fail in memory 0: ``o_fault`` rises, no operation later
       than 4 cycles after it, STATUS.ALARM, ABORTED and FAIL set, memory 0
       ABORTED WITH FAILS with the model's count, memories 1 to 3 ABORTED,
       no repair word, the TAP STATUS alarm set. A TAP reset and a core
       reset clear the alarm, and a run then passes
   * - ``top-short-mbist_quiesce_flip``
     - the clock controller's quiesce request flipped high in the first cycle
       after the release of a run of memory 1, while the run control still
       waits in its release state: ``o_quiesce_req`` low from the first edge
       after the flip, STATUS.BUSY from the third at the latest, the alarm at
       the second, the model's results with STATUS.ALARM and ``o_fault`` set.
       After a core reset a second run passes on the free path
   * - ``top-short-mbist_rate``
     - March C- and March SS over the four memories: 10 and 22 operations
       per word, every operation of a run in consecutive cycles across
       elements and memories, the first operation at the pins 6 cycles after
       the first cycle in which ``o_quiesce_req`` and ``i_quiesce_ack`` are
       both high and ``o_irq`` 10 cycles after the cycle of the last
       operation, both counted from one cycle to the other with the pins
       sampled at the falling edge, the same for both algorithms
   * - ``top-short-mbist_ijtag_record``
     - a tester run through SIB_MBIST alone, with the testbench's own scans
       of words that the network model builds, check field included, in the
       TDR format of the memory BIST chapter, none of them rejected: VERSION
       and CONFIG read
       back, START, then every RESULT, FAIL_COUNT, REPAIR word and the six
       FUSE_RECORD words read through the TDR against the model. A soft
       repair for memory 1 is then written through the TDR (pending bit read
       back), a run started through the TDR applies it and passes, and the
       readout is repeated. Scans that shift the accepted tag back start
       nothing
   * - ``top-short-mbist_each_result``
     - one memory of each result in one run from a programmed fuse record:
       memory 0 PASS, memory 1 REPAIRED, memory 2 FAIL by overflow with its
       fuse repair word kept, memory 3 FAIL in the verify run through a stuck
       IO of the spare row that its soft repair takes. The verify run covers
       memories 1 and 3 alone, and the six FUSE_RECORD words read over APB4
       must equal the model's record of the repair words in use

Each item of the memory BIST test plan is covered at the pins of
``sc_top`` and in the subsystem testbench by the tests below:

.. list-table::
   :header-rows: 1

   * - Item
     - Through ``sc_top``
     - Subsystem
   * - key-on run from ``i_mbist_start`` and from APB4 with a fuse repair and
       a new field fail (REPAIRED)
     - ``mbist_keyon`` (pin), ``mbist_fuse_row`` (APB4)
     - ``mbist-keyon_repair``
   * - fault-free run (PASS)
     - ``mbist_pass``
     - ``mbist-fault_free``
   * - more fails than spares: FAIL latched before the run ends, fault line
     - ``mbist_abort_overflow``, ``mbist_unrepairable``
     - ``mbist-overflow_fail``
   * - field fail inside a fuse-used spare row
     - ``mbist_fuse_row``
     - ``mbist-lw5_fuse_row``
   * - faulty spare row, verify run fails
     - ``mbist_faulty_spare``
     - ``mbist-faulty_spare``
   * - blank fuse box (no error), corrupt record (fault line)
     - ``mbist_fuse_status``
     - ``mbist-fuse_blank``, ``mbist-fuse_corrupt``
   * - wake request after an overflow in run 1 and during the verify run
       (ABORTED WITH FAILS, fault line)
     - ``mbist_wake_overflow``, ``mbist_abort_overflow``,
       ``mbist_abort_fails``
     - ``mbist-wake_overflow``, ``mbist-wake_fails``, ``mbist-wake_verify``
   * - quiesce timeout
     - ``mbist_quiesce_timeout``
     - ``mbist-quiesce_timeout``
   * - LBIST and memory BIST requested at once, and each during the other
       (refused and flagged)
     - ``mbist_start_tie``, ``mbist_lbist_refused``, ``mbist_refused``
     - ``mbist-refused`` (clock controller stub)
   * - core reset alone with repaired memories in use (repair words kept)
     - ``mbist_core_reset``
     - ``mbist-core_reset``
   * - tester run through the 1687 network: record read back, soft repair
       written, pass-through scans repeat nothing
     - ``mbist_ijtag_record``, ``mbist_ijtag``
     - none (``unit-mbist_tdr``, ``unit-ijtag``)
   * - user algorithm
     - ``mbist_user_algorithm``
     - ``mbist-user_algorithm``
   * - every read failing: no stall, exact counts
     - ``mbist_all_reads_fail``
     - ``mbist-all_reads_fail``
   * - fault detection alarm during a run
     - ``mbist_alarm``
     - ``mbist-alarm`` (alarm input driven)
   * - repair decision of each memory: a repairable memory beside an
       unrepairable one is repaired and verified alone, the unrepairable one
       keeps its repair word
     - ``mbist_unrepairable``, ``mbist_each_result``
     - ``mbist-verify_split``, ``mbist-overflow_fail``
   * - switch of the shared analyzer between memories, with fails in the
       last and first reads and aborts around the switch
     - none
     - ``mbist-switch_fails``, ``mbist-switch_abort``,
       ``mbist-analysis_check``

The targets of the memory BIST are measured as follows. The detection
target is measured by ``make mbist-detection`` on each of the four memories.
The BIRA's decision over 10,000 random fail maps per geometry is measured by
``make unit-mbist_bira``; that every repaired memory of those maps passes the
verify run is measured in the model (``make model-mbist``), while the RTL
runs the verify run on 46 maps (``make mbist-random_maps``). One operation per
cycle with the fixed latency is measured through ``sc_top`` by ``make
top-short-mbist_rate`` and in the subsystem by ``make mbist-fault_free``. The
clock controller's part of the collar select rule is proved by ``make
formal-sc_occ-ownership`` (the grant implies the request and the
acknowledge), and the memory BIST's part by ``make
formal-sc_mbist_select-select`` (no test select and no test request without
the grant and the acknowledge in the same cycle). The same property as SVA
(formal/sc_mbist_select_sva.sv) is bound into ``sc_mbist`` in the top-level
and subsystem testbenches, and the memory side checks the rule at the pins in
every top-level memory BIST test. The sub-analyzers are proved
against an exhaustive reference by ``make formal-sc_mbist_bira-decision``.

Code coverage
-------------

``make coverage`` measures the line and branch coverage of the files of
rtl/sc_top.f and rtl/mbist.f and the cover points of the corner cases. It
builds every unit testbench, both builds of the top-level testbench, the
TAP-level testbench, the LBIST testbench and the memory BIST subsystem
testbench again with Verilator ``--coverage-line --coverage-user`` into
``<build>/codecov``, so the ordinary builds are left as they are. Each
test writes its own data file, and the log of each build and test is kept in
``<build>/codecov/logs``. The OpenOCD test is left out, because its harness
is not built with the simulation flags. The memory BIST tests of the short
top-level build (``top-short-mbist_*``) are not part of the run either, so
the memory BIST files are measured by their unit and subsystem testbenches
and by the other top-level tests.

The run is organized so that its longest path starts first and nothing
waits for anything but its own build:

- Each of the five shared testbenches is built in its own folder by a make of
  its own (``make codecov-group-<name>``), which starts the tests of that
  build as soon as it is done. The shared builds start before the unit
  tests, because a shared build followed by its slowest test is the longest
  path of the run.
- Every unit testbench is built and run in its own folder as a target of its
  own (``make codecov-run-unit-<name>``).
- The slowest tests, listed in SLOW_TESTS of the Makefile, start ahead of the
  other tests of their build. ``make test`` starts them first as well.
- All of these are prerequisites of ``make coverage``, so under ``make -j`` they
  share the job slots with the other goals of the command line.

When every test has passed, the target checks that each test left a data
file, ``verilator_coverage`` merges them, and scripts/coverage_report.py
writes the table per RTL file, the cover points and the exclusions to
``<build>/codecov/report.txt``. Every missed line and arm is listed in
``uncovered.txt`` beside it, and the annotated sources are in
``annotated/``.

The target fails when the lines or the branches of all RTL files together are
below 90%, when a test fails or leaves no data file, when a cover point is not
hit and when an exclusion no longer fits the data.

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
~~~~~~~~~~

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
~~~~~~~

The figures below were measured by ``make -j8 coverage`` from an empty build
folder on the current version.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured by ``make coverage``
   * - Lines of rtl/sc_top.f and rtl/mbist.f
     - at least 90%
     - 3,896 of 3,940 (98.9%)
   * - Branches of rtl/sc_top.f and rtl/mbist.f
     - at least 90%
     - 1,481 of 1,505 (98.4%)
   * - Excluded points
     -
     - 100 (assertion blocks, constant functions and four unreachable
       default arms, each listed with its reason in dv/coverage_waivers.txt)
   * - Cover points hit
     - all
     - 13 of 13
   * - Run time from a clean build folder
     - ten minutes with ``-j8``
     - 1,589 s on the shared eight-core machine at a load average of 28
       from other jobs (see below)

The missed lines and arms are in the LBIST units and the memory BIST run
control: the checkpoint table port sc_lbist_table (19 lines, 5 arms), the
register file sc_lbist_regs (11 lines, 9 arms), the configuration registers
sc_lbist_config (9 lines, 2 arms), the sequencer sc_lbist_seq_load and
sc_lbist_seq (4 arms) and sc_mbist_ctl (5 lines, 4 arms). The report lists
each one.

The run time is that of its longest path, the build of the short top-level
testbench followed by ``top-short-capture_wrap``, which runs more than 65,536
patterns through ``sc_top`` with the coverage counters (234 s of CPU time on
its own). The other builds and tests fit beside it. The table below records
runs of ``make -j8 coverage`` under the present organization, which starts the
shared builds at once, and under an earlier one, which started them after the
last unit test had started. Each run started from an empty build folder. The
machine is shared, and its other jobs set most of the run time, so the runs
compare only at similar loads.

.. list-table::
   :header-rows: 1

   * - Organization
     - Load average
     - Shared builds started
     - ``make -j8 coverage``
   * - earlier, unit tests first
     - 15
     - after 197 s
     - passed in 855 s
   * - earlier, beside a run of the present one
     - 26
     - after 1,070 s
     - passed in 1,933 s
   * - present
     - 28
     - at the start
     - passed in 2,065 s (the build 1,359 s, the test 701 s)
   * - present, beside a run of the earlier one
     - 26
     - at the start
     - failed after 1,829 s, when ``jtag-fdm_lbist_parity`` passed its
       wall-clock limit
   * - present
     - 28
     - at the start
     - passed in 1,589 s (the build 901 s, the test 682 s)

Cover points
~~~~~~~~~~~~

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
     - 2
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
~~~~~~~~~~~~~~~~~~

A make fragment adds a testbench that several tests share with one line, as
mk/lbist.mk does::

   $(eval $(call CODECOV_SHARED,lbist,lbist/sim,$(LBIST_TARGETS)))

The arguments are the name of the group, the build as a file target relative
to the build folder and the test targets run on it. A test target that builds
its own testbench is added to ``CODECOV_UNIT_TESTS`` instead. ``make
coverage`` reads both lists after every fragment has been read, so the order
of the includes does not matter, as long as the fragment comes after
mk/codecov.mk, which defines ``CODECOV_SHARED``. A new test that runs longer
than the others of its build belongs in SLOW_TESTS.

Each test target must pass ``$(SIM_RUN_FLAGS)`` to its simulation, and a
build that contains ``sc_top`` must add ``$(TOP_BINDS)`` to its sources, so
the cover points are bound into it.

Formal
------

``make formal`` proves the clock-domain crossings, the clock controller, the
stream nibble source, the instrument network, the redundancy analyzers and
the collar select rule of the memory BIST with SymbiYosys at small
sizes, and then runs the
same properties as concurrent SVA in Verilator. It fails on any failed,
undecided or timed-out proof (``FORMAL_TIMEOUT``, 3,600 s per task). The
proofs run in parallel under ``make -j``.

Each unit has a proof harness, ``formal/<unit>_props.sv``, which instantiates
the unit at reduced size, wires the reset indications as ``sc_top`` does,
states what the neighbouring logic guarantees as assumptions and states each
property as an immediate assertion over ghost registers. ``formal/<unit>.sby``
holds one task per group of properties and a cover task (two for
``sc_xhs``, one per direction). The concurrent form of every property is in
``formal/<unit>_sva.sv``, a module that you bind to the unit in any testbench
(``bind sc_afifo sc_afifo_sva u_sva (.*);``). The clock controller harness
connects the ports by name and keeps the ghost state apart from the port
list, so a new port needs one line in the instance and one input.

The instrument network harness, ``formal/sc_ijtag_props.sv``, instantiates
``sc_tap`` and ``sc_ijtag`` as ``sc_top`` wires them, because the enables of
the network come from the TAP controller. It checks them against a reference
TAP controller and instruction register of its own (``formal/sc_ijtag_ref.sv``)
and against the active path that ``formal/sc_ijtag_path.sv`` derives from the
update cells and the table, as the section "Instrument network" of the
interface specification defines it. It reads the cells ``u_ijtag.shift_r`` and
``u_ijtag.update_r`` and the enables inside each SIB by hierarchical name.
The other inputs of ``sc_tap`` are free. ``formal/sc_ijtag_sva.sv`` holds the
same properties as concurrent SVA, and ``formal/sim/tb_ijtag_sva.sv`` connects
it to the same pair of units, since the SVA module needs both.

The collar select harness, ``formal/sc_mbist_select_props.sv``, instantiates
the whole ``sc_mbist`` with free inputs, its TAP side held in reset, and
assumes both resets in the first step. It asserts that no test select and no
test request leave the block in a step without ``i_occ_grant`` and
``i_quiesce_ack``, which k-induction proves at depth 2, and its cover task
reaches a test request to memory 3 in 8 steps. With the ownership proof of
the clock controller, whose grant implies the request and the acknowledge,
this gives the collar select rule of the memory BIST chapter.

Clock model
~~~~~~~~~~~

The TCK and core domains are asynchronous, with no frequency ratio unless the
assumptions below give one. The clock ports are used as tick enables of the
formal step: ``formal/sc_tick_map.v``, applied after elaboration, turns every
flop into one that loads only in the steps in which its clock port is high,
and an asynchronous reset acts in the step in which it is asserted. Each
domain therefore advances in any subset of the steps, the same step as the
other domain included, which covers every order of edges. Metastability is
not modelled. The clock controller has one clock, which its harness alternates
from step to step so that the latch-based clock gate is part of the proof and
every CUT pulse is seen on ``o_cut_clk``.
The instrument network harness alternates TCK in the same way, so that the
instruction register, which loads on the falling edge, and the network, which
loads on the rising edge, see every edge in order. TRST is free in every step.

Watched data
~~~~~~~~~~~~

The FIFO, handshake and nibble source harnesses send a filler value and two
watched values, FIRST before SECOND, each at most once and at points of the
stream that the solver chooses, and never a fourth value. The units never
look at the data, so this covers loss, duplication, corruption and reordering
of any stream. An entry that is pending while either side sees its own reset
or the peer indication may be dropped. An entry that is pending while the core
side, which realigns, sees one must never be read afterwards, and on the TAP
side of a handshake the same holds for a TAP reset.

The handshake harness resets the TAP side as ``sc_top`` does. A TAP reset
resets the TAP side of all three handshakes, Test-Logic-Reset through the
synchronous reset inputs of ``sc_xhs`` (``i_src_sync_rst_n`` for the register
requests, ``i_dst_sync_rst_n`` for the responses and STATUS snapshots). After
its own reset, the core realigns the response and STATUS toggles only once it
has seen the blocked flag from the TAP side, which crosses through four
synchronizer stages.

Assumptions
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - In the CWDATA FIFO harness, the TAP writes no nibble in
       Test-Logic-Reset or in the 8 TCK cycles after it
     - Shift-DR is four TCK cycles after Test-Logic-Reset and a nibble takes
       four more.
   * - A TAP-side reset (TRST or Test-Logic-Reset) lasts at least three core
       cycles, and in the handshake harness so does TRST alone
     - the TAP reset lengths that the section "Reset of one domain alone" of
       the interface specification requires
   * - In the response direction of the handshake, at least three core edges
       lie between two TCK edges
     - TCK runs at no more than a quarter of the core clock (20 MHz against
       80 MHz), as the same section requires
   * - The capture settings and the CUT reset length (TIMING.RESET_CYCLES) of
       ``sc_occ`` change only while the path is idle, and the reset length is
       1 to 255
     - The configuration never changes under a running stream. TIMING cannot
       be written while STATUS.BUSY is set, and a RESET_CYCLES of 0 is refused.

The handshake proofs need no quiet period after Test-Logic-Reset.

Proofs
~~~~~~

All proofs are unbounded. Most use ``abc pdr`` with the anytime schedule
turned off (``abc pdr -l``). sby starts pdr with that schedule, whose time
limit per property lets the load of the machine decide which property is
worked on and so how long a proof takes. Without it a proof does the same
work on every run. The length of the CUT reset sequence (``sc_occ
sequence``) and the memory BIST analyzers and collar select are proved by
k-induction (``smtbmc``). pdr learns a comparison of two 8-bit counts only
frame by frame, so the sequence task states invariants of the two CUT reset
timers of ``sc_occ`` through hierarchical references into the unit (the
quiesce request is high in every state but idle, the second timer runs on
the complement of the first one's count and with the LBIST length exactly in
the CUT reset state, the running count is 1 to RESET_CYCLES there and equals
the number of sequence cycles so far), and proves them with the two length
properties at depth 4. The cover tasks are bounded
(``smtbmc``, 60 steps, 50 for the request direction of ``sc_xhs`` and 40 for
``sc_lpct_src``) and only show that the assumptions leave each case
reachable: both watched entries delivered, FIRST dropped by a reset of each
side (Test-Logic-Reset alone included) with SECOND delivered, a full FIFO,
each progress bound reached exactly, a change of owner each way, a
launch-capture pair (also one with the LBIST request withdrawn between launch
and capture), a CUT reset sequence of three cycles followed by the drop of
``o_quiesce_req``, and an LBIST release without a rise of scan enable.
The cover task of the instrument network (``smtbmc``, 100 steps, which are
50 TCK cycles) reaches an Update-DR with each instrument port selected, a
capture on a path longer than 9 bits, a change of the path length at
Update-DR, and a Shift-DR of another instruction with SIBs open.

All 28 tasks passed in the ``.ci/run`` of this version, the 20 proofs and the
eight cover tasks, and so did the seven SVA testbenches. The times in the
table below are those of that run, where ``make formal`` shared the 8-core
machine with the other five targets of the test command (load average about
8). In that run the cover tasks took 16 s and 45 s for the two directions of
``sc_xhs``, 9 s for ``sc_afifo``, 33 s for ``sc_occ``, 2 s for
``sc_lpct_src``, 64 s for ``sc_ijtag``, 11 s for ``sc_mbist_bira`` and 21 s
for ``sc_mbist_select``, and the proofs of ``sc_mbist_bira`` took 52 s
(invariant) and 20 s (decision) and that of ``sc_mbist_select`` 15 s.

As a hand-run check, a copy of the FIFO without the read pointer realignment
fails ``entries`` and ``formal-sva-afifo``, and a copy of the clock controller
that raises scan enable without the acknowledge fails ``ownership`` and the
simulation. Eight further copies of the clock controller, each with one fault
in the LBIST release, each fail their task and ``formal-sva-occ``: a CUT reset
after a tester release, one after an LBIST release without a rise of scan
enable, a sequence one cycle short, the request dropped during the CUT reset,
no FALL_SETTLE wait before it, the CUT clock stopped in it, a pair split by a
withdrawn request and a release that waits for a tester request before it
ends. Three copies with a wrong sequence length fail ``sequence``, whose
induction step fails on them: one that starts both timers at 2 (one cycle
short), one that releases both at a count above RESET_CYCLES (one cycle long)
and one that times the LBIST release with the core reset length. The same
copy that raises scan enable without the acknowledge fails ``ownership``
with ``abc pdr -l`` as well, with a counterexample of 43 steps.

A copy of the network whose SIBs shift or update off the active path fails
``hold`` and ``formal-sva-ijtag``, a copy of ``sc_tap`` that raises
``o_ijtag_capture`` under any instruction and a copy that selects a port from
its own SIB alone fail ``enables`` and the simulation, a copy that loads the
update cells in Shift-DR fails ``path`` and the simulation, and one that
writes the parity of the old update cells fails ``parity`` and the simulation.
A copy that loads the update cells at Capture-DR as well passes every task,
because every shift cell equals its update cell at each Capture-DR.

.. list-table::
   :header-rows: 1

   * - Task
     - Size
     - Properties
     - Time
   * - ``sc_xhs req_transfers``
     - 2-bit data, TAP to core (the register request crossing)
     - Each request is delivered once with its data, and never after a reset
       seen by the core dropped it. Order is kept, and nothing is lost except
       across a reset.
     - 5 s
   * - ``sc_xhs req_progress``
     - as above
     - a live request is delivered within SYNC_STAGES + 1 = 4 core cycles
     - 6 s
   * - ``sc_xhs rsp_transfers``
     - 2-bit data, core to TAP (the response and STATUS snapshot crossings)
     - as for the requests, with a TAP reset as the TAP-side drop
     - 17 s
   * - ``sc_xhs rsp_progress``
     - as above
     - A live transfer is delivered within SYNC_STAGES + 3 = 6 TCK cycles
       (the hold after a core reset indication and the take). The core
       sending side is ready again within SYNC_STAGES + 4 = 7 TCK cycles once
       neither side sees a reset.
     - 14 s
   * - ``sc_afifo entries``
     - 2-bit data, depth 4, three-stage synchronizers, reset styles of
       ``sc_top``
     - No phantom or repeated entry, and nothing read after a reset seen by
       the read side dropped it. Order is kept, and nothing is lost except
       across a reset.
     - 88 s
   * - ``sc_afifo progress``
     - as above
     - a live entry is read within SYNC_STAGES + DEPTH - 1 = 6 read cycles
       with the reader ready
     - 546 s
   * - ``sc_afifo level``
     - as above
     - no read from empty and no write into full, until the first reset after
       start-up
     - 15 s
   * - ``sc_occ ownership``
     - package sizes, CUT reset of 1 to 255 cycles
     - At most one owner and one holder. The owner is the holder, and only
       while it requests the path. The holder takes the path only on its own
       request when it is not refused, keeps it until ``o_quiesce_req`` falls
       and changes only through idle. A refused LBIST request stays refused
       until it is withdrawn. The owner leaves exactly at the edge after
       ``o_path_drop``. ``o_scan_en`` rises only after ``i_quiesce_ack`` and
       the holder's request in the previous cycle, and it is high only with
       ``o_quiesce_req`` and never while ``o_cut_rst_n`` is low. The CUT reset
       sequence comes only after an LBIST ownership in which ``o_scan_en``
       rose, holds ``o_quiesce_req`` high and ends before it falls. Every
       such ownership ends with it. The two timers of the CUT reset never
       disagree (``o_check_error`` stays low).
     - 10 s
   * - ``sc_occ sequence``
     - as above
     - The CUT reset sequence holds ``o_cut_rst_n`` low for exactly
       RESET_CYCLES cycles, with the invariants of the two timers given above.
     - 2 s
   * - ``sc_occ pulses``
     - as above
     - Shift pulses are at least two cycles apart. With scan enable high in a
       test the CUT clock pulses exactly with ``o_shift_pulse``. After
       ``o_scan_en`` falls in an ownership, the next CUT pulse (capture, CUT
       reset or pass-through) comes FALL_SETTLE cycles later or after that.
       The CUT clock pulses at every edge at which ``o_cut_rst_n`` is low. At
       most one launch-capture pair comes per capture window, never split
       except by a core reset, also when the request is withdrawn between
       launch and capture.
     - 6 s
   * - ``sc_occ progress``
     - as above
     - A slice on an owned path, with scan enable high for RISE_SETTLE cycles
       and no capture start, is shifted within SHIFT_BOUND = 2 cycles.
       ``o_quiesce_req`` falls within RELEASE_BOUND = 2 cycles of the end of
       the CUT reset sequence.
     - 3 s
   * - ``sc_lpct_src nibbles``
     - channel FIFO depth 4
     - every channel nibble sampled every second cycle reaches the receiver
       once and in order, or is lost only with ``o_overflow`` after its sample
       or ``o_overrun`` while it waits, or is cleared by reset or loss of
       ownership and never delivered after that
     - 32 s
   * - ``sc_lpct_src progress``
     - as above
     - a live nibble on the selected channel path reaches the receiver within
       CHAN_FIFO_DEPTH - 1 = 3 ready cycles
     - 53 s
   * - ``sc_ijtag enables``
     - package table (9 SIBs, 8 ports), ``sc_tap`` and ``sc_ijtag`` as wired
       in ``sc_top``
     - ``o_ijtag_capture``, ``o_ijtag_shift`` and ``o_ijtag_update`` are high
       exactly while IJTAG is the instruction of the reference TAP and it is
       in Capture-DR, Shift-DR or Update-DR. The TAP reset flag is high
       exactly in Test-Logic-Reset. ``o_ijtag_sel[k]`` is high only with
       IJTAG and every SIB above port ``k`` and its own SIB open.
     - 2 s
   * - ``sc_ijtag hold``
     - as above
     - A SIB off the active path sees no capture, shift or update enable, and
       both its cells keep their values except at a TAP reset.
     - 3 s
   * - ``sc_ijtag path``
     - as above, instrument ``k`` counted as ``k + 1`` bits
     - The update cells, and so the path length summed over the SIBs and
       ports of the active path, change only at the rising edge that ends
       Update-DR under IJTAG or one in Test-Logic-Reset, or at TRST.
     - 8 s
   * - ``sc_ijtag parity``
     - as above
     - the parity error of the update cells never rises
     - 3 s

The clock controller harness takes a CUT pulse with ``o_scan_en`` low under
``o_quiesce_req`` for a capture pulse only while ``o_cut_rst_n`` is high, and
it ends a test where the CUT reset sequence starts. That sequence runs the CUT
clock with scan enable low before the request falls, so its pulses would
otherwise count as captures.

``o_overrun`` also flags a dropped TAP nibble, so the nibble source proof
would accept a channel nibble lost in the same cycle as a TAP drop.
``sc_cwdec`` has no proof yet.

SVA in simulation
~~~~~~~~~~~~~~~~~

``make formal-sva`` binds the SVA modules into small testbenches under
``formal/sim`` (``sc_top`` sizes: 4-bit data and depth 8 for the FIFO, 8-bit
data for the handshake) with random traffic, random one-sided and two-sided
resets and TCK between 20 MHz and about 8 MHz. The handshake testbenches run
for 200,000 core cycles and the others for about 40,000. The FIFO and
handshake assertions compare every delivery with the accepted stream by
sequence number, as the ghost state of the proofs does. Each testbench fails
if any property was never exercised. The counts below come from the
``.ci/run`` of release 1.0, and those of ``formal-sva-ijtag`` from a run of
that target on commit 30aa08a.

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
   * - ``formal-sva-afifo``
     - pass: 2,810 reads checked, 6 after a drop, 720 writes checked for
       full, 6,264 waiting cycles
   * - ``formal-sva-xhs_req``
     - pass: 5,073 requests delivered, 6 after a drop
   * - ``formal-sva-xhs_rsp``
     - pass: 5,627 transfers delivered, 196 after a drop
   * - ``formal-sva-occ``
     - pass: 34 changes of owner, 588 rises of scan enable, 5,937 shift
       pulses, 569 capture pulses (11 pairs with the LBIST request withdrawn
       between launch and capture), 5,714 waiting cycles, 53 CUT reset
       sequences, 7 LBIST releases without a rise of scan enable, 14 refused
       LBIST requests
   * - ``formal-sva-lpct_src``
     - pass: 16,889 channel nibbles delivered, 23 overflows, 679 waiting
       cycles
   * - ``formal-sva-ijtag``
     - pass (``SEED=1``, 6,000 random TAP operations): 260 Update-DR with
       a port selected, 895 path changes,
       18,155 enables with SIBs off the path, 1,774 Shift-DR of other
       instructions with SIBs open, 38 TRST in Shift-DR, all 8 ports selected

Fault detection flow
--------------------

The table of reachable values that the fault detection unit checks is built
and checked by the flow in the section "Reachable values" of the interface
specification. ``make fdm-table`` regenerates the table, and ``make
fdm-table-check`` reruns the flow and fails if the result differs from the
committed table. You must regenerate the table after any change to the RTL
files it was made from. On this version ``make fdm-table-check`` matched the
committed table in 3,534 s with two jobs on the loaded machine.

.. list-table::
   :header-rows: 1

   * - Make target
     - What it checks
   * - ``unit-fdm``, ``jtag-fdm_*``
     - every partition with a value outside its table, every parity input,
       the capture check input, alarm latency, latching and release by reset
       only, at unit level and through the pins. The memory BIST partitions
       and the 26 memory BIST check inputs are checked at unit level only,
       with three unlisted values per check and every listed value
   * - ``unit-fdm_capture``
     - the capture pulse check against the rules of the interface
       specification for every pulse count, holder, pulse setting, way of
       closing and load length, then behind the clock controller: 1,500 runs
       of both holders with suppressed captures, releases, acknowledge drops
       and core resets at random points without a single error, and 200 flips
       of the second-pulse flop and 200 extra LBIST capture requests, each
       reported in the cycle after its window closes
   * - ``fdm-table-hash``
     - the committed table of reachable values was made from the current RTL
   * - ``lbist-alarm_mid_session``, ``lbist-alarm_at_start``,
       ``lbist-fdm_second_pulse``, ``lbist-fdm_capture_start``
     - the alarm during and before an LBIST run, and from the capture pulse
       check (see `LBIST testbench`_)
   * - ``lbist-fdm_capture_pending``
     - a flipped capture pending flag between sessions ends the run at the
       drain limit (see `LBIST testbench`_)
   * - ``lbist-fdm_quiesce_request``, ``top-short-mbist_quiesce_flip``,
       ``lbist-fdm_idle_flags``
     - a quiesce request flipped after the release of an LBIST or memory
       BIST run falls at the next edge and sets the alarm, and the run ends.
       The LBIST sequencer's busy flag and path request flipped while idle
       are cleared at the next edge and set the alarm

Mutants
-------

The mutant table (dv/mutants/mutants.tsv) holds deliberate design faults.
Each row is a one-line change of the RTL that ``make mutants`` applies to a
copy of rtl/ and runs against the row's catching test. A row is killed when
that test fails, and the cycle watchdog of a testbench counts as a failure. A
build error or a run longer than MUTANT_TIMEOUT (1,800 s, build included) is no
kill. ``make mutants`` fails on every row that is neither killed nor waived.

Every row is a make target of its own, ``mutant-<id>``, which make defines from
the table when it reads the makefiles. The target first runs the row's
catching test on the unchanged design in the ordinary build folder, so that a
kill means a failing mutant. It then copies rtl/ to
``<build>/mutants/rows/<id>``, applies the row to that copy and runs the
catching test there with the copy's own build folder. Rows therefore share no
build with each other or with the plain tests. A catching test that is a
group of tests (``mutants-top-short``, ``mutants-lbist``, ``mutants-mbist``)
builds its testbench once per row, takes job slots from the calling make and
stops at its first failing test. The row writes its result to ``<build>/mutants/results/<id>.tsv``
and the output of its test to ``<build>/mutants/logs/<id>.log``.

``make mutants`` depends on every row and on the eqy proofs of the waived
rows, so ``make -j8 mutants`` runs them side by side. It then collects the
results into ``<build>/mutants/results.tsv`` and fails on a row that is
neither killed, waived nor listed as a known survivor, on a known survivor
that is killed, and on a row that left no result. ``MUTANT_IDS`` limits the
run to the rows it names and to their eqy proofs, for example ``make mutants
MUTANT_IDS="M12 M41"``.

Rows compile the testbench C++ without optimization, which shortens the
build. The rows of the tests in MUTANT_OPTIMIZED_TESTS (``unit-lbist_seq``,
``unit-mbist_bira``) keep the optimized build, because their simulation takes
longer than the build, and a row of ``unit-lbist_seq`` that hangs runs to the
testbench watchdog of 2,000,000 cycles. The eqy proofs and the rows of the
slowest catching tests (``unit-lbist_seq``, ``unit-mbist_bira``,
``mutants-lbist``, ``mutants-top-short``, ``mutants-mbist``) are started
first, so that they do not form the tail of the run.

The table below records a run of ``make -j4 mutants`` on the version with
the 55 rows of the first two draws, from an empty build folder on the
eight-core machine, which other jobs kept at a load average of 14 to 29. It
passed in 27 min 50 s, the plain runs of the catching tests and the two eqy
proofs included. It killed 52 of the 55 rows and proved M10 and M46
equivalent. M35 survived and was listed as a known survivor on that version.
The run times of the rows add up to 57 minutes (3,400 s).

.. list-table::
   :header-rows: 1

   * - Catching test
     - Rows
     - Run time of one row
   * - ``unit-lbist_seq``
     - 9
     - 156 s to 224 s, build included (M52, M53 and M55 end at the
       watchdog)
   * - ``mutants-lbist``
     - 1
     - 93 s
   * - ``unit-lpct``, ``unit-lbist_regs``, ``unit-tap``, ``unit-cwdec``
     - 26
     - 33 s to 66 s
   * - the other unit tests
     - 19
     - 16 s to 37 s

The lines were drawn with ``shuf`` in four draws, each from a seed file of
SHA-256 digests, and half of the rows of the first two draws are control
logic. The first draw (M01 to M33) covers the units that existed before the
LBIST manager. The second draw (M34 to M57, ``make mutants-draw-second``) covers
sc_lbist, sc_lbist_seq, sc_lbist_regs, sc_fdm, sc_fdm_capture and sc_xside,
and those lines of sc_occ and sc_misr that git blame places after the commit
that added the table. It takes one row per 150 lines of that code (3,460
lines, so 24 rows) and at least one row per unit. Rows of sc_lbist run against
the whole LBIST testbench (``make mutants-lbist``), and rows of sc_xside
against the afifo and xhs testbenches.

The third draw (M58 to M68, ``make mutants-draw-network``) covers the
instrument network: sc_ijtag, sc_ijtag_sib and the lines of sc_tap that git
blame places after commit 35d9e65, the last one before the network. Those are
349 lines, and an operator applies to 23 of them. It takes one row per 34
lines, so 11 rows, because one row per 150 lines would leave the network
three. Nine of its rows are control logic, because the only datapath lines of
the network write the parity of the update cells, and the draw moves a slot
that a unit cannot fill to the other class. Every row of this draw, the two on
sc_tap included, runs against the network testbench ``unit-ijtag``
(dv/unit/ijtag), since ``unit-tap`` never loads the IJTAG instruction. That
testbench drives ``sc_tap`` and the network through the TAP pins and compares
every SIB cell, instrument register and network pin with a reference of the
network that it keeps itself.

The fourth draw (M69 to M80, ``make mutants-draw-mbist``) covers the memory
BIST units of rtl/mbist.f without their packages. Those are 3,939 lines, so
one row per 330 lines gives 12 rows, at least one for every unit that has a
line an operator applies to (``sc_mbist`` has none), and half of them are
control logic. A drawn line must build with ``sc_mbist`` as the top. Rows of a
unit with its own testbench run against it, rows of ``sc_mbist_bira_sub``
against ``unit-mbist_bira``, and rows of ``sc_mbist_ctl`` and
``sc_mbist_core`` against every memory BIST subsystem test (``make
mutants-mbist``), the detection test included. Drawing again from the seed
file on the RTL of the draw gives the same 12 rows.

In the ``.ci/run`` of this version, ``make mutants`` killed every row but the
two waived ones (71 of 73), with 6,841 s of row runs. The table gives the
result per draw. No row survives, and dv/mutants/known_survivors.tsv lists
none.

.. list-table::
   :header-rows: 1

   * - Draw
     - Rows
     - Killed
     - Waived as equivalent
     - Surviving
   * - first, M01 to M33
     - 30
     - 29
     - M10
     - none
   * - second, M34 to M57
     - 22
     - 21
     - M46
     - none
   * - third, M58 to M68
     - 10
     - 10
     - none
     - none
   * - fourth, M69 to M80
     - 11
     - 11
     - none
     - none

The mutant table has no rows M04, M14, M15, M44, M45, M60 and M76, because
the statements they changed are not in the current RTL.

A waived row must be proved equivalent. ``make mutants-eqy-<id>`` copies
rtl/ as gold, applies the row to a second copy as gate and runs eqy with the
file dv/mutants/<module>.eqy of the row's module, SAT induction first and
smtbmc with yices where it gives no proof. The target fails unless eqy reports
PASS, so a missing tool or an undecided partition fails as well. ``make
mutants`` runs the proof of every row listed in dv/mutants/waivers.tsv. You
can run the target on any row, and a row that is not equivalent fails (M21
fails after 84 s).

.. list-table::
   :header-rows: 1

   * - Row
     - Why it is equivalent
     - Proof time
   * - M10
     - SEG_FULL equals the segment width, so at ``run_left_r`` = 64 both arms
       of the changed comparison give a 64-bit segment
     - 73 s
   * - M46
     - the seed reset value is 1, so the upper half whose reset parity is
       changed is zero and gives 0 with XOR and with OR
     - 175 s

Six rows of the second draw are killed by the following checks. The clock
controller's holder is flipped in the CUT reset sequence of ``unit-lbist_seq``
(M36), ``cut_hold_r`` is flipped outside a reset sequence in ``unit-occ``
(M38), the afifo and xhs testbenches check the flag of a crossing side that
has none (M41), and a cycle watchdog ends a hung ``unit-lbist_seq`` (M52,
M53). M35 drops the wait of the run's request after an abort taken before the
clock controller has taken it. The wait is required by the interface
(section "Aborts"): a run's request that meets a tester request in the same
cycle is refused and flagged also when the run is aborted in that cycle.
``unit-lbist_seq`` places a wake and a stop in that cycle and fails on the
mutant because the clock controller never refuses the request.

The rows of the third draw ran against the network testbench
``unit-ijtag`` under ``make -j2 mutants MUTANT_IDS="M58 M59 M61 M62 M63 M64
M65 M66 M67 M68"`` on the shared machine at a load average of about 12. All
ten were killed, each in 50 s to 66 s with the build, 595 s of row runs in
all. Five rows fail a check of the testbench: the
comparison of the SIB cells after the first scan that follows TRST (M58, M59,
M63) and the check of the network pins in Update-IR (M65, M67). The others
stop first at a concurrent assertion of the design: ``a_parity_holds`` of
sc_ijtag (M64, M66, M68), ``a_hold_off_path`` of sc_ijtag_sib (M61) and
``a_ijtag_only_with_instruction`` of sc_tap (M62).

The rows of the fourth draw ran under ``make -j2 mutants MUTANT_IDS="M69 M70
M71 M72 M73 M74 M75 M76 M77 M78 M79 M80"`` from an empty mutant folder, on
the shared machine at a load average of 10 to 18. All twelve were killed, in
26 min 25 s with the plain catching tests and their builds, 1,436 s of row
runs. Every kill is a failing check of a testbench or the cycle limit of one,
and M69 also trips the assertion ``a_fail_mask`` of ``sc_mbist_cmp``.

.. list-table::
   :header-rows: 1

   * - Row
     - Catching test
     - First failing check
     - Run time
   * - M69
     - ``unit-mbist_cmp``
     - a fail word with bits above the width of a narrow memory
     - 47 s
   * - M70
     - ``unit-mbist_tdr``
     - an access dropped with nothing in flight
     - 42 s
   * - M71
     - ``mutants-mbist``
     - ``mbist-fault_free``: every memory ABORTED instead of PASS
     - 93 s
   * - M72
     - ``mutants-mbist``
     - ``mbist-fault_free``: the watchdog aborts before the first operation
     - 95 s
   * - M73
     - ``unit-mbist_regs``
     - a valid CONFIG write refused
     - 45 s
   * - M74
     - ``unit-mbist_regs``
     - a parity error of RETENTION after reset
     - 44 s
   * - M75
     - ``unit-mbist_seq``
     - the first request of the descending element of MATS+ differs from the
       model's
     - 39 s
   * - M77
     - ``unit-mbist_bira``
     - sub-analyzers overflow at a fail of a fuse-repaired row
     - 413 s
   * - M78
     - ``unit-mbist_collar``
     - test read data where no test read took place
     - 18 s
   * - M79
     - ``unit-mbist_fuse``
     - no result of a blank fuse box within 2,000 cycles
     - 43 s
   * - M80
     - ``mutants-mbist``
     - ``mbist-fault_free``: an operation without a test select
     - 85 s

The time of M77 is from a second run with ``unit-mbist_bira`` in
MUTANT_OPTIMIZED_TESTS (449 s without optimization). Their kills
come from the hand cases in the first seconds, but the testbench reports its
errors only after all 40,000 random fail maps. In a full ``make -j8 mutants``
the eleven rows add about 1,000 s of row runs to the job slots, and the plain
catching tests are shared with ``make test``.

Protocol models
---------------

The frame, CRC and RESUME exchange between tester and receiver is checked with
two Murphi models under ``make model`` (Rumur, outside CI). Their sizes,
findings and the decisions they forced are in *Protocol models*.

LBIST coverage
--------------

The stuck-at coverage of an LBIST session is measured with kyupy on a
synthesized, scan-stitched circuit under test, as *LBIST coverage of the
circuit under test* describes with its results. ``make cut-func`` checks that
circuit against a C model, ``make lbist-coverage-sample`` runs the flow on 256
patterns in CI, and ``make lbist-coverage`` runs the full session outside CI.

``make lbist-cut-session``, also in CI, runs a session of 1,024 patterns
through ``sc_top`` on the flattened netlist (dv/coverage/tb_cut_session.sv).
``sc_top`` is built with the stitching file's chain lengths, and its chain
ports, ``o_scan_en`` and ``o_cut_clk`` drive ``sc_cut_scan_wrap``. The wrapper
holds the CUT reset inactive as the expected signature assumes, so
``o_cut_rst_n`` is only observed. The testbench programs session 0 over APB4
with EXPECT from ``make lbist-signature`` and requires PASS and the model's
signature in SIGNATURE, then runs again with one bit of EXPECT flipped and
requires FAIL with cause MISMATCH and ``o_fault`` high. In both runs every
shift must carry the slice of the loads file, every unloaded bit within its
chain's length must equal kyupy's good machine, each load must be followed by
exactly one capture pulse, and ``o_cut_rst_n`` must stay high through the
session and then be low for RESET_CYCLES cycles before ``o_irq`` rises.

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

The memory BIST campaign below shares its mechanics with this one. The package
dv/common/tb_flip_pkg.sv holds the random streams drawn from the seed name, the
run arguments, the pin values at time zero and the format of the result file,
one tab-separated line per flip. Both testbenches start with every reset high
and drop the core reset and TRST at 1 ns, so the TAP-domain flops take their
reset before the first TCK edge. The header dv/common/tb_flip.svh, included in
each flip module, holds the flip and its read-back, the draw of target, bit
and cycle from the seed and the flip index, and the row macros of the target
list. When you add a target, add its row to the list of the flip module and
raise ``NUM_TARGETS`` to match, because a row at or above ``NUM_TARGETS`` is
never drawn. Both report scripts build on scripts/campaign_report.py, which
stops with an error when a result file lacks its seed or column line, a line
does not parse, the files disagree on the seed, or a flip is missing or
recorded twice.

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
of its bits, then a cycle from the CTRL.START write to the rise of ``o_irq`` in
the golden run. At the falling edge of that cycle the testbench writes the
register with that bit inverted, and the register keeps the value until its
next update. The APB requester samples ``PREADY``, ``PRDATA`` and ``PSLVERR``
1 ns after the falling edge, so a flip at that edge acts on a transfer as it
would at the next rising edge. The testbench reads the register back and stops
if it does not hold the inverted value. Before the first configuration, a
flipped seed bit of an idle session and a flipped sequencer state must each set
the alarm, and a core reset must clear it.

.. list-table::
   :header-rows: 1

   * - Targets
     - Registers
   * - every flop of the 21 fault detection partitions of ``sc_fdm_pkg``
     - 140 registers of ``sc_lpct_rx``, ``sc_lpct_seq``, ``sc_lpct_ctl``,
       ``sc_lpct_regs``, ``sc_lpct_src``, ``sc_lpct_slice``, ``sc_occ``,
       ``sc_cwdec``, ``sc_lbist_seq`` and ``sc_lbist_regs``. Of the RESULT
       registers only the 4-bit result codes, which form the partitions
   * - the parity-protected registers of the LBIST register file
     - the stored fields of CTRL, TIMING, QUIESCE_TIMEOUT, WATCHDOG and
       TABLE_TAG and the seven stored words of the four session descriptors,
       with their parity bits (44 registers)
   * - the flops of the capture pulse check
     - ``sc_fdm_capture``, among them its shift count (8 registers)
   * - the second CUT reset timer of the clock controller, whose
       disagreement with the first sets the alarm
     - ``cut_hold_count_r``, ``cut_hold_r`` and ``cut_hold_lbist_r`` of
       ``sc_occ`` (3 registers)
   * - the request that the APB4 completer registers in the setup phase,
       which no check watches
     - ``valid_r`` (page flag), ``refused_r`` (verdict), ``read_r``,
       ``ready_r`` and ``error_r`` of ``sc_apb_fe`` and the ``write``,
       ``word``, ``word_select`` and ``strobe`` fields of its ``access_r``.
       The write data and the read data are not flipped (9 registers)

Outcomes
~~~~~~~~

A flip changes the outcome when any value observed at the end of its run
differs from the golden run. The values are the four RESULT words, STATUS,
SIGNATURE, ``o_fault``, ``o_quiesce_req``, ``o_scan_en`` and ``o_cut_rst_n``
after the run, the numbers of CUT shift pulses and of capture pulses in test
mode, the cycles with ``o_cut_rst_n`` low, the cycles with ``o_scan_en`` high
and ``i_quiesce_ack`` low, and a ``PSLVERR`` or a wait state count other than
the rule of the interface specification in an APB transfer after the flip.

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
       fails when the figure is above 1%. It takes about four and a half
       minutes with three processes (``CAMPAIGN_JOBS=3``) after the build.
   * - ``make fault-campaign-replay CAMPAIGN_FLIP=<flip>``
     - one flip of the full campaign with its golden run, both printed, and
       the pins 2,000 cycles after the run

Results
~~~~~~~

``make fault-campaign`` measured 3 misses in 5,995 outcome-changing flips of
10,000 on this version, which is 0.05% against the target of at most 1%. The
alarm decided 5,624 of the 5,976 detections. Counted over the 371
outcome-changing flips that did not set the alarm, the 3 misses are 0.81%.
Every miss is on a fault-free CUT, so no single flip turned a detected defect
into a reported pass. Sixteen runs ended without a verdict, all after a flip
of the APB4 completer, and every run ended. The results page lists every miss
and every run without a verdict, with the counts by partition and register.

.. list-table::
   :header-rows: 1

   * - Targets
     - Flips
     - Outcome changed
     - Misses
   * - fault detection partitions
     - 6,785
     - 3,642
     - 0
   * - parity-protected registers of the LBIST register file
     - 2,204
     - 2,204
     - 0
   * - capture pulse check
     - 390
     - 80
     - 0
   * - second CUT reset timer
     - 169
     - 56
     - 0
   * - registered request and answer of the APB4 completer
     - 452
     - 26
     - 3

.. list-table::
   :header-rows: 1

   * - Register
     - Misses
     - What changed
   * - ``u_apb_fe.error_r``
     - 3
     - A flip while the answer of a STATUS poll is held answers the poll with
       ``PSLVERR``. The run and its report are those of the golden run
       (flips 541, 2382 and 9445).

The 26 outcome-changing flips of the APB4 completer all act on one STATUS
poll. A flipped ``write`` field, read flag, ready flag, refused flag or page
flag makes the poll read BUSY as 0, so the testbench stops polling and reads
RESULT while the session still runs. Such a run ends without a verdict (16
flips, 10 of them on a fault-free CUT) or, on a defective CUT, as a detection
(7 flips). A
flipped error flag answers one poll with ``PSLVERR`` and changes nothing
else, which is a miss on a fault-free CUT (three flips). No flip of the
``word`` field, the ``strobe`` field or the word select changed the outcome.

Every one of the 45 flips of ``u_occ.quiesce_req_r`` was detected and its run
ended, the latest 25 cycles before the end of the golden run. The request is
loaded from the clock controller's state at every edge, so a flip is undone
at the next edge. ``make lbist-fdm_quiesce_request`` flips the request in
fixed places.

A flip of the sequencer's ``capture_pending_r`` while no capture is
requested holds the run in state NEXT until the drain limit of 255 cycles
aborts it with cause WATCHDOG, so every run ends. A session that has already
ended keeps its result. ``lbist-fdm_capture_pending`` forces the flag in the
quiesce state and in NEXT.

The sequencer's final compare reads "not equal" after a core reset and at
every seed load until the session's own compare, so a flip of
``final_equal_valid_r`` cannot decide a session from the compare of the
previous session. ``lbist-stale_final_compare`` forces the flag in three
fixed places. A copy of the RTL without the clearing at the seed load fails
its second case, and a copy whose reset value also reads "equal" fails its
first case.

The CUT captures once per capture window whatever the number of pulses, as the
LBIST session model does, so the pulse count is the only trace of a split or an
extra pulse. Every flip of ``u_occ.second_pulse_r`` and of
``u_occ.cut_rst_n_r`` that changed the outcome set the alarm. Of the 41 flips
of the sequencer's ``capture_start_r`` that changed the outcome, 38 set the
alarm and the other three ended in ABORTED or FAIL. The campaign flips only the
registers in the table. Counters other than the shift count of the capture
pulse check and the count of the second CUT reset timer, datapath registers,
the checkpoint table and the other flops outside the partitions are not
flipped, and each flip is a single inversion, never a stuck flop.

Memory BIST fault-injection campaign
------------------------------------

This campaign measures what a single-event upset in a control flop of the
memory BIST does to a run. The target of the architecture is that at most 1%
of the flips that change the outcome end in a reported PASS or REPAIRED. The
testbench is in dv/campaign_mbist and is built once
(``make fault-campaign-mbist-build``).

Every flip is one run of ``sc_top`` from its pins. The memory side of the back
end sits in the testbench: four ``sc_mbist_collar`` instances clocked from
``o_cut_clk``, the memories of the memory BIST model behind them
(dv/mbist/tb_mbist_collars.sv), and a fuse box (dv/mbist/tb_mbist_fuse_box.sv)
that answers each word 1 to 8 cycles after the request. A run is a power-on
reset on ``i_por_n`` and ``i_rst_n``, the configuration written through APB4
while the fuse record loads, a start by CTRL.START or by ``i_mbist_start``,
the flip, polling of STATUS until BUSY falls, and a readout of the four
RESULT, FAIL_COUNT and REPAIR word pairs, STATUS, ``o_mem_repair``,
``o_fault`` and ``o_irq``. The functional side acknowledges the quiesce
request after 2 to 12 cycles. The fault detection check of dv/common is bound
into ``sc_top``, and the RTL assertions are on except from the flip to the
next reset.

Configurations
~~~~~~~~~~~~~~

Ten consecutive flips share one configuration, drawn from the seed name and
the configuration index. Memory 3 (256 x 64), the smallest, is selected in
every configuration. With memory 3 alone the algorithm is MATS+, March C-,
March SS, checkerboard or a user algorithm, and one configuration in six adds
memory 2 (2,048 x 24) under MATS+. A user algorithm has 3 to 5 elements: a
write, an element that reads and writes the inverse, and elements that start
with a read and carry random reads and writes. Background, row-fast and
descending order are random, RETENTION is 8 to 40 cycles, WATCHDOG 16 to 64
and QUIESCE_TIMEOUT 400. Half of the configurations load a programmed fuse
record, which gives each memory with probability one half a repair word of a
spare row, a spare IO or both, and one in three stages such a word through
the REPAIR registers before the start.

Even configurations have fault-free memories, so every selected memory
reports PASS. Odd configurations have one to three stuck-at or transition
defects in the selected memories (a cell, a row or an IO, spare rows
included), drawn until the model predicts REPAIRED for at least one memory
and PASS for the others. A golden run takes 1,088 to 23,129 cycles from the
start to ``o_irq``.

Each configuration first runs without a flip. The model predicts the golden
run from its own March run, analyzers and verify decision: the RESULT words,
the run 1 and verify fail counts, the repair words in the registers and at
``o_mem_repair``, STATUS apart from its current-memory field, ``o_fault``,
``o_irq`` and the number of test operations at the collars. No collar select
may rise without the quiesce acknowledge. Any difference stops the campaign,
so every golden outcome is checked against the model.

Flips
~~~~~

A flip chooses a register with equal weight among the 131 targets below, then
one of its bits, then a cycle from the start to the rise of ``o_irq`` in the
golden run. The six sub-analyzers form one target per register, and the bit
picks the sub-analyzer. At the falling edge of that cycle the
testbench writes the register with that bit inverted, reads it back and stops
if it does not hold the inverted value. Before the first configuration, a
flipped bit of a repair word must set STATUS.PARITY, STATUS.ALARM and
``o_fault``, and a flipped run state must set the alarm.

.. list-table::
   :header-rows: 1

   * - Group
     - Registers
     - Check in the design
   * - run control
     - every flop of ``sc_mbist_ctl``, the fail count of run 1 per memory
       and the parity bit of the verify selection included (27 registers)
     - partitions MB_CTL_RUN and MB_CTL_MEM0 to MB_CTL_MEM3, except the
       counters, the fault line flop and the start pin's last value, and
       parity for the verify selection
   * - March sequencer
     - every flop of ``sc_mbist_seq``, the request split into enable, write,
       address and write data bit, the parity flops of its checks and its
       check error flop included (35 registers)
     - partitions MB_SEQ_RUN, MB_SEQ_STEP and MB_SEQ_SELECT for the state,
       memory, indices and flags, and the sequencer checks (parity of every
       flop group, range and consistency checks) for every flop
   * - shared analyzer
     - the memory under analysis with its valid flag, the restart flag, the
       pending result write and its memory, the parity bit of this control
       and the analysis check flop, ``initial_r`` with its parity bit, the
       five registers of the six sub-analyzers, the four result registers
       and their parity bits (19 registers)
     - partitions MB_BIRA_ROWS, MB_BIRA_IOS, MB_BIRA_SUB43 and MB_BIRA_SUB21
       for the valid bits and flags, the analysis check for the control,
       parity for the initial repair and the result registers; none for the
       row and IO numbers of the sub-analyzers
   * - memory-end marker
     - the marker and its memory index in every stage of the compare
       pipeline and at its output (4 registers)
     - the analysis check
   * - fuse loader
     - read sequence, record word, CRC, record data and record CRC, staged
       flags, parity bits of the repair and staged words and parity error
       (14 registers)
     - partition MB_FUSE_READ for the read sequence, parity for the staged
       flags; none for the others
   * - repair words
     - the four repair words in use, the four staged words, the four low
       halves of the REPAIR registers and the word on its way to staging
       (13 registers)
     - parity for the words in use, the staged words and the low halves
   * - register file
     - the control flags, the stage pulse and its copy, TDR flags and stage
       memory, and the parity-protected CTRL, CONFIG, RETENTION, WATCHDOG,
       QUIESCE_TIMEOUT, USER_COUNT and user elements with their parity bits
       (19 registers)
     - partition MB_REGS for the flags, the copy for the stage pulse, parity
       for the stored registers

The comparator apart from its marker, the TDR, the clock controller's memory
BIST flops and the collar flops of ``sc_top`` are not flipped.

Outcomes
~~~~~~~~

The outcome of a run is what it reports: the four RESULT words (result,
repaired and overflow flags), the repair words at ``o_mem_repair`` and in the
REPAIR registers with their pending flags, ``o_fault`` and STATUS.ALARM. A
flip changes the outcome when any of these differs from the golden run or the
run never ends. Fail counts, the other STATUS fields, ``o_irq`` and the number
of operations are recorded as well, but they do not count as the outcome.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rule
   * - no effect
     - the outcome equals the golden run
   * - alarm
     - the outcome changed and STATUS.ALARM is set
   * - FAIL or ABORTED
     - the outcome changed, no alarm, and a memory reads FAIL, ABORTED or
       ABORTED WITH FAILS or ``o_fault`` is high
   * - miss
     - the outcome changed, none of the above, and every selected memory
       reads PASS or REPAIRED
   * - no verdict
     - the outcome changed and the run ended with none of the above
   * - never ended
     - STATUS.BUSY is still set twice the golden run length plus two runs of
       all four memories with their pauses and watchdog periods after the
       start

The figure is the number of misses divided by the number of flips that change
the outcome. The results page sorts the misses by kind: a memory with defects
that reads PASS, a repair word or result of a memory outside the run, a tested
memory that passed its verify run with another repair word, and a staged word
left pending.

Running the campaign
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``make fault-campaign-mbist-sample``
     - 60 flips on the seed ``mbist-flips-sample``, part of ``make test``. It
       fails when a golden run differs from the model, a flip does not hold,
       the simulation stops early or times out, or a flip makes a memory with
       defects read PASS. It lists the other misses. It takes about
       25 seconds after the build.
   * - ``make fault-campaign-mbist``
     - 2,000 flips on the seed ``mbist-flips``, outside CI, in
       ``CAMPAIGN_MBIST_JOBS`` processes (2 by default). It writes the page
       *Memory BIST fault-injection campaign results*
       (dv/campaign_mbist/results.rst), prints the wall time and fails when
       the figure is above 1%.
   * - ``make fault-campaign-mbist-replay CAMPAIGN_MBIST_FLIP=<flip>``
     - one flip of the full campaign with its configuration and golden run,
       both printed

Results
~~~~~~~

``make fault-campaign-mbist`` measured 1 miss in 1,574
outcome-changing flips of 2,000, which is 0.06% against the target of at most
1%, so the target is met. The alarm decided 1,510 of the 1,571 detections.
Counted over the 64 outcome-changing flips that did not set the alarm, the
miss is 1.56%. Two runs ended without a verdict, each after a flip of
``selected_r`` that dropped a memory from the run, and every run ended. No flip
raised a collar select without the quiesce acknowledge. The run took 689
seconds of wall time with two processes after the build.

.. list-table::
   :header-rows: 1

   * - Golden
     - Flips
     - Outcome changed
     - Misses
   * - PASS
     - 1,000
     - 780
     - 0
   * - REPAIRED
     - 1,000
     - 794
     - 1

The miss is a tested memory that passed its verify run with another repair
word than the golden run. A flip of a sub-analyzer's new-row flag gives a
value that MB_BIRA_ROWS lists as reachable, so the sub-analyzer holds a spare
row that no fail asked for. *Known issues* explains it, and the results page
lists every flip with its cycle and the memories it changed.

Every flip of a sequencer flop set the alarm, whether or not it would have
changed the result, because the sequencer checks cover every flop. A detected
flip counts as an outcome change, so the checks raise the count of
outcome-changing flips as well as removing misses. Every flip of the shared
analyzer's control and result registers set the alarm (164 flips), and so did
27 of the 58 flips of the memory-end marker, the other 31 changing nothing.

Synthesis
---------

``make synth`` maps ``sc_top`` onto the IHP SG13G2 standard cells and the
checkpoint RAM macro with Yosys (syn/synth.tcl), and OpenSTA times the netlist
with ideal clocks at the slow corner (1.08 V, 125 C) against syn/sc_top.sdc.
The slack of each path group and the ten worst setup paths are written to
``build/syn/summary.txt``. ``make synth-check`` fails when the summary is
missing or shows a negative slack.

The synthesis file list replaces three cell wrappers of the RTL by their
SG13G2 versions, and ``make lint`` checks that it differs from the RTL list
only there:

- The clock gate ``sc_clkgate`` becomes the library's latch-based clock gate
  (``sg13g2_lgcp_1``).
- The RAM wrapper ``sc_ram_1p`` places the macro and one
  ``sg13g2_dlygate4sd3_1`` on each of its 75 inputs (MEN, WEN, REN, 8
  address and 64 data bits), because the macro needs about 1 ns of hold time
  at the slow corner. The floorplan step of the layout removes the buffers of
  synthesis, and a delay cell counts as one, so syn/pnr/keep.tcl, which that
  step sources through ``FOOTPRINT_TCL``, marks the 75 cells dont_touch and
  fails if it finds another number.
- The reset wrapper ``sc_rst_and`` combines TRST and the power-on reset into
  the TAP-domain reset. It is a library AND gate followed by
  ``sg13g2_buf_16``, which keeps the reset out of the mapped logic, so it
  stays free of glitches, and drives its reset pins, about 540 of them.

The netlist has 68,987 cells, among them 9,100 flops and the RAM macro, in
1,137,965.2 um2. ``make synth-check`` passes with these slacks:

.. list-table::
   :header-rows: 1

   * - Path group
     - Setup or recovery
     - Hold or removal
   * - core clock
     - +2.661 ns
     - +0.062 ns
   * - CUT clock
     - +5.562 ns
     - +0.424 ns
   * - TCK
     - +2.521 ns
     - +0.273 ns
   * - asynchronous resets
     - +7.025 ns
     - +0.325 ns
   * - crossings (bounded paths)
     - +5.000 ns
     - +0.323 ns

The worst setup path of TCK runs from a TCK flop to ``o_ijtag_update`` and that
of the core clock from ``i_quiesce_ack`` to a parity flop of the memory BIST
sequencer. The worst core hold path ends at the RAM macro data inputs, behind
their delay cells. The worst recovery path ends at the power-on reset
synchronizer of the core, and the TAP-domain reset has +12.793 ns of
recovery at its flops.

``make mbist-syn`` synthesizes ``sc_mbist`` alone and times it against
syn/sc_mbist.sdc. Its core ports get 5.0 ns on the far side, except the APB4
page and the resets, which carry the verdict of a setup phase through the page
without a flop. They get the budgets of their drivers and loads in
``sc_top``. The setup phase and PENABLE arrive at 5.5 ns, the resets, the
page valid flag and the access phase at 1.0 ns, and the answer must leave
1.5 ns before the edge. ``make synth`` times the whole path in ``sc_top``.
``make mbist-syn`` gives
27,103 cells with 2,349 flops in 356,523 um2, a worst setup slack of
+1.614 ns (``i_occ_grant`` to ``o_test_select``), +3.174 ns from PENABLE to the
verdict, +3.786 ns between flops and +0.173 ns of hold. ``make test`` runs
``make synth-check`` and ``make mbist-syn``, and each fails on a negative
slack.

Netlist checks
--------------

Synthesis merges flops that always load the same value, which would remove a
copy check, let one flip change two flops of a partition, or hide a flip from
a parity check. syn/check_netlist.py
therefore reads the design that Yosys writes before it maps and renames the
nets (``build/syn/design.json``, or ``mem.json`` of the layout flow) and the
mapped netlist (``build/syn/sc_top.v``, or ``1_2_yosys.v``), and fails when:

- a comparison listed in syn/copies.txt (the stage pulse of the memory BIST
  register file against its copy, and the two CUT reset timers) is constant,
  or does not read exactly its two flops, or one of them is missing or does
  not reach the alarm flop of the fault detection;
- a flop of a fault detection partition is missing, two bits of one
  partition are one flop, or a partition check reads none of its flops (the
  35 partitions are taken from rtl/sc_fdm_table_pkg.sv);
- one flop of the design or of the netlist holds an even number of the bits
  of a parity group, its parity flop counted, because a flip of that flop
  leaves the parity check quiet. The 91 groups are listed in syn/parity.txt,
  and every flop named ``parity_r`` or ``*_parity_r`` must be the parity flop
  of a listed group. A group bit that synthesis has made a constant is only
  reported as a note, because a constant cannot flip;
- the first stage of a synchronizer (``sc_sync``, ``sc_sync_rst``) is fed by
  anything but a flop, a constant or a port, through buffers at most;
- a file cannot be parsed, a listed net is missing, or no synchronizer is
  found.

``make synth`` runs it on its own netlist and ``make pnr-check`` on the
netlist of the layout flow's synthesis. The layout flow purges the names of
its modules before it flattens them, so a register that drives an output of
its module keeps only the port's name there. ``make pnr-check`` therefore
passes the design of ``make synth`` as well (``--names``), from which the
check takes the other names of such a register's bits.

Gate-level simulation
---------------------

The netlists of ``sc_top`` are simulated in Icarus Verilog 13, four-state and
without delays, with the SG13G2 cell models of the PDK
(``$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog``, sg13g2_stdcell.v
and sg13g2_udp.v) read where they lie, and ``-gno-specify``. Nothing is given
an initial value and no X-initialization option is used, so every flop, every
RAM word and every CUT cell starts at X. The testbench is in dv/gls and is
built once per netlist.

.. list-table::
   :header-rows: 1

   * - Make target
     - Netlist
     - Written by
   * - ``gls-synth-<test>``, ``gls-synth``
     - ``build/syn/sc_top.v``, rebuilt by ``make synth`` when the RTL is newer
     - Yosys, syn/synth.tcl
   * - ``gls-<test>``, ``gls``
     - ``1_synth.v`` of the layout flow, which newer versions of the flow
       name ``1_2_yosys.v``, then ``6_final.v`` if the route has written it
     - OpenROAD flow scripts
   * - ``gls-final-<test>``, ``gls-final``
     - ``6_final.v``
     - OpenROAD flow scripts

The layout netlists are taken from ``results/ihp-sg13g2/sc_top/base`` under
``build/pnr``. Give ``GLS_PNR_RESULTS=<folder>`` to simulate a layout run
elsewhere. A missing netlist fails the target with the path it looked for.
``make gls`` prints a note when ``6_final.v`` does not exist yet, and ``make
gls-final`` fails in that case.

The clock tree of the routed netlist reaches some flops through more buffers
than others. Without delays a flop late in the tree would already take the
new output of a flop early in the tree, so the routed netlist is copied to
``build/gls/final/netlist.v`` with every ``sg13g2_dfrbpq_1`` and
``sg13g2_dfrbpq_2`` replaced by a wrapper in dv/gls (``gls_sg13g2_dfrbpq_1``,
``gls_sg13g2_dfrbpq_2``), which delays the output of the PDK cell by 100 ps.
Without it the LINEAR test fails on the netlist after clock tree synthesis.
The copy fails on any other flop or latch cell. The filler, decap and antenna
cells of the route have modules in the PDK Verilog, so the testbench adds no
cell of its own.

Checkpoint RAM model
~~~~~~~~~~~~~~~~~~~~

The netlists keep the RAM macro ``RM_IHPSG13_1P_256x64_c2_bm_bist`` as a black
box. dv/gls/RM_IHPSG13_1P_256x64_c2_bm_bist.sv models it with the macro's
ports and the operations of its datasheet: read, write under the bit mask
``A_BM`` and write-through, with ``A_DOUT`` registered at the rising clock edge
and held when there is no read. ``A_BIST_EN`` selects the BIST port, and
``A_DLY`` only changes internal timing. Unknown values are handled as follows.

.. list-table::
   :header-rows: 1

   * - Case at a clock edge
     - Result
   * - read of a word never written
     - ``A_DOUT`` is X
   * - read enable, memory enable or address unknown on a possible read
     - ``A_DOUT`` is X
   * - write or memory enable unknown on a possible write
     - the bits under the mask of the addressed word become X, or of every
       word when the address is also unknown
   * - write with an unknown address
     - every word becomes X
   * - ``A_BIST_EN`` unknown
     - every word and ``A_DOUT`` become X

The model samples its inputs at the falling clock edge. Without cell delays
the netlist flops change the macro inputs in the same time step as the rising
edge, so a sample there would race with them. An input change in the low
clock phase, which the sample would miss, stops the simulation.

Testbench
~~~~~~~~~

The testbench (dv/gls/tb_gls.sv) drives the pins of ``sc_top`` with its own
TAP and channel tasks, written from the interface specification, and the APB4
requester of ``sc_top_if`` (section `APB4 requester`_). The requester fails
after four wait states and prints every transfer. The CUT
(dv/gls/tb_gls_cut.sv) has 128 chains of L = 4 cells between ``o_chain_si``
and ``i_chain_so``, clocked by ``o_cut_clk``. It captures through the
reference model's capture function once per capture window, and it compares
every loaded cell with the model's load at the first pulse of each window.
A CUT pulse outside test mode, in functional mode or with ``o_cut_rst_n``
low, sets every cell to X, as the session model assumes. The netlists keep
``CHAIN_LENGTHS`` at 1,200, so the per-chain cut-off is not exercised. The
functional side acknowledges ``o_quiesce_req`` after 3 cycles.

Every test except ``power_up`` starts with the same reset sequence.
``i_rst_n`` and ``i_trst_n`` are low from time 0. TRST is released after four
TCK cycles, five TCK cycles with TMS high and one with TMS low follow, and
then ``i_rst_n`` rises. It also drives ``i_por_n``, which holds the TAP domain
in reset until then, so one more TCK cycle with TMS low follows. The testbench
requires ``o_cut_rst_n`` low up to edge 17 and high from edge 18, with the CUT
clock pulsing from edge 2. From the end of the sequence to the end of the test
every output, ``o_prdata`` and ``o_tdo`` included, is checked for X at every
falling clock edge, and ``o_scan_en`` may only be high with ``o_quiesce_req``.
A watchdog fails a test after 40,000 core cycles (``+cycles=<n>`` changes the
limit), and ``GLS_TIMEOUT`` (1,800 s) bounds each run.

Expected values
~~~~~~~~~~~~~~~

A C program (dv/gls/gls_vectors.c) links the reference model, the LBIST
session model and the TAP model and writes the stimulus and the expected
values of each test to ``build/gls/vectors/<test>``: stream nibbles, STATUS
words with the bits to compare, ``o_resp``, the number of captures, every
loaded chain image, the LBIST descriptor, signature, checkpoint and RESULT
words, and the TAP outputs of every TCK cycle. The testbench reads these
files with ``$readmemh``. Result codes, STATUS flags and the IDCODE default
are taken from the interface specification. The program fails when the
model does not predict a passing compare, when a CODEWORD frame neither reads
nor writes the dictionary, or when an unknown bit reaches the model's MISR.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``tap``
     - 188 TCK cycles against the model's TAP controller, TDO and the
       boundary-scan controls after every falling edge: IDCODE after TRST
       (``32'h1a5c_c54b``), BYPASS, IDCODE after five TMS-high clocks, and
       TRST in Shift-DR
   * - ``linear``
     - CONFIG writes (CHAIN_LEN 4, WARMUP 8, CAPTURE ``12'h144``), the path
       taken, two LINEAR patterns from the channels with matching CRC, a
       compare, a third pattern and a second compare. STATUS (counters, compare
       done, no fail, signature) and ``o_resp`` equal the model.
   * - ``codeword``
     - one CODEWORD frame to the chains, compressed by the model with
       dictionary entries and DICT_WRITE codewords, then a LINEAR pattern that
       unloads its response and a passing compare
   * - ``crc_resume``
     - a LINEAR pattern with a CRC error and a pattern in flight. The capture
       is suppressed (one capture at the CUT), load error and resume wait are
       in STATUS and on ``o_resp[0]``. IDLE nibbles, a RESUME and the resent
       patterns then give the error-free signature and a passing compare.
   * - ``lbist``
     - session 0 over APB4 with 264 patterns of L = 4 (two windows), the
       checkpoint table entry 0 written and read back through the RAM model,
       a run that must PASS with SIGNATURE, CHECKPOINT and PROGRESS from the
       session model and ``o_fault`` low, and a run with one EXPECT bit
       flipped that must FAIL with cause MISMATCH, the diagnosis re-run
       finding window 1, and ``o_fault`` high. Each run ends with a CUT reset
       of exactly RESET_CYCLES (16) cycles and ``o_irq``.
   * - ``power_up``
     - no TRST and no TCK from time 0, and ``i_rst_n`` (which also drives
       ``i_por_n``) low for 10 cycles. In each of the 200 cycles after the
       release ``o_tdo_en``, ``o_bsr_*``, ``o_ijtag_sel``, ``o_ijtag_reset``
       and ``o_fault`` must be known and at their Test-Logic-Reset values (0,
       0, 0, 1 and 0). Then every output except ``o_tdo`` must be known, the
       CUT reset must end at edge 18 and LBIST STATUS must read 0. TCK then
       starts without a TMS-high clock, and the first DR scan from
       Test-Logic-Reset must shift out ``32'h1a5c_c54b`` and then the 32
       bits shifted in. From there every
       output is checked as in the other tests, and the passing run of
       ``lbist`` follows.

Results
~~~~~~~

All six tests pass on the three netlists of the current version: the ``make
synth`` netlist (``make gls-synth``), and the ``1_2_yosys.v`` netlist of the
layout flow's synthesis and the routed ``6_final.v`` of layout run 16 (``make
gls``, run by ``make pnr``, 12 of 12). Run 16 was made before the last change
of the LBIST sequencer, so its two netlists lack that change.
The run times below were measured on the eight-core machine while other jobs
shared it, with three tests side by side. ``make gls-synth`` takes about four
minutes from a clean build folder, synthesis and timing included, so its
tests are part of ``make test``, each as its own target
``gls-synth-<test>``.

.. list-table::
   :header-rows: 1

   * - Test
     - ``1_2_yosys.v``
     - ``6_final.v``
   * - ``tap``
     - 16 s
     - 23 s
   * - ``linear``
     - 34 s
     - 81 s
   * - ``codeword``
     - 33 s
     - 82 s
   * - ``crc_resume``
     - 42 s
     - 112 s
   * - ``lbist``
     - 89 s
     - 198 s
   * - ``power_up``
     - 43 s
     - 96 s

Layout
------

``make pnr`` takes ``sc_top`` through the stock OpenROAD flow for IHP SG13G2
(``$FLOW_HOME``, platform ``ihp-sg13g2``) from one configuration in syn/pnr:
config.mk, the SDC syn/sc_top.sdc that ``make synth`` also reads, a macro
placement and a power grid script for the checkpoint RAM, and a report script
that the flow runs after its final report. The flow reads the RTL with the
slang frontend, maps for area with FSM recoding off, drops the mapper's
buffers before placement and times the slow (1.08 V, 125 C) and fast
(1.32 V, -40 C for the standard cells, -55 C for the RAM macro) corners with
a hold margin of 0.2 ns. The RAM macro ``RM_IHPSG13_1P_256x64_c2_bm_bist``
sits at the bottom of the die, mirrored so that its pins face the core, and Metal5 stripes join its VDD!, VDDARRAY! and VSS! pins on Metal4
to the TopMetal1 grid. Placement keeps one empty site on each side of every
cell, which leaves room for the Metal2 pin access. Without it the detailed
route does not converge on Metal2 shorts and spacing violations.

The SDC bounds every path between the core and TAP clocks by 12.5 ns, one
period of the faster clock, without clock latency, and gives their hold check
a bound of zero. Each such path starts or ends in a crossing structure whose
data stay stable for at least two cycles of the receiving clock, as the
comments of the SDC give. Its one false path, from ``i_por_n`` to the TCK
flops, has its reason there too.

The chain, scan enable and CUT reset ports face CUT flops that ``o_cut_clk``
clocks, and so do the memory BIST collar ports (``i_mem_test_rdata``,
``o_mem_test_req``, ``o_mem_test_select`` and ``o_mem_repair``), because the
collars and memories run on ``o_cut_clk``. Their delays refer to the core
clock as it arrives at that port (``-reference_pin``), at each corner's own
cell delays. The SDC defines no
generated clock there, because OpenSTA gives a generated clock one source
latency for all corners. The fast-corner hold check of ``o_chain_si`` then saw
the CUT clock of the slow corner, 1.18 ns later than its own at the clock
tree of the layout, and the slow-corner setup check the CUT clock of the fast
corner. The port delays themselves are those of every core port (5.0 ns
maximum, 0.2 ns minimum input and 0.0 ns minimum output delay).

``make pnr-check`` (run by ``make pnr``) reads the flow's reports with
syn/pnr/summary.py. One of them is written by syn/pnr/report.tcl, which the
flow runs on the routed database after its final report. A missing report or
section and an unparsed line fail, and so does each of the following:

- negative setup or hold slack at either corner, in one of the path groups
  ``core_clk``, ``tck``, ``asynchronous`` and ``path delay`` or over all
  paths. The worst slack over all paths must not lie more than 1 ps
  (the rounding of the report) below the worst of those groups, because a
  path of any other group would otherwise go unseen. Both corners must time
  the same number of endpoints.
- a clock of the routed database whose period, edges or source port differ
  from the ``create_clock`` and ``create_generated_clock`` lines of
  syn/sc_top.sdc, and a clock that is missing or not in the SDC.
- a port other than the clock ports ``i_clk``, ``i_tck`` and ``o_cut_clk``
  without a minimum and a maximum input or output delay against a clock, on
  both edges. The report step reads the delays back from the loaded
  constraints with ``write_sdc``. The number of ports it examines must equal
  the port count of the routed netlist less the clock ports, so an empty
  examination fails.
- an endpoint that ``check_setup -unconstrained_endpoints`` reports, unless it
  is a clock port. The check runs once, because both corners share the
  constraints. It reports ``o_cut_clk``, which carries the CUT clock and has no
  output delay.
- a DRC marker or detailed-route violation, an unrouted net, an unplaced
  macro, a TDO path that does not start at the falling edge of TCK, or a
  maximum slew, capacitance or fanout violation in the flow's final report. A
  final report without one of the three violation counts fails as well.

The flow keeps the library's electrical rules with five settings. Repair after
placement and after global routing buffers each net to 80% of its capacitance
and slew limits (``CAP_MARGIN`` and ``SLEW_MARGIN`` of 20), because a routed
wire is longer than its estimate. The clock tree synthesis clusters at most 6
sinks per leaf buffer and places a buffer at every branching point of its
H-tree that is 10 um or more from the next (``CTS_ARGS``), because the TCK
sinks fill a small region that the tree would otherwise drive from its root
alone. The tree chooses its own buffer distance, because a fixed buffer
distance adds core clock latency, which the core ports pay against their 5.0
ns of external delay. The timing repair after global routing keeps the
buffers of the placement repair (``SKIP_BUFFER_REMOVAL``), because removing
one merges its loads into the driver's net beyond the fanout limit.

Routing adds more to the latency of ``o_cut_clk`` than the estimates of the
repairs before routing foresee (0.25 ns at the slow corner in run 15), so the
ports timed against it get 0.3 ns more hold margin than the others
(``CUT_PORT_HOLD_EXTRA``). After the clock tree and its own repair, the step
syn/pnr/cut_hold.tcl lowers every minimum port delay that refers to a pin by
that much, repairs hold once more with the margin of 0.2 ns, and sets the
delays back. It then writes the constraints again and fails unless they equal
those it read, so the later steps and the reports see the delays of the SDC.

The antenna repairs after global and after detailed routing insert diodes
after the last repair of the design, and each diode is a load of its net, so
a net at the fanout limit of 8 can pass it. A step after each antenna repair
(syn/pnr/grt_fanout.tcl and syn/pnr/drt_fanout.tcl, with syn/pnr/fanout.tcl)
splits every net above the limit. It moves the loads farthest from the
driver to a new buffer, so that the net and the buffer each keep one load of
room for a later diode, and leaves the diodes on their net. It then routes the
nets again and repairs their antennas, up to four and three times. A net
whose diodes alone fill it cannot be split this way. The library's limits are
used as they are.

``make pnr-collar``, which ``make pnr`` also runs, lays out
``sc_mbist_collar`` at its default widths (12 address and 64 data bits, the
widest of the four memories in both) from syn/pnr/collar/config.mk and the
SDC syn/sc_mbist_collar.sdc of ``make synth``, on a 220 um die, and checks its
reports with the same script as ``sc_top``, without the TDO and macro items.
Nearly every collar input needs a hold buffer, which is more than the fifth of
the cells that the flow's repair after the clock tree allows, so a step of its
own (syn/pnr/collar/cts_repair.tcl) repairs timing there with a buffer for
every port. On commit 486be3f with the collar settings of the current version
it took 10 min 47 s on two threads: 1,296 cells with 144 flops, 20,702 um2 at
66.3% of the core, every net routed with 0 route violations, DRC markers and
antenna violations. Setup +1.135 ns and hold +0.440 ns at the slow corner,
setup +1.787 ns and hold +0.189 ns at the fast corner. The check fails on one
fanout violation, the clock root buffer with 16 loads (known issue). No
gate-level test of the collar's layout netlist is run.

``make pnr`` then runs ``make pnr-check`` and ``make gls`` on the flow's
synthesized and routed netlists (section "Gate-level simulation"), and fails
if either fails.

Layout runs
~~~~~~~~~~~

The die was 2,030 um square for runs 6 and 7 and is 1,860 um square since
the memory BIST shares one redundancy analyzer, sized for the core
utilization of the release 1.0 layout (46%) from the area of ``make synth``.
Eleven layout runs were made with the memory BIST (runs 6 to 16) and five on
the version before it, on a 1,500 um die. Runs 6 to 8 did not reach the end
of the flow. From run 9 on, the global route reserves half of Metal2 and 30%
of Metal3 for pin access and local wiring (syn/pnr/fastroute.tcl), and run 9
was the first with the memory BIST to route without a violation. Runs 6 to
16 were started by ``make pnr`` on a copy of the repository at the commit
they name, on the eight-core machine beside other jobs. Run 16 is the latest
layout. The RTL changed after it in one file, rtl/sc_lbist_seq_load.sv,
where the window count of LBIST now follows the checkpoint alone, and no
layout has been run with that change.

.. list-table::
   :header-rows: 1

   * - Run
     - RTL and set-up
     - Where it ended
     - Electrical rule violations
     - Setup WNS of the core clock, slow corner
   * - 1
     - release 1.0 RTL, repair margins of 20% and at most 6 sinks per leaf
       buffer
     - stopped in the first iteration of the detailed route (about 28,000
       violations at 90%), after 1 h 50 min on a machine shared with seven
       other jobs
     - after clock tree synthesis 1 (TCK root buffer, 16 loads), after
       global routing 4 (the TCK root buffer and three data nets of 12 to
       15 loads), no slew or capacitance violation
     - -0.11 ns after global routing (two endpoints, the worst at
       ``o_prdata[13]``)
   * - 2
     - RTL with the APB4 front end, the split LBIST units and the instrument
       network (commit 9687535), all four settings
     - stopped at 10% of the first iteration of the detailed route, about
       1 h 25 min after its start, to free the machine for the test command
     - 0 after clock tree synthesis, 0 after global routing
     - -0.02 ns after global routing (one endpoint, from the registered word
       of the APB4 completer through the read multiplexer of the register
       file to ``o_prdata[16]``, which has 5.0 ns of output delay)
   * - 3
     - run 2 with the read data of the APB4 completer merged by an OR loop
       over the pages and words (commit 747c4c2)
     - stopped after global routing
     - not read
     - -2.0 ns after global routing: the OR loop was mapped to a chain of 64
       gates in front of ``o_prdata``, which the balanced tree of commit
       2813389 replaced
   * - 4
     - RTL with the one-hot word select and the balanced read tree (commit
       2813389), all four settings
     - in the first iteration of the detailed route (about 37,000 violations
       at 90%) after about 1 h, when the machine was shut down
     - 0 after global routing (worst slew slack +0.115 ns)
     - -0.03 ns after clock tree synthesis (``o_prdata[4]``); after global
       routing -0.45 ns, TNS -4.17 ns, at the chain outputs (``o_chain_si``),
       and a hold slack of -0.08 ns at the fast corner (``o_chain_si[118]``)
   * - 5
     - run 4 again, on the same RTL with documentation changes only (commit
       83cf722)
     - stopped in the detailed route at about 20,600 violations, 3 h 22 min
       after its start, to free the machine for the test command
     - 0 after clock tree synthesis and after global routing
     - the same as run 4: -0.03 ns after clock tree synthesis, -0.45 ns
       (TNS -4.17 ns) after global routing
   * - 6
     - RTL with the memory BIST (commit 185bc34), 2,030 um die, delay
       buffers of the latency balancing off, a clock buffer every 100 um
     - stopped in the pin access of global routing, 56 min after its start,
       because the clock tree synthesis had shown the setup miss below
     - not read
     - -3.57 ns after the repair of clock tree synthesis
       (``o_prdata[10]``), TNS -65.5 ns over 68 endpoints: the core clock
       tree had 18 to 19 levels (latency 1.5 to 3.4 ns), and the APB read data of the memory
       BIST page were mapped to a chain of 16 gates over its words. The hold
       repair placed 10,670 buffers and left -0.07 ns at ``o_chain_si[102]``
   * - 7
     - run 6 with the memory BIST page's read data as one OR reduction per
       bit and the clock buffer distance left to the tree (commit 8c92c06)
     - stopped in the antenna repair of global routing, 2 h 16 min after
       its start, to free the machine for the test command
     - the repair after global routing found 26 slew and 35 capacitance
       violations of the 80% limits and buffered 45 nets; not read after it
     - -0.195 ns after clock tree synthesis (``o_prdata[5]``, 6 endpoints),
       with 6 to 7 clock tree levels and 7,818 hold buffers that met the
       hold margin; after global routing -0.569 ns (``o_prdata[4]``), TNS
       -2.6 ns over 17 endpoints, and no hold violation after the repair
   * - 8
     - RTL with one shared redundancy analyzer, the registered APB4 answer
       and the idle fixes of the clock controller and LBIST sequencer
       (commit b30a092, with a reachable-value table rebuilt for it),
       1,860 um die. The flow's synthesis gave 156,084 cells before its
       buffers were removed, 1,210,838 um2 at 37% of the core after the
       floorplan
     - stopped in the third iteration of the detailed route, 1 h 56 min
       after its start, to free the machine for the test command. The first
       iteration ended with 105,327 violations after 49 min, 86,143 of them
       Metal2 shorts and spacing violations, while Metal4 and Metal5 carried
       8% of the 5.1 m of wire, and the second with 59,290
     - after clock tree synthesis 0; after global routing 0 slew and 0
       capacitance violations, 5 fanout violations (the worst a net of 14
       loads against the limit of 8), 0 antenna violations after repair
     - after clock tree synthesis worst slack +0.16 ns with 7,239 hold
       buffers and no hold violation; after global routing no setup and no
       hold violation at either corner, worst slack +0.12 ns, core clock
       minimum period 12.35 ns (80.95 MHz), TCK 25.47 ns
   * - 9
     - run 8's RTL with the global route reserving 50% of Metal2, 30% of
       Metal3 and 10% of Metal4 and Metal5 (commit 0f71faf, without the
       capture count at the last pulse, the power-on reset of the TAP
       domain and the copies held inverted), four threads
     - end of the flow and ``make pnr-check`` after 128 min. The detailed
       route started from 49,134 violations and reached 0 after eight
       iterations (17,378, 15,064, 579, 53, 3, 3, 0), and 0 again after the
       antenna repair. 0 DRC markers, 0 unrouted nets, 104,829 cells with
       9,200 flops, 1,548,409 um2 at 46.9% of the core. ``make pnr-check``
       failed on timing and fanout
     - 0 slew and 0 capacitance violations, 9 fanout violations in the
       final report (the worst a placement buffer with 14 loads against
       the limit of 8)
     - after global routing -0.03 ns (``u_apb_fe.error_r``); after detailed
       routing -0.295 ns, TNS -0.543 ns, from ``i_paddr[11]`` through the
       page verdict and three hold delay cells to ``u_apb_fe.error_r``, core
       clock minimum period 12.80 ns. Hold after detailed routing -0.268 ns
       at the slow corner (TNS -4.74 ns) at the RAM macro data inputs, whose
       hold time is 0.96 ns there, -0.089 ns at the fast corner, and
       -0.055 ns at ``o_chain_si[73]`` against the CUT clock at the fast
       corner. TCK +0.939 ns, crossings +2.648 ns, recovery +5.045 ns
   * - 10
     - RTL with the capture count at the last pulse, the power-on reset of
       the TAP domain, the copies held inverted and the registered owner
       decode (commit c1ce418, with its reachable-value table; later
       commits change assertions, the table's hash line, tests and
       documents only), run 9's set-up, eight threads beside the test
       command
     - end of the flow and ``make pnr-check`` after 102 min. The detailed
       route started from 49,852 violations and reached 0 (16,902 after the
       first iteration), 0 DRC markers, 0 unrouted nets, 105,014 cells with
       9,207 flops, 1,547,219 um2 at 46.9% of the core. The netlist check
       of the flow's synthesis passed (29 synchronizers, every copy and
       partition flop kept). ``make pnr-check`` failed on timing and fanout
     - 0 slew and 0 capacitance violations, 7 fanout violations in the
       final report
     - after detailed routing -0.331 ns, TNS -0.431 ns, from ``i_penable``
       through the page verdict to ``u_apb_fe.error_r``, core clock minimum
       period 12.83 ns. Hold -0.306 ns at the slow corner at the RAM macro
       data inputs (TNS -4.18 ns), -0.091 ns for the core clock at the fast
       corner, and -0.171 ns (TNS -4.21 ns) at ``o_chain_si`` against the
       CUT clock at the fast corner. TCK +0.818 ns, crossings +2.647 ns,
       recovery +4.487 ns, so the TAP-domain reset met its recovery after
       the flow buffered it
   * - 11
     - RTL with the request write data stored as one bit, the TAP-domain
       reset in its cell wrapper, the delay cells at the RAM macro inputs
       and the table index reset in its flops (commit 5c38ece; later
       commits change the table's hash line, the layout of one assignment
       in sc_mbist_seq, a comment of sc_tap, scripts, tests and documents
       only), run 9's set-up with the delay cells kept, eight threads beside
       the test command
     - end of the flow and ``make pnr-check`` after 148 min. The detailed
       route started from 49,596 violations and reached 0 after eleven
       iterations (16,803 after the first, 495 after the third), and 0
       again after the antenna repair. 0 DRC markers, 0 unrouted nets,
       105,501 cells with 9,205 flops, 1,550,454 um2 at 47.0% of the core.
       The netlist check of the flow's synthesis passed (91 parity groups,
       29 synchronizers, every copy and partition flop kept). ``make
       pnr-check`` failed on hold at the fast corner and on fanout. The
       power grid step had left the supply pins of the 75 delay cells
       unconnected in the database, because they are marked dont_touch.
       syn/pnr/eco/connect_supply.tcl connected them in the finished
       layout, and keep.tcl connects them before it marks the cells since
       commit 5b681d2
     - 0 slew and 0 capacitance violations, 10 fanout violations in the
       final report (the worst a placement buffer with 14 loads against
       the limit of 8)
     - after detailed routing +0.179 ns, from ``i_penable`` to the page
       request of the APB4 completer, core clock minimum period 12.32 ns.
       Hold +0.157 ns at the slow corner and +0.095 ns for the core clock
       at the fast corner, the RAM macro inputs +0.10 ns there, and -0.170
       ns (TNS -3.586 ns) at ``o_chain_si`` against the CUT clock at the
       fast corner. TCK +0.817 ns, CUT clock +1.033 ns, crossings +2.497
       ns, recovery +5.227 ns
   * - 12
     - commit 1173961, whose RTL differs from that of run 11 only in the
       layout of one assignment in sc_mbist_seq, the table's hash line and a
       comment of sc_tap (later commits change proofs, documents and
       campaign results only), with keep.tcl
       connecting the supply pins of the delay cells before it marks them,
       six threads beside the test command and other jobs
     - end of the flow and ``make pnr-check`` after 191 min. The detailed
       route started from 50,558 violations and reached 0 after six
       iterations (17,688 after the first, 589 after the third), and 0
       again after the antenna repair. 0 DRC markers, 0 unrouted nets,
       105,366 cells with 9,205 flops, 1,547,756 um2 at 46.9% of the core.
       All 150 supply pins of the 75 delay cells are connected in the final
       database, with no ECO. The netlist check of the flow's synthesis
       passed (91 parity groups, 35 partitions, 29 synchronizers, every copy
       kept). ``make pnr-check`` failed on hold at the fast corner and on
       fanout
     - 0 slew and 0 capacitance violations, 14 fanout violations in the
       final report (the worst a placement buffer with 14 loads against
       the limit of 8)
     - after detailed routing +0.093 ns, from ``i_wake_req`` to the run
       counter of the memory BIST run control, core clock minimum period
       12.41 ns. Hold +0.146 ns at the slow corner and +0.063 ns for the
       core clock at the fast corner, and -0.054 ns (TNS -0.387 ns) at
       ``o_chain_si`` against the CUT clock at the fast corner. TCK +0.843
       ns, CUT clock +1.042 ns, crossings +2.814 ns, recovery +5.212 ns
   * - 13
     - commit 7355ed5, the RTL of run 12 with the generated CUT clock, eight
       threads with no other job for most of the run
     - end of the flow and ``make pnr-check`` after 94 min, with every figure
       of run 12 again. With the port delays of the CUT ports referred to the
       clock at ``o_cut_clk`` (the SDC of the current version), a one-off
       OpenSTA run on its routed database and parasitics gave hold +0.063 ns
       at the fast corner and +0.146 ns at the slow corner over all paths,
       and +1.059 ns at the CUT outputs at the fast corner. The antenna
       repair added 375 diodes after global routing and 51 after detailed
       routing, and 7 nets passed the fanout limit at each step
     - 0 slew and 0 capacitance violations, 14 fanout violations in the
       final report, each on a net with antenna diodes among its loads
     - after detailed routing +0.093 ns, as in run 12
   * - 14
     - commit a037553, the SDC with the CUT ports referred to ``o_cut_clk``
       and the repair of the design after each antenna repair, eight
       threads beside a trial of that repair on run 13
     - stopped after the detailed route (0 violations) in the repair step
       after it, which read a placement variable that the route step clears.
       The repair after global routing left 1 of 5 nets above the fanout
       limit after four passes, because each repair filled a net to the limit
       and the next antenna repair added a diode to it
     - 1 fanout violation after global routing
     - not reached
   * - 15
     - commit 9e7b645, the split of nets above the fanout limit after both
       antenna repairs; its route step read the repair script of commit
       0a52a21, which repairs the antennas of the new routes as often as the
       route step does. Eight threads, beside ``.ci/run`` for the first hour
     - end of the flow after 143 min. The detailed route reached 0
       violations, and the split after it ran three passes with a detailed
       route each. 0 DRC markers, 0 antenna violations, 0 unrouted nets,
       104,651 cells with 9,205 flops, 1,535,984 um2 at 46.5% of the core.
       The netlist check passed. ``make pnr-check`` failed on hold at both
       corners and on fanout, and ``make gls`` passed 12 of 12. ``make
       pnr`` took 162 min in all
     - 0 slew and 0 capacitance violations, 1 fanout violation: a net with
       12 loads, 11 of them antenna diodes. The split after global routing
       left no net above the limit, and the one after detailed routing left
       this one
     - after detailed routing +0.192 ns. Hold -0.053 ns (TNS -0.107 ns) at
       the slow corner and -0.007 ns (TNS -0.016 ns) at the fast corner,
       both at ``o_chain_si``. TCK +0.828 ns, crossings +2.743 ns, recovery
       +5.209 ns. The hold repair inserted 6,967 buffers after the clock
       tree, 613 fewer than in run 13. The split and its reroute were later
       moved into one procedure of syn/pnr/fanout.tcl, which both repair
       steps call. That version gave the same result on the global route of
       run 14, and no layout has been run with it
   * - 16
     - commit 43b52d0, the collar ports timed against ``o_cut_clk`` and the
       hold repair with 0.3 ns more margin at the ports timed against that
       clock, with the split and reroute in one procedure. Eight threads,
       alone on the machine for most of the run
     - end of the flow after 106 min. The extra hold repair inserted 665
       buffers after the 6,456 of the flow's own. The split after global
       routing took 5 nets and the one after detailed routing 3, each in one
       pass, and left none above the limit. 0 route violations, 0 DRC
       markers, 0 antenna violations, 0 unrouted nets, 104,285 cells with
       9,205 flops, 1,530,044 um2 at 46.3% of the core. The netlist check
       passed, ``make pnr-check`` passed and ``make gls`` passed 12 of 12
     - none: 0 slew, 0 capacitance and 0 fanout violations
     - after detailed routing +0.115 ns. Hold +0.118 ns at the slow corner
       and +0.062 ns at the fast corner over all paths, the CUT and collar
       ports included. TCK +0.800 ns, crossings +2.813 ns, recovery +5.201
       ns

Results of release 1.0
~~~~~~~~~~~~~~~~~~~~~~

The figures below come from ``make pnr`` on the RTL of release 1.0, after
detailed routing, with the parasitics that the flow extracts from the routed
design. ``make pnr-check`` passed. The run was started before the
reachable-value table was regenerated for the last RTL change, so its RTL
differs from the release only in the hash comment of that table. The run
took 130 min 52 s on the eight-core machine, with seven threads for the flow
and other jobs beside it. The detailed route needed six iterations to reach zero violations, and
two antenna repairs followed.

.. list-table::
   :header-rows: 1

   * - Corner
     - Path group
     - Setup WNS (ns)
     - Setup TNS (ns)
     - Hold WNS (ns)
     - Hold TNS (ns)
   * - slow
     - ``core_clk`` (80 MHz)
     - +0.345
     - 0.000
     - +0.149
     - 0.000
   * - slow
     - ``cut_clk``
     - +0.927
     - 0.000
     - +2.139
     - 0.000
   * - slow
     - ``tck`` (20 MHz)
     - +2.027
     - 0.000
     - +0.513
     - 0.000
   * - slow
     - asynchronous (reset recovery and removal)
     - +5.744
     - 0.000
     - +1.619
     - 0.000
   * - slow
     - crossings (max and min delay)
     - +4.667
     - 0.000
     - +0.465
     - 0.000
   * - fast
     - ``core_clk``
     - +4.419
     - 0.000
     - +0.044
     - 0.000
   * - fast
     - ``cut_clk``
     - +5.026
     - 0.000
     - +0.089
     - 0.000
   * - fast
     - ``tck``
     - +3.496
     - 0.000
     - +0.180
     - 0.000
   * - fast
     - asynchronous
     - +6.650
     - 0.000
     - +0.732
     - 0.000
   * - fast
     - crossings
     - +9.371
     - 0.000
     - +0.191
     - 0.000

The worst setup path of the core clock starts at ``i_penable``, which
arrives 5.0 ns after the clock edge, and ends at a RESULT register of the
LBIST register file after the access decode and two hold delay cells. The worst hold path at the fast corner ends at the
data inputs of the RAM macro (+0.04 ns), so the macro's hold time is met
after the flow's hold repair. The TDO path starts at the falling edge of TCK
(launch at 25.905 ns).

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - standard cells (without filler)
     - 63,669
   * - registers (flops and the RAM macro)
     - 6,481
   * - cell area, RAM macro included
     - 985,602 um2
   * - core area, utilization
     - 2,124,272 um2, 46.4%
   * - filler cells
     - 321,404
   * - detailed-route violations, DRC markers, unrouted nets
     - 0, 0, 0
   * - RAM macros placed
     - 1 of 1

The final report of that run also lists electrical rule violations, which
``make pnr-check`` did not count then: one maximum capacitance violation, at
``A_DOUT[21]`` of the RAM macro (0.067 pF against 0.064 pF), and 441 maximum
fanout violations, mostly leaf buffers of the clock trees with up to 21 loads
against the library's limit of 8. There was no maximum slew violation.

Targets not run on this version
-------------------------------

These measuring targets were run on the RTL of release 1.0 and not on the
current RTL: ``make encoder-full``, ``make lbist-coverage`` and ``make
model``. The README marks their figures (1.0).
