Build-and-probe engine microarchitecture
========================================

The engine is a chain of eight units on one clock. The read manager turns a
source into beats of four 8-byte lanes, and the shared hash unit adds a bucket
number to each lane. In the build phase of a round the beats go to build, which
inserts the tuples into bucket chains held by the table unit. In the probe phase
they go to probe, which walks the chains and sends tokens to emit. Emit turns the
tokens into result records and deferred probe tuples, packs them into 64-byte
lines, and the write manager writes the lines as bursts. The control unit holds
the registers, the descriptor ring and the completion queue, and runs the phases
and rounds of each job.

You will find what is seen at the ports in the
*Build-and-probe engine interface specification*. Types, widths and the helper
functions named here are declared in ``lhj_bp_pkg``, and the wiring is in
``lhj_bp_top``.

.. code-block:: text

                 AXI4-Lite                                      irq_o
                     |                                            ^
       +-------------v--------------------------------------------+---+
       | lhj_bp_ctrl   registers, ring, completion queue, sequencer   |
       +----+-----------------+--------------------------+------------+
            | read command    | phases, round, abort     | close
            v                 v                          v
  AR/R +-----------+  +----------+  +--------------+  +-----------+  +-----------+  AW/W/B
  <--->| lhj_bp_rd |->| lhj_hash |->| lhj_bp_build |  | lhj_bp_   |->| lhj_bp_wr |<------->
       +-----------+  +----------+  | lhj_bp_probe |->| emit      |  +-----------+
                                    +------+-------+  +-----------+
                                           |
                                    +------v-------+
                                    | lhj_bp_table |
                                    +--------------+

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Main storage
   * - ``lhj_bp_ctrl``
     - register port, descriptor ring, completion queue, validation, sequencer
     - ring and completion queue RAMs
   * - ``lhj_bp_rd``
     - the shared ``lhj_rd`` with its segment port, page-chain walk, resume point
     - reorder buffer RAM
   * - ``lhj_hash``
     - the shared hash unit with 15 bucket bits
     - output queue
   * - ``lhj_bp_build``
     - node allocation, lane linking, head read-modify-write, link rows, node halves
     - head queues, link window
   * - ``lhj_bp_table``
     - head table, node store and link array, sweep
     - head, node and link RAMs
   * - ``lhj_bp_probe``
     - contexts, head lookups, chain hops, key compare, held matches, tokens
     - context store, held matches, token queues
   * - ``lhj_bp_emit``
     - records, deferred tuples, capacity limit, counts, line packing, stream close
     - item queues, line queues
   * - ``lhj_bp_wr``
     - staging, burst forming, 16 writes in flight, error stop
     - staging RAM

Clock, reset and RAMs
---------------------

``lhj_rst_sync`` synchronizes the release of ``rst_ni``, and each unit gets the
synchronized reset. Control state is reset, RAM contents are not. For the head
table this matters, because a stale entry would read as part of the current
table, so the sequencer starts in a sweep of the table after each reset.

The RAMs sit behind ``lhj_ram_1p`` or ``lhj_ram_1r1w``. Read data appears two
cycles after the request, one cycle in the array and one in the output register,
and stays until the next read of that RAM. Arrays above 4,096 bits map to ASAP7
macros when ``LHJ_ASAP7_MACROS`` is defined, and to flip-flop arrays otherwise.
The one-port macros have no write mask, which shapes the node store and the link
array (see `Build`_).

Sequencer
---------

``lhj_bp_ctrl_seq`` holds the job (``bp_job_t``) from the take of a descriptor to
its completion and the round settings (``bp_round_t``) for each round. It drives
``phase_o`` and a one-cycle ``phase_start_o`` in the first cycle of each phase.
The top level turns the start of ``BP_PHASE_BUILD`` and ``BP_PHASE_PROBE`` into
the starts of the read manager, build, probe and emit.

