Verification plan
=================

The engine is verified at its ports. A class-based SystemVerilog testbench drives
ev_top through the AXI4-Lite register port exactly as software would, plays the
host memory behind the AXI4 manager, and checks every transfer and every completion
against a job-level reference model. The tests and the model are written from the
host interface chapter and the algorithm chapters, without reference to the RTL.
Where the two disagree, the specification decides. Unit testbenches of the harder
units (ev_csr, ev_rdma, ev_wdma, ev_seq, ev_spad, ev_twid, ev_xform) and the formal
proofs are described in the unit sections.

Testbench
---------

Everything runs in Verilator with assertions on, from a random initial state
(``+verilator+rand+reset+2``) and on fixed seeds. Each test is one run of the same
binary, selected with ``+test=NAME``, and prints ``PASS NAME`` only when no check
failed. A run that crashes, times out or does not print that line fails.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Class
     - Job
   * - ``ev_axi_mem``
     - Host memory behind the AXI4 manager. A sparse byte-addressed store with random
       latency per burst (a far mode of 300 to 400 cycles), random backpressure on
       every channel, responses reordered across IDs and interleaved but never
       reordered within one ID, and SLVERR or DECERR on chosen address ranges. It
       checks the manager's side: INCR bursts of full 64-byte beats, aligned reads,
       no burst longer than 64 beats or across 4 KiB, the fixed attributes, WLAST on
       exactly the last beat (checked beat by beat once the AW is known, and by count
       when the AW comes late), no WSTRB below the start address, VALID held with a
       stable payload until READY, at most 64 reads and 32 writes outstanding, and
       nothing valid or ready during reset. It counts write bursts by length. Reset
       drops every transfer in flight and keeps the stored bytes.
   * - ``ev_axil_driver``
     - Register accesses with AW and W in random order and random BREADY and RREADY,
       and a monitor of the engine's side of the port.
   * - ``ev_host_driver``
     - Software. It allocates buffers, writes pointer lists and descriptors, programs
       the rings, rings doorbells, services the completion ring on interrupts or by
       polling, moves ``CQ_CONS`` and clears causes, and aborts queues.
   * - ``ev_job_model``
     - Job-level reference model. When a job is submitted it reads the descriptor
       fields and the job's inputs from host memory, validates the descriptor,
       runs the stripe-level model (``ev_code`` for ENCODE, DELTA and RECOVER,
       ``ev_repair`` for VERIFY location and REPAIR), and predicts the record, the
       status array and the value of every byte the job may write.
   * - ``ev_clock_ctrl``
     - The clock controller and Q-channel requester of the system, with a monitor of
       the Q-channel and of everything that must hold still while the clock is
       stopped (see Power, quiesce and throughput tests).
   * - ``ev_scoreboard``
     - Watches the bus through the memory. Every read must fall in a ring or in an
       input of a job in flight. Every written byte must belong to an output of a job
       in flight and equal the predicted value, or to its status array, or to the
       completion ring. Each record is checked when it lands. Its write check
       (``ev_write_check``) takes every write burst whole and keeps the burst
       statistics of shard writes for the tests.

Expected values are computed when a job is submitted, so a test submits a job that
reads another job's output only after that job's record has been seen.

Checks made on every job
~~~~~~~~~~~~~~~~~~~~~~~~

* The record lands in the next slot of the completion ring, never into a full ring,
  with the expected phase, and names the oldest job of its queue that has no record
  yet. This gives per-queue completion order, and no job lost or duplicated, since a
  second record for a job finds nothing pending and every submitted job must have
  its record by the end of the test.
* Status, tag, bad-shard count, error index, solves, UNLOCATED and the reserved
  fields match the model. DATA_WRITTEN must equal what the bus carried, which is
  whether a write burst to one of the job's shards was accepted.
* A job that completes OK has every predicted output byte in memory, and its
  stripe, read back from memory, has a zero syndrome in every column. This codeword
  check uses the stripe-level model directly and does not depend on the predicted
  bytes. For DELTA the new data is read in place of shard j, as software would
  write it afterwards.
* A systematic shard is never written (ENCODE, DELTA and VERIFY write no data
  shard, RECOVER and REPAIR only the shards they rebuild).
* Every write burst strobes at least one byte and lands in exactly one buffer: one
  output shard of a job in flight, one job's status array, or one completion record
  slot. The buffer is the one that holds the first strobed byte, and every other
  strobed byte of the burst must lie inside it, so a burst that runs from one shard
  into the next, or a record write that spills into the next slot, fails even when
  the bytes themselves are right.
* The status array is written after the last shard write, and only with STATUS_EN.
* A job stopped by an error or an abort may leave some outputs unwritten, but every
  byte that it did write must equal the predicted value, and nothing is written into
  its buffers after its record.
* At an abort acknowledgement, a job of that queue that has moved any data must
  already have its record.
* INVALID and FETCH_ERROR jobs move no data (an INVALID RECOVER or REPAIR with too
  many erasures reads only its pointer list) and have every other record field zero,
  with the error index 0xFFFF.

Tests
-----

Design review findings are named by their failing case. Shapes are written (n, k).

