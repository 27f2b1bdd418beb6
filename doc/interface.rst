Interface specification
=======================

Sciacca-LBIST connects the chip's test pins (an IEEE 1149.1 TAP, four
low-pin-count channels and two response pins) to the 128 scan chains of the
circuit under test (CUT) and to the functional side (APB4 host, quiesce
handshake, safety controller). The behavior seen at the ports of ``sc_top``
is specified here fully enough that you can build a testbench and a reference
model without reading the RTL.

Sizes used throughout: 128 chains in 16 groups of 8, 4 channels, a 64-bit ring
generator, 8 compactor outputs, a 64-bit MISR, chains of at most 1,200 cells.
Numbers are decimal unless written as ``16'h..`` or ``0x..``.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Contents
   * - core
     - ``i_clk``, 80 MHz
     - ``i_rst_n``, active low, synchronous, passed through a two-flop
       synchronizer in the top
     - every unit except the TAP controller
   * - TAP
     - ``i_tck``, up to 20 MHz, asynchronous to ``i_clk``
     - ``i_trst_n`` or ``i_por_n``, asynchronous assertion and release.
       The Test-Logic-Reset state also counts as a TAP reset.
     - TAP controller, IR, BYPASS, IDCODE, boundary-scan control, DR shift
       registers, instrument network, TAP sides of the crossings
   * - power-on
     - ``i_clk``
     - ``i_por_n``, active low, passed through its own two-flop synchronizer
       in the top
     - the memory BIST repair words and their parity, the fuse record load,
       and the whole TAP domain

``i_rst_n`` enters the core through a reset synchronizer that asserts the
core reset as soon as ``i_rst_n`` falls and releases it two edges after
``i_rst_n`` rises. Counting rising edges of ``i_clk`` from the first edge at
which ``i_rst_n`` is sampled high as edge 0, the core logic leaves reset at
edge 2. Every core register takes its reset value at the first edge at which
``i_rst_n`` is low, and keeps it through edge 1.

``i_por_n`` passes a synchronizer of the same kind. In the core it resets
only the repair words of the memory BIST and starts the fuse record load, so
a core reset alone never takes the repair away from a memory in use. Assert
``i_rst_n`` with ``i_por_n`` at power-on.

``i_por_n`` also resets the TAP domain as TRST does, at once and without
TCK, so after power-up the controller is in Test-Logic-Reset with IDCODE
selected even when ``i_trst_n`` is not driven. Its release is asynchronous
to TCK, as that of TRST is, and the first rising edge of TCK after it is an
ordinary TAP cycle. If TCK runs while ``i_por_n`` rises, hold TMS high, as
IEEE 1149.1 asks for the release of TRST.

Scan shift runs at 40 MHz. The CUT clock ``o_cut_clk`` is ``i_clk`` passed
through a latch-based clock gate, so every shift, launch and capture pulse is
a whole ``i_clk`` high phase and the chain ports are single-cycle paths.

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``i_clk``
     - in
     - 1
     - 
     - core clock, 80 MHz
   * - ``i_rst_n``
     - in
     - 1
     - ``i_clk``
     - core reset, active low
   * - ``i_tck``
     - in
     - 1
     - 
     - test clock, up to 20 MHz
   * - ``i_trst_n``
     - in
     - 1
     - async
     - TAP reset, active low
   * - ``i_tms``
     - in
     - 1
     - ``i_tck`` rising
     - test mode select
   * - ``i_tdi``
     - in
     - 1
     - ``i_tck`` rising
     - test data in, also to the boundary-scan register
   * - ``o_tdo``
     - out
     - 1
     - ``i_tck`` falling
     - test data out
   * - ``o_tdo_en``
     - out
     - 1
     - ``i_tck`` falling
     - high while the controller is in Shift-DR or Shift-IR
   * - ``o_bsr_capture``
     - out
     - 1
     - ``i_tck``
     - boundary-scan register selected and state Capture-DR
   * - ``o_bsr_shift``
     - out
     - 1
     - ``i_tck``
     - boundary-scan register selected and state Shift-DR
   * - ``o_bsr_update``
     - out
     - 1
     - ``i_tck``
     - boundary-scan register selected and state Update-DR
   * - ``o_bsr_extest``
     - out
     - 1
     - ``i_tck``
     - EXTEST is the current instruction, the boundary cells drive the pins
   * - ``i_bsr_tdo``
     - in
     - 1
     - ``i_tck``
     - serial output of the boundary-scan register
   * - ``o_ijtag_sel``
     - out
     - 8
     - ``i_tck``
     - bit k: the segment of SIB_INSTk is selected (IJTAG is the
       instruction and SIB_EXT and SIB_INSTk are open)
   * - ``o_ijtag_capture``
     - out
     - 1
     - ``i_tck``
     - IJTAG is the instruction and the state is Capture-DR, shared by every
       instrument and qualified by its select
   * - ``o_ijtag_shift``
     - out
     - 1
     - ``i_tck``
     - IJTAG is the instruction and the state is Shift-DR, shared
   * - ``o_ijtag_update``
     - out
     - 1
     - ``i_tck``
     - IJTAG is the instruction and the state is Update-DR, shared
   * - ``o_ijtag_si``
     - out
     - 8
     - ``i_tck``
     - bit k: scan data into instrument k (the scan input of SIB_INSTk)
   * - ``i_ijtag_so``
     - in
     - 8
     - ``i_tck``
     - bit k: scan data out of instrument k, into the shift cell of SIB_INSTk
       while that SIB is open. Tie it to 0 where no instrument is connected.
   * - ``o_ijtag_reset``
     - out
     - 1
     - ``i_tck``
     - TAP reset for the instruments: high while ``i_trst_n`` or ``i_por_n``
       is low or the controller is in Test-Logic-Reset
   * - ``i_chan``
     - in
     - 4
     - ``i_clk``
     - low-pin-count channels, one nibble per shift cycle
   * - ``o_resp``
     - out
     - 2
     - ``i_clk``
     - response pins
   * - ``o_chain_si``
     - out
     - 128
     - ``i_clk``
     - scan-in of chain ``c`` on bit ``c``, selected between two registered slices by the owner register
   * - ``i_chain_so``
     - in
     - 128
     - ``i_clk``
     - scan-out of chain ``c`` on bit ``c``
   * - ``o_scan_en``
     - out
     - 1
     - ``i_clk``
     - scan enable of the CUT, registered
   * - ``o_cut_clk``
     - out
     - 1
     - 
     - gated ``i_clk`` for the CUT
   * - ``o_cut_rst_n``
     - out
     - 1
     - ``i_clk``
     - CUT functional reset, active low, the AND of two registers
   * - ``o_quiesce_req``
     - out
     - 1
     - ``i_clk``
     - asks the functional side to reach a quiet state
   * - ``i_quiesce_ack``
     - in
     - 1
     - ``i_clk``
     - functional side is quiet, held while the request is held
   * - ``i_wake_req``
     - in
     - 1
     - ``i_clk``
     - functional side needs the CUT back (LBIST abort)
   * - ``i_lbist_start``
     - in
     - 1
     - ``i_clk``
     - starts the LBIST sessions
   * - ``i_por_n``
     - in
     - 1
     - ``i_clk``
     - power-on reset, active low
   * - ``i_mbist_start``
     - in
     - 1
     - ``i_clk``
     - a rising edge starts a memory BIST run
   * - ``o_mem_test_req``
     - out
     - 78
     - ``i_clk``
     - test request broadcast to the four collars, registered: enable
       (bit 77), write (bit 76), word address (bits 75:64) and write data
       (bits 63:0)
   * - ``o_mem_test_select``
     - out
     - 4
     - ``i_clk``
     - bit m: collar m takes its memory for test, registered
   * - ``i_mem_test_rdata``
     - in
     - 4 x 64
     - ``i_clk``
     - test read data of collar m on bits ``64m + 63`` to ``64m``, registered
       in the top
   * - ``o_mem_repair``
     - out
     - 4 x 34
     - ``i_clk``
     - repair word of memory m on bits ``34m + 33`` to ``34m``
   * - ``o_fuse_req``
     - out
     - 1
     - ``i_clk``
     - fuse box read request, held with its address until ``i_fuse_valid``
   * - ``o_fuse_addr``
     - out
     - 4
     - ``i_clk``
     - fuse word address
   * - ``i_fuse_valid``
     - in
     - 1
     - ``i_clk``
     - the fuse box returns the word on ``i_fuse_rdata``
   * - ``i_fuse_rdata``
     - in
     - 16
     - ``i_clk``
     - fuse word
   * - ``i_psel`` ... ``i_pprot``
     - in
     - 1, 1, 1, 12, 32, 4, 3
     - ``i_clk``
     - APB4 requester signals ``PSEL``, ``PENABLE``, ``PWRITE``,
       ``PADDR``, ``PWDATA``, ``PSTRB``, ``PPROT``
   * - ``o_pready``, ``o_prdata``, ``o_pslverr``
     - out
     - 1, 32, 1
     - ``i_clk``
     - APB4 completer signals, driven from flops. ``o_pready`` is low only
       in the wait state of a read (section "APB4 completer").
   * - ``o_fault``
     - out
     - 1
     - ``i_clk``
     - fault line to the safety controller, high while the fault detection
       alarm is set, an LBIST session has failed or the memory BIST reports
       a fault
   * - ``o_irq``
     - out
     - 1
     - ``i_clk``
     - interrupt, level, the OR of the LBIST and memory BIST interrupts

