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
       status array and the value of every byte the job may write. A RECOVER column
       that fails its check makes the prediction FAILED, with the tiles before it
       written and the erased shards UNRECOVERED. For REPAIR the model also gives the
       tile in which each located shard joined B and the tile in which the stripe
       failed (a solve failed, the limit was reached or B passed T).
   * - ``ev_clock_ctrl``
     - The clock controller and Q-channel requester of the system, with a monitor of
       the Q-channel and of everything that must hold still while the clock is
       stopped (see Power, quiesce and throughput tests).
   * - ``ev_scoreboard``
     - Watches the bus through the memory. Every read must fall in a ring or in an
       input of a job in flight. Every written byte must belong to an output of a job
       in flight and equal the predicted value, or to its status array, or to the
       completion ring. A write burst is the job's whose output shard or status array
       holds its first strobed byte, of the jobs that can be running, and every byte
       of it is charged to that job alone. Each record is checked when it lands. Its
       write check (``ev_write_check``) takes every write burst whole, requires it to land in
       a buffer of a job that can be running when its address is taken, or in the
       completion ring, and keeps the burst statistics of shard writes for the
       tests. The buffers are taken from the descriptors. A job with a transfer open
       is the running one, a job seen before the latest one has ended, and at most
       two jobs without a record in memory have been dispatched, each queue's in ring
       order (host interface, Ordering). Read bursts are held to the same order,
       line by line.
   * - ``ev_stop_watch``
     - Watches the AXI4 manager and the register port itself, in every top-level
       test. After the first SLVERR or DECERR on a read of a job's pointer list,
       shards or new data, or on a write into one of its output shards, no AR and no
       shard AW of that job may raise its VALID more than 16 cycles later (host
       interface, Errors). The same bound runs from the B response of a register
       write that sets ``Q_CTRL.ABORT``, for the job of that queue that is running
       and for any job of the queue that then completes ABORTED (host interface,
       Abort). A burst is the job's when one of its lines is one that the job may
       read or write and the job can be running in the dispatch order that the write
       check sees, so status-array and record writes and descriptor fetches never
       count, and neither does a burst that starts after a later job has a transfer
       of its own. We stop counting a job's bursts once its status array or its
       record is written, because the next job may start beside the record. When the record
       lands, every burst of the job that was open at the stop or started after it
       must have finished. A READ_ERROR or WRITE_ERROR record also needs an error
       response that the watch saw on the job's data, and an ABORTED record an ABORT
       write of its queue. At the end of a test it prints how many jobs it saw
       stopped and how many of their bursts started after the stop.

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
  whether the job issued a write burst into one of its output shards (a burst being
  the job's as the scoreboard charges it), and a WRITE_ERROR record must have it set.
  DATA_WRITTEN of a FAILED job follows from the tiles that it must have written.
* A job stopped by an error or an abort reports the bad-shard count and solves as
  they stood at the stop, so each is held to a range. B and the suspects only grow
  and the solves only add up. A REPAIR's count lies between the shards that the bus
  has shown in B (every shard marked erased and every shard that got a write burst)
  and the model's count for the whole job, and it is zero only in an abort that
  leaves every shard unwritten, since the list may not have been counted yet. A
  VERIFY's count is at most the model's. The solves are at most the model's, and at
  least one when the count holds a located shard. ENCODE, DELTA and RECOVER report no
  solves, and ENCODE and DELTA a count of zero. With a status array, the count of a
  REPAIR stopped by an error must equal the number of shards marked UNRECOVERED or
  WRITE_ERROR, plus at most those marked READ_ERROR. A pointer-list READ_ERROR is
  held to none of this.
* A job that completes with the model's status has every predicted output byte in
  memory, and each of them came in a strobed beat of the job's own bursts that the
  memory took with OKAY, so a byte that already held the right value does not count.
  The one exception is a shard that REPAIR locates: REPAIR writes the rows of B tile
  by tile, and the shard joins B no later than the tile of the first column that the
  model changes in it, so only its bytes from that tile on must be written. Every byte
  of the status array, when the job writes one, must likewise come in a strobed beat
  of the job, taken or refused. The host interface asks for no byte to be written
  exactly once, so repeats pass. A job that completes OK also has a stripe that, read
  back from memory, has a zero syndrome in every column. This codeword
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
* Every line of a read burst that is not a descriptor fetch must be one that a job
  able to run when the burst's address is taken may read. Only descriptors are
  fetched ahead of dispatch (host interface, Descriptor rings and Ordering), so a
  read of the pointer list, a shard or the new data of a job that is still queued
  behind the running one fails, and so does a read by a job after a later one has
  started. Each line is checked on its own, so a burst that runs from a line of the
  running job into a line that only a queued job may read fails too. A burst is one
  job's transfer, so it also fails when every line belongs to a job able to run but
  no one of them may read all of it. A line that the running job may read as well
  proves nothing, and while no transfer is open, a read by the job queued directly
  behind the last running one is taken as that job's start.
* A read counts as a job's traffic only when it is charged to that job: the one job
  able to run that may read the whole burst. A read of a line that a queued job
  shares with the running one is the running job's, so the queued job still counts
  as not started when software replaces its slot or its queue's abort is
  acknowledged.
* The status array's address is taken only after the B of every shard write of the
  job, and the record's only after the B of every shard and status-array write, a B in
  the same cycle counting as too late. The status array is written only with
  STATUS_EN.
* A FAILED job has written every column of every tile before the failing one, in
  every shard of B from the tile in which it joined B, with the model's values, and
  nothing from the failing tile on. A REPAIR writes no byte of a located shard before
  the tile in which it was located.
* No byte that a job's bursts strobe may lie outside its output bytes and its status
  array, a tile that failed its check included.
* A job stopped by an error or an abort may leave some outputs unwritten, but every
  byte that it did write must equal the predicted value and still hold it when its
  record lands, and nothing is written into its buffers after its record.
* At an abort acknowledgement, a job of that queue that has moved any data must
  already have its record.
* INVALID and FETCH_ERROR jobs move no data (an INVALID RECOVER or REPAIR with too
  many erasures reads only its pointer list) and have every other record field zero,
  with the error index 0xFFFF.
* In RECOVER and REPAIR the refill and the write-out touch disjoint rows.
  ``ev_top_rows_check``, bound into ev_top in every engine and sweep build, fails a
  scratchpad write of ev_rdma to a row in B (a row that ev_loc marks while the half
  is away from the array is let through for that half, because the reload after the
  solve discards it), a write-out read of a row not in B, a write-out read of a row
  that the refill has written since the half left the array, and a scratchpad
  write-out command without ``only_bad``. Mutant rows 81 and 82 show the first two
  firing. No fault has shown the last two firing.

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
       re-enabling, and at least one job must have completed ABORTED.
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
   * - ``write_error_stop``
     - Shards of 2 bytes, each in a 64-byte block of its own, so that every shard
       write is a burst of one beat. ENCODE (2048, 1024) with SLVERR on every parity
       write, RECOVER (2114, 1090) with 400 data shards erased and SLVERR on the
       lowest of them, and DELTA (1024, 512) with SLVERR on the first parity shard.
       Each must complete WRITE_ERROR with DATA_WRITTEN set and the index of the shard
       of the first error response on the bus. Its status array marks that shard
       WRITE_ERROR, the rest of B UNRECOVERED in the RECOVER, and every other shard
       OK. ``ev_stop_watch`` fails any burst of the job that starts more than 16
       cycles after the error and prints how many started after it. A clean job of
       the same type must complete OK behind each.
     - write-out going on after the first write error
   * - ``write_error_repair``
     - REPAIR (256, 224) with 4 KiB shards in four tiles. DECERR on the tile-1 row
       of a shard located in tile 1, with four shards erased and three located, then
       SLVERR on the tile-2 row of an erased data shard, with six erased and two
       located in tile 0. Each completes WRITE_ERROR with DATA_WRITTEN set, the
       refused shard's index and a bad-shard count of every shard in B. Its status
       array marks the refused shard WRITE_ERROR, the rest of B UNRECOVERED and every
       other shard OK. Every output byte holds the model's value or its old one, and
       the tiles before the refused one hold the model's. A REPAIR of the same queue
       then completes OK.
     -
   * - ``write_error_verify``
     - VERIFY (128, 96) of a clean stripe and of one with two bad shards, with
       SLVERR and DECERR on every write into any of its shards. They complete OK and
       MISMATCH with DATA_WRITTEN clear and their status arrays, no write burst
       goes into a shard, and the stop watch sees no stop.
     -
   * - ``write_error_two_shards``
     - RECOVER (256, 192) with a data shard (list index 10) and a parity shard (200)
       erased and refused in tile 1, the B response of the data shard's burst held
       back 900 cycles and the parity shard's 300, so that the later index is
       refused first in time. The record names shard 200, the first error response
       on the bus (host interface, Errors). Shard 10 may read WRITE_ERROR or
       UNRECOVERED. Then ENCODE (256, 192) with 2 KiB shards and parity shards 200
       and 202 refused in the same way, whose record names the shard of the first
       error response and whose status array marks only that shard.
     -
   * - ``write_error_status_off``
     - STATUS_EN clear: ENCODE (128, 64) with DECERR on a parity shard and RECOVER
       (256, 192) with SLVERR in tile 2 of an erased shard. The records are as with
       STATUS_EN set, and the status-array bytes are left as they were.
     -
   * - ``write_error_next_jobs``
     - ENCODE (256, 192) with DECERR on a parity shard runs on queue 0 while a
       RECOVER waits behind it on queue 0, an ENCODE and a REPAIR on queue 1 and a
       DELTA on queue 2. Every one of them completes OK after it, with the model's
       outputs, and no global halt is raised.
     -
   * - ``write_error_record``
     - ENCODE (64, 32) with SLVERR on a parity shard, whose record is refused with
       DECERR and its B response held back 3,000 cycles, while one small ENCODE waits
       on each of queues 4 to 6. Only this first write into the slot is refused.
       ``STATUS.HALTED`` is set with cause 2, queue 3 and
       the job's ring index, and the job's status array marks the refused shard. At
       most one job runs beside the refused record, its record takes the freed slot
       and ``CQ_PROD`` moves by that one record only. No other job starts until
       ``STATUS.HALTED`` is cleared, and then they all complete.
     -
   * - ``write_error_abort``
     - B responses 300 to 400 cycles late. ENCODE (256, 192) and RECOVER (256, 192)
       with 40 erased are aborted with 6 and 16 writes outstanding. Each completes
       ABORTED with DATA_WRITTEN set, no status array and the error index 0xFFFF,
       no burst starts more than 16 cycles after the ABORT write's B, and every
       output byte holds the model's value or its old one. Then an ENCODE is aborted as soon as
       its SLVERR comes back, and may complete WRITE_ERROR or ABORTED (host
       interface, Concurrent requests). A clean ENCODE follows.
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
   * - ``register_rules``
     - ``Q_BASE_LO`` and ``Q_SIZE`` of an enabled queue and ``CQ_SIZE`` with the
       scheduler on are written and must read back unchanged. Once the queue is
       disabled, ``Q_SIZE`` written with 0 stores 1 and sets ``Q_HEAD`` and ``Q_TAIL``
       to 0, and ``Q_TAIL`` ignores the bits at and above ``LG_ENTRIES``. A write with
       WSTRB 0011 gets SLVERR and changes nothing, and accesses to offsets 0x040, 0x300
       and a queue's 0x2C get SLVERR and read zero. ``ID`` reads through a 4 KiB alias,
       and a job then runs on the resized two-slot ring.
     -
   * - ``invalid_desc``
     - One descriptor per illegal field: opcode 0 and 6, a reserved flag, reserved
       bytes, n = 1, n = 4,097, n = 2^MAX_LG_N + 1 (when that is below 4,097),
       lg_t = 12, 2T > n, shard length 0, odd and over 1 MiB, a misaligned pointer
       list, DELTA index k, odd DELTA address, REPAIR with T = 512, RECOVER with
       T + 1 erased. Then a legal job on the same queue.
     -
   * - ``zero_stripe``
     - ENCODE of four stripes whose data shards are all zero (32, 128, 9 and 200
       shards). Each must complete OK with every parity byte zero.
     -
   * - ``unaligned_shards``
     - ENCODE with every shard 2 to 62 bytes off a line, a parity shard crossing a
       page at 0xFC2, k/n = 0.5 with a lone unaligned parity shard (64, 32) and data
       shard (16, 8), and (2, 1) with an unaligned data shard, then an unaligned
       parity shard.
     -
   * - ``wrr_credit``
     - Queue weights 3, 2 and 0 with 2, 4 and 2 jobs buffered behind a full
       completion ring. The dispatch order 0 0 1 1 1 2 1 2 is checked against the
       scheduling rule. Queue 0 runs out of jobs with credit left, and later so does
       queue 1.
     -
   * - ``abort_all``
     - Two long jobs per queue. All eight queues are aborted back to back once every
       queue shows PREFETCHED or RUNNING. Eight ABORT_DONE are checked, the running
       job must complete ABORTED and no record may follow the acknowledgements. After
       re-enabling, every remaining job must complete OK in ring order.
     -
   * - ``reset_loaded``
     - Two long jobs per queue, reset with every queue loaded and traffic in flight.
       The reset values are checked, then two jobs per queue run to completion.
     -
   * - ``mixed_random``
     - All five job types on all eight rings at once, 48 jobs by default. Each seed
       draws its own job-type weights (1 to 4, INVALID 1 to 2), rings of 4 to 32
       slots, queue weights (0 to 7, later 0 to 15), a completion ring of 4 to 64
       entries, coalescing counts of 0 to 6 with or without a timeout, and interrupt
       enables. Most codes have up to 64 shards,
       some up to 512 and a few up to 4,096 (REPAIR up to n - k = 256), with every
       n - k allowed. Shards hold 1 to 4,100 symbols (at most 12 above n = 512) and
       sit on the 64-byte grid, at an even offset into a line, across a 4 KiB page or
       at its end. VERIFY gets clean stripes, up to min(n - k, 256)/2 bad shards, or
       one to three past that. RECOVER gets up to n - k erasures, and now and then one
       or two more (INVALID). REPAIR gets 2e + f up to n - k, or one to three past it.
       Bad symbols fall in one to three columns. Between one job in twenty and one in
       three has one illegal descriptor field. Every 1,000 to 20,000 cycles a queue is
       aborted (mostly the running job's) or paused, and after a third of the aborts
       software rewrites the first slot left in the ring. Every 2,000 to 12,000 cycles
       the memory profile (near, middling, far, or ready under 60 % of the time), a
       queue's coalescing or weight, or the polling interval changes. A quarter of
       the doorbells are held back for a while. The first job of each type runs
       before any stop and must end as the model predicts. Once the run is idle and
       every coalescing timer has run out, ``Q_PENDING`` must be 0 on a queue with a
       timeout and equal the queue's completions modulo ``COUNT`` on a queue whose
       settings never changed, and ``IRQ_LINES`` and ``irq_o`` must follow the
       enabled causes. ``+jobs=N`` gives a longer run and ``+seed=N`` another
       stimulus on the same initial state. ``+solve_min_lg_t=N`` keeps VERIFY and
       REPAIR at n - k of 2^N or more. A run of 48 jobs takes 20 to 75 s of
       wall time on the shared machine (``make tb-test-mixed_random`` and the
       binary run with ``+seed=1`` to ``+seed=24``).
     -
   * - ``host_addresses``
     - Every descriptor ring, the completion ring and every job buffer above 4 GiB,
       each ring with a high address word of its own, many with bit 63 set. The
       completion ring runs across a 4 GiB boundary at slot 4, ring 0 at slot 8 and
       ring 1 at slot 1, and 20 jobs on ring 0 take it round its 16 slots. One job of
       each type on (24, 16) with 200-byte shards has a data shard 2 bytes and a parity
       shard 62 bytes into a line, its pointer list 8-byte aligned and its status array
       at an odd address, each running across a 4 GiB boundary of its own, and so does
       the DELTA new data. A (2, 1) ENCODE has 1 MiB shards, the largest length, across
       a boundary at a 2-byte offset. The base registers must read back as written,
       VERIFY must name exactly its two bad shards and REPAIR its one located shard,
       and ``CQ_PROD`` must give the records' slot and phase after three passes round
       the ring.
     -
   * - ``scheduler_enable``
     - ``CTRL.ENABLE``, ``STATUS.BUSY`` and the completion-ring registers. With the
       scheduler off and idle, ``CQ_CONS`` ignores bits at and above ``LG_ENTRIES``,
       ``CQ_SIZE`` written with 0 stores 1, an accepted size write sets both indices to
       0 and the phase to 1, and the ring is moved. Two descriptors rung with the
       scheduler off are neither fetched nor dispatched for 1,000 cycles, ``qactive_o``
       stays low, and ``Q_STATUS``, ``Q_HEAD`` and ``STATUS`` do not move. Once the
       scheduler is on, with reads 200 to 260 cycles away, BUSY must be set while
       queue 0 shows FETCHING before its first dispatch, and while its (256, 192) job
       runs. The scheduler is turned off during that job: ``CQ_SIZE`` and
       ``CQ_BASE_LO`` writes are ignored while BUSY, the job completes OK, the
       descriptor behind it is not dispatched for 3,000 cycles, descriptors rung on
       two other queues are not fetched, BUSY falls and ``qactive_o`` stays low. The
       held jobs then run in a moved ring, and ``BUILD.VERSION`` must read 1.
     -
   * - ``abort_rules``
     - Far reads. A (256, 192) job runs on queue 0 while the fetch of the descriptor
       behind it gets SLVERR, so the entry holds a fetch error. ``Q_CTRL`` is written
       with ABORT and ENABLE together, then, while ABORTING is set, with ENABLE, with a
       second ABORT, and ``Q_SIZE`` and ``Q_BASE_LO`` are written: ``Q_STATUS`` must
       show ABORTING without ENABLED throughout and the ring registers must not change.
       After the acknowledgement the running job has its record, the entry is dropped
       with no FETCH_ERROR record, ``Q_STATUS`` reads 0, ``Q_HEAD`` 1 and ``Q_CTRL``
       its weight with ENABLE and ABORT clear. Writes to ``Q_HEAD``, ``CQ_PROD``,
       ``ID`` and ``STATUS.BUSY`` answer OKAY and change nothing. Once the queue is
       enabled the slot is fetched again and completes OK. A dispatched fetch error
       on queue 1 then halts it, and writing ENABLE clears ``Q_STATUS.HALTED`` and
       runs the next slot.
     -
   * - ``tail_rewind``
     - Fixed memory latencies, no backpressure and one register access at a time, so
       that the runs differ only in the cycle of one write. A descriptor is rung on an
       empty ring and ``Q_TAIL`` is written back to the head while the descriptor is
       about to be dispatched. What lets it go is held and released a set number of
       cycles before the write starts, from 40 before to 12 after in steps of one
       cycle: the read data of its fetch, the write responses of a job on another
       queue, or a completion slot (a ``CQ_CONS`` write, which shares the write
       channel and so comes at least a few cycles before or after the rewind). Each
       run must end in one of the outcomes of the host interface (Descriptor rings).
       The write lands before the dispatch: the ring is empty with the head on the
       descriptor, which stays buffered and does not run, and once the tail moves on it
       runs as fetched although software has rewritten its slot under another tag,
       without the slot being read again. The write meets the dispatch: the descriptor
       runs, head and tail read the next slot and nothing is buffered. The write lands
       later: the head is one past the tail, the descriptor runs once and nothing after
       it runs. Along each sweep the outcomes must come in that order, and the fetch and
       job sweeps must show all three. The runs that end in the middle outcome must
       share one cycle of release against the rewind, and no other run may have it.
       For the job sweep that cycle is taken from the record of the job on the other
       queue, because its end does not move with every step of the release. The
       completion-slot sweep cannot place the write in the dispatch cycle, because the
       ``CQ_CONS`` write and the rewind take turns on one write channel, so it goes
       straight from the first outcome (rewind first) to the last (slot freed first).
       ``+dispatch_rule=past`` expects the older rule, under which the head steps past
       the tail in the dispatch cycle, and fails a sweep in which a run empties the
       ring. Run on the ev_csr of that rule, the default fails every fetch and job
       sweep. Then 40 rounds (``+rounds=N``) on two to eight rings at once, with random
       latencies and the completion service running. Each ring gets one to four
       descriptors, and 44 to 184 cycles after the doorbells each ring's tail is
       written back to its first slot without a record, to a slot between that and its
       tail, or to the slot before it, and the queue is paused straight away. The
       paused head must be the first slot without a record, and ``Q_TAIL`` must read as
       written or equal the head (a write that met a dispatch). Software keeps the slots
       up to the tail if it lies ahead of the head, withdraws the rest, which must
       never run, adds up to two new descriptors and enables the queue, and every kept
       and new descriptor must complete. At the end the engine must be idle with every
       head equal to its tail. ``+seed=N`` gives another stimulus, and a run takes about
       60 s of wall time on the shared machine.
     -
   * - ``ring_accounting``
     - 400 descriptors (``+jobs=N``) in three phases (``+phases=N``) over all eight
       rings of 2 to 16 slots, with a completion ring of 2 to 16 records: short ENCODE
       jobs, one in five INVALID, and one in five with shards of 512 bytes to 4 KiB, so
       that aborts find jobs running. The memory fails the fetch of about one descriptor
       in sixteen (``+fault_percent=N``) with SLVERR or DECERR, at most one armed per
       queue at a time. Three aborts in four go to the queue of the running job, if one
       runs. A quarter of the doorbells are held back for a while. Every 200 to 3,000
       cycles one of these happens: a queue is paused, aborted, or has descriptors
       withdrawn from its tail end the way the host interface gives (disable, read
       ``Q_HEAD``, rewrite slots and tail, enable) with up to two new ones added, a queue
       gets a new ring size once all its records are consumed, software leaves the
       completion ring alone for 500 to 8,000 cycles, the scheduler is off for up to 2,000
       cycles, or the memory profile changes. After each pause, abort and withdrawal the
       head must be the first slot without a record, ``Q_TAIL`` must read as written and
       no entry may stay buffered. Every FETCH_ERROR record must carry tag 0, its slot
       and queue, a bad-shard count of 0, error index 0xFFFF, no solves and no flag but
       the phase, with no traffic of its job. ``Q_IRQ_STATUS.HALTED`` must be raised.
       When software has not enabled the queue since the failed fetch, the queue must
       read HALTED without ENABLED, ``Q_HEAD`` the slot after the failed one, and the
       descriptor behind it must not have moved data. Software then clears the cause
       and enables the queue. Between phases the scheduler is turned off, ``STATUS.BUSY``
       must fall, and software takes every record. ``CQ_SIZE`` gets a new size, 0 now
       and then, which must read back as 1, usually with a new ``CQ_BASE``. Both indices
       must then read 0 with phase 1. Each queue is then disabled and left alone, copied
       to a new ``Q_BASE`` with its descriptors kept, given a new ``Q_SIZE`` with its
       descriptors withdrawn and up to three new ones, or both. The old copy of a moved
       ring is overwritten. Head and tail must read as before a move and 0 after a size
       write. At the end the records, counted as they land and as software consumes
       them, must number the descriptors submitted less those withdrawn, ``STATUS`` must
       show neither BUSY nor HALTED, no transfer may be outstanding, and every queue must
       have head and tail at software's tail with no fetch, entry, job, abort or halt
       left. The run fails when it sees no fetch error or no halt it could check, or
       moves and resizes no ring. ``+seed=N`` gives another stimulus. With ``+seed=1``
       it took 296,283 cycles for 420 descriptors, 36 of them FETCH_ERROR with their
       halts checked, two completion rings, eight ring moves and four resizes with
       descriptors in the ring.
     -
   * - ``tail_withdraw``
     - The withdrawal of the host interface (Descriptor rings): ``Q_CTRL.ENABLE`` is
       cleared, ``Q_HEAD`` is read once the write has its response, and software keeps a
       random number of the descriptors from the head on, rewrites the first kept slot
       under a new tag half the time, withdraws the rest, adds up to two new ones, writes
       the tail and enables the queue. It enables either straight away or once
       ``Q_STATUS.FETCHING`` has fallen, so some enables meet a discarded fetch still
       outstanding. Right after the disable ``Q_STATUS`` must show neither ENABLED nor
       PREFETCHED, and PREFETCHED must still be clear just before the enable. The slots
       before the head must complete, the withdrawn and replaced descriptors must never
       run, and a kept or new descriptor at the head must be read again after the enable
       before it runs. First, with fixed latencies (64-cycle reads), no backpressure and
       the service stopped, three descriptors are rung on an idle ring and the disable is
       started 0 to 600 cycles after the doorbell, in steps of 2 (``+sweep_step=N``) up
       to 400 and of 6 beyond, and on past 600 until a disable finds two descriptors
       dispatched. So it lands before the fetch, with the fetch in flight, while the
       first job runs with the next entry fetched, and after the second dispatch. On an
       idle engine the dispatch follows the fetch's data within a few cycles, so the same
       trials are then run with the completion ring full (15 INVALID records from the
       other queues left unconsumed), which holds every dispatch until software
       consumes. These disables start 0 to 128 cycles after the doorbell in steps of 8
       (four times ``+sweep_step=N``), so they land before the fetch, with the fetch in
       flight and with the entry buffered, and none of them may find a descriptor
       dispatched. The sweep fails unless it has a disable with the fetch in flight,
       one with the entry buffered, and disables with none, one and two or more
       descriptors dispatched. Then 40 rounds (``+rounds=N``) on two to eight
       rings at once with random latencies, backpressure and the service running, each
       ring withdrawn at a random time up to 264 cycles after the last. After each
       withdrawal the ring must run dry with head and tail at software's tail, and at
       the end the engine must be idle. The run fails when no enable met an outstanding
       fetch, or no slot was rewritten or withdrawn. ``+seed=N`` gives another stimulus.
       With the run flags of ``make`` it took 702,166 cycles for 439 withdrawals. Of the
       17 disables with the completion ring full, 8 found the entry buffered, against
       none of the 234 on the idle engine. Seeds 2 to 4 pass as well.
     -
   * - ``abort_fetch_error_record``
     - Fixed latencies (24 cycles for reads, 48 for write responses), no backpressure
       and no skew on the register port, so that the rounds differ only in the cycle of
       one write. A descriptor whose fetch gets SLVERR is rung with a good one behind
       it. A dry run finds the FETCH_ERROR record's AW and B, and each round then writes
       ABORT one cycle later than the one before, from 40 cycles before that AW to 8
       after that B, on all eight queues in turn and across the wrap of their
       four-slot rings. Only ABORT_DONE is enabled, so ``irq_o`` gives the cycle of the
       acknowledgement. When the error was dispatched, exactly one record must land,
       its B must come before ABORT_DONE, and then ``Q_STATUS`` must read HALTED alone,
       ``Q_IRQ_STATUS`` COMPLETION, HALTED and ABORT_DONE, and ``Q_HEAD`` the slot after
       the failed one. When it was dropped, no record may come, ``Q_STATUS`` must read
       0, only ABORT_DONE may be set and the head stays on the failed slot. Either way
       ``Q_TAIL``, ``Q_CTRL``, ``Q_PENDING``, ``CQ_PROD`` and ``STATUS`` must read as
       the interface gives, every fetch of the queue must have returned before
       ABORT_DONE and none may follow it, and after the queue is enabled again (which
       must clear HALTED) the dropped descriptor and the one behind run once each. The
       sweep fails unless some aborts land before the dispatch, some while the record
       is in flight and some after its B. On the default build the record's AW comes
       36 cycles and its B 84 cycles after the doorbell, and of the 93 rounds 25 aborts
       land before the dispatch, 6 before the AW, 48 with the record in flight and 14
       after its B. ABORT_DONE follows the record's B by 4 to 15 cycles, and a run takes
       96,470 cycles (``make tb-test-abort_fetch_error_record``).
     -
   * - ``global_error_rules``
     - ``ERROR``, ``STATUS`` and ``Q_IRQ_STATUS`` written around two global halts, a
       status-array write error of queue 5's slot 3 and a refused record of queue 6's
       slot 2. Before, during and after each halt, writes of 1 to GLOBAL_ERROR on
       every queue and writes of 0, all ones and the complement of its value to
       ``ERROR`` answer OKAY and change nothing. During a halt every queue shows
       GLOBAL_ERROR, ``irq_o`` and ``IRQ_LINES`` are high on exactly the queues that
       enable it (0, 2, 5 and 6) and follow a change of the enable, all ones written
       to ``Q_IRQ_STATUS`` clear COMPLETION but leave GLOBAL_ERROR, and writes to
       ``STATUS`` without the HALTED bit leave the halt, ``ERROR`` and the job held
       on queue 1 or 2 as they were. Writing HALTED clears ``ERROR`` and every
       GLOBAL_ERROR, lowers the lines and lets the held job run.
     -
   * - ``large_rings``
     - Rings of 256, 512 and 1,024 slots on queues 1 to 3, fed at once, each round its
       wrap, with a completion ring of 512 records that wraps four times. A full ring
       of 255 descriptors is then rung on queue 1 with one doorbell while the scheduler
       is off, from the middle of the ring. The completion ring is then resized to
       32,768 records, which must set ``CQ_PROD`` to slot 0 with phase 1, and queue 0,
       with a ring of 32,768 slots, takes 32,784 descriptors round its wrap beside 300
       on queue 1 and 100 on queue 2, so that the completion ring goes round once and
       ``CQ_PROD`` must end with phase 0. Each ring holds up to 200 descriptors at a
       time. Seven descriptors in eight fail validation (opcode 0) and the rest, and
       every one within 8 slots of the largest ring's wrap, are (8, 4) ENCODE jobs with
       64-byte shards. Doorbells come after 1 to 16 descriptors and carry random bits
       at and above ``LG_ENTRIES``, which ``Q_TAIL`` must ignore. After each phase every
       queue must have head and tail at software's tail and nothing outstanding.
       ``+max_lg=N`` gives the largest ring and completion ring 2^N entries instead.
       A run takes 35,399 descriptors through the engine in about 1.26 million cycles,
       214 s of wall time on the shared machine (``make tb-test-large_rings``).
     -
   * - ``long_rows``
     - Rows of hundreds of beats in every writing job type, rung on queue 0 in this
       order: RECOVER (4, 2) with a data and a parity shard erased, REPAIR (4, 2) with
       one shard wrong in every column, REPAIR (4, 2) with two shards erased, DELTA
       (4, 2), ENCODE (4, 2) on random data and ENCODE (4, 2) on all-zero data, each
       with 34,442-byte shards, so that a row is 539 beats. Shards of even list index
       are 64-byte aligned and the others sit at an odd multiple of two bytes, up to
       54. Last comes RECOVER (8, 6) with aligned 32,768-byte shards, whose rows are
       exactly one 512-beat tile. As each record lands, every byte of every output
       shard must have been written with OKAY and must hold the model's value, the 64
       bytes on either side of the shard must be neither written nor changed, and the
       record must be OK with DATA_WRITTEN. A shard that fails is reported as runs of
       columns. The test fails when the first row of an output shard is shorter than
       512 beats. It was shown failing on a design that wrote a run of b beats as
       b mod 512 lines: the RECOVER, both REPAIRs and the all-zero ENCODE completed OK
       with only their first 27 lines written (columns 0 to 863 of 17,221 at an
       aligned shard, 0 to 848 at offset 30), and the RECOVER (8, 6) stopped the run
       on ev_wdma's run-length assertion at cycle 107,179. The run took 13 CPU seconds.
     -

Edge tests
~~~~~~~~~~

These tests aim at the outcomes a storage engine must never have: a corrupted or
non-codeword write, a lost or repeated job, a hang, and a write after an acknowledged
abort. Each aims at a case that the other tests reach only by chance, and each fails
when it misses the cases it aims at, not only when a check fires. The stop sweeps
abort copies of one decode template so that the stop pulse falls on every cycle of a
window, and every copy gets the stop-state checks (record before ``ABORT_DONE``, no
write after it, written lines the model's or the old ones, the next job right).
Every test of the table has been shown failing on a planted fault of its path (see
Checks of the testbench, where the mutant rows are listed).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and checks
   * - ``repair_stop_solve_end``, ``verify_stop_solve_end``
     - The stop pulse swept over 19 cycles around the end of the first solve of a
       REPAIR and of a VERIFY. The pulse cannot fall 1 or 2 cycles before the done,
       and at least 17 positions must be hit. Every copy must end ABORTED with
       nothing written.
   * - ``recover_stop_last_chunk``
     - The stop pulse swept over 17 cycles around the first chunk of the last tile of
       a RECOVER, where the runner enters ``CmpFwdLook`` from ``CmpIdle``. At least 16
       positions must be hit.
   * - ``fetch_error_abort``
     - 27 rounds of a fetch error on a queue that is aborted around the dispatch of the
       error, with a good descriptor behind it. Either the error is dispatched first
       (its record lands before ``ABORT_DONE`` and the queue halts) or the entry is
       dropped and the slot runs once after the queue is enabled again. Both outcomes
       must occur, and the descriptor behind must run exactly once.
   * - ``repair_far_beyond``
     - 40 REPAIR stripes with errors beyond the bound: 36 of 16 to 64 shards, some
       with erasures and some with a solve limit of 1, and 4 of four tiles whose third
       tile goes past the bound. The scoreboard's checks apply to every job (the
       model's status, every written byte, the codeword check of written stripes).
   * - ``repair_located_rows``
     - REPAIR on stripes of three tiles whose later tiles add located rows, with the
       data, status and codeword checks of every written shard.
   * - ``abort_slots_full``
     - An all-zero ENCODE (16, 8) of 128 KiB shards, whose eight tiles get one
       WriteZeroRows command each and no transform, with B responses 20,000 to 21,000
       cycles after the write. The commands of four tiles then hold ev_wdma's command
       slots while the next tile's command is offered. The ABORT is written once
       ev_seq's state probes show that command offered for 256 cycles, and the test
       fails if none waits that long. The job must end ABORTED with DATA_WRITTEN set and
       no burst later than 16 cycles after the ABORT write's B, and a clean ENCODE must
       follow.
   * - ``abort_slots_loading``
     - The state of ``abort_slots_full`` with a load in flight. ENCODE (256, 128) of 8 KiB
       shards has eight tiles of 512 columns, each one data chunk of 128 rows of 1 KiB,
       which ev_rdma reads in about 160 bursts against its 64 read IDs. Tile 0 and tiles
       5 to 7 hold random data, tiles 1 to 4 zeros. Reads are answered after 1,000 to
       1,200 cycles and the memory holds every B. Tile 0's write-out then stops at 32
       bursts, the WriteZeroRows commands of tiles 1 to 3 take the other command slots,
       and tile 4's command is offered while tile 5's chunk loads. The ABORT is written
       once that command has been offered for 256 cycles. In the cycle of its B the
       command must still be offered, writes must be out, and tile 5's load must have
       asked for some but not all of its lines, or the test fails. The B responses stay
       held 4,000 cycles more. The job must end ABORTED with DATA_WRITTEN set and error
       index 0xFFFF and no burst later than 16 cycles after the ABORT write's B, and a
       clean ENCODE must follow.
   * - ``error_slots_loading``
     - The same state, stopped by an error response instead of the ABORT. In the first
       job a read burst of tile 5 that has not answered yet gets SLVERR. In the second
       every parity write of tile 0 gets SLVERR and the memory lets one B through. The
       state is checked as in ``abort_slots_loading``, in the cycle of the error
       response, and the B responses stay held 4,000 cycles after it. The jobs must end
       READ_ERROR and WRITE_ERROR with DATA_WRITTEN set, the index of the shard of the
       first error response and a status array that marks that shard alone, with no
       burst later than 16 cycles after the response. A clean ENCODE follows each.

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

The gated clocks themselves are read at the clock pin of each unit (``u_rdma.clk_i`` to
``u_fix.clk_i``), so a unit wired to the wrong gate shows as well as a gate that ignores
its inputs. These paths are written once, in the probe block of tb_top, and tb.mk builds
them only when all nine instances are in ev_top. The control interface counts the rising
edges of each. In every cycle of every power test, each unit's clock must rise at the
end of the cycle exactly when the engine clock runs and the unit's enable or
``test_en_i`` was high in that cycle. An edge with both low and a missing edge with
either high each fail the test. A cycle in which the testbench changes ``test_en_i`` is
skipped, because the change may land between the sample and the edge. Each test prints
the number of cycles checked.

Beside these, concurrent assertions at the end of ev_top check each gated unit on its
own ports, without ``unit_active``. No valid toward the unit (a command, request,
response, pulse or AXI4 response) may be high while its enable is low, and neither may
a handshake on one of its outputs or a pulse that it sends, because a gated unit would
miss the first and repeat the second. They are on in every top-level test.

Four more assertions there check the level inputs that a gated unit registers, or reads
without a register, with no valid beside them:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Assertion
     - Rule and reason
   * - ``seq_levels_gated_a``
     - ``bad_count`` and ev_fix's busy do not change while ev_seq's enable is low. ev_seq
       registers both in every cycle (the erasure count of the fix configuration and of
       the solve command, the router's copy of the busy).
   * - ``rdma_context_gated_a``, ``wdma_context_gated_a``
     - ``job_ctx`` does not change while the DMA unit's enable is low and a job is open,
       from ``job_start`` to the handshake of the job's end. Both units register the
       context in every cycle and use it only after ``job_start``, which wakes them, so
       between jobs it may change under a gated clock.
   * - ``fix_config_settled_a``
     - ``fix_cfg`` does not change in a cycle in which ev_fix is busy or is offered a
       scratchpad request or a buffer-port write. ev_fix reads it without a register from
       the request that wakes it until its pipeline is empty.

The other level inputs need no check of their own. ev_spad steers every request by
``array_half`` in the cycle of its valid and registers the half only beside a read.
ev_xform reads the bad-row map only while it is busy. ev_loc takes the erasure count
with a command, and its root search takes a byte of the bad-row map with each read it
issues and carries it with the read. ev_seq reads the bad-row and located-row maps, the
idle outputs of the DMA units, DATA_WRITTEN and the Omega result without a register or
only while a job runs.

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
       with ``test_en_i`` high. After that job every enable must fall, and each unit's
       clock must then rise in each of 600 idle cycles while ``test_en_i`` stays high, and
       in none of 600 once it is low. In
       every cycle an enable must be high while its unit is active, and the ev_rdma
       and ev_wdma enables while reads or writes are outstanding or read data or a
       write response is presented. Once both buses are quiet, every enable must fall
       exactly 64 cycles after the last cycle in which a unit was active and exactly
       64 cycles after the write response of the last record (the last active cycle),
       and stay low for 600, and QACTIVE must be low from 32 cycles on.
       Prints the share of job cycles in which each enable was high. A planned
       stall that never comes fails the test: both stalls of the ENCODE job, the
       read stall of the RECOVER job and the first of its six stalls with writes
       and no read in flight, which its last write-out makes certain. The other
       five may be missed when the job ends first, and the log gives how many came.
       ``+skip_stall=MODE`` (0 reads, 1 writes, 2 writes and no read in flight) makes
       no stall of that mode, so that a run can show a missed stall failing the test.
     -
   * - ``power_quiesce``
     - An idle block with one completion left unserviced, so that ``irq_o[2]`` is
       high. Six requests, each accepted exactly 11 cycles after QREQn falls (within
       the 256 of the specification) and never denied, with the clock stopped for 1
       to 4,000 cycles and QACTIVE low throughout. ``CTRL``, ``STATUS``, ``ERROR``,
       ``IRQ_LINES``, the completion ring's base, size, producer and consumer, and every
       register of each queue must read the same after each exit, and
       jobs run afterwards. Prints the worst accept latency.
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
JOBS 0x02: INVALID with no traffic checked)``. Every build of this project runs all
five types, so the host set-up of every test fails when ``JOBS`` reads anything but
0x3E, and that branch cannot pass a test on its own. When the bit is set, the same
descriptors run and the checks below apply on top of the common ones. The model
makes every stripe a codeword before the job is submitted, erased shards hold
random bytes, and bad shards are picked at random unless a row says otherwise.

The scoreboard adds four checks for these jobs. A read of a shard marked erased is
flagged, because the shard is no input of the job. The codeword check also runs on a
FAILED REPAIR or RECOVER, over the tiles that the model says were written, and a write
into a later tile is outside every live buffer. After a READ_ERROR or WRITE_ERROR that is not
on the pointer list, the status array must have been written, every erased or located
shard must read UNRECOVERED, and a RECOVER record must carry the erased count. A stopped
VERIFY instead marks LOCATED only shards that the model names as suspects, marks the
others OK, and counts as many suspects as it marks LOCATED (a suspect that carries an
error code may be among them). An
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
   * - ``recover_failed``
     - One symbol of a shard that is not marked erased is changed, so its column
       fails the check. (256, 192) with 4 KiB shards and 20 erased, data shard 40
       bad in column 1,100 (tile 2): FAILED with DATA_WRITTEN, tiles 0 and 1
       rebuilt. The same code with 63 erased and parity shard 230 bad in column 7:
       FAILED without DATA_WRITTEN. (16, 8) with two erased and one bad symbol,
       without STATUS_EN: FAILED, nothing written, no status array. Independently
       of the model, the record carries the erased count and the error index
       0xFFFF, every erased shard reads UNRECOVERED and every other shard OK, and
       no byte of an erased shard changes from the failing tile on. Then a legal
       job on the same queue.
     -
   * - ``recover_fail_drain``
     - The write-out of a passed tile still running when the next tile fails its
       check. Memory answers OKAY with 2 to 12 cycles of latency and raises WREADY
       in 2 % of cycles. RECOVER (4, 2), list entry 0 marked erased and placed at
       byte 30 of its block, 95,028-byte shards (tiles of 32,768 columns), one symbol
       of shard 1 changed in column 45,023 (tile 1). Every byte of columns 0 to 32,767
       of shard 0 must hold the codeword, nothing of tile 1 may be written, and the
       record must be FAILED with DATA_WRITTEN, the status array UNRECOVERED for
       shard 0. The test fails unless bytes of tile 0 still go out after tile 1's last
       read and more than 16 cycles after the job control has stopped. Then a legal
       job on the same queue.
     -
   * - ``repair_fail_drain``
     - As ``recover_fail_drain`` with REPAIR (4, 2) and one shard marked, beyond its
       bound in tile 1. The first 32,768 columns must also be codewords by the
       model's syndrome check.
     -
   * - ``abort_fail_drain``
     - The RECOVER of ``recover_fail_drain``, with an ABORT of its queue written
       8,000 cycles after the failed check, while tile 0 is still written out. No
       write burst may start more than 16 cycles after the ABORT write's B, every
       byte written must be right, at least one byte of tile 0 must be left
       unwritten (so the abort cut something), and the record must be ABORTED with
       DATA_WRITTEN and no status array, ahead of ABORT_DONE.
     -
   * - ``write_error_fail_drain``
     - As ``abort_fail_drain``, with SLVERR on every write of shard 0 from 8,000
       cycles after the failed check. No write burst may start more than 16 cycles
       after the first refused B, and the record must be WRITE_ERROR with index 0,
       the status array WRITE_ERROR for shard 0.
     -
   * - ``read_error_fail_drain``
     - RECOVER (4, 2) of 180,000-byte shards (three tiles), reads answered in 6 % of
       cycles and WREADY in 1 %, tile 1 failing its check while tile 0 is written out
       and tile 2 is loaded. From the failed check on, every read of shards 1 to 3
       gets SLVERR, so the loads that the stop cancelled come back with errors. No
       write burst may start more than 16 cycles after the first error response, and
       the record must be READ_ERROR with the index of a shard that was read, the
       status array READ_ERROR for it and UNRECOVERED for shard 0.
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
   * - ``delta_read_errors``
     - (64, 48) with 1 KiB shards: SLVERR on a read of the old data shard j (index 20)
       and DECERR on a read of parity shard 55, each a READ_ERROR with that index and
       READ_ERROR in the shard's status byte. Then a legal job.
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
   * - ``verify_past_t``
     - Stripes built so that a solve returns more new roots than the suspects have
       room for under T, each column with at most T/2 bad shards so that every solve
       is exact. (64, 48): 8 bad shards in one column, 1 in a later one, 8 new ones
       in a third (refused, 9 + 8 > 16) and 1 new in a fourth, so 10 suspects, 4
       solves and UNLOCATED. (64, 48): 8, then 1, then a column with one suspect and
       7 new shards, whose 7 new roots bring the suspects to exactly 16, then a new
       bad shard that the 16 explain: 16 suspects, 3 solves, no UNLOCATED. (24, 16)
       over three tiles: 4 in tile 0, then 1, 4 new (refused) and 1 new in tiles 1
       and 2: 6 suspects, 4 solves and UNLOCATED. The model must give the same.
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
   * - ``one_parity``
     - n - k = 1, where no solve can locate a shard. VERIFY: a clean (17, 16), one
       bad shard of (17, 16), two bad shards in one column and two in two columns of
       (43, 42), and two in two tiles of (223, 222), each MISMATCH with no suspects,
       a solve per failing column and UNLOCATED. REPAIR: one error of (17, 16) with
       a limit of 0 (FAILED, no solve), one error of (43, 42) with a limit of 1 and
       two errors in tile 1 of (223, 222) with a limit of 2 (FAILED after one solve),
       one erased data shard of (17, 16) and the erased parity shard of (43, 42) (OK),
       and one erasure with one error, whose outcome the model gives.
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
   * - ``decode_errors``
     - Codes of (64, 48) with 1 KiB shards. VERIFY with SLVERR on a data shard, DECERR
       on a parity shard and SLVERR on the pointer list, and REPAIR with DECERR on a
       data shard and SLVERR on the pointer list, each a READ_ERROR with the shard's
       list index or 0xFFFE. REPAIR with SLVERR on the write-back of its one corrected
       shard, a WRITE_ERROR with that index. A REPAIR after them must correct its
       shard. Written for the error paths of the decode jobs, and not yet run.
     -
   * - ``decode_read_errors``
     - (64, 48) with 16 KiB shards. VERIFY with bad shards 3 and 50 in columns 5 and 9,
       and REPAIR with shards 10 and 60 erased and shard 3 bad in column 5, each with
       a read of data shard 47 refused at column 5,984, which both load only after the
       first tile's solves. Independently of the model, VERIFY must complete READ_ERROR
       with index 47, two suspects, LOCATED for shards 3 and 50 and READ_ERROR for
       shard 47, and REPAIR READ_ERROR with index 47, three bad shards and UNRECOVERED
       for shards 3, 10 and 60. A VERIFY with one bad symbol follows.
     -

Stop-state tests
~~~~~~~~~~~~~~~~

These tests stop a job in each state of its program in ev_seq. They read the state
through five integer probes of ev_seq's state registers: the job control, the ENCODE
tile program, the decode tile program, the VERIFY program and the DELTA program. A
test runs (192, 128) stripes, one copy per state, and aborts each copy so that the
stop falls in that state. Every stop must give the ABORTED record before ABORT_DONE
and nothing written afterwards. The shards that the job may not write must be
unchanged, and every written line must hold the model's bytes. The next job on the
queue and a job on another queue must then complete correctly. A state in which the
abort did not land is printed as ``NOT STOPPED`` and is not counted.

Each test fails when it stops in fewer states than its minimum. The minimum is
what a run on the current design stops in, less the states that may be missed
without a fault. A state held for a single cycle that the run only hit on its second
or third try may be missed, because a shift of one cycle between the copies puts
the abort next to it. The ``MEASURE`` line of each test gives both counts. Run with
``+attempts=0``, which leaves no try, ``stop_states_delta`` stops in no state and
fails on its minimum.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - States stopped in one run
     - Minimum
   * - ``stop_states_encode``
     - All six ENCODE tile states, and ``StPointers``, ``StCount`` and ``StRun`` of
       the job control, each at the first try: 9 of the 15 aimed at. The other six
       cannot be stopped in (see below).
     - 9
   * - ``stop_states_delta``
     - 7 of the 7 DELTA states, each at the first try.
     - 7
   * - ``stop_states_verify``
     - 13 of the 13 VERIFY states. ``VerIdle`` (one cycle) took two tries.
     - 12
   * - ``stop_states_recover``
     - 12 of the 12 decode tile states. ``CmpFwdLook`` (one cycle) was missed in
       three tries at its middle span and stopped in at the second try at the next
       one (see below). ``CmpIdle`` (one cycle) took two tries. RECOVER never enters
       the six solve states, because it has no solve.
     - 10
   * - ``stop_states_repair``
     - 12 of the 12 decode tile states, missed and retried as in
       ``stop_states_recover``.
     - 10
   * - ``stop_states_repair_solve``
     - 6 of the 6 REPAIR solve states. ``CmpSolve`` (one cycle) took two tries.
     - 5
   * - ``stop_states_reset``
     - Reset with the memory in 15 samples, then jobs on the same queue and on
       another queue. Nine sampled states across the five job types fall before the
       job's first write. Four fall in the last tile once tile 0 is in memory (ENCODE
       ``StTileFft``, DELTA ``RunScale``, RECOVER ``CmpDrain`` and REPAIR
       ``CmpKes``), and two (ENCODE and RECOVER) once half of the lines of tile 0 are.
       The reset waits for its sample, so every sample is reached.
     - 15

An abort cannot be made to arrive in ``StDecode`` or ``StStart``, because it reaches
the job control 5 cycles after the register write and those states are over within
3 cycles of dispatch.

A runner state that is missed in all tries at its middle span is aimed at in up to
two more of its spans, the longest first and then those nearest the middle
(``+span_retries`` sets the count). Each try prints the length of ``StStop``. In
the decode tests the middle span of ``CmpFwdLook`` is the first chunk of the last
tile, entered from ``CmpIdle``. There ``StStop`` lasted two cycles, and the runner was
in ``CmpFwdAct`` by the stop pulse. In the next chunk's ``CmpFwdLook``, entered from
``CmpFwdWait``, ``StStop`` lasted one cycle and the runner held the state. This took
5 copies in a run of the ``tb-test-stop_states_recover`` build and flags, and the same
in ``stop_states_repair``.

After each reset of ``stop_states_reset`` the host must read every global and queue
register at its reset value, with ``qacceptn_o`` high and ``irq_o`` low, and no record
or write burst may follow. The shards that the job may not write must be unchanged,
and the next jobs must complete correctly as after a stop. The memory commits a write
burst whole once its last beat has arrived and drops one still arriving at the reset,
so the test records the lines committed before the reset. Each output byte must then
hold the model's value when its line was committed and its old value otherwise,
which makes every tile written before the reset hold the model's data. A sample that waits for tile 0 fails when
tile 0 is not complete at the reset. The tile widths are those of the specification
(ev_seq, Validation), worked out from the configuration that tb_top passes to ev_top,
so they follow the parity buffer and the halves of whichever build runs the test.
Where a tile row is narrower than a line, a line of tile 0 counts as written only
when the tile's own bytes in it are committed. The (192, 128) stripes of the
stop-state tests need a largest N of 256 or more, and on a smaller build every
stop-state test fails and names its stripe as INVALID.

The sweep does not run the stop-state tests. They were run once on the sweep point
``m16-l8-g8``, whose parity buffer holds 2,048 symbols and whose halves hold 4,096,
built by ``make COV_BUILD_FLAGS= build/sweep/m16-l8-g8/tb_top`` and started with
``+test=stop_states_reset`` and ``+test=stop_states_encode``. Both passed.
``stop_states_reset`` reset in all 15 samples, with 33 tiles in the ENCODE and DELTA
stripes and 34 in the decode stripes. There the two REPAIR samples that fall before the job's
first write on the default build come after six tiles are in memory, because the
first solve is in column 100.
``stop_states_encode`` stopped in 9 of the 15 states, as on the default build. On
``m16-l8-g6`` (largest N of 64), built and started the same way, both tests failed
with their stripes named INVALID (lg N), as they should.

Note that a DELTA aborted in ``RunIdle`` completed ABORTED with DATA_WRITTEN set, and
one of its 864 output lines, under a write burst that had been accepted, kept its old
bytes. The host interface chapter allows this (Outcomes of the data jobs, a DELTA
stopped after some parity was written, "possibly part of the current one").

Cover points
------------

These are the situations the tests are meant to reach. Each is reached by
construction in the named test, and the scoreboard's counters and the test's own
checks show it in the log. Each is also written as one or more cover properties in
``dv/cov/ev_cover_points.sv``, which is bound into ``tb_top`` of the engine build and
reads the bus, the register port, the Q-channel and a few nets of ev_top and ev_csr.
``make coverage`` reports every property as hit or missed (see Coverage).

.. list-table::
   :header-rows: 1
   :widths: 30 16 24 30

   * - Cover point
     - Test
     - How it shows
     - Cover properties
   * - Reads and writes of one job in flight together
     - ``abort_busy``, ``reset_traffic``, ``abort_all``, ``reset_loaded``
     - the test waits for both before acting. A burst counts for the job when it is
       issued while the job runs and is neither a descriptor fetch nor a completion
       record.
     - ``rw_overlap_c``
   * - 64 reads outstanding, 32 writes outstanding
     - ``encode_perf``, ``abort_busy``
     - peak counts printed by the memory
     - ``reads_max_c``, ``writes_max_c``
   * - Read data returned out of order across IDs, and interleaved
     - every test with reordering on
     - checked against the stubs in ``tb-selftest``
     - ``read_out_of_order_c``, ``read_interleaved_c``
   * - Burst split at a 4 KiB boundary, read and write
     - ``unaligned_page``
     - memory protocol check passes on crossing shards. The continuation is counted
       whenever it is issued within the job.
     - ``read_page_split_c``, ``write_page_split_c``
   * - Shard start not 64-byte aligned, shard end not 64-byte aligned
     - ``unaligned_shards``, ``unaligned_page``, ``half_rate``, ``encode_random``
     - shard starts taken from the pointer list as the engine reads it
     - ``read_start_unaligned_c``, ``write_start_unaligned_c``, ``write_end_unaligned_c``
   * - T = 1, T = 2, T = 2,048
     - ``encode_shapes``, ``encode_4096``
     - job shapes
     - ``t1_c``, ``t2_c``, ``t2048_c``
   * - Shortened code, n not a multiple of T
     - ``encode_shapes``
     - job shapes
     - ``shortened_c``, ``n_not_multiple_of_t_c``
   * - All-zero chunk, all-zero tile after a nonzero one, all-zero stripe
     - ``zero_chunks``, ``zero_stripe``
     - data placement. A stripe counts as zero when every beat it read outside its
       pointer list was zero.
     - ``zero_chunk_c``, ``zero_after_nonzero_c``, ``zero_stripe_c``
   * - Completion ring full with descriptors buffered
     - ``all_queues``, ``cq_full``
     - no record while full, PREFETCHED seen
     - ``cq_full_prefetched_c``
   * - Completion ring wraps (phase bit flips)
     - ``all_queues``
     - 79 records through an eight-entry ring
     - ``cq_wrap_c``
   * - Weighted round-robin with every queue a candidate, credit carried and lost
     - ``all_queues``, ``wrr_credit``
     - exact order check
     - ``wrr_all_candidates_c``, ``wrr_credit_kept_c``, ``wrr_credit_lost_c``
   * - Coalescing by count, by timeout, by lowering the count
     - ``irq_coalesce``
     - line and register checks
     - ``coalesce_count_c``, ``coalesce_timeout_c``, ``coalesce_lowered_c``
   * - Abort of a running job with transfers in flight
     - ``abort_busy``
     - ABORTED or OK record before the acknowledgement
     - ``abort_with_traffic_c``
   * - Abort with a prefetched descriptor, abort of an idle queue
     - ``abort_prefetched``
     - register checks, no record for the idle queue
     - ``abort_prefetched_c``, ``abort_idle_c``
   * - Read error on data (SLVERR, DECERR), on the pointer list; write error
     - ``read_error``, ``write_error``
     - error index and status array
     - ``read_slverr_c``, ``read_decerr_c``, ``data_read_error_c``, ``ptr_list_read_error_c``, ``write_resp_error_c``, ``write_error_c``
   * - Fetch error behind a running job of the same queue
     - ``fetch_error``
     - record order, halt
     - ``fetch_error_behind_job_c``
   * - Reset with transfers in flight, access in the first cycle after reset
     - ``reset_traffic``
     - acceptance within four cycles
     - ``reset_with_traffic_c``, ``access_after_reset_c``
   * - Each validation rule
     - ``invalid_desc``
     - one descriptor per rule, each breaking its rule alone (n below 2 also breaks
       the T rule). ``invalid_lg_n_c`` cannot be reached in the default build.
     - ``invalid_opcode_c``, ``invalid_flags_c``, ``invalid_n_c``, ``invalid_t_c``, ``invalid_lg_n_c``, ``invalid_bytes_c``, ``invalid_ptr_list_c``, ``invalid_delta_c``, ``invalid_repair_t_c``, ``invalid_erasures_c``
   * - Reset with all eight queues loaded, abort of all eight queues at once
     - ``reset_traffic``, ``reset_loaded``, ``abort_busy``, ``abort_all``
     - Q_STATUS polled before acting, eight acknowledgements
     - ``reset_queues_loaded_c``, ``abort_all_queues_c``
   * - Idle quiesce with the clock stopped for a random time
     - ``power_quiesce``
     - accept latency printed
     - ``quiesce_long_c``
   * - Doorbell, register write and register read arriving at a stopped clock
     - ``power_wake``
     - QACTIVE and the completion of the access after the exit
     - ``doorbell_stopped_c``, ``write_stopped_c``, ``read_stopped_c``
   * - Deny for runnable work, a running job and a pending register response
     - ``power_deny``
     - QDENY seen, no dispatch while denied
     - ``deny_runnable_c``, ``deny_running_c``, ``deny_register_c``
   * - Coalesced completions, by count and by timer, pending at an accept
     - ``power_flush``
     - lines high with the clock stopped
     - ``accept_irq_pending_c``
   * - Doorbell racing a request, an exit and a deny in every cycle of a window
     - ``power_race``
     - accepts and denies counted
     - ``request_with_doorbell_c``, ``exit_at_deny_c``
   * - Reset while quiesced and while a request is being accepted
     - ``power_reset``
     - Q-channel state and the first register write after reset
     - ``reset_quiesced_c``, ``reset_accepting_c``
   * - Write-out row segment split at a 4 KiB page
     - ``host_write_bursts``
     - burst lengths printed for the RECOVER write-out
     - ``write_out_page_split_c``

Two properties take a queue's state from ev_csr. ``abort_all_queues_c`` is hit when
each of the eight queues has been aborted while its descriptor was buffered or its job
running, with none re-enabled in between, and ``reset_queues_loaded_c`` takes a queue
as loaded when its descriptor is buffered or its job running. The flags that the
covers sample start at zero, because a random initial value could otherwise count as
a hit at the first clock edge.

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
time-out of 3,600 s instead of the usual 900 s.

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

The counters and the probes are the only internal signals the testbench reads:
``u_spad``'s ``count_arr_reads_o`` and ``count_dma_reads_o``, ``u_seq``'s
``count_pbuf_reads_o``, ev_top's ``gate_en`` and ``unit_active``, and ev_seq's five
state registers (see Stop-state tests). A build without
the counters (``EV_TB_NO_PROBES``) fails ``encode_perf``. ``repair_stop`` and
``verify_stop`` read the ev_kes bit of ``unit_active`` to find a solve, and fail in a
build without that probe. The stop-state tests read ev_seq's job-control and runner
state registers and fail in a build without probes.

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

Each point runs every job type: ``invalid_desc``, which includes a descriptor one
shard past the build's largest N, ``verify_random`` with the codes that fit the
build, four tests of the sweep package whose codes follow the build's largest N
(written N here), and ``long_rows_sweep``, whose small codes give rows as long as the
build's tiles allow. A stripe of the four is as long as one tile of its code plus a few
columns where that stays small, so that a second, short tile follows without the
larger points running for long. ``encode_sweep`` submits eight ENCODE jobs, one per
queue, with 70 % backpressure, and a chunk tile is ``pbuf_symbols`` / T columns:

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

A tile below is ``half_symbols`` / 2^lg N columns for a code of length n, where lg N
is n rounded up to a power of two. The data, the erasures and the errors are random,
STATUS_EN is off for a quarter of the DELTA and RECOVER jobs, and the results are
held to the model like any other job.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Jobs (n, n - k)
   * - ``delta_sweep``
     - One random data shard changed, 70 % backpressure: (N, N/4) one tile plus 3
       columns, (3N/4, N/4) one tile plus 1, (N/2 + 3, N/8) with 65 columns and the
       new data off the 64-byte grid, (N - 1, 1), (2, 1) and (5, 2).
   * - ``recover_sweep``
     - 60 % backpressure and read latency up to 80 cycles: (N, N/2) with N/2 data and
       parity shards erased over a tile plus 3 columns, (N, N/4) with up to N/4 data
       shards, (3N/4, N/8) with every parity shard, (N/2 + 3, N/8) at random 2-byte
       offsets with up to N/8 of both, (N - 1, 1), (2, 1) and (5, 2).
   * - ``repair_sweep``
     - 2e + f <= n - k with a solve limit of 0 to 2, the located and erased shards
       checked against those planted: (N, min(N/4, 32)) on the bound with the errors
       in one column, (N/2 + 3, min(N/8, 16)) at random offsets with each error in one
       to three columns, (3N/4, min(N/8, 8)) on the bound with every error in every
       column of a tile, (5, 2) with one error, and from lg N = 9 up (N, 256), the
       solver's largest n - k, with up to three errors in one column.
   * - ``long_rows_sweep``
     - The jobs and checks of ``long_rows``, sized to the build. The (4, 2) shards are
       one beat short of a tile of min(``half_symbols`` / 4, 2^15) columns, and the
       RECOVER (8, 6) shards are exactly one tile of ``half_symbols`` / 8 columns.
       Every first row must be at least 16 beats at m = 16 and 8 beats at m = 8. With
       4,096-symbol halves the rows are 31 and 16 beats at m = 16 and 15 and 8 beats
       at m = 8. It was shown failing on a design that wrote a run of b beats as
       b mod 16 lines with 4,096-symbol halves at m = 16 and b mod 8 lines at m = 8.
       At ``m16-l8-g6`` and ``m16-l4-g8`` the RECOVER, both REPAIRs and the all-zero ENCODE
       completed OK with 15 of 31 lines written (columns 0 to 479 of 965 at an aligned
       shard), and the RECOVER (8, 6) stopped the run on ev_wdma's run-length assertion. At
       ``m8-l4-g7`` the RECOVER and both REPAIRs completed OK with 7 of 15 lines
       written (columns 0 to 447 of 906 at an aligned shard), and the DELTA then
       stopped the run on the same assertion.

The points are m = 16 with 4, 8, 16 and 32 lanes and a largest lg N of 6 to 12, and
m = 8 with the same lanes and a largest lg N of 6 and 7 (lg N is at most m - 1). That
is 36 points and 252 runs. ``make sweep`` runs them all, building the points in
order, two at a time at ``-j2``, each point's runs following its build. It collects no
coverage and is not part of ``make test``. A point is named like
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

``make sweep-fail-drain``, also part of ``make test``, builds two more points and runs
``fail_drain_sweep`` at each: ``m16-l4-g8``, the layout build, and ``m8-l4-g6``, m = 8
with the smallest N. The test runs the rule of ``recover_fail_drain`` at the build's own
tile widths: RECOVER (4, 2) and REPAIR (4, 2) whose tile 1 holds 220 and 172 columns, and
RECOVER (16, 8) with seven shards marked and a tile 1 of 32 columns, each with its
changed symbol in tile 1. Both points pass. On the tree before the write-out of a
passed tile was let finish, both failed with bytes of tile 0 never written.

``make -j2 sweep`` ran to its end on ``062986b`` from 23:03 to 01:25 UTC (8,535 s,
21 to 22 December 2026), on a machine shared with a layout run, other builds and a
``.ci/run``, at a load of 10 to 30 on 8 cores. All 216 runs passed, one seed each
(``+verilator+seed+1``), and its summary reads "sweep: 216 runs passed, 0 failed". The
builds of the eight m = 8 points were left from an earlier ``make -j4 sweep`` on the same
tree, stopped after those points when the machine ran out of memory. While the sweep ran,
the 14 points with 16 and 32 lanes were built ahead of it, in reverse order, by two
more ``make COV_BUILD_FLAGS= build/sweep/<point>/tb_top`` processes, the target and
flags that ``make sweep`` builds with, so that it found them up to date. The runs took
4,887 s of CPU time in all. The longest was ``verify_random`` at ``m16-l4-g12`` (457 s
of its 3,600 s limit, 384 s of CPU time), and the longest against the 900 s limit
``recover_sweep`` at the same point (308 s).

``062986b`` is the tree before the registers added to ev_spad's DMA readys and ev_seq's
buffer port (which made a buffer-port read take 5 cycles instead of 4). On the tree
with them, the three points of ``sweep-ci`` pass in ``make test``, and
``encode_sweep``, ``delta_sweep``, ``verify_random``, ``recover_sweep`` and
``repair_sweep`` at ``m8-l4-g7`` passed before it. The other 33 points have not run
on that tree.

Gate-level tests
----------------

``make gate`` runs a synthesized netlist outside CI (see the implementation notes,
Gate-level checks). Two top-level tests run in Verilator on the netlist with every cell
replaced by its function from the libraries: ``gate-test-half_rate`` (ENCODE) and
``gate-test-recover_random`` (RECOVER, two jobs).

The reset check ``gate-reset`` runs in Icarus, which keeps every net and flop at X until
it is driven. Icarus reads the flow's netlist as written, with the platform's ASAP7 cell
models (``platforms/asap7/verilog/stdcell`` of the flow, read in place) and the
project's macro models. The platform's clock-gate model stands in for the project's,
which has the same name. Before compiling, the check fails if the netlist or any model
contains an ``initial`` block or a declaration with an initial value, or a model a
two-state variable. The platform's flops are tables without an initial state, so they
start at X. The testbench then does the following, with every input idle and known:

#. It clocks the netlist for two cycles with reset deasserted. At least one control
   output must be X at this point, or the run fails, because a netlist that does not
   start from X proves nothing.
#. It holds ``rst_ni`` low for eight cycles and releases it.
#. In each of the 32 cycles after the release, every control output must be 0 or 1.
   These are the AXI and AXI4-Lite valids and readys, every interrupt line,
   ``qacceptn_o``, ``qdeny_o`` and ``qactive_o``.

``gate-reset-selftest`` shows that the check can fail. ``dv/gate/gate_plant.py`` writes
a copy of the netlist into the build folder in which the flop nearest to one control
output (by default ``m_axi_req_o.aw_valid``, which comes from
``u_wdma.u_issue.aw_valid_o``) has its reset and set pins tied high. The self-test
passes only if the reset check then fails and names that output. The tool looks past
the output gates, because every AXI valid is ANDed with the synchronized reset, which
hides an unknown flop in the first cycle after reset ends. A flop without reset is only
seen when its next value depends on its own state or on other state without reset. The
flop of ``qacceptn_o``, for example, loads a known value during the reset cycles, so the
check passes on a copy with its reset removed, and
``make gate-reset-selftest GATE_PLANT_CONTROL=qacceptn_o`` fails.

The earlier form of the reset check compiled the flat netlist of the Verilator build,
which did not finish in 47 minutes. The compile spends that time in Icarus's
elaboration. It names the event of each ``always`` block by searching every event of
the same module in turn, so one module holding all 55,594 flops takes quadratic time.
A compile of that netlist on ``d93955c``, stopped after 10 minutes (about 2 minutes of
CPU time on a loaded machine), was still elaborating, and each of three stack samples of it was
in that search. In the flow's netlist every flop is a cell instance of its own, and the whole
compile takes about a minute.

Results on the layout build's netlist (``GATE_BUILD=layout``) from ``make
synth-layout`` on ``d93955c``, which has 383,540 cells, 55,594 of them flops. Each
test ran once, with one seed. The Verilator build of the testbench took 22 minutes
with two jobs, after 2.5 minutes of flattening in Yosys.

.. list-table::
   :header-rows: 1
   :widths: 30 14 34 22

   * - Target
     - Result
     - Figures
     - Time
   * - ``gate-test-half_rate``
     - PASS
     - 23,255 cycles
     - 5 s run
   * - ``gate-test-recover_random``
     - PASS
     - 34,772 cycles
     - 7 s run
   * - ``gate-reset``
     - PASS
     - 21 control bits X before reset, none in the 32 cycles after it
     - 63 s compile (4.3 GB), 70 s run (1.6 GB)
   * - ``gate-reset-selftest``
     - PASS
     - ``m_axi_req_o.aw_valid`` X from the second cycle after reset
     - 92 to 109 s

The full-size netlist of ``make synth`` on ``d93955c`` (811,544 cells in 352 modules,
80,163 of them flops) has not been simulated. The reset check was to run on it in
Icarus (``make gate-reset``) only with more than 14 GB of memory free and a load under 8,
and between 13:02 and 14:00 UTC, polled every 30 seconds, the machine showed 0 to 11 GB
free at a load of 8.6 to 21.5, so it was not started. The Verilator tests were not tried on it.

Coverage
--------

Coverage comes from the same simulations that ``make test`` runs. Every simulation
build is made with Verilator's ``--coverage-line`` and ``--coverage-user`` (the
``COV_BUILD_FLAGS`` of ``dv/cov/cov.mk``), and every run writes its own data file
into ``build/cov/runs``. The one exception is ``tb-test-recover_perf``, which runs
without instrumentation and adds no data. Every point that its instrumented run
reached is reached by the other top-level tests. The unit testbenches count as much as the top-level tests,
because they reach corners of a unit that the top level reaches rarely. The
testbench, the models and the formal harnesses are left out by ``dv/cov/cov.vlt``.
A run on a fixed seed gives the same data on every make, so the figures move only
with the RTL and the tests.

``make coverage`` runs ``make test`` and then ``dv/cov/cov_report.py``, which reads
every data file of that make and writes ``build/cov/report.txt``. A point is keyed by
its source file, line, column and kind, so the instances of a module and the builds of
a unit at other parameters add up into one point, hit when any of them hit it. The
report gives for each unit (the folder of ``rtl``, so ``common`` and ``top`` are
listed beside the eleven units) and for the whole design:

* line points (``v_line``, a statement block or a case item) and how many were hit;
* branch points (``v_branch``, each arm of an ``if`` or a ``?:``) and how many were hit;
* every cover property of ``dv/cov/ev_cover_points.sv``, hit or missed;
* the exclusions, each with its reason and the points it removed;
* the points never reached, up to 40 per unit.

The target is 90 % of the lines and 90 % of the branches of every unit and of the whole
design, and every cover point hit. A figure under 90 % or a missed cover point fails
the target unless it is listed in ``dv/cov/known_shortfalls.txt`` with its reason. A
listed miss is printed as a known shortfall. A listed figure or cover point that is
met fails the target too, so the list stays true, as the known-failures list does. The
report also fails when the folder holds no data file, when a file is empty (a run
that crashed or was stopped), when a line of a file cannot be parsed, when one of the
eleven units has no line points, when a cover property has no data and when an
exclusion matches no point.

Source lines are left out of the figures only through ``dv/cov/exclusions.txt``,
one range of lines per entry with its reason. Code that Verilator does not
elaborate in any build gives no point, so it is neither counted nor reached. That
holds for the ASAP7 macro wrappers outside the layout builds and for generate
branches of configurations that no test builds.

``make ci`` runs ``make coverage``. The instrumented builds and runs cost more CPU
time than plain ones, but no test runs twice. ``tb-test-recover_perf`` has an
uninstrumented build of its own, with one thread (see the implementation notes,
Continuous integration time).

The figures below come from the 295 unit and top-level runs of one ``.ci/run`` on a
clean clone of ``7dee9cc`` with an empty HOME, read by ``dv/cov/cov_report.py`` as
``make coverage`` reads them, and ``make coverage`` passed in that run. Every unit meets
90 % of its lines and branches, and every cover point but ``invalid_lg_n_c`` is hit. The exclusions are the default arms of
three fully decoded state machines and the constant functions that build a localparam table or size (ev_twid, ev_gf_mul,
ev_loc and ev_pkg), whose points never run.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Unit
     - Line points
     - Hit
     - Line %
     - Branch points
     - Hit
     - Branch %
   * - common
     - 13
     - 13
     - 100.0
     - 32
     - 32
     - 100.0
   * - ev_csr
     - 73
     - 73
     - 100.0
     - 168
     - 168
     - 100.0
   * - ev_fix
     - 31
     - 31
     - 100.0
     - 36
     - 36
     - 100.0
   * - ev_kes
     - 209
     - 209
     - 100.0
     - 242
     - 234
     - 96.7
   * - ev_loc
     - 207
     - 203
     - 98.1
     - 388
     - 387
     - 99.7
   * - ev_pkg
     - 6
     - 6
     - 100.0
     - 0
     - 0
     - 100.0
   * - ev_pwr
     - 15
     - 15
     - 100.0
     - 14
     - 14
     - 100.0
   * - ev_rdma
     - 132
     - 125
     - 94.7
     - 184
     - 179
     - 97.3
   * - ev_seq
     - 293
     - 282
     - 96.2
     - 490
     - 473
     - 96.5
   * - ev_spad
     - 40
     - 40
     - 100.0
     - 74
     - 74
     - 100.0
   * - ev_top
     - 3
     - 3
     - 100.0
     - 0
     - 0
     - 100.0
   * - ev_twid
     - 12
     - 12
     - 100.0
     - 16
     - 16
     - 100.0
   * - ev_wdma
     - 137
     - 133
     - 97.1
     - 170
     - 166
     - 97.6
   * - ev_xform
     - 151
     - 141
     - 93.4
     - 168
     - 157
     - 93.5
   * - Whole design
     - 1,322
     - 1,286
     - 97.3
     - 1,982
     - 1,936
     - 97.7

The stop-state tests reach ev_seq's stop branches, and ev_seq's lines have left the
shortfall list. Those runs alone (``tb-test-stop_states_*``) give ev_seq 93.3 % of
its lines and 93.1 % of its branches. Every cover point is hit by a test that checks
the outcome, except one. The unaligned-start, all-zero-stripe, abort-all and
reset-loaded properties were at fault and have been rewritten. The lost-credit case had
no test, and ``wrr_credit`` now drives it. ``invalid_lg_n_c`` is listed as a
shortfall, because the default build cannot break the lg N rule without the n rule.

Formal proofs
-------------

The SymbiYosys proofs take one unit at its ports, with every input free except for
what its neighbours promise, which is written as an assumption. Each property is
written twice, as an immediate assertion that SymbiYosys proves and as a concurrent
assertion of the same expression that Verilator runs. The checker of ev_wdma is bound
into the top level and the ev_wdma unit testbench, and the checker of ev_seq_route into
the top level and the ev_seq unit testbench, so they run in ``make test``. There the
neighbours' promises are assertions as well, which check that the real neighbours keep
them.

In the ev_seq unit testbench the stand-in for ev_xform is ready only when no pass is in
flight, so its ready is low in the cycle of ``pass_done_valid`` and in the first cycle
after reset, and ``seq.mk`` binds the route checker into both of its builds. With the
checker bound and the earlier stand-in, which took a new pass in the cycle that the
previous one ended, ``test-seq-default-directed`` failed on ``xform_one_pass_a``, so
the checker is live there. ``make test-seq`` passes all 22 runs, the 11 tests of the
default build, the 10 of the layout build and the stop test. The ev_wdma unit stop
test has four rounds that stop with data writes still queued, send no status command
and keep completion records running. It fails unless the checker's watch starts and a
record is answered after the acknowledgement.

Three unit tests drive stop inputs that the other unit tests hold low. The ev_wdma test
``halt`` stops nine jobs as ev_seq does while four data commands hold the slots and a
fifth is offered. ``job_halt_i`` rises 1 to 300 cycles after the offer, stays high
until the fifth command is taken and then gives way to the stop pulse. The fifth command
must not be taken before the halt's second cycle, no data AW may be presented later than
the cycle after the halt rises, every started burst must send all of its beats, and every
B must be in before ``idle_o``. In the seven builds of ``wdma-unit`` the halt lasted 9
to 408 cycles, at most about one write latency, and the last data AW came at most one
cycle after it rose.

The ev_rdma test ``halt`` runs eight jobs with a long load in flight, at near and far
memory latency, with and without backpressure and with aligned and unaligned shards.
The load is 256 rows of one or two bursts each (every row in a smaller build), behind
another such load, a pointer list or the DELTA new data. ``job_halt_i`` rises 20 to 60
cycles after the last load is sent and stays high for 1,200 to 2,000 cycles, with a
load command and descriptor fetches sent during it, and then gives way to the stop
pulse. At most two ARs of the job may be presented for the first time after the halt's
first cycle, and with ``ARREADY`` always high none later than two cycles after it. No
scratchpad write may be presented after that cycle unless it was already held, no
cancelled load may give a ``load_done``, a descriptor fetch must be answered during the
halt, and after the stop the unit and the memory must go idle with every R beat taken.
In the four rounds at far memory latency a read in flight at the halt gets an error
response (a row of shard position 1, or the pointer list), and it must give exactly one
read fail event, within 8 cycles of the beat, although its load is cancelled.
A clean job on the same halves follows each round. In the three builds of ``rdma-unit``
at most one AR of the job came after the halt rose, at most two cycles after it.

The ev_seq test ``read_fail`` gives ten jobs a read error through ev_rdma's fail event, two
of them on the pointer list, and the failing load's done comes 50 to 400 cycles after
the event. ``job_halt_o`` must be high in the cycle after the event, and each job must
end as READ_ERROR with the event's index, the status array that the outcome asks for
and exactly one stop.

``make formal`` runs every task below, and ``make formal-ci``, which is part of
``make ci``, runs every task of ``make formal`` too, with one bounded shorter. There
``bmc_q2_r4`` becomes ``bmc_q2_r4_ci``, the same check at 36 cycles instead of 40,
which is the depth of ``cover_q2_r4`` and reaches a job beside a record (cycle 33).
``make formal`` keeps the 40 cycles. In ``make formal-ci`` each task is a make target
of its own, run with ``make -k -j$(FORMAL_CI_JOBS)`` (8 by default) and the longest
tasks first, ``record_order`` leading. The limit of a task is CPU time per process (``ulimit -t``), so that a
shared machine does not turn a slow run into a failure, and the wall clock is cut at
``FORMAL_WALL_FACTOR`` times the limit (3 by default). A task passes only when
SymbiYosys reports PASS within these limits. A failed, unknown or timed-out task fails
the target. Depths count clock cycles from the start of reset.

.. list-table::
   :header-rows: 1
   :widths: 18 30 30 22

   * - Target
     - Unit and size
     - Tasks (engine, depth)
     - CPU limit per task
   * - ``formal-bank-map``
     - Bank function of ``ev_pkg``, every lane count and m
     - One proof per build
     - none
   * - ``formal-ring``
     - ev_csr with models of the host, ev_rdma, ev_seq and ev_wdma
     - 21 ``pdr_q2_r2`` proofs (abc pdr, unbounded), ``bmc_q2_r2`` (smtbmc bitwuzla, 32),
       ``bmc_q2_r4`` (40, and 36 in ``make formal-ci``), ``bmc_q3_r2`` (24),
       ``cover_q2_r2`` (46), ``cover_q2_r4`` (36), and with ``Q_TAIL`` written back
       to the head ``pdr_q1_r2_dispatch_queued`` and ``pdr_q2_r2_dispatch_queued``
       (abc pdr, unbounded, one and two active queues, the second not in
       ``make formal-ci``), ``bmc_q2_r2_rewind`` (32, and 28 in ``make formal-ci``) and
       ``cover_q2_r2_rewind`` (30)
     - 1,800 s, 3,600 s for ``bmc_q2_r2`` and ``bmc_q2_r4``
   * - ``formal-route``
     - ev_seq_route, three owners offering at once, 4-bit payloads
     - ``prove`` (abc pdr, unbounded), ``cover`` (smtbmc, 12)
     - 300 s
   * - ``formal-wdma``
     - ev_wdma of the layout build, inputs free, shard and status data zero
     - ``bmc`` (abc bmc3, 20), ``data`` (abc bmc3, 13), ``fail`` (abc bmc3, 20),
       ``cover`` (smtbmc yices, 20)
     - 900 s
   * - ``formal-fix``
     - ev_fix of the default build, inputs free
     - ``prove`` (abc pdr, unbounded), ``cover`` (smtbmc bitwuzla, 8)
     - 300 s
   * - ``formal-job``
     - ev_seq_job, inputs free
     - ``prove`` and ``status`` (abc pdr, unbounded), ``cover`` (smtbmc bitwuzla, 16)
     - 300 s

The ring proofs are described with their harness in ``dv/formal/ring/README.rst``.
``abort_owner`` and ``dispatch_entry`` keep a few lemmas on ev_csr's own state beside
them (the scheduler's job state against the harness's outstanding job, and the queue's
abort flag, enable and buffered descriptor against the harness's view), because abc pdr
did not close either property alone once the next job could run beside the previous
record. ``record_owner``, ``dispatch_enabled``, ``fetch_enabled`` and ``abort_forward``
keep the abort, entry and enable lemmas beside their property, and none of them needed
a bound. ``dispatch_order``, ``fetch_slot``, ``dispatch_due``, ``fetch_due`` and
``ack_due`` are bounded only (see the known-issues list, Formal proofs in CI).

``dispatch_queued`` checks a ``Q_TAIL`` written back to the head, which the host of the
three rewind tasks may do at any time. The harness counts the descriptors that the host
has submitted and not withdrawn, and a dispatch with nothing counted fails, so the head
never passes the tail. It dates each register write, dispatch and fetch-error record to
the cycle in which ev_csr acted on it, so that a write-back landing in the cycle of the
head's dispatch is told apart from one landing a cycle later, after which the host
interface lets old slots run. The property holds whether that dispatch is withdrawn or runs with
the ring left empty, and the interface defines the second. The unbounded proofs, for one
and for two active queues, keep lemmas in the same assertion on ev_csr_queue's head, tail,
dispatch and register strobe and on the port timing of ev_csr_sched's job and record
states. ``bmc_q2_r2_rewind`` checks every other ring property with write-backs as well,
to 32 cycles (28 in ``make formal-ci``). There ``fetch_slot``, ``fetch_due`` and
``dispatch_due`` take the ring's fill from the count, because the tail that the host
wrote lags ev_csr's by a slot after a write-back that meets a dispatch.

Pass and buffer ports
~~~~~~~~~~~~~~~~~~~~~

ev_seq, ev_loc and ev_kes share ev_xform's pass port through ev_seq_route, and the
store behind ev_xform's buffer port is the parity buffer, ev_loc's store or ev_kes's
store. The checker follows the pass that the port took, from its handshake until
``pass_done_valid_i``, with its owner and buffer field.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - ``pass_single``
     - At most one owner sees ``pass_ready`` in a cycle.
   * - ``pass_match``, ``pass_payload``
     - The port takes a pass exactly when one owner's handshake happens, and it carries
       that owner's pass.
   * - ``done_owner``
     - ``pass_done_valid`` goes to the owner whose pass was taken and to no other.
   * - ``flight_match``
     - ``in_flight_o`` is high exactly while a taken pass has not ended.
   * - ``store_select``, ``store_data``
     - While a pass runs, ev_xform's buffer requests go to the store that its buffer
       field named at the handshake and to no other, the response comes from that store,
       and the parity buffer sees otherwise only ev_seq's coefficient reads.

The assumptions are that the owner and the buffer fields are legal, that ev_xform takes
one pass at a time and ends only a pass it took, and that ev_seq reads coefficients
only outside a pass on the parity buffer. Because the checker's pass record is set
once per handshake, a grant that moved while a pass runs fails ``done_owner`` or
``store_select``.

Busy of ev_fix
~~~~~~~~~~~~~~

ev_seq_route holds a pass that would change the ev_fix configuration while its
registered copy of ``fix_busy`` or its pass in flight is high. That covers every busy
cycle only if ev_fix turns busy in the cycle after a request and never on its own.
``formal-fix`` proves this of ev_fix of the default build, with every input free, in
two properties. A request here is an ev_xform array request or a buffer-port write
in FixCheck mode, the two inputs that feed its pipelines.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - ``busy_rise``
     - ``busy_o`` rises only in the cycle after a request.
   * - ``busy_recent``
     - ``busy_o`` is high only within ``FixLatency`` (4) cycles of the last request.

The cover task reaches busy rising after an array request and after a checked
buffer write alone, busy four cycles after the last request, and busy falling again.
That ev_xform sends those requests only while a pass is in flight is not proven. The
whole chain is still checked only by the router's simulation assertion (ev_fix busy
outside the cover of the pass hold), in the top-level tests, because the ev_seq unit
testbench ties ``fix_busy_i`` low. With a copy of ev_fix whose busy also
included its failure flag, ``busy_recent`` failed at step 7.

Stop of ev_wdma in a FAILED job
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After a failed check ev_seq_job stops ev_rdma and the runners but lets ev_wdma finish
the write-out of the tiles that passed, until an abort or an error comes in that drain.
``formal-job`` proves this at ev_seq_job's ports with every input free. The checker
takes the phases from the ports. A FAILED job lasts from the cycle after a failed check
in ``RUN`` with no abort or error in the same cycle until its record is taken. Its stop
is the cycles of ``job_halt_o``, and its drain lasts from the stop pulse until the
status array is sent or the record is offered. The cut is the first abort, read error
or write error in the stop or the drain, other than in the drain's last cycle (the
stop pulse gone and the DMA units, the passes and the engine idle), as ev_seq_job
takes them. In that last cycle every response has been collected, and FAILED is kept. A read error is
``read_fail_valid_i`` or a ``load_done`` with its error bit, a write error is
``write_fail_valid_i`` or a ``write_done`` with its error bit, and in a tie a read error
wins over a write error and both win over an abort.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - ``write_same``
     - Outside a FAILED job ``write_stop_o`` and ``write_halt_o`` equal ``job_stop_o``
       and ``job_halt_o``.
   * - ``write_halt_cut``
     - In a FAILED job ``write_halt_o`` is high exactly from the cycle after the cut to
       the first cycle after the drain, and low throughout a job without a cut.
   * - ``write_stop_cut``
     - In a FAILED job ``write_stop_o`` pulses exactly when ``job_stop_o`` does after a
       cut, which happens for a cut in the stop.
   * - ``drain_opened``
     - The drain of a FAILED job opens with ``job_stop_o``, which ev_rdma still gets.
   * - ``status_failed``, ``failed_kept``
     - The status is FAILED exactly when the job stopped on its check and saw no cut,
       and its error index does not move until the next dispatch.
   * - ``status_cut``
     - After a cut the status is ABORTED, READ_ERROR or WRITE_ERROR with the event's
       index (0xFFFF for an abort) until the next dispatch, whatever comes later.
   * - ``record_cut``
     - In a FAILED job ``record_valid_o`` is high only in the cycle of a cut by a read
       or write error, with the event's index and the READ_ERROR or WRITE_ERROR code.
       A read error with the pointer-list or new-data code names no shard and gets no
       mark.

