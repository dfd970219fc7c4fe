#!/usr/bin/env python3
# Mutant run

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
SKIPPED = {".git", "build"}


def read_table(path):
    lines = [l for l in path.read_text().splitlines() if l and not l.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    for source in ROOT.iterdir():
        if source.name in SKIPPED:
            continue
        if source.is_dir():
            shutil.copytree(source, destination / source.name)
        else:
            shutil.copy2(source, destination / source.name)


def apply(tree, row):
    # Find the line where the table puts it, or else the one line that still matches
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if not (0 <= number < len(lines) and lines[number].strip() == row["old"]):
        matches = [i for i, l in enumerate(lines) if l.strip() == row["old"]]
        if len(matches) != 1:
            return False
        number = matches[0]
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_test(tree, target, timeout, log):
    with open(log, "w") as out:
        proc = subprocess.Popen(["make", "--no-print-directory", target, "BUILD_DIR=build/work", "JOBS=1"],
                                cwd=tree, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return "timeout"
    text = pathlib.Path(log).read_text(errors="replace")

    # Only a failing check or the bench watchdog counts as a failure
    if re.search(r"^(ERROR|CRASH) ", text, re.MULTILINE):
        return "error"
    if re.search(r"^(FAIL|KNOWN) ", text, re.MULTILINE):
        return "fail"
    return "pass" if proc.returncode == 0 else "error"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=pathlib.Path, required=True)
    parser.add_argument("--table", type=pathlib.Path, required=True)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", action="append", help="run only these mutant ids")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()
    build = args.build.resolve()
    rows = read_table(ROOT / args.table)
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    if not rows:
        print("mutants: no rows to run")
        return 1

    # Check that each named test passes on the unmutated tree first
    def judge_baseline(target):
        tree = build / f"baseline_{target}"
        copy_tree(tree)
        print(f"mutants: baseline {target}", flush=True)
        outcome = run_test(tree, target, args.timeout, build / f"baseline_{target}.log")
        print(f"mutants: baseline {target} {outcome}", flush=True)
        return target, outcome

    targets = sorted({r["test"] for r in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baseline = dict(pool.map(judge_baseline, targets))

    # Run the mutants side by side, each in its own copy of the tree
    def judge_row(row):
        if baseline[row["test"]] != "pass":
            result = "baseline fails"
        else:
            tree = build / row["id"]
            copy_tree(tree)
            if not apply(tree, row):
                result = "line gone"
            else:
                print(f"mutants: {row['id']} {row['file']}:{row['line']} with {row['test']}", flush=True)
                outcome = run_test(tree, row["test"], args.timeout, build / f"{row['id']}.log")
                result = {"fail": "killed", "pass": "survived"}.get(outcome, outcome)
                shutil.rmtree(tree)
        print(f"mutants: {row['id']} {result}", flush=True)
        return row, result

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(judge_row, rows))

    killed = sum(1 for _, r in results if r == "killed")
    survived = [row["id"] for row, r in results if r == "survived"]
    other = [f"{row['id']} ({r})" for row, r in results if r not in ("killed", "survived")]
    print(f"mutants: {killed} killed, {len(survived)} survived" + (": " + ", ".join(survived) if survived else ""))
    if other:
        print("mutants: not judged: " + ", ".join(other))
    return 0 if not survived and not other else 1


if __name__ == "__main__":
    sys.exit(main())
