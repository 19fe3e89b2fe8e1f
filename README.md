# Gavial-MSM

Gavial-MSM holds two engines for a prover card, written in SystemVerilog
for one 400 MHz clock on ASAP7. Each block stands alone with its own top,
registers and AXI ports, and both take their RAM wrappers, SEC-DED codes,
Montgomery multiplier, FIFOs and AXI masters from `rtl/lib`. Both are
designed so that a wrong result is never reported as good. Bad input is
refused with a reason and an index, and upsets are caught by acceptance
tests, codes and retries. The known issues of each block list the faults
that the design leaves uncovered.

| block | function | state | top and file list |
| --- | --- | --- | --- |
| gv_msm | multi-scalar multiplication on BLS12-381 G1 | release 1.0, frozen | `rtl/gv_msm.sv`, `rtl/gv_msm.f` |
| gv_ntt | number-theoretic transforms over the BLS12-381 scalar field | in development, VERSION 0.1 | `rtl/ntt/gv_ntt.sv`, `rtl/gv_ntt.f` |

## Layout of the repository

| folder | contents |
| --- | --- |
| `rtl/` | the design. `rtl/lib` holds the units both blocks use, `rtl/ntt` the NTT engine, and the other folders gv_msm's units |
| `dv/` | reference models (`dv/model`), testbenches, test cases and the test runner |
| `doc/` | interface specifications (`interface.rst`, `ntt_interface.rst`), architecture notes (`architecture.rst`, `ntt_architecture.rst`) and the design review of both blocks (`design_review.rst`) |
| `syn/` | timing constraints, the layout build wrappers (`gv_msm_f96.sv`, `gv_ntt_f64.sv`) and the layout settings |
| `sw/` | register headers (`gv_msm_regs.h`, `gv_ntt_regs.h`) |
| `tools/` | commands of the simulator, synthesis, the router and the equivalence check, see `tools/README.rst` |

## Building and testing

The test command, which `.ci/run` runs, is:

```
make lint test elab coverage formal mutants
```

`.ci/run` installs the Python packages galois and pytest in `build/venv`
and runs the parts of the command with that interpreter, one make call
each. A run outside `.ci/run` needs the same packages, or
`make PYTHON=build/venv/bin/python` after a first CI run. Cases listed in
`dv/tests/known_issues.txt` still run and are reported, but do not fail the
suite. The list is empty.

