#!/usr/bin/env python3

import argparse
import concurrent.futures
import csv
import json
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
MUTANTS = 30
MAX_WAIVED = 2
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
        body = [line for line in handle if not line.startswith("#")]
    rows = list(csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE))
    for row in rows:
        row["cases"] = row["case"].split(",")
    return rows


def squeeze(text):
    return " ".join(text.split())


def locate(root, row):
    """Line number of the mutant in the file under root, a problem and a note.

    The recorded number is only a hint, because other changes move lines. The
    line is the n-th of the lines that hold its whole text, as the occurrence
    column says, and the count of such lines must not have changed, or the
    choice would be a guess. When the line text is gone but the old text is
    still on exactly one line of the file, that line is taken and reported.
    """
    path = root / row["file"]
    if not path.exists():
        return 0, f"{row['file']} no longer exists", ""
    lines = path.read_text().splitlines()
    text = squeeze(row["text"])
    index, _, count = row["occurrence"].partition("/")
    matches = [number for number, line in enumerate(lines, 1) if squeeze(line) == text]
    note = ""
    if not matches:
        holders = [number for number, line in enumerate(lines, 1) if row["old"] in line]
        if len(holders) != 1:
            return 0, (f"{row['file']} no longer holds the line '{row['text']}', and the old text is on "
                       f"{len(holders)} lines, so the mutant must be redrawn"), ""
        number = holders[0]
        note = f"line text changed to '{squeeze(lines[number - 1])}'"
    elif len(matches) != int(count):
        places = ", ".join(map(str, matches))
        return 0, (f"{row['file']} holds the line '{row['text']}' {len(matches)} times (lines {places}) "
                   f"where the table expects {count}, so its occurrence must be set again"), ""
    else:
        number = matches[int(index) - 1]
    if lines[number - 1].count(row["old"]) != 1:
        return 0, f"{row['file']}:{number} does not hold the old text '{row['old']}' exactly once", ""
    if number in assertion_blocks(path):
        return 0, f"{row['file']}:{number} is inside an assertion block", ""
    return number, "", note


def occurrence(root, row, number):
    """Text and occurrence of the line, as the table writes them."""
    lines = (root / row["file"]).read_text().splitlines()
    text = squeeze(lines[number - 1])
    matches = [index for index, line in enumerate(lines, 1) if squeeze(line) == text]
    return text, f"{matches.index(number) + 1}/{len(matches)}"


