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
- PI servo on a serial datapath with one two-stage 18x18 multiplier, acquire
  and track gains, anti-windup, a full-range phase step at acquisition, and
  correction conversion with the frequency estimate.
- Reference carrier with a 42-bit period word, commit points ahead of each
  valley, and per-phase carriers whose shadow registers load only at a valley.
- Interleave planner with apply-at-sequence phase-count commands, recovery of
  a missed command, and hitless re-spread at T/64 per period.
- Modulator with per-leg dead time, minimum pulse and clamps, and gate outputs
  with three pending edges per leg and a last interlock.
- Fault inputs with a fixed bound to gates off, and APB4 registers with
  counters, timestamp capture and interrupts.

The specification is `doc/interface.rst`. The tools and the step each one runs
are described in `tools/README.rst`.

## Use

The checks run with `make ci`, which lints every build, runs the unit and
system tests, the elaboration check, coverage, the servo testbench in the
simulator, every formal proof task, the flop count check against synthesis and
the mutants with the equivalence proofs of those that survive, and ends with a
line `N passed, N failed`. Single
targets: `make lint`, `make test`, `make elab`, `make coverage`, `make synth`,
`make test-sim`, `make formal` and `make model` (the protocol model, outside
CI).

## Measured results

The figures below were measured by `make test` (the system testbench,
NPH = 4, FINE_W = 5, seed 1, one module locked to a master model over one hop
with ±100 ppm crystals and 200 ps RMS edge jitter) and by `make synth`.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Lock from cold, 1 MHz, M = 8 | under 200 periods | 94 periods | sys/lock_cold_m8 |
| Lock from cold, 1 MHz, M = 16 | under 200 periods | 134 periods | sys/lock_cold_m16 |
| Carrier-zero error, first 4,000 periods after lock | 250 ps RMS, 1 ns peak | 333 ps RMS, 855 ps peak (missed, see known issues) | sys/track_from_lock |
| Carrier-zero error, periods 1,500 to 4,000 after lock | 250 ps RMS, 1 ns peak | 92 ps RMS, 201 ps peak | sys/track_4000 |
| Holdover error after 16 missed frames | under 1 ns | 252 ps peak | sys/holdover_16 |
| Receiver front end enabled, 1 MHz, M = 16 | under 15 % | 13.7 % | sys/rx_on_time |
| Flops with an enabled clock per cycle, outside the carrier counters and link samplers, 1 MHz, M = 16 | under 5 % | 2.64 % (NPH = 4), 4.24 % at NPH = 8, FINE_W = 6 | sys/enabled_flops |
| Fault input to gates off | 6 cycles | 3 cycles | sys/fault |
| Second hop carrier-zero error (two modules) | 250 ps RMS | 124 ps RMS, 346 ps peak | sys/chain_2 |
| Fourth hop carrier-zero error, 4,000 periods | 250 ps RMS, 1 ns peak | 277 ps RMS, 619 ps peak (missed, see known issues) | sys/chain_4 |
| Whole-chain cold start, four hops | under 200 periods | 1,228 periods (missed, see known issues) | sys/chain_4 |
| Module reset alone in a locked chain | under 200 periods | 80.5 periods | sys/module_reset_alone |
| Setup slack at 480 MHz, slow corner, vp_top | 0 ps or more | +1.4 ps (netlist timing with the estimated clock tree) | make synth |
| Line and branch coverage of the RTL | 90 % | 93.5 % lines, 97.8 % branches | make coverage |

The enabled-flop share counts every flop except those named in section 1.3 of
the specification (8,917 of the 8,995 flops that synthesis keeps at the shipped
build). A gated flop counts in each cycle in which its gate is enabled, and a
free-running flop in every cycle. The test runs with every local phase active
and one duty beat per phase per period.

## Known issues

Each line gives the issue and its reason. Checks that fail for a listed reason
are named in `dv/known_issues.txt` and do not fail CI.

- The tracking target is missed over the first 4,000 periods after lock at
  seed 1 (333 ps RMS against 250 ps; seeds 2 and 3 give 167 and 176 ps). The
  loop declares lock on the phase error alone, and the track gains take about
  1,100 periods to remove the frequency error left by acquisition.
- The four-hop targets are missed at seed 1 (sys/chain_4). Module 4 tracks
  the master at 277 ps RMS and 619 ps peak against 250 ps RMS, mostly a
  constant 234 ps left by hop calibrations that came out 86 to 150 ps short.
  The whole-chain cold start takes 1,228 periods against 200, because module 4
  misses every window after the re-step that follows the arrival of
  CORR_VALID, goes to LOS and steps again. The reference model agrees with the
  RTL here, so the specification of the window after a re-step is in
  question.
- At the end of a long chain a frame can end after the next local boundary,
  so d in the loop model of section 6.2 exceeds M and the reset acquire gains
  are unstable. sys/long_chain_seq programs halved acquire gains. The
  specification does not yet bound the acquire gains against d.
- A hop calibration run of eight exchanges spans a frame boundary at 1 MHz and
  M = 16, so a SYNC frame forwarded in that frame waits behind a calibration
  request and can miss the downstream window. The requester does not yet
  stop before the next forwarding time.
- In sawtooth mode the first period after a phase starts is clamped to 100 %,
  because a start turns the low side on at the valley and rise = V is then
  less than L + MINP (section 10.2 and 10.3 of the specification).
- The carrier does not take the catch-up flag of the time base. After a
  negative step it drops the stale periods instead, which is safe because the
  gates are off in ACQUIRE.
- The planner's formal proof is bounded at 32 steps and reaches only its
  first plan. The re-spread slew is proved on the planner's target unit for
  every computation, and the rounding of the targets for the phase counts
  2 and 8 only (formal/README.rst).
- Five mutants survive their tests. M08, M13 and M15 are proved equivalent
  (`python3 dv/mutants/equiv/prove.py ID`), and CI runs those proofs at the
  shipped build and at NPH = 1, FINE_W = 4 and NPH = 8, FINE_W = 6. M09 is not
  equivalent at the planner's ports and needs a planner test, and M28 needs a
  time base test with a changing step value.
- Nine of the 41 cover points of the RTL are not hit. They are excluded with
  their reasons in dv/coverage/exclusions.txt, six of them until a directed
  test drives them.
- The FLOPS parameters of 10 of the 39 clock gates count more flops than
  synthesis keeps behind them (8,984 against 8,826 at the shipped build), so
  the flop count check fails at every build it runs.
- make pnr, the equivalence check of the routed netlist and the gate-level
  run from unknown values are not done.
- vp_modulator.sv holds about 790 lines of logic, past the house limit of
  about 600, and is not split yet.
