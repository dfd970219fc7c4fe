#!/usr/bin/env python3
# Test runner

import argparse
import fnmatch
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
SUMMARY = re.compile(r"^\s*(\d+) passed, (\d+) failed\s*$")
MAIN = re.compile(r"^\s*int\s+main\s*\(", re.MULTILINE)
print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


class Test:
    def __init__(self, name, kind, **fields):
        self.name = name
        self.kind = kind
        self.__dict__.update(fields)
        self.status = None
        self.detail = ""


def rel(path):
    return str(pathlib.Path(path).relative_to(ROOT))


def rtl_files():
    listed = (ROOT / "rtl/dn_rtl.f").read_text().split()
    present = [f for f in listed if (ROOT / f).is_file()]
    for f in listed:
        if f not in present:
            say(f"note: {f} is listed in rtl/dn_rtl.f but missing, left out of test builds")
    return present


def model_sources():
    files = sorted((ROOT / "dv/model").glob("*.c"))
    return [f for f in files if not MAIN.search(f.read_text(errors="replace"))]


def known_issues():
    path = ROOT / "dv/known_issues.txt"
    if not path.is_file():
        return {}
    issues = {}
    for line in path.read_text().splitlines():
        if line.strip() and not line.lstrip().startswith("#"):
            name, _, reason = line.strip().partition(" ")
            issues[name] = reason.strip()
    return issues


def sizes_of(args):
    sizes = [("full", args.full, True), ("layout", args.layout, True)]
    for entry in args.matrix or []:
        name, _, params = entry.partition("=")
        sizes.append((name, params, False))
    return sizes


def discover(args):
    tests = []

    # Unit tests
    units = args.unit if args.unit else []
    if args.all:
        units = sorted(p.name for p in (ROOT / "dv/unit").glob("*") if p.is_dir())
    for unit in units:
        benches = sorted((ROOT / "dv/unit" / unit).glob("tb_*.sv"))
        if not benches:
            tests.append(Test(f"{unit}/missing", "missing", path=f"dv/unit/{unit}/tb_*.sv"))
        for bench in benches:
            tests.append(Test(f"{unit}/{bench.stem}", "unit", bench=bench, top=bench.stem,
                              params=[], plusargs=[], csrc=sorted(bench.parent.glob("*.c"))))

    # Model self-tests
    if args.all or args.model:
        programs = sorted((ROOT / "dv/model").glob("test_*.c"))
        if not any(p.name == "test_arith.c" for p in programs):
            tests.append(Test("model/test_arith", "missing", path="dv/model/test_arith.c"))
        for program in programs:
            tests.append(Test(f"model/{program.stem}", "cprog", program=program))
        scripts = sorted((ROOT / "dv/tests").glob("check_*.py"))
        if not any(p.name == "check_double.py" for p in scripts):
            tests.append(Test("tests/check_double", "missing", path="dv/tests/check_double.py"))
        for script in scripts:
            tests.append(Test(f"tests/{script.stem}", "python", script=script))

    # Top-level tests at every size
    if args.all or args.top:
        bench = ROOT / "dv/tb/tb_top.sv"
        listing = ROOT / "dv/tb/tests.list"
        if not bench.is_file():
            tests.append(Test("top/missing", "missing", path="dv/tb/tb_top.sv"))
        elif not listing.is_file():
            tests.append(Test("top/missing", "missing", path="dv/tb/tests.list"))
        else:
            lines = [l.split("#")[0].split() for l in listing.read_text().splitlines()]
            lines = [l for l in lines if l]
            if not lines:
                tests.append(Test("top/missing", "missing", path="a test in dv/tb/tests.list"))
            known_sizes = {size for size, _, _ in sizes_of(args)}
            for words in lines:
                for word in words[1:]:
                    for size in word[1:].split(",") if word.startswith("@") else []:
                        if size not in known_sizes:
                            tests.append(Test(f"top/{words[0]}/{size}", "missing",
                                              path=f"a build size named {size}"))
            for size, params, default in sizes_of(args):
                for words in lines:
                    # A word such as @full or @full,layout limits the line to those sizes.
                    # Matrix sizes run only the lines that name them.
                    sizes = [w for w in words[1:] if w.startswith("@")]
                    named = ",".join(w[1:] for w in sizes).split(",") if sizes else []
                    if (sizes or not default) and size not in named:
                        continue
                    plusargs = [w for w in words[1:] if not w.startswith("@")]
                    prefix = "gate" if args.gate else "top"
                    tests.append(Test(f"{prefix}/{words[0]}/{size}", "top", bench=bench,
                                      top="tb_top", size=size, default=default, params=params.split(),
                                      plusargs=plusargs, csrc=sorted(bench.parent.glob("*.c"))))
    if args.only:
        tests = [t for t in tests if any(fnmatch.fnmatch(t.name, p) for p in args.only.split(","))]
        if not tests:
            tests.append(Test(f"no test matches {args.only}", "missing", path=args.only))
    return tests


