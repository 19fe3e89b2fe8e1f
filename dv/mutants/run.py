#!/usr/bin/env python3

import argparse
import concurrent.futures
import csv
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).resolve().parent / "mutants.tsv"
FILELIST = "rtl/gv_msm.f"
GENERATED = {"gv_curve_pkg.sv"}
SKIP_COPY = shutil.ignore_patterns(".git", "build", "__pycache__", "obj_dir")

# Lines that hold no logic of their own
STRUCTURE = re.compile(
    r"^(begin|end|else|end else|end else begin|else begin|endcase|endgenerate|endfunction|endmodule|"
    r"endpackage|always_comb|always_comb begin|always_ff @\(.*\)( begin)?|\);|\) \(|\)|default: ;|"
    r"(end )?(begin )?: \w+|end : \w+|end else begin : \w+|begin : \w+|if \(!rst_ni\) begin|#\(|[})\],;]+)$")
DECLARATION = re.compile(
    r"^(input|output|inout|parameter|module|package|import|`include|`define|typedef|function|"
    r"(logic|wire|bit|int|integer|genvar|[a-z_0-9]+_t|[a-z_0-9]+::[a-z_0-9]+_t)\b[^=]*;$)")
INSTANCE = re.compile(r"^(\w+(::\w+)?\s+(#\()?$|\w+\s+u_\w+\s*\($|\)\s*u_\w+\s*\($|\.\w+\s*\(\s*\w*\s*\),?)$")
COMPILE_ERROR = re.compile(r"(\.svh?:\d+(:\d+)?: error)|(^%Error: .*\.svh?:\d+)", re.MULTILINE)


def rtl_files(root):
    base = root / "rtl"
    files = []
    for line in (root / FILELIST).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("+", "-", "//")) and pathlib.Path(line).name not in GENERATED:
            files.append(base / line)
    return files


def candidate_lines(path):
    """Yields (number, text) of every line that carries logic in the simulated build."""
    skip_depth = 0
    block_comment = False
    macro_depth = 0
    in_typedef = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if block_comment:
            if "*/" in text:
                block_comment = False
            continue
        if text.startswith("/*"):
            block_comment = "*/" not in text
            continue
        code = text.split("//", 1)[0].strip()

        # Assertion-only and macro-library branches
        if skip_depth:
            if code.startswith(("`ifdef", "`ifndef")):
                skip_depth += 1
            elif code.startswith("`endif"):
                skip_depth -= 1
            elif code.startswith("`else") and skip_depth == 1:
                skip_depth = 0
            continue
        if code in ("`ifndef SYNTHESIS", "`ifdef GV_ASAP7_MACROS"):
            skip_depth = 1
            continue
        if code.startswith("`"):
            if code.startswith("`GV_"):
                macro_depth = code.count("(") - code.count(")")
            continue
        if macro_depth > 0:
            macro_depth += code.count("(") - code.count(")")
            continue

        # Enum and struct members
        if in_typedef:
            in_typedef = not code.startswith("}")
            continue
        if code.startswith("typedef") and code.endswith("{"):
            in_typedef = True
            continue

        # Lint sinks for unused bits
        if re.match(r"^(assign )?unused\w*\s*=", code):
            continue

        if not code or STRUCTURE.match(code) or DECLARATION.match(code) or INSTANCE.match(code):
            continue
        yield number, raw


def assertion_blocks(path):
    """Line numbers inside `ifdef GV_ASSERT_ON blocks."""
    inside = set()
    depth = 0
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        code = raw.strip()
        if depth:
            inside.add(number)
            if code.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif code.startswith("`endif"):
                depth -= 1
        elif code.startswith("`ifdef GV_ASSERT_ON"):
            depth = 1
    return inside


def list_candidates(root):
    # Lines of assertion blocks stay in the list and are only marked, so that
    # the drawn order of the other lines does not move.
    for path in rtl_files(root):
        relative = path.relative_to(root)
        marked = assertion_blocks(path)
        for number, raw in candidate_lines(path):
            mark = "\t(assertion block, passed over)" if number in marked else ""
            print(f"{relative}:{number}\t{raw.strip()}{mark}")


def load_table():
    with TABLE.open() as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE)]
    for row in rows:
        row["cases"] = row["case"].split(",")
    return rows