The halt stays high for one cycle after the drain, in the first cycle of the status
array or of the record. That does no harm, because ev_wdma does not cancel a
status-array command (ev_wdma chapter, Stop and errors). The proof is abc pdr without a bound. The cover task runs under three
assumptions on the neighbours, which the proof drops: ev_rdma answers only loads of a
started job, ev_wdma answers only the runner's writes and the status array, and the
runners offer commands only in ``RUN`` or the stop. It reaches a cut in the drain by
each of the three sources with the halt in the next cycle, a read error in the stop,
the stop pulse passed to ev_wdma after a cut in the stop, a write error after a
read-error cut, a FAILED status array with the halt low and one with the halt still
high, and the record taken with and without a cut, at steps 12 to 15. In ten runs of
``make formal-job`` at a load average of 7 to 8 the proof took at most a second and the
cover 9 to 14 s, in process time.

Deliberate test bugs planted in scratch copies of ev_seq_job (not rows of the mutant
list) each fail the proof with a trace in ``engine_0/trace.vcd``. abc pdr names only
the first property that it finds failing, and its trace need not be the shortest, so
the step moved between runs of the same fault on two revisions of the checker (13 and
12 for the first, 16 and 13 for the second).

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Planted fault
     - Result
   * - No takeover in the drain (``first_fail = fail && !failed_q``)
     - ``record_cut`` fails at step 12
   * - Write errors do not cut (``write_cut_q`` set only by an abort or a read error
       in a FAILED drain)
     - ``write_halt_cut`` fails at step 13
   * - ``write_halt_o = job_halt_o``
     - ``write_halt_cut`` fails at step 12
   * - The stop pulse held back from ev_wdma after a cut
     - ``write_stop_cut`` fails at step 13
   * - An event after the cut taken again (the drain still counted as FAILED once
       ``write_cut_q`` is set)
     - ``record_cut`` fails at step 14