def run(cmd, log, timeout, cwd=ROOT):
    # Return the exit code (or "timeout") and the CPU seconds of the command and its children
    with open(log, "w") as out:
        out.write("$ " + " ".join(shlex.quote(str(c)) for c in cmd) + "\n")
        out.flush()
        proc = subprocess.Popen([str(c) for c in cmd], cwd=cwd, stdout=out,
                                stderr=subprocess.STDOUT, start_new_session=True)
        deadline = time.monotonic() + timeout
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                proc.returncode = os.waitstatus_to_exitcode(status)
                return proc.returncode, usage.ru_utime + usage.ru_stime
            if time.monotonic() > deadline:
                os.killpg(proc.pid, signal.SIGKILL)
                _, _, usage = os.wait4(proc.pid, 0)
                proc.returncode = -signal.SIGKILL
                return "timeout", usage.ru_utime + usage.ru_stime
            time.sleep(0.2)


def judge(test, rc, log):
    lines = pathlib.Path(log).read_text(errors="replace").splitlines()
    counts = [SUMMARY.match(l) for l in lines]
    counts = [m for m in counts if m]
    if rc == "timeout":
        return "fail", "wall-clock timeout"
    if rc < 0:
        return "crash", f"killed by signal {-rc}"
    if not counts:
        return "fail", f"exit {rc}, no 'N passed, N failed' line"
    passed, failed = int(counts[-1].group(1)), int(counts[-1].group(2))
    if rc != 0 or failed != 0:
        return "fail", f"exit {rc}, {passed} passed, {failed} failed"
    if passed == 0:
        return "fail", "0 checks passed"
    return "pass", f"{passed} passed"


BIND = re.compile(r"^bind\s", re.MULTILINE)


def bench_sources(bench, gate=False):
    # Helpers of a unit folder sit beside its benches; the top-level folder is compiled whole
    if bench.parent == ROOT / "dv/tb":
        files = sorted(bench.parent.glob("*.sv"))
        # Leave out the monitors bound to RTL modules, which a netlist does not have
        if gate:
            files = [f for f in files if not BIND.search(f.read_text())]
    else:
        files = [f for f in sorted(bench.parent.glob("*.sv")) if not f.name.startswith("tb_")] + [bench]

    # Put packages first, then interfaces, with the bench last
    rank = lambda f: (f == bench, not f.name.endswith("_pkg.sv"), not f.name.endswith("_if.sv"), f.name)
    return sorted(files, key=rank)


def gate_sources(args):
    cells = sorted(args.cells.glob("asap7sc7p5t_*_RVT_*.v"))
    # Take the flops from dff.v and dv/gate, because Verilator does not take the UDP tables of
    # the SEQ models
    cells = [c for c in cells if "_SEQ_" not in c.name]
    cells += [args.cells / "dff.v", args.cells / "empty.v", ROOT / "dv/gate/asap7_flops.v"]
    missing = [str(c) for c in cells + [args.gate] if not c.is_file()]
    if missing or len(cells) < 6:
        raise RuntimeError(f"gate-level sources missing: {', '.join(missing) or args.cells}")
    netlist, copies = split_cells(args, cells)
    return ["rtl/dn_pkg.sv", str(copies), "syn/asap7_macros.sv", str(netlist)]