Lint and elab run first, with one job per core. Test, coverage, mutants
and formal then start side by side, and each runs its own pieces in
parallel through `make -j` (test and coverage are split into one target per
block). All of them draw on one pool of slots, one per core, in
`build/slots`: every case generation, simulation and coverage build holds a
slot while it runs, so the parts together keep to one of them per core,
and a long case is not slowed by the others. The proofs
do not take slots themselves, so their part holds a quarter of the slots
(at least one) for as long as it runs and runs that many proof tasks at a
time. Within each part the costliest pieces start first. `.ci/run` prints
the wall time of each part, the processor time of the whole run (the user
and system time of every process it started, from the shell's `times`),
and fails when any part fails.

The command has to pass within the 120 minutes at which CI stops, on two
cores as well as on eight. We plan it at about 110 minutes of processor
time in all, with gv_ntt's coverage, mutants, further proofs and upset
slice in it:

| part | plan, CPU minutes | what it runs |
| --- | --- | --- |
| test | 50 | both blocks' cases, the model's self-tests and the upset slices |
| coverage | 30 | gv_msm on the `cov` cases, gv_ntt on the `ntt-cov` cases |
| mutants | 15 | one case per planted fault |
| formal | 15 | the proofs, split so that no task is much longer than the others |

We timed `.ci/run` with `CI=true` and an empty HOME on clean clones.
Commit 955149c holds the code of the shipped tree (later commits change
only documents and the README) and ran on the idle eight cores. It has
not been run held to two cores (`taskset -c 0,1 bash .ci/run`, so that
`nproc` gives 2). The two-core figure is that of commit ddcdf2f, before
the handshake checks that a flush may withdraw were written in their
present form and before the four abort sweeps of both blocks, which take
about 80 s of processor time in the test part. Commits 153baf3 and ddcdf2f
hold the same code as each other, and the rows of commit a940286 are the
runs of the tree before the RTL repairs. The part
times are wall times of parts that run side by side, so they do not add up
to the whole. The whole command's time counts from the start of `.ci/run`,
the installation of the Python packages included.

| run | whole command | processor time | lint and elab | test | coverage | mutants | formal |
| --- | --- | --- | --- | --- | --- | --- | --- |
| 955149c, eight cores | 21.7 minutes | 166 minutes | 28 s and 7 s | 1,208 s | 1,244 s | 1,269 s | 968 s |
| 153baf3, eight cores | 22.0 minutes | 168 minutes | 24 s and 8 s | 1,237 s | 1,264 s | 1,289 s | 918 s |
| ddcdf2f, two cores | 80.2 minutes | 159 minutes | 63 s and 8 s | 4,400 s | 4,418 s | 4,742 s | 1,157 s |
| a940286, eight cores | 16.2 minutes | 122 minutes | 25 s and 6 s | 896 s | 924 s | 923 s | 614 s |
| a940286, two cores | 58.8 minutes | 116 minutes | 40 s and 4 s | 3,224 s | 2,317 s | 3,468 s | 802 s |

Every part passed in every run. The eight-core runs are within their
limit of 30 minutes. The two-core run misses its limit of 75 minutes by 5
minutes, and it is listed under the known issues of gv_ntt. For its first
31 minutes the other six cores of the machine ran the 96-bit layout and an
equivalence check, which share the memory system with it, so the figure of
an idle machine is not known. The processor time is about 50 minutes over
the plan. The cases and proof properties added with the RTL repairs take
about 5 minutes of it (the largest, ntt_timeout_drain_bus_error at the
default build, 70 s). The rest of the growth over the runs of a940286 was
not traced. rate_uniform_bls and ntt_rate_batch_inverse, each run on a
core of its own beside the two-core run, took 43 s and 78 s of processor
time on commit ddcdf2f and 36 s and 101 s on commit 288c64c, so neither
the testbench nor the RTL is slower by more than that spread.

Before this plan the four long parts ran side by side with one job per
core each. That command took 36 minutes on the idle eight cores and 260
minutes of processor time, so it could not have passed on two cores. In a
run of it on a clean clone of commit 956533c, on the eight cores shared
with other work, the 139 `ci` cases took 1,690 s of processor time
(`make test`, the runner's total), of which the simulator's compiles are
some 110 s (see `tools/README.rst`). Cases are therefore not grouped
under shared compiles. In the same run the 20-trial upset slice took 568 s
(a clean trial and 20 trials of about 27 s each, read from the processor
time of its process) and the 72 `ntt` cases 559 s (the runner's total).

No case has moved out of CI, because none of them runs for minutes of
processor time. In the eight-core run the longest `ci` case
(rate_uniform_bls) took 62 s, the longest `ntt` case
(ntt_rate_batch_inverse) 102 s, and a top-level coverage build with its
first case up to 279 s. On two
cores the length of the run is therefore set by its total processor time,
and no single case sets it.

Coverage of gv_msm is measured on the cases that carry the suite `cov`
(`make coverage-msm`). We chose them from three runs of `dv/coverage.py`
on an earlier RTL, before the flush hold of the multiplier requests, that
together took every `ci` case (the run that
`make coverage-msm-all` makes in one go), by greedy set cover on the points of `rtl/` that each case
hit, weighed by the case's processor time and, for the first case taken
from a build, by that of the build. The 27 cases below, in 9 of the 27
builds, hit every one of the 1,771 points that the 139 cases hit together,
so on that RTL the figures of `make coverage-msm` were those of the whole
suite. On the shipped tree `make coverage-msm` gives 96.6 percent of the
lines (834 of 863), 97.8 percent of the branches (931 of 952) and 5 of 5
cover points. The flush hold, the two cases added with it
(timeout_curve_request_hold and timeout_curve_request_sweep) and the three
abort sweeps added later (abort_reduce_start_sweep,
abort_reduce_start_sweep_scrub and abort_bucket_write_sweep) have not been
through `make coverage-msm-all`, so it is not known whether the 27 cases
still reach all that the whole suite reaches. Every other case, and
every parameter set that coverage leaves out (BLS12-381 among them), keeps
running in `make test` in the simulator, with all its checks.

| build | cases under coverage |
| --- | --- |
| `tb_gv_msm`, TOY64, 8-bit windows, batches of 16 | 15 of its 99 cases |
| `tb_gv_msm`, TOY64, 8-bit windows, batches of 64 | adder_output_stall |
| `tb_gv_msm`, TOY64, 8-bit windows, a 24-deep store | store_full_small |
| `tb_gv_msm`, TOY64, 3-bit windows, batches of 4 | sweep_toy64_w3_b4 |
| `tb_gv_msm`, TOY64, 16-bit windows, batches of 256 | sweep_toy64_w16_b256 |
| `tb_gv_msm`, TOY128, 13-bit windows, batches of 16 | sweep_toy128_w13_b16 |
| `tb_gv_msm_regs`, TOY64 | 5 of its 6 cases |
| `tb_gv_finv`, TOY64, batches of 16 | unit_finv_toy64_b16 |
| `tb_gv_finv`, TOY64, batches of 256 | unit_finv_toy64_b256 |

A build costs far more than most of its cases, so the selection takes few
builds. `make coverage-msm` then passed on these 27 cases with the figures
above, in 1,295 s of processor time (703 s on two slots, on the loaded
machine), where the whole suite took about 3,900 s in the three runs. The
selection holds only for the RTL and cases it was made on. `make coverage-msm-all`
runs the whole `ci` suite under coverage, outside CI, and prints the
selection again, and the `cov` tags must follow it when the RTL or the
cases change.

gv_ntt's coverage (`make coverage-ntt`) runs the cases of the suite
`ntt-cov`, or the whole `ntt` suite while no case carries that suite, and
reports on `rtl/ntt` and the `rtl/lib` files of the gv_ntt build, with its
own exclusions in `dv/coverage_waivers_ntt.txt` and a breakdown by unit.

Each check of the test command covers the two blocks as follows.

| check | gv_msm | gv_ntt |
| --- | --- | --- |
| `make lint` | Verilator and slang on the full-size build and on the 96-bit layout build, and the check of the generated curve table | Verilator and slang on the default build and on the 64-bit layout build, and the check of the generated field table (`make lint-ntt`) |
| `make test` | the model's self-tests (`make test-model`), every case of the `ci` suite in `dv/tests/cases` (`make test-msm`) and a 20-trial slice of the upset campaign (`make test-upsets`) | the model's self-tests, every case of the `ntt` suite (`make test-ntt`) and a 20-trial slice of its upset campaign (`make test-upsets-ntt`) |
| `make elab` | the synthesis lint of both builds, failing on any warning | the same for both builds (`make elab-ntt`) |
| `make coverage` | the `cov` cases again under Verilator (`make coverage-msm`), reported on `rtl/` outside `rtl/ntt` | the `ntt-cov` cases under Verilator (`make coverage-ntt`), reported on `rtl/ntt` and the `rtl/lib` files of its build |
| `make formal` | the scheduler's bounded and progress proofs, the SEC-DED decoder's check at depth 4 from an unconstrained register state and their simulation twins | bounded proofs of the core's reorder buffer, the tile transposer, the fetch's landing buffer and the store's write buffer, and their simulation twins. The write barrier and the rule that no pass writes the array it reads are checked by assertions at the AXI port in every top-level case (`dv/tb/ntt/tb_ntt_invariants.sv`) |
| `make mutants` | 30 planted faults (`dv/mutants/mutants.tsv`) | 30 planted faults of its own table (`dv/mutants/mutants_ntt.tsv`) |

Other targets run outside the per-landing check:

| target | what it does |
| --- | --- |
| `make coverage-msm-all` | gv_msm's coverage on every `ci` case, and the fewest builds and cases that reach all it reaches |
| `make sweep` | gv_msm's parameter sweep cases (field widths, windows, batches) |
| `make upsets` | gv_msm's full campaign of 1,000 single-bit upsets, sharded on every core |
| `make synth`, `make synth-f96` | synthesis and timing of gv_msm's full-size and layout build |
| `make pnr` | layout of gv_msm's 96-bit build, equivalence of its netlists and the gate-level runs |
| `make sweep-ntt` | gv_ntt's parameter sweep, the `ntt-sweep` suite |
| `make rate-ntt` | gv_ntt's rate case of a 2^16-point job, the `ntt-rate` suite, which runs for several minutes |
| `make upsets-ntt` | gv_ntt's campaign of 1,000 single-bit upsets over a 2^13-point forward coset job, at 128 bits with SUB_LOG_MAX 7 |
| `make synth-ntt` | synthesis and timing of gv_ntt's default build in one run |
| `make synth-ntt-f64` | synthesis and timing of gv_ntt's layout build (64 bits, SUB_LOG_MAX 6, `syn/gv_ntt_f64.sv`) |
| `make pnr-ntt` | layout of gv_ntt's layout build with `syn/ntt/config.mk`, equivalence of its netlists and the gate-level runs (`make pnr-ntt-gate-test`, `make pnr-ntt-gate-reset`) |
| `make pnr-ntt-unit-<unit>`, `make pnr-ntt-unit-eq-<unit>` | layout of one unit of the layout build from the same config and constraints, and the equivalence of its routed netlist |
| `make synth-ntt-units`, `make synth-gv_ntt_<unit>` | synthesis and timing of each unit of gv_ntt alone, or of the one named (host, fetch, xpose, scale, core, check, store, setup) |

The tools behind these targets, their versions and their scripts are listed
in `tools/README.rst`.

## gv_msm

gv_msm is a multi-scalar multiplication engine for the G1 group of
BLS12-381. It sums up to 2^24 affine point and scalar pairs per job with
Pippenger buckets over 13-bit signed-digit windows, adds points in affine
batches that share one field inversion, and reduces the buckets in XYZZ
coordinates. Bad input is refused and upsets are caught before a result is
reported.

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

### Features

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
- Parity or SEC-DED codes on the landing storage, the scheduler's indices
  and store, the denominator and inverse records and the adder's slot
  metadata. An error there stops the pass at once and retries the window.
- A pass time-out (PASS_TIMEOUT, 2^20 cycles without progress at reset)
  that turns any hung pass into a window retry.
- Input checks (encoding, ranges, on-curve with one recheck, bus errors) with
  the reason and the index of the first bad element.
- Descriptor and completion rings in host memory, AXI4-Lite registers, a
  level interrupt, and a C register header in `sw/gv_msm_regs.h`.

Subgroup membership of the points is not checked. It is the host's job.

### Release

This is release 1.0, and the VERSION register reads 0x00010000. The RTL
takes fields of 64 to 381 bits, windows of 8 to 16 bits and batches of 16
to 256 additions (`doc/interface.rst`, Parameters). The collision store
holds `3 * BATCH_MAX + 32` entries unless a test build sets it smaller. The
default build is BLS12-381 with 13-bit windows and batches of 256. Test
builds use the toy curves TOY64, TOY96 and TOY128 of `gv_curve_pkg`.

The parameter sets below are built and tested by the make targets in the
last column. A number in parentheses counts the cases of
`dv/tests/cases` at that set. Every case of the `ci` suite runs again under
`make coverage`, and each planted fault of `make mutants` runs against its
own case from this list. What each target measured is under Measured
results.

| field bits (curve) | window bits | batch | store entries | built or run by |
| --- | --- | --- | --- | --- |
| 381 (BLS12-381) | 13 | 256 | 800 | `make lint`, `make elab`, `make synth`, `make test` (13 and the 20-trial upset slice), `make upsets`, `make sweep` (4) |
| 381 | 8 | 16 | 80 | `make test` (1), `make sweep` (1) |
| 381 | 10 | 256 | 800 | `make sweep` (1) |
| 381 | 16 | 64 | 224 | `make sweep` (1) |
| 128 (TOY128) | 8 | 256 | 800 | `make sweep` (1) |
| 128 | 10 | 64 | 224 | `make test` (1), `make sweep` (1) |
| 128 | 13 | 16 | 80 | `make test` (1) |
| 128 | 16 | 16 | 80 | `make sweep` (1) |
| 96 (TOY96) | 8 | 16 | 80 | `make sweep` (1) |
| 96 | 10 | 64 | 224 | `make sweep` (1) |
| 96 | 10 | 256 | 800 | `make lint`, `make elab`, `make synth-f96`, `make pnr` (the layout build `syn/gv_msm_f96.sv`, and netlist_f96 on its netlist) |
| 96 | 13 | 256 | 800 | `make test` (1) |
| 96 | 16 | 64 | 224 | `make sweep` (1) |
| 64 (TOY64) | 8 | 16 | 80 | `make test` (97 and the 6 register cases) |
| 64 | 8 | 64 | 224 | `make test` (1, adder_output_stall) |
| 64 | 8 | 16 | 24 | `make test` (1, store_full_small) |
| 64 | 10 | 64 | 224 | `make test` (1) |
| 64 | 13 | 256 | 800 | `make test` (2) |
| 64 | 16 | 256 | 800 | `make test` (1) |
| 64 | 3 | 4 | 44 | `make test` (1, below the stated window and batch ranges) |

Units and proofs are built at these sizes:

- The multiplier and the modular add and subtract lanes have their own
  testbenches at 64, 96, 128 and 381 bits (`make test`).
- The batch inverter has its own testbench at 64 and 381 bits with batches
  of 16 and 256, once at 381 bits with the RTL multiplier (`make test`).
- The scheduler proofs and their simulation twins use a 4-bit field, 3-bit
  windows, batches of 4 and a store of 4 entries (`make formal`).
- The SEC-DED decoder proof covers one code word of 64 data bits and 8
  check bits (`make formal`).
- `make synth-units` synthesizes each unit alone at the full size. It was
  not run for this release.

The upset plan upset_sweep_doubling (64 bits, 8-bit windows, batches of 16)
is run only by `python3 dv/upsets.py --plan reduce`, and no make target
calls it. It ran once for this release (see Measured results).

### Checks of the release

`make coverage-msm` runs the `cov` cases again under Verilator (see
Building and testing) and fails under
90 percent of the lines or of the branches of `rtl/`, on a cover point that
is never reached, and on a case that fails to build or run or leaves no
readable coverage data. Each exclusion is in `dv/coverage_waivers.txt` with
its reason and the text of the lines it excludes. No cover point is waived.
`make formal` runs the bounded and progress proofs of the scheduler, the
check of the SEC-DED decoder and their simulation twins, and
`make mutants` runs 30 planted faults, each against the case that kills it.
In the release runs, on commits that held gv_msm alone, the parts of the
test command took 811 s (lint, test and elab), 2,419 s (coverage) and
2,118 s (formal and mutants) on clean clones, about 89
minutes in all, on eight cores shared with the other release runs. The
half-hour aim has not been measured on an idle machine. See the runs of
release 1.0 under Measured results.

### Measured results

Every figure below was measured by the make target in its last column.
The runs of release 1.0 below say on which tree each was measured. Rates follow the
definitions in `doc/interface.rst` (a pass after the job's first pass, 200
cycles of memory latency, backpressure on 25 percent of cycles on every
channel).

| figure | value | target | measured by |
| --- | --- | --- | --- |
| uniform accumulation rate, 2^14 points, 381 bits, 13-bit windows, batches of 256 | 0.1660 additions per cycle (multiplier busy 79 percent) | 0.15 | `make test` (rate_uniform_bls) |
| same-bucket accumulation rate, same conditions | 0.1296 additions per cycle | 0.075 | `make test` (rate_same_bucket_bls) |
| first pass with the on-curve check, uniform | 0.1179 additions per cycle | | `make test` (rate_uniform_bls) |
| reads in flight, peak | 24 bursts of 512 bytes | at least 16 | `make test` (rate_uniform_bls) |
| collision store peak, uniform / same-bucket / top 13-bit window | 82 / 720 / 222 of 800 entries | | `make test` (rate_uniform_bls, rate_same_bucket_bls, store_top_window_bls) |
| reduction of a full 13-bit window, 381 bits | 113,473 cycles | budget about 110,000 (missed, see the known issues) | `make test` (rate_uniform_bls) |
| multiplier latency, 381 bits | 33 cycles | at most 48 | `make test` (unit_fmul_bls) |
| single inversion, 381 bits | 1,170 cycles | at most 2,000, design limit 1,300 | `make test` (unit_finv_bls_b256) |
| upsets, 20-trial slice of the campaign | 20 correct sums (16 corrected, 4 retried), no escape | 99 percent correct | `make test` |
| upsets, full campaign | stopped after 811 of 1,000 trials: 808 correct sums (483 corrected, 325 retried), 3 without a result within the script's wall-clock limit (see below), 0 flagged, no escape | 99 percent correct | `make upsets` |
| upsets on each reduction result of a doubling window (64 bits) | 199 correct sums (8 corrected, 191 retried), no escape | | `python3 dv/upsets.py --plan reduce` |
| parameter sweep | 13 of 13 cases passed | pass | `make sweep` |
| line and branch coverage of `rtl/` outside `rtl/ntt` | 96.6 percent of lines (834 of 863), 97.8 percent of branches (931 of 952), 5 of 5 cover points, on the 27 `cov` cases, no cover point waived and the exclusions in `dv/coverage_waivers.txt` | 90 percent, every cover point | `make coverage` |
| planted faults | 30 of 30 killed, none waived, every fault found by its line text | at most 2 waived | `make mutants` |
| scheduler proofs at 3-bit windows, batches of 4 | no counterexample to depth 20 (24 in a narrowed environment), progress properties to depth 20 in a fair environment, every cover reached, simulation twins passed | | `make formal` |
| SEC-DED decoder proof | proved unbounded, by k-induction at depth 4, twin passed, in the release runs. `make formal` now checks the decoder's three-stage code path at depth 4 from an unconstrained register state, and the k-induction task runs in `bash dv/formal/run.sh --prove`, which has not been run since | | `make formal` |
| full size synthesis, ASAP7 slow corner, 2,500 ps | 1,010,311 cells (163,896 registers), 451,058 um^2, worst slack +8.7 ps | no negative slack | `make synth` |
| 96-bit layout build synthesis, same corner and clock | 367,490 cells (71,789 registers), 105,052 um^2, worst slack +69.1 ps | no negative slack | `make synth-f96` |
| 96-bit layout, whole build | not closed. On commit 7e2d87b the router ended with 19,559 violations (best 6,848 after its restart), and the flow's final report stopped on the shorts among them, so there is no timing after route (see Layout) | every net routed, no DRC violation, no negative slack at WC and BC | `make pnr` |
| equivalence of the synthesized 96-bit netlist to the RTL | proved in 317 s at four threads, with one clock and without the check of glitches and clock crossings, 189 macros compared at their pins | proof | `make pnr-eq-synth` (a step of `make pnr`) |
| equivalence of the routed 96-bit netlist | proved in 335 s at four threads, with one clock and without the check of glitches and clock crossings, on the netlist of the layout above, which has router violations | proof | `make pnr-eq-routed` (a step of `make pnr`) |
| gate-level run of the synthesized 96-bit netlist | netlist_f96 passed, and from unknown state every valid, ready, `irq_o` and AXI control field is known after reset | pass | `make pnr-gate-test`, `make pnr-gate-reset` (steps of `make pnr`) |

`make upsets` ran on the release RTL with eight jobs on the loaded machine
and was stopped after 811 of its 1,000 trials, for lack of time before the
release was handed over. The trials after 810 have not been run. 808 trials
ended in a correct sum, by correction or retry. Three trials (344 to 346)
gave no result within the script's wall-clock limit of 1,800 s while the
machine was most loaded, so the campaign counts them as failed. Run again
alone (`python3 dv/upsets.py --first 344 --trials 3`), all three ended
retried with a correct sum. The campaign's upsets go into bucket words and
multiplier results only. One trial is a 2^14-point window pass of 251,665
cycles. Since that run, `dv/upsets.py` sizes the wall-clock limit of a
trial from the clean trial's time (six times that time, and at least
600 s), and runs a trial that reaches it again, up to twice, so that a
loaded machine no longer counts such a trial as failed. The full campaign
has not been run with it.

#### Runs of release 1.0

The release was handed over with the RTL of commit 2288651. Later commits
changed gv_msm's sources and file list: `rtl/lib/gv_fmul_step.sv` (two
generate branches and the BIT_ROWS parameter, both off in gv_msm),
`rtl/lib/gv_fmul_core.sv`, the new `rtl/lib/gv_secded_pkg.sv` with the
Hsiao tables moved out of `rtl/reduce/gv_reduce_pkg.sv`,
`gv_secded_enc.sv`, `gv_secded_dec.sv` and `rtl/gv_msm.f`, as these units
moved to `rtl/lib` for gv_ntt. The multiplier requests of the on-curve
check (`rtl/ingest/gv_ingest_curve.sv`) and of the reduction
(`rtl/reduce/gv_reduce_engine.sv`) were then changed to stay valid through
a flush until the multiplier takes them, as `doc/architecture.rst` (Pass
control) requires.

`make synth`, `make synth-f96`, the layout, both equivalence checks and
both gate-level runs (the steps of `make pnr`) ran on commit 7e2d87b, whose
constraints and layout settings are those of the shipped tree, and
their rows give those runs. Its RTL differs from the shipped RTL only in
assertions and comments, which synthesis does not build. The rows of `make test`, `make coverage`,
`make mutants` and `make formal` come from the test command's run on the
shipped tree (see Building and testing). `make upsets`, `make sweep` and the
reduction upset plan last ran on a clean clone of 2288651 and have not run
on the shipped tree.

#### Layout

We tried the whole 96-bit build twice before this release, and both attempts
stopped in the detailed router with unrouted nets. The release run of
`make pnr` and the run on commit 7e2d87b repeat the second attempt's
settings on their netlists.

| attempt | netlist | floorplan | after global route | detailed route |
| --- | --- | --- | --- | --- |
| 1 | 290,035 cells, an earlier RTL with netlist timing at -68 ps | 453 x 453 um die, 164 macros, halo 2 2, 47 percent utilization | setup +441 ps at WC and +1,278 ps at BC, hold +46 ps at WC and -0.4 ps at BC | best 5,314 violations, stopped at 15,000 |
| 2 | 366,123 cells, an earlier RTL | 567 x 567 um die, 189 macros, halo 6 2, core margin 8 um, 37 percent utilization | setup +456 ps at WC and +1,268 ps at BC, hold +44 ps at WC and +15 ps at BC | best 11,211 violations, stopped at 32,123 |
| release | 367,244 cells, the release RTL | 567 x 567 um die, 189 macros, halo 6 2, core margin 8 um, 35 percent utilization | not read | 45,060, 18,689, 14,938, 17,122, 12,996 and 14,118 violations after its six iterations, then the router was killed by the machine's out-of-memory killer at 6.3 GB, while coverage builds ran beside it |
| 7e2d87b | 367,490 cells, the shipped RTL | the same | not read | 49,353, 20,652, 16,740, 18,352, 14,514, 14,966 and 13,769 violations after its seven iterations, 6,848 after a restart and 19,559 at its end (13 minutes of routing at 7.1 GB peak, 22 minutes for the flow). The fill and merge steps ran, and the final report stopped in extraction on the shorts among them |

The slack after global route of attempts 1 and 2 was read from the flow's
`5_1_grt.odb` by a timing script run outside `make pnr`, and was not read
for the later runs. In the first attempts almost every router violation
lay on M4 at the pin edge of the 128x64 register-file macros. In the run on
7e2d87b 16,905 of the 19,559 lie on M4, and their places were not read. `syn/config.mk` holds the settings
of the second attempt.

### Known issues

Each item below was found by a run or by reading the design. None of them
returns a wrong sum as good or hangs the engine while PASS_TIMEOUT is not
zero. Items marked "by reasoning" were found by reading the design and no
case shows them.

Targets and sign-off checks that are missed:

- `make pnr` fails. The router did not close the whole 96-bit layout in
  two attempts, in the release run it was killed for lack of memory before
  it ended, and on commit 7e2d87b it ended with 19,559 violations (see
  Layout above). There is no timing after detailed route. A layout unit by
  unit and the router's pin-access settings have not been tried.
- `syn/config.mk` sets `MACRO_PLACE_HALO = 6 2` rather than the planned
  `2 2`, to widen the channels at the macros' pin edge for the router. The
  RAM wrapper's choice of macro shapes still assumes a halo of 2 um.
- The reduction of a full 4,096-bucket window takes 113,473 cycles
  (`make test`, rate_uniform_bls), over the architecture's budget of about
  110,000. Two versions were tried: 32 segments alone reached 125,426
  cycles, and 32 segments joined in a tree with one product fewer per
  addition reached the figure above. About 109,700 of those cycles carry a
  product, so the multiplier's slots alone come close to the budget.
- The equivalence check of the synthesized netlist runs without its check
  of glitches and clock crossings, which gave no answer within an hour with
  it (see `tools/README.rst`). The block has one clock.
- `make synth-gv_padd` and `make synth-gv_reduce` on a unit alone fail on
  paths from an input port, with the ports' 500 ps input delay. In the full
  design these paths are register to register. `make synth-units` was not
  run for this release.
- `make upsets` was stopped after 811 of its 1,000 trials for lack of time,
  so the campaign's target is not shown for this release. All 808 trials
  with a result ended in a correct sum, and the 3 without one (a wall-clock
  limit on the loaded machine) ended retried and correct when run again.

Weak points of the fault handling:

- With PASS_TIMEOUT set to 0 the engine has no time-out. A hang that no
  unit detects (see the next items), or a flush that never finishes, then
  waits until reset. The reset value keeps the time-out on.
- The point coordinates held outside the collision store, the adder's
  operands and the on-curve product RAMs carry no parity. An upset there
  gives a point that is almost always off the curve, which the acceptance
  test or the on-curve recheck catches (by reasoning). The upset campaign
  does not inject there.
- The inverter makes the slot and the last flag of each inverse from its
  own counters and passes them in the multiplier's tag, and neither the
  counters, the inverter's context state nor the tag carry parity. A flipped
  bit there gives an inverse for the wrong slot, so a point off the curve
  that the acceptance test fails, or a batch that never retires, which the
  time-out ends (by reasoning, no case flips them).
- An impossible addition case and an uncorrectable bucket word read by the
  scheduler share its failure flag with its parity errors, so they also
  stop the pass at once rather than at its natural end. The retry is the
  same, and `doc/interface.rst` describes it.
- A time-out of a retried window that meets an abort in the same cycle ends
  the job with PERM_FAULT. Only an assertion checks this rule, because no
  case can place the abort in that cycle from the host.
- A scrub read that is granted in the cycle after a clear or a first write
  of the same bucket sees the bucket's old occupancy, so it can count a
  corrected word of an empty bucket, or with two flipped bits fail the
  window and retry it needlessly. The data stays correct (by reasoning).
- The scrub write-back race (a bucket write between a scrub read and its
  write-back) is only hit by chance in the scrubbing cases, and the
  testbench cannot see whether a scrub write-back was dropped.
- The reduction's check that no single inversion is requested for a
  rejected window (reduce_no_rejected_inversion) reads the window's failure
  flag, which the conversion to affine tests only once, before it starts. A
  scrub read that finds an uncorrectable word in an occupied bucket during
  the conversion raises the flag, and the inversion that follows would then
  fail the check in simulation, while the window fails and is retried as it
  should (by reasoning, not run, and no case injects there).
- When a flush times out while the on-curve check's multiplier request is
  held, the multiplier can take the request after the flush ends, and its
  result then fails the on-curve check's result assertion in simulation.
  The job has already ended with `PERM_FAULT`, and the next job flushes
  again before its first pass (by reasoning, no case hangs a unit there).
- After a landing parity error on an element that is itself off the curve,
  while a later element is also bad, the job is refused with the later
  element's index. `doc/interface.rst` states this.

Weak points of the verification:

- The cases named store_fill_* load the collision store heavily under
  backpressure, stops and aborts, but peak below a full store. Only
  store_full_small (a 24-entry store) fills it.
- The scheduler's proofs are bounded: conservation and conflict freedom to
  depth 20 (24 in a narrowed environment) and the progress properties to
  depth 20 in a fair environment. The 48-cycle bound on a full store
  without a freed entry is longer than that depth, so only its simulation
  twins check it.
- No case flips a bit of the scheduler's lookup contexts, queues, free list
  or busy bits, or two bits of one adder metadata word.
- CNT_TIMEOUT saturation is not tested, because it needs 2^32 time-outs.
- An on-curve request that waits for the multiplier as a flush begins is
  reached in only 4 of the 17 first-pass time-outs of
  timeout_curve_request_hold and timeout_curve_request_sweep, and only with
  read beats of the two IDs interleaved (`"reorder": "interleave"`). No other client of the multiplier is shown
  waiting at a flush by a case.
- No case shows the reduction's single-inversion request waiting for the
  inverter as a flush begins, because it comes near the end of the
  reduction, past the abort sweeps. Its check allows the flush by the same
  rule as the bucket fetches (by reasoning).
- The memory model has two read-data holds, one that the gv_msm testbench
  sets on an event of a pass and one that the gv_ntt cases arm from the
  Nth read at an address.
- No check of the tool flow finds a register that is assigned in a block
  with an asynchronous reset but left out of its reset branch: Verilator,
  slang and the synthesis lint all pass such a register. A search of the
  sources and of the elaborated design found none in either block. The
  SYNCASYNCNET waiver of `rtl/lint.vlt` covers the reset synchronizer's
  register, which drives every reset, so a later synchronous use of that
  reset would be waived with it.

## gv_ntt

gv_ntt computes forward and inverse number-theoretic transforms, with or
without a coset shift, over the scalar field of BLS12-381, for batches of
polynomials of up to 2^24 points in all. A job of up to 2^SUB_LOG_MAX points
is one pass through the engine. A larger job is the five passes of the
six-step method, and its matrix is transposed through the destination and
a scratch array in host memory. Every pass is checked on its own, and a
pass that fails runs once more from its input array, which no pass
overwrites. `doc/ntt_interface.rst` specifies what is seen at the ports and
in host memory, and `doc/ntt_architecture.rst` describes the units.

```
            AXI4-Lite                         AXI4 (256-bit)
               |                               ^         |
        +------v-------------------------------+---------v-------------+
        | gv_ntt_host  registers, rings, descriptor checks, job control, |
        |              read master, record writer, write channel         |
        +---+------------------+-----------------------^-----------+-----+
            | pass control     | R beats               | AW, W, B  | prepare,
            | to every unit    v                       |           v rebuild
            |          +--------------+                |    +--------------+
            |          | gv_ntt_fetch |                |    | gv_ntt_setup |
            |          +---+-------+--+                |    +------+-------+
            |    transform |       | transpose         |           | tables,
            |              v       +---------+         |           v weights
            |      +--------------+          |         |
            |      | gv_ntt_scale | (input)  |         |
            |      +-------+------+          |         |
            |              v                 v         |
            |      +--------------+  +--------------+  |
            |      | gv_ntt_core  |  | gv_ntt_xpose |  |
            |      +-------+------+  +-------+------+  |
            |              v                 |         |
            |      +--------------+          |         |
            |      | gv_ntt_scale | (output) |         |
            |      +-------+------+          |         |
            |              +--------+--------+         |
            |                       v                  |
            |               +--------------+           |
            +-------------->| gv_ntt_store |-----------+
                            +--------------+
```

The scaling stage is one unit, placed at the input or at the output of a
transform pass. gv_ntt_check taps the core's input and output and forms the
weighted checksums of every transform pass. gv_ntt_setup builds the tables
of the scaling stage, the core and the checksums, and streams the checksum
weights through the core.

### Features

- Forward and inverse transforms, with or without a coset shift, in natural
  order in and out. Data in Montgomery form comes back in Montgomery form
  and plain data in plain form.
- Transforms of up to 2^SUB_LOG_MAX points in one pass, and larger ones of
  up to 2^(2 * SUB_LOG_MAX) points in five passes. A job is a batch of
  polynomials of one size.
- One element per cycle through every unit. The core chains SUB_LOG_MAX
  streaming radix-2 decimation-in-frequency stages with bypass for smaller
  sizes and an in-place bit-reversal reorder, and takes rows back to back.
- Tiles of 16 x 16 elements in the transposer, with shorter sides down to
  8 where a matrix side is shorter.
- Factors as powers of w, h and h^-1 (with 2^-n folded in) from three
  256-entry tables per base, and the whole scaling stage built twice and
  compared on every slot.
- At least 16 reads of 512 bytes in flight on two read IDs, a landing buffer
  of 24 bursts that reorders across IDs, and a 1,024-element write buffer.
- Weighted checksums on every transform pass, element sums in and out of
  every transpose pass, Hsiao SEC-DED on every RAM word, factor tables built
  through both scaling copies, and a scrubber for the long-lived tables.
- Retry of a failed pass from its input array after every table is rebuilt,
  a permanent-fault flag after a second failure, and a pass time-out
  (PASS_TIMEOUT, 2^20 cycles without progress at reset) that also covers the
  descriptor fetch and the record write, which then halt the ring with
  STATUS.RTIMEOUT.
- Descriptor checks (sizes, alignment, the end of the address space and
  overlaps in 65 bits, the shift below p and h * shift_inv = 1), with the
  reason code in the completion record.
- Bad input (bus errors and elements at or above p) refused with the index
  of the first bad element in read order. A bad element in dst or scratch on
  a later pass ends the job as a buffer error, with no retry.
- 128-byte descriptor and completion rings in host memory, AXI4-Lite
  registers, a level interrupt, and a C register header in
  `sw/gv_ntt_regs.h`.

Memory outside the block is outside the fault model.

### Build parameters

FIELD_BITS takes 64, 96, 128 or 255, and SUB_LOG_MAX takes 6 to 12, with
LOG_MAX = 2 * SUB_LOG_MAX. The 255-bit field is the BLS12-381 scalar field,
and the others are test primes of `gv_ntt_field_pkg`
(`doc/ntt_interface.rst`, Parameters). The builds below are built or run by
the make targets in the last column. A number in parentheses counts the
cases of `dv/tests/cases` at that build.

| FIELD_BITS | SUB_LOG_MAX | built or run by |
| --- | --- | --- |
| 255 (default) | 12 (default) | `make lint`, `make elab`, `make synth-ntt-units`, `make test` (10, two of them of the core testbench), `make rate-ntt` (1), `make sweep-ntt` (1, a longer core testbench case) |
| 255 | 6 | `make test` (1), `make sweep-ntt` (2) |
| 128 | 6 to 11 | `make sweep-ntt` (top level at 6, 8 and 10, the core testbench at 7 to 11) |
| 128 | 7 | `make upsets-ntt` and the 20-trial slice in `make test` (ntt_upset_campaign) |
| 96 | 7 to 12 | `make sweep-ntt` (top level at 7, 9 and 12, the core testbench at 7 to 11) |
| 64 | 11, 12 | `make test` (1 at 12), `make sweep-ntt` (top level at 11 and 12, the core testbench at 12) |
| 64 | 6 | `make test` (103, two of them of the core testbench), `make coverage` (57 of them), and as the layout build `syn/gv_ntt_f64.sv`, `make lint`, `make elab`, `make synth-ntt-f64`, `make pnr-ntt` (netlist_ntt_f64 on its netlist) |

### Measured results

The figures below were measured by the make target in the last column.
The rows of `make test`, `make coverage`, `make mutants` and `make formal`
come from the test command's run on the shipped tree (see Building and
testing), and the synthesis and gate-level rows from commit 7e2d87b, whose
RTL differs from the shipped RTL only in assertions and comments. `make rate-ntt`, `make sweep-ntt` and
`make upsets-ntt` last ran on an earlier RTL, before the drain check of a
failed first attempt (`rtl/ntt/gv_ntt_fetch.sv`, `gv_ntt_fetch_land.sv`,
`gv_ntt_job.sv`, `gv_ntt_host.sv` and `gv_ntt.sv`) and the move of the
descriptor checker's end addresses out of its reset block
(`rtl/ntt/gv_ntt_desc.sv`). Rates and latency follow the definitions in
`doc/ntt_interface.rst` (Measurement definitions), at the default build, on
the second of two identical jobs, with 200 cycles of memory latency and
backpressure on 25 percent of cycles on every channel.

