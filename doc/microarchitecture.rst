Microarchitecture
=================

This document describes how the seven units of Lomma-HJP work together inside
``lhj_top``. What is seen at the ports is specified in the interface
specification. Widths, structs and enums named here are declared in
``lhj_pkg``.

Clock, reset and RAMs
---------------------

The block has one clock. ``lhj_rst_sync`` synchronizes the release of
``rst_ni``, and every unit receives the synchronized reset. Every control
register is reset. RAM contents are not, so every RAM has valid, pending or
non-empty bits in flops beside it.

RAMs are used only through ``lhj_ram_1p`` and ``lhj_ram_1r1w``. Read data
appears two cycles after the read request (one cycle in the array and one in
the output register). A read in the same cycle as a write to the same row of a
1R1W RAM returns the old contents, so a unit that needs the new value forwards
it.

Job sequencer
-------------

``lhj_ctrl`` holds the job configuration (``job_cfg_t``) in registers for the
whole job and drives ``phase_o`` and a one-cycle ``phase_start_o`` in the first
cycle of every phase. A unit starts the work of a phase on ``phase_start`` and
reports its end with a one-cycle done pulse.

.. list-table::
   :header-rows: 1

   * - Phase
     - Started work
     - Ends when
   * - ``PHASE_FETCH``
     - ctrl reads the descriptor from the ring and adds the range ends in two steps
     - the descriptor is in the job registers and every range end is known
   * - ``PHASE_VALIDATE``
     - ctrl checks every field
     - one cycle later, to ``PHASE_CLEAR``, for a bad field to ``PHASE_POST``, or after an abort of the fetch to ``PHASE_ABORT``
   * - ``PHASE_CLEAR``
     - hist clears its counters, fill its fill state and flag bits
     - both ``clear_done`` pulses have been seen
   * - ``PHASE_HIST``
     - rd reads the input, hist counts tuples
     - hist pulses ``count_done`` after the beat with ``last`` is counted
   * - ``PHASE_PREFIX``
     - hist turns counts into start offsets and sends first slots to fill
     - hist pulses ``prefix_done`` after the last slot handshake
   * - ``PHASE_SCATTER``
     - rd reads the input again, fill writes lines
     - fill pulses ``scatter_done`` after the beat with ``last`` is written and every bank queue is empty
   * - ``PHASE_DRAIN``
     - fill emits held heads and partial lines in partition order
     - fill pulses ``drain_done`` after its last line handshake with flush
   * - ``PHASE_SETTLE``
     - none
     - flush reports ``lines_empty``, so every line has its address
   * - ``PHASE_META``
     - meta writes counts and end offsets
     - meta pulses ``done`` after its last write has its response
   * - ``PHASE_POST``
     - ctrl writes the completion record
     - one cycle later, to ``PHASE_IDLE``
   * - ``PHASE_ABORT``
     - every unit stops and empties itself
     - every unit reports idle

A job of zero tuples skips ``PHASE_HIST`` and ``PHASE_SCATTER``, because no beat
with ``last`` would arrive. Every other phase runs as usual.

Errors
------

``lhj_rd`` pulses ``error_o`` in the cycle it accepts an R beat whose response is
not OKAY, and ``lhj_flush`` does the same for a B response. The top level ORs
both pulses with ``abort_o`` of ctrl into ``abort_i`` of every unit, so a unit
sees the abort in the cycle of the handshake. From then on:

- rd asserts no new ARVALID, keeps an ARVALID that is already asserted until its
  handshake, accepts every outstanding R beat and drops the data;
- flush asserts no new AWVALID, keeps a presented AW until its handshake, sends
  the W beats of every accepted AW, accepts every outstanding B response and
  drops lines and metadata writes;
- hash, hist, fill and meta drop their inputs, empty their queues and pipelines
  and clear their valid, pending, held and non-empty bits.