.. list-table::
   :header-rows: 1

   * - Phase
     - Work
     - Ends when
   * - ``BP_PHASE_SWEEP``
     - the table writes all head entries as zero
     - ``sweep_done``, to ``IDLE`` after a reset and to ``BUILD`` inside a job
   * - ``BP_PHASE_IDLE``
     - none
     - ``ENABLE`` is set, the ring holds a descriptor and the completion queue has room
   * - ``BP_PHASE_FETCH``
     - one ring read, two cycles of RAM latency, then the job registers load
     - the job registers are loaded
   * - ``BP_PHASE_VALIDATE``
     - the three-stage check of ``lhj_bp_ctrl_check``
     - the check is done: a bad field or an empty side goes to ``POST``, a pending abort to ``ABORT``, and a good job to ``SWEEP`` when no table number is left, else to ``BUILD``
   * - ``BP_PHASE_BUILD``
     - rd reads the build source from tuple ``r*C``, build inserts
     - build pulses ``done_o``
   * - ``BP_PHASE_PROBE``
     - rd reads the probe input, probe walks the chains, emit writes
     - probe pulses ``done_o``
   * - ``BP_PHASE_SETTLE``
     - emit closes the deferred stream
     - the close line is taken and the write manager is idle, then to ``FINISH``, or to the next round through ``SWEEP`` or ``BUILD``
   * - ``BP_PHASE_FINISH``
     - emit closes the result stream
     - the close line is taken and the write manager is idle
   * - ``BP_PHASE_ABORT``
     - build, probe, emit, hash, rd and wr drop their work
     - all units have been idle for two cycles in a row and no sweep is running
   * - ``BP_PHASE_POST``
     - the completion record is pushed
     - one cycle later, to ``IDLE``

The idle flags of the units come from registers, so an idle flag seen once may
be a cycle stale. That is why the abort waits for two idle cycles, and why the
settle and finish phases look at the write manager's idle only from the cycle
after the close line has been taken.

Rounds
~~~~~~

A round begins when the sequencer enters ``BP_PHASE_BUILD``. In that cycle it
loads the round registers:

- the round number, counted from 0
- the table number, one above the last one used, or 1 after a sweep
- ``defer_addr``, the overflow address for even rounds and the base of region 1
  (overflow address plus ``roundup(M * P, 64)``, computed by validation) for odd
  rounds
- ``last_round``, set when the build tuples left are at most ``C``
- the build read command

A dense build source is read from tuple ``r*C``, which always lies ``r *
262,144`` bytes after the source address whatever the tuple size, so the
sequencer adds one to the address bits above bit 17 in each round instead of
multiplying. A chain source sets ``resume`` in the rounds after the first. At
the end of the build phase the read command is switched to the probe input: the
probe source in round 0, and in round ``r`` the region that round ``r - 1`` wrote,
with the deferred count of that round as its tuple count.

In ``BP_PHASE_SETTLE`` the sequencer records emit's deferred count. A further
round runs only when ``last_round`` is clear and that count is nonzero. The
completion record takes the result count in the cycle the finish phase ends,
and the number of rounds counts the build phases that started.

Table numbers
~~~~~~~~~~~~~

A head entry carries the table number of the round that wrote it, and an entry
of any other number reads as an empty bucket with its flag clear, so no round
clears the table. Number 0 is the swept value and is never current. Before a
round, when the last number used has reached ``TABLE_NUMBERS``, the sequencer
enters ``BP_PHASE_SWEEP`` and the round then takes number 1. After a reset the
number is 0 and the sweep runs first, so no descriptor is taken before the
table holds only number 0.

Aborts and errors
~~~~~~~~~~~~~~~~~

A write of ``CONTROL.ABORT`` is decoded in the cycle of its last AXI4-Lite
handshake and registered, so the sequencer sees it in the next cycle, a cycle
ahead of the other register writes. It counts only for a job that was running,
and not posting, in the handshake cycle (``abortable_q``). In fetch and
validation the abort is held until the check decides. In the build, probe,
settle and finish phases and in a sweep inside a job it raises ``abort_o`` at
once, except in the cycle the finish phase ends. In the abort phase and the
post phase it has no effect, so an earlier error keeps its code.

The top level ORs ``abort_o`` with the read error, the chain error and the write
error into ``abort_i`` of rd, hash and wr, so those three stop in the cycle the
error response is accepted. Build, probe and emit take ``abort_o`` alone, which
rises a cycle after an error, when the sequencer is in ``BP_PHASE_ABORT``. A read
error wins over a chain error, and both over a write error, in one cycle. An
error in the cycle an abort request arrives loses to the abort, because that
response came after the register write.

The sequencer withholds ``phase_start_o`` in a cycle in which it raises
``abort_o``, so no unit starts a phase that an abort meets in its first cycle.
An abort that meets a running sweep waits for the sweep to end, to avoid leaving
the table with a half-swept mix of numbers.

Streams between units
---------------------

The streams are valid/ready, with a payload that stays stable while it waits.

