#!/usr/bin/env python3
"""Runs the ci cases under Verilator with coverage and reports line, branch and cover points of rtl/."""

import argparse
import collections
import concurrent.futures
import json
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

WAIVERS = ROOT / "dv" / "coverage_waivers.txt"
KINDS = {"v_line": "line", "v_branch": "branch", "v_user": "user"}
UNITS = ("host", "ingest", "recode", "sched", "fmul", "finv", "padd", "reduce", "lib")


def build_key(case):
    if case.get("kind") == "unit":
        return ("unit", case["top"], tuple(case["filelists"]), tuple(case.get("defines", [])))
    build = case["build"]
    return ("top", build["curve"], build["window_bits"], build["batch_max"])


def prepare(path, case, work, log):
    if case.get("kind") == "unit":
        return True
    gen = subprocess.run([sys.executable, str(ROOT / "dv" / "model" / "gen_case.py"), str(path), str(work / "data")],
                         stdout=log, stderr=subprocess.STDOUT, cwd=ROOT)
    return gen.returncode == 0


def run_case(path, case, out, group_dir, built, timeout):
    """Builds the group's binary with the first case, and runs later cases on that binary."""
    work = out / "cases" / case["name"]
    work.mkdir(parents=True, exist_ok=True)
    data = work / "coverage.dat"
    data.unlink(missing_ok=True)
    start = time.time()
    with (work / "run.log").open("w") as log:
        if not prepare(path, case, work, log):
            return case["name"], False, "case generation failed", time.time() - start
        cmd = run_tests.sim_command(case, path, work, "verilator")
        cmd[cmd.index("--build") + 1] = str(group_dir)
        plusargs = [cmd[i + 1] for i, word in enumerate(cmd) if word == "--plusarg"]
        if built:
            binary = group_dir / "obj" / f"V{case.get('top', 'tb_gv_msm')}"
            cmd = [str(binary), f"+verilator+seed+{case.get('seed', 1)}", "+verilator+rand+reset+2",
                   "+verilator+error+limit+1000", f"+verilator+coverage+file+{data}"] + plusargs
        else:
            cmd.insert(1, "--coverage")
        log.write(" ".join(cmd) + "\n")
        log.flush()
        try:
            sim = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return case["name"], False, f"no result within {timeout} s", time.time() - start
    if not built and (group_dir / "coverage.dat").exists():
        (group_dir / "coverage.dat").rename(data)
    lines = [line.strip() for line in (work / "run.log").read_text(errors="replace").splitlines()]
    passed = sim.returncode == 0 and any(line in run_tests.PASS_MARKS for line in lines)
    passed = passed and not any(line.startswith("TEST FAILED") for line in lines)
    detail = next((line for line in lines if line.startswith(("TEST FAILED", "FAIL", "%Error", "Error"))), "")
    if not data.exists():
        passed, detail = False, detail or "no coverage data written"
    if not passed and not detail:
        detail = f"exit {sim.returncode}, no pass line"
    return case["name"], passed, detail, time.time() - start


def parse_point(text):
    fields = {}
    for item in text.split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            fields[key] = value
    return fields


def load_points(merged):
    """Coverage points of rtl/, merged over instances and builds."""
    points = collections.defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in merged.read_text(errors="replace").splitlines():
        match = pattern.match(line)
        if not match:
            continue
        fields = parse_point(match.group(1))
        kind = KINDS.get(fields.get("page", "").split("/")[0])
        source = fields.get("f", "")
        if kind is None or "/rtl/" not in "/" + source:
            continue
        source = source[source.index("rtl/"):] if not source.startswith("rtl/") else source
        key = (kind, source, int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""))
        points[key] += int(match.group(2))
    return points


