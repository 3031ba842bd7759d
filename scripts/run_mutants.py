#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

TABLE = Path("dv/mutants.tsv")
COPY = ["rtl", "dv", "scripts", "lint", "syn"]
TIMEOUT = 1500
COLUMNS = ["total", "copy", "check", "test", "verilate", "compile", "hits", "misses"]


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


def profile(root, times):
    """Split the row's build time into Verilator and C++, and count its cache hits."""
    verilate = compile_ = 0.0
    for log in (root / "build").rglob("*.log"):
        text = log.read_text(errors="replace")
        for match in re.finditer(
                r"Walltime [0-9.]+ s \(elab=([0-9.]+), cvt=([0-9.]+), bld=([0-9.]+)\)", text):
            verilate += float(match[1]) + float(match[2])
            compile_ += float(match[3])
    hits = misses = 0
    stats = root / "ccache.stats"
    if stats.exists():
        for line in stats.read_text().splitlines():
            hits += line in ("direct_cache_hit", "preprocessed_cache_hit")
            misses += line == "cache_miss"
    times.update(verilate=verilate, compile=compile_, hits=hits, misses=misses)


def run(row, out, times):
    start = time.monotonic()
    root = out / row["id"]
    shutil.rmtree(root, ignore_errors=True)
    root.mkdir(parents=True)
    for name in COPY:
        shutil.copytree(name, root / name, ignore=shutil.ignore_patterns("build"))
    times["copy"] = time.monotonic() - start
    if not apply(row, root):
        return "line gone"

    # A mutant that does not build is no kill, so check that first. slang elaborates the whole
    # block in about a second, where a Verilator lint of Krump-LOD takes some twenty.
    if row["file"].startswith("rtl/krl_smp_"):
        block = ["-f", "rtl/krl_smp.f", "--top", "krl_smp_top"]
    else:
        block = ["-f", "rtl/krl.f", "--top", "krl_top"]
    check = subprocess.run(["slang", *block], cwd=root, capture_output=True, text=True)
    times["check"] = time.monotonic() - start - times["copy"]
    if check.returncode != 0:
        (root / "check.log").write_text(check.stdout + check.stderr)
        return "build error"

    # A test may carry knobs of its run script, e.g. "unit:desc_cache CYCLES=8000"
    test, *knobs = row["test"].split()
    kind, name = test.split(":")
    env = dict(os.environ, **dict(knob.split("=", 1) for knob in knobs))
    env["CCACHE_STATSLOG"] = str(root / "ccache.stats")
    if kind == "unit":
        command = [f"dv/unit/{name}/run.sh", f"build/unit/{name}"]
    elif kind == "smp":
        command = ["dv/smp_tb/run_tests.sh", "build/smp_tb", name]
    else:
        command = ["dv/run_tests.sh", "build/tb", name]
    test_start = time.monotonic()
    result = None
    try:
        result = subprocess.run(command, cwd=root, env=env, capture_output=True, text=True,
                                timeout=TIMEOUT)
        (root / "test.log").write_text(result.stdout + result.stderr)
    except subprocess.TimeoutExpired:
        pass
    times["test"] = time.monotonic() - test_start
    times["total"] = time.monotonic() - start
    profile(root, times)

    # Only the logs are kept, because 60 copies with their builds would fill the disk.
    for folder in COPY + ["build"]:
        shutil.rmtree(root / folder, ignore_errors=True)

    # A test stopped by the wall clock, here or by its own script, has not caught the mutant.
    # The scripts say "timed out after" and the seconds, which no testbench message does.
    if result is None or re.search(r"timed out after [0-9]+ ?s", result.stdout):
        return "timeout"
    if result.returncode != 0:
        if "FAIL build" in result.stdout:
            return "build error"
        return "killed"
    return "survived"


def build_of(row):
    """The bench that a row's test builds: its unit, or its top-level testbench, and the knobs
    other than those that only pick seeds or run length."""
    test, *knobs = row["test"].split()
    kind = test if test.startswith("unit:") else test.split(":")[0]
    return " ".join([kind, *(k for k in knobs if not k.startswith(("SEED", "CYCLES")))])


