Test plan
=========

The top-level tests run the contiguous build of ``lhj_top`` in a cycle-level
C++ testbench. The testbench drives the registers through AXI4-Lite, serves
both AXI4 managers from a model of the HBM fabric, checks the AXI4 rules in
every cycle and compares every job with the reference model. Expected values
come from the model or from the descriptor alone, never from the design.
Targets are the figures of the requirements and are not adjusted to results.

Building and running
--------------------

You build the testbench from the repository root and run the list with the
runner, which ends with the line ``N passed, N failed``::

  make build/verilator/lhj_tb
  python3 dv/scripts/run_tests.py --binary build/verilator/lhj_tb --jobs 8

You run one test with ``build/verilator/lhj_tb --test uc3 --seed 1``. Every
test prints each submit and completion with its cycle, prints its figures, and
ends with a line that starts with ``PASS`` or ``FAIL``. A failure names the
job, the seed, the cycle and the first wrong transaction. Each line of
``dv/tests/tests.txt`` holds a test name and a seed, optionally followed by
plusargs, ``known``, ``rate`` or ``timeout=SECONDS``. A test marked ``known`` that
fails is reported without failing the run. A test marked ``rate`` is a long
measurement that the coverage run leaves out. The runner starts the tests with
the longest time limits first.

Checks on every job
-------------------

The protocol checker applies the rules of the Checks section of the testbench
README in every cycle of every test. The rules that matter most here are that
AR, AW and W hold until READY, that IDs are never reused while outstanding,
and that no ARVALID or AWVALID is newly asserted after an error response.

The block leaves reset at the second rising clock edge after ``rst_ni`` rises,
and its registered outputs first change at the third, so the cycle in which
``rst_ni`` rises and the next two are quiet. The checker fails a test when a
ready or valid output, or ``irq_o``, is high in any reset cycle or in those
three cycles. The first cycle of a reset is checked too, because the reset is
asynchronous, except in the first cycle of a run. From a random initial state
the synchronized reset can start low, and the simulator then resets the flops
behind it only at the first clock edge. From the fourth cycle every output may
be active, and RREADY and BREADY must be high.

After every job, the testbench checks the following:

* The completion record carries the tag, status and tuple count of the model.
* Every byte that the model predicts is written exactly once with its value,
  and no other byte has a strobe.
* No read or write is outstanding when the completion is seen.
* The read bursts are exactly the two passes over the input, and the second
  pass starts after the last beat of the first.
* The output holds the input multiset, each tuple lies in its partition's
  range in input order, and each write burst stays inside one partition or the
  metadata entries.

An aborted job is checked for its status and for writes outside its own output
and metadata ranges only. Every error test also enables the completion
interrupt and fails if an R or B handshake follows the rise of ``irq_o``, so the
completion must come after every outstanding response.

Measured figures
----------------

Every figure is measured against the fixed 120-cycle memory without
backpressure unless the table says otherwise. A test fails when its figure
misses the target.

.. list-table::
   :header-rows: 1
   :widths: 14 46 20 20

   * - Test
     - Figure and window
     - Job
     - Target
   * - ``uc1``
     - Scatter rate, the job length divided by the cycles of the window. The window opens at the AR handshake that starts the second pass, which is the first request after the bursts of the first pass have covered every input beat. It closes at the last W handshake of a burst addressed to the output array.
     - 262,144 uniform 8-byte tuples, 4,096 partitions
     - at least 3.4 tuples per cycle
   * - ``uc2_zipf``
     - Scatter rate with the window of ``uc1``
     - 262,144 8-byte tuples with Zipf 1.0 keys over 1,024 ranks, rank k in radix partition k - 1
     - at least 2.0 tuples per cycle
   * - ``fold_zipf_step9``
     - Scatter rate with the window of ``uc1``
     - 65,536 8-byte tuples with Zipf 1.0 keys 0 to 1,023, hashed into 1,024 partitions at shift 20 with the constants 0xcd5359aa4090327d and 0x33ed07ab03f0548b. Their partition step of 9 puts 54% of the tuples in one bank under the folded bank map and 22% under ``p % 8``.
     - at least 2.0 tuples per cycle for each
   * - ``uc3``
     - Share of written bytes in full aligned bursts. Every byte written with a strobe during the job counts, output and metadata alike. A burst is full when it has two beats, starts on a 64-byte boundary and sets all 64 strobes.
     - 262,144 uniform 8-byte tuples, 1,024 partitions
     - at least 97%
   * - ``uc5_wide``
     - Read share, the read beats of the scatter pass divided by the cycles from its first to its last R handshake, both included (read bytes over 32 bytes times cycles)
     - 32,768 uniform 64-byte tuples, 4,096 partitions
     - at least 90%, and printed without a target for the random 40 to 200 cycle memory
   * - ``credit_overhead``
     - Cycles that the block adds to each write credit loop, defined below
     - 6,000 uniform 64-byte tuples, 4,096 partitions, fixed 400-cycle memory
     - at most 6 cycles
   * - ``paged_zipf``
     - Paged rate, the job length divided by the cycles from the first AR handshake to the last W handshake of a data write, with header and directory writes left out
     - 65,536 8-byte tuples with Zipf 1.0 keys 0 to 1,023, hashed into 1,024 partitions at shift 20, on 16 KB pages
     - at least 2.0 tuples per cycle
   * - ``paged_zipf_bank``
     - Paged rate with the window of ``paged_zipf``
     - the job of ``paged_zipf`` with the hash constants 0x715584689c7fb499 and 0xfdd649f24780a6b1, which put 50% and 55% of the key weight in one fill bank if the bank is ``p % 8``
     - at least 2.0 tuples per cycle for each
   * - ``uc2_zipf_bank``
     - Scatter rate with the window of ``uc1``. The counting pass rate, from the first AR handshake to the last R handshake of the first pass, is printed without a target.
     - 65,536 8-byte tuples with Zipf 1.0 keys 0 to 1,023, hashed into 1,024 partitions at shift 20 with the two constants of ``paged_zipf_bank``, one job each
     - at least 2.0 tuples per cycle for each
   * - ``offsets_4096``
     - Metadata phase length on the metadata unit testbench, in cycles from the phase start to the last line that flush takes and to the done pulse. The bench answers each end offset six cycles after the request, as the cursor stage of hist does, and returns each write response after 120 cycles.
     - 262,144 uniform tuples, 4,096 partitions (512 lines)
     - an end offset taken in every cycle that hist offers one
   * - ``meta_4096``
     - Metadata phase length at the top level, in cycles from the last W handshake of a burst to the output array to the rise of ``irq_o`` that the job's completion raises. The test also prints the cycles from that W handshake to the first metadata AW handshake, from there to the last metadata B handshake, and from that to the rise of ``irq_o``.
     - 32,768 uniform 8-byte tuples, 4,096 partitions (512 metadata lines), with ``IRQ_ENABLE`` bit 0 set
     - none, the figure is printed
   * - ``zipf_bank_sweep``
     - Scatter rate in the steady window defined below, printed beside the rate with the window of ``uc1``, which has no target here
     - 64 jobs of 8,192 8-byte tuples with Zipf 1.0 keys 0 to 1,023, hashed into 1,024 partitions. There are 16 odd constants drawn from the seed, each run at shifts 0, 20, 28 (bits 28 to 37, across bit 32) and 52.
     - at least 2.0 tuples per cycle for each job
   * - ``paged_zipf_bank_sweep``
     - Paged rate in the steady window over the single pass, printed beside the rate with the window of ``paged_zipf``, which has no target here
     - the jobs of ``zipf_bank_sweep`` with 16,384 tuples each, on 16 KB pages, with the ring filled before the submit and kept filled
     - at least 2.0 tuples per cycle for each job

