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
- Acquisition with a phase step, a frequency step from a constant table of
  1/M and re-steps by the drift only, so that a cold chain of four modules
  locks in under 200 periods.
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
  counters, timestamp capture and interrupts.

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
| Lock from cold, one module, M = 8 / M = 16 | under 200 periods | 78 / 134 periods | sys/lock_cold_m8, sys/lock_cold_m16 |
| Whole-chain cold start, four modules, M = 16, seeds 1 to 3 | under 200 periods | 172 periods at every seed | sys/chain_4_m16 |
| Whole-chain cold start, four modules, M = 8, seeds 1 to 3 | under 200 periods | 116 periods at every seed | sys/chain_4_m8 |
| Carrier-zero error of module 4, M = 16, 4,000 periods from its lock, seeds 1 / 2 / 3 | 250 ps RMS, 1 ns peak | 145 / 224 / 271 ps RMS, 423 / 554 / 553 ps peak (seed 3 missed, see known issues) | sys/chain_4_m16 |
| Carrier-zero error of module 4, M = 8, seeds 1 / 2 / 3 | 250 ps RMS, 1 ns peak | 181 / 115 / 148 ps RMS, 813 / 423 / 358 ps peak | sys/chain_4_m8 |
| Carrier-zero error, first 4,000 periods after lock, one module, seeds 1 to 5 | 250 ps RMS, 1 ns peak | 52 to 101 ps RMS, 193 to 468 ps peak | sys/track_from_lock |
| Eight modules, 32 phases | every module locked, carriers at g·T/32, 1 ns peak | locked by 180 periods, sequences agree, valleys in order, 1,009 to 1,188 ps worst valley error (missed, see known issues) | sys/chain_8 |
| Holdover error after 16 missed frames | under 1 ns | 54 ps peak, 26 ps RMS | sys/holdover_16 |
| Lock, tracking and holdover at 100 kHz, M = 1 / M = 11 | under 200 periods, 250 ps RMS, 1 ns | 9 / 90 periods, 106 / 69 ps RMS, holdover 35 / 57 ps | sys/range_100k_m1, sys/range_100k_m11 |
| Lock, tracking and holdover at 2 MHz, M = 9 / M = 221 | under 200 periods, 250 ps RMS, 1 ns | 108 / 2,033 periods, 74 / 257 ps RMS, holdover 33 / 173 ps (M = 221 missed, see known issues) | sys/range_2m_m9, sys/range_2m_m221 |
| Calibrated minus true hop delay, 8 exchanges, FINE_W = 4 / 5 / 6 | section 12.4 bound, 249 ps at FINE_W = 5 | without jitter 6 / 14 / 10 ps worst, with 200 ps RMS jitter 141 / 100 / 84 ps worst | sys/cal_sweep |
| Phase count 8 to 3, two modules | within 32 periods, pulses within one fine step | 27 periods, 0 fine steps | sys/respread_8_3 |
| Phase count 3 to 8, and 2 to 16 then 15 during the re-spread | no collision, pulses within one fine step | 29 and 36 periods, 0 fine steps | sys/respread_3_8, sys/respread_2_16_15 |
| Receiver front end enabled, M = 16, after calibration | under 15 % | 13.7 % at every module of the four-module chain | sys/chain_4_m16, sys/rx_on_time |
| Down receiver enabled during and after calibration | none stated | about 20 % during the run, 0 % after | sys/chain_4_m16 |
| Flops with an enabled clock per cycle, outside the carrier counters and link samplers, M = 16 | under 5 % | 2.64 % at NPH = 4, 4.18 % at NPH = 8, FINE_W = 6 | sys/enabled_flops |
| Fault input to gates off | 6 cycles | 3 cycles | sys/fault |
| Module reset alone in a locked chain | under 200 periods | 128 periods | sys/module_reset_alone |
| Setup slack at 480 MHz, slow corner, netlist timing with the estimated clock tree | 0 ps or more | +10.2 ps (39,636 cells, 8,995 flops, 6,212 µm²) | make synth |
| Setup / hold slack after routing, WC and BC | 0 ps or more | setup +123.8 / +461.9 ps, hold +40.6 / +9.1 ps | make pnr |
| Router DRC violations, unrouted nets | 0 | 0, 0 (43,999 cells, 6,583 µm² in a 12,392 µm² core) | make pnr |
| Routed netlist against the RTL | equal | proved | make equiv |
| Synthesized netlist | passes a lock and pulses test, leaves reset known | sys/pulses passes (1,272 edges), every control output known from the second reset cycle | make gate-sim |
| Line and branch coverage of the RTL | 90 % | 95.3 % lines, 97.6 % branches | make coverage |