ctrl withholds ``phase_start_o`` in a cycle in which it raises ``abort_o``, so no
unit starts a phase that an abort meets in its first cycle. An ``ABORT`` can
arrive in the first cycle of any phase, and rd would otherwise issue the first
read of a pass after the abort. An error response in the first cycle of a phase
reaches the units beside the start, and rd and fill check ``abort_i`` on their
own starts for that case.

rd drops the beats held in its reorder buffer at the abort and frees a slot in
the cycle its last beat is accepted. Draining the buffer through the rotator
would take one cycle per beat, up to 240 cycles after the last R beat when the
oldest burst returns last, and the completion bound would not hold.

Each unit raises ``idle_o`` when it has nothing in flight. ctrl leaves
``PHASE_ABORT`` when every unit has been idle for two cycles in a row and posts
the completion with the error code, or with ``ABORTED`` for an abort from
``CONTROL``. A later error response of the same job does not change the code.

Streams
-------

Every stream between units is valid/ready. The payload is stable while valid is
asserted without ready.

Tuple beats (``beat_t``, rd to hash). Beat k of a pass holds input bytes 32k to
32k+31 of the job, in four 8-byte lanes. ``lane_valid`` is all ones except on the
last beat, where it marks the lanes that hold tuple bytes. ``tuple_start`` marks
the lanes where a tuple begins: every lane for 8-byte tuples, lanes 0 and 2 for
16-byte tuples, lane 0 for 32-byte tuples and lane 0 of even beats for 64-byte
tuples. ``last`` marks the final beat of the pass.

Partitioned beats (``part_beat_t``, hash to hist or fill). The beat four cycles
later with a partition per lane. A lane that does not start a tuple carries the
partition of the tuple it belongs to. The top level sends the stream to hist in
``PHASE_HIST`` and to fill otherwise. In the paged build it reaches fill through a
two-entry queue in hist.

First slots (``slot_init_t``, hist to fill). One per partition, in partition
order, in ``PHASE_PREFIX``. The slot is ``(start * tuple_size / 8) % 8`` where
``start`` is the partition's start offset in tuples. ``hold`` is set when the
prefix starts the partition's cursor at its first full line, which it does when
the slot is nonzero, the partition owns two or more buffers and its count
reaches the end of the head line.

Lines (``line_t``, fill to flush). A line of one partition with slots
``first_slot`` to ``last_slot`` valid. The full lines of one partition arrive in
output order. Held heads and partial lines arrive only in ``PHASE_DRAIN``, after
every full line of the job.

Held heads. A partition whose start offset is not on a 64-byte line begins
with a head line, which starts at a nonzero slot. The prefix sets ``hold`` in
the partition's first slot when the partition owns two or more buffers
(``bits < PARTITION_BITS_MAX``) and its count reaches the end of the head line
(slot 7, which may leave the partition with no partial line). Fill keeps the
bit in a flop per partition, cleared with the job's clear and by an abort. When
a head line completes with the bit set, fill keeps it in its buffer instead of
sending it, and the partition's ring goes on with its other buffers. In
``PHASE_DRAIN`` fill emits, for every partition in index order, its held head
line with ``head`` set and then its partial current line, if it has one. Every
other line has ``head`` clear, including a first line that never completes,
which is emitted in the drain as the partition's partial line. A head line that
completes with the bit clear is sent when it completes, as every head line is
with one buffer per partition. When both passes read the same tuples, the bit
is set for exactly the head lines that complete. The paged build sends no first
slots, so it holds no head.

Line addresses (``addr_req_t``, ``addr_rsp`` and ``addr_rsp_keep``, flush and
hist). For each line, in line order, flush sends the partition and the number
of tuples in the line, and hist answers in request order with the line's byte
address, ``out_addr + cursor * tuple_size`` rounded down to 64 bytes, and a keep
mask of the 8-byte slots of that line that flush may write. Beside the cursor,
hist holds the limit of each partition, the end of the partition's range in the
count pass. A line takes ``min(tuples, limit - cursor)`` tuples, which are added
to the cursor, and its keep mask covers the slots of the taken tuples from the
slot of the cursor. When both passes read the same tuples, no line reaches past
the limit and the mask is exactly the line's valid slots. When they do not, because the
output range overlaps the input, the cursor stops at the end of the range and
the lines beyond it get an empty mask, so no partition writes outside its own
range.

