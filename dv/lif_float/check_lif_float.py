#!/usr/bin/env python3
"""Sub-threshold LIF trajectories of the fixed-point model against double precision."""

import argparse
import ctypes
import sys

import numpy as np

STATE_MAX = (1 << 23) - 1
STEPS = 1000

# Bounds at t = 1,000 from the rounding-bound table of the specification
SPEC_TABLE = [
    (0, 0, 0.0, 0.0),
    (0, 256, 0.0, 16.0),
    (0, 4095, 0.0, 1.0002),
    (256, 256, 16.0, 272.0),
    (256, 1024, 16.0, 68.0),
    (1024, 256, 4.0, 80.0),
    (2048, 2048, 2.0, 6.0),
    (4095, 4095, 1.0002, 2.0007),
    (64, 64, 64.0, 4160.0),
    (4095, 0, 1.0002, 1000.24),
    (1, 1, 887.38, 426983.75),
]


def bounds(du, dv, steps):
    """E_u(t) and E_v(t) for t = 1..steps."""
    t = np.arange(1, steps + 1, dtype=np.float64)
    a_u = (4096 - du) / 4096.0
    a_v = (4096 - dv) / 4096.0
    c_u = 0.0 if du == 0 else 1.0
    c_v = 0.0 if dv == 0 else 1.0
    e_u = c_u * t if du == 0 else c_u * (1 - a_u**t) / (1 - a_u)
    g_v = t if dv == 0 else (1 - a_v**t) / (1 - a_v)
    e_v = c_v * g_v
    if du != 0:
        if a_u != a_v:
            s = a_u * (a_v**t - a_u**t) / (a_v - a_u)
        else:
            s = t * a_u**t
        e_v = e_v + c_u * (g_v - s) / (1 - a_u)
    return e_u, e_v


def float_trajectory(du, dv, bias, u0, v0, inputs):
    a_u = (4096 - du) / 4096.0
    a_v = (4096 - dv) / 4096.0
    u = float(u0)
    v = float(v0)
    us = np.empty(len(inputs))
    vs = np.empty(len(inputs))
    for i, x in enumerate(inputs):
        u = a_u * u + x
        v = a_v * v + u + bias
        us[i] = u
        vs[i] = v
    return us, vs


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class FixedPoint:
    """The reference model's LIF update, loaded from its shared library."""

    def __init__(self, path):
        self.lib = ctypes.CDLL(path)
        update = self.lib.model_lif_update
        update.restype = ctypes.c_uint64
        update.argtypes = [ctypes.c_uint64, ctypes.c_uint64, ctypes.c_uint64, ctypes.c_int,
                           ctypes.POINTER(ctypes.c_int), ctypes.POINTER(ctypes.c_int)]
        self.update = update

    def trajectory(self, du, dv, bias, u0, v0, inputs):
        lo = (du << 52) | (dv << 40) | ((bias & 0xFFFFFF) << 16)
        hi = STATE_MAX
        state = ((v0 & 0xFFFFFF) << 24) | (u0 & 0xFFFFFF)
        fired = ctypes.c_int()
        payload = ctypes.c_int()
        us = np.empty(len(inputs))
        vs = np.empty(len(inputs))
        for i, x in enumerate(inputs):
            state = self.update(state, lo, hi, int(x), ctypes.byref(fired), ctypes.byref(payload))
            if fired.value:
                raise ValueError("neuron fired")
            us[i] = to_signed(state, 24)
            vs[i] = to_signed(state >> 24, 24)
        return us, vs


def read_trace(path):
    """A trace file: a header line 'du dv bias u0 v0', then one line 'x u v' per step."""
    with open(path, encoding="ascii") as handle:
        rows = [line.split() for line in handle if line.strip() and not line.startswith("#")]
    du, dv, bias, u0, v0 = (int(field) for field in rows[0])
    body = np.array([[int(field) for field in row] for row in rows[1:]], dtype=np.int64)
    return du, dv, bias, u0, v0, body[:, 0], body[:, 1].astype(float), body[:, 2].astype(float)


