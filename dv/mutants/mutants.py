#!/usr/bin/env python3
"""Deliberate test bugs: draw one-line RTL faults and run them against their tests."""

import argparse
import concurrent.futures
import glob
import json
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "lists"))
import test_list  # noqa: E402

MOVE_LIMIT = 20
TABLE = os.path.join(os.path.dirname(__file__), "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("ge_to_gt", r">=", ">"),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![->])>(?![>=])", ">="),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("ones_to_zeros", r"'1\b", "'0"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~", ""),
    ("plus_to_minus", r"(?<!\+)\+(?![+:])(?!\s*\d+\s*[:\]])", "-"),
    ("minus_to_plus", r"(?<![-:])-(?![-:>])(?!\s*\d+\s*[:\]])", "+"),
    ("bitand_to_bitor", r"(?<!&)&(?!&)", "|"),
    ("bitor_to_bitand", r"(?<!\|)\|(?!\|)", "&"),
]

CONTROL_WORDS = re.compile(
    r"\bif\b|\bcase\b|\?|valid|ready|take|grant|state|issue|retire|full|empty|"
    r"busy|alloc|free|hold|pending|last|legal|dep|hit|urgent|audio")
ASSIGNMENT = re.compile(r"(?<![=!<>])<?=(?!=)")
CONDITION = re.compile(r"^\s*(if|else if|case)\b|\?")
SKIP = re.compile(
    r"^\s*(//|`|module\b|endmodule|import\b|input\b|output\b|parameter\b|localparam\b|"
    r"logic\b|typedef\b|end\b|begin\b|else\s*begin\s*$|\)|\.|assert\b|assume\b|cover\b|"
    r"property\b|endproperty|always|initial|for\b|genvar|\$)")


def logic_lines(path):
    """Lines of logic outside assertion blocks, with their kind."""
    lines = []
    in_checks = False
    in_reset = False
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_checks = True
            if in_checks:
                if stripped.startswith("`endif"):
                    in_checks = False
                continue
            # Reset branches only load constants, so skip them
            if "i_rst_n" in stripped:
                in_reset = True
                continue
            if in_reset:
                if stripped.startswith("end"):
                    in_reset = False
                continue
            if not stripped or SKIP.match(stripped):
                continue
            if not ASSIGNMENT.search(stripped) and not CONDITION.search(stripped):
                continue
            if not any(re.search(pattern, stripped) for _, pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(stripped) else "data"
            lines.append((number, kind))
    return lines


def shuffled(items, seed):
    """Order items with shuf, seeded so that a draw can be repeated."""
    text = "\n".join(items) + "\n"
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(seed).randbytes(1 << 16))
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input=text,
                                capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def apply_operator(text, seed):
    """Pick an applicable operator by the seed and apply it once."""
    choices = [(name, pattern, new) for name, pattern, new in OPERATORS
               if re.search(pattern, text)]
    name, pattern, new = choices[seed % len(choices)]
    return re.sub(pattern, new, text, count=1).rstrip("\n")


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                if fields[0] == "id":
                    continue
                rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs. Each row is a one-line fault that is applied to a\n")
        handle.write("# copy of the RTL and run against its test, never to the product itself.\n")
        handle.write("# A test column of 'equivalent:' names the module and parameters on which\n")
        handle.write("# the prove command showed the fault equivalent, and 'waived:' gives a reason.\n")
        handle.write("# With '--sequential' the proof covers the outputs in every cycle after a\n")
        handle.write("# reset, by PDR on a miter of the two designs, instead of equal registers.\n")
        handle.write("# With '--cec' it compares the and-inverter graphs of the two designs,\n")
        handle.write("# for a fault whose cone is too large for the partitioned proof.\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = {"control": [], "data": []}
    for path in args.files:
        for number, kind in logic_lines(path):
            if (path, str(number)) not in taken:
                pool[kind].append(f"{path}:{number}")
    half = args.count // 2
    if args.kind:
        picks = shuffled(pool[args.kind], args.seed)[:args.count]
    else:
        picks = (shuffled(pool["control"], args.seed)[:args.count - half] +
                 shuffled(pool["data"], args.seed + 1)[:half])
    next_id = max([int(row["id"][1:]) for row in rows] + [args.first_id - 1]) + 1
    for index, place in enumerate(picks):
        path, number = place.rsplit(":", 1)
        with open(path) as handle:
            old = handle.readlines()[int(number) - 1].rstrip("\n")
        kind = args.kind or ("control" if CONTROL_WORDS.search(old) else "data")
        new = apply_operator(old, args.seed + index)
        rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "file": path,
                     "line": number, "kind": kind, "old": old.strip(),
                     "new": new.strip(), "test": args.test})
        print(f"drew M{next_id:02d} {path}:{number} ({kind})")
        next_id += 1
    write_table(rows)


