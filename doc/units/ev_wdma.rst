ev_wdma
=======

ev_wdma is the AXI4 write manager. It writes parity and corrected rows, zero rows,
the status array and the completion record, with up to 32 bursts in flight, one per
AXI ID. Every row beat that it gets is written where its shard and column say,
realigned and masked by WSTRB, and a command is done when every B response of it has
returned. Within a command the order of the writes is free.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``ev_wdma``
     - Unit top. Job context, the four command slots with their in-order
       ``write_done``, the completion record register, B collection, the shard-write
       fail event, the completion response, ``data_written_o`` and ``idle_o``.
   * - ``ev_wdma_front``
     - Command front end: the head command, intake of ev_xform beats and status
       beats through the skid register, the two pointer lookup stages, and the output
       that chooses among ev_xform and status items, generated row items and
       scratchpad items and keeps an open run on its source.
   * - ``ev_wdma_rows``
     - Placed inside ``ev_wdma_front``. The row expander of scratchpad and zero-row
       commands, which turns a looked-up row into one item per beat, the scratchpad
       reads with their tag FIFO and read-data FIFO, and the join of tags and data.
   * - ``ev_wdma_addr``
     - Skid register, destination address and byte enables of each row beat, then the
       rotation, the strobes and the burst shape.
   * - ``ev_wdma_issue``
     - Burst FIFO, AW register, the W FIFO, and ID allocation with the ID context
       table in the shared ``ev_id_ctx``. The events it reports to the slots and the
       context it reads for a B leave through registers.
   * - ``ev_wdma_pkg``
     - Slot count, FIFO depths, item kinds, AW attributes.

Operation
---------

Every write starts as a row beat: 64 bytes of data, the byte enables, and the byte
address in memory of its first byte. Row beats come from five sources:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Source
     - Row beats
   * - WriteRows, ``src`` xform
     - One per beat on ``beat_i``. ``beat.row`` is the row offset r (position
       ``pos_base`` + r) and ``beat.col`` the tile column (shard column
       ``col_base`` + ``beat.col``). The command expects exactly ``row_count``
       x ceil(``col_count`` / beat_syms) beats, in any order.
   * - WriteRows, ``src`` spad
     - The front end reads rows ``src_row`` + r of half ``half`` beat by beat.
       With ``only_bad`` set, only rows whose pointer entry is marked erased are
       read and written.
   * - WriteZeroRows
     - Zeros, addressed like WriteRows.
   * - WriteStatus
     - One per status beat. Beat i goes to ``status_addr`` + 64 i, and bytes for
       list indices n and above are masked. The command ends with the beat that
       has ``last`` set.
   * - Completion record
     - 16 bytes at ``cpl_req_i.addr``, outside the command slots.

Shard rows need the shard address, which the front end gets from ev_rdma's pointer
table with one lookup per run: one per row for the generated sources, and one per
group of ``XformRunBeats`` beats from ev_xform (per beat when that is 1). The later
beats of a group skip the lookup and take the address of the beat before them. The
column byte offset and the number of symbols left before the end of the shard are
computed while the lookup is out. Symbols at or past the end of the shard are masked, and
so are symbols with ``sym_en`` low.

A row beat at byte address X covers memory bytes X .. X + 63, which fall into at
most two aligned 64-byte lines. The data and enables are rotated left by X mod 64,
which gives the first line's data and strobes, and the second line's from the same
rotated vector. A line whose strobes are all zero is not written. Two lines become
one burst of two beats, unless the second line starts a new 4 KiB page, in which
case they are two single-beat bursts. For example, parity beat 0 of a shard at
0x1FC2 writes bytes 0x1FC2 .. 0x2001: line 0x1FC0 with strobes for bytes 2 to 63 in
one burst, and line 0x2000 with strobes for bytes 0 and 1 in another.

Consecutive beats of one row are written as one burst instead. Such a run is every
beat of a row that the unit generates itself (WriteRows from the scratchpad and
WriteZeroRows), and from ev_xform every group of ``XformRunBeats`` beats of one row,
which ev_xform sends back to back. The first item of a run carries the number of
beats and the number of bytes from its first byte to the end of the run, cut at the
end of the shard, so the address stage knows how many lines the run covers as soon
as its first beat arrives. All beats of a run share one offset inside the line, so
line i of the run is the spill of beat i - 1 (bytes below the offset) joined to the
head of beat i. A run of k beats is k lines, or k + 1 at an unaligned shard, and
lines past the end of the shard are never written. The run's first line opens a
burst that reaches to the last line or to the end of the 4 KiB page, whichever comes
first, and the first line of each later page opens the next burst. For example, a
generated row of 2,048 bytes at shard offset 0x0FC2 is a burst of one line at 0x0FC0
and a burst of 32 lines from 0x1000. While a run is under way, the front end takes
items only from the run's source and the completion record waits, so nothing comes
between two lines of a burst.

