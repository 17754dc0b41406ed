Build-and-probe engine interface specification
==============================================

The build-and-probe engine joins one pair of tables on equal keys: a build side
R of N tuples and a probe side S of M tuples. It reads R, keeps as much of it as
its on-chip node store holds in a hash table of bucket chains, then reads S and
writes one result record for every pair of a build tuple and a probe tuple with
equal keys. When R does not fit on chip, the engine joins it in rounds, and the
probe tuples that may still meet a later part of R are spilled to an overflow
area in memory between rounds. You submit a job as a 64-byte descriptor through
the AXI4-Lite registers and collect a completion record with the result count.

The engine is a block of its own (top level ``lhj_bp_top``). It reads the
partitioner's output in either layout: a dense array of tuples, or a chain of
pages as the partitioner's paged build writes them.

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
     - 48-bit address, 256-bit data, 4-bit ID
     - AXI4 write manager (AWID, AWADDR, AWLEN, AWSIZE, AWBURST, WDATA, WSTRB, WLAST, BID, BRESP)
   * - ``irq_o``
     - 1
     - level interrupt, active high
   * - ``TABLE_NUMBERS``
     - 2 to 2^22 - 1
     - table numbers used before the head table is swept again, 2^22 - 1 by default

Both AXI4 managers use only INCR bursts of 32-byte beats (AxSIZE = 5). Cache,
protection, QoS, lock and region signals are not provided, so the AXI4 defaults
apply. Data is little-endian: byte ``i`` of a beat is ``xDATA[8i+7:8i]``.
``TABLE_NUMBERS`` changes only how often the sweep described under Reset runs,
and you leave it at its default in a product. A small value lets a test reach
the sweep between rounds.

Registers
---------

All registers are 32 bits wide at 4-byte aligned offsets. Byte strobes are
honoured on read-write and write-one-to-clear registers. A write to ``SUBMIT``
or ``CPL_POP`` acts whatever its data and strobes. Reads of unassigned offsets
return zero, writes to read-only or unassigned offsets are ignored, and every
response is OKAY. The subordinate accepts the AW and W channels of a write in
any order and handles one write and one read at a time. AxPROT is ignored. The
handshake of a write is the later of its AW and W handshakes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4C484A42
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000, [31:24] major, [23:16] minor, [15:0] patch
   * - 0x008
     - ``BUILD_INFO``
     - RO
     - [3:0] largest bucket bits (15), [22:16] descriptor ring depth (64), [30:24] completion queue depth (64)
   * - 0x00C
     - ``CONTROL``
     - RW
     - [0] ``ENABLE``, reset 0, [1] ``ABORT``, write one, reads zero
   * - 0x010
     - ``STATUS``
     - RO
     - [0] busy: a job has been taken from the ring and has not yet posted its completion, [1] sweeping: the head table sweep is running
   * - 0x014
     - ``EVENTS``
     - W1C
     - sticky event bits, listed below
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - [2:0] one enable per ``EVENTS`` bit, reset 0, upper bits read zero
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
     - head record: [15:0] tag, [23:16] status
   * - 0x094
     - ``CPL_HEAD_ROUNDS``
     - RO
     - head record: rounds
   * - 0x098
     - ``CPL_POP``
     - WO
     - removes the head record, no effect when the queue is empty
   * - 0x0A0
     - ``CPL_HEAD_COUNT_LO``
     - RO
     - head record: result count, bits 31:0
   * - 0x0A4
     - ``CPL_HEAD_COUNT_HI``
     - RO
     - head record: result count, bits 63:32

The head record registers read zero when the queue is empty. The ``EVENTS``
bits are set by the block and cleared by writing one.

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

``irq_o`` is the OR of ``EVENTS & IRQ_ENABLE``. It is registered, so it follows a
change of either register one cycle later, and it rises two cycles after the
post of a completion that sets an enabled bit. A write of one to an ``EVENTS``
bit acts in the cycle after its handshake, and when the block sets the same bit
in that cycle, the bit stays set.

A register read takes its value after its handshake, so a read sees a change
up to two cycles before the change shows at ``irq_o``. For a completion posted
in cycle P, an ``EVENTS`` read whose handshake is in cycle P or later returns
the bits of that post, and a ``STATUS`` read whose handshake is in cycle P
returns bit 0 clear unless a later job has been taken. For a clear of ``EVENTS``
with its handshake in cycle H, a read whose handshake is in cycle H + 1 or later
returns the bit clear, and ``irq_o`` falls in cycle H + 3.