The prefix starts the cursor of a partition whose head will be held at its
first full line, which is the start offset plus the tuples of the head line. A
held head line does not use its own cursor. Its address is
``out_addr + start[p] * tuple_size`` rounded down to 64 bytes, where
``start[p]`` is the limit of partition p - 1, and its keep mask
runs from the slot of ``start[p]`` to slot 7.

End offsets (meta and hist). Meta asks for partitions in order and hist answers
in request order with the cursor, which is the end offset in tuples once every
line has its address. Because the cursor stays within its partition's range,
the end offsets never fall from one partition to the next.

Metadata writes (``meta_wr_t``, meta to flush). A 64-byte aligned line with a
byte strobe. Flush writes it like a data line.

Units
-----

``lhj_rd`` issues 16-beat INCR bursts of 32-byte beats. The first burst starts at
the input address rounded down to 32 bytes and runs to the next 512-byte
boundary. The first and last bursts are clipped to the beats that hold input
bytes. Up to 16 bursts are outstanding, each owning one 16-beat slot of the
reorder buffer and the ARID of that slot. An AR is issued only when its slot is
free, so RREADY is high outside reset. Beats leave the reorder buffer in address
order through a byte rotator that removes the start offset, and the slot is freed
when its last beat leaves. The valid bit of the row that the drain reads next is
looked up a cycle ahead and held in a register, so a read is issued from
registered state alone. The beat leaves rd from an output register. An AR is
presented at most every other cycle, which is ample for 16-beat bursts.

rd is built from two modules. ``lhj_rd_walk`` takes the pass (or, in the
engine, each segment of its segment port), sizes the bursts, holds the AR
register with the side bursts that the engine uses for page headers, and queues
the shape of each walked segment for the drain. ``lhj_rd`` holds the slot state,
the reorder buffer, the drain, the rotator and the output. The slot state and
the reorder buffer are sized by the parameter ``BODY_SLOTS``, which is 16 in the
partitioner, so the buffer has 256 rows of 32 bytes.

``lhj_hash`` computes ``(f(key) >> shift) & (2^bits - 1)`` in four stages for
both modes. The key is the first 4 or 8 bytes of the tuple. In radix mode
``f(key)`` is the key, zero-extended. In hash mode it is the low 64 bits of
``key * hash_const``. Radix mode multiplies by one, so both modes share the
pipeline: the 16 x 16 digit products in stage 1, the reduction to two rows and
the low 32-bit add in stage 2, the high 32-bit add in stage 3, and the shift,
mask and lane inheritance in stage 4. The per-job multiplier, key width, shift
and mask are held in registers that follow the job configuration one cycle
late, which is safe because a pass starts several cycles after the
configuration is loaded.

``lhj_hist`` keeps 2^PARTITION_BITS_MAX entries in eight 1R1W banks, with
partition p in row ``p / 8`` of the same bank as its fill buffers (see the fill
paragraph below). An entry (``cursor_entry_t``) holds two 32-bit fields, the
cursor and the limit. The unit counts tuple starts in the cursor field in
``PHASE_HIST``, builds the exclusive prefix sum in place in ``PHASE_PREFIX``,
one partition per cycle, writing the start cursor and the partition's end as
its limit, and serves line addresses and end offsets from the same table
afterwards. At 4,096 partitions a bank is 512 rows of 64 bits in four
``fakeregfile_128x64``, 32 macros in all. The counters, the prefix and the
cursors are built only in the contiguous build.

