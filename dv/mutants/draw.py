#!/usr/bin/env python3
"""Draw RTL lines for the mutant table and pick one fault for each."""

import argparse
import fnmatch
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

PACKAGE = "rtl/common/chw_pkg.sv"
PACKAGE_TEST = "pkg_functions"

# Units, their files and the tests that should catch a fault in them
UNITS = [
    ("sync", ["rtl/common/chw_sync2.sv", "rtl/common/chw_reset_sync.sv"], ["fifo_*", "hs_cross_*"]),
    ("async_fifo", ["rtl/common/chw_async_fifo.sv"], ["fifo_*"]),
    ("hs_cross", ["rtl/common/chw_hs_cross.sv"], ["hs_cross_*"]),
    ("ram", ["rtl/common/chw_ram_sp.sv", "rtl/common/chw_ram_1r1w.sv"], ["ram_wrappers"]),
    ("dendrite_acc", ["rtl/core/chw_acc_bank.sv", "rtl/core/chw_dendrite_acc.sv"], ["dendrite_acc*"]),
    ("neuron_lanes", ["rtl/core/chw_lif_lane.sv", "rtl/core/chw_neuron_lanes.sv"],
     ["neuron_lanes", "spike_emitter_*"]),
    ("spike_emitter", ["rtl/core/chw_spike_emitter.sv"], ["spike_emitter_*", "neuron_lanes"]),
    ("synapse", ["rtl/core/chw_inbox.sv", "rtl/core/chw_syn_*.sv", "rtl/core/chw_synapse_engine.sv"],
     ["syn_*"]),
    # The sweep benchmark takes minutes, so it is left out here
    ("learning", ["rtl/core/chw_learning_engine.sv", "rtl/core/chw_learn_*.sv", "rtl/core/chw_post_traces.sv"],
     ["learn_stdp_pairs", "learn_sweep_shared_rows", "learn_epoch_*", "learn_decays", "learn_random",
      "learn_sweep_mgmt", "learn_sweep_mesh_reset", "learn_sweep_core_reset", "learn_sweep", "learn_sweep_seed2",
      "learn_history", "learn_overlap"]),
    ("core", ["rtl/core/chw_core_seq.sv", "rtl/core/chw_mgmt_engine.sv", "rtl/core/chw_core.sv"],
     ["core", "core_*"]),
    ("router", ["rtl/mesh/chw_router*.sv"], ["router_*"]),
    ("ni", ["rtl/mesh/chw_ni.sv", "rtl/mesh/chw_ni_*.sv", "rtl/mesh/chw_tile_mgmt.sv"], ["ni_*"]),
    ("barrier", ["rtl/mesh/chw_barrier_*.sv"], ["barrier_*"]),
    # A top-level test takes minutes, so one short run, its memories loaded by backdoor, stands for all of them here
    ("host", ["rtl/host/*.sv"], ["host_*", "top_ratio_1_1"]),
    ("top", ["rtl/top/*.sv"], ["top_ratio_1_1"]),
    # Shared modules, each with the tests of the units that instantiate it
    ("reset_flag", ["rtl/common/chw_reset_flag.sv"],
     ["host_if", "host_if_slow_mesh", "host_errors_across_reset", "top_ratio_1_1"]),
    ("reset_stage", ["rtl/common/chw_reset_stage.sv"], ["top_ratio_1_1"]),
    ("mgmt_wait", ["rtl/common/chw_mgmt_wait.sv"], ["syn_*", "core", "core_*"]),
    ("sweep_count", ["rtl/common/chw_sweep_count.sv"], ["dendrite_acc*", "neuron_lanes*", "core", "core_*"]),
    ("skid_buffer", ["rtl/common/chw_skid_buffer.sv"],
     ["spike_emitter_*", "neuron_lanes", "core", "core_*", "host_if", "host_if_slow_mesh"]),
    ("rr_arbiter", ["rtl/common/chw_rr_arbiter.sv"],
     ["spike_emitter_*", "neuron_lanes", "core", "core_*", "router_*"]),
    # A package row takes the tests of every unit whose RTL calls its function, and the package's own test
    ("package", [PACKAGE], None),
]

