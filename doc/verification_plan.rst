.. ============================================================================
.. verification_plan.rst : tests, cover points and measured targets
.. ============================================================================

============================
Violet-PWM Verification Plan
============================

1 Approach
==========

The block has one transaction-level reference model, written in C++ from the
Violet-PWM Interface Specification by engineers who do not read the RTL. The
system testbench runs several vp_top instances on independent clocks in
femtosecond time, with models of the master, the link, the TDC and the
delay-line cells, and measures gate edges in double precision. The hardest
units also have their own testbenches with independent models: the link
receiver, the servo, the planner, and the modulator with the gate outputs.
Expected values come from these models and never from the RTL. Where a model
and the RTL disagree, the specification decides which is fixed. The writer of
the modgate testbench once saw the body of vp_gate_out by mistake, so that
testbench is not strictly blind to it; its model follows section 10 of the
specification.

Every test is self-checking, runs on fixed seeds with assertions enabled and
from a random initial state, and ends on a cycle watchdog. A few system tests
also run on a build with the formal property modules bound into their units
(``formal/sim_bind.f``), which checks the properties and the input contracts
of the planner and its target unit as concurrent assertions and changes the
random initial values of the flops that are not reset.
Coverage fails when a cover point is neither hit nor excluded with its
reason. ``make test`` runs
them all at the shipped build. CI also runs the unit tests at NPH = 1 with
FINE_W = 4 and NPH = 8 with FINE_W = 6, and a subset of the system tests at
those builds.

2 Unit tests
============

The unit testbenches and what each covers are listed below.

.. table:: Unit testbenches

   ===========  ===================================================================
   Test         Cases and cover points
   ===========  ===================================================================
   link_rx      random frames of every type at ±200 ppm and 200 ps RMS jitter,
                back-to-back frames at the minimum gap, bit errors, code
                violations, truncated frames, CRC errors on clean frames, TDC codes
                0 and maximum with the sampler early and late, a missing TDC
                report, receiver disabled mid-frame
   servo        bit-exact updates against an independent fixed-point model over
                random errors, saturation of e, integrator clamp in both
                directions, acquire to track, hold, off, update length, the phase
                step at 100 kHz with M = 16 and a 50 µs offset (design review R8),
                conversion of the correction with y (R7)
   planner      targets over N = 1..32 and g < 32 against exact g·T/N, commands
                (arm, repeat, replace, apply, late, drop), active-count recovery
                (S4), re-spread slew and added-phase start (R10), a second command
                during a re-spread (S5), a period change during a re-spread, a
                locked report naming a boundary that has not passed since reset,
                a pending command and a late count dropped in OFF, PHASE_CFG.BASE
                writes while phases are active, alone, in a re-spread and with a
                command pending (section 8.1)
   modgate      every edge of random duty, dead time, minimum pulse, mode and
                period sweeps against the model, the invariants on every cycle,
                R1, R2, R3 and S2 as directed cases, 0 % and 100 % and duties just
                inside each clamp, dead time longer than the pulse, forced off in
                mid-pulse, a restart after the dead-time checker's last off-edges
                are set 2^30 + 2^20 and 2^31 + 2^20 fine steps back (idle phases
                of about 70 and 140 ms at FINE_W = 5), which must lapse
   timebase     records of the reference carrier against Z(k + 1) = Z(k) + P(k)
                from Z(0) = 0 with a boundary every M periods, phase steps of both
                signs whose value is valid in the step cycle only, and negative
                steps of several periods with their catch-up records
   ===========  ===================================================================

3 System tests
==============

The system tests run one module locked to a master model, or a master and a
chain of modules. They are listed below with the targets they measure.

