#!/usr/bin/env python3
"""One line for each run folder of tools/pnr.sh, read from the flow's reports; fails on any miss."""

import json
import re
import sys
from pathlib import Path


def read_tsv(path):
    rows = {}
    for line in path.read_text().splitlines():
        fields = line.split("\t")
        rows["\t".join(fields[:-1])] = fields[-1]
    return rows


def block_line(run):
    misses = []
    block = read_tsv(run / "block.tsv")
    name, top = block["block"], block["top"]
    if block.get("flow_status") != "0":
        misses.append(f"flow exit code {block.get('flow_status', 'unread')}")
    results = run / "results/asap7" / name / "base"
    reports = run / "reports/asap7" / name / "base"
    logs = run / "logs/asap7" / name / "base"

    # Layout and abstract
    for view in ("6_final.gds", "6_final.v", f"{top}.lef", f"{top}_WC.lib", f"{top}_BC.lib"):
        if not (results / view).is_file() or (results / view).stat().st_size == 0:
            misses.append(f"no {view}")

    figures = read_tsv(run / "figures.tsv")
    cells = int(figures["cells"])
    macros = int(figures["macros"])
    area = float(figures["cell_area"]) + float(figures["macro_area"])
    if int(figures["unplaced_instances"]) or int(figures["placement_faults"]):
        misses.append(f"{figures['unplaced_instances']} unplaced instances, placement check "
                      f"{'failed' if int(figures['placement_faults']) else 'passed'}")
    nets, unrouted = int(figures["signal_nets"]), int(figures["unrouted_nets"])
    if unrouted or figures["design_is_routed"] != "1":
        misses.append(f"{unrouted} unrouted nets")

    # Slack by corner
    slack_text = []
    for corner in ("WC", "BC"):
        pair = []
        for kind in ("setup", "hold"):
            value = float(figures[f"slack\t{corner}\t{kind}"])
            pair.append(f"{value:+.1f}")
            if value < 0:
                misses.append(f"{corner} {kind} {value:.1f} ps")
        slack_text.append(f"{corner} {pair[0]} / {pair[1]}")

    # Router violations: the count after the last pass and the entries of the last report agree
    drc = json.loads((logs / "5_2_route.json").read_text())["detailedroute__route__drc_errors"]
    entries = len(re.findall(r"^\s*violation type", (reports / "5_route_drc.rpt").read_text(), re.M))
    if drc != entries:
        misses.append(f"router DRC count {drc} and report {entries} disagree")
    elif drc:
        misses.append(f"router DRC {drc}")

    # Equivalence of the routed netlist with the RTL
    equivalence = (run / "eq/result.txt").read_text().strip()
    if equivalence != "equivalent":
        misses.append(f"eqcheck {equivalence}")
    # Boxes of the reference that the routed netlist lacks had their outputs cut to free inputs
    cut_list = run / "eq/cut_boxes.tsv"
    cut_boxes = {line.split("\t")[0] for line in cut_list.read_text().splitlines()} if cut_list.is_file() else set()
    cut_text = f", {len(cut_boxes)} boxes gone from the routed netlist cut to free inputs" if cut_boxes else ""
    eq_time = run / "eq/eq_time.txt"
    # The timer puts a line of its own before the figures when the check exits with other than 0.
    eq_seconds = eq_time.read_text().splitlines()[-1].split()[0].split(".")[0] if eq_time.is_file() else "-"

    text = (f"{top} {block['params']}, cells {cells:,}, macros {macros}, area {area:,.0f} um2, "
            f"setup / hold ps {', '.join(slack_text)}, nets {nets - unrouted:,} of {nets:,} routed, "
            f"DRC {drc}, eqcheck {equivalence} ({eq_seconds} s{cut_text}), flow {block['flow_seconds']} s")
    return misses, text


status = 0
for folder in sys.argv[1:]:
    run = Path(folder)
    try:
        misses, text = block_line(run)
    except (OSError, KeyError, ValueError, IndexError) as error:
        misses, text = [f"a report is missing or unreadable ({error})"], "no figures"
    if misses:
        status = 1
        print(f"pnr: {run.name} FAIL: {text}; misses: {'; '.join(misses)}")
    else:
        print(f"pnr: {run.name} PASS: {text}")
sys.exit(status)
