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

Coverage, the place-and-route flow and gate-level simulation are not run
yet. The LBIST
manager is not built, so its sessions, the review findings DR-5 and DR-6, the
LBIST coverage target and the fault-injection campaign have no test yet.
