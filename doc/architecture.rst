Gavial-MSM architecture
=======================

The engine runs one window per pass over the inputs. In each pass the points
and scalars are fetched again, every scalar is recoded into the signed digit
of the pass's window, and the point is accumulated into the bucket that the
digit selects. Bucket additions are affine and are collected into batches of
up to ``BATCH_MAX`` additions to distinct buckets, so that one field inversion
serves the whole batch. When the accumulation has ended, the buckets are
reduced to the window sum ``S_w`` in XYZZ coordinates, and the window sum is
folded into the running total by Horner's rule, ``T = 2^c * T + S_w``, with
the windows taken from the top down. After the last window the total is
converted to affine and written to the completion record.

Units
-----

.. code-block:: text

   AXI4-Lite --> gv_host --(pass control, flush)--> every unit
                    |  ^
           AXI4 rd  |  | bad input, window results
                    v  |
                 gv_ingest --> gv_recode --> gv_sched --(denominators)--> gv_finv
                    |                        |   ^  \                       |
                    |          bucket reads, |   |   \--(operands)--> gv_padd <-- inverses
                    |          direct writes |   |                       |   \
                    |                        v   | landed                |    pair results --> gv_sched
                    |                      gv_reduce <--(write-backs)----/
                    |                        |
                    +-------------+----------+---- gv_fmul (shared multiplier) ----+
                                  gv_finv, gv_padd

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - gv_host
     - AXI4-Lite registers, descriptor fetch and checks, job controller
       (window loop, pass start, stop, drain), completion writer, interrupt,
       AXI4 read master (routes responses by ID) and write master
   * - gv_ingest
     - fetch sequencer in 16-element groups, landing storage, element
       assembly in index order, encoding and range checks, on-curve check on
       the first pass, first-bad-element resolution
   * - gv_recode
     - signed digit of the pass's window with a carry lookahead over the
       whole scalar, bucket index and sign, y negation, zero digits and
       infinity points dropped, end-of-input accounting
   * - gv_sched
     - bucket table (busy bit and parking slot), occupancy check and
       classification, denominator, batch assembly into three batch contexts,
       collision store and re-entry queue
   * - gv_fmul
     - pipelined Montgomery multiplier with add and subtract lanes, client
       arbiter, tagged result bus
   * - gv_finv
     - forward prefix products in interleaved lanes, product tree, divstep
       inverter, back pass, single inversions for gv_reduce
   * - gv_padd
     - operand store, lambda, x3 and y3 through the multiplier, write-back to
       the bucket or to the collision store, slot retirement
   * - gv_reduce
     - bucket memory with SEC-DED, occupancy bits, port arbiter, segmented
       XYZZ running sums, window combination, acceptance tests, checkpoint,
       conversion of the total to affine

Field elements travel between units as ``FIELD_BITS``-wide values in
Montgomery form, always fully reduced (below ``p``). The cross-unit types are
packed structs and enums in ``gv_pkg``. Every flow-controlled interface is
valid/ready: a transfer happens in a cycle with both high, valid never waits
for ready, and the payload holds while valid is high and ready low. The
exceptions are named below, where the receiver must take every transfer.

Pass control
------------

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``pass_start``, ``pass_cfg``
     - host, every unit
     - one-cycle pulse that starts a pass. ``pass_cfg`` (``pass_cfg_t``) is
       stable from the pulse until the pass's ``win_done``. A pass is started
       only while every unit reports idle
   * - ``flush``
     - host, every unit
     - level. While it is high every unit drops the work of the pass and
       takes no new input. A multiplier request that was already offered
       stays until it is accepted, and its result is dropped. The host holds
       the flush until every unit reports idle or the flush times out
   * - ``*_idle``
     - every unit, host
     - the unit holds no work of the pass and has no request or result in
       flight
   * - ``total_changed``
     - reduce, host
     - level. The reduction of this pass has begun to change the total. Only
       a pass start clears it, so a flush leaves it for the host to read

