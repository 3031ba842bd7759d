#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

TABLE = Path("dv/mutants.tsv")
COPY = ["rtl", "dv", "scripts", "lint", "syn"]
TIMEOUT = 1500


def load():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith(("#", "id\t")):
            continue
        fields = line.split("\t")
        rows.append(dict(zip(["id", "unit", "kind", "file", "line", "old", "new", "test"], fields)))
    return rows


def apply(row, root):
    path = root / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run(row, out):
    root = out / row["id"]
    shutil.rmtree(root, ignore_errors=True)
    root.mkdir(parents=True)
    for name in COPY:
        shutil.copytree(name, root / name, ignore=shutil.ignore_patterns("build"))
    if not apply(row, root):
        return row, "line gone"

    # A mutant that does not build is no kill, so check that first.
    if row["file"].startswith("rtl/krl_smp_"):
        block = ["lint/smp_waivers.vlt", "-f", "rtl/krl_smp.f", "--top-module", "krl_smp_top"]
    else:
        block = ["lint/waivers.vlt", "-f", "rtl/krl.f", "--top-module", "krl_top"]
    lint = subprocess.run(
        ["verilator", "--lint-only", "--timing", "-Wno-fatal", *block],
        cwd=root, capture_output=True, text=True)
    if lint.returncode != 0:
        return row, "build error"

    # A test may carry knobs of its run script, e.g. "unit:desc_cache CYCLES=8000"
    test, *knobs = row["test"].split()
    kind, name = test.split(":")
    env = dict(os.environ, **dict(knob.split("=", 1) for knob in knobs))
    if kind == "unit":
        command = [f"dv/unit/{name}/run.sh", f"build/unit/{name}"]
    elif kind == "smp":
        command = ["dv/smp_tb/run_tests.sh", "build/smp_tb", name]
    else:
        command = ["dv/run_tests.sh", "build/tb", name]
    try:
        result = subprocess.run(command, cwd=root, env=env, capture_output=True, text=True,
                                timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return row, "timeout"
    (root / "test.log").write_text(result.stdout + result.stderr)
    # Only the log is kept, because 60 copies with their builds would fill the disk.
    for folder in COPY + ["build"]:
        shutil.rmtree(root / folder, ignore_errors=True)
    if result.returncode != 0:
        if "FAIL build" in result.stdout:
            return row, "build error"
        return row, "killed"
    return row, "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--jobs", type=int, default=max(1, os.cpu_count() // 2))
    parser.add_argument("ids", nargs="*")
    args = parser.parse_intermixed_args()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    os.environ.setdefault("BUILD_JOBS", "2")
    start = time.monotonic()

    rows = [r for r in load() if not args.ids or r["id"] in args.ids]
    waived = {}
    waiver_file = Path("dv/mutants_waived.tsv")
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines()[1:]:
            ident, reason = line.split("\t", 1)
            waived[ident] = reason

    verdicts = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, verdict in pool.map(lambda r: run(r, out), rows):
            note = ""
            if verdict == "survived" and row["id"] in waived:
                verdict = "waived"
                note = waived[row["id"]]
            print(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}\t{note}", flush=True)
            verdicts.append(verdict)

    killed = verdicts.count("killed") + verdicts.count("waived")
    others = len(verdicts) - killed
    print(f"mutants: {killed} passed, {others} failed ({time.monotonic() - start:.0f}s)")
    sys.exit(0 if others == 0 else 1)


if __name__ == "__main__":
    main()
