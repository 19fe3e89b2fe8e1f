#!/usr/bin/env python3

import argparse
import concurrent.futures
import csv
import json
import pathlib
import re
import os
import resource
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
MUTANTS = 30
MAX_WAIVED = 2
PROVED = "eqy"  # case column of a mutant proved equivalent
SKIP_COPY = shutil.ignore_patterns(".git", "build", "__pycache__", "obj_dir")

# One table per top. The pool of a table is the files of its list under its folder, without the
# generated constant tables.
TABLES = {
    "msm": {"table": HERE / "mutants.tsv", "filelist": "rtl/gv_msm.f", "top": "gv_msm", "folder": "",
            "generated": {"gv_curve_pkg.sv"}},
    "ntt": {"table": HERE / "mutants_ntt.tsv", "filelist": "rtl/gv_ntt.f", "top": "gv_ntt", "folder": "ntt/",
            "generated": {"gv_ntt_field_pkg.sv"}},
}

# Table-port request registers of gv_ntt, which are being moved into a library module. The draw
# passes over them, by section heading or, in the core stage, by the port's own signals.
MOVING_SECTIONS = {
    "gv_ntt_scale.sv": "TABLE PORT REQUESTS",
    "gv_ntt_check_weight.sv": "TABLE PORT REQUESTS",
    "gv_ntt_core.sv": "TABLE PORT",
}
MOVING_LINES = {"gv_ntt_core_stage.sv": re.compile(r"\b(scrub_re|scrub_q|table_r\w*_o)\b")}
SECTION = re.compile(r"^\s*// ([A-Z][A-Z0-9 ]+)$")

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


def rtl_files(root, spec):
    base = root / "rtl"
    files = []
    for line in (root / spec["filelist"]).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith(("+", "-", "//")) or not line.startswith(spec["folder"]):
            continue
        if pathlib.Path(line).name not in spec["generated"]:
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


def moving_lines(path):
    """Line numbers of the table-port request registers that are being moved."""
    heading = MOVING_SECTIONS.get(path.name)
    pattern = MOVING_LINES.get(path.name)
    inside = set()
    section = ""
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        match = SECTION.match(raw)
        if match:
            section = match.group(1)
        code = raw.split("//", 1)[0]
        if (heading and section == heading) or (pattern and pattern.search(code)):
            inside.add(number)
    return inside


def list_candidates(root, spec):
    # Lines of assertion blocks and moving lines stay in the list and are only
    # marked, so that the drawn order of the other lines does not move.
    for path in rtl_files(root, spec):
        relative = path.relative_to(root)
        marked = assertion_blocks(path)
        moving = moving_lines(path)
        for number, raw in candidate_lines(path):
            mark = "\t(assertion block, passed over)" if number in marked else ""
            mark = mark or ("\t(table-port request register, passed over)" if number in moving else "")
            print(f"{relative}:{number}\t{raw.strip()}{mark}")


def load_table(name):
    with TABLES[name]["table"].open() as handle:
        body = [line for line in handle if not line.startswith("#")]
    rows = list(csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE))
    for row in rows:
        row["cases"] = row["case"].split(",")
        row["table"] = name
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


def run_child(cmd, cwd, handle):
    """Exit code and CPU seconds of a command and of every process under it."""
    process = subprocess.Popen(cmd, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT)
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def builds(copy, log, spec):
    # slang elaborates the whole top in under a second, where Verilator's lint takes 13 to 15 s of CPU.
    # An out-of-range select is an error in slang but a warning in Verilator and the simulator, which
    # build such a mutant (M14 narrows the slot index), so slang is held to the same rule.
    cmd = ["slang", "-q", "-Wno-range-oob", "-Irtl/include", "-F", spec["filelist"], "--top", spec["top"]]
    with log.open("w") as handle:
        code, cpu = run_child(cmd, copy, handle)
    return code == 0, cpu


