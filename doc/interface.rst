Interface specification
=======================

Lomma-HJP partitions a table of fixed-size tuples in memory into 2 to 4,096
partitions. You submit a job as a 64-byte descriptor through the AXI4-Lite
registers. The block reads the input through its AXI4 read manager, computes a
partition number for every tuple, and writes each partition as one dense array
through its AXI4 write manager. It then writes a count and an end offset per
partition and places a completion record in the completion queue.

Two builds share the ports and the register map. The contiguous build
(``BUILD = BUILD_CONTIGUOUS``) reads the input twice, once to count the tuples
of each partition and once to scatter them to their final offsets. The paged
build (``BUILD = BUILD_PAGED``) reads the input once and writes each partition
into a chain of pages that software supplies through a free-page ring. Most of
this document holds for both builds. The paged build is described in its own
section.

Ports and parameters
--------------------

The block has one clock and one asynchronous active-low reset. AXI signals
follow the AXI4 names with the prefixes in the table.

.. list-table::
   :header-rows: 1

   * - Port or parameter
     - Width
     - Description
   * - ``clk_i``
     - 1
     - clock, 400 MHz nominal
   * - ``rst_ni``
     - 1
     - asynchronous reset, active low
   * - ``s_axil_*``
     - 12-bit address, 32-bit data
     - AXI4-Lite subordinate for registers (AW, W, B, AR and R channels, with AxPROT)
   * - ``m_axi_ar*``, ``m_axi_r*``
     - 48-bit address, 256-bit data, 4-bit ID
     - AXI4 read manager (ARID, ARADDR, ARLEN, ARSIZE, ARBURST, RID, RDATA, RRESP, RLAST)
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 48-bit address, 256-bit data, 6-bit ID
     - AXI4 write manager (AWID, AWADDR, AWLEN, AWSIZE, AWBURST, WDATA, WSTRB, WLAST, BID, BRESP)
   * - ``irq_o``
     - 1
     - level interrupt, active high
   * - ``BUILD``
     - ``build_e``
     - ``BUILD_CONTIGUOUS`` (default) or ``BUILD_PAGED``
   * - ``PARTITION_BITS_MAX``
     - 4 to 12
     - largest partition bits a job may use, 12 by default

The AXI4 managers use only INCR bursts of 32-byte beats (AxSIZE = 5). Cache,
protection, QoS, lock and region signals are not provided, so the AXI4 defaults
apply. Data is little-endian: byte ``i`` of a beat is ``xDATA[8i+7:8i]``.

Registers
---------

All registers are 32 bits wide at 4-byte aligned offsets. The AXI4-Lite
subordinate accepts the AW and W channels of a write in any order and handles
one write and one read at a time. AxPROT is ignored, and every response is
OKAY. The handshake of a write is the later of its AW and W handshakes. A write
to a read-write register, or a write of one to an ``EVENTS`` bit, is applied in
the cycle after its handshake, and the register shows its new value from the
second cycle after the handshake. A register read takes its value in the cycle
after its handshake.

