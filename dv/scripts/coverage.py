#!/usr/bin/env python3
# =============================================================================
# coverage.py : line, branch and cover-point coverage in Verilator
# =============================================================================
"""Builds every testbench of the test lists in Verilator with line and user
coverage, runs each test once, merges the counts and checks them.

One build serves every test of a testbench; the test is chosen by its
plusargs at run time. A test line's @random_init=MODULE becomes a random start
state of every variable, drawn from the test's seed, so the testbenches set
their own state explicitly. Counts of the RTL (rtl/, without the macro
models) are reported per unit and for the whole block:

  lines     every source line in a statement block that Verilator's line
            coverage counts; a line is hit when every block holding it ran
  branches  every arm of a decision: if, else, case items and both sides of
            the conditional operator

Exclusions come from dv/coverage/exclusions.txt only. The run stops before
any build when an exclusion no longer matches its line. It fails when a
build, a run or a parse fails, when a test fails that is not a known issue,
when an exclusion excludes no point, when a cover point of
dv/coverage/*.sv is missing from the data or never hit, or when the lines or
branches of a unit or of the block fall below the threshold, unless that
cover point or unit is listed with its reason in dv/coverage/known_misses.txt.
"""

import argparse
import concurrent.futures
import glob
import os
import queue
import re
import shlex
import subprocess
import sys
import threading
import time
from collections import defaultdict

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
MACRO_F = "rtl/macros/macros_sim.f"
CONTROL = "dv/coverage/coverage.vlt"
EXCLUSIONS = "dv/coverage/exclusions.txt"
KNOWN_MISSES = "dv/coverage/known_misses.txt"
RUN_TIMES = "dv/coverage/run_times.txt"
THRESHOLD = 90.0
PASS_RE = run_tests.PASS_RE

# Verilator options of every coverage build; the C++ is compiled apart
VERILATOR_OPTS = [
    "--cc", "--exe", "--main", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
]

# Every test of a testbench lands in one large coroutine of its initial
# process, and the compiler takes many minutes over it when it optimizes. A
# file holding a function longer than LONG_FUNCTION lines is compiled without
# optimization and without the precompiled header, which was made with other
# options. The model's other files, which hold the evaluation of the RTL and
# set the run time, are optimized.
OPT_FAST = "-O2"
OPT_SLOW = "-O0"
OPT_GLOBAL = "-O2"
OPT_LONG = "-O0"

# unit builds and runs yield to the top-level build and runs, which are longer
UNIT_NICE = 5
LONG_FUNCTION = 25000
FUNCTION_RE = re.compile(r"^\S.*\)\s*\{\s*$")

BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


# =============================================================================
# File lists
# =============================================================================

def expand_filelist(path, seen=None):
    """Source files of a .f list, with nested lists expanded."""
    seen = seen if seen is not None else set()
    files = []
    with open(os.path.join(ROOT, path)) as handle:
        tokens = shlex.split(handle.read(), comments=True)
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token == "-f":
            files += expand_filelist(tokens[index + 1], seen)
            index += 2
            continue
        if not token.startswith(("+", "-")) and token not in seen:
            seen.add(token)
            files.append(token)
        index += 1
    return files


def modules_of(files):
    names = set()
    for path in files:
        with open(os.path.join(ROOT, path), errors="replace") as handle:
            names.update(re.findall(r"^\s*module\s+(\w+)", handle.read(), re.M))
    return names


def bind_files(modules):
    """Cover-point files whose bind target is part of the build."""
    chosen = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "coverage", "*.sv"))):
        with open(path) as handle:
            targets = set(re.findall(r"^\s*bind\s+(\w+)", handle.read(), re.M))
        if not targets:
            sys.exit(f"{os.path.relpath(path, ROOT)}: no bind statement")
        if targets <= modules:
            chosen.append(os.path.relpath(path, ROOT))
    return chosen


# =============================================================================
# Builds and runs
# =============================================================================

def longest_function(path):
    """Lines of the longest function of a generated C++ file."""
    longest, first = 0, None
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle):
            if FUNCTION_RE.match(text):
                first = number
            elif text.startswith("}") and first is not None:
                longest = max(longest, number - first)
                first = None
    return longest


