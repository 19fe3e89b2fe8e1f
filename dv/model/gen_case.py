#!/usr/bin/env python3
"""Expands a test case (dv/tests/cases/NAME.json) into OUTDIR/case.txt for tb_gv_msm.

case.txt is read by the testbench one line at a time. Every line starts with a
keyword. Numbers are hexadecimal unless noted, and a 256-bit beat is written as
64 hex digits with byte 0 of the beat in the lowest bits.

  cfg FE CB PB C NW NB BATCH            build, checked against the compiled top (decimal)
  watchdog CYCLES                       cycle limit of the whole run (decimal)
  timeout CYCLES                        PASS_TIMEOUT written before every later phase, from the
                                        pass_timeout of the case or of a phase (decimal); without it
                                        the reset value stays
  mem LATENCY BP_PERCENT REORDER SEED   memory model behaviour (decimal); REORDER 0 keeps read order,
                                        1 picks among due bursts of different IDs at random each
                                        beat and 2 does the same from a generator of the memory
                                        seeded with SEED, which gives the same order in every
                                        simulator
  memerr LO HI RESP                     beats in [LO, HI) answer RESP (2 SLVERR, 3 DECERR); a case
                                        with a job that maps its arrays gets DECERR lines for every
                                        byte outside the rings and the mapped arrays
  beat ADDR DATA                        memory image, loaded when the line is read
  phase LOG2 DRING CRING RESET ABORT    ring of the next run; RESET and ABORT are cycles after
                                        the run's first tail write (decimal, 0 for none)
  job SEQ READS STATUS CHECK D0 D1      descriptor of job SEQ as two beats; READS is 0 when the
                                        job must read no array; CHECK is 0 when its record is not
                                        checked (a job cut off by reset)
  record SEQ MASK0 R0 R1 R2 R3          expected completion record; MASK0 masks its first word
  pass SEQ WINDOW ADDS NOCC             expected buckets when a pass of job SEQ ends
                                        (decimal), followed by NOCC bucket lines
  b BUCKET X Y                          an occupied bucket, x and y in Montgomery form
  jobx SEQ OUTCOME WERR                 outcome class (0 exact, 1 corrected, 2 retried, 3 correct sum,
                                        4 flagged, 5 any but an escape), WERR 1 when its first
                                        record write is answered with an error (decimal)
  rate SEQ MIN                          least accumulation rate of its passes after the first
  event NAME                            a scheduler event that the case must reach (entry_wait,
                                        store_full, pair_mismatch, bucket_mismatch, parity_error,
                                        result_full for a full pair result buffer, adder_stall for
                                        an adder result held back by it)
  upset SEQ PASS TARGET FROM MODE N BUCKET CLIENT BIT0 BIT1
                                        one upset in pass PASS of job SEQ, retries counted as
                                        passes; TARGET 1 for a multiplier result, 0 for a bucket
                                        entry, 2 for a fetch RAM word (BUCKET 0 the scalar landing
                                        RAM, 1 the first point beat RAM, 2 and 3 the on-curve hold
                                        buffer's element and operand RAMs, N the N-th write of
                                        that RAM in the pass, MODE 0 only), 3 for a scheduler
                                        parking slot and 4 for the collision store word of its
                                        parked point (the first bucket busy with a parked point,
                                        N cycles after FROM or later), 5 for y of the N-th point
                                        that the scheduler takes in the pass;
                                        FROM 0 counts from the pass's first read, 1 from accum_done,
                                        2 from the upset listed before it, whose bucket it takes
                                        and which it must meet before accum_done (MODE 1 only),
                                        3 from single inversion BUCKET of the reduction (MUL only);
                                        MODE 0 takes the N-th write of BUCKET or the N-th result of
                                        CLIENT, MODE 1 the first chance N cycles on, MODE 2 (MUL
                                        only) the result at N per mille of the reduction results
                                        of the last clean pass of the same window, MODE 3 and 4
                                        (bucket entry only) as 1 and 0 but at the first chance
                                        on which the bucket is quiet, so that the next access of
                                        the entry is a read and finds the upset; BUCKET -1-K
                                        takes the K-th occupied bucket, CLIENT -1 any client; BIT1
                                        -1 for one bit (decimal)
  act KIND SEQ PASS EVENT DELAY HOLD VALUE
                                        host action of the phase: KIND 0 abort, 1 reset, 2 clear
                                        CTRL.ENABLE for HOLD cycles, 3 write SCRUB_CTRL with HOLD
                                        and SCRUB_INTERVAL with VALUE (hex), 4 write PASS_TIMEOUT
                                        with VALUE; DELAY cycles after
                                        EVENT 0 the first tail write, 1 the descriptor read of SEQ,
                                        2 the first read of pass PASS, 3 its accum_done, 4 the
                                        last abort, 5 the start of its read hold
  scrub CTRL INTERVAL                   SCRUB_CTRL and SCRUB_INTERVAL written before the phase's
                                        first job is posted
  count NAME MIN MAX                    counter change over the phase, MAX -1 for none (decimal)
  stall SEQ ADDR NTH CYCLES             read NTH (from 1) of the burst at ADDR, in job SEQ, returns
                                        its data CYCLES later than the latency (NTH and CYCLES
                                        decimal)
  hold SEQ PASS KIND NTH CYCLES         the memory starts no read beat for CYCLES cycles from the
                                        edge after the NTH (from 1) array read request (KIND 0) or
                                        array read beat (KIND 1) of pass PASS of job SEQ (decimal)
  retries SEQ N                         window retries that the record of job SEQ must give, whatever
                                        its status (decimal)
  run                                   post the phase's jobs and check them as they complete
  end                                   final checks
"""