| figure | value | target | measured by |
| --- | --- | --- | --- |
| forward coset transform of 2^16 points (five passes) | 0.7395 elements per cycle | at least 0.6 | `make rate-ntt` (ntt_rate_forward_2_16) |
| batch of 16 inverse transforms of 2^12 points (one pass) | 0.6595 elements per cycle | at least 0.6 | `make test` (ntt_rate_batch_inverse) |
| reads in flight, peak | 24 bursts of 512 bytes | at least 16 | `make test` (ntt_rate_batch_inverse) |
| inverse coset transform of 2^12 points after a job of the same size, direction and shift | 16,080 cycles | at most 18,384 (4 * 2^12 + 2,000) | `make test` (ntt_rate_latency) |
| table setup after reset | 5,776 cycles | | `make test` (ntt_rate_latency) |
| table setup after a change of size | 7,140 cycles | | `make test` (ntt_rate_latency) |
| table setup after a change of direction | 8,614 cycles | | `make test` (ntt_rate_latency) |
| table setup after a change of shift | 1,547 cycles | | `make test` (ntt_rate_latency) |
| table setup after a change of direction and shift | 13,317 cycles | | `make test` (ntt_rate_latency) |
| table setup after a change of size, direction and shift | 14,860 cycles | | `make test` (ntt_rate_latency) |
| table setup for a coset job like the one before (the product check) | 73 cycles | | `make test` (ntt_rate_latency) |
| table setup after reset, layout build (64 bits, SUB_LOG_MAX 6) | 1,414 cycles | | `make test` (ntt_log_max_forward and the other cases at that build) |
| parameter sweep | 22 of 22 cases passed (9 top-level, 13 of the core testbench) | pass | `make sweep-ntt` |
| reorder buffer proof (bit reversal at small sizes) | no counterexample to depth 25, with and without a flush, every cover reached, simulation twins passed | | `make formal` |
| tile transposer proof (8-bit elements at small tile sides) | no counterexample to depth 20 (28 for square tiles), with and without a flush, every cover reached, simulation twins passed | | `make formal` |
| landing buffer proof (64-bit elements, all 24 slots of up to 16 beats, two IDs answering in any order) | no counterexample to depth 16 for the read order, the last element, the flush and the code, and to depth 12 for the bad-element marker and its index, every cover reached, simulation twins passed | | `make formal` |
| write buffer proof (64-bit elements, all 1,024 entries, passes of up to 63 elements, transform and transpose bursts) | no counterexample to depth 20 for the beat order and burst framing, 16 for the burst addresses and lengths, and 22 for the written flag against the write responses, write errors and the code, every cover reached, simulation twins passed | | `make formal` |
| write barrier and buffer rules at the AXI port | no violation in any top-level case | pass | `make test` (`dv/tb/ntt/tb_ntt_invariants.sv`, bound into every `ntt` case) |
| line and branch coverage of `rtl/ntt` and of the `rtl/lib` files of its build | 99.1 percent of lines (664 of 670), 99.3 percent of branches (864 of 870), 65 of 65 cover points, on 57 cases in two Verilator builds (the layout build and its upset build), 21 exclusions with their reasons in `dv/coverage_waivers_ntt.txt` | 90 percent, every cover point | `make coverage` (`make coverage-ntt`) |
| planted faults | 29 of 30 killed, N24 proved equivalent by eqy (`dv/mutants/gv_ntt_check.eqy`), none waived | at most 2 waived | `make mutants` |
| upsets, 20-trial slice of the campaign | 20 correct results (13 corrected, 6 retried, 1 masked), no escape | 99 percent correct | `make test` (`make test-upsets-ntt`) |
| upsets, full campaign of 1,000 trials (128 bits, SUB_LOG_MAX 7) | 1,000 correct results: 596 corrected, 287 retried, 36 with a factor table rebuilt, 81 masked (the flipped word was never read, or was written again first, so no counter moved), none flagged, no escape, no trial without a result. 46 places drawn, the three h^-1 tables left out (see the known issues) | at least 99 percent correct, the rest flagged, every escape printed | `make upsets-ntt` |
| layout build synthesis (64 bits, SUB_LOG_MAX 6), ASAP7 slow corner, 2,500 ps | 397,989 cells (67,949 registers), 76,688 um^2 with the macros, 70 register-file macros (66 of 128x64, 4 of 64x64, 557,056 bits), worst slack +5.6 ps | no negative slack | `make synth-ntt-f64` |
| gate-level run of the synthesized layout build | netlist_ntt_f64 passed (a 2^6 forward job and a 2^7 inverse coset job in five passes), and from unknown state every valid, ready, `irq_o` and AXI control field is known after reset | pass | `make pnr-ntt-gate-test`, `make pnr-ntt-gate-reset` |

