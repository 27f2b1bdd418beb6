Memory BIST units
=================

The memory BIST tests the four repairable SRAMs of the radar back end with
March algorithms, finds the failing cells, allocates spare rows and spare IOs,
applies the repair in the field and builds the record that the tester burns
into the fuse box. It is made of the units below, all in the core clock
domain. Their types and tables are in ``sc_mbist_pkg``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Role
   * - ``sc_mbist_collar``
     - Placed by you at each memory: the test/functional mux of the memory
       port, a register stage on the test request and one on the test read
       data, and the repair word passed to the memory
   * - ``sc_mbist_seq``
     - March sequencer: built-in and user algorithms, data backgrounds,
       address orders, one operation per cycle
   * - ``sc_mbist_cmp``
     - Expected-data pipeline, per-bit compare, fail words, fail counts and
       the first-fail record
   * - ``sc_mbist_bira``
     - Redundancy analysis for 2 spare rows and 2 spare IOs, one analyzer
       that serves the memories in turn, and a result register per memory
   * - ``sc_mbist_fuse``
     - Fuse record read after the power-on reset, repair words, staged and
       soft repair, and the record for the tester
   * - ``sc_mbist_regs``
     - Register file behind its own APB4 page and behind the register-access
       TDR, with parity of the configuration and the user algorithm
   * - ``sc_mbist_tdr``
     - Register-access TDR in the TCK domain, for SIB_MBIST of the IEEE 1687
       network, crossing to the core through two handshakes
   * - ``sc_mbist_ctl``
     - Run control: path request, run 1, soft repair, verify run, results,
       aborts, interrupt and fault line
   * - ``sc_mbist_core``, ``sc_mbist``
     - The units above wired together

``sc_mbist`` sits in ``sc_top``, which registers its collar ports and
connects it to the clock controller, the instrument network, the APB4
completer (page 1) and the fault line (*Interface specification*, section
"Memory BIST"). The units are checked by their own testbenches and
``sc_mbist`` by a subsystem testbench with four collars, four model memories
and a stub of the clock controller.

Memories
--------

Every memory is a synchronous single-port SRAM with 2 spare rows and 2 spare
IOs. A word address is the row number followed by the column number, which
takes the low bits.

.. list-table::
   :header-rows: 1

   * - Index
     - Use
     - Words x bits
     - Words per row
     - Rows
   * - 0
     - Range-FFT buffer
     - 4,096 x 32
     - 8
     - 512
   * - 1
     - Range-FFT buffer
     - 4,096 x 32
     - 8
     - 512
   * - 2
     - ADC sample buffer
     - 2,048 x 24
     - 4
     - 512
   * - 3
     - Chirp table
     - 256 x 64
     - 2
     - 128

Data bit ``b`` of column ``c`` lies in physical column ``b * W + c``, where
``W`` is the number of words per row, so the words of one row are interleaved
bit by bit. The spare rows follow the last row, and spare IO ``j`` takes the
place of data bit ``width + j``.

Repair word
-----------

Each memory receives a 34-bit repair word. The row remap and the IO
substitution are the memory vendor's logic inside the memory.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 8:0, 17:9
     - ``row[0]``, ``row[1]``
     - Logical row replaced by spare row 0 and 1
   * - 19:18
     - ``row_valid``
     - Spare row in use, one bit per spare
   * - 25:20, 31:26
     - ``io[0]``, ``io[1]``
     - Data bit served by spare IO 0 and 1 in every word, spare rows
       included
   * - 33:32
     - ``io_valid``
     - Spare IO in use, one bit per spare

If both spare rows name the same row, spare row 0 serves it. New spares take
the free slots in ascending order.

Collar
------

The collar multiplexes the memory port between the functional port and the
broadcast test request (enable, write, 12-bit address and 64-bit write data).
The test select and the test request are registered together, and the memory
port carries the registered test request while the registered select is
high. The functional read data leave the memory without a stage. The test
read data are registered and are zero in every cycle without a test read.

A test request at the collar input in cycle ``k`` gives its read data at the
collar output in cycle ``k + 3``. With the output and input flops of
``sc_top`` the sequencer sees its read data 5 cycles after the request
(``READ_LATENCY``).

March algorithms
----------------

