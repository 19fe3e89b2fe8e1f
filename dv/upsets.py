#!/usr/bin/env python3
import argparse
import concurrent.futures
import json
import pathlib
import random
import subprocess
import sys
import threading
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
CASES = ROOT / "dv" / "tests" / "cases"
PLANS = {
    "campaign": CASES / "upset_campaign_bls.json",
    "reduce": CASES / "upset_sweep_doubling.json",
    "ntt": CASES / "ntt_upset_campaign.json",
}
CORRECT = ("corrected", "retried", "rebuilt", "masked")
ALIASES = (12,)  # the w tables' own target, the same RAMs as banks 0 to 2 of the factor target
TARGET_PERCENT = 99.0
TAIL_CYCLES = 400
CLEAN_LIMIT = 3600
MIN_LIMIT = 600
LIMIT_FACTOR = 6


def field_bits(case):
    sys.path.insert(0, str(ROOT / "dv" / "model"))
    import msm_model

    build = case["build"]
    return msm_model.Engine(build["curve"], build["window_bits"], build["batch_max"]).fe


def generate(path, case, out):
    data = out / "data" / "case.txt"
    if data.exists() and data.stat().st_mtime > path.stat().st_mtime:
        return
    generator = "gen_ntt_case.py" if case.get("kind") == "ntt" else "gen_case.py"
    gen = subprocess.run([sys.executable, str(ROOT / "dv" / "model" / generator), str(path), str(out / "data")],
                         capture_output=True, text=True, cwd=ROOT)
    if gen.returncode != 0:
        sys.exit(f"case generation failed:\n{gen.stdout}{gen.stderr}")


def simulate(case, path, out, work, upset, simulator, timeout, census=False):
    cmd = run_tests.sim_command(case, path, work, simulator)
    cmd = [f"+case={out / 'data' / 'case.txt'}" if arg.startswith("+case=") else arg for arg in cmd]
    if upset:
        cmd += ["--plusarg", f"+upset={upset}"]
    if census:
        cmd += ["--plusarg", "+upset_census"]
    work.mkdir(parents=True, exist_ok=True)
    log = work / "run.log"
    with log.open("w") as handle:
        handle.write(" ".join(cmd) + "\n")
        handle.flush()
        code, cpu = run_tests.simulate(cmd, handle, timeout)
        if code is None:
            handle.write(f"no result within {timeout} s\n")
    lines = log.read_text(errors="replace").splitlines()
    if code != 0:
        lines.append(f"EXIT {code}")
    lines.append(f"CPU {cpu:.1f}")
    return lines


def calibrate(case, path, out, simulator, timeout):
    """Length of the clean trial from its first read to its record, and its reduction results."""
    saved = out / "calibration.json"
    if saved.exists() and saved.stat().st_mtime > (out / "data" / "case.txt").stat().st_mtime:
        return json.loads(saved.read_text())
    start = time.time()
    lines = simulate(case, path, out, out / "clean", "", simulator, timeout)
    seconds = time.time() - start
    if "TEST PASSED" not in lines or any(line.startswith("EXIT") for line in lines):
        sys.exit(f"the clean run fails, see {out / 'clean' / 'run.log'}")
    rate = dict(word.split("=", 1) for word in next(line for line in lines if line.startswith("RATE")).split()[1:])
    reduce = dict(word.split("=", 1) for word in [line for line in lines if line.startswith("REDUCE")][-1].split()[1:])
    accum = int(rate["cycles"])
    results = [int(n) for n in reduce["results"].split(",")]
    # The last few hundred cycles hold no multiplier result, so upsets are drawn before them.
    calibration = {"length": accum + int(reduce["cycles"]) - TAIL_CYCLES, "reduce_results": results[2],
                   "seconds": seconds}
    saved.write_text(json.dumps(calibration))
    return calibration


def words(line):
    return dict(word.split("=", 1) for word in line.split()[1:] if "=" in word)


