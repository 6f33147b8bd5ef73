ev_rdma
=======

ev_rdma is the AXI4 read manager. It fetches descriptors for ev_csr, walks the
shard-pointer list into the pointer table, and loads shard rows into the scratchpad
half that the DMA owns. Up to 64 bursts are in flight, one per AXI ID, and every
returning beat is routed by its ID straight to its destination, so beats can come
back in any order between IDs. The unit also answers ev_wdma's pointer lookups.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``ev_rdma``
     - Unit top. Job context, the four command slots with their in-order
       ``load_done``, the first read error, and ``idle_o``.
   * - ``ev_rdma_walk``
     - Command setup and the row walk: position to list index, pointer-table read,
       base address of each row, and the row plans.
   * - ``ev_rdma_split``
     - Splits each row plan into bursts at 4 KiB boundaries, and emits the
       zero-fill beats of padding rows and shard tails.
   * - ``ev_rdma_issue``
     - Two-entry AR queue and the descriptor fetch. ID allocation and the ID context
       table are the shared ``ev_id_ctx``, which ev_wdma uses as well. The context of
       a returning beat's ID is read into a register here.
   * - ``ev_rdma_ret``
     - R input FIFO, lookup register, beat counting per ID, routing to the
       descriptor response, the pointer writer or the realigner, and discard.
   * - ``ev_rdma_align``
     - Skid register, realigner and the emitter of scratchpad writes.
   * - ``ev_rdma_wrmux``
     - Arbiter and two-entry queue of the scratchpad write port.
   * - ``ev_rdma_ptab``
     - Pointer table (``ev_ram_1p``), its port arbiter, the pointer writer, the
       marks of located rows and the bad-set bitmaps.
   * - ``ev_rdma_pkg``
     - Slot count, FIFO depths, destination and plan kinds, AR attributes.

Operation
---------

A load command names a range of code positions and a range of shard columns. Row r
of the command is position p = ``pos_base`` + r and lands in scratchpad row
``dst_row`` + r. Columns ``col_base`` .. ``col_base`` + ``col_count`` - 1 of the
shard land in tile columns 0 .. ``col_count`` - 1. For each row the walker turns the
position into a list index (p < T gives k + p, otherwise p - T), reads the pointer
table and adds the byte offset of ``col_base`` to the shard address. The row's bytes
in memory then form one contiguous range, which the splitter cuts at every 4 KiB
boundary into bursts of whole aligned 64-byte beats.

