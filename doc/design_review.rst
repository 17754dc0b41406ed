Design review
=============

The plan of Lomma-HJP was reviewed before any RTL was written. The reviewers had
only the requirements and the plan, worked concrete cases through it, and
reported faults that they could show with a failing case. A second reading of
the plan later added the cases S1 to S3, which concern the paged build. Each
case below is stated as it held for the plan, with the fix that the design
carries and the test or run that covers it. The engine-control change, which
added the ``CONTROL`` register and the ``ABORTED`` status, was reviewed the same
way, and its cases C1 to C6 carry the proposed fix and the test that should
cover it. Its outcomes for an abort that meets an error response, a descriptor
that fails validation, a full completion queue, the metadata writes, a second
``ABORT`` and a reset were worked through and found sound. The change that made
the fold of the partition bits the bank map of fill and of the counters in both
builds carries its designers' own cases B1 to B5, worked while the change was
made, with the fix that the design now has. The faults of B2 to B4 were each planted in a copy of the RTL and
failed the tests named for them. Its outcomes for partition bits below 3, the clear walk, the ring
of a partition within its bank and a held head that reads the cursor of the
partition before it were worked through and found sound. Test names refer to
the top-level list (``dv/tests/tests.txt``), the paged list
(``dv/tests/paged_tests.txt``) and the fill unit list
(``dv/tests/fill_tests.txt``).

Two later changes were reviewed the same way by reviewers who had no part in
them. The first split the paged page state into a lines array and a chains array
fed by a take queue, and derives the directory's tuple count. Its case P1 is a
fault of the documents. A chain whose last page is exactly full or one tuple
past full at every page size and tuple size, a page count at its width (2^32 - 1
tuples of 64 bytes in 4 KB pages need fewer than 2^27 pages, and the derived
count is exact modulo 2^32), two takes of one partition, back-to-back count
reads, a take that meets the directory walk, an abort or a new job with takes
queued, an empty ring with the take queue full and back-to-back jobs of other
tuple and page sizes were worked through and found sound. Runs of
``paged_close_burst``, ``paged_lines_held``, ``paged_abort_phases``,
``paged_write_error``, ``paged_full_pages``, ``paged_random`` and
``paged_backpressure`` with a temporary monitor never filled the take queue and
never met a clear with a take queued. ``paged_take_queue_full`` and
``paged_abort_takes`` were written later to reach both, and a temporary monitor
saw each of them do so. The second change made the fold of the partition bits the bank of fill
and of the counters in both builds. Its cases F1 to F3 follow. Partition bits 1
to 12, the drain walk and its find-first, a tail of p merged with the held head
of p + 1 in the same bank or in another, the prefix walk, the cursor lookup of a
held head, the counter bank and fill bank of one partition, the paged chains on
the job's partition numbers and the fold on its timing paths were worked through
and found sound. The paged build with both changes met the clock in
``make synth`` with 154.9 ps to spare.

The cases T1 and T2 are faults of the interface that directed tests found after
the reviews, where the tests written from the interface disagreed with the
block. In both the block was kept and the interface was corrected, for the
reasons the rows give.