def write_opt_rules(mdir, prefix):
    """Compiler options per object file, as a makefile read after the model's."""
    long_files = sorted(os.path.basename(path)[:-4]
                        for path in glob.glob(os.path.join(mdir, f"{prefix}*.cpp"))
                        if longest_function(path) > LONG_FUNCTION)
    lines = [f"OPT_FAST = {OPT_FAST}", f"OPT_SLOW = {OPT_SLOW}", f"OPT_GLOBAL = {OPT_GLOBAL}"]
    for name in long_files:
        lines += [f"{name}.o: OPT_FAST = {OPT_LONG}", f"{name}.o: OPT_SLOW = {OPT_LONG}",
                  f"{name}.o: VK_PCH_I_FAST =", f"{name}.o: VK_PCH_I_SLOW ="]
    path = os.path.join(mdir, "coverage_opt.mk")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return path, long_files


def timed(cmd, log, nice=0):
    """Runs one command into an open log; exit code and cpu seconds."""
    log.write(" ".join(shlex.quote(c) for c in cmd) + "\n")
    log.flush()
    proc = subprocess.Popen(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                            preexec_fn=(lambda: os.nice(nice)) if nice else None)
    _, wait_status, usage = os.wait4(proc.pid, 0)
    return os.waitstatus_to_exitcode(wait_status), usage.ru_utime + usage.ru_stime


def build(group, build_dir, jobs, nice=0):
    filelist, top = group
    mdir = os.path.join(build_dir, "obj", top)
    binds = bind_files(modules_of(expand_filelist(MACRO_F) + expand_filelist(filelist)))
    verilate = (["verilator"] + VERILATOR_OPTS +
                ["--Mdir", mdir, "--top-module", top, CONTROL,
                 "-f", MACRO_F, "-f", filelist] + binds)
    log_path = os.path.join(build_dir, "obj", f"{top}.log")
    os.makedirs(mdir, exist_ok=True)
    binary = os.path.join(mdir, f"V{top}")
    if os.path.exists(binary):
        os.remove(binary)
    start = time.time()
    with open(log_path, "w") as log:
        code, cpu = timed(verilate, log, nice)
        verilated = time.time()
        long_files = []
        if code == 0:
            rules, long_files = write_opt_rules(mdir, f"V{top}")
            log.write(f"compiled without optimization: {' '.join(long_files) or 'none'}\n")
            code, compile_cpu = timed(["make", "-C", mdir, "-f", f"V{top}.mk", "-f", rules,
                                       "-j", str(jobs)], log, nice)
            cpu += compile_cpu
    ok = code == 0 and os.path.exists(binary)
    return {"group": group, "ok": ok, "binary": binary, "log": log_path,
            "seconds": time.time() - start, "verilate": verilated - start, "cpu": cpu,
            "binds": binds, "long_files": long_files}


def run_one(test, binary, build_dir, timeout, nice=0):
    work = os.path.join(build_dir, "run", test["name"])
    os.makedirs(work, exist_ok=True)
    data = os.path.join(work, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    reset = "0"
    args = []
    for arg in test["args"]:
        if arg.startswith("@random_init="):
            reset = "2"
        elif arg.startswith(("+out=", "+pcap=")):
            # captures stay apart from those of the simulator's runs
            out = os.path.join(work, "out")
            os.makedirs(out, exist_ok=True)
            key, _, value = arg.partition("=")
            args.append(f"{key}={out}" if key == "+out" else f"{key}={out}/{os.path.basename(value)}")
        else:
            args.append(arg)
    cmd = [binary, f"+verilator+seed+{test['seed']}", f"+verilator+rand+reset+{reset}",
           f"+verilator+coverage+file+{data}"] + args
    log_path = os.path.join(work, "sim.log")
    start = time.time()
    with open(log_path, "w") as log:
        log.write(" ".join(shlex.quote(c) for c in cmd) + "\n")
        log.flush()
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                preexec_fn=(lambda: os.nice(nice)) if nice else None)
        timer = threading.Timer(timeout, proc.kill)
        timer.start()
        _, wait_status, usage = os.wait4(proc.pid, 0)
        timed_out = not timer.is_alive()
        timer.cancel()
        code = os.waitstatus_to_exitcode(wait_status)
        if timed_out:
            log.write(f"\nTIMEOUT after {timeout} s\n")
    with open(log_path, errors="replace") as handle:
        output = handle.read()
    match = PASS_RE.search(output)
    passed = (code == 0 and not timed_out and match is not None and int(match.group(1)) > 0
              and os.path.exists(data))
    return {"name": test["name"], "passed": passed, "code": code, "log": log_path,
            "data": data, "seconds": time.time() - start,
            "cpu": usage.ru_utime + usage.ru_stime}