Descriptor
----------

A descriptor is 16 words, written to ``DESC0`` to ``DESC15``. Bits not listed are
ignored. A source is either a dense array of tuples at any byte address, or a
page chain given by the address of its first page.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [31:0]
     - build source address, bits 31:0
   * - 1
     - [15:0]
     - build source address, bits 47:32
   * - 2
     - [31:0]
     - probe source address, bits 31:0
   * - 3
     - [15:0]
     - probe source address, bits 47:32
   * - 4
     - [31:0]
     - build tuple count N (zero is legal)
   * - 5
     - [31:0]
     - probe tuple count M (zero is legal)
   * - 6
     - [2:0]
     - build tuple size B: 0 for 8, 1 for 16, 2 for 32, 3 for 64 bytes
   * - 6
     - [6:4]
     - probe tuple size P, coded as B
   * - 6
     - [8]
     - key width: 0 for 32 bits, 1 for 64 bits
   * - 6
     - [9]
     - bucket function: 0 for radix, 1 for multiply-shift
   * - 6
     - [10]
     - build source layout: 0 for a dense array, 1 for a page chain
   * - 6
     - [11]
     - probe source layout, coded as the build layout
   * - 6
     - [19:16]
     - bucket bits, 1 to 15
   * - 6
     - [29:24]
     - shift, 0 to 63
   * - 6
     - [31]
     - interrupt on completion
   * - 7
     - [31:0]
     - hash constant, bits 31:0
   * - 8
     - [31:0]
     - hash constant, bits 63:32
   * - 9
     - [31:0]
     - output address, bits 31:0 (64-byte aligned)
   * - 10
     - [15:0]
     - output address, bits 47:32
   * - 10
     - [31:16]
     - tag, returned in the completion record
   * - 11
     - [31:0]
     - output capacity in bytes, bits 31:0
   * - 12
     - [15:0]
     - output capacity, bits 47:32
   * - 13
     - [31:0]
     - overflow address, bits 31:0 (64-byte aligned)
   * - 14
     - [15:0]
     - overflow address, bits 47:32
   * - 14
     - [31:16]
     - overflow length in bytes, bits 47:32
   * - 15
     - [31:0]
     - overflow length, bits 31:0

A write to ``SUBMIT`` copies the 16 staging words into the next free slot of the
64-entry descriptor ring. The staging registers keep their values. A submit into
a full ring is dropped and sets ``EVENTS`` bit 2. Jobs run one at a time in
submission order, and a ring slot is freed when its job starts.

Engine control
--------------

Engine control is the partitioner's. The engine takes descriptors from the ring
only while ``CONTROL.ENABLE`` is set, which it is not after reset. Submits are
accepted and counted whatever the value of ``ENABLE``. A write to ``ENABLE``
acts from the second cycle after its handshake. Clearing it stops the engine
from taking further descriptors, and a job already taken runs to its completion.

The engine takes a descriptor in a cycle in which ``ENABLE`` is set, the ring
holds a descriptor, the completion queue has room and no sweep is running. The
job is running, and ``STATUS`` bit 0 is set, from the next cycle to the cycle
its completion is posted. The earliest take of the next descriptor is in the
cycle after that post.

Writing one to ``CONTROL.ABORT`` ends the running job through the same path as
an error response. The abort is registered before it reaches the read and write
managers. From the second cycle after the handshake no ARVALID or AWVALID of the
job is newly asserted. Addresses already presented complete with their W beats,
and every outstanding R beat and B response is accepted. The job then completes
with status ``ABORTED``, and the next descriptor runs as if the aborted job had
not been run. Writing ``ABORT`` while no job is running has no effect. The table
under "Where requests meet" places every other case.

Join
----

The key of a tuple is its first 4 bytes (32-bit keys) or first 8 bytes (64-bit
keys), little-endian, zero-extended to 64 bits. Both sides use the same key
width. The bucket of a tuple is

``b = (f(key) >> shift) & (2^bits - 1)``

where ``f(key)`` is the key in radix mode and the low 64 bits of
``key * constant`` in multiply-shift mode. A shift that moves every key bit out
gives bucket 0. The bucket function only spreads the work, and never changes
the result. When R and S are partitions of a larger pair of tables, choose a
shift or constant that does not reuse the partition bits, because every tuple
of a partition shares them and they would all fall into a few buckets.