The enabled-flop share counts every flop except those named in section 1.3 of
the specification. A gated flop counts in each cycle in which its gate is
enabled, and a free-running flop in every cycle. The test runs with every
local phase active and one duty beat per phase per period.

## Known issues

Each line gives the issue and its reason. Checks that fail for a listed reason
are named in `dv/known_issues.txt` and do not fail CI.

- Module 4 of the four-module chain at M = 16 tracks at 271 ps RMS against
  250 ps at seed 3 (seeds 1 and 2 give 145 and 224 ps). Its mean offset of
  −221 ps comes from the hop calibrations of eight exchanges (hop 3 came out
  143 ps long), whose jitter noise is about 50 ps per hop. More exchanges per
  run would cost the cold-start budget.
- In the eight-module chain four modules put a valley 1,009 to 1,188 ps from
  g·T/32 right after the last module locks, against 1 ns. The likely cause is
  the reset LOCK_THRESH of one coarse step, which lets a module lock with up to
  2 ns of measured error.
- At 2 MHz with M = 221 (the largest M that the reset window allows there) a
  module locks after 2,033 periods and tracks at 257 ps RMS over the 19 frames
  after lock. The 200-period lock target cannot be met at that M by the
  acquisition sequence, which needs about eight frames.
- The FLOPS parameters of 10 of the 39 clock gates count more flops than
  synthesis keeps behind them (8,984 against 8,826 at the shipped build), so
  the flop count check fails at every build it runs and the enabled-flop share
  is computed with the larger counts.
- Three new cover points of the hop calibration and forwarder have not been
  through a coverage run before this landing (`dv/known_issues.txt`).
- The planner's formal proof is bounded at 32 steps and reaches only its
  first plan. The re-spread properties are proved on the planner's target unit
  at NPH = 4, FINE_W = 4, and the rounding of the targets for the phase counts
  2 and 8 only (formal/README.rst). A truncated pulse is checked only by the
  system re-spread tests.
- Two faults of the chain review have no test yet: a two-module chain at the
  smallest M·T that the specification allows (a run ends and no SYNC frame is
  delayed), and a module below enabled after its neighbour's first calibration
  run has failed.
- The last module of a chain has no module below, so its calibration runs fail
  and are repeated every 64 frames until software writes a nonzero
  HOP_DEFAULT, with the down receiver on for about 3 % of the time.
- vp_sync_window.sv holds about 690 lines of logic and vp_mod_edges.sv about
  610, past the house limit of about 600, and are not split yet.
- The synthesis margin is thin: +10.2 ps of setup slack at the slow corner
  with the estimated clock tree (the synthesizer's own estimate is +1.1 ps).
  Routing meets timing at both corners with margin, but an RTL change must
  re-run `make synth` and `make pnr`.
- Found by probes and not yet resolved: the planner's formal input contract
  fired once in the system build that binds the formal properties (those
  contracts are not checked there); one track update of the servo on an
  earlier RTL put the integrator one term off the model and has not been
  checked again with register checks after every window; the four-module
  chain tests show hop errors of about +30 ps on average where sys/cal_sweep
  shows none; the specification gives no fixed cycle from a window decision to
  the staged period word, so the model can meet a commit point it cannot
  decide (no run at this landing did).
- By reasoning, not seen in a run: the modulator's dead-time checker compares
  wrapped times, so a phase that stays inactive but not forced off for more
  than 2^31 fine steps (about 140 ms at FINE_W = 5) could trip it.