# =============================================================================
# Coverage data
# =============================================================================

def read_points(path):
    """Points of a Verilator coverage file, summed over instances."""
    points = defaultdict(int)
    keyed = re.compile(rb"^C '(.*)' (\d+)\s*$")
    with open(path, "rb") as handle:
        for raw in handle:
            if raw.startswith(b"#") or not raw.strip():
                continue
            match = keyed.match(raw)
            if not match:
                sys.exit(f"{path}: unparsed line: {raw[:120]!r}")
            fields = {}
            for item in match.group(1).split(b"\x01")[1:]:
                key, _, value = item.partition(b"\x02")
                fields[key.decode()] = value.decode(errors="replace")
            key = (fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""),
                   fields.get("t", ""), fields.get("o", ""), fields.get("h", "")
                   if fields.get("t") in ("user", "covergroup") else "",
                   fields.get("S", ""))
            points[key] += int(match.group(2))
    return points


def source_lines(path, cache={}):
    if path not in cache:
        with open(os.path.join(ROOT, path), errors="replace") as handle:
            cache[path] = handle.read().split("\n")
    return cache[path]


def class_regions(path):
    """Lines of simulation-only code and of assertions in one RTL file."""
    lines = source_lines(path)
    simulation, assertion = set(), set()
    depth = 0
    stack = []
    for number, text in enumerate(lines, 1):
        code = text.split("//", 1)[0]
        if re.match(r"\s*`if(n?)def\b", code):
            sim_only = bool(re.match(r"\s*`ifndef\s+SYNTHESIS\b", code))
            stack.append(sim_only)
            depth += sim_only
            if sim_only:
                simulation.add(number)
            continue
        if re.match(r"\s*`else\b", code) and stack:
            if stack[-1]:
                depth -= 1
                stack[-1] = False
            continue
        if re.match(r"\s*`endif\b", code) and stack:
            if depth:
                simulation.add(number)
            depth -= stack.pop()
            continue
        if depth:
            simulation.add(number)
    statement = False
    for number, text in enumerate(lines, 1):
        code = text.split("//", 1)[0]
        if re.match(r"\s*(\w+\s*:\s*)?(assert|assume|cover)\s*(property\b|final\b|\()", code):
            statement = True
        if re.match(r"\s*initial\s+assert\b", code):
            statement = True
        if statement:
            assertion.add(number)
            if code.rstrip().endswith(";"):
                statement = False
    return simulation, assertion


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else None


def read_exclusions():
    """Class and point exclusions, each with its reason."""
    classes, points, errors = {}, [], []
    path = os.path.join(ROOT, EXCLUSIONS)
    if not os.path.exists(path):
        sys.exit(f"missing {EXCLUSIONS}")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            fields = [f for f in fields if f != ""]
            if fields[0] == "class" and len(fields) == 3:
                classes[fields[1]] = fields[2]
            elif fields[0] == "point" and len(fields) == 6:
                points.append({"file": fields[1], "line": int(fields[2]), "kind": fields[3],
                               "text": fields[4], "reason": fields[5], "used": 0})
            else:
                errors.append(f"{EXCLUSIONS}:{number}: unparsed line")
    for point in points:
        lines = source_lines(point["file"]) if os.path.exists(os.path.join(ROOT, point["file"])) else []
        if point["line"] > len(lines) or lines[point["line"] - 1].split("//", 1)[0].strip() != point["text"]:
            errors.append(f"{EXCLUSIONS}: {point['file']}:{point['line']} no longer reads '{point['text']}'")
    for name in ("assertions", "simulation"):
        if name not in classes:
            errors.append(f"{EXCLUSIONS}: class '{name}' has no reason")
    return classes, points, errors