A bank reads an entry two cycles after the request, registers it, and writes
the update in the third cycle, so it forwards the updates of the three cycles
before. No update changes a limit, so only the cursor is forwarded. Each source
of the next cursor is stepped a cycle ahead from registers: the entry read, the
cursors written two and three cycles back, and, for a request right behind a
write to the same row, every possible base of that write advanced by the sum of
both amounts, because two updates in a row are one update by their sum. A step
keeps the sum and a flag that the amount passes the limit. The forwarding
selects then choose among these registers, and the clip to the limit follows
them, so no select with a 32-bit fan-out sits in front of an add or a compare.
An unbounded update in the count pass takes the same path with the flag clear.

The bank also returns the updated cursor. The cursor stage registers both three
cycles after the request. In the next cycle it takes the limit for a held head
or the cursor for a line, builds the keep mask from the cursor's advance, which
is the line's take, and scales the offset to lines and adds the low half of the
output address. It adds the high half in the cycle after. A response therefore
leaves the eight-entry response queue six cycles after its request, and at most
eight requests are outstanding, which keeps one request per cycle.

In the paged build ``lhj_hist`` holds the free-page ring and the page state of
every partition instead, and its part of ``PHASE_CLEAR`` takes one cycle. The
tuple counts of the directory are derived from the page state, as its section
below describes. The partitioned beats
of the scatter pass reach fill through a two-entry queue in ``lhj_hist``. Every
unit of both builds works on the job's partition numbers. Page headers and the
directory are written by ``lhj_meta_page``, which takes the place of
``lhj_meta``.

The page state is split by how often a field changes, so that the fields written
once a page sit in a one-port array:

.. list-table:: Page state arrays, one row per partition
   :header-rows: 1

   * - Array
     - Fields and widths
     - Written
     - Macros at 4,096 partitions
   * - lines, 1R1W
     - current page (36), next line of the page (11), tuples in the page (13)
     - every line
     - 32 ``fakeregfile_128x64``
   * - chains, one port
     - first page (36), pages in the chain (28)
     - once a page
     - 16 ``fakeram_256x64``

A line address request reads its lines row and is served from a window of four
requests, which forwards an update to a younger request of the same partition.
Every page take goes into a four-entry queue in front of the chains array. A first
page is written at once. A later page reads the count, and the count plus one is
written back two cycles later, ahead of the next take, so the array takes a later
page every second cycle, the rate at which meta writes headers. A partition takes
its pages at least a page of lines apart, so a count read never meets a count of
its own partition in flight. A line that needs a page waits while the queue is
full.

The directory's tuple count is not stored. Every page of a chain except the last
is full, so meta receives
``(pages - 1) * (page_lines - 1) * (64 / tuple_size) + page_tuples``, where
``page_lines`` is the page size in 64-byte lines. The product of the first two
factors is formed as a shift and a subtract from the registered read data, and
the rest as a shift and an add in the next cycle. A directory read waits until the take queue is empty and no count is in
flight, and then reads both arrays. Neither array is cleared between jobs. A
flip-flop per partition, cleared in the clear cycle, marks the partitions that
have taken a page in this job, and a row without it is stale.

``lhj_fill`` keeps 2^PARTITION_BITS_MAX line buffers of 64 bytes in eight banks
of ``2^PARTITION_BITS_MAX / 8`` rows. Partition p lives in bank
``p[2:0] ^ p[5:3] ^ p[8:6] ^ p[11:9]`` and owns the
``rows >> max(0, bits - 3)`` consecutive rows that start at row
``(p / 8) * (rows >> max(0, bits - 3))``, which it uses as a ring. Each bank
and row still name exactly one partition, and the eight partitions that share
their upper bits fill the eight banks. Each bank
is eight 64-bit one-port columns with a row address each. Lanes go into the queue
of their bank. A bank reads the fill state of its head entry, writes the slots,
writes the state back and, when a line completes, marks the buffer pending and
queues a line-ready event. A buffer stays pending until its data has been read
out for flush. An entry never writes a pending buffer. The eight line queues are
read round-robin, and a line read wins the bank over a fill write.

