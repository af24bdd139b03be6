#!/usr/bin/env python3
"""Tabulate synthesis and layout results from the build folders."""

import json
import pathlib
import re
import sys


def table(header, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(header, *rows)]
    rule = " ".join("=" * width for width in widths)
    lines = [rule, " ".join(str(cell).ljust(width) for cell, width in zip(header, widths)), rule]
    lines += [" ".join(str(cell).ljust(width) for cell, width in zip(row, widths)) for row in rows]
    lines.append(rule)
    return "\n".join(lines) + "\n"


def read_summary(path):
    summary = {"paths": [], "units": {}}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "path":
            summary["paths"].append((float(words[1]), words[2], words[3]))
        elif words[0] == "unit":
            summary["units"][words[1]] = (int(words[3]), float(words[4]))
        else:
            summary[words[0]] = words[1]
    return summary


def synth(root, builds):
    failed = False
    out = []
    for build in builds:
        build_dir = root / build
        top = build_dir / "erm_top" / "summary.txt"
        block = read_summary(top) if top.exists() else None
        out.append(f"{build.upper()} build\n{'-' * (len(build) + 6)}\n")
        if block is None:
            out.append("The whole block did not synthesize.\n")
            failed = True
        else:
            out.append(table(
                ["cells", "registers", "macros", "area (um2)", "estimated slack (ps)",
                 "ideal slack (ps)", "reset release slack (ps)"],
                [[block["cells"], block["registers"], block["macros"], block["area"],
                  block["slack_estimate"], block["slack_ideal"], block["slack_reset"]]]))
            block_misses = [[start, end, f"{slack:.1f}"] for slack, start, end in block["paths"]
                            if slack < 0]
            if float(block["slack_estimate"]) < 0 or float(block["slack_reset"]) < 0:
                failed = True
            if block_misses:
                out.append("\nPaths of the block that miss the clock by the estimate:\n\n")
                out.append(table(["start", "end", "slack (ps)"], block_misses))
        rows = []
        worst = []
        misses = []
        for unit_dir in sorted(p for p in build_dir.iterdir() if p.is_dir() and p.name != "erm_top"):
            unit = unit_dir.name
            in_block = block["units"].get(unit, ("", "")) if block else ("", "")
            path = unit_dir / "summary.txt"
            if not path.exists():
                rows.append([unit, "failed", "", "", "", "", "", in_block[0]])
                failed = True
                continue
            alone = read_summary(path)
            rows.append([unit, alone["cells"], alone["area"], alone["macros"],
                         alone["slack_estimate"], alone["slack_ideal"], alone["slack_reset"],
                         in_block[0]])
            if alone["paths"]:
                slack, start, end = alone["paths"][0]
                worst.append([unit, start, end, f"{slack:.1f}"])
            misses += [(unit, start, end, slack) for slack, start, end in alone["paths"] if slack < 0]
            if float(alone["slack_estimate"]) < 0 or float(alone["slack_reset"]) < 0:
                failed = True
        out.append("\n" + table(
            ["unit", "cells", "area (um2)", "macros", "estimated slack (ps)", "ideal slack (ps)",
             "reset release slack (ps)", "cells in block"], rows))
        out.append("\nWorst path of each unit alone, by the estimate:\n\n")
        out.append(table(["unit", "start", "end", "slack (ps)"], worst))
        if misses:
            out.append("\nPaths that miss the clock by the estimate:\n\n")
            out.append(table(["unit", "start", "end", "slack (ps)"],
                             [[u, s, e, f"{v:.1f}"] for u, s, e, v in misses]))
        out.append("\n")
    return "".join(out), failed


def worst_paths(report):
    """Worst max and min path of a step's timing report, with the corner."""
    paths = {}
    text = report.read_text() if report.exists() else ""
    for kind in ("max", "min"):
        section = re.search(r"report_checks -path_delay " + kind + r"\n-+\n(.*?)\n={10}", text,
                            re.S)
        if not section:
            continue
        found = []
        for block in section.group(1).split("Startpoint: ")[1:]:
            start = block.split()[0]
            end = re.search(r"Endpoint: (\S+)", block).group(1)
            corner = re.search(r"Corner: (\S+)", block)
            slack = re.search(r"(-?[\d.]+)\s+slack", block)
            if slack:
                found.append((float(slack.group(1)), start, end, corner.group(1) if corner else ""))
        if found:
            paths[kind] = min(found)
    return paths


def read_corners(report):
    """Worst setup and hold slack of each corner, in the order the flow lists them."""
    corners = {}
    if report.exists():
        for line in report.read_text().splitlines():
            name, setup, hold = line.split()
            corners[name] = (float(setup), float(hold))
    return corners


