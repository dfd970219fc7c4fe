#!/usr/bin/env python3
"""Unit list check of the ASAP7 flow"""

import argparse
import re
import sys
from pathlib import Path

IDENTIFIER = re.compile(r"[A-Za-z_]\w*")


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def skip_space(text, position):
    while position < len(text) and text[position].isspace():
        position += 1
    return position


def skip_parens(text, position):
    depth = 0
    while position < len(text):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return position + 1
        position += 1
    raise ValueError("unbalanced parentheses")


def module_body(text, name):
    match = re.search(rf"\bmodule\s+{name}\b(.*?)\bendmodule\b", text, flags=re.S)
    if not match:
        raise ValueError(f"no module {name}")
    return match.group(1)


def instances(body, types):
    """Yield (type, instance) for every instance of a type in types."""
    for match in IDENTIFIER.finditer(body):
        if match.group(0) not in types:
            continue
        if match.start() > 0 and (body[match.start() - 1].isalnum() or body[match.start() - 1] in "_$."):
            continue
        position = skip_space(body, match.end())
        if body.startswith("#", position):
            position = skip_space(body, position + 1)
            if not body.startswith("(", position):
                continue
            position = skip_space(body, skip_parens(body, position))
        name = IDENTIFIER.match(body, position)
        if not name:
            continue
        position = skip_space(body, name.end())
        if body.startswith("(", position):
            yield match.group(0), name.group(0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filelist", required=True, help="RTL file list, one path a line")
    parser.add_argument("--top", default="dn_top")
    parser.add_argument("--groups", default="", help="unit groups as in SYNTH_GROUPS")
    parser.add_argument("--label", default="synth")
    parser.add_argument("units", nargs="+", help="the flow's unit list (dn_<name>)")
    args = parser.parse_args()
    label = args.label

    # Read the modules and the top level
    root = Path(args.filelist).resolve().parent.parent
    modules = set()
    top_text = None
    for line in Path(args.filelist).read_text().split():
        text = strip_comments((root / line).read_text())
        modules.update(re.findall(r"\bmodule\s+([A-Za-z_]\w*)", text))
        if re.search(rf"\bmodule\s+{args.top}\b", text):
            top_text = text
    if top_text is None:
        print(f"{label}: FAIL: no module {args.top} in {args.filelist}")
        return 1

    # Compare the unit instances of the top level with the list
    failures = []
    found = {}
    for module, instance in instances(module_body(top_text, args.top), modules):
        if module in found:
            failures.append(f"{module} is instantiated twice ({found[module]}, {instance})")
        found[module] = instance
        if instance != "u_" + module.removeprefix("dn_"):
            failures.append(f"instance {instance} of {module} is not named u_{module.removeprefix('dn_')}")
    listed = set(args.units)
    for module in sorted(set(found) - listed):
        failures.append(f"{args.top} instance {found[module]} ({module}) is not in the unit list")
    for module in sorted(listed - set(found)):
        failures.append(f"unit {module} of the list is not instantiated in {args.top}")
    print(f"{label}: {len(found)} unit instances in {args.top}, {len(listed)} units in the list")

    # Check the groups against the list
    grouped = set()
    for group in args.groups.split():
        for name in group.split(","):
            if "dn_" + name not in listed:
                failures.append(f"group {group} names {name}, which is not a unit")
            grouped.add("dn_" + name)
    if args.groups.split():
        left_out = sorted(listed - grouped)
        if left_out:
            print(f"{label}: units in no group, not synthesized in this run: {' '.join(left_out)}")

    for failure in failures:
        print(f"{label}: FAIL: {failure}")
    if failures:
        return 1
    print(f"{label}: unit list matches {args.top}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
