#!/usr/bin/env python3
"""Area and timing summary of a synthesis run, from the tables in its folder."""

import collections
import os
import re
import sys

PROTECTED_MACROS = ("fakeram_256x128", "fakeram_512x8", "fakeram_32x46", "fakeram_256x64")
AREA_TARGET = 0.025  # factory build; the field build passes its own

# Units whose macros are protected arrays: the cache's 176 arrays sit in the
# collars, the four spare arrays in the shared spare arrays
ARRAY_UNITS = ("collars", "shared spare arrays")

# Shared spare arrays: the spare array of each pair (its collar and request
# multiplexer), the allocation, and the migration unit inside the online
# engine. The bank ports' replaced-way decode is part of the bank ports.
SPARE_UNITS = {
    "u_spare": "shared spare arrays",
    "u_spare_alloc": "shared spare arrays",
    "u_migrate": "shared spare arrays",
}

# Field units whose own submodules reuse names of the list below, by the
# name of their instance in the core
OUTER_UNITS = {
    "u_online": "online engine",
    "u_recorder": "recorder",
}

# Unit of each kept instance, by its instance name
UNITS = [
    ("u_collar", "collars"),
    ("u_bank_port", "bank ports"),
    ("u_ra", "redundancy analysis"),
    ("u_fail_lanes", "fail lanes"),
    ("u_march", "March engine"),
    ("u_sched", "scheduler"),
    ("u_repair_dist", "repair distribution"),
    ("u_fuse_ctrl", "fuse controller"),
    ("u_tap", "access path"),
    ("u_tck_cdc", "access path"),
    ("u_regs", "access path"),
    ("u_result_file", "access path"),
    ("u_online_port", "online bank state"),
    ("u_apb", "APB4 slave"),
    ("u_reg_arb", "APB4 slave"),
    ("u_lbist", "logic BIST"),
]
UNIT_ORDER = ["collars", "bank ports", "redundancy analysis", "fail lanes",
              "March engine", "scheduler", "repair distribution", "fuse controller",
              "access path", "online engine", "online bank state", "recorder",
              "APB4 slave", "logic BIST", "shared spare arrays", "core wiring"]

# Area lines of the plan that the summary checks, in um2. The logic BIST
# line holds the controller with its own register decode, and the shared
# spare arrays' line is the field build's.
UNIT_LINES = {
    "logic BIST": 350.0,
    "shared spare arrays": 600.0,
}


def read_tsv(path):
    if not os.path.isfile(path):
        return None
    with open(path) as handle:
        return [line.rstrip("\n").split("\t") for line in handle if line.strip()]


def lef_area(macro):
    path = os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"),
                        "platforms", "asap7", "lef", macro + ".lef")
    with open(path) as handle:
        match = re.search(r"^\s*SIZE\s+(\S+)\s+BY\s+(\S+)\s*;", handle.read(), re.M)
    return float(match.group(1)) * float(match.group(2))


def unit_of(name):
    """Unit of a cell, and the array type for collar cells."""
    parts = name.split("/")
    # Instances of the core and of the online engine, with the leaf's own
    # flattened prefix; a spare array's instance sits directly in a bank
    # pair, not inside an array wrapper
    levels = [level for part in parts[:-1] for level in part.split(".")]
    levels += parts[-1].split(".")[:-1]
    for index, level in enumerate(levels):
        instance = re.sub(r"\[\d+\]$", "", level)
        if instance not in SPARE_UNITS:
            continue
        if instance == "u_spare" and not (index and levels[index - 1] == "u_pair"
                                          and "u_ram" not in levels[:index]):
            continue
        return SPARE_UNITS[instance], ""
    for part in parts[:-1]:
        instance = re.sub(r"\[\d+\]$", "", part.split(".")[-1])
        if instance in OUTER_UNITS:
            return OUTER_UNITS[instance], ""
    for part in reversed(parts[:-1]):
        instance = part.split(".")[-1]
        instance = re.sub(r"\[\d+\]$", "", instance)
        for key, unit in UNITS:
            if instance == key:
                kind = ""
                if unit == "collars":
                    kind = re.search(r"g_(dat|tag|sf)\[", part)
                    kind = kind.group(1) if kind else "?"
                return unit, kind
    return "core wiring", ""