CELL_MODEL = re.compile(r"^module\s+(\w+)\b(.*?)^endmodule", re.MULTILINE | re.DOTALL)
INSTANCE = re.compile(r"^(\s+)(\w+)(?=\s+\S+\s*\()", re.MULTILINE)
NETLIST_MODULE = re.compile(r"^(?=module\s)", re.MULTILINE)


def split_cells(args, cells):
    # Give every netlist module its own copy of each cell model it uses. The inlining pass of
    # Verilator walks the instance list of a cell model once for every instance of it, and on
    # the release 1.0 netlist (55,616 instances of DFFHQx4) it had not finished after 30 minutes.
    folder = args.build / "netlist"
    netlist, copies = folder / "netlist.v", folder / "cells.v"
    sources = [args.gate] + cells
    if copies.is_file() and copies.stat().st_mtime > max(s.stat().st_mtime for s in sources):
        return netlist, copies
    folder.mkdir(parents=True, exist_ok=True)
    say(f"copy cell models for each module of {args.gate}")
    models = {}
    for cell in cells:
        for match in CELL_MODEL.finditer(cell.read_text()):
            models[match.group(1)] = match.group(2)

    # Rename the instances of each module and write the copies they need
    text, body = [], ["`timescale 1ns/10ps\n"]
    for index, module in enumerate(NETLIST_MODULE.split(args.gate.read_text())):
        used = set()

        def rename(match):
            if match.group(2) not in models:
                return match.group(0)
            used.add(match.group(2))
            return f"{match.group(1)}{match.group(2)}_m{index}"

        text.append(INSTANCE.sub(rename, module))
        body += [f"module {name}_m{index}{models[name]}endmodule\n" for name in sorted(used)]
    netlist.write_text("".join(text))
    copies.write_text("".join(body))
    return netlist, copies


# Unit benches whose run at -O0 takes longer than their build at -O1
LONG_UNIT_RUNS = {"dn_rx/tb_dn_rx_rate"}

# Largest loop count that Verilator unrolls in a unit bench build, and the unit folders left
# at the default, because their benches ran longer rolled than their builds gained
UNIT_UNROLL_COUNT = 4
UNROLLED_UNITS = {"dn_inv", "dn_rx"}


def opt_flags(test):
    # Compile the full and layout top-level benches, whose tests run for minutes, with
    # evaluation code at -O1 in file groups that share a precompiled header. Most unit benches
    # and the parameter-range sizes run for seconds, so they are compiled at -O0 as one file,
    # which needs no precompiled header and parses the runtime headers once.
    if (test.kind == "top" and test.default) or test.name in LONG_UNIT_RUNS:
        return ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
    return ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1", "VM_PARALLEL_BUILDS=0"]