The setup times are read from PERF_SETUP, which the cases print after
their jobs. ntt_rate_forward_2_16 runs for four to seven minutes, so it is
kept out of `make test` to hold the test command near its half-hour aim,
and `make rate-ntt` runs it.

We synthesized gv_ntt unit by unit at the default build, at 2,500 ps at
the ASAP7 slow corner with medium effort. The whole design was not
synthesized in one run, because at about 4.5 million cells it was estimated
to need 11 GB of memory, and `make synth-ntt` has not been run. Area is in
square micrometres and excludes the macros. The RAM column counts the bits
of the register-file macros that the RAM wrapper chose, check bits
included.

| unit | cells | area | macro bits | worst slack | measured by |
| --- | --- | --- | --- | --- | --- |
| gv_ntt_core | 2,642,463 | 515,266 | 3,932,416 (470 of 128x64, 10 of 64x64, 28 of 32x46) | +44.8 ps | `make synth-gv_ntt_core` |
| gv_ntt_scale | 1,403,472 | 226,247 | 737,280 (90 of 128x64) | +28.3 ps | `make synth-gv_ntt_scale` |
| gv_ntt_check | 450,640 | 131,545 | 1,976,384 (240 of 128x64, 7 of 32x46) | +29.4 ps | `make synth-gv_ntt_check` |
| gv_ntt_setup | 21,763 | 3,419 | none | +201.1 ps | `make synth-gv_ntt_setup` |
| gv_ntt_fetch | 14,295 | 6,485 | 122,880 (15 of 128x64) | +385.5 ps | `make synth-gv_ntt_fetch` |
| gv_ntt_host | 14,224 | 2,135 | none | +268.4 ps | `make synth-gv_ntt_host` |
| gv_ntt_store | 11,546 | 12,949 | 327,680 (40 of 128x64) | +22.5 ps | `make synth-gv_ntt_store` |
| gv_ntt_xpose | 8,617 | 6,809 | 163,840 (20 of 128x64) | +213.5 ps | `make synth-gv_ntt_xpose` |