.. list-table::
   :header-rows: 1
   :widths: 5 40 12 28 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - 8-byte tuples at 12 bits. A partition's next slot is 7 and two lanes of one group merge into one entry for it. Writing both slots into one row put the second tuple in slot 0 of the line being completed, over the first tuple, before flush had read it. With more buffers the spill went to the wrong row.
     - data corruption
     - Every column of a fill bank has its own row address. A crossing entry writes both rows in one cycle when the next buffer is free and is not the current one. Otherwise it writes the slots that complete the line and keeps the rest at the head of its queue until the buffer is released.
     - top ``slot7``, ``slot6_16b``; fill ``slot7_12``, ``slot7_8``, ``slot7_3``, ``slot6_16b``
   * - R2
     - One radix bit. A buffer count of ``max(1, 4096 >> bits)`` gave partition 0 2,048 buffers in a bank of 512 lines, so buffer indices aliased other rows and their ownership bits.
     - data corruption
     - A partition owns ``rows >> max(0, bits - 3)`` buffers of its bank, with a 9-bit ring index at full size.
     - top ``wrap``, ``one_bit``; fill ``wrap_1``, ``wrap_2``
   * - R3
     - Paged build. A partition's page state from the previous job, or from power-up, was taken as valid, so a recycled page was shared by two partitions and the directory was wrong.
     - data corruption
     - A has-page bit per partition in flops, cleared at the start of every job and in the abort clean-up.
     - paged ``paged_recycle`` (also from a random initial state)
   * - R4
     - A write error mid-scatter left non-empty bits set. In the next job that partition was empty, but the drain sent a stale line over its neighbour's first line and corrupted the counts.
     - data corruption
     - Non-empty, held, pending and has-page bits are cleared at the start of every job and in the abort clean-up. An assertion in fill checks that the drain never emits an empty line.
     - top ``abort_then_empty``; fill ``abort_scatter``, ``abort_drain``
   * - R5
     - "An abort stops new AWs at once" cannot hold, because an AW presented under AWREADY backpressure must stay valid until its handshake, which comes after the error.
     - wrong status, protocol violation
     - From the error handshake no ARVALID or AWVALID is newly asserted. Addresses already presented complete, and so do their W beats.
     - top ``error_aw_held``; the protocol checker in every error test
   * - R6
     - Use case 1. The plan budgeted W beats, but 64 credits times (120 cycles plus the block's overhead) bind first. At 13 cycles of overhead the pass falls to 3.39 tuples per cycle. Fill buffers also stayed pending until an AW credit came.
     - target missed
     - Flush copies each line into a staging buffer of eight lines, which frees the fill buffer at once. An AW is issued only with its data staged, and the credit returns in the B handshake cycle. The block's own overhead is at most six cycles.
     - top ``uc1``, ``credit_overhead``
   * - R7
     - AWIDs rotating over a small set with per-ID ordering in the fabric. Each B waits for older writes of its ID, so 64-byte tuples reach only about 74% of read bandwidth.
     - target missed
     - The AWID is the in-flight slot number, 64 IDs.
     - top ``uc5_wide``
   * - R8
     - Use case 2 as a job rate on the contiguous build. Two reads of the input cap the job at 2.0 tuples per cycle, and the prefix and counting pass take it below that.
     - target missed
     - The 2.0 target is measured on the contiguous scatter pass and on the paged build's single pass.
     - top ``uc2_zipf``; paged ``paged_zipf``
   * - R9
     - Use case 3 with heads flushed when they complete. About 97.3% of bytes went out in full bursts at 256K tuples, and smaller inputs fell below the target.
     - target at risk
     - Where a partition owns two or more buffers, its head line is held until the drain and merged with the previous partition's tail into one burst.
     - top ``uc3``
   * - R10
     - Metadata at one bit. Two 8-byte arrays written as full 64-byte lines wrote 48 bytes past each array. The paged directory had the same fault.
     - out-of-range write
     - The last line of each array carries strobes for its own entries only.
     - top ``meta_guard``; paged ``paged_dir_guard``
   * - R11
     - A 3-tuple job at 0x1013 read 0x1000 to 0x11FF, and a decode error beyond the input aborted a valid job.
     - wrong status
     - The first and last read bursts are clipped to the beats that hold input bytes.
     - top ``region_end``, ``short_job``
   * - S1
     - Paged build. A ring entry held only an address, so a page pushed for a 4 KB job and left in the ring was used by a following 64 KB job, which wrote up to 60 KB past it over the earlier job's pages. Every response was OKAY.
     - data corruption
     - Each ring entry holds the page's size code. A job takes only pages of its own size and waits on any other, with ``STATUS`` bit 1 and ``EVENTS`` bit 5 set, until software removes the page with ``PAGE_DISCARD``.
     - paged ``paged_leftover``, ``paged_odd_head``
   * - S2
     - Paged build. A page at address zero, which is legal, wrote a next-page address of zero into the header before it, the same value that ended a chain. A reader stopped there and lost every tuple after it.
     - data loss
     - The header carries a last-page flag, and the flag alone ends a chain. Readers find an empty partition by its zero tuple count.
     - paged ``paged_page_zero``
   * - S3
     - Paged build, 4,096 partitions and a threshold of 64. If the ring-low bit were set only on the crossing, a driver that cleared it and pushed pages that were taken at once would never see it again, and the job would wait forever.
     - hang
     - ``EVENTS`` bit 3 is set in every cycle in which the ring holds fewer pages than the threshold, and a set wins over a clear in the same cycle.
     - paged ``paged_threshold``
   * - C1
     - ``ABORT`` with its handshake in the cycle in which the engine takes a descriptor. The interface counted the job as running from that cycle, so a testbench expected ``ABORTED``. The request counts only when the flop that follows the phase shows a running job in the handshake cycle, which it does only from the next cycle, so the abort was dropped and the job completed ``OK``. No row gave the outcome.
     - wrong status
     - A job is running from the cycle after its take, and a row states that an ``ABORT`` in the take cycle has no effect. This is a change of the documents only.
     - top ``abort_fetch``; paged ``paged_abort_fetch``
   * - C2
     - The rows for ``ABORT`` and ``ENABLE`` named the cycle of a write but not which of its cycles. An ``ABORT`` one cycle ahead of an error response gives ``ABORTED``, so that row counts the handshake. An ``ABORT`` two cycles ahead of the post meets the done pulse of meta and the job posts ``OK``, and a write that clears ``ENABLE`` one cycle ahead of a take lets the take go ahead, so in handshake terms those rows were off by up to two cycles. AW and W of one write may also arrive in different cycles, and the post, which the 16-cycle bound is measured to, could not be found from the ports.
     - wrong status
     - A write is placed by the later of its AW and W handshakes. The rows give the offsets, so an ``ABORT`` up to two cycles before the post and an ``ENABLE`` clear up to one cycle before a take leave the job to run. The post is two cycles after the handshake of a ``CPL_POP`` that meets it. Trial runs agree with these offsets. This is a change of the documents only.
     - top ``abort_meet_error``, ``abort_meet_post``, ``enable_clear_take``; paged ``paged_abort_meet_error``, ``paged_abort_meet_post``, ``paged_enable_clear_take``
   * - C3
     - ``ABORT`` with its handshake in the cycle in which hist pulses ``prefix_done``. The request reaches the first cycle of ``PHASE_SCATTER``, so rd sees ``abort_i`` and ``phase_start_i`` together, and the plan did not say which wins. No error response can meet that cycle, because nothing is outstanding in the prefix. If the start wins, rd issues the first read of the pass after the abort and reads the whole input while ctrl waits in ``PHASE_ABORT``, thousands of cycles past the bound.
     - protocol violation, bound missed
     - ctrl withholds ``phase_start_o`` in any cycle in which it raises ``abort_o``, so no unit sees a phase start together with an abort from ``ABORT``. An error response in the first cycle of ``PHASE_DRAIN`` or ``PHASE_META`` still reaches the units beside the start, and rd and fill check ``abort_i`` on their own starts for it. Aborts swept over the end of the prefix in a trial run showed no read of the pass after the abort other than the one of C6, but the sweep did not confirm that it met the start cycle.
     - top ``abort_phase_start``, which sweeps ``ABORT`` over every cycle from the last beat of the count pass to the first read of the scatter pass, so one trial meets the start of ``PHASE_SCATTER``
   * - C4
     - A fabric that reorders across IDs returns the oldest of 16 read bursts last, so its slot heads the reorder buffer with 15 slots of 16 beats behind it. The plan frees a slot only when its last beat leaves through the rotator, one beat per cycle, and says only that rd drops the data after an abort. An error on the last beat of the oldest burst then leaves rd busy for about 240 cycles after the last R beat, where the bound allows 16. An ``ABORT`` just before that beat does the same.
     - bound missed
     - rd drops the beats of its reorder buffer at the abort and frees a slot in the cycle its last beat is accepted, which the microarchitecture now states. Six aborts in the count pass on the fabric with random latency completed 6 cycles after the last R beat in a trial run, so the RTL appears to do so.
     - top ``abort_oldest_last``, on a fabric that returns the oldest burst last
   * - C5
     - Paged build. A job waits on an empty ring, a page is pushed, and ``ABORT`` follows a few cycles later. The job may take the page in the 32 cycles that the waiting write is allowed, and the plan drops the waiting write either way, so ``PAGE_COUNT`` after the completion reads 0 or 1. The interface gave no outcome and did not say that the order was free.
     - unspecified outcome
     - A row states that after a push or ``PAGE_DISCARD`` that puts a usable page at the head, an abort within 32 cycles may find the page taken, possibly without a write, and that ``PAGE_COUNT`` tells you which. This is a change of the documents only.
     - paged ``paged_abort_push``
   * - C6
     - ``ABORT`` with its handshake one cycle before rd presents a read. Units see the registered request in the cycle after the handshake, but rd issues a read from registered state alone, so its ARVALID for that cycle was set at the end of the handshake cycle and rises after the handshake, which the interface forbids. With the abort one cycle before the first read of a job, the job makes a memory request although the abort came first. flush does the same with AWVALID in the drain.
     - protocol violation
     - The interface now allows a request to be newly presented in the cycle after the handshake and forbids one from the second cycle, in which BVALID of the write is first asserted. The abort stays registered, so no path leads from the AXI4-Lite ports into the request logic of rd and flush. Gating the valids with ``abort_i`` instead was tried and made an abort two cycles before the post turn a clean job into ``ABORTED``. The Errors section was corrected the same way for an error response, where the checker already allowed a request in the cycle of the response.
     - top ``abort_fetch``, ``abort_phases``; paged ``paged_abort_fetch``
   * - B1
     - Contiguous build, 65,536 Zipf 1.0 keys hashed at shift 20 into 1,024 partitions with the constant 0x715584689c7fb499. The hot partitions agree in their three low bits, so under ``p % 8`` one fill bank took 50% of the tuples and the scatter pass ran at 1.713 tuples per cycle. The counting pass ran at 2.074 for the same reason in the counter banks.
     - target missed
     - Fill and the counters place partition p in bank ``p[2:0] ^ p[5:3] ^ p[8:6] ^ p[11:9]`` in both builds, the counters in row ``p / 8`` and the fill ring from row ``(p / 8) * (rows >> max(0, bits - 3))``. The scatter pass of the same job runs at 2.720 and the counting pass at 3.354.
     - top ``uc2_zipf_bank``, ``zipf_bank_sweep``; fill ``rate_stride``
   * - B2
     - Fold applied in dispatch alone, 16 partitions. Partition 9 lives in bank 0 and partition 8 in bank 1, both in row 1. The drain walk took the held and non-empty bits of partition p from bank ``p % 8``, so it issued the head and partial line of partition 8 as those of partition 9 and read the wrong fill state for both.
     - data corruption
     - fill orders the bits of each row by the fold of that row before the walk, and the walk reads the fill state from the bank of the partition it found. Both are fixed per bit or carried beside the partition.
     - fill ``held_8``, ``heads_12``, ``empty_parts`` (``held_3`` keeps every partition in row 0, where the fold changes nothing)
   * - B3
     - Fold applied in dispatch alone. A line-ready event carries its partition, and the read-out granted and read bank ``p % 8``, so the line of partition 9 at 16 partitions was copied out of bank 1 with the data of partition 8.
     - data corruption
     - The read-out carries the bank of each event beside it, the index of its line queue for a full line and the fold of the partition for a drain line. An assertion checks that a full line's partition folds to its queue.
     - fill ``uniform_8``, ``random``
   * - B4
     - Fold applied to the increments alone. The prefix walk took the count of partition p from bank ``p % 8``, and the cursor looked up bank ``p % 8``, so a partition got another partition's start offset and its tuples went to another range.
     - data corruption
     - The prefix walk, the cursor and the bank select of ``lhj_hist`` take the bank from the fold, and the walk still runs in partition order.
     - top ``smoke``
   * - B5
     - Paged build. It already renumbered partitions with the fold ahead of fill and back again for the headers. With fill folding as well, the two folds cancel in the bank bits and every bank is ``p % 8`` again, which brings back the skew of B1.
     - target missed
     - The renumbering is removed, and every unit of the paged build works on the job's partition numbers. The two-entry queue ahead of fill stays.
     - paged ``paged_zipf_bank``, ``paged_chains``
   * - P1
     - The paged paragraph of the microarchitecture says that the tuple counts of the directory are kept in the page state, and its page state section says that the count is not stored. A testbench or model written from the first sentence expects a 32-bit count per partition.
     - wrong specification
     - The paragraph now says that the directory's tuple count is derived from the page count and the tuples of the last page. This is a change of the documents only.
     - paged ``paged_full_pages``
   * - F1
     - 16 partitions. Partition 8 sits in bank 1 under the fold. The microarchitecture says that a partition owns ``rows >> max(0, bits - 3)`` consecutive rows starting at its row ``p / 8``, which puts partition 8 in rows 1 to 256 of bank 1, over rows 0 to 255 of partition 1. The RTL places it in rows 256 to 511.
     - wrong specification
     - The ring of p starts at row ``(p / 8) * (rows >> max(0, bits - 3))``. This is a change of the documents only.
     - top ``sweep_bits``, ``fold_neighbours``
   * - F2
     - Contiguous build, 65,536 Zipf 1.0 keys hashed at shift 20 into 1,024 partitions with the constant 0xcd5359aa4090327d, whose partition step is 9. The fold of 9 is zero, so the hot partitions 0, 9, 18 and so on share one bank, which takes 53.6% of the tuples against 21.8% under ``p % 8``. On the Verilator testbench the scatter pass ran at 1.660 tuples per cycle with the fold and at 3.431 without it. Steps of 65 and 513 behave the same way. The paged build has had this map since its renumbering, and a run of ``paged_zipf_bank`` with this constant in place of its own, which is not in the lists, gave 1.695 tuples per cycle before the fold change.
     - target missed
     - None in this change. Any bank map that is linear in the partition bits has such steps. The microarchitecture names them beside its share of 0.08% of the constants, and the test stays listed as known.
     - top ``fold_zipf_step9`` (known)
   * - F3
     - Radix job with 4,096 partitions and 65,536 consecutive keys. The scatter pass ran at 2.129 tuples per cycle from partitions 0, 2 and 5 alike, with the fold and without it. The likely cause is that every partition completes its one buffer in the same round of 4,096 tuples, while flush takes 0.5 lines per cycle. The fold splits 98 of each 1,024 beats over cycles when the keys start off a multiple of 4, which did not change the rate.
     - weakness, no target
     - None needed for the fold, because the rate is the same under ``p % 8``. No use case has this input.
     - top ``fold_consecutive``
   * - T1
     - Reset released, with a write and a read of one staging word presented in the cycle ``rst_ni`` rises. The interface said that the block leaves reset at the second rising edge after the rise and that RREADY and BREADY are high whenever the block is out of reset, so a testbench expected RREADY, BREADY and the AXI4-Lite handshakes in the third cycle. The block gives them in the fourth, because its ready outputs are registered and are first loaded at the third edge.
     - wrong specification
     - The interface now says that the ready outputs rise at the third rising edge after ``rst_ni`` rises and that the AXI4-Lite port accepts from that edge. The block is kept, so that every ready output comes from a flip-flop and the synchronized reset feeds no port logic as data. The checker of every test holds every output quiet for exactly those three cycles.
     - top ``reset_window``; paged ``reset_window``
   * - T2
     - A full ring, and a ``SUBMIT`` whose handshake is in the cycle in which the engine takes a descriptor. The interface dropped a submit "in the cycle the engine takes a descriptor", but placed by its handshake, as the C2 fix places every write, the dropped submit is the one a cycle earlier, and a submit in the take cycle is accepted.
     - wrong specification
     - The row now gives the offset by the handshake. This is a change of the documents only.
     - top ``meet_submit_take``, ``enable_clear_take`` (which locates the take through the ``ABORT`` rows)

Build-and-probe engine
----------------------

The engine's plan was reviewed before its RTL was written, by a reviewer who had
no part in it, looking at ordinary operation, limits, errors and mode changes,
and the budgets. Its cases E1 to E5 follow. Every pair of equal keys meeting in
exactly one round (``N = C``, ``C + 1`` and ``2.5 C``), lane linking within a
group and head forwarding across the read-modify-write window, the alternating
regions with the wait for B responses, the read and bank arithmetic of J1 and
J3, the write budget of J4, the header walk at 4 KB pages, lying headers, the RAM
sizes, the clock on the long paths, an output capacity of zero,
``OUTPUT_FULL``, empty sides and the order of an abort were worked through and
found sound.

The plan was then refined into the interfaces between the units: link rows
beside the node rows, ARID 15 for page headers, two token ports between probe
and emit split by context parity, the context returned by emit after the last
token, and stream ends marked by close lines. A second reviewer with no part in
that work took the refinement through the same kind of cases, and its faults are
E6 to E10. Same-bucket lanes and consecutive beats inside the read-modify-write
window, a chain whose nodes share a row, link rows over partial beats and in a
later round, a context freed while one of its tokens is in flight, DEFER and
MATCH of one context, backpressure from the write port back to the read
channel, a 128-byte record, an empty close line, ``TABLE_NUMBERS = 2``, an abort
during a sweep between rounds and a reset in the build and in the probe phase
were worked through and found sound. E11 was found later by the proof of the
sequencer's completion bound (``bp_ctrl_seq``, see formal/README.rst, section
Proofs), E12 and E13 are timing faults of the RTL that synthesis of the
whole engine found, and E14 came from the reading of the shared modules
described under Shared modules. Test names refer to the engine's top-level list
(``dv/tests/bp_tests.txt``) and its unit lists (``dv/tests/bp_*_tests.txt``).