.. list-table::
   :header-rows: 1

   * - Stream
     - From, to
     - Contents
   * - tuple beats (``beat_t``)
     - rd to hash
     - four 64-bit lanes, ``lane_valid``, ``tuple_start``, ``last``
   * - bucket beats (``bucket_beat_t``)
     - hash to build or probe
     - the same beat with a 15-bit bucket per lane (field ``part``)
   * - head requests (``head_req_t``)
     - build to table, one per bank
     - read or write of one row, data on ``head_rdata_o`` two cycles after a read
   * - head reads
     - probe to table, one per bank
     - row, data two cycles later
   * - node and link writes (``node_write_t``, ``link_write_t``)
     - build to table, one per bank
     - a row with a mask of 32-byte halves, or a whole link row
   * - node reads
     - probe to table, one per bank
     - row, node row and link row two cycles later
   * - tokens (``token_t``)
     - probe to emit, two ports
     - context, kind (MATCH, DEFER or RETIRE), ``last``, build tuple
   * - context reads and returns
     - emit to probe, two ports
     - context number, probe tuple a cycle later, return after the last token
   * - lines (``wr_line_t``)
     - emit to wr
     - stream, ``close``, 64-byte aligned address, strobes, data

A tuple of B bytes fills B/8 consecutive lanes, and a 64-byte tuple spans two
beats. ``lane_valid`` is always a prefix, because a page body ends where its last
tuple ends and the next page starts in lane 0 of a new beat. The build and probe
phases never overlap, and the top level routes the bucket beats by phase, so the
table is written only by build and read only by probe. Token port ``p`` carries
the contexts whose number has ``p`` as its low bit.

Read manager
------------

``lhj_bp_rd`` contains the shared read manager ``lhj_rd``, built with
``SEGMENT_PORT = 1`` and ``BODY_SLOTS = 15``, and the page-chain walk in front
of it.

Segments
~~~~~~~~

In segment mode ``lhj_rd`` takes its stream as a list of segments, each an
address, a tuple count and a flag for the last segment of the read. A dense
read is one segment, given in the start cycle. A segment is captured into a
setup register of the walk (``lhj_rd_walk``), and the burst walk loads it once
all bursts of the segment before it have been presented. The shapes of up to four walked segments wait in
a queue for the drain, which realigns each segment from its start offset.
The last beat of each segment has a lane prefix, and the next segment starts in
lane 0, which gives the beat stream its lane masks. Only the last beat of the
last segment carries ``last``.

Body bursts use IDs 0 to 14. Each owns one 16-beat slot of the reorder buffer,
and a burst is presented only when its slot is free, so ``RREADY`` stays high.
The slot state and the reorder buffer are sized by ``BODY_SLOTS``, so the engine
carries 15 slots and 240 rows, and ID 15 is kept for page headers. The rest of
``lhj_rd`` is as in the partitioner, which the partitioner's microarchitecture
document (*Microarchitecture*, section *Units*) describes.

Header reads
~~~~~~~~~~~~

A header read is a two-beat burst with ID 15, given to ``lhj_rd`` on its side
port, which loads the AR register ahead of the burst walk. Its beats do not enter
the reorder buffer. The first beat is captured straight from the R channel and
the second is only counted. A flag set when the request is loaded and cleared by
the header's last beat keeps the next request back, so at most one header read
is outstanding even when the memory delays a header's second beat. The header
then passes three registered stages:

#. Capture of the next-page address, tuple count, last-page flag and size code.
#. Checks of the size code, the count against the page capacity and against the
   start index, the page end against 2^48, and the next address. The body
   address and the tuples available from the start index are formed here.
#. Comparison with the tuples still owed, and the resume test.

A bad header raises ``chain_error_o`` in the cycle after the first compare
cycle, which is the fourth cycle after the header's first beat, whatever the
state of the segment register, and rd stops as after an abort. Only the taking
of a good page waits for the segment register to be free. The page then becomes
a segment (all its available tuples, or the rest of the read when fewer are
owed), and when more tuples are owed the next page's header is requested. The
segment register frees only when ``lhj_rd`` has taken the previous segment, so
under backpressure from build or probe the next header request can wait.

A page's capacity is ``(page_size - 64) / B``, formed by shifts from the size
code. The page end check applies to each page whose header is read, the next
address check only when the chain continues.

Resume point
~~~~~~~~~~~~

On a chain read with ``build = 1``, rd counts down ``C`` over the tuples of each
page it decides. The page in which the count runs out, and the index of tuple
``C`` of the read within it, are recorded. A later read with ``resume = 1``
starts at that page with that start index. It re-reads the page header, and the
body starts at ``page + 64 + index * B``. The record is made relative to each
read, so round ``r`` records where round ``r + 1`` begins.

Hash unit
---------

``lhj_hash`` is the partitioner's unit with ``BITS_W = 15`` and ``out_t =
bucket_beat_t``. The bucket field keeps the partitioner's name ``part`` because
the unit writes both beat types. The top level gives it the probe tuple size in
the probe phase and the build tuple size otherwise, and the job's key width,
mode, bucket bits, shift and constant. Its four stages and its five-entry output
queue are unchanged.

Build
-----