import argparse
import json
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import msm_model as mm  # noqa: E402

DRING_BASE = 0x1_0000_0000
CRING_BASE = 0x1_0001_0000
POINT_REGION = 0x2_0000_0000
SCALAR_REGION = 0x3_0000_0000
JOB_STRIDE = 0x0100_0000
MAX_REGIONS = (SCALAR_REGION - POINT_REGION) // JOB_STRIDE  # past it the point arrays reach the scalar region
PAGE_BYTES = 4096
RING_SPAN = 0x0100_0000  # both rings at their largest size
ADDRESS_END = (1 << 64) - 1
MAX_MEMORY_ERRORS = 64  # size of the memory model's error table
PLAIN_CHECK_LIMIT = 64
RESP_CODES = {"SLVERR": 2, "DECERR": 3}
STATUS_CODES = {"OK": 0, "BAD_INPUT": 1, "BAD_DESC": 2, "DESC_ERROR": 3, "ABORTED": 4, "PERM_FAULT": 5}
OUTCOMES = {"exact": 0, "corrected": 1, "retried": 2, "ok": 3, "flagged": 4, "any": 5}
ACTIONS = {"abort": 0, "reset": 1, "disable": 2, "scrub": 3, "timeout": 4}
UPSET_ORIGINS = {"read": 0, "accum": 1, "after": 2, "inversion": 3}
UPSET_TARGETS = {"bucket": 0, "mul": 1, "landing": 2, "park": 3, "store": 4, "point": 5}
LANDING_RAMS = {"scalar": 0, "point": 1, "hold": 2, "operand": 3}
EVENTS = {"start": 0, "desc": 1, "read": 2, "accum": 3, "abort": 4, "hold": 5}
READ_ORDERS = {False: 0, True: 1, "interleave": 2}


def value_of(expr, eng):
    if isinstance(expr, int):
        return expr
    names = {"r": eng.r, "p": eng.p, "c": eng.c, "NW": eng.nw, "NB": eng.nb, "SB": eng.sb}
    return int(eval(expr, {"__builtins__": {}}, names))  # case files are project inputs