.. list-table::
   :header-rows: 1
   :widths: 17 53 30

   * - Test
     - Stimulus and checks beyond the common ones
     - Design review cases
   * - ``encode_perf``
     - Two (1024, 960) stripes of 4 KiB shards, memory latency 300 to 400 cycles,
       reordering and interleaving on, no backpressure. Prints the measured figures
       (see Measured targets).
     - reads per butterfly defined over every ev_spad read
   * - ``encode_4096``
     - (4096, 2048) with 128-byte shards, 75 % backpressure.
     -
   * - ``encode_shapes``
     - One job per queue: shortened (192, 128), n not a multiple of n - k
       (200, 136) with 130-byte shards, T = 1 with n = 2 and n = 9, T = 2 with
       2-byte shards, (23, 15), (100, 68) with 4 KiB shards, (48, 32) with a
       4,098-byte shard.
     -
   * - ``encode_random``
     - 24 jobs from ``randomize()``: lg T 0 to 5, n up to 96, shards of 2 to 1,024
       bytes at random 2-byte offsets, random queues, STATUS_EN on or off, 60 %
       backpressure.
     -
   * - ``unaligned_page``
     - Data and parity shards that end exactly at a 4 KiB boundary and shards that
       start at page offset 0xFC2 and cross it, with 200-byte and 4 KiB shards.
     - unaligned row at 0xFC2 crossing a page
   * - ``half_rate``
     - k/n = 0.5: (64, 32) with one data shard 2 bytes off alignment, and (2, 1) with
       the parity shard 34 bytes off.
     -
   * - ``zero_chunks``
     - (256, 192) with 4 KiB shards, two tiles: data chunk 1 all zero, and tile 1 all
       zero after a nonzero tile 0, with the parity buffers holding garbage. Then an
       all-zero stripe, whose parity must be written as zeros.
     - all-zero tile after a nonzero tile
   * - ``all_queues``
     - The completion ring (eight entries) is filled from queue 0 and not consumed;
       all eight queues, weights 0 to 7, are loaded with two rounds of jobs. While
       the ring is full no record may be written and every queue must still
       prefetch. When software consumes, the order of records must be exactly the
       weighted round-robin order of the host interface chapter.
     -
   * - ``cq_full``
     - A completion ring of four entries holds three records. Six jobs on two queues,
       software consumes only after 3,000 cycles. ``CQ_PROD`` must stay at 3.
     -
   * - ``irq_coalesce``
     - Count 4: three completions leave the line low and ``Q_PENDING`` at 3, the
       fourth raises it, W1C lowers it. Timeout 4: the line rises 49 to 64 cycles
       after ``CQ_PROD`` moves (bounded from the record's landing). Count 10 lowered
       to 2 with three pending raises the line at once. ``IRQ_LINES`` equals
       ``irq_o``.
     -
   * - ``abort_busy``
     - Eight queues with two (12, 8) jobs each, far reads. Each job has a full tile
       of 16,384 columns and a short second one, so the second tile's reads overlap
       the first tile's parity writes. One queue is aborted while reads and writes
       are in flight, then all eight at once. The jobs not started must run after
       re-enabling.
     - late read beat after abort; reset or abort with all eight queues in flight
   * - ``abort_prefetched``
     - A long job runs while the next slot is buffered. After the abort is
       acknowledged, ``Q_HEAD`` must be 1 and PREFETCHED clear. Software rewrites
       slot 1 and re-enables; the new descriptor must run, and nothing may touch the
       old one's buffers. Then an abort of an idle queue must be acknowledged within
       200 cycles without a record.
     -
   * - ``read_error``
     - SLVERR on one beat of a data shard in tile 0 of a (256, 192) job, DECERR in
       tile 1 of another, SLVERR on the pointer list of a third (error index 0xFFFE,
       no status array), then a legal job that must complete normally.
     - late read beat after a stopped job
   * - ``write_error``
     - SLVERR on one beat of a parity shard in mid-tile. WRITE_ERROR with that shard's
       index, then a legal job.
     -
   * - ``fetch_error``
     - Queue 0: a long job, a descriptor whose fetch fails, and one more. The
       FETCH_ERROR record must come after the long job's, with tag 0 and its own
       slot; the queue halts with HALTED and its cause set and ``Q_HEAD`` at 2.
       After re-enabling, the third descriptor runs. Queue 1 runs alongside.
     - fetch error of queue 0 during its running job
   * - ``reset_traffic``
     - A two-tile job on each of the eight queues with far memory. Reset comes once
       every queue shows its descriptor buffered or its job running and reads and
       writes are in flight, and the memory is reset with the engine. A register read
       is presented in the cycle reset is released and must be accepted within four
       cycles and return the ID. Reset values of ``CQ_PROD``, ``STATUS``,
       ``Q_HEAD``, ``Q_STATUS`` and ``Q_PENDING``, ``qacceptn_o`` high, then a job on
       every queue after reprogramming.
     - reset with a write burst half sent; reset or abort with all eight queues in
       flight
   * - ``global_halt``
     - SLVERR on a status array: the record still comes with the job's own status,
       then ``STATUS.HALTED`` with cause 1 and the job's queue and slot in
       ``ERROR``, GLOBAL_ERROR on the queue's line, and nothing dispatched until
       HALTED is cleared. SLVERR on a completion record: ``CQ_PROD`` stays, cause 2,
       and the next record takes the same slot.
     -
   * - ``invalid_desc``
     - One descriptor per illegal field: opcode 0 and 6, a reserved flag, reserved
       bytes, n = 1, n = 4,097, n = 2^MAX_LG_N + 1 (when that is below 4,097),
       lg_t = 12, 2T > n, shard length 0, odd and over 1 MiB, a misaligned pointer
       list, DELTA index k, odd DELTA address, REPAIR with T = 512, RECOVER with
       T + 1 erased. Then a legal job on the same queue.
     -

Power, quiesce and throughput tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

tb_top drives the engine's ``clk_i`` from a gated copy of the free-running clock, as
the clock controller of a system would. The gate opens and closes in the low phase,
so the engine loses or regains whole cycles. The memory model and the register
driver stay on the free clock, so an access that arrives while the engine is stopped
is held by its VALID exactly as it would be in a system. The class ``ev_clock_ctrl``
plays the controller. It lowers QREQn and waits for the accept or the deny, stops the
clock after an accept, restarts it after a set time or as soon as QACTIVE rises, waits
two cycles and raises QREQn.

Its monitor checks every cycle of every power test:

* QACCEPTn and QDENY follow the four-phase handshake of the Q-channel and are never
  asserted together.
* The cycle counts of the host interface hold exactly. AWREADY, WREADY and ARREADY are
  low from cycle 3 after QREQn falls until cycle 3 after it rises, and a ready that
  was high when QREQn fell is still high in cycle 2 unless an access arrived. Every
  accept comes in cycle 11 and every deny in cycle 4 to 7. On the exit QACCEPTn rises,
  or QDENY falls, in cycle 3, and after an accept all three readys are high then.
* QACTIVE is high in every cycle in which AWVALID or ARVALID is high, and no later
  than two cycles after an AXI4 transaction becomes outstanding.
* While the clock is stopped nothing moves. QACCEPTn, QDENY and ``irq_o`` keep their
  values, no register ready or response is valid, no AXI4 request is valid and
  nothing is outstanding.

The clock enables are read from the nets that feed ev_pwr in ev_top, ``gate_en`` and
``unit_active``, both indexed by ``ev_pkg::gate_e``. tb.mk builds each probe only when
its net is declared in ev_top, and a test that needs a missing probe fails.

Beside these, concurrent assertions at the end of ev_top check each gated unit on its
own ports, without ``unit_active``. No valid toward the unit (a command, request,
response, pulse or AXI4 response) may be high while its enable is low, and neither may
a handshake on one of its outputs or a pulse that it sends, because a gated unit would
miss the first and repeat the second. They are on in every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 17 53 30

   * - Test
     - Stimulus and checks beyond the common ones
     - Design review cases
   * - ``power_idle_gating``
     - Four ENCODE jobs of different shapes on four queues with 70 % backpressure,
       then a job started from the gated state, an ENCODE and a RECOVER job during
       which every memory channel stops for 300 cycles, once with reads and once with
       writes in flight (the RECOVER job only when the build runs RECOVER), and a job
       with ``test_en_i`` high. In
       every cycle an enable must be high while its unit is active, and the ev_rdma
       and ev_wdma enables while reads or writes are outstanding or read data or a
       write response is presented. Once both buses are quiet, every enable must fall
       exactly 64 cycles after the last cycle in which a unit was active and exactly
       64 cycles after the write response of the last record (the last active cycle),
       and stay low for 600, and QACTIVE must be low from 32 cycles on.
       Prints the share of job cycles in which each enable was high.
     -
   * - ``power_quiesce``
     - An idle block with one completion left unserviced, so that ``irq_o[2]`` is
       high. Six requests, each accepted exactly 11 cycles after QREQn falls (within
       the 256 of the specification) and never denied, with the clock stopped for 1
       to 4,000 cycles and QACTIVE low throughout. Every global
       and queue register must read the same after each exit, and jobs run
       afterwards. Prints the worst accept latency.
     -
   * - ``power_wake``
     - With the clock stopped after an accept, a doorbell, a ``Q_COAL`` write and an
       ``ID`` read are presented and held for 50 to 800 cycles before the controller
       restarts the clock. QACTIVE must be high while the access waits, the access
       completes only after the block runs again, the write takes effect and the rung
       job runs. Then four rounds in which the controller wakes on QACTIVE, with the
       doorbell at a random time after the stop.
     - doorbell during quiesce; register write accepted by a stopped clock
   * - ``power_deny``
     - Requests that must be denied, each exactly 4 cycles after QREQn falls: 0 to 3
       cycles after a doorbell's response, with a job running on far memory, and with
       a register read or write response not yet accepted. With jobs rung on two queues and the request denied, the second
       job must not be dispatched while QREQn stays low. With the completion ring full
       and two descriptors prefetched the request must be accepted, since no ring has
       runnable work.
     - doorbell during quiesce; register write accepted by a stopped clock
   * - ``power_flush``
     - Three completions pending on a queue with COUNT 8 and one on a queue whose
       coalescing timer runs. The request must be accepted, both lines must be high
       while the clock is stopped, and afterwards ``Q_PENDING`` is 0 and COMPLETION
       is set on both queues.
     - pending coalesced interrupts when a quiesce is accepted
   * - ``power_race``
     - A doorbell's AWVALID and the fall of QREQn, then the doorbell and the rise of
       QREQn that ends a quiesce with the clock stopped, then the doorbell and the
       rise of QREQn after a deny, each at every offset from -8 to +8 cycles. Every
       job must run, and no doorbell may complete before the block runs again. Prints
       how many requests were accepted and denied.
     - doorbell during quiesce
   * - ``power_reset``
     - Reset while quiesced with the clock stopped, released with QREQn low; then
       reset 0 to 5 cycles, or a random number of cycles, after QREQn falls, released
       with QREQn high or low. A register write is presented in the first cycle after
       reset. With QREQn low the block must stay stopped (QACCEPTn, QDENY and the
       readys low, QACTIVE high for the write) and take the write after the exit. With
       QREQn high QACCEPTn must rise at the fifth edge after release and the write be
       accepted at the sixth. Reset values are checked and a job runs after each reset.
     -
   * - ``host_small_jobs``
     - (16, 8) ENCODE jobs with 64-byte shards, all rung at once: 96 on one queue and
       16 on each of eight queues with near memory (2 to 12 cycles, no backpressure),
       then a quarter as many with far memory (300 to 400 cycles). Prints jobs per
       1,000 cycles from the first doorbell to the landing of the last record.
     -
   * - ``host_write_out``
     - The workload of ``encode_perf`` with a listener on the memory that records every
       write burst. Prints the write beats per cycle inside write-out runs (beats fewer
       than 16 cycles apart) and over the whole write span, the mean burst length and
       the number of bursts of each length.
     -
   * - ``host_write_bursts``
     - ENCODE (1024, 960) with 4 KiB shards, the parity shards on page boundaries, then
       RECOVER (256, 192) with 4 KiB shards at 64-byte alignment and 64 of them
       erased, both with memory latency of 300 to 400 cycles and no backpressure. For
       each write-out it prints the mean shard write burst, the bursts of each length,
       and the write beats per cycle over the write-out of each tile (first to last
       shard beat of the tile, summed over the tiles). It fails when a write-out's mean
       burst is below the mean that one burst per row segment and 4 KiB page gives (see
       Measured targets). It first runs the write check on made-up bursts, one clean
       and three faulty, and fails if the check misses one.
     -

Decode-job tests
~~~~~~~~~~~~~~~~

Every DELTA, VERIFY, RECOVER and REPAIR test reads ``JOBS`` first. When the build
does not run the job type, each of its descriptors must complete INVALID with no
traffic, and the PASS line says so, for example ``PASS recover (RECOVER not built,
JOBS 0x02: INVALID with no traffic checked)``. When the bit is set, the same
descriptors run and the checks below apply on top of the common ones. The model
makes every stripe a codeword before the job is submitted, erased shards hold
random bytes, and bad shards are picked at random unless a row says otherwise.

The scoreboard adds four checks for these jobs. A read of a shard marked erased is
flagged, because the shard is no input of the job. The codeword check also runs on a
FAILED REPAIR, over the tiles that the model says were written, and a write into a
later tile is outside every live buffer. After a READ_ERROR or WRITE_ERROR that is not
on the pointer list, the status array must have been written, every erased or located
shard must read UNRECOVERED, and a RECOVER record must carry the erased count. An
ABORTED RECOVER carries the erased count, or zero when it stopped before its pointer
list was counted.

Where a test plants the bad shards itself, it also checks the outcome against what
it planted, independently of the model: the suspects of VERIFY within the bound, and
the ERASED and LOCATED shards and the bad-shard count of REPAIR within the bound. A
VERIFY test also checks that the model finds exactly the planted shards there, so
that a wrong stimulus shows as such and not as a design fault.

VERIFY takes the failing columns in stripe order, as the model's ``verify()`` does,
so the record is compared with the model in full: status, suspect count, solves and
UNLOCATED, also beyond the bound. The status array must hold LOCATED for every
suspect and OK elsewhere. A listener on the memory records every write burst, and a
VERIFY test fails when any burst touches a line of one of its shards, whatever the
strobes.

.. list-table::
   :header-rows: 1
   :widths: 17 53 30

   * - Test
     - Stimulus and checks beyond the common ones
     - Design review cases
   * - ``recover``
     - Every parity shard erased, n - k spread over data and parity, n - k data
       shards, one erasure of (200, 136) with 130-byte shards, and T = 1 with a parity
       and a data erasure. Then one stripe for every erasure count from 1 to n - k on
       (32, 16), (24, 16) and (100, 68), the last at random 2-byte offsets, cycling
       through data only, parity only and mixed.
     - all parity shards erased; exactly n - k erasures
   * - ``recover_random``
     - 32 jobs from ``randomize()``: lg T 0 to 5, n up to 130, shards of 2 to 600
       bytes at random offsets, random erasure count and placement, STATUS_EN on or
       off, random queues, 60 % backpressure.
     -
   * - ``recover_sizes``
     - One stripe for every lg N from 1 to the build's largest, n random in
       (N/2, N], random T and erasures. Shards are one decode tile plus three
       columns, at most 200 symbols, so the large N get a short second tile.
     -
   * - ``recover_half_rate``
     - k/n = 0.5: (64, 32) rebuilding a shard 2 bytes off the 64-byte grid among 32
       erased, (64, 32) reading a parity shard 34 bytes off with every data shard
       erased, and (2, 1) rebuilding an unaligned parity shard, then an unaligned
       data shard.
     -
   * - ``recover_invalid``
     - 17 marked at n - k = 16, two at T = 1 and all 16 at T = 8. INVALID, only the
       pointer list read, every other record field zero. Then a legal job on the
       same queue.
     -
   * - ``recover_errors``
     - (256, 192) with 4 KiB shards, four 512-column tiles. SLVERR on a data shard
       in tile 1 (index 70), DECERR on a parity shard in tile 0 (index 200), SLVERR
       on the write-out of erased shard 30 in tile 2 (WRITE_ERROR, index 30). Then a
       legal job.
     -
   * - ``recover_abort``
     - Far memory. (1024, 512) with 512 erased, one tile, aborted once every input
       beat has arrived and before any write: ABORTED without DATA_WRITTEN. (64, 32)
       with 16 KiB shards, aborted once its first write burst is accepted: ABORTED
       with DATA_WRITTEN and nothing written after the record. A legal job follows
       on the queue.
     -
   * - ``recover_reset``
     - Reset once (256, 192) with 64 erased has started writing, far memory, then a
       new RECOVER after reprogramming.
     -
   * - ``recover_masked``
     - An ENCODE of (1024, 960) leaves data rows in both halves. Then two RECOVER
       jobs of (1024, 960) with four 128-column tiles, 64 data shards erased, then
       64 mixed, so that later tiles reuse halves whose rows in B hold stale data.
     - a located shard read back (for RECOVER: rows in B read as zero)
   * - ``recover_refill``
     - (4096, 2048) and (3000, 1976), n - k erased over data and parity, four
       32-column tiles, far reads and writes with 70 % backpressure, so a half is
       refilled while the other half's rows are written.
     - refill overwriting rows still being written out
   * - ``recover_perf``
     - See Measured targets.
     - locator cost against the 1.3x bound
   * - ``delta``
     - The first data shard of (64, 48), the last of (200, 136), (9, 8), a random
       shard of (1024, 960) with 4 KiB shards and of (24, 16) with new data off the
       grid, (64, 32) with old data, new data and a parity shard off the grid, and
       (2, 1) with both shards off the grid.
     -
   * - ``delta_errors``
     - (256, 192): SLVERR on the new data in its second half (READ_ERROR, index
       0xFFFD, status array written), SLVERR on a parity write (WRITE_ERROR, index
       200). Then a legal job.
     -
   * - ``delta_stopped``
     - (128, 64) with 16 KiB shards, far memory. Aborted as soon as it reads:
       ABORTED with DATA_WRITTEN clear. Aborted after its first parity write
       burst: ABORTED with DATA_WRITTEN set. That stripe is then rebuilt with
       ENCODE, which must leave a codeword.
     - stopped DELTA reports DATA_WRITTEN
   * - ``verify``
     - Clean (64, 48) and (1024, 960) stripes, the latter with 4 KiB shards at random
       offsets, and a clean (16, 8) without STATUS_EN (OK, no suspects, no solve).
       (1024, 960) with shard 3 wrong only at symbol 0 and shard 9 only at symbol 1
       (suspects exactly 3 and 9), a bad parity symbol, (4096, 2048) with one bad
       symbol, and three bad shards of (64, 48) without STATUS_EN (MISMATCH, no status
       array). Erased marks, which VERIFY ignores: (64, 48) with three shards marked,
       one of them bad, and one bad shard unmarked (suspects exactly the two bad
       ones), and a clean (24, 16) with two marks (OK).
     - VERIFY on (4096, 2048) with one bad symbol
   * - ``verify_bound``
     - Within min(n - k, 256)/2: eight bad shards over four columns of (64, 48), 32
       bad shards wrong in every column of (200, 136), and at n - k = 512 both 128
       bad shards in one column and 100 over four columns. The suspects must be
       exactly the planted shards, without UNLOCATED. Beyond it, where the model gives
       status, suspects, solves and UNLOCATED: 9, 13 and 17 bad shards in one column of
       (64, 48) and 140 at n - k = 512, then on (64, 48) six and six bad shards in two
       columns, eleven in one column and two in another, and ten over the first six
       columns, and six bad shards in every column of (24, 16). The log lists each
       outcome beside the model's.
     - only the first failing column located
   * - ``verify_random``
     - Codes (16, 8), (24, 16), (64, 48), (100, 68), (128, 96), (200, 136),
       (1024, 768) and (1024, 512), each that the build takes, with one stripe per
       spread of the bad symbols: all bad shards in one column, each in one to three
       columns, each in every column of a tile, and each in one column of a random
       tile of a stripe two to three tiles long. The bad shards are random, within
       min(n - k, 256)/2 and on it for about half the stripes. Every failing column
       costs a check or a solve, and a long stripe a load per tile, so the larger
       codes get fewer: 16 bad shards in one column or a tile for the 1,024-shard
       codes, over scattered columns 8 from (100, 68) to (200, 136) and 4 for the
       1,024-shard codes, the several-tile spread only on (16, 8), (24, 16),
       (128, 96) and (1024, 768), and (1024, 512) only in one column and a tile.
       Shards are at random offsets for half of the stripes, STATUS_EN is off for a
       quarter, 60 % backpressure. The suspects must be exactly the planted shards.
       The test also runs in the configuration sweep, which gives it m = 8.
     -
   * - ``repair``
     - (64, 48) with two erasures and seven bad shards in seven columns
       (2e + f = n - k), solve limit 1. (32, 24) with two bad shards in different
       columns, solve limit 1.
     - T = 8, two bad shards in different columns, solve limit 1
   * - ``repair_random``
     - Two rounds over (16, 8), (24, 16), (64, 48), (128, 96) and (1024, 768). Each
       code gets errors in one column, in one to three columns per shard, and in
       every column of the first tile, with 2e + f <= n - k, on the bound for about
       half the stripes, and descriptor limits of 0 to 2.
     -
   * - ``repair_beyond``
     - Twelve one-tile stripes of (16, 8), (24, 16) and (64, 32) one to three errors
       beyond the bound. Three (256, 192) stripes of three 512-column tiles with 50
       erased and 8 to 10 bad shards in tile 1, so that tile 0 is written and tile 1
       is beyond. The model gives the outcome, and the log counts OK and FAILED.
     -
   * - ``repair_limit``
     - (16, 8) with five bad shards, each in its own column. A descriptor limit of
       0 is raised to four, which is one short: FAILED after four solves with
       nothing written. A limit of five corrects the stripe.
     -
   * - ``repair_prefetch``
     - (256, 192) with four 512-column tiles and 20 erased. Five shards are bad in
       tile 1 and again in tile 2, and write responses come 300 to 400 cycles late,
       so B grows while tile 2 is prefetched and tile 0's rows are still in flight.
     - B growing while the next tile is prefetched; a located shard reloaded
   * - ``repair_stop``
     - (1024, 768) with 2-byte shards and 128 bad shards in the one column, so that
       the job is nearly all one solve. The test waits until ev_kes has been active
       for 2,000 cycles in a row, then aborts the queue, once at that point and once
       30,000 cycles later. Each abort must be acknowledged within 20,000 cycles of the
       ABORT write (the figure is printed as a MEASURE line, with the cycles until
       ev_kes went idle), the job completes ABORTED with nothing written and no bad
       shard, and no write burst follows its record. A REPAIR with six bad shards,
       waiting in the ring behind the aborted job, must then be corrected. Last, a
       reset 10,000 cycles into a solve, after which nothing is written until a new
       REPAIR is submitted and corrected.
     -
   * - ``verify_stop``
     - The same steps for VERIFY, on the same stripe shape with 128 bad shards in the
       one column, and a VERIFY with six bad shards after each stop, whose suspects
       must be exactly those six.
     -

Cover points
------------

These are the situations the tests are meant to reach. Each is reached by
construction in the named test, and the scoreboard's counters and the test's own
checks show it in the log. The line and toggle coverage of the design is measured
separately (see Coverage), and no cover point is collected from it.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Cover point
     - Test
     - How it shows
   * - Reads and writes of one job in flight together
     - ``abort_busy``, ``reset_traffic``
     - the test waits for both before acting
   * - 64 reads outstanding, 32 writes outstanding
     - ``encode_perf``, ``abort_busy``
     - peak counts printed by the memory
   * - Read data returned out of order across IDs, and interleaved
     - every test with reordering on
     - checked against the stubs in ``tb-selftest``
   * - Burst split at a 4 KiB boundary, read and write
     - ``unaligned_page``
     - memory protocol check passes on crossing shards
   * - Shard start not 64-byte aligned, shard end not 64-byte aligned
     - ``unaligned_page``, ``half_rate``, ``encode_random``
     - buffer placement
   * - T = 1, T = 2, T = 2,048
     - ``encode_shapes``, ``encode_4096``
     - job shapes
   * - Shortened code, n not a multiple of T
     - ``encode_shapes``
     - job shapes
   * - All-zero chunk, all-zero tile after a nonzero one, all-zero stripe
     - ``zero_chunks``
     - data placement
   * - Completion ring full with descriptors buffered
     - ``all_queues``, ``cq_full``
     - no record while full, PREFETCHED seen
   * - Completion ring wraps (phase bit flips)
     - ``all_queues``
     - 79 records through an eight-entry ring
   * - Weighted round-robin with every queue a candidate, credit carried and lost
     - ``all_queues``
     - exact order check
   * - Coalescing by count, by timeout, by lowering the count
     - ``irq_coalesce``
     - line and register checks
   * - Abort of a running job with transfers in flight
     - ``abort_busy``
     - ABORTED or OK record before the acknowledgement
   * - Abort with a prefetched descriptor, abort of an idle queue
     - ``abort_prefetched``
     - register checks, no record for the idle queue
   * - Read error on data (SLVERR, DECERR), on the pointer list; write error
     - ``read_error``, ``write_error``
     - error index and status array
   * - Fetch error behind a running job of the same queue
     - ``fetch_error``
     - record order, halt
   * - Reset with transfers in flight, access in the first cycle after reset
     - ``reset_traffic``
     - acceptance within four cycles
   * - Each validation rule
     - ``invalid_desc``
     - one descriptor per rule
   * - Reset with all eight queues loaded, abort of all eight queues at once
     - ``reset_traffic``, ``abort_busy``
     - Q_STATUS polled before the reset, eight acknowledgements
   * - Idle quiesce with the clock stopped for a random time
     - ``power_quiesce``
     - accept latency printed
   * - Doorbell, register write and register read arriving at a stopped clock
     - ``power_wake``
     - QACTIVE and the completion of the access after the exit
   * - Deny for runnable work, a running job and a pending register response
     - ``power_deny``
     - QDENY seen, no dispatch while denied
   * - Coalesced completions, by count and by timer, pending at an accept
     - ``power_flush``
     - lines high with the clock stopped
   * - Doorbell racing a request, an exit and a deny in every cycle of a window
     - ``power_race``
     - accepts and denies counted
   * - Reset while quiesced and while a request is being accepted
     - ``power_reset``
     - Q-channel state and the first register write after reset
   * - Write-out row segment split at a 4 KiB page
     - ``host_write_bursts``
     - burst lengths printed for the RECOVER write-out

Measured targets
----------------

``encode_perf`` prints, with ``MEASURE`` at the start of the line:

* data symbols per cycle: 960 x 2,048 symbols per stripe, over the cycles from the
  first doorbell to the landing of the last record (target at least 4.0);
* scratchpad symbol reads per butterfly: the change of ev_spad's array and DMA read
  counters over the run, over the butterflies that the model counts for the same
  jobs (target at most 0.7);
* parity-buffer reads per butterfly, from ev_seq's parity-buffer read counter,
  printed beside it.

A missed target is printed as ``MISSED`` on its line. ``encode_perf`` still passes
or fails on correctness alone, and its figures are reported in the README.

``recover_perf`` runs RECOVER (4096, 2048) with every parity shard erased (2,048
shards, all of chunk 0) and 4 KiB shards, which is 64 tiles of 32 columns, with
memory latency of 300 to 400 cycles. It prints the cycles from the doorbell to the
landing of the record, and their ratio to 5,788,288 cycles, the model's bound that
``make model-count`` prints (butterflies over 16 per cycle). The test also checks
that the model's own count for the job gives that bound, and it fails when the ratio
is above 1.3. At the target the run is about 7.5 million cycles, so it has a
time-out of 3,600 s instead of the usual 900 s. It stays in the known-failures list
until it passes.

``power_idle_gating`` prints the cycles from the last unit activity to every enable
low and ``power_quiesce`` the worst idle accept latency, against the budgets of 64 and
256 cycles. Both are checked against their exact counts (64, and 11 from the host
interface), so a miss also fails the test.
``host_small_jobs`` prints small-job throughput in jobs per 1,000 cycles, and
``host_write_out`` the write beats per cycle and the burst lengths of the
``encode_perf`` workload. These two have no target. They pass or fail on correctness
alone and are there to compare designs, and their figures are in the README.

``host_write_bursts`` holds each write-out to one burst per row of the tile, cut only
at 4 KiB pages. The row of a tile is given by the tile sizes of the specification
(Storage and the bank map): an ENCODE tile is T rows by ``pbuf_symbols`` / T columns
and a decode tile N rows by ``half_symbols`` / N columns. From the job's shard
addresses the test counts the bursts and beats that one burst per row segment and page
gives, and the mean burst of the write-out must reach that mean. For the ENCODE job a
parity row of a tile is 1,024 symbols, 2,048 bytes, so the target is 32 beats. For
the RECOVER job a row is 512 symbols, and with its shards at 64-byte alignment some
rows cross a page, which gives 12.96 beats. The write-out beats per cycle are printed
without a target.

With ``XformRunBeats`` at 32 the ENCODE write-out leaves in 128 bursts of 32 beats
(mean 32.00) at 0.356 write beats per cycle over the write-out of its two tiles, and
the RECOVER write-out meets its 12.96 beats at 0.542 beats per cycle. With single
beats from ev_xform the ENCODE write-out was 4,096 bursts of one beat at 0.092 beats
per cycle (``make tb-test-host_write_bursts``).

The counters and the power probes are the only internal signals the testbench reads:
``u_spad``'s ``count_arr_reads_o`` and ``count_dma_reads_o``, ``u_seq``'s
``count_pbuf_reads_o``, and ev_top's ``gate_en`` and ``unit_active``. A build without
the counters (``EV_TB_NO_PROBES``) fails ``encode_perf``. ``repair_stop`` and
``verify_stop`` read the ev_kes bit of ``unit_active`` to find a solve, and fail in a
build without that probe.

Configuration sweep
-------------------

The tests above run on the default build. The sweep builds the same testbench for
other configurations, which tb_top takes from three defines: ``EV_SWEEP_M``,
``EV_SWEEP_LANES`` and ``EV_SWEEP_LG_N``. From them it sets m, the field polynomial
(0x11D for m = 8, 0x1002D for m = 16), the lanes and ``lg_n_max``. A scratchpad half
gets 2 x lanes x 2^lg_n_max symbols, but never fewer than 4,096, and the parity
buffer gets half of that. Every other field is the default build's. A point that
fails ``ev_pkg::cfg_legal`` stops the build with a message naming the point, and
without the defines tb_top builds ``EvCfgDefault``.

The job model follows the build. It computes in GF(2^m) with its own table of
default polynomials, so a wrong ``field_poly`` shows as a data mismatch. Symbols are
bytes at m = 8 and little-endian 16-bit words at m = 16, and validation uses the
build's largest lg N. Every test checks that ``BUILD`` reports the configured m,
lanes and largest lg N.

Each point runs ``invalid_desc``, which includes a descriptor one shard past the
build's largest N, ``verify_random`` with the codes that fit the build, and
``encode_sweep``. The latter submits eight ENCODE jobs, one per
queue, with 70 % backpressure. Their shapes follow the build's largest N (written N
here), and a chunk tile is ``pbuf_symbols`` / T columns:

