Protocol models
===============

The frame, CRC and RESUME exchange between the tester and the stream receiver
is checked with two Murphi models. The first model
(``dv/protocol/frame_retry.m``) follows whole frames between the tester and
the receiver, with frames in flight on the link and errors injected by the
link and by TAP resets. The second model (``dv/protocol/resume_hunt.m``)
follows single nibbles while the receiver is in resume wait, which the first
model cannot resolve. Both are written from the *Interface specification*
(sections "Stream format", the frame sections, "MISR and compare", "Error
behavior" and "Reset of one domain alone"), not from the RTL.

Running the models
------------------

You run both models with ``make model``. The target is not part of ``make
test`` and does not run in CI. It needs Rumur (the Debian package ``rumur``)
and GCC. Each run generates a verifier with ``rumur --deadlock-detection stuck
--threads 2``, compiles it with ``-O2 -mcx16`` and runs it with a limit of 300
seconds. A missing tool, a failed compilation and a time-out all fail the
target. The results go to ``build/protocol/summary.txt`` and every run keeps
its log, with the error trace when there is one, in
``build/protocol/<run>.log``.

Besides the two models at their normal settings, the target runs variants in
which one receiver or tester rule is turned off through a constant at the top
of the model. Each variant must fail with a named property, so the checks are
shown to be able to fail.

Frame exchange model
--------------------

The tester sends a fixed stream of five items, P0 P1 C0 P2 C1. P0 to P2 are
patterns, C0 and C1 are CONTROL frames. C0 compares the MISR and then resets
it, in that payload order, and C1 compares. The tester sends P0 and P1 either
as two LINEAR frames or as one CODEWORD frame carrying two chain loads, and
every other pattern as a LINEAR frame. A CODEWORD frame follows the retry
rules of a LINEAR frame, load by load.

The link holds at most ``FLIGHT`` frames that the tester has sent and the
receiver has not taken, so the tester learns of an error only after the frames
behind the failing one are already on the way. At any moment the tester may
notice resume wait on ``o_resp[0]``, or a TAP reset. It then reads the capture
count and the control commit count from STATUS, and later sends IDLE nibbles,
a RESUME frame with those counts and the stream again from the item at
position capture count plus commit count. The model lets the tester notice
resume wait while its own RESUME is still in flight, and lets the receiver go
on between the read and the RESUME, so the counts it sends can be stale.

The receiver takes one frame at a time. Outside resume wait a LINEAR or
CODEWORD frame is captured load by load, a CONTROL frame commits, and a RESUME
frame is checked against both counts (a no-op when it matches, a frame error
when it does not). In resume wait LINEAR, CONTROL and CODEWORD frames are
dropped and a RESUME frame with matching counts ends the wait. A committed
CONTROL frame applies its effects in a separate step, and the next pattern,
CONTROL or RESUME frame waits for that step.

The following errors can happen, at most ``ERRORS`` times in one run:

.. list-table::
   :header-rows: 1

   * - Error
     - Receiver action in the model
   * - CRC mismatch at the end of a load (LINEAR, or either load of a CODEWORD
       frame)
     - Load error. The load has been shifted, so the previous response is
       unloaded. The capture is suppressed, the next unload carries no
       response and the receiver enters resume wait.
   * - load cut short by a FIFO overflow or an illegal codeword
     - Load error. The remaining shifts run with zero slices, then as
       above.
   * - error between the two loads of a CODEWORD frame, after the first load
       was captured
     - Load error. The next unload is left as it was and the receiver enters
       resume wait.
   * - bad header nibble, failed header check, or a corrupted IDLE nibble
       between frames
     - Frame error. Nothing is shifted and the receiver enters resume wait.
   * - CRC mismatch in a CONTROL frame
     - Control error. The staged effects are dropped and the receiver enters
       resume wait.
   * - FIFO overflow inside a CONTROL or RESUME frame
     - Load error. The next unload is left as it was and the receiver enters
       resume wait.
   * - RESUME frame corrupted while the receiver is in resume wait
     - The frame is not recognized (a corrupted header) or fails its CRC, and
       the receiver stays in resume wait. The model drops the frame in both
       cases.
   * - TAP reset inside a frame
     - The frame is aborted by its type (LINEAR or CODEWORD as a load error
       with zero slices, CONTROL as a control error, RESUME as a frame error)
       and the receiver enters resume wait.
   * - TAP reset, inside or between frames
     - Every frame on the link is lost, and so is every frame the tester
       sends until it notices the reset and selects CWDATA again.

The model checks these properties:

.. list-table::
   :header-rows: 1

   * - Property
     - Where it is checked
   * - every pattern is captured exactly once and in stream order
     - at each capture, against the stream position
   * - every CONTROL frame commits exactly once, in stream order relative to
       the patterns
     - at each commit, and the invariant that the taken items form a prefix
       of the stream
   * - a compare sees exactly the responses before it (the responses of all
       earlier patterns but the last, since the last MISR reset)
     - at each compare
   * - the MISR takes every captured response once and in order, never an
       unload without a captured response, and never masks a captured
       response
     - at each unload
   * - the tester always finishes, with every item taken
     - deadlock detection, the invariant on the finished state, and the
       liveness property that a finished state is reachable from every state
   * - the interesting collisions happen
     - cover points, which fail the run when missed: a load error with a frame in flight behind it, a frame
       dropped in resume wait, a refused RESUME, a RESUME accepted outside
       resume wait, an error after the first load of a CODEWORD frame was
       captured, a compare after a MISR reset, and the tester finishing after
       the last error

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Constant
     - ``frame_retry``
     - ``frame_retry_wide``
   * - ``PATTERNS``
     - 3
     - 3
   * - ``CONTROLS``
     - 2
     - 2
   * - ``FLIGHT``, frames in flight
     - 2
     - 4
   * - ``ERRORS``, errors per run
     - 2
     - 4

Two frames in flight and two errors are the smallest sizes at which an error
meets a frame in flight and a second error meets the recovery from the first.

RESUME recognition model
------------------------

In resume wait the receiver drops every nibble and starts a RESUME frame only
at a RESUME header nibble that follows at least two IDLE nibbles. The model
feeds the receiver up to 12 arbitrary nibbles of dropped frames (IDLE, RESUME
header or any other value), then the tester's ``IDLES`` IDLE nibbles and its
RESUME frame, whose ten count and CRC nibbles can also take any value. A
RESUME frame that starts inside dropped payload is taken to fail its CRC or
its counts. The invariant is that the receiver recognizes the tester's RESUME
header and checks the tester's own fields.

With ``IDLES`` at 12 the invariant holds. With 11 or fewer it fails: a dropped
payload ending in IDLE, IDLE, RESUME header starts a RESUME frame that takes
ten of the tester's IDLE nibbles as its fields, and fewer than two IDLE
nibbles are left before the tester's RESUME header, so the tester's RESUME is
dropped.

Results
-------

These figures come from ``make model``. The run times are those of the
verifiers alone. The whole target, with the generation and compilation of
nine verifiers, takes about 20 seconds.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - States
     - Rules fired
     - Time
   * - ``frame_retry``
     - no error
     - 1,499
     - 4,425
     - 0.03 s
   * - ``frame_retry_wide``
     - no error
     - 20,070
     - 94,003
     - 0.4 s
   * - ``resume_hunt``
     - no error
     - 933
     - 1,427
     - 0.01 s

Each variant below stops at its first error. Its state count depends on the
thread schedule, so only the failing property is given.

.. list-table::
   :header-rows: 1

   * - Run
     - Rule turned off
     - Failing property
   * - ``no_zero_slice_finish``
     - ``ZERO_SLICE_FINISH``: a load cut short is not finished with zero
       slices
     - compare sees the wrong responses
   * - ``mask_after_outside_error``
     - ``KEEP_UNLOAD_OUTSIDE_LOAD``: every load error masks the next unload,
       also one outside a load
     - captured response masked and lost
   * - ``resume_ignores_commits``
     - ``RESUME_CHECKS_COMMITS``: RESUME checks the capture count only
     - CONTROL frame committed out of order or twice
   * - ``resume_before_commit``
     - ``RESUME_WAITS_FOR_COMMIT``: RESUME is checked while the effects of a
       committed CONTROL frame are still being applied
     - CONTROL frame committed out of order or twice
   * - ``resume_hunt_eleven_idles``, ``resume_hunt_two_idles``
     - ``IDLES`` at 11 and at 2
     - tester's RESUME is recognized

Decisions
---------

On each point below the models had to fill a gap in the specification or
choose between two readings of it. The models use the reading given here.

#. The capture decision of a pattern, and with it the capture count, is final
   at its last CRC nibble, before any nibble of the next frame is taken.
#. A RESUME frame compares its counts only after every capture and every
   commit of the frames ahead of it has been counted, including a CONTROL
   frame whose effects are still being applied. Without this rule a stale
   RESUME is accepted and a CONTROL frame commits twice (``resume_before_commit``).
#. A CONTROL frame whose CRC matched commits in full even if an error behind it
   sends the receiver to resume wait. The tester sees it in the commit count
   and does not send it again.
#. A load error masks the next unload only when the failing frame has shifted
   a load, in full or finished with zero slices. A FIFO overflow inside a
   CONTROL or RESUME frame, and an error between two loads of a CODEWORD
   frame, leave the next unload as it was, as the sections "Channels",
   "Errors in a CODEWORD frame" and "Error behavior" give. If every load
   error masked the next unload, the response of the last captured pattern
   would never be compacted (``mask_after_outside_error``).
#. A FIFO overflow in the warm-up of a LINEAR frame is finished with zero
   slices, as the error table gives for an error before the last load shift
   and the section "Channels" gives for an overflow anywhere in a LINEAR
   frame. Leaving the chains alone would also keep the MISR correct, but the
   testbench must know which of the two to expect.
#. A TAP reset puts the receiver in resume wait only when a TAP-sourced frame
   is in progress. Between frames the receiver stays in header hunt. Because
   the tester cannot tell the two apart, it reads the counts and sends IDLE
   nibbles and RESUME after every TAP reset. A RESUME outside resume wait is a
   no-op when its counts match.
#. The tester may look at ``o_resp[0]`` and STATUS at any time, also while its
   own RESUME is in flight. The counts in RESUME make a RESUME sent on stale
   information harmless (``resume_ignores_commits``).
#. The tester sends at least 12 IDLE nibbles before a RESUME frame, not two
   (RESUME recognition model).
#. MISR_RESET, like the compare, acts after every unload shift issued before
   the CONTROL frame's header.
#. CODEWORD frames are modeled as the section "CODEWORD frame" describes them
   with the chains as destination. A resent CODEWORD frame starts at the
   first pattern not taken, with an empty decoder (no held run and no partial
   slice), so the compressor must encode it afresh.
#. A header nibble is corrupted by one flipped bit at most, so it never
   becomes another header or IDLE.

What the models leave out
-------------------------

* Nibble timing, the capture window, the unload pipeline latency and the
  receiver's stalls, apart from the wait for CONTROL effects. A compare or a
  MISR reset is taken to see every unload issued before its frame.
* A RESUME frame built by chance from dropped payload that passes its CRC
  and matches both counts. It would end resume wait in the middle of a dropped
  frame. A payload that carries both current counts after two zero nibbles and
  a ``4'hc`` still passes the CRC with a probability of only 2^-16
  (``top-short-false_resume`` sends such a payload).
* Headers corrupted by more than one bit, and CRC or check collisions.
* Nibbles dropped by a full CWDATA FIFO (the overrun flag). The tester must
  pace TDI so that this never happens.
* Core resets, ownership changes, clearing CTRL.ATE_EN in mid-frame and
  CTRL.CLEAR.
* Mask register values, dictionary contents and X masking. They follow from
  the order of captures and commits that the model checks.
* Counter widths. The capture count wraps modulo 65,536 and the commit count
  modulo 256, and RESUME compares the wrapped values. Order is protected
  because far fewer frames than that are ever in flight
  (``top-short-capture_wrap`` retries on both sides of the wrap).

Test cases
----------

Every counterexample above is a top-level test, and all five pass in ``make
top``. A stream that meets the rate rule never overflows the input FIFO inside
a CONTROL payload, so ``top-short-overflow_in_control`` forces the overflow in
the testbench: it holds the link from the channel FIFO to the receiver after
the tenth nibble of C0 until the FIFO is full, and releases it in the cycle of
the sample that overflows, so exactly one nibble is lost. The model takes the
nibbles the receiver took, then the overflow, then the rest of the frame
without the lost nibble. In ``top-short-resume_hunt`` the resent P1 also
starts a false RESUME, so the frame error count rises by two, on which the RTL
and the model agree. Each test streams the frames from the tester's side and
checks STATUS, the MISR and every compare against the reference model.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected result
   * - ``top-short-abort_zero_fill``
     - TAP source. P0 and P1 as LINEAR frames, TRST in the middle of P1's
       load, then 12 IDLE nibbles, RESUME (1, 0), P1, C0 (compare, then
       MISR_RESET), P2 and C1 (compare).
     - One load error. P0's response is compacted in full by the zero-slice
       shifts and the resent P1 load is unloaded masked. Both compares pass,
       capture count 3, commit count 2.
   * - ``top-short-overflow_in_control``
     - Channel source. P0, P1, then C0 (compare, MISR_RESET and MASK) with an
       input FIFO overflow inside its payload, then 12 IDLE nibbles, RESUME
       (2, 0), C0, P2 and C1.
     - One load error and no control error, overrun or shift after the
       overflow. C0 is not committed the first time, so the commit count, the
       compare flags and the mask register are unchanged and resume wait is
       set. P1's response enters the MISR during P2's load, not masked. Both
       compares pass, capture count 3, commit count 2.
   * - ``top-short-stale_resume``
     - P0, P1, a bad header nibble (``4'h1``), 12 IDLE nibbles, RESUME
       (2, 0), C0, then 12 IDLE nibbles, RESUME (2, 0) and C0 again, then
       12 IDLE nibbles, RESUME (2, 1), P2 and C1.
     - The first RESUME is accepted and C0 commits once. The second RESUME
       is refused as a frame error and the second C0 is dropped. The third
       RESUME is accepted. Commit count 2, the MISR is reset once and both
       compares pass.
   * - ``top-short-resume_after_commit``
     - P0, P1, C0 carrying eight effects, followed at once by a bad header
       nibble, then 12 IDLE nibbles and RESUME (2, 0) as early as the
       stream allows, then RESUME (2, 1) after 12 more IDLE nibbles, P2 and
       C1.
     - C0 commits once. RESUME (2, 0) is refused, because C0 is counted
       before the check. RESUME (2, 1) is accepted and both compares pass.
   * - ``top-short-resume_hunt``
     - P0 with a corrupted CRC nibble, followed by P1 whose last three load
       nibbles are ``4'h0``, ``4'h0``, ``4'hc``, then 12 IDLE nibbles and
       RESUME (0, 0), P0 and P1. A second run sends only two IDLE nibbles
       before the RESUME.
     - With 12 IDLE nibbles the RESUME is accepted and both patterns are
       captured once. With two the RESUME is lost, resume wait stays set and
       the frame error count rises by one for the RESUME frame started inside
       P1's dropped load.