The macros of these units hold 7,260,480 bits in all. The target of every
unit is no negative slack at this clock. The two
scaling copies are kept as separate modules in synthesis, because the tool
otherwise merged their equal registers. That made the shared registers
drive both copies, which missed the clock by 27.1 ps, and a fault in such a
register would have hit both copies alike, where the compare cannot see it.

### Known issues

These items are open for gv_ntt. Missed targets and checks come first.

- The test command took 80.2 minutes on two cores (commit ddcdf2f), over
  its limit of 75 minutes, and 21.7 minutes on eight on the shipped code
  (see Building and testing). Its processor time, 159 to 168 minutes, is
  about 50 minutes over the plan.
  gv_ntt's coverage on 57 cases (no selection has been made, as for
  gv_msm) and the clean reruns of the planted faults' cases, which the test
  part also runs, are the parts that could be cut without dropping a check.

- The whole default build has not been synthesized in one run
  (`make synth-ntt` was not run), so the paths between units are untimed.
  The widest of them are the flush from the job controller (about 1,500
  loads) and the pass configuration's scaling and transpose selects (about
  770), both registered at their source, by reading the RTL.
- The layout build has not been laid out whole (`make pnr-ntt` was not
  run). Two of its units were laid out alone from `syn/ntt/config.mk` on
  commit 7e2d87b (`make pnr-ntt-unit-gv_ntt_fetch`,
  `make pnr-ntt-unit-gv_ntt_xpose`), and both fail the layout check on
  router violations at the pin edges of the `fakeregfile_128x64` macros.
  gv_ntt_fetch routed every net and left 3 violations (two end-of-line
  keep-outs and one end-of-line spacing), with setup slack of +805 ps at
  WC and +1,278 ps at BC and hold slack of +68.6 ps at WC and +15.2 ps at
  BC. gv_ntt_xpose left 26 (14 end-of-line keep-outs, 5 cut spacings, 3
  shorts, 2 metal spacings and 2 end-of-line spacings), and its final
  report step stopped on the shorts, so it has no timing after route. In
  that macro's abstract the signal pins end 0.024 um from its own M4
  supply straps, and `syn/ntt/config.mk` moves each macro onto the M5
  track pitch after placement, which removes most violations but not all.
  The RAM wrapper picks the macro shape itself, so another shape would be
  a change of `gv_ram_1r1w`, which gv_msm shares. The routed netlists of
  both units were proved equal to their RTL
  (`make pnr-ntt-unit-eq-<unit>`).