The job controller in ``gv_host`` runs one pass per window from the top
window down. A failed window is flushed and run again with ``pass_cfg.retry``
and ``pass_cfg.restore`` set. ``retry`` marks the window's second attempt, whose
failure ends the job with ``PERM_FAULT``. ``restore`` makes the join thread
of the reduction copy the checkpoint to the total before the Horner step,
where a pass without it copies the total to the checkpoint. Both are clear at
the start of a job and after an accepted window.

A pass time-out stops the pass through the same drain and flush as an
abort, and then goes back to wait for the units to go idle, as a failed
window does, instead of writing the record. A time-out on a first attempt
sets ``retry``. It sets ``restore`` only when ``total_changed`` is high at
the end of the flush, and a time-out before a pass leaves ``restore`` as it
was. The host reads ``total_changed`` after the flush and not at the
time-out, because the reduction runs on through the drain. ``total_changed``
rises in a restore pass with the copy, and in any other pass with the Horner
step. The join thread enters the Horner step only once every result of its
copy has been written back, because a flush drops results still in flight,
and a copy cut short that way would leave a torn checkpoint behind a raised
flag.

The failure flags of the scheduler, the batch inverter and the adder reach
the job controller as well, registered once in ``gv_host``. One of them in a
running pass stops it at once through the same drain and flush, with the
same ``retry`` and ``restore`` rules as a time-out in a running pass, because
a wrong handle, batch or slot can keep the pass from ending even with the
time-out off. On a retry, such a stop and a time-out both end the job with
``PERM_FAULT`` ahead of an abort.

The time-out count also runs in the flush. A flush that does not reach idle
in time ends the job with ``PERM_FAULT`` and leaves the units as they are.
The controller then remembers that the engine may be busy, and the next job
runs a drain and flush of its own between its descriptor checks and its
first pass.

Reads
-----

``gv_ingest`` issues its reads through the read master in ``gv_host``.
``ing_rd_req`` (``rd_req_t``) is valid/ready, with ID 1 for scalars and 2 for
points. ``ing_rd_beat`` (``rd_beat_t``) carries every beat of IDs 1 and 2 with
its own RRESP and has no ready, because a read is issued only against
reserved landing space. Beats of one ID arrive in request order.
The read master takes a descriptor request ahead of an array request, and
the job controller blocks array requests outside a running pass, so the two
never compete. Array bursts are counted from their acceptance into the
two-entry address queue, so a request still waiting for ARREADY is part of
the drain.

``bad_valid`` is a one-cycle pulse from ``gv_ingest`` with the reason and the
index of the first bad element, sent once every lower element has finished
every check. The host then stops the job.

Landing storage
---------------

The fetch reserves landing slots for a whole group before it issues the
group's scalar burst, and cuts the last group's bursts to its elements. Each
slot holds the scalar beat and the ``PB`` point beats of one element, in one
scalar RAM and one RAM per point beat (96 slots at 381 bits, 192 at
``PB = 1``). Each stored beat has a side word of four parity bits, one per
64-bit word, and the beat's bus error flag, which is folded into the parity
of word 0. The side words sit in small RAMs of their own with the same
addresses. We chose 64-bit words because they match the 64-bit columns of
the register file tiles and the check stage's 64-bit compare chunks, and an
XOR tree over one word is no deeper than the 64-bit compares beside it.

The element is read whole, and the parity of every beat is checked in the
cycle that its range compares start. An element with a parity error, and
every element after it in the pass, leaves the check stage as the point at
infinity with no verdict, and ``gv_ingest`` raises ``win_fail`` for one
cycle, which ``gv_reduce`` takes into the window's fail flag. ``gv_host`` keeps
``pass_cfg.check_curve`` set on the retry of the job's first window, so the
retry checks every point on the curve again.