Byte strobes are honoured on read-write and write-one-to-clear registers. A
write to ``SUBMIT`` or ``CPL_POP`` acts whatever its data and strobes. A write
to ``PAGE_PUSH_LO`` or ``PAGE_DISCARD`` acts whatever its strobes, and
``PAGE_PUSH_LO`` takes all 32 bits of its data. A read of a write-only register
(``SUBMIT``, ``CPL_POP``, ``PAGE_PUSH_LO`` or ``PAGE_DISCARD``) returns zero and
has no effect. Bits not listed in the table read zero. Reads of unassigned
offsets return zero, and writes to read-only or unassigned offsets are ignored.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4C484A50
   * - 0x004
     - ``VERSION``
     - RO
     - 0x01000005, [31:24] major, [23:16] minor, [15:0] patch (release 1.0.5)
   * - 0x008
     - ``BUILD_INFO``
     - RO
     - [0] build (0 contiguous, 1 paged), [11:8] ``PARTITION_BITS_MAX``, [22:16] descriptor ring depth (64), [30:24] completion queue depth (64)
   * - 0x00C
     - ``CONTROL``
     - RW
     - [0] ``ENABLE``, reset 0, [1] ``ABORT``, write one, reads zero
   * - 0x010
     - ``STATUS``
     - RO
     - [0] busy: a job has been taken from the ring and has not yet posted its completion, [1] paged build: the job waits on a head page of another size
   * - 0x014
     - ``EVENTS``
     - W1C
     - sticky event bits, listed below
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - [5:0] one enable per ``EVENTS`` bit, reset 0
   * - 0x020
     - ``RING_COUNT``
     - RO
     - [6:0] descriptors waiting in the ring
   * - 0x024
     - ``CPL_COUNT``
     - RO
     - [6:0] completion records waiting
   * - 0x040 to 0x07C
     - ``DESC0`` to ``DESC15``
     - RW
     - descriptor staging words, reset 0
   * - 0x080
     - ``SUBMIT``
     - WO
     - copies the staging words into the ring
   * - 0x090
     - ``CPL_HEAD_LO``
     - RO
     - head record: [15:0] tag, [23:16] status, zero when the queue is empty
   * - 0x094
     - ``CPL_HEAD_HI``
     - RO
     - head record: tuple count, zero when the queue is empty
   * - 0x098
     - ``CPL_POP``
     - WO
     - removes the head record, no effect when the queue is empty
   * - 0x0A0
     - ``PAGE_PUSH_LO``
     - WO
     - paged build: [31:12] page address bits 31:12, [2:0] page size code; a write pushes the page
   * - 0x0A4
     - ``PAGE_PUSH_HI``
     - RW
     - paged build: [15:0] page address bits 47:32 for every later push, reset 0
   * - 0x0A8
     - ``PAGE_COUNT``
     - RO
     - paged build: [8:0] pages in the free-page ring
   * - 0x0AC
     - ``PAGE_THRESHOLD``
     - RW
     - paged build: [8:0] low-water mark of the ring, reset 0
   * - 0x0B0
     - ``PAGE_HEAD_LO``
     - RO
     - paged build: the page at the head of the ring, [31:12] address bits 31:12, [2:0] size code, zero when the ring is empty
   * - 0x0B4
     - ``PAGE_HEAD_HI``
     - RO
     - paged build: [15:0] address bits 47:32 of the head page
   * - 0x0B8
     - ``PAGE_DISCARD``
     - WO
     - paged build: removes the head page of the ring, no effect when the ring is empty

The ``EVENTS`` bits are set by the block and cleared by writing one.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - 0
     - a completion was posted, whatever its status, for a job whose descriptor asks for an interrupt
   * - 1
     - a completion with a status other than OK was posted
   * - 2
     - a submit was dropped because the descriptor ring was full
   * - 3
     - paged build: the free-page ring holds fewer pages than ``PAGE_THRESHOLD``
   * - 4
     - paged build: a page push was dropped because the free-page ring was full
   * - 5
     - paged build: the job waits on a head page whose size differs from the job's page size

When the block sets an ``EVENTS`` bit in the cycle in which a clear of that bit
is applied, the bit stays set. Bits 3 and 5 are set in every cycle in which
their condition holds, so after you clear one it is set again at once while the
condition lasts. Bits 3 to 5 stay zero in the contiguous build, and the
registers marked paged build read zero there and ignore writes.

``irq_o`` is the OR of ``EVENTS & IRQ_ENABLE``. It is registered, so it follows a
change of either register one cycle later.

Descriptor
----------