The task ``status`` checks one property more, ``status_array``: a status array is
sent only for OK, MISMATCH, FAILED, WRITE_ERROR and a READ_ERROR other than on the
pointer list, the outcomes that the host interface chapter lists for it. It passes.
Before the drain's last cycle was left out of the cut, it failed at step 16 with a
trace: an abort in that cycle turned the status into ABORTED after the next state had
been chosen for FAILED's status array, so an ABORTED record followed a status array.

Stop and completion records in ev_wdma
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ev_seq stops a job with ``job_stop_i`` and ends it once ``idle_o`` is high, which is
the acknowledgement that ev_wdma gives. The checker takes the first idle cycle after a
stop as that acknowledgement and follows the completion records that ev_wdma takes
after it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - ``no_aw_after_ack``, ``no_w_after_ack``
     - From the acknowledgement until the next ``job_start_i``, every AW and every W
       beat belongs to a completion record taken in that time, one of each per record.
   * - ``record_answered``
     - ``cpl_rsp_valid_o`` is high only for a record that was taken and not yet answered,
       after the first AW to the record's line, the record's W beat and the B of that
       AW.
   * - ``record_data``
     - The record's W beat (the first beat after the last beat of every earlier AW)
       carries the 16 record bytes at the record's offset with exactly their strobes,
       and is a single-beat burst.
   * - ``record_single``
     - No record is taken while one is open.
   * - ``record_held``
     - ev_wdma is not idle while a record waits for its B.
   * - ``record_answer``
     - The answer is offered once that B has returned.

