Memory BIST reference model
===========================

The memory BIST reference model is a plain C model of what the memory BIST
does and of the memories it tests. It gives the request stream of a run, a
repairable memory with injectable faults, a March run on that memory with its
fail words, the redundancy analysis with its six sub-analyzers, an
independent exhaustive redundancy search, random fail maps and the fuse
record. It is written from the *Interface specification* and the
``sc_mbist_pkg`` package, without the RTL, so a unit testbench takes its
expected values from it.

The model lives in dv/model (``sc_mbist_model.c`` for geometry, algorithms,
stream, March run and fuse record, ``sc_mbist_mem.c`` for the memory,
``sc_mbist_bira.c`` for the analysis and the fail maps, ``sc_mbist_run.c``
for the run control). You can link it into a C program (include
``sc_mbist_model.h``) or call it from SystemVerilog over DPI-C (import
``sc_mbist_model_pkg`` and add the four C files to the Verilator command
line). Every function that a testbench calls takes ``int``
and ``long long`` arguments, output arguments and fixed-size arrays only.
Repair words, data and masks travel as ``longint`` with the packed layout of
``sc_mbist_pkg``. The C files also compile as C++, as Verilator builds them.

Operation stream
----------------

``sc_mbist_stream_begin`` starts a run over a memory-select mask with an
algorithm, a background, the row-fast bit and the ``addr_down`` bit. Each
call of ``sc_mbist_stream_step`` then gives the next operation in the order
the sequencer issues it: memory, address, row, column, write, data (write
data, or the expected read data), element, operation index, and three flags.
The flags mark the operation that a retention pause precedes, the first
operation of a memory and the last. The stream ends when the function
returns 0. The sequence follows the address, background and data rules of
the interface specification. The checkerboard algorithm forces the
checkerboard background, and ``SC_MBIST_ALG_USER`` runs the algorithm set by
``sc_mbist_user_set`` (element count and eight element words in the register
layout). An element with a count of 0 gives no operation.

.. list-table::
   :header-rows: 1

   * - Algorithm
     - Operations per word
     - Pauses
   * - MATS+
     - 5
     - 0
   * - March C-
     - 10
     - 0
   * - March SS
     - 22
     - 0
   * - Checkerboard with retention
     - 4
     - 2

Memory model
------------

``sc_mbist_mem_create(mem)`` returns a handle to a memory of the geometry of
memory ``mem``, with every cell 0, no repair, no fault and time 0. The
memory holds the main array and the spares in their physical places: spare
row ``i`` is physical row ``rows + i`` and spare IO ``j`` is data-bit
position ``width + j``, so physical column ``b * WPR + c`` holds data bit
``b`` of word column ``c``. Cells are named by physical row, word column and
data-bit position throughout, so you can place a fault in a spare row or a
spare IO.

The repair word acts as the memory vendor's logic would. An access to a
logical row that a valid row slot names goes to that slot's spare row
instead. Data bit ``io[j]`` of every word, spare rows included, is written
to and read from spare IO ``j``. Where both slots name the same row or IO,
slot 0 wins and the other spare is unused. A replaced row or a replaced
column is not accessed at all, so a fault in it is never seen. Slots that
name a row or a bit outside the memory have no effect. Address bits above
the memory's own are ignored.

Time counts clock cycles. Every read and write advances it by one, and
``sc_mbist_mem_idle`` advances it by a number of idle cycles. The testbench
wrapper calls it once for every cycle without an access, and the March run
adds ``RETENTION`` cycles for each pause.

Faults
------