def run_one(row, root):
    """Apply one row to a copy of the tree and run its test; return the verdict."""
    work = os.path.join(root, "build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    for folder in ("rtl", "dv", "tools"):
        shutil.copytree(os.path.join(root, folder), os.path.join(work, folder))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    notes = []
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Follow a line that edits above it have moved a little
        near = sorted((abs(index + 1 - number), index + 1) for index, text in enumerate(lines)
                      if text.strip() == row["old"] and abs(index + 1 - number) <= MOVE_LIMIT)
        if not near or (len(near) > 1 and near[0][0] == near[1][0]):
            return "GONE", [f"line {number} of {row['file']} no longer holds the old text"]
        notes.append(f"moved from line {number} to {near[0][1]}; update the table")
        number = near[0][1]
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    # Run the test as one expected to pass, whatever its mark
    listings = sorted(glob.glob(os.path.join(work, "dv", "lists", "*.list")))
    try:
        tests = test_list.read(listings)
    except (test_list.ListError, OSError) as error:
        return "NO RUN", notes + [str(error)]
    test_lines = [" ".join(test.words()) for test in tests if test.name == row["test"]]
    if not test_lines:
        return "NO TEST", notes + [f"{row['test']} is not in any list"]
    with open(os.path.join(work, "mutant.list"), "w") as handle:
        handle.write("\n".join(test_lines) + "\n")
    result = subprocess.run(["tools/run_tests.sh", "mutant.list"], cwd=work,
                            capture_output=True, text=True,
                            env=dict(os.environ, OUT="build/test", JOBS="1"))
    log_path = os.path.join(work, "build", "test", row["test"] + ".log")
    if not os.path.exists(log_path):
        # A runner that never started the test has killed nothing
        tail = (result.stdout + result.stderr).strip().splitlines()[-3:]
        return "NO RUN", notes + ["the test did not start: " + " / ".join(tail)]
    log = open(log_path).read()
    if result.returncode == 0:
        return "SURVIVED", notes
    if re.search(r"^\S+\.s?vh?:\d+: error:", log, re.M):
        return "NO BUILD", notes
    return "KILLED", notes


def run(args):
    if not os.environ.get("SIM"):
        print("mutants: set SIM to the simulator command, as tools/tools.mk does")
        return 1
    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    root = os.getcwd()
    waived = [row for row in rows if row["test"].startswith("waived:")]
    if len(waived) > 2:
        print(f"{len(waived)} rows are waived, and at most two may be")
        return 1
    for row in waived:
        print(f"{row['id']} WAIVED {row['unit']} {row['file']}:{row['line']} ({row['test'][7:].strip()})")
    equivalent = [row for row in rows if row["test"].startswith("equivalent:")]
    for row in equivalent:
        print(f"{row['id']} EQUIVALENT {row['unit']} {row['file']}:{row['line']} (proved by the prove command)")
    rows = [row for row in rows if row not in waived and row not in equivalent]
    jobs = args.jobs or os.cpu_count() or 1
    print(f"running {len(rows)} test bugs on {jobs} jobs", flush=True)
    survivors = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_one, row, root): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdict, notes = future.result()
            for note in notes:
                print(f"{row['id']} {note}")
            if verdict != "KILLED":
                survivors += 1
            print(f"{row['id']} {verdict} {row['unit']} {row['file']}:{row['line']} by {row['test']}",
                  flush=True)
    print(f"{len(rows) - survivors} killed, {survivors} not killed, "
          f"{len(equivalent)} proved equivalent, {len(waived)} waived")
    return 1 if survivors else 0


def miter_source(ports):
    """A miter of gold and gate that resets both in the first cycle and compares outputs after it."""
    inputs = [(name, width) for name, direction, width in ports if direction == "input"]
    outputs = [(name, width) for name, direction, width in ports if direction == "output"]
    lines = ["module bsl_miter ("]
    lines.append(",\n".join(f"  input wire [{width - 1}:0] {name}" for name, width in inputs))
    lines.append(");")
    lines.append("  reg started = 1'b0;")
    lines.append("  always @(posedge i_clk) started <= 1'b1;")
    for side in ("gold", "gate"):
        for name, width in outputs:
            lines.append(f"  wire [{width - 1}:0] {side}_{name};")
        connections = [f".{name}({name})" for name, _ in inputs]
        connections += [f".{name}({side}_{name})" for name, _ in outputs]
        lines.append(f"  {side} {side}_design ({', '.join(connections)});")
    lines.append("  always @* begin")
    lines.append("    if (!started) assume (!i_rst_n);")
    for name, _ in outputs:
        lines.append(f"    if (started) assert (gold_{name} == gate_{name});")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def read_side(side, top, params, files):
    """The command that reads one copy of the RTL at the row's parameters."""
    options = " ".join(f"-G {param}" for param in params)
    sources = " ".join(f"{side}/{name}" for name in files)
    return f"read_slang -DSYNTHESIS --top {top} {options} {sources}"