The assumptions are that ev_seq sends no write command from its stop until the next
job, that records are 16-byte aligned, that every B answers an AW that is outstanding,
and that the memory answers the record's write only after its W beat
(``record_b_after_w``, as AXI4 requires). The shard and status data are zero in the
proof. Data lies below 2^62 and records above 2^63, so that an AW to the record's line
is the record's. In simulation a data write to an open record's line would be a fault
of the test.

The task ``fail`` checks the shard-write error stop with ``ev_wdma_fail_props``. After
the first SLVERR or DECERR B of a shard write since the job start, no new shard AW is
presented later than two cycles after it (``fail_no_late_aw``), and
``write_fail_valid_o`` is high exactly two cycles after that B and at no other time
(``fail_in_time``). Shards lie below 2^61 and the status array at 2^62 in this task, so
that the three kinds of write are told apart by address. It is bounded at 20 cycles,
and the earliest error B is at step 15, so it covers only the first few cycles after
the error, not the 16 cycles of the host interface's bound. Steps up to 17 take under
a second each, but every step after that takes several times as long as the one
before (about 25 s for step 19 and 250 s for step 20, in process time). Each check on
its own grows the same way, and so do a build with four write IDs and 16 rows and the
task with the interface's handshake and lookup guarantees as assumptions. abc pdr had
not converged after 13 minutes of process time on the task as it stands, nor after 15
minutes with every address held to a 2^40 window. A planted fault in which the error
does not cancel the commands (row 96 of the mutant list) fails it at step 18 and
writes the trace to ``engine_0/trace.vcd`` in the task's folder. The stop and
record-data tasks map the memories in the same way, so their failures also write a
trace; that was not shown on a planted fault. ``job_halt_i`` is
held low in the proofs, since it takes the cancel path of ``job_stop_i``, which they
drive.