def load_waivers():
    waivers = []
    if not WAIVERS.exists():
        return waivers, []
    problems = []
    for number, line in enumerate(WAIVERS.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3 or len(parts[2]) < 10:
            problems.append(f"{WAIVERS.name}:{number}: a waiver needs a kind, a place and a written reason")
            continue
        kind, place, reason = parts
        source, _, span = place.partition(":")
        low, _, high = span.partition("-")
        waivers.append((kind, source, int(low or 0), int(high or low or 10**9), reason))
    return waivers, problems


def waived(key, waivers):
    kind, source, line = key[0], key[1], key[2]
    return any((w_kind in (kind, "any")) and source == w_source and low <= line <= high
               for w_kind, w_source, low, high, _ in waivers)


def unit_of(source):
    parts = source.split("/")
    return parts[1] if len(parts) > 2 and parts[1] in UNITS else "top"


def report(points, waivers, threshold, missed_out):
    table = collections.defaultdict(lambda: [0, 0])
    excluded = collections.Counter()
    missed = []
    for key, count in sorted(points.items()):
        if waived(key, waivers):
            excluded[key[0]] += 1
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
    for group in [u for u in UNITS + ("top",) if any(table[(u, k)][1] for k in KINDS.values())] + ["total"]:
        print(f"{group:8} {cell(group, 'line'):>20} {cell(group, 'branch'):>20} {cell(group, 'user'):>20}")
    print(f"excluded by {WAIVERS.name}: " + ", ".join(f"{excluded[k]} {k}" for k in KINDS.values()))
    with missed_out.open("w") as handle:
        for kind, source, line, column, comment in missed:
            handle.write(f"{kind:6} {source}:{line} {comment}\n")
    print(f"points never hit: {len(missed)}, listed in {missed_out}")

    failures = []
    for kind in ("line", "branch"):
        hit, total = table[("total", kind)]
        if total == 0:
            failures.append(f"no {kind} coverage points found")
        elif 100.0 * hit / total < threshold:
            failures.append(f"{kind} coverage {100.0 * hit / total:.1f}% is under {threshold}%")
    hit, total = table[("total", "user")]
    if hit < total:
        failures.append(f"{total - hit} of {total} cover points never hit")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", action="append", default=[])
    parser.add_argument("--case", action="append", default=[])
    parser.add_argument("--out", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--report-only", action="store_true", help="merge and report the data of an earlier run")
    args = parser.parse_args()

    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    waivers, failures = load_waivers()
    known = run_tests.load_known()
    results = []

    if not args.report_only:
        cases = run_tests.load_cases(args.suite or ["ci"], set(args.case))
        if not cases:
            print("no test case selected")
            return 1
        groups = collections.OrderedDict()
        for path, case in sorted(cases, key=lambda item: -item[1].get("cost", 1)):
            groups.setdefault(build_key(case), []).append((path, case))
        group_dirs = {key: out / "builds" / f"b{index}" for index, key in enumerate(groups)}
        (out / "builds.json").write_text(json.dumps({str(d): list(map(str, k)) for k, d in group_dirs.items()},
                                                    indent=1))

        def record(result):
            name, passed, detail, seconds = result
            results.append((name, passed))
            state = "PASS" if passed else ("KNOWN" if name in known else "FAIL")
            print(f"{state:6} {name} ({seconds:.0f} s) {detail if not passed else ''}".rstrip(), flush=True)

        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            first = {pool.submit(run_case, *members[0], out, group_dirs[key], False, args.timeout): key
                     for key, members in groups.items()}
            later = []
            for future in concurrent.futures.as_completed(first):
                record(future.result())
                key = first[future]
                top = groups[key][0][1].get("top", "tb_gv_msm")
                binary = group_dirs[key] / "obj" / f"V{top}"
                for path, case in groups[key][1:]:
                    if binary.exists():
                        later.append(pool.submit(run_case, path, case, out, group_dirs[key], True, args.timeout))
                    else:
                        record((case["name"], False, "its build failed", 0.0))
            for future in concurrent.futures.as_completed(later):
                record(future.result())

    data = sorted((out / "cases").glob("*/coverage.dat"))
    if not data:
        print("no coverage data")
        return 1
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(d) for d in data], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
                    str(merged)], stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    print(f"merged {len(data)} runs into {merged}")
    failures += report(load_points(merged), waivers, args.threshold, out / "missed.txt")

    failed = [name for name, passed in results if not passed and name not in known]
    if failed:
        failures.append(f"cases failed under Verilator: {', '.join(sorted(failed))}")
    for failure in failures:
        print(f"FAIL {failure}")
    print("coverage " + ("passed" if not failures else "failed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
