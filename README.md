# Violet-PWM

Violet-PWM is a distributed PWM synchronization and interleaving controller
for stacked SiC and GaN power stages. Each chip drives NPH local half-bridge
phases (four in the shipped build), locks its carriers to a master over a
Manchester-coded daisy-chain link with 65 ps edge placement, and interleaves
up to 32 phases across the chain. It is written in SystemVerilog for one
480 MHz clock domain on ASAP7.

## Block diagram

```
                        rx enable
               +<-------------------------------+
               v                                |
  up_rx_i -> [vp_link_rx up] --frames--> [vp_sync_window] --job--> [vp_servo]
                |       |                       |     ^              |
                |       |          frame reports|     +---result-----+
                |       |                       v                    | P, step
                |       |                 [vp_planner]         [vp_timebase]
                |       |                       | offsets            | reference
                |       |                       v                    v periods
                |       |                 [vp_carrier] <-------------+
                |       |                       | commits
                |       |   s_axis_* ---> [vp_modulator] --> [vp_gate_out] --> gate_*_o
                |       |                                         ^
                |       |                     fault_i --> [vp_protect]
                |       |
                |       +--CAL_REQ--> [vp_hop_cal] --CAL_RESP--> up_tx_o
                |                       ^    | hop delay, CAL_REQ
                |                       |    v
                +-------SYNC------------|-> [vp_forwarder] --> dn_tx_o
                                        |
  dn_rx_i -> [vp_link_rx dn] --CAL_RESP-+

  [vp_regs] APB4 registers, counters, capture, events, irq_o
```

## Features

- Oversampled Manchester receiver with CRC-16/CCITT, code-violation checks and
  a leading-edge timestamp from the TDC report, correct across the coarse wrap.
- Predicted arrival window with guarded receiver enable, and the
  ACQUIRE / TRACK / HOLDOVER / LOS state machine with sequence tracking.
- Acquisition as a least-squares fit of phase and frequency made of steps,
  with gains from a constant table, so that the end of a four-hop chain locks
  with a small frequency error and a cold chain of four modules locks in
  under 200 periods.
- PI servo on a serial datapath with one two-stage 18x18 multiplier, gains
  normalized by the frame delay so that the reset gains are stable over the
  whole carrier and chain range, a gain hand-over after lock, and anti-windup.
- Reference carrier with a 42-bit period word, commit points ahead of each
  valley, and per-phase carriers whose shadow registers load only at a valley.
- Interleave planner with apply-at-sequence phase-count commands, recovery of
  a missed command, and hitless re-spread at T/64 per period.
- Modulator with per-leg dead time, minimum pulse and clamps, and gate outputs
  with three pending edges per leg and a last interlock.
- Chain forwarding with residence correction, and a round-trip hop
  calibration of every hop in parallel that never delays a forwarded frame.
- Fault inputs with a fixed bound to gates off, and APB4 registers with
  counters, timestamp capture, interrupts and a release number (VERSION).

The specification is `doc/interface.rst`, the design review is
`doc/design_review.rst` and the verification plan is
`doc/verification_plan.rst`. The tools and the step each one runs are
described in `tools/README.rst`. The C register header is `sw/vp_regs.h`.

## Use

The checks run with `make ci`, which lints every build, runs the unit and
system tests, the elaboration check, coverage, the servo testbench in the
simulator, every formal proof task, the flop count check against synthesis and
the mutants with the equivalence proofs of those that survive, and ends with a
line `N passed, N failed`. Single targets: `make lint`, `make test`,
`make elab`, `make coverage`, `make formal` and `make test-sim`.

Outside CI, `make model` runs the protocol model of the chain (about a
minute). `make synth` synthesizes vp_top at the slow corner. `make pnr`
synthesizes vp_top and lays it out whole under the stock OpenROAD flow scripts
for ASAP7 at 480 MHz, at the slow (WC) and fast (BC) corners, from
`syn/config.mk` and `syn/constraints.sdc`, which give every port separate
minimum and maximum delays. `make pnr-report` prints the figures of the last
run and fails on a missed goal or a report it cannot read. `make equiv` proves
the routed netlist equal to the RTL, and `make gate-sim` runs sys/pulses and a
reset from unknown values on the synthesized netlist.