def build_sim(test, args, rtl, models):
    if test.kind == "unit":
        key = f"{test.bench.parent.name}_{test.top}"
    elif args.gate:
        key = f"tb_top_gate_{test.size}"
    else:
        key = f"tb_top_{test.size}"
    if args.coverage:
        key += "_cov"
    mdir = args.build / "sim" / key
    mdir.mkdir(parents=True, exist_ok=True)
    # Give every bench the same C++ flags, so that ccache finds the runtime and model objects
    # of one bench by their command line in every other
    includes = f"-I{ROOT / 'dv/model'}"
    checkers = sorted((ROOT / "dv/checkers").glob("*.sv"))
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wall",
           "--x-initial", "unique", "--x-assign", "unique", "--timescale", "1ps/1ps",
           "-j", "1", "--Mdir", mdir, "--top-module", test.top, "-o", test.top,
           "-y", "rtl", f"-I{rel(test.bench.parent)}", "-CFLAGS", includes, "-LDFLAGS", "-lm"]
    for flag in opt_flags(test):
        cmd += ["-MAKEFLAGS", flag]
    if args.coverage:
        cmd += ["--coverage-line", "--coverage-user", "+define+DN_COVERAGE"]
    cmd += [f"-G{p}" for p in test.params]

    # Keep the loops of unit benches rolled. Their stimulus loops call functions that Verilator
    # inlines, so unrolling them made the C++ of dn_gram and dn_hin four to five times larger,
    # while their runs take seconds. Top-level benches unroll as before, because their runs are
    # long.
    if test.kind == "unit" and test.bench.parent.name not in UNROLLED_UNITS:
        cmd += ["--unroll-count", str(UNIT_UNROLL_COUNT)]
    if args.gate and test.kind == "top":
        # Build the bench around the netlist, with no RTL search path and no checkers. The
        # netlist has no parameters, so the bench's parameter list is not an error here, and
        # the cell models are not lint-clean, so warnings do not stop the build.
        cmd.remove("-Wall")
        cmd.remove("-y")
        cmd.remove("rtl")
        cmd += ["-Wno-fatal", "-Wno-PINNOTFOUND", "-Wno-SPECIFYIGN"]
        cmd += gate_sources(args) + [rel(f) for f in bench_sources(test.bench, gate=True)]

        # Stop after writing the C++, so that the 7 GB Verilator holds on the netlist is
        # freed before the compiler starts (see gate_make). Two output groups compile side by side.
        cmd[cmd.index("--binary")] = "--main"
        cmd[cmd.index("-j") + 1] = "2"
        cmd += ["--exe"]
    else:
        cmd += ["lint/verilator.vlt"] + [rel(p) for p in sorted((ROOT / "lint").glob("verilator_dv.vlt"))]
        cmd += rtl + [rel(c) for c in checkers] + [rel(f) for f in bench_sources(test.bench)]
    cmd += [rel(c) for c in models + test.csrc]
    return mdir, cmd


# Builds shared by several tests (the top-level bench at one size) run once
build_cache = {}
build_cache_lock = threading.Lock()
cpu_log = []


def account(kind, name, seconds, cpu):
    with print_lock:
        cpu_log.append((kind, name, seconds, cpu))


def build_key(test, args, rtl, models):
    if test.kind in ("unit", "top"):
        return str(build_sim(test, args, rtl, models)[0])
    if test.kind == "python":
        return "library"
    return None


def gate_make(test, mdir):
    return ["make", "-C", mdir, "-f", f"V{test.top}.mk", "-j", "2", test.top] + opt_flags(test)


def build_once(test, args, rtl, models):
    mdir, cmd = build_sim(test, args, rtl, models)
    with build_cache_lock:
        entry = build_cache.setdefault(str(mdir), {"lock": threading.Lock(), "rc": None})
    with entry["lock"]:
        if entry["rc"] is None:
            say(f"build {mdir.name}")
            start = time.monotonic()
            entry["rc"], cpu = run(cmd, mdir / "build.log", args.timeout)
            if entry["rc"] == 0 and args.gate:
                entry["rc"], compile_cpu = run(gate_make(test, mdir), mdir / "make.log", args.timeout)
                cpu += compile_cpu
            seconds = time.monotonic() - start
            account("build", mdir.name, seconds, cpu)
            say(f"built {mdir.name} in {seconds:.0f} s, {cpu:.0f} s CPU")
    return mdir, entry["rc"]


def coverage_file(test, mdir):
    return mdir / (test.name.replace("/", "__") + ".dat")


def c_compile(arguments):
    vltstd = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True,
                            text=True, check=True).stdout.strip() + "/include/vltstd"
    return ["cc", "-std=c11", "-O2", "-Wall", "-Wextra", f"-I{vltstd}", f"-I{ROOT / 'dv/model'}"] + arguments + ["-lm"]


