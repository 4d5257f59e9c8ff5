#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import hashlib
import json
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile

TABLE = "dv/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status", "waiver"]
MAX_WAIVERS = 2

# Lines that hold no logic of their own
SKIPPED = re.compile(r"^\s*($|//|`|module\b|endmodule\b|input\b|output\b|inout\b|parameter\b|"
                     r"localparam\b|logic\b|typedef\b|function\b|endfunction\b|task\b|import\b|"
                     r"genvar\b|int\b|bit\b|leaf_t\b|group_t\b|end\b|begin\b|else\s*begin\b|"
                     r"\)|\.|endcase\b|default\b)")
CONTROL = re.compile(r"\b(if|case|unique|priority)\b|==|!=|<(?![<=])|>|&&|\|\||\?|state|"
                     r"enable|_en\b|valid|ready|take|push|pop|_we\b|_re\b")


def matching_paren(text, open_index):
    depth = 0
    for index in range(open_index, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return index
    return None


def paren_depth(text, index):
    return text[:index].count("(") - text[:index].count(")")


def faults(code, source):
    """Every (operator, new code) that the fixed operator list makes of one line of code."""
    found = []

    def each(name, pattern, replace, keep=lambda match: True):
        for match in re.finditer(pattern, code):
            if keep(match):
                found.append((name, code[:match.start()] + replace(match) + code[match.end():]))

    each("== to !=", r"==", lambda m: "!=")
    each("!= to ==", r"!=", lambda m: "==")
    each("< to <=", r"(?<![<])<(?![<=])", lambda m: "<=")
    each("<= to <", r"<=", lambda m: "<", lambda m: paren_depth(code, m.start()) > 0)
    each("> to >=", r"(?<![-=>])>(?![>=])", lambda m: ">=")
    each(">= to >", r">=", lambda m: ">")
    each("&& to ||", r"&&", lambda m: "||")
    each("|| to &&", r"\|\|", lambda m: "&&")
    each("& to |", r"(?<![&])&(?![&])", lambda m: "|")
    each("| to &", r"(?<![|])\|(?![|])", lambda m: "&")
    each("+1 to -1", r"\+ 1'b1", lambda m: "- 1'b1")
    each("+1 to +0", r"\+ 1'b1", lambda m: "+ 1'b0")
    each("-1 to +1", r"- 1'b1", lambda m: "+ 1'b1")
    each("constant bit flip", r"1'b[01]", lambda m: "1'b1" if m.group() == "1'b0" else "1'b0")
    each("constant bit flip", r"(?<![\w'])'[01]\b", lambda m: "'1" if m.group() == "'0" else "'0")
    each("drop a negation", r"!(?!=)", lambda m: "")
    # A swap on the left of an assignment would only make a second driver, and x_nxt read in its
    # own assignment is mostly the same as x_r after the default, so both are left out.
    target = re.match(r"(assign\s+)?([\w\[\]. :+\-]+?)\s*<?=(?!=)", code)
    right, written = (target.end(), target.group(2).strip()) if target else (0, "")
    each("swap _nxt and _r", r"\b(\w+)_nxt\b", lambda m: m.group(1) + "_r",
         lambda m: m.start() >= right and re.search(rf"\b{m.group(1)}_r\b", source))
    each("swap _nxt and _r", r"\b(\w+)_r\b", lambda m: m.group(1) + "_nxt",
         lambda m: m.start() >= right and re.search(rf"\b{m.group(1)}_nxt\b", source) and
         not written.startswith(m.group(1) + "_nxt"))
    each("drop a term", r"\s*(&&|\|\|)\s*(!?[\w.]+(\[[^\]]*\])?|\([^()]*\))", lambda m: "")
    for match in re.finditer(r"\bif \(", code):
        close = matching_paren(code, match.end() - 1)
        if close is not None:
            inner = code[match.end():close]
            found.append(("invert a condition",
                          code[:match.end()] + f"!({inner})" + code[close:]))
    return [(name, new) for name, new in found if new != code]


def candidate_lines(path):
    """Line numbers of logic outside assertion blocks, split into control and other lines."""
    source = open(path).read()
    control, other = [], []
    in_checks = 0
    for number, line in enumerate(source.splitlines(), 1):
        stripped = line.strip()
        if re.match(r"`ifndef SYNTHESIS\b", stripped) or in_checks and stripped.startswith("`if"):
            in_checks += 1
        elif in_checks and stripped.startswith("`endif"):
            in_checks -= 1
        code = line.split("//")[0]
        # Generate conditions test parameters alone, so their faults are mostly equivalent.
        if (in_checks or SKIPPED.match(code) or "$" in code or "assert" in code or
                re.search(r"begin\s*:\s*g_|\bgenvar\b", code)):
            continue
        if faults(code.strip(), source):
            (control if CONTROL.search(code) else other).append(number)
    return control, other


def seeded_shuf(numbers, count, seed):
    """Picks count of the numbers with shuf, fed by a byte stream made from the seed."""
    if count <= 0 or not numbers:
        return []
    with tempfile.TemporaryDirectory() as folder:
        stream = os.path.join(folder, f"random-{seed}.bin")
        with open(stream, "wb") as handle:
            for block in range(1 << 14):
                handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
        picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={stream}"],
                                input="\n".join(map(str, numbers)) + "\n", capture_output=True,
                                text=True, check=True).stdout.split()
    return picked


