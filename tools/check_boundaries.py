#!/usr/bin/env python3
"""Unit boundary check of make synth: every combinational arc from an input pin to an output pin
of a unit's timing abstract (OpenSTA's write_timing_model, written by tools/abstract.tcl) fails,
unless the list of arcs kept by design names it. A missing or unreadable abstract fails too."""

import argparse
import fnmatch
import re
import sys
from pathlib import Path

GROUP_RE = re.compile(r'^\s*(\w+)\s*\(\s*"?([^")]*)"?\s*\)\s*\{')
ATTR_RE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')
COMBINATIONAL = {"combinational", "combinational_rise", "combinational_fall"}


def read_arcs(path):
    """Combinational arcs (from, to) of the first cell, and the cell's pin count."""
    stack = []
    arcs = set()
    pins = 0
    cell = None
    timing = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = GROUP_RE.match(line)
        if match:
            kind, name = match.groups()
            stack.append((kind, name))
            if kind == "cell":
                if cell is not None:
                    raise ValueError(f"{path}:{number}: more than one cell")
                cell = name
            elif kind in ("pin", "bus"):
                pins += 1
            elif kind == "timing":
                timing = {}
            if line.count("}") >= line.count("{"):
                stack.pop()
            continue
        match = ATTR_RE.match(line)
        if match and stack and stack[-1][0] == "timing":
            timing[match.group(1)] = match.group(2).strip()
            continue
        for _ in range(line.count("}") - line.count("{")):
            if not stack:
                raise ValueError(f"{path}:{number}: unbalanced braces")
            kind, _name = stack.pop()
            if kind == "timing":
                pin = next((n for k, n in reversed(stack) if k in ("pin", "bus")), None)
                kind_of_arc = timing.get("timing_type", "combinational")
                related = timing.get("related_pin")
                if pin is None:
                    raise ValueError(f"{path}:{number}: timing group outside a pin")
                if kind_of_arc in COMBINATIONAL:
                    if related is None:
                        raise ValueError(f"{path}:{number}: combinational arc without related_pin")
                    for source in related.split():
                        arcs.add((source, pin))
                timing = None
    if stack:
        raise ValueError(f"{path}: unbalanced braces at the end")
    if cell is None or pins == 0:
        raise ValueError(f"{path}: no cell with pins")
    return cell, pins, arcs


def read_kept(path):
    """Arcs kept by design: unit, from pattern, to pattern and reason, tab-separated."""
    kept = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 4 or not all(field.strip() for field in fields):
            raise ValueError(f"{path}:{number}: expected unit, from, to and reason")
        kept.append(tuple(field.strip() for field in fields))
    return kept


def bit_base(pin):
    return re.sub(r"\[\d+\]$", "", pin)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="synthesis folder with one folder per unit")
    parser.add_argument("--units", required=True, help="units to check, space-separated")
    parser.add_argument("--kept", required=True, help="arcs kept by design")
    parser.add_argument("--out", help="report file")
    options = parser.parse_args()

    kept = read_kept(Path(options.kept))
    used = set()
    lines = []
    status = 0
    for unit in options.units.split():
        abstract = Path(options.dir) / unit / "abstract.lib"
        if not abstract.is_file():
            lines.append(f"{unit:14s} FAIL: no abstract at {abstract}")
            status = 1
            continue
        try:
            cell, pins, arcs = read_arcs(abstract)
        except ValueError as error:
            lines.append(f"{unit:14s} FAIL: {error}")
            status = 1
            continue

        # Bits of one bus with the same arc are reported once
        grouped = {}
        for source, sink in sorted(arcs):
            rule = next((i for i, (kept_unit, source_pattern, sink_pattern, _reason) in enumerate(kept)
                         if kept_unit == unit and fnmatch.fnmatchcase(source, source_pattern)
                         and fnmatch.fnmatchcase(sink, sink_pattern)), None)
            key = (bit_base(source), bit_base(sink), rule)
            grouped[key] = grouped.get(key, 0) + 1
        failed = sum(1 for (_s, _t, rule) in grouped if rule is None)
        lines.append(f"{unit:14s} {cell:18s} {pins:5d} pins {len(arcs):6d} arcs  "
                     f"{'FAIL' if failed else 'PASS'}")
        for (source, sink, rule), bits in sorted(grouped.items(), key=lambda item: str(item[0])):
            if rule is None:
                lines.append(f"    unregistered  {source} -> {sink} ({bits} bit arcs)")
                status = 1
            else:
                used.add(rule)
                lines.append(f"    kept          {source} -> {sink} ({bits} bit arcs): {kept[rule][3]}")

    checked = set(options.units.split())
    for index, (unit, source, sink, _reason) in enumerate(kept):
        if unit in checked and index not in used:
            lines.append(f"{unit:14s} FAIL: kept arc {source} -> {sink} is not in the abstract")
            status = 1

    lines.append("boundaries: " + ("FAIL" if status else "PASS"))
    report = "\n".join(lines) + "\n"
    if options.out:
        Path(options.out).write_text(report)
    sys.stdout.write(report)
    return status


if __name__ == "__main__":
    sys.exit(main())
