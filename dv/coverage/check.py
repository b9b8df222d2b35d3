#!/usr/bin/env python3
"""Coverage of make test: merged by verilator_coverage, summed by lcov, held to target with the cover points."""

import argparse
import fnmatch
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

SUMMARY_RE = re.compile(r"^\s*(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)\s*$")
LCOV_RE = re.compile(r"^\s*(lines|branches)\.*:\s*[\d.]+%\s*\((\d+) of (\d+) \w+\)\s*$")
POINT_RE = re.compile(r"^([+-])(\d+)\s+point: type=(\S+) comment=(.*) hier=(\S*)$")
TOTALS = {"line": "coverage_lines", "branch": "coverage_branches"}
USER_TYPES = ("user", "covergroup")


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path, help="output folder")
    parser.add_argument("--results", required=True, type=Path, help="result folders of the Verilator tests")
    parser.add_argument("--tests", required=True, help="NAME=BUILD_FOLDER of each Verilator test")
    parser.add_argument("--known", required=True, type=Path)
    parser.add_argument("--missed", required=True, type=Path)
    parser.add_argument("--plan", required=True, type=Path)
    parser.add_argument("--target", required=True, type=int)
    parser.add_argument("--tool", required=True)
    parser.add_argument("--lcov", required=True)
    return parser.parse_args()


def read_known(path):
    return {line.split("#", 1)[0].split()[0] for line in path.read_text().splitlines()
            if line.split("#", 1)[0].strip()}


# A name pattern, then the reason, one a line
def read_missed(path):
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
    if "Cover points" not in lines:
        raise ValueError(f"{path}: no 'Cover points' section")
    start = lines.index("Cover points")
    rules = [i for i in range(start, len(lines)) if re.match(r"^=+\s+=+\s*$", lines[i])]
    if len(rules) < 3:
        raise ValueError(f"{path}: the cover point table is not a simple table")
    groups = [re.split(r"\s{2,}", line.strip(), maxsplit=1)[0] for line in lines[rules[1] + 1 : rules[2]] if line.strip()]
    if not groups:
        raise ValueError(f"{path}: the cover point table is empty")
    return groups


# Data files of the tests; a test that failed counts only when it is a known failure
def check_tests(args, problems):
    known = read_known(args.known)
    out = ["Tests"]
    data_files = []
    for pair in args.tests.split():
        name, build = pair.split("=", 1)
        folder = args.results / name
        fields = (folder / "result").read_text().rstrip("\n").split("\t") if (folder / "result").is_file() else []
        status = fields[0] if len(fields) >= 4 else "FAIL"
        reason = "no result" if not fields else (fields[4] if len(fields) > 4 else "")
        data = folder / "coverage.dat"
        binary = Path(build) / "obj" / "sim"
        has_data = data.is_file() and data.stat().st_size > 0
        if status != "PASS" and name not in known:
            problems.append(f"test {name} failed: {reason}")
        elif not has_data and status == "PASS":
            problems.append(f"test {name} passed but wrote no coverage data")
        elif has_data and binary.is_file() and data.stat().st_mtime < binary.stat().st_mtime:
            problems.append(f"test {name} ran before its build was last made, so run it again")
        elif has_data:
            data_files.append(data)
        if status != "PASS" and name in known:
            status, reason = "KNOWN", reason + ("; its coverage data is counted" if has_data else "; no coverage data")
        out.append(f"  {status:5s} {name} {reason}".rstrip())
    if not args.tests.split():
        problems.append("no test has a Verilator run")
    return out + [""], data_files


def run(command, problems, what):
    try:
        done = subprocess.run(command, capture_output=True, text=True)
    except OSError as error:
        problems.append(f"{what} failed: {error}")
        return ""
    if done.returncode != 0:
        problems.append(f"{what} failed (exit code {done.returncode}): {done.stderr.strip()[:300]}")
    return done.stdout