Doorbell to completion
~~~~~~~~~~~~~~~~~~~~~~

The ring proofs already show, at ev_csr's ports, that every dispatched job gets
exactly one record, that no record appears without a job or a fetch error, and that
the record goes to the right slot. They take three things from their neighbour models:
ev_rdma answers each descriptor fetch once with its queue and slot, ev_seq ends each job
it took once, and ev_wdma writes each record and answers it once. The last of these is
``record_answered`` above. The first two are left to the unit and top-level testbenches,
whose scoreboards count fetches, jobs and records. A record that never gets its B is
outside a bounded proof, and the record's data is checked to 13 cycles.

Results
~~~~~~~

Both runs below are ``make formal-ci`` on the shared machine, with the RTL and the proof
harnesses of this revision. The first is the one inside the last ``make ci``, from
before ``bmc_q2_r4_ci`` was added, so it ran ``bmc_q2_r4`` to 40 cycles as
``make formal`` does. Every task passed there in 1,873 s with 8 jobs beside the tests,
at a load average of 8 to 10. The second ran on its own with 8 jobs at nice 10, starting
at a load average of 29 from other work, so each task got about a tenth of a core at
first and its wall-clock times are up to ten times its process times. Every task passed
in 3,889 s (load 17.5, 17.1 and 20.1 at the end), the last being ``fetch_enabled`` at
1,209 s of process time against 333 s in ``make ci``. Times are wall clock and process
time in seconds. The ``pdr_q2_r2`` tasks are unbounded.