Build takes one bucket beat into a held register and compares the buckets of
its four lanes with each other as it is taken. A beat advances when all head
queues have room for four updates and the link window has room. The advance does
three things in the same cycle: it allocates node numbers, queues one head
update per bucket of the beat, and places the node lanes into the next node half.

Node allocation
~~~~~~~~~~~~~~~

``start_i`` clears the node count and sets the room to ``C =
node_capacity(size)``. The tuple starts of a beat are numbered in lane order from
the node count. The first ``C`` tuples of the phase become nodes, and a later
tuple is a tail, which only sets its bucket's flag. Tails follow all nodes in
arrival order, so the node lanes of a beat (a 64-byte tuple's second beat
included) are a prefix.

Lane linking
~~~~~~~~~~~~

All tuples of one bucket in a beat are merged into one head update, carried by
the last of them (``head_update_t``). The update holds the oldest new node,
which takes the bucket's old head as its link, and the newest, which becomes the
new head. Each later node of the bucket in the beat links to the nearest earlier
lane's node, and these links are known at the advance. A bucket therefore needs
one read-modify-write per beat, whatever the number of its lanes.

Bank queues and read-modify-write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of the 16 head banks has an ``lhj_bp_build_bank`` with an ``lhj_mwq`` of 8
updates that takes up to four a cycle. A bank pops an update and reads its row in
the next cycle. The data arrives two cycles after the read, and the new entry is
written in that cycle:

- The old entry is empty unless its number equals the round's table number.
- The new entry takes the round's number, the old flag ORed with the tail bit,
  has-node ORed with the update's, and the newest node when the update has one.
- The oldest new node links to the old head, or to itself in an empty bucket.

A pop is refused while a read is in flight, so a bank runs two reads in
consecutive cycles and then their two writes, which is one read-modify-write
every two cycles. Only the second read of a pair can meet a pending write, that
of the first. When the two rows are equal, which is known when the second
update is popped, the update is marked ``forward`` and its old entry is taken
from the registered new entry of the first instead of the RAM.

Link rows
~~~~~~~~~

The links arrive in any order, from the 16 banks one cycle after their writes
and from the lane links one cycle after the advance. Because the link macros
have no write mask, ``lhj_bp_build_links`` collects them into whole link rows.
It holds a window of 16 rows, global node row ``n`` in entry ``n mod 16``, which
is also its link bank, with a present bit per node slot. The next row in order is
written, one row a cycle, once all its nodes are allocated and linked. The
last row of a phase may be partial and is written once the inputs have ended.

A beat is held while its nodes could fall outside the window. The check compares
the allocation row with the next row to write. It is registered to keep it off
the queue write enables, and it keeps three rows of margin because it is a beat
late and a beat moves the allocation by at most one row.

Node halves
~~~~~~~~~~~

Node ``n`` sits at byte ``n * B`` of the node store, so the store is the build
input laid out densely from byte 0, and node lanes go into it in arrival order.
Build keeps a 32-byte half in a register, adds the node lanes of each beat, and
writes a half to its bank once it fills. Half ``h`` of the store is global row
``h / 2`` and half ``h mod 2`` of that row, and a write sets only the mask bit of
that half. The last half of a phase is written when the inputs end. No node
write needs a read, and at most one half is written a cycle.

Build pulses ``done_o`` once the beat with ``last`` has advanced and the head
queues and bank pipelines, the link window and the node half are empty.

Table
-----

``lhj_bp_table`` owns the RAMs of the hash table and selects the user of each
bank port.

.. list-table::
   :header-rows: 1

   * - Array
     - Place of an item
     - Contents
   * - head table
     - bucket ``b`` in bank ``b[3:0]``, row ``b[14:4]``
     - ``{number, flag, has_node, node}``, 39 bits
   * - node store
     - node ``n`` in global row ``n >> (3 - s)``, bank ``row[3:0]``, row ``row[11:4]``, slot ``n mod (8 >> s)``
     - 64 bytes of build tuples, at byte ``slot * B``
   * - link array
     - beside the node row, same bank and row
     - eight 15-bit links, slot ``k`` at ``[15k +: 15]``

Here ``s`` is the build size code. A hop reads the node row and its link row in
one access and so gets the whole build tuple, whatever its size. The link of the
first node of a chain is its own number, which marks the chain end without a
separate bit.

On a head port the sweep comes first, then build, then probe. Each node and link
bank takes a build write or a probe read. The sweep writes zero to one row of
all 16 head banks per cycle, so it takes 2,048 cycles, and pulses
``sweep_done_o`` one cycle after the last row. Assertions check that the sweep,
the build side and the probe side do not use the table in the same cycle.

Probe
-----

Contexts
~~~~~~~~

