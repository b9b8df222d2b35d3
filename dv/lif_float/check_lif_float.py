#!/usr/bin/env python3
"""Sub-threshold LIF trajectories of the fixed-point model against double precision."""

import argparse
import ctypes
import sys

import numpy as np

STATE_MAX = (1 << 23) - 1
STEPS = 1000

# Root bounds at t = 1,000 from the table of trees in the specification, every compartment at du = dv = 256
TREE_TABLE = [
    ("chain", 0, 74256.0),
    ("chain", 1, 19928.0),
    ("chain", 7, 328.11),
    ("star", 0, 13328.0),
    ("star", 1, 6824.0),
    ("star", 7, 421.62),
]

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


class Tree:
    """The children of each compartment in post-order, and the join shift every parent uses."""

    def __init__(self, name, children, shift):
        self.name = name
        self.children = children
        self.shift = shift

    def __len__(self):
        return len(self.children)


CHAIN_3 = [[], [0], [1]]
STAR_3 = [[], [], [], [0, 1, 2]]


def tree_bounds(tree, decays, steps):
    """E_u and E_v of every compartment, the parent's from its children's by the recursion of the specification."""
    e_us = []
    e_vs = []
    for c, (du, dv) in enumerate(decays):
        e_u, _ = bounds(du, dv, steps)
        a_v = (4096 - dv) / 4096.0
        c_v = 0.0 if dv == 0 else 1.0
        children = tree.children[c]
        join_step = len(children) * (1 - 2.0**-tree.shift)
        joined = sum((e_vs[k] for k in children), np.zeros(steps)) * 2.0**-tree.shift
        e_v = np.empty(steps)
        previous = 0.0
        for t in range(steps):
            previous = a_v * previous + c_v + e_u[t] + join_step + joined[t]
            e_v[t] = previous
        e_us.append(e_u)
        e_vs.append(e_v)
    return e_us, e_vs


def tree_float(tree, decays, biases, starts, inputs):
    steps = inputs.shape[1]
    u = [float(u0) for u0, _ in starts]
    v = [float(v0) for _, v0 in starts]
    us = np.empty(inputs.shape)
    vs = np.empty(inputs.shape)
    scale = 2.0**-tree.shift
    for t in range(steps):
        for c, (du, dv) in enumerate(decays):
            u[c] = (4096 - du) / 4096.0 * u[c] + inputs[c, t]
            v[c] = (4096 - dv) / 4096.0 * v[c] + u[c] + biases[c] + scale * sum(v[k] for k in tree.children[c])
            us[c, t] = u[c]
            vs[c, t] = v[c]
    return us, vs


class Lane:
    """One lane of the reference model, a tree at its first entries and point neurons after it."""

    def __init__(self, path):
        self.lib = ctypes.CDLL(path)
        update = self.lib.model_lane_update
        update.restype = ctypes.c_int
        update.argtypes = [ctypes.POINTER(ctypes.c_longlong), ctypes.POINTER(ctypes.c_longlong),
                           ctypes.POINTER(ctypes.c_int), ctypes.POINTER(ctypes.c_longlong),
                           ctypes.POINTER(ctypes.c_int), ctypes.POINTER(ctypes.c_int)]
        self.update = update

    def trajectory(self, tree, decays, biases, starts, inputs):
        states = (ctypes.c_longlong * 128)()
        profiles = (ctypes.c_longlong * 32)()
        slots = (ctypes.c_int * 128)()
        next_states = (ctypes.c_longlong * 128)()
        fired = (ctypes.c_int * 128)()
        payloads = (ctypes.c_int * 128)()
        last = len(tree) - 1
        for c, (du, dv) in enumerate(decays):
            profiles[2 * c] = to_signed((du << 52) | (dv << 40) | ((biases[c] & 0xFFFFFF) << 16), 64)
            profiles[2 * c + 1] = (1 << 27) | (tree.shift << 24) | STATE_MAX
            pop = len(tree.children[c])
            push = 0 if c == last else 1
            u0, v0 = starts[c]
            states[c] = to_signed((pop << 61) | (push << 60) | (c << 56) | ((v0 & 0xFFFFFF) << 24) | (u0 & 0xFFFFFF), 64)
        for j in range(len(tree), 128):
            states[j] = 15 << 56
        profiles[31] = STATE_MAX
        us = np.empty(inputs.shape)
        vs = np.empty(inputs.shape)
        for t in range(inputs.shape[1]):
            for c in range(len(tree)):
                slots[c] = int(inputs[c, t])
            errors = self.update(states, profiles, slots, next_states, fired, payloads)
            if errors:
                raise ValueError(f"{errors} compartment errors at step {t + 1}")
            if any(fired[j] for j in range(128)):
                raise ValueError(f"a neuron fired at step {t + 1}")
            for j in range(128):
                states[j] = next_states[j]
            for c in range(len(tree)):
                us[c, t] = to_signed(states[c], 24)
                vs[c, t] = to_signed(states[c] >> 24, 24)
        return us, vs


