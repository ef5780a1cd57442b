#!/usr/bin/env python3
import re
import sys
from collections import defaultdict

# units of fau_top, and the submodules of the three largest
SPLIT = ("u_store", "u_sched", "u_sync")


def modules(text):
    for block in re.split(r"^=== ", text, flags=re.M)[1:]:
        name = block.split(" ===", 1)[0]
        if name == "design hierarchy":
            continue
        cells = re.search(r"^\s+(\d+)\s+\S+ cells$", block, re.M)
        area = re.search(r"^\s+Chip area for module .*: ([\d.]+)$", block, re.M)
        if not cells or not area:
            raise ValueError(f"no cell count or area for module {name}")
        flops = sum(int(n) for n in re.findall(r"^\s+(\d+)\s+\S+\s+DFF\w+$", block, re.M))
        macros = sum(int(n) for n in re.findall(r"^\s+(\d+)\s+\S+\s+fake\w+$", block, re.M))
        yield name, int(cells.group(1)), flops, macros, float(area.group(1))


def main(path):
    with open(path) as stat:
        text = stat.read()
    total = re.search(r"^\s+(\d+)\s+\S+ cells$", text.split("=== design hierarchy ===")[-1], re.M)
    if "=== design hierarchy ===" not in text or not total:
        raise ValueError(f"no design hierarchy total in {path}")

    units = defaultdict(lambda: [0, 0, 0, 0.0])
    for name, cells, flops, macros, area in modules(text):
        path_parts = name.split("$", 1)[1].split(".") if "$" in name else [name]
        keys = ["total"]
        if len(path_parts) > 1:
            keys.append(path_parts[1])
            if path_parts[1] in SPLIT and len(path_parts) > 2:
                keys.append(".".join(path_parts[1:3]))
        for key in keys:
            figures = units[key]
            figures[0] += cells
            figures[1] += flops
            figures[2] += macros
            figures[3] += area

    if units["total"][0] != int(total.group(1)):
        raise ValueError(f"modules add up to {units['total'][0]} cells, the hierarchy to {total.group(1)}")

    print(f"{'unit':<28}{'cells':>9}{'flops':>8}{'macros':>8}{'area um2':>11}")
    for key in sorted(units, key=lambda k: (k == "total", k)):
        cells, flops, macros, area = units[key]
        print(f"{key:<28}{cells:>9}{flops:>8}{macros:>8}{area:>11.1f}")


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: synth_units.py synth_stat.txt")
    try:
        main(sys.argv[1])
    except (OSError, ValueError) as error:
        sys.exit(f"synth_units.py: {error}")