.. list-table::
   :header-rows: 1
   :widths: 5 40 12 28 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A reset clears the table number but not the head RAM. Job A, the first after the reset with table number 0, leaves key 7 at node 6. A reset in the middle of the probe phase follows, and job B, again with number 0, probes key 7, reads A's entry as current and joins A's tuple, so the count is 1 instead of 0. With other stale heads node 3 links to 7 and 7 to 3, and the walk never ends. Random RAM contents at power-up do the same.
     - data corruption, hang
     - The head table is swept after every reset, as when the table number wraps, and no descriptor is taken until the sweep has ended. Number 0 is the swept value and is never current.
     - engine top ``reset_build``, ``reset_probe``, ``random_init``, ``regs``; engine build ``sweep_random``
   * - E2
     - 1,001 probe tuples of 8 bytes and ``N = 2C + 1``. Region 1 at the overflow address plus 8,008 starts inside a line. Rounded up, a hot key that defers every probe writes 56 bytes past the area, and rounded down, round 1's first burst overwrites tuple 1,000 of round 0's list before it is read.
     - data corruption
     - Region 1 starts at the overflow address plus ``roundup(M * P, 64)``, and validation asks for twice that length.
     - engine top ``overflow_layout``, ``hot_rounds``, ``validation``
   * - E3
     - J2 at 1.8 records per cycle needs 3.6 hops and 1.8 emit reads of the node store per cycle at a load factor of 1, against four slots, so at most 1.33 records per cycle if emit shares the slots.
     - target missed
     - A hop reads the whole build tuple with its row and carries it with the match, so emit never reads the node store. Hop requests wait in per-bank queues, and J2 runs at 2^15 buckets for 16,384 build tuples.
     - engine top ``rate_j2``
   * - E4
     - J5 asked for 90% of read bandwidth on page chains, which a join limited by its write port cannot reach, and which for the build phase is above J1's own target.
     - target missed
     - J5 is J1's build and J3's probe on page chains, each phase within 5% of the same job on dense arrays, with 4 KB pages measured and listed.
     - engine top ``rate_j5``
   * - E5
     - The head table had eight banks taking one read-modify-write per cycle, but a read-modify-write uses a one-port macro twice, so eight banks are fully busy at four inserts per cycle.
     - target at risk
     - Sixteen one-port head banks, each taking one read-modify-write every two cycles.
     - engine top ``rate_j1``; engine build ``j1_radix``, ``j1_hash``
   * - E6
     - A one-round job with four records of 16 bytes. Emit sends one result line, and the end of the round closes the empty deferred stream and waits for the write manager to go idle. The write manager holds the result line until its 512-byte block fills or the result stream closes, which happens only after the round, so idle never comes. Every job whose result lines end off a block boundary hangs.
     - hang
     - The write manager's idle allows an open stream's lines that wait for their block, so the end of a round waits only for what can be written. The end of the job closes the result stream before it waits.
     - engine wr ``settle_result_line``, ``settle_rounds``, ``idle_b_outstanding``; engine top ``smoke``, ``rounds``
   * - E7
     - A malformed header whose last beat is accepted in cycle t. The read manager found the fault four or more cycles later, so body reads and writes could still be newly requested after t + 1, and a read error on another ID at t + 2 was reported in place of ``CHAIN_ERROR``.
     - wrong status, protocol
     - A header is checked in a fixed pipeline that does not wait for the page to be taken, so the fault is found in the fourth cycle after the header's first beat. The interface places the stop and the order of errors from that cycle.
     - engine top ``chain_errors``; engine rd ``chain_error_zero``, ``chain_error_over``, ``chain_error_last``
   * - E8
     - J2 with random unique keys. 21% of the matches are not at the end of their chain, so the walk ends with a RETIRE token, and two token ports carrying 1.21 tokens per probe cap J2 at 1.65 records per cycle.
     - target missed
     - Probe holds back each walk's latest match, so that most walks end on a MATCH marked last, and RETIRE tokens are rare.
     - engine top ``rate_j2``; engine probe ``rate_j2``
   * - E9
     - A 64-byte probe tuple whose second beat is late. If its head lookup started with the first beat, a MATCH could reach emit before the second half of the tuple was stored, and emit would read half a tuple.
     - data corruption
     - A 64-byte probe tuple takes its context with its first beat and starts its lookup with its second, so no token leaves before the whole tuple is stored.
     - engine top ``tuple_sizes`` with ``+busy+1``; engine probe ``size_pairs_key64``
   * - E10
     - The interface said that the next header is read as soon as the current one arrives. On the last page of a chain, or once the count is reached, that reads a header outside every source.
     - wrong specification
     - The interface now reads the next header only when the chain continues past the current page.
     - engine top ``sources``, ``chain_errors``
   * - E11
     - An abort meets a sweep between rounds. The units go idle while the sweep still runs, so the sequencer's count of idle cycles passes 1, the value at which the abort may end, and wraps at 4. Once the sweep ends, the completion waits until the count comes round to 1 again, up to three cycles more than the two idle cycles that an abort needs.
     - latency
     - The count of idle cycles stops at its last value, so the abort ends in the first cycle after the sweep in which the units have been idle for two cycles.
     - proof ``bp_ctrl_seq`` (no test measures the cycles from the end of the sweep to the completion)
   * - E12
     - The engine synthesized whole at 2.5 ns, slow corner, with an earlier read manager and the same probe RTL. A hop result that asks for a hold entry waited for the grant, which added the rank of its request to the count of entries granted in the cycle before, selected one of eight listed entries and checked its valid bit, before the token queue's ready decided whether the result was taken and the context state loaded the next node. ``u_probe.context_node_q`` failed by 169.3 ps, and the engine's margin then depended on where the read manager's cells were placed.
     - timing failure
     - The hold buffer keeps up to four registered offers of free entries per port and grants them in slot order to the requests of the cycle, so a grant is a rank and a select of four from registers. A granted or empty offer is refilled in the next cycle from spare entries found from the registers alone, so no grant feeds a search. One offer per hop slot, without the rank, also met the clock but took J2 to 1.794 records per cycle, because a request then found no offer while another slot's offer went unused.
     - ``make synth-bp``; engine probe ``long_chains``, ``duplicates``, ``rate_j2``; engine top ``rate_j2``
   * - E13
     - The same synthesis. The number of results written in a cycle comes late from the selection and chose among the three 48-bit values of the capacity left, and the result and deferred counts were added the same way, so ``u_emit.remaining_q`` failed by 139.7 ps and ``u_emit.deferred_count_q`` was the closest register group of the engine after that read manager changed.
     - timing failure
     - The counts of a cycle are registered before they are taken off the capacity left and added to the result and deferred counts. The zero and one tests of the capacity left compare its low two bits with the registered count, so the selection sees the exact value. An assertion checks that the counts have settled when a close line is taken.
     - ``make synth-bp``; engine emit ``capacity_edges``, ``capacity_partial_line``, ``deferred_only``; engine top ``output_capacity``, ``capacity_edge``, ``rounds``
   * - E14
     - The engine's read manager has 15 body IDs (``BODY_SLOTS = 15``). Its slot state and reorder buffer were sized for the next power of two, so the engine carried a 16th slot with its busy, pending, length and arrival state and 16 reorder rows of 32 bytes that no burst can reach.
     - area
     - The slot state and the reorder buffer hold exactly ``BODY_SLOTS`` slots, 240 rows in the engine, and the assertions ``BodyIdInsideSlots_A`` and ``RForBodySlot_A`` keep every body burst and every R beat that reaches the buffer below that count. Slot state is read through views padded with free, empty slots to the next power of two, so that no read passes the end of an array, which the elaboration check refuses. The buffer still takes the same eight register files, because 240 rows need two of 128.
     - engine rd list; engine top ``smoke``, ``regs``; the partitioner's read manager proved equal to the one before by ``rd_walk_partitioner``