## Measured results

The system figures below were measured by `make test` on the shipped build
(NPH = 4, FINE_W = 5) at seed 1 unless stated, with ±100 ppm crystals,
neighbours close to 200 ppm apart, 200 ps RMS edge jitter and a carrier of
1 MHz unless stated. The layout figures are from `make synth`, `make pnr`,
`make equiv` and `make gate-sim` on the same RTL.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Lock from cold, one module, M = 8 / M = 16 | under 200 periods | 94 / 166 periods | sys/lock_cold_m8, sys/lock_cold_m16 |
| Whole-chain cold start, four modules, M = 16, seeds 1 to 3 | under 200 periods | 172 periods at every seed | sys/chain_4_m16 |
| Whole-chain cold start, four modules, M = 8, seeds 1 to 3 | under 200 periods | 116 periods at every seed | sys/chain_4_m8 |
| Carrier-zero error of module 4, M = 16, 4,000 periods from its lock, seeds 1 / 2 / 3 | 250 ps RMS, 1 ns peak | 170 / 150 / 169 ps RMS, 488 / 489 / 488 ps peak | sys/chain_4_m16 |
| Carrier-zero error of module 4, M = 8, seeds 1 / 2 / 3 | 250 ps RMS, 1 ns peak | 109 / 167 / 143 ps RMS, 424 / 424 / 814 ps peak | sys/chain_4_m8 |
| One module fed as module 4 of a four-hop chain, 2 MHz, M = 16, 400 ps RMS edge jitter, latency 2,870 to 2,910 cycles (seeds 1 to 10) or 3,400 to 3,480 cycles (seeds 1 to 4), at NPH = 4, FINE_W = 5 and NPH = 8, FINE_W = 6 | lock under 200 periods, 250 ps RMS, 1 ns peak over 4,000 periods | lock after 182 to 184 periods; 77 to 213 ps RMS and 238 to 658 ps peak at every seed of both builds | sys/chain_end, sys/chain_end_late |
| Carrier-zero error, first 4,000 periods after lock, one module, seeds 1 to 5 | 250 ps RMS, 1 ns peak | 60 to 83 ps RMS, 256 to 399 ps peak | sys/track_from_lock |
| Eight modules, 32 phases | every module locked, carriers at g·T/32, 1 ns peak | locked by 180 periods, sequences agree, valleys in order, 672 ps worst valley error (probe seeds miss, see known issues) | sys/chain_8 |
| Frames reported after the next local boundary, four modules at M = 8 and 1.2 MHz (module 4 reports 646 cycles after it) | every boundary after a step gets its window (section 6.3) | 41 of 41 windows after steps accepted, every module's registers equal to the model's after each window, lock after 84 to 116 periods | sys/step_window_chain |
| Holdover error after 16 missed frames | under 1 ns | 40 ps peak, 20 ps RMS | sys/holdover_16 |
| Lock, tracking and holdover at 100 kHz, M = 1 / M = 11 | under 200 periods, 250 ps RMS, 1 ns | 11 / 112 periods, 66 / 85 ps RMS, holdover 53 / 45 ps | sys/range_100k_m1, sys/range_100k_m11 |
| Lock, tracking and holdover at 2 MHz, M = 9 / M = 221 | under 200 periods, 250 ps RMS, 1 ns | 125 / 2,254 periods, 76 / 107 ps RMS, holdover 50 / 139 ps (M = 221 lock missed, see known issues) | sys/range_2m_m9, sys/range_2m_m221 |
| Tracking at 2 MHz, M = 221, one frame at the new P_NOM before the enable, 30 draws of jitter and ±100 ppm offsets | 250 ps RMS, 1 ns peak | 79 to 203 ps RMS and 143 to 393 ps peak at the frame boundaries, 71 to 198 ps RMS and 173 to 416 ps peak at every valley, lock after 2,032 periods | sys/range_m221_draws (seeds 19 to 26 in `make test`, seeds 1 to 30 with `make sys SYS_TESTS=range_m221_draws SEED=n`) |
| Calibrated minus true hop delay, 8 exchanges, FINE_W = 4 / 5 / 6 | section 12.4 bound, 249 ps at FINE_W = 5 for the terms that the testbench models | without jitter 6 / 11 / 10 ps worst, with 200 ps RMS jitter 141 / 76 / 84 ps worst | sys/cal_sweep |
| Phase count 8 to 3, two modules | within 32 periods, pulses within one fine step | 27 periods, 0 fine steps | sys/respread_8_3 |
| Phase count 3 to 8, and 2 to 16 then 15 during the re-spread | no collision, pulses within one fine step | 29 and 36 periods, 0 fine steps | sys/respread_3_8, sys/respread_2_16_15 |
| Receiver front end enabled, M = 16, after calibration | under 15 % | 13.7 % at every module of the four-module chain | sys/chain_4_m16, sys/rx_on_time |
| Down receiver enabled during and after calibration | none stated | about 20 % during the run, 0 % after | sys/chain_4_m16 |
| Flops with an enabled clock per cycle, outside the carrier counters and link samplers, M = 16 | under 5 % | 2.64 % at NPH = 4, 4.18 % at NPH = 8, FINE_W = 6 | sys/enabled_flops |
| Fault input to gates off | 6 cycles | 3 cycles | sys/fault |
| Module reset alone in a locked chain | under 200 periods | 160 periods | sys/module_reset_alone |
| Two-module chain at M·T = 2,160 / 2,048 cycles, the least a chain allows | under 200 periods, 250 ps RMS, 1 ns peak, no forwarded frame delayed | 183 / 174 periods, module 2 at 98 / 90 ps RMS, 281 / 175 ps peak, every frame launched 958 to 960 cycles after its leading edge | sys/chain_2m_m9, sys/chain_2_mt2048 |
| Module below enabled after a failed first run | CORR_VALID clear until a run is done, repeat after 64 frames | clear on all 77 frames before the run, repeat on the 64th frame, done 1,040 periods after the enable | sys/cal_below_late |
| Setup slack at 480 MHz, slow corner, netlist timing with the estimated clock tree | 0 ps or more | +50.0 ps (40,999 cells, 9,111 flops, 6,401 µm²); the launch skew check is left to the layout (see known issues) | make synth |
| Setup / hold slack after routing, WC and BC | 0 ps or more | setup +21.6 / +38.9 ps, hold +41.5 / +8.6 ps; the setup figures are those of the launch skew check | make pnr |
| Launch delay of `dn_tx_o` minus that of `up_tx_o`, WC and BC | within ±50 ps (section 12.4) | +11.7 / +3.6 ps (389.3 − 377.5 ps and 198.9 − 195.4 ps, latest rising edges) | make pnr |
| Router DRC violations, unrouted nets | 0 | 0, 0 (45,365 cells, 6,779 µm² in a 12,762 µm² core) | make pnr |
| Routed netlist against the RTL | equal | proved | make equiv |
| Synthesized netlist | passes a lock and pulses test, leaves reset known | sys/pulses passes (1,272 edges), every control output known from the second reset cycle on, over 70 cycles | make gate-sim |
| Line and branch coverage of the RTL | 90 % | 96.7 % lines, 97.7 % branches, 46 of 50 cover points hit and 4 excluded with reasons | make coverage |

