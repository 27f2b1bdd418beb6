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
       routed netlist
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

Limits and weaknesses
---------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Detail
   * - Equivalence of mutant M10
     - The equivalence that waives M10 was shown with a hand-run eqy check,
       which is not yet a make target.
   * - Protocol test case ``overflow_in_control``
     - Not written, because an input FIFO overflow inside a CONTROL payload
       cannot be forced from the pins without a testbench hook.
   * - Reachable values of the fault detection partitions
     - The values are proved per unit with free inputs. A value that a unit
       reaches only with inputs that ``sc_top`` never drives (for example a
       shift pulse to the tester's load sequencer while the LBIST manager
       holds the path) is listed, so a fault that produces it goes
       undetected.
   * - Flops left out of the LB_LOAD partition
     - ``chain_last_r`` and ``chain_response_r`` of the LBIST sequencer are
       in no partition, because the proof of LB_LOAD with them did not
       finish within the flow's 900 s limit. A flip of either one changes
       the unload of one pattern, which the signature compare sees.
   * - Checkpoint table
     - The 256 x 64 table carries no parity. A corrupted entry can only move
       the reported failing window, because PASS and FAIL come from the
       session's expected signature.
   * - Wake request or stop in the first two cycles of a quiesce request
     - If the acknowledge comes at the first or second edge of
       ``o_quiesce_req`` and a wake request or stop arrived in the first
       cycle of the request, scan enable can rise before the abort takes
       effect, and the controlled reset sequence then runs. The
       specification says that an abort before the acknowledge leaves the
       CUT untouched.
   * - Quiesce timeout of one cycle against a tester request
     - With QUIESCE_TIMEOUT = 1, a run whose request meets the tester's in
       the same cycle ends with cause QUIESCE instead of REFUSED.
   * - Flips that end in a reported pass
     - The fault-injection campaign (``make fault-campaign``) meets its
       target, but 14 flips that changed the outcome still ended in a
       reported pass, all with a fault-free CUT. A flip of
       ``lbist_blocked_r`` in the clock controller or ``refused_seen_r`` in
       the sequencer reports the run done about 36 cycles before the CUT
       reset sequence ends. A flip of ``cut_rst_n_r`` during the controlled
       reset releases the CUT early, and that value is reachable, so the
       alarm stays low. A flip of ``second_pulse_r`` or of the sequencer's
       ``capture_start_r`` drops or adds a capture pulse, which the stuck-at
       capture cannot see. The generated list in dv/campaign/results.rst has
       every case.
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