.. list-table::
   :header-rows: 1
   :widths: 24 16 12 24 24

   * - Task
     - Engine
     - Depth
     - In ``make ci``
     - On its own
   * - ``record_order``
     - abc pdr
     - none
     - PASS (1,568 / 1,167)
     - PASS (2,071 / 204)
   * - ``record_single``
     - abc pdr
     - none
     - PASS (53 / 30)
     - PASS (105 / 26)
   * - ``dispatch_entry``
     - abc pdr
     - none
     - PASS (296 / 152)
     - PASS (977 / 183)
   * - ``dispatch_single``
     - abc pdr
     - none
     - PASS (71 / 38)
     - PASS (63 / 18)
   * - ``record_owner``
     - abc pdr
     - none
     - PASS (428 / 225)
     - PASS (2,820 / 411)
   * - ``record_due``
     - abc pdr
     - none
     - PASS (31 / 18)
     - PASS (49 / 14)
   * - ``end_taken``
     - abc pdr
     - none
     - PASS (29 / 17)
     - PASS (57 / 14)
   * - ``fetch_single``
     - abc pdr
     - none
     - PASS (133 / 71)
     - PASS (142 / 33)
   * - ``dispatch_slot``
     - abc pdr
     - none
     - PASS (134 / 71)
     - PASS (351 / 112)
   * - ``record_slot``
     - abc pdr
     - none
     - PASS (93 / 50)
     - PASS (195 / 54)
   * - ``dispatch_enabled``
     - abc pdr
     - none
     - PASS (474 / 251)
     - PASS (2,093 / 206)
   * - ``fetch_enabled``
     - abc pdr
     - none
     - PASS (617 / 333)
     - PASS (3,886 / 1,209)
   * - ``ack_clean``
     - abc pdr
     - none
     - PASS (688 / 400)
     - PASS (1,579 / 151)
   * - ``ack_expected``
     - abc pdr
     - none
     - PASS (104 / 57)
     - PASS (70 / 23)
   * - ``abort_forward``
     - abc pdr
     - none
     - PASS (343 / 182)
     - PASS (1,303 / 209)
   * - ``abort_owner``
     - abc pdr
     - none
     - PASS (477 / 256)
     - PASS (264 / 25)
   * - ``abort_held``
     - abc pdr
     - none
     - PASS (24 / 14)
     - PASS (39 / 13)
   * - ``fetch_stable``
     - abc pdr
     - none
     - PASS (32 / 18)
     - PASS (38 / 14)
   * - ``job_stable``
     - abc pdr
     - none
     - PASS (52 / 29)
     - PASS (56 / 20)
   * - ``cpl_stable``
     - abc pdr
     - none
     - PASS (32 / 19)
     - PASS (40 / 13)
   * - ``bmc_q2_r2``
     - smtbmc bitwuzla
     - 32
     - PASS (903 / 466)
     - PASS (2,964 / 388)
   * - ``bmc_q2_r4``
     - smtbmc bitwuzla
     - 40, 36 in CI
     - PASS (1,161 / 639)
     - PASS (1,959 / 196)
   * - ``bmc_q3_r2``
     - smtbmc bitwuzla
     - 24
     - PASS (166 / 87)
     - PASS (459 / 79)
   * - ``cover_q2_r2``
     - smtbmc bitwuzla
     - 46
     - PASS (412 / 235)
     - PASS (1,983 / 202)
   * - ``cover_q2_r4``
     - smtbmc bitwuzla
     - 36
     - PASS (77 / 44)
     - PASS (88 / 32)
   * - ``formal-route-prove``
     - abc pdr
     - none
     - PASS (1 / 0)
     - PASS (1 / 0)
   * - ``formal-route-cover``
     - smtbmc bitwuzla
     - 12
     - PASS (1 / 0)
     - PASS (1 / 0)
   * - ``formal-wdma-bmc``
     - abc bmc3
     - 20
     - PASS (189 / 104)
     - PASS (549 / 93)
   * - ``formal-wdma-data``
     - abc bmc3
     - 13
     - PASS (142 / 84)
     - PASS (396 / 71)
   * - ``formal-wdma-cover``
     - smtbmc yices
     - 20
     - PASS (125 / 72)
     - PASS (108 / 51)
   * - ``formal-wdma-fail``
     - abc bmc3
     - 20
     - not in that run
     - PASS (128 / 81), ``make formal-wdma-fail`` on its own at a load average of
       about 10
   * - ``formal-bank-map``
     - smtbmc yices
     - none
     - 10 of 10 tasks PASS
     - 10 of 10 tasks PASS

