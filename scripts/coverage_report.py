#!/usr/bin/env python3
# Coverage report

import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TARGET = 90.0
RECORD = re.compile(r"^C '(.*)' (\d+)$")
EXCLUSION = re.compile(r"^(rtl/\S+\.sv):(\d+)(?:-(\d+))?(?::([a-z_,]+))? +(\S.*)$")
COVERGROUP = re.compile(r"^\s*\* - ``(cg_\w+)``", re.MULTILINE)
DECISION_ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}


def say(text):
    print(text, flush=True)


def fields(key):
    # Keys are runs of \x01 name \x02 value
    out = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        out[name] = value
    return out


def read_points(path, errors):
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = RECORD.match(line)
        if not match:
            errors.append(f"{path.name}:{number}: unparsed line: {line[:80]!r}")
            continue
        points.append((fields(match.group(1)), int(match.group(2))))
    return points


def read_exclusions(path, errors):
    exclusions = []
    if not path.is_file():
        errors.append(f"exclusions file {path.relative_to(ROOT)} not found")
        return exclusions
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        match = EXCLUSION.match(line.strip())
        if not match:
            errors.append(f"{path.name}:{number}: expected 'rtl/FILE.sv:LINE[-LINE][:ARMS] reason': {line!r}")
            continue
        first = int(match.group(2))
        last = int(match.group(3) or first)
        arms = set(match.group(4).split(",")) if match.group(4) else None
        if arms and not arms <= DECISION_ARMS | {"block"}:
            errors.append(f"{path.name}:{number}: unknown arm in {match.group(4)!r}")
        exclusions.append({"file": match.group(1), "first": first, "last": last, "arms": arms,
                           "reason": match.group(5), "used": 0, "where": f"{path.name}:{number}"})
    return exclusions


