Known issues
============

This list holds every failing test, missed target and feature that is not
built yet, with its reason. A release has none of the entries in the first
two tables.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - Place-and-route target (``make pnr``), gate-level simulation of the
       synthesized netlist
     - Not run yet. The synthesis figures of ``make synth`` are taken before
       placement.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1

   * - Test or target
     - Reason
   * - ``make synth-check``
     - The checkpoint RAM macro needs 1.04 ns of hold time at its inputs at the
       slow corner. Before placement no hold buffers drive them, so the hold
       slack of the core clock is -0.56 ns, all of it at the macro's data,
       address and enable pins (``make synth``). The hold repair of the layout
       flow is where these paths get their delay.
   * - ``make lbist-abort_before_ack``
     - A wake request or STOP taken at request edge 0 to 2 does not stop an
       acknowledge at edge 3 or earlier, and one taken at the acknowledge's own
       edge never wins. Scan enable then rises and the controlled reset
       sequence runs, although the CUT must stay untouched. Where the abort
       does win, ``o_quiesce_req`` falls at edge 4 or later instead of at the
       abort's edge. 38 of the 50 runs fail, every one in which the abort must
       win.
   * - ``make lbist-timeout_one_meets_tester``
     - With QUIESCE_TIMEOUT = 1, a run whose request meets the tester's in the
       same cycle ends with cause QUIESCE instead of REFUSED, while the tester
       takes the path. A run that times out three cycles before the tester
       asks stays busy in its release state until the tester gives the path
       back.
   * - ``make lbist-tester_clear_during_run``
     - CTRL.CLEAR of the configuration registers reaches the MISR also while
       the LBIST manager holds the path, so the session fails its compare with
       cause MISMATCH. No pass is reported.

Limits and weaknesses
---------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Detail
   * - Mutant M35
     - The row survives, so ``make mutants`` fails. It removes the wait of
       three request cycles after an abort taken before the clock controller
       has taken the LBIST request. The interface allows the request to end
       either way, and the waiver limit of two is used by M10 and M46. The
       wait needs a requirement that a test can check, or a review that finds
       it redundant.
   * - Reachable values of the fault detection partitions
     - The values are proved per unit with free inputs. A value that a unit
       reaches only with inputs that ``sc_top`` never drives (for example a
       shift pulse to the tester's load sequencer while the LBIST manager
       holds the path) is listed, so a fault that produces it goes
       undetected.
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
     - The fault-injection campaign (``make fault-campaign``) meets its
       target, but 14 flips that changed the outcome still ended in a
       reported pass, all with a fault-free CUT. A flip of
       ``lbist_blocked_r`` in the clock controller or ``refused_seen_r`` in
       the sequencer reports the run done about 36 cycles before the CUT
       reset sequence ends. A flip of ``cut_rst_n_r`` during the controlled
       reset releases the CUT early, and that value is reachable, so the
       alarm stays low. The generated list in dv/campaign/results.rst has
       every case. That page was made before the capture pulse check and the
       LB_CAPTURE partition were added, so it still lists the flips of
       ``second_pulse_r`` and of the sequencer's ``capture_start_r`` that
       dropped or added a capture pulse, and it has no flips of the check's
       own flops. ``make fault-campaign`` regenerates it.
   * - CTRL.CLEAR of the configuration registers during an LBIST run
     - The clear reaches the MISR also while the LBIST manager holds the
       path, so a tester that writes it during a run corrupts the session's
       signature. The session then fails its compare, so no pass is reported.
   * - X in simulation
     - Verilator is two-state, so X cells are modelled as random values with
       an unknown flag in the model. A leak shows as a signature mismatch.
   * - Crossing environment
     - The crossings are proved and tested with TRST low for at least three
       core cycles and TCK at most a quarter of the core clock, as the
       section "Reset of one domain alone" of the specification requires.
       A shorter TRST is not covered.
   * - LBIST coverage
     - The 1,107 faults that the 16,384 patterns leave undetected are listed
       by place in the circuit, but they have not been checked for
       redundancy.
   * - Timing
     - The synthesis figures are taken before placement with ideal clocks.
       The Gray pointers of the FIFO carry no maximum-delay constraint yet.