def make_copy(source, target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(source, target, ignore=SKIP_COPY, symlinks=True)


def apply_mutant(copy, row):
    """Replaces old with new on the listed line, or fails if the line no longer holds old."""
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    old = row["old"]
    if number in assertion_blocks(path):
        return f"{row['file']}:{number} is inside an assertion block"
    if number > len(lines) or lines[number - 1].count(old) != 1:
        return f"{row['file']}:{number} does not hold the old text exactly once"
    lines[number - 1] = lines[number - 1].replace(old, row["new"])
    path.write_text("".join(lines))
    return ""


def builds(copy, log):
    cmd = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Irtl/include",
           "-F", FILELIST, "--top-module", "gv_msm"]
    with log.open("w") as handle:
        return subprocess.run(cmd, cwd=copy, stdout=handle, stderr=subprocess.STDOUT).returncode == 0


def run_case(copy, case, out, timeout):
    """Returns PASS, FAIL, TIMEOUT, BUILD or ERROR for one case."""
    cmd = [sys.executable, "dv/run_tests.py", "--case", case, "--out", str(out), "--jobs", "1",
           "--timeout", str(timeout)]
    result = subprocess.run(cmd, cwd=copy, capture_output=True, text=True)
    state = ""
    for line in result.stdout.splitlines():
        fields = line.split()
        if len(fields) >= 2 and fields[1] == case:
            state = fields[0]
            if "no result within" in line:
                return "TIMEOUT", line.strip()
            detail = line.strip()
    log = out / case / "run.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    if COMPILE_ERROR.search(text) or "case generation failed" in result.stdout:
        return "BUILD", "build or case generation error"
    if state == "PASS":
        return "PASS", ""
    if state in ("FAIL", "KNOWN"):
        return "FAIL", detail
    tail = (result.stdout + result.stderr).strip().splitlines()
    return "ERROR", tail[-1] if tail else "no result"


def check_mutant(row, source, work, timeout):
    start = time.time()
    copy = work / row["id"] / "repo"
    make_copy(source, copy)
    problem = apply_mutant(copy, row)
    if problem:
        return row, "NOT APPLIED", problem, time.time() - start
    if not builds(copy, work / row["id"] / "lint.log"):
        return row, "BUILD ERROR", "the mutant does not elaborate", time.time() - start
    for case in row["cases"]:
        state, detail = run_case(copy, case, work / row["id"] / "tests", timeout)
        if state == "FAIL":
            return row, "KILLED", f"{case}: {detail}", time.time() - start
        if state != "PASS":
            return row, state, f"{case}: {detail}", time.time() - start
    return row, "SURVIVED", ", ".join(row["cases"]), time.time() - start


def check_baseline(source, work, cases, timeout, jobs):
    """Every killing case must pass on the unmutated copy, or a kill means nothing."""
    copy = work / "baseline" / "repo"
    make_copy(source, copy)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_case, copy, case, work / "baseline" / "tests", timeout): case
                   for case in sorted(cases)}
        failures = []
        for future in concurrent.futures.as_completed(futures):
            state, detail = future.result()
            print(f"baseline {state:8} {futures[future]} {detail}".rstrip(), flush=True)
            if state != "PASS":
                failures.append(futures[future])
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--source", default=str(ROOT), help="repository to copy")
    parser.add_argument("--out", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per case")
    parser.add_argument("--id", action="append", default=[], help="run only these mutants")
    parser.add_argument("--candidates", action="store_true", help="list the candidate lines and stop")
    args = parser.parse_args()

    source = pathlib.Path(args.source).resolve()
    if args.candidates:
        list_candidates(source)
        return 0

    rows = load_table()
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    work = pathlib.Path(args.out).resolve()
    work.mkdir(parents=True, exist_ok=True)
    start = time.time()

    cases = {case for row in rows if row["waiver"] == "" for case in row["cases"]}
    failures = check_baseline(source, work, cases, args.timeout, args.jobs)
    if failures:
        print(f"baseline fails {', '.join(sorted(failures))}, so no kill can be judged")
        return 1

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(check_mutant, row, source, work, args.timeout) for row in rows if row["waiver"] == ""]
        for future in concurrent.futures.as_completed(futures):
            row, state, detail, seconds = future.result()
            results.append((row, state))
            print(f"{row['id']:4} {state:11} {row['file']}:{row['line']} ({seconds:.0f} s) {detail}", flush=True)

    waived = [row for row in rows if row["waiver"] != ""]
    for row in waived:
        print(f"{row['id']:4} WAIVED      {row['file']}:{row['line']} {row['waiver']}")
    killed = sum(1 for _, state in results if state == "KILLED")
    unkilled = sorted(row["id"] for row, state in results if state != "KILLED")
    names = f" ({' '.join(unkilled)})" if unkilled else ""
    print(f"mutants: {killed} killed, {len(waived)} waived, {len(unkilled)} not killed{names} "
          f"in {time.time() - start:.0f} s")
    return 1 if unkilled or len(waived) > 2 else 0


if __name__ == "__main__":
    sys.exit(main())