def make_copy(source, target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(source, target, ignore=SKIP_COPY, symlinks=True)


def apply_mutant(copy, row, number):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"])
    path.write_text("".join(lines))


def builds(copy, log):
    # Optimizations are off, since they take a third of the time and decide nothing about elaboration.
    cmd = ["verilator", "--lint-only", "-O0", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Irtl/include",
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


def check_mutant(row, number, source, work, timeout):
    start = time.time()
    copy = work / row["id"] / "repo"
    make_copy(source, copy)
    apply_mutant(copy, row, number)
    if not builds(copy, work / row["id"] / "lint.log"):
        return row, "BUILD ERROR", "the mutant does not elaborate", time.time() - start
    for case in row["cases"]:
        state, detail = run_case(copy, case, work / row["id"] / "tests", timeout)
        if state == "FAIL":
            return row, "KILLED", f"{case}: {detail}", time.time() - start
        if state != "PASS":
            return row, state, f"{case}: {detail}", time.time() - start
    return row, "SURVIVED", ", ".join(row["cases"]), time.time() - start


def case_cost(source, case):
    path = source / "dv" / "tests" / "cases" / f"{case}.json"
    return json.loads(path.read_text()).get("cost", 1) if path.exists() else 1


def write_lines(source, rows, numbers):
    """Rewrites the line, text and occurrence columns of the table from the lines found now."""
    found = {row["id"]: (numbers[row["id"]],) + occurrence(source, row, numbers[row["id"]])
             for row in rows if row["id"] in numbers}
    text = TABLE.read_text().splitlines(keepends=True)
    header = next(index for index, line in enumerate(text) if not line.startswith("#"))
    columns = text[header].rstrip("\n").split("\t")
    places = [columns.index(name) for name in ("line", "text", "occurrence")]
    for index in range(header + 1, len(text)):
        fields = text[index].rstrip("\n").split("\t")
        if fields[0] in found:
            for place, value in zip(places, found[fields[0]]):
                fields[place] = str(value)
            text[index] = "\t".join(fields) + "\n"
    TABLE.write_text("".join(text))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--source", default=str(ROOT), help="repository to copy")
    parser.add_argument("--out", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per case")
    parser.add_argument("--id", action="append", default=[], help="run only these mutants")
    parser.add_argument("--candidates", action="store_true", help="list the candidate lines and stop")
    parser.add_argument("--locate", action="store_true", help="find every mutant's line and stop")
    parser.add_argument("--write-lines", action="store_true",
                        help="with --locate, write the lines found into the table")
    args = parser.parse_args()

    source = pathlib.Path(args.source).resolve()
    if args.candidates:
        list_candidates(source)
        return 0

    rows = load_table()
    problems = []
    if not args.id:
        controls = sum(1 for row in rows if row["class"] == "control")
        if len(rows) != MUTANTS or controls != MUTANTS // 2:
            problems.append(f"the table holds {len(rows)} mutants, {controls} of them control, "
                            f"where {MUTANTS} are needed, half of them control")
        waivers = sum(1 for row in rows if row["waiver"] != "")
        if waivers > MAX_WAIVED:
            problems.append(f"{waivers} mutants are waived, at most {MAX_WAIVED} may be")
    else:
        unknown = sorted(set(args.id) - {row["id"] for row in rows})
        if unknown:
            problems.append(f"no mutant {', '.join(unknown)} in the table")
        rows = [row for row in rows if row["id"] in args.id]

    # LOCATE
    numbers = {}
    for row in rows:
        number, problem, note = locate(source, row)
        if problem:
            problems.append(f"{row['id']}: {problem}")
            continue
        numbers[row["id"]] = number
        moved = f", recorded at {row['line']}" if number != int(row["line"]) else ""
        moved += f", {note}" if note else ""
        if args.locate or moved:
            print(f"{row['id']:4} {row['file']}:{number}{moved}")
    if args.locate:
        if args.write_lines and not problems:
            write_lines(source, rows, numbers)
            print(f"line numbers written to {TABLE.relative_to(ROOT)}")
        for problem in problems:
            print(f"FAIL {problem}")
        return 1 if problems else 0
    if problems:
        for problem in problems:
            print(f"FAIL {problem}")
        print("mutants: not run, the table does not match the RTL")
        return 1

    work = pathlib.Path(args.out).resolve()
    work.mkdir(parents=True, exist_ok=True)
    start = time.time()

    # Every killing case must pass on the unmutated copy, or a kill means nothing. The
    # mutants run beside the baseline, and no result counts until it has passed.
    cases = sorted({case for row in rows for case in row["cases"]})
    baseline = work / "baseline" / "repo"
    make_copy(source, baseline)
    tasks = [(case_cost(source, case), "baseline", case) for case in cases]
    tasks += [(max(case_cost(source, case) for case in row["cases"]), "mutant", row) for row in rows]
    tasks.sort(key=lambda task: -task[0])

    # Waived mutants run too, so that a waiver whose mutant is now killed shows up
    results = []
    failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for _, kind, item in tasks:
            if kind == "baseline":
                future = pool.submit(run_case, baseline, item, work / "baseline" / "tests", args.timeout)
            else:
                future = pool.submit(check_mutant, item, numbers[item["id"]], source, work, args.timeout)
            futures[future] = (kind, item)
        for future in concurrent.futures.as_completed(futures):
            kind, item = futures[future]
            if kind == "baseline":
                state, detail = future.result()
                print(f"baseline {state:8} {item} {detail}".rstrip(), flush=True)
                if state != "PASS":
                    failures.append(item)
                continue
            row, state, detail, seconds = future.result()
            if row["waiver"] != "" and state == "SURVIVED":
                state, detail = "WAIVED", row["waiver"]
            results.append((row, state))
            place = f"{row['file']}:{numbers[row['id']]}"
            print(f"{row['id']:4} {state:11} {place} ({seconds:.0f} s) {detail}", flush=True)

    if failures:
        print(f"baseline fails {', '.join(sorted(failures))}, so no kill can be judged")
        return 1

    killed = sum(1 for _, state in results if state == "KILLED")
    waived = sorted(row["id"] for row, state in results if state == "WAIVED")
    unkilled = sorted(row["id"] for row, state in results if state not in ("KILLED", "WAIVED"))
    stale = sorted(row["id"] for row, state in results if state == "KILLED" and row["waiver"] != "")
    if stale:
        print(f"waived but now killed, so the waiver can go: {' '.join(stale)}")
    names = f" ({' '.join(unkilled)})" if unkilled else ""
    print(f"mutants: {killed} killed, {len(waived)} waived, {len(unkilled)} not killed{names} "
          f"in {time.time() - start:.0f} s")
    return 1 if unkilled else 0


if __name__ == "__main__":
    sys.exit(main())
