#!/usr/bin/env python3
"""Cells of the hierarchical netlist per unit and per distinct module, from Yosys stat -json."""

import json
import sys
from collections import defaultdict


def main():
    text = open(sys.argv[1]).read()
    if "{\n" not in text:
        sys.exit("cell_table: no statistics in " + sys.argv[1])
    stat = json.loads(text[text.find("{\n"):])
    modules = {name.lstrip("\\"): module for name, module in stat["modules"].items()}
    design = stat.get("design")
    top = sys.argv[2] if len(sys.argv) > 2 else "krl_top"
    if top not in modules or design is None:
        sys.exit(f"cell_table: no {top} in the statistics")

    def submodules(name):
        return {cell: count for cell, count in modules[name]["num_cells_by_type"].items()
                if cell.lstrip("\\") in modules}

    def own_cells(name):
        return modules[name]["num_cells"]

    def flops(name):
        return sum(count for cell, count in modules[name]["num_cells_by_type"].items()
                   if cell.startswith(("DFF", "ASYNC_DFF", "SDF")))

    # Yosys gives each module's area with its submodules.
    def area(name):
        if "area" not in modules[name]:
            sys.exit(f"cell_table: no area for {name}")
        return modules[name]["area"]

    def own_area(name):
        return area(name) - sum(count * area(child.lstrip("\\"))
                                for child, count in submodules(name).items())

    totals = {}

    def total(name):
        if name not in totals:
            cells = own_cells(name)
            for child, count in submodules(name).items():
                cells += count * total(child.lstrip("\\"))
            totals[name] = cells
        return totals[name]

    # Instances of each module over the whole design
    instances = defaultdict(int)

    def visit(name, count):
        instances[name] += count
        for child, number in submodules(name).items():
            visit(child.lstrip("\\"), count * number)

    visit(top, 1)

    cells = total(top)
    if cells != design["num_cells"]:
        sys.exit(f"cell_table: the modules sum to {cells} cells, the design to {design['num_cells']}")
    print(f"Netlist: {cells} cells, {area(top):.0f} um2 of cell area, every instance counted.")
    print()

    def where(name):
        return name.split(f"${top}.", 1)[1] if f"${top}." in name else "(top level)"

    print("Units, each with its submodules:")
    print(f"{'Instance':<24} {'Inst':>4} {'Cells':>9} {'Area um2':>10}")
    units = {child.lstrip("\\"): count for child, count in submodules(top).items()}
    for child in sorted(units, key=lambda name: -units[name] * total(name)):
        count = units[child]
        print(f"{where(child):<24} {count:>4} {count * total(child):>9} {count * area(child):>10.0f}")
    print(f"{'(top level)':<24} {'':>4} {own_cells(top):>9} {own_area(top):>10.0f}")
    print()

    print("Distinct modules, own logic without submodules (the first instance names each):")
    print(f"{'Module':<18} {'First instance':<48} {'Inst':>4} {'Cells':>7} {'Flops':>6} {'Area um2':>9}")
    for name in sorted(instances, key=lambda module: -own_cells(module) * instances[module]):
        if name == top or own_cells(name) == 0:
            continue
        base = name.split("$", 1)[0]
        print(f"{base:<18} {where(name):<48} {instances[name]:>4} {own_cells(name):>7} "
              f"{flops(name):>6} {own_area(name):>9.0f}")


if __name__ == "__main__":
    main()