def make_scalars(spec, count, eng, rng):
    mode = spec if isinstance(spec, str) else "random"
    if isinstance(spec, dict) and "few" in spec:
        values = [rng.randrange(eng.r) for _ in range(spec["few"])]
        return [rng.choice(values) for _ in range(count)]
    if isinstance(spec, dict):
        return [value_of(spec["fill"], eng)] * count
    if isinstance(spec, list):
        vals = [value_of(v, eng) for v in spec]
        return (vals + [rng.randrange(eng.r) for _ in range(count)])[:count]
    if mode == "random":
        return [rng.randrange(eng.r) for _ in range(count)]
    if mode == "zero":
        return [0] * count
    if mode == "one":
        return [1] * count
    if mode == "r-1":
        return [eng.r - 1] * count
    if mode == "same":
        k = rng.randrange(eng.r)
        return [k] * count
    if mode == "small":
        return [rng.randrange(1, 1 << (eng.c - 1)) for _ in range(count)]
    if mode == "equal_pairs":
        out = []
        while len(out) < count:
            k = rng.randrange(eng.r)
            out += [k, k]
        return out[:count]
    if mode == "few":
        values = [rng.randrange(eng.r) for _ in range(3)]
        return [rng.choice(values) for _ in range(count)]
    if mode == "carry_top":
        out = []
        while len(out) < count:
            k = rng.randrange(eng.r)
            top = (k >> (eng.c * (eng.nw - 1))) & ((1 << eng.c) - 1)
            if eng.digits(k)[-1] != top:
                out.append(k)
        return out
    raise ValueError(f"scalar mode {mode}")