The bank is folded once where a partition enters a unit and travels beside it
from there: in the first dispatch stage, in the held beat of the counter intake,
in the cursor lookup, beside the drain walk's state reads and with each event in
the read-out. A held head looks up partition p - 1, and its bank is the bank of p
with the fold of the bits that the decrement flips, so the borrow chain does not
reach the counter bank enables. The
held and non-empty bits of the banks are put in partition order for the drain
walk by a fixed permutation, because the fold of a row is a constant for each
bit.

``lhj_flush`` copies each line into a staging buffer of eight lines, gets its
address from hist, and issues an AW only when its data is staged. With each
line address hist returns ``addr_rsp_keep``, the 8-byte slots of the line that
may be written, which are all of the line's slots when both passes read the
same tuples. Flush cuts the staged strobes to these slots as it stores the
address, and takes the burst's halves and whether the line is full from the
cut strobes. A line left with no slot is retired in order with no AW, no W
beat and no write ID. It never merges, and a piece in front of it does not wait
for it. Metadata writes are not cut. In
``PHASE_DRAIN`` and ``PHASE_SETTLE`` it merges consecutive pieces that have the
same line address (the tail of one partition and the held head of the next, or
every piece of a small partition) into one write, which is a full line when the
pieces cover it. Pieces of one line can also follow each other in the scatter
pass when the output range overlaps the input, and they then go as separate
writes with disjoint strobes. Full lines go
out as 2-beat bursts. A partial line is a 1-beat burst when its bytes lie in one
32-byte half and a 2-beat burst otherwise, with strobes for its valid slots. Up
to 64 writes are in flight, each with its own AWID, and a slot is freed in the
cycle its B response is accepted.

``lhj_meta`` reads the end offsets in partition order and writes the counts
array and then the end offsets array, 16 entries per 64-byte line, with strobes
for the entries of a line that an array does not fill. The distance between
the arrays in lines, which it decodes from the partition bits, is held in a
register that follows the job configuration one cycle late, so that the address
add at the start of the walk begins at registers. This is safe because the
metadata phase starts long after the configuration is loaded. Each response is
registered before its count is subtracted, and a complete pair of a counts line
and an end offsets line moves in one cycle into send registers, from which
flush takes the counts line and then the end offsets line. The next pair is
assembled meanwhile, so the walk takes an end offset in every cycle that hist
offers one. Only the last response of a pair waits, while the send registers
still hold the pair before it. It pulses ``done_o`` when its writes are accepted
and flush reports that no write is outstanding.

``lhj_meta_page`` queues each page that hist closes in a FIFO of 16 entries and
writes its header through flush. Because flush takes lines ahead of page
writes, ``hold_lines_o`` keeps the lines of fill out of flush from the cycle
after a header waits until the queue and the write register are empty. A line
that flush was offered and did not take keeps its place, so the hold starts
only once that line has entered. Hist closes at most one page for each line that
flush has taken, flush stages at most eight entries, and the hold keeps further
lines out while a header waits. The queue therefore never holds more than 8
entries, and hist never waits on it. The ``meta_page_close_bound`` proof
shows the bound, and a full staging ring of lines waiting for pages, with the
write channel stalled, reaches it.

``lhj_ctrl`` runs the AXI4-Lite subordinate, the descriptor staging registers,
the 64-entry descriptor ring, the 64-entry completion queue and the sequencer.
Its register block ``lhj_ctrl_regs`` holds the identity, status, completion
head and paged registers. The AXI4-Lite port, the staging words, ``CONTROL``,
``EVENTS``, ``IRQ_ENABLE``, the interrupt and the ``SUBMIT`` and ``CPL_POP``
commands sit in ``lhj_regs_core`` in ``rtl/common``, which the engine's register
block uses as well. The core reads the block's registers through a read port of
the block, and hands the write of the port to the block, which the paged
registers decode.
The sequencer leaves ``PHASE_IDLE`` only while ``CONTROL.ENABLE`` is set, the
ring holds a descriptor and the completion queue has room. ``ENABLE`` is read
from its register, so a write that clears it in the cycle of a take lets that
take go ahead.

