#!/usr/bin/env python3
"""Expands an NTT test case (dv/tests/cases/ntt_*.json) into OUTDIR/case.txt for tb_gv_ntt.

case.txt is read by the testbench one keyword at a time. Addresses and data are
hexadecimal, counts and codes decimal. A 256-bit beat has byte 0 in its lowest bits.

  cfg FE SUB_LOG_MAX                    build, checked against the compiled top
  watchdog CYCLES                       cycle limit of the whole run
  mem LATENCY STALL_PERCENT REORDER SEED
  wmem STALL_PERCENT                    stalls of WREADY and BVALID apart from the other channels
  rderr LO HI RESP                      read beats in [LO, HI) answer RESP (1 EXOKAY, 2 SLVERR,
                                        3 DECERR)
  wrerr LO HI RESP                      write beats in [LO, HI) answer RESP, and are not stored
                                        unless RESP is EXOKAY
  stall ADDR NTH CYCLES                 read NTH (from 1) of the burst at ADDR is held CYCLES more
                                        (a case names the job and the array and element, or desc)
  wstall ADDR CYCLES                    the response of the next write burst at ADDR is CYCLES late
                                        (a case names the job and the array and element, or record)
  rhold ADDR NTH CYCLES RESP LO HI      from read NTH (from 1) of the burst at ADDR no read data is
                                        sent for CYCLES cycles; beats in [LO, HI) of reads accepted
                                        before the release and sent after it answer RESP (0 none)
  drainorder SEQ BASE COUNT I..         read order of the pass that meets the hold; the record's
                                        index is the first of these elements answered RESP after
                                        the release (COUNT 0: none of the job's beats may be)
  arhold ADDR CYCLES                    the next AR at ADDR is not taken for CYCLES cycles
  awhold ADDR CYCLES                    the next AW at ADDR is not taken for CYCLES cycles
  whold ADDR CYCLES                     the data of the next write burst at ADDR is not taken for
                                        CYCLES cycles
  rtimeout SEQ WAIT ATONCE              the descriptor fetch (WAIT 0) or the record write (WAIT 1)
                                        of job SEQ times out once; the host clears RTIMEOUT at once
                                        (ATONCE 1) or after the transfer has ended
  pfault SEQ                            a table fault outside a job comes while the descriptor of
                                        job SEQ is fetched; it is dropped and fetched again once
                                        the host clears PFAULT
  timeout VALUE                         PASS_TIMEOUT written before every phase
  rings DRING CRING                     ring bases of the phases that follow
  scrub CTRL INTERVAL                   SCRUB_CTRL and SCRUB_INTERVAL written before every phase
  regwrite NAME VALUE STROBE            register write by name
  regcheck NAME VALUE MASK              register read, compared under MASK
  regbad OFFSET                         a read and a write at OFFSET, both answered SLVERR
  idle CYCLES                           wait with the ring idle
  werr SEQ LO HI                        the record write of job SEQ is answered with an error
                                        from [LO, HI), which the host repairs after the halt
  reset                                 reset, reset values, wait for the reset-time tables
  src ADDR COUNT V..                    memory image that must not change
  fill ADDR COUNT V..                   memory image
  job SEQ COUNT NOACCESS D0 D1 D2 D3 TEXT
                                        descriptor beats of job SEQ, elements per array, 1 when
                                        the job may not touch any array, and its short description
  region SEQ WRITABLE LO LAST           an array of the job, last byte inclusive
  record SEQ MASK W0 .. W5              expected record words (status word, bad index, tag low,
                                        tag high, retries, passes); MASK bit i checks word i
  unchecked SEQ                         the job's record is not checked (cut off by reset)
  retry SEQ MIN MAX BASE                retries in [MIN, MAX] and passes = BASE + retries
                                        (BASE -1: passes not checked)
  expect SEQ ADDR COUNT V..             array contents after the job, checked when it is OK
  setup SEQ LABEL                       print PERF_SETUP after the job
  rate SEQ NAME KIND TARGET ELEMENTS    print the job's rate; KIND 0 at least TARGET elements per
                                        cycle, 1 within TARGET cycles
  inflight MIN                          least peak of 512-byte reads in flight
  count NAME MIN MAX                    register value at the end, MAX -1 for none
  jobcount SEQ NAME MIN MAX             change of a register from the previous completion to the
                                        completion of job SEQ, MAX -1 for none
  act KIND SEQ EVENT PASS DELAY ADDR VALUE TARGET NTH
                                        KIND 0 abort, 1 reset, 2 write VALUE at ADDR as another
                                        master, 3 upset of TARGET with the bit mask VALUE at its
                                        NTH write or product (the word NTH of a table), in the
                                        unit ADDR (stage from the top, copy, bank or region), 4 write
                                        PASS_TIMEOUT with VALUE, 5 clear CTRL.ENABLE and set it
                                        again NTH cycles after the engine is idle, 6 hold the
                                        checksum unit's idle report low until the host's NTH
                                        clear of STATUS.PFAULT; EVENT 0
                                        the job's descriptor read, 1 the first read of its attempt
                                        PASS, 2 the last write response of that attempt, 3 the
                                        release of reset PASS; DELAY cycles after it
  post SEQ                              job of the next run, in ring order
  run LOG2                              run the posted jobs on a ring of 2^LOG2 slots
  end                                   final checks
"""