A descriptor is 16 words, written to ``DESC0`` to ``DESC15``. Bits not listed are
ignored.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [31:0]
     - input address, bits 31:0 (any byte address)
   * - 1
     - [15:0]
     - input address, bits 47:32
   * - 2
     - [31:0]
     - output address, bits 31:0 (64-byte aligned)
   * - 3
     - [15:0]
     - output address, bits 47:32
   * - 4
     - [31:0]
     - metadata address, bits 31:0 (64-byte aligned)
   * - 5
     - [15:0]
     - metadata address, bits 47:32
   * - 6
     - [31:0]
     - length in tuples (zero is legal)
   * - 7
     - [2:0]
     - tuple size: 0 for 8, 1 for 16, 2 for 32, 3 for 64 bytes
   * - 7
     - [4]
     - key width: 0 for 32 bits, 1 for 64 bits
   * - 7
     - [5]
     - mode: 0 for radix, 1 for hash
   * - 7
     - [11:8]
     - partition bits, 1 to ``PARTITION_BITS_MAX``
   * - 7
     - [21:16]
     - shift, 0 to 63
   * - 7
     - [26:24]
     - page size, paged build only: 0 for 4, 1 for 8, 2 for 16, 3 for 32, 4 for 64 KB
   * - 7
     - [31]
     - interrupt on completion
   * - 8
     - [31:0]
     - hash constant, bits 31:0
   * - 9
     - [31:0]
     - hash constant, bits 63:32
   * - 10
     - [15:0]
     - tag, returned in the completion record

A write to ``SUBMIT`` copies the 16 staging words into the next free slot of the
64-entry descriptor ring. The staging registers keep their values, so you can
change one field and submit again. A submit into a full ring is dropped and
sets ``EVENTS`` bit 2. Jobs run one at a time in submission order. A ring slot is
freed when its job starts.

Engine control
--------------

The engine takes descriptors from the ring only while ``CONTROL.ENABLE`` is set.
``ENABLE`` is clear after reset, so you can fill the ring first and start the
jobs with one write. Submits are accepted and counted in ``RING_COUNT`` whatever
the value of ``ENABLE``. A write to ``ENABLE`` acts from the second cycle after
its handshake. Clearing it stops the engine from taking further descriptors,
and a job already taken runs to its completion.

The engine takes a descriptor in a cycle in which ``ENABLE`` is set, the ring
holds a descriptor and the completion queue has room. The job is running, and
``STATUS`` bit 0 is set, from the next cycle to the cycle its completion is
posted. The earliest take of the next descriptor is in the cycle after that
post. Writing one to ``CONTROL.ABORT`` ends the job that is running in the
cycle of the write handshake through the same path as an error response. The
abort is registered before it reaches the read and write managers, so a request
can still be newly presented in the cycle after the handshake. From the second
cycle after the handshake, which is the cycle in which BVALID of the write is
first asserted, no ARVALID or AWVALID of the job is newly asserted. Addresses
already presented complete with their W beats, and every outstanding R beat and
B response is accepted. The job then completes with
status ``ABORTED`` and a tuple count of zero, which sets ``EVENTS`` bit 1, and
the next descriptor runs as if the aborted job had not been run. A job whose
descriptor fails validation completes with its validation code even when
``ABORT`` is written during its fetch or validation, and a job that has already
accepted an error response completes with the error code. A job also keeps its
own status when the handshake falls in one of the two cycles before its
completion is posted. Writing ``ABORT`` while no job is running has no effect.
The value written to ``ENABLE`` in the same write takes effect as usual. The
table "Where requests meet" places every ``ABORT`` and ``ENABLE`` write by its
handshake.

An aborted job, whether ended by ``ABORT`` or by an error response, posts its
completion within 16 cycles of the later of the abort (the ``ABORT`` write
handshake or the accepted error response) and the last outstanding R beat or B
response.

Partition numbers
-----------------

The key of a tuple is its first 4 bytes (32-bit keys) or first 8 bytes (64-bit
keys), little-endian, zero-extended to 64 bits. The partition of a tuple is

``p = (f(key) >> shift) & (2^bits - 1)``

where ``f(key)`` is the key in radix mode and the low 64 bits of
``key * constant`` in hash mode. A shift that moves every key bit out gives
partition 0.

Validation
----------

Before a job touches memory, its fields are checked in the order of the table.
The first failing check completes the job with its status code, and no memory
access is made for it.

.. list-table::
   :header-rows: 1

   * - Check
     - Status
   * - partition bits are 0 or above ``PARTITION_BITS_MAX``
     - 0x01 ``BAD_BITS``
   * - tuple size code above 3
     - 0x02 ``BAD_TUPLE``
   * - paged build: page size code above 4
     - 0x03 ``BAD_PAGE``
   * - contiguous build: output address not 64-byte aligned
     - 0x04 ``BAD_OUT_ADDR``
   * - metadata address not 64-byte aligned
     - 0x05 ``BAD_META_ADDR``
   * - hash mode with an even constant
     - 0x06 ``BAD_HASH``
   * - the input, output or metadata range ends above 2^48
     - 0x07 ``BAD_RANGE``

