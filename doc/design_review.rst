Design review
=============

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan. Each worked concrete cases through it: operations
that meet on the same state, full queues, errors and resets in mid-operation,
and the budgets. The table keeps every finding, its fix and what covers it
now. Test names are cases in ``dv/tests/cases`` unless another place is named.

DR1 to DR8 come from the first review. DR9 to DR12 come from a second reading
of the plan and the requirements, made after the design was built, and each
was checked against the RTL with the cases named. DR9, DR10 and DR12 held
for the plan as written, and the design already handled them.

DR13 to DR19 come from the review of two later changes to the architecture,
the pass time-out and the parity on the denominator records, made on their
plans before the second version of each was built. The reviewer also worked
a time-out in every phase of a pass and of its retry, during the checkpoint
copy, the Horner step and the conversion, in jobs of one and of many
windows, and found that the split of the retry and restore flags keeps the
total in each of them. DR20 was found by a probe while the time-out was
built.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - A bucket was marked pending only after its read and classification, and
       only for an addition. Point 1 finds bucket B empty, point 2 arrives four
       cycles later and also finds it empty and overwrites point 1. A release
       followed by a re-entry could also read B before its write-back landed.
       A point is lost and the sum stays on the curve.
     - blocker
     - The busy bit is set in the lookup cycle for every outcome and cleared
       only when gv_reduce reports the bucket's write as landed. The pass ends
       only after every write has landed.
     - pp_back_to_back, same_bucket_all, park_same_bucket_runs,
       rate_same_bucket_bls, the bucket check after every accumulation in
       every case, the scheduler's assertion that no bucket is read with a
       write in flight, and ``make formal`` (read_no_write_in_flight, bounded
       to depth 20, and 24 in the narrowed environment)
   * - DR2
     - A release and a park of the same bucket race in the parking slot: Q
       sees B busy, B's write lands and finds nothing parked, then Q is parked
       with nothing in flight and the pass hangs. Other orders add a point
       twice or overwrite a parked point.
     - major
     - Busy bit and parking slot live in one bucket table. Lookups, parks,
       pairs and releases pass through one table stage in order, with
       forwarding.
     - ``make formal``: conservation, conflict freedom and the park/release
       property bounded to depth 20 (24 narrowed), covers of park, pair,
       release of a parked point and full-store wait, and their simulation
       twins. Also park_same_bucket_runs, park_same_bucket_runs_bls,
       few_buckets and the scheduler's claim and conservation assertions in
       every case
   * - DR3
     - A total equal to the identity sends ZZ*ZZZ = 0 to the inverter, fails
       the conversion twice and ends valid input as a permanent fault.
     - major
     - A total with ZZ = 0 is written as the infinity encoding with no
       inversion, and the result check accepts exactly that encoding.
     - identity_zero_scalars, identity_all_infinity, identity_neg_pairs,
       identity_zero_digit_range, count_0
   * - DR4
     - A pair addition of P and P, or of P and -P, was not classified. Its
       zero denominator reaches the inverter, or the identity re-enters and
       its entry is never freed.
     - major
     - Pairs are classified like bucket additions. Equal points double,
       opposite points cancel, both entries are freed and nothing re-enters.
     - pp_bucket_path, pp_back_to_back, park_same_bucket_runs (P + P and
       P + -P through the parking path), identity_neg_pairs, the assertions
       that no identity enters a batch and that no zero reaches the
       inverter
   * - DR5
     - In the XYZZ reduction an upset in S2 at a step that should double makes
       S2 - S1 nonzero, the sequence goes to the identity, and the wrong sum
       stays on the curve. An upset in a bucket's y makes an incoming P = B
       look like a cancellation.
     - major
     - Equal x doubles only if the y values are equal and cancels only if they
       sum to zero. Any other case marks the window failed, and the window is
       retried.
     - upset_reduce_doubling, upset_mul_paths, upset_bucket_single,
       upset_bucket_double, upset_bls, and the run of release 1.0 of
       ``dv/upsets.py --plan reduce``, which put an upset on each of the 199
       reduction results of a window whose running sum doubles (199 correct
       sums, 8 corrected and 191 retried, no escape)
   * - DR6
     - The landing storage had room for only the 16 bursts in flight, so the
       group being assembled left 12 in flight. On single-port macros it also
       needed 8 accesses per element.
     - major
     - 24 bursts of landing storage, freed element by element, one 1R1W RAM
       per point beat and one for scalars, so that a beat is written every
       cycle while elements are read out.
     - rate_uniform_bls prints the peak reads in flight (24), and the
       report of ``make synth`` listed the landing RAMs as fakeregfile
       tiles in the run of release 1.0
   * - DR7
     - The upset campaign and the 2^14-point measurements had no run-time
       budget. 1,000 two-window trials at 381 bits take hours in one process.
     - major
     - A trial is one window pass of a 2^14-point job. ``make upsets`` runs the
       full campaign sharded on every core, outside the per-landing CI, and
       ``make test`` runs a fixed 20-trial slice.
     - ``make upsets`` (1,000 trials, sharded) and the 20-trial slice in
       ``make test``
   * - DR8
     - The inverter bound of 1,536 cycles is looser than three batch contexts
       allow. Close-to-retire then exceeds 3,100 cycles and the uniform rate
       falls under 0.15 near the 2,000-cycle ceiling.
     - minor
     - A design limit of 1,300 cycles per inversion at 381 bits, with 2,000
       kept as the requirement's ceiling.
     - unit_finv_bls_b16 and unit_finv_bls_b256 (1,170 cycles per single
       inversion, 1,134 in the inverter core), rate_uniform_bls
   * - DR9
     - The collision store is full and a fresh point finds its bucket busy
       with no parked point. If that lookup waited in the in-order table
       stage, the releases and re-entries queued behind it could never free
       an entry, and the pass would hang.
     - blocker
     - Already handled. The table stage never stalls. The point leaves it and
       waits in its lookup context until an entry is freed, releases issue in
       the cycle they arrive and need no context, fresh points hold at most
       seven of the eight contexts, and a waiting context does not keep the
       open batch from closing.
     - store_full_small (24-entry store, full for 11,723 cycles),
       store_top_window_bls, ``make formal`` (progress properties bounded to
       depth 20 in a fair environment) and their simulation twins. The
       store_fill_* cases add backpressure, stops and aborts on heavily
       loaded stores, but peak below a full store
   * - DR10
     - An upset result (x, y') meets a parked or stored point with the same x
       and another y. The window is marked failed, but if neither the store
       entries nor the bucket's busy bit were released, the pass would never
       end and the retry would never start.
     - major
     - Already handled. The outcome ends like a cancellation: a pair frees
       the parked entry, and a bucket is written back unchanged so that its
       write lands and clears the busy bit. The window stays failed and is
       rerun.
     - upset_equal_x_paths (both paths), upset_equal_x_four,
       upset_equal_x_parked, upset_equal_x_many, upset_store_fill_toy64,
       and upset_equal_x_bls in ``make sweep``
   * - DR11
     - A bit flips in a stored scalar, point word, bucket index, sign or
       store entry (landing RAM, on-curve hold buffer, scheduler tables,
       adder slot metadata). The point goes to the wrong bucket, every
       partial sum stays on the curve, and a wrong sum is reported as good.
     - blocker
     - Word parity on the landing beats, the hold buffer and the on-curve
       operands. Parity on every index, entry, kind and store word of the
       scheduler. A SEC-DED code on the adder's slot metadata, and parity on
       its handles and tags. Any error fails the window, which is retried,
       and a landing parity error never turns a good element into bad input.
     - landing_upset_toy, landing_upset_bls, landing_upset_bad_input
       (landing RAMs, hold buffer and on-curve operands),
       upset_sched_parity (parking slots and collision store words),
       upset_padd_meta and unit_padd_code (slot metadata). No case flips a
       bit of the scheduler's lookup contexts, queues, free list, busy bits
       or ops, of the adder's handles or tags, or two bits of one metadata
       word
   * - DR12
     - A job of one element whose arrays end at the last 512 bytes of a
       mapped page. If the fetch always read 16 elements, the reads past the
       array would get DECERR and the valid job would be refused.
     - major
     - Already handled. The last group's bursts are cut to the beats that
       hold elements below the count. The interface specification now states
       exactly which bytes of each array are read.
     - fetch_end_count1_toy64, fetch_end_count1_bls, fetch_end_counts_toy64,
       fetch_end_counts_bls, fetch_end_toy128, with only the array bytes
       mapped
   * - DR13
     - A retried pass hangs and the count of idle cycles stands at 600,000
       when the host writes PASS_TIMEOUT = 100,000. A time-out that fires only
       when the count equals the value would then wait for the count to wrap,
       about 10 s, or forever with a saturating count.
     - major
     - The time-out fires when the count is at or above PASS_TIMEOUT, and
       the count saturates.
     - timeout_write_at_once (the value lowered below and above the count
       during a stall)
   * - DR14
     - PASS_TIMEOUT = 1,000 with a one-window job, whose conversion runs a
       single inversion of 1,170 cycles with no product and no read beat, or
       PASS_TIMEOUT = 20,000 with 16-bit windows, whose reduction reads
       32,768 empty buckets with no product. Every pass times out twice and a
       valid job ends as a permanent fault.
     - minor
     - A nonzero value below 65,536 is stored as 65,536, and the interface
       specification states why.
     - regs_access (the floor, also after a partial strobe),
       timeout_stall_below
   * - DR15
     - A window fails once and its retry hangs. The count reaches
       PASS_TIMEOUT in the cycle that an abort is written. With the abort
       ranked first, the job ends ABORTED and the permanent fault is lost.
     - minor
     - A time-out or a stop on a unit error of a window that is already a
       retry ranks above the abort, below the window result.
     - the job controller's assertion retry_stop_faults, in a running pass
       only. No case can place an abort in that exact cycle from the host,
       and no check covers a retry's time-out while it waits for idle
   * - DR16
     - A flush after a time-out never ends because a unit stays busy, for
       example a reduction thread waiting for a result that an upset sent
       elsewhere. The job waits for the flush forever.
     - minor
     - The count also runs during the flush. A flush that is not done within
       PASS_TIMEOUT ends the job with PERM_FAULT and writes its record, and
       the next job flushes again before its first pass.
     - timeout_flush_perm
   * - DR17
     - The plan did not say how a time-out counts in CNT_TIMEOUT, CNT_RETRY,
       the record and CNT_PFAULT, in particular one while the job waits for
       idle or one dropped for an abort, so no test could predict them.
     - minor
     - The interface specification states the counting rules.
     - timeout_stall_retry, timeout_stall_perm_fault, timeout_wait_idle,
       timeout_abort_in_drain (an abort during the drain), timeout_later_windows.
       No case drops a time-out for an abort in the same cycle
   * - DR18
     - The kind or the batch of a denominator record, or the slot of an
       inverse record flips. The parity check flags the window,
       but the batch can never complete, so the pass ends only by the
       time-out, 2.6 ms later at the reset value, and never with the time-out
       turned off.
     - major
     - A parity or code error seen by the scheduler, the inverter or the
       adder stops the pass at once, as a time-out does, and the window is
       retried.
     - upset_den_parity, stop_unit_fail_hang, timeout_off_adder_context,
       timeout_off_padd_meta, timeout_off_sched_parity (the last four with
       the time-out turned off)
   * - DR19
     - The slot and the last flag of an inverse are made by the inverter's
       counters and travel in the multiplier's tag, so a flipped counter or
       tag bit gives a well-formed inverse for the wrong slot, which no
       parity check sees.
     - minor
     - Not fixed. The wrong inverse gives a point off the curve, which the
       acceptance test fails, or a batch that never retires, which the
       time-out ends. Listed in the README's known issues.
     - no case flips these counters or tags
   * - DR20
     - An upset sends one adder result to the wrong slot context. The window
       fails its check and is retried, but the adder's list of free contexts
       stays wrong after the pass ends, and the next job, which has no upset,
       returns a wrong sum as good.
     - blocker
     - Every unit is flushed before a retry, as on a stop.
     - retry_adder_context (the next job must match the model)

NTT engine
----------

The plan of the NTT engine had the same review before its design work,
again by reviewers who had only the requirements and the plan. They worked
cases in ordinary operation, at the limits, through errors and changes of
mode, and against the budgets. NR1 to NR10 are their findings, and each fix
was made in the plan before the RTL was written. NR11 to NR18 come from
the same kind of review of two later changes to the interface, the
time-out of the descriptor fetch and of the record write and the hold of
setup after a table fault that persists, worked against the interface
specification only. The covering cases are
those in ``dv/tests/cases`` as they stand, top-level cases ``ntt_*`` and the
core's own testbench ``unit_ntt_core_*``. The table does not record their
results.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - NR1
     - An inverse transform of n = 1 with input (3, 5). The inverse takes
       ``w^(-i)`` as ``-w^(2^d - i)``, which at i = 0 needs entry ``2^d`` of
       a stage table that has only ``2^d`` entries. The index wraps to entry
       0, the core returns (4, 1) instead of (4, p - 1), both attempts fail
       the checksum, and every inverse job ends as a permanent fault.
     - blocker
     - At i = 0 the factor is one in both directions, and the core keeps
       ``a - b`` without swapping the operands.
     - ntt_n1_inverse (input 3 and 5), ntt_default_small (the same input at
       255 bits, n = 3 and n = 12 inverse), ntt_inverse_sizes (n = 3 and
       6), ntt_inverse_n12, ntt_log_max_inverse, ntt_default_split_inverse
       (n = 13 at the default build), and the core testbench in both
       directions at every size (unit_ntt_core_f255_s12 and
       unit_ntt_core_f64_s6, the other builds in ``make sweep-ntt``)
   * - NR2
     - Two descriptors posted back to back. Read in 64-byte slots as in
       gv_msm, job 0 lacks its shift_inv and is refused, and job 1 is the
       second half of descriptor 0.
     - blocker
     - Both rings have 128-byte slots, and a descriptor is fetched as one
       burst of four beats.
     - ntt_ring_wrap (nine jobs through a ring of four, one of them
       refused), ntt_back_to_back, ntt_random_jobs, ntt_desc_refusals
   * - NR3
     - One product upset while setup fills the h table leaves h^5 wrong
       with valid check bits. Both scaling copies read that word, the
       checksum takes x after scaling, and the job returns a wrong result
       as good. The w tables live on, so one upset in their build would
       spoil every later six-step job. About 14 of 500 product upsets
       would escape in the campaign.
     - blocker
     - Every factor entry is made by both scaling copies and written only
       when they agree. A table is invalid from the start of its build,
       and a second failed attempt of the same table is a permanent fault
       with reason TABLE. The campaign is to inject into setup's products
       as well.
     - ntt_upset_setup (product upsets in the builds of the stage twiddles
       and the w tables after reset, of the h and h^-1 tables, of the
       weights, and in the core while the weights stream). The NTT upset
       campaign (``make upsets-ntt``, 1,000 trials over a 2^13-point forward
       coset job at 128 bits and SUB_LOG_MAX 7) injects into setup's
       products too: 36 of its trials ended with a factor table rebuilt,
       and no trial escaped.
   * - NR4
     - n = 16 with src = 2^64 - 2^20 and dst = 0. Nothing refused an array
       that runs past 2^64, and a 64-bit overlap compare misses the wrap,
       so pass A overwrites 25,600 source elements before reading them. The
       element sums still agree, and the transform of a scrambled input is
       returned as good.
     - major
     - A descriptor with an array whose base plus length exceeds 2^64 is
       refused with DESC_SPACE, an array may end exactly at 2^64, and the
       overlap compares are 65 bits wide.
     - ntt_space_end (arrays that end at 2^64 and arrays that cross it,
       an unused scratch that crosses it, and n = 12 at SUB_LOG_MAX 6 with
       src ending at 2^64 and dst at 0)
   * - NR5
     - The write buffer lay after every check and had no code. An upset
       there reaches memory, the later passes compute consistently on the
       bad element, and the result is reported as good.
     - major
     - The write buffer is a SEC-DED RAM from the store's input to the W
       channel, and an uncorrectable word fails the pass.
     - ntt_upset_rams (a write buffer word flipped). The NTT upset campaign
       (``make upsets-ntt``) draws write buffer words too, and no trial
       escaped. The store's input register ahead of the encoder has no
       code, as the architecture notes state.
   * - NR6
     - Room is reserved at admission for the 550 to 700 cycles of
       fixed-latency path. A write buffer of 64 entries caps admission near
       0.1 elements per cycle, against targets of 0.6.
     - major
     - The write buffer holds 1,024 elements, which covers 0.75 elements
       per cycle over that latency plus two bursts.
     - ntt_rate_forward_2_16 (in the ntt-rate suite),
       ntt_rate_batch_inverse
   * - NR7
     - At the default build, factor tables of two digits would take 24,576
       words for the three bases, and the on-chip memory would reach about
       13 Mbit against a budget of 8 Mbit.
     - major
     - Exponents have three 8-bit digits, each base has three tables of
       256 entries, and a factor takes two products. Every array has its
       size in the architecture notes, 22,696 words or about 6.5 Mbit in
       all.
     - The unit syntheses at the default build (``make synth-gv_ntt_core``
       and the other units) place register-file macros of 7,260,480 bits
       in all, check bits included, against the budget of 8 Mbit. Smaller
       arrays stay in flops and are not counted.
   * - NR8
     - n = 13 at SUB_LOG_MAX 7 with elements 16 and 960 at or above p.
       Element 960 lies in the first tile of pass A and 16 in the second,
       so the index reported would depend on latency and reordering, and
       the model could not predict it.
     - major
     - The index is that of the first bad element in the first pass's
       read order, which the interface specification gives tile by tile.
       The fetch admits elements in that order and stops at the bad one,
       so every earlier element has been checked first.
     - ntt_bad_tiles (n = 12 with elements 16 and 960, and n = 10 inverse
       with three bad elements, at SUB_LOG_MAX 6), ntt_sweep_f96_s7 (the
       case itself, in ``make sweep-ntt``), both with the memory model
       reordering across IDs, and the fetch's read-order assertion
   * - NR9
     - In pass B a burst of dst answers SLVERR on every read, or another
       master wrote a value at or above p into it. The retry reads the
       same array and fails again, and a healthy block reports a permanent
       fault.
     - major
     - A bus or range error in dst or scratch ends the job with
       BUFFER_ERROR, its reason, the pass and the index, and no retry.
       Permanent faults are kept for failures of the block's own checks.
     - ntt_bus_error_later_pass (DECERR on dst in pass B, SLVERR on scratch
       in pass C), ntt_range_later_pass (p written into dst after pass A,
       bit FIELD_BITS set in scratch after pass B)
   * - NR10
     - Targets measured from a cold start. A new weights table of 4,096
       entries costs about 12,300 slots, which takes the batch of 16
       inverse 2^12 transforms down to about 0.585 elements per cycle.
     - minor
     - Rates and latency are measured on the second of two identical jobs,
       and the setup time after reset and after a change of size,
       direction or shift is reported beside them.
     - ntt_rate_forward_2_16, ntt_rate_batch_inverse and ntt_rate_latency
       (the second of two identical jobs, PERF_SETUP printed after every
       job), ntt_back_to_back. The first of these is in the ntt-rate suite.
   * - NR11
     - An abort written during a descriptor fetch whose read data is held
       100,000 cycles with PASS_TIMEOUT at 65,536. One rule applied the
       abort to the fetched job (record ABORTED), the other gave the wait
       no abort (record OK), and an abort held at a fetch time-out had no
       owner.
     - medium
     - An abort during a fetch that ends in time applies to that job. One
       held at a fetch time-out is dropped with the descriptor, and one
       during a record write is dropped as for any record.
     - ntt_rtimeout_abort (aborts before and after a fetch time-out and
       after a record time-out, every job expected OK)
   * - NR12
     - The host clears STATUS.RTIMEOUT at once while the read data of the
       fetch is held 200,000 cycles. A count that restarts fires again near
       cycle 131,000, and a saturated count sets the flag again at once, so
       the ring either resumes or stays halted.
     - medium
     - A transfer times out once at most, and CNT_TIMEOUT counts 1 for it.
     - ntt_rtimeout_once (AR and record B held 200,000 cycles and cleared
       at once, CNT_TIMEOUT 2 for the two transfers)
   * - NR13
     - PASS_TIMEOUT is 0 during a fetch whose read data is held 300,000
       cycles, and the host writes 65,536 at wait cycle 100,000. Whether
       the count runs while the value is 0 was not stated, so the time-out
       came within three cycles of the write or 65,536 cycles after it.
     - low
     - The count runs whatever the value, also while it is 0, and a value
       written at or below a running count fires within three cycles of
       the write.
     - ntt_rtimeout_written (PASS_TIMEOUT lowered from 2^20 to 65,536 at
       wait cycle 100,000), ntt_rtimeout_written_from_off and
       ntt_nr13_timeout_from_zero (written from 0 during a held fetch and
       a held record write)
   * - NR14
     - A scrubbed uncorrectable word in a valid factor table while
       STATUS.PFAULT is held after a persistent build fault. One sentence
       said CNT_ECC_UNCORR does not count during the hold, the next that
       a scrubbed uncorrectable word counts.
     - low
     - No build runs during the hold, so builds add nothing to
       CNT_TABLE_MISS or CNT_ECC_UNCORR. The scrubber still counts the
       uncorrectable words that it finds.
     - ntt_nr14_hold_scrub_count (every w table build disagrees after a
       good job, and the scrubber finds a two-bit stage twiddle upset
       during the hold)
   * - NR15
     - A pass fails its checksum, the rebuild before the retry meets a w
       table whose two copies always disagree, and the record's write
       response of the PERM_FAULT job is held 100,000 cycles. The hold
       started only when the record set STATUS.PFAULT, so setup could
       rebuild the w tables meanwhile, fail twice more outside a job and
       count CNT_PFAULT twice for one fault.
     - medium
     - Setup builds nothing from the cycle in which a job ends with
       PERM_FAULT, whatever the reason, until the host clears
       STATUS.PFAULT. A table fault already stopped setup until the clear,
       and the hold now covers the record write of every PERM_FAULT job.
     - ntt_nr15_hold_late_record (a checksum failure, then a w table
       build that always disagrees before the retry, with the record's
       write response held past PASS_TIMEOUT; CNT_PFAULT ends at 1)
   * - NR16
     - With the scrubber on, the read data of a descriptor fetch is held
       50,000 cycles, the scrubber finds an uncorrectable stage twiddle
       word, and the rebuild fails twice. The fault lay neither in a job
       nor outside one, so the fetched job could end PERM_FAULT with a
       record, wait under the hold, or be dropped.
     - medium
     - A table fault belongs to a job only from the end of the job's
       descriptor checks until its record write starts. At any other time,
       the fetch and checks included, it is outside a job and sets
       STATUS.PFAULT at once with no record, and a descriptor fetched or
       checked meanwhile is dropped and fetched again once the ring
       resumes.
     - ntt_nr16_fetch_table_fault (the scrubber on, every w table build
       disagreeing, the descriptor's read data held 50,000 cycles; the
       descriptor is dropped and fetched again after the clear)
   * - NR17
     - The record's write response comes PASS_TIMEOUT + 1 cycles after its
       last W beat. The time-out could fire up to three cycles after the
       count reached PASS_TIMEOUT, and no rule said whether an answer in
       those cycles is late.
     - low
     - The wait times out when PASS_TIMEOUT + 1 cycles in a row pass
       without a handshake of its transfer. An answer in those cycles ends
       the wait, and a later one is late, also before the flag reads set.
     - ntt_nr17_record_answer_in_time (the response at PASS_TIMEOUT + 1
       cycles, no time-out) and ntt_nr17_record_answer_late (at
       PASS_TIMEOUT + 1 and then PASS_TIMEOUT + 2 cycles)
   * - NR18
     - Paragraphs that the new rules left standing still said that setup
       rebuilds the tables whenever they are invalid during the hold, that
       an uncorrectable table word is rebuilt at once, that the ring
       resumes once PFAULT and WERR are clear, and that a fetch that never
       answers leaves the engine busy until reset.
     - low
     - Those paragraphs were rewritten, and RTIMEOUT was added to HALTED
       and to the resume rule.
     - ntt_rtimeout_desc_r, ntt_rtimeout_record_b and the other
       ntt_rtimeout cases (HALTED and the resume after the clear)

The reviewers also recomputed figures of the plan that hold:

- the six-step index map and the twiddle placement in both directions,
  with and without coset, against a direct transform at n = 7 to 9
- the checksum identity at every scaling point, because the weights are the
  transform of the weight vector without scaling
- the alternation of dst and scratch between passes, and the input array
  of every retry
- the barrier between the writes of one pass and the reads of the next
- the stage tables under bypass
- about 0.74 elements per cycle for the 2^16 job, 0.66 to 0.68 for the
  batch, and about 16,700 cycles for the warm 2^12 job against its limit
  of 18,384
- about 10.5 reads of 512 bytes needed in flight, against the 16 provided