An algorithm is a list of up to 8 elements. An element applies up to 6
operations to each address in turn, in ascending or descending order. An
operation reads or writes the background (value 0) or its inverse (value 1).
A pause element first waits for the retention time with no memory access.

.. list-table::
   :header-rows: 1

   * - Algorithm
     - Elements
     - Operations per word
   * - MATS+
     - ⇑(w0) ⇑(r0,w1) ⇓(r1,w0)
     - 5
   * - March C-
     - ⇑(w0) ⇑(r0,w1) ⇑(r1,w0) ⇓(r0,w1) ⇓(r1,w0) ⇑(r0)
     - 10
   * - March SS
     - ⇑(w0) ⇑(r0,r0,w0,r0,w1) ⇑(r1,r1,w1,r1,w0) ⇓(r0,r0,w0,r0,w1)
       ⇓(r1,r1,w1,r1,w0) ⇑(r0)
     - 22
   * - Checkerboard
     - ⇑(w0) pause ⇑(r0) ⇑(w1) pause ⇑(r1), always with the checkerboard
       background
     - 4

The user algorithm uses the same element encoding in an 18-bit word.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 2i+1, 2i
     - Operation ``i`` (0 to 5): write (1) or read (0), then the value
   * - 14:12
     - Number of operations, 1 to 6
   * - 15
     - Reserved, 0
   * - 16
     - Descending address order
   * - 17
     - Pause before the element

The algorithms differ in the fault classes of the memory model that they
detect. Over 12 single faults of each class on each of the four memories
(``make mbist-detection``), March SS detects every fault of the ten static
classes and March C- every fault but the deceptive read destructive ones,
while none of the three marches detects a retention fault. Only the
checkerboard with its pause detects those (12 of 12 on each memory), so a run
that must find retention faults selects it. The RTL detects exactly the
faults that the model's own run of each algorithm detects, in all 528 runs of
each memory. The counts per class are given in *Verification*, section
"Detection".

Address order and data
----------------------

Column-fast order visits the addresses in ascending order. Row-fast order
visits column 0 of every row, then column 1 of every row, and so on. A
descending element visits the same sequence backwards, and the global
descending setting reverses every element. The memories of the selection are
tested one after another in ascending index order. Every cycle carries one
operation, across element and memory boundaries, except during a pause.

The background bit of a cell in row ``r`` and column ``c`` is 0 for the solid
background, ``r[0] ^ c[0]`` for the checkerboard, ``r[0]`` for row stripes and
``c[0]`` for column stripes. It is the same for every bit of a word, because
the words of a row are interleaved bit by bit.

Sequencer checks
----------------

The sequencer checks its own flops in every cycle and raises ``o_check_error``
in the cycle after a check fails. The fault detection takes it as one of the
memory BIST checks and raises the alarm. Each group of flops below has a parity flop
that is loaded with the parity of the group's next values, so one flipped bit
of a group is a parity mismatch until the next clock edge.

.. list-table::
   :header-rows: 1

   * - Group
     - Flops
   * - request
     - ``req_r`` (enable, write, address and write data bit)
   * - step
     - ``op_r``, ``element_r``, ``pause_left_r``, ``mem_first_r``,
       ``mem_start_r``, ``mem_end_r``, ``last_r``, ``expect_valid_r``
   * - element
     - ``elem_r``, ``next_elem_r``, ``next_element_r``, ``has_next_r``,
       ``down_r``
   * - address
     - ``row_r``, ``col_r``, ``row_last_r``, ``col_last_r``
   * - run
     - ``state_r``, ``mem_r``, ``remaining_r``, ``select_r``, ``mem_out_r``,
       ``busy_r``, ``done_r``
   * - expected
     - ``expect_mem_r``, ``expect_row_r``, ``expect_col_r``,
       ``expect_element_r``, ``expect_op_r``

The request stores its write data as one bit, the background value of the
operation, and the sequencer widens it to the memory width at its output.
Synthesis merges flops that always hold the same value, and one flop
standing for an even number of bits of a group would hide its flip from the
group's parity.

Range and consistency checks also catch values that a group's parity misses
when two of its bits flip.

