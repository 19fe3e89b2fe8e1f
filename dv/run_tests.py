#!/usr/bin/env python3
"""Runs the test cases of dv/tests/cases in parallel and prints one summary line."""

import argparse
import concurrent.futures
import contextlib
import fcntl
import json
import os
import pathlib
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]
CASES = ROOT / "dv" / "tests" / "cases"
KNOWN = ROOT / "dv" / "tests" / "known_issues.txt"
SIM = ROOT / "tools" / "sim.sh"
PASS_MARKS = ("TEST PASSED", "PASS")
# A folder of lock files, one per core, that every runner of one CI run shares
SLOTS = os.environ.get("GV_SIM_SLOTS", "")


@contextlib.contextmanager
def slot():
    """Holds one of the slots that GV_SIM_SLOTS names, or none when it is unset.

    A lock is freed by the kernel when its holder dies, so a crash loses no slot.
    """
    if not SLOTS:
        yield
        return
    files = sorted(pathlib.Path(SLOTS).glob("slot*"))
    if not files:
        raise RuntimeError(f"GV_SIM_SLOTS names {SLOTS}, which holds no slot files")
    while True:
        for path in files:
            handle = path.open("a")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except BlockingIOError:
                handle.close()
                continue
            try:
                yield
            finally:
                handle.close()
            return
        time.sleep(0.2)


def load_known():
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(":")
                known[name.strip()] = reason.strip()
    return known


def load_cases(suites, names):
    cases = []
    for path in sorted(CASES.glob("*.json")):
        case = json.loads(path.read_text())
        case.setdefault("name", path.stem)
        if names and case["name"] not in names:
            continue
        if not names and not set(case.get("suite", ["ci"])) & set(suites):
            continue
        cases.append((path, case))
    return cases


def sim_command(case, path, work, simulator):
    cmd = [str(SIM), "--build", str(work / "sim"), "--seed", str(case.get("seed", 1))]
    if simulator == "verilator":
        cmd.append("--verilator")
    if case.get("kind") == "unit":
        cmd += ["--top", case["top"]]
        for filelist in case["filelists"]:
            cmd += ["-f", str(ROOT / filelist)]
        for define in case.get("defines", []):
            cmd += ["--define", define]
        for plusarg in case.get("plusargs", []):
            cmd += ["--plusarg", plusarg]
        if case.get("rand_init"):
            cmd += ["--rand-init", case["rand_init"]]
        if case.get("generator"):
            cmd += ["--plusarg", f"+data={work / 'data'}"]
        return cmd
    if case.get("kind") == "ntt":
        build = case["build"]
        cmd += ["--top", "tb_gv_ntt", "-f", str(ROOT / "dv" / "tb" / "ntt" / "tb.f"),
                "--define", f"GV_NTT_FIELD_BITS={build['field_bits']}",
                "--define", f"GV_NTT_SUB_LOG_MAX={build['sub_log_max']}",
                "--plusarg", f"+case={work / 'data' / 'case.txt'}"]
        for define in case.get("defines", []):
            cmd += ["--define", define]
        for plusarg in case.get("plusargs", []):
            cmd += ["--plusarg", plusarg]
        if case.get("random_init", True):
            cmd += ["--rand-init", "gv_ntt"]
        return cmd
    build = case["build"]
    cmd += ["--top", "tb_gv_msm", "-f", str(ROOT / "dv" / "tb" / "tb.f"),
            "--define", f"GV_CURVE={build['curve']}",
            "--define", f"GV_WINDOW_BITS={build['window_bits']}",
            "--define", f"GV_BATCH_MAX={build['batch_max']}",
            "--plusarg", f"+case={work / 'data' / 'case.txt'}"]
    if "store_depth" in build:
        cmd += ["--define", f"GV_STORE_DEPTH={build['store_depth']}"]
    for plusarg in case.get("plusargs", []):
        cmd += ["--plusarg", plusarg]
    if case.get("random_init", True):
        cmd += ["--rand-init", "gv_msm"]
    return cmd


def build_options(cmd):
    """The words of a simulator command that select its build: the top, the file lists and the defines."""
    return tuple(word for index, word in enumerate(cmd[1:], 1)
                 if word in ("--top", "-f", "--define") or cmd[index - 1] in ("--top", "-f", "--define"))