def read_table(path):
    comments, rows = [], []
    for line in open(path).read().splitlines():
        if line.startswith("#") or not line.strip():
            comments.append(line)
        elif line.split("\t")[0] == "id":
            continue
        else:
            fields = line.split("\t") + [""] * len(COLUMNS)
            rows.append(dict(zip(COLUMNS, fields[:len(COLUMNS)])))
    return comments, rows


def write_table(path, comments, rows):
    with open(path, "w") as handle:
        for line in comments:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def unit_files(unit):
    """The unit's own files: rtl/ero_UNIT.sv and its submodules rtl/ero_UNIT_*.sv."""
    files = [f"rtl/ero_{unit}.sv"] + sorted(glob.glob(f"rtl/ero_{unit}_*.sv"))
    return [path for path in files if os.path.exists(path) and not path.endswith("_pkg.sv")]


def draw(args):
    files = args.files or unit_files(args.unit)
    missing = [path for path in files if not os.path.exists(path)]
    if missing or not files:
        sys.exit(f"no file {' '.join(missing) or f'rtl/ero_{args.unit}.sv'}")
    comments, rows = read_table(args.table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    sources, control, other = {}, [], []
    for path in files:
        sources[path] = open(path).read()
        lines_control, lines_other = candidate_lines(path)
        control += [f"{path}:{number}" for number in lines_control if (path, number) not in taken]
        other += [f"{path}:{number}" for number in lines_other if (path, number) not in taken]
    wanted_control = (args.count + 1) // 2 if args.control is None else args.control
    control_count = min(len(control), wanted_control)
    other_count = min(len(other), args.count - control_count)
    control_count = min(len(control), args.count - other_count)
    picked = (seeded_shuf(control, control_count, args.seed) +
              seeded_shuf(other, other_count, args.seed + 1))
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    comments.append(f"# draw {args.unit}: {len(picked)} rows, {control_count} in control logic, "
                    f"seed {args.seed}, from {' '.join(files)}")
    for place in picked:
        path, number = place.rsplit(":", 1)
        number = int(number)
        code = sources[path].splitlines()[number - 1].split("//")[0].strip()
        name, new = random.Random(f"{args.seed}:{path}:{number}").choice(
            faults(code, sources[path]))
        rows.append({"id": f"M{next_id:03d}", "unit": args.unit, "file": path,
                     "line": str(number), "old": code, "new": new, "test": args.test or args.unit,
                     "status": "new", "waiver": ""})
        print(f"M{next_id:03d} {path}:{number} ({name}): {code}  ->  {new}")
        next_id += 1
    write_table(args.table, comments, rows)


def apply(row, folder):
    """Plants the row's fault in the copy of rtl/ under folder; returns an error or None."""
    target = os.path.join(folder, row["file"])
    lines = open(target).read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].split("//")[0].strip() != row["old"]:
        same = [index for index, line in enumerate(lines)
                if line.split("//")[0].strip() == row["old"]]
        if len(same) != 1:
            return "line gone"
        number = same[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(target, "w").write("\n".join(lines))
    return None


def run_row(row, tests, known_tests, args):
    """Plants one row's fault in a copy and runs its test; returns the status and any problem."""
    folder = os.path.join(args.out, row["id"])
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(folder, "rtl"))
    os.symlink(os.path.abspath("dv"), os.path.join(folder, "dv"))
    problem = None if row["test"] in known_tests else f"no test {row['test']}"
    problem = problem or apply(row, folder)
    status = "new"
    # The simulator runs first, and Verilator, from a random start state, only on a survivor. A
    # row with a waiver or a proof was seen to survive both already, so it runs in the simulator
    # alone to keep the stage short.
    simulators = ("sim",) if row["waiver"] else ("sim", "vlt")
    for simulator in simulators if problem is None else ():
        report = os.path.join(folder, f"results-{simulator}.json")
        subprocess.run([sys.executable, "scripts/run_tests.py", "--root", folder, "--out",
                        os.path.join(folder, "test"), "--only", row["test"], "--simulators",
                        simulator, "--jobs", "2", "--timeout", str(args.timeout), "--json",
                        report] + tests, stdout=subprocess.DEVNULL)
        results = {entry["result"] for entry in json.load(open(report))} if os.path.exists(
            report) else {"no results"}
        if results & {"BUILD", "NOTOOL", "no results"}:
            problem = f"build error in {simulator}"
        elif results & {"FAIL", "NOPASS"}:
            status = "killed"
        elif results & {"TIMEOUT", "CRASH"}:
            problem = f"wall-clock time-out or crash in {simulator}"
        else:
            status = "survived"
        if status != "survived":
            break
    return status, problem