.. list-table::
   :header-rows: 1
   :widths: 20 16 14 50

   * - Job
     - n
     - n - k
     - Symbols per shard
   * - ``full``
     - N
     - N/4
     - one chunk tile plus 3, so a second, short tile follows
   * - ``half_rate``
     - N
     - N/2
     - 40
   * - ``shortened``
     - 3N/4
     - N/8
     - one chunk tile plus 1
   * - ``ragged``
     - N/2 + 3
     - N/8
     - 65, shards at random 2-byte offsets
   * - ``just_over_half``
     - N/2 + 1
     - N/4
     - 24
   * - ``t1``
     - N - 1
     - 1
     - 33
   * - ``t1_pair``
     - 2
     - 1
     - 17
   * - ``t2_tiny``
     - 5
     - 2
     - one 2-byte shard (two symbols at m = 8)

The points are m = 16 with 4, 8, 16 and 32 lanes and a largest lg N of 6 to 12, and
m = 8 with the same lanes and a largest lg N of 6 and 7 (lg N is at most m - 1). That
is 36 points and 108 runs. ``make sweep`` runs them all, with the builds in parallel
under ``make -j``, and is not part of ``make test``. A point is named like
``m16-l32-g9`` and keeps its build and logs in ``build/sweep/<point>``. ``make
sweep-ci`` is part of ``make test`` and runs three points:

.. list-table::
   :header-rows: 1
   :widths: 20 12 12 16 40

   * - Point
     - m
     - Lanes
     - Largest lg N
     - Why
   * - ``m8-l4-g7``
     - 8
     - 4
     - 7
     - the m = 8 field and the narrowest array
   * - ``m16-l32-g9``
     - 16
     - 32
     - 9
     - the widest array, 64 banks per half
   * - ``m16-l8-g6``
     - 16
     - 8
     - 6
     - the smallest N, with 4,096-symbol halves

Both targets list every failing run and fail. The known-failures list applies to
sweep runs too, with names such as ``sweep-m8-l4-g7-invalid_desc``.

Coverage
--------

``make coverage`` measures line and toggle coverage of the design under a subset of
the top-level tests. It is not part of ``make test``. It builds ``tb_top`` again with
Verilator's ``--coverage-line`` and ``--coverage-toggle`` into ``build/cov`` (the
testbench and the model are left out by ``dv/cov/cov.vlt``), runs each test of
``COV_TESTS`` with its own coverage file, merges the files with
``verilator_coverage`` and writes ``build/cov/report.txt``. The report gives, for
each of ev_csr, ev_rdma, ev_wdma, ev_xform, ev_seq, ev_loc, ev_kes, ev_fix and
ev_pwr, the line points (statement blocks and branch arms) and toggle points, how
many were hit at least once, and the share. A point of a module with several
instances counts as hit when any instance hit it. For ev_seq and ev_kes it also lists
the source lines whose blocks were never reached, as runs of lines. The flow fails
when a run fails or leaves no coverage file or an empty one, when the merged file is
empty or cannot be parsed, and when a unit has no line or no toggle points.
``COV_TESTS`` can be set on the command line to measure another subset.

