#!/usr/bin/env python3
"""Draw mutant lines for one unit and append them to the mutant table."""

import argparse
import hashlib
import random
import re
import subprocess
import tempfile
from pathlib import Path

TABLE = Path("dv/mutants.tsv")
HEADER = ("# Deliberate test bugs. Each row is applied to a copy of the tree, never to the product,\n"
          "# and its test must fail on that copy.\n"
          "id\tunit\tkind\tfile\tline\told\tnew\ttest\n")

# Fixed operator list: (pattern, replacement)
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~(?=[\w(])", ""),
    (r"!(?=[\w(])", ""),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r"(?<![<>])<<(?![<=])", ">>"),
    (r"(?<![<>])>>(?![>=])", "<<"),
    (r"'1\b", "'0"),
    (r"'0\b", "'1"),
]

CONTROL = re.compile(
    r"valid|ready|state|pending|stale|pin|done|free|alloc|head|tail|ptr|count|"
    r"disp|wait|resolved|full|empty|last|push|pop|fire|grant|pick|busy|credit|"
    r"phase|\bif\b|case")
SKIP = re.compile(
    r"^\s*(//|localparam|parameter|input|output|logic|typedef|import|module|"
    r"endmodule|end\b|begin\b|`|assert|assume|cover|\)|\(|krl_|\.[a-z_]+\s*\(|for\s*\()"
    r"|:\s*g(en)?_|\$error|\$fatal")


# Lines that only load or tie a constant (reset values, fixed AXI fields)
CONSTANT = re.compile(r"^\s*(assign\s+)?[\w.\[\]]+\s*<?=\s*(\{[^}]*\}|'[01]|\d*'[bdh]\w+|\w+)\s*;")


def candidates(path):
    lines = path.read_text().splitlines()
    out = []
    in_assertions = False
    for number, text in enumerate(lines, start=1):
        if "`ifndef SYNTHESIS" in text:
            in_assertions = True
        if in_assertions:
            if "`endif" in text:
                in_assertions = False
            continue
        if (SKIP.search(text) or CONSTANT.search(text) or "assert property" in text
                or "rst_ni" in text):
            continue
        code = text.split("//")[0]
        if any(re.search(pattern, code) for pattern, _ in OPERATORS):
            kind = "control" if CONTROL.search(code) else "data"
            out.append((str(path), number, kind, text))
    return out


def shuf(items, seed):
    """Order items with shuf, seeded by a fixed byte stream."""
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        block = hashlib.sha256(seed.encode()).digest()
        stream = bytearray()
        while len(stream) < 1 << 16:
            block = hashlib.sha256(block).digest()
            stream += block
        source.write(stream)
    keys = [f"{path}:{number}" for path, number, _, _ in items]
    result = subprocess.run(
        ["shuf", f"--random-source={source.name}"],
        input="\n".join(keys) + "\n", capture_output=True, text=True, check=True)
    Path(source.name).unlink()
    order = {key: index for index, key in enumerate(result.stdout.split())}
    return sorted(items, key=lambda item: order[f"{item[0]}:{item[1]}"])


def mutate(text, rng):
    code, sep, comment = text.partition("//")
    choices = [(p, r) for p, r in OPERATORS if re.search(p, code)]
    pattern, replacement = rng.choice(choices)
    new_code = re.sub(pattern, replacement, code, count=1)
    return new_code + sep + comment


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--control", type=int, default=2)
    parser.add_argument("--data", type=int, default=2)
    parser.add_argument("--seed", default="krl")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    if not TABLE.exists():
        TABLE.write_text(HEADER)
    rows = [r for r in TABLE.read_text().splitlines()[1:] if r and not r.startswith(("#", "id\t"))]
    taken = {(row.split("\t")[3], row.split("\t")[4]) for row in rows}
    # Ids are never reused, so a row that left the table keeps its number
    next_id = max((int(row.split("\t")[0][1:]) for row in rows), default=0) + 1

    pool = []
    for name in args.files:
        pool += candidates(Path(name))
    pool = [c for c in pool if (c[0], str(c[1])) not in taken]
    drawn = shuf(pool, f"{args.seed}:{args.unit}")
    rng = random.Random(f"{args.seed}:{args.unit}")
    wanted = {"control": args.control, "data": args.data}
    with TABLE.open("a") as table:
        for path, number, kind, text in drawn:
            if wanted[kind] == 0:
                continue
            wanted[kind] -= 1
            new = mutate(text, rng)
            table.write(f"M{next_id:02d}\t{args.unit}\t{kind}\t{path}\t{number}\t"
                        f"{text.strip()}\t{new.strip()}\t{args.test}\n")
            next_id += 1
    if any(wanted.values()):
        raise SystemExit(f"{args.unit}: not enough candidate lines {wanted}")


if __name__ == "__main__":
    main()