.. table:: System tests

   =====================  ================================================================
   Test                   Checks
   =====================  ================================================================
   lock_cold_m8           lock from cold at 1 MHz, M = 8, under 200 periods
   lock_cold_m16          lock from cold at 1 MHz, M = 16, under 200 periods
   track_4000             carrier-zero error over 4,000 periods, ±100 ppm, 200 ps RMS
                          jitter: under 250 ps RMS and 1 ns peak
   holdover_16            error after 16 missed frames under 1 ns
   step_response          measured phase error after a step against dlsim of the loop
                          model, within the bound the test states
   window_edges           edges exactly on each window boundary accepted, one fine step
                          outside rejected with WIN_REJ
   crc_error              a CRC error on a clean edge is rejected and counted, and no
                          correction is applied
   code_violation         a code violation is rejected and counted
   link_enable_mid        the receiver enabled inside a frame, by CTRL.EN from OFF and by
                          the window in TRACK with the frame moved ahead of it, with the
                          front end's wake-up ending in a low chip of the preamble, the
                          payload and the CRC: the rest of the frame from the next
                          rising chip boundary is decoded as a fragment (section 4.3)
                          and raises the one error of its decode, with no capture, step
                          or forwarding, a miss and HOLDOVER in TRACK, and the next
                          frame takes the phase step or is accepted, and is forwarded.
                          Then CTRL.EN cleared inside a frame: no report, no forwarding,
                          and the block locks again. The bench's front end holds its
                          output low for 40 cycles while it wakes up, so the partial
                          frame of an enable that rises on a line that is not idle is
                          reached by the link_rx unit test only
   link_long_runs         a violating chip pair followed by a run of one level far
                          longer than a frame gap (100 and 150 high chips, 200 low chips,
                          40 high chips from bit 70), ending 18, 24 or 30 cycles before
                          a frame of the master in ACQUIRE: one CODE_ERR, and the
                          master's frame takes the phase step and is the only one
                          forwarded. Ending 12 cycles before it, the master's frame is
                          neither taken nor forwarded (the model is not compared there,
                          because it takes every frame on the line). In TRACK a
                          violation at bit 30 followed by high chips to the frame's end
                          or by a low line, a CRC mismatch and a missing TDC report: the
                          one error of each, no forwarding, a miss, up_rx_en_o low
                          before the high run ends, the next frame accepted
   link_dn_reject         responses on dn_rx_i with a CRC mismatch, a code violation in
                          bit 20 or no TDC report end their exchange in their report
                          cycle of section 4.3 within one cycle, a response still on the
                          line at the timeout ends it in L + TIMEOUT + 1, RETRY + 1
                          failed exchanges fail the run with HOP_DELAY unchanged, a good
                          response with its zero flag bit set then gives HOP_DELAY as
                          section 12.4, and no rejected response raises or counts an
                          error
   link_cal_hold          a SYNC frame flagged CAL_FOLLOWS in TRACK: with no request
                          after it, up_rx_en_o high until R + 1,024 or R + 1,025 for its
                          report R of section 4.3; with a request 24 cycles after it,
                          whose flag bits are set, the request answered 22 cycles after
                          its report and up_rx_en_o high until CAL_HOLD_CYCLES after the
                          end of the response's minimum gap
   link_partial_req       a SYNC frame whose bits 38 to 69 form a CRC-valid CAL_REQ,
                          moved ahead of its window so that the front end's wake-up ends
                          in the low chip of bit 37: the request is taken as a frame of
                          its own (section 4.3) and answered with its tag 22 cycles
                          after its report, no receive error is raised, the window
                          misses and the next frame is accepted
   link_min_gap           a CAL_REQ before a frame of the master in ACQUIRE, answered 22
                          cycles after its report: at the minimum gap of 24 cycles the
                          master's frame takes the phase step and is forwarded, and 18
                          cycles after the request it is ignored whole, with no error,
                          step or forwarding (the model is not compared there, because
                          it takes every frame on the line)
   seq_jump               SEQ_JUMP, its counter and the dropped command
   tdc_wrap               TDC codes at the coarse wrap, sampler early and late, timestamp
                          to one fine step
   axis                   one beat per cycle, an out-of-range index raises AXIS_ERR
   pulses                 every pulse width and edge against the reference model
   no_overlap             complementary gates never on together, dead time never short,
                          on the delay-line edges
   fault                  gates off within FAULT_OFF_CYCLES, restart at the first valley
                          after the latch clears
   fault_clear_commit     16 FAULT clears with the access swept from three cycles before
                          to four cycles after a phase's commit point: the phase
                          restarts at the valley whose commit point ends two or more
                          cycles after the access, as section 11 states, and at the next
                          one otherwise, with no overlap and no ILOCK
   los                    LOS forces the gates off, then reacquisition
   reset_mid              reset alone in mid-traffic, gate outputs in reset (S1), an APB
                          access and a duty beat in the first cycle after reset
   rx_on_time             receiver enabled under 15 % of the time at 1 MHz, M = 16
   enabled_flops          share of flops with an enabled clock per cycle (section 1.3)
                          at 1 MHz, M = 16, locked and tracking, every local phase
                          active, one duty beat per phase per period, over 32 frames:
                          under 5 %; also at NPH = 8, FINE_W = 6. The flop counts come
                          from the FLOPS parameters and the table that the flop count
                          check keeps equal to synthesis
   track_from_lock        carrier-zero error over the first 4,000 periods after lock,
                          seeds 1 to 5: under 250 ps RMS and 1 ns peak
   range_100k_m1,         one module at the smallest and largest M that section 16 allows
   range_100k_m11,        with the reset WIN.W, reset gains: lock under 200 periods
   range_2m_m9,           (LOCK_COUNT + 4 frames at M = 221), tracking under 250 ps RMS
   range_2m_m221          and 1 ns peak, 16 missed frames in holdover under 1 ns.
                          Tracking is measured over 500 periods at M = 1 and 484 at
                          M = 11 (100 kHz), and 4,000 at 2 MHz
   range_m221_draws       one module at 2 MHz, M = 221, one draw of jitter and of the
                          master's crystal (+100 or −100 ppm, the module at the other
                          extreme) per seed, a link of 150 cycles and one local frame
                          at the new P_NOM before the enable: lock within eight frames,
                          and the carrier-zero error at the 18 master frame boundaries
                          and at every valley of the 4,000 periods from the first TRACK
                          read under 250 ps RMS and 1 ns peak. CI runs seeds 19 to 26,
                          and the same check is swept over seeds 1 to 30 outside CI
   long_chain_seq         frame reported 0.5 µs after the next boundary: lock, STATUS.SEQ
                          against the master, a phase-count command applied at its
                          boundary
   corr_invalid           frames without CORR_VALID before lock, in holdover and to LOS
   chain_2                two modules: hop calibration within 12 correction units,
                          module 2 locks and stays under 1 ns peak
   cal_sweep              hop delay at eight points across one coarse step, with and
                          without 200 ps RMS jitter: HOP_DELAY equal to section 12.4
                          from the harness timestamps and within its bound, every
                          turnaround (12.5) and forwarded correction (12.1) recomputed,
                          with the old hop delay before and the new one after the
                          cycles of section 12.3 in which a done run's hop delay comes
                          into use, constant residence, no request while a SYNC frame
                          is in progress; also at NPH = 1, FINE_W = 4 and NPH = 8,
                          FINE_W = 6
   chain_2m_m9,           master and two modules at 2 MHz with M = 9 (M·T = 2,160
   chain_2_mt2048,        cycles) and at 1.875 MHz with M = 8 (M·T = 2,048 cycles, the
   chain_2048_short       least that section 16 allows in a chain), ±100 ppm, 200 ps
                          RMS jitter (design review C1): both first runs end,
                          the hop delay checked as in cal_sweep, CORR_VALID forwarded
                          clear before and set after the cycles of section 12.3 in
                          which the first done run's hop delay comes into use, the
                          whole chain locked under
                          200 periods and with the model, both modules under 250 ps RMS
                          and 1 ns peak over 4,000 periods from their lock, then a run
                          of 128 exchanges (LOG2 = 7) checked the same way, and every
                          forwarded frame launched 958 to 960 cycles after the cycle of
                          its leading edge (sections 4.3 and 12.1). At M·T = 2,048
                          chain_2_mt2048 has a master link of 130 cycles and
                          chain_2048_short one of 13.7 ns, as chain_2m_m9
   cal_below_late         the module below held in OFF until the first run above has
                          failed (design review C3): RETRY + 1 exchanges with dn_rx_en_o
                          on for TIMEOUT + 1 cycles each, HOP_DELAY still 0, the repeat
                          started by the 64th SYNC frame reported after CAL_FAIL,
                          CORR_VALID clear until that run is done, done within 1,168
                          periods of the enable below, then the module below locks with
                          the model and stays under 1 ns peak over 30 frames
   cal_responses          one module whose down line is answered by the test, RETRY = 0:
                          a response with another tag and a CAL_REQ with the awaited tag
                          are ignored, a response without SETTLED ends its exchange
                          without a retry and the exchange is repeated after the next
                          forwarded frame, every tag advances by one, dn_rx_en_o is high
                          from L + 1 to the report of the ending response, HOP_DELAY
                          equals section 12.4 from the harness timestamps, and a START
                          written during a run is ignored while its LOG2 applies to the
                          next run
   cal_answer_busy        requests sent on the upstream line by the test after a SYNC
                          frame flagged CAL_FOLLOWS: the first is answered 22 cycles
                          after its report with the turnaround of section 12.5, a second
                          one reported while that response is in progress is not
                          answered, and a third one reported in the hold is answered. A
                          module above that keeps to section 12.3 never sends the second
   cal_end_sweep          two modules at 2 MHz, M = 9, without jitter, 72 runs of one
                          exchange with the hop delay stepped by half a cycle, so that
                          the end of a run meets the master-time conversion of the next
                          forwarded frame: every HOP_DELAY, forwarded correction and
                          residence checked as in cal_sweep
   regs_meet              a W1C of EVENT.CAP from two cycles before to two cycles after
                          a servo update that finds EVENT.CAP set, and a SEQJUMP_CNT clear
                          around a sequence jump, each event's cycle taken from irq_o:
                          in the event's cycle the frame is captured and EVENT.CAP stays
                          set, and the counter reads 1. Earlier and later writes act in
                          their order
   version                VERSION read after reset, locked and after a reset in traffic
                          without PSLVERR, equal to VP_VERSION_MAJOR and
                          VP_VERSION_MINOR of the C header and to the release in the
                          register table of the specification, which the test reads
                          from the document itself. Writes with any strobes are ignored
                          without error, and 0x0E8 and 0x0F8 stay outside the map
   window_late            GUARD of 640 cycles at 1 MHz breaks the window rule of section
                          16: the enable rises when the prediction is known, no sooner
                          than the window start of the model and at least T + 16 cycles
                          before the boundary, and every window ends with an update
   chain_4_m8,            master and four modules from cold, crystals alternating at
   chain_4_m16            ±100 ppm, 200 ps RMS jitter, seeds 1 to 3: whole chain locked
                          under 200 periods, lock against the model, every module under
                          250 ps RMS and 1 ns peak over 4,000 periods from its own lock,
                          every hop checked as in cal_sweep, up_rx_en_o under 15 % after
                          calibration at M = 16, with up_rx_en_o and dn_rx_en_o reported
                          during and after calibration; chain_4 is chain_4_m16 at seed 1
   chain_4_m16_every      chain_4_m16 at seed 1 with the register check of every window
                          described below, from enable on. Tracking is shortened to
                          1,600 periods from each module's lock so that the run stays
                          within the time of one system test
   chain_8                eight modules, 32 active phases (PHASE_CFG.BASE = 4·i): every
                          module locks, STATUS.SEQ equals the master's sequence in three
                          frames, every valley within 1 ns of g·T/32 over 48 periods,
                          32 distinct phases in order in every period
   respread_8_3           phase count 8 to 3 on two modules of four phases (one module at
                          NPH = 8) in sawtooth mode: N changes at the commanded sequence
                          in every module, every carrier steps by exactly T >> 6 per
                          period and lands on round(g·T/N), no two active carriers share
                          or swap an offset, the change completes within 32 periods, and
                          every pulse is within one fine step of its command with every
                          edge against the model
   respread_3_8           3 to 8 in triangle mode with the same checks, the added phases
                          starting in period k_a + D
   respread_2_16_15       2 to 16 and, one frame later, 16 to 15 on the modules holding
                          g = 0 to 3 and 12 to 15 (0 to 7 and 8 to 15 at NPH = 8), with
                          the same checks and the starts at k_a + D + D_rest
   respread_period        8 to 3 with the master's period one cycle longer from the next
                          frame and P_NOM written to match: targets follow int(P), steps
                          of T >> 6 of the period in force, the same checks
   cmd_holdover           commands lost in holdover: an armed command applies at its
                          sequence with CMD_APPLY only, a command never received is
                          recovered from the active count at the next boundary with
                          CMD_APPLY and CMD_LATE, and a sequence jump during the loss
                          drops the pending command with CMD_DROP before the jump
                          frame's own command applies at its sequence
   cmd_off_drop           a command N 2 to 4 armed while locked, then CTRL.EN cleared
                          before its boundary: CMD_STATUS not pending two cycles after
                          STATE reads OFF, no command event and N still 2 in OFF across
                          the boundary, and N 4 from the frames after the next enable
   sawtooth_start         first pulse after every start (at lock and after GATE_EN is
                          set again), in sawtooth mode and in triangle mode with the
                          nominal rise inside MINP: within one fine step of the command
   range_pulses_100k,     every edge against the model at 100 kHz (M = 8) and 2 MHz
   range_pulses_2m        (M = 16), triangle and sawtooth, random dead times and minimum
                          pulse, duties at both clamps with both clamps taken, no
                          overlap, no on-time under two coarse steps; also at NPH = 1,
                          FINE_W = 4 and NPH = 8, FINE_W = 6
   catchup_step           the master's carrier moved back by 1.5 periods during LOS, so
                          the step of the returning frame leaves the next valley in the
                          past: the dropped periods produce no edges, every step falls
                          while the gates are forced off, and the edges after the new
                          lock match the model
   step_kept_window       M = 8 at 1 MHz, the master at 0 ppm, no jitter, every frame
                          reported 550 cycles after the next boundary: the window of
                          frame 3 is kept across the frequency step of frame 2, whose
                          carry reaches frame 3's e_full, frame 3 takes the acquire
                          step of j = 4, PHASE_ERR reads its e_full from S = R + 26 and
                          ARRIVAL its ts − Zf from D + 1 and the new A from S + 2,
                          frame 9 (j = 10) completes the lock with the capture load at
                          the end of D + 19 and TRACK from D + 23, each value computed
                          from the timestamps with the step arithmetic
   step_window_every      the same module through a phase step, a frequency step and
                          re-steps after it, on a threshold with CORR_VALID clear, on a
                          change of CORR_VALID and on a threshold with it set: the frame
                          after each step accepted in its window, no MISS_CNT or
                          WINREJ_CNT count, STATUS.SEQ against the master, the registers
                          against the model after every window, lock at frame 14
   chain_end,             one module fed as module 4 of a four-hop chain at 2 MHz,
   chain_end_late         M = 16, ±100 ppm, 400 ps RMS edge jitter, the latency carried
                          in the correction (2,870 to 2,910 cycles, or 3,400 to 3,480
                          so that every frame is reported after the next boundary),
                          seeds 1 to 10 and 1 to 4, also at NPH = 8, FINE_W = 6: lock
                          under 200 periods of the CTRL write, 250 ps RMS and 1 ns
                          peak over 4,000 periods from lock, no HOLDOVER or LOS
   fit_drift_late,        M = 1 at T = 3,900 cycles and M = 2 at 4,800, every frame
   fit_drift_late_m2,     reported just before the next valley (d = n + 1), and M = 1 at
   fit_report_late        200 kHz reported after the next boundary (d > M, the carry):
                          every frame of the acquisition against the step arithmetic
                          (kind, PHASE_ERR, INTEG, FREQ_EST, ARRIVAL, period word), the
                          lock at j = FIT_MIN, and the tracking targets
   fit_short_hop,         2 MHz, M = 16, CORR_VALID clear, a hop of 40, 30 or 63 fine
   fit_short_hop_30,      steps at j = 7 and CORR_VALID with a 20 ns hop three frames
   fit_short_hop_63,      later; two hops of 80 fine steps in consecutive frames with
   fit_two_hops,          CORR_VALID clear (two threshold re-steps) or set (a re-step and
   fit_two_jumps_valid    a frequency step that restarts the fit): every frame against
                          the step arithmetic, the lock at its fit index, and the
                          tracking targets
   fit_lock_count_1,      M = 8 at 1 MHz with LOCK_COUNT 1 and 15: lock at j = 10 and
   fit_lock_count_15      j = 18, every frame against the step arithmetic, and the
                          tracking targets
   step_window_chain      four modules at M = 8 and 1.2 MHz, module 4 getting its frames
                          650 cycles after the next boundary: the window after every
                          step of every module, each module against its model after
                          every window, STATUS.SEQ against the master and the lock of
                          each module against its model
   window_rej_edge        ACQUIRE after the frequency step at 2 MHz, M = 9, and one extra
                          CRC-valid SYNC frame far from every prediction, reported 3, 2,
                          1, 0 and -1 cycles before the next window opens: no WIN_REJ and
                          no WINREJ_CNT count before the opening cycle, WIN_REJ and one
                          count from it on
   pnom_shrink_off        BASE = 32 - NPH at N = 32, locked at P_NOM = 320 cycles, then
                          CTRL.EN cleared and P_NOM = 160 cycles written, the clearing
                          write swept over one period in 8 steps: no design assertion
                          failure, every leg forced off in OFF, and every edge after
                          the new lock against the model
   base_write_running     BASE written while the gates run in sawtooth mode, N - 1 to 0,
                          0 to N - 1, and N - 1 to 0 during a re-spread to 2N: running
                          valleys distinct and in order, offset steps at most T >> 6,
                          pulses within one fine step of the command, on-times at least
                          MINP, no overlap, no design assertion failure, and every phase
                          with g < N at round(g·T/N) at the end
   period_word_status     PERIOD_INT and PERIOD_FRAC in the first access after every
                          reset, two cycles after a P_NOM write in OFF, from the cycle
                          after a frequency step stages its word, and two cycles after
                          CTRL.EN is cleared: the staged word of the model
   cal_settled_los        a CAL_REQ sent in LOS and after a phase step from LOS: the
                          CAL_RESP carries SETTLED = 0, and SETTLED = 1 once locked
   cal_follows_start      START with its access phase in R + 17 to R + 23 of a SYNC frame
                          reported in R, and an exchange failing by time-out in L - 4 to
                          L + 2 of a launch L: a frame with CAL_FOLLOWS is followed by
                          the request that waited for it, and a frame without it by none
   cal_start_last_busy    START in the last cycles of a done run, R + 27 to R + 33 +
                          FINE_W: ignored while CAL_BUSY is set, a new run after, the run
                          ends with CAL_DONE, and no design assertion fails
   =====================  ================================================================