``XformRunBeats`` (a power of two from 1 to 64) is the contract with ev_xform. Beat
b of a row (column b times the beats' symbol count) belongs to group b /
``XformRunBeats``. The beats of one group of one row must arrive on ``beat_i``
one after another in column order, with no other beat between them, and groups of
all rows may come in any order. With 1, the default, every beat stands alone and the
beats may come in any order. ev_top sets 32 at the default build, the widest block
window of ev_xform's transposer, which sends every row of a block as back-to-back
groups (see the ev_xform section, Write stream).

Bursts wait in a two-entry FIFO in front of the issue stage. The issue stage waits for
a free ID and for room in the W FIFO, then loads the AW
register, records the ID's command slot and list index, and pushes the burst's W
beats into the W FIFO in AW order. W beats go out as soon as they are in the FIFO,
which AXI4 allows before the AW handshake. The AW of a run's burst is loaded with
its first line, and the other lines follow as the beats come. A burst is started
when its AW is loaded, and from then on all of its beats are sent. IDs and their
contexts are kept by ``ev_id_ctx``, which ev_rdma uses as well.

B responses are taken at once and in any order. A B frees its ID in its own cycle.
The issue stage reads the ID's context in that cycle and registers it, so the B counts
down its command one cycle later. The issue stage also reports a loaded AW and the
last row beat of a command through registers, so the command's count and its walk
flag see both one cycle after the load. A command is done when its last row beat has
been through the issue stage and none of its bursts is outstanding, and
``write_done`` leaves in command order with the first error of the command, two
cycles after the last B (or after the last row beat leaves the burst FIFO, if that
comes later).

The completion record does not wait for the context. While the record's burst is out
the issue stage keeps its ID in a register, and a B with that ID moves the record on
in its own cycle, so the completion response still follows the record's B by one
cycle. An assertion checks that the record ID and the context agree on every B.

Stop and errors
---------------

ev_seq stops ev_wdma on an abort and on a read or write error, not on a failed check,
because the write commands that ev_wdma holds then belong to tiles that passed. They
run to their end unless an abort or an error comes during that drain.
``job_stop_i`` cancels every WriteRows and WriteZeroRows command accepted up to and
including that cycle. ``job_halt_i`` is high from the first cycle of ev_seq's stop to the
cycle before the stop pulse, and cancels the same commands in every cycle that it is
high, those accepted while it is high included. A write command that ev_seq offered
before its stop can wait for a free slot, and without the halt the slots ahead of it
would be written out in full before the stop pulse. Their remaining row beats are dropped in every stage, and no
AW of theirs is loaded after the cycle of the stop. The stages learn of the stop from
the cancel flag of the command's slot, a register set by the stop, so an AW can still
be loaded in the cycle of the stop itself. That burst counts as started like any other
and keeps ``idle_o`` low until its B. Bursts already started send all
of their beats and their B responses are collected. When a run is cut by a stop, the
address stage sends its remaining lines with no strobes, so a burst that was open
gets its beats without waiting for data that will not come, and the issue stage drops
the lines of every burst that has not been started. A cancelled command leaves its
slot without a ``write_done`` once its last B has returned. A command that ends in the
cycle of the stop has had all of its B responses and gives its ``write_done`` as usual.
WriteStatus commands and
the completion record are never cancelled, and commands accepted after the stop run
normally.

ev_xform cannot stop a pass, so from the stop until ``job_start_i`` every beat on
``beat_i`` is accepted and dropped, unless a command accepted after the stop is at the
head. A WriteRows from ev_xform then takes the beats as usual, and while a status-array
or generated-row command runs they wait. ev_seq sends the status array only after the
passes have ended, so in the job flow no beat waits on it. Scratchpad reads that are out at the stop are waited for
and their data dropped.

A B response of SLVERR or DECERR on a shard write stops the job's write-out in the
unit itself, without waiting for ev_seq. The B is counted against its command one
cycle after the port, and in that cycle the unit takes it as the job's write error. It
cancels every WriteRows and WriteZeroRows command as ``job_stop_i`` does, drops beats
from ev_xform from then on, and one cycle later pulses ``write_fail_valid_o`` with the
shard's list index on ``write_fail_index_o``. A data command accepted after the error
and before the next ``job_start_i`` is cancelled as it is accepted. Only the first such
error of a job is reported, and ``job_start_i`` clears it. An error B that reaches the
port in the cycle before ``job_start_i`` belongs to the job before and is not taken.
The cancel flags are registers, so an AW can still be loaded in the cycle in which the
error is taken. The last shard burst of the job is therefore presented at most two
cycles after the error B, in the cycle of ``write_fail_valid_o``. Everything else is as after a stop: bursts
already started send all of their beats, every B is collected before ``idle_o``
rises, and status-array commands run normally.

As an example, take an ENCODE with 1,024 parity shards of 2 bytes, each in a 64-byte
block of its own, so that the write-out is 1,024 single-beat bursts, and a memory that
answers SLVERR to every one of them. After the first error B, a burst loaded in the
cycle of the B and one loaded in the cycle after can still be presented, one and two
cycles after the B, and none later. The unit goes idle once the bursts in flight have
had their B responses.

A status-array write with an error sets ``error`` in its ``write_done``, with the index
0xFFFF, and gives no fail event. A shard command whose burst fails is cancelled and
gives no ``write_done``. A completion-record error sets ``cpl_rsp_o.error``. In every
case ev_seq decides the outcome and still writes the status array.

``data_written_o`` rises one cycle after the first AW of a WriteRows or WriteZeroRows
command is presented, because it is set by the registered AW event, and stays high
until the next ``job_start_i``. ``idle_o`` is high when no command is
queued or executing, no completion record is held or outstanding, no ID is busy, the
burst and W FIFOs are empty and no scratchpad read is out. It is an AND of state
registers and no ``write_done`` follows its rise. The busy flag of ``ev_wdma_addr``
enters it through a register that is also set by an item handshake into that module,
and the busy flag of ``ev_wdma_issue`` through one that is also set by a burst offered
to it. That register takes the busy IDs without the one that the B of the cycle frees,
so it adds no cycle after a B. ``idle_o`` rises in the cycle after the completion
record's B, and after the last B of a command in the cycle after the command leaves
its slot, three cycles after that B. Otherwise it rises one cycle after the address
and issue stages empty. A
cancelled command leaves its slot only when the front end, the address stages and
the issue stage hold nothing of it, and the issue stage's part of that test (a burst
in its FIFO or a burst still open) goes through a register in the same way.