def execute(test, args, rtl, models):
    logdir = args.build / "logs"
    logdir.mkdir(parents=True, exist_ok=True)
    (args.build / "model").mkdir(parents=True, exist_ok=True)
    log = logdir / (test.name.replace("/", "__") + ".log")

    if test.kind == "missing":
        return "error", f"{test.path} not found"

    if test.kind in ("unit", "top"):
        mdir, rc = build_once(test, args, rtl, models)
        # A bench that does not build at a size is a failed test there, and can be a known issue
        if rc != 0:
            return "fail", f"build failed, log {mdir / 'build.log'}"
        say(f"run {test.name}")
        cmd = [mdir / test.top, "+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"]
        if args.coverage:
            data = coverage_file(test, mdir)
            data.unlink(missing_ok=True)
            cmd.append(f"+verilator+coverage+file+{data}")
        start = time.monotonic()
        rc, test.cpu = run(cmd + test.plusargs, log, args.timeout)
        test.seconds = time.monotonic() - start
        if args.coverage and not data.is_file():
            # A failed test that stops on $fatal writes no data. It stays a failure, which a
            # known issue can list, and any other missing file is an error.
            status, detail = judge(test, rc, log)
            kind = "fail" if status == "fail" else "error"
            return kind, f"no coverage data file {data} (test {status}: {detail}), log {log}"
    elif test.kind == "cprog":
        exe = args.build / "model" / test.program.stem
        say(f"build {test.name}")
        rc, _ = run(c_compile(["-DDN_TEST_MAIN", "-o", exe, test.program] + models), str(log) + ".build",
                    args.timeout)
        if rc != 0:
            return "error", f"build failed, log {log}.build"
        say(f"run {test.name}")
        rc, _ = run([exe], log, args.timeout)
    else:
        library = args.build / "model" / "libdn_model.so"
        with build_cache_lock:
            if "library" not in build_cache:
                say("build model library")
                build_cache["library"], _ = run(c_compile(["-shared", "-fPIC", "-o", library] + models),
                                                args.build / "model" / "library.log", args.timeout)
        if build_cache["library"] != 0:
            return "error", f"model library build failed, log {args.build / 'model' / 'library.log'}"
        say(f"run {test.name}")
        rc, _ = run([sys.executable, test.script, "--lib", library, "--cases", ROOT / "dv/tests/cases"],
                    log, args.timeout)

    status, detail = judge(test, rc, log)
    if getattr(test, "seconds", None) is not None:
        detail += f", {test.seconds:.0f} s, {test.cpu:.0f} s CPU"
        account("run", test.name, test.seconds, test.cpu)
    if status != "pass":
        detail += f", log {log}"
    return status, detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=pathlib.Path, required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--full", default="")
    parser.add_argument("--layout", default="")
    parser.add_argument("--matrix", action="append", help="NAME=PARAMS of a size that runs only lines naming it")
    parser.add_argument("--all", action="store_true")
    parser.add_argument("--top", action="store_true")
    parser.add_argument("--only", default="", help="comma-separated globs of test names")
    parser.add_argument("--model", action="store_true")
    parser.add_argument("--unit", action="append")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and user coverage and keep each test's data file")
    parser.add_argument("--gate", type=pathlib.Path, help="netlist that replaces the RTL in top-level tests")
    parser.add_argument("--cells", type=pathlib.Path, help="folder of the ASAP7 cell models for --gate")
    args = parser.parse_args()
    args.build = args.build.resolve()
    if args.gate:
        if not args.cells:
            parser.error("--gate needs --cells")
        if args.all or args.model or args.unit:
            parser.error("--gate runs top-level tests only")
        args.gate = args.gate.resolve()
        args.cells = args.cells.resolve()
    os.chdir(ROOT)

    # Compile through ccache, so that the Verilator runtime is compiled once for every bench
    if shutil.which("ccache") and "OBJCACHE" not in os.environ:
        os.environ["OBJCACHE"] = "ccache"
        os.environ.setdefault("CCACHE_DIR", str(args.build / "ccache"))
        os.environ.setdefault("CCACHE_BASEDIR", str(args.build))
        os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")

    rtl = rtl_files()
    models = model_sources()
    issues = known_issues()
    tests = discover(args)
    if not tests:
        say("no tests selected")
        return 1

    # List the data file every selected bench test is expected to write
    if args.coverage:
        args.build.mkdir(parents=True, exist_ok=True)
        listing = []
        for t in tests:
            if t.kind in ("unit", "top"):
                listing.append(str(coverage_file(t, build_sim(t, args, rtl, models)[0])))
            elif t.kind == "missing":
                listing.append(f"missing {t.name}")
        (args.build / "coverage_files.txt").write_text("".join(l + "\n" for l in listing))

    # Run builds and tests JOBS at a time, the top-level sizes first. A job never waits on a
    # build that another job has started while other work is ready.
    size_order = [size for size, _, _ in sizes_of(args)]
    rank = {"top": 0, "unit": 1, "cprog": 2, "python": 2, "missing": 3}
    pending = sorted(tests, key=lambda t: (rank[t.kind], size_order.index(t.size) if t.kind == "top" else 0))
    keys = {id(t): build_key(t, args, rtl, models) for t in tests}
    started, done = set(), set()
    ready = threading.Condition()

    def pick():
        for t in pending:
            key = keys[id(t)]
            if key is None or key in done or key not in started:
                pending.remove(t)
                if key is not None:
                    started.add(key)
                return t
        return None

    def finish(test):
        known = next((r for n, r in issues.items() if fnmatch.fnmatch(test.name, n)), None)
        if test.status == "fail" and known is not None:
            test.status = "known"
            test.detail += f" (known issue: {known})"
        if test.status == "pass" and known is not None:
            test.detail += " (listed in dv/known_issues.txt but passes)"
        say(f"{test.status.upper():5} {test.name}: {test.detail}")

    def worker():
        while True:
            with ready:
                test = pick()
                while test is None and pending:
                    ready.wait()
                    test = pick()
                if test is None:
                    return
            try:
                test.status, test.detail = execute(test, args, rtl, models)
            except Exception as error:
                test.status, test.detail = "error", f"runner error: {error}"
            with ready:
                if keys[id(test)] is not None:
                    done.add(keys[id(test)])
                ready.notify_all()
            finish(test)

    wall = time.monotonic()
    threads = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    # Report CPU time of builds and runs, and write it out for comparison between runs
    args.build.mkdir(parents=True, exist_ok=True)
    with open(args.build / "cpu_times.tsv", "w") as out:
        out.write("kind\tname\twall_s\tcpu_s\n")
        for kind, name, seconds, cpu in sorted(cpu_log, key=lambda row: -row[3]):
            out.write(f"{kind}\t{name}\t{seconds:.1f}\t{cpu:.1f}\n")
    for kind in ("build", "run"):
        rows = sorted((r for r in cpu_log if r[0] == kind), key=lambda row: -row[3])
        total = sum(r[3] for r in rows)
        say(f"{len(rows)} {kind}s took {total:.0f} s CPU, the most: "
            + ", ".join(f"{r[1]} {r[3]:.0f} s" for r in rows[:5]))
    say(f"wall time {time.monotonic() - wall:.0f} s at {args.jobs} jobs, CPU times in {args.build / 'cpu_times.tsv'}")

    # Leave out of the coverage listing the data files that known failures did not write
    if args.coverage:
        known_files = {t.name: coverage_file(t, build_sim(t, args, rtl, models)[0])
                       for t in tests if t.status == "known" and t.kind in ("unit", "top")}
        dropped = {name: str(path) for name, path in known_files.items() if not path.is_file()}
        if dropped:
            listing = (args.build / "coverage_files.txt").read_text().splitlines()
            (args.build / "coverage_files.txt").write_text(
                "".join(l + "\n" for l in listing if l not in dropped.values()))
            say("coverage: no data from the known failures " + ", ".join(dropped))

    passed = [t for t in tests if t.status == "pass"]
    known = [t for t in tests if t.status == "known"]
    failed = [t for t in tests if t.status not in ("pass", "known")]
    for t in failed:
        say(f"failed: {t.name}: {t.detail}")
    if known:
        say(f"{len(known)} known failures: " + ", ".join(t.name for t in known))
    say(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