def run_case(copy, case, out, timeout):
    """Returns PASS, FAIL, TIMEOUT, BUILD or ERROR for one case, a detail and the CPU seconds."""
    cmd = [sys.executable, "dv/run_tests.py", "--case", case, "--out", str(out), "--jobs", "1",
           "--timeout", str(timeout)]
    out.mkdir(parents=True, exist_ok=True)
    summary = out / f"{case}.summary"
    with summary.open("w") as handle:
        _, cpu = run_child(cmd, copy, handle)
    output = summary.read_text(errors="replace")
    state = ""
    detail = ""
    for line in output.splitlines():
        fields = line.split()
        if len(fields) >= 2 and fields[1] == case:
            state = fields[0]
            if "no result within" in line:
                return "TIMEOUT", line.strip(), cpu
            detail = line.strip()
    log = out / case / "run.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    if COMPILE_ERROR.search(text) or "case generation failed" in output:
        return "BUILD", "build or case generation error", cpu
    if state == "PASS":
        return "PASS", "", cpu
    if state in ("FAIL", "KNOWN"):
        return "FAIL", detail, cpu
    tail = output.strip().splitlines()
    return "ERROR", tail[-1] if tail else "no result", cpu


def check_mutant(row, number, source, work, timeout):
    start = time.time()
    copy = work / row["id"] / "repo"
    make_copy(source, copy)
    apply_mutant(copy, row, number)
    ok, cpu = builds(copy, work / row["id"] / "lint.log", TABLES[row["table"]])
    if not ok:
        return row, "BUILD ERROR", "the mutant does not elaborate", time.time() - start, cpu
    if row["cases"] == [PROVED]:
        # The proof is recorded in README.rst and not run again here, for its run time.
        return row, "EQUIVALENT", "proved equal to the original by eqy", time.time() - start, cpu
    for case in row["cases"]:
        state, detail, case_cpu = run_case(copy, case, work / row["id"] / "tests", timeout)
        cpu += case_cpu
        if state == "FAIL":
            return row, "KILLED", f"{case}: {detail}", time.time() - start, cpu
        if state != "PASS":
            return row, state, f"{case}: {detail}", time.time() - start, cpu
    return row, "SURVIVED", ", ".join(row["cases"]), time.time() - start, cpu


def case_cost(source, case):
    path = source / "dv" / "tests" / "cases" / f"{case}.json"
    return json.loads(path.read_text()).get("cost", 1) if path.exists() else 1


def write_lines(source, name, rows, numbers):
    """Rewrites the line, text and occurrence columns of a table from the lines found now."""
    found = {row["id"]: (numbers[row["id"]],) + occurrence(source, row, numbers[row["id"]])
             for row in rows if row["id"] in numbers and row["table"] == name}
    table = TABLES[name]["table"]
    text = table.read_text().splitlines(keepends=True)
    header = next(index for index, line in enumerate(text) if not line.startswith("#"))
    columns = text[header].rstrip("\n").split("\t")
    places = [columns.index(column) for column in ("line", "text", "occurrence")]
    for index in range(header + 1, len(text)):
        fields = text[index].rstrip("\n").split("\t")
        if fields[0] in found:
            for place, value in zip(places, found[fields[0]]):
                fields[place] = str(value)
            text[index] = "\t".join(fields) + "\n"
    table.write_text("".join(text))


def table_problems(name, rows):
    problems = []
    controls = sum(1 for row in rows if row["class"] == "control")
    if len(rows) != MUTANTS or controls != MUTANTS // 2:
        problems.append(f"the {name} table holds {len(rows)} mutants, {controls} of them control, "
                        f"where {MUTANTS} are needed, half of them control")
    waivers = sum(1 for row in rows if row["waiver"] != "")
    if waivers > MAX_WAIVED:
        problems.append(f"{waivers} mutants of the {name} table are waived, at most {MAX_WAIVED} may be")
    return problems


