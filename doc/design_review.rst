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
the plan against the requirements added the cases of section 3, the
protocol model of the chain added those of section 4, and the review of the
chain redesign those of section 5. The faults found by driving the block at
its ports against the specification are in section 8, and the reviews of
two changes made for them in sections 9 and 10. The fixes are part of the
Violet-PWM Interface Specification.

The covering test names a part of a unit testbench (``unit/NAME part``) or a
system test (``sys/NAME``), as run by ``make test``.

2 Plan review
=============

The faults found in the plan are listed below.

.. list-table:: Plan review
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R1
     - Minimum pulse judged on the pulse, not the legs. Triangle, DT 100 ns,
       MIN_PULSE 50 ns, D·T 60 ns turns the high side on after its own off
       edge, so both legs conduct.
     - serious
     - clamp on each leg's own on-time (section 10.2)
     - unit/modgate r1_min_pulse_on_legs, sys/pulses
   * - R2
     - A clamped period sent no edges, so the legs kept the previous period's
       levels (50 % then 100 %, or 100 % back to 50 %).
     - serious
     - edges start from the level each leg holds at the valley, and a clamped
       period drives its level from the valley
     - unit/modgate r2_clamped_level_from_valley
   * - R3
     - Two pending edges per leg lose one in triangle mode at T = 480 cycles,
       DT_L = 20 cycles, D·T = 450 cycles.
     - serious
     - three pending edges per leg, with an overflow assertion
     - unit/modgate r3_three_pending_edges
   * - R4
     - An edge exactly on the closing window boundary reached the receiver
       after it was powered down and was counted as a miss.
     - serious
     - receiver held RX_HOLD cycles past the window, acceptance from the
       timestamp
     - sys/window_edges
   * - R5
     - A module reset alone could not calibrate its upstream hop, because the
       upstream responder's receiver was off.
     - serious
     - each node calibrates the hop below it, and the request follows a SYNC
       frame flagged CAL_FOLLOWS
     - sys/chain_2 (calibration of the hop below), sys/module_reset_alone
   * - R6
     - Frames forwarded before hop calibration pulled downstream modules by
       the missing hop delay.
     - serious
     - CORR_VALID flag, and after lock a frame without it holds the servo
     - sys/corr_invalid, sys/chain_2
   * - R7
     - Residence and turnaround counted on the local clock leave about 400 ps
       per hop at 200 ppm.
     - serious
     - conversions to and from master time with the frequency estimate y
     - unit/servo, sys/chain_2
   * - R8
     - The cold-start step taken from the saturated 18-bit error left 41 µs to
       the PI loop at 100 kHz, M = 16.
     - serious
     - step from the full 32-bit difference
     - unit/servo (step at 100 kHz with a 50 µs offset)
   * - R9
     - A frame judged after the next local boundary looked like a sequence
       jump at M = 7 on four hops.
     - serious
     - expected sequence and boundary time latched when the window starts
     - sys/long_chain_seq
   * - R10
     - Added phases on one module started while a staying phase on another
       module was still slewing through their offsets.
     - serious
     - added phases start at a period every module computes from N_old and
       N_new
     - unit/planner respread_8_to_3, respread_2_16_15
   * - R11
     - The servo sign made a late carrier later.
     - minor
     - e positive when the local carrier is early
     - unit/servo, sys/lock_cold_m16
   * - R12
     - Fast track gains break the holdover budget at hop 4 (0.73 ns 1 σ after
       16 frames at poles of 1 − 1/4).
     - serious
     - slow track poles no faster than 1 − 1/16 per frame, met by the reset
       gains
     - sys/holdover_16, dv/scripts/dlsim.py poles
   * - R13
     - TIME_W = 27 + FINE_W is 33 bits at FINE_W = 6.
     - minor
     - TIME_W = 32 at every FINE_W
     - lint and unit tests at FINE_W = 6

A reviewer's holdover frequency limit of 3.9 ppb was checked and not taken,
because 1 ns over 256 µs is 3.9 ppm.

3 Second review
===============

The cases of the second reading are listed below with their outcome.