The default subset has 33 tests: ``host_write_bursts``, ``encode_shapes``,
``encode_random``, ``unaligned_page``, ``zero_chunks``, ``all_queues``,
``irq_coalesce``, ``abort_busy``, ``abort_prefetched``, ``read_error``,
``write_error``, ``fetch_error``, ``reset_traffic``, ``invalid_desc``,
``global_halt``, ``register_rules``, ``delta``, ``delta_errors``, ``verify``,
``verify_bound``, ``recover``, ``recover_errors``, ``recover_abort``,
``recover_invalid``, ``repair``, ``repair_limit``, ``repair_beyond`` and six power
tests (all but ``power_race``). The long runs (``encode_perf``, ``recover_perf``,
``repair_random``) and the stop tests of a solve are left out. On the shared
eight-core machine the coverage build took about 12 minutes and the runs 18 minutes
at ``-j2``.

The figures below were measured with ``make coverage`` on a working tree that runs
VERIFY and has ``XformRunBeats`` at 32, before that tree was committed, so they can
move a little with the committed RTL.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Unit
     - Line points
     - Hit
     - Line %
     - Toggle points
     - Hit
     - Toggle %
   * - ev_csr
     - 241
     - 235
     - 97.5
     - 7,746
     - 5,852
     - 75.5
   * - ev_rdma
     - 273
     - 254
     - 93.0
     - 11,196
     - 8,926
     - 79.7
   * - ev_wdma
     - 257
     - 237
     - 92.2
     - 6,898
     - 5,251
     - 76.1
   * - ev_xform
     - 320
     - 292
     - 91.2
     - 10,740
     - 9,683
     - 90.2
   * - ev_seq
     - 738
     - 677
     - 91.7
     - 22,212
     - 15,803
     - 71.1
   * - ev_loc
     - 629
     - 583
     - 92.7
     - 19,288
     - 17,999
     - 93.3
   * - ev_kes
     - 450
     - 405
     - 90.0
     - 17,342
     - 15,879
     - 91.6
   * - ev_fix
     - 64
     - 64
     - 100.0
     - 1,840
     - 1,726
     - 93.8
   * - ev_pwr
     - 30
     - 30
     - 100.0
     - 198
     - 198
     - 100.0

