#!/usr/bin/env python3
"""Cells per leaf module of the arithmetic units, one row per distinct parameter set."""

import hashlib
import json
import os
import re
import subprocess
import sys
import time
from collections import OrderedDict

UNITS = ("u_geom_pos", "u_geom_attr", "u_sfu", "gen_gate.u_lod_gate")


def read_modules(path):
    modules = OrderedDict()
    name = None
    body = []
    with open(path) as rtlil:
        for line in rtlil:
            if line.startswith("module "):
                name = line.split()[1].lstrip("\\")
                body = []
            elif line.startswith("end") and name is not None and line.strip() == "end":
                modules[name] = body
                name = None
            elif name is not None:
                body.append(line)
    return modules


def instance_path(module):
    return module.split("$krl_top.", 1)[1] if "$krl_top." in module else None


def signature(modules, module):
    # Instances of one parameter set elaborate to the same body. Only the
    # instance path in the names of their submodules differs, so it is dropped.
    # Numbered internal names are renumbered in order of first use.
    digest = hashlib.sha1()
    numbers = {}

    def renumber(match):
        return "$n" + str(numbers.setdefault(match.group(0), len(numbers)))

    for line in modules[module]:
        line = re.sub(r"\$krl_top\.\S+", "", line)
        line = re.sub(r"\$[^\s]*\d[^\s]*", renumber, line)
        digest.update(line.encode())
    return digest.hexdigest()


def children(modules, module):
    found = []
    for line in modules[module]:
        match = re.match(r"\s*cell \\?(\S+\$krl_top\.\S+) ", line)
        if match:
            found.append(match.group(1))
    return found


def main():
    rtlil, constr, out = sys.argv[1:4]
    lib_files = os.environ["LIB_FILES"].split()
    dont_use = os.environ.get("DONT_USE_CELLS", "").split()
    flow_home = os.environ["FLOW_HOME"]
    modules = read_modules(rtlil)

    # Representatives
    units = [m for m in modules if instance_path(m) in UNITS]
    if len(units) < 3:
        sys.exit("leaf_cells: the arithmetic units are missing from the elaborated design")
    runs = []
    for unit in units:
        own = [c for c in children(modules, unit) if not c.startswith("krl_fp_lzc$")]
        runs.append((unit, instance_path(unit), "unit logic", own, 1))
        groups = OrderedDict()
        pending = list(children(modules, unit))
        while pending:
            child = pending.pop(0)
            base = child.split("$", 1)[0]
            if base == "krl_fp_lzc":
                continue
            key = (base, signature(modules, child))
            groups.setdefault(key, []).append(child)
            if base in ("krl_curvature", "krl_major_axis"):
                pending.extend(children(modules, child))
        for (base, _), members in groups.items():
            blackboxes = []
            if base in ("krl_curvature", "krl_major_axis"):
                blackboxes = children(modules, members[0])
                blackboxes = [b for b in blackboxes if not b.startswith("krl_fp_lzc$")]
            runs.append((members[0], instance_path(unit), base, blackboxes, len(members)))

    # Mapping, one Yosys run per row
    lib_args = " ".join(f"-liberty {lib}" for lib in lib_files)
    dont_use_args = " ".join(f"-dont_use {cell}" for cell in dont_use)

    def pattern(name):
        # Selections read brackets as a character class, so each one is
        # matched by a single-character wildcard.
        return "{" + name.replace("[", "?").replace("]", "?") + "}"

    def write_script(index):
        module, _, _, blackboxes, _ = runs[index]
        lines = ["yosys -import", f"read_rtlil {rtlil}", f"hierarchy -top {{{module}}}"]
        lines += [f"blackbox {pattern(blackbox)}" for blackbox in blackboxes]
        lines += [
            f"synth -top {{{module}}} -flatten -noabc "
            f"-extra-map {flow_home}/platforms/common/lcu_kogge_stone.v",
            f"dfflibmap {lib_args} {dont_use_args}",
            "opt",
            "setundef -zero",
            f"abc -script {flow_home}/scripts/abc_speed.script {lib_args} {dont_use_args} "
            f"-constr {constr} -D 2500",
            "opt_clean -purge",
            f"tee -q -o {out}/leaf_{index}.json.tmp stat -json {lib_args}",
        ]
        script = os.path.join(out, f"leaf_{index}.tcl")
        with open(script, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        return script

    def measured(index):
        # A row measured from this same elaborated design is kept.
        stat = os.path.join(out, f"leaf_{index}.json")
        return os.path.isfile(stat) and os.path.getmtime(stat) > os.path.getmtime(rtlil)

    jobs = max(1, int(os.environ.get("LEAF_JOBS", "2")))
    queue = list(reversed(range(len(runs))))
    running = {}
    failed = []
    while queue or running:
        while queue and len(running) < jobs:
            index = queue.pop(0)
            if measured(index):
                continue
            log = open(os.path.join(out, f"leaf_{index}.log"), "w")
            running[index] = subprocess.Popen(["yosys", "-c", write_script(index)],
                                              stdout=log, stderr=subprocess.STDOUT)
        time.sleep(2)
        for index, process in list(running.items()):
            if process.poll() is None:
                continue
            if process.returncode:
                failed.append(index)
            else:
                os.replace(os.path.join(out, f"leaf_{index}.json.tmp"), os.path.join(out, f"leaf_{index}.json"))
            del running[index]
    if failed:
        sys.exit(f"leaf_cells: yosys failed, see {out}/leaf_{failed[0]}.log")

    # Table
    print(f"{'Unit':<22} {'Module':<16} {'First instance':<34} {'Inst':>4} {'Cells':>7} {'Flops':>6} {'Area um2':>9}")
    for index, (module, unit, base, _, count) in enumerate(runs):
        text = open(os.path.join(out, f"leaf_{index}.json")).read()
        stats = json.loads(text[text.find("{\n"):])["modules"]
        top = stats.get("\\" + module) or stats.get(module)
        if top is None:
            sys.exit(f"leaf_cells: no statistics for {module}")
        flops = sum(n for cell, n in top["num_cells_by_type"].items() if cell.startswith(("DFF", "ASYNC_DFF", "SDF")))
        cells = top["num_cells"] - sum(n for cell, n in top["num_cells_by_type"].items() if "$krl_top." in cell)
        where = instance_path(module)[len(unit) + 1:] or "(unit)"
        print(f"{unit:<22} {base:<16} {where:<34} {count:>4} {cells:>7} {flops:>6} {top.get('area', 0.0):>9.0f}")


if __name__ == "__main__":
    main()
