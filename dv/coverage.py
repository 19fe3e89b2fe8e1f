#!/usr/bin/env python3
"""Runs test cases under Verilator with coverage and reports line, branch and cover points of one block."""

import argparse
import collections
import heapq
import json
import os
import pathlib
import re
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

KINDS = {"v_line": "line", "v_branch": "branch", "v_user": "user"}
UNITS = {
    "msm": ("host", "ingest", "recode", "sched", "fmul", "finv", "padd", "reduce", "lib"),
    "ntt": ("host", "fetch", "xpose", "scale", "core", "check", "store", "setup", "lib"),
}
WAIVER_FILES = {"msm": "coverage_waivers.txt", "ntt": "coverage_waivers_ntt.txt"}
SUITES = {"msm": "ci", "ntt": "ntt"}
# The host unit of gv_ntt also holds its job, descriptor, register and ring files
NTT_HOST = ("host", "job", "desc", "regs")
WAIVERS = ROOT / "dv" / WAIVER_FILES["msm"]
BLOCK = "msm"
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
BUILD_ENV = dict(os.environ)


# CASES
def build_key(path, case):
    """Cases with the same top, file lists and defines share one Verilator build."""
    return run_tests.build_options(run_tests.sim_command(case, path, ROOT / "build", "verilator"))


def top_of(key):
    return key[key.index("--top") + 1]


