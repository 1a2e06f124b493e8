#!/usr/bin/env python3
"""Line, branch and expression coverage of the RTL and the cover points, in Verilator."""

import argparse
import collections
import concurrent.futures
import glob
import heapq
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv", "lists"))
import test_list  # noqa: E402

TARGET = 90.0

# Point kinds that the data file may hold. Only toggle points are never
# asked for, because the target counts lines and branches.
KINDS = ("line", "branch", "expr", "user", "covergroup")

# Top-level testbenches, whose builds are the largest
TOP_LEVEL = r"^dv/tb/"

# The code that runs every cycle is compiled at -O1 and the rest at -O0.
# At -O0 the tests spend most of their time in calls that -O1 inlines, and
# -O2 made the build of that code alone longer than the tests it speeds up.
# The compiler spent a third of its -O1 time walking aliases for value
# numbering in the large generated functions. Capping its queries per
# access cut the compiler time of that code by a quarter, and the tests
# took the same time within 3% with the same coverage data.
FAST_OPT = "-O1 --param=sccvn-max-alias-queries-per-access=100"

# The builds and tests of the unit testbenches run at this lower priority,
# so that the top-level builds and their longest tests, the longest path of
# the run, get the cores first
UNIT_NICE = 10

# Units by file name, first match wins
UNITS = [
    ("axi_port", r"bsl_axi_(?!pkg)"),
    ("qos_arb", r"bsl_qos_arb"),
    ("cmd_queue", r"bsl_(cmd_queue|queue_decode)"),
    ("sched", r"bsl_sched"),
    ("timing", r"bsl_timing"),
    ("refresh", r"bsl_refresh"),
    ("power", r"bsl_power"),
    ("freq", r"bsl_freq"),
    ("init", r"bsl_init"),
    ("datapath", r"bsl_(dp_|datapath)"),
    ("regs", r"bsl_regs"),
    ("reftime", r"bsl_reftime"),
    ("common", r"rtl/(common|pkg)/"),
    ("top", r"rtl/top/"),
]


def log(message):
    print(message, flush=True)


def unit_of(path):
    for unit, pattern in UNITS:
        if re.search(pattern, path):
            return unit
    return "other"


def read_lists(paths):
    try:
        tests = test_list.longest_first(test_list.read(paths), "coverage")
    except (test_list.ListError, OSError) as error:
        sys.exit(f"coverage: {error}")
    return [dict(name=test.name, flist=test.flist, top=test.top, seed=test.seed,
                 args=test.args, expect=test.expect("coverage")) for test in tests]


def build_name(flist, top):
    stem = os.path.splitext(os.path.basename(flist))[0]
    return f"{top}.{stem}"


def priority(flist):
    """Command prefix that lowers the priority of a unit testbench's work."""
    return [] if re.match(TOP_LEVEL, flist) else ["nice", "-n", str(UNIT_NICE)]