The on-curve hold buffer keeps the checked element (infinity flag, scalar,
y and x) in a RAM with one parity bit per 64-bit word in a side RAM, checked
when the element is released. The element's index and last flag come from
flops and counters, so an upset in the RAM fails the window but cannot end
the pass early or late. The copy of x and y that feeds the on-curve products
has parity of its own, checked at every operand read. A parity error there
taints the entry, whose verdict is then taken as on the curve, because a
recheck would read the same corrupted operand and refuse a good point.

The testbench injects these upsets by flipping a bit of
``u_ingest.u_land.u_scalar_ram.mem``,
``u_ingest.u_land.g_point_bank[0].u_point_ram.mem``,
``u_ingest.u_curve.u_elem_ram.mem`` or ``u_ingest.u_curve.u_operand_ram.mem``
in the cycle after the word was written.

Element and point streams
-------------------------

``elem`` (``gv_ingest`` to ``gv_recode``) carries every element of the pass in
index order: ``elem_meta_t`` (index, infinity, last), x and y in Montgomery
form and the 256-bit scalar. ``last`` marks the element with the highest
index.

``pt`` (``gv_recode`` to ``gv_sched``) carries only points with a nonzero
digit that are not at infinity, in index order: ``point_meta_t`` (index,
bucket ``|d| - 1``, negative), x, and y already negated for a negative digit.
``input_done`` is a level from the cycle after the last element has been
taken and every point it produced has been accepted, until the next
``pass_start``.

Bucket memory ports
-------------------

.. list-table::
   :header-rows: 1

   * - interface
     - from, to
     - meaning
   * - ``brd`` request
     - sched, reduce
     - valid/ready read of one bucket
   * - ``brd_rsp``
     - reduce, sched
     - no ready. One response for every request, in request order:
       ``bkt_rd_status_t`` (occupied, uncorrectable) and x, y, which are valid
       when occupied. A corrected word is returned corrected
   * - ``swr``
     - sched, reduce
     - valid/ready. ``BW_SET`` writes x, y and marks the bucket occupied (a
       point taken by an empty bucket), ``BW_CLEAR`` marks it empty (a
       cancellation)
   * - ``pwr``
     - padd, reduce
     - valid/ready write-back of an addition's result, marks the bucket
       occupied
   * - ``landed``
     - reduce, sched
     - no ready, at most one per cycle. The bucket's write (from ``swr`` or
       ``pwr``) has been done, and a later read returns it

The bucket memory has one port and takes one whole entry per access. Its
arbiter serves ``pwr`` first, then ``swr``, then ``brd``, then the scrubber,
and last the bucket reads of the reduction. ``pwr`` is never refused outside
a flush, so the adder's output stage does not wait on the port.
``gv_sched`` never reads a bucket whose write has not landed.

The entry of bucket ``b`` is ``u_reduce.u_bucket_ram.mem[b]``, a
``gv_ram_1rw`` array. The data vector ``{y, x}`` (x in the low ``FE`` bits) is
zero-padded to ``64 * BW`` bits with ``BW = ceil(2 * FE / 64)``, and 64-bit word
``k`` of it is stored with its eight Hsiao check bits as bits
``72k + 71 : 72k`` of the entry, check bits on top. ``u_reduce.occupied_q``
holds one occupancy bit per bucket. Both are observation points of the
testbench, as is the ``accum_done`` net of ``gv_msm``. The testbench injects
bucket upsets by flipping bits of ``u_reduce.u_bucket_ram.mem`` (data or
check bits), and multiplier upsets by forcing ``u_fmul.res_data_o`` for one
cycle while a bit of ``u_fmul.res_valid_o`` is high. Scheduler upsets flip a
bit of a parking slot (``u_sched.u_table.u_parking.mem``, parked flag on top,
then the entry, parity in bit 0) or of a collision store word
(``u_sched.u_table.u_store.u_words.mem``, parity on top of ``{y, x}``) of a
bucket that is busy with a parked point, or force a bit of ``pt_y`` for the
cycle in which the scheduler takes a chosen point. The RTL has no injection
port.