The input range is ``length * tuple_size`` bytes from the input address. In the
contiguous build the output range is the same number of bytes from the output
address and the metadata range is ``2 * max(64, 4 * 2^bits)`` bytes from the
metadata address. In the paged build there is no output range, and the metadata
range is ``16 * 2^bits`` bytes. A range that ends exactly at 2^48 is legal. The
contiguous build ignores the page size field, and the paged build ignores the
output address. An empty input or
output range (zero length) never fails this check. The input, output and
metadata ranges must not overlap. If they do, the contents of the output and
metadata ranges are undefined, but the job still completes as if they did not,
and no byte outside those ranges is written.

Completion
----------

When a job ends, one record is placed in the 64-entry completion queue:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - tag
     - the descriptor tag
   * - status
     - 0x00 ``OK``, a validation code, 0x10 ``READ_ERROR``, 0x11 ``WRITE_ERROR`` or 0x12 ``ABORTED``
   * - tuple count
     - the job length for ``OK``, zero otherwise

A job starts only when the completion queue has room for its record, so a
record is never lost. Records are in job order. You read the head record from
``CPL_HEAD_LO`` and ``CPL_HEAD_HI`` and remove it by writing ``CPL_POP``, which
acts two cycles after its handshake. The cycle in which a completion is posted
is therefore two cycles after the handshake of a ``CPL_POP`` that meets it, and
you can find it from the ports. An ``OK`` record is posted only after every
write of the job has received its response.

Reads
-----

Each pass reads the input range in increasing address order of requests. Reads
are INCR bursts of 32-byte beats with ARLEN at most 15 and ARID 0 to 15. The
first burst starts at the input address rounded down to 32 bytes. Every other
burst starts on a 512-byte boundary. A burst never crosses a 512-byte boundary
and never reads a 32-byte beat that holds no input byte, so the bytes read are
exactly the 32-byte beats that overlap the input range. Each of those beats is
read once per pass. At most 16 reads are outstanding, and no two outstanding
reads share an ARID. RREADY is high from the third rising edge after a reset is
released, so read data is never stalled. Beats of different ARIDs may be interleaved in any order,
and beats of one ARID must return in order.

A job of zero tuples reads nothing and writes only its metadata, in which every
count and end offset is zero. Otherwise the contiguous build makes two
passes over the input, and the second pass starts after every beat of the first
has been received.

Output layout
-------------

Let ``count[p]`` be the number of tuples of partition ``p`` and
``start[p] = count[0] + ... + count[p-1]``. Partition ``p`` occupies tuples
``start[p]`` to ``start[p] + count[p] - 1`` of the output array, so its first
byte is at ``out_addr + start[p] * tuple_size``. Within a partition, tuples keep
their input order, and each tuple is copied unchanged.

The block writes every byte of the output range exactly once and writes no byte
outside the output and metadata ranges.

Metadata layout
---------------

Two arrays of ``2^bits`` 32-bit little-endian entries are written at the
metadata address:

.. list-table::
   :header-rows: 1

   * - Array
     - Address of entry p
     - Value
   * - counts
     - ``meta_addr + 4p``
     - ``count[p]``
   * - end offsets
     - ``meta_addr + max(64, 4 * 2^bits) + 4p``
     - ``start[p] + count[p]``

Below 16 partitions each array does not fill its 64-byte line, and the bytes of
the line beyond the array are not written.

Writes
------

Writes are INCR bursts of 32-byte beats. A burst of two beats starts on a
64-byte boundary and a burst of one beat on a 32-byte boundary, so no burst
crosses a 64-byte line. Strobes are set for exactly the bytes being written, and
every strobed byte of the output range lies in the range of the partition whose
tuple it holds. A line shared by the last tuples of one partition and the first
tuples of the next is written at the end of the job, either as one burst that
carries both, or as several bursts with disjoint strobes.

