#!/usr/bin/env python3
# =============================================================================
# dlsim.py : per-frame loop model of the servo, simulated with SciPy
# =============================================================================
"""Per-frame loop model of the Violet-PWM servo (Interface Specification, 6.2),
simulated in state-space form with NumPy.

States are the phase error e_k, the integrator I_k and the two previous
corrections u_(k-1) and u_(k-2), all in fine steps. The update of frame k
applies from the commit point of valley d after boundary k, with
d = q*M + r, so a frame interval runs r periods on u_(k-q-1) and M - r
periods on u_(k-q). The register gains are per 2^L periods, L the bit length
of M + n with n = d - 1 or d. The first input is a change of the master phase
seen at frame k, the second the master period offset delta.

  poles   pole magnitudes for a gain pair, M and a range of d
  step    phase error after a master phase step
  check   compare a measured response (columns: frame, measured, harness
          model) with dlsim and a bound
"""

import argparse
import sys

import numpy as np

# Register values Kp_r, Ki_r of the reset gains (section 13.2)
TRACK = (0x31EB8 / 2.0**20, 0x28F5C / 2.0**25)
ACQUIRE = (0x20000 / 2.0**17, 0x20000 / 2.0**19)


def norm_bits(m, n):
    """L of section 6.2: bit length of M + n."""
    return int(m + n).bit_length()


# =============================================================================
# State-space form
# =============================================================================

def loop_system(kp, ki, m, d):
    """Discrete state-space system of the loop, one step per frame, with the
    per-period gains kp and ki."""
    q, r = divmod(d, m)
    if q > 1:
        raise ValueError("d must stay below 2*M")
    g = kp + ki
    # x = [e, I, u(k-1), u(k-2)], u(k) = I + g*e
    if q == 0:
        a = np.array([
            [1.0 - (m - r) * g, -(m - r), -r, 0.0],
            [ki, 1.0, 0.0, 0.0],
            [g, 1.0, 0.0, 0.0],
            [0.0, 0.0, 1.0, 0.0],
        ])
    else:
        a = np.array([
            [1.0, 0.0, -(m - r), -r],
            [ki, 1.0, 0.0, 0.0],
            [g, 1.0, 0.0, 0.0],
            [0.0, 0.0, 1.0, 0.0],
        ])
    b = np.array([
        [a[0, 0], float(m)],
        [ki, 0.0],
        [g, 0.0],
        [0.0, 0.0],
    ])
    c = np.array([[1.0, 0.0, 0.0, 0.0]])
    dd = np.array([[1.0, 0.0]])
    return a, b, c, dd


def dlsim(system, u):
    """Output of a discrete system from zero state for the input rows u."""
    a, b, c, dd = system
    x = np.zeros(a.shape[0])
    y = []
    for row in u:
        y.append(c @ x + dd @ row)
        x = a @ x + b @ row
    return np.array(y)


def step_response(kp, ki, m, d, step, frames):
    """Phase error per frame after a master phase step at frame 0."""
    sys_d = loop_system(kp, ki, m, d)
    u = np.zeros((frames, 2))
    u[0, 0] = step
    return dlsim(sys_d, u)[:, 0]


def slow_poles(kp, ki, m, d):
    mags = np.sort(np.abs(np.linalg.eigvals(loop_system(kp, ki, m, d)[0])))[::-1]
    return mags


# =============================================================================
# Commands
# =============================================================================

def cmd_poles(args):
    ok = True
    d_max = args.d_max if args.d_max is not None else 4
    for d in range(2 if args.m > 2 else 1, d_max + 1):
        for n in (d - 1, d):
            scale = 2.0 ** -norm_bits(args.m, n)
            mags = slow_poles(args.kp * scale, args.ki * scale, args.m, d)
            stable = mags[0] < 1.0
            ok = ok and (stable or not args.require)
            print(f"d={d} L={norm_bits(args.m, n)} poles |z| = " + ", ".join(f"{x:.4f}" for x in mags)
                  + ("" if stable else "  (unstable)"))
    return 0 if ok else 1


def cmd_step(args):
    scale = 2.0 ** -norm_bits(args.m, args.d)
    y = step_response(args.kp * scale, args.ki * scale, args.m, args.d, args.step, args.frames)
    for k, v in enumerate(y):
        print(f"{k} {v:.3f}")
    return 0


def cmd_check(args):
    data = np.loadtxt(args.file, ndmin=2)
    frames = data.shape[0]
    scale = 2.0 ** -norm_bits(args.m, args.d)
    y = step_response(args.kp * scale, args.ki * scale, args.m, args.d, args.step, frames)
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
    parser.add_argument("--d-max", type=int, help="largest d for poles (4 unless given)")
    parser.add_argument("--step", type=float, default=192.0)
    parser.add_argument("--frames", type=int, default=70)
    parser.add_argument("--bound", type=float)
    parser.add_argument("--require", action="store_true",
                        help="fail when a pole lies on or outside the unit circle")
    args = parser.parse_args()
    pair = TRACK if args.gains == "track" else ACQUIRE
    args.kp = pair[0] if args.kp is None else args.kp
    args.ki = pair[1] if args.ki is None else args.ki
    if args.command == "check" and not args.file:
        parser.error("check needs a file")
    return {"poles": cmd_poles, "step": cmd_step, "check": cmd_check}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
