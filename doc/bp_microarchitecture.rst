Build-and-probe engine microarchitecture
========================================

The engine is a pipeline of eight units on one clock. The read manager turns a
source into beats of four 8-byte lanes, the shared hash unit adds a bucket number
to every lane, and the beats go to build in the build phase of a round and to
probe in its probe phase. Build inserts the tuples into bucket chains in the
table unit. Probe walks the chains and sends tokens to emit, which forms result
records and deferred tuples into 64-byte lines for the write manager. The
control unit holds the registers, the descriptor ring and the completion queue,
and sequences the phases and rounds.

.. code-block:: text

            AXI4-Lite                                        irq_o
                |                                              ^
      +---------v----------------------------------------------+-----+
      | lhj_bp_ctrl  registers, ring, completion queue, rounds       |
      +--+-------------+------------------+--------------------+-----+
         | read cmd    | phases, table no.|                    | close
   AR/R  v             v                  v                    v
  <-->+--------+  +--------+  +----------------+  +-------+  +------+ AW/W/B
      |lhj_bp_rd|->|lhj_hash|->| lhj_bp_build   |  |lhj_bp_|->|lhj_bp|<----->
      |chains,  |  |15 bits |  | lhj_bp_probe --+->| emit  |  | _wr  |
      |resume   |  +--------+  +---+--------+---+  +-------+  +------+
      +---------+                  |        |
                              +----v--------v----+
                              | lhj_bp_table     |
                              | heads, nodes,    |
                              | links, sweep     |
                              +------------------+

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Storage
   * - ``lhj_bp_ctrl``
     - register port, descriptor ring, completion queue, validation, round sequencer
     - ring 64 x 512 bits, completion queue 64 x 128 bits
   * - ``lhj_bp_rd``
     - the shared ``lhj_rd`` with segments, page-chain walk, header reads, resume point
     - the shared reorder buffer
   * - ``lhj_hash``
     - the shared hash unit with 15 bucket bits
     - none
   * - ``lhj_bp_build``
     - node allocation, lane linking, head read-modify-write, link and node row assembly
     - bank queues
   * - ``lhj_bp_table``
     - head table, node store, link array, sweep
     - see RAMs
   * - ``lhj_bp_probe``
     - probe contexts, head lookups, chain hops, key compare, tokens
     - context store
   * - ``lhj_bp_emit``
     - result records, deferred tuples, line packing, capacity limit, counts
     - line buffers
   * - ``lhj_bp_wr``
     - burst forming, staging, 16 writes in flight, error stop
     - staging buffer

Table layout
------------

The head table has sixteen one-port banks of 2,048 entries. Bucket ``b`` is entry
``b >> 4`` of bank ``b mod 16``. An entry holds a node number, a has-node bit, the
bucket's overflow flag and a 22-bit table number. The sequencer gives every round
a new table number, and an entry whose number differs reads as an empty bucket
with its flag clear, so a round never clears the table. The table is swept to
number 0 after every reset and before a number would be reused, and number 0 is
never current.

The node store holds 64-byte rows in sixteen banks. Node ``n`` of a build side
of ``B``-byte tuples sits in global row ``n / (64 / B)``, at byte
``(n mod (64 / B)) * B``, and the global row is interleaved over the banks. One
read of a row therefore gives a whole tuple of any size. Beside every node-store
bank is a link bank of the same 256 rows, which holds the 15-bit links of the
row's nodes. A hop reads the node row and the link row of one bank in one access.
The link of a node is the node inserted before it into the same bucket in the
round. The first node of a chain links to itself, which marks the end of the
chain without a separate bit.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Organization
     - Macros (ASAP7)
   * - head table
     - 16 banks of 2,048 x 39, one port
     - 16 x fakeram7_2048x39
   * - node store
     - 16 banks of 256 x 512, one port, written by 32-byte halves
     - 32 x fakeram7_256x256
   * - link array
     - 16 banks of 256 x 120, one port
     - 16 x fakeram_256x128