.. list-table::
   :header-rows: 1

   * - Check
     - Fails when
   * - ``op_range``
     - the operation index is above 5, or is not 0 and not below the
       operation count of the current element
   * - ``position``
     - the row or column lies beyond the last row or column
   * - ``geometry``
     - in a run, the last row or column differs from the geometry of the
       current memory
   * - ``request_range``
     - a request addresses a word beyond its memory
   * - ``select``
     - the select is set but is not that of the request's memory, a request
       has no select, or a memory still to run lies at or below the current
       one
   * - ``flags``
     - a write, memory start or memory end comes without a request, a run end
       without a memory end, or the expected-read flag differs from a read
       request
   * - ``elements``
     - in a run the current element has no operations, or the next element
       has none or does not follow the current one

A flip of a parity flop raises the error too. A stall of the sequencer in its
logic rather than in a flop, such as a pause count held through its next
value, leaves every group consistent and is left to the watchdog.

An illegal code of the sequencer state, which one flipped state flop always
gives, returns to idle at the next edge, and the run group's parity reports
the flip. The run control clears its busy flag and its path request in every
idle cycle, so a flip of either while no run is in progress is undone at the
next edge. The bounds are given with the scan-path ownership in the interface
description.

Fail words
----------

Every failing read gives one fail word with the memory, row, column, the
failing-bit mask (read data XOR expected data, limited to the memory width),
the element and the operation. Fail counts count failing reads per memory and
saturate at 65,535. A fail on every read still gives one fail word per cycle.

The last operation of each memory carries a memory-end marker with the
memory index. The marker travels down the compare pipeline beside the
expected words and leaves the compare stage together with the fail word of
that operation, or alone when the operation is a write or its read passes.
An operation that is dropped because the path is lost drops its marker too.

Redundancy analysis
-------------------

The analysis of a memory starts from the repair already in use, normally the
fuse repair. A fail read at a row that a spare row already replaces lies in
the spare row and can only be covered by a spare IO. A fail in a bit that a
spare IO already serves lies in the spare IO and can only be covered by a
spare row. So the spares already in use count as used, but they cover
nothing.

Six sub-analyzers run side by side, one per order in which the four spares
are used (RRII, RIRI, RIIR, IRRI, IRIR, IIRR, where R is a row and I an IO).
At the start each marks the first positions of its order that the repair in
use takes. For every fail word, the failing bits that none of its new spares
covers are taken in ascending bit order, and the next free position of the
order decides the spare. A row spare replaces the row of the fail word and so
covers its other bits, an IO spare serves the failing bit. A sub-analyzer
overflows when no position is left, or when the position asks for a row at a
row already replaced or for an IO at a bit already served. It ignores every
later fail word.

The memory is unrepairable as soon as all six sub-analyzers have overflowed.
Otherwise the repair is that of the first sub-analyzer, in the order above,
that has not overflowed. This decision equals an exhaustive search for new
rows and IOs that cover every failing cell under the same rules.

Shared analyzer
~~~~~~~~~~~~~~~

The memories are tested one after another, so one analyzer, 64 bits wide,
serves them in turn during run 1. It follows the compare pipeline rather
than the sequencer, because a memory's last fail words reach it several
cycles after the sequencer has started the next memory.

- At the start of run 1 the analyzer takes the lowest selected memory and
  that memory's current repair word, and every memory's result register is
  loaded with that memory's current repair word, with the overflow and
  new-spares flags clear.
- A fail word is analyzed in the cycle in which it leaves the compare stage.
- In the cycle in which the marker of the memory under analysis leaves the
  compare stage, the analyzer still takes that cycle's fail word for the
  memory. At the end of the cycle it moves to the next selected memory in
  ascending index order, starts from that memory's current repair word with
  every sub-analyzer empty, and can take the next memory's first fail word in
  the next cycle. There is no gap between memories.
- In the cycle after the marker, the finished memory's merged repair word,
  its overflow flag and its new-spares flag are written into its result
  register. The merged repair word is the memory's repair word with the new
  spares of the chosen sub-analyzer in its free slots, or the unchanged
  repair word when every sub-analyzer has overflowed.
- After the marker of the last selected memory no memory is under analysis.

The result registers are only written at the marker. The soft repair is
applied from them after run 1, and the run control reads their flags for
the per-memory decision. Until a memory's result register is written, its
outputs show the analysis in progress, so the run control sees an overflow
in the cycle after the fail word that causes it. The decision is taken in the
cycle in which the last marker leaves the compare stage, or in the next cycle
when that operation's read fails, so the marker adds no cycle to the run.
The verify run does not use the analyzer.