The steady window covers the middle three quarters of one read pass (the
scatter pass, or the single pass of the paged build). Let B be the number of
input beats. The window opens at the AR handshake of the burst that starts at
or after beat B/8 of the pass, and closes at the AR handshake of the burst that
starts at or after beat 7B/8. The rate is the number of tuples in the bursts
requested in between, divided by the cycles between the two handshakes. Reads
are never stalled, so the block requests input only as fast as it takes tuples
in, and what it holds ahead of that is about the same at both ends of the
window. The window leaves out the first read latency and the drain of the
partial lines at the end of the job. At 1,024 partitions those cost about 2,000
cycles whatever the job length, which is why the windows of ``uc2_zipf`` and
``paged_zipf`` need long jobs. The sweep jobs are kept short so that each
build's sweep takes about three minutes of processor time. A paged job takes a page
for nearly every partition, up to 1,024, and the testbench can push only one
page every four to eight cycles through the registers, so the paged jobs are
twice as long to keep the ring filled. A paged job fails as a setup error when
a poll of ``PAGE_COUNT`` in the window finds the ring empty.

Each list entry runs the 16 constants at one shift (``+shift+N``), and the
test prints every job's figure, the lowest and the jobs below the target.
``+constant+C`` runs one constant and ``+tuples+N`` sets the job length. For
example, this runs one job at the length of ``uc2_zipf``, where the steady
window and the window of ``uc1`` can be compared::

  build/sim/lhj_tb --test zipf_bank_sweep --seed 1 +shift+28 +constant+0x6775dc7701564f61 +tuples+262144

The credit overhead is measured where writes wait for credits. The 400-cycle
memory lets 64 credits carry one write in about 6.3 cycles, fewer than the input
supplies, so the block holds its 64 writes outstanding. The outstanding count is
the number of AW handshakes less the number of B handshakes. The overhead is the
sum of two means:

* The credit gap, taken for every B handshake that finds 64 writes
  outstanding, is the number of cycles from that handshake to the next AW
  handshake (zero when both fall in one cycle).
* The data lag, taken for every output write, is the number of cycles from its
  AW handshake to the cycle in which the fabric model holds both its AW and its
  last W beat, which is where the model starts the memory latency (zero when
  the data came first).

Both means are taken over the middle three quarters of the job's output writes,
from the AW handshake of write N/8 to that of write 7N/8 in AW order, where N is
the number of output writes. The test fails when fewer than 50 credit gaps fall
in that window, because the figure would then not describe a credit-bound loop.

Tests
-----

The use-case tests measure the targets above or check a use case that has no
figure.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Test
     - Contents
     - Covers
   * - ``uc1``
     - scatter rate at 4,096 partitions
     - use case 1, R6
   * - ``uc2_zipf``
     - scatter rate with Zipf 1.0 keys at 1,024 partitions
     - use case 2, R8
   * - ``zipf_bank_sweep``, ``paged_zipf_bank_sweep``
     - Zipf 1.0 at 1,024 partitions over 16 hash constants and 4 shifts on each build
     - use case 2, use case 4
   * - ``uc2_zipf_bank``
     - scatter and counting pass rates of hash-mode Zipf 1.0 jobs whose hot partitions share their three low bits
     - use case 2, review case B1
   * - ``uc2_single``
     - 30,000 tuples with every key in one partition, at 2, 1,024 and 4,096 partitions, for the last partition and a random one
     - use case 2
   * - ``uc3``
     - full aligned bursts at 1,024 partitions
     - use case 3, R9
   * - ``uc5_repartition``
     - 60,000 tuples at 4,096 partitions with about half of them in one partition. The second job reads that partition's output range, taken from the written end offsets, and partitions it at shift 12 with 6 bits.
     - use case 5
   * - ``uc5_wide``
     - read share of 64-byte tuples at 4,096 partitions
     - use case 5, R7
   * - ``credit_overhead``
     - block overhead in the write credit loop
     - R6

Each error test checks the status of the aborted job, the checker's rule on new
requests after the error, and that every outstanding response was accepted
before the completion. It then runs a clean job of the same tuple size and
partition bits, with half of the partitions empty, and checks it byte for byte.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Test
     - Contents
     - Covers
   * - ``error_count_pass``
     - SLVERR on the middle read burst of the count pass and DECERR on its last burst, so no write is issued
     - use case 6
   * - ``error_drain_write``
     - SLVERR on one of the last four output writes before the metadata, all issued after the last read beat. A clean run of the same job with fixed latency finds the write, and the test fails if the error lands elsewhere.
     - use case 6
   * - ``error_meta_write``
     - SLVERR on the first metadata line at 4,096 partitions and on the last at 32 partitions
     - use case 6
   * - ``error_aw_held``
     - AWREADY is held low during the scatter pass and the next B response is SLVERR while an AW waits. AWREADY returns 5 to 45 cycles later, and the held AW must be the only AW handshake after the error. Run with and without random backpressure.
     - use case 6, R5
   * - ``error_same_cycle``
     - an R beat and a B response, both with an error, in one cycle, reported as ``READ_ERROR``
     - use case 6
   * - ``abort_then_empty``
     - a write error mid-scatter with keys in a few partitions, then a job with keys only in their neighbours, so the partitions that were filling are empty. Run at 4,096 and 128 partitions.
     - R4
   * - ``paged_error_waiting``
     - paged build. A job of 40,000 tuples in 32 partitions gets four 4 KB pages on a fixed 1,500-cycle fabric, so it waits for a page with ``STATUS`` busy, ``PAGE_COUNT`` at 0 and reads and writes outstanding. The next R beat then carries SLVERR, and in a second job the next B response carries DECERR. No page is pushed. Each job must complete with ``READ_ERROR`` or ``WRITE_ERROR`` after every outstanding response, with ``PAGE_COUNT`` still 0, ``STATUS`` clear and writes only in its four pages and its directory. A clean job on new pages then passes ``lhj::check_paged``.
     - use case 6, paged build

Reset tests check that every ready, valid and ``irq_o`` output is low in every
cycle of the reset, including the first, because the reset is asynchronous.
After the release, an AXI4-Lite write and a read are presented together in the
first cycle and must complete once the block leaves reset. The memory ports
take no request from outside, so their first access after a reset is a
response accepted with RREADY or BREADY, which must be high in the first cycle
out of reset, and the first request of a job submitted at once.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Test
     - Contents
     - Covers
   * - ``reset_idle``
     - reset of the idle block with events, enables, staging words and two completions pending, then every register checked at its reset value, a second reset with a write and a read of one staging word in the first cycle, and a clean job
     - use case 6, resets
   * - ``reset_traffic``
     - reset in the count pass, in the scatter pass and in the metadata writes, each at a cycle with a request presented and with a second job in the ring. The registers are checked, no request may follow for 300 cycles, and a clean job runs.
     - use case 6, resets
   * - ``reset_mid_job``
     - reset at a random point of a job and a register write in the first cycle after the release
     - use case 6, resets
   * - ``reset_window``
     - First a check of the checker alone. It is fed a reset and its release with one ready or valid output or ``irq_o`` high, and must fail on it in the first and last reset cycle and in the three cycles from the rise of ``rst_ni`` and pass it in the fourth. It must fail on RREADY low in the fourth cycle. Then four resets of the block, each followed by a write and a read of one staging word presented together 0, 1, 2, 3 and 4 cycles after the rise, of which the first handshake must come in the fourth cycle from the rise or in the cycle presented if later, and which must complete with the reset value or the new value read, and a fifth reset followed at once by a job (a zero-length job in the paged build, which writes its directory only). The cycle of each handshake, of the first AR and AW and of the rise of RREADY and BREADY is printed, and RREADY and BREADY must rise in the fourth cycle from the rise. Run on both builds.
     - resets
   * - ``cpl_full``
     - 128 small jobs without a pop. Jobs 64 and 65 wait while the completion queue is full, with ``STATUS`` busy clear and none of their input read. The ring then fills, one more submit is dropped and sets ``EVENTS`` bit 2, job 64 runs only after a pop, and all 128 records come in order.
     - ring wrap with completions unread
   * - ``irq_sources``
     - each ``EVENTS`` bit set alone, held low by its clear enable while the other enables are set, raising ``irq_o`` when enabled, kept by clearing the other bits and cleared by writing one
     - registers
   * - ``paged_irq_sources``
     - paged build. ``EVENTS`` bits 3 (ring below ``PAGE_THRESHOLD``), 4 (push into a full ring) and 5 (an 8 KB job behind a 4 KB head page) are each set alone, keep ``irq_o`` low while their enable is the only one clear, and raise it when enabled. A clear of bit 3 or 5 while its condition holds leaves the bit and ``irq_o`` set, and a clear once the condition is gone drops ``irq_o``. The waiting job and a clean job then pass ``lhj::check_paged``.
     - registers, paged build
   * - ``status_busy``
     - ``STATUS`` busy polled during a job, set in every poll between the first read and the last write response, and clear when idle
     - registers