``sc_top`` has two parameters: ``IDCODE_VALUE`` (32 bits, default
``32'h1a5c_c54b``, bit 0 must be 1) and ``CHAIN_LENGTHS``, an array of 128
lengths of 11 bits, one per chain, each at most 1,200 (default 1,200 for every
chain).

The APB4 completer is described in its own section. ``i_lbist_start``,
``i_wake_req``, ``o_fault`` and ``o_irq`` belong to the LBIST manager,
described in its own section. The memory BIST ports are described in
section "Memory BIST" below and in the memory BIST chapter, which also
gives the collar that you place at each memory.

TAP controller
--------------

The controller is the 16-state machine of IEEE 1149.1, clocked on the rising
edge of TCK. ``i_trst_n`` low forces Test-Logic-Reset at once. Five TCK with
TMS high reach Test-Logic-Reset from every state. In Test-Logic-Reset the
instruction is IDCODE. ``o_tdo`` and ``o_tdo_en`` change on the falling edge
of TCK. ``o_tdo_en`` is high from the falling edge of TCK in Shift-DR or
Shift-IR to the next falling edge outside these states, so it covers exactly
the rising edges at which a shift takes place. Data shift from TDI toward TDO, least
significant bit first, in every register.

The instruction register is 8 bits wide. Capture-IR loads ``8'h01``. A new
instruction takes effect on the falling edge of TCK in Update-IR, and IDCODE
is loaded on the falling edge of TCK in Test-Logic-Reset (at once on TRST).

.. list-table::
   :header-rows: 1

   * - Instruction
     - Code
     - Data register
     - Length
   * - EXTEST
     - ``8'h00``
     - boundary-scan register, ``o_bsr_extest`` high
     - external
   * - SAMPLE/PRELOAD
     - ``8'h01``
     - boundary-scan register
     - external
   * - IDCODE
     - ``8'h02``
     - IDCODE, captures ``IDCODE_VALUE``
     - 32
   * - CWDATA
     - ``8'h10``
     - compressed stream into the core
     - 4
   * - CONFIG
     - ``8'h11``
     - access to the configuration registers
     - 40
   * - LBIST
     - ``8'h12``
     - access to the LBIST register file
     - 40
   * - STATUS
     - ``8'h13``
     - snapshot of the results
     - 192
   * - IJTAG
     - ``8'h14``
     - instrument network (section "Instrument network")
     - 2 after a TAP reset, then set by the SIBs
   * - BYPASS
     - ``8'hff``, and every other code
     - BYPASS, captures 0
     - 1

While the boundary-scan register is selected (EXTEST or SAMPLE/PRELOAD),
``o_bsr_capture``, ``o_bsr_shift`` and ``o_bsr_update`` are high in the
corresponding TCK states, and TDO carries ``i_bsr_tdo``. The register model
captures or shifts on the rising TCK edge that ends Capture-DR or Shift-DR and
updates its output latches on the falling TCK edge in Update-DR.
``o_bsr_extest`` is high while EXTEST is the current instruction.

CWDATA register
~~~~~~~~~~~~~~~

CWDATA packs TDI into nibbles for the core. A bit counter is cleared in
Capture-DR. Every fourth bit shifted in Shift-DR completes a nibble, the first
bit of the four being nibble bit 0, and the nibble is written into the
TCK-to-core FIFO. A partial nibble is dropped when the controller leaves
Shift-DR. A nibble is dropped, and the sticky overrun flag set, when the core
is in reset, when the tester does not own the scan path, or when the FIFO is
full. Capture-DR loads the four capture bits below and then clears the
overrun flag. A nibble that reaches the core while the channels are the frame
source (CTRL.CHAN_EN set) is dropped there and sets the overrun flag of STATUS,
not the overrun bit of this capture.

.. list-table::
   :header-rows: 1

   * - Bit
     - Capture value
   * - 0
     - core ready (the core is out of reset)
   * - 1
     - the tester owns the scan path
   * - 2
     - overrun: a nibble was dropped since the last capture
   * - 3
     - FIFO full: the FIFO cannot take a nibble (also while the core is in
       reset or the crossing realigns)

CONFIG and LBIST registers
~~~~~~~~~~~~~~~~~~~~~~~~~~

Both instructions use the same 40-bit access register. The bits shifted in
describe an access, which Update-DR sends to the core. Capture-DR loads the
result of the last access.

.. list-table::
   :header-rows: 1

   * - Bits
     - Shifted in
     - Captured
   * - 31:0
     - write data
     - read data of the last completed access
   * - 37:32
     - register address
     - Bit 32 is done, set when the last access completed. Bit 33 is error,
       set when the last access was refused. Bit 34 is core ready. Bit 35 is
       dropped, set when an access was dropped since the last capture. Bits
       37:36 are zero.
   * - 38
     - 1 write, 0 read
     - 0
   * - 39
     - 1 no access (the scan only reads the captured result)
     - 0

An access is dropped, and the dropped flag set, when Update-DR comes while the
previous access is still in flight or while the core is in reset. A read
returns its data in the capture of a later scan. The tester polls the done bit
with scans that have bit 39 set. A write returns done with the read data
undefined, and the error bit reports a refused write.

STATUS register
~~~~~~~~~~~~~~~

STATUS is 192 bits long. Capture-DR loads the latest snapshot of the core's
status. The core refreshes the snapshot continuously through a handshake
across the clock domains, which advances only while TCK runs. A capture that
follows at least 16 TCK cycles of activity (for example in Run-Test/Idle)
shows the status of at most a few TCK and core cycles before it. While the core is in reset the capture is all zeros. The bits
shifted in are ignored.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - core ready
   * - 1
     - owned: the tester owns the scan path
   * - 2
     - compare done: at least one signature compare has taken place
   * - 3
     - fail: a signature compare mismatched, or the fault detection alarm is
       set (sticky)
   * - 4
     - load error (sticky)
   * - 5
     - frame error (sticky)
   * - 6
     - control error (sticky)
   * - 7
     - resume wait: the receiver drops frames until a RESUME frame
   * - 8
     - overrun: the channel input FIFO overflowed, or stream data arrived
       without ownership (sticky)
   * - 9
     - alarm of the fault detection unit
   * - 10
     - refused: an ownership request was refused, or a tester command was
       refused because the LBIST manager holds the scan path (sticky)
   * - 15:11
     - zero
   * - 31:16
     - capture count: captured patterns, modulo 65,536
   * - 47:32
     - first failing index (valid when fail is set)
   * - 63:48
     - mismatch count
   * - 79:64
     - load error count
   * - 95:80
     - frame error count
   * - 103:96
     - control commit count, modulo 256
   * - 111:104
     - control error count
   * - 127:112
     - snapshot sequence number, incremented with every snapshot
   * - 191:128
     - MISR signature

The capture count and the control commit count wrap. Every other counter
saturates at its maximum, and so does the count of compacted responses that
gives the first failing index.

Instrument network
------------------

While IJTAG (``8'h14``) is the current instruction, the data register between
TDI and TDO is an IEEE 1687 network of segment insertion bits (SIBs). It
reaches up to eight instrument test data registers (TDRs) outside the block,
each through its own port, and the register-access TDR of the memory BIST
inside the block. The network is built from one table, which also gives the
package ``sc_ijtag_pkg``, the reference model's topology and the ICL that
ships with the block (``icl/sc_ijtag.icl``). The other instructions and the
timing of TDO are as the section "TAP controller" gives.

Topology
~~~~~~~~

``SIB_EXT`` and ``SIB_MBIST`` form the top level, in that order from the TDI
side. The segment of ``SIB_EXT`` holds ``SIB_INST0`` to ``SIB_INST7`` in that
order from the TDI side, and ``SIB_INSTk`` hosts instrument port ``k``.
``SIB_MBIST`` hosts an internal segment, the register-access TDR of the
memory BIST. The index of a SIB is its bit in the update cells
``u_ijtag.update_r`` and the shift cells ``u_ijtag.shift_r``, and new SIBs
are appended to the table, so the indices of the older ones stay.

.. list-table::
   :header-rows: 1

   * - Index
     - SIB
     - Placed in
     - Hosts
   * - 0
     - ``SIB_EXT``
     - top level, between TDI and TDO
     - the segment ``SIB_INST0`` ... ``SIB_INST7``
   * - 1 to 8
     - ``SIB_INST0`` to ``SIB_INST7``
     - segment of ``SIB_EXT``
     - instrument port 0 to 7
   * - 9
     - ``SIB_MBIST``
     - top level, between ``SIB_EXT`` and TDO
     - the memory BIST TDR (internal segment 0, ``IJTAG_INT_MBIST``)

After a TAP reset the path is 2 bits long: the shift cell of ``SIB_MBIST`` at
bit 0 and that of ``SIB_EXT`` at bit 1. With ``SIB_EXT`` open and every other
SIB closed, the path is 10 bits long, in this order from TDI: ``SIB_INST0``,
``SIB_INST1``, ..., ``SIB_INST7``, ``SIB_EXT``, ``SIB_MBIST``. Bits are
numbered from the TDO end, so bit 0 is the first bit that you shift out and
the last that you shift in.

.. list-table::
   :header-rows: 1

   * - Bit of the 10-bit scan
     - Shift cell of
   * - 0
     - ``SIB_MBIST``
   * - 1
     - ``SIB_EXT``
   * - 2 to 9
     - ``SIB_INST7`` to ``SIB_INST0`` (bit ``9 - k`` is ``SIB_INSTk``)

When ``SIB_INSTk`` is also open, the ``Lk`` bits of instrument ``k``'s TDR
sit on the TDI side of the shift cell of ``SIB_INSTk``, and the path grows by
``Lk`` bits: ``SIB_INSTk`` stays at bit ``9 - k``, the TDR takes bits
``10 - k`` to ``9 - k + Lk`` (its TDO end at the lower bit) and the SIBs on the
TDI side move up by ``Lk``. When ``SIB_MBIST`` is open, its 48-bit TDR takes
bits 1 to 48 in the same way and every cell on its TDI side moves up by 48. A
path through several open segments adds each length in the same way.

SIB behavior
~~~~~~~~~~~~

Every SIB has a shift cell S and an update cell U (1 means open). A SIB is on
the active path when IJTAG is the current instruction and the SIB is at the
top level or inside a selected segment. The segment of a SIB is selected when
the SIB is on the active path and its U is 1, so a segment needs IJTAG, its
own SIB open and every SIB above it open. Every network flop is clocked by
the rising edge of ``i_tck``.

.. list-table::
   :header-rows: 1

   * - TAP state (SIB on the active path)
     - At the rising edge that ends the state
   * - Capture-DR
     - S takes U
   * - Shift-DR
     - S takes the hosted segment's output when U is 1 (the last SIB of the
       segment, ``i_ijtag_so[k]`` or the internal TDR's scan output), and its
       scan input when U is 0
   * - Update-DR
     - U takes S
   * - Test-Logic-Reset
     - S and U take 0, on or off the path

A SIB off the active path keeps S and U, and so does every SIB below it, so a
closed segment keeps its contents. The scan input of a SIB is the shift cell
of the SIB before it in its segment, or the segment's input for the first
one: TDI at the top level, and the scan input of the enclosing SIB inside a
segment. Because every scan captures U into S, you keep every SIB as it is by
shifting the captured bits back in, and you open or close a SIB by shifting
in a 1 or a 0 at its bit.

To reach instrument ``k`` from reset, load IJTAG, scan 2 bits with value
``2'b10`` to open ``SIB_EXT``, then scan 10 bits with bit 1 and bit ``9 - k``
set. The next scan is ``10 + Lk`` bits long and shifts the instrument's TDR.
To reach the memory BIST TDR from reset, scan 2 bits with value ``2'b01``. The
next scan is 50 bits long, with the TDR at bits 1 to 48.

Instrument ports
~~~~~~~~~~~~~~~~

An instrument TDR is clocked by the chip's TCK. At a rising edge of TCK with
``o_ijtag_sel[k]`` high it loads its capture value when ``o_ijtag_capture``
is high, shifts when ``o_ijtag_shift`` is high (taking ``o_ijtag_si[k]`` at
its TDI end and presenting its TDO-end bit on ``i_ijtag_so[k]``) and copies
its shift register into its update register when ``o_ijtag_update`` is high.
Note that this update is on the rising edge that ends Update-DR, unlike the
boundary-scan register's update on the falling edge. ``o_ijtag_reset``
resets the instrument. The ports are listed in the section "Top-level
ports". They are timed like the boundary-scan ports, with input and output
delays to ``i_tck`` in the synthesis constraints, and change or are sampled
at these edges:

.. list-table::
   :header-rows: 1

   * - Port
     - Changes, or is sampled
   * - ``o_ijtag_sel``
     - after the rising edge that ends Update-DR or enters Test-Logic-Reset,
       after the falling edge in Update-IR, and at once when ``i_trst_n``
       falls
   * - ``o_ijtag_capture``, ``o_ijtag_shift``, ``o_ijtag_update``
     - after the rising edge into or out of Capture-DR, Shift-DR or
       Update-DR
   * - ``o_ijtag_si``
     - bits 1 to 7 after the rising edge (the shift cells of ``SIB_INST0`` to
       ``SIB_INST6``), bit 0 with ``i_tdi`` through logic only
   * - ``i_ijtag_so``
     - sampled at the rising edge in Shift-DR while ``SIB_INSTk`` is open
   * - ``o_ijtag_reset``
     - after the rising edge into or out of Test-Logic-Reset, and at once
       when ``i_trst_n`` falls

The enables are shared, so an instrument must qualify them with its select.
While a segment is not selected its instrument sees no enable, even though
the shared enables pulse for the scans of other segments.

Memory BIST TDR
~~~~~~~~~~~~~~~

``sc_ijtag`` has one internal segment port per internal segment, with the
shared enables and TAP reset of the instrument ports. ``sc_top`` connects the
one of ``SIB_MBIST`` to the register-access TDR of ``sc_mbist``, whose format
is in *Memory BIST units*, section "Register-access TDR".

.. list-table::
   :header-rows: 1

   * - Port of ``sc_ijtag``
     - Direction
     - Meaning
   * - ``o_int_sel[IJTAG_INT_COUNT-1:0]``
     - out
     - bit ``i``: the internal segment ``i`` is selected (IJTAG is the
       instruction, no TAP reset, and its SIB is open)
   * - ``o_int_si[IJTAG_INT_COUNT-1:0]``
     - out
     - bit ``i``: scan data into internal segment ``i``, the scan input of
       its SIB
   * - ``i_int_so[IJTAG_INT_COUNT-1:0]``
     - in
     - bit ``i``: scan data out of internal segment ``i``, into the shift cell
       of its SIB while that SIB is open

Update-DR issues a register access only when the tag bit (bit 39) differs
from the tag of the last accepted access. So you flip the tag for each access
and shift the accepted tag back in every other scan, and a scan that passes
through the TDR or closes ``SIB_MBIST`` repeats nothing. The read data, done
and refused bits of an access are captured by the next scan. Allow 16 TCK
cycles in Run-Test/Idle after the Update-DR of an access before that capture
(``IJTAG_INT_SETTLE``). ``make unit-ijtag`` checks that every access of its
run completes within them, with TCK at 20 MHz and the core clock at 80 MHz.

A word with a new tag must also be whole. The TDR counts its shifts from
Capture-DR and takes the word only after at least 48 of them, and only when
bits 47:40 hold the CRC-8 of bits 39:0 that *Memory BIST units*, section
"Register-access TDR", gives. Any other word with a new tag is rejected: no
access goes out, the accepted tag stays, and the rejected bit (bit 36) is set
until the next capture shows it, as the dropped bit is. A word with the
accepted tag is never rejected, so a scan that passes through the TDR need
not compute the check.

Both parts are needed because IEEE 1149.1 passes Update-DR on the way from
Shift-DR to Test-Logic-Reset by TMS, and the word is then cut off at any
length. The shift count rejects every word short of 48 shifts with
certainty, whatever its bits. A scan of a longer path can shift 48 bits or
more through the TDR and still stop with a misaligned word in it, and only
the check field catches that. The CRC catches every burst of up to 8 wrong
bits, and a random word passes it with a chance of 1 in 256. A length field
in the word would not tell a misaligned word from a whole one.

Reset and parity
~~~~~~~~~~~~~~~~

``i_trst_n`` low resets every S and U at once, and the Test-Logic-Reset state
resets them at the next rising edge of TCK. After either, every SIB is closed,
every select is low and the path is the 2-bit top level.

The U cells carry a parity bit that raises the fault detection alarm on a
mismatch, as the section "Instrument network parity" gives. A fault-free
network never raises it.

ICL
~~~

The ICL describes five modules: ``sc_ijtag_sib`` (the SIB, with a
``ScanRegister`` cell that captures its own update stage, reset value 0, and a
``ScanMux`` in front of it selected by that update stage), ``sc_ijtag`` (the
SIBs in table order, with one host ``ScanInterface`` per instrument port and
per internal segment), ``sc_mbist_tdr`` (the 48-bit register-access TDR),
``sc_mbist`` (the block that holds it, under its RTL port names) and
``sc_top`` (the network, the memory BIST instance ``u_mbist`` and the ports,
and an ``AccessLink`` to the TAP for the instruction IJTAG, opcode
``8'h14``). In ICL a ``ScanRegister`` read as a data signal stands for its
update stage, so the cell of ``sc_ijtag_sib`` is both S and U. Instrument
TDRs take TCK from the chip, so the port interfaces carry no TCK.

``sc_mbist_tdr`` names its fields by aliases: ``wdata``, ``word``, ``access``
(an enum, ``read`` or ``write``), ``tag`` and ``check`` as shifted in, and
``rdata``, ``done``, ``refused``, ``ready``, ``dropped``, ``rejected`` and
``accepted_tag`` as captured. The capture source ``i_result`` stands for the
access logic, which ICL cannot describe. The attribute ``FLIP_PER_ACCESS`` of
``tag`` tells a retargeter to flip it for each access, and the attributes
``CRC_OVER``, ``CRC_POLYNOMIAL``, ``CRC_INIT`` and ``CRC_XOROUT`` of ``check``
give the CRC that the check field must hold.

The PDL procedures for ``sc_top`` (``icl/sc_ijtag.pdl``) follow the scans of
the section "SIB behavior": ``close_all`` closes every SIB by a TAP reset,
``open_portk`` writes 1 into every SIB from ``SIB_EXT`` down to
``SIB_INSTk``, and ``close_portk`` writes 0 into ``SIB_INSTk`` alone.
``mbist_write word data`` reads the accepted tag in one scan and issues the
write with the tag flipped in the next, with the check field from the Tcl
procedure ``mbist_check`` of the same file. ``mbist_read word expected`` does
the same for a read and compares the read data, done, refused and rejected
in a third scan, which shifts the accepted tag back and so issues nothing.
Both wait the settle cycles in Run-Test/Idle after the access.
``make ijtag-tables-check`` compares the ICL and the PDL with a fresh
generation from the table, but no ICL or PDL parser or retargeter checks
them.

Concurrent events in the network
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Meeting events
     - Outcome
   * - one Update-DR that opens some SIBs of the path and closes others
     - every SIB on the path takes its new U at that edge, and the scan used
       the path as it was before. An instrument whose SIB closes still sees
       ``o_ijtag_update`` with its select and updates. An instrument whose SIB
       opens sees no enable in this scan, and its first capture is in the
       next scan.
   * - one Update-DR that closes ``SIB_EXT`` and opens ``SIB_INSTk``
     - ``SIB_INSTk`` keeps U = 1 behind the closed ``SIB_EXT``, so
       ``o_ijtag_sel[k]`` stays low and the path is 1 bit. The scan that opens
       ``SIB_EXT`` again selects instrument ``k`` at its Update-DR.
   * - TRST in Shift-DR with segments open
     - the scan is lost: S, U and the parity bit clear at once, every select
       and enable falls, ``o_ijtag_reset`` rises, and no instrument sees
       an update
   * - five TCK with TMS high from Shift-DR with segments open
     - the controller passes Update-DR, so the SIBs and the selected
       instruments update with the bits shifted so far, and the next edge in
       Test-Logic-Reset closes every SIB while ``o_ijtag_reset`` resets the
       instruments. Use TRST when the partial update must not happen.
   * - five TCK with TMS high from Shift-DR with ``SIB_MBIST`` open
     - the memory BIST TDR rejects the partial word at that Update-DR when
       its tag cell holds the other tag, and issues nothing with the accepted
       tag. Only a word that has shifted 48 bits or more and happens to match
       its check field goes out as an access, as the section "Memory BIST
       TDR" explains, so use TRST to abandon a long scan through the open TDR.
   * - one Update-DR that closes ``SIB_MBIST``
     - the TDR is still selected at that edge and updates. With the accepted
       tag in the tag cell nothing is issued, with the other tag a whole word
       with its check field issues one access and any other word is
       rejected.
   * - an instruction change while SIBs are open
     - every U and S is kept. From the falling edge in Update-IR that loads
       the other instruction, no SIB is on the active path, every select is
       low and no enable reaches the network or a port. On return to IJTAG
       the path is as it was left.
   * - a scan of the wrong length
     - the network has no length check, as IEEE 1687 has none, and the
       retargeter must scan exactly the path length. After ``n`` shifts on a
       path of ``L`` bits, the cell at bit ``p`` holds the bit captured at
       bit ``p + n`` when ``p + n < L``, and otherwise the bit shifted in
       ``p + n - L`` places after the first. Update-DR then loads every U on
       the path from its cell (a 1-bit scan on the 10-bit path gives
       ``SIB_MBIST`` the state of ``SIB_EXT``, ``SIB_EXT`` that of
       ``SIB_INST7`` and ``SIB_INST0`` the bit shifted in). Only the memory
       BIST TDR checks its own word, and rejects it with a new tag when it
       has shifted fewer than 48 times or fails its check field.

Configuration registers
-----------------------

The configuration registers are 32 bits wide and sit in the core domain. They
are reached through the CONFIG instruction. Unlisted addresses refuse the
access. Bits not listed read as 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Fields
     - Reset
   * - ``6'h00``
     - CTRL
     - 0 ATE_EN: the tester requests the scan path.
       1 CHAN_EN: frames come from the channels (1) or the CWDATA FIFO (0).
       2 DIAG_EN: ``o_resp`` carries two compactor outputs.
       3 CLEAR: writing 1 clears the sticky flags, every counter (the
       control commit count included), the MISR and the first failing index,
       reads 0
     - 0
   * - ``6'h01``
     - CHAIN_LEN
     - 10:0 L, load shifts per pattern, 1 to 1,200
     - 1,200
   * - ``6'h02``
     - WARMUP
     - 3:0 W, warm-up nibbles of a LINEAR frame, 1 to 15
     - 8
   * - ``6'h03``
     - CAPTURE
     - 3:0 FALL_SETTLE cycles, 7:4 RISE_SETTLE cycles, each 1 to 15;
       8 DOUBLE: launch-on-capture double pulse (1) or single pulse (0)
     - fall 4, rise 4, double 1
   * - ``6'h04``
     - DIAG
     - 2:0 SEL0, compactor output on ``o_resp[0]``;
       6:4 SEL1, compactor output on ``o_resp[1]``
     - 0
   * - ``6'h05``
     - MASK
     - 15:0 the mask register (bit ``g`` set masks group ``g``)
     - 0
   * - ``6'h3f``
     - VERSION
     - read only, ``32'h0001_0000``
     - 

Writes to CHAIN_LEN, WARMUP and CAPTURE are refused while ATE_EN is set, so
the test parameters never change under a running stream. A field value out of
range is refused, checked after the unlisted bits are dropped. A write to
VERSION is refused. A write of CTRL with CLEAR set and a write of MASK are
refused while the LBIST manager holds the scan path (section "Ownership with
a run"). Every configuration register carries an even parity bit over its
stored fields, kept for the fault detection unit.

Scan-path ownership
-------------------

The scan path (chains, ring, mask, compactor, MISR and clock controller) has
one owner at a time: none (functional mode), the tester, the LBIST manager or
the memory BIST. Setting CTRL.ATE_EN asks for the path. When the path has no
owner, the core raises ``o_quiesce_req`` and waits for ``i_quiesce_ack``
without a time limit.
With the acknowledge, it stops the CUT clock, raises ``o_scan_en``, waits
RISE_SETTLE cycles and reports the path owned. The first unload after taking
the path carries no captured response. Clearing ATE_EN aborts a frame in
progress without further shifts, lets a launch-capture pair in progress
finish, lowers ``o_scan_en``, waits FALL_SETTLE cycles, returns the CUT clock
to pass-through and drops ``o_quiesce_req``. ``o_chain_si`` is 0 from the first
cycle of the release.

A pair is in progress when the last load shift of a pattern and its CRC
decision both came before the cycle in which ATE_EN clears, and the CRC
matched. Such a pattern gets its capture pulses before the release and is
counted. Any other pattern of the frame is neither captured nor counted, so
the capture count always equals the patterns that got their pulses, and you
resend from the first pattern it does not include.

``o_scan_en`` rises only while ``i_quiesce_ack`` is high. If the acknowledge
falls while the tester owns the path, ``o_scan_en`` falls at once, the path is
released as above and the refused flag is set. A request for the path while
another owner holds it is refused and flagged.

In functional mode ``o_cut_clk`` follows ``i_clk``, ``o_scan_en`` is 0 and
``o_chain_si`` is 0. ``o_cut_rst_n`` is low while the core is in reset and for
16 cycles after it leaves reset (it rises at edge 18, counted as in the reset
section), with the CUT clock running from the second edge of the reset and
``o_scan_en`` low, so a core reset in mid-test never releases the CUT with
scan data in its flops.

A refused ownership request stays refused until it is withdrawn. When several
owners ask in the same cycle, the tester wins, then the memory BIST, then the
LBIST manager, so at key-on the memory BIST runs first. A new request does not
wait for ``i_quiesce_ack`` to fall after the previous release, so an
acknowledge that is tied high cannot deadlock the handshake.

``o_quiesce_req`` and ``o_scan_en`` leave flops that are loaded at every edge
from the next state of the clock controller. The request is high in every
state from the edge that takes a request to the end of the release and low
while the path has no holder, and scan enable can be high only while the path
rises or is owned. The holder and the release flag are cleared in every cycle
in which the path is free. An illegal state code frees the path at once or,
while a holder is named, releases it as a release from the owned state does
(FALL_SETTLE, then the CUT reset for LBIST). A flipped request flop holds its
value only until the next edge of ``i_clk``. While the path has no holder,
after the release of any owner included, the bound is N = 3 cycles, with the
edge that ends the cycle of the flip counted as edge 1:

- ``o_quiesce_req`` is low again from edge 1;
- a run of the LBIST manager or of the memory BIST that waits for the end of
  its release clears STATUS.BUSY at edge 3 at the latest;
- the fault detection sets the alarm at edge 2, because the request never
  differs from the state in a fault-free design (partition OCC_OWNER).

The LBIST manager clears its busy flag and its path request in every idle
cycle in the same way. A flip of the busy flag while no run is in progress
sets STATUS.BUSY until edge 1 only, and a flip of the path request raises
``o_quiesce_req`` for one cycle at most, with ``o_scan_en`` low. The fault
detection sets the alarm at edge 2 in both cases (partition LB_RUN).

The memory BIST run control clears its busy flag and its path request in
every idle cycle too, and its March sequencer returns every illegal state code
to idle at the next edge. For a flip while no memory BIST run is in progress,
with the same edge count, the bound is N = 1 cycle:

- a flipped path request drops ``o_occ_req`` at edge 1 and a flipped busy flag
  clears STATUS.BUSY at edge 1, and the fault detection reports either flip
  with the alarm (partition MB_CTL_RUN);
- a sequencer state flipped to an illegal code is idle again at edge 1, its
  busy flag stays low, and its check error is set at edge 1, which raises the
  alarm.

Memory BIST as owner
~~~~~~~~~~~~~~~~~~~~

The memories are clocked from ``o_cut_clk``, so the memory BIST needs the CUT
clock at the full rate of ``i_clk`` and the functional side quiet. It takes
the path through the same quiesce handshake as the other owners, but the clock
controller never raises ``o_scan_en`` for it and never stops the CUT clock.
From the edge at which ``o_quiesce_req`` rises for the memory BIST to the edge
at which it falls after the release, ``o_cut_clk`` follows ``i_clk`` in every
cycle, ``o_scan_en`` is 0, no shift or capture pulse is issued, ``o_chain_si``
is 0 and ``o_cut_rst_n`` stays high.
A collar test select (``o_mem_test_select``) is high only in the cycle after
one in which ``o_mbist_grant`` and ``i_quiesce_ack`` were both high, because
it leaves the top through a register.

The clock controller (``sc_occ``) has four ports for the memory BIST.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_mbist_req``
     - in
     - request for the path, a level from the memory BIST's ``o_occ_req``
   * - ``o_mbist_grant``
     - out
     - the memory BIST holds the path, the acknowledge was sampled high at
       the edge that started the cycle and the CUT clock passes with scan
       enable low. ``o_owner`` is OWNER_MBIST exactly in these cycles
   * - ``o_mbist_held``
     - out
     - the memory BIST is the holder, from the edge that takes its request
       to the end of its release
   * - ``o_mbist_refused``
     - out
     - the request is refused because the tester or the LBIST manager holds
       the path. It stays high until the request is withdrawn

The sequence below counts edges of ``i_clk`` from the edge that samples the
request with the path free and the CUT out of reset, as edge 1.

.. list-table::
   :header-rows: 1

   * - Edge
     - Event
   * - 1
     - ``o_quiesce_req`` and ``o_mbist_held`` rise
   * - first edge ``a`` at which ``i_quiesce_ack`` is sampled high
     - ``o_mbist_grant`` rises
   * - first edge ``r`` after ``a`` at which the request or the acknowledge
       is sampled low
     - ``o_mbist_grant`` falls, the release cycle starts
   * - ``r + 1``
     - ``o_mbist_held`` and ``o_quiesce_req`` fall, the path is free

The release lasts one cycle, with no FALL_SETTLE wait and no CUT reset,
because scan enable never rose and the CUT was clocked functionally. A
request withdrawn before the acknowledge frees the path at the next edge, as
for the other owners. A lost acknowledge ends the grant as above and sets
the refused flag of STATUS, as it does for the tester. A request that stays
high after the release asks for the path again.

A request of the tester or of the LBIST manager while the memory BIST holds
the path, its quiesce wait and release cycle included, is refused and flagged
as for any other holder, and a run of the LBIST manager ends with cause
REFUSED. A memory BIST request while the tester or the LBIST manager holds
the path, including the LBIST release and its CUT reset, is refused:
``o_mbist_refused`` rises at the next edge and the refused flag of STATUS is
set. A memory BIST request during the CUT reset after a core reset is not
refused; it waits until ``o_cut_rst_n`` has risen.

Channels
--------

The channel port carries one nibble per shift cycle. Nibble bit ``k`` is on
``i_chan[k]``. The receiver samples ``i_chan`` every second rising edge of
``i_clk``, at edges 3, 5, 7 and so on, counted as in the reset section. The
tester therefore holds each nibble for two cycles and changes it after the
even edges. The channels are read only while CTRL.CHAN_EN is set and the tester
owns the path. Otherwise they are ignored. Sampled nibbles wait in a 16-nibble
input FIFO, sized in the section "Buffers" of the CODEWORD frame. An overflow
inside a LINEAR frame, from its first warm-up nibble to its last CRC nibble,
is a load error that finishes the load with zero slices and masks the next
unload, as the section "Error behavior" gives. An overflow inside a CONTROL or
RESUME frame is a load error that leaves the next unload as it was, and a
CODEWORD frame follows the section "Errors in a CODEWORD frame". An overflow
between frames, in resume wait included, sets the overrun flag. The receiver's
state in the cycle after the lost nibble decides, wherever the lost nibble
lies in the stream: inside a frame the overflow is a load error, and between
frames or in resume wait it sets the overrun flag.

Stream format
-------------

The stream is a sequence of nibbles and is the same from the channels and from
CWDATA. Frames are separated by any number of IDLE nibbles, including none.
Header nibbles come from an even-parity code, so one flipped bit never turns
one header into another or into IDLE.

.. list-table::
   :header-rows: 1

   * - Nibble
     - Meaning
   * - ``4'h0``
     - IDLE
   * - ``4'h3``
     - LINEAR, mask mode hold
   * - ``4'h5``
     - LINEAR, mask mode new (from the ring)
   * - ``4'h6``
     - LINEAR, mask mode full
   * - ``4'h9``
     - CODEWORD
   * - ``4'ha``
     - CONTROL
   * - ``4'hc``
     - RESUME
   * - any other
     - frame error

Multi-nibble fields are sent most significant nibble first. A header check
nibble is ``4'h5`` XOR all the field nibbles it protects.

LINEAR frame
~~~~~~~~~~~~

A LINEAR frame is one header nibble, W warm-up nibbles, L load nibbles and 4
CRC nibbles, with W and L from the configuration registers. The ring
generator is cleared to zero at the header. Every warm-up and load nibble
steps the ring with that nibble injected. Every load nibble also shifts the
chains once, with the slice that the phase shifter computes from the ring
state after that step. Load nibble ``j`` (from 0) therefore puts bit ``c`` of
slice ``j`` into chain ``c``, and after L shifts the bit of slice 0 sits L
cells from the scan-in end of every chain of length L.

When the header's mask mode is new, the 16 mask outputs of the phase shifter
(outputs 128 to 143) are latched after the last load step. The CRC nibbles
carry the CRC-16 of the L slices. If the CRC matches, the pattern is captured
and counted, and the header's mask mode is applied to the mask register: hold
leaves it, new loads the latched bits, full sets all 16 bits. If the CRC
mismatches, the capture is suppressed and the mode is not applied.

The header and warm-up of the next frame may arrive while this frame's CRC is
checked and its capture runs, because the ring is free after the last load
step. The chains wait for the capture window to close before the next load
shift. With continuous channels and W = C + 3, where C is the capture window
in shift cycles (FALL_SETTLE, the pulses and RISE_SETTLE), a pattern takes
L + 4 + 1 + W shift cycles.

CONTROL frame
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Nibbles
     - Field
   * - 1
     - header ``4'ha``
   * - 3
     - P, payload length in nibbles, 1 to 4,095
   * - 1
     - check over the three length nibbles
   * - P
     - payload: control codewords and PAD
   * - 4
     - CRC-16 over the payload bits in stream order

Payload bits are taken from each nibble bit 3 first. The codewords are decoded
as they arrive and their effects are staged. When the CRC matches, the frame
commits: the effects take place in payload order, the control commit count is
incremented, and all of it happens after the capture decision of the
preceding LINEAR or CODEWORD pattern and before the first shift of any later
frame. When the CRC mismatches, or the payload holds an illegal or incomplete
codeword, nothing is committed and the frame is a control error. Up to three
bits left at the end of the payload must be zero. A frame can stage up to four
DICT_WRITE codewords among at most eight staged effects, and a fifth
DICT_WRITE or a ninth effect is a control error. PAD stages no effect and
does not count among the eight. The receiver always
takes the frame to its end by its length before it decides, because the
length is protected by the header check. A length of 0 fails the header
check. Data codewords, CRC, a DICT_WRITE to an entry above 11 and unknown
opcodes are illegal in a CONTROL frame. A CONTROL frame may carry
MASK, EXPECT_LO, EXPECT_HI, MISR_RESET, DICT_WRITE and PAD codewords.

CODEWORD frame
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Nibbles
     - Field
   * - 1
     - header ``4'h9``
   * - 1
     - destination and mode: bit 0 destination (0 chains, 1 ring injectors),
       bit 1 reserved 0, bits 3:2 mask mode (0 hold, 1 new, 2 full)
   * - 4
     - P, payload length in nibbles, 1 to 65,535
   * - 1
     - check over the five preceding field nibbles
   * - P
     - payload: codewords

A length of 0, a set reserved bit or mask mode 3 fails the header check. The
payload is decoded as the section "Codewords" gives, and DICT_WRITE codewords
rewrite the dictionary at once: the write takes effect at the next codeword,
which may read the entry it wrote.

The decoded bits are cut into loads of a fixed number of bits, the load size:

.. list-table::
   :header-rows: 1

   * - Destination
     - Load size in bits
     - Use of the decoded bits
   * - chains (bit 0 clear)
     - L x 128
     - 128-bit slices, the first decoded bit of a slice to chain 0. Slice
       ``j`` of a load is shifted as load nibble ``j`` of a LINEAR frame.
   * - ring (bit 0 set)
     - (W + L) x 4
     - nibbles, the first decoded bit to nibble bit 0. The ring is cleared
       before the first nibble of every load, and the nibbles play the W
       warm-up and L load nibbles of a LINEAR frame.

A frame carries any number of loads. The codeword that completes a load must
be followed at once by that load's CRC codeword (control opcode ``4'h6``),
whose 16 bits are the CRC-16 of the load's L slices as the section "CRC-16"
gives. A load is then captured or suppressed exactly as a LINEAR pattern:
the same unload tags, capture window and counting, and a CRC mismatch is a
load error. A frame may end only at a load boundary, after the CRC codeword
of its last load, with at most three zero bits after the last codeword.

A run codeword may cross a load boundary. The decoder then outputs the run up
to the end of the load, holds the rest, decodes the CRC codeword and resumes
the run as the first bits of the next load. A dictionary entry or a literal
that does not fit in the rest of the load is a load error.

Only DICT_WRITE, MASK, CRC and PAD codewords may appear beside the data
codewords. A MASK codeword belongs to the load that its frame is filling when
the MASK is decoded, that is the load whose CRC codeword comes next. When that
load is captured, the last MASK of the load is written to the mask register at
the capture decision, so it masks the unload that carries this load's
response. A MASK of a load that is not captured has no effect. A load without
a MASK applies the header's mask mode at its capture as a LINEAR pattern does:
hold leaves the mask register, full sets all 16 bits, and new loads the 16
mask outputs of the phase shifter after the last load step. With the chains
as destination the ring does not run, so mode new acts as hold.

Rate rule
^^^^^^^^^

The stream of a CODEWORD frame must never produce decoded bits faster than
the destination takes them. You check this with a leaky bucket over the
payload nibbles, counted at one nibble per shift cycle as the channels
deliver them:

.. list-table::
   :header-rows: 1

   * - Destination
     - Drain w per nibble
     - Bucket limit B
     - Pause T after a load
   * - chains
     - 128 bits
     - 256 bits
     - FALL_SETTLE + RISE_SETTLE + 8 nibbles
   * - ring
     - 4 bits
     - 32 bits
     - FALL_SETTLE + RISE_SETTLE + W + 16 nibbles

The bucket starts empty with a pause of T nibbles at the first payload nibble,
which covers the capture of the pattern before the frame. For every payload
nibble in order:

#. The bucket drains by w bits, down to zero, unless a pause is running, in
   which case the pause shortens by one nibble instead.
#. The bucket takes the output of every dictionary and literal codeword that
   ends in this nibble. A run codeword is counted 128 bits at a time, the
   first 128 (or all n, if fewer) in the nibble where it ends and up to 128 in
   each nibble after it, until all n are counted.
#. The fill must not exceed B.
#. If the bits counted so far reach the end of a load in this nibble, a new
   pause of T nibbles starts with the next nibble.

A dictionary or literal codeword must end after the last nibble in which an
earlier run is counted, because the decoder outputs nothing else beside a
held run. The pause after the last load of a frame runs on over the IDLE
nibbles after the frame, so the next header follows the end of the last load
by at least T nibbles.

The compressor meets the rule by inserting PAD codewords inside the payload
and IDLE nibbles between frames. In ring frames no run can exceed B, so longer
runs are split, and in chain frames a run of 2,048 bits needs 12 nibbles of
PAD or control codewords after its own four.

On a stream that meets the rule the receiver and the decoder take every
payload nibble in the cycle it arrives and never backpressure the channels.
The decoder runs at one codeword per cycle. Beside a held run it decodes PAD,
DICT_WRITE and MASK codewords, and a CRC codeword once the run is known to
reach the end of the load, so a long run never holds up the bit window.

Buffers
^^^^^^^

Decoded bits wait in a slice buffer of D slices of 128 bits (ring loads use
the same buffer, four bits per nibble, every load starting in a new slice).
D must hold the bucket limit, three slices for the chains starting later than
the bucket assumes (the decoder output, the slice waiting for its shift and the
chain register), and the two entries that one segment fills when it ends a
ring load across a slice boundary:

    D >= B / 128 + 3 + 2 = 7, rounded up to a power of two, so D = 8.

The channel input FIFO of F nibbles covers the longest time the receiver
waits on a stream that meets the rule. The only such wait in a CODEWORD frame
is at its end, where the receiver takes no header until the decoder has
finished and the last load has been decided, at most B / w + 6 nibbles
(8 for the chains, 14 for the ring):

    F >= B / w + 6 + 2 = 16, so F = 16.

When the FIFO overflows inside a CODEWORD frame the frame ends with a load
error, as for a LINEAR frame. Nothing is stalled and no nibble is lost
silently.

Errors in a CODEWORD frame
^^^^^^^^^^^^^^^^^^^^^^^^^^

Each of the following is a load error: a CRC mismatch, a codeword other than
CRC after the codeword that completes a load, a CRC codeword anywhere else, an
illegal codeword (a DICT_WRITE to an entry above 11 among them) or a control
codeword other than DICT_WRITE, MASK and CRC, a
dictionary entry or literal that overflows the load, a payload that ends
inside a load or before the last CRC codeword (load underflow), an incomplete
codeword at the end of the payload, nonzero bits after the last codeword, a
second CRC codeword before the previous load has been decided (a broken rate
rule), a FIFO overflow, and a TAP reset during a TAP-sourced frame.

A load is decided in the first cycle in which its CRC codeword has been
checked and its last slice is on ``o_chain_si``. An error before that cycle
suppresses the load even after a correct CRC codeword, and the capture count
tells the tester to resend it.

On a load error the capture of the load in progress is suppressed, the load
error is flagged and counted, and the receiver goes to resume wait. The load
in progress is the first load that has not been decided. Its slices go to the
chains one by one as the decoder completes them, and k of its L slices have
gone when the error hits:

.. list-table::
   :header-rows: 1

   * - k
     - Chains
     - Next unload
   * - 0 (an error between two loads, or before the first slice)
     - nothing is shifted
     - left as it was
   * - 1 to L - 1
     - the k slices, then L - k zero slices, so the previous response is
       still unloaded in full
     - fully masked, the MISR holds through it
   * - L
     - the L slices, the capture is suppressed
     - fully masked, the MISR holds through it

The value of k depends on how far the decoder and the chains have got, not on
the stream alone, so a testbench takes it from the shifts it sees. Decoded
slices that have not gone to the chains are dropped. A TAP reset during a
TAP-sourced CODEWORD frame also clears the decoder's bit window, its held run
and the partial slice, and the receiver goes straight to resume wait without
waiting for the rest of the frame.

RESUME frame
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Nibbles
     - Field
   * - 1
     - header ``4'hc``
   * - 4
     - pattern index: the capture count the tester expects, modulo 65,536
   * - 2
     - control count: the control commit count the tester expects, modulo 256
   * - 4
     - CRC-16 over the 24 field bits

The CRC is computed as the section "CRC-16" gives, over the six field nibbles
in stream order with each nibble bit 3 first, and its nibbles carry bits 15:12
first. A RESUME frame is accepted when its CRC holds and both counts equal the
receiver's. Otherwise it is a frame error. For example, the fields of a
RESUME with both counts at zero are six ``4'h0`` nibbles and their CRC is
``16'hcc9c``, so the frame is ``4'hc``, six ``4'h0``, then ``4'hc``, ``4'hc``,
``4'h9``, ``4'hc``. An all-zero or IDLE-like tail after a ``4'hc`` therefore
never forms a valid RESUME.

A dropped payload forms a false RESUME that ends resume wait only if a
``4'hc`` follows two zero nibbles, the 24 field bits equal the current counts
and the CRC holds. For random payload this has a probability of at most
2^-40 at each such position. A payload that happens to carry the current
counts still needs a matching CRC, with a probability of 2^-16.

Codewords
---------

The payload of CONTROL and CODEWORD frames is a bit stream, each nibble bit 3
first, cut into prefix codewords. Fields inside a codeword are also sent most
significant bit first. Data bits of a dictionary entry or a literal are output
in the order they appear in the stream.

.. list-table::
   :header-rows: 1

   * - Prefix
     - Codeword
     - Fields after the prefix
     - Output
   * - ``0iii``
     - dictionary entry ``i`` (0 to 7)
     - none
     - the entry's bits
   * - ``11ii``
     - dictionary entry ``8 + i`` (8 to 11)
     - none
     - the entry's bits
   * - ``1000``
     - literal
     - 5-bit length n - 1, then n data bits (n from 1 to 32)
     - the n data bits
   * - ``1001``
     - run
     - 11-bit length n - 1, then the value bit (n from 1 to 2,048)
     - n copies of the value bit
   * - ``1010``
     - control
     - 4-bit opcode, then its fields
     - none
   * - ``1011``
     - PAD
     - none
     - none

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Fields
     - Effect
   * - ``4'h1``
     - MASK
     - 16 bits
     - sets the mask register
   * - ``4'h2``
     - EXPECT_LO
     - 32 bits
     - loads bits 31:0 of the expected signature
   * - ``4'h3``
     - EXPECT_HI
     - 32 bits
     - loads bits 63:32 of the expected signature and compares
   * - ``4'h4``
     - MISR_RESET
     - none
     - clears the MISR, after the same unload shifts that a compare waits for
   * - ``4'h5``
     - DICT_WRITE
     - 4-bit entry, 5-bit length n - 1, n data bits
     - rewrites one dictionary entry
   * - ``4'h6``
     - CRC
     - 16 bits
     - CRC of the load just completed (CODEWORD frames only)
   * - others
     - 
     - 
     - illegal

The decoder takes one codeword per cycle from a 64-bit window. A run of n
bits occupies the output for ceil(n / 64) cycles, during which only PAD
codewords are decoded beside it (in a CODEWORD frame also DICT_WRITE, MASK and
CRC codewords), so a stream that must never stall puts enough PAD codewords
after a long run, as the rate rule of the CODEWORD frames requires. The
dictionary has 12 entries of 1 to 32 bits. After reset entry ``i`` holds
32 bits, all zero for even ``i`` and all one for odd ``i``. The longest
codeword is 49 bits (DICT_WRITE with 32 data bits) and the shortest 4 bits.

Ring generator and phase shifter
--------------------------------

The ring state ``R`` has 64 bits. One step rotates ``R`` by one place into
``R'``, so bit ``i`` of ``R'`` is bit ``i - 1`` of ``R`` and bit 0 takes bit
63. For every feedback tap, bit ``dst`` of ``R'`` is then XORed with bit
``src`` of ``R``. Finally channel bit ``k`` is XORed into the four ring bits
of its injector mask. The constant table package ``sc_tables_pkg`` holds the
values, which are:

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - feedback taps (src, dst)
     - (43, 10), (27, 17), (53, 25), (57, 29), (25, 36), (35, 48), (43, 60),
       (13, 62)
   * - injected bits of channel ``k``
     - ``16k + 3``, ``16k + 7``, ``16k + 11``, ``16k + 15``
   * - characteristic polynomial
     - ``x^64 + x^53 + x^48 + x^45 + x^40 + x^37 + x^36 + x^30 + x^29 + x^26
       + x^24 + x^23 + x^20 + x^16 + x^12 + x^10 + x^9 + x^8 + 1``
       (``65'h1_0021_2130_6591_1701``), primitive
   * - phase shifter rows ``PS_ROW[0]`` to ``PS_ROW[143]``
     - |   0: ``0020010280182000`` ``00c0000003088040`` ``0901000504008000`` ``0180114002000010``
       |   4: ``1140700000000002`` ``0010004000058003`` ``0820c40840000000`` ``0000011011801010``
       |   8: ``2840010004020040`` ``40040000000c0190`` ``00680000a2004000`` ``0382000440800000``
       |  12: ``4004000060820001`` ``1000008004100046`` ``0200020000804109`` ``0080048004880200``
       |  16: ``0000202424080008`` ``0000c00400101003`` ``2020804020009000`` ``1000004812001008``
       |  20: ``8422000420000800`` ``110100004a000040`` ``2000400800320200`` ``0100009018000280``
       |  24: ``4080001080002104`` ``0011008002001110`` ``8000880a00000810`` ``0200800401044020``
       |  28: ``004ac00100000010`` ``00002040008a0c00`` ``0001000004002894`` ``2002008020200021``
       |  32: ``2100080000885000`` ``1000021001440080`` ``048010000080080c`` ``2000050008400082``
       |  36: ``00040a0080201020`` ``4021140200040000`` ``00101080c4000001`` ``4800200101000210``
       |  40: ``0020000029040600`` ``1a01200010020000`` ``0200018100208200`` ``0880000040200c20``
       |  44: ``9020080100004100`` ``0008100141210000`` ``80001e0400000001`` ``0200008040460008``
       |  48: ``0004840000200340`` ``0080002200040019`` ``0054180000c00000`` ``0440200200220004``
       |  52: ``4016402000001000`` ``00000002000b4021`` ``2130000000002102`` ``4000240010000844``
       |  56: ``0200001080110410`` ``0010000414900080`` ``4000800090008028`` ``80480200000a2000``
       |  60: ``0018100200000a20`` ``0802201002080080`` ``010c002000002048`` ``4410000804010010``
       |  64: ``1408000024008200`` ``0102002800048400`` ``2408249000000000`` ``80028000004c0040``
       |  68: ``000208000000a141`` ``1022030000800200`` ``0400280400048010`` ``800000000118080a``
       |  72: ``0109880080000004`` ``0800088000030404`` ``0004400410022100`` ``2000220012000410``
       |  76: ``0000020000308811`` ``0063000800100008`` ``0210000140000842`` ``0600002041100004``
       |  80: ``001004100040c100`` ``0001003300104000`` ``1050002000000508`` ``0222008008080100``
       |  84: ``0008044480040008`` ``0000039860000000`` ``04080020002c1000`` ``044080000a001020``
       |  88: ``1840000120400001`` ``1080410400410000`` ``106000400c200000`` ``0010040293000000``
       |  92: ``8004004204400004`` ``0000280004021202`` ``6500000000000241`` ``0201040802010004``
       |  96: ``0010400830000041`` ``8000400180820002`` ``6000080106000008`` ``0c90040008002000``
       | 100: ``0a24000001400002`` ``0000800801880104`` ``2000027004002000`` ``0402400000092200``
       | 104: ``0220000080041084`` ``00000040004160c0`` ``0081401028000020`` ``0001110020404004``
       | 108: ``0100120900100020`` ``04000d0084000400`` ``4002310000000120`` ``0000001120a02008``
       | 112: ``05040000c0010080`` ``0000002408004052`` ``0004908008004400`` ``840000010c140000``
       | 116: ``0001010010100601`` ``0240400004100120`` ``8841001000040100`` ``0888080010100010``
       | 120: ``200e014000000400`` ``0020501000008201`` ``0001124011000100`` ``8080000000401700``
       | 124: ``2002000284001010`` ``1000100118088000`` ``008400c500000040`` ``4140041400080000``
       | 128: ``0300c02000400800`` ``0900408001202000`` ``00080000408014c0`` ``2808000021800800``
       | 132: ``0000004201020092`` ``0010010002340020`` ``408000a002500000`` ``2000004440104100``
       | 136: ``1000100800052100`` ``0082000a20006000`` ``0060203010400000`` ``0013200008204000``
       | 140: ``0800084804044000`` ``0280010000081022`` ``8800002022208000`` ``020900e020000000``

The phase shifter has 144 outputs. Output ``o`` is the XOR of the seven ring
bits set in ``PS_ROW[o]`` of the table, where bit ``i`` of the 64-bit row is
ring bit ``i``. The table gives four rows to a line, from the row whose index
starts the line. Outputs 0 to 127 feed chains 0 to 127.
Outputs 128 to 143 are the 16 mask bits of mask mode new, output ``128 + g``
for group ``g``. No two rows share more than two ring bits, and no row is
another row rotated along the ring, so no two outputs repeat each other a few
shifts apart.

Eight feedback taps, four injected bits per channel and seven-input phase
shifter XORs are needed for the encoder target at 3% care bits. With four
taps, one injected bit per channel and three-input XORs, no pattern of a
sample at 3% could be encoded, because the equations of neighbouring slices
become dependent while free variables remain.

In LBIST the ring is loaded with a session seed and stepped with the
injectors at zero.

CRC-16
------

The CRC uses the polynomial ``x^16 + x^12 + x^5 + 1`` (``16'h1021``), an
initial value of ``16'hffff``, no reflection and no final XOR. Bits enter most
significant first in the usual shift form. For a pattern load the bits are the
slices in shift order, and within a slice chain 0 first. For a CONTROL payload
the bits are the payload bits in stream order, and for a RESUME frame the 24
field bits in stream order. The CRC nibbles carry bits 15:12 first.

Unload, mask and compactor
--------------------------

Each load shift also unloads one bit of every chain. Unload bit ``j`` of chain
``c`` is the value of ``i_chain_so[c]`` before load shift ``j``. For a chain
whose length ``len[c]`` (from ``CHAIN_LENGTHS``) is less than L, unload bits
``j >= len[c]`` are forced to zero, because they are bits of the load that has
just passed through the chain.

The mask register holds one bit per group. Group ``g`` is chains ``8g`` to
``8g + 7``. A set bit forces the group's unload bits to zero. The mask used for
an unload is the value of the mask register at its first shift. A mask
write in the cycle of that first shift applies from the next unload. An unload that
carries no captured response (the first unload after taking the path, and the
unload after a suppressed capture) is fully masked whatever the register
holds.

The compactor maps chain ``c`` to the 8-bit column ``CMP_COLUMN[c]``, which is
the ``c``-th value, in increasing order, of the 8-bit numbers with an odd
number of ones. Output ``k`` of a shift is the XOR of the masked unload bits of
the chains whose column has bit ``k`` set. In diagnostic mode (CTRL.DIAG_EN)
``o_resp[0]`` carries output SEL0 and ``o_resp[1]`` output SEL1 of each
unload shift. ``o_resp`` changes at the second rising edge of ``i_clk`` after
the edge at which the CUT shifts, so a tester samples it at the third.
Between two shifts the value on ``o_resp`` is not specified.

MISR and compare
----------------

The MISR state ``M`` has 64 bits and the polynomial
``x^64 + x^4 + x^3 + x + 1``. One MISR step with compactor outputs ``d``
computes ``M'`` as: bit ``i`` of ``M'`` is bit ``i - 1`` of ``M`` (bit 0 takes
0), then bits 0, 1, 3 and 4 are XORed with bit 63 of ``M``, then bit ``8k`` is
XORed with ``d[k]`` for ``k`` from 0 to 7.

The MISR steps once for every unload shift that carries a captured response,
and holds through every unload shift that does not. The one exception is the
last shift pulse of an aborted LBIST run (section "Aborts"). It is cleared at
core reset, by CTRL.CLEAR and by MISR_RESET.

EXPECT_HI compares the MISR with the expected signature after every unload
shift issued before the CONTROL frame's header has entered the MISR. A
mismatch sets the sticky fail flag and increments the mismatch count. The
first mismatch also records the first failing index, which is the number of
captured responses that had been compacted into the MISR at that compare,
counted since reset or CTRL.CLEAR (MISR_RESET does not restart the count).
A compare sees the signature held in its cycle, and a MISR step on the same
edge counts after it.
The response of the most recently captured pattern is still in the chains at
that point and enters the MISR during the next load, so the stream ends a
test with one more LINEAR pattern, whose capture is not compared, before the
final compare.

Capture window
--------------

After the last load shift of a pattern ``o_scan_en`` falls at once, whatever
the CRC. After FALL_SETTLE cycles and the CRC decision, a captured pattern
gets one CUT clock pulse (CAPTURE.DOUBLE clear) or two pulses on consecutive
cycles (DOUBLE set). A suppressed pattern gets none. The capture count goes up
at the rising edge of ``o_cut_clk`` that gives the last pulse. ``o_scan_en``
then rises and the next load shift comes no earlier than RISE_SETTLE cycles
later.
Shift pulses are at least two cycles apart. A launch-capture pair is never
split.

APB4 completer
--------------

The APB4 completer decodes each transfer in its setup phase, has the
register page check it there, and hands the registered request with that
verdict to the page. At the edge that ends the setup phase (``i_psel`` high,
``i_penable`` low) it takes ``i_paddr``, ``i_pwrite``, ``i_pstrb``,
``i_pwdata``, the page that ``i_paddr`` selects and the page's verdict. The
page executes the request in the first access cycle, in which ``i_penable``
only qualifies it. The access phase must keep the address, the controls and
the write data of the setup phase, as APB4 requires. ``i_pprot`` is ignored.

.. list-table::
   :header-rows: 1

   * - Bits of ``i_paddr``
     - Field
   * - 11:8
     - page
   * - 7:2
     - word in the page
   * - 1:0
     - must be zero

.. list-table::
   :header-rows: 1

   * - Page
     - Register file
   * - 0
     - LBIST register file (section "Register file")
   * - 1
     - memory BIST register file (byte addresses ``12'h100`` to
       ``12'h1ff``, section "Memory BIST")
   * - 2 to 15
     - none

``o_pready``, ``o_prdata`` and ``o_pslverr`` leave flops, so no port path
passes a page's read multiplexer. A read takes the value that the register
holds in the first cycle of the access phase into the completer's read
register, with ``o_pready`` low, and ends in the second access cycle. A write
takes effect at the edge that ends the first access cycle and ends in that
cycle. The number of wait states therefore depends only on the direction of
the transfer and on the core reset, never on the page, the word or the
register state:

.. list-table::
   :header-rows: 1

   * - Transfer
     - Page 0 (LBIST)
     - Page 1 (memory BIST)
     - Pages 2 to 15, or ``i_paddr[1:0]`` not zero
   * - read, core out of reset in the first access cycle
     - 1 wait state
     - 1 wait state
     - 1 wait state, refused
   * - write, core out of reset in the first access cycle
     - none
     - none
     - none, refused
   * - any transfer with the core in reset in its first access cycle
     - none, refused
     - none, refused
     - none, refused
   * - any transfer with the core entering reset in its second access cycle
     - none further, refused in that cycle
     - none further, refused in that cycle
     - none further, refused in that cycle

A page executes a transfer exactly once, in its first access cycle, and
does nothing for it in the second access cycle of a read. ``o_prdata`` and
``o_pslverr`` are valid in the cycle in which ``o_pready`` is high, and
``o_prdata`` is zero for a write or a refused transfer.
``o_pready`` is high in every cycle outside the first access cycle of a read,
and a new setup phase may follow in the cycle after ``o_pready`` was high.

The verdict is taken in the setup phase against the rules of the page
(sections "Register file" and "Memory BIST"). Where a rule depends on a run
in progress, the page checks it against the run state that the access phase
will have: STATUS.BUSY in the setup-phase cycle, or a start event in that
cycle (a START pulse on its way to the run control or a rising edge of
``i_lbist_start`` or ``i_mbist_start``), counts as busy. A guarded write
whose setup phase meets a start event is therefore refused although the run
begins only at the edge that starts its access phase, and a guarded write is
never executed while a run is in progress. A guarded write whose setup phase
sees BUSY is refused even when the run ends at that edge. A transfer to a
page without a register file, or with ``i_paddr[1:0]`` not zero, is refused
and has no effect.

While the core is in reset, every transfer ends at once with ``o_pready``
and ``o_pslverr`` high, is refused and has no effect. This holds from the
cycle in which ``i_rst_n`` falls, also when the reset falls between the
setup phase and the access phase of a transfer, or in the wait state of a
read. The completer takes the setup phase in every cycle, in reset too, and
the page checks it against the register state of that cycle, which is the
reset state. A transfer whose first access cycle is the first cycle after a
core reset (the cycle after edge 1 in section "Clocks and resets") is
therefore an ordinary transfer with the wait states of the table above.

LBIST manager
-------------

The LBIST manager runs logic BIST sessions on the CUT in the car, without a
tester. It holds four session descriptors, a table of expected checkpoint
signatures and the results, in a register file that software reaches through
APB4 and a tester through the LBIST instruction of the TAP. A run is started by
CTRL.START or by a rising edge of ``i_lbist_start`` and executes every enabled
session in the order 0 to 3 under one ownership of the scan path. The edge
detector of ``i_lbist_start`` leaves reset as if the input had been high, so an
input held high through a core reset starts no run.

Session
~~~~~~~

A run takes the scan path as the ownership section describes, with the LBIST
manager as the owner: it raises ``o_quiesce_req``, waits for
``i_quiesce_ack`` within the quiesce timeout (see "Aborts"), raises
``o_scan_en`` and waits RISE_SETTLE cycles. Each enabled session ``s`` with
seed ``S``, ``N`` patterns (PATTERNS + 1), chain length ``L`` and group mask
``G`` then runs as follows.

1. The ring is loaded with ``S`` and the MISR is cleared, and ``G`` is written
   to the mask register. Nothing else of the tester's state changes, but the
   MISR and the mask register keep the session's values afterwards.
2. Patterns 0 to ``N - 1`` are loaded with ``L`` shifts each and captured. The
   load data come from the ring, which runs without injection for the whole
   session: with ``R_0 = S`` and ``R_{j+1}`` one ring step of ``R_j`` with
   zero channel bits, shift ``j`` of the session (counted from 0 over every
   load, the flush included) puts phase-shifter output ``c`` of ``R_j`` on
   ``o_chain_si[c]``. Pattern ``p`` is loaded by shifts ``pL`` to
   ``pL + L - 1``.
3. Each capture is one CUT pulse (MODE.DOUBLE clear) or a launch-on-capture
   double pulse (MODE.DOUBLE set), with the settle windows of TIMING. Every
   pattern is captured.
4. The response of pattern ``p`` is unloaded during the load of pattern
   ``p + 1``, through the mask, the compactor and the MISR exactly as in
   section "Unload, mask and compactor". The unload during the load of pattern
   0 carries no response and is fully masked, and the MISR holds through it.
   After the last capture a flush load of ``L`` shifts unloads the response of
   pattern ``N - 1``.
5. When the flush unload has entered the MISR, the signature is compared with
   EXPECT. A match gives PASS. A mismatch gives FAIL with cause MISMATCH at once.
6. After a FAIL the diagnosis re-run follows when CTRL.DIAG_EN is set and
   TABLE_TAG is valid and names session ``s``. Otherwise the result keeps
   DIAG = NONE.

Shifts run at one per two cycles. From the first shift pulse of one pattern to
the first shift pulse of the next, at most ``2L + F + R + 8`` cycles pass,
where ``F`` and ``R`` are the fall and rise settle cycles of TIMING.

When the last enabled session has ended, or a run is aborted, the manager
releases the path. ``o_scan_en`` falls after any launch-capture pair in
progress and settles for FALL_SETTLE cycles. If ``o_scan_en`` rose during the
run, the controlled reset sequence follows. ``o_cut_rst_n`` falls at the edge
that ends the FALL_SETTLE wait, so the first CUT clock edge that samples it low
comes no earlier than FALL_SETTLE cycles after ``o_scan_en`` fell, as for a
capture pulse. It is held low for TIMING.RESET_CYCLES cycles with ``o_cut_clk``
running and ``o_scan_en`` low, then released. Only then is ``o_quiesce_req``
dropped, ``o_cut_clk`` returned to pass-through and the run reported done
(IRQ.DONE set, STATUS.BUSY clear). If ``o_scan_en`` never rose in the run (a
quiesce timeout, or a wake request or stop before the acknowledge), the CUT was
not touched, so only ``o_quiesce_req`` is dropped and ``o_cut_rst_n`` stays
high.

The clock controller times the reset sequence, and the CUT reset after a core
reset, with two separate counters, and ``o_cut_rst_n`` rises only when both
have reached the end. The manager reports the run done when the clock
controller has returned to idle or has given the path to the tester, or, after
a refused or never raised request, when the clock controller shows that it
does not hold the path for the run. A tester that takes the path right after
the run's release therefore never delays the end of the run. The holder codes
of the tester and the LBIST manager differ in two bits.
One flipped flop therefore can neither release the CUT early nor report a run
done before its reset sequence has ended. Where the two counters disagree,
the CUT stays in reset until the later one ends.

Checkpoints and diagnosis
~~~~~~~~~~~~~~~~~~~~~~~~~

A session of ``N`` patterns has ``W = ceil(N / 256)`` windows. Window ``w``
below ``W - 1`` ends at checkpoint ``w``, the MISR signature right after the
response of pattern ``256w + 255`` has entered it. The MISR is not cleared
between windows, so a checkpoint is the running signature. The last window
``W - 1`` ends at the final signature after the flush. The MISR records every
checkpoint of a session in CHECKPOINT, in the first run and in the re-run.

The checkpoint table holds 256 entries of 64 bits in a single-port RAM.
Entry ``w`` is the expected checkpoint ``w`` of the session named in
TABLE_TAG. Only entries 0 to ``W - 2`` are used, because the last window is
compared with EXPECT.

The re-run starts the session again from its seed, in the same ownership,
with the first unload masked. At each checkpoint ``w < W - 1`` the signature
is compared with table entry ``w``, and at the end the final signature with
EXPECT. The first mismatch stops the re-run once its compare is decided,
after any launch-capture pair in progress, and gives DIAG = FOUND and WINDOW =
``w``. With short settle windows the first shift of the next load can come
before the stop. A re-run that
reaches its end without a mismatch gives DIAG = NOT_REPRODUCED. A re-run that
is aborted gives DIAG = UNKNOWN. In every case RESULT stays FAIL and CAUSE
stays MISMATCH, so nothing after the first mismatch can clear a FAIL. The run
then goes on with the next enabled session.

Aborts
~~~~~~

.. list-table::
   :header-rows: 1

   * - Event during a run
     - Cause
     - Result of the current session
   * - ``i_wake_req`` high
     - WAKE
     - ABORTED
   * - session cycle count reaches WATCHDOG
     - WATCHDOG
     - ABORTED
   * - the wait for the load side to drain before a session or the release
       reaches 255 cycles
     - WATCHDOG
     - ABORTED
   * - no ``i_quiesce_ack`` within the quiesce timeout
     - QUIESCE
     - ABORTED
   * - ``i_quiesce_ack`` falls while the run holds the path
     - QUIESCE
     - ABORTED
   * - CTRL.STOP written
     - STOP
     - ABORTED
   * - fault detection alarm
     - ALARM
     - FAIL
   * - the tester owns the path, so the request is refused
     - REFUSED
     - ABORTED

The quiesce timeout counts rising edges of ``i_clk`` from the first edge at
which ``o_quiesce_req`` is high for the run, as edge 1. If ``i_quiesce_ack``
has not been sampled high at any of edges 1 to QUIESCE_TIMEOUT, the run is
aborted with cause QUIESCE, so an acknowledge at edge QUIESCE_TIMEOUT is in
time. The manager withdraws its request at that edge and ``o_quiesce_req``
falls at edge QUIESCE_TIMEOUT + 1, before the clock controller can take a later
acknowledge. ``o_scan_en`` therefore never rises after a timeout. Should it
rise all the same, the controlled reset sequence follows, because that
sequence depends only on whether ``o_scan_en`` rose. After a core reset,
``o_quiesce_req`` rises only when the CUT reset has ended, and the count
starts with it. While the tester holds the path, ``o_quiesce_req`` is the
tester's and no edge is counted. A run asks for the path from the second cycle
of STATUS.BUSY on. If the tester's request reaches the clock controller one
cycle earlier or in the same cycle, the run is refused with cause REFUSED,
whatever QUIESCE_TIMEOUT is. A tester request one cycle later is refused
instead, and the run goes on.

A wake request, a stop or the alarm before ``o_scan_en`` has risen leaves the
CUT untouched. Such an abort is taken at the edge that samples it, which for
CTRL.STOP is the edge after the one that ends the write's access phase. With
the edges of ``o_quiesce_req`` numbered as for the quiesce timeout:

- An abort taken at edge ``n`` drops ``o_quiesce_req`` at edge ``n``, whatever
  ``i_quiesce_ack`` is at that edge, and ``o_scan_en`` does not rise. An abort
  and the first acknowledge sampled at the same edge therefore give the
  abort.
- After an abort taken before edge 1, ``o_quiesce_req`` either stays low or is
  high for the run only in the cycle before edge 1.
- An acknowledge first sampled at edge ``a`` raises ``o_scan_en`` at edge
  ``a`` unless an abort was taken at edge ``a`` or earlier. An abort taken
  after edge ``a`` finds ``o_scan_en`` high, so the path is released with the
  controlled reset sequence.

In every case the run ends with the abort's cause. ``o_cut_rst_n`` stays high
when ``o_scan_en`` never rose.

Once raised, the run's request for the path stays up for at least four
cycles (request cycles 0 to 3, cycle 0 being the second cycle of
STATUS.BUSY), unless the clock controller takes it for the run earlier. An
abort taken in request cycles 0 to 2 therefore withdraws the request at the
end of cycle 3 when the clock controller has not taken it by then. This keeps
the refusal of a tie independent of an abort: when the tester's request
reaches the clock controller in the same cycle as the run's request, the
run's request is refused and sets the refused flag of STATUS, also when a
wake request, a stop or the alarm aborts the run in that cycle, and the run
ends with the abort's cause. The clock controller can still take the request
during the wait, for example when the CUT reset after a core reset ends in
it. It then holds ``o_quiesce_req`` for the run in one cycle only, as stated
above, and a tester request that reaches it in that cycle is refused.

The acknowledge must stay high while the run holds the path. If it falls during
the RISE_SETTLE wait or in mid-run, the clock controller releases the path (in
mid-run it stops reporting the path ready) and the run is aborted with cause
QUIESCE. ``o_scan_en`` has risen in both cases, so the controlled reset
sequence follows.

The watchdog counts ``i_clk`` cycles from the start of each session and
restarts at the re-run. An abort stops the run after any launch-capture pair in
progress, so a wake request between launch and capture lets the pair complete.
An abort taken in mid-load issues no further shift pulse. A shift pulse that
the clock controller issued before the abort was taken still reaches the CUT
at the next edge, but its unload is not compacted, so SIGNATURE holds every
unload shift of the run but that one.
The unloads of earlier shifts still enter the MISR after the abort. When one
of them ends a window, its checkpoint is taken as in a run without an abort, so
CHECKPOINT holds it and PROGRESS.WINDOW counts it. This also holds in the
re-run.
Every enabled session that has not ended gets the same result and cause. A
session whose RESULT is already FAIL keeps FAIL and CAUSE MISMATCH and gets
DIAG = UNKNOWN. Then the path is released as above, with the controlled reset
sequence only if ``o_scan_en`` rose. A run started while the alarm is set
does not request the path and reports every enabled session as FAIL with cause
ALARM. A run with no enabled session ends at once with IRQ.DONE set.

Before each session, and before the release at the end of the run, the
manager waits until the last capture and unload of the previous session have
drained. In a fault-free run that wait ends within one capture window and a
few shifts. It is limited to 255 cycles, so that a corrupted capture or load
flag cannot hold the run. In the 256th cycle of the wait the run is aborted
with cause WATCHDOG, as by the watchdog, whatever the WATCHDOG register
holds. A session that has already ended keeps its result, so a limit
reached after the last session ends the run without changing any RESULT.

Register file
~~~~~~~~~~~~~

The register file has 64 words of 32 bits. It is page 0 of the APB4
completer, so APB4 reaches word ``a`` at byte address ``4a``, and the LBIST
instruction reaches it at register address ``a``.

An APB transfer to the page takes the wait states of section "APB4
completer": one for every read, TABLE_DATA_LO and TABLE_DATA_HI included,
and none for a write.

An access is refused (``o_pslverr`` high on APB, the error bit on the TAP) and
has no effect when:

- the word is not listed below, or an APB transfer is refused by the
  completer (section "APB4 completer");
- it writes a read-only register, or an APB write has ``i_pstrb`` other than
  ``4'hf``;
- it writes a session descriptor, TIMING, QUIESCE_TIMEOUT, WATCHDOG,
  TABLE_TAG, TABLE_INDEX, TABLE_DATA_LO or TABLE_DATA_HI while STATUS.BUSY is
  set, or writes CTRL with START or CLEAR set while BUSY is set (an APB
  write is checked in its setup phase, where a start event also counts as
  busy, section "APB4 completer");
- it writes CTRL with START set in the cycle after an accepted START, while
  that START's pulse is on its way to the sequencer (for APB, a TAP START
  executed in the setup phase of the write);
- a field value is out of range;
- the core is in reset (APB only; the TAP reports the core as not ready).

The register file executes one access per cycle. An APB transfer reaches it
only in its first access cycle, which executes the APB access with the
verdict of its setup phase. The second access cycle of a read executes no
APB access, because the completer answers from its own read register. A TAP
access is executed in the cycle in which it arrives unless that cycle is the
first access cycle of a transfer to page 0. It then waits one cycle. A
transfer that the completer refuses for its page or alignment does not hold
the TAP access. For an APB transfer and a TAP access that reach the same
register, the order depends on the cycle in which the TAP access arrives:

.. list-table::
   :header-rows: 1

   * - TAP access arrives in
     - Order
     - Outcome on the same register
   * - the setup phase
     - TAP access, then the APB access in the first access cycle
     - An APB read returns the value that the TAP write left, and an APB
       write overwrites it. A TAP write of TABLE_INDEX or TABLE_DATA_HI
       changes the entry that a TABLE_DATA read of this transfer returns.
   * - the first access cycle
     - APB access, then the TAP access in the next cycle
     - A TAP read returns the value that the APB write left, and a TAP write
       overwrites it. The TAP access waits one cycle.
   * - the second access cycle of a read
     - APB access, then the TAP access in the same cycle
     - The read returns the value of its first access cycle. A TAP write of
       TABLE_INDEX or TABLE_DATA_HI does not change the entry that the read
       returns.

The entry that a TABLE_DATA read returns is the one that TABLE_INDEX names
in the first access cycle, taken from the checkpoint table RAM without an
extra wait state, because the register file reads the entry that TABLE_INDEX
names ahead of any read. A write whose first access cycle is the cycle of a
start (a START pulse or a rising edge of ``i_lbist_start``) is accepted and
used by the run.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Fields
     - Reset
   * - ``6'h00``
     - CTRL
     - 0 START: write 1 starts a run, reads 0.
       1 STOP: write 1 aborts a run with cause STOP, reads 0.
       2 IRQ_EN: ``o_irq`` follows IRQ.DONE.
       3 DIAG_EN: a FAIL is followed by the diagnosis re-run.
       4 CLEAR: write 1 sets every RESULT to its reset value and clears
       STATUS.DONE, reads 0
     - 0
   * - ``6'h01``
     - STATUS
     - read only. 0 BUSY: a run is in progress.
       1 DONE: the last run has ended (cleared by a start and by CLEAR).
       2 FAIL: a session of the last run has RESULT FAIL, or the alarm is
       set. 3 ABORTED: a session of the last run was aborted.
       4 ALARM: the fault detection alarm is set.
       5 RERUN: the diagnosis re-run is in progress.
       7:6 SESSION: the session running, or the last one run.
       12:8 STATE: the sequencer state (``sc_lbist_pkg``)
     - 0
   * - ``6'h02``
     - IRQ
     - 0 DONE: set when a run ends, write 1 to clear
     - 0
   * - ``6'h03``
     - TIMING
     - 3:0 FALL_SETTLE, 7:4 RISE_SETTLE, each 1 to 15;
       15:8 RESET_CYCLES, 1 to 255
     - 4, 4, 16
   * - ``6'h04``
     - QUIESCE_TIMEOUT
     - 15:0 cycles, 1 to 65,535
     - 1,024
   * - ``6'h05``
     - WATCHDOG
     - 31:0 cycles per session, at least 1
     - ``32'hffff_ffff``
   * - ``6'h06``
     - TABLE_TAG
     - 1:0 SESSION the table belongs to, 8 VALID
     - 0
   * - ``6'h07``
     - TABLE_INDEX
     - 7:0 the table entry that TABLE_DATA reaches
     - 0
   * - ``6'h08``
     - TABLE_DATA_LO
     - write: stages bits 31:0 of an entry; read: bits 31:0 of entry
       TABLE_INDEX
     - 
   * - ``6'h09``
     - TABLE_DATA_HI
     - write: stores bits 63:32 with the staged low word in entry
       TABLE_INDEX, then TABLE_INDEX increments by 1 (modulo 256);
       read: bits 63:32 of entry TABLE_INDEX
     - 
   * - ``6'h0a``, ``6'h0b``
     - CHECKPOINT_LO, _HI
     - read only, the last checkpoint signature
     - 0
   * - ``6'h0c``, ``6'h0d``
     - SIGNATURE_LO, _HI
     - read only, the MISR signature
     - 0
   * - ``6'h0e``
     - PROGRESS
     - read only. 15:0 PATTERNS: captures completed in the current run of the
       session (modulo 65,536). 23:16 WINDOW: checkpoints taken in it
     - 0
   * - ``6'h0f``
     - VERSION
     - read only, ``32'h0001_0000``
     - 
   * - ``6'h10 + 8s``
     - SEED_LO of session ``s``
     - 31:0 seed bits 31:0
     - 1
   * - ``6'h11 + 8s``
     - SEED_HI
     - 31:0 seed bits 63:32
     - 0
   * - ``6'h12 + 8s``
     - PATTERNS
     - 15:0 ``N - 1``, so 1 to 65,536 patterns
     - 0
   * - ``6'h13 + 8s``
     - MODE
     - 10:0 L, 1 to 1,200; 16 DOUBLE; 31 ENABLE
     - L 1,200, 0, 0
   * - ``6'h14 + 8s``
     - MASK
     - 15:0 group mask ``G``
     - 0
   * - ``6'h15 + 8s``, ``6'h16 + 8s``
     - EXPECT_LO, _HI
     - expected final signature, bits 31:0 and 63:32
     - 0
   * - ``6'h17 + 8s``
     - RESULT
     - read only. 3:0 RESULT, 6:4 CAUSE, 9:8 DIAG, 23:16 WINDOW
     - 0

Bits not listed read as 0 and ignore writes. A range check applies after the
unlisted bits are dropped. The table entries have no reset value. The staged
low word of TABLE_DATA resets to 0, so a TABLE_DATA_HI write with no
TABLE_DATA_LO write since the reset stores 0 in bits 31:0. A read of TABLE_DATA
returns the entry that TABLE_INDEX names at any time, also during a run and in
the first cycle after a core reset. A run does not change the table or
TABLE_INDEX.

The result codes keep a Hamming distance of two, so one flipped bit never
turns one legal value into another:

.. list-table::
   :header-rows: 1

   * - Field
     - Values
   * - RESULT
     - NONE ``4'b0000``, RUNNING ``4'b0011``, PASS ``4'b0101``,
       ABORTED ``4'b0110``, FAIL ``4'b1001``
   * - CAUSE
     - NONE 0, MISMATCH 1, WAKE 2, WATCHDOG 3, QUIESCE 4, ALARM 5, STOP 6,
       REFUSED 7
   * - DIAG
     - NONE 0, FOUND 1, NOT_REPRODUCED 2, UNKNOWN 3

A start sets the RESULT of every session to NONE, then each enabled session to
RUNNING when it begins and to its result when it ends. RESULT.WINDOW is 0
unless DIAG is FOUND. While the fault detection alarm is set, every RESULT
reads as FAIL with cause ALARM and with DIAG and WINDOW as stored, and
STATUS.FAIL and STATUS.ALARM are set, so no register shows a pass.

Events that meet in one cycle act in a fixed order. A start or CLEAR sets every
RESULT to NONE before a report of the same cycle is written, so the report is
kept. The end of a run acts last. It sets IRQ.DONE even when an IRQ write
clears DONE in the same cycle, and it sets STATUS.DONE even when a start or
CLEAR in the same cycle clears it. Every RESULT is still set to NONE in that
case.

PROGRESS follows the session running. PROGRESS.PATTERNS counts its captures
and restarts from 0 at the start of each session and at the start of the
re-run. A capture is counted at the rising edge of ``o_cut_clk`` that gives
its last pulse, so one that an abort lets finish is counted even when the
release cuts its rise settle short. PROGRESS.WINDOW counts the checkpoints
taken in the current run of the session, so it stops at ``W - 1``. Both keep
their values after the run.

``o_fault`` is high while the alarm is set or while a session of the last run
has RESULT FAIL. CLEAR and the next start clear the second part. ``o_irq`` is
IRQ.DONE and CTRL.IRQ_EN. Every stored field of CTRL, TIMING,
QUIESCE_TIMEOUT, WATCHDOG, TABLE_TAG and the session descriptors carries an
even parity bit per register, checked every cycle by the fault detection
unit. The checkpoint table carries no parity: a corrupted entry can only move
the reported window, because PASS and FAIL come from EXPECT.

Ownership with a run
~~~~~~~~~~~~~~~~~~~~

The LBIST manager holds the scan path from the edge at which it raises
``o_quiesce_req`` for a run to the edge at which ``o_quiesce_req`` falls after
the run's release. While it holds the path, no tester command changes the
MISR, the ring, the mask register or the chains. The table lists every tester
command that can reach them, and what it does during the hold. A refused
command sets the refused flag of STATUS (bit 10), which stays set until a
CTRL.CLEAR that is accepted or a core reset.

.. list-table::
   :header-rows: 1

   * - Command
     - Reaches
     - During the hold
   * - CONFIG write of CTRL with CLEAR set
     - MISR, first failing index, counters and sticky flags
     - refused: the error bit of the access is set, no field of CTRL is
       written and the refused flag is set
   * - CONFIG write of MASK
     - mask register
     - refused, as above
   * - CONFIG write of CTRL with CLEAR clear
     - ATE_EN, a request for the path
     - accepted. The request is refused by the clock controller, which sets
       the refused flag
   * - CONFIG write of CHAIN_LEN, WARMUP, CAPTURE or DIAG
     - the tester's frame and capture settings, the routing to ``o_resp``
     - accepted. The run uses its own L, TIMING and MODE, so the write has no
       effect on it
   * - LINEAR, CODEWORD, CONTROL or RESUME frame through CWDATA
     - ring, chains, mask, MISR and compare
     - every nibble is dropped at the TAP and sets the overrun bit of the
       CWDATA capture. Nothing reaches the core, so STATUS is unchanged
   * - the same frames on the channels
     - as above
     - the channels are not read. With CTRL.CHAN_EN set, any cycle of the
       hold with a nibble other than IDLE on ``i_chan`` sets the refused
       flag
   * - MASK, EXPECT_HI or MISR_RESET of a CONTROL frame that committed
       before the tester released the path
     - mask, compare, MISR
     - the effects are applied in payload order during the release. An
       effect that has not taken place when the hold starts is dropped and
       sets the refused flag. The frame still counts in the control commit
       count, and its DICT_WRITE effects are applied

The refusal of a CONFIG write is decided in the core cycle in which the write
is executed. A write executed in the last cycle of the hold, the cycle that
ends with the edge at which ``o_quiesce_req`` falls, is refused. A write
executed in the next cycle is accepted. An accepted write acts one edge
later. A CTRL.CLEAR executed in the cycle before the hold therefore clears the
MISR one edge after ``o_quiesce_req`` rises, before the run clears it for its
first session, so the session's signature is not affected. A MASK write
executed in that cycle is accepted but lost, because the hold has started when
it would act. Unless the run ends before its first session, that session
replaces the mask with its group mask anyway.

A run started while the tester holds the path ends at once with cause
REFUSED.

A core reset in a run resets the manager with the rest of the core: results,
descriptors and table tag return to their reset values, and the CUT returns to
functional mode through the CUT reset of the ownership section. A TAP reset
in a run has no effect on the run. It drops a TAP access in flight, as for
CONFIG.

Memory BIST
-----------

The memory BIST tests, analyzes and repairs the four SRAMs of the radar back
end. Its units, registers, TDR, run and results are described in the memory
BIST chapter. This section gives what the top adds: the collar and fuse
ports, the register page, the ownership of the scan path and the fault line.

The memories sit outside the block, each behind a collar
(``sc_mbist_collar``) that you place at the memory and clock from
``o_cut_clk``, as the memory is. The collar ports of the top are registered
in the top. A test request that the sequencer issues in cycle ``k`` is on
``o_mem_test_req`` and ``o_mem_test_select`` in cycle ``k + 1``, and the read
data that the collar returns on ``i_mem_test_rdata`` in cycle ``k + 4`` reach
the comparator in cycle ``k + 5`` (``READ_LATENCY`` in ``sc_mbist_pkg``). The
select and the enable and write bits of the request are reset by the core
reset. The address, the write data and the read data registers have no
reset. ``o_mem_repair`` carries the repair words as the memory BIST holds
them. They change only after a power-on reset, at the fuse record load, and
while the memory BIST holds the path.

The fuse port is synchronous to ``i_clk``. After the power-on reset the
memory BIST raises ``o_fuse_req`` with ``o_fuse_addr`` and holds both until
the box raises ``i_fuse_valid`` for one cycle with the word on
``i_fuse_rdata``. It then moves to the next address or ends the read. The
box may take any number of cycles per word. A run waits for the end of the
fuse read, so a box that never answers keeps every run waiting until the
quiesce timeout.

A run starts with CTRL.START or a rising edge of ``i_mbist_start``. It takes
the scan path as a third owner (section "Scan-path ownership") and shares
``o_quiesce_req``, ``i_quiesce_ack`` and ``i_wake_req`` with the other
owners. A wake request and the fault detection alarm abort it.

The register file is page 1 of the APB4 completer, so APB4 reaches word
``a`` at byte address ``12'h100 + 4a``. A transfer to the page takes the
wait states of section "APB4 completer", one for a read and none for a write,
and a write is checked in its setup phase, where a start event, or a START
that the TDR writes in that cycle, counts as a run in progress. The register-access TDR reaches the same words through the
instrument network. A TDR access that arrives in the first access cycle of an
APB transfer to the page runs in the next cycle.

``o_fault`` is also high while a memory reports FAIL or ABORTED WITH FAILS
and after a CRC error of the fuse record, and ``o_irq`` is also high while
the memory BIST's IRQ.DONE and CTRL.IRQ_EN are set. include/sc_regs.h gives
the words, fields and codes of the page and of the TDR.

Fault detection
---------------

The fault detection unit watches the control flops of the core, those of the
memory BIST included: the state machines, the control bits of the counters,
and the mode, ownership and handshake flags. These flops are grouped into
partitions of at most 16 flops. Every partition is clocked by ``i_clk`` and
lies in one reset domain. MB_FUSE_READ, the fuse read sequence of the memory
BIST, is reset by the power-on reset ``i_por_n`` alone, and every other
partition by the core reset. In every cycle the value of each partition is
compared with the list of values that its unit can reach. The lists form the
constant table package ``sc_fdm_table_pkg``. The unit also watches the parity
of the configuration registers, of the 12 dictionary entries, of the mask
register and of the 33 parity-protected registers of the LBIST register file
(CTRL, TIMING, QUIESCE_TIMEOUT, WATCHDOG, TABLE_TAG and the seven stored words
of each session descriptor), and the parity of the SIB update cells of the
instrument network. Of the memory BIST it watches the 26 check bits of
``o_parity_error`` of ``sc_mbist`` (``MB_CHECK_BITS`` in
``sc_mbist_regs_pkg``).

.. list-table::
   :header-rows: 1

   * - Bits
     - Check
   * - 0
     - Parity of IRQ_EN of CTRL
   * - 1 to 5
     - Parity of CONFIG, RETENTION, WATCHDOG, QUIESCE_TIMEOUT and USER_COUNT
   * - 6 to 13
     - Parity of the eight USER_ELEMENT words
   * - 14 to 17
     - Parity of the four held REPAIR_LO halves
   * - 18
     - Parity of the repair words of the four memories
   * - 19
     - Parity of each staged repair word together with its pending flag
   * - 20
     - The stage pulse of the register file against its second copy, which
       holds the complement
   * - 21
     - Parity of the initial repair that the analyzer holds for the memory
       under analysis, taken when the analyzer moves to the memory
   * - 22
     - Parity of the verify selection, taken when it is written
   * - 23
     - The sequencer's check error: parity of its flop groups, and range and
       consistency checks of its indices, addresses and flags (*Memory BIST
       units*, section "Sequencer checks")
   * - 24
     - Parity of the result register of each memory, taken when the register
       is written
   * - 25
     - The analysis check: a fail word or memory-end marker of another memory
       than the one under analysis, the end of run 1 with a memory still under
       analysis, or a parity mismatch of the analyzer's control flops
       (*Memory BIST units*, section "Shared analyzer")

Every parity bit is written only together with the flops it covers, so a flip
of a covered flop keeps disagreeing with it until the next write. The unit
also counts the CUT clock pulses of every capture window, as the section
"Capture pulse check" describes.

An unlisted value, a parity error or a wrong capture pulse count sets the
alarm. The alarm is set at the second rising edge of ``i_clk`` after the edge
that loads the unlisted value or the corrupted register, and at the third edge
for a dictionary entry, a repair word and the memory BIST analysis check,
whose checks have a register of their own. Once set, the alarm holds until the core reset. CTRL.CLEAR and a
TAP reset do not clear it. A repair word and its parity bit keep their values
through a core reset, so a repair word that disagrees with its parity bit sets
the alarm again at the second edge after the core reset ends, and does so
after every core reset until the power-on reset. While the alarm is set:

- ``o_fault`` is high;
- STATUS bit 9 (alarm) and bit 3 (fail) are set, so a STATUS read never
  shows a pass;
- ``o_resp[1]`` is high while CTRL.DIAG_EN is clear;
- every LBIST RESULT reads FAIL with cause ALARM, LBIST STATUS.FAIL and
  STATUS.ALARM are set, and a run in progress is aborted as the section
  "Aborts" gives;
- the memory BIST STATUS.ALARM is set, and a memory BIST run in progress is
  aborted and reports no PASS or REPAIRED (*Memory BIST units*, section
  "Run").

The alarm does not stop the tester's stream, the scan path while the tester
holds it, or the MISR. The first failing index and the mismatch count keep
their own meaning, so you can tell an alarm from a signature mismatch by the
alarm bit.

Partitions
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Partition
     - Unit
     - Flops
     - Width
     - Reachable values
   * - RX_FRAME
     - ``sc_lpct_rx``
     - ``state_r`` (4), ``mode_r`` (2), ``idle_count_r`` (2), ``waiting_r``
     - 9
     - 57
   * - RX_DECODE
     - ``sc_lpct_rx``
     - ``ctl_bad_r``, ``cw_done_r``, ``cw_error_r``, ``cw_nib_valid_r``, ``cw_nib_last_r``
     - 5
     - 25
   * - SEQ_LOAD
     - ``sc_lpct_seq``
     - ``ring_pending_r``, ``ring_last_r``, ``chain_valid_r``, ``chain_last_r``, ``chain_response_r``, ``fill_r``, ``owed_r``, ``drain_r`` (3)
     - 10
     - 480
   * - SEQ_CAPTURE
     - ``sc_lpct_seq``
     - ``cap_state_r`` (2), ``dec_valid_r``, ``dec_take_r``, ``dec_mode_r`` (2), ``suppress_r``, ``response_r``, ``capture_start_r``, ``capture_decide_r``, ``capture_take_r``, ``mask_write_r``
     - 12
     - 496
   * - CTL
     - ``sc_lpct_ctl``
     - ``open_r``, ``error_r``, ``pending_r``, ``dict_count_r`` (3), ``mask_write_r``, ``misr_clear_r``, ``misr_compare_r``, ``dict_write_r``, ``committed_r``
     - 11
     - 111
   * - REGS
     - ``sc_lpct_regs``
     - ``ate_en_r``, ``chan_en_r``, ``diag_en_r``, ``ctrl_parity_r``, ``clear_r``, ``mask_write_r``, ``rsp_valid_r``, ``lbist_wait_r``, ``lbist_req_valid_r``, ``snap_valid_r``
     - 10
     - 113
   * - SRC
     - ``sc_lpct_src``
     - ``phase_r``, ``src_tap_r``, ``overrun_r``, ``overflow_r``
     - 4
     - 11
   * - SLICE
     - ``sc_lpct_slice``
     - ``frame_r``, ``ring_r``, ``started_r``, ``crc_pend_r``, ``pend_mask_valid_r``, ``stage_mask_valid_r``
     - 6
     - 34
   * - OCC_OWNER
     - ``sc_occ``
     - ``state_r`` (4), ``phase_r`` (2), ``holder_r`` (2), ``owner_r`` (2), ``quiesce_req_r``, ``scan_en_r``, ``path_ready_r``, ``release_r``, ``cut_rst_n_r``
     - 15
     - 61
   * - OCC_PULSE
     - ``sc_occ``
     - ``gate_en_r``, ``shift_pulse_r``, ``capture_pulse_r``, ``second_pulse_r``, ``decided_r``, ``take_r``, ``capture_done_r``, ``refused_r``, ``ate_blocked_r``, ``lbist_blocked_r``, ``mbist_blocked_r``
     - 11
     - 189
   * - CWDEC
     - ``sc_cwdec``
     - ``active_r``, ``state_r``, ``last_seen_r``, ``seg_valid_r``, ``ctl_valid_r``, ``ctl_op_r`` (4), ``done_r``, ``error_r``, ``seg_last_r``, ``crc_wait_r``, ``crc_early_r``
     - 14
     - 181
   * - LB_RUN
     - ``sc_lbist_seq``
     - ``state_r`` (5), ``busy_r``, ``started_r``, ``done_r``, ``request_r``, ``requested_r``, ``refused_seen_r``, ``owned_r``, ``abort_pending_r``, ``ack_seen_r``, ``request_age_r`` (2)
     - 16
     - 167
   * - LB_SESSION
     - ``sc_lbist_seq``
     - ``session_started_r``, ``rerun_r``, ``session_failed_r``, ``session_ended_r``, ``report_write_r``, ``report_r.result`` (4), ``seed_load_r``, ``mask_write_r``, ``clear_signature_r``
     - 12
     - 22
   * - LB_CAPTURE
     - ``sc_lbist_seq``
     - ``capture_start_r``, ``capture_pending_r``, ``unload_pending_r`` (2), ``chain_last_r``, ``chain_response_r``
     - 6
     - 36
   * - LB_LOAD
     - ``sc_lbist_seq``
     - ``load_active_r``, ``load_flush_r``, ``load_response_r``, ``chain_valid_r``, ``drain_r`` (3)
     - 7
     - 50
   * - LB_COMPARE
     - ``sc_lbist_seq``
     - ``ram_en_r``, ``table_read_r``, ``table_equal_valid_r``, ``final_sample_r``, ``final_equal_valid_r``
     - 5
     - 24
   * - LB_CONTROL
     - ``sc_lbist_regs``
     - ``start_r``, ``stop_r``, ``done_r``, ``irq_done_r``, ``irq_r``, ``fail_r``
     - 6
     - 48
   * - LB_TAP
     - ``sc_lbist_regs``
     - ``tap_pending_r``, ``tap_rsp_valid_r``, ``tap_late_r``, ``tap_late_high_r``
     - 4
     - 12
   * - LB_PREFETCH
     - ``sc_lbist_regs``
     - ``current_valid_r``, ``next_valid_r``, ``read_current_r``, ``read_next_r``, ``post_valid_r``
     - 5
     - 8
   * - LB_RESULT_HI
     - ``sc_lbist_regs``
     - ``result_r[3].result`` (4), ``result_r[2].result`` (4)
     - 8
     - 25
   * - LB_RESULT_LO
     - ``sc_lbist_regs``
     - ``result_r[1].result`` (4), ``result_r[0].result`` (4)
     - 8
     - 25
   * - MB_CTL_RUN
     - ``sc_mbist_ctl``
     - ``state_r`` (4), ``request_r``, ``busy_r``, ``aborting_r``, ``alarm_abort_r``, ``drain_r``, ``verify_r``, ``start_pulse_r``, ``soft_written_r``, ``done_r``, ``refused_r``, ``started_r``
     - 15
     - 46
   * - MB_CTL_MEM0
     - ``sc_mbist_ctl``
     - ``selected_r[0]``, ``tested_r[0]``, ``failed_r[0]``, ``verify_select_r[0]``, ``result_r[0]`` (3), ``overflow_r[0]``
     - 8
     - 30
   * - MB_CTL_MEM1
     - ``sc_mbist_ctl``
     - ``selected_r[1]``, ``tested_r[1]``, ``failed_r[1]``, ``verify_select_r[1]``, ``result_r[1]`` (3), ``overflow_r[1]``
     - 8
     - 30
   * - MB_CTL_MEM2
     - ``sc_mbist_ctl``
     - ``selected_r[2]``, ``tested_r[2]``, ``failed_r[2]``, ``verify_select_r[2]``, ``result_r[2]`` (3), ``overflow_r[2]``
     - 8
     - 30
   * - MB_CTL_MEM3
     - ``sc_mbist_ctl``
     - ``selected_r[3]``, ``tested_r[3]``, ``failed_r[3]``, ``verify_select_r[3]``, ``result_r[3]`` (3), ``overflow_r[3]``
     - 8
     - 30
   * - MB_SEQ_RUN
     - ``sc_mbist_seq``
     - ``state_r`` (3), ``mem_r`` (2), ``remaining_r`` (4)
     - 9
     - 45
   * - MB_SEQ_STEP
     - ``sc_mbist_seq``
     - ``element_r`` (3), ``op_r`` (3), ``req_r.enable``, ``req_r.write``, ``expect_valid_r``, ``mem_start_r``
     - 10
     - 176
   * - MB_SEQ_SELECT
     - ``sc_mbist_seq``
     - ``select_r`` (4), ``busy_r``, ``done_r``
     - 6
     - 7
   * - MB_BIRA_ROWS
     - ``sc_mbist_bira``
     - ``initial_r.row_valid`` (2), then of sub-analyzer 0 ``overflow_r``, ``io_new_r`` (2), ``row_new_r`` (2)
     - 7
     - 38
   * - MB_BIRA_IOS
     - ``sc_mbist_bira``
     - ``initial_r.io_valid`` (2), then the same of sub-analyzer 5
     - 7
     - 40
   * - MB_BIRA_SUB43
     - ``sc_mbist_bira``
     - the same of sub-analyzer 4, then of sub-analyzer 3
     - 10
     - 155
   * - MB_BIRA_SUB21
     - ``sc_mbist_bira``
     - the same of sub-analyzers 2 and 1
     - 10
     - 155
   * - MB_FUSE_READ
     - ``sc_mbist_fuse``
     - ``fetch_state_r`` (2), ``request_r``, ``addr_r`` (4), ``word_valid_r``, ``word_addr_r`` (4), ``status_r`` (2)
     - 14
     - 28
   * - MB_REGS
     - ``sc_mbist_regs``
     - ``start_r``, ``stop_r``, ``clear_r``, ``stage_write_r``, ``done_r``, ``irq_done_r``, ``irq_r``, ``tdr_pending_r``, ``tdr_rsp_valid_r``
     - 9
     - 150

The flops are listed from the most significant bit of the partition value,
which is the order of the fields of the partition types in ``sc_fdm_pkg`` and
the memory BIST packages, with multi-bit registers in their own bit order.
Each unit shows its partitions on an output port ``o_fdm_state``, and
``sc_mbist`` gathers those of its units into its own. A memory BIST partition
may take its fields from several groups of that port, and its flops are listed
in the order of the partition value. Each MB_CTL_MEM partition holds the run
flags and the result of one memory. The four analyzer partitions take the
flags of the sub-analyzers as the analysis of the memory under analysis sees
them, which is empty in the cycle after a memory-end marker, while the flops
still hold the finished memory for its result register. The analyzer's own
control flops (the memory under analysis, its valid flag, the restart flag
and the pending result write) and its result registers carry parity checks
instead of partitions. The 35 partitions hold 313 flops. A RESULT
partition holds the codes of two sessions, the higher session first. The
register file stores a report whose RESULT code is not one of the five codes
as FAIL, so the stored codes keep their distance whatever the sequencer sends.
Flops that carry no invariant are left out: the sticky status flags of the
register bank, because every combination of them is reachable, the edge
detector of ``i_lbist_start``, and the flops of the capture pulse check, whose
flip can raise the alarm or change the verdict of one capture window.

``chain_last_r`` and ``chain_response_r`` of the LBIST sequencer sit with the
capture request flags in LB_CAPTURE, whose proof takes seconds. Grouped with
``chain_valid_r`` or with the load flags of LB_LOAD, they left values that pdr
did not decide within the flow's limit.

The memory BIST partitions are grouped the same way. Among themselves and with
any other flop of the sequencer, the first-operation flag ``mem_first_r``, the
end flag ``mem_end_r`` and the last flag ``last_r`` take some of their values
only after the sequencer has swept a whole memory of 2,048 or 4,096 words,
which pdr does not reach within the flow's limit, so these three flags are in
no partition. For the same reason the select flops sit with ``busy_r`` and
``done_r`` rather than with the memory index. Sub-analyzers 4 to 1 are checked
in pairs. Sub-analyzer 0, which uses the spare rows first, is checked with the
valid bits of the initial spare rows, and sub-analyzer 5, which uses the spare
IOs first, with those of the initial spare IOs, because a sub-analyzer alone
reaches all 32 values of its flops. pdr did not decide a group of three
sub-analyzers, or of the four valid bits with two sub-analyzers, within the
limit.

Datapath registers are not part of any partition: the ring, slices, CRC
registers, MISR, compactor, shift and field data, FIFO contents and pointers,
the values of the wide counters (among them the pattern, slice, window,
watchdog, drain wait and quiesce counts of the LBIST sequencer), and the
CAUSE, DIAG and WINDOW fields of a stored LBIST result. Configuration and
descriptor fields are covered by their parity bits.

The memory BIST flops that are in no partition are listed with their reasons
in *Known issues*, section "Limits and weaknesses".

Reachable values
~~~~~~~~~~~~~~~~

The lists are found for each unit on its own, with every input free, so they
contain every value that the unit can reach inside ``sc_top`` and the alarm
never fires on a fault-free design. A value that the unit reaches only with
inputs that ``sc_top`` never drives (for example a shift pulse to
``sc_lpct_seq`` while the LBIST manager holds the path, which ``sc_top`` does
not pass on) is listed too, and a fault that produces such a value goes
undetected.

The LBIST sequencer is one such unit together with its start and abort
detection (``sc_lbist_seq_abort``) and its load side (``sc_lbist_seq_load``).
Both export their flops to the sequencer, which places them in its five
partitions, so the lists do not depend on where a flop sits.

``scripts/fdm_reach.py`` builds the lists. A random simulation of the fifteen
units in Verilator proposes candidate values. For each partition, SymbiYosys
with ``abc pdr`` then proves that the partition never leaves the candidate
set, starting from reset with the inputs free. The core reset, and in
``sc_mbist_fuse`` the power-on reset, are asserted in the first cycle and are
free inputs after it, so a reset of either domain alone at any time is
covered. A counterexample adds the values along its trace and the proof is
repeated until it holds. Every listed value was seen in the simulation or in a
counterexample trace, so it is reachable, and the final proof shows that no
other value is. A proof round that runs past 900 s times out. A proof that
fails to converge within 40 rounds, times out or returns an undecided result
fails the flow.

``make fdm-table`` regenerates ``rtl/sc_fdm_table_pkg.sv``, which records the
SHA-256 of the RTL files it was made from. ``make fdm-table-check`` reruns the
flow and fails if the result differs from the committed table, so you must
regenerate the table after any change to these files. ``make
fdm-table-check`` matched the committed table in 3,534 s with two jobs on a
loaded machine. ``make test`` runs the quick ``make fdm-table-hash``, which
only compares the recorded SHA-256 with the current files.

Capture pulse check
~~~~~~~~~~~~~~~~~~~

A stuck-at capture cannot tell one capture pulse from two, so a pulse that the
clock controller drops or adds changes no signature. The capture pulse check
(``sc_fdm_capture``) counts the CUT clock pulses of every capture window and
compares the count with the configuration of the holder of the path. It takes
the pulses from the enable of the CUT clock gate, which decides every pulse of
``o_cut_clk``, and the windows from ``o_scan_en``, ``o_quiesce_req`` and
``o_cut_rst_n``. It does not read the flops that sequence the pulses.
It also knows whether the memory BIST is the holder of the path.

A capture window opens in a cycle in which ``o_scan_en`` is low after a cycle
in which it was high, with ``o_quiesce_req`` and ``o_cut_rst_n`` high. It
closes in the first later cycle in which ``o_scan_en`` is high, ``o_quiesce_req``
is low or ``o_cut_rst_n`` is low. A gate enable in a cycle of the window is a
capture pulse, which the CUT sees at the edge that ends the cycle. A gate
enable in a cycle with ``o_scan_en``, ``o_quiesce_req`` and ``o_cut_rst_n``
high is a shift pulse. The pass-through clock in functional mode and in the
quiesce wait, and the clock of the CUT reset sequence, fall in no window. A
core reset ends a window without a check.

When a window opens, the check takes the expected count E from the holder's
configuration, 2 when the double pulse bit is set and 1 otherwise. For the
tester this is CAPTURE.DOUBLE and for the LBIST manager MODE.DOUBLE of the
running session. It also notes whether at least L shift pulses came since the
previous window opened, where L is MODE.L of the running session. A later
change of the configuration does not affect the window. When the window
closes, its count must be one of these:

.. list-table::
   :header-rows: 1

   * - Holder
     - Pulses
     - Accepted when
   * - tester
     - E or 0
     - always, 0 being a suppressed capture or a release of the path
   * - LBIST manager
     - E
     - at least L shift pulses came before the window
   * - LBIST manager
     - 0
     - the window ends with ``o_quiesce_req`` or ``o_cut_rst_n`` low, that is
       a release of the path, not with ``o_scan_en`` rising

Any other count, three pulses or more included, sets the alarm. A
launch-capture pair that an abort or a release lets finish is accepted, and so
is a release from the shift phase, whose window has no pulse. The alarm is set
at the second rising edge of ``i_clk`` after the edge that closes the window,
which is the edge at which ``o_scan_en`` rises, ``o_quiesce_req`` falls or
``o_cut_rst_n`` falls.

A capture that never starts opens no window, so the check does not see it. An
LBIST session then waits for the capture until the watchdog aborts it.

While the memory BIST holds the path, the CUT clock passes with ``o_scan_en``
low, which opens no window and is legal for any length. ``o_scan_en`` high
while the memory BIST is the holder sets the alarm at the second rising edge
of ``i_clk`` after the edge at which it rose.

Instrument network parity
~~~~~~~~~~~~~~~~~~~~~~~~~

The network keeps one parity bit over the update cells of all its SIBs. The
bit is written with the parity of the new update cells at every Update-DR
under IJTAG, and cleared with the cells by a TAP reset. At every rising edge of
TCK the cells are compared with the bit, and the result is registered in the
TCK domain. The registered error crosses into the core through a two-flop
synchronizer and counts as a parity error: the alarm is set at the second
rising edge of ``i_clk`` after the synchronizer output rises, about four core
cycles after the TCK edge that registered the error. The check runs only while
TCK runs, because the cells change only on TCK.

The alarm has no cause field of its own for this check. STATUS bit 9, LBIST
STATUS.ALARM and the RESULT cause ALARM report it as they report every other
check, and the fault line rises with the alarm.

CUT reset timers
~~~~~~~~~~~~~~~~

The two counters that time the CUT reset in the clock controller (see
"Session" in the LBIST manager section) run in step in every cycle. When they
disagree, the unit treats it as a parity error: the alarm is set at the second
rising edge of ``i_clk`` after the edge that loaded the disagreeing value. The
CUT stays in reset until the later counter ends, so the alarm reports the
fault without shortening the reset.

Error behavior
--------------

.. list-table::
   :header-rows: 1

   * - Event
     - Action
   * - header nibble not in the code, a header check that fails, a RESUME
       with a CRC mismatch or wrong counts, a TAP reset during a TAP-sourced
       RESUME frame
     - frame error: flag and count, then resume wait
   * - CRC mismatch, FIFO overflow, a TAP reset during a TAP-sourced LINEAR
       or CODEWORD frame, the load errors of a CODEWORD frame
     - load error: capture suppressed, pattern not counted, flag and count,
       then resume wait. If the error comes before the last load shift of a
       LINEAR frame (in the warm-up included), the remaining shifts of the load
       are run with zero slices, so the previous response is still unloaded in
       full, and the next unload is fully masked with the MISR holding through
       it. An overflow outside a LINEAR frame shifts nothing and leaves the next
       unload as it was. A CODEWORD frame follows the section "Errors in a
       CODEWORD frame"
   * - CONTROL frame CRC mismatch, illegal or incomplete codeword, a TAP
       reset during a TAP-sourced CONTROL frame
     - control error: staged effects dropped, flag and count, then resume
       wait. The next unload is not affected
   * - stream data without ownership, or while the core is in reset
     - data dropped, overrun flag
   * - signature mismatch
     - sticky fail, first failing index kept, mismatch count incremented
   * - unlisted partition value or parity error (see Fault detection)
     - alarm latched until the core reset, ``o_fault`` high, STATUS alarm
       and fail set

In resume wait ``o_resp[0]`` is high and the receiver drops every nibble. It
leaves resume wait only through a RESUME frame, which it recognizes after at
least two IDLE nibbles. A dropped payload can still contain two zero nibbles
and a ``4'hc``, which then starts a false RESUME that takes the next ten
nibbles as its fields and CRC. Apart from the small probability given in the
section "RESUME frame", it fails as a frame error. The tester therefore
sends at least 12 IDLE nibbles before its RESUME (ten for a false RESUME to
end and two for recognition), so a false RESUME always ends inside them and
the real one is recognized. The RESUME carries the capture
count and the control commit count that the tester read or expected, and the
tester then resends from the first pattern or CONTROL frame that was not
taken. The receiver compares the counts only after every capture and commit
of the frames ahead of the RESUME has taken place. A RESUME outside resume
wait is checked the same way and is a no-op when it matches. Frames already in
flight are dropped, so patterns are captured exactly once and in order, and a
retry never changes a signature.

A TAP reset while no TAP-sourced frame is in progress clears the FIFO and
leaves the receiver where it was. Because nibbles may have been lost with the
FIFO, the tester reads STATUS after a TAP reset and resumes from a frame
boundary, with IDLE nibbles and a RESUME frame when resume wait is set.

When DIAG_EN is clear, ``o_resp[0]`` shows resume wait and ``o_resp[1]`` the
sticky fail flag, which the fault detection alarm also sets.

Reset of one domain alone
-------------------------

A TAP reset (``i_trst_n`` low, or the controller in Test-Logic-Reset) resets
the TAP side only: the instruction returns to IDCODE, a partial CWDATA nibble
and an access in flight are dropped, and the TAP sides of the register
request, response and STATUS snapshot handshakes return to their reset state.
TRST resets them at once and Test-Logic-Reset at the next rising edge of TCK,
and they stay in reset for as long as the controller is in Test-Logic-Reset.
The CWDATA FIFO keeps its write pointer through Test-Logic-Reset, and TRST
and ``i_por_n`` clear it. The core learns of the TAP reset
through a synchronized indication, asserted and released through synchronizer
flops in the core clock domain. While the indication is set, the core ignores
the crossing. It aborts a TAP-sourced frame as the error table gives (a LINEAR
or CODEWORD frame as a load error, a CONTROL frame as a control error, other
frames as a frame error), clears the nibbles in the FIFO and goes straight to
resume wait, without waiting for the rest of the frame. When the indication
falls, the core realigns its FIFO read pointer and its handshake toggles to
the synchronized TAP values, without a transfer. Configuration, counters and
MISR are unchanged.

A core reset resets every core register: configuration, counters, MISR,
ownership (the CUT returns to functional mode through the CUT reset above)
and the receiver. The TAP learns of it through a synchronized indication and
reports the core as not ready in the capture bits of CWDATA, CONFIG, LBIST and
STATUS. CWDATA nibbles and register accesses are dropped meanwhile. When the
core leaves reset it loads its FIFO read pointer and toggles from the
synchronized TAP values before it takes any transfer, so a request made
before the reset is never repeated. The TAP keeps its own pointer and toggles.
Until the TAP side sees the indication it can still take a response or
snapshot that the core sent before the reset. The core therefore loads the
toggle of these two handshakes only after it has seen their TAP side blocked.

``i_rst_n`` alone never resets the TAP domain, so the instruction and an open
instrument path survive a core reset. ``i_por_n`` resets both domains.

Pointer and toggle synchronizers have three stages and the reset indications
two, so an indication always arrives no later than any pointer or toggle
movement caused by the same reset. Only the core side realigns. After its own
reset, and after the core reset indication falls, the TAP side of each
crossing waits five TCK cycles. It then resumes when a settled flag from the
core, synchronized through four stages, shows that the core has realigned.
The TAP sides of the response and snapshot handshakes report this wait to the
core as a blocked flag, also synchronized through four stages. The TAP
reports the core as ready eight TCK cycles after
the core's reset indication falls, so in all up to about eleven TCK cycles
after the core leaves reset. A core reset loses a register access in flight
(its done bit stays 0), and a TAP reset clears the done, error, dropped and
overrun flags and the read data. The first access after either reset ends is
an ordinary access.

The crossings rely on the following timing of the TAP side:

- ``i_trst_n`` stays low for at least three cycles of ``i_clk`` (37.5 ns at
  80 MHz). Test-Logic-Reset lasts at least one TCK cycle, which is four core
  cycles at the specified clocks.
- TCK runs at no more than a quarter of the core clock frequency, as in the
  clock table. The core-to-TAP handshakes are proved at this ratio.
- No CWDATA nibble is written in Test-Logic-Reset or in the 8 TCK cycles after
  it, because the FIFO write side keeps its pointer through a TAP reset. The
  controller meets this, since it leaves Test-Logic-Reset with IDCODE selected
  and needs an instruction scan before CWDATA is shifted. The handshakes do
  not need this quiet period.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Meeting requests
     - Outcome
   * - CONFIG write to MASK and a mask update from the stream in one cycle
     - the stream's update wins
   * - CTRL.CLEAR and a counter increment, a sticky flag being set, a MISR
       step or a compare in one cycle
     - the clear wins, and the increment, flag, step or compare result is
       lost
   * - CONFIG write to CHAIN_LEN, WARMUP or CAPTURE while ATE_EN is set
     - refused
   * - ATE_EN cleared while a frame is in progress
     - the frame is aborted without further shifts, after a launch-capture
       pair in progress has completed (see "Scan-path ownership")
   * - Update-DR of CONFIG or LBIST while an access is in flight
     - the new access is dropped and flagged
   * - TAP reset and core reset at once
     - each side resets, and both realign when both indications are released
   * - the first access cycle of an APB transfer to page 0 and a TAP access
       to the LBIST register file in one cycle
     - the APB access first, the TAP access in the next cycle
   * - the second access cycle of an APB read of page 0 and a TAP access to
       the LBIST register file in one cycle
     - the TAP access runs, and the read returns the value of its first
       access cycle
   * - the setup phase of an APB transfer and a TAP access to the LBIST
       register file in one cycle
     - the TAP access first, the APB access in the first access cycle. The
       APB verdict is taken before the TAP access, and an APB START is
       refused beside a TAP START.
   * - a write to a session descriptor whose first access cycle is the cycle
       of a start
     - accepted, and used by the run
   * - the setup phase of a guarded APB write and a start event (a START
       pulse, or a rising edge of ``i_lbist_start`` or ``i_mbist_start``)
     - the write is refused, and the run starts at the next edge
   * - a core reset that falls between the setup phase and the access phase
       of an APB transfer, or in the wait state of a read
     - the transfer ends in that cycle, refused, with no effect
   * - wake request, watchdog or stop between launch and capture
     - the pair completes, then the run is aborted
   * - wake request, stop or alarm and the first ``i_quiesce_ack`` sampled at
       the same edge
     - the abort wins: ``o_quiesce_req`` falls at that edge and ``o_scan_en``
       does not rise
   * - the path requests of an LBIST run and of the tester in one cycle, with
       any QUIESCE_TIMEOUT
     - the tester wins, and the run ends with cause REFUSED
   * - the path requests of an LBIST run and of the tester in one cycle, and
       a wake request, stop or alarm taken in that cycle
     - the tester wins, the run's request is refused and sets the refused
       flag of STATUS, and the run ends with the abort's cause
   * - CTRL.ATE_EN set while an LBIST run holds the path, or a start while
       the tester holds it
     - refused and flagged
   * - CONFIG write of CTRL.CLEAR or MASK in the cycle in which an LBIST run
       releases the path
     - refused and flagged when the run still holds the path in the cycle of
       the write, accepted in the next cycle (section "Ownership with a run")