A write of ``CONTROL.ABORT`` is decoded in the cycle of its last AW or W
handshake, a cycle ahead of the other register writes, and registered as a
one-cycle request. The request counts only when a job was running in the
handshake cycle and was not posting, which the sequencer knows from a flop that
follows the phase. That flop (``abortable_q``) differs from ``busy_q`` only in
the first cycle of ``PHASE_FETCH``, the cycle after a take, in which ``busy_q``
is already set but an ``ABORT`` with its handshake in the take cycle must have
no effect. The ``ctrl_seq`` proofs prove this relation as
``CtrlAbortableBusy_A``. Both come from flops, so the path into ``abort_o`` is a few
gates long and no path leads from the AXI4-Lite ports into the phase logic. The
units see the abort in the cycle after the handshake. What the request does
depends on the phase it meets:

.. list-table::
   :header-rows: 1

   * - Phase
     - Action
   * - ``PHASE_FETCH``
     - held until validation decides
   * - ``PHASE_VALIDATE``
     - a bad field posts its code, and a good one sends the job to ``PHASE_ABORT`` with ``ABORTED``
   * - ``PHASE_CLEAR`` to ``PHASE_META``
     - ``abort_o`` is raised at once and the job goes to ``PHASE_ABORT`` with ``ABORTED``, also when an error response is accepted in the same cycle, because that response came after the write
   * - ``PHASE_META`` with the done pulse of meta
     - none, and the job posts ``OK`` in the next cycle
   * - ``PHASE_ABORT``
     - none, so an earlier error keeps its code
   * - ``PHASE_POST``
     - none

A ``CPL_POP`` acts two cycles after its handshake, so an ``ABORT`` and a
``CPL_POP`` with their handshakes at the same offset from a post meet that post
only if the abort spares a job whose metadata ends as the request arrives. An abort that meets
the clear or the prefix walk stops it, and the next job clears again from its
first row.

Paged directory walk
--------------------

In ``PHASE_META`` of the paged build, ``lhj_meta_page`` reads the chain of every
partition from hist in partition order and places its entry in the directory
line. For a chain with a page it first writes the header of the last page. The
write register takes the directory line when one is complete, otherwise the
next closed-page header, otherwise the last-page header of the chain in hand.

The sequencer enters ``PHASE_META`` once fill has sent its last line and flush
has issued the AW of every staged entry. Closed-page headers can still wait in
the queue and the write register at that point. Flush frees a staging entry
only when its W beats have been sent, and a header enters flush only through a
free entry, so with a slow W channel the walk starts with headers queued. A
temporary probe in a run of ``paged_take_walk``, whose WREADY is high a quarter
of the time, saw three of its four walks start with 6, 1 and 1 headers queued
behind a loaded write register. In every timing of the fabric's responses, the
walk still writes each directory line, header and completion in the order that
the interface specification gives, for these reasons:

- Directory lines and last-page headers are loaded only after the walk has
  started, so their AWs follow the AW of every data line.
- Hist places lines, and so closes pages, only in ``PHASE_SCATTER`` to
  ``PHASE_SETTLE``. No closed page joins the queue once the walk runs, and the
  queue only empties.
- A chain with a page is placed in the directory only after its last-page
  header has been loaded, and that header is loaded only while no closed-page
  header waits. Flush issues the AWs in the order in which it takes the writes,
  so a directory line that lists a chain follows every closed-page header of
  the job.
- Meta pulses done only once the queue and the write register are empty and
  flush has no write outstanding, so every header has its response before the
  completion is posted.
- Hist answers a directory read only once its take queue is empty and no page
  count is in flight. Every line has its address before the walk starts, so
  every take of the job is queued by then, and the read returns the final
  count. A closed-page header holds its page, the next page and a full page of
  tuples, all fixed when the page closed, and no page count.