Pipeline
--------

For one ev_xform beat:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Action
   * - 0
     - Beat handshake into the first stage, with position, list index and the
       absolute column.
   * - 1
     - Pointer lookup request, once the second stage is empty, for the first beat of
       a group. Column byte offset and bytes left in the shard.
   * - 2
     - Lookup response, registered in the second stage.
   * - 3
     - The row beat leaves the front end into ``ev_wdma_addr``.
   * - 4
     - Address: shard address plus column offset, byte enables.
   * - 5
     - Realign: rotation, strobes of both lines, burst shape. The burst enters the
       burst FIFO.
   * - 6
     - AW register loaded and first W beat pushed. A second beat or burst takes
       the next cycle.

A beat with a lookup takes three cycles in the lookup stages, because a lookup is only
raised into an empty second stage (so that a raised request never drops) and the
response is registered before the beat leaves. The row expander of generated rows
takes the response in the cycle it arrives, since it goes into the expander's
registers only. A later beat
of a group needs no lookup and moves into the second stage in the cycle that the item
before it leaves, so a group passes at one beat per cycle. The issue stage needs one
cycle per burst, and the bursts in flight are bounded by the 32 IDs.

A beat that reuses its group's address moves on as soon as the item ahead of it leaves
the second stage, and that in turn waits for the output handshake, which runs back from
the issue stage and the AW and W readys. Driving ``beat_ready_o`` from that chain took
926 ps from an input to ``beat_ready_o``, too close to the 1,111 ps that the port
budgets leave. We therefore put a skid register in front of the first stage. The beat
and status readys only check that it is empty, and an item taken while the first stage
is held waits there and goes into the first stage in the next cycle in which it is
free. In a stream the first stage is still loaded in every free cycle, so a group
still passes at one beat per cycle.

