#!/usr/bin/env python3
"""Figures of the layout runs, one line per block and corner, against the targets."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text()


def metric(metrics, key):
    if key not in metrics:
        raise Missing(f"metric {key} is missing")
    return metrics[key]


def block_figures(folder):
    name = folder.name
    flow = folder / "flow"
    reports = flow / "reports" / "asap7" / name / "base"
    logs = flow / "logs" / "asap7" / name / "base"

    figures = {}
    for line in read(reports / "6_figures.rpt").splitlines():
        words = line.split()
        figures[" ".join(words[:-1])] = float(words[-1])
    for corner in CORNERS:
        for kind in ("setup_ws", "hold_ws"):
            if f"{kind} {corner}" not in figures:
                raise Missing(f"{kind} {corner} is missing from 6_figures.rpt")
    for key in ("clock_gates", "unrouted_nets", "signal_nets", "die_width_um", "die_height_um"):
        if key not in figures:
            raise Missing(f"{key} is missing from 6_figures.rpt")

    route = json.loads(read(logs / "5_2_route.json"))
    drc = int(metric(route, "detailedroute__route__drc_errors"))

    # Clock gates of the synthesized netlist, to compare with the layout
    netlist = read(folder / "synth" / "netlist.v")
    gates_in = len(re.findall(r"^\s*ICG\w+\s", netlist, re.MULTILINE))

    cells = None
    for line in read(folder / "synth.log").splitlines():
        found = re.search(r"FLOW-040\] (\d+) cells", line)
        if found:
            cells = int(found.group(1))
    if cells is None:
        raise Missing("cell count is missing from synth.log")
    macros = len(re.findall(r"^\s*fake\w+\s", netlist, re.MULTILINE))

    seconds = float(read(folder / "flow.seconds").split()[-1])
    return figures, drc, gates_in, cells, macros, seconds


def main(folders):
    failed = False
    print(f"{'block':<14} {'cells':>6} {'macros':>6} {'corner':<6} {'setup ps':>9} {'hold ps':>9} "
          f"{'DRC':>5} {'unrouted':>8} {'gates':>7} {'die um':>15} {'flow s':>7} result")
    for folder in map(Path, folders):
        try:
            figures, drc, gates_in, cells, macros, seconds = block_figures(folder)
        except (Missing, ValueError, IndexError, json.JSONDecodeError) as error:
            print(f"{folder.name:<14} FAIL: {error}")
            failed = True
            continue
        gates = f"{int(figures['clock_gates'])}/{gates_in}"
        die = f"{figures['die_width_um']:.1f} x {figures['die_height_um']:.1f}"
        for corner in CORNERS:
            setup = figures[f"setup_ws {corner}"]
            hold = figures[f"hold_ws {corner}"]
            misses = []
            if setup < 0:
                misses.append("setup")
            if hold < 0:
                misses.append("hold")
            if drc:
                misses.append("DRC")
            if figures["unrouted_nets"]:
                misses.append("unrouted")
            if figures["clock_gates"] != gates_in:
                misses.append("clock gates")
            result = "pass" if not misses else "FAIL " + ",".join(misses)
            failed |= bool(misses)
            print(f"{folder.name:<14} {cells:>6} {macros:>6} {corner:<6} {setup:>9.1f} {hold:>9.1f} "
                  f"{drc:>5} {int(figures['unrouted_nets']):>8} {gates:>7} {die:>15} {seconds:>7.0f} "
                  f"{result}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