``formal-fix`` was added after these runs. In the ``.ci/run`` on the tree that added it,
``formal-fix-prove`` and ``formal-fix-cover`` passed in 8 s and 9 s of process time.

The three rewind tasks were also added after these runs, and were run on their own
(load average 11 to 15). ``pdr_q1_r2_dispatch_queued`` passed in 332 s (330 s of process
time, and 681 s in an earlier run of the same check, while a third run was stopped open
after 1,706 s of process time), ``bmc_q2_r2_rewind`` in 35 s and
``cover_q2_r2_rewind`` in 9 s, which sees a write-back land in the cycle of a job
dispatch of the head at cycle 18 and of a fetch-error dispatch at 19. On the ev_csr from
before the dispatch-cycle rule, the unbounded task fails at cycle 18 and
``bmc_q2_r2_rewind`` at cycle 29, where ``dispatch_queued`` itself fires, both with a
trace. ``make formal-ci`` ran the last two only at the time, because the unbounded task
took more than the five minutes or so that one more task may add there.

A lemma on ev_csr_sched's job and record states (``lemma_rewind_sched``) has since made
the unbounded task fast: ``pdr_q1_r2_dispatch_queued`` passed in 58, 46 and 63 s of process
time, so ``make formal-ci`` now runs it, and ``pdr_q2_r2_dispatch_queued`` proves the
property for two active queues in 313 and 291 s (``make formal`` only). With every ring
property in it, ``bmc_q2_r2_rewind`` takes 266 s of process time at 32 cycles, so
``make formal-ci`` runs ``bmc_q2_r2_rewind_ci`` at 28 cycles (83 s) in its place. These
runs shared the machine at a load average of 7 to 11. Mutant row 84 fails
``pdr_q1_r2_dispatch_queued`` at cycle 18 and ``bmc_q2_r2_rewind_ci`` at cycle 20, where
``fetch_slot`` sees a fetch from the ring that the write-back emptied.

``bmc_q2_r4_ci`` run alone (niced, beside two other proofs at a load average of about
30, with two more lemma assertions in the harness than it has now) passed in 656 s, 186
s of it process time, against 639 s of process time for ``bmc_q2_r4`` at 40 cycles in
``make ci``. Process times change a lot between runs (``record_order`` 1,167 s and 204
s, ``abort_owner`` 256 s and 25 s), and we do not know why. ``formal-route-cover``
reaches all three owners offering as the port takes a pass, a locator pass with the
other two offering, and an ev_kes pass ending while ev_loc offers. ``formal-wdma-cover``
reaches the answer to a record taken after the acknowledgement at step 9.

abc pdr did not decide the ev_wdma properties in 900 s (frame 10), so they stay
bounded. A first run of ``record_answered`` failed at 16 cycles because a data write
went to the open record's line, which led to the address split above.

