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
make lint test elab coverage formal mutants
```

`make lint` runs Verilator and slang on the full-size build and on the
96-bit layout build and checks the generated curve table. `make test` runs
the model's self-tests, every case of the `ci` suite in `dv/tests/cases` and
a 20-trial slice of the upset campaign. `make elab` runs the synthesis lint
and fails on any warning. `make coverage` runs every `ci` case again under
Verilator and fails under 90 percent of the lines or of the branches of
`rtl/`, on a cover point that is never reached, and on a case that fails to
build or run or leaves no readable coverage data. Each exclusion is in
`dv/coverage_waivers.txt` with its reason and the text of the lines it
excludes. One cover point is waived there (see the known issues). `make formal` runs the
bounded and progress proofs of the scheduler, the unbounded proof of the
SEC-DED decoder and their simulation twins, and `make mutants` runs 30
planted faults, each against the case that kills it. `.ci/run` installs the
Python packages and runs the test command. CI_TIME_SENTENCE
Cases listed in `dv/tests/known_issues.txt` still run and are reported, but
do not fail the suite.

Other targets run outside the per-landing check:

| target | what it does |
| --- | --- |
| `make sweep` | parameter sweep cases (field widths, windows, batches) |
| `make upsets` | the full campaign of 1,000 single-bit upsets, sharded on every core |
| `make synth`, `make synth-f96` | synthesis and timing of the full-size and the layout build |
| `make pnr` | layout of the 96-bit build, equivalence of its netlists and the gate-level runs |

The tools behind these targets, their versions and their scripts are listed
in `tools/README.rst`.

## Measured results

Every figure below was measured by the make target in its last column.
Rates follow the definitions in `doc/interface.rst` (a pass after the job's
first pass, 200 cycles of memory latency, backpressure on 25 percent of
cycles on every channel).

| figure | value | target | measured by |
| --- | --- | --- | --- |
| uniform accumulation rate, 2^14 points, 381 bits, 13-bit windows, batches of 256 | 0.1655 additions per cycle (multiplier busy 79 percent) | 0.15 | `make test` (rate_uniform_bls) |
| same-bucket accumulation rate, same conditions | 0.1295 additions per cycle | 0.075 | `make test` (rate_same_bucket_bls) |
| first pass with the on-curve check, uniform | 0.1185 additions per cycle | | `make test` (rate_uniform_bls) |
| reads in flight, peak | 24 bursts of 512 bytes | at least 16 | `make test` (rate_uniform_bls) |
| reduction of a full 13-bit window, 381 bits | 124,315 cycles | budget about 110,000 | `make test` (rate_uniform_bls) |
| multiplier latency, 381 bits | 33 cycles | at most 48 | `make test` (unit_fmul_bls) |
| single inversion, 381 bits | 1,170 cycles | at most 2,000, design limit 1,300 | `make test` (unit_finv_bls_b256) |
| upsets, 20-trial slice of the campaign | 20 correct sums (17 corrected, 3 retried), no escape | 99 percent correct | `make test` |
| upsets, trials 20 to 311 of the campaign | 292 correct sums (174 corrected, 118 retried), no flagged fault, no escape | 99 percent correct | the harness of `make upsets`, stopped after 292 of its trials |
| full size synthesis, ASAP7 slow corner, 2,500 ps | 908,341 cells, 428,445 um^2, worst slack +45 ps | no negative slack | `make synth` |
| 96-bit layout build synthesis | 290,094 cells, 89,416 um^2, worst slack +7 ps | no negative slack | `make synth-f96` |
| planted faults | 29 of 30 killed, 1 waived | at most 2 waived | `make mutants` |
| line and branch coverage of `rtl/` | 95.5 percent of lines, 96.6 percent of branches, 3 of 4 cover points | 90 percent, every cover point | `make coverage` |
| scheduler proof at 3-bit windows, batches of 4 | no counterexample to depth 20 (24 in a narrowed environment), every cover reached | | `make formal` |

The full campaign of 1,000 trials (`make upsets`) has not been run to the
end: one trial is a 2^14-point window pass of about 261,000 cycles, and the
run was stopped after trial 311.

## Known issues

Each item below was found by a run or by reading the design, and is not
fixed in this version.

- The reduction of a full 4,096-bucket window takes REDUCE_CYCLES cycles
  (`make test`, rate_uniform_bls), over the architecture's budget of about
  110,000. Two versions were tried: 32 segments alone reached 125,426
  cycles, and 32 segments joined in a tree with one product fewer per
  addition reached the figure above. About 109,700 of those cycles carry a
  product, so the multiplier's slots alone come close to the budget.
- A flipped bit in one of the adder's slot handles or multiplier tags, or
  two flipped bits in one slot metadata word, fails the window but can send
  the result to the wrong bucket, entry or context, so the pass can wait
  forever. The engine has no pass time-out. Found by reasoning, not by a
  case.
- An operation whose scheduler parity check fails is still sent to the
  adder, and a wrong batch or slot number there could keep its batch from
  retiring, which would hang the pass. The scheduler's denominator records
  (batch, slot, count) carry no parity. Both were found by reasoning, and no
  case flips these words.
- The point coordinates held outside the collision store, the adder's
  operands and the on-curve product RAMs carry no parity. An upset there
  gives a point that is almost always off the curve, which the acceptance
  test or the on-curve recheck catches. This follows from reasoning and is
  not covered by the upset campaign.
- After a landing parity error on an element that is itself off the curve,
  while a later element is also bad, the job is refused with the later
  element's index. `doc/interface.rst` states this.
- The cases named store_fill_* load the collision store heavily under
  backpressure, stops and aborts, but peak below a full store. Only
  store_full_small (a 24-entry store) fills it.
- The scheduler's proofs are bounded: conservation and conflict freedom to
  depth 20 (24 in a narrowed environment) and the progress properties to
  depth 20 in a fair environment. The 48-cycle bound on a full store
  without a freed entry is longer than that depth, so only its simulation
  twins check it.
- Planted fault M15 (one idle cycle after each read request in the fetch
  sequencer) is waived: it costs throughput only, and no case checks that
  read requests can issue in back-to-back cycles.
- A scrub write-back race is only hit by chance in the scrubbing cases, and
  the testbench cannot see whether a scrub write-back was dropped.
- `make synth-gv_padd` and `make synth-gv_reduce` on a unit alone fail on
  paths from an input port, with the ports' 500 ps input delay. In the full
  design these paths are register to register.
KNOWN_EXTRA