The result of a job is one record for every pair ``(r, s)`` of a build tuple
``r`` and a probe tuple ``s`` of the job whose keys are equal. Duplicate keys on
either side give every pair, so a key that occurs ``x`` times in R and ``y``
times in S gives ``x * y`` records. A record is the ``B`` bytes of ``r``, then
the ``P`` bytes of ``s``, then zero bytes up to the record size
``rs = 2 * max(B, P)`` (16, 32, 64 or 128 bytes). Tuples are copied unchanged.

The records are numbered from 0 in an order that the engine chooses, and record
``i`` is written at ``out_addr + i * rs`` if ``(i + 1) * rs`` is at most the
output capacity. The count in the completion record is the number of records of
the job, written or not. With a capacity of zero the engine counts the join and
writes nothing.

Rounds and overflow
-------------------

The node store holds ``C = 262,144 / B`` build tuples (32,768 of 8 bytes, 4,096
of 64 bytes). A job with ``N <= C`` runs one round. A larger build side is joined
in rounds, and round ``r`` (from 0) holds the build tuples with index ``r*C`` to
``min((r+1)*C, N) - 1``, counted in source order.

The probe input of round 0 is S. In round ``r`` a probe tuple is matched against
the build tuples that round ``r`` holds. It is also deferred, that is written
to the deferred list of round ``r``, if some build tuple with index ``(r+1)*C``
or higher has the same bucket. The deferred list of round ``r`` is the probe
input of round ``r + 1``. A probe tuple is deferred at most once per round.
Round ``r + 1`` runs if ``N > (r+1)*C`` and the deferred list of round ``r`` is
not empty. So every pair of equal keys meets in exactly one round, and the
result does not depend on ``C``.

The deferred lists are written to two regions of the overflow area, alternately,
so a round never writes the region it reads. Let
``region = roundup(M * P, 64)``. Round ``r`` writes its deferred list at
``ovf_addr + (r mod 2) * region``, as a dense array of probe tuples, in an order
that the engine chooses. Each list can hold the whole probe side, so the
overflow area must be ``2 * region`` bytes. A round starts only after every
write of the previous round's deferred list has its B response. The overflow area is used only
when ``N > C``, and then the job fails validation unless its overflow length is
at least ``2 * region``.

Each round re-reads the build source from tuple ``r*C`` to the end, so a build
side of ``k*C`` tuples is read ``k(k+1)/2`` times over, and in later rounds
nearly every probe tuple is deferred. The rounds are meant for build sides a few
times larger than ``C``. Partition a larger build side again first.

Validation
----------

Before a job touches memory, its fields are checked in the order of the table.
The first failing check completes the job with its status code and no memory
access.

.. list-table::
   :header-rows: 1

   * - Check
     - Status
   * - bucket bits are 0 or above 15
     - 0x01 ``BAD_BITS``
   * - the build or probe tuple size code is above 3
     - 0x02 ``BAD_TUPLE``
   * - a page-chain source whose address is not 4 KB aligned
     - 0x03 ``BAD_PAGE``
   * - output address not 64-byte aligned
     - 0x04 ``BAD_OUT_ADDR``
   * - overflow address not 64-byte aligned
     - 0x05 ``BAD_OVF_ADDR``
   * - multiply-shift mode with an even constant
     - 0x06 ``BAD_HASH``
   * - a dense source range (count times tuple size from its address), the output range (capacity bytes from the output address) or the overflow range (overflow length from the overflow address) ends above 2^48
     - 0x07 ``BAD_RANGE``
   * - ``N > C`` and the overflow length is less than ``2 * roundup(M * P, 64)``
     - 0x08 ``BAD_OVERFLOW``

A range that ends exactly at 2^48 is legal, and an empty range never fails. A
job that passes validation with ``N = 0`` or ``M = 0`` reads and writes nothing
and completes with status OK, zero results and zero rounds. The sources, the
output range and the overflow area must not overlap. If they do, the job still
completes, with any status and result count. The contents of the output range
and the overflow area are then undefined, and no byte outside them is written.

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
     - 0x00 ``OK``, a validation code, 0x10 ``READ_ERROR``, 0x11 ``WRITE_ERROR``, 0x12 ``ABORTED``, 0x13 ``CHAIN_ERROR`` or 0x14 ``OUTPUT_FULL``
   * - rounds
     - the number of rounds the job started, zero for a validation failure or an empty side. A round counts as started when its build phase starts, so a job aborted in its fetch, its validation or a sweep before its first round reports zero. A job aborted as a round starts reports the number of rounds whose build source it began to read, or one more
   * - result count
     - the number of records for ``OK`` and ``OUTPUT_FULL``, zero otherwise