The enabled-flop share counts every flop except those named in section 1.3 of
the specification. A gated flop counts in each cycle in which its gate is
enabled, and a free-running flop in every cycle. The test runs with every
local phase active and one duty beat per phase per period.

## Known issues

Each line gives the issue and its reason. Checks that fail for a listed reason
are named in `dv/known_issues.txt` with the failure lines they are expected to
print, and do not fail CI when they fail with those lines alone. Any other
failure of a listed check fails CI. Release 1.0 is not marked, and VERSION
reads 0.9, because two soak disagreements wait for the specification to
decide them, the model leaves some fields unchecked next to a step, and the
chain targets below are missed.

- The constrained-random soak tests (sys/soak_single and sys/soak_chain2)
  pass at seeds 1 to 3 at the shipped build in CI. Outside CI, with the fit
  acquisition, soak_single passes at seeds 4 to 8 and soak_chain2 at seeds 5
  to 8. Seeds 9 to 16, the NPH = 1 and NPH = 8 probe seeds and the runs four
  times as long were not repeated with it. Every earlier disagreement was a
  fault of the model or the test and is mended. No run showed an overlap, a
  dead-time breach, a watchdog or a hang.
- soak_chain2 seeds 4 and 15 stop on a timing ambiguity of the model. At
  seed 4 a calibration request is taken next to the cycle in which a window
  opens, where the receiver may take an edge in n + 2 to n + 4 and the
  specification gives no aperture. At seed 15 a phase step's first record
  falls in S + 7, the cycle from which STATUS.N reads the frame's count, and
  the model knows the report cycle only to within one cycle. The test does
  not keep its stimulus clear of these cases. chain_4 at NPH = 8,
  FINE_W = 6 (seeds 1 and 2, outside CI) stops on the second kind, at the
  phase step of module 4. With the fit acquisition soak_chain2 seed 4 also
  reads the staged period word of an acquire step new in the cycle after
  D + 17, as section 6.1 gives, where the model expects the old one, which
  points to the read timing of the model or the test and was not traced.
