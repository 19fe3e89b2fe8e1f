Gavial-NTT architecture
=======================

The engine moves one element per cycle through a fixed chain of units. A
transform pass reads a row of ``M = 2^log_m`` elements, optionally scales
it, runs it through a streaming radix-2 core and writes it back, and a
transpose pass runs tiles of the matrix through a tile transposer instead.
A job of ``n <= SUB_LOG_MAX`` is one transform pass, and a larger job is the
five passes A to E of the six-step method, with the matrix transposed
through dst and scratch in host memory. Every pass is checked on its own,
and a pass that fails is run once more from its input array, which no pass
ever overwrites.

Units
-----

.. code-block:: text

   AXI4-Lite --> gv_ntt_host --(start, cfg, flush, stop)--> every unit
                   |    ^   |
                   |    |   +--(prepare, rebuild, abort)--> gv_ntt_setup
            AR, R  |    |                                        |
                   v    | bad, done    build port, table bus and core drive
               gv_ntt_fetch            to the scaling stage, core and checksums
                   |
         transform | transpose
            +------+-------+
            v              v
     gv_ntt_scale      gv_ntt_xpose
      (input)              |
            |              |
            v              |
       gv_ntt_core <--+    |
            |         |    |
            |    gv_ntt_check (taps on the core's input and output)
            v              |
     gv_ntt_scale          |
      (output)             |
            |              |
            +------+-------+
                   v
              gv_ntt_store --> AW, W, B through gv_ntt_host

The scaling stage is one unit, placed at the input or at the output of a
transform pass.

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - gv_ntt_host
     - AXI4-Lite registers (gv_ntt_regs), descriptor fetch and checks
       (gv_ntt_desc), job controller (gv_ntt_job with its pass plan, timer
       and ring units), read master, record
       writer, write-channel owner, B routing by ID, counters, interrupt
   * - gv_ntt_fetch
     - burst sequencer in read order on two read IDs, landing buffer,
       range check, drain in read order, first-bad index, admission
   * - gv_ntt_xpose
     - two tile buffers in ping-pong, rows in and columns out, element sums
       in and out
   * - gv_ntt_scale
     - factor tables of the three bases, two copies of the exponent and
       product path compared on every slot, build port for setup
   * - gv_ntt_core
     - DIF stages with bypass, stage twiddle tables, product after the
       butterfly, in-place bit-reversal reorder
   * - gv_ntt_check
     - weighted checksums on the core's input and output, weights table
       for two sizes and the input-side products (gv_ntt_check_weight)
   * - gv_ntt_store
     - write buffer with room reservations, burst plan in write order,
       write responses
   * - gv_ntt_setup
     - table builds, shift product check, weights through the core,
       scrubber

The shared library supplies gv_mont_mul (one Montgomery product per cycle,
latency ``L = CB / 16 + 4``, 24 at 255 bits and 12 at 64 bits), gv_modadd
(latency 2), gv_ecc_ram (1R1W with Hsiao SEC-DED on every 64-bit word, read
data three cycles after the read, and a write that reaches the array one
cycle late, so a read of the same entry must come two or more cycles after
it),
gv_table_req (the request registers of one table on the table bus, which
take the requests of the table's own ``table_id`` one cycle late, in the
core, the scaling stage and the checksum weights), gv_fifo, gv_rst_sync,
gv_axi_rd and gv_axi_wr. Cross-unit types are in
``gv_ntt_pkg`` and the setup's own commands in ``gv_ntt_setup_pkg``.

The stream between units
------------------------

Every datapath unit takes and gives a slot stream of ``valid``, ``empty``
and ``FIELD_BITS`` of data. A cycle with valid high carries one slot, which
is an element or an empty slot. There is no ready. Every unit emits exactly
one slot for every slot it takes, in the order of its own rule, so a pass
is pushed out of the pipelines by empty slots after its last element. Empty
slots come as whole rows or whole tiles, and a unit marks empty every output
slot that does not carry a real element, such as the core's outputs while it
fills.

Nothing after the fetch ever waits. The fetch admits a slot, element or
empty, only while the store's ``room`` is high, and the store keeps an
admitted slot reserved until it arrives at the store's input. Room is high
while the used entries, the reserved ones and a margin of four (for the
registered room flag and the two cycles until the reservation is seen)
stay below ``WBUF_DEPTH``. Backpressure on the AXI channels therefore
stops admission and nothing else. After the last element the fetch keeps
admitting empty slots until the store reports ``all_in``.

Pass control
------------

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``pass_start``, ``pass_cfg``
     - host, units
     - one-cycle start. ``pass_cfg_t`` is stable until the next start. The
       top sends the start to the transposer only in transpose passes and
       to the scaling stage, core and checksums only in transform passes
   * - ``flush``
     - host, units
     - level. Every unit drops its pipelines and counters and goes idle.
       The host holds it until every unit reports idle
   * - ``stop``
     - host, fetch and store
     - the fetch issues no new read and admits nothing, and the store
       starts no new burst but finishes every burst whose address it has
       sent
   * - ``drain_check``, ``drain_busy``
     - host, fetch, and back
     - level, with ``stop``, while a first attempt that failed a check or
       timed out drains and no abort is held. The fetch drains the landing
       buffer in read order, drops every element and refuses the first bad
       one. ``drain_busy`` is high until every element that has landed or
       is being read has been examined
   * - ``*_idle``
     - units, host
     - no slot in any pipeline, no AXI transaction open, counters at their
       start values
   * - ``done``, ``written``, ``bad``, ``werr``, ``err``
     - units, host
     - pass results. ``done`` and ``bad`` are held until a start or a
       flush. ``err`` (``pass_err_t``) is a pulse, which the host acts on
       only while the pass runs

The host registers every one of these once before the job controller uses
it. The controller reads the idle and ready levels only after four cycles
in a state, so that a request it made has reached the unit.

The plan of each pass is a function of the descriptor in gv_ntt_job_plan:

.. list-table::
   :header-rows: 1

   * - pass
     - kind, src to dst
     - size
     - forward scaling
     - inverse scaling
   * - ONE
     - transform, src to dst
     - ``log_m = n``
     - input, ``BASE_H`` concatenated (coset only)
     - output, ``BASE_HINV`` concatenated
   * - A
     - transpose, src to dst
     - ``2^log_r x 2^log_c``
     - none
     - none
   * - B
     - transform, dst to scratch
     - ``log_m = log_r``, weights region 0
     - input, ``BASE_H``, shift ``log_c`` (coset only)
     - output, ``BASE_W`` product, negated
   * - C
     - transpose, scratch to dst
     - ``2^log_c x 2^log_r``
     - none
     - none
   * - D
     - transform, dst to scratch
     - ``log_m = log_c``, region 1 when ``log_c != log_r``
     - input, ``BASE_W`` product
     - output, ``BASE_HINV``, shift ``log_r``
   * - E
     - transpose, scratch to dst
     - ``2^log_r x 2^log_c``
     - none
     - none

with ``log_r = ceil(n/2)`` and ``log_c = floor(n/2)``. A transform pass
without a scaling point runs the scaling stage at its input with
``BASE_NONE``, whose factor is one, so both copies still compare every
element. Pass B sets its exponent shift in every direction, because the
row index fills the low bits of a concatenated exponent also under
``BASE_NONE``.

The stream muxes of the top follow ``pass_cfg.transpose`` and
``pass_cfg.scale_output``:

- the transposer takes the fetch's output in transpose passes
- the scaling stage takes the fetch's output when it scales the input, and
  the core's output when it scales the output
- the core takes the scaling stage's output or the fetch's output, or the
  setup's drive while setup owns the core
- the store takes the transposer's, the scaling stage's or the core's
  output
- the checksum unit taps the core's input and output, and sees neither
  while setup owns the core

Every source of these muxes is a unit's output register and every sink
registers its input. The table read responses of the core, the scaling
stage and the checksums are ORed, because a unit drives them only for its
own tables.

Fetch
-----

gv_ntt_fetch_req walks the pass in read order with one set of counters for
both kinds of pass. A transform pass is read as a transpose with one-row
tiles of 16 beats, so a row of tiles is a band of 16-beat bursts and the
last band of a polynomial steps into the first band of the next one. Bursts
alternate between read IDs 1 and 2, and a burst is requested only when its
landing slot is free, because gv_axi_rd always takes R beats. A stop or a
flush withdraws a request that is still waiting for the read master. The
outstanding count per ID runs on through a flush, so the fetch reports idle
only after the last burst of an abandoned pass is back.

The landing buffer (gv_ntt_fetch_land) holds ``LANDING_BURSTS = 24`` slots
of one burst each in one gv_ecc_ram of 384 words. Slots are allocated in
turn, and each read ID lands into its own run of slots (even slots for ID 1,
odd slots for ID 2), because beats of one ID come back in order. A small
table of flops keeps per slot its busy flag, beat count, landed count,
first index and first bad beat. A beat's range check (gv_ntt_fetch_range,
four 64-bit compares against ``p`` and a combine) and its SLVERR or DECERR
flag are recorded two cycles after its write, which is also the earliest
read the RAM allows. Only ``FIELD_BITS`` bits of a beat are stored, since a
beat with any higher bit set is already bad.