def pattern_of(name):
    """Path kind: indexes and the macro of an array wrapper left out."""
    name = re.sub(r"u_ram\.[^/]*/", "u_ram.*/", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def main():
    folder = sys.argv[1] if len(sys.argv) > 1 else "build/synth"
    target = float(sys.argv[2]) if len(sys.argv) > 2 else AREA_TARGET
    missing = []
    out = []

    cells = read_tsv(os.path.join(folder, "cells.tsv"))
    endpoints = read_tsv(os.path.join(folder, "endpoints.tsv"))
    estimate = read_tsv(os.path.join(folder, "estimate_paths.tsv"))
    design = read_tsv(os.path.join(folder, "design.tsv"))
    if not cells:
        missing.append("cell table")
        cells = []
    if design is None:
        missing.append("design figures")
        design = []

    periods = {row[1]: float(row[2]) for row in design if row[0] == "period"}
    top = next((row[1] for row in design if row[0] == "top"), "?")

    # Areas
    logic = 0.0
    unit_area = collections.defaultdict(float)
    collar_area = collections.defaultdict(float)
    collar_count = collections.defaultdict(set)
    protected_count = collections.Counter()
    array_count = collections.defaultdict(collections.Counter)
    protected_lib = 0.0
    other_macros = collections.defaultdict(float)
    for name, reference, area, macro in cells:
        area = float(area)
        unit, kind = unit_of(name)
        if macro == "1":
            if reference in PROTECTED_MACROS and unit in ARRAY_UNITS:
                protected_count[reference] += 1
                array_count[unit][reference] += 1
                protected_lib += area
            else:
                other_macros[(unit, reference)] += area
            continue
        logic += area
        unit_area[unit] += area
        if unit == "collars":
            collar_area[kind] += area
            collar_count[kind].add(name.rsplit("/", 1)[0])

    def lef_total(counts):
        return sum(count * lef_area(macro) for macro, count in counts.items())

    protected_lef = lef_total(protected_count)
    cache_lef = lef_total(array_count["collars"])
    spare_lef = lef_total(array_count["shared spare arrays"])
    out.append(f"Synthesis of {top}, slow corner (RVT SS NLDM)")
    out.append("")
    out.append("Area (um2)")
    if protected_count:
        ratio = logic / protected_lef
        verdict = "met" if ratio <= target else "missed"
        out.append(f"  logic outside the macros        {logic:12,.1f}")
        out.append(f"  protected arrays' macros (LEF)  {protected_lef:12,.1f}")
        out.append(f"    cache arrays (collars)        {cache_lef:12,.1f}")
        out.append(f"    shared spare arrays           {spare_lef:12,.1f}")
        out.append(f"  protected arrays' macros (lib)  {protected_lib:12,.1f}")
        for macro in PROTECTED_MACROS:
            out.append(f"    {macro:28} {protected_count[macro]:5} instances")
        out.append(f"  other macros (lib)              {sum(other_macros.values()):12,.1f}")
        for (unit, macro), area in sorted(other_macros.items()):
            out.append(f"    {macro:20} in {unit:22} {area:10,.1f}")
        out.append(f"  logic / protected (LEF)         {100 * ratio:11.2f} %"
                   f"  target {100 * target:.1f} % ({target * protected_lef:,.0f} um2), {verdict}")
        # The same logic against the cache's own arrays, for the reader
        if cache_lef:
            alone = logic / cache_lef
            out.append(f"  logic / cache arrays alone      {100 * alone:11.2f} %"
                       f"  against {100 * target:.1f} % ({target * cache_lef:,.0f} um2),"
                       f" {'met' if alone <= target else 'missed'}")
        if not spare_lef:
            missing.append("spare arrays' macros")
    else:
        missing.append("protected macro area")

    out.append("")
    out.append("Logic area by unit (um2)")
    if unit_area:
        for unit in UNIT_ORDER:
            area = unit_area.get(unit, 0.0)
            line = f"  {unit:24} {area:12,.1f} {100 * area / logic:6.1f} %"
            if unit in UNIT_LINES:
                limit = UNIT_LINES[unit]
                if area == 0.0:
                    missing.append(f"area of {unit}")
                line += f"  line {limit:,.0f}, {'met' if area <= limit else 'over'}"
            out.append(line)
            if unit == "collars":
                for kind in ("dat", "tag", "sf"):
                    count = len(collar_count[kind])
                    if count:
                        each = collar_area[kind] / count
                        out.append(f"    {kind:5} {count:4} collars, {each:8.1f} each")
    else:
        missing.append("area by unit")

    # Timing
    out.append("")
    out.append("Setup timing by clock (ideal clocks, wires by fan-out)")
    if endpoints is None:
        missing.append("timing by clock")
        endpoints = []
    for clock in sorted(periods):
        rows = sorted({tuple(row) for row in endpoints if row[0] == clock})
        if not rows:
            missing.append(f"timing of {clock}")
            continue
        worst = min(float(row[3]) for row in rows)
        failing = [row for row in rows if float(row[3]) < 0]
        out.append(f"  {clock}: period {periods[clock]:.0f} ps, worst slack {worst:.0f} ps, "
                   f"{len(failing)} failing endpoints")
        groups = {}
        for _, start, end, slack in rows:
            key = (pattern_of(start), pattern_of(end))
            slack = float(slack)
            count, worst_slack, example = groups.get(key, (0, slack, (start, end)))
            if slack < worst_slack:
                worst_slack, example = slack, (start, end)
            groups[key] = (count + 1, worst_slack, example)
        ranked = sorted(groups.items(), key=lambda item: item[1][1])
        for (start, end), (count, slack, example) in ranked[:12]:
            out.append(f"    {slack:9.0f}  {count:4}x  {example[0]}  ->  {example[1]}")

    # Worst clk endpoint of each unit, from the endpoints near the clock
    near = read_tsv(os.path.join(folder, "near_endpoints.tsv"))
    if near:
        bound = float(near[0][1])
        out.append("")
        out.append(f"Worst clk endpoint by unit (ideal clocks, endpoints within {bound:.0f} ps)")
        by_unit = {}
        for clock, start, end, slack in near[1:]:
            if clock != "clk":
                continue
            unit = unit_of(end.rsplit("/", 1)[0])[0] if "/" in end else "output ports"
            slack = float(slack)
            if unit not in by_unit or slack < by_unit[unit][0]:
                by_unit[unit] = (slack, start, end)
        for unit in UNIT_ORDER + ["output ports"]:
            if unit in by_unit:
                slack, start, end = by_unit[unit]
                out.append(f"  {unit:24} {slack:7.0f}  {start}  ->  {end}")
            elif unit_area.get(unit, 0.0) or unit == "output ports":
                out.append(f"  {unit:24} {'> ' + format(bound, '.0f'):>7}")
    else:
        missing.append("endpoints by unit")

    out.append("")
    out.append("Latest paths by the layout estimate (buffers and clock tree included)")
    if estimate:
        for start, end, slack in sorted(estimate, key=lambda row: float(row[2]))[:16]:
            out.append(f"  {float(slack):9.0f}  {start}  ->  {end}")
    else:
        missing.append("layout estimate")

    text = "\n".join(out) + "\n"
    with open(os.path.join(folder, "summary.txt"), "w") as handle:
        handle.write(text)
    print(text, end="")
    if missing:
        print("missing report sections: " + ", ".join(missing))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