Probe has 64 contexts. A probe tuple takes a free context, which holds the tuple
until emit returns it. The contexts are split into four groups by their low two
bits, and each group keeps one free context ready as a candidate, found by a
16-bit search and taken out of the free set while it waits. The tuples of a beat
take the valid candidates in rank order, and a beat waits until there are enough
candidates and the head queues it needs have room.

A 64-byte probe tuple takes its context with its first beat and starts its head
lookup with its second, so no token can leave before the whole tuple is stored.

The state of a context is kept in flip-flop vectors: free, waiting for a hop
(with the node and its bank), hop in flight, side token pending (DEFER or
RETIRE, and its ``last``), a token sent, and a held match (with its entry and
whether it is the last). ``lhj_bp_probe_context`` holds these vectors and
applies the events of each cycle to them. Each event of a cycle touches a
context in a different state, so no two meet on one context.

Context store
~~~~~~~~~~~~~

``lhj_bp_probe_store`` keeps the probe tuples in flip-flops, because a beat
writes up to four contexts in one cycle and neither RAM wrapper takes more than
one write. It has one 64 x 64-bit array per lane position, eight in all (the
upper four only for the second beat of a 64-byte tuple), each at the 4,096-bit
limit. A tuple stays in the lanes it arrived in, and the store keeps its start
lane and its first lane as the key. A key read for a hop slot and a tuple read
for emit both answer in the next cycle, and the tuple read rotates the tuple to
lane 0 and clears the bytes past ``P``.

Head slots
~~~~~~~~~~

A lookup goes into the queue of its head bank, an ``lhj_mwq`` of 8 per bank that
takes four a cycle. Four head slots read the table in each cycle. Slot ``k``
serves the banks whose number is ``k mod 4``, so the four reads of a cycle are
always in distinct banks, and it picks among them in turn. The entry is
registered in the cycle after it arrives, and the context acts on it in the next:

- A current entry with the flag set makes the context send a DEFER, marked last
  when the bucket has no node, and walk the chain once the DEFER is taken.
- A current entry with a node makes the context wait for its first hop.
- Any other entry frees the context at once.

Hop slots and waiting sets
~~~~~~~~~~~~~~~~~~~~~~~~~~

The waiting set of a node bank is the contexts that wait for a hop and whose next
node is in that bank. Each bank keeps one candidate from its set, picked by
``pick_context`` from a start that rotates past the last pick, so a long chain
gets no more than its share of the bank. A picked context leaves the waiting set
a cycle later and is masked for that cycle, which keeps the 64-wide search off
the path into the set. Four hop slots serve the banks as the head slots do, one
of banks ``k``, ``k + 4``, ``k + 8`` and ``k + 12`` each, and skip a candidate
whose token port queue holds four or more tokens.

A hop reads the node row and link row of its bank and the probe key of its
context. The key arrives a cycle after the read and the row a cycle after that,
and both are registered for the compare.

Key compare
~~~~~~~~~~~

``lhj_bp_probe_match`` selects the build tuple from the row by its slot, compares
its first lane with the probe key (64 bits, or the low 32 bits for 32-bit keys),
and reads the node's link from the link row. The node is the chain end when its
link equals its own number. The result (match, end, next node and build tuple)
is registered before probe acts on it, four cycles after the read.

Held matches and tokens
~~~~~~~~~~~~~~~~~~~~~~~

A walk holds back its latest match until it knows whether another follows, so
that most walks end on a MATCH marked last and need no RETIRE token. Each token
port has a hold buffer of eight 512-bit entries (``lhj_bp_probe_hold``). A hop
result acts as follows:

.. list-table::
   :header-rows: 1

   * - Result
     - No match held
     - Match held
   * - match, chain goes on
     - hold the tuple if an entry is granted, else send MATCH
     - send the held MATCH, hold the new tuple
   * - match, chain end
     - send MATCH, last
     - send the held MATCH, hold the new tuple as last
   * - no match, chain goes on
     - walk on
     - walk on
   * - no match, chain end
     - RETIRE, last, if a token was sent, else free the context
     - send the held MATCH, last

Each port can also send one side token a cycle. A held last match is released as
a MATCH marked last ahead of a pending DEFER or RETIRE, and both are picked from
a start that rotates past the last pick.

The hold buffer keeps up to four registered offers per port, each a free entry
that no other offer holds. The requests of a port in a cycle are granted its
valid offers in slot order. The offers are also kept in rank order in
registers of their own, so the token and context decisions of a hop result
start from registers after a rank and a select of four. A granted or empty offer is refilled in the next cycle by
a spare entry, found from the registers alone among the entries that are
neither held nor offered, so every free entry is offered while no more than
four are free. An entry released in a cycle can be offered from the cycle after
next.