A job that runs to its end completes with ``OUTPUT_FULL`` when
``count * rs`` exceeds the output capacity, and with ``OK`` otherwise.
``OUTPUT_FULL`` sets ``EVENTS`` bit 1. A job starts only when the completion
queue has room for its record, so a record is never lost. Records are in job
order. You read the head record from ``CPL_HEAD_LO``, ``CPL_HEAD_ROUNDS``,
``CPL_HEAD_COUNT_LO`` and ``CPL_HEAD_COUNT_HI`` and remove it by writing
``CPL_POP``, which acts two cycles after its handshake. A record with ``OK`` or
``OUTPUT_FULL`` is posted only after every write of the job has its response.

Reads
-----

Each phase reads one source: the build source in the build phase of every
round, then the probe source in round 0 or the deferred list of the previous
round. The body reads of a dense source, and of each page of a chain, are
requested in increasing address order. Reads are INCR bursts of 32-byte beats
with ARLEN at most 15. Body reads use ARIDs 0 to 14, at most one outstanding
burst each, and page headers use ARID 15, at most one outstanding. Beats of
different ARIDs may be interleaved in any order, and beats of one ARID must
return in order. ``m_axi_rready_o`` is high from the third rising edge after a
reset is released, so read data is never stalled.

A dense source of ``n`` tuples of size ``T`` at ``a`` covers the bytes ``a`` to
``a + n*T - 1``. A burst never crosses a 512-byte boundary and never reads a
32-byte beat that holds no byte of the range, so the bytes read are exactly the
32-byte beats that overlap the range, each once per phase. In round ``r`` the
engine reads the build source from tuple ``r*C``.

Page chains
~~~~~~~~~~~

A page chain is the partitioner's paged layout. A page starts on a 4 KB
boundary and has a size of 4, 8, 16, 32 or 64 KB. Line 0 (the first 64 bytes)
of a page is its header, and tuple ``j`` of the page is at
``page + 64 + j * T``, so a page holds up to ``(page_size - 64) / T`` tuples.

.. list-table:: Page header, little-endian
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 7
     - address of the next page of the chain
   * - 8 to 11
     - tuples in this page
   * - 12 to 13
     - partition number, ignored by the engine
   * - 14
     - flags: bit 0 is set in the last page of the chain
   * - 15
     - page size code: 0 for 4, 1 for 8, 2 for 16, 3 for 32, 4 for 64 KB
   * - 16 to 63
     - ignored

The engine reads a header as one burst of two beats with ARID 15, then the
tuples that the header counts as body bursts (the same burst rules as a dense
range, for the bytes of those tuples), then the next page. When the chain continues
past the current page, it reads the next header as soon as the current one has
arrived, while the body of the current page is read. A chain ends when the count of the descriptor (or of the round)
has been read, in the middle of a page if need be and whether or not that page
is marked last. In round ``r >= 1`` the engine resumes the build chain at the
page that holds tuple ``r*C`` and reads that page's header again.

A chain is malformed, and the job ends with ``CHAIN_ERROR``, when a header that
the engine reads has a tuple count of zero or above the page's capacity, a size
code above 4, a page that ends above 2^48, or the last-page flag while fewer
tuples than the count have been read up to and including that page, or when the
chain continues to a next-page address that is not 4 KB aligned or at or above
2^48. In a later round, the header of the page where the build chain resumes is
also malformed when its count no longer reaches the resume point, which can only
happen if the page was changed during the job. A malformed
header is found in the fourth cycle after the cycle that accepts its first beat,
and the job then ends as after a read error accepted in that cycle.

Writes
------

The engine writes two streams: the result records of the job and, in each round
that defers probe tuples, the deferred list of the round. Each stream is
written in 64-byte lines in increasing address order. Writes are INCR bursts of
32-byte beats of at most 16 beats that never cross a 512-byte boundary.
Strobes are set for exactly the bytes written: the records whose index is below
the capacity limit (padding included) and the deferred tuples. No beat with
all strobes clear is sent. Every write lies in the output range or in the
region of the round's deferred list, and no byte is written twice in a job,
except a deferred region that a later round writes again.

Up to 16 writes are outstanding, each with a distinct AWID from 0 to 15. W beats
follow the order of their AW handshakes. Responses may return in any order, and
the block accepts them in any order. ``m_axi_bready_o`` is high from the third
rising edge after a reset is released.

Errors and abort
----------------