The layout cuts a part at the ports of ``ev_wdma`` and others at those of
``ev_wdma_addr`` and ``ev_wdma_issue``, and each side of a cut has 45 % of the cycle.
A path that enters a part and leaves it again with no flop has no share at all, so
every output of the three modules comes from registers or passes through one first:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Path
     - Register
   * - Scratchpad read data to the row beat
     - Read-data FIFO of two entries. ``spad_rd_rsp_ready_o`` is its not-full flag.
   * - Pointer response to a row beat that leaves directly
     - The second stage keeps the address and the beat leaves in the next cycle.
   * - Completion request to the row beat and to ``spad_rd_rsp_ready_o``
     - Completion record register. ``cpl_req_ready_o`` depends only on the record state.
   * - Item ready of ``ev_wdma_addr`` back to the front end and its readys
     - Skid register of ``ev_wdma_addr``, ``item_ready_o`` is its empty flag.
   * - Burst ready of the issue stage, from the burst and the AXI readys, to
       ``ev_wdma_addr``
     - Burst FIFO of two entries, whose not-full flag is the burst ready. It sits in
       ``ev_wdma_issue``, so the pop never leaves that part.
   * - Burst and cancel flags through the issue logic to the slot counts, walk flags
       and ``data_written_o``
     - AW and item event registers in ``ev_wdma_issue``.
   * - B ID through the ID context table to the slot counts and error flags
     - Context read register in ``ev_wdma_issue``, with the B's valid and error
       registered in ``ev_wdma``. The record's B is matched against the record ID
       register instead.
   * - B valid to the ID release
     - No register. The AND with the reset-release flag is done in ``ev_wdma_issue``,
       so the B valid crosses ``ev_wdma`` as a plain wire.
   * - Busy flag of ``ev_wdma_addr`` to ``idle_o`` and to the slot retire
     - Busy register in ``ev_wdma``.
   * - Busy and burst flags of ``ev_wdma_issue`` to ``idle_o``, and to the slot retire
       and ``write_done_valid_o``
     - Two registers in ``ev_wdma``, also set by a burst offered to the issue stage.
   * - ``job_stop_i`` to ``write_done_valid_o`` and through the cancel check of the
       issue stage
     - Cancel flags of the slots. The stop no longer reaches the issue stage or
       ``write_done_valid_o`` directly.
   * - B error and ID context to ``write_fail_valid_o``, ``write_fail_index_o`` and
       the cancel flags
     - Fail event and index registers in ``ev_wdma``. The context comes from the
       context read register of ``ev_wdma_issue``.

We checked the RTL for what is left with Yosys, cutting ``ev_wdma`` and
``ev_wdma_addr`` as the layout does and following every output back to the inputs with
flops as the only stops. Only the clock and reset that ``ev_wdma`` passes on to
``ev_wdma_addr`` remained. That check was not repeated when ``ev_wdma_issue`` became a
part of its own. For it and for ``ev_wdma`` we have the synthesis timing of the parts
instead (see the implementation notes, Layout partition).

Every FIFO and skid register lets an item through in each cycle, so none of them
sets the rate. The pipeline is two cycles longer, though, and a beat with a lookup
waits one cycle more, which cost up to 2 % in the rate tests below. The tag FIFO has five
entries, one more than before, because read tags now stay one cycle longer while the
data waits in its FIFO.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case (unit test, latency 300 to 400 cycles)
     - Measured
   * - Parity write-out of 64 rows x 1,024 columns, unaligned shards, beats in any
       order (``wdma-unit-m16-rate``)
     - 0.088 row beats per cycle, 32 writes in flight, 1.9 beats per burst
   * - The same with groups of eight beats per row, ``XformRunBeats`` = 8
       (``wdma-unit-runs-rate``)
     - 0.556 row beats per cycle, 32 writes in flight, 7.9 beats per burst, 256
       lookups for 2,048 beats (0.416 with one lookup per beat, and 0.560 before
       the port-to-port registers)
   * - The same with groups of 64 beats, a whole row of 32 beats per group
       (``wdma-unit-runs64-rate``)
     - 0.805 row beats per cycle, 20 writes in flight, 21.8 beats per burst, 64
       lookups for 2,048 beats (0.806 before the issue stage's event and context
       registers, 0.824 before the port-to-port registers)

