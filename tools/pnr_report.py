#!/usr/bin/env python3
"""One line for each block folder of make pnr, read from the flow's reports; fails on any miss."""

import json
import re
import sys
from pathlib import Path


TAB = "\t"


def read_tsv(path):
    rows = {}
    for line in path.read_text().splitlines():
        fields = line.split("\t")
        rows["\t".join(fields[:-1])] = fields[-1]
    return rows


# Limits of the final report: the heading of its table, the count line's words and the unit
LIMITS = (("max slew", "max slew", "transition", "ps"),
          ("max capacitance", "max cap", "capacitance", "fF"),
          ("max fanout", "max fanout", "fanout", ""))
LIMIT_ROW = re.compile(r"^(\S+)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+) \(VIOLATED\)$")


def limit_violations(text):
    """Count and worst pin of each limit in the final report, from its count lines and its table of
    violators, which must agree; a missing section or a line of the table that does not parse raises."""
    section = re.search(r"^finish report_check_types -max_slew -max_cap -max_fanout -violators\n-+\n"
                        r"(.*?)^=+$", text, re.M | re.S)
    if not section:
        raise ValueError("the final report has no table of limit violators")
    rows = {heading: [] for heading, *_ in LIMITS}
    heading = None
    pending = ""
    for line in section.group(1).splitlines():
        line = line.rstrip()
        if line in rows:
            heading = line
        elif not line.strip() or line.startswith("Pin ") or set(line) == {"-"}:
            continue
        elif heading is None:
            raise ValueError(f"line outside a limit's table in the final report: {line!r}")
        # A long pin name can take a line of its own, with the figures on the next.
        elif re.fullmatch(r"\S+", line) and not pending:
            pending = line
        else:
            match = LIMIT_ROW.match(pending + line if pending else line)
            if not match:
                raise ValueError(f"unread line in the final report's {heading} table: {line!r}")
            pending = ""
            rows[heading].append((float(match[4]), match[1], float(match[3]), float(match[2])))
    if pending:
        raise ValueError(f"pin without figures in the final report: {pending!r}")

    results = []
    for heading, count_words, name, unit in LIMITS:
        found = re.findall(rf"^{count_words} violation count (\d+)$", text, re.M)
        if len(found) != 1:
            raise ValueError(f"the final report has no single '{count_words} violation count'")
        count = int(found[0])
        if count != len(rows[heading]):
            raise ValueError(f"{name} violation count {count} and the {len(rows[heading])} rows of its table "
                             "disagree")
        results.append((name, unit, count, min(rows[heading], key=lambda row: row[0]) if count else None))
    return results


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

    # Port delays timed from a register's clock pin: a step that removes the register drops the
    # reference and times the port from the clock's edge, so every stage must keep all of them.
    references = [(stage, (results / f"{stage}.sdc").read_text().count("-reference_pin"))
                  for stage in ("2_floorplan", "6_final")]
    if references[0][1] != references[1][1]:
        misses.append(f"{references[0][1]} port delays from a reference pin after the floorplan, "
                      f"{references[1][1]} in the final constraints")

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

    # Hold on the wires between hard blocks and the bound on a raw reset into every reset stage,
    # where the block's settings name them (PNR_LINK_PINS, PNR_STAGED_RESETS). The flow's figures
    # time the hard blocks by their abstracts and are only shown, and the timing with the hard blocks
    # flat (flat.tsv) decides.
    check_text = []
    # These rows carry several figures, so they are keyed by name and corner alone.
    rows = {}
    for line in (run / "figures.tsv").read_text().splitlines():
        fields = line.split("\t")
        if fields[0] in ("link_hold", "reset_bound"):
            rows["\t".join(fields[:2])] = fields[2:]
    checks = {key.split("\t")[0] for key in rows}
    flat = {}
    if checks:
        flat_file = run / "flat.tsv"
        if not flat_file.is_file():
            misses.append("no flat timing of link hold and the reset bound (flat.log)")
        else:
            for line in flat_file.read_text().splitlines():
                fields = line.split("\t")
                if fields[0] in ("flat_link_hold", "flat_reset_bound"):
                    flat["\t".join(fields[:2])] = fields[2:]
                else:
                    flat[fields[0]] = fields[1:]
            if flat["hard_newer"] != [""]:
                misses.append(f"{flat['hard_newer'][0]} laid out again after this block")
            check_text.append(f"flat with {flat['hard_cells'][0]} hard blocks")
    if "link_hold" in checks and flat:
        pair = []
        for corner in ("WC", "BC"):
            slack, ends = flat[f"flat_link_hold\t{corner}"]
            pair.append(f"{corner} {slack if slack == 'none' else f'{float(slack):+.1f}'} ({ends} ends)")
            if slack == "none" or int(ends) == 0:
                misses.append(f"{corner} link hold not timed ({flat['flat_link_pins'][0]} link pins)")
            elif float(slack) < 0:
                misses.append(f"{corner} link hold {float(slack):.1f} ps")
        abstract = ", ".join(f"{corner} {rows['link_hold' + TAB + corner][0]}" for corner in ("WC", "BC"))
        check_text.append(f"link hold ps {', '.join(pair)} (abstract {abstract})")
    if "reset_bound" in checks and flat:
        pair = []
        for corner in ("WC", "BC"):
            slack, ends, hard_ends, reached, hard_slack = flat[f"flat_reset_bound\t{corner}"]
            pair.append(f"{corner} {slack if slack == 'none' else f'{float(slack):+.1f}'} "
                        f"({ends} ends, {hard_ends} in {reached} hard blocks at "
                        f"{hard_slack if hard_slack == 'none' else f'{float(hard_slack):+.1f}'})")
            if slack == "none" or int(reached) < int(flat["hard_cells"][0]):
                misses.append(f"{corner} reset bound reaches {reached} of {flat['hard_cells'][0]} hard blocks")
            elif float(slack) < 0:
                misses.append(f"{corner} reset bound {float(slack):.1f} ps")
        abstract = ", ".join(f"{corner} {rows['reset_bound' + TAB + corner][0]}" for corner in ("WC", "BC"))
        check_text.append(f"reset bound ps {', '.join(pair)} (abstract {abstract})")

    # Router violations: the count after the last pass and the entries of the last report agree
    drc = json.loads((logs / "5_2_route.json").read_text())["detailedroute__route__drc_errors"]
    entries = len(re.findall(r"^\s*violation type", (reports / "5_route_drc.rpt").read_text(), re.M))
    if drc != entries:
        misses.append(f"router DRC count {drc} and report {entries} disagree")
    elif drc:
        misses.append(f"router DRC {drc}")

    # Transition, capacitance and fanout limits on the extracted layout
    limit_text = []
    for name, unit, count, worst in limit_violations((reports / "6_finish.rpt").read_text()):
        limit_text.append(f"{name} {count}")
        if count:
            _, pin, value, limit = worst
            unit = f" {unit}" if unit else ""
            misses.append(f"{count} pins past the {name} limit, worst {pin} at {value:g}{unit} "
                          f"against {limit:g}{unit}")

    # Equivalence of the routed netlist with the RTL
    equivalence = (run / "eq/result.txt").read_text().strip()
    if equivalence != "equivalent":
        misses.append(f"eqcheck {equivalence}")
    eq_time = run / "eq/eq_time.txt"
    # The timer puts a line of its own before the figures when the check exits with other than 0.
    eq_seconds = eq_time.read_text().splitlines()[-1].split()[0].split(".")[0] if eq_time.is_file() else "-"

    text = (f"{top} {block['params']}, cells {cells:,}, macros {macros}, area {area:,.0f} um2, "
            f"setup / hold ps {', '.join(slack_text)}, {''.join(text + ', ' for text in check_text)}"
            f"nets {nets - unrouted:,} of {nets:,} routed, "
            f"DRC {drc}, limit violations {' / '.join(limit_text)}, "
            f"eqcheck {equivalence} ({eq_seconds} s), flow {block['flow_seconds']} s")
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