Abort in the cycle of a fetch grant
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ev_csr unit test ``abort_grant`` holds queue 3's request in the fetch register while
queue 4 waits for its grant, and frees the register at 16 offsets from the start of
queue 4's abort write, with host stalls off for that write. One offset lands the abort
in the grant cycle, which the testbench counts, and the test fails if none does. A
fault that leaves the discard flag clear in that cycle passes the other twelve ev_csr
unit tests and is caught by this one.

Checks of the testbench
-----------------------

``make tb-selftest`` runs the memory model against a small directed AXI4 manager
(random bursts with random IDs, far and near latency, in-order and reordering
modes, injected errors, reset with reads open, a read across 4 KiB and a stray
strobe that must be flagged) and the register driver against a small register
file. It then plants four write faults, one burst at a time, and fails unless the
memory flags each with the message of every check that the fault breaks:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Planted burst
     - Checks that must fire
   * - AW of 4 beats, WLAST on the second W beat
     - WLAST on a beat before the last, W beat count
   * - AW of 2 beats, 3 W beats with WLAST on the third
     - no WLAST on the last beat, WLAST after it, W beat count
   * - AW of 65 beats from the start of a page
     - length over the 64 beats of a page, 4 KiB crossing
   * - AW of 1 beat, 257 W beats without WLAST, then one with it
     - no WLAST on the last beat, W run past 256 beats

Both ``tb-selftest`` and ``host_write_bursts`` also feed the write check nine
made-up bursts around three jobs: one running, one queued behind it whose output
shard overlaps the running job's, and an earlier one whose record is still on its
way. The bursts are into the running job's shards and status array (three clean),
from one shard into the next, without strobes, into an input shard, into the
queued job's shard and status array, and into the earlier job's shard, and the
check fails unless exactly the six faulty ones are flagged.

``tb-selftest`` also runs the write check on the memory's own traffic around a running
job, a job queued on another ring that reads a line in common with it, and two jobs
queued behind it on its own ring. A write into the running job's shard passes, a
write into the queued job's shard while the running job has a read open is flagged,
and so is a write outside every buffer. With each of the four write checks
removed in turn from a copy of the testbench, ``tb-selftest`` failed.

The same traffic plants four reads out of order:

* a read of the queued job's input while the running job has a read open,
* a two-beat burst from the running job's line into the next line, which only the
  queued job may read, while the running job has a read open,
* the same burst while no transfer is open, which every line passes on its own but
  no one job may read whole,
* a read of the input of the job two places behind the running one on its ring while
  no transfer is open.

The check must flag each, once and with its own message. With the flag of such a read
removed from a copy of the testbench, ``tb-selftest`` failed on the first and the last.
The two bursts are what the check let through while it took a burst whole. On a copy
of the testbench whose read check takes a burst whole again, ``tb-selftest`` failed on
exactly these two ("flagged 0 faults, 1 planted") and flagged the other two reads.
The self-test also checks which job each read is charged to. A read of the line that
the running and the queued job share goes to neither before any job has moved data,
and to the running job while it has a read open, and the running job's own line goes
to it.

The stall requirement of ``power_idle_gating`` was shown firing by a run of the
test with ``+skip_stall=2``, which never makes a stall with writes and no read in
flight. The engine build of ``make tb-test-power_idle_gating``, run as
``tb_top +verilator+rand+reset+2 +verilator+seed+1 +test=power_idle_gating
+skip_stall=2``, failed with "the planned stall with writes with no read in flight
never happened (stalled_recover ended first)" and 0 of 6 such stalls, and the same
build without the argument passed.

``host_addresses``, ``scheduler_enable``, ``abort_rules``, ``decode_read_errors`` and
``delta_read_errors`` take ``+plant=NAME``, which makes their stimulus or their
expectation wrong on purpose. Each plant below was run on the engine build that
``make tb-test-NAME`` uses, as ``tb_top +verilator+rand+reset+2 +verilator+seed+1
+test=NAME +plant=PLANT``, and each failed the test with the message given, while the
same build without the argument passed all five tests.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Plant
     - What it changes
     - First message
   * - ``queue_high``
     - ``Q_BASE_HI`` of queue 1 written as 0, its descriptors left high
     - a read of line 0xFFFFFFC0 that is no live job's input
   * - ``cq_high``
     - ``CQ_BASE_HI`` written as 0
     - a record write at 0xFFFFFFC0 outside every live buffer
   * - ``no_carry``
     - the descriptors of ring 0's slots 8 to 15 moved to the address that lacks the
       carry into the high word
     - slot 8 completed INVALID with tag 0
   * - ``status_even``
     - the descriptor names the byte below the odd status array
     - a status write outside every live buffer
   * - ``enabled_early``
     - the scheduler turned on before the doorbells
     - ``qactive_o`` high in 1,000 of 1,000 cycles, and 83 reads
   * - ``stays_enabled``
     - ``CTRL`` written with 1 where the test turns the scheduler off
     - four records after the scheduler was turned off, and fetches of queues 1 and 2
   * - ``busy_inverted``
     - BUSY expected clear during the first fetch
     - ``STATUS`` 0x1 while the first descriptor fetch is outstanding
   * - ``resize_kept``
     - ``CQ_PROD`` expected unchanged by a ``CQ_SIZE`` write
     - ``CQ_PROD`` reads 0x00010000, expected 0x00010003
   * - ``late_enable``
     - ENABLE written after the acknowledgement instead of during the abort
     - a FETCH_ERROR record for the slot behind the aborted job
   * - ``keep_error``
     - the failing fetch left in place when the queue is enabled again
     - the slot behind the aborted job completed FETCH_ERROR
   * - ``ro_as_rw``
     - ``Q_TAIL`` written where the test writes ``Q_HEAD``
     - ``Q_TAIL`` reads 7, expected 2
   * - ``verify_unrecovered``
     - VERIFY's suspects expected UNRECOVERED after the stop
     - status byte 3 is 2, the test needs 5
   * - ``not_suspect``
     - shard 50 taken off the model's suspects after submission
     - the scoreboard's status byte 50 is 2, and two suspects against one LOCATED
   * - ``repair_count``
     - REPAIR expected with one bad shard fewer
     - three bad shards where the test needs two
   * - ``wrong_index``
     - the old-data error expected at shard 21
     - error index 0x14, expected 0x15

Before ``decode_read_errors`` the scoreboard required UNRECOVERED for every shard that the
model marks LOCATED in a stopped job, VERIFY included, although the host interface keeps
LOCATED for VERIFY suspects after an error. No test stopped a VERIFY that had found a
suspect, so the rule never ran. The design writes LOCATED there, as the
``verify_unrecovered`` run shows.

That the top-level tests
can fail on a design fault is shown by the mutant runs (``make mutants``), which
plant one-line faults in a copy of the RTL. Each edge test, ``tail_rewind`` and
``ring_accounting`` has a row of its own, written by hand on the path that the test aims
at, and each ran with ``dv/mutants/run.sh row ID``:

.. list-table::
   :header-rows: 1
   :widths: 24 8 38 30

   * - Test
     - Row
     - Fault
     - Check that fires
   * - ``recover_stop_last_chunk``
     - 85
     - a tile that drains after the stop still swaps, so its write-out is offered
       after the stop pulse
     - ev_wdma's ``commands_before_stop_a``
   * - ``repair_stop_solve_end``
     - 86
     - the successful solve done of ev_seq_dec is not counted as offered
     - ev_seq_job's check of the stop pulse against offered commands
   * - ``verify_stop_solve_end``
     - 87
     - the same in ev_seq_verify
     - the same
   * - ``fetch_error_abort``
     - 88
     - a FETCH_ERROR record does not hold its queue running, so the abort is not kept
       waiting for it
     - ev_csr_queue's ``finish_while_running_a``
   * - ``repair_far_beyond``
     - 89
     - a failed solve ends the tile program without failing the tile
     - the test's cycle bound, with the stripes left pending
   * - ``repair_located_rows``
     - 90
     - the located bit is set at the mark's list index instead of its position
     - the status bytes of the scoreboard and the test
   * - ``tail_rewind``
     - 91
     - a ``Q_TAIL`` write drops the prefetched descriptor
     - the test's check that the slot is not read again, and the record's tag
   * - ``ring_accounting``
     - 92
     - a ``Q_SIZE`` write leaves the head where it was
     - ev_csr_queue's ``head_in_ring_a``
   * - ``abort_slots_full``
     - 100
     - the halt level is left out of ev_wdma's cancel, so the slots keep writing until
       the stop pulse
     - ``ev_stop_watch``, 40 write bursts later than 16 cycles after the ABORT write's B

Rows 88 and 92 are killed by an assertion of ev_csr before the test's own check is
reached, so these runs do not show that check firing. Row 89 hangs the engine, and the
test fails only when its cycle bound runs out. With the first bound of 8,000,000 cycles
that took about 630 s of wall time on the shared machine, against the 900 s limit of
its recipe, so the bound is now 2,000,000, about twice a passing run (954,209 cycles).
With the new bound row 89 is killed again (``test did not finish within 2000000 cycles``),
after about 4 minutes of build and run together.

Known failures
--------------

A test that fails on the design as it stands is listed in
``dv/tb/known_failures.txt`` together with the failure it is expected to show. A line
holds the test's name, a space and an extended regular expression that must match the
whole of the one ERROR line of the failing run (the first line of the file gives the
format). The reason for each line goes into the known-issues list.

A listed test still runs, and its target passes only when the run fails in exactly the
listed way: exit status 1 from the testbench's own FAIL line for one error, one ERROR
line that matches the pattern, and no other ERROR, FAIL, ``%Error`` or ``%Fatal`` line.
A second error, an assertion, a time-out or a crash fails the target, and its message
names the first line or exit status that differs. A listed test that passes fails the
target too, so the list stays true. A listed top-level test runs without coverage,
because a run that stops on its FAIL line writes no coverage data. ``sweep`` and
``sweep-ci`` apply the same rule to the log of each listed run. Unit tests are not
listed, and a ``csr-test-*`` line in the list fails that run.

Not covered yet
---------------

* The write check and the read-order check are shown to fire on made-up jobs in the
  self-test only (see Checks of the testbench).
* The write check classifies a burst by its first strobed byte and does not require
  the strobes inside a shard to be contiguous. While no transfer is open, a write into
  or a read of the job queued directly behind the last running one is taken as that
  job's start.
* While no transfer is open, a read of a line that both the last running job and a
  job that may be dispatched next may read is charged to neither, and marks neither as
  started. The host interface lets the next job start once the previous one has ended
  and its record has been formed, which the bus does not show before the record's data
  arrives, so in that time such a read can be either job's. A job whose reads are all
  of this kind counts as started only from its first transfer that is its own alone.
  A write burst is charged to one job only, the first in queue order of the jobs
  that can be running and hold its first strobed byte.
* Write-out beats per cycle are printed by ``host_write_bursts`` and have no target.

* The gated clocks are checked in the power tests only, and on the behavioural model of
  the clock gate. The ASAP7 cell that the synthesized builds place is not simulated in
  any power test.
* The gating assertions of ev_top list the valids of each unit's ports and the level
  inputs that need a check by hand, so a new port must be added to them too.
* The four level assertions of ev_top, the unit clock checks of the power tests, the
  idle stretches with and without ``test_en_i`` and the wider ``power_quiesce`` snapshot
  pass the seven power tests and ``tb-test-recover``, ``-repair`` and ``-verify``. The
  clock checks fail ``tb-test-power_idle_gating`` on the two clock-gate rows at the end
  of the mutant table, a gate that ignores its enable (45 errors, the first a clock
  edge of ev_rdma with its enable and ``test_en_i`` low) and one that ignores
  ``test_en_i`` (clocks that stand still with ``test_en_i`` high). On faults planted in a
  copy of the RTL, ``seq_levels_gated_a`` fires in ``tb-test-repair`` when ev_seq's busy
  state is left out of its activity, and ``rdma_context_gated_a`` when the job context
  flips at the end of each solve. ``fix_config_settled_a`` did not fire in
  ``tb-test-recover`` with the router no longer holding a pass that changes
  ``fix_cfg``, and the wider snapshot did not fail ``power_quiesce`` with
  ``CQ_BASE_LO`` changed by the quiesce flush, so neither has been shown firing.
* ``recover_abort`` and ``recover_reset`` time their stop "while a tile is computed"
  from the bus alone: every input beat has arrived, no write has been issued, and a
  fixed number of cycles has passed, so they do not prove what the engine was doing
  at that moment. ``repair_stop`` and ``verify_stop`` find the solve through the
  ev_kes activity bit, which is also high while a command or a coefficient is offered
  to ev_kes. The 2,000 cycles in a row that they wait for make a solve certain, but
  they stop only two points of it, not every phase. The unit testbench of ev_kes
  stops it in each phase, and allows a pass request in the first cycle of a stop,
  because ev_kes sees the stop through a register at its pass port. The stop-state tests find ev_seq's state through its probes
  and stop each program in its states, except those given as missed under Stop-state
  tests.
* Beyond min(n - k, 256)/2 the suspects of VERIFY are checked against the model,
  which takes the failing columns in stripe order. A design that took them in
  another order would fail ``verify_bound`` there, though it might still meet the
  host interface, which gives no order.
* At configurations other than the default, each job type runs in one or two
  tests on short stripes (see Configuration sweep). The directed DELTA, RECOVER,
  REPAIR and VERIFY tests, stops, errors, the host tests and the measured targets run
  on the default build only.
* A W1C write in the cycle that hardware sets the same cause has no top-level test.
* Descriptor rings of 2,048 to 16,384 slots and completion rings of 1,024 to 16,384
  records are not used. ``large_rings`` runs rings of 256, 512, 1,024 and 32,768 slots
  and completion rings of 512 and 32,768 records.
* The rounds of ``abort_fetch_error_record`` have fixed timing, so another seed changes
  only the data, not where the aborts land. Only a single fetch error is aborted, never
  one queued behind another queue's record.
* The host interface gives the bad-shard count and the solves of a stopped REPAIR or
  VERIFY only as they stood at the stop, so they are held to the ranges under Checks
  made on every job and not to one value. It gives no value for UNLOCATED of a
  stopped VERIFY, or for the count and solves after a pointer-list READ_ERROR, and
  these are compared with nothing.
* The status-array check of a REPAIR stopped by an error expects every shard of the
  model's final B as UNRECOVERED, which is right only when no shard is left to be
  located after the stop. A stop with shards still to be located would fail there
  although the host interface allows it. The only REPAIR stopped by a write error
  (in ``decode_errors``) has its one bad shard located in its only tile, so the count
  range is met there at the model's final count.