.. list-table:: Result register of memory ``m``
   :header-rows: 1

   * - Field
     - Bits
     - At the start of run 1
     - At the marker of memory ``m``
   * - ``repair``
     - 34
     - Current repair word of memory ``m``
     - Merged repair word
   * - ``overflow``
     - 1
     - 0
     - Every sub-analyzer overflowed
   * - ``new_spares``
     - 1
     - 0
     - The chosen sub-analyzer took at least one new spare
   * - ``parity``
     - 1
     - Parity of the three fields above
     - Parity of the three fields above

A memory that run 1 does not reach because of an abort keeps the values of
the start of run 1. So does the memory under analysis at the abort: its
partial analysis stays in the analyzer and is never copied, and no soft
repair follows an abort. The result registers are reset by the core reset.

The analyzer checks itself in run 1. Any of the following raises the
analysis check of the fault detection (*Interface specification*, section
"Fault detection") in the next cycle, because the check has a register of its
own:

- a fail word whose memory index is not the memory under analysis, or that
  arrives when no memory is under analysis;
- a marker whose memory index is not the memory under analysis, or that
  arrives when no memory is under analysis;
- the end of run 1 without an abort while a memory is still under analysis;
- a parity mismatch of the analyzer's own control flops (the memory under
  analysis, its valid flag, the restart flag and the pending result write),
  whose parity flop is loaded with the parity of their next values.

A fail word of another memory is analyzed by no memory. It is never
dropped silently, because the check raises the alarm, which aborts the run.
A flipped marker flop of the compare pipeline, which adds or removes a
marker, raises the check at the next fail word or marker of the memory, or at
the end of run 1 at the latest.
The result registers carry the result check, one parity bit per memory that
is written with the register. The initial repair that the analyzer holds for
the memory under analysis keeps its own parity bit.

Fuse record
-----------

The fuse record is 11 words of 16 bits. Word 0 is the marker, words 1 to 9
hold the four repair words (memory 0 in the low bits of word 1, padded with
zeros), and word 10 is the CRC-16 (polynomial ``0x1021``, start value
``0xFFFF``, no reflection of the result and no final XOR) over words 0 to 9,
each word entering bit 0 first.

.. list-table::
   :header-rows: 1

   * - Marker
     - Meaning
     - Result of the read
   * - ``16'h0000``
     - Unprogrammed box
     - No repair, no error
   * - ``16'h5a3c``
     - Programmed record
     - Repair words loaded if the CRC matches
   * - Any other value
     - Corrupt record
     - No repair, CRC error

A CRC error loads no repair and drives the fault line. The fuse port is
word-serial: the request and its address hold until the box returns the word,
which may take any number of cycles. The record built for the tester always
carries the marker ``16'h5a3c`` and its CRC, also when no repair is in use.

The repair words and their parity bits are reset only by the power-on reset,
after which the record is read. A core reset alone keeps them and their check,
so clearing an alarm never takes the repair away from a memory in use. A
register write of a repair word is staged and takes effect at the start of the
next run, and the soft repair found by a run takes effect while the memory
BIST still holds the scan path. A core reset drops the staged words. Each
staged word and its pending flag share a parity bit, and the stage pulse of
the register file has a second copy, so that a flip can never leave a word
pending that the next run would apply unseen (*Interface specification*, section
"Fault detection").

Run
---

A run starts with a START write or a rising edge of ``i_mbist_start`` and asks
the clock controller for the scan path. The run begins once the clock
controller grants the path and the functional side has acknowledged the
quiesce request, and no sooner than the end of the fuse read.
QUIESCE_TIMEOUT counts the cycles from the start of the run until the path is
granted with the acknowledge and the fuse read has ended, so unlike the LBIST
quiesce timeout it includes the wait for the CUT reset after a core reset.
The staged repair words are applied, and the analysis of each memory starts
from the repair word now in use.

Run 1 tests the selected memories one after another. The repair decision
is then taken for each memory on its own, from its result register:

- A memory without a fail reports PASS.
- A memory whose sub-analyzers have all overflowed reports FAIL and keeps
  its repair word.