A read response other than OKAY ends the job with ``READ_ERROR``, a write
response other than OKAY with ``WRITE_ERROR``, and a malformed page header with
``CHAIN_ERROR``. From the cycle after the one that accepts the error response
no ARVALID or AWVALID of the job is newly asserted (for ``CHAIN_ERROR``, from the
cycle after the one in which the malformed header is found). An ARVALID or AWVALID
already asserted stays asserted until its handshake, and the W beats of every
accepted AW are sent. Every outstanding R beat and B response is then accepted.
The completion is posted after the last of them, with the code of the first
error, the number of rounds started and zero results. The next descriptor
runs as if the aborted job had not been run. An aborted job writes no byte
outside its output range and overflow area, but which of those bytes it wrote,
and their values, are not specified.

Reset
-----

Asserting ``rst_ni`` resets every register, empties the descriptor ring and the
completion queue and abandons the running job. The release of the reset is
synchronized inside the block by two flip-flops, so the block leaves reset at
the second rising clock edge after ``rst_ni`` rises and behaves as in reset
until then. While in reset no port accepts a transfer (``s_axil_awready_o``,
``s_axil_wready_o``, ``s_axil_arready_o``, ``m_axi_rready_o`` and
``m_axi_bready_o`` are low) and no valid output is asserted. The ready outputs
are registered, so they rise at the third rising edge after ``rst_ni`` rises.
Transactions outstanding at the reset are abandoned, so the memory system must
be reset with the block. The first AXI4-Lite transfer may be presented in the
first cycle after ``rst_ni`` rises, and it waits for the ready outputs.

After every reset the engine sweeps its head table, so that nothing written
before the reset, or left in the RAM at power-up, is taken for part of a later
job. ``STATUS`` bit 1 is set while the sweep runs, and no descriptor is taken until
it has ended. The sweep clears one row of every bank in each cycle, 2,048 rows
in all, and ends at a fixed time: counting the first rising edge of
``clk_i`` after ``rst_ni`` rises as edge 1, a ``STATUS`` read whose handshake is
at edge 2,052 or later returns bit 1 clear, and one at an earlier edge
returns it set. Registers can be read and
written, and descriptors submitted, during the sweep. The engine also sweeps
between two rounds or jobs once it has used ``TABLE_NUMBERS`` table numbers (one
per round), which changes only the timing.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - a submit whose handshake is one cycle before the cycle in which the engine takes a descriptor from a full ring
     - the submit is dropped, and a submit with its handshake in the take cycle or later is accepted
   * - ``CPL_POP`` acting in the cycle a completion is posted into a queue that is not empty, two cycles after its handshake
     - both take effect, and the count is unchanged
   * - ``CPL_POP`` on an empty queue
     - no effect
   * - ``CPL_POP`` acting in the cycle a completion is posted into an empty queue
     - the pop has no effect, and the posted record is the head
   * - a W1C write to ``EVENTS`` acting in the cycle the block sets the same bit, one cycle after its handshake
     - the bit stays set
   * - an AXI4-Lite read and write in the same cycle
     - both proceed in a free order, so a read of the register being written returns its old or its new value
   * - write responses in any order
     - accepted in any order
   * - a read error and a write error in the same cycle
     - ``READ_ERROR`` is reported
   * - a malformed header found in the cycle in which a read error is accepted
     - ``READ_ERROR`` is reported
   * - a malformed header found in the cycle in which a write error is accepted
     - ``CHAIN_ERROR`` is reported
   * - errors in different cycles
     - the code of the first is reported, a malformed header counting from the cycle in which it is found
   * - ``ABORT`` in the cycle an error response is accepted
     - the error code is posted
   * - ``ABORT`` while the job runs, one or more cycles before it accepts an error response
     - ``ABORTED`` is posted
   * - ``ABORT`` in the cycle the job posts its completion, or in one of the two cycles before it
     - the completion is posted with its own status, and the abort has no effect
   * - ``ABORT`` in the cycle the engine takes a descriptor
     - the abort has no effect, and the job runs
   * - ``ABORT`` while the job is in its fetch or validation
     - ``ABORTED`` is posted without any memory access, unless the descriptor fails validation, in which case its validation code is posted
   * - ``ABORT`` during the sweep between rounds
     - the sweep runs to its end, and ``ABORTED`` is then posted with the rounds already started, so the next job finds the whole table swept
   * - ``ENABLE`` cleared in the cycle the engine takes a descriptor, or in the cycle before it
     - the descriptor is taken and its job runs to completion, and no further descriptor is taken