The drain reads the slots in allocation order, which is read order, into
an element queue of six entries. The bad element itself is not read. It
goes down the read pipeline as a marker, the drain stops behind it, and the
fetch refuses it at the head of the queue and holds ``bad`` with the reason
and the source index. Every element before it has then been checked and
admitted, which makes the first-bad index the first bad one in read order
whatever the memory's reordering. A simulation assertion recomputes every
drained element's source index from its position in the pass.

In the drain before a retry the fetch goes on examining the landed elements
and admits none of them, so a bad element ends the job without a retry.
Elements whose reads were never issued are left to the retry.

An R beat becomes an admitted slot on the fetch's output seven cycles after
it reaches the fetch, when the store has room.

Transposer
----------

gv_ntt_xpose writes slot ``s`` of a tile into one tile buffer at row-major
address ``s`` and reads the other buffer, which holds the tile before, at
the address of the ``s``-th element in column order. Both buffers are one
gv_ecc_ram of 512 words. A flag per buffer says whether its tile is made of
elements or of empty slots, so the empty slots after the last tile push it
out. Tiles are ``min(16, X)`` by ``min(16, Y)`` for a source of ``X`` rows of
``Y`` elements, down to 16 x 8 and 8 x 16 at ``SUB_LOG_MAX = 6``.