Shared modules
--------------

A reading of the modules that both blocks share, against the project's rules
for module size and shared code, found the cases H1 to H3. Each fix changes no
port and no behaviour at a port. The refactor equivalences of
``formal/run.py --refactors`` prove each changed module equal to the one before
it, for the partitioner's and the engine's parameters (formal/README.rst, section
*Refactor equivalences*).

.. list-table::
   :header-rows: 1
   :widths: 5 40 12 28 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - ``lhj_rd`` held about 690 lines of logic once the engine's segment port and side port for page headers were added, past the size at which a module is split.
     - rule
     - The segment intake, the burst walk, the AR register with the side bursts and the segment queue moved into ``lhj_rd_walk``. ``lhj_rd`` keeps the slot state, the reorder buffer, the drain and the output, about 510 lines of logic.
     - ``rd_walk_partitioner``, ``rd_walk_engine``; ``rd_ownership``, ``rd_counts``; top and paged lists; engine rd list
   * - H2
     - ``lhj_bp_ctrl_regs`` repeated the staging words, ``CONTROL``, the events, the interrupt and the commands of ``lhj_ctrl_regs`` line for line, so a fix to one block's copy would have missed the other.
     - rule
     - Both register blocks use ``lhj_regs_core`` in ``rtl/common``, which holds the AXI4-Lite port and that logic. Each block keeps its own offsets, event sources and read registers.
     - ``regs_core_contiguous``, ``regs_core_paged``, ``regs_core_engine``; top ``regs``; engine ctrl list; mutants M23 and M35
   * - H3
     - In ``lhj_ctrl_regs`` the write data and strobes of the register port were wires named ``w_data_q`` and ``w_strb_q``, names of registers kept only so that the line of mutant M23 still matched its row.
     - rule
     - The wires are named ``write_data`` and ``write_strb``, and the row of M23 names the new line text in ``lhj_regs_core``.
     - mutant M23