import argparse
import json
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import ntt_model as nm  # noqa: E402
from ntt_field import field  # noqa: E402

DRING_BASE = 0x1_0000_0000
CRING_BASE = 0x1_0100_0000
ARRAY_REGION = 0x2_0000_0000
JOB_STRIDE = 0x0100_0000
ARRAY_STRIDE = 0x0040_0000
ELEM_BYTES = 32
SLOT_BYTES = 128
ALIGN = 512
SPACE_END = 1 << 64

STATUS = {"OK": 0, "BAD_INPUT": 1, "BAD_DESC": 2, "DESC_ERROR": 3, "ABORTED": 4, "PERM_FAULT": 5,
          "BUFFER_ERROR": 6, "WRITE_ERROR": 7}
REASON = {"NONE": 0, "BUS_ERROR": 1, "RANGE": 2, "CHECKSUM": 3, "SCALE": 4, "ECC": 5,
          "ELEMENT_SUM": 6, "TIMEOUT": 7, "DESC_SIZE": 8, "DESC_ALIGN": 9, "DESC_SPACE": 10,
          "DESC_OVERLAP": 11, "DESC_SHIFT": 12, "DESC_RSVD": 13, "TABLE": 14}
PASS_CODE = {"single": 0, "A": 1, "B": 2, "C": 3, "D": 4, "E": 5}
RESP = {"EXOKAY": 1, "SLVERR": 2, "DECERR": 3}
ACTIONS = {"abort": 0, "reset": 1, "corrupt": 2, "upset": 3, "timeout": 4, "disable": 5,
           "hang": 6}
EVENTS = {"desc": 0, "read": 1, "written": 2, "reset": 3}
WAITS = {"desc": 0, "record": 1}
RECORD_FIELDS = ["status", "index", "tag_lo", "tag_hi", "retries", "passes"]

# Upset targets of the testbench, by name
UPSET_TARGETS = {
    "landing": 0, "tile": 1, "delay": 2, "reorder": 3, "twiddle": 4, "factor": 5, "weight": 6,
    "wbuf": 7, "scale_delay": 8, "check_lane": 9, "factor_w": 10, "twiddle_build": 11,
    "factor_w_build": 12, "delay_diff": 13, "factor_build": 14, "weight_build": 15, "core_mul": 16,
    "scale_data_mul": 17, "scale_factor_mul": 18, "check_mul": 19, "check_lane_mul": 20,
    "scale_out_mul": 21, "setup_mul": 22, "build_stuck": 23,
}