Up to 64 writes are outstanding, each with a distinct AWID. W beats follow the
order of their AW handshakes. Responses may return in any order, and the block
accepts them in any order, because no two writes of one job touch the same byte.
BREADY is high from the third rising edge after a reset is released. The order of writes within a
job is otherwise free, except that the AW of every metadata write follows the
AW of every output write.

Errors
------

A read response other than OKAY aborts the job with ``READ_ERROR``, and a write
response other than OKAY with ``WRITE_ERROR``. From the cycle after the one
that accepts the error response, no ARVALID or AWVALID of that job is newly
asserted. A request decided before the response arrived can still be newly
presented in the cycle that accepts it. An ARVALID
or AWVALID already asserted stays asserted until its handshake, and the W beats
of every accepted AW are sent. Every outstanding R beat and B response is then
accepted. The completion is posted after the last of them, with the code of the
first error, and the next descriptor runs as if the aborted job had not been
run. An aborted job writes no byte outside its output and metadata ranges, but
which of those bytes it wrote, and their values, are not specified.

Reset
-----

Asserting ``rst_ni`` resets every register, empties the descriptor ring and the
completion queue and abandons the running job. The release of the reset is
synchronized inside the block by two flip-flops, so the block leaves reset at
the second rising clock edge after ``rst_ni`` rises and behaves as in reset
until then. While in reset, no port accepts a transfer
(``s_axil_awready_o``, ``s_axil_wready_o``, ``s_axil_arready_o``,
``m_axi_rready_o`` and ``m_axi_bready_o`` are low) and no valid output is
asserted. The ready outputs are registered, so they rise one edge later, at
the third rising edge after ``rst_ni`` rises. From that edge ``m_axi_rready_o``
and ``m_axi_bready_o`` are high and the AXI4-Lite port accepts a transfer.
Transactions outstanding at the reset are abandoned, so the memory system must
be reset with the block. The first AXI4-Lite transfer may be presented in the
first cycle after ``rst_ni`` rises, and it waits for the ready outputs.

Paged build
-----------

The paged build reads the input once and writes every partition into a chain of
pages. You supply free pages through ``PAGE_PUSH_HI`` and ``PAGE_PUSH_LO`` into
an on-chip ring of 256 pages. Each push holds a 4 KB aligned address and a page
size code, and the page covers ``page_size`` bytes from that address. A job
takes pages from the head of the ring in ring order, and it uses only pages
whose size code equals its own page size. Pages that a job does not take stay in
the ring for the next job.

Page layout. Line 0 (the first 64 bytes) of a page is its header, and tuples
fill lines 1 onward. A page therefore holds ``(page_size - 64) / tuple_size``
tuples. Tuple ``j`` of a page is at ``page + 64 + j * tuple_size``. A partition
fills its pages one after the other, in input order, and every page of a chain
except the last is full.

.. list-table:: Page header, little-endian
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 7
     - address of the next page of the chain, zero in the last page
   * - 8 to 11
     - tuples in this page
   * - 12 to 13
     - partition number
   * - 14
     - flags: bit 0 is set in the last page of the chain, bits 7 to 1 are zero
   * - 15
     - page size code
   * - 16 to 63
     - zero

The last-page flag is the only end-of-chain mark. A page at address zero is a
legal page, so a next-page address of zero does not end a chain by itself.
Every header is written as one full 64-byte line.

A partition takes its first page when its first line is written, and a new page
when its current page is full. Partitions without tuples take no page. When the
ring is empty, or its head page has another size, the write that needs the page
waits, and so does the rest of the job. The AWVALID of a waiting write is
asserted within 32 cycles of the ``PAGE_PUSH_LO`` or ``PAGE_DISCARD`` write
handshake that puts a usable page at the head. While the head page has another
size, ``STATUS`` bit 1 and ``EVENTS`` bit 5 are set, and you remove the page
with ``PAGE_DISCARD`` after reading it from ``PAGE_HEAD_LO`` and
``PAGE_HEAD_HI``. Both bits stay clear while no job waits for a page.
``PAGE_PUSH_LO`` ignores bits 11 to 3. ``PAGE_HEAD_LO`` and ``PAGE_HEAD_HI``
follow a push or a discard within three cycles of its write
handshake, and may read zero until then. Pages must not overlap the input
range, the directory or each other, and a page's last byte must lie below 2^48.

