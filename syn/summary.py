#!/usr/bin/env python3
# =============================================================================
# summary.py : cell, flop and macro totals per unit
# =============================================================================

import json
import re
import sys
from pathlib import Path

FLOP = re.compile(r"^(DFF|ASYNC_DFF|SDF)")
LATCH = re.compile(r"^(DHL|DLL)")
MACRO = re.compile(r"^fake(ram|regfile)")


def load_modules(path):
    # Liberty read messages come ahead of the JSON in the tee output
    text = path.read_text()
    data = json.loads(text[text.index("\n{") + 1 :])
    return {name.lstrip("\\"): info for name, info in data["modules"].items()}


def rollup(name, modules, cache):
    if name in cache:
        return cache[name]
    total = {"cells": 0, "flops": 0, "latches": 0, "macros": 0}
    for cell_type, count in modules[name]["num_cells_by_type"].items():
        cell_type = cell_type.lstrip("\\")
        if cell_type in modules:
            child = rollup(cell_type, modules, cache)
            for key in total:
                total[key] += count * child[key]
            continue
        total["cells"] += count
        if FLOP.match(cell_type):
            total["flops"] += count
        elif LATCH.match(cell_type):
            total["latches"] += count
        elif MACRO.match(cell_type):
            total["macros"] += count
    cache[name] = total
    return total


def unit_name(module):
    return module.split("$", 1)[0]


# The slack of the first path under "Worst path", because wns reads 0 when
# every path meets the clock.
def worst_slack(timing):
    lines = timing.read_text().splitlines()
    if "Worst path" not in lines:
        return None
    for line in lines[lines.index("Worst path") :]:
        match = re.match(r"^\s*(-?[\d.]+)\s+slack\s+\((MET|VIOLATED)\)", line)
        if match:
            return float(match.group(1))
    return None


def main():
    out_dir = Path(sys.argv[1])
    top = sys.argv[2]
    modules = load_modules(out_dir / "stat.json")
    cache = {}

    # A unit synthesized alone is its own top level
    home = next(
        (name for name in modules if name == "th_home" or name.startswith("th_home$")), top
    )
    rows = []
    for cell_type, count in modules[home]["num_cells_by_type"].items():
        cell_type = cell_type.lstrip("\\")
        if cell_type in modules:
            rows.append((unit_name(cell_type), count, rollup(cell_type, modules, cache)))

    line = "{:<14} {:>9} {:>8} {:>7} {:>7}"
    print(line.format("Unit", "Cells", "Flops", "Latches", "Macros"))
    for name, count, total in sorted(rows, key=lambda row: (row[0], row[1])):
        print(line.format(name, *(count * total[key] for key in total)))

    design = rollup(top, modules, cache)
    glue = {key: design[key] - sum(count * total[key] for _, count, total in rows) for key in design}
    print(line.format("top level", *glue.values()))
    print(line.format(top, *design.values()))

    slack = worst_slack(out_dir / "timing.txt")
    slack_text = "not found" if slack is None else f"{slack:.1f} ps"
    print(f"Worst setup slack at 2220 ps, before placement: {slack_text}")


if __name__ == "__main__":
    main()
