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
   * - Fault detection unit (partitions of control flops, SymbiYosys
       reachability flow, parity checks, alarm)
     - Not built. ``o_fault`` is 0 and the STATUS alarm bit is 0. Parity bits
       of the configuration registers, the mask register and the dictionary
       entries are kept and checked in their units but not yet collected.
   * - CODEWORD frames (decoded data into the chains or the ring injectors,
       the stream rate rule, FIFO sizing formula, retry of CODEWORD loads,
       held runs across a pattern boundary)
     - Not built. The codeword decoder is complete and decodes CONTROL
       frames. A CODEWORD header is a frame error. Review findings DR-7 and
       DR-10 have no covering test yet.
   * - Greedy retargeting compressor in the reference model
     - Not built.
   * - LBIST stuck-at coverage of 90% in 16,384 patterns with kyupy, and the
       fault-injection campaign of 10,000 flips
     - Not run, because the LBIST manager and the fault detection unit are
       not built.
   * - coverage, formal and place-and-route targets, gate-level simulation of
       the synthesized netlist
     - Not run yet.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1

   * - Test or target
     - Reason
   * - none at the time of writing
     - 

Limits and weaknesses
---------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Detail
   * - Protocol test cases
     - The cases that the protocol models derived (``abort_zero_fill``,
       ``overflow_in_control``, ``stale_resume``, ``resume_after_commit`` and
       ``resume_hunt``, described in the protocol models document) are not
       written as top-level tests yet.
   * - Capture count
     - The capture count saturates at 65,535, after which RESUME no longer
       protects pattern order. A test program clears the counters before that.
   * - Diagnostic mode and channel overflow
     - ``o_resp`` in diagnostic mode and an overflow of the channel input FIFO
       are checked in unit tests only, not at the top level.
   * - X in simulation
     - Verilator is two-state, so X cells are modelled as random values with
       an unknown flag in the model. A leak shows as a signature mismatch.
   * - TAP reset length
     - A reset of the TAP side of the crossings alone must last at least
       three core cycles. TRST always meets this in the top, because the TAP
       stays in Test-Logic-Reset afterwards and keeps the core side blocked.
