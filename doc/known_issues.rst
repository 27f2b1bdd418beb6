Known issues
============

This list holds every failing test, missed target and feature that is not
built yet, with its reason, and the limits of the design that you should know
before you use it.

Features not built
------------------

Every unit of the requirements is built, and so is the IEEE 1687 instrument
network, the first of the later hardware features. The memory BIST with
repair is built and connected in ``sc_top``: its ports and their flops, the
power-on reset, the register page 1, the TDR behind SIB_MBIST, the third
owner of the scan path, the fault line and the interrupt, and its control
flops are in the partitions of the fault detection with parity over the
repair words, the user algorithm and the configuration. One redundancy
analyzer serves the four memories in turn. The latest layout of ``sc_top``
meets every layout target, but it was made before the last change of the
LBIST sequencer, as listed below.

Toggle-limited low-power shift, launch-on-shift transition test and
deterministic top-up reseeding are not built.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1

   * - Test or target
     - Reason
   * - ``make pnr`` on the current version
     - Not run. Layout run 16 (*Verification*, section "Layout"), made by
       ``make pnr`` on the version before the last change of the LBIST
       sequencer, met every target of ``make pnr-check`` and passed ``make
       gls``. The change makes the window count of PROGRESS follow the
       checkpoint of the MISR alone, in rtl/sc_lbist_seq_load.sv. Its
       synthesis passes ``make synth``, but it has not been laid out, so the
       layout figures and the gate-level run of the layout netlists are
       those of run 16.
   * - ``make pnr-collar``, fanout of the clock root
     - The collar's layout routes every net with no route, DRC or antenna
       violation and meets setup and hold at both corners, but the root
       buffer of its clock tree drives 16 buffers against the fanout limit
       of 8, so ``make pnr-collar`` and with it ``make pnr`` fail. Two runs
       were made, the second with the clock tree settings of ``sc_top``
       (at most 6 sinks per leaf buffer and a buffer at every branching
       point 10 um apart), and both left the same root. The next step is a
       smaller sink cluster or a buffer list without the largest buffer,
       so that the tree gets a second level.
   * - ``.ci/run``, run time
     - The six targets of the test command aim at half an hour on an
       eight-core machine. ``.ci/run`` on a clean clone of this version, with
       an empty HOME, passed in 3,683 s (61 min 23 s) beside a layout run.
       The time is the sum of the work. The memory BIST testbench takes
       several minutes of C++ compilation, each mutant row rebuilds its own
       copy (4,169 s of row runs), and make starts a target whose
       prerequisites are done only after every other job it can start, so
       the tests of the shared builds of ``make test`` and the mutant rows
       wait for the first jobs of all six goals.