A result whose token finds no room in its port queue is not lost. The context
goes back to its waiting set at the same node and reads it again, so the tokens
of a context keep their order. Each port has a token queue of 8 that takes up
to five tokens a cycle (four hop slots and the side token). It is split into two
queues that move together, so that neither array passes the 4,096-bit limit.

A context that sent no token is freed by probe. Otherwise emit returns it after
reading its tuple for the last token. Probe pulses ``done_o`` when the beat with
``last`` has been taken and all contexts are free.

Emit
----

Records
~~~~~~~

Emit takes a token from each port when its item queue has room for that token
and the one already in its stage, because the probe tuple arrives a cycle after
the take and cannot wait. In the take cycle it puts the context number on the
context read port. In the next cycle it forms the item and, for a token with
``last``, returns the context. An item is a record (the build tuple cut to
``B`` bytes, then the probe tuple cut to ``P`` bytes, then zeros up to
``rs = 2 * max(B, P)``), or for a DEFER the probe tuple alone. A RETIRE makes no item.
Each port queues four items, in two halves of 512 bits that move together.

Capacity and counts
~~~~~~~~~~~~~~~~~~~

The job start loads the number of records that fit, ``capacity >> log2(rs)``.
In each cycle the two ports take turns at going first. Results are numbered in
the order emit takes them, and once the capacity is used up they are counted
and dropped.

The numbers of results written, results taken and deferred tuples in a cycle
come late from the selection, so they are registered and applied to their counts
in the next cycle. The capacity register therefore still holds the results
written in the cycle before. Its zero and one tests compare its low two bits
with that registered number while its upper bits are zero, which gives the
selection the exact capacity left. The 64-bit result count adds in two 32-bit
halves, with the carry into the upper half a further cycle later. The counts
are read only after their stream has closed, and an assertion checks that they
have settled when the close line is taken. The deferred count restarts at each
probe start.

Packing
~~~~~~~

In each cycle the selection forms at most one chunk of up to 64 bytes per
stream. A chunk holds two records or deferred tuples when both fit in a line,
else one. A 128-byte record fills two chunks in consecutive cycles, and no other
result comes between them. The second item of a chunk always lands right after
the first, at a shift set by the job alone, which is formed beside the selection
instead of after it.

``lhj_bp_emit_pack`` keeps one open line per stream. It registers the chunk,
rotates it to the fill point and pushes a full line with all strobes set into a
four-line queue. The lanes that wrap past the line end open the next line. A
stream takes a chunk only while its queue has room for the lines that the chunk
in flight and the new one can push. The result stream starts at the output
address at the job start, and the deferred stream at ``defer_addr`` at each probe
start.

Streams and close
~~~~~~~~~~~~~~~~~

The two streams share one output register toward the write manager and
alternate when both have lines. A close from the sequencer waits until emit has
no token in its stages or items in its queues and the pack has no chunk in
flight. The pack then pushes its open line with strobes for its filled lanes and
``close`` set, or an empty line with ``close`` when nothing is open. Emit pulses
``close_done_o`` when the write manager has taken the close line. A partial
result line waits for its close across rounds, and emit counts that as idle.

Write manager
-------------

Staging
~~~~~~~

Each stream has a ring of 16 staged lines, two 512-byte blocks, in a shared 1R1W
staging RAM that holds the data and strobes of a line per row. Line ready
follows the stream of the offered line, so a full or closed stream holds back
only the lines of that stream. A line without a strobed byte is not staged, and only its
``close`` is kept. Lines taken during an abort are dropped.

Burst forming
~~~~~~~~~~~~~

As a line is staged, it is marked as joining the line before it when both lie in
one 512-byte block, the new line follows directly, and the new line's lower
half and the earlier line's upper half both have strobes. It is marked final
when it is the last line of its block or its upper half has no strobe. Inside a block the
compare uses only the low bits of the line number, which keeps a full-width
increment off the input path. The run of joined lines at the head of the ring is
offered as one burst once it is complete, that is once its last line is final, a
line beyond the run is staged, or the stream has closed. A run that starts on an
empty lower half or ends on an empty upper half is trimmed by one beat, so no
beat without strobes is sent.

An AW is loaded when a stream offers a burst, a slot is free and the AW register
is empty or leaving. Its data is then already staged. The streams alternate when
both offer. Each burst also enters a queue of 16 in AW order, from which a beat
reader reads one beat a cycle from the staging RAM into a four-beat queue that
feeds the W register. A staged line is freed when its last beat has been read.

Idle rule
~~~~~~~~~

``idle_o`` is high when no AW or W beat is pending, all slots are free and no
staged line can form a burst. The lines of an open stream that wait for their
block to fill may stay staged. The result stream stays open from round to round,
and without this rule the settle phase would wait for idle forever. A closed
stream refuses new lines, and keeps ``idle_o`` low, until its last line has an
AW.