Most tests compare a module's registers with the reference model after each
window outcome. The three link tests do so after each case. In the chain tests a module is compared 160 cycles after each
of its own window outcomes, steps and state changes, and again 3.5 periods
later, when the staged period word is in force, so that no module's window is
skipped while another module is read. chain_4_m16_every does this from enable
to the end. chain_2, chain_4_m8, chain_4_m16 and chain_8 do the same when the
environment variable VP_CHECK_EVERY is set, and otherwise compare fewer
windows (every 16th frame of each module from the last lock in chain_4, none
in chain_8). With the variable set, track_from_lock also compares the
registers after every window of its acquisition.

The model stages each period word at the cycle that section 6.1 gives from
the window decision. It takes the report of a frame decoded to its end from
section 4.3, within one cycle, and that of a frame with a code violation as
two cycles early to 16 cycles late against the frame's length from its
leading edge. PERIOD_INT and
PERIOD_FRAC are not compared while a word is in that span, and a reference
commit point inside it fails the test, because the model cannot tell which
period the carrier then runs.

chain_2, chain_4_m8, chain_4_m16 and chain_8 also report every calibrated hop
against the link delay of the harness. The error of HOP_DELAY is split into
the mean jitter of the request and response edges used, the conversion of the
round trips with the requester's y and of the turnarounds with the
responder's y, each against the true frequency offset, and a residual. The
mean and spread over the hops of a test are reported for the error and for
the residual.
Over the 25 hops of chain_4_m8 and chain_4_m16 at seeds 1 to 3 and chain_8
(``VP_CHECK_EVERY=1 make sys SYS_TESTS=chain_4_m16 SEED=1`` and so on)
the error averages +27.8 ps with a spread of 41 ps, and the edge jitter of
the exchanges used accounts for +26.4 ps of it. Every calibration edge on the
lines is used, so the jitter is not selected. The residual averages +2.3 ps
with a spread of 7.5 ps, within one correction unit (16.3 ps).