Range bound of the scatter pass
-------------------------------

The contiguous build addressed every line from its partition's cursor without
a bound, so a job whose output range overlaps its input could write outside
the output range when its scatter pass read other keys than its count pass.
The change that bounds each partition to its count-pass range (the room beside
every cursor, the keep mask of each line, and the hold bit that fill takes from
the prefix) was reviewed before it was built by a reviewer who had no part in
it, with the requirements, the plan and the proposed change. Agreeing jobs at 8,
16, 32 and 64-byte tuples and 1, 3, 4, 10 and 12 bits were worked through and
keep their writes and metadata. Disagreeing jobs in which a partition gets more,
fewer or no tuples in the scatter pass, a partition that was empty in the count
pass, a count below the head size, a held head that never completes, a ring of
two buffers with a held head, an emptied piece between two pieces of one line,
a held head's read of the partition before it against that partition's last
update, an abort mid-scatter, a length near 2^32 and the end offsets were
found sound. The review also set two conditions that the design meets: the
histogram pass adds without the bound, and the prefix forms the room from the
count and not from the start offset, so that no add waits for another. Cases
O5 to O7 were found at integration.

.. list-table::
   :header-rows: 1
   :widths: 5 40 12 28 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - 2,000 tuples of 8 bytes at 1 bit, the output at the input address, tuples 0 to 999 with odd keys and 1,000 to 1,999 with even keys. The scatter pass writes partition 1 over input tuples 1,000 to 1,999 before it reads them, sees 2,000 tuples of partition 1, and writes about 8,000 bytes past the output range. ``MergeDisjoint_A`` of flush and ``EndsNeverFall_A`` of meta fire in other such jobs.
     - out-of-range write
     - Each cursor entry holds the room left in its partition's count-pass range beside the cursor. A line takes at most the room, and hist returns a keep mask of the slots of the taken tuples, to which flush cuts the line's strobes. A line with no slot left is retired without a write. Fill holds a completed head only for the partitions that the prefix marks, so the cursor and the slots of fill agree.
     - top ``overlap_in_place``, ``overlap_random``; fill ``unheld_3``, ``unheld_8``, ``unheld_11``, ``unheld_single``, ``abort_unheld``
   * - O2
     - 4,096 partitions. A cursor entry of two 32-bit fields no longer folds two entries into one row of ``fakeregfile_128x64``, so a bank takes four macros instead of two.
     - area
     - None. The bound needs the cursor and the end of the range for every partition, and no 32-bit encoding holds both. The counter table is 32 KB against the 16 KB of the requirements, and the README lists it.
     - ``make synth`` (macro count)
   * - O3
     - The hold bit placed in the fill state, which is exactly 16 bits, would fold only two states into a row of ``fakeregfile_128x64`` and double the fill-state macros.
     - area
     - The bit is a flop per partition beside the held and non-empty bits of each bank, read with the head entry's partition.
     - ``make synth`` (macro count); fill ``unheld_*``
   * - O4
     - The output range ends exactly at 2^48, which is legal, and the output lies over the input. Once partition 1 has no room, its next line sits at the end of the range, and its line address wraps past 2^48, so ``AddressNoWrap_A`` fires on a legal job.
     - false assertion
     - A line with an empty keep mask is left out of the wrap check. Flush retires such a line without using or comparing its address.
     - top ``overlap_in_place`` seed 3 (``+top+1``)
   * - O5
     - ``overlap_random`` seed 1, 32-byte tuples at 12 bits with the output lines below the input. In the scatter pass two consecutive lines had the same line address, which only a job whose passes disagree produces, and flush merged them outside the drain, where ``MergeInDrain_A`` fired.
     - false assertion
     - Flush merges pieces of one line only in ``PHASE_DRAIN`` and ``PHASE_SETTLE``. Elsewhere the two pieces go as separate writes with disjoint strobes, which only an overlapping job produces.
     - top ``overlap_random`` seed 1
   * - O6
     - The contiguous build synthesized whole (``make synth``). The bounded update put the room compare and the take in front of the cursor's 32-bit add inside the one-cycle forwarding loop of a cursor bank, and the forwarding select fans out to 64 bits, so the bank's write data missed 2.5 ns by 207.1 ps, and by 168.2 ps with the cursor's upper bits stepped beside a 4-bit add.
     - timing failure
     - Rows T1 to T3 below.
     - ``make synth``
   * - O7
     - The paged build synthesized whole. It sends no first slots, so fill's hold flag and the drain's held word only ever load zero, and synthesis refused these registers without a reset as constants of unknown power-up value.
     - build failure
     - Both registers are reset.
     - ``make synth``