# The macro and clock gate models are replaced in synthesis.
EXCLUDED = ["rtl/macros/*", "rtl/common/chw_sram_model.sv", "rtl/common/chw_clock_gate.sv"]

OPERATORS = ["eq_swap", "rel_swap", "logic_swap", "negate", "off_by_one", "const_swap", "sub_swap",
             "drop_term", "stuck_enable"]

CONTROL_NAME = re.compile(
    r"state|(^|_)(en|enable|we|valid|ready|count|cnt|ptr|busy|done|start|stall|push|pop|full|empty|"
    r"grant|phase|credit|req|ack|pending|sel|select|last|first|idle|run|active|step|parity|take|taken)"
    r"(_|$)")
ENABLE_NAME = re.compile(r"(^|_)(en|enable|we|valid|ready|push|pop|load|start|take|accept)(_q|_d|_s\d)?$")
# A data register loaded with a constant is mostly a reset or default value, whose fault is often equivalent.
CONSTANT = re.compile(r"'[01]|(\d+)?'[sS]?[bBoOdDhH][0-9a-fA-F_]+|\d+|[A-Z][A-Z0-9_]*")
SKIP_LINE = re.compile(r"\$(display|error|fatal|info|warning|finish)|\b(assert|assume|cover)\b|^\s*`")

TOKEN = re.compile(r"""
    (?P<num>(\d+\s*)?'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_]+|'[01]|\d[\d_]*)
  | (?P<id>\$?[A-Za-z_][\w$]*(::[A-Za-z_]\w*)*)
  | (?P<op>===|!==|==|!=|<=|>=|&&|\|\||<<<|>>>|<<|>>|->|\+:|-:|[-+*/%<>!~&|^?:=(){}\[\],.;'#@])
  | (?P<space>\s+)
  | (?P<other>.)
""", re.X)


class Token:
    def __init__(self, kind, text, start):
        self.kind, self.text, self.start, self.end = kind, text, start, start + len(text)


def tokenize(code):
    return [Token(m.lastgroup, m.group(), m.start()) for m in TOKEN.finditer(code)
            if m.lastgroup != "space"]


def matching(tokens, i, step):
    pairs = {"(": ")", "[": "]", "{": "}", ")": "(", "]": "[", "}": "{"}
    depth, j = 0, i
    while 0 <= j < len(tokens):
        if tokens[j].text == tokens[i].text:
            depth += 1
        elif tokens[j].text == pairs[tokens[i].text]:
            depth -= 1
            if depth == 0:
                return j
        j += step
    return None


# Binding strength of the binary operators a term may hold
PRECEDENCE = {"*": 11, "/": 11, "%": 11, "+": 10, "-": 10, "<<": 9, ">>": 9, "<<<": 9, ">>>": 9,
              "<": 8, "<=": 8, ">": 8, ">=": 8, "==": 7, "!=": 7, "===": 7, "!==": 7,
              "&": 6, "^": 5, "|": 4, "&&": 3, "||": 2}


def is_binary(tokens, i):
    return i > 0 and (tokens[i - 1].kind in ("id", "num") or tokens[i - 1].text in ")]}")


# The operand of the binary operator at i, on its left (step -1) or right (step 1)
def term(tokens, i, step):
    level, j, last = PRECEDENCE[tokens[i].text], i + step, None
    while 0 <= j < len(tokens):
        text = tokens[j].text
        if text in ("(", "[", "{") and step == 1 or text in (")", "]", "}") and step == -1:
            j = matching(tokens, j, step)
            if j is None:
                return None
        elif text in ("(", "[", "{", ")", "]", "}", ",", ";", "?", ":", "=") or tokens[j].kind == "other":
            break
        elif text in PRECEDENCE and PRECEDENCE[text] <= level and is_binary(tokens, j):
            break
        last, j = j, j + step
    if last is None:
        return None
    return (last, i - 1) if step == -1 else (i + 1, last)