def check_data(data):
    """Empty when the file is a whole coverage file, else what is wrong with it."""
    if not data.exists() or data.stat().st_size == 0:
        return "no coverage data written"
    with data.open(errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1 and line != HEADER:
                return f"{data.name} does not start with '{HEADER}'"
            if number > 1 and not POINT.match(line):
                return f"{data.name}:{number} cannot be parsed"
    return ""


def run_case(path, case, out, group_dir, built, timeout):
    """Runs one case, building the group's binary when built is false.

    Returns the name, a state (PASS, FAIL, BUILD, DATA, TIMEOUT or GEN), a
    detail line, the seconds taken and the CPU seconds of the build and run.
    """
    name = case["name"]
    work = out / "cases" / name
    work.mkdir(parents=True, exist_ok=True)
    data = work / "coverage.dat"
    data.unlink(missing_ok=True)
    binary = group_dir / "obj" / f"V{top_of(build_key(path, case))}"
    start = time.time()
    with (work / "run.log").open("w") as log:
        if not run_tests.generate(path, case, work, log):
            return name, "GEN", "case generation failed", time.time() - start, 0.0
        cmd = run_tests.sim_command(case, path, work, "verilator")
        cmd[cmd.index("--build") + 1] = str(group_dir)
        plusargs = [cmd[i + 1] for i, word in enumerate(cmd) if word == "--plusarg"]
        if built:
            cmd = [str(binary), f"+verilator+seed+{case.get('seed', 1)}", "+verilator+rand+reset+2",
                   "+verilator+error+limit+1000", f"+verilator+coverage+file+{data}"] + plusargs
        else:
            cmd.insert(1, "--coverage")
            (group_dir / "coverage.dat").unlink(missing_ok=True)
        log.write(" ".join(cmd) + "\n")
        log.flush()
        code, cpu = run_tests.simulate(cmd, log, timeout, folder=work, env=BUILD_ENV)
    seconds = time.time() - start
    (work / "cpu.txt").write_text(f"{cpu:.1f}\n")
    if code is None:
        return name, "TIMEOUT", f"no result within {timeout} s", seconds, cpu
    if not built:
        if not binary.exists():
            return name, "BUILD", f"Verilator build failed, see {group_dir / 'verilator_build.log'}", seconds, cpu
        if (group_dir / "coverage.dat").exists():
            (group_dir / "coverage.dat").rename(data)

    lines = [line.strip() for line in (work / "run.log").read_text(errors="replace").splitlines()]
    passed, detail = run_tests.judge(code, lines)
    problem = check_data(data)
    if problem:
        return name, "DATA", f"{problem} ({detail})", seconds, cpu
    if not passed:
        return name, "FAIL", detail, seconds, cpu
    return name, "PASS", "", seconds, cpu


class Scheduler:
    """Runs the cases on a fixed number of threads, costliest work first.

    The cheapest case of each group builds its binary, so that the costly
    cases of the group start as early as possible. A builder ranks by the
    costliest case it unlocks.
    """

    def __init__(self, groups, out, group_dirs, timeout, record):
        self.groups = groups
        self.out = out
        self.group_dirs = group_dirs
        self.timeout = timeout
        self.record = record
        self.lock = threading.Condition()
        self.queue = []
        self.pending = 0
        self.order = 0
        for key, members in groups.items():
            members.sort(key=lambda item: item[1].get("cost", 1))
            rank = max(case.get("cost", 1) for _, case in members) + 1
            self.push(rank, key, members[0], False)

    def push(self, rank, key, member, built):
        self.order += 1
        heapq.heappush(self.queue, (-rank, self.order, key, member, built))
        self.pending += 1

    def worker(self):
        while True:
            with self.lock:
                while not self.queue and self.pending:
                    self.lock.wait()
                if not self.queue:
                    return
                _, _, key, (path, case), built = heapq.heappop(self.queue)
            try:
                result = run_case(path, case, self.out, self.group_dirs[key], built, self.timeout)
            except Exception as error:  # noqa: BLE001, a crash of one case must not stop the others
                result = (case["name"], "BUILD" if not built else "ERROR", f"runner error: {error}", 0.0, 0.0)
            with self.lock:
                self.record(result)
                if not built:
                    for later_path, later_case in self.groups[key][1:]:
                        if result[1] == "BUILD":
                            self.record((later_case["name"], "BUILD", "its group's build failed", 0.0, 0.0))
                        else:
                            self.push(later_case.get("cost", 1), key, (later_path, later_case), True)
                self.pending -= 1
                self.lock.notify_all()

    def run(self, jobs):
        threads = [threading.Thread(target=self.worker) for _ in range(jobs)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


# EXCLUSIONS
def squeeze(text):
    return " ".join(text.split())


def load_waivers():
    """Exclusions as (kind, file, first, last, reason), found by the text of their lines.

    A span starts at the one line of the file whose text is the first text, and
    ends at the next line, from there on, whose text is the last text. Its
    length must still be the length written for it, so that code added inside
    a span or a changed line fails the check instead of being excluded.
    """
    waivers, problems = [], []
    if not WAIVERS.exists():
        return waivers, [f"{WAIVERS.relative_to(ROOT)} is missing"]
    for number, raw in enumerate(WAIVERS.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        place = f"{WAIVERS.name}:{number}"
        fields = raw.split("\t")
        if len(fields) != 6:
            problems.append(f"{place}: needs six tab-separated fields (kind, file, first, last, lines, reason)")
            continue
        kind, source, first, last, length, reason = (field.strip() for field in fields)
        if kind not in ("line", "branch", "any", "cover"):
            problems.append(f"{place}: kind '{kind}' is not line, branch, any or cover")
            continue
        if len(reason.split()) < 4:
            problems.append(f"{place}: the reason must be written out")
            continue
        path = ROOT / source
        if not path.exists():
            problems.append(f"{place}: {source} does not exist")
            continue
        lines = [squeeze(line) for line in path.read_text().splitlines()]
        starts = [index for index, line in enumerate(lines, 1) if line == squeeze(first)]
        if len(starts) != 1:
            problems.append(f"{place}: {source} holds the first line '{first}' {len(starts)} times, not once")
            continue
        low = starts[0]
        ends = [index for index, line in enumerate(lines[low - 1:], low) if line == squeeze(last or first)]
        if not ends:
            problems.append(f"{place}: {source} holds no line '{last}' after line {low}")
            continue
        high = ends[0]
        if not length.isdigit() or high - low + 1 != int(length):
            problems.append(f"{place}: the span of {source} is now lines {low} to {high} "
                            f"({high - low + 1} lines, written as {length}); read it again before changing it")
            continue
        waivers.append((kind, source, low, high, reason))
    return waivers, problems


def waiver_of(key, waivers):
    kind, source, line = key[0], key[1], key[2]
    for index, (w_kind, w_source, low, high, _) in enumerate(waivers):
        # A cover point is only ever excluded by a waiver of its own kind.
        matches = (w_kind == "cover") if kind == "user" else (w_kind in (kind, "any"))
        if matches and source == w_source and low <= line <= high:
            return index
    return None


# COVERAGE DATA
def parse_point(text):
    fields = {}
    for item in text.split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            fields[key] = value
    return fields


def load_points(merged):
    """Coverage points of the block's rtl/ files, merged over instances and builds, and the unparsed lines."""
    points = collections.defaultdict(int)
    problems = []
    for number, line in enumerate(merged.read_text(errors="replace").splitlines(), 1):
        if number == 1 and line == HEADER:
            continue
        match = POINT.match(line)
        if not match:
            problems.append(f"{merged.name}:{number} cannot be parsed")
            continue
        fields = parse_point(match.group(1))
        page = fields.get("page", "").split("/")[0]
        if page not in KINDS:
            problems.append(f"{merged.name}:{number} has an unknown kind of point '{page}'")
            continue
        source = fields.get("f", "")
        if "/rtl/" not in "/" + source:
            continue
        source = source[source.index("rtl/"):] if not source.startswith("rtl/") else source
        if not in_block(source, BLOCK):
            continue
        key = (KINDS[page], source, int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""))
        points[key] += int(match.group(2))
    return points, problems


def ntt_sources():
    """The rtl/ files of the gv_ntt build, read from its file list."""
    sources = set()
    for line in (ROOT / "rtl" / "gv_ntt.f").read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("+", "-", "#", "//")):
            sources.add("rtl/" + line)
    return sources


def in_block(source, block):
    if block == "msm":
        return not source.startswith("rtl/ntt/")
    return source.startswith("rtl/ntt/") or (source.startswith("rtl/lib/") and source in ntt_sources())


def unit_of(source):
    parts = source.split("/")
    if BLOCK == "ntt" and parts[1] == "ntt":
        word = parts[-1].removeprefix("gv_ntt_").split("_")[0].split(".")[0]
        word = "host" if word in NTT_HOST else word
        return word if word in UNITS["ntt"] else "top"
    return parts[1] if len(parts) > 2 and parts[1] in UNITS[BLOCK] else "top"


def cover_name(key):
    line = (ROOT / key[1]).read_text().splitlines()[key[2] - 1] if (ROOT / key[1]).exists() else ""
    match = re.search(r"`GV_COVER\((\w+)", line)
    return match.group(1) if match else key[4] or "cover point"


def report(points, waivers, threshold, missed_out):
    table = collections.defaultdict(lambda: [0, 0])
    excluded = collections.Counter()
    missed = []
    for key, count in sorted(points.items()):
        index = waiver_of(key, waivers)
        if index is not None:
            excluded[index] += 1
            continue
        for group in (unit_of(key[1]), "total"):
            table[(group, key[0])][0] += count > 0
            table[(group, key[0])][1] += 1
        if count == 0:
            missed.append(key)

    def cell(group, kind):
        hit, total = table[(group, kind)]
        return f"{100.0 * hit / total:6.1f}% {hit:5d}/{total:<5d}" if total else f"{'-':>7} {'':11}"

    print(f"{'unit':8} {'line':>20} {'branch':>20} {'cover points':>20}")
    for group in [u for u in UNITS[BLOCK] + ("top",) if any(table[(u, k)][1] for k in KINDS.values())] + ["total"]:
        print(f"{group:8} {cell(group, 'line'):>20} {cell(group, 'branch'):>20} {cell(group, 'user'):>20}")

    failures = []
    for index, (kind, source, low, high, reason) in enumerate(waivers):
        print(f"excluded {excluded[index]:4d} {kind} points of {source}:{low}-{high}, {reason}")
        if excluded[index] == 0:
            failures.append(f"the exclusion of {source}:{low}-{high} excludes no point")
    with missed_out.open("w") as handle:
        for kind, source, line, column, comment in missed:
            handle.write(f"{kind:6} {source}:{line} {comment}\n")
    print(f"points never hit: {len(missed)}, listed in {missed_out}")
    for key in missed:
        if key[0] == "user":
            print(f"cover point never reached: {cover_name(key)} at {key[1]}:{key[2]}")

    figures = []
    for kind, label in (("line", "lines"), ("branch", "branches"), ("user", "cover points")):
        hit, total = table[("total", kind)]
        figures.append(f"{label} {100.0 * hit / max(total, 1):.1f}% ({hit} of {total})")
    print(f"measured on the {BLOCK} files of rtl/: " + ", ".join(figures))

    for kind in ("line", "branch"):
        hit, total = table[("total", kind)]
        if total == 0:
            failures.append(f"no {kind} coverage points found")
        elif 100.0 * hit / total < threshold:
            failures.append(f"{kind} coverage {100.0 * hit / total:.1f}% is under {threshold}%")
    hit, total = table[("total", "user")]
    if total == 0:
        failures.append("no cover points found")
    elif hit < total:
        failures.append(f"{total - hit} of {total} cover points never reached")
    return failures


def select(cases, out):
    """Prints the fewest builds, and then the fewest cases, that hit every point the selected cases hit.

    Greedy set cover on the hit points, weighed by processor time (cpu.txt of
    each case). The case that built its group's binary carries the build's
    time, which a case of that group pays when it is the first one taken.
    """
    hits, cpu, group_of, build = {}, {}, {}, collections.defaultdict(float)
    for path, case in cases:
        name = case["name"]
        work = out / "cases" / name
        if check_data(work / "coverage.dat"):
            print(f"FAIL {name} has no coverage data to select from")
            return 1
        points, _ = load_points(work / "coverage.dat")
        hits[name] = {point for point, count in points.items() if count}
        seconds = float((work / "cpu.txt").read_text()) if (work / "cpu.txt").exists() else 0.0
        group_of[name] = build_key(path, case)
        log = (work / "run.log").read_text(errors="replace").splitlines()
        if any(line.startswith(str(run_tests.SIM)) and " --coverage " in line for line in log):
            build[group_of[name]] = seconds
            seconds = 0.0
        cpu[name] = seconds
    everything = set().union(*hits.values())
    print(f"{len(everything)} points hit by {len(cases)} cases of {len(set(group_of.values()))} builds")

    def label(key):
        return " ".join(word for word in key if "=" in word) or top_of(key)

    def cover(items, points_of, cost_of):
        left, chosen = set(everything), []
        while left:
            best = max(items, key=lambda item: len(points_of(item) & left) / max(cost_of(item, chosen), 1.0))
            chosen.append(best)
            yield best, len(points_of(best) & left), cost_of(best, chosen[:-1])
            left -= points_of(best)

    groups = sorted(set(group_of.values()))
    members = {key: [name for name in hits if group_of[name] == key] for key in groups}
    group_hits = {key: set().union(*(hits[name] for name in members[key])) for key in groups}
    print("builds:")
    for key, new, seconds in cover(groups, group_hits.get,
                                   lambda key, _: build[key] + sum(cpu[name] for name in members[key])):
        print(f"  {label(key):50} {new:5d} new points, {seconds:6.0f} s CPU, {len(members[key])} cases")
    print("cases:")
    for name, new, seconds in cover(list(hits), hits.get, lambda name, chosen: cpu[name] + (
            build[group_of[name]] if all(group_of[other] != group_of[name] for other in chosen) else 0.0)):
        print(f"  {name:50} {new:5d} new points, {seconds:6.0f} s CPU, {label(group_of[name])}")
    return 0


def main():
    global BLOCK, WAIVERS
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(UNITS), default="msm",
                        help="msm: rtl/ outside rtl/ntt, ntt: rtl/ntt and the rtl/lib files of the gv_ntt build")
    parser.add_argument("--suite", action="append", default=[],
                        help="the suites to run, ci for msm and ntt for ntt when none is given")
    parser.add_argument("--case", action="append", default=[])
    parser.add_argument("--out", default="", help="build/coverage for msm, build/coverage_ntt for ntt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds per case")
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="compile jobs of each Verilator build, when 0 one under GV_SIM_SLOTS and else "
                             "the cores shared out over --jobs")
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--report-only", action="store_true", help="merge and report the data of an earlier run")
    parser.add_argument("--select", action="store_true",
                        help="print the fewest builds and cases that hit every point of an earlier run")
    args = parser.parse_args()

    BLOCK = args.block
    WAIVERS = ROOT / "dv" / WAIVER_FILES[BLOCK]
    start = time.time()
    cores = os.cpu_count() or 2
    # A build holds one shared slot, so it compiles on one core when the slots are in use
    shared = 1 if run_tests.SLOTS else max(1, cores // max(args.jobs, 1))
    BUILD_ENV["SIM_BUILD_JOBS"] = str(args.build_jobs or shared)
    out = pathlib.Path(args.out or ROOT / "build" / ("coverage" if BLOCK == "msm" else "coverage_ntt")).resolve()
    out.mkdir(parents=True, exist_ok=True)
    waivers, failures = load_waivers()
    known = run_tests.load_known()
    results = []
    totals = {"cpu": 0.0}

    def record(result):
        name, state, detail, seconds, cpu = result
        results.append((name, state, detail))
        totals["cpu"] += cpu
        shown = state
        if state == "FAIL" and name in known:
            shown = "KNOWN"
        elif state == "PASS" and name in known:
            shown = "PASS (listed as a known issue)"
        print(f"{shown:6} {name} ({seconds:.0f} s, {cpu:.0f} s CPU) {detail}".rstrip(), flush=True)

    cases = run_tests.load_cases(args.suite or [SUITES[BLOCK]], set(args.case))
    if not cases:
        print("no test case selected")
        return 1
    if args.select:
        return select(cases, out)
    if not args.report_only:
        for stale in (out / "cases").glob("*/coverage.dat"):
            stale.unlink()
        groups = collections.OrderedDict()
        for path, case in cases:
            groups.setdefault(build_key(path, case), []).append((path, case))
        group_dirs = {key: out / "builds" / f"b{index}" for index, key in enumerate(groups)}
        (out / "builds.json").write_text(json.dumps({str(d): list(k) for k, d in group_dirs.items()}, indent=1))
        print(f"{len(cases)} cases in {len(groups)} builds, {args.jobs} at a time", flush=True)
        Scheduler(groups, out, group_dirs, args.timeout, record).run(args.jobs)

    # Only the data of the selected cases is merged, and each must have its file
    data = []
    for _, case in cases:
        path = out / "cases" / case["name"] / "coverage.dat"
        problem = check_data(path)
        if problem:
            if args.report_only:
                failures.append(f"{case['name']}: {problem}")
        else:
            data.append(path)
    if not data:
        print("FAIL no coverage data")
        return 1
    merged = out / "merged.dat"
    merge = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(d) for d in data],
                           stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if merge.returncode != 0 or not merged.exists():
        print(merge.stdout)
        print("FAIL verilator_coverage could not merge the coverage data")
        return 1
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
                    str(merged)], stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    print(f"merged {len(data)} runs into {merged}")
    points, problems = load_points(merged)
    failures += problems
    failures += report(points, waivers, args.threshold, out / "missed.txt")

    failed = sorted(name for name, state, _ in results if state != "PASS" and not (state == "FAIL" and name in known))
    known_failed = sorted(name for name, state, _ in results if state == "FAIL" and name in known)
    if known_failed:
        print(f"known issues, failing as listed in {run_tests.KNOWN.relative_to(ROOT)}: {', '.join(known_failed)}")
    if failed:
        failures.append(f"cases that failed, did not build or left no coverage data under Verilator: "
                        f"{', '.join(failed)}")
    if not args.report_only:
        print(f"build and run CPU time: {totals['cpu']:.0f} s")
    for failure in failures:
        print(f"FAIL {failure}")
    print(f"coverage {'passed' if not failures else 'failed'} in {time.time() - start:.0f} s")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