Limits and weaknesses
---------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Detail
   * - ``abort_window_end`` checks at L = 1
     - With L = 1 only chain group 0 is unmasked and its cells are stuck in
       every capture, so SIGNATURE and CHECKPOINT stay 0 and their checks
       at L = 1 cannot see a wrong signature. The WINDOW checks at L = 1 and
       every check at L = 2 can. The watchdog sweep runs with L = 2 alone,
       because the test infers from SIGNATURE whether the last shift was
       compacted.
   * - Memory BIST TDR and a misaligned word
     - The register-access TDR rejects every word with a new tag that has
       shifted fewer than 48 times since Capture-DR, but a word of 48 shifts
       or more is judged by its check field alone. A scan of a longer path
       that is abandoned by five TMS high, or that is longer than the path,
       leaves a misaligned part of the bit stream in the TDR, and when that
       holds the other tag its check field matches by chance for 1 in 256
       random words, which then goes out as a register access. ``make
       unit-mbist_tdr`` runs 900 such scans and checks each against its own
       CRC. Use TRST to abandon a long scan through the open TDR.
   * - APB4 requesters of the campaign testbenches
     - The two fault-injection campaign testbenches (dv/campaign and
       dv/campaign_mbist) keep their own APB4 requester. They sample 1 ns
       after the falling edge, where a flip made at that edge is already
       visible, and they record a wrong number of wait states after a flip as
       a changed outcome instead of failing. The shared requester of
       ``sc_top_if`` samples at the falling edge and has no setting for that
       delay yet.
   * - Failure paths of the APB4 requester
     - The requester of ``sc_top_if`` ends the simulation with ``$fatal`` on a
       time-out and on an unknown ``PREADY``, ``PSLVERR`` or read value, so no
       target of ``make test`` can pass through these paths, and
       ``unit-apb_requester`` checks only the transfers that complete. In
       Verilator, which is two-state, the checks of unknown values never fire.
   * - Memory BIST flips that end in PASS or REPAIRED
     - ``make fault-campaign-mbist`` ends 1 of its 1,574 outcome-changing
       flips in a reported REPAIRED with another repair word than the golden
       run, and the verify run passed with that word. It is flip 1196, bit 0
       of ``row_new_r`` of sub-analyzer 0 of the shared analyzer, early in
       run 1 of memory 3. The flag marks the first spare row as taken for
       row 0, the row number that the sub-analyzer still holds. That gives a
       value that MB_BIRA_ROWS lists as reachable, and the row numbers of the
       sub-analyzers are data without a check. The sub-analyzer then
       repairs the stuck cell of row 11 with the second spare row and the
       failing bit 18 of row 78 with a spare IO, where the golden run spares
       rows 11 and 78. The memory is repaired, but one spare row is spent on
       a good row.

       Every detected flip, also one that would not have changed the result,
       changes the outcome through STATUS.ALARM, so the sequencer checks
       raise the count of outcome-changing flips as well as catching the
       misses. Counted over the 64 outcome-changing flips without the alarm,
       the miss is 1.56%. *Memory BIST fault-injection campaign results*
       lists every flip.
   * - Sequencer checks
     - Each parity group of the sequencer has one parity bit, so two bits
       flipped in one group in the same cycle pass unless a range or
       consistency check sees the result. A flip that the next values take
       up gives an error of one cycle, which the fault detection must latch.
       The element checks assume that the configuration holds during a run,
       as the register file ensures by refusing those writes while busy.
   * - Sequencer checks and the watchdog test
     - The watchdog test of ``make mbist`` stalls the sequencer by holding
       ``pause_left_r``, which the step parity reports in every cycle of the
       hold. That testbench drives the alarm input itself, so its run still
       ends by the watchdog. In ``sc_top`` the alarm ends such a run before
       the watchdog does, and only a stall that keeps every parity group
       consistent (a held ``pause_left_nxt``, which ``make unit-mbist_seq``
       shows raises no check error) reaches the watchdog.
   * - Assertions before the first clock edge
     - The reset synchronizers of ``sc_top`` take the resets only at the first
       clock edge, so at that edge an assertion that only the synchronized
       reset disables judges the simulator's random initial state. The fuse
       loader enables its assertions only after it has seen the power-on
       reset, but the other units have no such guard. The top-level
       testbench therefore holds every assertion off for its first three
       clock edges. Without that hold, ``make top-short-config_access`` with
       Verilator seed 7 fails ``a_dict_limit`` of ``sc_lpct_ctl`` at the
       first edge.
   * - Reachable values of the fault detection partitions
     - The values are proved per unit with free inputs. A value that a unit
       reaches only with inputs that ``sc_top`` never drives (for example a
       shift pulse to the tester's load sequencer while the LBIST manager
       holds the path) is listed, so a fault that produces it goes
       undetected.
   * - Flops in no partition
     - The flops of the capture pulse check, the request and answer flops of
       the APB4 completer and the second CUT reset timer are in no partition.
       A flip of the timer is caught by the timer comparison. The completer
       loads its request flops in every setup phase and its answer flops in
       every cycle, so a flip outside a transfer is overwritten before it is
       used, and a flip of the page flag there at most holds a TAP access for
       a cycle. In a transfer the page flag, the verdict, the read flag and
       the ``write`` and ``word`` fields decide whether the transfer reaches
       the register file, whether it is refused, which register it reads and
       whether it writes, and the ready and error flags end a transfer early
       or late or refuse it. A flip there drops or refuses the transfer,
       turns a read into a refused write, reads another register or changes
       the wait states of one transfer. These flops are control state, and
       the fault-injection campaign flips all of them and the ``strobe`` and
       ``word_select`` fields, but not the write data or the read data. In
       ``make fault-campaign``, 16 flips of the front end make a STATUS poll
       read BUSY as 0, so those runs end without a verdict. The flips of the
       error flag are described under "Flips that end in a reported pass".

       Of the memory BIST, these flops are in no partition:

       - ``mem_first_r``, ``mem_end_r`` and ``last_r`` of the sequencer.
         Among themselves and with any other flop of the sequencer, some of
         their values are reached only after a sweep through a whole memory
         of 2,048 or 4,096 words (the end of a memory that is not the last
         one), which pdr does not reach within the flow's limit. A flip of ``mem_end_r`` in a run can mark a memory as
         tested before its last operation, so an abort after it reports PASS
         for a memory that was not tested to the end. The three flags carry
         the step parity of the sequencer checks.
       - ``has_next_r``, ``down_r``, the current and next element
         (``elem_r``, ``next_elem_r``, ``next_element_r``), the address
         counters and the pause count of the sequencer. They are copies of
         the configuration or count addresses, every value is reachable with
         the algorithm as a free input, and the parity of USER_ELEMENT ends at
         the register file. A flip changes the operations or the addresses of
         the element in progress, and the memory is tested with another
         sequence than the one configured. These flops carry the parity
         groups of the sequencer checks, whose error reaches the fault
         detection.
       - ``fault_r`` and the edge detector of ``i_mbist_start`` in the run
         control, and the valid bits of the compare pipeline and
         ``first_valid_r`` of the comparator, whose inputs reach every
         combination. The quiesce, watchdog and fail counts, the fail words
         and the first-fail record are data.
       - The row and IO numbers of each sub-analyzer, which are data. The
         initial repair of each analyzer carries a parity bit instead.
       - ``staged_valid_r`` and the staged repair words of the fuse unit,
         which the parity over each staged word and its pending flag covers,
         and ``stage_mem_r`` and ``stage_repair_r`` of the register file,
         which are read only with the stage pulse and reloaded by every
         stage write. The REPAIR_LO half held in the register file carries
         parity of its own.
       - ``parity_r`` and ``parity_error_r`` of the repair words in the fuse
         unit, because the repair word parity check covers them. A flip of a
         parity bit is a mismatch, and the error flag drives the alarm. They
         are reset by the power-on reset only, so they could not share a
         partition with the staged flags, which the core reset also resets.
       - The parity bits of the staged words, of the analyzers' initial
         repairs, of the verify selection and of the sequencer's flop
         groups, and the copy of the stage pulse, each of which its own check
         covers, and the sequencer's check error flop, which is read only by
         the fault detection.
       - The fuse read word, CRC and record flops, which the CRC check
         covers, the TDR flops in the TCK domain, which is not the clock of
         the fault detection unit, like the TAP's own flops, and the collars,
         which sit at the memories outside ``sc_top``.
   * - Power-on reset of the TAP domain with TCK running
     - ``i_por_n`` is released asynchronously to TCK, as TRST is. With TCK
       stopped, or with TMS high, every TAP-side flop loads its reset value
       at the next edge, so the release is safe. A TCK edge with TMS low
       close to the release of ``i_por_n`` can leave the controller in
       Test-Logic-Reset or move it to Run-Test/Idle, so the specification
       asks for TMS high then, as IEEE 1149.1 does for TRST.
   * - Power-up tests in Verilator
     - Verilator starts every flop at a random value and has no X, and an
       asynchronous reset that is low from time 0 never sees a falling edge.
       The power-up tests of the top-level testbench therefore drive
       ``i_rst_n`` and ``i_por_n`` high for the first 1 ns and then low. The
       OpenOCD harness drives ``i_por_n`` from its SRST signal, so an
       SRST there resets the TAP domain as well.
   * - Merged equal flops
     - Synthesis merges flops that always load the same value. These merges
       change no check:

       - ``u_cwdec.active_r`` with ``u_lpct.u_regs.snap_valid_r``, across
         two partitions, where a flip shows in both
       - the two TAP reset synchronizers of ``sc_top`` and the memory BIST
         TDR
       - the top bit of the stream FIFO's binary and Gray pointers
       - the write data of ``mem_test_req_r`` in ``sc_top`` with the
         expected data of the memory BIST compare, neither of which is under
         a parity group
   * - Partition flops that no check reads
     - The reachable values of some partitions take every value of some of
       their flops, so the partition check does not read those flops, in
       the RTL as in the gates: ``ring_r`` of SLICE, ``unload_pending_r`` of
       LB_CAPTURE, three flops of LB_COMPARE, the start, stop, done and fail
       flops of LB_CONTROL, two flops of LB_TAP and the overflow flag of
       sub-analyzer 5 in MB_BIRA_IOS. The netlist check requires only that
       each partition check reads at least one of its flops.
   * - Owed capture decision in the proofs
     - The SymbiYosys harnesses of the clock controller tie
       ``i_capture_owed`` to 0, so the hold of the release for an owed
       capture decision is checked by the SVA of ``sc_occ`` and
       ``sc_lpct_seq`` and by the unit and top-level tests, not by a proof.
   * - ATE_EN release sweep
     - ``make top-short-release_sweep`` places the CTRL write by the measured
       delay from Update-DR to the fall of ``o_scan_en`` and holds Update-DR
       at one phase of the core clock. Its loads of two shifts leave most
       chain cells as they were, so the CUT and the model both start from
       zero chains.
   * - Capture that never starts
     - A flip of the LBIST sequencer's ``capture_start_r`` in the cycle of a
       capture request drops the capture. Scan enable stays high and no
       capture window opens, so the capture pulse check has nothing to
       count. The session waits for the capture until the watchdog aborts it
       with cause WATCHDOG, so no pass is reported, but the alarm stays low.
   * - Tester captures after a short load
     - The capture pulse check requires a whole load of L shifts before a
       capture only in LBIST operation. An extra tester capture window with
       the configured pulse count is not reported.
   * - Checkpoint table
     - The 256 x 64 table carries no parity. A corrupted entry can only move
       the reported failing window, because PASS and FAIL come from the
       session's expected signature.
   * - Flips that end in a reported pass
     - ``make fault-campaign`` meets its target with 3 misses in 5,995
       outcome-changing flips. They are listed with their registers in
       *Fault-injection campaign results*. All three are flips of
       ``u_apb_fe.error_r`` (flips 541, 2382 and 9445) that answer one
       STATUS poll with ``PSLVERR``. The error flag of the registered APB4
       answer is in no partition, and the run and its report are those of
       the golden run. All three were on a fault-free CUT, and no flip
       turned a detected defect into a pass.
   * - Capture request flag flipped between sessions
     - A flip of the LBIST sequencer's ``capture_pending_r`` while no
       capture is requested, in the quiesce state or after a session, holds
       the run in state NEXT until the drain limit of 255 cycles aborts it
       with cause WATCHDOG. The alarm stays low, because the flag is legal in
       NEXT after a re-run stopped at a checkpoint mismatch. After the last
       session the abort changes no RESULT, as every session has ended, and
       only the later end of the run and its CUT reset show the flip.
   * - Refusals during an LBIST run
     - The refused flag of STATUS is set both by a refused request for the
       path and by a refused tester command, so only the error bit of a
       CONFIG write tells the two apart. A CONTROL frame sent through CWDATA
       during a run shows only in the overrun bit of the CWDATA capture. A
       MASK write in the cycle before the LBIST manager takes the path is
       accepted and then overwritten by the session.
   * - TAP response time of the LBIST registers
     - A TAP access waits through both access cycles of an APB read of
       TABLE_DATA, so its response can take three core cycles instead of
       two. The TAP side waits for the response without a time limit.
   * - X in simulation
     - Verilator is two-state, so X cells are modelled as random values with
       an unknown flag in the model. A leak shows as a signature mismatch.
       The gate-level tests in Icarus Verilog start every flop at X.
   * - Crossing environment
     - The crossings are proved and tested with TRST low for at least three
       core cycles and TCK at most a quarter of the core clock, as the
       section "Reset of one domain alone" of the specification requires.
       A shorter TRST is not covered.
   * - LBIST coverage
     - The 1,107 faults that the 16,384 patterns leave undetected are listed
       by place in the circuit, but they have not been checked for
       redundancy.
   * - Proof time of the FIFO progress property
     - The unbounded proof of the FIFO's progress bound is the longest proof.
       It took 546 s in the ``.ci/run`` of this version (load average about 8
       on eight cores). pdr runs without its anytime
       schedule, so the proof does the same work on every run and only its
       wall time grows with the load. Each proof is allowed 3,600 s. A machine
       loaded several times more can still time it out, which fails ``make
       formal``.
   * - Memory BIST result after an overflow and a wake request
     - The run control latches FAIL as soon as every sub-analyzer of a memory
       has overflowed, and an abort never changes a FAIL, as the
       architecture states. A wake request after an overflow in run 1 so
       leaves that memory at FAIL rather than ABORTED WITH FAILS. Both drive
       the fault line. ``make mbist-wake_overflow`` checks FAIL there, and
       ``make mbist-wake_fails`` checks ABORTED WITH FAILS for a memory with
       repairable fails at the abort.
   * - Retention faults and March SS
     - March SS has no pause, so it detects none of the data retention faults
       of the model (0 of 24 in ``make model-mbist``, 0 of 12 on the RTL on
       each of the four memories in ``make mbist-detection``). Only the
       checkerboard algorithm with its retention pause detects them (12 of 12
       on each memory in ``make mbist-detection``).
   * - Fuse box of the memory BIST testbenches
     - An address past the 11-word record reads all ones in the top-level
       testbench, where an assertion also stops the test, and 0 in the
       subsystem testbench and the memory BIST campaign. There a stray read
       past the record looks like a blank word and shows only through the
       fuse status it causes. The top-level testbench counts the words the box
       answers (``fuse_reads``), but no test compares that count, so the
       number of fuse reads in a power-on is not checked.
   * - First fail of a repaired memory
     - The first-fail record is cleared at the start of the verify run, so
       after a repaired run it shows the verify run's first fail, and the
       first fail of run 1 is lost. The fail counts of both runs are kept.
   * - Verify runs of the random fail maps
     - The repair target asks that every repaired memory of the 10,000
       random fail maps per geometry passes the verify run. ``make
       unit-mbist_bira`` compares the RTL's decision with the exhaustive
       search on all 40,000 maps but runs no verify run, ``make
       model-mbist`` runs the verify run of every map in the model only, and
       the RTL runs run 1, the soft repair and the verify run on 46 maps
       (``make mbist-random_maps``). The verify run over all maps is not
       measured on the RTL.
   * - Two start pins in one cycle
     - The specification orders requests that reach the clock controller in
       one cycle (tester, memory BIST, LBIST) and says that at key-on the
       memory BIST runs first, but it gives no cycle count from
       ``i_mbist_start`` or ``i_lbist_start`` to the clock controller.
       ``make top-short-mbist_start_tie`` raises both pins in one cycle and
       requires the memory BIST to win. Starts one or two cycles apart,
       where the order may turn, are not tested.
   * - Line checks in the memory BIST tests through ``sc_top``
     - The functional-side model's cycle-by-cycle check of ``o_fault`` and
       ``o_irq`` is off in the memory BIST tests, because it follows only
       the LBIST and alarm expectations. ``o_fault`` is checked in every
       cycle by the memory side while a test expects no fault, and otherwise
       at the test's own reads, and ``o_irq`` only where a test waits for it
       or reads it.
   * - Alarm test through ``sc_top``
     - ``make top-short-mbist_alarm`` raises the alarm by flipping a SIB
       update cell, so the alarm comes from the network's parity and not
       from a memory BIST partition or register parity, which the unit tests
       and the fault-injection campaign cover. Every assertion of the
       testbench is off for about 30 cycles from the flip until a TAP reset
       restores the cell, because ``sc_ijtag``'s own assertions reject the
       flipped cell and Verilator's ``$assertoff`` ignores its scope
       argument.
   * - Tester readout in PDL
     - The network model answers a register-access read with the last value
       written to that word, so a PDL ``iRead`` of RESULT, FAIL_COUNT,
       REPAIR or FUSE_RECORD cannot carry the value that the memory BIST
       model expects. ``make top-short-mbist_ijtag_record`` therefore reads
       those words with the testbench's own scans in the TDR format, not
       through the retargeter.
   * - ICL and PDL of the instrument network
     - icl/sc_ijtag.icl and icl/sc_ijtag.pdl are compared with a fresh
       generation by ``make ijtag-tables-check``, but no ICL or PDL tool reads
       them. The network tests use the project's own retargeter in the C
       model, which reads the generated topology header, not the ICL.
   * - Size of the top level
     - ``sc_top`` has 875 lines of logic (lines that are neither blank nor
       comments, before its assertions), past the split at about 600 lines
       that the house style asks for. 493 of them are port connections of its
       unit instances, and most of the rest are the scan-path owner
       multiplexers. Every other hand-written unit has at most 530.
   * - Reset styles of the crossing units
     - ``sc_xside``, ``sc_xhs`` and ``sc_afifo`` choose between an
       asynchronous and a synchronous reset for each of their flop groups
       with a generate branch and two ``always_ff`` blocks. One small
       register unit with the reset style as a parameter would serve all of
       them. The crossing proofs must be rerun after that change.
   * - Timing of ``make synth``
     - The synthesis figures are taken before placement with ideal clocks.
       ``make pnr`` gives the figures after routing, with the clock tree.
   * - Port budgets of ``make mbist-syn``
     - The verdict of an APB4 setup phase passes through the memory BIST
       page without a flop, so syn/sc_mbist.sdc times the page and the
       resets of ``sc_mbist`` with the budgets of their drivers and loads in
       ``sc_top``. The setup phase and PENABLE arrive 5.5 ns into the cycle,
       the resets, the page valid flag and the access phase 1.0 ns, and the
       answer must leave 1.5 ns before the edge. These figures hold for the
       APB4 front end and reset synchronizers of ``sc_top`` and must follow a
       change there. ``make synth`` times the whole path in ``sc_top``.