def unit_of(source, units):
    stem = pathlib.Path(source).stem
    match = [u for u in units if stem.startswith(f"dn_{u}")]
    return max(match, key=len) if match else "shared"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", type=pathlib.Path, required=True,
                        help="file naming the data file of every test of the run")
    parser.add_argument("--merged", type=pathlib.Path, required=True)
    parser.add_argument("--exclusions", type=pathlib.Path, default=ROOT / "dv/coverage_exclusions.txt")
    parser.add_argument("--units", required=True, help="unit names, each the dn_<unit> file group")
    parser.add_argument("--testplan", type=pathlib.Path, default=ROOT / "doc/testplan.rst")
    args = parser.parse_args()
    errors = []

    # Check every data file of the run
    if not args.list.is_file():
        say(f"coverage: FAIL, no list of data files at {args.list}")
        return 1
    files = []
    for entry in args.list.read_text().splitlines():
        path = pathlib.Path(entry)
        if entry.startswith("missing "):
            errors.append(f"test {entry[8:]} has no bench")
        elif not path.is_file() or path.stat().st_size == 0:
            errors.append(f"data file {path} missing or empty")
        else:
            files.append(path)
    if not files:
        errors.append("no data file to merge")
        for error in errors:
            say(f"coverage: {error}")
        say("coverage: FAIL")
        return 1
    say(f"coverage: merging {len(files)} data files into {args.merged}")

    # Merge with verilator_coverage
    args.merged.parent.mkdir(parents=True, exist_ok=True)
    args.merged.unlink(missing_ok=True)
    merge = subprocess.run(["verilator_coverage", "--write", str(args.merged)] + [str(f) for f in files],
                           capture_output=True, text=True)
    if merge.returncode != 0 or not args.merged.is_file():
        say(merge.stdout + merge.stderr)
        say(f"coverage: FAIL, verilator_coverage exited {merge.returncode}")
        return 1
    points = read_points(args.merged, errors)

    # Fold the points of every build and instance onto their source location
    units = args.units.split()
    code = collections.defaultdict(int)
    cover = collections.defaultdict(int)
    for record, count in points:
        kind = record.get("t", "")
        if kind == "covergroup":
            cover[record.get("h", "?")] += count
            continue
        source = record.get("f", "")
        if not source.startswith("rtl/"):
            continue
        if kind not in ("line", "branch"):
            errors.append(f"point of unexpected type {kind!r} in {source}")
            continue
        # Decision arms count as branches, plain blocks as lines
        group = "branch" if kind == "branch" or record.get("o") in DECISION_ARMS else "line"
        key = (source, int(record.get("l", 0)), record.get("n", ""), record.get("o", ""), group)
        code[key] += count
    if not code:
        errors.append("no point of rtl/ in the merged data")

    # Apply the exclusions
    exclusions = read_exclusions(args.exclusions, errors)
    totals = collections.defaultdict(lambda: [0, 0])
    missed = []
    excluded = 0
    for (source, line, column, arm, group), count in sorted(code.items()):
        rule = next((e for e in exclusions
                     if e["file"] == source and e["first"] <= line <= e["last"]
                     and (e["arms"] is None or arm in e["arms"])), None)
        if rule is not None:
            rule["used"] += 1
            excluded += 1
            # An exclusion names points that no test can hit, so a hit means it is stale
            if count > 0:
                errors.append(f"{rule['where']}: excluded point {source}:{line} {arm} has {count} hits")
            continue
        unit = unit_of(source, units)
        for name in (("total", group), (unit, group)):
            totals[name][1] += 1
            totals[name][0] += count > 0
        if count == 0:
            missed.append(f"{source}:{line}:{column} {group} {arm}")
    for rule in exclusions:
        if not rule["used"]:
            errors.append(f"{rule['where']}: exclusion {rule['file']}:{rule['first']} matches no point")

    # Report per unit, then the total
    say(f"coverage: {excluded} points excluded by {len(exclusions)} lines of {args.exclusions.name}")
    say(f"coverage: {'unit':10} {'lines':>22} {'branches':>22}")
    for unit in sorted({u for u, _ in totals if u != "total"}) + ["total"]:
        cells = []
        for group in ("line", "branch"):
            hit, total = totals[(unit, group)]
            cells.append(f"{hit:6}/{total:<6} {percent(hit, total):6.1f}%")
        say(f"coverage: {unit:10} {cells[0]:>22} {cells[1]:>22}")
    unhit_report = args.merged.with_suffix(".unhit")
    unhit_report.write_text("".join(m + "\n" for m in missed))
    say(f"coverage: {len(missed)} points of rtl/ not hit, listed in {unhit_report}")

    # Check the cover points of the test plan, each of its covergroups present with every bin hit
    if not cover:
        errors.append("no cover point data (no top-level test in the run)")
    planned = COVERGROUP.findall(args.testplan.read_text()) if args.testplan.is_file() else []
    if not planned:
        errors.append(f"no covergroup found in the table of {args.testplan}")
    for group in planned:
        if not any(re.search(rf"\b{group}\b", name) for name in cover):
            errors.append(f"covergroup {group} of {args.testplan.name} has no bin in the data")
    unhit = sorted(name for name, count in cover.items() if count == 0)
    say(f"coverage: {len(cover) - len(unhit)} of {len(cover)} cover bins hit")
    for name in unhit:
        say(f"coverage: cover bin not hit: {name}")

    # Judge the total and every unit against the target
    for unit in units:
        if not totals[(unit, "line")][1]:
            errors.append(f"unit {unit} has no line point in the data")
    for unit in sorted({u for u, _ in totals}):
        for group, label in (("line", "lines"), ("branch", "branches")):
            hit, total = totals[(unit, group)]
            if total and percent(hit, total) < TARGET:
                errors.append(f"{unit} {label} {percent(hit, total):.1f}% below the {TARGET:.0f}% target")
    if unhit:
        errors.append(f"{len(unhit)} cover bins not hit")
    for error in errors:
        say(f"coverage: {error}")
    say("coverage: FAIL" if errors else "coverage: passed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