``sc_mbist_mem_inject_fault`` adds one fault and returns 0, or -1 for a
fault it refuses (cells out of range, a coupling between cells that are not
physical neighbours, a value other than 0 or 1). Physical neighbours share a
physical row and have adjacent physical columns, or share a physical column
and have adjacent physical rows. ``sc_mbist_neighbour`` gives the neighbour
in each of the four directions. The victim is the cell (``row``, ``col``,
``bit``) and the aggressor is (``aggressor_row``, ``aggressor_col``,
``aggressor_bit``). An address decoder fault names whole words, and its bit
arguments are ignored. Faults do not act on each other. A cell flipped by a
read fault does not trigger a coupling.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Kind
     - Behaviour
   * - ``STUCK_AT``
     - The cell always holds ``value``. A row, column or bit of -1 applies
       the fault to every physical row, every word column or every data bit
       of the main array, so ``row = -1, col = -1`` makes a whole IO stuck
       (spare rows included) and ``col = -1, bit = -1`` a whole row.
   * - ``TRANSITION``
     - A write that would move the cell to ``value`` leaves its old value.
       ``value = 1`` is the failing up transition, 0 the down transition.
   * - ``ADDRESS_NONE``
     - The physical word (``row``, ``col``) is never accessed. A write to it
       is lost, and a read returns ``value`` in every bit.
   * - ``ADDRESS_ALIAS``
     - An access to word (``row``, ``col``) reaches the aggressor word
       instead. The victim word keeps its contents.
   * - ``ADDRESS_MULTI``
     - An access to word (``row``, ``col``) also reaches the aggressor word.
       A write goes to both, and a read returns the AND of the two words.
   * - ``INVERSION``
     - When a write moves the aggressor to ``aggressor_value``, the victim is
       inverted. A write that leaves the aggressor unchanged does nothing.
   * - ``IDEMPOTENT``
     - When a write moves the aggressor to ``aggressor_value``, the victim is
       set to ``value``.
   * - ``STATE``
     - While the aggressor holds ``aggressor_value``, the victim holds
       ``value``. The victim is set when the fault is injected with the
       aggressor in that state, when the aggressor is written to it, and a
       write to the victim has no effect while the aggressor stays in it.
   * - ``READ_DESTRUCTIVE``
     - A read of the victim while it holds ``value`` inverts the cell and
       returns the inverted value.
   * - ``DECEPTIVE_READ``
     - A read of the victim while it holds ``value`` returns ``value`` and
       then inverts the cell, so only the next read sees the error.
   * - ``RETENTION``
     - At a read, if at least ``hold`` cycles have passed since the last
       write to the victim's word, the cell decays to ``value``. Time runs
       from the injection until the first write.

The March run (``sc_mbist_run``) needs a ``hold`` well clear of the gaps of
the run. With ``hold`` larger than the longest gap between a write and a
later read of one cell without a pause (about ten times the memory's word
count for March SS), only the retention pause can expose the fault. The
RTL reaches a memory a few cycles later than the model at each memory and
pause, so a ``hold`` within a few cycles of a gap can give a different
result there.

March run and fail words
------------------------

``sc_mbist_run`` runs the stream on the memory models given in a handle
array, one entry per memory, with the repair words that the models hold. It
compares each read with the expected data and keeps one fail word per
failing read: memory, row, column, failing-bit mask (masked to the memory
width), element and operation. ``sc_mbist_run_fail`` reads them back in
order, and ``sc_mbist_run_fail_count`` gives the failing reads of one
memory, saturated at 65,535. Memories are tested back to back, each pause
adds ``retention`` cycles, and every selected memory ends the run at the
same time.

Redundancy analysis
-------------------

``sc_mbist_bira_clear(mem, initial)`` starts the analysis of one memory from
the initial repair, and ``sc_mbist_bira_fail(mem, row, mask)`` takes one
fail word. The model keeps the six sub-analyzers exactly as the interface
specification gives them, with the orders RRII, RIRI, RIIR, IRRI, IRIR and
IIRR. The spares of the initial repair take the first positions of their
kind and cover nothing, a fail at a row or IO of the initial repair
overflows a sub-analyzer whose next spare is of that kind, and an overflowed
sub-analyzer ignores later fail words. ``sc_mbist_bira_repair`` gives the
initial repair plus the new spares of the lowest sub-analyzer without
overflow, in free slots in ascending order, or the initial repair when all
have overflowed. ``sc_mbist_bira_overflow``,
``sc_mbist_bira_analyzer_overflow`` and ``sc_mbist_bira_new_spares`` give
the remaining outputs.

The exhaustive search (``sc_mbist_exhaustive``, and
``sc_mbist_exhaustive_last`` over the fail words of the last run) is
written independently. It tries every set of at most the free number of new
IOs among the failing bits, none of them an IO of the initial repair, and
gives every row with a failing bit outside that set a new row. The memory is
repairable when one set needs no more rows than are free and none of them is
a row of the initial repair.

Run control
-----------

``sc_mbist_session`` runs what the run control of a memory BIST run does, on
the memory models of a handle array: run 1 over the selection from the
initial repair words, the analysis of each memory, the repair decision, the
soft repair and the verify run. ``sc_mbist_session_run`` is the same for C
programs, with the outcome in a ``struct sc_mbist_outcome``. The decision is
taken for each memory on its own, as *Memory BIST units*, section "Run",
gives it:

.. list-table::
   :header-rows: 1

   * - Memory after run 1
     - Result
     - Repair word
   * - No fail
     - PASS
     - kept
   * - Every sub-analyzer overflowed
     - FAIL
     - kept
   * - Fails and new spares, repair disabled
     - FAIL
     - kept
   * - Fails and new spares, repair enabled
     - REPAIRED if the verify run passes, otherwise FAIL
     - the analysis's repair (soft repair)