A directory line whose partitions have no page lists no chain, and it can be
written ahead of closed-page headers that still wait. The interface leaves the
order of those writes free.

The ``meta_page_walk`` proof shows the third and fourth reasons for one job
from reset, without a bound, and takes the second as an assumption, which
``NoCloseInWalk_A`` checks in simulation. ``meta_page_walk_reach`` reaches a
walk that starts with headers waiting and then loads a line that lists a
chain. The read gate of the last reason is proved within the bound of the page
state proofs and is met in simulation by ``paged_take_walk``.

Skewed keys
-----------

Each fill bank places one entry per cycle, and each line read takes a cycle
from the entries, so the busiest bank bounds the rate of a pass. With 8-byte
tuples a bank that receives a share s of the tuples limits the pass to about
1 / (1.125 s) tuples per cycle. Each counter bank takes one increment per cycle
in the counting pass, so the same share bounds that pass as well.

Multiply-shift hashing sends small keys to partitions in steps of the constant's
bits above the shift. When that step is a multiple of 8, every hot key of a Zipf
distribution falls in one bank under ``p % 8``. The job of ``paged_zipf`` seed 1
has such a constant (0x71bb54d8d101b5b9, a step of 272 at shift 20 and 10 bits).
Under ``p % 8``, bank 0 received 44% of the job's tuples and was busy in 99.5% of the
cycles of the scatter pass (26,459 entries and 3,574 line reads in 30,177
cycles). In the same run hist accepted every line-address request in the cycle
it arrived, and fill waited on flush in 57 cycles. The fold spreads such steps
over the banks in both builds, for the fill buffers and for the counters, and
keeps the partition order that the contiguous drain and prefix walk follow.

.. list-table:: ``paged_zipf`` rate in tuples per cycle
   :header-rows: 1

   * - Seed
     - ``p % 8``
     - Fold
   * - 1
     - 2.081
     - 3.620
   * - 2
     - 3.553
     - 3.014
   * - 3
     - 3.616
     - 3.644
   * - 4
     - 3.686
     - 3.620

Seed 2 slows because its hot partitions now share a bank more than before (about
30% of the tuples against 23%). For 20,000 random constants with the keys and
weights of ``paged_zipf``, the busiest bank takes more than 44% of the weight
for 1.9% of the constants under ``p % 8`` and for 0.08% under the fold. These
shares were computed from the hash alone, not simulated. Three constants whose
busiest bank took 50% to 55% under ``p % 8`` were simulated, and they ran at
1.67 to 1.77 tuples per cycle before the fold and 2.78 to 3.47 after it.

The fold has bad constants of its own, as any bank map that is linear in the
partition bits does. When the hot partitions of a job lie a fixed step apart
and that step folds to zero (9, 65 or 513, for example), they share one bank.
The constant 0xcd5359aa4090327d at shift 20 does that to a Zipf 1.0 job at
1,024 partitions, and its scatter pass runs at 1.66 tuples per cycle
(``fold_zipf_step9``, listed as a known failure).

The contiguous build shows the same skew in both passes. ``uc2_zipf_bank`` hashes
65,536 Zipf 1.0 keys at shift 20 into 1,024 partitions with two constants that
put 50% and 54% of the tuples in one group of equal low bits. The counting pass
runs from its first AR to its last R beat, and the scatter pass as in
``uc2_zipf``. The test stops at the first job below the target, so the scatter
pass of the second constant under ``p % 8`` has no figure.

.. list-table:: ``uc2_zipf_bank`` rates in tuples per cycle, ``make test``
   :header-rows: 1

   * - Constant
     - Counting, ``p % 8``
     - Counting, fold
     - Scatter, ``p % 8``
     - Scatter, fold
   * - 0x715584689c7fb499
     - 2.074
     - 3.354
     - 1.713
     - 2.720
   * - 0xfdd649f24780a6b1
     - 1.998
     - 3.886
     - not measured
     - 3.318