- A memory with fails and new spares is repairable. When repair is enabled,
  its merged repair word is applied at once (soft repair) and the memory
  joins the verify selection, whatever the results of the other memories.
  When repair is disabled, it reports FAIL and keeps its repair word.

If the verify selection is not empty, run 2 repeats the test on those
memories alone. A memory of the verify selection reports REPAIRED when its
verify run passes and FAIL at the first fail of its verify run. The repair
words of the memories outside the verify selection keep their values. The
path is then released and the interrupt is raised once the clock controller
has taken it back. The fuse record for the tester is always built from the
repair words in use, so after a run it holds the soft repair of every
repaired memory and the unchanged word of every other memory.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - PASS
     - The memory was tested completely without a fail
   * - REPAIRED
     - The memory got new spares and passed the verify run
   * - FAIL
     - The memory is unrepairable, or its fails were not repaired because
       repair is disabled, or its verify run failed
   * - ABORTED
     - The run stopped before the memory was tested completely, with no fail
       seen
   * - ABORTED WITH FAILS
     - The run stopped after fails that no verified repair covers

FAIL is set as soon as every sub-analyzer has overflowed for the memory under
analysis, or at the first fail of its verify run, and an abort never changes
it. A memory found unrepairable at the end of run 1 is set to FAIL at the
repair decision, so an abort of the verify run leaves it at FAIL too. So a
wake request after an overflow in run 1 leaves that memory at FAIL, and a
memory with repairable fails at the abort reports ABORTED WITH FAILS.

An abort during run 1 gives each selected memory the following result.

.. list-table::
   :header-rows: 1

   * - Memory at the abort
     - Result
   * - Every sub-analyzer overflowed
     - FAIL
   * - Tested completely, no fail
     - PASS
   * - Fails seen, not all sub-analyzers overflowed (finished or under
       analysis)
     - ABORTED WITH FAILS
   * - Under analysis or not reached, no fail seen
     - ABORTED

An abort during the verify run leaves the soft repair words applied. A
memory of the verify selection then reports REPAIRED if its verify run ended
without a fail, FAIL if its verify run failed, and ABORTED WITH FAILS
otherwise. The other memories keep the result of run 1 (PASS or FAIL).

A STOP write, a wake request, the quiesce timeout, the watchdog, the alarm of
the fault detection unit and the loss of the grant or acknowledge abort the
run before its next operation. The watchdog counts the cycles of run 1 and of
the verify run in which the sequencer runs without issuing an operation, and
aborts the run when the count reaches WATCHDOG + RETENTION. Under the alarm no memory reports PASS or
REPAIRED: a memory that would report PASS reports ABORTED, and one that would
report REPAIRED reports ABORTED WITH FAILS.

FAIL, ABORTED WITH FAILS, a CRC error of the fuse record and the alarm drive
the fault line.

Registers
---------