The element sums in and out are kept in 32-bit chunks with the carry of
each chunk registered into the next, modulo ``2^FIELD_BITS``. Once every
element has left and no carry is pending, the chunks are compared in one
cycle and the verdict is taken in the next. ``done`` follows the compare.

Scaling stage
-------------

The stage is built twice (gv_ntt_scale_copy) around one set of factor
tables. Each copy keeps its own row position ``k`` and row ``r``, forms the
exponent (``(k << shift) | r`` or ``r * k``, shifted by ``w_shift`` and
negated for ``BASE_W``), splits it into three 8-bit digits and runs three
products. ``f = T0 * T1`` and ``g = x * T2`` run side by side, and then
``y = f * g``. Empty slots leave ``k`` and ``r`` alone.

The nine tables (three digits of W, H and HINV, 256 entries each) are
separate gv_ecc_ram banks. The datapath reads the three banks of the pass's
base with the digits of copy 0, and both copies take the same decoded
words. The digits and the read enables of the two copies are compared in
the cycle of the read, and their outputs slot by slot (valid, empty and the
data in 64-bit chunks over two cycles). Any difference raises
``err.scale``. The element waits for its table words in a SEC-DED ring of
four words that both copies read.

The build port lets setup use the factor products of both copies while no
element holds them. Both copies compute ``a * b`` on the same operands and
return both results with the tag, ``L + 2`` cycles later.

Core
----

gv_ntt_core chains ``SUB_LOG_MAX`` radix-2 DIF stages from span
``2^(SUB_LOG_MAX-1)`` down to span 1, then the reorder. A stage at or above
``log_m`` passes its slots through with zero operands on its adders, so
every size has the same cycle latency and rows stream back to back.

A stage stores the first half of each block. In the second half it forms
``a + b``, which leaves at once, and ``a - b``, which is stored and leaves
during the first half of the next block. The product by the stage twiddle
follows the butterfly, on the difference only. Stage 0 has no table and no
product, because its only factor is one. The inverse reads the same
tables. At index ``i > 0`` it forms ``b - a`` and takes entry ``2^d - i``,
and at ``i = 0`` it keeps ``a - b`` unswapped.

The delay storage has two forms:

- Stages with a span of 8 or more keep the first operand and then the
  difference in one buffer of ``2^d`` words per stage, read at the stage
  input and written six cycles later. The next read of an entry comes a
  span later, which is why the span must be at least 8.
