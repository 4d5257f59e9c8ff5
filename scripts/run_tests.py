#!/usr/bin/env python3
import argparse
import concurrent.futures
import heapq
import itertools
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

# Run kinds: the simulator from X, the simulator from a random start of one module (entries that
# name it), and Verilator, which starts every register from random values.
KINDS = ("sim", "sim-random", "vlt")
# The model's C++ is compiled at -O1, and its code that runs once at -O0. For the top this halved
# the compile time against the default -Os and slowed a run by less than a tenth, while -O0
# throughout made a full-size run more than three times slower. Functions are cut at 1,000
# statements, since the compiler's time grows faster than their length and Verilator writes them
# up to 20,000 long by default. ccache, where installed, compiles Verilator's own library once for
# all builds.
VERILATOR_BUILD = ("verilator --binary --timing --assert --x-initial unique --x-assign unique "
                   "-j {jobs} --output-split-cfuncs 1000 --quiet -MAKEFLAGS OPT_FAST=-O1 "
                   "-MAKEFLAGS OPT_SLOW=-O0 {objcache}-f {files} --top-module {top} -Mdir {dir} "
                   "-o simv")
# Verilator stops at its first $error unless the error limit is raised, and then exits 0 after
# errors, so its log is read for them.
VERILATOR_RUN = ("{dir}/simv +verilator+seed+{seed} +verilator+rand+reset+2 "
                 "+verilator+error+limit+1000 +seed={seed} {plusargs}")
VERILATOR_ERROR = re.compile(r"%Error")
VERILATOR_INFO = "-Info:"  # such as the note that names +verilator+error+limit at each $error
TEMPLATES = {"sim": ("SIM_BUILD_CMD", "SIM_RUN_CMD"),
             "sim-random": ("SIM_RANDOM_BUILD_CMD", "SIM_RANDOM_RUN_CMD")}

# Results: PASS, FAIL (the test ran and failed), and the ones that are never a verdict of the
# test itself: BUILD, TIMEOUT, CRASH, NOTOOL, NOPASS (exit 0 without a PASS line).

# KNOWN ISSUES
# A line is "name[.kind[.sSEED]] /pattern/ reason", and the file's header gives the rule.
KNOWN_LINE = re.compile(r"(\S+)\s+/((?:[^/\\]|\\.)+)/\s+(\S.*)")
KNOWN_KEY = re.compile(r"(\w+)(?:\.(sim|sim-random|vlt)(?:\.s(\d+))?)?")
ERROR_WORD = re.compile(r"\berror\b", re.IGNORECASE)
ERROR_COUNT = re.compile(r"FAIL [^:]*: (?:[^:,]*, )?\d+ errors\b")


def parse_seeds(text):
    """Seeds as 1,5 or 1-24, or None if the text is not such a list."""
    seeds = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        if not (first.isdigit() and (last.isdigit() or not last)):
            return None
        seeds.extend(range(int(first), int(last or first) + 1))
    return seeds


def parse_test(entry):
    fields = entry.split(":")
    if len(fields) not in (4, 5):
        sys.exit(f"bad test entry {entry!r}: expected name:top:file list:seeds[:options]")
    name, top, files, seeds = fields[:4]
    test = {"name": name, "top": top, "files": files, "plusargs": [], "random_start": None}
    test["seeds"] = parse_seeds(seeds)
    if test["seeds"] is None:
        sys.exit(f"bad test entry {entry!r}: seeds must be numbers")
    for option in fields[4].split(",") if len(fields) == 5 else []:
        if re.fullmatch(r"\+\S+", option):
            test["plusargs"].append(option)
        elif re.fullmatch(r"random-start=\w+", option):
            test["random_start"] = option.partition("=")[2]
        else:
            sys.exit(f"bad test entry {entry!r}: option {option!r} is neither +plusarg nor "
                     "random-start=MODULE")
    return test