The memories with a soft repair form the verify selection, whatever the
results of the other memories, and the verify run tests them alone. The
fault flag is set when any memory reports FAIL or ABORTED WITH FAILS. The
fuse record (``sc_mbist_session_fuse``) is built from the repair words in
use after the run. The first-fail record is that of run 1, or that of the
verify run when one took place. Getters give the result, the fail counts of
both runs, the overflow and new-repair flags of the RESULT register, the
repair word and the operation counts of each run, and
``sc_mbist_session_fail`` gives the fail words of run 1 in order.

``abort_after`` places an abort after that number of issued operations,
counted over run 1 and then the verify run, or -1 for none. Every issued
read is still compared and analyzed, as after a wake request or a STOP
write. The loss of the path, which drops the operations in flight, is not
modelled. A memory is tested completely when all
its operations were issued. An abort with every operation of run 1 issued
but none of the verify run counts as an abort of run 1, so no soft repair
follows it. The results follow *Memory BIST units*, section "Run":

.. list-table::
   :header-rows: 1

   * - Memory at an abort in run 1
     - Result
   * - Every sub-analyzer overflowed
     - FAIL
   * - Fails seen
     - ABORTED WITH FAILS
   * - Tested completely, no fail
     - PASS
   * - Not tested completely, no fail
     - ABORTED

After an abort in the verify run the soft repair stays applied. A memory of
the verify selection reports FAIL after a fail in its verify run, REPAIRED
when its verify run was complete, and ABORTED WITH FAILS otherwise. The
other memories keep their result of run 1. The alarm of the fault detection
is not modelled.

Random fail maps
----------------

``sc_mbist_failmap_generate(mem, kind, fuse, faulty_spares, seed,
algorithm)`` builds a map of stuck-at defects, loads it into a memory model
of its own with the map's initial repair, runs the algorithm on it and
keeps the fail words for ``sc_mbist_run_fail``. ``sc_mbist_failmap_initial``
gives the initial repair, and ``sc_mbist_failmap_verify(repair,
algorithm)`` runs again with a new repair word and returns the fail words
of the verify run.

.. list-table::
   :header-rows: 1

   * - Kind
     - Defects
   * - ``MAP_CELLS``
     - 1 to 6 stuck cells drawn from up to 4 rows and up to 4 bits, so they
       share rows and IOs
   * - ``MAP_ROWS``
     - 1 to 3 whole stuck rows
   * - ``MAP_IOS``
     - 1 to 3 whole stuck IOs, through the spare rows
   * - ``MAP_MIXED``
     - up to 2 rows, up to 2 IOs and up to 4 cells

With ``fuse`` set, the map starts from a random initial repair of up to 2
rows and 2 IOs (in one map out of eight, a single spare of a kind sits in
slot 1). With ``faulty_spares`` set, the map also has an initial repair and
1 or 2 stuck cells in its spares, placed where run 1 reads them: in a used
spare row, or in a used spare IO at a row that is not remapped. Note that a
defect in a spare that is still unused would be invisible to the analysis
and could make a repairable memory fail its verify run, which is the FAIL
result and not a fault of the analysis.

Fuse record
-----------

``sc_mbist_fuse_build`` builds the 11 words of the record from the four
repair words, and ``sc_mbist_fuse_parse`` reads a record back and returns
the fuse status: ``FUSE_BLANK`` for a blank marker, ``FUSE_LOADED``, or
``FUSE_CRC_ERROR`` for any other marker or a CRC mismatch, in which case
every repair word is 0. ``sc_mbist_crc16_word`` steps the CRC by one word,
bit 0 first, as the shift form of ``sc_crc16`` does.

Testbench memory
----------------

``dv/mbist/tb_mbist_mem.sv`` is a synchronous single-port memory for
testbenches whose storage, repair and faults are a memory model. You place
one per memory behind a collar and reach its model through its ``handle``
and the DPI-C functions.

.. list-table::
   :header-rows: 1

   * - Port or parameter
     - Meaning
   * - ``MEM``
     - memory index, which selects the geometry
   * - ``i_clk``
     - clock, every edge is one model cycle
   * - ``i_en``, ``i_we``, ``i_addr``, ``i_wdata``
     - access in this cycle
   * - ``o_rdata``
     - data of the last read, from the cycle after it
   * - ``i_repair``
     - repair word, applied before the access of each cycle

The subsystem testbench, the top-level testbench and the memory BIST
campaign place the same memory side. ``dv/mbist/tb_mbist_collars.sv`` puts an
``sc_mbist_collar`` with an idle functional port in front of each of the
four testbench memories, all on one clock, and ``dv/mbist/tb_mbist_fuse_box.sv``
answers the fuse read port. Each testbench keeps its own timing around them.
The subsystem testbench registers the test port as ``sc_top`` does, the
top-level testbench passes it through copies taken in the low phase of
``i_clk``, and the campaign connects it straight to the pins of ``sc_top``.