Slots
~~~~~

There are 16 write slots. The lowest free slot is taken at the AW load and is the
AWID, and it is freed in the cycle its B response is accepted. ``BREADY`` rises
at the first clock edge after reset and stays high. ``error_o`` is high in the
cycle a response other than OKAY is accepted. No AW is loaded while ``abort_i``
is high, so no AWVALID rises after it. An AW already presented stays until its
handshake, the bursts in the queue still send their W beats, and the staged
lines without an AW are dropped.

Control
-------

Register port
~~~~~~~~~~~~~

``lhj_bp_ctrl_regs`` uses the register core ``lhj_regs_core`` that the
partitioner's register block uses, with three events. The core holds the
AXI4-Lite port ``lhj_axil_port``, the staging words, ``CONTROL``, ``EVENTS``,
``IRQ_ENABLE``, the interrupt and the ``SUBMIT`` and ``CPL_POP`` commands, and
``lhj_bp_ctrl_regs`` adds the identity, status and completion head registers of
the engine's register map. The port accepts AW and W in any order and handles one write
and one read at a time. A write reaches the registers in the cycle after its
last handshake, and ``SUBMIT`` and ``CPL_POP`` act one cycle after that. Only
``CONTROL.ABORT`` is decoded in the handshake cycle (see `Aborts and errors`_).
Read data is registered and returned two cycles after the AR handshake.

Ring and completion queue
~~~~~~~~~~~~~~~~~~~~~~~~~

The descriptor ring is the partitioner's ``lhj_ctrl_ring``, 64 descriptors in a
one-port RAM. A submit takes the port at once, because the staging words may
change after it, and a ring read in that cycle waits one cycle. Submits are at
least three cycles apart, so a read waits no longer.

``lhj_bp_ctrl_cpl`` keeps the two oldest records in flip-flops and the rest in a
1R1W RAM of 64 records. A post goes straight into the flops while nothing older
is in the RAM, and each pop starts a refill read that lands before the next pop
can come.

Validation pipeline
~~~~~~~~~~~~~~~~~~~

``lhj_bp_ctrl_check`` starts in the cycle after the job registers load and
reports three cycles later.

#. The field checks in priority order, the dense source sizes as shifts of the
   counts, the lines of one overflow region, whether ``N > C``, and the records
   that fit in the output capacity.
#. The low 24 bits of five 48-bit sums (build end, probe end, output end,
   overflow end and the base of region 1), and the overflow length against two
   regions.
#. The high bits with the carry, the range flags, and the base of region 1.

A range may end exactly at 2^48, so only an end with a lower bit set fails. The
first failing check gives the status, and the empty flag (a side with no tuples)
comes from the first stage.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Unit
     - Organization
     - Wrapper
     - Macros (ASAP7)
   * - head table
     - table
     - 16 banks of 2,048 x 39
     - one port
     - 16 fakeram7_2048x39
   * - node store
     - table
     - 16 banks of 256 x 512, written by 256-bit halves
     - one port
     - 32 fakeram7_256x256
   * - link array
     - table
     - 16 banks of 256 x 120
     - one port
     - 16 fakeram_256x128
   * - read reorder buffer
     - ``lhj_rd``
     - 240 x 256, 15 slots of 16 beats
     - 1R1W
     - 8 fakeregfile_128x64
   * - write staging
     - wr
     - 32 x 576, 16 lines of data and strobes per stream
     - 1R1W
     - 9 fakeregfile_128x64
   * - descriptor ring
     - ctrl
     - 64 x 512
     - one port
     - 2 fakeram7_64x256
   * - completion queue
     - ctrl
     - 64 x 128
     - 1R1W
     - 2 fakeregfile_128x64

The staging RAM uses 32 of the 128 rows of its register files, the
completion queue 64, and the reorder buffer 240 of its 256.

Queues and buffers
------------------