def prove_sequential(row, top, params, work, files):
    """Prove equal outputs in every cycle after a reset, by PDR on a miter of the two copies."""
    for side in ("gold", "gate"):
        script = (f"{read_side(side, top, params, files)}; "
                  f"prep -flatten -top {top}; memory_map; opt_clean; rename {top} {side}; "
                  f"write_rtlil {side}.il; write_json {side}.json")
        subprocess.run(["yosys", "-q", "-p", script], cwd=work, check=True)
    with open(os.path.join(work, "gold.json")) as handle:
        module = json.load(handle)["modules"]["gold"]
    ports = [(name, port["direction"], len(port["bits"])) for name, port in module["ports"].items()]
    with open(os.path.join(work, "bsl_miter.v"), "w") as handle:
        handle.write(miter_source(ports))

    # Start every register of both copies at zero, so that registers without
    # a reset hold equal values when the reset cycle ends
    with open(os.path.join(work, "mutant.sby"), "w") as handle:
        handle.write("[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\n")
        handle.write("read_rtlil gold.il\nread_rtlil gate.il\nread_verilog -formal bsl_miter.v\n")
        handle.write("prep -flatten -top bsl_miter\ntechmap\nopt -fast\nsetundef -zero\nsetundef -zero -init\n\n")
        handle.write("[files]\ngold.il\ngate.il\nbsl_miter.v\n")
    print(f"{row['id']} proving equal outputs after reset on {top} {' '.join(params)}", flush=True)
    result = subprocess.run(["sby", "-f", "mutant.sby"], cwd=work)
    return result.returncode


def prove_cec(row, top, params, work, files):
    """Prove a combinational fault equivalent by comparing the and-inverter graphs of the two copies."""
    for side in ("gold", "gate"):
        script = (f"{read_side(side, top, params, files)}; "
                  f"prep -top {top}; memory_map; flatten; opt_clean; setundef -zero; "
                  f"techmap; opt -fast; abc -g AND; aigmap; write_aiger -zinit {side}.aig")
        subprocess.run(["yosys", "-q", "-p", script], cwd=work, check=True)
    print(f"{row['id']} comparing the logic of {top} {' '.join(params)}", flush=True)
    result = subprocess.run(["yosys-abc", "-c", "cec gold.aig gate.aig"], cwd=work,
                            capture_output=True, text=True)
    print(result.stdout, end="", flush=True)
    return 0 if result.returncode == 0 and "Networks are equivalent" in result.stdout else 1


def prove(args):
    """Prove a mutant equivalent to the product on one module, with eqy or across cycles."""
    row = next(row for row in read_table() if row["id"] == args.id)
    words = row["test"].split(":", 1)[1].split()
    sequential = args.sequential or "--sequential" in words
    logic_only = "--cec" in words
    words = [word for word in words if word not in ("--sequential", "--cec")]
    top, params = words[0], words[1:]
    root = os.getcwd()
    work = os.path.join(root, "build", "mutants", row["id"] + "-eqy")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, side))
    target = os.path.join(work, "gate", row["file"][len("rtl/"):])
    with open(target) as handle:
        lines = handle.readlines()
    old = lines[int(row["line"]) - 1]
    lines[int(row["line"]) - 1] = old[:len(old) - len(old.lstrip())] + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    with open(os.path.join(root, "rtl", "bsl_common.f")) as handle:
        files = [line.strip()[len("rtl/"):] for line in handle if line.strip().startswith("rtl/")]
    if logic_only:
        code = prove_cec(row, top, params, work, files)
        print(f"{row['id']} {'PROVED EQUIVALENT' if code == 0 else 'NOT PROVED'}")
        return code
    if sequential:
        code = prove_sequential(row, top, params, work, files)
        print(f"{row['id']} {'PROVED EQUIVALENT' if code == 0 else 'NOT PROVED'}")
        return code
    with open(os.path.join(work, "mutant.eqy"), "w") as handle:
        for side in ("gold", "gate"):
            handle.write(f"[{side}]\n{read_side(side, top, params, files)}\n")
            handle.write(f"prep -top {top}\nmemory_map\n\n")
        handle.write("[strategy simple]\nuse sat\ndepth 1\n")
    result = subprocess.run(["eqy", "-f", "mutant.eqy"], cwd=work)
    print(f"{row['id']} {'PROVED EQUIVALENT' if result.returncode == 0 else 'NOT PROVED'}")
    return result.returncode


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows for one unit")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--first-id", type=int, default=1,
                             help="lowest id to use, above every id that has left the table")
    draw_parser.add_argument("--kind", choices=["control", "data"],
                             help="draw from one kind only, to keep the halves even")
    draw_parser.add_argument("files", nargs="+")
    run_parser = commands.add_parser("run", help="run rows against their tests")
    run_parser.add_argument("--units", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=0,
                            help="test bugs run at once, all cores if 0")
    run_parser.add_argument("ids", nargs="*")
    prove_parser = commands.add_parser("prove", help="prove one row equivalent")
    prove_parser.add_argument("id")
    prove_parser.add_argument("--sequential", action="store_true",
                              help="prove equal outputs in every cycle after a reset, not equal registers")
    args = parser.parse_args()
    if args.command == "prove":
        return prove(args)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