- Stages of span 1, 2 and 4 keep the first operands and the differences in
  two buffers, and read each difference one cycle after its last possible
  write. They take six cycles more.

A simulation shadow of every buffer checks that each read finds the word
written a span of slots earlier.

The reorder (gv_ntt_core_reorder) is one gv_ecc_ram of ``M_MAX`` words,
read before write in place, with rows alternating between natural and
bit-reversed addresses. The stages hand over row ``r`` from slot
``r * M + M - 1``, so the first ``M - 1`` slots are fill.

Every slot leaves the core a fixed number of cycles after it came in, and
an element at position ``k`` of input row ``r`` leaves in the output slot of
input slot ``r * M + k + 2M - 1``. An assertion holds the core to this.

Checksums
---------

gv_ntt_check runs in transform passes only. The input side multiplies each
element by the weight of its index in the row, with the weights of the
pass's size and direction in region 0 (``M_MAX`` words) or region 1
(``M_MAX / 2`` words). The output side evaluates
``sum_k sigma^(M-1-k) * y_k`` by Horner's rule in 32 interleaved lanes,
kept in a 32-word gv_ecc_ram so that the product latency is covered.
Element ``g`` is added to lane ``g mod 32``, and the sum is multiplied by
``sigma^32``, or by a restart factor across a row end. At the end of the
pass each lane is weighted and subtracted. The input products are added
and the weighted lanes subtracted in a ring of two partial sums through one
adder, so a correct pass leaves zero, and ``done`` carries the verdict once
both sides have taken ``count`` elements.

Store
-----

gv_ntt_store writes every element into the next entry of a 1,024-word
gv_ecc_ram and frees the entry when its W beat is sent. gv_ntt_store_plan
walks the bursts of the pass in write order, linear for a transform pass
and one burst per tile column for a transpose. A burst is issued only when
all its beats are in the buffer, up to four accepted bursts wait for their
W beats, and the beats are read ahead into a skid queue so that a burst's
beats leave back to back. W follows its AW. A flush drops exactly the
entries that no issued burst has claimed, so every issued burst still
completes. ``written`` rises when every element is in, the buffer is empty
and every response is back, and ``werr`` holds an SLVERR or DECERR
response.

Setup
-----

gv_ntt_setup keeps a valid bit and a key for every table. It takes the
shift check of a coset job first and then builds, in this order, whichever
of these is invalid or has a new key:

- the stage twiddles and the W tables
- the H tables, keyed by ``h``
- the HINV tables, keyed by ``(shift_inv, n)``, of which only digit 0 is
  rebuilt when ``n`` alone changed
- the weights of regions 0 and 1, keyed by size and direction

A table is marked invalid when its build starts and valid when its last
entry is written. After reset the twiddles and W tables are built without a
job, and the others are built when a prepare finds their key changed. A
rebuild before a retry invalidates every table the prepared job uses.

gv_ntt_setup_build makes a table of powers by doubling. Block ``b`` of a
table multiplies the entries already written, read back through the table
bus, by ``G_b = base^(2^b)``. Its table bus side (entry addresses, write
back, read back and the stage copy) is gv_ntt_setup_access. For W and the
twiddles ``G_b`` is a root of unity from ``gv_ntt_field_pkg``, and for H,
HINV and the weights it comes from a squaring chain through the same
products. The twiddle build makes the top stage and copies every even-step
entry down to the stages below. A read-back waits four cycles after the
write of the same word.

Every product goes through the scaling stage's build port. An entry is
written only when both copies agree, and the shift check passes only when
both return the plain one. The weights do not need the second copy,
because a wrong weight fails the checksum. For the weights, setup makes
``s_j = sigma^(M-1-j)``, writes it into the weights region, and streams it
through the core, which setup then owns, in the job's direction. The core's
outputs overwrite the region.

A build attempt fails when the copies disagree, a read-back word is
uncorrectable, no product returns for 255 cycles, or the core gives no
output for ``16 * M_MAX`` cycles, goes idle while it holds slots or reports
an uncorrectable word. The core's ECC error goes to setup while setup owns
the core. A failed attempt drops what it has in flight (an epoch number in
the product tag marks stale results) and restarts at its own table. A
weights attempt that failed on a core word ends its command instead, and
setup marks the stage twiddles invalid, so they are rebuilt before the
weights are tried again. A second failure of the same table sets
``fault``.