def summarize(points, exclusions):
    """Covered and total lines and branches per unit and for the block."""
    classes, point_exclusions, errors = exclusions
    regions = {}
    line_state = {}
    branches = []
    excluded = defaultdict(int)
    for (path, line, column, point_type, option, _, span), count in sorted(points.items()):
        unit = unit_of(path)
        if unit is None or path.startswith("rtl/macros/") or point_type not in ("line", "branch"):
            continue
        if path not in regions:
            regions[path] = class_regions(path)
        simulation, assertion = regions[path]
        span_lines = set(expand_span(span)) or {line}
        if span_lines <= simulation | assertion:
            excluded["simulation" if span_lines <= simulation else "assertions"] += 1
            continue
        if point_type == "line":
            for number in span_lines - simulation - assertion:
                key = (unit, path, number)
                line_state[key] = line_state.get(key, True) and count > 0
        if point_type == "branch" or option in BRANCH_KINDS:
            branches.append(((unit, path, line), option, count))

    totals = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    holes = []
    used = defaultdict(int)

    def listed(path, number, kind, option=""):
        for index, rule in enumerate(point_exclusions):
            if rule["file"] == path and rule["line"] == number and \
                    rule["kind"] in (kind, "any", f"{kind}:{option}"):
                used[index] += 1
                excluded["listed"] += 1
                return True
        return False

    for (unit, path, number), hit in sorted(line_state.items()):
        if listed(path, number, "line"):
            continue
        for name in (unit, "block"):
            totals[name]["line"][1] += 1
            totals[name]["line"][0] += hit
        if not hit:
            holes.append((unit, path, number, "line", ""))
    for (unit, path, number), option, count in branches:
        if listed(path, number, "branch", option):
            continue
        for name in (unit, "block"):
            totals[name]["branch"][1] += 1
            totals[name]["branch"][0] += count > 0
        if count == 0:
            holes.append((unit, path, number, "branch", option))
    for index, rule in enumerate(point_exclusions):
        if not used[index]:
            errors.append(f"{EXCLUSIONS}: {rule['file']}:{rule['line']} excludes no point")
    return totals, holes, excluded


def expand_span(span):
    lines = []
    for item in filter(None, span.split(",")):
        first, _, last = item.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def cover_points(points, binds):
    """Every cover property and covergroup bin of the bind files, with its count."""
    declared = []
    for path in binds:
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read()
        for name in re.findall(r"^\s*(\w+)\s*:\s*cover\s+property\b", text, re.M):
            declared.append((path, name))
    counts = defaultdict(int)
    found = set()
    for (path, line, column, point_type, option, hier, span), count in points.items():
        if point_type == "user" and path.startswith("dv/coverage/"):
            name = hier.split(".")[-1] if hier else option
            for candidate in (option, name):
                counts[(path, candidate)] += count
                found.add((path, candidate))
        if point_type == "covergroup" and path.startswith("dv/coverage/"):
            counts[(path, hier)] += count
            found.add((path, hier))
            declared.append((path, hier))
    result = []
    for key in sorted(set(declared)):
        result.append((key[0], key[1], counts[key] if key in found else None))
    return result


# =============================================================================
# Main
# =============================================================================