def ntt_calibrate(case, path, out, simulator, timeout):
    """The clean trial's time and counters, and the writes or products of every upset place."""
    saved = out / "calibration.json"
    if saved.exists() and saved.stat().st_mtime > (out / "data" / "case.txt").stat().st_mtime:
        return json.loads(saved.read_text())
    start = time.time()
    lines = simulate(case, path, out, out / "clean", "", simulator, timeout, census=True)
    seconds = time.time() - start
    if "TEST PASSED" not in lines or any(line.startswith("EXIT") for line in lines):
        sys.exit(f"the clean run fails, see {out / 'clean' / 'run.log'}")
    places = []
    for line in lines:
        if line.startswith("PLACE"):
            fields = words(line.split(" name=")[0])
            places.append({"target": int(fields["target"]), "unit": int(fields["unit"]),
                           "events": int(fields["events"]), "bits": int(fields["bits"]),
                           "name": line.split(" name=", 1)[1]})
    counts = {k: int(v) for line in lines if line.startswith("COUNT ") for k, v in words(line).items()}
    cpu = float(lines[-1].split()[1])
    calibration = {"places": places, "counts": counts, "seconds": seconds, "cpu": cpu}
    saved.write_text(json.dumps(calibration))
    return calibration


def draw(plan, trial, seed, calibration, fe, bucket_bits):
    """One upset in the fields of the testbench's upset line, and its description."""
    rng = random.Random(f"{plan}:{seed}:{trial}")
    if plan == "ntt":
        # A place is drawn first, then its write or product and the bit, so that every place
        # gets about the same share of the trials.
        place = rng.choice([p for p in calibration["places"] if p["events"] > 0 and p["target"] not in ALIASES])
        nth = rng.randrange(place["events"]) + 1
        bit = rng.randrange(place["bits"])
        kind = "product" if place["target"] >= 16 else "write"
        return (f"{place['target']},{place['unit']},{nth},{bit}",
                f"{place['name']} {kind} {nth} of {place['events']} bit {bit}")
    if plan == "reduce":
        bit = rng.randrange(fe)
        return f"0,0,1,1,0,{trial + 1},-1,2,{bit},-1", f"reduction result {trial + 1} bit {bit}"
    cycle = rng.randrange(calibration["length"])
    if rng.getrandbits(1):
        bit = rng.randrange(fe)
        return f"0,0,1,0,1,{cycle},-1,-1,{bit},-1", f"multiplier cycle {cycle} bit {bit}"
    bit = rng.randrange(bucket_bits)
    pick = rng.randrange(1 << 30)
    return f"0,0,0,0,1,{cycle},{-1 - pick},-1,{bit},-1", f"bucket cycle {cycle} bit {bit}"


def ntt_verdict(lines, calibration):
    record = next((words(line) for line in lines if line.startswith("RECORD")), None)
    applied = any(line.startswith("UPSET") for line in lines)
    passed = "TEST PASSED" in lines and not any(line.startswith("EXIT") for line in lines)
    wrong = any(line.startswith("ERROR") and " element " in line for line in lines)
    timed_out = next((line for line in lines if line.startswith("no result")), "")
    failure = next((line for line in lines if line.startswith(("TEST FAILED", "EXIT"))), "no record")
    if record and int(record["status"]) == 0 and wrong:
        return "escape"
    if timed_out:
        return f"failed ({timed_out})"
    if not applied:
        return "not applied"
    if record is None or not passed:
        return f"failed ({failure})"
    if int(record["status"]) == 5:
        return "flagged"
    if int(record["status"]) != 0:
        return f"failed (record status {record['status']} reason {record['reason']})"
    counts = {k: int(v) for line in lines if line.startswith("COUNT ") for k, v in words(line).items()}
    clean = calibration["counts"]
    if int(record["retries"]) > 0:
        return "retried"
    if counts.get("CNT_TABLE_MISS", 0) > clean.get("CNT_TABLE_MISS", 0):
        return "rebuilt"
    if counts.get("CNT_ECC_CORR", 0) > clean.get("CNT_ECC_CORR", 0):
        return "corrected"
    return "masked"