3.1 Soak tests
--------------

soak_single runs one module on a master, and soak_chain2 a master and a chain
of two modules. Each run draws its stream, settings and operations from its
seed and is compared with the reference model throughout. The stream is
placed frame by frame in the slots of the harness master, so its carrier
period, M and frequency can change at any frame. It starts at a period of 360
to 720 cycles and M of 6 to 16 with M·T at least 2,400 cycles, with a
HOLDOVER_LIMIT of 2 to 6, random carrier modes, dead times and minimum pulse
within the rule of section 16, and N of 1 to NPH·modules + 1. The period, the
link delays and the position of a code fault are drawn so that every window
decision stays clear of the reference commit points by the servo latency, and
every report clear of the valleys by six cycles, because the gain
normalization counts the valleys up to the report (section 6.2). A
code violation always leaves a high chip pair, because a long low run inside a
frame lets the receiver take a new leading edge (section 4.3), which the model
does not follow.

After the first twelve frames an operation is drawn before three frames in
five, and a quarter of the draws does nothing. The operations and their
shares are listed below.

.. table:: Soak operations

   ===================  =====  ======================================================
   Operation            Share  Drawn
   ===================  =====  ======================================================
   command              16 %   N of 1 to NPH·modules + 1, or 32, carried in the 1 to
                               4 frames before S
   frame fault          10 %   CRC error, code violation, truncation or a missing TDC
                               report in one frame
   frame loss           7 %    1 to HOLDOVER_LIMIT + 3 frames, so holdover or LOS,
                               half of them with a command whose S lies inside
   sequence jump        5 %    2 to 251
   frequency step       8 %    master frequency within ±60 ppm of its crystal, at
                               most 200 ppm from the first module
   settings             14 %   DEADTIME, MIN_PULSE and the carrier modes of a module
   CAL_START            5 %    LOG2, RETRY and TIMEOUT at reset or drawn
   GATE_EN cleared      4 %    for one to three periods
   module reset         3 %    1 to 40 cycles at a random point, then programmed and
                               enabled again
   period and M         3 %    every module disabled, P_NOM, RECIP and FRAME written
                               for a new period and M, then enabled again; the
                               stream goes on with a phase of its own
   ===================  =====  ======================================================

