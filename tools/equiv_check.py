#!/usr/bin/env python3
"""Proves a unit's routed netlist equal to its RTL with eqcheck, against a reference written by
gatesyn ref, and writes a one-line verdict. Exits 0 on a proof and 1 on anything else."""

import argparse
import json
import re
import resource
import shutil
import subprocess
import sys
import time
from pathlib import Path

# Findings of gatesyn ref that name values the text leaves open. Only a unit with one of these
# may take an x of the reference as a don't-care (golden_x: dont_care), and only when asked.
DONT_CARE_KINDS = ("x", "undriven", "full_case", "parallel_case")
# Findings that the reference cannot stand for: no reference, three-state drivers and latches,
# which the RTL never has.
REFUSED_KINDS = ("stop", "z", "latch")
# Findings that only name what is in the design
NAME_KINDS = ("wire", "memory", "module", "file", "box")

# An instance in the netlist: cell, name and the opening of its pins
CELL_LINE = re.compile(r"^\s*(?!module\b)[A-Za-z_][A-Za-z0-9_]*\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(")

EXIT_MEANINGS = {
    1: "not equivalent",
    2: "no answer",
    3: "the routed netlist was refused",
    4: "the job, a library or the reference was refused",
    5: "the checker could not run",
}


def read_findings(path):
    findings = {}
    for line in path.read_text().splitlines():
        words = line.split(None, 1)
        if not words or words[0].startswith(("/*", "#")):
            continue
        findings.setdefault(words[0], []).append(words[1] if len(words) > 1 else "")
    return findings


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def run(command, log, cwd=None, timeout=None):
    with open(log, "w") as output:
        return subprocess.run(command, stdout=output, stderr=subprocess.STDOUT, cwd=cwd,
                              timeout=timeout, check=False).returncode


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--layout", type=Path, required=True, help="the unit's layout folder")
    parser.add_argument("--stages", type=Path, required=True, help="synthesize -stages folder")
    parser.add_argument("--library-dir", required=True)
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--parameter", action="append", default=[])
    parser.add_argument("--cell-lib", action="append", default=[])
    parser.add_argument("--macro-lib", action="append", default=[])
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--dont-care", action="store_true",
                        help="an x of the reference may take any value that serves")
    parser.add_argument("--budget-s", type=int, required=True)
    parser.add_argument("--memory-gb", type=int, required=True)
    parser.add_argument("sources", nargs="+")
    args = parser.parse_args()

    unit = args.unit
    layout = args.layout.resolve()
    netlist = layout / "results" / "asap7" / unit / "base" / "6_final.v"
    verdict_file = layout / "equivalence.txt"
    # eqcheck refuses paths through links and inputs in its own folder, so it runs in the real
    # folder, with every input copied one folder below.
    work = layout / "equivalence"
    inputs = work / "in"

    def verdict(passed, text):
        line = f"{unit}: {'equivalent' if passed else 'NOT PROVED'}: {text}"
        verdict_file.write_text(line + "\n")
        print(line)
        return 0 if passed else 1

    if not netlist.is_file():
        return verdict(False, f"no routed netlist {netlist}")
    if not (args.stages / "hints.lec").is_file():
        return verdict(False, f"no stages of synthesis in {args.stages}")
    shutil.rmtree(work, ignore_errors=True)
    inputs.mkdir(parents=True)

    # REFERENCE
    reference = inputs / "ref.v"
    command = ["gatesyn", "ref", "--top", unit, "--ignore-assertions",
               "-y", args.library_dir, "+libext+.sv", "-o", str(reference),
               "--findings", str(inputs / "ref.findings")]
    for lib in args.cell_lib + args.macro_lib:
        command += ["--lib", lib]
    for define in args.define:
        command += ["-D", define]
    for parameter in args.parameter:
        command += ["-G", parameter]
    if run(command + args.sources, work / "ref.log") != 0 or not reference.is_file():
        return verdict(False, f"the reference was not written, see {work / 'ref.log'}")
    findings = read_findings(inputs / "ref.findings")
    refused = [kind for kind in REFUSED_KINDS if kind in findings]
    if refused:
        return verdict(False, f"the reference has {', '.join(refused)}, see {inputs / 'ref.findings'}")
    open_values = {kind: len(findings[kind]) for kind in DONT_CARE_KINDS if kind in findings}
    if args.dont_care and not open_values:
        return verdict(False, "don't-care asked for, but the reference leaves no value open")
    (work / "findings.txt").write_text("".join(
        f"{kind} {place}\n" for kind, places in sorted(findings.items())
        if kind not in NAME_KINDS for place in places))

    # INPUTS
    shutil.copy(netlist, inputs / "net.v")
    cells = sum(1 for line in netlist.open() if CELL_LINE.match(line))
    shutil.copytree(args.stages, inputs / "stages")

    # JOB
    boxes = "in/ref.v.boxes"
    job = [
        "input_paths:",
        f"  - {quoted(['in/ref.v', boxes])}",
        f"  - {quoted(['in/net.v', boxes])}",
        f"verilog_design1_top: '{unit}'",
        f"verilog_design2_top: '{unit}'",
        f"liberty_files: {quoted(args.cell_lib + args.macro_lib)}",
        "mode: replace",
        f"golden_x: {'dont_care' if args.dont_care else 'free'}",
        "coarse_cells: true",
        "clock: ['i_clk']",
        "hints: ['in/stages']",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.budget_s}",
        f"budget_rss_gb: {args.memory_gb}",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
    ]
    (work / "job.yaml").write_text("\n".join(job) + "\n")

    # CHECK
    # The budget ends the search with exit 2. The time-out behind it only catches a checker that
    # does not stop.
    start = time.monotonic()
    try:
        code = run(["eqcheck", "--config", "job.yaml"], work / "eqcheck.out", cwd=work,
                   timeout=args.budget_s + 600)
    except subprocess.TimeoutExpired:
        return verdict(False, f"the checker did not stop within {args.budget_s + 600} s")
    seconds = time.monotonic() - start
    peak_gb = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 2**20
    try:
        report = json.loads((work / "report.json").read_text())
        peak_gb = max(peak_gb, report["resources"]["peak_rss_mb"] / 1024)
    except (OSError, KeyError, TypeError, ValueError):
        report = None
    figures = f"{cells} cells, {seconds:.0f} s, {peak_gb:.1f} GB peak"
    if code != 0:
        meaning = EXIT_MEANINGS.get(code, "unknown exit code")
        return verdict(False, f"exit {code} ({meaning}), {figures}, see {work / 'eqcheck.log'}")
    try:
        proved = report["verdict"] == "EQUIVALENT" and report["exit_code"] == 0
        compared = report["comparison"]["compare_points_compared"]
    except (KeyError, TypeError) as error:
        return verdict(False, f"exit 0, but the report is missing or unreadable: {error!r}")
    if not proved:
        return verdict(False, f"exit 0, but the report says {report['verdict']}")
    counts = ", ".join(f"{kind} {count}" for kind, count in open_values.items())
    if args.dont_care:
        values = f", values the RTL leaves open taken as don't-care ({counts})"
    elif open_values:
        values = f", values the RTL leaves open held free ({counts})"
    else:
        values = ""
    return verdict(True, f"{compared} points, mode replace{values}, {figures}")


if __name__ == "__main__":
    sys.exit(main())