The engine control tests write ``CONTROL`` and run on both builds. A test
whose name starts with ``paged_`` runs the same steps on the paged build, where
it feeds the free-page ring and checks jobs with ``lhj::check_paged``. The
harness sets ``ENABLE`` before the first submit after each reset unless a test
clears ``Harness::auto_enable``, so the other tests run unchanged.

An abort test runs job A with the completion interrupt enabled and takes the
rise of ``irq_o`` as its completion. It presents the ``ABORT`` write (``ENABLE``
and ``ABORT`` both set) with AW and W together at a cycle found from the ports
alone, and records the handshake. Every aborted job must meet these checks:

* The record carries ``ABORTED`` (or the code that the table "Where requests
  meet" gives) with a count of zero, and ``EVENTS`` bits 0 and 1 are set.
* No ARVALID or AWVALID of the job is newly asserted from the second cycle
  after the write handshake, and no read or write of the job is open when
  ``irq_o`` rises.
* ``irq_o`` rises at most 18 cycles after the later of the abort (the write
  handshake or the first error response, whichever came first) and the last R
  or B handshake. That is the bound of 16 cycles for the post, plus one cycle
  for ``EVENTS`` and one for the registered ``irq_o``.
* Every byte written lies in the job's output range or metadata entries, at
  most once (contiguous), or in the pages it took and its directory (paged).
  The pages taken are the pushed pages less ``PAGE_COUNT``.

The next job must then match the model byte for byte and pass the four
invariants (contiguous) or ``lhj::check_paged`` (paged). The expected record
comes from ``lhj::abort_model`` for the point where the abort landed, and the
order of jobs from ``lhj::Engine``. A test keeps going after a broken rule on
requests or on the bound, prints each one as a finding, and fails at its end
with the first.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Test
     - Contents
     - Covers
   * - ``abort_phases``
     - contiguous build, fixed 120-cycle fabric, 20,000 8-byte tuples at 4,096 partitions, with a second job submitted behind each aborted one. The abort is placed in the count pass (a random share of the input beats received), in the prefix (the cycle after the last beat of the first pass, before any AR of the second), in the scatter pass (beats of the second pass received and an output AW seen), in the drain (every beat received, one to eight output AWs after it, no metadata AW), in the settle (0, 1, 2, 3, 6 and 12 cycles after the last output AW of a 4,000-tuple job, whose count comes from a clean reference run) and in the metadata writes (after one to 64 metadata AWs). Each phase is confirmed from the counts at the handshake, so a trial that misses its phase fails. An abort in the count pass or the prefix must leave no write at all, and one in the scatter pass or the drain no metadata write.
     - engine control
   * - ``paged_abort_phases``
     - paged build. 20,000 8-byte tuples at 128 partitions on 4 KB pages, aborted in the pass, in the drain and in the directory writes. A job given four pages waits on the empty ring, and one behind an 8 KB page waits with ``STATUS`` bit 1 and ``EVENTS`` bit 5 set, each found as 400 cycles without an AW while ``STATUS`` is busy. After the abort ``STATUS`` reads zero, a cleared ``EVENTS`` bit 5 stays clear, a page pushed after the abort gets no write, and the 8 KB page is still at the head.
     - engine control, paged build
   * - ``abort_fetch``, ``paged_abort_fetch``
     - a reference job gives the first ARVALID after the ``SUBMIT`` handshake. ``ABORT`` is then handed over at every offset from the ``SUBMIT`` handshake to two cycles past that read, one job per offset. An abort before the take leaves the job ``OK``, and every later one gives ``ABORTED``, so the outcome may change once. An abort two or more cycles before the reference's first read must give ``ABORTED`` without any memory request, and at least one offset must do so. A job aborted without memory requests takes no page.
     - engine control
   * - ``abort_invalid``, ``paged_abort_invalid``
     - descriptors failing with ``BAD_BITS``, ``BAD_META_ADDR`` and ``BAD_RANGE``, each held in the ring with ``ENABLE`` clear and a zero-length job of 16 partitions behind it. A run without ``ABORT`` gives the post of the invalid job (from ``irq_o``) and the first write of the job behind it, both counted from the handshake of the ``ENABLE`` write that starts them. ``ABORT`` is then written at every offset from that handshake to 8 cycles past the post, and at 2 cycles before to 2 after the first write, one pair of jobs per offset. The invalid job must complete with its validation code and make no memory request. The job behind it must complete ``OK`` when the abort came in or before the post, and ``ABORTED`` when it came at or after its first write, and its outcome may change once along the sweep. An aborted second job must newly assert no request from the second cycle after the handshake, and have no read or write open at its completion. Because only a live abort ends the second job, an ``ABORT`` that the block ignores fails the test.
     - engine control
   * - ``abort_idle``, ``paged_abort_idle``
     - ``ABORT`` with no job, and again right after a completion, leaves ``STATUS``, ``CPL_COUNT`` and ``EVENTS`` at zero and makes no request, and a clean job follows. With ``ENABLE`` clear, ``ABORT`` leaves two waiting descriptors in the ring, and they complete ``OK`` in order once ``ENABLE`` is set.
     - engine control
   * - ``abort_meet_error``, ``paged_abort_meet_error``
     - a timed SLVERR on an R beat in the first quarter of the input, then a timed DECERR on a B response once 50 output writes are issued (the write responses are held for 40 cycles and the error goes out on the first one released). For each, ``ABORT`` is planned 3 cycles before the error to 3 after, with four more trials in its cycle. The offset is measured on the ports in every trial. ``ABORT`` before the error gives ``ABORTED``, and in its cycle or later the error code. At least two trials of each kind must meet the error in one cycle.
     - engine control
   * - ``abort_after_error``, ``paged_abort_after_error``
     - a 4,000-tuple job with a timed SLVERR on an R beat of the scatter pass (the pass in the paged build) and a zero-length job of 16 partitions behind it. ``ABORT`` comes 1, 2, 16 and 64 cycles after the error, at -3 to +3 cycles from the post that the previous trial gives, and one cycle after the first write of the job behind. A timed DECERR on a B response, placed as in ``abort_meet_error``, is followed by ``ABORT`` 1 and 64 cycles later, at -2, 0 and +2 from the expected post, and after the next job's first write. The job with the error must complete with its code within the bound, measured from the error. The job behind it must complete ``OK`` when the abort came in or before the post of the first, and ``ABORTED`` when the abort followed its first write. The offsets from the post are measured on ``irq_o``, and along them the outcome of the second job may change once. An ``ABORT`` that the block ignores leaves the second job ``OK`` after its first write, which fails the test.
     - engine control
   * - ``abort_meet_post``, ``paged_abort_meet_post``
     - zero-length jobs on a fixed 40-cycle fabric whose write responses are held and released one per cycle, as in the meeting tests. A ``CPL_POP`` swept from -4 to +32 cycles after the last response finds the pop that meets the post as the last offset that leaves the record, and the post is two cycles after that pop's handshake. In every trial of the sweep ``irq_o`` must rise exactly two cycles after the post, which the random regression relies on to find the post. ``ABORT`` is then handed over from 4 cycles before the meeting pop's offset to 3 after, and four more times at that offset. An abort three or more cycles before the post gives ``ABORTED``, and one in the two cycles before it, in its cycle or later leaves the job ``OK``.
     - engine control, C2
   * - ``abort_phase_start``
     - contiguous build, fixed 120-cycle fabric. A 2,048-tuple job of 16 partitions whose input ends on a 512-byte boundary, so the 16 beats of the last burst of the count pass arrive back to back and its last beat is known 15 cycles ahead. A reference run gives the first read of the scatter pass. ``ABORT`` is then handed over at every offset from one cycle before the last beat to one cycle after that read, with a 256-tuple job behind each aborted one. The scatter pass starts after the last beat and no later than its first read, so one trial meets its first cycle. The test cannot see which from the ports, and ``AbortScatterStart_C`` marks it in ``make coverage``. Every trial must end ``ABORTED`` within the bound with no write, no read of the scatter pass may be newly presented from the second cycle after the handshake, and the last beat and the first read of every trial must fall where the reference put them.
     - C3
   * - ``abort_oldest_last``
     - contiguous build, fixed 120-cycle fabric, with the mode that returns the oldest read burst last and the first burst of a 20,000-tuple count pass held until the test releases it. Once the other 15 bursts have returned, three trials follow: ``ABORT`` while the burst is held, which is released 32 cycles later, ``ABORT`` one cycle before the last beat of the burst, and SLVERR on that last beat with ``ABORT`` a cycle later. The fabric's records must show, at the abort or the error, that the first burst was open and the 15 younger ones had returned, and that it returned last. Each trial is checked as in ``abort_phases`` (status, no new request, the bound from the last R beat, no write, a clean job behind it), and the job must issue no read burst beyond the 16.
     - C4
   * - ``paged_abort_push``
     - paged build, fixed 120-cycle fabric. A 2,000-tuple job of 32 partitions given four 4 KB pages waits on the empty ring, found as 400 cycles without an AW with ``STATUS`` busy and ``PAGE_COUNT`` at 0. A planned ``PAGE_PUSH_LO`` of a 4 KB page ends the wait, and ``ABORT`` follows 1 to 32 cycles after its handshake (the earliest handshake the register port allows is 3 cycles after it), one job per offset. Seven more jobs wait behind an 8 KB head page with ``STATUS`` bit 1 set, and a ``PAGE_DISCARD`` puts a 4 KB page at the head, with ``ABORT`` 1 to 32 cycles later. Each job must end ``ABORTED`` within the bound, with ``STATUS`` clear after it and writes only in the pages it took, which are the pages pushed less ``PAGE_COUNT``. Whether it took the new page, and whether it wrote it, is printed per offset, since the order is free. A clean job runs after every eight trials and at the end.
     - C5
   * - ``enable_hold``, ``paged_enable_hold``
     - ``CONTROL`` reads zero after reset. Four jobs and a rejected one, submitted with ``ENABLE`` clear, wait for 2,000 cycles with ``RING_COUNT`` at 5, ``STATUS`` and ``CPL_COUNT`` at zero and no memory request. One write of ``ENABLE`` with ``ABORT`` starts them, ``CONTROL`` then reads 1, and the jobs complete in submission order. Three more jobs are held the same way after ``ENABLE`` is cleared.
     - engine control
   * - ``enable_clear``, ``paged_enable_clear``
     - ``ENABLE`` is cleared once the first of three jobs has issued its first read, with the other two submitted. The first job completes ``OK``, the others wait for 2,000 cycles with ``RING_COUNT`` at 2 and no read of their input, and both run in order once ``ENABLE`` is set. A write of ``ABORT`` with ``ENABLE`` clear then ends a running job with ``ABORTED`` and holds the job behind it until ``ENABLE`` is set again.
     - engine control
   * - ``enable_meet_take``, ``paged_enable_meet_take``
     - zero-length jobs held on their write responses behind a full ring, as in ``meet_submit_take``. A submit swept from -4 to +32 cycles after the last response finds the last offset that the full ring drops, which is one cycle before the take. ``ENABLE`` is then cleared from 4 cycles before that offset to 3 after, and four more times at it. A clear two or more cycles before the take leaves the next descriptor in the ring, and one a cycle before the take or later lets it be taken and run, with no further descriptor taken for 500 cycles. Every job completes in order, and no dropped descriptor runs.
     - engine control
   * - ``enable_clear_take``, ``paged_enable_clear_take``
     - fixed 40-cycle fabric. A zero-length job is held on its write responses while a 256-tuple job and a zero-length job wait in the ring, and the responses are released one per cycle. A run without a write gives the post (from ``irq_o``) and the first read of the job at the take. ``ABORT`` with ``ENABLE`` kept set is then handed over from two cycles before the post until it has ended that job three times. The first offset that gives ``ABORTED`` is the cycle after the take, and two more aborts in the cycle of the take and two in the cycle after it must repeat the outcome. ``ENABLE`` is then cleared from 4 cycles before the take to 3 after, four more times one cycle before it and twice two cycles before it. A clear up to two cycles before the take must leave ``RING_COUNT`` at 2, ``STATUS`` busy clear and no memory request, with ``PAGE_COUNT`` unchanged in the paged build, and a later clear must let the engine take the job, which makes its first read and, while its responses are held, leaves ``RING_COUNT`` at 1 and ``STATUS`` busy set. No further descriptor may be taken for 500 cycles, and once ``ENABLE`` is set again every job must complete in order and match the model. The post must fall where the reference put it in every trial.
     - engine control, C2

The remaining tests of the list cover the functional corners.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Test
     - Contents
     - Covers
   * - ``smoke``, ``regs``, ``irq``
     - identification, register access rules, ``CONTROL`` at its reset value and reading zero in bit 1, events and the interrupt
     - registers
   * - ``zipf``
     - Zipf 1.0 keys hashed into 1,024 partitions and a single-key job, rate printed
     - use case 2
   * - ``sweep_format``, ``sweep_bits``, ``sweep_shift``, ``sweep_addr``
     - every tuple size, key width, mode, partition bits, shift and input offset
     - parameter sweeps
   * - ``short_job``, ``empty_parts``, ``one_bit``, ``straddle32``, ``zero_length``
     - short jobs off a 32-byte boundary, empty partitions, one radix bit, hash bits across bit 32, zero length
     - corner cases
   * - ``paged_full_pages``
     - paged build, every page size and tuple size. Partitions of exactly two full pages of tuples, one tuple fewer, one tuple more and a single tuple sit beside four empty partitions, in a random order, so that a chain can end on a full page. The directory counts and page counts must match the model.
     - tuple counts derived from the page count
   * - ``fold_neighbours``, ``fold_consecutive``
     - partitions p and p + 1 that share a bank under the folded bank map, each with a held head or a partial tail, at 6 to 12 bits, and 4,096 partitions with consecutive radix keys starting at partitions 0, 2 and 5, with the scatter rate printed
     - bank map
   * - ``slot7``, ``slot6_16b``
     - two lanes of one partition crossing a line end
     - R1
   * - ``wrap``
     - 1 and 2 bits over 20,000 tuples
     - R2
   * - ``meta_guard``
     - guard regions around small metadata arrays
     - R10
   * - ``region_end``
     - 3-tuple jobs at the end of a mapped region
     - R11
   * - ``backpressure``, ``back_to_back``, ``mixed``
     - random latency and backpressure, twelve jobs at once, random jobs from a random initial state
     - fabric model
   * - ``invalid_desc``, ``ring_wrap``
     - every validation code and its order, ring wrap with completions unread
     - registers, ring wrap
   * - ``write_error``, ``read_error``
     - error responses at random points of a job
     - use case 6

The meeting tests place two requests in one cycle and check the outcome that
the table "Where requests meet" of the interface specification gives. Because
the ports do not show the internal cycle of a completion or a take, each test
finds it first. The fabric withholds the write responses of a zero-length job
and releases them one per cycle, so the job completes a fixed number of cycles
after its last response. The test hands a register write over at an offset from
that response and sweeps the offset from -4 to +32 cycles, one job per offset.
The outcome changes at the offset where the write and the completion or take
act in the same cycle, and the test fails when it finds no change or a second
one. It then meets the event again at that offset and prints how often it did.
The last response and the write handshake are checked on the ports in every
trial, so a trial that misses its planned cycle fails.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Test
     - Contents
     - Covers
   * - ``meet_pop_post``
     - ``CPL_POP`` at every offset with the queue empty. A pop up to the cycle of the post finds the queue empty and leaves the record, and a later pop removes it. Twelve more pops at the last offset that leaves the record meet the post with 1 to 3 records waiting, and each must leave ``CPL_COUNT`` unchanged with the next record at the head.
     - ``PopMeetsPost_C``
   * - ``meet_set_clear``
     - a clear of ``EVENTS`` bit 0 at every offset around a completion that asks for an interrupt. The last offset that leaves the bit set meets the completion, and four more clears there must leave the bit and ``irq_o`` set.
     - ``SetMeetsClear_C``
   * - ``meet_submit_take``
     - submits into a full ring at every offset around the take of the next descriptor. The submits up to one offset are dropped with ``EVENTS`` bit 2 set and ``RING_COUNT`` at 63, and every later one is accepted. Four more submits at the last dropped offset must be dropped. The test does not locate the take itself, which the interface places one cycle after that offset, and ``enable_clear_take`` finds it from the ``ABORT`` rows. With three descriptors waiting, submits from 24 cycles before the take to 4 after, and four more at the take, must all be accepted. Every job completes in order, and no dropped descriptor runs.
     - ``DropWhileRead_C``, ``ReadHeldOff_C``
   * - ``meet_merge``
     - 8- and 16-byte tuples in 256 to 1,024 partitions of zero to three tuples each, so the drain writes lines that several partitions share. The test counts full 64-byte bursts with tuples of two or more partitions and bursts with three or more, and fails when eight jobs give none of either.
     - ``MergeToFullLine_C``, ``MergeChain_C``
   * - ``paged_meet_discard``
     - paged build. A job of one partition starts with 4 KB pages A and B in the ring and takes A for its first line. A reference job without a discard gives the cycle of that first write, and one ``PAGE_DISCARD`` per job is handed over at each offset from 48 cycles before it to 2 after. A discard before the take removes A, so the job writes into B, and a later one removes B. The first offset where the job keeps A meets the take, and four more discards there must leave the job on A with B removed. The chains of every job are checked with ``lhj::check_paged`` against the ring order without the removed page.
     - ``DiscardMeetsTake_C``
   * - ``paged_close_burst``
     - paged build. 64-byte tuples sent round robin to 1,024 partitions on 4 KB pages, so every partition closes its first page within the same pass, with the ring filled before the submit and every ready held high with a probability of 0.4. The job must complete with the model's count, and its chains, headers and directory must pass ``lhj::check_paged``.
     - header pile-up with every channel throttled
   * - ``paged_lines_held``
     - as ``paged_close_burst`` at 1,024 partitions, with only the write channel throttled. AWREADY and WREADY are high with a probability of 0.3 and half of the ready write responses are withheld, while reads run at full rate.
     - ``LinesHeld_C``, header pile-up with only the write channel throttled
   * - ``paged_close_queue``
     - 64-byte tuples sent round robin to 4,096 partitions, so that 4,096 first pages close within one round, with AWREADY and WREADY high with a probability of 0.15 and three quarters of the ready write responses withheld. Reads run at full rate. It runs 3.7 million cycles (about seven minutes on the coverage build) and is not in the paged list, because the ring stays filled and the closed-page queue therefore stays below half. You run it by hand with ``build/sim_paged/lhj_tb --test paged_close_queue --seed 1``.
     - closed-page queue under a slow write channel
   * - ``paged_take_queue_full``
     - paged build. Every partition of 4 to 32 fills its first 4 KB page round robin with 16-byte tuples and opens its second page with one more tuple. An 8 KB page between the first and the second pages holds that last round of lines back in flush until the test discards it, so the lines take their second pages one a cycle and the page counts queue behind each other. The chains, headers and directory of every job must pass ``lhj::check_paged``.
     - take queue full (``TakeQueueFull_C``)
   * - ``paged_take_walk``
     - as ``paged_take_queue_full`` with 64-byte tuples and WREADY high with a probability of 0.25. The held lines keep flush full, so the headers of their closed pages wait in meta, and the directory walk starts while the last page counts are read and written. A directory read that does not wait for them reads a stale count or leaves a wrong one, which the directory check finds.
     - directory read held by a page count (``DirectoryHeld_C``), walk started with closed-page headers waiting (``WalkMeetsCloses_C``) and a line that lists a chain loaded after them (``WalkChainAfterWait_C``)
   * - ``paged_abort_takes``
     - paged build. The job of ``paged_take_queue_full`` at 8 partitions, with ``ABORT`` presented 0 to 24 cycles after the register write that follows the discard releasing the held round, one job per offset. Its handshake falls 6 to 30 cycles after that of the discard. Each job must complete ``ABORTED`` with a count of zero, write only inside the pages it took and its directory, and leave ``PAGE_COUNT`` between its first pages and all its pages taken. The same job then runs clean after every abort.
     - clear with takes queued (``ClearWithTakes_C``)

The walk of ``paged_take_walk`` starts while closed-page headers still wait in
``lhj_meta_page``. The microarchitecture's section on the paged directory walk
gives the order that still holds, and ``MetaPageChainAfterCloses_A``,
``MetaPageDirectoryAfterCloses_A`` and ``MetaPageDoneAfterCloses_A`` check it.
Mutant M69 of the mutant table drops the page-count gate from the read enable
of the directory read, and ``paged_take_walk`` is its only test. The cover
points ``TakeQueueFull_C``, ``DirectoryHeld_C`` and ``ClearWithTakes_C`` are
those of the simulation binding of ``formal/lhj_hist_page_props.sv``, and
``WalkChainAfterWait_C`` is that of ``formal/lhj_meta_page_props.sv``. They lie
outside ``rtl/``, so ``make coverage`` does not count them.

Overlapping ranges
------------------

The input, output and metadata ranges of a job must not overlap. When they do,
the section Validation of the interface specification leaves the contents of
the output and metadata ranges undefined, but the job must still complete with ``OK`` and its length as
the count, and must write no byte outside those ranges. The contiguous build
reads the input twice, so when the output lies over the input the scatter pass
can read keys that the count pass never saw.

These tests follow every strobed byte as the fabric model takes it and check it
against the job's output and metadata ranges, or in the paged build against the
pages in the ring and the directory. The first byte outside them is printed at
once. The test then fails with the job, the seed, the burst that wrote the
first stray byte, the number of stray bytes in that burst and the cycles of its
AW and last W handshakes. An overlapping job is also checked for its record,
for its two read passes, and for every tuple that it writes to the output range
lying in the range that the count pass gives the partition of its written key.
The contents are not compared. An RTL assertion fails the test with the name of
the job that was running. After each overlapping job a clean job runs on
separate ranges, with the same format in the contiguous build, and is checked
byte for byte against the model.
A test runs all its jobs and fails at its end with the first finding, unless a
job does not complete or an assertion fires.

The bound tests build the overlap so that the scatter pass reads more tuples of
one partition than the count pass found, and so check the bound on every
partition's writes. The fabric model logs the data of every read beat, from
which the testbench rebuilds the input as the scatter pass read it and
partitions it with the reference model. The count-pass beats must equal the
input as it was submitted. Besides the checks above, a bound test fails when a
byte is written twice, when a metadata write strobes a byte beyond the two
arrays or has its AW ahead of an output write, or when the job's layout was not
met. The layout is met when the hot partition's range runs out exactly between
the two input tuples that the job was built for, and when every partition with
an empty range that the job feeds receives tuples. A missed layout means that
writes landed later than the job's lead allows. The lead is 16 KB, twice the
lead at which every job of the list still met its layout with writes
throttled, and you can change it with ``+lead+BYTES``. The output is compared
with a scatter in which each partition keeps the first tuples that it read, up
to its count, and the metadata with the counts of both passes. These
comparisons are printed only, because the specification leaves the contents
undefined.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Test
     - Contents
     - Covers
   * - ``overlap_in_place``
     - 2,000 8-byte tuples with 32-bit radix keys at 1 bit and shift 0, with the output address equal to the 64-byte aligned input address and the metadata elsewhere. Tuples 0 to 999 have odd keys and tuples 1,000 to 1,999 even keys, so the first half is written over the second before the scatter pass reads it. Seed 1 runs on the fixed 120-cycle fabric and seed 2 (``+busy+1``) on the random 40 to 200 cycle fabric with backpressure. Seed 3 (``+top+1``) places the input and output so that the output range ends exactly at 2^48, where the lines past partition 1's range address a line beyond the top of memory.
     - Validation, overlapping ranges
   * - ``overlap_random``
     - six jobs per seed (``+jobs+N``) of uniform keys with a random tuple size, key width, mode and shift, and 200 to 2,500 tuples (200 to 1,200 of 64 bytes). The first three jobs use 1 bit, 12 bits and 10 or 11 bits, and the others 1 to 12. The input starts at any byte, and the output is placed in turn at the input's line, one to four lines below it and at the line half way into the input. Jobs alternate between the fixed fabric and the random fabric with backpressure. Seeds 1 to 3.
     - Validation, overlapping ranges
   * - ``bound_run``
     - 18 jobs with the output range at the 64-byte aligned input address, each a tuple size and key width at 1 to 4 bits, five of them in hash mode. The partition below the hot one holds the hot partition's range, and the hot partition's tuples just ahead of that range are copied over it before the scatter pass reads it, so the hot partition reads one run of about twice its count. The first dropped tuple starts at byte 0 or 32 of its input line, or inside a 32-byte beat, and the range ends at a line end or inside a line that it shares with the next partition. Seed 1 runs on the fixed fabric. Seed 2 (``+fabric+1``) has AWREADY and WREADY high with a probability of 0.25, B withheld in a quarter of the cycles and 200 to 400 cycles of latency, so writes queue behind their credits. Seed 3 (``+fabric+2``) runs on the random fabric with backpressure on every channel, whose read gaps break the run into groups.
     - Validation, overlapping ranges, Writes
   * - ``bound_alternate``
     - eight jobs, each tuple size with both key widths at 2 or 3 bits, two of them in hash mode, with the input half a tuple past the 64-byte aligned output. A written slot gives the input tuple under it the key field that the written tuple holds half a tuple in. Partition 1's tuples ahead of its range carry a repeating pattern of 32-byte groups of partitions 1, 0, 1, 2, 1, 1, 0 and 4 (2 again at 2 bits), so partition 1 is read in every other group, partition 0 fills its range in between, and partitions 2 and 4, whose ranges are empty and lie between partitions with tuples, receive tuples. Partition 1's range runs out before a group of another partition, between two of its own groups, or inside a group. Seeds 1 to 3 run on the fabrics of ``bound_run``.
     - Validation, overlapping ranges, Writes
   * - ``overlap_paged``
     - paged build. Three jobs (8-byte tuples at 1 bit with odd keys in the first half and even keys in the second on 4 KB pages, a 16-byte hash job at 4 bits on 8 KB pages with backpressure, and 64-byte tuples at 3 bits on 4 KB pages), each with the aligned pages over its input at the head of the ring and enough other pages behind them for any split of its tuples. Each must complete ``OK`` with its length, write only in the pages it took and its directory (``lhj::check_paged_bounds``), and leave ``PAGE_COUNT`` as the ring mirror gives it. The pages left over are discarded before the clean job. The interface specification only asks that pages not overlap the input and gives no outcome when they do, so this test holds the paged build to the outcome that it gives for overlapping ranges of the contiguous build.
     - Validation, paged build

Constrained-random regression
-----------------------------

``random`` runs on the contiguous build and ``paged_random`` on the paged
build. Each draws a run of jobs, one at a time, and draws every job field and
the fabric afresh for each job:

* partition bits 1 to 12, shift 0 to 63 (three quarters of radix shifts kept
  inside the key), radix or hash mode with a random odd constant, every tuple
  size and both key widths, and every page size in the paged build
* an input address at any byte offset, sometimes ending exactly at 2^48, with
  random 64-byte aligned output and metadata addresses
* a length of 0 (3%), 1 to 32 (37%), 33 to 1,032 (30%), 1,000 to 5,999 (23%)
  or 6,000 to 29,999 tuples (7%)
* uniform keys, Zipf keys with an exponent of 0.6 to 2.5 (ranks placed at the
  shift in radix mode), a few hot keys that take 95% of the tuples, or a single
  key, so that many partitions are empty or skewed
* one job in 30 with one field broken so that validation rejects it, and one
  in four submitted with random values in the ignored descriptor bits
* a fixed latency or a random latency range within 40 to 200 cycles, and
  backpressure on no channel, on AR, AW, W, R or B alone, on AW and W, on AW, W
  and B, on AR and R, or on all of them, with a ready probability of 0.3 to 0.9
  and a gap probability of 0.1 to 0.5, with or without interleaved read data
* in the paged build, a ring kept full or kept at 1 to 8 pages, so that writes
  wait for pages, and 0 to 2 spare pages

About one job in six gets a fault at a random cycle within its expected run: a
read error, a write error, both in one cycle, or a reset. One job in seven
gets a write of ``CONTROL.ABORT`` (with ``ENABLE`` kept set) at a random cycle,
a quarter of them within 40 cycles of the submit. The write is made once
``STATUS`` shows the job busy, with AW and W presented together so that the
handshake cycle is known. One job in ten runs on a fabric that returns the
oldest outstanding read burst only after every younger one.

One job in five without a reset also gets an ``ABORT`` while no job runs, in
one of three places: before its submit with the ring empty, with the job held
in the ring by ``ENABLE`` cleared before the submit, or after its completion
has been posted and before the record is popped. After each, ``STATUS`` busy
must be clear, ``RING_COUNT`` and ``CPL_COUNT`` must be unchanged (1 for the
held job, 1 behind the post), ``CONTROL.ENABLE`` must keep the value written,
and no memory request may follow for 24 cycles. An abort before the submit
must leave ``EVENTS`` bits 0 and 1 clear. The held job is then started by
setting ``ENABLE``, and every job is checked as below, so an idle abort that
reaches the next job fails it.

Every job that completes with ``OK`` is checked byte for byte against the model
and with the four invariants, and its reads must be the two passes (one pass in
the paged build, with whole-line headers and the chains checked by
``lhj::check_paged``). The expected status follows from what the ports showed.
A job that fails validation must report its code and make no request. The post
is taken as two cycles before the rise of ``irq_o``, which every job with an
error or an abort asks for. A job whose ``ABORT`` handshake falls in the cycle
of the post, in one of the two cycles before it or later keeps its own status,
which is ``OK`` or the code of its first error. Otherwise a job whose first
error response is accepted in or before the cycle of the ``ABORT`` handshake
must report that error, read before write in one cycle, and a job aborted while
running must report ``ABORTED`` with a count of zero. A job that reports
``ABORTED`` therefore fails when its post is less than three cycles after the
handshake, and one that reports ``OK`` when the handshake was three or more
cycles before the post. Every aborted or failed job is then checked for:

* no ARVALID or AWVALID newly asserted after the cycle of the error response,
  or from the second cycle after the ``ABORT`` handshake
* no byte written outside its output and metadata ranges, and no byte twice,
  or in the paged build outside the pages it took and its directory
* no R or B handshake after ``irq_o`` rises, and ``irq_o`` rising within 18
  cycles (16 for the post and 2 for ``EVENTS`` and ``irq_o``) of the later of
  the cut and the last response
* ``EVENTS`` bits 0 and 1 as the status and the interrupt request give them

A reset job checks that the block comes back idle with its registers at reset
values (``PAGE_COUNT`` at 0 in the paged build), makes no request for 300
cycles and wrote nothing outside the job's ranges. The next job runs on the
same block and must be clean. The test prints one line per job with all its
fields, the fabric and the fault, and ends with the number of jobs of each
outcome. A failure names the job index and the seed.

The job count is 50 by default and is set with ``+jobs+N``. ``+abort+0`` turns
the ``ABORT`` writes off. The lists run two seeds of 50 jobs with ``ABORT``
and two without it on each build, 200 jobs in all. A longer run outside CI is, for example::

  build/sim/lhj_tb --test random --seed 1000 +jobs+2000

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Test
     - Contents
     - Covers
   * - ``random``
     - random jobs, fabric, errors, resets and aborts on the contiguous build
     - every job field, errors, aborts, resets
   * - ``paged_random``
     - the same on the paged build, with random page sizes and ring levels
     - every job field, errors, aborts, resets, paged build

Engine errors and meeting tests
-------------------------------

The build-and-probe engine's error and meeting tests run at the ports of
``lhj_bp_top`` in its own testbench (the engine testbench README describes how
they find phases and cycles). They are entries of ``dv/tests/bp_tests.txt``,
and ``errors_round1``, ``reset_phases`` and ``abort_sweep`` also run on the
bench built with ``TABLE_NUMBERS`` at 3 from ``dv/tests/bp_sweep_tests.txt``.
Every failed or aborted job is followed by a clean job over the same buckets,
whose probes carry the build keys of the failed job, so that a table entry
left behind or a table number used twice shows as a wrong record.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Test
     - Contents
     - Covers
   * - ``errors_round0``, ``errors_round1``
     - read SLVERR and DECERR, write SLVERR and DECERR and ``ABORT`` in the build phase, the probe phase, the wait for the deferred list's responses and on the last response, in round 0 or round 1. The status, the exact rounds, no new ARVALID or AWVALID from the cycle the specification gives, and no read or write open at the completion.
     - Errors and abort
   * - ``chain_round1``
     - a header of the build chain changed after round 0 has read it: the resume page's count short of the resume point or one, a count of zero or above the capacity, size code 5 and an early last-page flag on the page after it, and an unaligned next page or one at 2^48 on the resume page. Each must give ``CHAIN_ERROR`` with two rounds, with no new request from the fifth cycle after the header's first beat.
     - Page chains
   * - ``reset_phases``
     - a reset in each phase of round 0 and round 1, in fetch and validation and in the wait for the last response, a write presented in the first cycle after the reset, the reset values, and a clean job
     - Reset
   * - ``abort_sweep``
     - ``ABORT`` in a sweep before a first round, which must report 0 rounds, and in a sweep between rounds, which must report the rounds whose build phase has started. ``STATUS`` is polled after the abort, and no read may show the job ended while the sweep between rounds runs. The reads are about five cycles apart, so the order of the sweep's end and the post is checked to that resolution.
     - Where requests meet, sweep row
   * - ``meet_abort_post``
     - ``ABORT`` at every offset from 5 cycles before the post to 2 after it. ``ABORTED`` for 3 or more cycles before, ``OK`` from 2 cycles before, and the next job clean.
     - Where requests meet, post row and idle abort
   * - ``meet_abort_take``
     - ``ABORT`` before the ``ENABLE`` write, and at every offset from 1 to 14 cycles after the take it starts. ``OK`` before, ``ABORTED`` after, with no memory request when the cut comes before the first read. An abort from 1 cycle after the take to 3 cycles before the post of the invalid job (which then is still in fetch or validation) must report 0 rounds, and a later one before the first read 0 or 1. An invalid job keeps its code at every offset, and each of the eight codes keeps it with the abort one cycle after the take.
     - Where requests meet, fetch and validation row, Validation
   * - ``meet_enable_take``
     - ``ENABLE`` cleared at every offset from 5 cycles before to 6 after the post that starts the next take. The next descriptor must stay from the clear two cycles before the take and be taken from one cycle before, with the change found exactly once, and the take so found must be the cycle after the post. ``ABORT`` in the take cycle so found leaves the job ``OK``, and one cycle later gives ``ABORTED``.
     - Where requests meet, ``ENABLE`` and take rows, Engine control
   * - ``post_cycles``
     - an ``OUTPUT_FULL`` job with an invalid descriptor waiting behind it, rerun with one register read per run. With the post P two cycles before the rise of ``irq_o``, ``STATUS`` busy must read set at P - 2 and P - 1, clear at P, and set from P + 1 to P + 3, because the next descriptor is taken at P + 1 and a read takes its value after its handshake. ``EVENTS`` must read zero at P - 2 and P - 1, and both bits at P and P + 1.
     - Registers, Engine control
   * - ``clear_cycles``
     - bits 0 and 1 cleared with the handshake in cycle H, and ``EVENTS`` read once per job at H - 1 (bits set), H + 1 and H + 2 (clear). A read at H shares its cycle with the write, which may give the old or the new value, so it is printed and not checked. ``irq_o`` must fall at H + 3.
     - Registers
   * - ``meet_events``
     - the clear of bits 0 and 1 with its handshake from 2 cycles before to 2 after the cycle before the post of an ``OUTPUT_FULL`` job, so that it acts from 2 cycles before to 2 after the cycle the block sets them. The bits stay set up to the meeting cycle and are cleared after it, and ``irq_o`` must read high from its rise until three cycles after a clear that acts after the set. Bit 2 is set three cycles after the handshake of a dropped submit, so its meeting clear would need a write one cycle after the submit, which the register port does not take. The test prints this instead of meeting bit 2.
     - Where requests meet, ``EVENTS`` row
   * - ``meet_cpl_pop``
     - ``CPL_POP`` at every offset from 8 cycles before to 1 after the rise of ``irq_o`` for the record that fills the queue, which must leave 63 records in order. ``CPL_POP`` into an empty queue with its handshake 3 or 2 cycles before the post of a job must leave that job's record as the head, and 1 or 0 cycles before must remove it. Then 128 invalid jobs with a full ring, a full queue, two dropped submits and one take per pop.
     - Where requests meet, both ``CPL_POP`` rows, Completion
   * - ``meet_ring_submit``
     - a submit into the full ring one cycle after the take that an ``ENABLE`` write starts, which must be accepted, then a full ring behind a running job and a submit at every offset from 2 cycles before to 4 after its post. The submit must be dropped up to the cycle before the take that the post starts (one cycle after the post, as ``meet_enable_take`` finds) and accepted from that take on, with the change found exactly once.
     - Where requests meet, submit row
   * - ``meet_errors``
     - read and write errors in the cycle a malformed header is found and one cycle either side, a read and a write error in one cycle, and ``ABORT`` in the cycle of a read or write error and one cycle either side
     - Where requests meet, error rows
   * - ``sweep_length``
     - the first read after a reset, presented from the first cycle, must have its handshake at edge 4, which checks the bench's edge numbering. ``STATUS`` is then read at every cycle offset after the reset over eight resets, to find the first read that shows the sweep ended, and once each at edges 2,050 to 2,053. The scan and the single reads must both give bit 1 set up to edge 2,051 and clear from edge 2,052.
     - Reset

Engine random regression
------------------------

The engine's top-level testbench runs ``random_mix`` on its Verilator build,
seventeen seeds of 25 jobs from ``dv/tests/bp_random_tests.txt``. Each job
draws its sizes, keys (duplicates, Zipf, one hot key or unique), bucket
function, layouts, output capacity and fabric, and one event: none, a spoiled
descriptor, a read or write error on a burst that the job must make, a
malformed page header, an ``ABORT`` while the job waits for read data, or a
reset. Every job that is not cut by a reset is checked against the engine's
reference model by the engine's job checker. The section Random regression of
the engine testbench document gives the draws and the checks.

System join
-----------

The system join runs both blocks on the same pair of tables, as software would
use them. ``make test-system`` (run by ``make test-bp`` and ``make test``) starts
``dv/system/system_join.py``, which for each case and each partitioner build:

#. generates a build table R and a probe table S with NumPy,
#. runs ``system_partition`` on the partitioner's Verilator bench of that build,
   which partitions R and then S with the same partition function, checks both
   jobs against the partitioner's model, and writes the output arrays with the
   counts and end offsets, or the pages that each job took with the directory,
#. runs ``system_join`` on the engine's Verilator bench, which loads that
   memory, forms every partition pair (dense arrays from the end offsets and
   counts, or the chains that the directory names, walked and checked against
   the directory), runs each pair as one job checked against the engine's
   model, and writes the records of all pairs,
#. joins R and S whole with NumPy and compares the union of the records as
   a multiset.

.. list-table::
   :header-rows: 1

   * - Case
     - Tables
     - Partitioner
     - Engine
   * - ``uniform``
     - R 24,000 16-byte tuples, S 40,000 8-byte tuples, 64-bit keys from 20,000 distinct values, 30% of S missing
     - multiply-shift, 64 partitions (shift 58), 4 KB pages
     - radix, 11 bits from bit 1
   * - ``skewed``
     - R 40,000 16-byte tuples with 53% in partition 9, S 30,000 8-byte tuples with half in partition 9, 32-bit keys, 15% of S missing
     - radix, 32 partitions (shift 0), 8 KB pages
     - radix, 12 bits from bit 5

In ``skewed`` the build side of partition 9 holds about 21,200 tuples, more than
the 16,384 of C for 16-byte tuples, so that pair runs in two rounds, and the
case fails if no pair ran two rounds. The script ends with one line per case
and build and the line ``N passed, N failed`` in ``build/test/system.log``, and
keeps the files and logs of each run in ``build/system``.

In a run of ``make test-system`` on the RTL of this tree, all four runs passed:
``uniform`` gave 33,471 records and ``skewed`` 38,276 in both builds, equal to
NumPy's join, and partition 9 of ``skewed`` (21,210 build tuples) ran two rounds
in both builds. The four runs took about one processor-minute on Verilator,
without the builds of the benches.

Fabric hooks
------------

The fabric model applies backpressure and gaps to the channels that a test
selects, all five by default. The write-only mode throttles AWREADY and WREADY
and withholds B, and leaves AR and R at full rate. The oldest-read-last mode
returns no data for the oldest outstanding read burst while a younger read is
outstanding, so that burst heads the block's read reorder buffer with the others
waiting behind it. A test can also hold the oldest burst back until it
releases it.

The error and reset tests steer the fabric model through two hooks. A monitor
function is called in every cycle with the port sample, so a test can follow
passes, writes and ``irq_o`` as they happen and arm an error at a chosen moment.
A timed error sends one error response in the first cycle that presents every
response it names (an R beat, a B response or both). With its AW hold set, it
also holds AWREADY low and waits for a cycle in which an AW is waiting. A test
can also withhold every write response and release them in a cycle it picks,
which the meeting tests use.

Cover points
------------

Every ``LHJ_COVER`` point in ``rtl/`` must be hit in ``make coverage``. The
table names the test meant to hit each point. Points of the paged units are
hit by the paged list only, except ``CloseQueueHalf_C``, which the metadata
unit list (``dv/tests/meta_tests.txt``, described in ``dv/meta_tb/README.rst``)
hits.

``CloseQueueHalf_C`` needs the closed-page queue at 8 entries, which is also
its most. The queue fills only while closing lines wait in flush for pages and
the write channel is stalled, and the top-level tests keep the page ring
filled, so none of them reaches it.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Cover point
     - Unit
     - Test
   * - ``PopMeetsPost_C``
     - ``lhj_ctrl``
     - ``meet_pop_post``
   * - ``QueueFull_C``
     - ``lhj_ctrl``
     - ``cpl_full``
   * - ``RingFull_C``
     - ``lhj_ctrl``
     - ``cpl_full``, ``meet_submit_take``
   * - ``SetMeetsClear_C``
     - ``lhj_regs_core``
     - ``meet_set_clear``
   * - ``LowMeetsClear_C``
     - ``lhj_ctrl_regs``
     - ``paged_threshold``
   * - ``ReadHeldOff_C``
     - ``lhj_ctrl_ring``
     - ``meet_submit_take``
   * - ``DropWhileRead_C``
     - ``lhj_ctrl_ring``
     - ``meet_submit_take``
   * - ``ZeroLengthJob_C``
     - ``lhj_ctrl_seq``
     - ``zero_length``
   * - ``BothErrors_C``
     - ``lhj_ctrl_seq``
     - ``error_same_cycle``
   * - ``ErrorInMeta_C``
     - ``lhj_ctrl_seq``
     - ``error_meta_write``
   * - ``AbortPhaseStart_C``
     - ``lhj_ctrl_seq``
     - ``abort_phase_start``
   * - ``AbortScatterStart_C``
     - ``lhj_ctrl_seq``
     - ``abort_phase_start``
   * - ``AbortOldestLast_C``
     - ``lhj_rd``
     - ``abort_oldest_last``
   * - ``AbortPagePush_C``
     - ``lhj_ctrl``
     - ``paged_abort_push``
   * - ``UpperHalfBurst_C``
     - ``lhj_flush``
     - ``error_drain_write``, ``uc1``
   * - ``AllIdsBusy_C``
     - ``lhj_flush``
     - ``credit_overhead``
   * - ``ErrorResponse_C``
     - ``lhj_flush``
     - ``write_error``
   * - ``AbortWithAwHeld_C``
     - ``lhj_flush``
     - ``error_aw_held``
   * - ``MergeToFullLine_C``
     - ``lhj_flush``
     - ``meet_merge``
   * - ``MergeChain_C``
     - ``lhj_flush``
     - ``meet_merge``
   * - ``SamePartitionBackToBack_C``
     - ``lhj_hist_page``
     - ``paged_chains``
   * - ``ForwardFromWrite_C``
     - ``lhj_hist_page``
     - ``paged_chains``
   * - ``WaitOnMismatch_C``
     - ``lhj_hist_page``
     - ``paged_odd_head``, ``paged_leftover``
   * - ``WaitOnEmptyRing_C``
     - ``lhj_hist_page``
     - ``paged_refill``
   * - ``PushMeetsTake_C``
     - ``lhj_hist_page_ring``
     - ``paged_zipf``
   * - ``DiscardMeetsTake_C``
     - ``lhj_hist_page_ring``
     - ``paged_meet_discard``
   * - ``DroppedPush_C``
     - ``lhj_hist_page_ring``
     - ``paged_overflow``
   * - ``LinesHeld_C``
     - ``lhj_meta_page``
     - ``paged_lines_held`` of the paged list and of the metadata unit list
   * - ``CloseQueueHalf_C``
     - ``lhj_meta_page``
     - ``paged_close_queue`` of the metadata unit list