- Two questions are open in the specification. Whether a valley in cycle S
  or just after it passes at its old time: the RTL lets it pass, and the
  model leaves STATUS.SEQ, PERIOD_IDX and PHASE_STATUS.ACTIVE unchecked for
  a step from S − 1 to S + 3 of a valley or S − 3 to S − 1 of a commit point
  (soak_chain2 seed 7). And whether the active count of a frame whose
  outcome moves HOLDOVER to LOS applies at once or as a late change at the
  next boundary (section 8.2): at NPH = 1, FINE_W = 4, soak_chain2 seed 2,
  the RTL reads the new N about 160 cycles after the report and the model
  only at the next boundary. The model also spaces catch-up records exactly
  8 cycles apart, where the specification says at least 8, and leaves ACTIVE
  unchecked over a catch-up of two or more periods. After every step it
  leaves STATUS.SEQ and PERIOD_IDX unchecked from S − 2 to S + 5, and after a
  step with a catch-up until its last record has shown, although section 5.4
  gives the cycle from which STATUS.SEQ reads the new value.
- The soak tests and the link tests found four faults of the RTL, now fixed:
  a pending phase-count command that stayed pending for ever across OFF, a
  phase started by a re-spread that could lose its first valley, a window
  held past its end by a frame already in decode, and a forwarded frame that
  could carry CORR_VALID with the old hop delay.
- At M = 8 the four-module chain misses the peak target at module 4 at two
  probe seeds outside the test list, 4 and 6 (1,010 and 1,205 ps against
  1 ns, at 178 and 228 ps RMS); seeds 1 to 3 and 5 pass. At seed 6 the
  frequency step reads two timestamps about two sigma apart (53 ppm off),
  the residence that the modules above convert moves the correction by
  about 15 fine steps in the next frame when they take their own frequency
  steps, which the fit reads as slope, and the CORR_VALID re-step at j = 8
  leaves only three acquire steps before the lock, which is taken 34 ppm
  off. The hand-over then takes some 230 periods to remove it.
- In the eight-module chain every valley lies within 1 ns of g·T/32 at the
  test seed (672 ps worst), but at probe seeds 2, 7 and 9 the last modules
  miss (1,017, 1,342 and 2,254 ps, at modules 6 to 8). The timestamp noise
  of a module is the sum of the edge jitter of every hop above it (about
  570 ps RMS at module 8), and the modules above it take their frequency
  steps in the frame before j = 4 and move the correction by about 6 fine
  steps each at 200 ppm (25 fine steps at module 8 of seed 9), which the
  fit takes as slope. A rule on the correction field and a re-step at
  j = 4 with a fit of two phases were tried and not taken (design review,
  section 11, A3).
