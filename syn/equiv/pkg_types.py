#!/usr/bin/env python3
"""Struct types of one dn_pkg copied into another"""

import re
import sys


def typedef_span(text, name):
    end = re.search(rf"}}\s*{name}\s*;", text)
    if not end:
        raise SystemExit(f"equiv: no typedef {name}")
    start = text.rfind("typedef", 0, end.start())
    return start, end.end()


def main():
    if len(sys.argv) < 4:
        raise SystemExit("usage: pkg_types.py TARGET_PKG SOURCE_PKG TYPE...")
    target_path, source_path, names = sys.argv[1], sys.argv[2], sys.argv[3:]
    target = open(target_path).read()
    source = open(source_path).read()

    # Replace each struct type with the source's
    for name in names:
        start, end = typedef_span(target, name)
        source_start, source_end = typedef_span(source, name)
        target = target[:start] + source[source_start:source_end] + target[end:]
        print(f"equiv: gold type {name} taken from the gate package")

    # Add the widths that the source declares and the target lacks, ahead of the first typedef
    declared = set(re.findall(r"localparam\s+int\s+(\w+)", target))
    missing = [line for line in source.splitlines()
               if (match := re.match(r"\s*localparam\s+int\s+(\w+)\s*=", line)) and match.group(1) not in declared]
    if missing:
        first = target.index("typedef")
        target = target[:first] + "\n".join(line.strip() for line in missing) + "\n  " + target[first:]
        print(f"equiv: gold package gets {len(missing)} widths of the gate package")
    open(target_path, "w").write(target)


if __name__ == "__main__":
    main()