Toggle points count every bit of every signal in both directions, including wide
data buses whose upper bits a short test never sets, so a toggle share below 100 %
is expected and says less than the line share. Line coverage says that a block ran,
not that its result was checked. The lines that were never reached move with every
change of the RTL, so they are not kept here. ``report.txt`` lists them, and the
unit designers read them against their code.

Checks of the testbench
-----------------------

``make tb-selftest`` runs the memory model against a small directed AXI4 manager
(random bursts with random IDs, far and near latency, in-order and reordering
modes, injected errors, reset with reads open, a read across 4 KiB and a stray
strobe that must be flagged) and the register driver against a small register
file. That the top-level tests can fail on a design fault is shown by the mutant
runs (``make mutants``), which plant one-line faults in a copy of the RTL.
``host_write_bursts`` first feeds the write check four made-up bursts (one clean, one
that runs from one shard into the next, one without strobes and one into an input
shard) and fails unless exactly the three faulty ones are flagged.

Known failures
--------------

A test that fails on the design as it stands is listed in
``dv/tb/known_failures.txt``, one line per test with its reason. It still runs and
prints its failure, but does not fail ``make test``. A listed test that passes
fails ``make test``, so the list stays true. Every line also goes into the
known-issues list.

Not covered yet
---------------

* The length and WLAST checks of the memory model are not exercised by
  ``tb-selftest``, whose manager never sends a wrong WLAST or a burst over 64 beats.
  The write check of the scoreboard is exercised on made-up bursts only (see Checks
  of the testbench).