.. list-table:: Second review
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - S1
     - A reset while a high side is on leaves its delay-line cell on, because a
       cell changes level only on a strobe.
     - serious
     - gate strobes are 1 with level 0 in reset and at the first edge after
       release (section 14)
     - sys/reset_leg_on
   * - S2
     - Entering the 100 % clamp while the low side's turn-on from the previous
       period is queued after the valley lets the low side stay on for the
       whole period.
     - serious
     - the low-side pulse that has started or is pending is kept for MINP,
       then the high side follows a dead time later (section 10.2)
     - unit/modgate case2_pending_low_side_kept
   * - S3
     - At the end of a long chain the sequence counter stays one frame behind
       after acquisition.
     - serious
     - the counter takes the received sequence plus the boundaries passed
       since the referenced one (section 5.4)
     - sys/long_chain_seq
   * - S4
     - A module that misses a phase-count command never recovers N.
     - serious
     - each frame's active count is compared with the local N at its own
       boundary and applied late on a mismatch
     - unit/planner count_recovery
   * - S5
     - A second phase-count command during a re-spread lets phases collide.
     - serious
     - the wait of a new command includes the periods left of the re-spread
       in progress (section 8.3)
     - unit/planner respread_2_16_15
   * - S6
     - Calibration makes a cold chain lock one module after another, about
       500 periods on four hops.
     - serious
     - the loop runs on uncalibrated frames before lock, and the first
       calibration run starts at the frequency step (sections 5.3 and 12.3)
     - sys/chain_2, sys/chain_4_m16, sys/chain_4_m8

4 Protocol model
================

The protocol model of the chain (``make model``) found the cases below. Each
was fixed in the specification and in the model, and the model then passed.

.. list-table:: Protocol model
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - P1
     - A frame reported after the next local boundary takes the step, and the
       frame of that boundary is then matched to the following window as a
       sequence jump.
     - serious
     - catch-up periods are reported, so the passed boundary gets its window
       (section 6.3)
     - sys/step_near_boundary, sys/long_chain_seq
   * - P2
     - After a sequence jump, a window already queued keeps its old expected
       sequence, and the next frame is a second jump.
     - serious
     - queued windows move by the same amount (section 5.4)
     - sys/seq_jump
   * - P3
     - A late active-count change and a command due at the same boundary: the
       late change overwrote the command.
     - serious
     - the late change is applied first and the command after it (section
       8.2)
     - unit/planner random_chain
   * - P4
     - A pending command hid an active-count mismatch that it did not
       explain.
     - serious
     - every mismatch after lock applies late (section 8.2)
     - unit/planner count_recovery
   * - P5
     - A late calibration response after a time-out was taken for the next
       exchange.
     - minor
     - exchange tags, and a repeated request waits for the next flagged SYNC
       frame (section 12.2)
     - sys/chain_2

5 Chain closure review
======================

The redesign of the calibration schedule and of acquisition, made to close
the four-hop targets, was read by one reviewer for each part, with only the
requirements and the changed sections of the specification. The faults found
are listed below, with the fix now in the Violet-PWM Interface
Specification.

.. list-table:: Calibration and forwarding
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - C1
     - At 2 MHz with M = 5 in a two-module chain, the upstream frame in
       progress and the forwarded SYNC frame hold the downstream line for
       about 1,903 cycles of every 1,200, so no request is ever launched and
       the run never ends.
     - serious
     - M·T of at least 2,048 cycles in a chain of two or more modules
       (sections 12.3 and 16)
     - sys/range_2m_m9 (single module at the smallest M), sys/chain_2m_m9
       and sys/chain_2_mt2048 (two modules at M·T = 2,160 and 2,048 cycles)
   * - C2
     - A request held behind a SYNC frame forwarded without CAL_FOLLOWS
       reaches a responder whose hold has ended, so the exchange times out
       and a run at LOG2 = 6 or 7 ends in CAL_FAIL.
     - serious
     - every SYNC frame forwarded during a run carries CAL_FOLLOWS (section
       12.3)
     - sys/cal_sweep (flag checked on every forwarded frame)
   * - C3
     - The module below is off through the requester's first run, the run
       fails, and CORR_VALID is forwarded with a hop delay of 0, so the module
       below locks 23.9 ns late.
     - serious
     - while HOP_DEFAULT is 0 the hop is not complete until a run is done, and
       a failed first run is repeated after 64 frames (section 12.3)
     - sys/chain_4_m8, sys/chain_4_m16 (the last module repeats its runs),
       sys/cal_below_late (the module below enabled after the failed run)
   * - C4
     - The stated bound on the calibrated hop delay was exceeded by a run at
       4.3 σ of jitter.
     - minor
     - the jitter term is stated as a 4 σ bound (section 12.4)
     - sys/cal_sweep
   * - C5
     - The outcome of a frame on the down receiver with no request
       outstanding, and of START in the cycle a run ends, was not given.
     - minor
     - both are stated in section 12.3 and in section 15
     - none (specification only)