- The equivalence check of the synthesized layout build
  (`make pnr-ntt-eq-synth`) gave no answer (exit 2 after 2,319 s, on an
  earlier RTL, on a loaded machine with the check's stage hints dropped
  for lack of memory), so it is not proved, and it has not been run on the
  shipped tree.
- The upset campaign's forward job never builds the three h^-1 tables, so
  the campaign does not reach them. ntt_upset_inverse_tables flips a word
  of each of their digits in an inverse coset job.
- `doc/ntt_architecture.rst` (What the design does not protect) lists the
  flops, the shared read path of the scaling stage, the fetch's per-slot
  records, the address counters and the job controller's configuration
  as places where an upset can end in a wrong result reported as good.
  The setup sequencer is one of them: planted fault N22 (setup's product
  kind taken one stage early) made both builds of a factor table agree on
  wrong entries, and the job returned a wrong result as good until the
  scoreboard caught it.

Weak points found by reading the design or by the tests, which no case
shows as a failure:

- The table builder's flush and cancel states wait for the core to go idle
  with no bound of their own.
- After a drain that timed out, the ring transfer time-out can start before
  the transfer's own valid. A record write that waits for the write channel
  behind a data burst left in its middle, and a descriptor fetch that waits
  behind array reads still queued for ARREADY, are timed from their request,
  as `doc/ntt_interface.rst` (Pass time-out) states.