Counter bank timing
-------------------

The counter banks of the contiguous build were restructured so that the
whole build meets 2.5 ns in synthesis (O6). Two reviewers who had no part in
the change worked it through against the tree before it: one on a first form
and one on the form that ships, with the requirements, the design documents and
the change. Updates of one row one to four cycles apart and in runs, bounded
and unbounded, crossing the limit mid-run, at it and after it, heads and meta
lookups right behind a write, plain writes beside read-modify-writes, aborts
mid-run, cursors and limits at 0 and near 2^32, and the lookup's response credit
were found sound in both forms. A differential testbench of the old cursor
lookup and the first form, with eight banks, matched on 60 seeds, and a
testbench of the shipped bank against an in-order model matched on 8 seeds of
about 120,000 lookups each, at 4 rows in flip-flops and 512 rows on the macro
RAM model.

.. list-table::
   :header-rows: 1
   :widths: 5 40 12 28 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Any update of a bank. The forwarding select chose the base among the RAM entry and the writes one and two cycles back, and the room compare, the take and the carry chains of the cursor and the room followed it in the same cycle, so every add started behind a select that drives 64 bits.
     - timing failure
     - The entry holds the limit beside the cursor, which no update changes. The bank registers the RAM entry and writes in its third stage. Every source of the next cursor (the entry, the writes two and three cycles back, and each possible base of a write right ahead advanced by the sum of both amounts) is stepped from registers a cycle ahead into a sum and a clip flag, and the clip to the limit follows the selects. ``make synth`` gives +129.3 ps on the contiguous build.
     - ``make synth``; proof ``hist_bank_rows2``, ``hist_bank_rows4``; top ``overlap_*``, ``bound_run``, ``bound_alternate``
   * - T2
     - A request right behind a write to its row with the other bound flag. The sum of both amounts, stepped under the later request's flag, is not the two updates one after the other (a bounded update clipped to the limit followed by an unbounded one writes past the limit). The bank proof found it with its environment free.
     - proof environment
     - None in the RTL, because bounded requests come only from the scatter-pass lookup and unbounded ones only from the count pass, which never overlap. ``NearSameBound_A`` checks it in simulation in both orders, and the proof assumes it (``HistBankEnvSameBound_M``).
     - proof ``hist_bank_rows2``, ``hist_bank_rows4``; assertion ``NearSameBound_A``
   * - T3
     - ``uc2_zipf_bank``, ``fold_zipf_step9`` and ``uc1``. With the take computed in the cursor lookup from the base, a line address took one cycle more, and the scatter pass ran 0.5% slower (1.652 against 1.660 tuples per cycle in ``fold_zipf_step9``).
     - throughput
     - The bank returns the updated cursor beside the base, the take is the cursor's advance, and the keep mask and the address's low half share one stage, so a response leaves six cycles after its request as before. Every rate of the README is as on release 1.0.3.
     - top ``uc1``, ``uc2_zipf``, ``uc2_zipf_bank``, ``fold_zipf_step9``
   * - T4
     - ``smoke`` seed 1, first job. The count unit ends the count pass once no bank is busy, and a bank is now busy for three stages, so the prefix walk, the scatter pass and the completion come one cycle later than on release 1.0.3 in every job with tuples (cycle 802 against 801 for the post).
     - latency, one cycle a job
     - None. Ending the count pass on the first two stages alone would be safe, because the prefix's first read comes three cycles after the last write, but it changes the RTL after the layout for one cycle a job. The README states it.
     - top ``smoke``; the rates of the README