class Case:
    def __init__(self, spec):
        self.spec = spec
        build = spec["build"]
        self.bits = build["field_bits"]
        self.sub = build["sub_log_max"]
        self.log_max = 2 * self.sub
        self.fld = field(self.bits)
        self.p = self.fld.p
        self.rng = random.Random(spec.get("seed", 1))
        self.lines = []
        self.head = 0
        self.seq = 0
        self.slots = {}

    def emit(self, *words):
        self.lines.append(" ".join(str(w) for w in words))

    def emit_values(self, keyword, prefix, values):
        self.lines.append(f"{keyword} {prefix} {len(values)}")
        for start in range(0, len(values), 8):
            self.lines.append(" ".join(f"{v:x}" for v in values[start:start + 8]))

    # VALUES
    def value(self, spec, places=None):
        if isinstance(spec, int):
            return spec
        names = {"p": self.p, "top": 1 << self.bits, "all": (1 << 256) - 1}
        names.update(places or {})
        return int(eval(spec, {"__builtins__": {}}, names))  # case files are project inputs

    def make_input(self, kind, count):
        p = self.p
        if kind == "zero":
            return [0] * count
        if kind == "one":
            return [1] * count
        if kind == "p_minus_1":
            return [p - 1] * count
        if kind == "edges":
            pick = [0, 1, p - 1]
            return [pick[i % 3] if self.rng.random() < 0.5 else self.rng.randrange(p)
                    for i in range(count)]
        return [self.rng.randrange(p) for _ in range(count)]

    # DESCRIPTOR CHECKS, IN THE ORDER OF THE SPECIFICATION
    def refusal(self, d):
        n, batch, flags = d["log_size"], d["batch"], d["flags"]
        coset = flags >> 1 & 1
        if flags & ~3 or any(d["rsvd"]):
            return "DESC_RSVD"
        if n == 0 or n > self.log_max or batch == 0 or batch << n > 1 << self.log_max:
            return "DESC_SIZE"
        arrays = [d["src"], d["dst"], d["scratch"]]
        if any(base % ALIGN for base in arrays):
            return "DESC_ALIGN"
        length = batch << n << 5
        if any(base + length > SPACE_END for base in arrays):
            return "DESC_SPACE"

        # scratch is checked for every job, but dst may share it when only one pass runs
        def overlap(a, b):
            return a < b + length and b < a + length
        if overlap(d["src"], d["dst"]) or overlap(d["src"], d["scratch"]) or (
                n > self.sub and overlap(d["dst"], d["scratch"])):
            return "DESC_OVERLAP"
        if coset and (d["shift"] >= self.p or d["shift_inv"] >= self.p or
                      d["shift"] * d["shift_inv"] % self.p != 1):
            return "DESC_SHIFT"
        return None

    @staticmethod
    def descriptor_beats(d):
        raw = bytearray(128)
        raw[0:8] = d["src"].to_bytes(8, "little")
        raw[8:16] = d["dst"].to_bytes(8, "little")
        raw[16:24] = d["scratch"].to_bytes(8, "little")
        raw[24] = d["log_size"] & 0xFF
        raw[25] = d["flags"] & 0xFF
        raw[28:32] = (d["batch"] & 0xFFFFFFFF).to_bytes(4, "little")
        raw[32:40] = d["tag"].to_bytes(8, "little")
        raw[64:96] = d["shift"].to_bytes(32, "little")
        raw[96:128] = d["shift_inv"].to_bytes(32, "little")
        for offset, value in d["rsvd_bytes"]:
            raw[offset] = value
        return [int.from_bytes(raw[i:i + 32], "little") for i in range(0, 128, 32)]

    # ONE JOB
    def random_job(self, job):
        """A valid job of random size, batch, direction and shift, within the case's element budget."""
        budget = job["random"]
        n = self.rng.randint(1, min(self.log_max, budget.bit_length() - 1))
        batch = self.rng.randint(1, max(1, min(budget >> n, (1 << self.log_max) >> n)))
        drawn = {"n": n, "batch": batch, "inverse": self.rng.random() < 0.5,
                 "coset": self.rng.random() < 0.5}
        drawn.update({k: v for k, v in job.items() if k != "random"})
        return drawn

    def job(self, job):
        seq = self.seq
        self.seq += 1
        if "random" in job:
            job = self.random_job(job)
        n = job.get("n", 1)
        batch = job.get("batch", 1)
        inverse = bool(job.get("inverse", False))
        coset = bool(job.get("coset", False))
        six_step = n > self.sub
        count = batch << n
        base = ARRAY_REGION + seq * JOB_STRIDE
        place = job.get("place", {})
        src = self.value(place.get("src", base))
        dst = self.value(place.get("dst", base + ARRAY_STRIDE))
        scratch = self.value(place.get("scratch", base + 2 * ARRAY_STRIDE))

        if coset:
            shift = self.value(job["shift"]) if "shift" in job else self.rng.randrange(2, self.p)
            shift_inv = pow(shift, -1, self.p) if shift % self.p else 0
        else:
            shift, shift_inv = 0, 0
            if job.get("ignored_shift"):
                shift, shift_inv = self.rng.randrange(1 << 256), self.rng.randrange(1 << 256)
        tag = job.get("tag", self.rng.randrange(1, 1 << 64))
        desc = {"src": src, "dst": dst, "scratch": scratch, "log_size": n,
                "flags": int(inverse) | int(coset) << 1, "batch": batch, "tag": tag,
                "shift": shift, "shift_inv": shift_inv, "rsvd_bytes": []}
        places = {"src": src, "dst": dst, "scratch": scratch}
        for key, value in job.get("desc", {}).items():
            if key == "rsvd":
                desc["rsvd_bytes"] = [tuple(item) for item in value]
            else:
                desc[key] = self.value(value, places)
        desc["rsvd"] = [v for o, v in desc["rsvd_bytes"] if o in range(26, 28) or o in range(40, 64)]
        beats = self.descriptor_beats(desc)
        reason = self.refusal(desc)
        name = job.get("name", self.describe(n, batch, inverse, coset))

        slot = self.head
        self.slots[seq] = slot
        self.head = (self.head + 1) % (1 << self.ring_log2)
        want = {"status": "OK", "reason": "NONE", "pass": 0, "index": 0, "tag": tag, "retries": 0,
                "passes": 1 if not six_step else 5}
        noaccess = reason is not None or job.get("noaccess", False)

        if "desc_error" in job:
            slot_addr = DRING_BASE + slot * SLOT_BYTES
            self.emit("rderr", f"{slot_addr:x}", f"{slot_addr + SLOT_BYTES:x}", RESP[job["desc_error"]])
            want.update(status="DESC_ERROR", reason="BUS_ERROR", tag=0, passes=0)
            noaccess = True
        elif reason is not None:
            want.update(status="BAD_DESC", reason=reason, passes=0)
        if "record_error" in job:
            slot_addr = CRING_BASE + slot * SLOT_BYTES
            self.emit("wrerr", f"{slot_addr:x}", f"{slot_addr + SLOT_BYTES:x}", RESP[job["record_error"]])
            self.emit("werr", seq, f"{slot_addr:x}", f"{slot_addr + SLOT_BYTES:x}")
        self.emit("job", seq, count, int(noaccess), *(f"{b:x}" for b in beats), name)
        if "rtimeout" in job:
            wait = job["rtimeout"]
            self.emit("rtimeout", seq, WAITS[wait["wait"]], int(wait.get("clear") == "at_once"))
        if job.get("pfault_in_fetch"):
            self.emit("pfault", seq)

        if not noaccess:
            self.emit("region", seq, 0, f"{src:x}", f"{src + count * ELEM_BYTES - 1:x}")
            self.emit("region", seq, 1, f"{dst:x}", f"{dst + count * ELEM_BYTES - 1:x}")
            if six_step:
                self.emit("region", seq, 1, f"{scratch:x}", f"{scratch + count * ELEM_BYTES - 1:x}")
            self.arrays(job, seq, want, n, batch, inverse, coset, shift, shift_inv, src, dst, scratch)

        want.update(job.get("expect", {}))
        self.record(seq, want, job)
        if job.get("check", True) is False:
            self.emit("unchecked", seq)
        if "setup" in job:
            self.emit("setup", seq, job["setup"])
        for counter, (low, high) in job.get("counts", {}).items():
            self.emit("jobcount", seq, counter, low, high)
        if "rate" in job:
            rate = job["rate"]
            passes = 5 if six_step else 1
            if "min_rate" in rate:
                self.emit("rate", seq, rate["name"], 0, rate["min_rate"], count * passes)
            else:
                self.emit("rate", seq, rate["name"], 1, rate["max_cycles"], count * passes)
        for action in job.get("actions", []):
            self.action(seq, action, src, dst, scratch)
        return seq

    def describe(self, n, batch, inverse, coset):
        words = ["inverse" if inverse else "forward"]
        if coset:
            words.append("coset")
        words.append(f"n={n}")
        if batch > 1:
            words.append(f"B={batch}")
        return " ".join(words)

    def arrays(self, job, seq, want, n, batch, inverse, coset, shift, shift_inv, src, dst, scratch):
        count = batch << n
        six_step = n > self.sub
        plan = nm.pass_plan(n, self.sub, inverse, coset)
        bases = {"src": src, "dst": dst, "scratch": scratch}

        values = self.make_input(job.get("input", "random"), count)
        for i, value in enumerate(job.get("values", [])):
            values[i] = self.value(value)
        range_bad = []
        for bad in job.get("bad", []):
            values[bad["index"]] = self.value(bad["value"])
            range_bad.append(bad["index"])
        self.emit_values("src", f"{src:x}", values)
        dst_fill = [self.rng.randrange(self.p) for _ in range(count)]
        scratch_fill = [self.rng.randrange(self.p) for _ in range(count)] if six_step else []
        self.emit_values("fill", f"{dst:x}", dst_fill)
        if six_step:
            self.emit_values("fill", f"{scratch:x}", scratch_fill)

        # ERROR RANGES
        read_bad = {"src": set(), "dst": set(), "scratch": set()}
        for error in job.get("read_error", []):
            lo = bases[error["array"]] + error["index"] * ELEM_BYTES
            hi = lo + error.get("count", 1) * ELEM_BYTES
            self.emit("rderr", f"{lo:x}", f"{hi:x}", RESP[error.get("resp", "SLVERR")])
            if error.get("resp") != "EXOKAY":
                read_bad[error["array"]].update(range(error["index"], error["index"] + error.get("count", 1)))
        write_bad = {"dst": set(), "scratch": set()}
        for error in job.get("write_error", []):
            lo = bases[error["array"]] + error["index"] * ELEM_BYTES
            hi = lo + error.get("count", 1) * ELEM_BYTES
            self.emit("wrerr", f"{lo:x}", f"{hi:x}", RESP[error.get("resp", "SLVERR")])
            if error.get("resp") != "EXOKAY":
                write_bad[error["array"]].update(range(error["index"], error["index"] + error.get("count", 1)))
        corrupt = {}
        for action in job.get("actions", []):
            if action["kind"] == "corrupt":
                corrupt.setdefault(action["array"], set()).add(action["index"])
        if "read_hold" in job and self.read_hold(job["read_hold"], seq, want, plan, n, batch, bases):
            return

        # FIRST FAILING PASS
        for number, plan_pass in enumerate(plan):
            reads = plan_pass.reads
            if number == 0:
                bus, rng_bad = read_bad["src"], set(range_bad)
            else:
                bus, rng_bad = read_bad[reads], corrupt.get(reads, set())
            first = nm.first_bad(plan_pass, n, batch, bus | rng_bad)
            if first is not None:
                want.update(status="BAD_INPUT" if number == 0 else "BUFFER_ERROR",
                            reason="BUS_ERROR" if first in bus else "RANGE",
                            index=first, passes=number + 1,
                            **{"pass": PASS_CODE[plan_pass.name]})
                return
            if write_bad.get(plan_pass.writes):
                want.update(status="WRITE_ERROR", reason="BUS_ERROR", passes=number + 1,
                            **{"pass": PASS_CODE[plan_pass.name]})
                return

        result = nm.run_job(self.fld, values, n, batch, inverse, coset, shift, shift_inv,
                            self.sub, dst_fill, scratch_fill if six_step else None)
        self.emit_values("expect", f"{seq} {dst:x}", result.dst)
        if six_step:
            self.emit_values("expect", f"{seq} {scratch:x}", result.scratch)

    def read_hold(self, hold, seq, want, plan, n, batch, bases):
        """Emits a read data hold that starts once AFTER elements of the pass are requested, and
        is true when its error beats land, so that the outcome is the first of them in read order."""
        array = hold.get("array", "src")
        number = next(i for i, plan_pass in enumerate(plan)
                      if plan_pass.name == hold.get("pass", plan[0].name))
        plan_pass = plan[number]
        if plan_pass.reads != array:
            raise ValueError(f"pass {plan_pass.name} does not read {array}")
        order = list(nm.read_order(plan_pass, n, batch))
        if plan_pass.kind == "transform":
            burst = 16
        else:
            burst = nm.tile_shape(plan_pass.rows, plan_pass.row_size)[1]
        if len(order) < burst or (1 << n) % burst:
            raise ValueError("read hold in a pass with bursts shorter than its rows")
        position = hold["after"] - 1
        start = order[position - position % burst]
        base = bases[array]
        lo, hi = hold.get("range", [0, len(order)])
        resp = RESP[hold["resp"]] if "resp" in hold else 0
        self.emit("rhold", f"{base + start * ELEM_BYTES:x}", hold.get("nth", 1), hold["cycles"], resp,
                  f"{base + lo * ELEM_BYTES:x}", f"{base + hi * ELEM_BYTES:x}")
        if not hold.get("lands", True) or not resp:
            self.emit("drainorder", seq, f"{base:x}", 0)
            return False
        self.emit_values("drainorder", f"{seq} {base:x}", [i for i in order if lo <= i < hi])
        want.update(status="BAD_INPUT" if number == 0 else "BUFFER_ERROR", reason="BUS_ERROR",
                    passes=number + 1, **{"pass": PASS_CODE[plan_pass.name]})
        return True

    def record(self, seq, want, job):
        word0 = STATUS[want["status"]] | REASON[want["reason"]] << 4 | want["pass"] << 8
        words = [word0, want["index"], want["tag"] & 0xFFFFFFFF, want["tag"] >> 32,
                 want["retries"], want["passes"]]
        mask = 0
        unchecked = set(job.get("mask", []))
        if "retry" in job:
            unchecked |= {"retries", "passes"}
            low, high = job["retry"]
            base = -1 if "passes" in job.get("mask", []) else want["passes"]
            self.emit("retry", seq, low, high, base)
        for i, name in enumerate(RECORD_FIELDS):
            if name not in unchecked:
                mask |= 1 << i
        self.emit("record", seq, f"{mask:x}", *(f"{w:x}" for w in words))

    def action(self, seq, action, src, dst, scratch):
        kind = ACTIONS[action["kind"]]
        addr, value, target = 0, 0, 0
        if action["kind"] == "corrupt":
            addr = {"src": src, "dst": dst, "scratch": scratch}[action["array"]] + action["index"] * ELEM_BYTES
            value = self.value(action["value"])
        if action["kind"] == "timeout":
            value = action["value"]
        if action["kind"] == "upset":
            target = UPSET_TARGETS[action["target"]]
            addr = action.get("unit", 0)
            value = sum(1 << b for b in action.get("bits", [0]))
        self.emit("act", kind, seq, EVENTS[action.get("event", "desc")], action.get("pass", 0),
                  action.get("delay", 0), f"{addr:x}", f"{value:x}", target, action.get("nth", 1))

    # WHOLE CASE
    def build(self):
        spec = self.spec
        memory = spec.get("memory", {})
        self.emit("cfg", self.bits, self.sub)
        self.emit("watchdog", spec.get("watchdog_cycles", 1_000_000))
        self.emit("mem", memory.get("latency", 200), memory.get("stall_percent", 25),
                  int(memory.get("reorder", True)), spec.get("seed", 1))
        if "write_stall_percent" in memory:
            self.emit("wmem", memory["write_stall_percent"])
        if "pass_timeout" in spec:
            self.emit("timeout", f"{spec['pass_timeout']:x}")
        if "scrub" in spec:
            self.emit("scrub", *(f"{v:x}" for v in spec["scrub"]))
        self.emit("rings", f"{DRING_BASE:x}", f"{CRING_BASE:x}")
        for action in spec.get("reset_actions", []):
            self.action(-1, dict(action, event="reset"), 0, 0, 0)
        self.emit("reset")
        phases = expand_sweeps(spec.get("phases", [{"jobs": spec.get("jobs", [])}]))
        for phase in phases:
            if "idle" in phase:
                self.emit("idle", phase["idle"])
                continue
            if "registers" in phase:
                for op in phase["registers"]:
                    if op[0] == "bad":
                        self.emit("regbad", f"{op[1]:x}")
                    elif op[0] == "write":
                        self.emit("regwrite", op[1], f"{op[2]:x}", f"{op[3] if len(op) > 3 else 15:x}")
                    else:
                        self.emit("regcheck", op[1], f"{op[2]:x}", f"{op[3] if len(op) > 3 else 0xFFFFFFFF:x}")
                continue
            if phase.get("reset"):
                for action in phase.get("reset_actions", []):
                    self.action(-1, dict(action, event="reset"), 0, 0, 0)
                self.emit("reset")
                self.head = 0
                continue
            self.ring_log2 = phase.get("ring_log2", 4)
            jobs = [self.job(job) for job in phase["jobs"]]
            self.stalls(phase)

            # A reset ends the run, so the job it meets and every later one are not checked
            cut = [i for i, job in enumerate(phase["jobs"])
                   if any(a["kind"] == "reset" for a in job.get("actions", []))]
            if cut:
                for seq in jobs[cut[0]:]:
                    self.emit("unchecked", seq)
            for seq in jobs:
                self.emit("post", seq)
            self.emit("run", self.ring_log2)
            if cut:
                self.head = 0
        if "inflight_min" in spec:
            self.emit("inflight", spec["inflight_min"])
        for name, (low, high) in spec.get("counts", {}).items():
            self.emit("count", name, low, high)
        self.emit("end")
        return "\n".join(self.lines) + "\n"

    def stalls(self, phase):
        for stall in phase.get("stalls", []):
            seq = stall["job"]
            if stall["array"] == "desc":
                addr = DRING_BASE + self.slots[seq] * SLOT_BYTES
            elif stall["array"] == "record":
                addr = CRING_BASE + self.slots[seq] * SLOT_BYTES
            else:
                base = ARRAY_REGION + seq * JOB_STRIDE + {"src": 0, "dst": 1, "scratch": 2}[stall["array"]] * ARRAY_STRIDE
                addr = base + stall["index"] * ELEM_BYTES
            channel = stall.get("channel", "b" if stall.get("write") or stall["array"] == "record" else "r")
            if channel == "b":
                self.emit("wstall", f"{addr:x}", stall["cycles"])
            elif channel in ("ar", "aw", "w"):
                self.emit(f"{channel}hold", f"{addr:x}", stall["cycles"])
            else:
                self.emit("stall", f"{addr:x}", stall.get("nth", 1), stall["cycles"])


def expand_sweeps(phases):
    """A phase with "sweep": {"count": N, "step": S} runs N times, each run with every action of its
    jobs S cycles later than the run before."""
    out = []
    for phase in phases:
        sweep = phase.get("sweep")
        if sweep is None:
            out.append(phase)
            continue
        for run in range(sweep["count"]):
            shift = run * sweep["step"]
            jobs = []
            for job in phase["jobs"]:
                copy = dict(job, actions=[dict(action, delay=action.get("delay", 0) + shift)
                                          for action in job.get("actions", [])])
                if "name" in job:
                    copy["name"] = f"{job['name']}, run {run}"
                jobs.append(copy)
            out.append(dict({key: value for key, value in phase.items() if key != "sweep"}, jobs=jobs))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("outdir")
    args = parser.parse_args()
    spec = json.loads(pathlib.Path(args.case).read_text())
    out = pathlib.Path(args.outdir)
    out.mkdir(parents=True, exist_ok=True)
    (out / "case.txt").write_text(Case(spec).build())
    return 0


if __name__ == "__main__":
    sys.exit(main())