def hold_buffers(logs):
    """Hold buffers inserted after the clock tree and after global routing."""
    counts = []
    for step in ("4_1_cts", "5_1_grt"):
        log = logs / f"{step}.log"
        text = log.read_text() if log.exists() else ""
        found = re.findall(r"RSZ-0032\] Inserted (\d+) hold buffers", text)
        counts.append(str(sum(int(n) for n in found)) if log.exists() else "")
    return " + ".join(count for count in counts if count)


def last_stage(logs):
    stages = sorted(path.stem for path in logs.glob("[0-9]_*.log"))
    return stages[-1] if stages else "none"


def pnr(root, units):
    failed = False
    rows = []
    misses = []
    for unit in units:
        work = root / unit
        logs = work / "logs" / "asap7" / unit / "base"
        reports = work / "reports" / "asap7" / unit / "base"
        route_json = logs / "5_2_route.json"
        nets_report = reports / "5_route_nets.rpt"
        drc = json.loads(route_json.read_text())["detailedroute__route__drc_errors"] \
            if route_json.exists() else "not run"
        nets = dict(line.split() for line in nets_report.read_text().splitlines()) \
            if nets_report.exists() else {}
        if nets:
            routing = f"all {nets['signal_nets']}" if nets["unrouted"] == "0" and nets.get("routed") == "1" else \
                f"{nets['unrouted']} without wire" + ("" if nets.get("routed") == "1" else ", opens")
        else:
            routing = "not run"
        equivalence = (work / "equivalence.txt").read_text().split()[-1] \
            if (work / "equivalence.txt").exists() else "not run"
        final = logs / "6_report.json"
        if not (reports / "6_finish.rpt").exists():
            # slacks after global routing, where the layout got that far
            grt = logs / "5_1_grt.json"
            slacks = ["", ""]
            metrics = json.loads(grt.read_text()) if grt.exists() else {}
            # a route that stops on congestion leaves the file without its timing
            if "globalroute__timing__setup__ws" in metrics:
                slacks = [f"{metrics['globalroute__timing__setup__ws']:.1f} (global route)",
                          f"{metrics['globalroute__timing__hold__ws']:.1f} (global route)"]
            rows.append([unit, f"stopped in {last_stage(logs)}", "", "", *slacks, drc, routing,
                         hold_buffers(logs), "not run"])
            failed = True
            for kind, (slack, start, end, where) in worst_paths(
                    reports / "5_global_route.rpt").items():
                if slack < 0:
                    misses.append([unit, ("setup" if kind == "max" else "hold") + " (global route)",
                                   start, end, where, f"{slack:.1f}"])
            continue
        metrics = json.loads(final.read_text())
        setup = metrics["finish__timing__setup__ws"]
        hold = metrics["finish__timing__hold__ws"]
        paths = worst_paths(reports / "6_finish.rpt")
        corners = read_corners(reports / "6_corners.rpt")
        if corners:
            setup_text = ", ".join(f"{slacks[0]:.1f} ({name})" for name, slacks in corners.items())
            hold_text = ", ".join(f"{slacks[1]:.1f} ({name})" for name, slacks in corners.items())
        else:
            setup_text = hold_text = "no corner report"
            failed = True
        rows.append([unit, metrics["finish__design__instance__count__stdcell"],
                     metrics["finish__design__instance__count__macros"],
                     f"{metrics['finish__design__die__area']:.0f}", setup_text, hold_text, drc,
                     routing, hold_buffers(logs),
                     "proved" if equivalence == "0" else f"failed (exit {equivalence})"])
        if setup < 0 or hold < 0 or drc != 0 or not routing.startswith("all") or equivalence != "0":
            failed = True
        if set(corners) != {"WC", "BC"} or any(
                slacks[0] < 0 or slacks[1] < 0 for slacks in corners.values()):
            failed = True
        for kind in ("max", "min"):
            if kind in paths and paths[kind][0] < 0:
                slack, start, end, where = paths[kind]
                misses.append([unit, "setup" if kind == "max" else "hold", start, end, where,
                               f"{slack:.1f}"])
    out = table(["unit", "cells", "macros", "die (um2)", "setup slack (ps)", "hold slack (ps)",
                 "DRC", "nets routed", "hold buffers", "equivalence"], rows)
    if misses:
        out += "\nWorst failing paths:\n\n" + table(
            ["unit", "check", "start", "end", "corner", "slack (ps)"], misses)
    return out, failed


def main():
    mode, root = sys.argv[1], pathlib.Path(sys.argv[2])
    if not sys.argv[3:]:
        sys.stdout.write("nothing to report: no build or unit given\n")
        return 1
    if mode == "synth":
        text, failed = synth(root, sys.argv[3:])
    else:
        text, failed = pnr(root, sys.argv[3:])
    sys.stdout.write(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