- A hop shorter than 2·LOCK_THRESH (4 ns at FINE_W = 5) that completes its
  calibration while CORR_VALID is clear is taken into the fit as slope
  (section 5.3): sys/fit_short_hop misses 1 ns and 250 ps RMS with a hop of
  40 fine steps (1,478 to 1,498 ps), and with 30 and 63 fine steps at one
  seed each. These tests and sys/fit_two_hops also miss the lock target,
  because CORR_VALID comes at j = 10 in their script and its re-step
  restarts the lock count (246 periods). In sys/fit_two_jumps_valid, two
  jumps over the threshold with CORR_VALID set, the second takes the
  frequency step that follows a re-step on the threshold and reads the jump
  as drift, and the fit starts again, so the module locks after 278 to 326
  periods, with 2,055 and 1,304 ps peak at seeds 2 and 3.
- At 2 MHz with M = 221 (the largest M that the reset window allows there) a
  module locks after 2,254 periods against the 2,210 of ten frames, the fit
  length FIT_MIN of section 5.3. The 200-period lock target cannot be met at
  that M. The test writes P_NOM just before it sets CTRL.EN, so the first
  window after the phase step misses (section 5.2 of the specification) and
  a second phase step costs a frame. Tracking at that M meets its targets
  over 30 draws (sys/range_m221_draws).
- The master-time unit keeps ten offset flops and a merged control bit that
  synthesis finds to be sign copies or constant. A version without them
  could not be related to its RTL by the equivalence check, so the unit is
  kept as it is and its FLOPS parameter counts only the flops synthesis keeps.
- The planner's formal proof is bounded at 32 steps and reaches only its
  first plan. The re-spread properties are proved on the planner's target unit
  at NPH = 4, FINE_W = 4, and the rounding of the targets for the phase counts
  2 and 8 only (formal/README.rst). A truncated pulse is checked only by the
  system re-spread tests.
- The last module of a chain has no module below, so its calibration runs fail
  and are repeated every 64 frames until software writes a nonzero
  HOP_DEFAULT, with the down receiver on for about 3 % of the time and a
  CAL_FAIL event at every repeat (one every 560,640 cycles at 1 MHz, M = 16,
  section 12.3), which software that enables its interrupt has to expect. Spacing
  the repeats further apart would lengthen the time in which a module added
  below is calibrated (64 frames and one run, section 12.3), so it is left
  as it is.
- A FRAME or P_NOM write in OFF in the middle of a frame makes the first
  window after the next phase step miss, which costs about two frames of
  relock (section 5.2 of the specification).
- Synthesis cannot place the launch skew check of the transmitter lines
  (section 12.4), so its own layout estimate misses that check by 28 ps
  while its netlist timing meets every path. The routed layout meets the
  check, and its setup slack is that check's. An RTL change must re-run
  `make synth` and `make pnr`.
- One track update of the servo on an earlier RTL put the integrator one term
  off the model. The servo's datapath was read for that fault and none was
  found, and the registers of every module of the chain tests are now compared
  with the model after every window (sys/chain_4_m16_every in CI) without a
  mismatch, so the case is not reproduced but not explained either.
- The model does not extend a window's hold for a frame flagged CAL_FOLLOWS,
  and a late FRAME write renumbers a valley but keeps the planned offsets in
  the model, and the model does not leave out the valleys that a shorter
  period word drops (section 7.3 of the specification, verification plan).
  The soak tests leave out on purpose the
  fragment of a frame cut by the front end's wake-up, PHASE_CFG.BASE, the
  fault inputs and P_NOM writes while enabled (verification plan).
- A phase-count command armed in the first cycle in which its boundary's
  sequence shows still applies at that boundary, but raises CMD_LATE
  (section 8.2 of the specification).
- A window whose end has already passed when it starts, while a frame is in
  decode, ends at once as a miss. The specification gives no decision cycle
  for that case.
- A module that locks while the rest of the chain re-spreads took the new
  phase count at once in ACQUIRE and starts its added phases before k_a + D,
  where a moving phase of another module can pass over them (design review,
  section 9, P1). A period change of more than T/N during a re-spread can
  move a moving phase past T, and a P_NOM write while the gates run can move
  an offset by more than T/64 (P2 and P3). D_rest does not count a
  re-spread that added no phases, so the next change can start its phases a
  period before the last phase of that re-spread lands (P4). No test covers
  these cases.
- A frame whose leading edge comes before a late window opens, whose
  timestamp lies in the window and whose report falls in the window's last
  open cycle, is counted as a miss. Judging it would move the decision past
  the D of section 6.1.
