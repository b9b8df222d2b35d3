#!/usr/bin/env python3
"""Merge the coverage data of the tests and write the line and branch figures of the RTL."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import Counter, defaultdict
from pathlib import Path

HEADER = "# SystemC::Coverage-3"
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
COUNTED_TYPES = ("line", "branch")
LEAST_COVERED = 20


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--others", default="")
    parser.add_argument("--builds", required=True)
    parser.add_argument("--known", required=True, type=Path)
    parser.add_argument("--exclusions", required=True, type=Path)
    parser.add_argument("--plan", required=True, type=Path)
    parser.add_argument("--target", required=True, type=float)
    parser.add_argument("--merge", required=True)
    parser.add_argument("--started", type=int, default=None)
    return parser.parse_args()


def read_known(path):
    names = set()
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.add(line.split()[0])
    return names


def read_exclusions(path):
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            raise ValueError(f"{path}:{number}: an exclusion needs a pattern and a reason")
        exclusions.append((fields[0], fields[1].strip()))
    return exclusions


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
    groups = []
    for line in lines[rules[1] + 1 : rules[2]]:
        if line.strip():
            groups.append(re.split(r"\s{2,}", line.strip(), maxsplit=1)[0])
    if not groups:
        raise ValueError(f"{path}: the cover point table is empty")
    return groups


def read_points(path):
    points = []
    lines = path.read_text(errors="replace").splitlines()
    if not lines or lines[0] != HEADER:
        raise ValueError(f"{path}: not a coverage data file")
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
        name = parts[2]
        return "router" if name.startswith(("chw_router", "chw_rr_arbiter")) else "ni_barrier"
    return parts[1]


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def show(hit, total):
    if not total:
        return "     -"
    return f"{int(percent(hit, total) * 10) / 10:6.1f}"


def main():
    args = parse_args()
    problems = []
    misses = []
    out = []

    # Test results and data files
    known = read_known(args.known)
    tests = args.tests.split()
    if not tests:
        problems.append("no test has a Verilator build")
    data_files = []
    out.append("Tests")
    for name in tests:
        test_dir = args.dir / "run" / name
        result = test_dir / "result"
        status, seconds, reason = "FAIL", "-", "no result"
        if result.is_file():
            fields = result.read_text().rstrip("\n").split("\t")
            if len(fields) >= 4:
                status, seconds = fields[0], fields[3]
                reason = fields[4] if len(fields) > 4 else ""
            else:
                reason = "unparsed result"
        data = test_dir / "coverage.dat"
        has_data = data.is_file() and data.stat().st_size > 0
        if has_data:
            data_files.append(data)
        note = reason
        if status != "PASS" and name in known:
            status = "KNOWN"
            if not has_data:
                note += "; no coverage data, so this test is not counted"
        elif status != "PASS":
            problems.append(f"test {name} failed: {reason}")
        elif not has_data:
            status = "FAIL"
            note = "passed but wrote no coverage data"
            problems.append(f"test {name} wrote no coverage data")
        out.append(f"  {status:5s} {name:32s} {seconds:>5s} s  {note}".rstrip())
    for name in args.others.split():
        out.append(f"  -     {name:32s}         runs as a program, not in a simulator, so it has no RTL coverage")
    out.append("")

    # Merge with the coverage tool, which also annotates the sources
    merged = args.dir / "merged.dat"
    if data_files:
        merged.unlink(missing_ok=True)
        command = args.merge.split() + ["--write", str(merged)] + [str(path) for path in data_files]
        done = subprocess.run(command, capture_output=True, text=True)
        if done.returncode != 0 or not merged.is_file():
            problems.append(f"merging failed (exit code {done.returncode}): {done.stderr.strip()[:200]}")
        else:
            annotate = args.dir / "annotate"
            command = args.merge.split() + ["--annotate", str(annotate), "--annotate-min", "1", str(merged)]
            done = subprocess.run(command, capture_output=True, text=True)
            if done.returncode != 0:
                problems.append(f"annotation failed (exit code {done.returncode}): {done.stderr.strip()[:200]}")
    else:
        problems.append("no coverage data to merge")

    try:
        exclusions = read_exclusions(args.exclusions)
        groups = read_plan_groups(args.plan)
        points = read_points(merged) if merged.is_file() else []
    except (OSError, ValueError) as error:
        problems.append(str(error))
        exclusions, groups, points = [], [], []

    # Points count once per source location, hit when any instance in any test hit them
    located = defaultdict(int)
    user = defaultdict(int)
    kinds = Counter()
    for fields, count in points:
        path = fields["f"]
        kind = fields["t"]
        if kind == "user":
            label = fields.get("o", "") or fields.get("page", "")
            user[(path, int(fields["l"]), label)] += count
            continue
        # A covergroup bin is named by its group, point and bin (cg_delay.value.value[3])
        if kind == "covergroup":
            label = " ".join(part for part in (fields.get("page", ""), fields.get("h", "")) if part)
            if not fields.get("h"):
                problems.append(f"covergroup bin without a name at {path}:{fields['l']}")
                continue
            user[(path, int(fields["l"]), label)] += count
            continue
        if kind not in COUNTED_TYPES:
            problems.append(f"point of unknown type {kind!r} at {path}:{fields['l']}")
            continue
        if not path.startswith("rtl/"):
            continue
        key = (path, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
        if key not in located:
            kinds[(kind, fields.get("o", ""))] += 1
        located[key] += count

    def excluded(path):
        return next((reason for pattern, reason in exclusions if fnmatch.fnmatch(path, pattern)), None)

    files = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for (path, _, _, kind, _), count in located.items():
        if excluded(path):
            continue
        files[path][kind][1] += 1
        if count:
            files[path][kind][0] += 1

    # An RTL file that no build reads would drop out of the figures unseen. One that is read but
    # holds only instances, assignments and functions has no points, and is listed as such.
    read = defaultdict(set)
    for build in args.builds.split():
        for path, digest in read_sources(args.dir / "build" / build).items():
            read[path].add(digest)

    # Builds made while a source changed would merge points of two versions of it
    for path in sorted(read):
        if path.startswith("rtl/") and path.endswith(".sv") and len(read[path]) > 1:
            problems.append(f"{path} differs between builds, so its points mix versions (edited during the run)")
    sources = sorted(str(path) for path in Path("rtl").rglob("*.sv"))
    unreached = [path for path in sources if not excluded(path) and path not in read]
    pointless = [path for path in sources if not excluded(path) and path in read and path not in files]
    for path in unreached:
        problems.append(f"{path} is read by no coverage build")

    totals = {"line": [0, 0], "branch": [0, 0]}
    units = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for path, counts in files.items():
        for kind in COUNTED_TYPES:
            for i in range(2):
                totals[kind][i] += counts[kind][i]
                units[unit_of(path)][kind][i] += counts[kind][i]

    out.append("Point kinds (Verilator's type and comment, counted once per source location)")
    for (kind, comment), count in sorted(kinds.items()):
        out.append(f"  {kind:7s} {comment:10s} {count:6d}")
    out.append("")

    def row(name, counts):
        lines, branches = counts["line"], counts["branch"]
        return (f"  {name:40s} {lines[0]:6d} {lines[1]:6d} {show(*lines)}"
                f" {branches[0]:6d} {branches[1]:6d} {show(*branches)}")

    heading = f"  {'':40s} {'lines':>6s} {'of':>6s} {'%':>6s} {'branch':>6s} {'of':>6s} {'%':>6s}"
    out.append("Total (RTL under rtl/, exclusions applied)")
    out.append(heading)
    out.append(row("total", totals))
    out.append("")
    out.append("Units")
    out.append(heading)
    for name in sorted(units):
        out.append(row(name, units[name]))
    out.append("")
    out.append("Files")
    out.append(heading)
    for path in sorted(files):
        out.append(row(path, files[path]))
    for path in pointless:
        out.append(f"  {path:40s} no points (read, but holds no block or branch that Verilator counts)")
    for path in unreached:
        out.append(f"  {path:40s} read by no coverage build")
    out.append("")

    def combined(path):
        counts = files[path]
        return percent(counts["line"][0] + counts["branch"][0], counts["line"][1] + counts["branch"][1])

    out.append(f"Least covered files (lines and branches together), {LEAST_COVERED} at most")
    out.append(heading)
    for path in sorted(files, key=lambda path: (combined(path), path))[:LEAST_COVERED]:
        out.append(row(path, files[path]))
    out.append("")

    out.append("Excluded files")
    for pattern, reason in exclusions:
        matched = [path for path in sources if fnmatch.fnmatch(path, pattern)]
        out.append(f"  {pattern}: {reason} ({len(matched)} files)")
    out.append("")

    # Cover properties and covergroups; a plan group is collected by a point named after it
    out.append("User cover points (cover properties and covergroups)")
    if not user:
        out.append("  none")
    for (path, line, label), count in sorted(user.items()):
        out.append(f"  {path}:{line} {label or '(unnamed)'}: {count}")
    out.append("")
    out.append("Cover point groups of the verification plan")
    complete = 0
    for group in groups:
        token = group.lower().replace(" ", "_")
        hits = [count for (path, line, label), count in user.items() if token in label.lower()]
        if not hits:
            out.append(f"  {group:28s} no collection")
        else:
            hit = sum(1 for count in hits if count)
            out.append(f"  {group:28s} {hit} of {len(hits)} points hit")
            complete += hit == len(hits)
    out.append("")

    # Figures
    figures = []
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
        figures.append(line)
    if groups:
        line = f"FIGURE coverage_cover_groups {complete} groups target >= {len(groups)}"
        if complete < len(groups):
            line += " MISS"
            misses.append("coverage_cover_groups")
        figures.append(line)
    out.extend(figures)
    if args.started is not None:
        out.append(f"Run time {args.started} s (builds and tests)")

    summary = args.dir / "summary.txt"
    args.dir.mkdir(parents=True, exist_ok=True)
    summary.write_text("\n".join(out) + "\n")

    print("\n".join(out))
    print(f"coverage: summary in {summary}, annotated sources in {args.dir / 'annotate'}")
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