In every cycle duty beats can start in bursts of one to six (one in 64 with a
phase index of NPH or more, one in two at or near 0 % or 100 %), and an APB
access is issued at random cycles: W1C of EVENT with random strobes, writes to
the counters, to FAULT and to read-only registers, and reads and writes of
addresses inside and outside the map. The checks are listed below.

.. table:: Soak checks

   =====================  ============================================================
   Check                  When and against what
   =====================  ============================================================
   registers              every field the model predicts, 160 cycles after each window
                          outcome of each module, and PERIOD_INT and PERIOD_FRAC 3.5
                          periods later
   gate edges             every edge and level against the model, every six frames and
                          before a reset
   overlap, dead time     no two complementary legs on together, and every gap at
                          least the smallest dead time in force (one coarse step at
                          least)
   irq                    against the model's EVENT and EVENT_EN in every cycle, with
                          32 cycles of slack, and against EVENT at every quiet point
   tready                 a waiting beat is taken in every cycle after the first one
                          out of reset (section 9)
   pready, pslverr        every access ends within 16 cycles with two others queued,
                          with pslverr only outside the map (section 13.1)
   commands               a command whose sequence has been reached is not pending at
                          two quiet points in a row (section 8.2)
   lock                   every module locked within 200 periods of the end of a loss,
                          a reset or an enable, also the module below a reset module,
                          counted from the end of the last disturbance that reaches a
                          module while it acquires
   end state              after ten quiet frames and the start of the phases that the
                          last re-spread adds: TRACK, LOCKED, the master's N, no
                          pending command, ACTIVE and RUNNING as N and BASE give
   watchdog               the run fails when it outlasts two of its longest frames per
                          step
   =====================  ============================================================