def process_cpu():
    own = resource.getrusage(resource.RUSAGE_SELF)
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    return own.ru_utime + own.ru_stime + children.ru_utime + children.ru_stime


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--source", default=str(ROOT), help="repository to copy")
    parser.add_argument("--out", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per case")
    parser.add_argument("--table", action="append", choices=sorted(TABLES), default=[],
                        help="run only these tables (default: all)")
    parser.add_argument("--id", action="append", default=[], help="run only these mutants")
    parser.add_argument("--candidates", action="store_true", help="list the candidate lines of one table and stop")
    parser.add_argument("--locate", action="store_true", help="find every mutant's line and stop")
    parser.add_argument("--write-lines", action="store_true",
                        help="with --locate, write the lines found into the tables")
    args = parser.parse_args()

    source = pathlib.Path(args.source).resolve()
    names = args.table or sorted(TABLES)
    if args.candidates:
        if len(names) != 1:
            print("--candidates needs exactly one --table")
            return 2
        list_candidates(source, TABLES[names[0]])
        return 0

    rows = [row for name in names for row in load_table(name)]
    problems = []
    if not args.id:
        for name in names:
            problems += table_problems(name, [row for row in rows if row["table"] == name])
    else:
        unknown = sorted(set(args.id) - {row["id"] for row in rows})
        if unknown:
            problems.append(f"no mutant {', '.join(unknown)} in the tables")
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
            for name in names:
                write_lines(source, name, rows, numbers)
                print(f"line numbers written to {TABLES[name]['table'].relative_to(ROOT)}")
        for problem in problems:
            print(f"FAIL {problem}")
        return 1 if problems else 0
    if problems:
        for problem in problems:
            print(f"FAIL {problem}")
        print("mutants: not run, the tables do not match the RTL")
        return 1

    work = pathlib.Path(args.out).resolve()
    work.mkdir(parents=True, exist_ok=True)
    start = time.time()

    # Every killing case must pass on the unmutated copy, or a kill means nothing. One clean
    # run of each distinct case serves every mutant that uses it. The mutants run beside the
    # clean runs, and no result counts until they have passed.
    cases = sorted({case for row in rows for case in row["cases"] if case != PROVED})
    baseline = work / "baseline" / "repo"
    make_copy(source, baseline)
    tasks = [(case_cost(source, case), "baseline", case) for case in cases]
    tasks += [(max(case_cost(source, case) for case in row["cases"]), "mutant", row) for row in rows]
    tasks.sort(key=lambda task: -task[0])

    # Waived mutants run too, so that a waiver whose mutant is now killed shows up
    results = []
    failures = []
    baseline_cpu = 0.0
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
                state, detail, cpu = future.result()
                baseline_cpu += cpu
                print(f"baseline {state:8} {item} ({cpu:.0f} s CPU) {detail}".rstrip(), flush=True)
                if state != "PASS":
                    failures.append(item)
                continue
            row, state, detail, seconds, cpu = future.result()
            if row["waiver"] != "" and state == "SURVIVED":
                state, detail = "WAIVED", row["waiver"]
            results.append((row, state, cpu))
            place = f"{row['file']}:{numbers[row['id']]}"
            print(f"{row['id']:4} {state:11} {place} ({seconds:.0f} s, {cpu:.0f} s CPU) {detail}", flush=True)

    if failures:
        print(f"baseline fails {', '.join(sorted(failures))}, so no kill can be judged")
    print(f"clean runs: {len(cases)} cases, {baseline_cpu:.0f} s CPU")
    unkilled = []
    for name in names:
        table = [(row, state, cpu) for row, state, cpu in results if row["table"] == name]
        if not table:
            continue
        killed = sum(1 for _, state, _ in table if state == "KILLED")
        proved = [row["id"] for row, state, _ in table if state == "EQUIVALENT"]
        waived = [row["id"] for row, state, _ in table if state == "WAIVED"]
        missed = sorted(row["id"] for row, state, _ in table if state not in ("KILLED", "EQUIVALENT", "WAIVED"))
        stale = sorted(row["id"] for row, state, _ in table if state == "KILLED" and row["waiver"] != "")
        if stale:
            print(f"{name}: waived but now killed, so the waiver can go: {' '.join(stale)}")
        listed = f" ({' '.join(missed)})" if missed else ""
        cpu = sum(cpu for _, _, cpu in table)
        print(f"mutants {name}: {killed} killed, {len(proved)} proved equivalent, {len(waived)} waived, "
              f"{len(missed)} not killed{listed}, "
              f"{cpu:.0f} s CPU")
        unkilled += missed
    print(f"mutants: {time.time() - start:.0f} s, {process_cpu():.0f} s CPU in all")
    return 1 if unkilled or failures else 0


if __name__ == "__main__":
    sys.exit(main())