def main():
    args = parse_args()
    args.dir.mkdir(parents=True, exist_ok=True)
    problems, misses = [], []
    out, data_files = check_tests(args, problems)
    tool = args.tool.split()

    # Nothing of an earlier run may stand in for this one's
    merged = args.dir / "merged.dat"
    merged.unlink(missing_ok=True)
    (args.dir / "merged.info").unlink(missing_ok=True)
    shutil.rmtree(args.dir / "annotate", ignore_errors=True)

    # Merge and annotate with the tool, whose summary gives the totals
    report = ""
    if data_files:
        run(tool + ["--write", str(merged)] + [str(path) for path in data_files], problems, "merging")
        run(tool + ["--write-info", str(args.dir / "merged.info"), str(merged)], problems, "writing the lcov file")
        report = run(tool + ["--annotate", str(args.dir / "annotate"), "--annotate-points", "--annotate-all",
                             "--annotate-min", "1", str(merged)], problems, "annotating")
    (args.dir / "tool_summary.txt").write_text(report)

    # Line and branch points may come from the design alone
    outside = set()
    for kind in TOTALS if data_files else []:
        info = args.dir / f"{kind}.info"
        info.unlink(missing_ok=True)
        run(tool + ["--filter-type", kind, "--write-info", str(info), str(merged)], problems, f"writing the {kind} points")
        source = None
        for line in info.read_text(errors="replace").splitlines() if info.is_file() else []:
            if line.startswith("SF:"):
                source = line[3:]
            elif line.startswith(("DA:", "BRDA:")) and not source.startswith("rtl/"):
                outside.add(source)
    problems += [f"line or branch points outside rtl/, in {path}" for path in sorted(outside)]

    # The tool's own summary counts each point of each instance, and is shown as it is
    in_summary = False
    for line in report.splitlines():
        if line.strip() == "Coverage Summary:":
            in_summary = True
        elif in_summary and line.startswith("  "):
            if not SUMMARY_RE.match(line):
                problems.append(f"unparsed summary line: {line.strip()}")
        else:
            in_summary = False

    # The totals are lcov's: a line counts when a point on it was hit in any instance, a branch for
    # each instance
    out += ["Totals (lcov --summary of the line and branch points of rtl/ outside dv/coverage/exclusions.vlt)"]
    # Figures are cut, never rounded, so 89.96% shows as 89.9
    for kind, figure in TOTALS.items():
        info = args.dir / f"{kind}.info"
        summary = run(args.lcov.split() + ["--summary", str(info), "--rc", "branch_coverage=1"], problems,
                      f"lcov's summary of the {kind} points") if info.is_file() else ""
        counted = "lines" if kind == "line" else "branches"
        match = next((LCOV_RE.match(line) for line in summary.splitlines()
                      if LCOV_RE.match(line) and LCOV_RE.match(line).group(1) == counted), None)
        if not match or int(match.group(3)) == 0:
            problems.append(f"lcov's summary gives no {counted}")
            continue
        hit, total = int(match.group(2)), int(match.group(3))
        line = f"FIGURE {figure} {100 * hit // total}.{1000 * hit // total % 10} % ({hit} of {total}) target >= {args.target}"
        if 100 * hit < args.target * total:
            line += " MISS"
            misses.append(figure)
        out.append(line)
    out.append("")

    # Cover points of the plan: a point counts once over its instances, and a group holds the points
    # whose name holds the group's name (cg_multicast_mask_trees for multicast mask)
    points = defaultdict(int)
    for path in sorted((args.dir / "annotate").glob("*")) if data_files else []:
        for line in path.read_text(errors="replace").splitlines():
            if "point: type=" not in line:
                continue
            match = POINT_RE.match(line)
            if not match:
                problems.append(f"{path.name}: unparsed point line: {line.strip()[:120]}")
            elif match.group(3) in USER_TYPES:
                # A cover property by its module (one a file) and label, a covergroup bin by its path
                name = f"{path.stem}.{match.group(4)}" if match.group(3) == "user" else match.group(5)
                points[name] += int(match.group(2))
    try:
        listed = read_missed(args.missed)
        groups = read_plan_groups(args.plan)
    except (OSError, ValueError) as error:
        problems.append(str(error))
        listed, groups = [], []

    out.append("Cover points of the verification plan")
    unlisted = []
    used = set()
    for group in groups:
        token = group.lower().replace(" ", "_")
        members = sorted(name for name in points if token in name.lower())
        missed = [name for name in members if not points[name]] or ([] if members else [token])
        out.append(f"  {group}: {len(members) - len(missed)} of {len(members)} hit" if members else f"  {group}: not collected")
        for name in missed:
            reason = next((reason for pattern, reason in listed if fnmatch.fnmatch(name, pattern)), None)
            used.update(pattern for pattern, _ in listed if fnmatch.fnmatch(name, pattern))
            out.append(f"    missed {name}" + (f" (listed: {reason})" if reason else ""))
            if not reason:
                unlisted.append(name)
    out += [f"  listed as missed but hit or unknown: {pattern}" for pattern, _ in listed if pattern not in used]
    line = f"FIGURE coverage_cover_points_missed {len(unlisted)} unlisted target 0"
    if unlisted:
        line += " MISS"
        misses.append("coverage_cover_points")
    out += [line, ""]

    (args.dir / "summary.txt").write_text("\n".join(out) + "\n")
    print(report.rstrip())
    print("\n".join(out))
    print(f"coverage: annotated sources in {args.dir / 'annotate'}, lcov file {args.dir / 'merged.info'}")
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
