Design review
=============

The plan of Lomma-HJP was reviewed before any RTL was written. The reviewers
had only the requirements and the plan, worked concrete cases through it, and
reported faults that they could show with a failing case. A second reading of
the plan later added the cases S1 to S3, which concern the paged build. Each
case below is stated as it held for the plan, with the fix that the design
carries and the test or run that covers it. Test names refer to the top-level
list (``dv/tests/tests.txt``), the paged list (``dv/tests/paged_tests.txt``) and
the fill unit list (``dv/tests/fill_tests.txt``).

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
