#!/usr/bin/env python3
"""Merge the coverage data of the Verilator tests and report lines, branches and cover points."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

HEADER = "# SystemC::Coverage-3"
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
COUNTED_TYPES = ("line", "branch")
USER_TYPES = ("user", "covergroup")
LEAST_COVERED = 20


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path, help="output folder")
    parser.add_argument("--results", required=True, type=Path, help="result folders of the Verilator tests")
    parser.add_argument("--tests", required=True, help="NAME=BUILD_FOLDER of each Verilator test")
    parser.add_argument("--others", default="")
    parser.add_argument("--known", required=True, type=Path)
    parser.add_argument("--exclusions", required=True, type=Path)
    parser.add_argument("--missed", required=True, type=Path)
    parser.add_argument("--plan", required=True, type=Path)
    parser.add_argument("--target", required=True, type=float)
    parser.add_argument("--merge", required=True)
    return parser.parse_args()


def read_known(path):
    names = set()
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.add(line.split()[0])
    return names


# A pattern, then the reason, one a line
def read_reasons(path):
    entries = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            raise ValueError(f"{path}:{number}: an entry needs a pattern and a reason")
        entries.append((fields[0], fields[1].strip()))
    return entries


# Group names of the plan's cover point table, the first column between its rules
def read_plan_groups(path):
    lines = path.read_text().splitlines()
    try:
        start = lines.index("Cover points")
    except ValueError:
        raise ValueError(f"{path}: no 'Cover points' section")
    rules = [i for i in range(start, len(lines)) if re.match(r"^=+\s+=+\s*$", lines[i])]
    if len(rules) < 3:
        raise ValueError(f"{path}: the cover point table is not a simple table")
    groups = [re.split(r"\s{2,}", line.strip(), maxsplit=1)[0]
              for line in lines[rules[1] + 1 : rules[2]] if line.strip()]
    if not groups:
        raise ValueError(f"{path}: the cover point table is empty")
    return groups


def read_points(path):
    lines = path.read_text(errors="replace").splitlines()
    if not lines or lines[0] != HEADER:
        raise ValueError(f"{path}: not a coverage data file")
    points = []
    for number, line in enumerate(lines[1:], 2):
        if not line.strip():
            continue
        match = POINT_RE.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            key, separator, value = item.partition("\x02")
            if not separator:
                raise ValueError(f"{path}:{number}: unparsed field {item!r}")
            fields[key] = value
        for key in ("f", "l", "t"):
            if key not in fields:
                raise ValueError(f"{path}:{number}: point without field {key}")
        points.append((fields, int(match.group(2))))
    return points


# Sources that a build read and their hashes, from the file list Verilator keeps beside its output
def read_sources(build):
    sources = {}
    for listing in (build / "obj").glob("*__verFiles.dat"):
        for line in listing.read_text(errors="replace").splitlines():
            if line.startswith("S "):
                names = re.findall(r'"([^"]*)"', line)
                if len(names) >= 2:
                    sources[names[-1]] = names[-2]
    return sources


def unit_of(path):
    parts = path.split("/")
    if len(parts) < 3:
        return "rtl"
    if parts[1] == "mesh":
        return "router" if parts[2].startswith(("chw_router", "chw_rr_arbiter")) else "ni_barrier"
    return parts[1]


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# Figures are cut, never rounded, so 89.96% shows as 89.9
def show(hit, total):
    return f"{int(percent(hit, total) * 10) / 10:6.1f}" if total else "     -"


# A covergroup bin is named by its group, point and bin (cg_delay.value.value[3]), a cover
# property by its module and label (chw_core_seq_checker.c_update_end)
def user_name(fields):
    if fields["t"] == "covergroup":
        return fields.get("h", "")
    module = fields.get("page", "").rpartition("/")[2]
    return f"{module}.{fields.get('o') or 'line_' + fields['l']}"


def check_tests(args, problems):
    known = read_known(args.known)
    out = ["Tests"]
    data_files = []
    if not args.tests.split():
        problems.append("no test has a Verilator run")
    for name in (pair.split("=", 1)[0] for pair in args.tests.split()):
        folder = args.results / name
        status, seconds, reason = "FAIL", "-", "no result"
        if (folder / "result").is_file():
            fields = (folder / "result").read_text().rstrip("\n").split("\t")
            if len(fields) >= 4:
                status, seconds = fields[0], fields[3]
                reason = fields[4] if len(fields) > 4 else ""
            else:
                reason = "unparsed result"
        data = folder / "coverage.dat"
        has_data = data.is_file() and data.stat().st_size > 0
        if has_data:
            # The merge passes some broken lines through unchanged and may drop others
            try:
                read_points(data)
                data_files.append(data)
            except ValueError as error:
                problems.append(str(error))
        if status == "PASS" and not has_data:
            status, reason = "FAIL", "passed but wrote no coverage data"
            problems.append(f"test {name} wrote no coverage data")
        elif status != "PASS" and name in known:
            status = "KNOWN"
            reason += "; its coverage data is counted" if has_data else "; no coverage data"
        elif status != "PASS":
            problems.append(f"test {name} failed: {reason}")
        out.append(f"  {status:5s} {name:32s} {seconds:>5s} s  {reason}".rstrip())
    for name in args.others.split():
        out.append(f"  -     {name:32s}         no Verilator run, so no coverage")
    return out + [""], data_files


def merge(args, data_files, problems):
    merged = args.dir / "merged.dat"
    merged.unlink(missing_ok=True)
    if not data_files:
        problems.append("no coverage data to merge")
        return None
    done = subprocess.run(args.merge.split() + ["--write", str(merged)] + [str(path) for path in data_files],
                          capture_output=True, text=True)
    if done.returncode != 0 or not merged.is_file():
        problems.append(f"merging failed (exit code {done.returncode}): {done.stderr.strip()[:200]}")
        return None
    done = subprocess.run(args.merge.split() + ["--annotate", str(args.dir / "annotate"), "--annotate-min", "1",
                                                str(merged)], capture_output=True, text=True)
    if done.returncode != 0:
        problems.append(f"annotation failed (exit code {done.returncode}): {done.stderr.strip()[:200]}")
    return merged


def main():
    args = parse_args()
    args.dir.mkdir(parents=True, exist_ok=True)
    problems = []
    misses = []

    out, data_files = check_tests(args, problems)

    # A test run before its build was made again counts the points of another version
    for test, build in (pair.split("=", 1) for pair in args.tests.split()):
        binary = Path(build) / "obj" / "sim"
        data = args.results / test / "coverage.dat"
        if data in data_files and binary.is_file() and data.stat().st_mtime < binary.stat().st_mtime:
            problems.append(f"test {test} ran before its build was last made, so run it again")
    merged = merge(args, data_files, problems)

    try:
        exclusions = read_reasons(args.exclusions)
        listed_misses = read_reasons(args.missed)
        groups = read_plan_groups(args.plan)
        points = read_points(merged) if merged else []
    except (OSError, ValueError) as error:
        problems.append(str(error))
        exclusions, listed_misses, groups, points = [], [], [], []

    # Points count once per source location, hit when any instance in any test hit them
    located = defaultdict(int)
    user = defaultdict(int)
    for fields, count in points:
        path, kind = fields["f"], fields["t"]
        if kind in USER_TYPES:
            name = user_name(fields)
            if not name or name.startswith("."):
                problems.append(f"{kind} point without a name at {path}:{fields['l']}")
            user[(name, path, int(fields["l"]))] += count
        elif kind not in COUNTED_TYPES:
            problems.append(f"point of unknown type {kind!r} at {path}:{fields['l']}")
        elif path.startswith("rtl/"):
            located[(path, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))] += count

    def excluded(path):
        return next((reason for pattern, reason in exclusions if fnmatch.fnmatch(path, pattern)), None)

    files = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for (path, _, _, kind, _), count in located.items():
        if not excluded(path):
            files[path][kind][1] += 1
            files[path][kind][0] += count > 0

    # An RTL file that no build reads would drop out of the figures unseen
    read = defaultdict(set)
    for build in sorted({pair.split("=", 1)[1] for pair in args.tests.split()}):
        for path, digest in read_sources(Path(build)).items():
            read[path].add(digest)
    for path in sorted(read):
        if path.startswith("rtl/") and path.endswith(".sv") and len(read[path]) > 1:
            problems.append(f"{path} differs between builds, so its points mix versions (edited during the run)")
    sources = sorted(str(path) for path in Path("rtl").rglob("*.sv"))
    unreached = [path for path in sources if not excluded(path) and path not in read]
    pointless = [path for path in sources if not excluded(path) and path in read and path not in files]
    for path in unreached:
        problems.append(f"{path} is read by no Verilator test build")

    totals = {"line": [0, 0], "branch": [0, 0]}
    units = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for path, counts in files.items():
        for kind in COUNTED_TYPES:
            for i in range(2):
                totals[kind][i] += counts[kind][i]
                units[unit_of(path)][kind][i] += counts[kind][i]

    def row(name, counts):
        lines, branches = counts["line"], counts["branch"]
        return (f"  {name:40s} {lines[0]:6d} {lines[1]:6d} {show(*lines)}"
                f" {branches[0]:6d} {branches[1]:6d} {show(*branches)}")

    def combined(path):
        counts = files[path]
        return percent(counts["line"][0] + counts["branch"][0], counts["line"][1] + counts["branch"][1])

    heading = f"  {'':40s} {'lines':>6s} {'of':>6s} {'%':>6s} {'branch':>6s} {'of':>6s} {'%':>6s}"
    out += ["Total (RTL under rtl/, exclusions applied)", heading, row("total", totals), "", "Units", heading]
    out += [row(name, units[name]) for name in sorted(units)]
    out += ["", "Files", heading]
    out += [row(path, files[path]) for path in sorted(files)]
    out += [f"  {path:40s} no points (not instantiated, or only instances, assignments and functions)" for path in pointless]
    out += [f"  {path:40s} read by no Verilator test build" for path in unreached]
    out += ["", f"Least covered files (lines and branches together), {LEAST_COVERED} at most", heading]
    out += [row(path, files[path]) for path in sorted(files, key=lambda path: (combined(path), path))[:LEAST_COVERED]]
    out += ["", "Excluded files"]
    for pattern, reason in exclusions:
        matched = [path for path in sources if fnmatch.fnmatch(path, pattern)]
        out.append(f"  {pattern}: {reason} ({len(matched)} files)")
    out.append("")

    # Cover points of the plan, each group collected by the points whose name holds the group's
    # name (cg_multicast_mask_trees for multicast mask, chw_barrier_root_cover for barrier)
    def listed(name):
        return next((reason for pattern, reason in listed_misses if fnmatch.fnmatch(name, pattern)), None)

    out.append("Cover points of the verification plan")
    in_plan = set()
    unlisted = []
    used_patterns = set()
    for group in groups:
        token = group.lower().replace(" ", "_")
        members = sorted((name, count) for (name, path, line), count in user.items() if token in name.lower())
        in_plan.update(name for name, _ in members)
        hit = sum(1 for _, count in members if count)
        out.append(f"  {group}: {hit} of {len(members)} hit" if members else f"  {group}: not collected")
        missed = [name for name, count in members if not count] or ([] if members else [token])
        for name in missed:
            reason = listed(name)
            if reason:
                used_patterns.update(pattern for pattern, _ in listed_misses if fnmatch.fnmatch(name, pattern))
                out.append(f"    missed {name} (listed: {reason})")
            else:
                out.append(f"    missed {name}")
                unlisted.append(name)
        out += [f"    hit    {name} ({count})" for name, count in members if count]
    for pattern, reason in listed_misses:
        if pattern not in used_patterns:
            out.append(f"  listed as missed but hit or unknown: {pattern} ({reason})")
    out += ["", "Other cover points (cover properties of the checkers, not counted)"]
    others = sorted((name, path, line, count) for (name, path, line), count in user.items() if name not in in_plan)
    out += [f"  {'hit   ' if count else 'missed'} {name} ({count}, {path}:{line})" for name, path, line, count in others]
    out.append("")

    # Figures
    for name, kind in (("coverage_lines", "line"), ("coverage_branches", "branch")):
        hit, total = totals[kind]
        if not total:
            problems.append(f"no {kind} points were counted")
            continue
        value = percent(hit, total)
        line = f"FIGURE {name} {int(value * 10) / 10:.1f} % target >= {args.target:g}"
        if value < args.target:
            line += " MISS"
            misses.append(name)
        out.append(line)
    if groups:
        line = f"FIGURE coverage_cover_points_missed {len(unlisted)} unlisted target 0"
        if unlisted:
            line += " MISS"
            misses.append("coverage_cover_points")
        out.append(line)

    (args.dir / "summary.txt").write_text("\n".join(out) + "\n")
    print("\n".join(out))
    print(f"coverage: summary in {args.dir / 'summary.txt'}, annotated sources in {args.dir / 'annotate'}")
    for problem in problems:
        print(f"coverage: FAIL {problem}")
    if misses:
        print(f"coverage: MISS {' '.join(misses)}")
    if problems or misses:
        print("coverage: FAIL")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