.. list-table:: Acquisition and loop gains
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - W1
     - At 100 kHz with M = 11 and 200 ppm, a frequency step of e/16 instead
       of e/M leaves 106 fine steps of drift a frame, every later frame
       re-steps, and the module never locks.
     - serious
     - the frequency step uses round(2^(17+L_M)/M) from a constant table, and
       a frame over the threshold after a re-step takes a frequency step
       (sections 5.3 and 6.1)
     - sys/range_100k_m11
   * - W2
     - Module 4 of a four-hop chain at 1 MHz, M = 16 locks after 248 periods,
       because the new word applies 9 periods after the frequency step and the
       lock-count gain cut restarts the count.
     - serious
     - the frequency step is taken over two frames, re-steps move by the
       drift only, the gain hand-over comes after lock, and the reset
       LOCK_THRESH is one coarse step (sections 5.3, 6.1 and 13.2)
     - sys/chain_4_m16, sys/chain_4_m8, sys/chain_8
   * - W3
     - At M = 8 with short hops, a frame reported after the next boundary
       re-steps by −553 fine steps, and that boundary's window keeps its old
       time and misses.
     - minor
     - windows after a step start from times that include it, and a boundary
       passed between the report and the step gets its window at its moved
       time (section 6.3)
     - sys/long_chain_seq, sys/chain_4_m8
   * - W4
     - At 2 MHz with M = 5 no calibration request can be launched (the same
       fault as C1).
     - serious
     - M·T of at least 2,048 cycles in every configuration (section 16)
     - sys/range_2m_m9
   * - W5
     - At 451 to 480 kHz with M = 1 an acquire pole is 1.035, outside the
       bound of section 6.2.
     - minor
     - the range of section 6.2 follows the limit of W4, and the pole table
       is recomputed over it
     - dv/scripts/dlsim.py poles
   * - W6
     - A failed first calibration counts as complete, so CORR_VALID is
       forwarded with a hop delay of 0 (the same fault as C3).
     - serious
     - as C3
     - as C3
   * - W7
     - CTRL.EN cleared during a frequency step left the start of the first
       calibration run open.
     - minor
     - an abandoned frequency step is not taken and starts no run (section
       15)
     - none (specification only)

6 Calibration refinement review
===============================

A change of the calibration schedule was proposed for the four-hop RMS
target: the first run would go on after CAL_DONE until 64 good exchanges and
then replace the hop delay once. One reviewer read the changed text with only
the requirements and the specification. The change was not taken, so most
rows below need no fix. A second form with 16 exchanges was measured in a
copy of the RTL and also missed the target, as the known issues of the
README record, so it was not reviewed.

.. list-table:: Calibration refinement
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R1
     - START written at the CAL_DONE of a refined run is ignored, because
       CAL_BUSY stays set, while section 15 says a new run starts.
     - serious
     - change not taken
     - none
   * - R2
     - The cycles in which the refined value is taken into use and CAL_BUSY
       and CAL_FOLLOWS end were not given.
     - minor
     - change not taken
     - none
   * - R3
     - At 1 MHz with M = 16 the refinement keeps the responder's front end on
       for about 150 periods, which takes the on-time over 4,000 periods from
       the end of calibration to about 17 % against 15 %.
     - serious
     - change not taken
     - sys/rx_on_time (unchanged schedule)
   * - R4
     - The extra exchanges re-draw the jitter of later frames, and
       chain_4_m8 seed 1 moves from 813 ps to 1,139 ps peak.
     - serious
     - change not taken
     - sys/chain_4_m8
   * - R5
     - The exchange count set in CAL_CTRL.LOG2 was not kept by a first run
       or by the repeat of a failed START run.
     - minor
     - change not taken
     - none
   * - R6
     - A refinement ended before the frequency step after a disable would
       convert the hop delay with an unsettled frequency estimate.
     - minor
     - change not taken
     - none
   * - R7
     - A calibration frame taken while the responder's window is open had no
       stated outcome. This holds for every run, not only for a refinement.
     - minor
     - a frame that is not accepted leaves the window open, and a frame of
       any type taken in the window holds it until its report (section 5.2)
     - window hold assertion in every system test
   * - R8
     - The proposed text gave measured durations instead of a rule.
     - minor
     - change not taken
     - none