* The write check classifies a burst by its first strobed byte. It does not require
  the strobes inside a shard to be contiguous, and it does not tell a job that is
  running from one that is queued behind it, since both have live buffers.
* Write-out beats per cycle are printed by ``host_write_bursts`` and have no target.

* The power tests read the clock enables, not the gated clocks, so a clock gate
  that ignores its enable or ``test_en_i`` is not caught at the top level. The test
  with ``test_en_i`` high checks only that the job still runs.
* The gating assertions of ev_top list the valids of each unit's ports by hand, so a
  new port must be added to them too. Level inputs (``array_half``, the bad-row maps,
  ``fix_cfg``) are not checked against the enables.
* ``recover_abort`` and ``recover_reset`` time their stop "while a tile is computed"
  from the bus alone: every input beat has arrived, no write has been issued, and a
  fixed number of cycles has passed, so they do not prove what the engine was doing
  at that moment. ``repair_stop`` and ``verify_stop`` find the solve through the
  ev_kes activity bit, which is also high while a command or a coefficient is offered
  to ev_kes. The 2,000 cycles in a row that they wait for make a solve certain, but
  they stop only two points of it, not every phase. The unit testbench of ev_kes
  stops it in each phase.
* Beyond min(n - k, 256)/2 the suspects of VERIFY are checked against the model,
  which takes the failing columns in stripe order. A design that took them in
  another order would fail ``verify_bound`` there, though it might still meet the
  host interface, which gives no order.
* DATA_WRITTEN of a FAILED REPAIR without erasures, whose shards were located in a
  tile before the failing one, is compared only with the bus, because the model
  does not say in which tile a shard joined B.
* At configurations other than the default, only ENCODE, ``invalid_desc`` and
  ``verify_random`` run (see Configuration sweep). DELTA, RECOVER, REPAIR, the other
  VERIFY tests, the host tests and the measured targets run on the default build
  only.
* The ``CQ_SIZE`` and ring-configuration write rules (writes ignored while
  enabled or busy) have no top-level test yet.