Batches
-------

``gv_sched`` fills three batch contexts (ids 0, 1, 2, used in turn). A slot is
one addition or doubling. A context is reused only after ``batch_free`` names
it.

.. list-table::
   :header-rows: 1

   * - interface
     - from, to
     - meaning
   * - ``op``
     - sched, padd
     - ``slot_op_t`` (batch, slot, kind, bucket, collision entry) and the
       operands x1, y1, x2, y2. An addition forms ``(x1, y1) + (x2, y2)`` with
       the denominator ``x2 - x1``, a doubling forms ``2 * (x1, y1)`` with the
       denominator ``2 * y1``. The op of a slot is accepted no later than its
       denominator
   * - ``den``
     - sched, finv
     - ``den_meta_t``. ``DEN_SLOT`` carries the slot's nonzero denominator,
       with the slots of a batch numbered from 0 in order. ``DEN_CLOSE``
       closes the batch with its slot count, after its last ``DEN_SLOT``.
       Each record carries an even parity bit, set where the scheduler makes
       it and checked where gv_finv takes it.
       gv_finv stores every denominator as it arrives and takes one in every
       cycle outside a flush, so the scheduler is never held up while it has
       a free context. The forward products run behind the older work, and a
       closed batch starts its tree once they have landed. Both units restart
       their batch ids at ``pass_start``
   * - ``inv_idle``
     - finv, sched
     - level. A batch closed now would start its tree at once. It is a hint
       for the closure rule only
   * - ``inv``
     - finv, padd
     - ``inv_meta_t`` (batch, slot, last) and the inverse of the slot's
       denominator, in any order within a batch. ``last`` marks the final
       inverse of the batch. The output queue holds one parity bit over the
       context's stored batch parity, the slot and ``last``, checked when the
       adder takes the inverse
   * - ``pair``
     - padd, sched
     - the result of a pair addition for the collision entry that it names.
       The scheduler writes it into that entry and looks it up again for the
       bucket. Its ready can drop for a few cycles while the table stage
       parks or releases a point
   * - ``batch_free``
     - padd, sched
     - no ready, one-cycle pulse. Every slot of the batch has retired (its
       bucket write or pair result was accepted)
   * - ``accum_done``
     - sched, reduce
     - one-cycle pulse. The input is exhausted, the scheduler and collision
       store are empty, every batch is free and every bucket write has landed
   * - ``sched_fail``, ``finv_fail``, ``padd_fail``
     - sched, finv, padd to reduce and host
     - one-cycle pulse that marks the pass's window failed and makes the host
       stop the pass at once (an impossible classification, a parity error
       or an uncorrectable bucket word in the scheduler, a zero or a parity
       error of a record or context at the inverter, an error in the adder's
       stored metadata, handles or tags)

Collisions
----------

A point whose bucket is busy is parked in the bucket's parking slot, in an
entry of the collision store. A second point for the same busy bucket is not
held back: it forms a pair addition with the parked point, which empties the
parking slot in the same table stage. The pair is classified like a bucket
addition (equal points double, opposite points cancel and free the entry),
and its result comes back on ``pair`` into the parked point's entry and is
looked up again. When a bucket's write lands and a point is parked, that
point moves to the re-entry queue, and a pair result joins the same queue
once it is written into its entry. The table stage takes a landed write
first, then a waiting lookup context whose entry has become free, then a
re-entry, then a fresh point. The store's write port takes a park ahead of
a pair result. Only a fresh point that must be parked needs a free entry, and
the store holds ``3 * BATCH_MAX + 32`` entries.

Equal x with any other y is not a curve case. It marks the window failed,
which stops the pass at once and reruns the window, and until the flush it
ends like a cancellation. A pair frees the parked point's entry (the other point's entry was
freed at the table stage). Against a bucket, the bucket is written back
unchanged, and its landed write clears the busy bit.

