.. ============================================================================
.. design_review.rst : faults found in the architecture and their fixes
.. ============================================================================

=========================
Violet-PWM Design Review
=========================

1 Method
========

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. Each worked concrete cases through the
plan and reported only faults that a failing case shows. A second reading of
the plan against the requirements added the cases of section 3. The fixes are
part of the Violet-PWM Interface Specification.

The covering test names a test of the unit testbenches (``unit/NAME``) or of
the system testbench (``sys/NAME``), as run by ``make test``.

2 Plan review
=============

The faults found in the plan are listed below.

.. table:: Plan review

   ===  ===============================================  ========  ======================================  ===========================
   ID   Failing case                                     Severity  Fix                                     Covering test
   ===  ===============================================  ========  ======================================  ===========================
   R1   Minimum pulse judged on the pulse, not the       serious   clamp on each leg's own on-time         unit/modgate (r1),
        legs: triangle, DT 100 ns, MIN_PULSE 50 ns,                (section 10.2)                          sys/pulses
        D·T 60 ns turns the high side on after its
        own off edge, so both legs conduct
   R2   A clamped period sent no edges, so the legs      serious   edges start from the level each leg     unit/modgate (r2)
        kept the previous period's levels (50 % then               holds at the valley; a clamped period
        100 %, or 100 % back to 50 %)                              drives its level from the valley
   R3   Two pending edges per leg lose one in triangle   serious   three pending edges per leg, overflow   unit/modgate (r3)
        mode at T = 480 cycles, DT_L = 20 cycles,                  assertion
        D·T = 450 cycles
   R4   An edge exactly on the closing window boundary   serious   receiver held RX_HOLD cycles past the   sys/window_edges
        reached the receiver after it was powered                  window, acceptance from the timestamp
        down and was counted as a miss
   R5   A module reset alone could not calibrate its     serious   each node calibrates the hop below it,  not built yet (chain)
        upstream hop, because the upstream responder's             the request follows a SYNC frame
        receiver was off                                           flagged CAL_FOLLOWS
   R6   Frames forwarded before hop calibration pulled   serious   CORR_VALID flag; after lock a frame     sys/corr_invalid
        downstream modules by the missing hop delay                without it holds the servo
   R7   Residence and turnaround counted on the local    serious   conversions to and from master time     unit/servo (conversion)
        clock leave about 400 ps per hop at 200 ppm                with the frequency estimate y
   R8   The cold-start step taken from the saturated     serious   step from the full 32-bit difference    unit/servo (step_r8)
        18-bit error left 41 µs to the PI loop at
        100 kHz, M = 16
   R9   A frame judged after the next local boundary     serious   expected sequence and boundary time     sys/long_chain_seq
        looked like a sequence jump at M = 7 on four               latched when the window starts
        hops
   R10  Added phases on one module started while a       serious   added phases start at a period every    unit/planner (respread)
        staying phase on another module was still                  module computes from N_old and N_new
        slewing through their offsets
   R11  Servo sign made a late carrier later             minor     e positive when the local carrier is    unit/servo, sys/lock_cold_m16
                                                                   early
   R12  Fast track gains break the holdover budget at    serious   track poles no faster than 1 − 1/16     sys/holdover_16,
        hop 4 (0.73 ns 1 σ after 16 frames at poles                per frame, reset gains meet it          dv/scripts/dlsim.py
        of 1 − 1/4)
   R13  TIME_W = 27 + FINE_W is 33 bits at FINE_W = 6    minor     TIME_W = 32 at every FINE_W             lint and unit tests at
                                                                                                           FINE_W = 6
   ===  ===============================================  ========  ======================================  ===========================

A reviewer's holdover frequency limit of 3.9 ppb was checked and not taken,
because 1 ns over 256 µs is 3.9 ppm.

3 Second review
===============

The cases of the second reading are listed below with their outcome.

.. table:: Second review

   ===  ===============================================  ========  ======================================  ===========================
   ID   Failing case                                     Severity  Fix                                     Covering test
   ===  ===============================================  ========  ======================================  ===========================
   S1   A reset while a high side is on leaves its       serious   gate strobes are 1 with level 0 in      sys/reset_mid
        delay-line cell on, because a cell changes                 reset and at the first edge after
        level only on a strobe                                     release (section 14)
   S2   Entering the 100 % clamp while the low side's    serious   the low-side pulse that has started or  unit/modgate (s2)
        turn-on from the previous period is queued                 is pending is kept for MINP, then the
        after the valley lets the low side stay on                 high side follows a dead time later
        for the whole period                                       (section 10.2)
   S3   At the end of a long chain the sequence counter  serious   the counter takes the received          sys/long_chain_seq
        stays one frame behind after acquisition                   sequence plus the boundaries passed
                                                                   since the referenced one (section 5.4)
   S4   A module that misses a phase-count command       serious   each frame's active count is compared   unit/planner (recover)
        never recovers N                                           with the local N at its own boundary
                                                                   and applied late on a mismatch
   S5   A second phase-count command during a            serious   the wait of a new command includes the  unit/planner (respread2)
        re-spread lets phases collide                              periods left of the re-spread in
                                                                   progress (section 8.3)
   S6   Calibration makes a cold chain lock one module   serious   the loop runs on uncalibrated frames    sys/corr_invalid; the
        after another, about 500 periods on four hops              before lock, calibration starts on      whole-chain test waits for
                                                                   FREQ_SETTLED (section 5.3, 12.2)        the chain units
   ===  ===============================================  ========  ======================================  ===========================
