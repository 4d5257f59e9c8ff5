#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

STAMP = re.compile(r"# generated-by: ")
ENDPOINT = re.compile(r"Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
ESTIMATE_PATH = re.compile(r"Path from (\S+) to (\S+): starts at .*, slack (-?[\d.]+)$")
ESTIMATE_TABLE = re.compile(r"\s+arrival\s+load\s+slew\s+pins\s+cell$|\s+-?[\d.]+\s+[\d.]+\s+[\d.]+\s+\d+\s+\S+ \(.*\)$")
ESTIMATE_HEAD = re.compile(r"Module \S+: period |Figures \(ps, fF\): |Times count from the edge |"
                           r"Operators that were built whole, |Cells have no names here: ")
ESTIMATE_OPERATOR = re.compile(r"\s+[\d.]+\s+-?[\d.]+\s+-?[\d.]+\s+\d+ bits, ")
FLOW_040 = re.compile(r"Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                      r"the clock of ([\d.]+) ps is (met with|missed by) (-?[\d.]+) ps")
# A build for speed finds its own period, and the estimate's paths are timed at that period.
FLOW_040_PERIOD = re.compile(r"Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                             r"the period comes to ([\d.]+) ps under a clock of ([\d.]+) ps")
MODULE = re.compile(r"=== (.+) ===$")
CELL_LINE = re.compile(r"\s+(\d+)\s+(-|[\d.]+)\s+(\S+)$")
MODULE_TOTAL = re.compile(r"\s+(\d+)\s+([\d.]+) cells$")
MODULE_MISC = re.compile(r"\s+\d+\s+- (ports|port bits|submodules|  \S+)$|\s+Chip area for (top )?module |"
                         r"\s+of which used for sequential elements: ")
MACRO = re.compile(r"fake(ram|regfile)")


class Unreadable(Exception):
    pass


def report_lines(folder, name):
    path = folder / name
    if not path.is_file():
        raise Unreadable(f"{name}: missing")
    lines = [line for line in path.read_text().splitlines() if line.strip() and not STAMP.match(line)]
    if not lines:
        raise Unreadable(f"{name}: empty")
    return lines


def read_results(folder):
    results = {}
    for line in report_lines(folder, "results.txt"):
        match = re.match(r"(cells|registers|area|worst slack|total negative slack|cpu|peak memory) (\S+)", line)
        if match:
            results[match.group(1)] = match.group(2)
        elif not line.startswith("slacks are by ideal clocks"):
            raise Unreadable(f"results.txt: {line}")
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        if key not in results:
            raise Unreadable(f"results.txt: no {key}")
    if results["worst slack"] == "none":
        raise Unreadable("results.txt: no path is timed")
    return results


def read_endpoints(folder, name):
    paths = []
    for line in report_lines(folder, name):
        match = ENDPOINT.match(line)
        if not match:
            raise Unreadable(f"{name}: {line}")
        paths.append((match.group(3), match.group(1), float(match.group(2))))
    return paths


def read_reset(folder):
    """Paths from the reset input, worst first, or None for a module without one."""
    if report_lines(folder, "reset_paths.txt") == ["no reset input"]:
        return None
    paths = read_endpoints(folder, "reset_paths.txt")
    if not paths:
        raise Unreadable("reset_paths.txt: no path")
    return paths


def slack_by_instance(endpoints):
    """Worst slack and failing endpoints under each kept instance of the top. A name such as
    u_unit/cell/D lies in u_unit, and cell/D or a port in the top itself."""
    instances = {}
    for _, end, slack in endpoints:
        instance = end.split("/")[0] if end.count("/") >= 2 else "(top)"
        worst, failing = instances.get(instance, (slack, 0))
        instances[instance] = (min(worst, slack), failing + (slack < 0))
    return instances


def read_estimate(folder):
    paths = []
    for line in report_lines(folder, "estimate.txt"):
        match = ESTIMATE_PATH.match(line)
        if match:
            paths.append((match.group(1), match.group(2), float(match.group(3))))
        elif not (ESTIMATE_TABLE.match(line) or ESTIMATE_HEAD.match(line) or ESTIMATE_OPERATOR.match(line)):
            raise Unreadable(f"estimate.txt: {line}")
    if not paths:
        raise Unreadable("estimate.txt: no path")
    return sorted(paths, key=lambda path: path[2])


def read_modules(folder):
    modules = {}
    module = None
    for line in report_lines(folder, "cells.txt"):
        if match := MODULE.match(line):
            module = modules.setdefault(match.group(1), {"macros": 0})
        elif module is None:
            raise Unreadable(f"cells.txt: {line}")
        elif match := MODULE_TOTAL.match(line):
            module["cells"], module["area"] = int(match.group(1)), float(match.group(2))
        elif match := CELL_LINE.match(line):
            if MACRO.match(match.group(3)):
                module["macros"] += int(match.group(1))
        elif not MODULE_MISC.match(line):
            raise Unreadable(f"cells.txt: {line}")
    for name, module in modules.items():
        if "cells" not in module:
            raise Unreadable(f"cells.txt: no total for {name}")
    return modules


def read_log(folder):
    log = folder / "synth.log"
    record = folder / "run.json"
    if not log.is_file() or not record.is_file():
        raise Unreadable("synth.log or run.json: missing")
    run = json.loads(record.read_text())
    if run.get("exit_code") != 0:
        raise Unreadable(f"run.json: the run ended with {run.get('exit_code')}")
    text = log.read_text()
    if re.search(r"^(ERROR|Warning): \[SDC-", text, re.M):
        raise Unreadable("synth.log: a constraint was not applied (SDC warning)")
    warnings = re.findall(r"^Warning: .*$", text, re.M)
    if match := FLOW_040.search(text):
        slack = float(match.group(6)) * (1 if match.group(5) == "met with" else -1)
        return slack, None, "[FLOW-042]" in text, warnings
    if match := FLOW_040_PERIOD.search(text):
        period = float(match.group(4))
        return float(match.group(5)) - period, period, "[FLOW-042]" in text, warnings
    raise Unreadable("synth.log: no result note")


def main():
    folder = Path(sys.argv[1])
    try:
        results = read_results(folder)
        endpoints = read_endpoints(folder, "paths.txt")
        instances = slack_by_instance(read_endpoints(folder, "endpoints.txt"))
        estimate = read_estimate(folder)
        modules = read_modules(folder)
        reset = read_reset(folder)
        estimate_slack, period, out_of_reach, warnings = read_log(folder)
    except (Unreadable, OSError, ValueError) as error:
        print(f"synthesis summary: {error}")
        return 1

    netlist_slack = float(results["worst slack"])
    # FLOW-040 can leave out a path that report_estimate lists, such as one to an output, so the
    # worse of the two stands. Paths timed at a period of the build's own gain what the clock adds.
    gain = estimate_slack if period is not None else 0.0
    estimate_slack = min(estimate_slack, estimate[0][2] + gain)
    lines = [
        f"cells {results['cells']}",
        f"registers {results['registers']}",
        f"area_um2 {results['area']}",
        f"estimate_worst_slack_ps {estimate_slack:.1f}",
        *([f"estimate_period_ps {period:.1f}"] if period is not None else []),
        f"netlist_worst_slack_ps {netlist_slack:.1f}",
        f"netlist_total_negative_slack_ps {float(results['total negative slack']):.1f}",
        (f"reset_worst_slack_ps {reset[0][2]:.1f}" if reset
         else "reset_worst_slack_ps none (no i_rst_n)"),
        "",
        "# Worst paths by the estimate of the layout: start, end, slack (ps)"
        + (f" at the period of {period:.1f} ps" if period is not None else ""),
        *[f"{start} {end} {slack:.1f}" for start, end, slack in estimate[:10]],
        "",
        "# Ten worst endpoints of the netlist, ideal clock: start, end, slack (ps)",
        *[f"{start} {end} {slack:.1f}" for start, end, slack in endpoints[:10]],
        "",
        "# Ten worst endpoints of the netlist from i_rst_n, ideal clock: start, end, slack (ps)",
        *[f"{start} {end} {slack:.1f}" for start, end, slack in (reset or [])[:10]],
        "",
        "# Netlist slack by instance: worst (ps), failing endpoints",
        *[f"{name} {worst:.1f} {failing}" for name, (worst, failing) in sorted(instances.items())],
        "",
        "# Modules: cells, area (um2) and macros, each without the kept modules inside it",
        *[f"{name} {module['cells']} {module['area']:.1f} {module['macros']}"
          for name, module in modules.items() if name != "design hierarchy"],
        "",
        "# Warnings of the run",
        *warnings,
    ]
    met = estimate_slack >= 0 and netlist_slack >= 0 and (reset is None or reset[0][2] >= 0)
    if out_of_reach:
        lines.append("The clock was out of reach, so the build aimed at a longer period.")
    lines.append(f"setup {'met' if met else 'VIOLATED'}")
    (folder / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