def make_points(spec, count, eng, rng):
    mode = spec if isinstance(spec, str) else "random"
    if isinstance(spec, dict):
        # Each element takes a point of a small pool or its negation, so equal and opposite
        # points meet often.
        pool = eng.random_points(spec["pool"], rng)
        return [eng.neg(pt) if rng.getrandbits(1) else pt for pt in (rng.choice(pool) for _ in range(count))]
    if mode == "random":
        return eng.random_points(count, rng)
    if mode == "infinity":
        return [None] * count
    if mode == "same":
        return [eng.random_point(rng) if eng.name != "BLS12_381" else eng.random_points(1, rng)[0]] * count
    if mode == "neg_pairs":
        base = eng.random_points((count + 1) // 2, rng)
        out = []
        for point in base:
            out += [point, eng.neg(point)]
        return out[:count]
    raise ValueError(f"point mode {mode}")


def apply_point_at(points, overrides, eng):
    for key, what in overrides.items():
        i = int(key)
        if what == "inf":
            points[i] = None
        elif what.startswith("same:"):
            points[i] = points[int(what[5:])]
        elif what.startswith("neg:"):
            points[i] = eng.neg(points[int(what[4:])])
        else:
            raise ValueError(f"point override {what}")


def raw_of(point, k, eng):
    if point is None:
        return 1 << (eng.cb - 2), 0, 0, k
    return eng.to_mont(point[0]), eng.to_mont(point[1]), 0, k


def corrupt_raw(kind, raw, eng):
    """Raw containers, padding bit and scalar of one element after a corruption."""
    cb = eng.cb
    xc, yc, pad, k = raw
    if kind == "x_range":
        xc = eng.p + (xc % 7)
    elif kind == "y_range":
        yc = eng.p + (yc % 7)
    elif kind == "enc_c":
        xc |= 1 << (cb - 1)
    elif kind == "enc_s":
        xc |= 1 << (cb - 3)
    elif kind == "enc_yflag":
        yc |= 1 << (cb - 1)
    elif kind == "enc_inf":
        xc |= 1 << (cb - 2)
    elif kind == "enc_pad":
        pad = 1
    elif kind == "off_curve":
        yc = eng.to_mont((eng.from_mont(yc) + 1) % eng.p)
    elif kind == "scalar_range":
        k = eng.r + (k % 5)
    elif kind == "scalar_max":
        k = (1 << 256) - 1
    else:
        raise ValueError(f"corruption {kind}")
    return xc, yc, pad, k


def array_offset(place, size):
    """Offset of an array's base in its region. page_end puts its last 512-byte group at the end
    of a 4 KB page, so the group fetch reaches into the next page."""
    if place == "page_end":
        span = -(-size // mm.ARRAY_ALIGN) * mm.ARRAY_ALIGN
        return -(-span // PAGE_BYTES) * PAGE_BYTES - span
    return place


def mapped_range(base, size, region_base, mapping):
    """Bytes of memory that answer for one array: exactly the array, the array up to the end of
    its last page, or the whole region of the job."""
    if mapping == "exact":
        return base, base + size
    if mapping == "page":
        return base, max(base, -(-(base + size) // PAGE_BYTES) * PAGE_BYTES)
    return region_base, region_base + JOB_STRIDE


def unmapped_ranges(mapped):
    """The gaps between the mapped ranges, which the memory answers with DECERR."""
    gaps = []
    last = 0
    for lo, hi in sorted(r for r in mapped if r[1] > r[0]):
        if lo > last:
            gaps.append((last, lo))
        last = max(last, hi)
    if last < ADDRESS_END:
        gaps.append((last, ADDRESS_END))
    return gaps


def expand_sweeps(phases):
    """A phase with "sweep": {"count": N, "step": S} runs N times, each run with every action S
    cycles later than the run before. Later runs read the arrays of the first run."""
    out = []
    for phase in phases:
        sweep = phase.get("sweep")
        if sweep is None:
            out.append(phase)
            continue
        first_seq = sum(len(p["jobs"]) for p in out)
        for run in range(sweep["count"]):
            copy = {key: value for key, value in phase.items() if key != "sweep"}
            copy["actions"] = [dict(act, delay=act.get("delay", 0) + run * sweep["step"])
                               for act in phase.get("actions", [])]
            if run > 0:
                copy["jobs"] = [dict(job, sweep_of=first_seq + index) for index, job in enumerate(phase["jobs"])]
            out.append(copy)
    return out


def beats_of(data):
    return [int.from_bytes(data[i:i + 32], "little") for i in range(0, len(data), 32)]


class CaseWriter:
    def __init__(self, case):
        build = case["build"]
        self.case = case
        self.eng = mm.Engine(build["curve"], build.get("window_bits", 13), build.get("batch_max", 256))
        self.rng = random.Random(case.get("seed", 1))
        self.lines = []
        self.seq = 0
        self.error_ranges = []
        self.ring_log2 = case.get("ring_log2", 4)
        self.elements = []  # scalars and points of every job, in order
        self.regions = []  # array region of every job

    def emit(self, *words):
        self.lines.append(" ".join(str(w) for w in words))

    def emit_beats(self, base, data):
        for i, beat in enumerate(beats_of(data)):
            self.emit("beat", f"{base + 32 * i:x}", f"{beat:064x}")

    def bus_error(self, lo, size):
        return any(elo < lo + size and lo < ehi for elo, ehi, _ in self.error_ranges)

    def layout(self, seq, job):
        """Array bases of job SEQ, each in its own region."""
        count = job.get("count", 0)
        place = job.get("place", {})
        point_base = POINT_REGION + JOB_STRIDE * self.regions[seq]
        scalar_base = SCALAR_REGION + JOB_STRIDE * self.regions[seq]
        point_base += array_offset(place.get("points", 0), count * self.eng.pb * 32)
        scalar_base += array_offset(place.get("scalars", 0), count * 32)
        return point_base, scalar_base

    def resolve_errors(self, jobs_by_phase):
        jobs = [job for phase in jobs_by_phase for job in phase["jobs"]]
        bases = [self.layout(seq, job) for seq, job in enumerate(jobs)]
        for err in self.case.get("memory", {}).get("errors", []):
            region = err["region"]
            if region == "desc":
                lo, size = DRING_BASE + 64 * err["slot"], 64
            elif region == "record":
                lo, size = CRING_BASE + 128 * err["slot"], 128
            elif region == "scalar":
                lo, size = bases[err["job"]][1] + 32 * err["element"], 32
            elif region == "point":
                lo, size = bases[err["job"]][0] + self.eng.pb * 32 * err["element"], self.eng.pb * 32
            else:
                raise ValueError(region)
            self.error_ranges.append((lo, lo + size, RESP_CODES[err.get("resp", "SLVERR")]))

        # UNMAPPED MEMORY
        if not any("map" in job for job in jobs):
            return
        mapped = [(DRING_BASE, DRING_BASE + RING_SPAN), (CRING_BASE, CRING_BASE + RING_SPAN)]
        for seq, (job, (point_base, scalar_base)) in enumerate(zip(jobs, bases)):
            count = job.get("count", 0)
            mapping = job.get("map", "region")
            region = JOB_STRIDE * self.regions[seq]
            mapped.append(mapped_range(point_base, count * self.eng.pb * 32, POINT_REGION + region, mapping))
            mapped.append(mapped_range(scalar_base, count * 32, SCALAR_REGION + region, mapping))
        for lo, hi in unmapped_ranges(mapped):
            self.error_ranges.append((lo, hi, RESP_CODES["DECERR"]))
        if len(self.error_ranges) > MAX_MEMORY_ERRORS:
            raise ValueError(f"{len(self.error_ranges)} memory error ranges, the memory model holds {MAX_MEMORY_ERRORS}")

    def write(self):
        eng, case = self.eng, self.case
        self.emit("cfg", eng.fe, eng.cb, eng.pb, eng.c, eng.nw, eng.nb, eng.batch_max)
        self.emit("watchdog", case.get("watchdog_cycles", 2_000_000))
        if "pass_timeout" in case:
            self.emit("timeout", case["pass_timeout"])
        for name in case.get("sched_events", []):
            self.emit("event", name)
        mem = case.get("memory", {})
        self.emit("mem", mem.get("latency", 200), mem.get("backpressure", 25), READ_ORDERS[mem.get("reorder", True)],
                  case.get("seed", 1))
        phases = expand_sweeps(case.get("phases") or [{"jobs": case["jobs"]}])
        regions = 0
        for job in (job for phase in phases for job in phase["jobs"]):
            if "sweep_of" in job:
                self.regions.append(self.regions[job["sweep_of"]])
            else:
                self.regions.append(regions)
                regions += 1
        if regions > MAX_REGIONS:
            raise ValueError(f"{regions} jobs with arrays of their own, the memory layout holds {MAX_REGIONS}")
        self.resolve_errors(phases)
        for lo, hi, resp in self.error_ranges:
            self.emit("memerr", f"{lo:x}", f"{hi:x}", resp)
        for phase in phases:
            self.write_phase(phase)
        self.emit("end")

    def write_phase(self, phase):
        log2 = phase.get("ring_log2", self.ring_log2)
        reset_after = phase.get("reset_after", 0)
        abort_after = phase.get("abort_after", 0)
        actions = phase.get("actions", [])
        first_seq = self.seq
        self.emit("phase", log2, f"{DRING_BASE:x}", f"{CRING_BASE:x}", reset_after, abort_after)
        if "scrub" in phase:
            self.emit("scrub", f"{int(phase['scrub']['enable']):x}", f"{phase['scrub']['interval']:x}")
        if "pass_timeout" in phase:
            self.emit("timeout", phase["pass_timeout"])
        for act in actions:
            hold, value = act.get("hold", 0), 0
            if act["do"] == "scrub":
                hold, value = int(act["enable"]), act["interval"]
            elif act["do"] == "timeout":
                value = act["value"]
            self.emit("act", ACTIONS[act["do"]], first_seq + act.get("job", 0), act.get("pass", 0),
                      EVENTS[act.get("event", "start")], act.get("delay", 0), hold, f"{value:x}")
        for name, (low, high) in phase.get("counters", {}).items():
            self.emit("count", name, low, high)
        reset = reset_after or any(act["do"] == "reset" for act in actions)
        aborted_jobs = {act.get("job", 0) for act in actions if act["do"] == "abort"}
        for index, job in enumerate(phase["jobs"]):
            slot = index % (1 << log2)
            aborted = (abort_after and index == 0) or index in aborted_jobs
            self.write_job(job, slot, check=not reset, aborted=aborted)
        self.emit("run")

    def write_upsets(self, seq, job, passes):
        for upset in job.get("upsets", []):
            target = UPSET_TARGETS[upset["target"]]
            if target == 2:
                # The N-th write of a fetch RAM in a pass holds element N - 1
                self.emit("upset", seq, upset["pass"], target, 0, 0, upset["element"] + 1,
                          LANDING_RAMS[upset["ram"]], -1, upset["bits"][0], -1)
                continue
            by_cycle = "cycle" in upset
            bucket = upset.get("bucket", -1)
            if bucket == "auto":
                window_pass = min(upset.get("model_pass", upset["pass"]), len(passes) - 1)
                table = passes[window_pass][1]
                bucket = next(b for b, pt in enumerate(table) if pt is not None)
            bits = upset["bits"]
            origin = UPSET_ORIGINS[upset.get("from", "read")]
            if origin == 2 and not by_cycle:
                raise ValueError("an upset that follows another needs a cycle offset")
            mode, count = (1, upset["cycle"]) if by_cycle else (0, upset.get("nth"))
            if "share" in upset:
                mode, count = 2, upset["share"]
            if upset.get("quiet"):
                if target != 0 or mode == 2 or origin == 2:
                    raise ValueError("only a bucket upset by cycle or write can wait for quiet")
                mode = 3 if by_cycle else 4
            if (mode == 2 or origin == 3) and target != 1:
                raise ValueError("only a multiplier upset takes a share or an inversion")
            if origin == 3:
                bucket = upset.get("inversion", 1)
            self.emit("upset", seq, upset["pass"], target, origin, mode, count, bucket,
                      upset.get("client", -1), bits[0], bits[1] if len(bits) > 1 else -1)

    def write_stalls(self, seq, job, point_base, scalar_base):
        """A stall holds the burst that carries one element in one pass. The memory counts the
        reads of each address over the run, and the arrays lie in a region of their own job, so
        PASS is the pass index as long as every earlier pass read the burst."""
        for stall in job.get("stalls", []):
            element = stall["element"]
            if stall["region"] == "scalar":
                addr = scalar_base + mm.ARRAY_ALIGN * (element // 16)
            else:
                addr = point_base + mm.ARRAY_ALIGN * (element * self.eng.pb * 32 // mm.ARRAY_ALIGN)
            self.emit("stall", seq, f"{addr:x}", stall.get("pass", 0) + 1, stall["cycles"])

    def write_job(self, job, slot, check, aborted):
        eng, rng = self.eng, self.rng
        seq = self.seq
        self.seq += 1
        count = job.get("count", 0)
        first = job.get("first_window", 0)
        wcount = job.get("window_count", 0)
        tag = job.get("tag", rng.getrandbits(64) | 1)
        point_base, scalar_base = self.layout(seq, job)

        # ELEMENTS
        source = job.get("sweep_of", job.get("data_of"))
        if source is not None:
            scalars, points = (list(v) for v in self.elements[source])
        else:
            scalars = make_scalars(job.get("scalars", "random"), count, eng, rng)
            points = make_points(job.get("points", "random"), count, eng, rng)
        for key, expr in job.get("scalar_at", {}).items():
            if isinstance(expr, str) and expr.startswith("same:"):
                scalars[int(key)] = scalars[int(expr[5:])]
            else:
                scalars[int(key)] = value_of(expr, eng)
        apply_point_at(points, job.get("point_at", {}), eng)
        self.elements.append((tuple(scalars), tuple(points)))
        raw = {}
        for bad in job.get("corrupt", []):
            i = bad["element"]
            raw[i] = corrupt_raw(bad["kind"], raw.get(i, raw_of(points[i], scalars[i], eng)), eng)

        # DESCRIPTOR
        over = job.get("desc", {})
        d_count = value_of(over.get("count", count), eng)
        d_first = value_of(over.get("first_window", first), eng)
        d_wcount = value_of(over.get("window_count", wcount), eng)
        d_pbase = point_base + over.get("point_base_add", 0)
        d_sbase = scalar_base + over.get("scalar_base_add", 0)
        d_flags = over.get("flags", 0)
        d_rsvd = over.get("reserved", 0)
        desc = eng.encode_desc(d_pbase, d_sbase, d_count, d_first, d_wcount, tag, d_flags, d_rsvd)

        # ARRAYS
        point_image = bytearray()
        scalar_image = bytearray()
        for i in range(count):
            if i in raw:
                xc, yc, pad, k = raw[i]
                data = bytearray(eng.encode_point(None, raw=(xc, yc)))
                if pad:
                    data[-1] |= 0x80
                point_image += data
                scalar_image += k.to_bytes(32, "little")
            else:
                point_image += eng.encode_point(points[i])
                scalar_image += eng.encode_scalar(scalars[i])
        if "sweep_of" not in job:
            self.emit_beats(point_base, bytes(point_image))
            self.emit_beats(scalar_base, bytes(scalar_image))

        # EXPECTED OUTCOME
        passes = []
        result = None
        mask0 = 0xFFFFFFFF
        reads = 1
        desc_lo = DRING_BASE + 64 * slot
        reason = eng.check_desc(d_count, d_first, d_wcount, d_pbase, d_sbase, d_flags, d_rsvd)
        if self.bus_error(desc_lo, 64):
            record = eng.encode_record(mm.ST_DESC_ERROR)
            mask0 = 0xF  # the reason of a descriptor read error is not specified
            reads = 0
        elif reason is not None:
            record = eng.encode_record(mm.ST_BAD_DESC, reason, tag=tag)
            reads = 0
        elif count == 0:
            record = eng.encode_record(mm.ST_OK, tag=tag, result=None)
            reads = 0
        elif aborted:
            record = eng.encode_record(mm.ST_ABORTED, tag=tag, retries=job.get("retries", 0))
            mask0 = 0xF  # the reason of an aborted job is not specified
        else:
            bad = self.first_bad(count, raw, points, scalars, point_base, scalar_base)
            if bad is not None:
                record = eng.encode_record(mm.ST_BAD_INPUT, bad[1], bad[0], tag=tag)
            else:
                result, passes = eng.job_result(scalars, points, first, wcount)
                if count <= PLAIN_CHECK_LIMIT:
                    ranged = [eng.range_scalar(k, first, wcount) for k in scalars]
                    plain = eng.msm_plain([k for k, pt in zip(ranged, points) if pt is not None],
                                          [pt for pt in points if pt is not None])
                    assert plain == result, "bucket method and plain MSM disagree"
                record = eng.encode_record(mm.ST_OK, tag=tag, retries=job.get("retries", 0), result=result)
        status = record[0] & 0xF
        expect = job.get("expect_status")
        if expect is not None:
            assert STATUS_CODES[expect] == status, f"job {seq}: model gives status {status}, case says {expect}"

        d0, d1 = beats_of(desc)
        self.emit("job", seq, reads, status, int(check), f"{d0:064x}", f"{d1:064x}")
        werr = self.bus_error(CRING_BASE + 128 * slot, 128)
        outcome = OUTCOMES[job.get("outcome", "exact")]
        if outcome or werr:
            self.emit("jobx", seq, outcome, int(werr))
        if "rate_target" in job:
            self.emit("rate", seq, job["rate_target"])
        self.write_upsets(seq, job, passes)
        self.write_stalls(seq, job, point_base, scalar_base)
        for hold in job.get("read_holds", []):
            kind = int("after_beats" in hold)
            self.emit("hold", seq, hold.get("pass", 0), kind, hold["after_beats" if kind else "after_reads"],
                      hold["cycles"])
        if "retries" in job:
            self.emit("retries", seq, job["retries"])
        self.emit("record", seq, f"{mask0:x}", *[f"{beat:064x}" for beat in beats_of(record)])
        for window, table, adds in passes:
            occupied = [(b, pt) for b, pt in enumerate(table) if pt is not None]
            self.emit("pass", seq, window, adds, len(occupied))
            for b, pt in occupied:
                self.emit("b", f"{b:x}", f"{eng.to_mont(pt[0]):x}", f"{eng.to_mont(pt[1]):x}")
        self.summary.append((seq, status, count, first, wcount, [(w, a) for w, _, a in passes]))

    def first_bad(self, count, raw, points, scalars, point_base, scalar_base):
        eng = self.eng
        for i in range(count):
            bus = self.bus_error(scalar_base + 32 * i, 32) or self.bus_error(point_base + eng.pb * 32 * i, eng.pb * 32)
            if i in raw:
                xc, yc, pad, k = raw[i]
            else:
                point = points[i]
                xc, yc = (1 << (eng.cb - 2), 0) if point is None else (eng.to_mont(point[0]), eng.to_mont(point[1]))
                pad, k = 0, scalars[i]
            reason = eng.check_element(xc, yc, pad, k, bus)
            if reason is not None:
                return i, reason
        return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("outdir")
    args = parser.parse_args()
    case = json.loads(pathlib.Path(args.case).read_text())
    writer = CaseWriter(case)
    writer.summary = []
    writer.write()
    out = pathlib.Path(args.outdir)
    out.mkdir(parents=True, exist_ok=True)
    (out / "case.txt").write_text("\n".join(writer.lines) + "\n")
    for seq, status, count, first, wcount, passes in writer.summary:
        adds = " ".join(f"w{w}:{a}" for w, a in passes)
        print(f"job {seq}: status {status} count {count} windows {first}+{wcount} adds {adds}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