# A literal as its value, width (None when unsized), base letter and the text before its digits
def literal_value(text):
    match = re.fullmatch(r"((\d+)?\s*'[sS]?([bBoOdDhH])\s*)([0-9a-fA-F_]+)", text)
    if match is None:
        return (int(text.replace("_", "")), None, "d", "") if text[0].isdigit() else None
    base = match.group(3).lower()
    try:
        value = int(match.group(4).replace("_", ""), {"b": 2, "o": 8, "d": 10, "h": 16}[base])
    except ValueError:
        return None
    return value, int(match.group(2)) if match.group(2) else None, base, match.group(1)


def literal_text(value, base, prefix):
    return prefix + format(value, {"b": "b", "o": "o", "d": "d", "h": "X"}[base])


# Each operator yields the new code text at every site in the line's regions
def mutations(code, kind, regions, lvalue):
    tokens = tokenize(code)
    inside = [any(start <= t.start and t.end <= end for start, end in regions) for t in tokens]
    select_depth, in_select = 0, []
    for t in tokens:
        select_depth += t.text == "["
        in_select.append(select_depth > 0)
        select_depth -= t.text == "]"

    def splice(first, last, text):
        return code[:tokens[first].start] + text + code[tokens[last].end:]

    sites = {name: [] for name in OPERATORS}
    swaps = {"eq_swap": {"==": "!=", "!=": "=="}, "rel_swap": {"<": "<=", "<=": "<", ">": ">=", ">=": ">"},
             "logic_swap": {"&&": "||", "||": "&&"}}
    cast_width = [False] * len(tokens)
    for i, t in enumerate(tokens):
        if t.text == "'" and i > 0 and tokens[i - 1].text == ")":
            begin = matching(tokens, i - 1, -1)
            for k in range(begin or 0, i):
                cast_width[k] = True

    for i, t in enumerate(tokens):
        if not inside[i] or in_select[i] or cast_width[i]:
            continue
        for name, table in swaps.items():
            if t.kind == "op" and t.text in table:
                sites[name].append(splice(i, i, table[t.text]))

        following = tokens[i + 1] if i + 1 < len(tokens) else None
        if t.text in ("!", "~") and following and (following.kind in ("id", "num") or following.text == "("):
            sites["negate"].append(code[:t.start] + code[t.end:].lstrip())

        literal = t.kind == "num" and literal_value(t.text) is not None
        if literal and i + 1 < len(tokens) and tokens[i + 1].text in ("{", "'"):
            literal = False
        if literal and i > 0 and tokens[i - 1].text == "#":
            literal = False
        if literal:
            value, width, base, prefix = literal_value(t.text)
            limit = 1 << width if width else None
            for new in (value + 1, value - 1):
                if new >= 0 and (limit is None or new < limit):
                    sites["off_by_one"].append(splice(i, i, literal_text(new, base, prefix)))
            sites["const_swap"].append(splice(i, i, literal_text(0 if value else 1, base, prefix)))
        if t.text in ("'0", "'1"):
            sites["const_swap"].append(splice(i, i, "'1" if t.text == "'0" else "'0"))

        if t.text in ("-", "|", "&", "||", "&&") and is_binary(tokens, i):
            left, right = term(tokens, i, -1), term(tokens, i, 1)
            if left is None or right is None or not all(inside[left[0]:right[1] + 1]):
                continue
            left_text = code[tokens[left[0]].start:tokens[left[1]].end]
            right_text = code[tokens[right[0]].start:tokens[right[1]].end]
            if t.text == "-":
                sites["sub_swap"].append(code[:tokens[left[0]].start] + right_text + " - " + left_text
                                         + code[tokens[right[1]].end:])
            else:
                sites["drop_term"].append(code[:tokens[left[0]].start] + left_text + code[tokens[right[1]].end:])
                sites["drop_term"].append(code[:tokens[left[0]].start] + right_text + code[tokens[right[1]].end:])

    # Whole condition inverted, or an enable stuck at 0 or 1
    for start, end in regions:
        if kind == "if" and (start, end) == regions[0]:
            sites["negate"].append(code[:start] + "!(" + code[start:end] + ")" + code[end:])
            condition = code[start:end].strip()
            if re.fullmatch(r"[\w.]+", condition) and ENABLE_NAME.search(condition.split(".")[-1]):
                for stuck in ("1'b0", "1'b1"):
                    sites["stuck_enable"].append(code[:start] + stuck + code[end:])
    if kind == "assign" and ENABLE_NAME.search(lvalue) and code.rstrip().endswith(";"):
        start, end = regions[-1]
        for stuck in ("1'b0", "1'b1"):
            if code[start:end].strip() != stuck:
                sites["stuck_enable"].append(code[:start] + " " + stuck + code[end:])

    return {name: sorted(set(found) - {code}) for name, found in sites.items() if set(found) - {code}}


