#!/usr/bin/env python3
# Mutant run

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TREE = ["Makefile", "rtl", "dv", "lint", "scripts", "sw", "syn"]
MAX_WAIVERS = 2
STATUS = re.compile(r"^(PASS|FAIL|KNOWN|ERROR|CRASH)\s+(\S+): (.*)$", re.MULTILINE)
SUMMARY = re.compile(r"^\s*(\d+) passed, (\d+) failed\s*$", re.MULTILINE)
print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(f"mutants: {text}", flush=True)


def read_tsv(path):
    lines = [l for l in path.read_text().splitlines() if l.strip() and not l.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    for name in TREE:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, destination / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, destination / name)


def locate(lines, row):
    # The line at the table's number, or else the one line of the file that still matches
    number = int(row["line"]) - 1
    if 0 <= number < len(lines) and lines[number].strip() == row["old"]:
        return number
    matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def apply(tree, row):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = locate(lines, row)
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return number + 1


def run_test(tree, test, timeout, log):
    # Run one named test through the Makefile, so that it builds at the size the suite uses
    runner = f"{sys.executable} {tree / 'scripts/mutants_run.py'} --runner"
    cmd = ["make", "--no-print-directory", "test", f"ONLY={test}", "BUILD_DIR=build", "JOBS=1",
           f"TEST_TIMEOUT={timeout}", f"PYTHON={runner}"]
    start = time.monotonic()
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=tree, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            proc.wait(timeout=2 * timeout + 60)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
    return time.monotonic() - start


def judge(tree, test, log):
    # Return (outcome, detail), where outcome is pass, fail or not judged
    text = pathlib.Path(log).read_text(errors="replace")
    found = [m for m in STATUS.finditer(text) if m.group(2) == test]
    if len(found) != 1:
        return "not judged", "no result line for the test"
    status, detail = found[0].group(1), found[0].group(3)
    if status == "PASS":
        return "pass", detail
    if status in ("ERROR", "CRASH"):
        return "not judged", detail
    if "build failed" in detail:
        return "not judged", "build failed"
    if "wall-clock timeout" in detail:
        return "not judged", "wall-clock time-out"

    # A failed run counts only with a failing check or the watchdog in the simulation log
    sim_log = tree / "build/test/logs" / (test.replace("/", "__") + ".log")
    sim = sim_log.read_text(errors="replace") if sim_log.is_file() else ""
    if re.search(r"watchdog", sim, re.IGNORECASE) and re.search(r"%(Fatal|Error)", sim):
        return "fail", "watchdog"
    counts = SUMMARY.findall(sim)
    if counts and int(counts[-1][1]) > 0:
        return "fail", f"{counts[-1][1]} checks failed"
    if re.search(r"^(\[\d+\] )?%(Error|Fatal)", sim, re.MULTILINE):
        line = re.search(r"^(\[\d+\] )?%(Error|Fatal).*$", sim, re.MULTILINE).group(0)
        return "fail", line.strip()[:120]
    if counts and int(counts[-1][0]) == 0:
        return "fail", "no check ran"
    return "not judged", detail