def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--save-times", action="store_true",
                        help=f"record the run times of this run in {RUN_TIMES}")
    parser.add_argument("--report-only", action="store_true",
                        help="report from the logs and counts that a previous run left")
    args = parser.parse_args()
    build_dir = os.path.abspath(args.build)
    os.makedirs(build_dir, exist_ok=True)
    start = time.time()
    exclusions = read_exclusions()

    # a stale exclusion stops the run before any build
    if exclusions[2]:
        for error in exclusions[2]:
            print(error)
        print("coverage FAILED")
        return 1

    tests = run_tests.read_lists(args.only)
    known = run_tests.read_known()
    if not tests:
        print("no test matched")
        return 1
    groups = defaultdict(list)
    for test in tests:
        groups[(test["filelist"], test["top"])].append(test)

    if args.save_times and args.only:
        print("--save-times needs every test")
        return 1
    if args.report_only:
        results = collect(tests, build_dir)
        if args.save_times:
            write_run_times(os.path.join(ROOT, RUN_TIMES), [r for r in results if r["cpu"]])
        return report(args, build_dir, start, exclusions, tests, known, {}, results)

    # The top-level build is the longest, so it starts first with every job and
    # the unit builds take fewer jobs beside it, at a lower priority. Runs start
    # as their build ends, top-level runs ahead of unit runs and the longest
    # first by the recorded run times; a test with no recorded time goes first.
    order = sorted(groups, key=lambda g: -len(groups[g]))
    times = read_run_times()
    status = 0
    results, builds = [], {}
    waiting = queue.PriorityQueue()
    done = queue.Queue()

    def runner():
        while True:
            _, _, item = waiting.get()
            if item is None:
                return
            test, binary, nice = item
            done.put(run_one(test, binary, build_dir, args.timeout, nice))

    def build_niced(group, jobs, nice):
        return build(group, build_dir, jobs, nice)

    workers = [threading.Thread(target=runner, daemon=True) for _ in range(args.jobs)]
    for worker in workers:
        worker.start()
    submitted = 0
    top_pool = concurrent.futures.ThreadPoolExecutor(max_workers=1)
    unit_jobs = max(1, args.jobs // 4)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        pending = {top_pool.submit(build_niced, order[0], args.jobs, 0): order[0]}
        pending.update({pool.submit(build_niced, g, unit_jobs, UNIT_NICE): g for g in order[1:]})
        for future in concurrent.futures.as_completed(pending):
            res = future.result()
            builds[res["group"]] = res
            state = "BUILT" if res["ok"] else "FAIL "
            print(f"{state} {res['group'][1]:40s} {res['seconds']:7.1f} s  cpu {res['cpu']:7.1f} s  "
                  f"(verilation {res['verilate']:.0f} s)  {os.path.relpath(res['log'], ROOT)}",
                  flush=True)
            if not res["ok"]:
                status = 1
                continue
            top_level = res["group"] == order[0]
            for test in groups[res["group"]]:
                expected = times.get(test["name"], float("inf"))
                waiting.put(((0 if top_level else 1, -expected), submitted,
                             (test, res["binary"], 0 if top_level else UNIT_NICE)))
                submitted += 1
    top_pool.shutdown()
    for _ in workers:
        waiting.put(((2, 0), submitted, None))
        submitted += 1
    for _ in range(len([t for g, b in builds.items() if b["ok"] for t in groups[g]])):
        res = done.get()
        results.append(res)
        state = "PASS" if res["passed"] else ("KNOWN" if res["name"] in known else "FAIL")
        print(f"{state:5s} {res['name']:40s} {res['seconds']:7.1f} s  cpu {res['cpu']:7.1f} s  "
              f"{os.path.relpath(res['log'], ROOT)}", flush=True)
    for worker in workers:
        worker.join()
    write_run_times(os.path.join(build_dir, "run_times.txt"), results)
    if args.save_times:
        write_run_times(os.path.join(ROOT, RUN_TIMES), results)
    return report(args, build_dir, start, exclusions, tests, known, builds, results, status)


def read_run_times():
    """Cpu seconds of each test in the last full run, for the run order."""
    times = {}
    path = os.path.join(ROOT, RUN_TIMES)
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if len(fields) == 2:
                    times[fields[0]] = float(fields[1])
    return times


def write_run_times(path, results):
    with open(path, "w") as handle:
        handle.write("# Cpu seconds of each coverage test run, the longest first. Generated by\n"
                     "# dv/scripts/coverage.py --save-times; it sets the order of the runs only.\n")
        for res in sorted(results, key=lambda r: -r["cpu"]):
            handle.write(f"{res['name']:40s} {res['cpu']:8.1f}\n")


def collect(tests, build_dir):
    """Results of the tests as a previous run left them."""
    results = []
    for test in tests:
        work = os.path.join(build_dir, "run", test["name"])
        log_path = os.path.join(work, "sim.log")
        output = ""
        if os.path.exists(log_path):
            with open(log_path, errors="replace") as handle:
                output = handle.read()
        match = PASS_RE.search(output)
        cpu = re.search(r"Verilator: cpu ([0-9.]+) s", output)
        data = os.path.join(work, "coverage.dat")
        passed = match is not None and int(match.group(1)) > 0 and os.path.exists(data)
        results.append({"name": test["name"], "passed": passed, "code": 0 if passed else 1,
                        "log": log_path, "data": data, "seconds": 0.0,
                        "cpu": float(cpu.group(1)) if cpu else 0.0})
    return results


def report(args, build_dir, start, exclusions, tests, known, builds, results, status=0):
    build_seconds = {g[1]: (b["seconds"], b["verilate"], b["cpu"]) for g, b in builds.items()}
    run_cpu = sum(r["cpu"] for r in results)

    failed = [r for r in results if not r["passed"] and r["name"] not in known]
    for res in failed:
        print(f"failed: {res['name']} (exit {res['code']}), see {os.path.relpath(res['log'], ROOT)}")
    if failed:
        status = 1
    data = [r["data"] for r in results if r["passed"]]
    if not data:
        print("no coverage data")
        return 1

    merged = os.path.join(build_dir, "merged.dat")
    proc = subprocess.run(["verilator_coverage", "--write", merged] + data, cwd=ROOT,
                          capture_output=True, text=True)
    if proc.returncode != 0 or not os.path.exists(merged):
        print(proc.stdout + proc.stderr)
        print("merge failed")
        return 1
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(build_dir, "annotated"),
                    "--annotate-min", "1", merged], cwd=ROOT, capture_output=True, text=True)

    points = read_points(merged)
    totals, holes, excluded = summarize(points, exclusions)
    binds = sorted({b for res in builds.values() for b in res["binds"]} |
                   {os.path.relpath(p, ROOT) for p in glob.glob(os.path.join(ROOT, "dv/coverage/*.sv"))})
    covers = cover_points(points, binds)

    report = []
    report.append("line and branch coverage of the RTL (rtl/, macro models excluded)")
    report.append(f"  {'unit':10s} {'lines':>24s} {'branches':>24s}")
    units = sorted(u for u in totals if u != "block") + ["block"]
    below = []
    for unit in units:
        line, branch = totals[unit]["line"], totals[unit]["branch"]
        mark = ""
        if percent(line) < THRESHOLD or percent(branch) < THRESHOLD:
            below.append(unit)
            mark = f"  below {THRESHOLD:.0f}%"
        report.append(f"  {unit:10s} {percent(line):6.1f}% ({line[0]:5d}/{line[1]:5d})"
                      f"       {percent(branch):6.1f}% ({branch[0]:5d}/{branch[1]:5d}){mark}")
    report.append(f"excluded points: {excluded['assertions']} assertions, "
                  f"{excluded['simulation']} simulation-only, {excluded['listed']} listed")
    report.append("cover points")
    missed = []
    for path, name, count in covers:
        if count is None:
            state = "MISSING"
            missed.append(name)
        elif count == 0:
            state = "MISSED"
            missed.append(name)
        else:
            state = "hit"
        report.append(f"  {state:8s} {name:44s} {count if count is not None else '-':>8}  {path}")
    report.append("builds (wall, of it verilation, cpu): " +
                  ", ".join(f"{k} {w:.0f} s {v:.0f} s {c:.0f} s"
                            for k, (w, v, c) in sorted(build_seconds.items())))
    report.append(f"test runs: {len(results)}, cpu {run_cpu:.0f} s; "
                  f"whole run {time.time() - start:.0f} s wall")

    with open(os.path.join(build_dir, "holes.txt"), "w") as handle:
        for unit, path, line, kind, option in sorted(holes):
            text = source_lines(path)[line - 1].strip() if line else ""
            handle.write(f"{unit:9s} {kind:6s} {path}:{line} ({option}) {text}\n")
    with open(os.path.join(build_dir, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"uncovered points are listed in {os.path.relpath(os.path.join(build_dir, 'holes.txt'), ROOT)}")

    for error in exclusions[2]:
        print(error)
        status = 1
    expected = []
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "*", "*.sv"))):
        with open(path, errors="replace") as handle:
            text = re.sub(r"`ifndef SYNTHESIS.*?`endif", "", handle.read(), flags=re.S)
            if re.search(r"\balways", text):
                expected.append(os.path.basename(os.path.dirname(path)))
    absent = [u for u in dict.fromkeys(expected) if u != "macros" and not totals[u]["line"][1]]
    if absent:
        print("no line point found in " + ", ".join(absent))
        status = 1
    if not totals["block"]["line"][1] or not totals["block"]["branch"][1]:
        print("no RTL line or branch point found")
        status = 1
    if not covers:
        print("no cover point found")
        status = 1
    listed = read_known_misses()
    for name in [m for m in missed + below if m in listed]:
        print(f"known miss: {name}: {listed[name]}")
    for name in [m for m in listed if m not in missed + below]:
        print(f"listed miss now met, remove it from {KNOWN_MISSES}: {name}")
    missed = [m for m in missed if m not in listed]
    below = [u for u in below if u not in listed]
    if missed:
        print("cover points never hit: " + ", ".join(missed))
        status = 1
    if below:
        print(f"below {THRESHOLD:.0f}% of lines or branches: " + ", ".join(below))
        status = 1
    print("coverage " + ("FAILED" if status else "PASSED"))
    return status


def read_known_misses():
    """Cover points and units whose miss is a listed known issue."""
    known = {}
    with open(os.path.join(ROOT, KNOWN_MISSES)) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                if not reason.strip():
                    sys.exit(f"{KNOWN_MISSES}: no reason for {name}")
                known[name] = reason.strip()
    return known


if __name__ == "__main__":
    sys.exit(main())