.. list-table::
   :header-rows: 1

   * - Queue or buffer
     - Unit
     - Depth
     - Entry
   * - segment queue
     - ``lhj_rd_walk``
     - 4
     - walked segment shape
   * - beat output
     - ``lhj_rd``
     - 1 register and 4
     - tuple beat
   * - hash output
     - ``lhj_hash``
     - 5
     - bucket beat
   * - head update queues
     - build
     - 16 x 8, four pushes a cycle
     - ``head_update_t``, 43 bits
   * - link window
     - build
     - 16 link rows
     - eight links and present bits
   * - head lookup queues
     - probe
     - 16 x 8, four pushes a cycle
     - context and row, 17 bits
   * - context store
     - probe
     - 64 contexts
     - eight lanes, start lane, key
   * - hold buffers
     - probe
     - 8 per port
     - 512-bit build tuple
   * - token queues
     - probe
     - 8 per port, five pushes a cycle
     - ``token_t`` in two halves
   * - item queues
     - emit
     - 4 per port
     - 1,024-bit record in two halves, stream
   * - line queues
     - emit
     - 4 per stream
     - ``wr_line_t``
   * - staging ring
     - wr
     - 16 lines per stream
     - line in the staging RAM
   * - burst queue
     - wr
     - 16
     - stream, ring entry, start half, length
   * - beat queue
     - wr
     - 4
     - W beat
   * - completion stage
     - ctrl
     - 2
     - completion record

Flow control
------------

Backpressure runs from the write port back to the read channel without dropping
anything:

#. A stream's staging ring fills, so wr refuses that stream's lines and emit's
   output register waits.
#. The pack line queue fills, the stream takes no chunks, and the item queues
   fill.
#. Emit stops taking tokens, probe's token queues fill, and the hop slots skip
   the contexts of a port with four or more queued tokens. Results that still
   find no room are read again later.
#. Contexts stop returning, the candidates run out, and probe holds its beat.
   In the build phase the head queues or the link window hold the beat instead.
#. The hash output queue fills, the read manager's output fills, its drain
   stops and frees no reorder slot, and no further AR is issued.

Read data itself is not stalled, because a burst is issued only into a free
slot of the reorder buffer.

Long paths
----------

The table lists the paths that are long by nature and how the RTL keeps each in
a cycle.

.. list-table::
   :header-rows: 1

   * - Path
     - Pipelining
   * - hash multiply
     - 16 x 16 digit products as written-out compressor trees in stage 1, reduction and the low 32-bit add in stage 2, the high add in stage 3, shift, mask and lane inheritance in stage 4
   * - build bucket compare
     - the 4 x 4 same-bucket matrix is formed as the beat is taken, off the path into the head queues
   * - head forwarding compare
     - the row compare is made at the pop and carried as a flag, so the write cycle only selects between the registered entry and the RAM output
   * - link window check
     - registered a beat late, with three rows of margin
   * - phase start and abort into the head queues
     - a head bank leaves its clear out of the pop, because the queue and the read stages clear anyway, so the write manager's idle, which the sequencer's phase start and abort wait on, reaches the queues only at their clear and not through their count
   * - context search
     - ``pick_context`` searches 64 contexts in two levels of eight, runs the search above the last pick and the full search side by side, and each bank keeps a registered candidate
   * - key compare
     - row, link row and key are registered, the tuple select and the 64-bit compare take one stage, and the result is registered before the context update
   * - held match grant
     - the offers are kept in rank order in registers, so a grant is a rank and a select of four, and a taken offer is refilled from spares found from the registers
   * - record rotation
     - the second item's shift is set by the job, and the pack rotates from a registered chunk
   * - capacity left and counts
     - the counts of a cycle are registered before the 48-bit decrement and the adds, and the result count adds in two 32-bit halves with the carry a cycle later
   * - write burst forming
     - the join compare uses the low bits of the line number, and the AW register loads only when empty or leaving
   * - header check
     - capture, check and compare in three registered stages
   * - validation ranges
     - each 48-bit sum in two halves over two cycles
   * - abort request
     - registered at the AXI4-Lite handshake, so no port path reaches the phase logic

The job settings that probe and hash use are copied into local registers that
follow the job a cycle late, which is safe because a phase starts several cycles
after the job is loaded.

Departures from the plan
------------------------

The RTL follows the engine's plan except in these places:

- Body reads use 15 IDs and the reorder buffer holds 15 slots, because a page
  header needs a separate ID to bypass the in-order drain.
- The next page header is requested when the current page is taken, not when
  its header arrives, because taking a page waits for the segment register.
- Hop requests wait as bits of the context state with one candidate per bank,
  not in per-bank queues, because a context waits for one hop at a time and a
  bit per context cannot overflow.
- The hop and head slots are tied to the banks of one residue mod 4, so the four
  reads of a cycle need no conflict check.
- Probe holds back each walk's latest match, so most walks end on a MATCH marked
  last and the two token ports carry few RETIRE tokens.
- Emit, not the write manager, drops the results past the capacity, because emit
  numbers the results and knows the capacity before a line is packed.
- The link array is written as whole rows of eight links from a window of 16
  rows, because the link macros have no write mask.
- Build ends when the last link row and node half are written as well as the
  last head, because probe reads all three.
- The end of a round and of a job are separate phases (settle and finish),
  which close a stream and wait for its writes, because the write manager
  holds a partial block until its stream closes.