ASSIGNMENT = re.compile(r"^(\s*(?:(?:default|[A-Za-z_][\w:']*(?:\s*,\s*[A-Za-z_][\w:']*)*)\s*:(?!:)\s*)?"
                        r"(?:assign\s+)?)([A-Za-z_][\w.]*(?:\s*\[[^\]]*\])*(?:\.[\w.]+)?|\{[^}]*\})"
                        r"\s*(<=|=)(?!=)")
CONDITION = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?(?:(?:unique|priority)\s+)?(if|case[zx]?)\s*\(")


# A candidate line: its kind, the regions that may change, the assigned name and its class
def parse_line(code):
    if not code.strip() or SKIP_LINE.search(code) or "\t" in code or "\\" in code:
        return None
    match = CONDITION.match(code)
    if match:
        tokens = tokenize(code)
        open_index = next(i for i, t in enumerate(tokens) if t.start == match.end() - 1)
        close_index = matching(tokens, open_index, 1)
        if close_index is None:
            return None
        regions = [(tokens[open_index].end, tokens[close_index].start)]
        names = [t.text for t in tokens[open_index:close_index] if t.kind == "id"]
        if all(name.upper() == name for name in names) or re.search(r"begin\s*:\s*g_", code):
            return None
        if re.fullmatch(r"\s*!\s*\w*rst\w*\s*", code[regions[0][0]:regions[0][1]]):
            return None
        rest = code[tokens[close_index].end:]
        inner = ASSIGNMENT.match(rest)
        if inner:
            offset = tokens[close_index].end
            regions.append((offset + inner.end(), offset + len(rest.split(";")[0])))
        return ("if" if match.group(1) == "if" else "case"), regions, "", "control"
    match = ASSIGNMENT.match(code)
    if match is None:
        return None
    lvalue = re.split(r"[\[.]", match.group(2))[0] if not match.group(2).startswith("{") else match.group(2)
    end = code.index(";", match.end()) if ";" in code[match.end():] else len(code)
    logic = {t.text for t in tokenize(code[match.end():end])} & {"&&", "||", "!", "==", "!=", "<", "<=", ">", ">="}
    kind_class = "control" if CONTROL_NAME.search(lvalue) or logic else "data"
    return "assign", [(match.end(), end)], lvalue, kind_class


def strip_comments(lines):
    in_block = False
    for line in lines:
        code, i = "", 0
        while i < len(line):
            if in_block:
                close = line.find("*/", i)
                if close < 0:
                    i = len(line)
                else:
                    in_block, i = False, close + 2
            elif line.startswith("//", i):
                break
            elif line.startswith("/*", i):
                in_block, i = True, i + 2
            else:
                code += line[i]
                i += 1
        yield code


FUNCTION = re.compile(r"\bfunction\s+(?:automatic\s+|static\s+)?(?P<type>.*?)\b(?P<name>\w+)\s*\(")
# Functions of these types give widths and counts at elaboration, which synthesis does not build
ELABORATION_TYPE = re.compile(r"(int|integer|longint|shortint)\b")


# A return statement: its expression may change, and it is control when it holds a logic operator
def parse_return(code):
    match = re.match(r"\s*return\s+", code)
    if match is None or ";" not in code[match.end():] or SKIP_LINE.search(code) or "\t" in code:
        return None
    end = code.index(";", match.end())
    logic = {t.text for t in tokenize(code[match.end():end])} & {"&&", "||", "!", "==", "!=", "<", "<=", ">", ">="}
    return "return", [(match.end(), end)], "", "control" if logic else "data"


# In a package only the bodies of the functions that synthesis builds are logic, return lines included
def package_lines(lines, codes):
    function, header = None, False
    for number, (line, code) in enumerate(zip(lines, codes), start=1):
        match = FUNCTION.search(code)
        if match:
            function = None if ELABORATION_TYPE.match(match.group("type")) else match.group("name")
            header = True
        elif re.search(r"\bendfunction\b", code):
            function = None
        elif function and not header:
            yield number, line, code, parse_return(code) or parse_line(code)
        if header and ";" in code:
            header = False


# Lines of logic, without headers, parameters and type declarations
# A name is control logic when it holds a flag, a counter or a logic expression anywhere in the file.
def candidate_lines(path):
    lines = Path(path).read_text().splitlines()
    codes = list(strip_comments(lines))
    if any(re.match(r"\s*package\b", code) for code in codes):
        parsed_lines = [(number, line, code, parsed) for number, line, code, parsed in package_lines(lines, codes)
                        if parsed]
        for number, line, code, (kind, regions, lvalue, kind_class) in parsed_lines:
            if kind in ("assign", "return") and CONSTANT.fullmatch(code[regions[-1][0]:regions[-1][1]].strip()):
                continue
            yield number, line, code, (kind, regions, lvalue, kind_class)
        return
    parsed_lines, control_names, declaration = [], set(), False
    for number, (line, code) in enumerate(zip(lines, codes), start=1):
        declaration = declaration or re.search(r"\b(module|typedef|localparam|parameter)\b", code)
        parsed = None if declaration else parse_line(code)
        if ";" in code:
            declaration = False
        if parsed is None:
            continue
        kind, regions, lvalue, kind_class = parsed
        if kind == "assign":
            right = code[regions[-1][0]:regions[-1][1]]
            counter = re.search(rf"(^|[^\w.]){re.escape(lvalue)}(\[[^\]]*\]|\.\w+)*\s*[-+]", right)
            if kind_class == "control" or counter or right.strip() in ("1'b0", "1'b1"):
                control_names.add(lvalue)
        parsed_lines.append((number, line, code, parsed))
    for number, line, code, (kind, regions, lvalue, kind_class) in parsed_lines:
        if lvalue in control_names:
            kind_class = "control"
        elif kind == "assign" and CONSTANT.fullmatch(code[regions[-1][0]:regions[-1][1]].strip()):
            continue
        yield number, line, code, (kind, regions, lvalue, kind_class)


def unit_of(path):
    for name, patterns, _ in UNITS:
        if any(fnmatch.fnmatch(path, pattern) for pattern in patterns):
            return name
    return None


def unit_test_list(name, patterns, tests):
    found = [test for test in tests if any(fnmatch.fnmatch(test, p) for p in patterns)]
    if not found:
        sys.exit(f"draw: FAIL: no registered test matches {' '.join(patterns)} for unit {name}")
    return found


# Units whose RTL calls each package function, directly or through another package function
def package_callers(package, files):
    names = [m.group("name") for m in FUNCTION.finditer(Path(package).read_text())]
    bodies, function = {name: "" for name in names}, None
    for code in strip_comments(Path(package).read_text().splitlines()):
        match = FUNCTION.search(code)
        if match:
            function = match.group("name")
        elif re.search(r"\bendfunction\b", code):
            function = None
        elif function:
            bodies[function] += code + "\n"
    callers = {name: set() for name in names}
    for path in files:
        if path != package:
            text = "\n".join(strip_comments(Path(path).read_text().splitlines()))
            for name in names:
                if re.search(rf"\b{name}\s*\(", text):
                    callers[name].add(unit_of(path))
    changed = True
    while changed:
        changed = False
        for name in names:
            for other in names:
                if other != name and re.search(rf"\b{name}\s*\(", bodies[other]) \
                        and not callers[other] <= callers[name]:
                    callers[name] |= callers[other]
                    changed = True
    return callers


# The function whose body holds a line of the package
def function_at(package, number):
    function = None
    for index, code in enumerate(strip_comments(Path(package).read_text().splitlines()), start=1):
        match = FUNCTION.search(code)
        if match:
            function = match.group("name")
        if index == number:
            return function


def registered_tests():
    result = subprocess.run(["make", "--no-print-directory", "-s", "--eval",
                             "mutant-draw-tests: ; @echo $(TESTS)", "mutant-draw-tests"],
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        sys.exit(f"draw: FAIL: the test list could not be read from make:\n{result.stderr}")
    return result.stdout.split()


# One row: the line with a fault picked from its operators by the seed, or None when none applies
def draw_fault(seed, key, candidate):
    unit, path, number, line, code, (kind, regions, lvalue, kind_class) = candidate
    found = mutations(code, kind, regions, lvalue)
    if not found:
        return None
    digest = int(hashlib.sha256(f"{seed}:{key}:{line}".encode()).hexdigest(), 16)
    operator = sorted(found, key=OPERATORS.index)[digest % len(found)]
    choices = found[operator]
    new_code = choices[(digest // len(found)) % len(choices)]
    return unit, path, number, line, new_code + line[len(code):], kind_class, operator


def read_table(path):
    rows = []
    for line in Path(path).read_text().splitlines():
        if line.startswith("#") or line.startswith("id\t") or not line:
            continue
        rows.append(line.split("\t"))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=30, help="rows to draw, half of them control")
    parser.add_argument("--out", required=True, help="table to write, or to add rows to with --append")
    parser.add_argument("--append", action="store_true", help="add rows to an existing table")
    parser.add_argument("--units", nargs="*", help="draw from these units only")
    parser.add_argument("--files", nargs="*", help="draw from these RTL files only (paths or patterns)")
    args = parser.parse_args()
    if args.count % 2 and not args.files:
        sys.exit("draw: FAIL: --count must be even, so half of the rows are control")
    units = args.units or [name for name, _, _ in UNITS]
    unknown = set(units) - {name for name, _, _ in UNITS}
    if unknown:
        sys.exit(f"draw: FAIL: unknown units {' '.join(sorted(unknown))}")

    # Every RTL file belongs to a unit or is excluded
    files = sorted(str(p) for p in Path("rtl").rglob("*.sv"))
    files = [f for f in files if not any(fnmatch.fnmatch(f, pattern) for pattern in EXCLUDED)]
    unmapped = [f for f in files if unit_of(f) is None]
    if unmapped:
        sys.exit(f"draw: FAIL: no unit for {' '.join(unmapped)}")

    callers = package_callers(PACKAGE, files)

    # Named files, each matching a drawable file of the named units
    if args.files:
        for pattern in args.files:
            if not any(fnmatch.fnmatch(f, pattern) and unit_of(f) in units for f in files):
                sys.exit(f"draw: FAIL: {pattern} names no RTL file that the draw can take")
        files = [f for f in files if any(fnmatch.fnmatch(f, pattern) for pattern in args.files)]
        units = [name for name in units if any(unit_of(f) == name for f in files)]

    # Tests of each unit, every one registered
    tests = registered_tests()
    unit_tests = {}
    for name, _, patterns in UNITS:
        if name in units and patterns is not None:
            unit_tests[name] = unit_test_list(name, patterns, tests)

    # Lines already drawn stay out of a later draw
    rows, taken = [], set()
    if args.append:
        rows = read_table(args.out)
        taken = {(row[2], row[4]) for row in rows}
    elif Path(args.out).exists():
        sys.exit(f"draw: FAIL: {args.out} exists, and a table is drawn once (use --append to add rows)")

    candidates = {}
    for path in files:
        unit = unit_of(path)
        if unit not in units:
            continue
        for number, line, code, parsed in candidate_lines(path):
            if (path, line) not in taken:
                candidates[f"{path}:{number}"] = (unit, path, number, line, code, parsed)

    # One shuffle of every candidate line, from a random source made of the seed
    with tempfile.TemporaryDirectory() as scratch:
        source = Path(scratch) / "random"
        with open(source, "wb") as out:
            for block in range(1 << 15):
                out.write(hashlib.sha256(f"{args.seed}:{block}".encode()).digest())
        order = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(candidates) + "\n",
                               capture_output=True, text=True, check=True).stdout.split()

    # Walk the shuffled lines, skipping those no operator applies to
    # An odd count, which only a draw of named files takes, gives control the extra row.
    wanted = {"control": (args.count + 1) // 2, "data": args.count // 2}
    drawn = []
    for key in order:
        kind_class = candidates[key][5][3]
        if wanted[kind_class] == 0:
            continue
        row = draw_fault(args.seed, key, candidates[key])
        if row is None:
            continue
        drawn.append(row)
        wanted[kind_class] -= 1
        if not any(wanted.values()):
            break

    # A few named files may hold too few lines of one class, so the rest comes from the other.
    if args.files and any(wanted.values()):
        missing = sum(wanted.values())
        print(f"draw: the named files are {wanted['control']} control and {wanted['data']} data lines short, "
              "so the other class makes up the count", file=sys.stderr)
        drawn_keys = {f"{row[1]}:{row[2]}" for row in drawn}
        for key in order:
            if missing == 0:
                break
            row = None if key in drawn_keys else draw_fault(args.seed, key, candidates[key])
            if row is not None:
                drawn.append(row)
                missing -= 1
        wanted = {"control": 0, "data": missing}
    if any(wanted.values()):
        sys.exit(f"draw: FAIL: too few candidate lines, {wanted['control']} control and "
                 f"{wanted['data']} data rows missing")

    # Tests of each row, and of a package row those of the units that call its function
    row_tests = []
    for unit, path, number, *_ in drawn:
        if unit_tests.get(unit) is not None:
            row_tests.append(unit_tests[unit])
            continue
        function = function_at(path, number)
        caller_units = [name for name, _, _ in UNITS if name in callers.get(function, set())]
        if not caller_units:
            sys.exit(f"draw: FAIL: no unit calls {function} of {path}, so {path}:{number} has no test")
        found = []
        for name, _, patterns in UNITS:
            if name in caller_units:
                found += [test for test in unit_test_list(name, patterns, tests) if test not in found]
        if PACKAGE_TEST not in tests:
            sys.exit(f"draw: FAIL: the package test {PACKAGE_TEST} is not registered")
        row_tests.append(found + [PACKAGE_TEST])

    # Table rows, numbered after any earlier draw
    first = max((int(row[0][1:]) for row in rows), default=0) + 1
    command = f"draw.py --seed {args.seed} --count {args.count}" + (" --append" if args.append else "")
    if args.units:
        command += " --units " + " ".join(args.units)
    if args.files:
        command += " --files " + " ".join(args.files)
    with open(args.out, "a" if args.append else "w") as out:
        if not args.append:
            out.write("# Deliberate test bugs: each row is a one-line RTL fault that make mutants applies to a copy "
                      "of the work\n# tree, never to the product, to show that its tests catch it.\n")
            out.write("# Generated by dv/mutants/draw.py. Later draws only add rows.\n")
            out.write("id\tunit\tfile\tline\told\tnew\tclass\toperator\ttests\tstatus\n")
        out.write(f"# Rows m{first:02d} to m{first + len(drawn) - 1:02d}: {command}\n")
        for index, (unit, path, number, line, new_line, kind_class, operator) in enumerate(drawn):
            out.write(f"m{first + index:02d}\t{unit}\t{path}\t{number}\t{line}\t{new_line}\t{kind_class}\t"
                      f"{operator}\t{','.join(row_tests[index])}\t\n")
    print(f"draw: {len(drawn)} rows written to {args.out}")


if __name__ == "__main__":
    main()
