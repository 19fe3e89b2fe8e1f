#!/usr/bin/env python3
"""Writes OUTDIR/vectors.txt for tb_gv_ntt_core from a unit case (dv/tests/cases/unit_ntt_core_*.json).

The file is read one keyword at a time, values in hexadecimal:

  cfg FIELD_BITS SUB_LOG_MAX
  twiddle COUNT V..                       stage tables in Montgomery form, stage 0 first
  pass MODE LOG_M INVERSE ROWS BUBBLE CUT
       X.. Y..                            ROWS * 2^LOG_M inputs, then the unnormalized transforms
  end

MODE 0 runs the pass to its end, 1 flushes it and 2 resets the core after CUT
elements. BUBBLE is the percentage of cycles with valid low.
"""

import argparse
import json
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import ntt_model as nm  # noqa: E402
from ntt_field import field  # noqa: E402

MODE_RUN, MODE_FLUSH, MODE_RESET = 0, 1, 2
STAGE_CHECK_LOG = 8  # rows up to this size are also run through the stage model


def make_row(rng, fld, size):
    p = fld.p
    kind = rng.randrange(10)
    if kind == 0:
        return [p - 1] * size
    if kind == 1:
        row = [0] * size
        row[rng.randrange(size)] = rng.choice((1, p - 1))
        return row
    if kind == 2:
        return [rng.choice((0, 1, p - 1)) for _ in range(size)]
    if kind == 3:
        # near the top of the field, the widest sums and differences
        return [p - 1 - rng.randrange(4) for _ in range(size)]
    return [rng.randrange(p) for _ in range(size)]


def expected_rows(fld, rows, inverse):
    out = []
    for row in rows:
        y = nm.transform(fld, row, inverse)
        if len(row) <= 1 << STAGE_CHECK_LOG and nm.transform_stages(fld, row, inverse) != y:
            raise AssertionError("stage model and radix-2 recursion disagree")
        out.append(y)
    return out


def plan(options, sub_log_max, rng):
    """(mode, log_m, inverse, rows, bubble, cut) for every pass, in order."""
    sizes = options.get("sizes", list(range(1, sub_log_max + 1)))
    rows = options.get("rows", 4)
    large_log = options.get("large_log", sub_log_max + 1)
    rows_large = options.get("rows_large", rows)
    bubbles = options.get("bubbles", [0, 20, 50])

    def row_count(log_m):
        return rows_large if log_m >= large_log else rows

    passes = []
    for log_m in sizes:
        passes.append([MODE_RUN, log_m, 0, row_count(log_m)])
    for log_m in reversed(sizes):
        passes.append([MODE_RUN, log_m, 1, row_count(log_m)])
    for _ in range(options.get("extra", 0)):
        log_m = rng.choice(sizes)
        passes.append([MODE_RUN, log_m, rng.randrange(2), row_count(log_m)])

    # Cut passes go mid-list, each followed by a full pass of another size
    for mode, key in ((MODE_FLUSH, "flush_cut"), (MODE_RESET, "reset_cut")):
        if options.get(key):
            log_m = max(size for size in sizes if size < max(sizes)) if len(sizes) > 1 else sizes[0]
            at = rng.randrange(1, len(passes))
            passes.insert(at, [mode, log_m, rng.randrange(2), 2])

    out = []
    for number, (mode, log_m, inverse, count) in enumerate(passes):
        size = 1 << log_m
        cut = 0
        if mode != MODE_RUN:
            cut = rng.randrange(size // 2, count * size)
        out.append((mode, log_m, inverse, count, bubbles[number % len(bubbles)], cut))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("outdir")
    args = parser.parse_args()

    case = json.loads(pathlib.Path(args.case).read_text())
    defines = dict(item.split("=", 1) for item in case["defines"] if "=" in item)
    bits = int(defines["GV_NTT_FIELD_BITS"])
    sub_log_max = int(defines["GV_NTT_SUB_LOG_MAX"])
    options = case.get("vectors", {})
    fld = field(bits)
    rng = random.Random(case.get("seed", 1))

    outdir = pathlib.Path(args.outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    lines = [f"cfg {bits} {sub_log_max}"]

    table = []
    for stage in range(sub_log_max):
        table += [fld.to_mont(v) for v in nm.stage_twiddles(fld, stage)]
    lines.append(f"twiddle {len(table)}")
    lines += [f"{v:x}" for v in table]

    elements = 0
    for mode, log_m, inverse, count, bubble, cut in plan(options, sub_log_max, rng):
        rows = [make_row(rng, fld, 1 << log_m) for _ in range(count)]
        lines.append(f"pass {mode} {log_m} {inverse} {count} {bubble} {cut}")
        lines += [f"{v:x}" for row in rows for v in row]
        lines += [f"{v:x}" for row in expected_rows(fld, rows, bool(inverse)) for v in row]
        elements += count << log_m
    lines.append("end")

    (outdir / "vectors.txt").write_text("\n".join(lines) + "\n")
    print(f"vectors: {elements} elements for FIELD_BITS {bits}, SUB_LOG_MAX {sub_log_max}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