A full store never stalls the table stage. A fresh point that finds its
bucket busy with an empty parking slot and no free entry leaves the stage and
waits in its lookup context until an entry is freed, then looks up again.
Fresh points may hold at most seven of the eight contexts, so re-entries
keep a context, and releases need none. A waiting context does not count as
pending work for the closure rule, so the open batch closes, its slots
retire, and the releases and re-entries that follow free entries.

Scheduler parity
----------------

The scheduler stores one even parity bit with every bucket index, collision
entry, slot kind and write op that it holds, and with every collision store
word. The bits are formed where the values enter the scheduler and travel
with them, so one check covers every buffer on the way:

- the bucket of each lookup and release at the table stage (input buffers,
  lookup contexts, re-entry queue), the parking slot of a busy bucket, and
  the entry of a stored point as it leaves its context
- each collision store word as it is read, and each free-list and re-entry
  word as it is popped
- each bucket read as it is issued and each direct bucket write as it leaves
- each op (batch, slot, kind, bucket, entry) as it leaves for gv_padd

The busy bits carry one parity bit for each bank of 32 bits, and every bank
is checked in every cycle.

A parity error marks the window failed on ``sched_fail``, which stops the
pass at once through the drain and flush (see Pass control) and retries the
window. Until the flush the scheduler abandons the rest of the pass. Fresh points
and pair results are taken and dropped, queued re-entries are dropped, and no
new lookup is issued, while the work already past the table stage finishes.
``accum_done`` follows once the stages, the classification and the batches
are idle, whatever the lookup contexts and busy bits still hold, because a
bad index may already have lost a release. The next ``pass_start`` clears
the scheduler.

Adder storage
-------------

``gv_padd`` keeps a slot for up to about 3,000 cycles at 381 bits. The op
writes the operands and the slot metadata (kind, bucket and collision entry,
28 bits) into the operand store, and the slot's first product copies the
metadata into its slot context, where it stays until the result leaves.

- The metadata is stored with seven check bits of a SEC-DED code: a Hamming
  code in which data bit ``j`` takes the ``j``-th code position that is not a
  power of two, and an overall parity bit on top. The op generates the code,
  and the word moves into the slot context with its check bits as read.
- The word is checked at every read of the operand store, and decoded in a
  stage of its own before the result leaves. One flipped bit is corrected for
  the routing, so the bucket write or pair result goes where the scheduler
  expects it until the flush.
- Every error, corrected or not, asserts ``win_fail_o`` for one cycle, which
  marks the window failed and stops the pass at once, and the window is
  rerun.
- Slot handles (batch, slot, context), issue steps and multiplier tags carry
  one even-parity bit in every queue, in the issue register and through the
  multiplier. A parity error also fails the window.

We correct the metadata rather than only detect an error because a wrong
bucket or entry would send the result to a bucket or entry that is not
waiting for it before the stop takes effect.

The operand values (x1, y1, y2, the sum x1 + x2, the inverse, lambda and
x3) carry no code, because an upset in one of them is caught by the window's
acceptance test:

- Each of these values enters the result through the slope or the point on
  the line of the addition. A wrong value gives a result on
  ``y^2 = x^3 + b'`` with ``b'`` other than ``b``, unless the wrong value is
  one of a few out of ``p``.
- The affine and XYZZ formulas do not use ``b``. A doubling keeps an
  off-curve point on its own curve, and an addition with an on-curve point
  gives a point on neither curve, so the bucket and the window sum stay off
  the curve.
- An off-curve bucket cannot cancel against an incoming point, since its
  negative would then lie on the curve.

This is the path that an upset of a multiplier result takes, which the upset
campaign injects. The testbench injects metadata upsets by flipping bits of
``u_padd.u_operand_ram.mem``, whose rows hold the metadata word in their top
35 bits (entry, bucket and kind from bit ``3 * FE``, then the check bits).

Two flipped bits in one metadata word, or a flipped handle or tag bit, are
detected and stop the pass, but the result can reach the wrong bucket, entry
or context first. The flush before the retry clears what it left behind, and
a flush that a wrong result keeps from finishing ends by the pass time-out.
Handles and tags are held in flops, not in RAM.