soak_single runs 400 frames and soak_chain2 240, each followed by the quiet
tail, which keeps a seed under five minutes at the shipped build. CI runs seeds
1, 2 and 3, and VP_SOAK_STEPS sets another step count for longer runs outside
CI. VP_SOAK_TRACE prints the operations and accesses, and
VP_SOAK_QUIET runs the stream without them, which separates a failure of the
operations from one of the stream.

Some points are left out on purpose. CMD_APPLY, CAL_DONE and CAL_FAIL are not
compared, because the model does not predict them. CAP and LOCK are not cleared
by the random W1C within SERVO_MAX_CYCLES + 40 cycles of a decision. A module
is enabled again between frames only, because the fragment that the receiver
takes when the front end's wake-up ends inside a frame is not compared in these
tests. The bench gives the model that fragment from its first rising chip
boundary, and estimates the first chip when the wake-up ends on a high line.
A module below a reset module also waits while the module above receives a
frame, because the model decides the report cycle of a fragment of a frame
still being forwarded from its type alone. A module
is reset or disabled only
while it sends nothing on dn_tx, because the harness completes a downstream
frame only when its sender finishes it. No duty beat is taken while registers
are compared, and AXIS_ERR is kept out of the random W1C for 16 cycles after a
dropped beat, because section 9 does not give the cycle in which AXIS_ERR
follows the beat. Edges in the last 600 cycles before a reset are not
compared. CTRL.EN is cleared for a period change only away from the window
decisions, because an update abandoned by it (section 15) falls at a cycle the
model cannot place. P_NOM changes only while the module is disabled, and
neither PHASE_CFG.BASE nor the fault inputs are drawn.

