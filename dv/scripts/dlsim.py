#!/usr/bin/env python3
# =============================================================================
# dlsim.py : per-frame loop model of the servo, simulated with SciPy
# =============================================================================
"""Per-frame loop model of the Violet-PWM servo (Interface Specification, 6.2).

States are the phase error e_k, the integrator I_k and the previous
correction u_(k-1), all in fine steps. The first input is a change of the
master phase seen at frame k, the second the master period offset delta.

  poles   pole magnitudes for a gain pair, M and d from 2 to 4
  step    phase error after a master phase step
  check   compare a measured response (columns: frame, measured, harness
          model) with dlsim and a bound
"""

import argparse
import sys

import numpy as np
from scipy import signal

TRACK = (0x31EB8 / 2.0**25, 0x28F5C / 2.0**30)
ACQUIRE = (0x30000 / 2.0**22, 0x20000 / 2.0**23)


# =============================================================================
# State-space form
# =============================================================================

def loop_system(kp, ki, m, d):
    """Discrete state-space system of the loop, one step per frame."""
    g = kp + ki
    a = np.array([
        [1.0 - (m - d) * g, -(m - d), -d],
        [ki, 1.0, 0.0],
        [g, 1.0, 0.0],
    ])
    b = np.array([
        [1.0 - (m - d) * g, float(m)],
        [ki, 0.0],
        [g, 0.0],
    ])
    c = np.array([[1.0, 0.0, 0.0]])
    dd = np.array([[1.0, 0.0]])
    return signal.StateSpace(a, b, c, dd, dt=1)


def step_response(kp, ki, m, d, step, frames):
    """Phase error per frame after a master phase step at frame 0."""
    sys_d = loop_system(kp, ki, m, d)
    u = np.zeros((frames, 2))
    u[0, 0] = step
    _, y, _ = signal.dlsim(sys_d, u)
    return y[:, 0]


def slow_poles(kp, ki, m, d):
    mags = np.sort(np.abs(np.linalg.eigvals(loop_system(kp, ki, m, d).A)))[::-1]
    return mags


# =============================================================================
# Commands
# =============================================================================

def cmd_poles(args):
    kp, ki = args.kp, args.ki
    ok = True
    for d in (2, 3, 4):
        mags = slow_poles(kp, ki, args.m, d)
        slow_ok = mags[1] >= 1.0 - 1.0 / 16 and mags[0] < 1.0
        ok = ok and (slow_ok or not args.require)
        print(f"d={d} poles |z| = " + ", ".join(f"{x:.4f}" for x in mags)
              + ("" if slow_ok else "  (outside the track requirement)"))
    return 0 if ok else 1


def cmd_step(args):
    y = step_response(args.kp, args.ki, args.m, args.d, args.step, args.frames)
    for k, v in enumerate(y):
        print(f"{k} {v:.3f}")
    return 0


def cmd_check(args):
    data = np.loadtxt(args.file, ndmin=2)
    frames = data.shape[0]
    y = step_response(args.kp, args.ki, args.m, args.d, args.step, frames)
    measured = data[:, 1]
    harness = data[:, 2]
    model_diff = np.max(np.abs(harness - y))
    worst = np.max(np.abs(measured - y))
    bound = args.bound if args.bound is not None else 3.0 + 0.03 * abs(args.step)
    print(f"frames {frames}, harness loop model vs dlsim {model_diff:.2e}, "
          f"measured vs dlsim worst {worst:.2f} fine steps (bound {bound:.2f})")
    return 0 if (model_diff < 1e-4 and worst <= bound) else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("command", choices=["poles", "step", "check"])
    parser.add_argument("file", nargs="?")
    parser.add_argument("--gains", choices=["track", "acquire"], default="track")
    parser.add_argument("--kp", type=float)
    parser.add_argument("--ki", type=float)
    parser.add_argument("--m", type=int, default=16)
    parser.add_argument("--d", type=int, default=3)
    parser.add_argument("--step", type=float, default=192.0)
    parser.add_argument("--frames", type=int, default=70)
    parser.add_argument("--bound", type=float)
    parser.add_argument("--require", action="store_true",
                        help="fail when the two slow poles are faster than 1 - 1/16")
    args = parser.parse_args()
    pair = TRACK if args.gains == "track" else ACQUIRE
    args.kp = pair[0] if args.kp is None else args.kp
    args.ki = pair[1] if args.ki is None else args.ki
    if args.command == "check" and not args.file:
        parser.error("check needs a file")
    return {"poles": cmd_poles, "step": cmd_step, "check": cmd_check}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