The registers are reached over APB4 and through the TDR with the same word
addresses. An unlisted word and a write that breaks a rule are refused and
change nothing.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Access
     - Fields
   * - 0x00
     - CTRL
     - W, reads IRQ_EN
     - [0] START, refused while busy; [1] STOP; [2] IRQ_EN; [3] CLEAR,
       refused while busy
   * - 0x01
     - STATUS
     - RO
     - [0] BUSY, [1] DONE, [2] FAIL, [3] ABORTED, [4] ALARM, [5] VERIFY,
       [7:6] current memory, [9:8] fuse status, [10] REFUSED, [11] PARITY of
       the repair words
   * - 0x02
     - IRQ
     - W1C
     - [0] DONE
   * - 0x03
     - CONFIG
     - RW, refused while busy
     - [3:0] memory select, not 0; [6:4] algorithm, at most 4; [9:8]
       background; [12] row-fast; [13] descending; [16] repair enable
   * - 0x04
     - RETENTION
     - RW, refused while busy
     - [23:0] pause cycles, not 0
   * - 0x05
     - WATCHDOG
     - RW, refused while busy
     - [23:0] cycles without an operation, not 0
   * - 0x06
     - QUIESCE_TIMEOUT
     - RW, refused while busy
     - [15:0] cycles, not 0
   * - 0x07
     - USER_COUNT
     - RW, refused while busy
     - [3:0] elements, 1 to 8
   * - 0x08 to 0x0F
     - USER_ELEMENT
     - RW, refused while busy
     - [17:0] element, 1 to 6 operations, reserved bit 0
   * - 0x10 to 0x13
     - RESULT
     - RO
     - [2:0] result, [3] new repair applied, [4] every sub-analyzer
       overflowed
   * - 0x14 to 0x17
     - FAIL_COUNT
     - RO
     - [15:0] failing reads of run 1, [31:16] of the verify run
   * - 0x18 + 2m
     - REPAIR_LO
     - RW
     - Read: repair word bits 31:0. Write: held as the low half of the next
       staged word
   * - 0x19 + 2m
     - REPAIR_HI
     - RW
     - Read: [1:0] repair word bits 33:32, [31] a staged word is pending.
       Write: [1:0] and the held low half are staged for memory ``m``
   * - 0x20
     - FIRST_FAIL
     - RO
     - [0] valid, [2:1] memory, [11:3] row, [14:12] column, [17:15] element,
       [20:18] operation, [21] in the verify run
   * - 0x21, 0x22
     - FIRST_FAIL_MASK
     - RO
     - failing bits 31:0 and 63:32
   * - 0x24
     - FUSE_STATUS
     - RO
     - [1:0] reading, blank, loaded or CRC error; [2] CRC error
   * - 0x28 to 0x2D
     - FUSE_RECORD
     - RO
     - record word 2k in [15:0], word 2k+1 in [31:16]
   * - 0x3F
     - VERSION
     - RO
     - ``32'h0001_0000``

At reset CONFIG selects every memory, March C-, the solid background, the
column-fast ascending order and repair. RETENTION is 800,000 cycles (10 ms at
80 MHz), WATCHDOG ``0xFF_FFFF``, QUIESCE_TIMEOUT 1,024, and the user algorithm
is MATS+. Staging a repair word is allowed during a run, and the word takes
effect at the start of the next run. The first-fail record is cleared at the
start of the verify run, so after a repaired run it shows the verify run's
first fail.

Register-access TDR
-------------------

The TDR is 48 bits long and sits behind SIB_MBIST. Update-DR issues an access
only when the shifted tag differs from the tag of the last accepted access, so
a scan that passes through or closes SIB_MBIST repeats nothing. Flip the tag
for each access, and set the check field to the CRC-8/AUTOSAR of bits 39:0
(polynomial 0x2F, initial value and final XOR 0xFF, not reflected), taken
over the five bytes from bit 39 down.

.. list-table::
   :header-rows: 1

   * - Bits
     - Shifted in
     - Captured
   * - 31:0
     - write data
     - read data of the last completed access, 0 after a write or a refusal
   * - 37:32
     - word address
     - [32] done, [33] refused, [34] core out of reset, [35] an access was
       dropped since the last capture, [36] a word was rejected since the
       last capture
   * - 38
     - 1 write, 0 read
     - 0
   * - 39
     - tag
     - tag of the last accepted access
   * - 47:40
     - check field
     - 0

A word with a new tag is rejected, with no access and the accepted tag kept,
unless the TDR has shifted at least 48 times since Capture-DR and the check
field matches. An access is dropped, and its tag not accepted, when Update-DR
comes while the previous access is in flight or the core is in reset. A
Test-Logic-Reset clears the TDR and sets the accepted tag to 0.

Clock controller interface
--------------------------

``sc_mbist`` asks for the scan path with ``o_occ_req``, a level that rises in
the cycle after an accepted start and falls once, when the run reports or is
refused. It expects the clock controller to answer as follows.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_occ_grant``
     - The clock controller holds the path for the memory BIST and the path
       is ready: the CUT clock passes and scan enable is low. It falls when
       the request falls or the quiesce acknowledge is lost
   * - ``i_occ_held``
     - The memory BIST is the holder, from taking the request to the end of
       the release. The run reports only after it falls
   * - ``i_occ_refused``
     - The request is blocked because the tester or LBIST holds the path.
       The memory BIST drops the request, sets STATUS.REFUSED, leaves every
       result at NOT RUN and raises no fault
   * - ``i_quiesce_ack``
     - The functional side's quiesce acknowledge, as the clock controller
       sees it

Test requests and compares need the grant and the acknowledge in the same
cycle, so an operation in the cycle in which the path is lost is dropped
rather than compared.