7 Threshold re-step review
==========================

A change of the acquisition rule was proposed because a loop error close to
2·LOCK_THRESH can hold a module in threshold re-steps for many frames (a soak
probe relocked 212 periods after a module reset against 200). A re-step on the
threshold would move the carrier by the whole e_full and clear e_last. One
reviewer read the changed text with only the requirements and the
specification. The change was not taken, because it needs the three fixes
below first.

.. list-table:: Threshold re-step
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - W2-1
     - The re-step zeroes the phase but leaves the period word of the last
       update in force, so at M = 28 with e_last = 60 the next frame measures
       about −66 fine steps and takes a false frequency step of about 46 ppm.
     - serious
     - not taken yet: the re-step must also stage P = P_NOM + I
     - none
   * - W2-2
     - A frame whose CORR_VALID changes with a hop delay above 64 fine steps
       meets both re-step rules, which give different moves, e_last and A.
     - serious
     - not taken yet: a change of CORR_VALID must win, also for the rule on
       the following frame
     - none
   * - W2-3
     - The re-step after a frequency step is neither kind in the changed text,
       so its move and its A are no longer given.
     - minor
     - not taken yet: every re-step but the threshold one moves by
       e_full − e_last
     - none

8 Port review
=============

The block was driven at its ports and compared with the requirements and the
specification. The faults found are listed below. Each fix has a directed
test that fails on the RTL before the fix.