def tree_case(rng, tree, decays, steps):
    """Inputs, biases and start values of every compartment, scaled down until the float root stays in range."""
    inputs = np.zeros((len(tree), steps), dtype=np.int64)
    biases = []
    starts = []
    for c, (du, dv) in enumerate(decays):
        x, bias, u0, v0 = case_inputs(rng, du, dv, steps)
        inputs[c] = x
        biases.append(bias)
        starts.append((u0, v0))
    for _ in range(40):
        _, fv = tree_float(tree, decays, biases, starts, inputs)
        if np.max(np.abs(fv)) < (1 << 22):
            return inputs, biases, starts
        inputs = (inputs / 4).astype(np.int64)
        biases = [int(b / 4) for b in biases]
        starts = [(int(u0 / 4), int(v0 / 4)) for u0, v0 in starts]
    raise ValueError("no input scale keeps the tree in range")


def check_tree(name, lane, tree, decays, inputs, biases, starts):
    """Every compartment of a tree against the float model; returns the failures."""
    try:
        us, vs = lane.trajectory(tree, decays, biases, starts, inputs)
    except ValueError as error:
        print(f"FAIL {name}: {error}")
        return 1
    fu, fv = tree_float(tree, decays, biases, starts, inputs)
    e_us, e_vs = tree_bounds(tree, decays, inputs.shape[1])
    tol = 2.0**-20
    for c in range(len(tree)):
        bad_u = np.abs(us[c] - fu[c]) > e_us[c] * (1 + tol) + tol
        bad_v = np.abs(vs[c] - fv[c]) > e_vs[c] * (1 + tol) + tol
        if bad_u.any() or bad_v.any():
            t = int(np.argmax(bad_u | bad_v))
            print(f"FAIL {name}: compartment {c} step {t + 1}: u {us[c, t]:.0f} vs {fu[c, t]:.3f} "
                  f"(bound {e_us[c][t]:.4f}), v {vs[c, t]:.0f} vs {fv[c, t]:.3f} (bound {e_vs[c][t]:.4f})")
            return 1
    root = len(tree) - 1
    worst = float(np.max(np.abs(vs[root] - fv[root]) / (e_vs[root] + tol)))
    print(f"  {name}: root max |v - v_f| {np.max(np.abs(vs[root] - fv[root])):10.4f}  "
          f"E_v({inputs.shape[1]}) {e_vs[root][-1]:12.4f}  used {worst:.3f} of the bound")
    return 0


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

    # Trees with the voltage join: a chain of depth 3 and a node with three children at shifts 0, 1 and 7
    lane = Lane(args.lib)
    shapes = {"chain": CHAIN_3, "star": STAR_3}
    for shape, shift, want in TREE_TABLE:
        tree = Tree(shape, shapes[shape], shift)
        _, e_vs = tree_bounds(tree, [(256, 256)] * len(tree), STEPS)
        got = e_vs[-1][-1]
        if abs(got - want) > max(0.005, 5e-5 * want):
            print(f"FAIL tree table: {shape} shift {shift}: root E_v(1000) is {got:.4f}, the table gives {want}")
            failures += 1
    for shape, children in shapes.items():
        for shift in (0, 1, 7):
            tree = Tree(shape, children, shift)
            decay_sets = [[(256, 256)] * len(tree)]
            while len(decay_sets) < 3:
                decays = [tuple(int(rng.choice([4095, int(rng.integers(64, 4095))])) for _ in range(2))
                          for _ in range(len(tree))]
                if tree_bounds(tree, decays, STEPS)[1][-1][-1] < (1 << 20):
                    decay_sets.append(decays)
            for index, decays in enumerate(decay_sets):
                name = f"{shape} shift {shift} decays {index}"
                try:
                    inputs, biases, starts = tree_case(rng, tree, decays, STEPS)
                except ValueError as error:
                    print(f"FAIL {name}: {error}")
                    failures += 1
                    continue
                failures += check_tree(name, lane, tree, decays, inputs, biases, starts)

    # With no decay and shift 0 a tree is exact as well. The chain's root integrates its input four times, so
    # we take inputs of -1, 0 and 1 over 60 steps, which keep it well inside the rails.
    for shape, children in shapes.items():
        tree = Tree(shape, children, 0)
        decays = [(0, 0)] * len(tree)
        inputs = rng.integers(-1, 2, (len(tree), 60))
        biases = [0] * len(tree)
        starts = [(int(rng.integers(-3, 4)), int(rng.integers(-50, 51))) for _ in range(len(tree))]
        us, vs = lane.trajectory(tree, decays, biases, starts, inputs)
        fu, fv = tree_float(tree, decays, biases, starts, inputs)
        if not np.any(inputs) or not (np.array_equal(us, fu) and np.array_equal(vs, fv)):
            print(f"FAIL exact: a {shape} with du = dv = 0 and shift 0 differs from the float model or has no input")
            failures += 1
        else:
            print(f"  exact: {shape}, root up to {np.max(np.abs(fv[-1])):.0f}")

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