Seeds 1 to 12 of both tests were run at the shipped build, and seeds 1 to 5 at
NPH = 1 with FINE_W = 4 and at NPH = 8 with FINE_W = 6, outside CI. At the
shipped build all of them failed at first, mostly where the model and the RTL
differed on points that the specification left open. With the rules since
written into the specification and followed by the model, and one modulator
fix, seeds 1 to 3 of both tests pass at the shipped build. The seeds outside
CI, also those of the two other builds, are in the known issues.

4 Targets
=========

The requirements' targets and the make target that measures each are listed
below. The measured figures are in the README.

.. list-table:: Measured targets
   :header-rows: 1
   :widths: 40 15 45

   * - Target
     - Make target
     - Test
   * - tracking under 250 ps RMS and 1 ns peak over 4,000 periods on a
       four-hop chain
     - make test
     - sys/track_from_lock and sys/track_4000 (one hop), sys/chain_2,
       sys/chain_2m_m9 and sys/chain_2_mt2048 (two hops), sys/chain_4_m8 and
       sys/chain_4_m16 (four hops, three seeds), sys/chain_end and
       sys/chain_end_late (module 4 alone, 14 draws)
   * - lock from cold under 200 periods
     - make test
     - sys/lock_cold_m8, sys/lock_cold_m16, and the whole chain in
       sys/chain_2m_m9, sys/chain_2_mt2048, sys/chain_4_m8, sys/chain_4_m16
       and sys/chain_8
   * - holdover error under 1 ns after 16 missed frames
     - make test
     - sys/holdover_16
   * - phase count 8 to 3 within 32 periods, pulses within one fine step
     - make test
     - sys/respread_8_3, also sys/respread_3_8, sys/respread_2_16_15 and
       sys/respread_period, and unit/planner respread_8_to_3
   * - link front end on under 15 % at 1 MHz, M = 16
     - make test
     - sys/rx_on_time, and every module of sys/chain_4_m16 after calibration
   * - under 5 % of flops clocked per cycle outside carrier counters and link
       samplers
     - make test
     - sys/enabled_flops; the flop counts are checked against synthesis by
       dv/power/flop_check.py (make flop-check)