def plant(args):
    """Copies rtl/ to OUT/rtl with one row's fault planted, for an equivalence proof of it."""
    _, rows = read_table(args.table)
    row = next((row for row in rows if row["id"] == args.id), None)
    if row is None:
        sys.exit(f"no row {args.id} in {args.table}")
    shutil.rmtree(os.path.join(args.out, "rtl"), ignore_errors=True)
    shutil.copytree("rtl", os.path.join(args.out, "rtl"))
    problem = apply(row, args.out)
    if problem:
        sys.exit(f"{row['id']}: {problem}")
    return 0


def run(args):
    comments, rows = read_table(args.table)
    # A note that starts with "proof:" records an equivalence proof, which is not a waiver.
    waivers = [row for row in rows if row["waiver"] and not row["waiver"].startswith("proof:")]
    selected = [row for row in rows if not args.units or row["unit"] in args.units]
    tests = args.tests.split()
    known_tests = {entry.split(":")[0] for entry in tests}
    errors = []
    if len(waivers) > MAX_WAIVERS:
        errors.append(f"{len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
    if args.units and not selected:
        errors.append(f"no mutant in the table for {' '.join(args.units)}")
    # Mutants run side by side, each on two cores.
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        jobs = {pool.submit(run_row, row, tests, known_tests, args): row for row in selected}
        for job in concurrent.futures.as_completed(jobs):
            row = jobs[job]
            status, problem = job.result()
            row["status"] = "error" if problem else status
            if problem:
                errors.append(f"{row['id']}: {problem}")
            verdict = row["status"] + (f" (waived: {row['waiver']})" if row["waiver"] and
                                       row["status"] == "survived" else "")
            print(f"{row['id']}  {row['file']}:{row['line']}  {row['test']:<10} {verdict}",
                  flush=True)
    errors.sort()
    write_table(args.table, comments, rows)

    killed = sum(row["status"] == "killed" for row in selected)
    survived = [row for row in selected if row["status"] == "survived"]
    unwaived = [row["id"] for row in survived if not row["waiver"]]
    for error in errors:
        print(f"mutants: {error}")
    if unwaived:
        print(f"mutants: survivors without a waiver: {' '.join(unwaived)}")
    proved = sum(row["waiver"].startswith("proof:") for row in survived)
    print(f"mutants: {killed} killed, {len(survived)} survived "
          f"({len(survived) - len(unwaived) - proved} waived, {proved} proved equivalent), "
          f"{len(errors)} errors")
    return 1 if errors or unwaived else 0


def main():
    parser = argparse.ArgumentParser(description="Draws and runs one-line RTL mutants.")
    parser.add_argument("--table", default=TABLE)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append N mutants of the unit's files")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("seed", type=int)
    draw_parser.add_argument("--test", help="test that should catch them (default: UNIT)")
    draw_parser.add_argument("--files", nargs="+",
                             help="files to draw from (default: rtl/ero_UNIT.sv and its "
                             "submodules rtl/ero_UNIT_*.sv)")
    draw_parser.add_argument("--control", type=int,
                             help="rows in control logic (default: half, rounded up)")
    run_parser = commands.add_parser("run", help="run the mutants of the given units, or all")
    run_parser.add_argument("units", nargs="*")
    run_parser.add_argument("--tests", default=os.environ.get("TESTS", ""),
                            help="test entries as make test takes them")
    run_parser.add_argument("--timeout", type=int, default=300)
    run_parser.add_argument("--out", default="build/mutants", help="folder of the mutated copies")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                            help="cores in use at once")
    plant_parser = commands.add_parser("plant", help="copy rtl/ to OUT/rtl with one row planted")
    plant_parser.add_argument("id")
    plant_parser.add_argument("--out", required=True, help="folder of the mutated copy")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "plant": plant}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