A job rejected by validation takes no page. A job aborted by an error or by
``ABORT`` keeps the pages it has taken, so they are no longer in the ring, and you push them again
if you want to reuse them.

Directory. After the last data write, the block writes the headers of the last
pages and a directory of ``2^bits`` entries of 16 bytes at the metadata address:

.. list-table:: Directory entry of partition p, at ``meta_addr + 16p``, little-endian
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 7
     - address of the partition's first page, zero when it has no tuples
   * - 8 to 11
     - tuples in the partition
   * - 12 to 15
     - pages in the chain

You detect an empty partition by its tuple count, not by its page address.
Below 4 partitions the directory does not fill its 64-byte line, and the bytes
of the line beyond it are not written.

Writes. The rules of the Writes section hold for the paged build too, so strobes
cover exactly the tuple bytes written. Every data write of the paged build lies
in lines 1 onward of a page
that the job took, and every header write is line 0 of such a page. No byte
outside the pages that the job took and the directory is written. A job of zero
tuples takes no page and writes only its directory, which is all zero.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - a submit whose handshake is one cycle before the cycle in which the engine takes a descriptor from a full ring
     - the submit is dropped, because the ring is still full when the write is handled, and a submit with its handshake in the take cycle or later is accepted
   * - ``CPL_POP`` acting in the cycle a completion is posted into a queue that is not empty, two cycles after its handshake
     - both take effect, and the count is unchanged
   * - ``CPL_POP`` on an empty queue
     - no effect
   * - ``CPL_POP`` acting in the cycle a completion is posted into an empty queue
     - the pop has no effect, and the posted record is the head
   * - a W1C write to ``EVENTS`` acting in the cycle the block sets the same bit, one cycle after its handshake
     - the bit stays set
   * - an AXI4-Lite read and write in the same cycle
     - both proceed, and the order is free, so a read of the register being written returns its old or its new value
   * - write responses of one job in any order
     - accepted in any order, because no two writes of a job overlap
   * - a read error and a write error in the same cycle
     - ``READ_ERROR`` is reported
   * - ``PAGE_PUSH_LO`` into a full ring
     - the push is dropped and ``EVENTS`` bit 4 is set
   * - ``PAGE_PUSH_LO`` in the cycle the job takes the head page
     - both take effect, and a push into a ring that was full is dropped
   * - ``PAGE_DISCARD`` in the cycle the job takes the head page
     - the job's take goes first, and the discard removes the page after it
   * - a W1C clear of ``EVENTS`` bit 3 or 5 while its condition holds
     - the bit stays set
   * - ``ABORT`` in the cycle an error response is accepted
     - the error code is posted
   * - ``ABORT`` while the job is running, one or more cycles before it accepts an error response
     - ``ABORTED`` is posted, because the abort came first
   * - ``ABORT`` in the cycle the job posts its completion, or in one of the two cycles before it
     - the completion is posted with its own status, and the abort has no effect
   * - ``ABORT`` in the cycle the engine takes a descriptor
     - the abort has no effect, and the job runs
   * - ``ABORT`` while the job is in its fetch or validation
     - ``ABORTED`` is posted without any memory access, unless the descriptor fails validation, in which case its validation code is posted
   * - ``ENABLE`` cleared in the cycle the engine takes a descriptor, or in the cycle before it
     - the descriptor is taken and its job runs to completion, and no further descriptor is taken
   * - paged build: ``ABORT`` while the job waits for a page
     - the AWVALID of the waiting write is never asserted, ``STATUS`` bit 1 and ``EVENTS`` bit 5 stop being set, and ``ABORTED`` is posted
   * - paged build: an abort within 32 cycles after the handshake of a ``PAGE_PUSH_LO`` or ``PAGE_DISCARD`` that puts a usable page at the head of the ring while the job waits
     - the order is free, so the job may have taken that page, possibly without writing it, and ``PAGE_COUNT`` after the completion tells you whether it did
   * - ``ABORT`` while the job is already ending after an error response
     - the error code is posted