.. list-table:: Port review
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - F1
     - PERIOD_INT and PERIOD_FRAC showed the word of the period in progress.
       A P_NOM write in OFF read back the old word until the next valley, a
       frequency step's word showed only at its valley, and the first access
       after reset read 0.
     - minor
     - both registers read the staged period word, which resets to P_NOM
       (sections 7.1 and 13.2)
     - sys/period_word_status
   * - F2
     - A module in LOS, or after a phase step from LOS, answered CAL_REQ with
       SETTLED set, so the module above calibrated with the turnaround of a
       module that had lost sync.
     - serious
     - SETTLED is FREQ_SETTLED, which LOS clears (section 12.5)
     - sys/cal_settled_los
   * - F3
     - START taking effect in R + 21, or an exchange failing by time-out in
       R + 21, gave the SYNC frame launched in R + 23 CAL_FOLLOWS, but the
       request waited for the next frame. The module below held its receiver
       on for 1,024 cycles for nothing.
     - minor
     - CAL_FOLLOWS and the release of a waiting request are decided in one
       cycle, R + 22 (section 12.3)
     - sys/cal_follows_start
   * - F4
     - A CRC-valid SYNC frame reported in the cycle before its window opened
       raised WIN_REJ and counted in WINREJ_CNT.
     - minor
     - the frame is judged against the window state of its report cycle
       (section 5.2)
     - sys/window_rej_edge
   * - F5
     - A START ignored in the last cycle of a run fired an assertion that
       wanted CAL_BUSY in the next cycle.
     - minor
     - the assertion checks that an ignored START starts no run and that the
       run goes on or ends with its own event
     - sys/cal_start_last_busy
   * - F6
     - P_NOM written in OFF from 320 to 160 cycles at N = 32 with the last
       phase at g = 31. Its valley planned at the old period lay past the next
       two reference valleys, so its valley queue overflowed and was flushed.
     - minor
     - a phase leaves out a valley while the one queued before it lies at or
       after the reference valley that starts its period, which bounds the
       queue at three (section 7.3)
     - sys/pnom_shrink_off
   * - F7
     - PHASE_CFG.BASE written from NPH − 1 to 0 while only phase 0 ran. Phase
       0 slewed toward 0 at T/64 per period while phases 1 to NPH − 1 started
       at once at their targets, so it crossed them.
     - serious
     - phases that a BASE write makes active start only once every phase
       that stays active sits at its target, and never in the first plan
       that takes the new BASE (section 8.1)
     - sys/base_write_running, unit/planner base_write_down
   * - F8
     - ``dn_rx_en_o`` was decoded from a binary state, whose transitions from
       state 1 to 2 and from 7 to 8 pass through the decoded value 3 and can
       pulse the front-end enable.
     - serious
     - ``dn_rx_en_o`` comes from a flop loaded with the next state, and every
       output port comes straight from a flop (section 2)
     - elaboration check of flop-driven ports (``make elab``)
   * - F9
     - At 2 MHz with M = 221, 2 of 30 draws of jitter and crystal offset
       tracked at 265 and 282 ps RMS against 250 ps. The frequency step left
       up to 6 fine steps of drift per frame, the update that completed the
       lock copied nearly all of its frame's jitter into the phase, and the
       hand-over cut both gains alike.
     - serious
     - the update that completes the lock uses half of both acquire gains,
       and a 32-update hand-over steps KI down faster than KP (sections 5.3
       and 6.1)
     - sys/range_m221_draws
   * - F10
     - The round trip of a hop calibration holds the launch delay of
       ``up_tx_o`` where a forwarded frame holds that of ``dn_tx_o``. Half
       their difference stays in every hop delay, with one sign along a
       chain, and nothing bounded it.
     - serious
     - the constraints bound the difference of the two launch delays to
       ±50 ps at both corners, and section 12.4 lists it with the share of
       the line drivers and TDC paths
     - ``make pnr`` (launch skew rows)
   * - F11
     - One module, M = 8, 1 MHz, frames reported about 3,450 cycles after the
       master's boundary, so after the next local boundary. The frequency
       step flushed the boundary queue, the queued window of the next frame
       never started, and that frame was lost. The same happened after every
       re-step, so each correction came a frame late.
     - serious
     - a step decided from a window keeps the queued windows with their
       times moved by the step, and every boundary after the stepping
       frame's gets exactly one window (section 6.3)
     - sys/step_kept_window, sys/step_window_every, sys/step_window_chain
   * - F12
     - The lock gains of F9 raised two misses of the chain targets: module 4
       of the four-module chain at M = 8 (seed 6) from 1,075 to 1,205 ps
       peak, and the worst valley of the eight-module chain from 1,188 to
       1,376 ps. The frequency error left at lock comes from timestamp noise
       that grows along the chain and enters I through the two-frame
       frequency step and through each re-step, while the few acquire
       updates before lock average little of it.
     - serious
     - the acquisition is a least-squares fit of phase and frequency made
       of steps over every frame since the phase step, and lock waits
       for FIT_MIN = 10 frames (sections 5.3 and 6.1)
     - sys/chain_end, sys/chain_end_late, sys/chain_4_m8, sys/chain_8

9 Planner change review
=======================

The rules for a PHASE_CFG.BASE write while phases run and for the valleys
left out after a shorter period word were read by one reviewer with only the
requirements and the changed specification. The faults found are listed
below. The first form held every added phase until the phases of its module
had landed. It was narrowed to the phases that a BASE write makes active, so
the starts of a phase-count change are those of section 8.3.

