# Gavial-MSM

Gavial-MSM is a multi-scalar multiplication engine for the G1 group of
BLS12-381, written in SystemVerilog for a prover card. It sums up to 2^24
affine point and scalar pairs per job with Pippenger buckets over 13-bit
signed-digit windows, adds points in affine batches that share one field
inversion, and reduces the buckets in XYZZ coordinates. Bad input is refused
and upsets are caught before a result is reported.

```
            AXI4-Lite                    AXI4 (256-bit)
               |                          ^      |
        +------v--------------------------+------v----------------------------+
        | gv_host  registers, ring, job controller, read and write masters    |
        +----+---------------------^--------------------------------------------+
             | pass control        | bad input, window results
        +----v------+   +---------+   +------------+  denominators  +---------+
        | gv_ingest |-->|gv_recode|-->|  gv_sched  |--------------->| gv_finv |
        +----+------+   +---------+   +--+---^--+--+                +----+----+
             |                 bucket rd |   |  | operands               | inverses
             |                 and write |   |  +-------------> +--------v--+
             |                           v   | landed   pair    |  gv_padd  |
             |                     +-----------+ <--------------+-----+-----+
             |                     | gv_reduce | <---- write-back ----+
             |                     +-----+-----+
             +-------------+-------------+------ gv_fmul (shared multiplier)
```

## Features

- Up to 2^24 points per job, one window per pass over the inputs, windows run
  from the top down and folded by Horner's rule; a job can cover a window
  range so that one MSM can be split across engines.
- Signed digits with a carry lookahead over the whole scalar, 4,096 buckets
  per window at 13 bits.
- Bucket scheduler with a busy bit per bucket set at lookup, a parking slot
  per bucket, pair additions for colliding points, and batches of up to 256
  additions to distinct buckets in three batch contexts.
- Batch inversion with Montgomery's trick over interleaved lanes and one
  divstep inverter (1,134 cycles per inversion at 381 bits).
- One fully pipelined Montgomery multiplier (33-cycle latency at 381 bits)
  with add and subtract lanes, shared by every unit in fixed priority.
- Bucket memory with Hsiao SEC-DED on every 64-bit word, segmented XYZZ
  running sums, acceptance tests on every window sum and total, a checkpoint
  and one retry per window, and a permanent-fault flag.
- Input checks (encoding, ranges, on-curve with one recheck, bus errors) with
  the reason and the index of the first bad element.
- Descriptor and completion rings in host memory, AXI4-Lite registers, a
  level interrupt, and a C register header in `sw/gv_msm_regs.h`.

Subgroup membership of the points is not checked. It is the host's job.

## Layout of the repository

| folder | contents |
| --- | --- |
| `rtl/` | the design, `rtl/gv_msm.f` lists its files |
| `dv/` | reference model (`dv/model`), testbenches, test cases and the test runner |
| `doc/` | interface specification, architecture, design review |
| `syn/` | timing constraints and the layout build wrapper |
| `sw/` | register header |
| `tools/` | scripts of the simulator and the synthesis tool, see `tools/README.rst` |

## Building and testing

The test command is:

```
make lint test elab
```

`make lint` runs Verilator and slang on the full-size build and on the
96-bit layout build and checks the generated curve table. `make test` runs
the model's self-tests and every case of the `ci` suite in
`dv/tests/cases`, and `make elab` runs the synthesis lint. `make sweep` runs
the parameter sweep cases, and `make synth` synthesizes and times the
full-size design. `.ci/run` installs the Python packages and runs the test
command. Cases listed in `dv/tests/known_issues.txt` still run and are
reported, but do not fail the suite.

## Measured results

| figure | value | target | measured by |
| --- | --- | --- | --- |
| uniform accumulation rate, 2^14 points, 381 bits | 0.126 additions per cycle | 0.15 | `make test` (rate_uniform_bls) |
| reduction of one 13-bit window, 381 bits | about 124,000 cycles | | `make test` (rate_uniform_bls) |
| multiplier latency, 381 bits | 33 cycles | at most 48 | unit_fmul_bls in `make test` |
| single inversion, 381 bits | 1,170 cycles | at most 2,000 | unit_finv_bls_b256 in `make test` |

## Known issues

- The uniform accumulation rate is 0.126 bucket additions per cycle, short
  of the 0.15 target, because the inverter refuses denominators while the
  scheduler still has a free batch context.
- The reduction of a full 4,096-bucket window takes about 124,000 cycles,
  over the architecture's budget of about 110,000.