Setup builds nothing while ``fault`` or its ``hold`` input is set.
``hold`` is ``STATUS.PFAULT`` or the job controller's ``fault_hold``, which
is high from the cycle in which a job ends with ``PERM_FAULT`` until the
flag is set by its record. A build that is running when ``hold`` rises is
cancelled like an abort. The falling edge of
``hold`` (the host's clear) clears ``fault`` and drops the job, so setup
then rebuilds only the invalid stage twiddles and ``w`` tables, each as a
new command with its own pair of attempts. The job controller fetches no
descriptor while ``fault`` is set, so a job never starts between the clear
and the end of that rebuild.

The scrubber (gv_ntt_setup_scrub) reads one word of a valid table every
``SCRUB_INTERVAL`` cycles while setup has nothing to build and no pass is
armed or running. It visits the twiddle stages, the nine factor banks and
the weight regions in turn, writes a corrected word back and marks its
table invalid on an uncorrectable word, which starts the rebuild. Its read
waits two cycles with ``ready`` low first, so that a pass start that saw
``ready`` late still stops it, and a written word settles before a pass
may read it.

Host and job controller
-----------------------

gv_ntt_job runs one job at a time. It latches the ring bases and size in
idle and leaves idle only with ``CTRL.ENABLE`` set, the ring not halted,
the reset-time tables built and a descriptor pending. It then fetches the
descriptor as one burst of four beats, runs the checks of gv_ntt_desc
(about 20 cycles, with the overlap compares in two halves of 32 bits and
the shift range in eight chunks of 32 bits), waits for the shift check of
a coset job and for setup, and runs the passes. A pass is
armed, started once every unit is idle and setup is ready, run until
``done``, ``written`` and the transposer's or checksum's ``done`` are all
in, and flushed. A failure stops the pass, waits until every read is back,
every landed element has been checked and the write channel is quiet,
flushes, asks setup for a rebuild and
arms the pass again. An armed pass whose tables turn invalid before it
starts (a scrub read granted just before the arm found a word it could
not correct) goes back to wait for setup, because setup rebuilds only
outside a pass. The record is written last, and the head advances on its
response.

Within a running pass the controller takes events in this order:

#. a write error
#. bad input
#. a unit error
#. the end of the pass
#. a time-out of a retry
#. an abort
#. a time-out of a first attempt

The stall count for PASS_TIMEOUT (gv_ntt_job_timer) runs while a pass
runs, drains or flushes, and restarts with every change of state. The same
count runs in the descriptor fetch (request and beats) and the record write
(request and response), where the progress is the host's OR of the AR, R,
AW, W and B handshakes of ID 0 that belong to those transfers (a separate
input, unregistered, so late array beats do not count and the flag is set
within three cycles of the count reaching PASS_TIMEOUT). A time-out there
raises ``rtimeout`` once per transfer, which sets ``STATUS.RTIMEOUT`` and
halts the ring, and the controller stays in its state until the transfer
ends. The timer keeps the late flag of each transfer. A fetch that timed
out returns to idle on its last beat without a record, so the same slot is
fetched again after the clear.

A table fault that setup reports while the controller is idle, fetches or
checks a descriptor or writes a record is a fault outside a job. The
controller pulses ``pfault`` at once and marks the fault told, so the
record of a later job does not report it again. A fetch or check under way
is finished and then dropped like a fetch that timed out. From the request
of the job's tables to the start of its record, the fault ends the job
with ``PERM_FAULT`` and reason TABLE instead.

The store owns AW and W from the arming of a pass until it has no burst
left in the middle, and the record writer owns them otherwise. The owner
changes only between bursts, and the record writer is idle whenever the
store takes over. The host counts the store's bursts between AW and B,
and the barrier before a pass start is that count at zero with the channel
quiet. B is routed by ID, and BREADY and RREADY stay high.

Latencies
---------

``L`` is the product latency and ``S`` is SUB_LOG_MAX.

.. list-table::
   :header-rows: 1

   * - path
     - cycles
     - default build (``L = 24``, ``S = 12``)
   * - fetch, R beat to admitted slot
     - 7
     - 7
   * - scaling stage, slot in to slot out
     - ``10 + 2L``
     - 58
   * - scaling build port
     - ``L + 2``
     - 26
   * - core, slot in to slot out
     - ``44 + 2L + (S - 3)(7 + L)``
     - 371
   * - core, element in to element out
     - the above plus ``2M - 1`` slots
     - 371 cycles and 8,191 slots at ``M = 4096``
   * - transposer
     - one tile of slots plus 5
     - 256 slots and 5 cycles
   * - table read on the table bus
     - 5
     - 5
   * - descriptor checks, start to result
     - 20
     - 20

Memories
--------

Every array is a gv_ecc_ram of one element per entry, stored as 72-bit
code words, four at 255 bits (288 bits) and one at 64 bits. The table
counts entries at the default build.

.. list-table::
   :header-rows: 1

   * - unit
     - memory
     - entries
   * - gv_ntt_core
     - delay storage, shared buffers of spans 8 to 2,048 and split buffers
       of spans 1, 2 and 4
     - 4,088 and 14
   * - gv_ntt_core
     - reorder
     - 4,096
   * - gv_ntt_core
     - stage twiddles, stages 1 to 11
     - 4,094
   * - gv_ntt_scale
     - factor tables, nine banks
     - 2,304
   * - gv_ntt_scale
     - data delay ring
     - 4
   * - gv_ntt_check
     - weights, two regions
     - 6,144
   * - gv_ntt_check
     - Horner lanes
     - 32
   * - gv_ntt_xpose
     - two tiles
     - 512
   * - gv_ntt_fetch
     - landing buffer
     - 384
   * - gv_ntt_store
     - write buffer
     - 1,024

That is 22,696 entries of 288 bits or about 6.5 Mbit. Each RAM takes at most
one read and one write per cycle. The default build has 19 multipliers, of
which 11 are in the core, 6 in the two scaling copies and 2 in the
checksums. Setup has none of its own.

Checks and recovery
-------------------

.. list-table::
   :header-rows: 1

   * - check
     - covers
     - on failure
   * - range and bus flags on every beat, first pass
     - bad input
     - stop, ``BAD_INPUT`` with the first bad index
   * - range and bus flags, later passes
     - dst and scratch in memory
     - stop, ``BUFFER_ERROR`` with the pass and index
   * - SEC-DED on every RAM word
     - one bit corrected and counted, two bits detected
     - ``err.ecc``, pass failed
   * - weighted checksum
     - core, stage twiddles, weights, checksum datapath
     - ``err.checksum``, pass failed
   * - two scaling copies
     - exponents, digits, factor and data products
     - ``err.scale``, pass failed
   * - element sums
     - tiles and the transposer datapath
     - ``err.sum``, pass failed
   * - factor entries made by both copies
     - products of the table builds
     - build attempt failed, table restarted
   * - SEC-DED from the store's input to the W channel
     - write buffer
     - ``err.ecc``, pass failed
   * - PASS_TIMEOUT
     - hangs in a pass, its drain or its flush
     - pass failed, or permanent fault in a drain or flush
   * - PASS_TIMEOUT
     - no answer to the descriptor fetch or the record write
     - ``STATUS.RTIMEOUT``, ring halted, the transfer still waited for

The checksum input is taken after input scaling and the output before
output scaling, so the scaling copies cover what the checksum does not. A
failed pass is flushed, every table of the job is rebuilt, and the pass is
run again from its input array. A second failure of the same pass, a time-out
in a drain or flush, and two failed attempts of one table build are
permanent faults. A time-out in a drain or flush leaves the units as they
are, and the next job runs a drain and flush of its own before its first
pass.

What the design does not protect
--------------------------------

These faults can end in a wrong result reported as good:

- Flops outside the RAMs and the compared products. The fetch's element
  queue and output register, the scaling stage's registers after its
  compare and the store's input register carry an element where no code,
  sum or second copy covers it. An upset in the fetch's flops is taken in
  by the checksum or the element sums as the pass's input, so every later
  check agrees with it.
- The scaling stage's shared read path. Both copies take the word that
  copy 0's digits address, through one address mux and one SEC-DED decoder
  per bank. A fault after the digit compare gives both copies the same
  wrong factor.
- The fetch's per-slot records and the address counters of the fetch and
  the store. A wrong index, beat count or burst address reads or writes
  the wrong element, and the checksum and element sums are formed over the
  data as it arrives.
- The job controller's pass configuration and the registers.

Memory outside the block is outside the fault model.