The slot contexts are never all taken at the top level. The adder is the
multiplier's first client, so the inverter issues the product of an inverse
only in a cycle in which the adder issues none. Contexts outside the output
stage therefore never exceed ``fmul_latency + 4``, and the output stage holds
only a few, because the bucket port is ready throughout a pass and the
scheduler takes a pair result within a few cycles. The assertions
``padd_contexts_inner`` and ``padd_contexts_out`` check both bounds.

Reduction
---------

Segment ``s`` of ``S = 32`` covers buckets ``s*L`` to ``s*L + L - 1`` with
``L = BUCKETS / S`` (``S = BUCKETS`` below 32 buckets). Its running sum
``R_s`` takes the buckets from the top of the segment down (mixed XYZZ
additions) and its total ``A_s`` adds ``R_s`` after each occupied bucket. The
weight that is still owed below the lowest occupied bucket is applied to
``R_s`` by doubling, so each segment yields ``sum over its buckets of
(b + 1) * B_b``. The segment totals then meet in a binary tree: at level
``k`` segment ``s`` adds in the total of segment ``s + 2^k`` while the low
``k + 1`` bits of ``s`` are zero, and segment 0 ends with the window sum.

The segment chains share one issue port into the multiplier, in round-robin
order. A mixed addition takes 11 products and a full addition 15, because
``PPP + 2Q`` is formed as ``(P + X1) * PP + Q``. With 32 chains the latency
of one chain's dependent products is covered by the work of the others, so
the multiplier takes a reduction product in almost every cycle until the
tree and the conversion at the end. Bucket reads of an empty bucket return
zero data. The total of a window that failed is not converted.

Multiplier
----------

``gv_fmul`` takes one request per cycle from five clients in fixed priority,
client 0 highest: ``gv_padd`` (0), ``gv_finv`` back pass and tree (1),
``gv_reduce`` (2), ``gv_finv`` forward lanes (3) and ``gv_ingest`` (4). A
request is accepted in a cycle with its valid and ready high, and ready may
depend on the valids of higher-priority clients. The result returns exactly
``gv_pkg::fmul_latency(FIELD_BITS)`` cycles later on the client's
``res_valid`` bit with the request's tag, and clients take every result, so
each reserves room for it when it issues.

A request (``fmul_ctrl_t`` and operands a, b, c, d) computes:

- ``A = a``, ``a + c`` or ``a - c`` (``pre``)
- ``B = b``, or ``B = A`` when ``square`` is set
- ``M = A * B * R^-1 mod p``
- ``result = M``, ``M + d``, ``M - d``, ``d - M`` or ``3 * M`` (``post``)

every operand below ``p`` and every result fully reduced.

Single inversions
-----------------

``sinv_req`` (reduce to finv) is valid/ready with one value in Montgomery form,
and at most one is outstanding. ``sinv_rsp`` has no ready and returns its
Montgomery inverse, or ``zero`` set when the value was zero. A flush drops an
outstanding request with no response.

Batches and single inversions share the one inverter, and batches go first.
A single inversion is taken only while no batch is in its tree, at the
inverter or closed and waiting, and a batch that closes while a single
inversion runs waits until it ends. On its multiplier client 1, ``gv_finv``
issues tree products first, then the product that brings a single inverse
back to Montgomery form, then the back pass.

Budgets
-------

The design rate is one bucket addition per six multiplier slots: three for
the addition's share of the batch inversion and one each for lambda, x3 and
y3, with one more for a doubling. The other budgets follow from it at 381
bits with 13-bit windows and batches of 256.