def read_known(path):
    known = []
    if not path:
        return known
    for number, line in enumerate(open(path), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = KNOWN_LINE.fullmatch(line)
        key = KNOWN_KEY.fullmatch(match.group(1)) if match else None
        if not key:
            sys.exit(f"{path}:{number}: expected name[.kind[.sSEED]] /pattern/ reason")
        try:
            pattern = re.compile(match.group(2))
        except re.error as problem:
            sys.exit(f"{path}:{number}: bad pattern: {problem}")
        name, kind, seed = key.groups()
        known.append({"line": number, "key": match.group(1), "name": name, "kind": kind,
                      "seed": int(seed) if seed else None, "pattern": pattern,
                      "reason": match.group(3), "used": False, "runs": 0, "passed": 0})
    return known


def failure_lines(log):
    """The lines a known issue must match: error lines up to the first FAIL line, and that line
    unless it only counts errors. None if the log has no FAIL line."""
    lines = []
    for line in open(log, errors="replace").read().splitlines()[1:]:
        if line.startswith("FAIL"):
            if not ERROR_COUNT.match(line):
                lines.append(line)
            return lines
        if ERROR_WORD.search(line) and not line.startswith(VERILATOR_INFO):
            lines.append(line)
    return None


def excuse(entries, result, log):
    """The entries that together excuse a run, or an empty list and the first line they leave."""
    if result != "FAIL":
        return [], f"result {result}"
    lines = failure_lines(log)
    if not lines:
        return [], "no FAIL line" if lines is None else "no error line"
    used = set()
    for line in lines:
        matching = [index for index, entry in enumerate(entries) if entry["pattern"].search(line)]
        if not matching:
            return [], line.strip()[:160]
        used.update(matching)
    return [entries[index] for index in sorted(used)], ""


def source_bytes(path, root, depth=0):
    """Bytes of the sources that a file list names, nested lists included; the build's cost."""
    total = 0
    try:
        words = open(os.path.join(root, path)).read().split()
    except OSError:
        return 0
    for index, word in enumerate(words):
        if word in ("-f", "-F") and index + 1 < len(words) and depth < 8:
            total += source_bytes(words[index + 1], root, depth + 1)
        elif word.endswith((".sv", ".v", ".svh")) and os.path.exists(os.path.join(root, word)):
            total += os.path.getsize(os.path.join(root, word))
    return total


def run(command, cwd, log, timeout):
    """Returns the exit code, or None on a time-out."""
    for part in re.split(r"&&|\|\||[;|]", command):
        tool = (shlex.split(part) or [""])[0]
        if tool and shutil.which(tool) is None and not os.path.exists(os.path.join(cwd, tool)):
            with open(log, "w") as handle:
                handle.write(f"tool not found: {tool}\n")
            return -1000
    with open(log, "w") as handle:
        handle.write(f"$ {command}\n")
        handle.flush()
        # Each command leads a process group of its own, so a time-out ends its children too.
        process = subprocess.Popen(["bash", "-o", "pipefail", "-c", command], cwd=cwd,
                                   stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def judge(code, log, errors=None):
    if code is None:
        return "TIMEOUT", ""
    if code == -1000:
        return "NOTOOL", ""
    lines = open(log, errors="replace").read().splitlines()
    passes = [line for line in lines if line.startswith("PASS")]
    fails = [line for line in lines if line.startswith("FAIL")]
    reported = [line for line in lines[1:] if errors and errors.search(line)]
    if code < 0 or code >= 128:
        return "CRASH", f"exit {code}"
    if fails or code != 0 or reported:
        return "FAIL", fails[0] if fails else reported[0] if reported else f"exit {code}"
    if not passes:
        return "NOPASS", ""
    return "PASS", passes[-1]


def first_error(log):
    for line in open(log, errors="replace").read().splitlines()[1:]:
        if "error" in line.lower():
            return line.strip()[:160]
    return ""


class Build:
    """One build of a top and file list in one kind of run, shared by every test that uses it."""

    def __init__(self, kind, test, args):
        self.kind, self.top, self.files = kind, test["top"], test["files"]
        self.module = test["random_start"] if kind == "sim-random" else None
        self.seed = test["seeds"][0] if kind == "sim-random" else None
        label = "-".join(str(part) for part in (kind, self.top, self.files, self.module,
                                                self.seed) if part is not None)
        self.folder = os.path.abspath(os.path.join(args.out, "build",
                                                   re.sub(r"[^\w.-]+", "_", label)))
        self.label = f"{kind} {self.top} {self.files}" + (
            f" (random start of {self.module}, seed {self.seed})" if self.module else "")
        self.runs = []
        self.cost = min(args.build_jobs, args.jobs) if kind == "vlt" else 1
        self.size = source_bytes(self.files, args.root)
        if kind == "vlt":
            self.build_template, self.run_template = VERILATOR_BUILD, VERILATOR_RUN
        else:
            names = TEMPLATES[kind]
            missing = [name for name in names if not os.environ.get(name)]
            if missing:
                sys.exit(f"{' and '.join(missing)} not set (make sets them)")
            self.build_template, self.run_template = (os.environ[name] for name in names)

    def fields(self, **extra):
        values = {"files": self.files, "top": self.top, "dir": self.folder, "module": self.module,
                  "seed": self.seed}
        values.update(extra)
        return {key: shlex.quote(str(value)) for key, value in values.items()
                if value is not None}

    def build(self, args):
        os.makedirs(self.folder, exist_ok=True)
        log = os.path.join(self.folder, "build.log")
        start = time.time()
        objcache = "-MAKEFLAGS OBJCACHE=ccache " if shutil.which("ccache") else ""
        code = run(self.build_template.format(jobs=args.build_jobs, objcache=objcache,
                                              **self.fields()), args.root, log,
                   args.build_timeout)
        result, _ = judge(code, log)
        if result not in ("PASS", "NOPASS"):
            result = result if result in ("NOTOOL", "TIMEOUT") else "BUILD"
        else:
            result = "PASS"
        return result, time.time() - start, log

    def run(self, test, seed, args):
        folder = os.path.abspath(os.path.join(args.out, test["name"], self.kind))
        os.makedirs(folder, exist_ok=True)
        log = os.path.join(folder, f"seed{seed}.log")
        plusargs = " ".join(shlex.quote(plusarg) for plusarg in test["plusargs"])
        command = self.run_template.format(plusargs=plusargs, **self.fields(seed=seed))
        start = time.time()
        code = run(command, args.root, log, args.timeout)
        result, figures = judge(code, log, VERILATOR_ERROR if self.kind == "vlt" else None)
        return result, time.time() - start, (figures if result in ("PASS", "FAIL") else log), log


def check_templates(builds):
    for build in builds.values():
        for name, template in (("build", build.build_template), ("run", build.run_template)):
            if build.module and "{module}" not in template:
                sys.exit(f"the {build.kind} {name} command has no {{module}}")
        if any(test["plusargs"] for test, _ in build.runs) and \
                "{plusargs}" not in build.run_template:
            sys.exit(f"the {build.kind} run command has no {{plusargs}}")


def schedule(builds, args):
    """Runs every build, then the runs of each build that succeeded, on args.jobs cores.

    A Verilator build takes args.build_jobs cores, anything else one. The simulator's builds take
    seconds and go first, then Verilator's, the largest first, and then the runs. A waiting build
    is never overtaken, so the long builds begin early."""
    order = itertools.count()
    ready = [((0, build.kind == "vlt", -build.size, next(order)), "build", build, None)
             for build in builds.values()]
    heapq.heapify(ready)
    free, running = args.jobs, {}
    build_results, run_results = [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        while ready or running:
            while ready:
                _, step, build, work = ready[0]
                cost = build.cost if step == "build" else 1
                if cost > free:
                    break
                heapq.heappop(ready)
                free -= cost
                job = (pool.submit(build.build, args) if step == "build" else
                       pool.submit(build.run, work[0], work[1], args))
                running[job] = (step, build, work, cost)
            done, _ = concurrent.futures.wait(running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                step, build, work, cost = running.pop(job)
                free += cost
                if step == "build":
                    result, seconds, log = job.result()
                    build_results.append((build, result, seconds, log))
                    print(f"build {result:<7} {seconds:7.1f} s  {build.label}", flush=True)
                    for test, seed in build.runs:
                        if result == "PASS":
                            heapq.heappush(ready, ((1, next(order)), "run", build, (test, seed)))
                        else:
                            run_results.append((test["name"], build.kind, seed, result, 0.0,
                                                f"{log}: {first_error(log)}", log))
                else:
                    test, seed = work
                    run_results.append((test["name"], build.kind, seed) + job.result())
    return build_results, run_results


def main():
    parser = argparse.ArgumentParser(description="Runs tests in the simulator and in Verilator.")
    parser.add_argument("tests", nargs="*", help="name:top:file list:seeds[:options]")
    parser.add_argument("--root", default=".", help="folder the file lists are read from")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--known", help="known issues file")
    parser.add_argument("--only", help="comma-separated test names")
    parser.add_argument("--seeds", help="seeds that replace every test's own, such as 1,5 or 1-24")
    parser.add_argument("--simulators", default=",".join(KINDS),
                        help="kinds of run: " + ", ".join(KINDS))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="cores in use at once")
    parser.add_argument("--build-jobs", type=int, default=2, help="cores of one Verilator build")
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds a run")
    parser.add_argument("--build-timeout", type=int, default=900)
    parser.add_argument("--json", help="write the results here")
    args = parser.parse_args()
    args.jobs = max(1, args.jobs)

    tests = [parse_test(entry) for entry in args.tests]
    if args.seeds:
        seeds = parse_seeds(args.seeds)
        if seeds is None:
            sys.exit(f"bad seed list {args.seeds!r}")
        for test in tests:
            test["seeds"] = seeds
    names = [test["name"] for test in tests]
    repeated = sorted({name for name in names if names.count(name) > 1})
    if repeated:
        sys.exit(f"test named twice: {', '.join(repeated)}")
    if args.only:
        wanted = args.only.split(",")
        unknown = set(wanted) - set(names)
        if unknown:
            sys.exit(f"no such test: {', '.join(sorted(unknown))}")
        tests = [test for test in tests if test["name"] in wanted]
    if not tests:
        sys.exit("no test to run")
    kinds = args.simulators.split(",")
    if set(kinds) - set(KINDS):
        sys.exit(f"unknown kind of run: {', '.join(sorted(set(kinds) - set(KINDS)))}")
    known = read_known(args.known)

    # BUILDS
    # Every test and seed of one top and file list runs against one build of each kind; a random
    # start runs once, with the first seed, and builds of its own.
    builds = {}
    for test in tests:
        for kind in kinds:
            if kind == "sim-random" and not test["random_start"]:
                continue
            build = Build(kind, test, args)
            build = builds.setdefault(build.folder, build)
            seeds = test["seeds"][:1] if kind == "sim-random" else test["seeds"]
            build.runs.extend((test, seed) for seed in seeds)
    check_templates(builds)
    if any(build.kind == "vlt" for build in builds.values()) and not shutil.which("ccache"):
        print("ccache not found: every Verilator build compiles its own runtime library")
    start = time.time()
    build_results, results = schedule(builds, args)
    order = {(name, kind): index for index, (name, kind) in
             enumerate(itertools.product([test["name"] for test in tests], KINDS))}
    results.sort(key=lambda row: (order[row[0], row[1]], row[2]))

    # SUMMARY
    print(f"\n{'build':<9} {'seconds':>7}  {'runs':>4}  top and file list")
    for build, result, seconds, log in sorted(build_results, key=lambda row: -row[2]):
        print(f"{result:<9} {seconds:7.1f}  {len(build.runs):>4}  {build.label}"
              + ("" if result == "PASS" else f"  ({log})"))
    passed, failed, listed = 0, 0, []
    print(f"\n{'test':<16} {'kind':<10} {'seed':>4}  {'result':<8} {'seconds':>7}  figures")
    for index, (name, kind, seed, result, seconds, figures, log) in enumerate(results):
        print(f"{name:<16} {kind:<10} {seed:>4}  {result:<8} {seconds:7.1f}  {figures}")
        entries = [entry for entry in known if entry["name"] == name
                   and entry["kind"] in (None, kind) and entry["seed"] in (None, seed)]
        for entry in entries:
            entry["runs"] += 1
            entry["passed"] += result == "PASS"
        used, unmatched = excuse(entries, result, log) if entries else ([], "")
        results[index] = (name, kind, seed, result, seconds, figures,
                          [entry["line"] for entry in used])
        if result == "PASS":
            passed += 1
            if entries:
                print(f"  passed, though known issue line "
                      f"{', '.join(str(entry['line']) for entry in entries)} names it")
        elif used:
            for entry in used:
                entry["used"] = True
            listed.append(f"{name}.{kind}.s{seed} ("
                          + "; ".join(entry["reason"] for entry in used) + ")")
        else:
            failed += 1
            if entries:
                print(f"  not the known issue of line "
                      f"{', '.join(str(entry['line']) for entry in entries)}: {unmatched}")
    if args.json:
        with open(args.json, "w") as handle:
            json.dump([dict(zip(("name", "simulator", "seed", "result", "seconds", "figures",
                                 "known"), row)) for row in results], handle, indent=1)
    with open(os.path.join(args.out, "builds.json"), "w") as handle:
        json.dump([{"build": build.label, "result": result, "seconds": round(seconds, 1),
                    "runs": len(build.runs), "log": log}
                   for build, result, seconds, log in build_results], handle, indent=1)

    # A line that excuses none of the runs it names fails the target, as does one naming no test
    stale = [entry for entry in known if entry["name"] not in names
             or entry["runs"] and not entry["used"]]
    for entry in stale:
        print(f"known issue {entry['key']} (line {entry['line']}) excuses no run: "
              + ("no such test" if entry["name"] not in names else
                 "every run it names passed" if entry["passed"] == entry["runs"] else
                 "the runs it names failed otherwise"))
    if listed:
        print("known issues, reported without failing the target: " + "; ".join(listed))
    print(f"test: {passed} passed, {failed} failed, {len(listed)} known issues, "
          f"{len(stale)} stale known-issue lines, {len(build_results)} builds, "
          f"{time.time() - start:.0f} s on {args.jobs} cores")
    return 1 if failed or stale else 0


if __name__ == "__main__":
    sys.exit(main())