.. list-table:: Planner change
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - P1
     - A module locks while the chain re-spreads from N = 4 to 8 (NPH = 4,
       T = 240 cycles, M = 9). It took N = 8 at once in ACQUIRE, runs its
       added phases from about k_a + 10 instead of k_a + 26, and the moving
       g = 3 of the module above lands on its g = 4 at k_a + 15.
     - serious
     - not fixed: the claims of the first form are withdrawn, and the case is
       a known issue of the README
     - none
   * - P2
     - The period shrinks by 20 % during a re-spread from N = 8 to 32. A
       moving phase keeps its offset in fine steps, so g = 7 reaches an
       offset above T, loses valleys, wraps past g = 0 and lands only at
       k_a + 55.
     - serious
     - not fixed: movers would have to be held as a fraction of the period.
       A known issue of the README
     - none
   * - P3
     - P_NOM written from 1,000 to 700 cycles in TRACK with the gates on.
       Phase g = 3 leaves out a valley, its period lasts 1,175 cycles and its
       offset moves by 225 cycles against T/64. A write from 1,000 to 950
       moves it by 37.5 cycles against 14.8.
     - serious
     - section 15 reads "at or below the offset". The offset move of a
       P_NOM write while the gates run is not fixed and is a known issue of
       the README
     - sys/pnom_shrink_off (gates off only)
   * - P4
     - N from 32 to 3 and then to 5 a period later. D_rest is 0 because the
       first change added no phases, so the new phases start at k_2 + 19
       while a phase of the first change lands only at k_2 + 20.
     - minor
     - not fixed: D_rest counts only added phases (section 8.3). A known
       issue of the README
     - none
   * - P5
     - N from 0 to 4 in TRACK. The first form held every start for one
       period, against the plan made at once of section 8.1.
     - minor
     - the hold applies only to phases that a BASE write makes active
     - unit/planner base_write_in_respread, sys/respread_3_8
   * - P6
     - BASE from 8 to 4 at N = 8 with no phase running. The period of the
       first start was not defined for a BASE write.
     - minor
     - k_w is the first plan that takes the new BASE, and the earliest start
       is period k_w + 1 (section 8.1)
     - unit/planner base_write_none_running
   * - P7
     - BASE from 4 to 0 with GATE_EN clear. Read with the RUNNING bit, the
       phases made active would start while phase 0 still moves, and cross
       it once the gates run.
     - minor
     - the hold waits for every phase that stays active, whether its gates
       run or not (section 8.1)
     - sys/base_write_running

10 Lock gain review
===================

The gain rule around lock, made for tracking at long frames, was read by one
reviewer with only the requirements and the changed specification. Its
first form gave half KP_ACQ to every update while the lock count was above 0.
The faults found are listed below, with the fix now in the specification.

.. list-table:: Lock gains
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - G1
     - M = 1, LOCK_COUNT = 15, reset gains, 8 fine steps per period left
       after the re-step. Runs of half-KP updates after each restart let the
       error swing between ±36 and ±39 fine steps without locking, and 5 to
       11 % of noisy cold starts at M = 1, 2 and 9 miss 200 periods.
     - serious
     - only the update that completes the lock takes the reduced gains,
       those of hand-over update 0 (section 5.3)
     - sys/range_m221_draws, sys/lock_cold_m8, sys/lock_cold_m16
   * - G2
     - The gains and the hand-over index of an update in HOLDOVER, and of
       TRACK after HOLDOVER, were not given.
     - serious
     - h counts every update after lock in TRACK and HOLDOVER and is cleared
       only by a lock. LOS, OFF and reset end the hand-over (section 5.3)
     - sys/holdover_16
   * - G3
     - Whether the count is read before or after its own update, a LOCK
       write in ACQUIRE and a LOCK_COUNT written below the count were not
       given.
     - minor
     - the count before the update decides, lock is taken at a count of
       LOCK_COUNT or more, and section 15 lists the LOCK write
     - unit/servo
   * - G4
     - The state table gave the track gains for TRACK, against the hand-over.
     - minor
     - the table names the hand-over gains (section 5.1)
     - none

11 Acquisition fit review
=========================

The least-squares acquisition was read by one reviewer with only the
requirements and the changed specification, who also ran a frame-level model
of its rules. Its first form compensated the drift of the old period word by
the valley count n, had no carry, and tied the fit length to LOCK_COUNT. The faults
found are listed below, with the fix now in the specification.