- An uncorrectable core word in the weights stream also rebuilds the stage
  twiddles, because the core's error does not say which of its RAMs the
  word came from, which costs setup time after a delay or reorder word.
- The flush time-out is reached only by the testbench holding the
  checksum unit's idle report low (ntt_flush_hang). No other unit is held.
- After a product upset the testbench holds off the assert directives of
  the scaling, core, checksum and setup units until the next descriptor
  read, because a forced product can leave the field's range. Under
  Verilator every assert directive is held off, since it ignores the scope
  list. Cover points keep counting.
- The testbench accepts the ring time-out's interrupt from PASS_TIMEOUT - 1
  to PASS_TIMEOUT + 6 cycles after the last handshake, although the
  specification gives the exact cycle.
- The landing and write buffer proofs run the buffers at their full sizes
  (package constants, not parameters), so the depths reached do not cover
  a full landing buffer with its slots reused or the write buffer's
  pointer wrap. The simulation twins cover both.
- The port checker of the write barrier takes one design signal, the pass
  start, because the ports do not show where a pass begins.
- No case places a ring across a 4 GB boundary.
- The memory model answers a write 9 cycles after its last beat, so no case
  reaches the tight point of the abort bound at the end of a job (an abort
  whose handshakes come 74 cycles after the last data write response, which
  the bound allows only when that response comes one cycle after the last
  beat). ntt_abort_end_bound checks the drop at 74 cycles.
- When an abort and bad input both come in the drain of a failed first
  attempt, the outcome is fixed only for an abort that takes effect before
  the bad element's read beat. No case places the abort after the beat.