With one row beat per burst the write-out rate is set by 32 bursts per memory
latency. With groups of eight beats the bursts are longer but still bounded by the
IDs, at about 32 x 8 beats per memory latency. With whole rows as groups the IDs are
no longer the limit. The unit test's pointer port is ready 80 % of the time, which
costs one cycle per missed lookup.

At the top level with ev_top's ``XformRunBeats`` = 32, ``make tb-test-host_write_out``
gives 0.519 write-out beats per cycle while the write-out runs (0.518 before the
port-to-port registers), against 0.198 with single beats, and RECOVER (4096, 2048) with 4 KiB shards, whose rows come from the scratchpad,
takes 6,127,725 cycles in ``make tb-test-recover_perf`` on the current tree, 1.059 times its bound
(6,123,109 before the port-to-port registers, 6,136,889 before the runs of beats).

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Storage
     - Size (default)
     - Implementation
   * - W FIFO
     - 4 x 577 bits
     - ``ev_fifo``
   * - ID contexts
     - 32 x 20 bits
     - flops (item kind, slot, list index)
   * - Command slots
     - 4 entries
     - flops
   * - Scratchpad read tags
     - 5 x 223 bits
     - ``ev_fifo``
   * - Scratchpad read data
     - 2 x 512 bits
     - ``ev_fifo``
   * - Burst FIFO in front of the issue stage
     - 2 x 732 bits
     - ``ev_fifo``
   * - AW and item events, context of the last B, record ID
     - 21 + 3 + 20 + 7 bits
     - flops
   * - Completion record
     - 192 bits
     - flops
   * - Address and list index of the last lookup, for the rest of its run
     - 64 + 16 bits
     - flops
   * - Skid register in front of the first stage
     - one item, 651 bits
     - flops
   * - Skid register of ``ev_wdma_addr``
     - one placed beat, 695 bits
     - flops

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
     - AXI4 manager. Only AW, W and B are driven, the read channels are zero.
   * - ``write_valid_i``, ``write_ready_o``, ``write_i``
     - in, out, in
     - Write command (``write_cmd_t``).
   * - ``write_done_valid_o``, ``write_done_o``
     - out
     - One pulse per command not cancelled, in command order (``write_done_t``).
   * - ``write_fail_valid_o``, ``write_fail_index_o``
     - out
     - First shard-write error of the job: a one-cycle pulse from a register, two
       cycles after the error B, with the shard's list index (16 bits). Never raised
       for a status-array or completion-record write.
   * - ``beat_valid_i``, ``beat_ready_o``, ``beat_i``
     - in, out, in
     - Row beats from ev_xform (``row_beat_t``).
   * - ``spad_rd_req_valid_o``, ``spad_rd_req_ready_i``, ``spad_rd_req_o``
     - out, in, out
     - Row beat read from ev_spad (``spad_rd_req_t``).
   * - ``spad_rd_rsp_valid_i``, ``spad_rd_rsp_ready_o``, ``spad_rd_rsp_i``
     - in, out, in
     - Read data, in request order (``spad_rd_rsp_t``).
   * - ``status_valid_i``, ``status_ready_o``, ``status_i``
     - in, out, in
     - Status array stream from ev_seq (``status_beat_t``).
   * - ``cpl_req_valid_i``, ``cpl_req_ready_o``, ``cpl_req_i``
     - in, out, in
     - Completion record write from ev_csr (``cpl_write_req_t``). One at a time,
       taken into a register.
   * - ``cpl_rsp_valid_o``, ``cpl_rsp_ready_i``, ``cpl_rsp_o``
     - out, in, out
     - Completion write result after its B (``cpl_write_rsp_t``).
   * - ``ptr_req_valid_o``, ``ptr_req_ready_i``, ``ptr_req_o``
     - out, in, out
     - Pointer lookup to ev_rdma (``ptr_lookup_req_t``).
   * - ``ptr_rsp_valid_i``, ``ptr_rsp_i``
     - in
     - Lookup result, one cycle after the request handshake.
   * - ``job_ctx_i``, ``job_start_i``, ``job_stop_i``
     - in
     - Job context, start pulse, stop pulse from ev_seq (``write_stop_o``).
   * - ``job_halt_i``
     - in
     - High while ev_seq is stopping the job, up to its stop pulse
       (``write_halt_o``).
   * - ``data_written_o``
     - out
     - A shard write burst of the job has been issued.
   * - ``idle_o``
     - out
     - Nothing queued, executing or outstanding.