def verdict(lines):
    outcome = next((line for line in lines if line.startswith("OUTCOME")), "")
    kind = dict(word.split("=", 1) for word in outcome.split()[1:]).get("class", "no record")
    applied = any(line.startswith("UPSET") for line in lines)
    passed = "TEST PASSED" in lines and not any(line.startswith("EXIT") for line in lines)
    if kind == "escape":
        return "escape"
    timed_out = next((line for line in lines if line.startswith("no result")), "")
    if timed_out:
        return f"failed ({timed_out})"
    if not applied:
        return "not applied"
    if kind in CORRECT + ("flagged",) and passed:
        return kind
    failure = next((line for line in lines if line.startswith(("TEST FAILED", "no result", "EXIT"))), kind)
    return f"failed ({failure})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--plan", choices=sorted(PLANS), default="campaign")
    parser.add_argument("--trials", type=int, default=1000)
    parser.add_argument("--first", type=int, default=0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=None)
    parser.add_argument("--out", default=str(ROOT / "build" / "upsets"))
    parser.add_argument("--sim", choices=("default", "verilator"), default="default",
                        help="the simulator of tools/sim.sh, or Verilator")
    parser.add_argument("--timeout", type=int, default=None,
                        help="wall-clock limit of a trial in seconds, by default scaled from the clean trial")
    parser.add_argument("--reruns", type=int, default=2, help="reruns of a trial that hits the wall-clock limit")
    args = parser.parse_args()

    path = PLANS[args.plan]
    case = json.loads(path.read_text())
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    ntt = case.get("kind") == "ntt"
    fe = case["build"]["field_bits"] if ntt else field_bits(case)
    bucket_bits = 72 * ((2 * fe + 63) // 64)

    # JOB DATA AND CLEAN RUN
    generate(path, case, out)
    calibrate_run = ntt_calibrate if ntt else calibrate
    calibration = calibrate_run(case, path, out, args.sim, args.timeout or CLEAN_LIMIT)
    # The testbench's cycle watchdog bounds a trial, so the wall-clock limit only guards against a stalled
    # simulator. It is scaled from the clean trial's time, with room for a retry on a loaded machine.
    timeout = args.timeout or max(MIN_LIMIT, int(LIMIT_FACTOR * calibration.get("seconds", CLEAN_LIMIT)))
    trials = range(args.first, args.first + args.trials)
    if args.plan == "reduce":
        trials = range(args.first, min(args.first + args.trials, calibration["reduce_results"]))
    if ntt:
        places = calibration["places"]
        places = [p for p in places if p["target"] not in ALIASES]
        unused = [p["name"] for p in places if p["events"] == 0]
        print(f"{args.plan}: {len(trials)} trials of {path.name}, {len(places) - len(unused)} upset places, "
              f"clean trial {calibration['cpu']:.0f} s CPU, wall-clock limit {timeout} s", flush=True)
        if unused:
            print(f"places with no write or product in the clean trial, left out: {', '.join(unused)}", flush=True)
    else:
        print(f"{args.plan}: {len(trials)} trials of {path.name}, clean trial {calibration['length']} cycles, "
              f"{calibration['reduce_results']} reduction results, wall-clock limit {timeout} s", flush=True)

    # TRIALS, ONE SHARD PER WORKER
    local = threading.local()
    shards = iter(range(1 << 16))
    lock = threading.Lock()

    def trial_run(trial):
        if not hasattr(local, "shard"):
            with lock:
                local.shard = next(shards)
        upset, what = draw(args.plan, trial, args.seed, calibration, fe, bucket_bits)
        start = time.time()
        for _ in range(1 + args.reruns):
            lines = simulate(case, path, out, out / f"shard{local.shard}", upset, args.sim, timeout)
            result = ntt_verdict(lines, calibration) if ntt else verdict(lines)
            if not result.startswith("failed (no result"):
                break
        if result != "corrected":
            (out / f"trial{trial}.log").write_text("\n".join(lines) + "\n")
        return trial, f"{what} (upset {upset})", result, time.time() - start, float(lines[-1].split()[1])

    counts = {}
    total_cpu = 0.0
    record = (out / "trials.txt").open("a")
    with record, concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for trial, what, result, seconds, cpu in pool.map(trial_run, trials):
            key = result.split(" (")[0]
            counts[key] = counts.get(key, 0) + 1
            total_cpu += cpu
            mark = "ESCAPE " if result == "escape" else ""
            line = f"{mark}trial {trial} {what}: {result} ({seconds:.0f} s, {cpu:.0f} s CPU)"
            print(line, flush=True)
            record.write(f"seed {args.seed} {line}\n")
            record.flush()

    # SUMMARY
    total = len(trials)
    correct = sum(counts.get(kind, 0) for kind in CORRECT)
    percent = 100.0 * correct / total if total else 0.0
    parts = ", ".join(f"{kind} {count}" for kind, count in sorted(counts.items()))
    result_word = "results" if ntt else "sums"
    print(f"summary: {total} trials, {parts}, {percent:.1f} percent correct {result_word} "
          f"(target {TARGET_PERCENT:.0f}), simulator CPU {total_cpu:.0f} s")
    bad = counts.get("escape", 0) + counts.get("failed", 0) + counts.get("not applied", 0)
    return 1 if bad or percent < TARGET_PERCENT or total == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