def check_tools(build):
    # Compile through ccache with the cache inside the build folder
    if shutil.which("ccache") is None:
        say("ccache not found (it is installed by .ci/run)")
        return False
    os.environ["OBJCACHE"] = "ccache"
    os.environ["CCACHE_DIR"] = str(build / "ccache")
    os.environ["CCACHE_BASEDIR"] = str(build)
    os.environ["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
    os.environ["CCACHE_MAXSIZE"] = "5G"
    subprocess.run(["ccache", "--zero-stats"], capture_output=True, check=True)
    return True


def runner(argv):
    # Run the test runner with one .cpp file per Verilator output file instead of one
    # concatenated file, so that ccache rebuilds only the files that a mutant changes.
    # Lint warnings are not fatal here, because a mutant that leaves a signal unused is
    # still a design that builds.
    script = pathlib.Path(argv[0]).resolve()
    sys.path.insert(0, str(script.parent))
    import run_tests

    build_sim = run_tests.build_sim

    def split_build(*args):
        mdir, cmd = build_sim(*args)
        return mdir, cmd[:1] + ["--output-groups", "0", "-Wno-fatal"] + cmd[1:]

    # Compile every mutant bench at -O0, the top-level one too, because the build is most of
    # the cost of a mutant. Keep the separate files, which the one-file build of a unit bench
    # would merge.
    def split_flags(test):
        return ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

    run_tests.build_sim = split_build
    run_tests.opt_flags = split_flags
    sys.argv = [str(script)] + argv[1:]
    return run_tests.main()


def main():
    if sys.argv[1:2] == ["--runner"]:
        return runner(sys.argv[2:])
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=pathlib.Path, required=True)
    parser.add_argument("--table", type=pathlib.Path, required=True)
    parser.add_argument("--waivers", type=pathlib.Path, required=True)
    parser.add_argument("--timeout", type=int, default=600, help="seconds for a baseline build or run")
    parser.add_argument("--only", action="append", help="run only these mutant ids")
    parser.add_argument("--test", help="run the rows against this test instead of their own")
    parser.add_argument("--keep", action="store_true", help="keep each mutant's tree")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()
    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    started = time.monotonic()

    rows = read_tsv(ROOT / args.table)
    waivers = {w["id"]: w["reason"] for w in read_tsv(ROOT / args.waivers)}
    if len(waivers) > MAX_WAIVERS:
        say(f"{len(waivers)} waivers in {args.waivers}, at most {MAX_WAIVERS} are allowed")
        return 1
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    if args.test:
        for row in rows:
            row["test"] = args.test
    if not rows:
        say("no rows to run")
        return 1
    if not check_tools(build):
        return 1
    results = {}

    # Find each row's line before anything is built
    for row in rows:
        lines = (ROOT / row["file"]).read_text().splitlines() if (ROOT / row["file"]).is_file() else []
        if locate(lines, row) is None:
            results[row["id"]] = ("not judged", "line gone")
            say(f"{row['id']} line gone in {row['file']}")
    rows_left = [r for r in rows if r["id"] not in results]
    tests = sorted({r["test"] for r in rows_left})

    # Run each named test on the unmutated tree first
    def baseline(index, test):
        tree = build / f"B{index:02d}"
        copy_tree(tree)
        say(f"baseline {test}")
        seconds = run_test(tree, test, args.timeout, build / f"B{index:02d}.log")
        outcome, detail = judge(tree, test, build / f"B{index:02d}.log")
        say(f"baseline {test} {outcome} in {seconds:.0f} s ({detail})")
        if outcome == "pass" and not args.keep:
            shutil.rmtree(tree)
        return test, (outcome, seconds)

    base = {}

    # Run the mutants side by side, each in its own copy of the tree
    def mutant(row):
        outcome, seconds = base[row["test"]]
        if outcome != "pass":
            return row["id"], ("not judged", f"{row['test']} does not pass unmutated")
        tree = build / row["id"]
        copy_tree(tree)
        line = apply(tree, row)
        say(f"{row['id']} {row['file']}:{line} against {row['test']}")

        # Allow three times the baseline, so that only a hang without a watchdog runs out
        timeout = max(300, int(3 * seconds))
        seconds = run_test(tree, row["test"], timeout, build / f"{row['id']}.log")
        outcome, detail = judge(tree, row["test"], build / f"{row['id']}.log")
        result = {"fail": "killed", "pass": "survived"}.get(outcome, outcome)
        say(f"{row['id']} {result} in {seconds:.0f} s ({detail})")
        if not args.keep:
            shutil.rmtree(tree)
        return row["id"], (result, detail)

    # Queue a test's mutants as soon as its baseline ends, so that no job waits for the
    # slowest baseline. Start the top-level baselines first, because they build longest.
    def baseline_then_mutants(index, test):
        test, outcome = baseline(index, test)
        base[test] = outcome
        return [pool.submit(mutant, r) for r in rows_left if r["test"] == test]

    order = sorted(tests, key=lambda t: (not t.startswith("top/"),
                                         -sum(r["test"] == t for r in rows_left), t))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        queued = [pool.submit(baseline_then_mutants, index, test)
                  for index, test in enumerate(order, start=1)]
        for job in queued:
            for mutant_job in job.result():
                results.update([mutant_job.result()])

    # Report every row, then the waivers that apply
    report = build / "results.tsv"
    with report.open("w") as out:
        out.write("id\tfile\ttest\tresult\tdetail\n")
        for row in rows:
            result, detail = results[row["id"]]
            out.write(f"{row['id']}\t{row['file']}\t{row['test']}\t{result}\t{detail}\n")
    killed = [r["id"] for r in rows if results[r["id"]][0] == "killed"]
    open_rows = [r["id"] for r in rows if results[r["id"]][0] != "killed"]
    waived = [i for i in open_rows if i in waivers]
    failing = [i for i in open_rows if i not in waivers]
    for ident in open_rows:
        result, detail = results[ident]
        note = f", waived: {waivers[ident]}" if ident in waivers else ""
        say(f"{ident} {result} ({detail}){note}")

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    stats = subprocess.run(["ccache", "--print-stats"], capture_output=True, text=True).stdout
    hits = dict(line.split("\t", 1) for line in stats.splitlines() if "\t" in line)
    say(f"ccache {hits.get('direct_cache_hit', '0').strip()} direct and "
        f"{hits.get('preprocessed_cache_hit', '0').strip()} preprocessed hits, "
        f"{hits.get('cache_miss', '0').strip()} misses")
    say(f"{len(rows)} rows: {len(killed)} killed, {len(waived)} waived, {len(failing)} open, "
        f"{time.monotonic() - started:.0f} s wall, {usage.ru_utime + usage.ru_stime:.0f} s CPU, "
        f"results in {report}")
    if failing:
        say("FAILED: " + ", ".join(f"{i} {results[i][0]}" for i in failing))
        return 1
    say("passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