During reset and in the first cycle after it every ready output is low.

Assertions
----------

Each module ends with its concurrent assertions. Together they check that:

* every AW is an aligned, full-width INCR burst inside one 4 KiB page, every W beat
  belongs to a started burst, and every W beat of a lone row beat has a strobe;
* the beats of a run reach the address stage together, with one offset and no other
  item between them, a beat that reuses an address belongs to the shard of the last
  lookup, a run covers no more lines than its beats plus one, and a
  burst of a run is complete before the next burst or lone beat starts;
* AW, W, the scratchpad read request, the pointer request, the completion response
  and every internal valid/ready output hold valid and payload until the
  handshake, and the command and completion inputs are held the same way;
* an AW never takes a busy ID, every B belongs to a busy ID, a completion B comes
  only while a record is outstanding, the record ID and the ID context agree on
  every B, and at most ``max_writes`` IDs are busy;
* the W FIFO and the tag FIFO never overflow, a skid register holds an item only
  behind a full stage, and the two strobes of a row beat never share a byte;
* a pointer response and scratchpad read data arrive only when a request waits
  for them;
* no AW of a cancelled command is loaded after the cycle of the stop, no shard AW is
  loaded after the cycle of ``write_fail_valid_o``, and ``write_fail_valid_o`` never
  rises while ``idle_o`` is high;
* the count of every command slot stays in range and ``write_done`` never fires
  while ``idle_o`` is high.

Two of these restate the logic that they check and cannot fire: at most
``max_writes`` IDs busy, and no ``write_done`` while ``idle_o`` is high (a done needs
a valid slot, and ``idle_o`` needs none). The tag FIFO check is of the same kind,
because both of its pushes wait for its room.

The stop checker of the proofs (``ev_wdma_props``) is bound into every simulation
build of the unit as well. It reads only the unit's ports. From the acknowledgement
of a stop (the first idle cycle after it) until the next job or status-array
command, it allows one AW and one W beat per completion record and no other write.
For every record it checks that the record's W beat carries the 16 record bytes at
the record's offset in the line with exactly their strobes, that the answer comes
after that beat and the record's B, and that no second record is taken before the
answer. The unit test ``stop`` ends with four stops taken while data writes are still
queued, with no status-array command after them and with completion records running.
The test fails unless the checker's watch is seen to start and at least one record is
answered after the acknowledgement.

The formal harness adds a checker of the shard-write error (``ev_wdma_fail_props``),
again at the ports only. It tells shard, status-array and record writes apart by
address, as the harness places them in three separate ranges, and checks that no new
shard AW is presented more than two cycles after the first shard-write error B of a
job, and that ``write_fail_valid_o`` is high exactly two cycles after that B and at no
other time. It runs as the task ``fail`` (abc bmc3, 20 cycles), apart from the stop
checks. The bound is short for this check: the first error B can come at step 15, and
the cover task sees the fail event at step 17. It still catches the cancel logic
without the error (the stop alone cancelling), which fails at step 18. A deeper run was
not practical, because each further step takes several times as long as the one
before (step 20 alone took about 200 s of process time).

The unit test ``write_fail`` takes eight jobs. Four write every parity shard of
(2048, 1024) as single-beat bursts ((128, 64) in the m = 8 builds and (256, 128) in
the layout builds), with an error on every parity shard or on one of them. The other four write three
tiles of 4 KiB shards with an error on one shard in the middle, and send a fourth tile
after the fail event, which must be cancelled at once. The testbench watches the port: no shard
AW may be presented more than 16 cycles after the first error B (the limit of the host
interface), the event must name the shard of that B, every started burst must send as
many beats as its AW gives, and every B must be in before ``idle_o``. In the m16 build
the last shard AW came at most two cycles after the error B.

The unit test ``halt`` fills the four command slots with data commands whose B
responses are held back, offers a fifth and raises ``job_halt_i`` 1 to 300 cycles
later, as ev_seq does in a stop. The halt stays high until the fifth command is taken
and the stop pulse follows. Rounds take rows from ev_xform, from the scratchpad and
zero rows in turn. The test checks that the fifth command was still waiting when the
halt rose, that no data AW is presented later than the cycle after the halt rises, that
every started burst sends as many beats as its AW gives, and that every B is in before
``idle_o``.