def generate(path, case, work, handle):
    """Writes the case's input data into work/data, and is false when its generator fails."""
    if case.get("kind") == "unit" and not case.get("generator"):
        return True
    generator = "gen_ntt_case.py" if case.get("kind") == "ntt" else "gen_case.py"
    generator = ROOT / case.get("generator", f"dv/model/{generator}")
    with slot():
        gen = subprocess.run([sys.executable, str(generator), str(path),
                              str(work / "data")], stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT)
    return gen.returncode == 0


def simulate(cmd, handle, timeout, folder=None, env=None):
    """Exit code and CPU seconds of the simulator, or None for the code after a time-out."""
    # The simulator leaves scratch files in its working folder, so it runs in the case's build folder.
    folder = pathlib.Path(folder or cmd[cmd.index("--build") + 1])
    folder.mkdir(parents=True, exist_ok=True)
    with slot():
        process = subprocess.Popen(cmd, stdout=handle, stderr=subprocess.STDOUT, cwd=folder, env=env)
        expired = threading.Event()

        def expire():
            expired.set()
            process.kill()

        timer = threading.Timer(timeout, expire)
        timer.start()
        # wait4 rather than wait, since only it gives the CPU time of this one child
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
        timer.cancel()
    return None if expired.is_set() else process.returncode, usage.ru_utime + usage.ru_stime


def judge(code, lines):
    """Passes a run that exited 0, printed a pass line and printed no failure.

    Verilator prints a failed assertion as "[time] %Error: ..." and still exits 0, so that mark
    fails a run wherever it stands in the line.
    """
    failed = [line for line in lines if line.startswith("TEST FAILED") or "%Error" in line]
    passed = code == 0 and any(line in PASS_MARKS for line in lines) and not failed
    detail = failed[0] if failed else next(
        (line for line in lines if line.startswith(("FAIL", "Error", "ERROR"))), "")
    if not passed and not detail:
        detail = f"exit {code}, no pass line"
    return passed, detail


def run_case(path, case, out, simulator, timeout):
    work = out / case["name"]
    work.mkdir(parents=True, exist_ok=True)
    log = work / "run.log"
    start = time.time()
    with log.open("w") as handle:
        if not generate(path, case, work, handle):
            return case["name"], False, "case generation failed", time.time() - start, 0.0
        cmd = sim_command(case, path, work, simulator)
        handle.write(" ".join(cmd) + "\n")
        handle.flush()
        code, cpu = simulate(cmd, handle, timeout)
        if code is None:
            return case["name"], False, f"no result within {timeout} s", time.time() - start, cpu
    lines = [line.strip() for line in log.read_text(errors="replace").splitlines()]
    passed, detail = judge(code, lines)
    return case["name"], passed, detail, time.time() - start, cpu


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", action="append", default=[])
    parser.add_argument("--case", action="append", default=[])
    parser.add_argument("--out", default=str(ROOT / "build" / "tests"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--sim", choices=("default", "verilator"), default="default",
                        help="the simulator of tools/sim.sh, or Verilator")
    parser.add_argument("--timeout", type=int, default=1500)
    args = parser.parse_args()

    suites = args.suite or ["ci"]
    cases = load_cases(suites, set(args.case))
    if not cases:
        print("no test case selected")
        return 1
    known = load_known()
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    # Longest cases first, so that they do not start last
    cases.sort(key=lambda item: -item[1].get("cost", 1))
    results = []
    total_cpu = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_case, path, case, out, args.sim, args.timeout) for path, case in cases]
        for future in concurrent.futures.as_completed(futures):
            name, passed, detail, seconds, cpu = future.result()
            results.append((name, passed, detail))
            total_cpu += cpu
            if passed:
                state = "PASS" if name not in known else "PASS (listed as a known issue)"
            else:
                state = "KNOWN" if name in known else "FAIL"
            print(f"{state:6} {name} ({seconds:.0f} s, {cpu:.0f} s CPU) {detail if not passed else ''}".rstrip(),
                  flush=True)
            for line in (out / name / "run.log").read_text(errors="replace").splitlines():
                if line.startswith(("RATE", "SETUP", "REDUCE", "INVERTER", "METRIC")):
                    print(f"       {line}")

    failed = [name for name, passed, _ in results if not passed and name not in known]
    known_failed = [name for name, passed, _ in results if not passed and name in known]
    passed = [name for name, ok, _ in results if ok]
    if known_failed:
        print(f"known issues, failing as listed in {KNOWN.relative_to(ROOT)}: {', '.join(sorted(known_failed))}")
    print(f"simulator CPU time: {total_cpu:.0f} s")
    print(f"summary: {len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