.. list-table:: Acquisition fit
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - A1
     - M = 1, T = 3,900 cycles, frame reported between the reference commit
       point of the next valley and that valley. The old word runs n + 1
       periods but the step compensated n, so the carrier kept one period of
       the frequency step's drift (25 fine steps) and the fit read it as
       slope. Every run at M = 1, 100 kHz exceeded 1 ns.
     - serious
     - the step uses d, which counts the valley whose commit point falls at
       or before the staged word (section 6.1)
     - sys/fit_drift_late
   * - A2
     - A frame reported after the next boundary (d > M): the step moved
       boundary s + 1 by d periods of the new drift, which it ran for M only,
       so that frame's error was off by (d − M) periods of drift (2 ns at
       M = 1, 100 kHz).
     - serious
     - the carry of step 13s is added to the next frame's error
     - sys/fit_report_late
   * - A3
     - A correction change below 2·LOCK_THRESH while CORR_VALID is clear is
       taken into the fit as slope. The modules above take their frequency
       steps in the frame before j = 4 in a chain started together, and the
       residence they convert then moves the correction by about 6 fine
       steps per module at 200 ppm (25 fine steps at module 8 of the
       eight-module chain, which locked 35 ppm off at seed 9). A short hop
       (2 to 4 ns) completing its calibration does the same: 0.8 to 2.8 ns
       after lock.
     - serious
     - not fixed. A rule on the correction field re-stepped frames without
       any hop change, because the field moves by up to a coarse cycle per
       hop from frame to frame as it compensates the launch of each
       forwarded frame at a clock edge, and pushed the lock of the
       four-module chain past 200 periods. A re-step of the frame with
       j = 4 when CORR_VALID is clear, with a second gain table for a fit of
       two phases and one slope, raised the eight-module chain at seed 1
       from 672 to 1,572 ps and module 4 of the four-module chain at M = 8,
       seed 1, from 424 to 1,009 ps, so it was not taken. Both misses are
       known issues
     - sys/fit_short_hop, sys/chain_8 seeds 2, 7 and 9 (known issues)
   * - A4
     - Two hops of 80 fine steps completing in consecutive frames: a
       re-step, then a frequency step by the second hop, which left I wrong
       by 40 fine steps per frame, and lock came after 111 to 244 frames.
     - serious
     - a frame without CORR_VALID that meets the threshold takes a re-step
       whatever came before, and a threshold frequency step starts the fit
       again with j = 3 (section 5.3)
     - sys/fit_two_hops
   * - A5
     - A fit length of 3·LOCK_COUNT frames put lock from cold at 192 to 208
       periods at M = 16, 2 MHz.
     - serious
     - the fit length is FIT_MIN = 10 frames whatever LOCK_COUNT, 144
       periods after the phase step at M = 16 (section 5.3)
     - sys/lock_cold_m16, sys/chain_end
   * - A6
     - LOCK_COUNT = 1 locked at j = 4 on a fit of three frames.
     - serious
     - as A5
     - sys/fit_lock_count
   * - A7
     - M = 221 at 2 MHz with 400 ps RMS of timestamp noise: the 4,000
       periods hold 18 frames, so the error at lock dominates the RMS, and
       35 % of runs exceed 250 ps.
     - minor
     - none. The tracking target at M = 221 is met at one hop
       (200 ps RMS of edge jitter), and FIT_MIN is not raised for long frames
     - sys/range_m221_draws
   * - A8
     - The calibration term of section 12.4 assumes y within 10 ppm, but
       SETTLED is set at the frequency step, where y is about 35 ppm RMS
       off at the end of a four-hop chain at 2 MHz, M = 16.
     - minor
     - none. The frequency step is that of the previous acquisition, and
       the error of the calibrated hop delays is measured by sys/cal_sweep
     - sys/cal_sweep
   * - A9
     - The step cycle and the staging cycle of the new steps were not given.
     - serious
     - sections 6.1 and 7.2 give them
     - unit/servo
   * - A10
     - The drift term rounded down twice, a bias of half to one fine step
       per step.
     - minor
     - the term is rounded to nearest (step 9s)
     - unit/servo
   * - A11
     - B_j held 17 bits, 1.4·10^-3 off at j = 48, against a stated one part
       in 2^16.
     - minor
     - B_j holds 2^19·b_j, and the text states the rounding (section 6.1)
     - unit/servo
   * - A12
     - The error of an acquire step is a prediction error, 1.2 to 1.9 times
       the timestamp noise, which the LOCK_THRESH rule did not allow for.
     - minor
     - section 5.3 states the factor
     - none
   * - A13
     - A window that misses leaves the later gains a little too small, which
       the text did not say.
     - minor
     - section 5.3 says so
     - none
