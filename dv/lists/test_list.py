#!/usr/bin/env python3
"""Test list reader shared by the test, coverage and test-bug runners."""

import argparse
import os
import re
import statistics
import sys

MARKS = ("xfail", "xfail-coverage", "xfail-simulator")
RUNS = ("simulator", "coverage")
DURATIONS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "durations.txt")


class ListError(Exception):
    pass


class Test:
    def __init__(self, mark, name, flist, top, seed, args, where):
        self.mark = mark
        self.name = name
        self.flist = flist
        self.top = top
        self.seed = seed
        self.args = args
        self.where = where

    def expect(self, run):
        """'xfail' where the test is a known failure in this run, else 'pass'."""
        if (self.mark == "xfail" or (self.mark == "xfail-coverage" and run == "coverage")
                or (self.mark == "xfail-simulator" and run == "simulator")):
            return "xfail"
        return "pass"

    def words(self):
        return [self.name, self.flist, self.top, self.seed] + self.args


def parse_line(text, where):
    """One test of a list line, or None for a blank or comment line."""
    words = text.split()
    if not words or words[0].startswith("#"):
        return None
    mark = ""
    if words[0] in MARKS:
        mark, words = words[0], words[1:]
    if len(words) < 4:
        raise ListError(f"{where}: cannot parse the line: {text.strip()}")
    name, flist, top, seed = words[:4]
    return Test(mark, name, flist, top, seed, words[4:], where)


def read(paths):
    tests = []
    for path in paths:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                test = parse_line(text, f"{path}:{number}")
                if test is not None:
                    tests.append(test)
    return tests


def read_durations(path=DURATIONS):
    """Expected seconds per test and run."""
    table = {run: {} for run in RUNS}
    if not os.path.exists(path):
        return table
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            words = text.split()
            if not words or words[0].startswith("#"):
                continue
            if len(words) != 3 or words[1] not in RUNS or not words[2].isdigit():
                raise ListError(f"{path}:{number}: expected 'NAME simulator|coverage SECONDS'")
            table[words[1]][words[0]] = int(words[2])
    return table


def longest_first(tests, run, durations=None):
    """Order tests by their expected time, longest first.

    A test without a time of this run takes its time from the simulator
    column, or else the median of the timed tests of its testbench, so that
    a new top-level test is not left to the end of the run.
    """
    if durations is None:
        durations = read_durations()
    own = durations.get(run, {})
    fallback = durations.get("simulator", {})
    by_bench = {}
    for test in tests:
        seconds = own.get(test.name, fallback.get(test.name))
        if seconds is not None:
            by_bench.setdefault((test.flist, test.top), []).append(seconds)

    def expected(test):
        seconds = own.get(test.name, fallback.get(test.name))
        if seconds is None:
            seconds = statistics.median(by_bench.get((test.flist, test.top), [0]))
        return seconds

    return sorted(tests, key=lambda test: -expected(test))


def write_durations(results, run, path=DURATIONS):
    """Merge the times of runner result files into the table, the longest per test."""
    table = read_durations(path)
    measured = {}
    for result in results:
        with open(result) as handle:
            for text in handle:
                match = re.match(r"(?:PASS|FAIL|XPASS|XFAIL) (\S+) \((\d+)s\)", text)
                if match:
                    name, seconds = match.group(1), int(match.group(2))
                    measured[name] = max(seconds, measured.get(name, 0))
    table[run].update(measured)
    with open(path, "w") as handle:
        handle.write("# Expected seconds of each test, used only to start the longest tests\n")
        handle.write("# first. Written by 'python3 dv/lists/test_list.py durations' from the\n")
        handle.write("# results files of the test and coverage runners.\n")
        for name in sorted(set(table["simulator"]) | set(table["coverage"])):
            for column in RUNS:
                if name in table[column]:
                    handle.write(f"{name} {column} {table[column][name]}\n")
    return len(measured)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    plan = commands.add_parser("plan", help="print one line per test: expectation, then the test's words")
    plan.add_argument("--run", choices=RUNS, default="simulator")
    plan.add_argument("--order", choices=("list", "longest"), default="longest")
    plan.add_argument("lists", nargs="+")
    durations = commands.add_parser("durations", help="merge the times of results files into the table")
    durations.add_argument("--run", choices=RUNS, default="simulator")
    durations.add_argument("results", nargs="+")
    options = parser.parse_args()

    try:
        if options.command == "durations":
            count = write_durations(options.results, options.run)
            print(f"test_list: {count} test times merged into {DURATIONS}")
            return 0
        tests = read(options.lists)
        if options.order == "longest":
            tests = longest_first(tests, options.run)
        for test in tests:
            print(" ".join([test.expect(options.run)] + test.words()))
        return 0
    except (ListError, OSError) as error:
        print(f"test_list: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