def check(name, du, dv, bias, u0, v0, inputs, us, vs):
    """Compare one fixed-point trajectory with the float one; returns the failures."""
    steps = len(inputs)
    fu, fv = float_trajectory(du, dv, bias, u0, v0, inputs)
    if np.max(np.abs(fu)) >= STATE_MAX or np.max(np.abs(fv)) >= STATE_MAX:
        print(f"FAIL {name}: the float trajectory saturates, so the case is out of the bound's range")
        return 1
    e_u, e_v = bounds(du, dv, steps)
    tol = 2.0**-20
    bad_u = np.abs(us - fu) > e_u * (1 + tol) + tol
    bad_v = np.abs(vs - fv) > e_v * (1 + tol) + tol
    if bad_u.any() or bad_v.any():
        t = int(np.argmax(bad_u | bad_v))
        print(f"FAIL {name}: du {du} dv {dv} step {t + 1}: u {us[t]:.0f} vs {fu[t]:.3f} (bound {e_u[t]:.4f}), "
              f"v {vs[t]:.0f} vs {fv[t]:.3f} (bound {e_v[t]:.4f})")
        return 1
    worst = float(np.max(np.abs(vs - fv) / (e_v + tol)))
    print(f"  {name}: du {du:4d} dv {dv:4d}  max |v - v_f| {np.max(np.abs(vs - fv)):10.4f}  "
          f"E_v({steps}) {e_v[-1]:12.4f}  used {worst:.3f} of the bound")
    return 0


def case_inputs(rng, du, dv, steps):
    """Random sparse inputs, a bias and start values scaled so neither model can saturate."""
    gain_u = 4096.0 / du if du else float(steps)
    gain_v = 4096.0 / dv if dv else float(steps)
    amplitude = max(1, int(min(8000.0, (1 << 21) / (gain_u * gain_v))))
    inputs = np.where(rng.random(steps) < 0.3, rng.integers(-amplitude, amplitude + 1, steps), 0)
    bias = int(rng.integers(-amplitude // 4, amplitude // 4 + 1))
    u_start = max(1, int(min(1 << 20, (1 << 21) / gain_v)))
    u0 = int(rng.integers(-u_start, u_start + 1))
    v0 = int(rng.integers(-(1 << 21), (1 << 21) + 1))
    return inputs.astype(np.int64), bias, u0, v0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", required=True, help="shared library of the reference model")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=24, help="random decay pairs beyond the table")
    parser.add_argument("--trace", action="append", default=[], help="a trajectory file to check as well")
    args = parser.parse_args()

    failures = 0

    # The bound formula against the table
    for du, dv, table_u, table_v in SPEC_TABLE:
        e_u, e_v = bounds(du, dv, STEPS)
        for got, want, label in ((e_u[-1], table_u, "E_u"), (e_v[-1], table_v, "E_v")):
            if abs(got - want) > max(0.005, 5e-5 * want):
                print(f"FAIL table: du {du} dv {dv}: {label}(1000) is {got:.4f}, the table gives {want}")
                failures += 1

    # The fixed-point model against double precision
    model = FixedPoint(args.lib)
    rng = np.random.default_rng(args.seed)
    pairs = [(du, dv) for du, dv, _, _ in SPEC_TABLE]
    for _ in range(args.random):
        pairs.append(tuple(int(rng.choice([0, 4095, int(rng.integers(1, 4095))])) for _ in range(2)))
    for index, (du, dv) in enumerate(pairs):
        inputs, bias, u0, v0 = case_inputs(rng, du, dv, STEPS)
        try:
            us, vs = model.trajectory(du, dv, bias, u0, v0, inputs)
        except ValueError as error:
            print(f"FAIL case {index}: {error}")
            failures += 1
            continue
        failures += check(f"case {index}", du, dv, bias, u0, v0, inputs, us, vs)

    # With no decay both models are exact
    inputs, bias, u0, v0 = case_inputs(rng, 0, 0, STEPS)
    us, vs = model.trajectory(0, 0, bias, u0, v0, inputs)
    fu, fv = float_trajectory(0, 0, bias, u0, v0, inputs)
    if not (np.array_equal(us, fu) and np.array_equal(vs, fv)):
        print("FAIL exact: du = dv = 0 differs from the float model")
        failures += 1

    for path in args.trace:
        du, dv, bias, u0, v0, inputs, us, vs = read_trace(path)
        failures += check(path, du, dv, bias, u0, v0, inputs, us, vs)

    if failures:
        print(f"FAIL lif_float_bound: {failures} failures")
        return 1
    print("PASS lif_float_bound")
    return 0


if __name__ == "__main__":
    sys.exit(main())