Each burst takes a free ID. Its context (command slot, destination, row, the index
of its first beat within the row, and the row's byte offset) is written when the AR
enters the AR queue, and the ID stays busy until its last beat has been through the
lookup stage. Beats of one ID come back in order, so a beat counter per ID gives the
position of every beat inside its row.

Realignment needs no per-ID data storage. A shard address is 2-byte aligned, so the
row starts at byte offset o (even) inside its first beat. Every AXI beat is rotated
right by o bytes. Its upper 64 - o bytes then form the low part of scratchpad beat
h, and its lower o bytes the top part of scratchpad beat h - 1, where h is the
beat's index in the row. The realigner emits up to two partial scratchpad writes per
beat, each with the symbol enables of its part. A scratchpad beat that straddles a
4 KiB split, or two AXI beats of different bursts, is written in two pieces whose
enables do not overlap, so their order does not matter. For example, a RECOVER row
of 64 bytes at offset 0x3C is a two-beat burst, and its scratchpad beat is written
as 2 bytes from the first AXI beat and 62 bytes from the second.

Rows and columns without data are zero-filled by the splitter with no read:

* positions n and above (padding) get zeros in every column of the command;
* columns past the end of the shard (``col_base`` + c at or above the shard length
  in symbols) get zeros.

With ``skip_bad`` set, a row whose pointer entry has bit 0 set is neither read nor
written, so rows in the bad set keep whatever the half holds.

A command is done when the walker has planned its last row and every burst and
zero-fill write of it has been accepted by ev_spad. ``load_done`` leaves in command
order. With ``zero_detect`` set, ``all_zero`` is high when every symbol that the
command wrote was zero, zero fill included.

LoadPointers reads n entries of 64 bits from ``ptr_list_addr`` (8-byte aligned) in
bursts split at 4 KiB, like one long row. The pointer writer puts one entry per
cycle into the pointer table, so a beat takes eight cycles and the R channel is
held meanwhile. Every entry with bit 0 set marks its position in ``bad_rows_o``
and adds one to ``bad_count_o``, in every job but VERIFY, which ignores the marks.
ENCODE and DELTA get the marks as well, which does no harm, because only the decode
flow reads the bitmaps and ev_seq reports the count only for the decode jobs and
VERIFY. The walker does not start the command after a
LoadPointers before the LoadPointers is done, so a lookup never sees a half-written
table.

The bad set B of a decode job is the erased shards of the list plus the shards that
REPAIR locates. ev_loc adds a located row on the mark port. The mark reads the row's
table entry and writes it back with bit 0 set, two cycles on the table port ahead of
the walker and the lookups, and sets the row in ``bad_rows_o`` and
``located_rows_o``. Every skip_bad load and every only_bad write that reads the entry
afterwards treats the row as erased. The bitmaps and the count change in the cycle of
the write, two cycles after the mark handshake, and a mark of a row that is already
in B changes nothing. The pointer writer never shares a cycle with a mark: while the
write half of a mark holds the port, the writer waits. ``bad_rows_o``,
``bad_count_o`` and ``located_rows_o`` are cleared at ``job_start_i`` and when a
LoadPointers begins.

The decode flow uses three kinds of load. A tile is loaded as N rows from position 0
with ``skip_bad`` set, so rows in B keep what the half holds and padding rows n to
N - 1 are zero-filled. The old data of DELTA shard j is a one-row LoadRows at
position T + j, and the new data a one-row LoadDelta.

LoadDelta reads the DELTA new data. It addresses like LoadRows with
``delta_addr`` as the shard address of every row, and ev_seq sends it with one row.

A descriptor fetch is one aligned 64-byte beat. Only one is outstanding, and
``desc_req_ready_o`` stays low until two cycles after ev_csr has taken the
response, because the handshake reaches the fetch state through a register of
ev_rdma_ret. A fetch does not belong to a job, so it is never discarded.

Pointer lookups from ev_wdma share the table port with the walker by round-robin.
The pointer writer and a mark have priority. The writer only runs during a
LoadPointers, and a mark takes the port for two cycles. The response
is valid exactly one cycle after the request handshake and has no ready.

Stop and errors
---------------

``job_stop_i`` cancels every command accepted up to and including that cycle.
``job_halt_i`` is ev_seq's stop level. It is high from the first cycle of ev_seq's
stop to the cycle before the stop pulse, and it cancels the commands in the slots in
every cycle that it is high, so a command accepted while it is high is cancelled as it
is taken. A stop can last thousands of cycles, because ev_seq waits there until a
command that it has offered is taken, and a write command can wait for a free slot of
ev_wdma until the B responses of slow memory return. Without the halt a load in flight
would keep reading all that time, past the 16 cycles that the host interface allows
after the error response or the ABORT write's B. Descriptor fetches belong to no job
and are not affected.

A halt and a stop act alike. The walker and splitter drop their work at once. No burst
of a cancelled command enters the AR queue after the first cycle of the halt or stop,
so only the two bursts that the queue can hold may still go out after it, and while
``ARREADY`` stays high the last of them goes out at most two cycles later. No new scratchpad write is presented
after that cycle, and every beat that returns for a cancelled command is accepted and
discarded. A cancelled command stays in its slot until its last burst has returned, so
its slot number in the ID contexts stays meaningful, and it then leaves without a
``load_done``. A command that ends in the first cycle of the halt or stop is not
cancelled and gives its ``load_done`` in that cycle, because ``load_done`` is made from
the slot registers alone (see Paths through the cut below), so ev_seq can still get a
``load_done`` in the first cycle of its stop state. Commands accepted after the stop
are not cancelled.

The scratchpad write queue may still hold, or take in the first cycle of the halt or
stop, writes of the cancelled commands. A write whose slot is cancelled or failed is
dropped at the head of the queue unless it is already offered to ev_spad, and an
offered write stays until ev_spad takes it.

A read response of SLVERR or DECERR on any beat of a load fails the job. Every
command in the slots at that time, earlier commands still in progress included, and
every command accepted after it end with ``error`` = 1 and the same
``error_index``, issue no more reads, and have their returning beats discarded. The
failure reaches the slots two cycles after the failing beat leaves the lookup stage,
so OKAY beats that pass the lookup in those two cycles are still written to the
scratchpad. This does no harm, because ev_seq ends the job on the error. The index is
the list index of the shard, 0xFFFE for the pointer list and 0xFFFD for the DELTA new
data. The failure also leaves at once: ``read_fail_valid_o`` pulses for one cycle, in
the first cycle in which the slots show it, with the index on ``read_fail_index_o``.
That is five cycles after the error beat is taken on R, or later while beats ahead of it
wait in the return path. A beat of the pointer list ahead of it can hold the path for
the eight cycles in which the pointer writer stores its entries. A failed command's
``load_done`` waits for every read of it that is outstanding, often hundreds of cycles,
and ev_seq must stop the job's write-out long before that. An error on a descriptor
fetch only sets ``error`` in the descriptor response.

Only the first read error of a job is reported, and the failed state then holds until
the next ``job_start_i``, so a job gives at most one read fail event. The error of a
load that the halt or the stop pulse has cancelled counts too, also when its beat
returns in the cycle of the stop pulse or after it. We need this because a job that
fails its check is stopped while the write-out of its passed tiles goes on, and ev_seq
must cut that write-out on any read error of the job within the 16 cycles of the host
interface. For example, a RECOVER whose tile 1 fails its check is stopped with a load of
tile 2 in flight. If that load gets an error response, the event follows five cycles
later and ev_seq halts ev_wdma. Note that a command accepted after the stop of a failed
job, before the next start, still ends with the error. ev_seq sends none there, and no
test does.

Every unit test checks the event: at most one from one job start to the next, never
after the first ``load_done`` that carries the error, and always with the index of the
first error response that a read of the job got on R, cancelled loads included. The
testbench finds that index from the address of the beat's burst. The test ``read_fail``
runs nine failing jobs (a shard in the first of three loads, the pointer list, and the
DELTA new data, at near and far memory latency) with the scratchpad always ready, and
fails unless each gives exactly one event within 8 cycles of the error beat. Each
pointer-list beat taken on R before the error beat adds the eight cycles of the pointer
writer, less those that have passed. Then come jobs stopped close to or long before
their error responses:

* three jobs whose loads are cancelled by a stop 40 to 200 cycles after they are sent,
  at far memory latency, with the error on a shard that the first load reads;
* a sweep with a fixed read latency and one load of one beat, in which the error beat
  comes 20 cycles and 8 to 1 cycles before the stop pulse, in its cycle, and 1 to 8
  cycles after it;
* two jobs stopped straight after their event, with error beats of the job still to
  come (14 to 34 of them after the stop in the three builds).

Each must give exactly one event, with the index of the failing shard, within 8 cycles
of its first error beat. The test ends with descriptor fetch errors beside a
clean job, which may give no event. Data errors gave the event 5 to 7 cycles after the
error beat in the three builds. A pointer-list error came 19 cycles after it in the
m8 build, with four beats of the list's second burst taken just ahead of it.

The test ``halt`` gives its four jobs at far memory latency an error response on a read
that is in flight when ``job_halt_i`` rises, on a row of the first long load or on the
pointer list. The beat returns 270 to 371 cycles after the halt rose, and the job must
give exactly one event for that shard or list within 8 cycles of it, while no read of
the job starts after the halt, as in its other rounds.

``idle_o`` is high when no command is queued or executing, no ID is busy and every
pipeline stage is empty. It is an AND of state registers, so it is low in the cycle
of a ``load_done`` and no ``load_done`` follows its rise. A descriptor response
waiting for ``desc_rsp_ready_i`` does not hold it low.

Pipeline
--------

Issue side, for one row of a LoadRows command:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Action
   * - 0
     - Command accepted into a free slot.
   * - 1
     - The walker takes the slot.
   * - 2 to 4
     - Setup: columns present in the shard, the row's byte length, its last
       scratchpad beat and end byte, the byte offset of ``col_base``.
   * - 5
     - Row stage: position and list index (both counters), padding check,
       pointer-table read.
   * - 6
     - Table data: shard address plus column offset into the plan FIFO.
   * - 7
     - The splitter loads the plan.
   * - 8
     - First burst computed, loaded into the AR queue with its ID and context.
   * - 9
     - ``ARVALID``.

The row stage steps one row per cycle while the plan FIFO has room and the table
grants, so rows overlap and a RECOVER tile of 64-byte rows issues one AR per cycle
until 64 are in flight. Later bursts of a row and its zero-fill beats follow one per
cycle.

Return side, for one beat:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Action
   * - 0
     - R handshake into the two-entry R FIFO. ``RREADY`` is high while it has room.
   * - 1
     - The FIFO head's ID goes to ev_rdma_issue, which reads its context into a
       register. The beat moves into the lookup register.
   * - 2
     - Lookup: context and beat counter of the ID, beat index in the row, error
       check, routing, discard.
   * - 3
     - Realigner: rotation by the row offset and the symbol enables of both parts.
       The ID of a last beat, its burst end and any read error reach ev_rdma_issue
       and the slot counts in this cycle, from registers.
   * - 4
     - Emitter: the first non-empty part goes into the scratchpad write queue.
   * - 5
     - ``spad_wr_valid_o``. The second part of an unaligned beat follows one cycle
       later.

An aligned beat makes one write and an unaligned beat two, so data lands at one
beat per cycle aligned and one beat every two cycles unaligned. ``load_done``
comes one cycle after the handshake of the command's last write.

These rates were measured by the unit test ``make rdma-unit-m16-rate`` with a memory
latency of 300 to 400 cycles and no backpressure:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Case
     - Measured
     - Needed
   * - 4,096 unaligned single-beat rows (RECOVER tile)
     - 0.175 rows per cycle, 64 reads in flight
     - 64 in flight
   * - ENCODE (1024, 960) chunks of 64 rows x 2 KiB, one at a time
     - 0.49 beats per cycle
     - 0.17 beats per cycle

Paths through the cut
~~~~~~~~~~~~~~~~~~~~~

The layout build lays out ev_rdma_ret and ev_rdma_align as parts of their own, nested
in the part of ev_rdma (see the implementation notes, Budgets at a cut). No path may
run from an input of one of these parts to an output of it, nor from an input of the
ev_rdma part to one of its outputs, without a flop. The RTL keeps to this as follows.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Where
     - How
   * - AR side
     - ``ARREADY`` only pops the two-entry AR queue. The queue takes a burst or a
       descriptor fetch on its own fill level, so ``desc_req_ready_o`` does not
       depend on ``ARREADY``.
   * - ID context read
     - ev_rdma_ret sends the ID of its FIFO head and gets the context from a
       register one cycle later, when the beat is in its lookup register. It keeps
       a copy of the context while the beat waits there.
   * - ev_rdma_ret outputs
     - Every output is a register. The ID release, the burst end, the read error, the
       descriptor return and the descriptor response's handshake (``desc_done``)
       leave one cycle after the event, and ``busy_o`` covers them until then.
   * - ev_rdma_align
     - Its ready is the empty flag of a one-beat skid register. It takes the slot
       fields of a beat when the beat enters the emitter, and the slot's dead flag
       one cycle late. A write of a slot that has just turned dead can therefore
       reach the write queue, where it is dropped.
   * - Scratchpad write queue
     - The data side's ready is the queue's room and the round-robin turn, not the
       scratchpad's ready, a stop, or the data side's own valid.
   * - ``load_done_valid_o``
     - Retirement of the head slot and its cancelled flag, both registers. It does
       not look at ``job_stop_i`` or ``job_halt_i``.
   * - ``ptr_req_ready_o``
     - High whenever the table port is free for a lookup, whether or not one is
       requested.
   * - ``idle_o``
     - Takes the busy flags of ev_rdma_ret and ev_rdma_align through a register.
       Either can only turn busy while an ID is busy or the stage before it is
       busy, so ``idle_o`` never rises early.

Each read return takes one cycle more for the lookup register, and a descriptor
fetch one more for its registered return and handshake. The ENCODE rate stays at
4.911 data symbols per cycle (``make tb-test-encode_perf``), because reads are
far ahead of the transform there. Small jobs with near memory wait on every return
and run at 4.30 jobs per 1,000 cycles on one queue (``make tb-test-host_small_jobs``).

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Storage
     - Size (default)
     - Implementation
   * - Pointer table
     - 4,096 x 64 bits
     - ``ev_ram_1p``, one entry per list index
   * - ID contexts
     - 64 x 35 bits
     - flops, written when an AR enters the queue, read into a register for the
       lookup stage
   * - Beat counters
     - 64 x 6 bits
     - flops
   * - Bad and located rows
     - 2 x 4,096 bits
     - flops, one per position. They stay in flops, although each is 4,096 bits,
       because ev_loc, ev_fix and ev_seq read the whole bitmap in every cycle.
   * - Command slots
     - 4 entries
     - flops
   * - Plan FIFO
     - 4 x 81 bits
     - ``ev_fifo``
   * - AR queue
     - 2 x 99 bits
     - ``ev_fifo``
   * - R FIFO
     - 2 x 521 bits
     - ``ev_fifo``
   * - Lookup register
     - 521 + 35 bits
     - flops, the beat and a copy of its context
   * - Realigner skid register
     - 546 bits
     - flops
   * - Scratchpad write queue
     - 2 x 582 bits
     - ``ev_fifo``

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and active-low asynchronous reset.
   * - ``m_axi_req_o``, ``m_axi_rsp_i``
     - out, in
     - AXI4 manager. Only AR and R are driven, the write channels are zero.
   * - ``desc_req_valid_i``, ``desc_req_ready_o``, ``desc_req_i``
     - in, out, in
     - Descriptor fetch request from ev_csr (``desc_fetch_req_t``).
   * - ``desc_rsp_valid_o``, ``desc_rsp_ready_i``, ``desc_rsp_o``
     - out, in, out
     - Descriptor and error flag (``desc_fetch_rsp_t``).
   * - ``job_ctx_i``, ``job_start_i``, ``job_stop_i``
     - in
     - Job context, start pulse, stop pulse from ev_seq.
   * - ``job_halt_i``
     - in
     - High while ev_seq is stopping the job, up to its stop pulse.
   * - ``load_valid_i``, ``load_ready_o``, ``load_i``
     - in, out, in
     - Load command (``load_cmd_t``).
   * - ``load_done_valid_o``, ``load_done_o``
     - out
     - One pulse per command not cancelled, in command order (``load_done_t``).
   * - ``read_fail_valid_o``, ``read_fail_index_o``
     - out
     - First read error of the job, a one-cycle pulse with its index (16 bits).
   * - ``spad_wr_valid_o``, ``spad_wr_ready_i``, ``spad_wr_o``
     - out, in, out
     - Row beat into the DMA half of ev_spad (``spad_wr_t``), partial by
       ``sym_en``.
   * - ``ptr_req_valid_i``, ``ptr_req_ready_o``, ``ptr_req_i``
     - in, out, in
     - Pointer lookup from ev_wdma (``ptr_lookup_req_t``).
   * - ``ptr_rsp_valid_o``, ``ptr_rsp_o``
     - out
     - Lookup result one cycle after the request handshake (``ptr_lookup_rsp_t``).
   * - ``mark_valid_i``, ``mark_ready_o``, ``mark_row_i``
     - in, out, in
     - Located row from ev_loc (``row_t``, a position below n), added to B. One
       mark every three cycles at most.
   * - ``bad_rows_o``
     - out
     - B, one bit per code position: erased shards and located rows.
   * - ``bad_count_o``
     - out
     - Size of B.
   * - ``located_rows_o``
     - out
     - The rows that marks added to B.
   * - ``idle_o``
     - out
     - Nothing queued, executing or outstanding.

During reset and in the first cycle after it every ready output is low.

Assertions
----------

Each module ends with its concurrent assertions. Together they check that:

* every AR is an aligned, full-width INCR burst that stays inside one 4 KiB page;
* AR, the descriptor response, the scratchpad write and every internal valid/ready
  output hold valid and payload until the handshake, and the load command and
  lookup inputs are held the same way;
* an AR never takes a busy ID, every R beat belongs to a busy ID, no burst counts
  more than 64 beats, and at most ``max_reads`` IDs are busy;
* the R FIFO, the plan FIFO and the pointer-table port never overflow, and only
  one user drives the table port in a cycle;
* no scratchpad write is presented after a cycle of ``job_stop_i`` or ``job_halt_i``
  unless it was presented and not taken in that cycle, so the write queued behind one
  taken in that cycle must be dropped;
* the count of every command slot stays in range, ``load_done`` never fires while
  ``idle_o`` is high, and a job never starts with loads in progress or with a busy ID
  other than that of a descriptor fetch, which belongs to no job and can return in
  the cycle of a job start;
* a beat in the lookup register has its context in its first cycle there;
* a row base address is even, a pointer-list address is 8-byte aligned and a
  descriptor address is 64-byte aligned;
* the build configuration is legal (``ev_pkg::cfg_legal``).

Some of these restate the logic that they check and cannot fire: at most
``max_reads`` IDs busy, no R FIFO overflow (``RREADY`` is the FIFO's room) and no
``load_done`` while ``idle_o`` is high. They guard later edits but find no fault in
the current logic.