5 Not yet covered
=================

The chain tests meet their targets at the listed seeds, but the four-module
chain at M = 8 misses its peak at two probe seeds and the eight-module chain
at three, the fit tests with a short hop or two jumps miss theirs, and the
2 MHz test at M = 221 misses its lock time (the README lists the figures). The planner's formal proof reaches
its first plan only, and the rounding of the targets is proved for the phase
counts 2 and 8 only (formal/README.rst). The sign-off flow (placement and
routing, equivalence of the routed netlist, gate-level simulation) runs outside
CI with ``make pnr``, ``make equiv`` and ``make gate-sim``.

The reference model does not hold a window open for a SYNC frame flagged
CAL_FOLLOWS, so a miss decided after such a hold would be placed at the plain
hold end. When a FRAME write reaches the period index of a valley already
added, the model renumbers that valley but keeps the offsets planned for it.
Both were found by reading the specification against the model, not by a
failing test.

The model takes a step in its step cycle S (section 7.2 of the
specification) and spaces the records of a catch-up exactly 8 cycles apart,
where the time base keeps at least 8. ACTIVE is therefore not compared over a
catch-up of two periods or more, and STATUS.SEQ and PERIOD_IDX are not
compared from S − 2 until the records of a catch-up have come, or until S + 5
when there is none. The specification does not say whether a valley in cycle S
or just after it passes at its old time. When a step meets a valley in
S − 1 to S + 3, or a commit point in S − 3 to S − 1, which also covers the
report's span of a cycle, the three fields are not compared until the record
of the next commit point.

The model does not leave out the valleys of a phase that a period word
shorter than the one before it by more than T/N drops (section 7.3 of the
specification). Gate edges are affected only when P_NOM is written while the
gates run, which no test does, and the model counts such a valley of a
running phase as a timing ambiguity.