.. list-table::
   :header-rows: 1

   * - ``tb_mbist_collars``
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - clock of the collars and memories, reset of the collars
   * - ``i_test_req``, ``i_test_select``, ``o_test_rdata``, ``i_repair``
     - test port as at the pins of ``sc_top``, with one select, read word and
       repair word per memory
   * - ``model``
     - function that returns the model handle of a memory, -1 until the model
       exists, read from the model itself so that it holds from time 0
   * - ``inject``
     - function that injects one fault without an aggressor into the model
       of a memory, with the arguments of ``sc_mbist_mem_inject_fault``

.. list-table::
   :header-rows: 1

   * - ``tb_mbist_fuse_box``
     - Meaning
   * - ``BEYOND_RECORD``
     - word read at an address past the record, 0 unless set (the top-level
       testbench reads all ones)
   * - ``i_words``, ``i_wait``
     - record, and the cycles the box waits before each answer
   * - ``i_req``, ``i_addr``, ``o_valid``, ``o_rdata``
     - read port as at the pins of ``sc_top``, with ``o_valid`` high for one
       cycle per answer, low from power-up

``make model-mbist-mem`` checks the testbench memory. It places one per
memory, drives the stream of every built-in algorithm through them with a
different background and order per fault set, and compares the failing reads
of each memory with the model's own March run on separate models holding the
same faults. It starts from random contents, injects one fault of a
different class into each memory per set (retention with a hold of 4,500
cycles against pauses of 5,000), and ends with faulty spares under a repair.
All 28 runs must match.

Self-test
---------

``make model-mbist`` builds the model with its self-test and runs it. It
checks the layouts against hand-worked words, the streams of every
algorithm in all four orders and backgrounds (operation counts, each address
once per element, data, flags), every fault kind on hand-worked accesses,
and fault-free memories under every algorithm, background and order. It
then injects 24 single faults of each class into the four memories, runs
every built-in algorithm on every background, and prints the detection
table. It requires March SS to detect every class but retention on the
solid background, March C- every class up to state coupling, MATS+ the
stuck-at and address decoder faults, and the checkerboard with its pauses
every retention fault. The table on the solid background reads:

.. list-table::
   :header-rows: 1

   * - Class
     - MATS+
     - March C-
     - March SS
     - Checkerboard
   * - stuck-at
     - 24/24
     - 24/24
     - 24/24
     - 24/24
   * - transition
     - 14/24
     - 24/24
     - 24/24
     - 16/24
   * - address none
     - 24/24
     - 24/24
     - 24/24
     - 24/24
   * - address alias
     - 24/24
     - 24/24
     - 24/24
     - 9/24
   * - address multi
     - 24/24
     - 24/24
     - 24/24
     - 11/24
   * - inversion coupling
     - 20/24
     - 24/24
     - 24/24
     - 9/24
   * - idempotent coupling
     - 13/24
     - 24/24
     - 24/24
     - 4/24
   * - state coupling
     - 19/24
     - 24/24
     - 24/24
     - 14/24
   * - read destructive
     - 24/24
     - 24/24
     - 24/24
     - 24/24
   * - deceptive read
     - 0/24
     - 0/24
     - 24/24
     - 0/24
   * - retention
     - 0/24
     - 0/24
     - 0/24
     - 24/24

March SS misses only the retention faults, on every background, because it
has no pause. Finally the self-test draws 10,000 random fail maps for each
of the three geometries (memory 1 has that of memory 0), a quarter of each
kind, half of them from a fuse repair and a quarter with faulty spares. It
runs MATS+ on each map, requires the six sub-analyzers and the exhaustive
search to agree in every map (and again with the fail words reversed in
every tenth map), and runs a verify run with the analysis's repair on every
repairable map, which must pass. Hand-worked cases cover a field fail at a
fuse-repaired row, which takes a spare IO, a fail in a fuse-repaired IO,
which takes a spare row, three stuck IOs, a sequence that only IRRI and IIRR
survive, a word that takes several spares in one step, the fuse record round
trip, single-bit CRC errors, a blank box and a bad marker.

The run control is checked on hand-worked runs. One run over the four
memories gives one memory of each result (PASS, REPAIRED, FAIL by overflow
from a fuse repair, FAIL in the verify run through a stuck IO of a spare
row), with the verify selection of memories 1 and 3, the fail counts, the
repair words, the first fail of the verify run and the fuse record. The same
faults with repair disabled give FAIL for every memory with fails and no
change of a repair word. Twelve aborts place the abort before and after the
first failing read, at the end of memory 0, at the end of run 1, inside the
verify run and at its end.