def build(key, out, verilator, flags, build_jobs, fast_opt, objcache):
    flist, top = key
    folder = os.path.join(out, "obj", build_name(flist, top))
    logfile = os.path.join(out, "build", build_name(flist, top) + ".log")
    # Compile the top-level testbench's many files in parallel, because its
    # build is the longest path of the run
    jobs = build_jobs if re.match(TOP_LEVEL, flist) else 1
    # Join the generated files into one group per build job. The "-j 1" of
    # the flags would otherwise leave one group per class, which one process
    # compiles alone, and a file each costs three times the compiler time.
    groups = ["--output-groups", str(jobs)]
    # Optimize only the top-level testbenches, whose tests run longest. At
    # -O1 the compiler spent over an hour on the queue testbench's per-cycle
    # file, whose tests take seconds.
    opt = fast_opt if re.match(TOP_LEVEL, flist) else "-O0"
    # Every build compiles the same runtime files, which the object cache
    # gives back to the builds that start after the first ones end
    make_flags = f"OPT_FAST={shlex.quote(opt)} OPT_SLOW=-O0 OPT_GLOBAL=-O0"
    if objcache:
        make_flags += f" OBJCACHE={objcache}"
    command = priority(flist) + [verilator] + flags + groups + [
        "--build-jobs", str(jobs), "-MAKEFLAGS", make_flags,
        "-Mdir", folder, "--top-module", top, "-f", flist]
    start = time.time()
    with open(logfile, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        rc = subprocess.call(command, stdout=handle, stderr=subprocess.STDOUT)
    binary = os.path.join(folder, "V" + top)
    ok = rc == 0 and os.path.exists(binary)
    return key, (binary if ok else None), logfile, time.time() - start


def run(test, binary, out, timeout):
    name = test["name"]
    folder = os.path.join(out, "run", name)
    os.makedirs(folder, exist_ok=True)
    data = os.path.abspath(os.path.join(folder, "coverage.dat"))
    if os.path.exists(data):
        os.remove(data)
    logfile = os.path.join(folder, "run.log")
    args = list(test["args"]) + [f"+verilator+seed+{test['seed']}",
                                  f"+verilator+coverage+file+{data}"]
    # Start from random register contents where the list asks for it
    if any(arg.startswith("+random_state=") for arg in test["args"]):
        args.append("+verilator+rand+reset+2")
    start = time.time()
    verdict = "FAIL"
    if binary is None:
        note = "not built"
    else:
        with open(logfile, "w") as handle:
            try:
                command = priority(test["flist"]) + [os.path.abspath(binary)] + args
                rc = subprocess.call(command, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
                note = f"exit {rc}"
            except subprocess.TimeoutExpired:
                rc, note = None, f"timed out after {timeout}s"
        with open(logfile, errors="replace") as handle:
            passed = re.search(rf"^PASS {re.escape(name)}$", handle.read(), re.M)
        if rc == 0 and passed and os.path.exists(data):
            verdict, note = "PASS", ""
        elif rc == 0 and passed:
            note = "no coverage data"
        elif rc == 0:
            note = "no PASS line"
    if test["expect"] == "xfail":
        verdict = "XPASS" if verdict == "PASS" else "XFAIL"
    return test, verdict, note, time.time() - start, data


def parse_points(path):
    """Points of the merged data, the RTL's by source position and the cover
    points of dv/cover by name, each merged over instances and builds."""
    points = collections.defaultdict(int)
    lines = {}
    cover = collections.defaultdict(int)
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = re.match(r"C '(.*)' (\d+)$", text)
            if not match:
                sys.exit(f"coverage: {path}:{number}: cannot parse the line: {text[:120]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                if "\x02" not in item:
                    sys.exit(f"coverage: {path}:{number}: cannot parse the field {item[:60]}")
                key, value = item.split("\x02", 1)
                fields[key] = value
            kind = fields.get("t")
            source = fields.get("f", "")
            count = int(match.group(2))
            if kind not in KINDS:
                sys.exit(f"coverage: {path}:{number}: unknown point kind {kind}")
            if source.startswith("dv/cover/"):
                if kind == "covergroup":
                    cover[("covergroup", fields["h"])] += count
                elif kind == "user":
                    cover[("property", fields["o"])] += count
                continue
            if not source.startswith("rtl/") or kind not in ("line", "branch", "expr"):
                continue
            key = (kind, source, int(fields.get("l", 0)), fields.get("n"), fields.get("o"))
            points[key] += count
            if kind == "line":
                lines[key] = fields.get("S", str(key[2]))
    return points, lines, cover


def declared_points(folder):
    """Covergroups and cover properties that the cover files declare, so that
    one left out of every build counts as never hit."""
    declared = set()
    for path in sorted(glob.glob(os.path.join(folder, "*.sv"))):
        with open(path) as handle:
            text = handle.read()
        declared.update(("covergroup", name) for name in re.findall(r"^\s*covergroup\s+(\w+)", text, re.M))
        declared.update(("property", name) for name in re.findall(r"^\s*(\w+)\s*:\s*cover\s+property\b",
                                                                   text, re.M))
    return declared


def expand(spans):
    numbers = set()
    for span in spans.split(","):
        if "-" in span:
            low, high = span.split("-")
            numbers.update(range(int(low), int(high) + 1))
        elif span:
            numbers.add(int(span))
    return numbers


def resolve(place, where):
    """Source lines that one exclusion names, by number or by text."""
    match = re.match(r"(\S+?):(?:(\d+)(?:-(\d+))?|/(.+?)/(?:\.\./(.+?)/)?)$", place)
    if not match:
        sys.exit(f"coverage: {where}: cannot read the place {place}")
    files = sorted(glob.glob(match.group(1)))
    if not files:
        sys.exit(f"coverage: {where}: no file matches {match.group(1)}")
    numbers = {}
    for source in files:
        if match.group(2):
            low = int(match.group(2))
            numbers[source] = set(range(low, int(match.group(3) or low) + 1))
            continue
        with open(source) as handle:
            text = handle.read().splitlines()
        chosen = set()
        first = None
        for number, line in enumerate(text, 1):
            if first is None and re.search(match.group(4), line):
                first = number
                if not match.group(5):
                    chosen.add(number)
                    first = None
            elif first is not None and re.search(match.group(5), line):
                chosen.update(range(first, number + 1))
                first = None
        numbers[source] = chosen
    return numbers


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"(\S+)\s+(line|branch|expr|all)\s+(\S.*)$", text)
            if not match:
                sys.exit(f"coverage: {path}:{number}: expected 'PLACE line|branch|expr|all REASON'")
            where = f"{path}:{number}"
            rules.append(dict(lines=resolve(match.group(1), where), kind=match.group(2),
                              reason=match.group(3), where=where, used=0))
    return rules


def excluded(rules, kind, source, number):
    for rule in rules:
        if number in rule["lines"].get(source, ()) and rule["kind"] in (kind, "all"):
            rule["used"] += 1
            return True
    return False


def summarize(points, lines, rules):
    # Count a source line once, hit if any block holding it was hit
    line_hits = {}
    for key, spans in lines.items():
        for number in expand(spans):
            position = (key[1], number)
            line_hits[position] = line_hits.get(position, False) or points[key] > 0
    table = collections.defaultdict(lambda: [0] * 6)
    missed = collections.defaultdict(list)
    for (source, number), hit in line_hits.items():
        if excluded(rules, "line", source, number):
            continue
        row = table[unit_of(source)]
        row[0] += hit
        row[1] += 1
        if not hit:
            missed[source].append(f"{number}")
    for key, count in points.items():
        kind, source, number, _, label = key
        if kind == "line":
            continue
        if kind == "branch" and excluded(rules, "branch", source, number):
            continue
        if kind == "expr" and excluded(rules, "expr", source, number):
            continue
        row = table[unit_of(source)]
        column = 2 if kind == "branch" else 4
        row[column] += count > 0
        row[column + 1] += 1
        if count == 0:
            missed[source].append(f"{number}:{kind}:{label}")
    return table, missed


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("lists", nargs="+", help="test list files")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "3")))
    # The two top-level builds run at once, so half the cores each keeps
    # their compiler processes, up to 2 GB each, to one per core
    parser.add_argument("--build-jobs", type=int,
                        default=int(os.environ.get("BUILD_JOBS", max(1, len(os.sched_getaffinity(0)) // 2))),
                        help="compiler processes of each top-level build")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per test")
    parser.add_argument("--fast-opt", default=os.environ.get("COVERAGE_FAST_OPT", FAST_OPT),
                        help="compiler optimization of the code that runs every cycle")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--verilator", default=os.environ.get("VERILATOR", "verilator"))
    options = parser.parse_args()

    out = options.out
    for folder in ("obj", "build", "run"):
        os.makedirs(os.path.join(out, folder), exist_ok=True)
    root = os.getcwd()
    flags = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-expr",
             "--coverage-user",
             "--timescale", "1ns/1ps", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "--x-initial", "unique", "-j", "1",
             "-CFLAGS", f"-I{root}",
             os.path.join(root, "tools", "coverage.vlt")]
    # Keep the object cache in the output folder, so that a run starts from
    # the cache of the last run in the same clone and from none in a clean one
    objcache = shutil.which("ccache")
    if objcache:
        os.environ["CCACHE_DIR"] = os.path.abspath(os.path.join(out, "ccache"))
        log(f"coverage: compiling through {objcache}, cache in {os.environ['CCACHE_DIR']}")
    else:
        log("coverage: ccache not found, so every build compiles the runtime files again")
    rules = read_exclusions(options.exclusions)
    tests = read_lists(options.lists)
    keys = sorted({(test["flist"], test["top"]) for test in tests},
                  key=lambda key: (not re.match(TOP_LEVEL, key[0]), key))
    log(f"coverage: {len(tests)} tests on {len(keys)} testbench builds, {options.jobs} jobs, output in {out}")

    # Build each testbench once per file list. A free slot takes the next
    # build, or else the longest test whose testbench is built, so that a
    # long test of the last build to finish does not wait behind short ones.
    # The slot of a finished top-level build goes straight to the longest
    # built test, which would otherwise wait for every unit build to start.
    results = []
    started = time.time()
    by_build = collections.defaultdict(list)
    for test in tests:
        by_build[(test["flist"], test["top"])].append(test)
    rank = {test["name"]: index for index, test in enumerate(tests)}
    waiting = list(keys)
    ready = []
    running = set()
    handoff = 0
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        while waiting or ready or running:
            while len(running) < options.jobs and (waiting or ready):
                if handoff and ready:
                    handoff -= 1
                    _, _, test, binary = heapq.heappop(ready)
                    running.add(pool.submit(run, test, binary, out, options.timeout))
                elif waiting:
                    running.add(pool.submit(build, waiting.pop(0), out, options.verilator, flags,
                                            options.build_jobs, options.fast_opt, objcache))
                else:
                    _, _, test, binary = heapq.heappop(ready)
                    running.add(pool.submit(run, test, binary, out, options.timeout))
            done, running = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                outcome = job.result()
                if len(outcome) == 4:
                    key, binary, logfile, took = outcome
                    state = "built" if binary else f"BUILD FAILED, see {logfile}"
                    log(f"coverage: {build_name(*key)} {state} ({took:.0f}s)")
                    for test in by_build[key]:
                        heapq.heappush(ready, (rank[test["name"]], test["name"], test, binary))
                    if re.match(TOP_LEVEL, key[0]):
                        handoff += 1
                else:
                    test, verdict, note, took, data = outcome
                    results.append((test, verdict, data, took))
                    log(f"{verdict} {test['name']} ({took:.0f}s){' ' + note if note else ''}")
    with open(os.path.join(out, "results.txt"), "w") as handle:
        for test, verdict, _, took in sorted(results, key=lambda item: item[0]["name"]):
            handle.write(f"{verdict} {test['name']} ({took:.0f}s)\n")

    # Merge the data of the passing tests
    merged = os.path.join(out, "merged.dat")
    inputs = [data for _, verdict, data, _ in results if verdict in ("PASS", "XPASS")]
    if not inputs:
        sys.exit("coverage: no test passed, so there is no coverage to report")
    rc = subprocess.call([options.verilator + "_coverage", "--write", merged] + inputs)
    if rc != 0 or not os.path.exists(merged):
        sys.exit("coverage: merging the coverage data failed")
    rc = subprocess.call([options.verilator + "_coverage", "--annotate", os.path.join(out, "annotated"),
                          "--annotate-min", "1", merged], stdout=subprocess.DEVNULL)
    if rc != 0:
        sys.exit("coverage: annotating the sources from the merged data failed")

    points, lines, cover = parse_points(merged)
    if not points:
        sys.exit("coverage: the merged data holds no point of rtl/")
    table, missed = summarize(points, lines, rules)
    with open(os.path.join(out, "missed.txt"), "w") as handle:
        for source in sorted(missed):
            handle.write(f"{source}: {' '.join(missed[source])}\n")

    # Report per unit and in total
    log("")
    log(f"{'unit':<12}{'lines':>24}{'branches':>24}{'expressions':>24}")
    total = [0] * 6
    for unit in sorted(table):
        row = table[unit]
        total = [a + b for a, b in zip(total, row)]
        log(f"{unit:<12}" + "".join(f"{row[i]:>8}/{row[i + 1]:<7}{percent(row[i], row[i + 1]):>8.1f}%"
                                     for i in (0, 2, 4)))
    log(f"{'total':<12}" + "".join(f"{total[i]:>8}/{total[i + 1]:<7}{percent(total[i], total[i + 1]):>8.1f}%"
                                   for i in (0, 2, 4)))
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    expr_total = percent(total[4], total[5])
    log(f"coverage: {sum(rule['used'] for rule in rules)} points excluded by {len(rules)} rules "
        f"in {options.exclusions}, missed points in {os.path.join(out, 'missed.txt')}")
    for rule in rules:
        if rule["used"] == 0:
            log(f"coverage: {rule['where']} excludes nothing")

    # List every cover point with its hits, and each declared one missing
    log("")
    log(f"coverage: {len(cover)} cover points of dv/cover")
    unhit = []
    for kind, name in sorted(cover):
        count = cover[(kind, name)]
        log(f"{count:>10} {kind} {name}")
        if count == 0:
            unhit.append(name)
    present = {(kind, name.split(".")[0] if kind == "covergroup" else name) for kind, name in cover}
    for kind, name in sorted(declared_points("dv/cover") - present):
        log(f"{'absent':>10} {kind} {name}")
        unhit.append(f"{name} (in no build)")
    with open(os.path.join(out, "cover_points.txt"), "w") as handle:
        for kind, name in sorted(cover):
            handle.write(f"{cover[(kind, name)]:>10} {kind} {name}\n")

    failed = [test["name"] for test, verdict, _, _ in results if verdict in ("FAIL", "XPASS")]
    xfailed = [test["name"] for test, verdict, _, _ in results if verdict == "XFAIL"]
    log(f"coverage: {len(inputs)} tests merged, {len(failed)} failed, {len(xfailed)} known failures not merged")
    for name in failed:
        log(f"coverage: failed {name}")
    # Gather the cover bins that the reference model prints
    bins = collections.Counter()
    for _, verdict, data, _ in results:
        if verdict != "PASS":
            continue
        with open(os.path.join(os.path.dirname(data), "run.log"), errors="replace") as handle:
            for match in re.finditer(r"^ref: cover (.+): (\d+)$", handle.read(), re.M):
                bins[match.group(1)] += int(match.group(2))
    with open(os.path.join(out, "cover_bins.txt"), "w") as handle:
        for name in sorted(bins):
            handle.write(f"{bins[name]:>10} {name}\n")
    log(f"coverage: {len(bins)} reference model cover bins hit, listed in {os.path.join(out, 'cover_bins.txt')}")

    # Judge the run
    problems = [f"{len(failed)} tests failed"] if failed else []
    for label, value in (("lines", line_total), ("branches", branch_total)):
        log(f"coverage: {label} {value:.1f}% against {TARGET:.0f}%")
        if value < TARGET:
            problems.append(f"{label} under {TARGET:.0f}%")
    log(f"coverage: expressions {expr_total:.1f}% (reported, no target)")
    if not cover:
        problems.append("no cover point in the data")
    # Every cover point must be hit
    for name in unhit:
        log(f"coverage: cover point never hit: {name}")
    if unhit:
        problems.append(f"{len(unhit)} cover points never hit")
    log(f"coverage: wall time {time.time() - started:.0f}s")
    log("coverage: target " + ("met" if not problems else "MISSED, " + ", ".join(problems)))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
