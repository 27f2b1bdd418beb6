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
   * - In-system LBIST manager (APB4 register file, four session
       descriptors, ``i_lbist_start``, quiesce timeout, wake and watchdog
       abort, controlled reset sequence, checkpoint table in ``sc_ram_1p``,
       diagnosis re-run, ``o_irq``)
     - Not built. APB4 accesses complete at once with ``PSLVERR``, the LBIST
       TAP register answers with the error bit, ``i_lbist_start`` and
       ``i_wake_req`` are ignored and ``o_irq`` is 0. Review findings DR-5 and
       DR-6 have no covering test yet.
   * - MISR checkpoints every 256 patterns and ring seeding as the LBIST PRPG
     - Not built (the ring has the seed port, which is tied off).
   * - Fault-injection campaign of 10,000 flips in the control flops during
       LBIST sessions
     - Not run, because the LBIST manager is not built.
   * - Fault detection over the slice assembler of CODEWORD frames
     - The control flops of ``sc_lpct_slice`` (buffer pointers, pending CRC
       and mask flags, frame and start flags) are in no partition yet, so a
       flip there is not detected.
   * - coverage and place-and-route targets, gate-level simulation of the
       synthesized netlist
     - Not run yet.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1

   * - Test or target
     - Reason
   * - ``make coverage``, two exclusions of dv/coverage_waivers.txt
     - The ``unreachable`` entries for the default arms of sc_occ and
       sc_lpct_rx name lines 257 and 473, but the arms now start on lines 258
       and 490. The entries match no point, so the target fails, and the two
       arms count as missed (1,632 of 1,635 lines and 712 of 714 branches).
       Every cover point but the pending one is hit.
   * - CI run time
     - The requirements aim at ten minutes for lint, elab and test. On a
       clean clone, ``.ci/run`` with ``make -j2 lint elab test mutants`` took
       19 minutes 16 seconds, of which lint, elab and test took about 15 and
       the mutant runs the rest.
   * - ``top-short-core_reset_mid``, ``top-short-core_reset_tap``,
       ``top-short-random_mix``
     - The APB4 transfers of these tests still expect the completer that
       answered every access with ``PSLVERR`` and zero read data before the
       LBIST register file was built. The register file now answers as the
       section "Register file" of the specification gives, so the tests stop
       at their first APB access. Their expectation must follow the register
       map.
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
       reaches only with inputs that ``sc_top`` never drives (for example the
       LBIST request) is listed, so a fault that produces it goes undetected.
       reaches only with inputs that ``sc_top`` never drives (for example a
       shift pulse to the tester's load sequencer while the LBIST manager
       holds the path) is listed, so a fault that produces it goes
       undetected.
   * - Diagnostic mode
     - ``o_resp`` in diagnostic mode is checked in unit tests only, not at the
       top level.
   * - X in simulation
     - Verilator is two-state, so X cells are modelled as random values with
       an unknown flag in the model. A leak shows as a signature mismatch.
   * - TAP reset length
     - A reset of the TAP side of the crossings alone must last at least
       three core cycles. TRST always meets this in the top, because the TAP
       stays in Test-Logic-Reset afterwards and keeps the core side blocked.
   * - Timing
     - The synthesis figures are taken before placement with ideal clocks.
       The Gray pointers of the FIFO carry no maximum-delay constraint yet.