.. list-table::
   :header-rows: 1

   * - item
     - budget
   * - accumulation
     - at most 1/6 addition per cycle. An element is 128 bytes, so the reads
       take about 21.3 bytes per cycle of the port's 32
   * - reads in flight
     - 16 bursts of 512 bytes (8 KB) cover 200 cycles of 32 bytes (6.4 KB).
       The landing storage holds 24 bursts, so that the group being
       assembled does not hold back the reads
   * - inversion
     - 1,300 cycles at 381 bits as the design limit
   * - batch, close to retire
     - about 3,100 cycles at most for the tree, the inversion, the back pass
       and gv_padd, so that three batch contexts cover it
   * - busy buckets
     - at most ``3 * BATCH_MAX`` (768), so about 19 percent of uniform points
       collide
   * - reduction
     - about 24 to 28 multiplier slots per bucket, or about 110,000 cycles
       for 4,096 buckets

The measured figures, each with the make target that measured it, are in
the results table of the README.

Memories
--------

Every RAM sits behind ``gv_ram_1rw`` or ``gv_ram_1r1w``. Arrays of more than
4,096 bits map to ASAP7 fakeram (1RW) or fakeregfile (1R1W) tiles in the
layout build (define ``GV_ASAP7_MACROS``) and stay behavioral arrays in
simulation. A behavioral array, like the register bank of ``gv_fifo``, has a
row for every address code, so that no read passes its end. The rows from
the depth up are never written, and synthesis drops them. The sizes below are
at 381 bits with 13-bit windows and batches of 256.

.. list-table::
   :header-rows: 1

   * - unit
     - memory
     - size
     - accesses per cycle
   * - gv_ingest
     - landing storage, one RAM for scalars and one per point beat, each
       with a side RAM
     - 96 element slots (24 bursts, 12 KB), side words of 5 bits
     - at most one beat write and one element read per RAM
   * - gv_ingest
     - on-curve hold buffer, four RAMs (element, x and y, x^2, y^2 - b) and
       two parity RAMs
     - 20 entries of 1,019, 762, 381 and 381 bits, with 16 and 12 parity
       bits for the first two
     - one write and one read each, the x and y RAM two reads per element
       plus one per recheck, never more than one per cycle
   * - gv_sched
     - collision store, re-entry queue, free list
     - 800 entries of 763 bits, 800 of 24 bits, 800 of 11 bits
     - one write and one read each
   * - gv_sched
     - parking slots
     - 4,096 entries of 12 bits
     - one write and one read
   * - gv_fmul
     - post-lane operand delay line
     - 32 entries of 407 bits
     - one write and one read every cycle
   * - gv_finv
     - prefix products and denominators, per batch context
     - 3 x (330 + 256) x 381 bits (``BATCH_MAX + 2 * lanes`` prefix rows
       with 37 lanes, and ``BATCH_MAX`` denominators)
     - one write and one read each
   * - gv_padd
     - operand store, sum store, slot state
     - 768 x 1,178 bits, 768 x 381 bits, six small RAMs of 58 entries
     - one write and one read each
   * - gv_reduce
     - bucket memory
     - 4,096 entries of 864 bits (12 SEC-DED words)
     - one access per cycle, about 0.45 on average during accumulation
   * - gv_reduce
     - chain registers, segment and shared parts
     - 4 x (512 + 32) x 381 bits
     - one write and one read each

Counters and scrubbing
----------------------

``stat_evt`` (``stat_evt_t``) holds one-cycle event bits that the host counts
in its fault and performance counters. ``gv_msm`` forms the bucket addition,
batch and multiplier slot events from the interfaces above, and
``gv_reduce`` gives the ECC events. ``scrub_enable`` and ``scrub_interval``
come from the SCRUB registers.

Window results
--------------

``win_done`` is a one-cycle pulse from ``gv_reduce`` after the pass's
reduction, the combination into the total and the acceptance tests, with
``win_status`` (``WIN_OK``, ``WIN_FAILED`` for a retry, ``WIN_PERM``). On a
pass with ``pass_cfg.convert`` set, ``result_x``, ``result_y`` and
``result_inf`` hold the affine total in Montgomery form with it.