class Rows:
    """Hands out rows so that each bench's first row builds alone before the others of that bench.

    The copies of one bench differ in one file, so the later ones find every other object of the
    build in the compiler cache. The first rows of every bench come first, those of top-level
    tests last, because their builds are the largest and make test builds them meanwhile. make
    test takes the units in name order, so the mutants take them the other way round, and
    neither compiles the same unit's objects at the same time as the other. The later rows go
    longest first, as long as their bench's first row took, so that no long row starts last.
    """

    def __init__(self, rows):
        def order(row):
            unit = row["test"].split()[0].removeprefix("unit:")
            return (not row["test"].startswith("unit:"), [-ord(c) for c in unit])

        leaders = {}
        for row in rows:
            leaders.setdefault(build_of(row), row)
        self.leaders = sorted(leaders.values(), key=order)
        self.followers = [row for row in rows if row not in self.leaders]
        self.seconds = {}
        self.lock = threading.Condition()

    def take(self):
        with self.lock:
            while self.leaders or self.followers:
                if self.leaders:
                    return self.leaders.pop(0)
                ready = [row for row in self.followers if build_of(row) in self.seconds]
                if ready:
                    row = max(ready, key=lambda r: self.seconds[build_of(r)])
                    self.followers.remove(row)
                    return row
                self.lock.wait()
            return None

    def done(self, row, seconds):
        with self.lock:
            self.seconds.setdefault(build_of(row), seconds)
            self.lock.notify_all()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    # A geometry bench's copy takes about 5 GB to build, and make ci builds the tests beside
    # the mutants, so we run one copy per 10 GB of memory at most
    memory_gb = os.sysconf("SC_PAGE_SIZE") * os.sysconf("SC_PHYS_PAGES") // 2**30
    default_jobs = max(1, min(os.cpu_count() // 2, memory_gb // 10))
    parser.add_argument("--jobs", type=int, default=default_jobs)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_intermixed_args()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    os.environ.setdefault("BUILD_JOBS", "2")
    start = time.monotonic()

    rows = [r for r in load() if not args.ids or r["id"] in args.ids]
    missing = sorted(set(args.ids) - {r["id"] for r in rows})
    waived = {}
    waiver_file = Path("dv/mutants_waived.tsv")
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines()[1:]:
            ident, reason = line.split("\t", 1)
            waived[ident] = reason

    queue = Rows(rows)
    results = {}
    printing = threading.Lock()

    def worker():
        while (row := queue.take()) is not None:
            times = {}
            try:
                verdict = run(row, out, times)
            except Exception as error:  # a row that breaks the runner fails, the rest go on
                verdict = f"runner error: {error}"
            finally:
                queue.done(row, times.get("total", 0))
            note = ""
            if verdict == "survived" and row["id"] in waived:
                verdict = "waived"
                note = waived[row["id"]]
            with printing:
                results[row["id"]] = (row, verdict, times)
                print(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}\t{note}", flush=True)
                figures = "\t".join(f"{times.get(c, 0):.0f}" for c in COLUMNS)
                timing.write(f"{row['id']}\t{row['test']}\t{verdict}\t{figures}\n")
                timing.flush()

    # Seconds of each row, and its compiler cache hits and misses, in the order the rows end
    timing = open(out / "times.tsv", "w")
    timing.write("id\ttest\tverdict\t" + "\t".join(COLUMNS) + "\n")
    threads = [threading.Thread(target=worker) for _ in range(args.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    timing.close()

    for ident in missing:
        print(f"{ident}\tnot in {TABLE}")
    verdicts = [verdict for _, verdict, _ in results.values()]
    killed = verdicts.count("killed") + verdicts.count("waived")
    others = len(rows) - killed + len(missing)
    print(f"mutants: {killed} passed, {others} failed ({time.monotonic() - start:.0f}s)")
    sys.exit(0 if others == 0 else 1)


if __name__ == "__main__":
    main()
