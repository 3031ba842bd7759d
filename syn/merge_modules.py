#!/usr/bin/env python3
"""Merge the modules of an elaborated RTLIL design that have the same body."""

import hashlib
import re
import sys


def read_design(path):
    # Lines outside modules, and per module its attribute lines and body
    items = []
    modules = {}
    attributes = []
    name = None
    with open(path) as rtlil:
        for line in rtlil:
            if name is None:
                if line.startswith("attribute "):
                    attributes.append(line)
                elif line.startswith("module "):
                    name = line.split()[1]
                    modules[name] = (attributes, [])
                    items.append(name)
                    attributes = []
                else:
                    items.extend(attributes)
                    items.append(line)
                    attributes = []
            elif line == "end\n":
                name = None
            else:
                modules[name][1].append(line)
    return items, modules


def main():
    source, target = sys.argv[1:3]
    items, modules = read_design(source)
    cell = re.compile(r"^(\s*cell )(\S+)( .*)$", re.S)
    digests = {}

    # Two bodies match when they are equal up to the numbering of internal
    # names and the digests of the modules they instantiate.
    def digest(name):
        if name in digests:
            return digests[name]
        numbers = {}

        def renumber(match):
            return "$n" + str(numbers.setdefault(match.group(0), len(numbers)))

        attributes, body = modules[name]
        hasher = hashlib.sha1(name.split("$", 1)[0].encode())
        for line in attributes + body:
            match = cell.match(line)
            if match and match.group(2) in modules:
                line = match.group(1) + "<" + digest(match.group(2)) + ">" + match.group(3)
            hasher.update(re.sub(r"\$\S*\d\S*", renumber, line).encode())
        digests[name] = hasher.hexdigest()
        return digests[name]

    first = {}
    keep = {}
    for name in modules:
        keep[name] = first.setdefault(digest(name), name)

    with open(target, "w") as out:
        for item in items:
            if item not in modules:
                out.write(item)
            elif keep[item] == item:
                attributes, body = modules[item]
                out.writelines(attributes)
                out.write(f"module {item}\n")
                for line in body:
                    match = cell.match(line)
                    if match and match.group(2) in modules:
                        line = match.group(1) + keep[match.group(2)] + match.group(3)
                    out.write(line)
                out.write("end\n")

    merged = sum(1 for name in modules if keep[name] != name)
    print(f"merge_modules: {len(modules)} modules, {merged} merged into an identical one")


if __name__ == "__main__":
    main()
