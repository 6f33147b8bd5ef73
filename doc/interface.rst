Host interface
==============

Eaves-RS takes its work from eight descriptor rings in host memory and reports every
job in one completion ring. Software writes 64-byte descriptors into a ring, then
rings the doorbell by writing the ring's tail index. The engine fetches the next
descriptor of each enabled ring ahead of time, picks one ring at a time by weighted
round-robin, runs the job, writes the shards and an optional status array through its
AXI4 manager, and finally writes a 16-byte completion record and moves the completion
producer index. Interrupts are coalesced per queue. One job runs at a time, so
completions leave in execution order and each queue's completions come back in
submission order.

The algorithms behind the jobs are in the chapters on the code and on REPAIR.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Function
   * - ``clk_i``
     - in
     - Single clock for the engine and both AXI ports, 360 MHz.
   * - ``rst_ni``
     - in
     - Active-low asynchronous reset, synchronized on deassertion inside the block.
   * - ``test_en_i``
     - in
     - Clock-gate test enable. When high every gated clock runs.
   * - ``s_axil_req_i``, ``s_axil_rsp_o``
     - in, out
     - AXI4-Lite subordinate, 32-bit address, 32-bit data, 4 KiB of register space.
       Types ``ev_pkg::axil_req_t`` and ``ev_pkg::axil_rsp_t``, passed as type
       parameters.
   * - ``m_axi_req_o``, ``m_axi_rsp_i``
     - out, in
     - AXI4 manager, 64-bit address, 512-bit data, 6-bit ID. Types
       ``ev_pkg::axi_req_t`` and ``ev_pkg::axi_rsp_t``, passed as type parameters.
   * - ``irq_o[7:0]``
     - out
     - One level interrupt per queue, high while the queue has an enabled cause.
   * - ``qreqn_i``
     - in
     - Q-channel quiesce request, active low. May be asynchronous to ``clk_i``.
   * - ``qacceptn_o``
     - out
     - Q-channel accept, active low.
   * - ``qdeny_o``
     - out
     - Q-channel deny.
   * - ``qactive_o``
     - out
     - Q-channel activity hint.

Inputs are sampled on the rising edge of ``clk_i``. The exceptions are ``rst_ni`` and
``qreqn_i``, which pass two-flop synchronizers.

Memory transactions
-------------------

Every transfer on the AXI4 manager is an INCR burst with a full-width beat
(``size`` = 64 bytes). No burst crosses a 4 KiB boundary, so the longest burst is 64
beats. At most 64 reads and 32 writes are outstanding. The fixed attributes are
``lock`` = 0, ``cache`` = ``0010`` (normal, non-cacheable, non-bufferable, so that a
B response means the write has reached its destination), ``prot`` = ``010``,
``qos`` = 0 and ``region`` = 0. Read data may return out of order between IDs, as
AXI4 allows.

Reads are made of whole aligned 64-byte beats, so the engine may read bytes around
a shard that lie in the same aligned 64-byte block. Writes use WSTRB, and no byte
outside a shard that the job writes, its status array or the completion record is
ever changed. Padding positions (``n`` to ``N - 1``) are never read or written.

A read response of SLVERR or DECERR on any beat counts as a read error, and a B
response of SLVERR or DECERR as a write error. EXOKAY is treated as OKAY.

Register access
---------------

The AXI4-Lite port decodes address bits 11:2 and ignores the others, so the
register file repeats every 4 KiB. It handles one write and one read at a time.
AW and W can arrive in either order or together. A read and a write can be in
progress at once, and their order against each other is free unless software waits
for one response before issuing the other.

* A write takes effect no later than the cycle in which its BVALID is asserted.
* A read returns the register's value at some cycle between its address handshake
  and its RVALID. A write whose B response was given before the read address was
  accepted is always seen.
* A write with WSTRB other than ``1111`` changes nothing and gets SLVERR.
* An access to an offset that is not in the map gets SLVERR. Reads return zero.
* ``prot`` is ignored.

The access types in the map are:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Meaning
   * - RO
     - Read only. Writes are ignored (OKAY).
   * - RW
     - Read and write. Some RW fields ignore writes in stated conditions, and the
       write still gets OKAY.
   * - W1C
     - Read, and write 1 to clear. A clear and a hardware set of the same bit in
       the same cycle leave the bit set.
   * - WO
     - Write only, reads as zero.

Register map
------------

Registers are 32 bits wide. Fields not listed read as zero and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 16 20 10 54

   * - Offset
     - Name
     - Type
     - Function
   * - 0x000
     - ``ID``
     - RO
     - Block identifier, ``0x45565253``.
   * - 0x004
     - ``BUILD``
     - RO
     - Build configuration.
   * - 0x008
     - ``CTRL``
     - RW
     - Global scheduler enable.
   * - 0x00C
     - ``STATUS``
     - RO, W1C
     - Busy and global halt.
   * - 0x010
     - ``ERROR``
     - RO
     - Cause of the global halt.
   * - 0x014
     - ``IRQ_LINES``
     - RO
     - Current value of ``irq_o``.
   * - 0x018
     - ``JOBS``
     - RO
     - Job types that this build runs.
   * - 0x020
     - ``CQ_BASE_LO``
     - RW
     - Completion ring base, bits 31:6.
   * - 0x024
     - ``CQ_BASE_HI``
     - RW
     - Completion ring base, bits 63:32.
   * - 0x028
     - ``CQ_SIZE``
     - RW
     - Completion ring size.
   * - 0x02C
     - ``CQ_PROD``
     - RO
     - Completion producer index and phase.
   * - 0x030
     - ``CQ_CONS``
     - RW
     - Completion consumer index.
   * - 0x100 + 0x40 q
     - ``Q_BASE_LO``
     - RW
     - Descriptor ring base of queue q, bits 31:6.
   * - 0x104 + 0x40 q
     - ``Q_BASE_HI``
     - RW
     - Descriptor ring base, bits 63:32.
   * - 0x108 + 0x40 q
     - ``Q_SIZE``
     - RW
     - Descriptor ring size.
   * - 0x10C + 0x40 q
     - ``Q_TAIL``
     - RW
     - Tail index (the doorbell).
   * - 0x110 + 0x40 q
     - ``Q_HEAD``
     - RO
     - Head index.
   * - 0x114 + 0x40 q
     - ``Q_CTRL``
     - RW, WO
     - Enable, abort and weight.
   * - 0x118 + 0x40 q
     - ``Q_STATUS``
     - RO
     - Queue state.
   * - 0x11C + 0x40 q
     - ``Q_COAL``
     - RW
     - Interrupt coalescing count and timeout.
   * - 0x120 + 0x40 q
     - ``Q_IRQ_STATUS``
     - W1C, RO
     - Interrupt causes.
   * - 0x124 + 0x40 q
     - ``Q_IRQ_ENABLE``
     - RW
     - Interrupt cause enables.
   * - 0x128 + 0x40 q
     - ``Q_PENDING``
     - RO
     - Completions counted toward the next coalesced interrupt.

The queue blocks cover 0x100 to 0x2FF, one 64-byte block per queue. Offsets 0x12C
to 0x13F of each block, and everything outside the rows above, are unmapped.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 10 48

   * - Register
     - Bits
     - Field
     - Reset
     - Function
   * - ``BUILD``
     - 7:0
     - ``SYM_BITS``
     - m
     - Symbol width m (16 or 8).
   * - ``BUILD``
     - 15:8
     - ``LANES``
     - build
     - Butterfly lanes.
   * - ``BUILD``
     - 19:16
     - ``MAX_LG_N``
     - build
     - Largest lg N that the build accepts (12 by default).
   * - ``BUILD``
     - 23:20
     - ``QUEUES``
     - 8
     - Number of descriptor rings.
   * - ``BUILD``
     - 31:24
     - ``VERSION``
     - 1
     - Interface version.
   * - ``JOBS``
     - 5:1
     - ``OPCODES``
     - build
     - Bit i is set when the build runs opcode i (ENCODE is bit 1, REPAIR bit 5).
       The full build reads 0x3E.
   * - ``CTRL``
     - 0
     - ``ENABLE``
     - 0
     - Scheduler enable. While 0 no descriptor is fetched and no job is
       dispatched. A job already dispatched runs to its end.
   * - ``STATUS``
     - 0
     - ``BUSY``
     - 0
     - RO. A job has been dispatched and its completion is not yet finished, or a
       descriptor fetch is outstanding.
   * - ``STATUS``
     - 1
     - ``HALTED``
     - 0
     - W1C. Global halt after a status-array or completion-record write error.
       While set nothing is fetched or dispatched. Clearing it clears ``ERROR``
       and lets the scheduler run again.
   * - ``ERROR``
     - 3:0
     - ``CAUSE``
     - 0
     - 0 none, 1 status-array write error, 2 completion-record write error.
       Captured when ``HALTED`` is set and kept until it is cleared.
   * - ``ERROR``
     - 6:4
     - ``QUEUE``
     - 0
     - Queue of the job whose write failed.
   * - ``ERROR``
     - 31:16
     - ``RING_INDEX``
     - 0
     - Ring index of that job's descriptor.
   * - ``IRQ_LINES``
     - 7:0
     - ``LINES``
     - 0
     - Copy of ``irq_o``.
   * - ``CQ_BASE_LO``
     - 31:6
     - ``ADDR``
     - 0
     - Bits 31:6 of the completion ring base. The base is 64-byte aligned.
   * - ``CQ_BASE_HI``
     - 31:0
     - ``ADDR``
     - 0
     - Bits 63:32 of the base.
   * - ``CQ_SIZE``
     - 3:0
     - ``LG_ENTRIES``
     - 1
     - The ring has 2^LG_ENTRIES records, 1 to 15. A write of 0 stores 1.
   * - ``CQ_PROD``
     - 15:0
     - ``INDEX``
     - 0
     - Slot that the next record will be written to.
   * - ``CQ_PROD``
     - 16
     - ``PHASE``
     - 1
     - Phase bit that the next record will carry.
   * - ``CQ_CONS``
     - 15:0
     - ``INDEX``
     - 0
     - Next slot that software will read. Bits at and above ``LG_ENTRIES`` are
       ignored on write and read as zero.

``CQ_BASE_LO``, ``CQ_BASE_HI`` and ``CQ_SIZE`` ignore writes unless
``CTRL.ENABLE`` is 0 and ``STATUS.BUSY`` is 0. An accepted write of ``CQ_SIZE``
also sets ``CQ_PROD.INDEX`` and ``CQ_CONS`` to 0 and ``CQ_PROD.PHASE`` to 1.

Queue registers
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 10 48

   * - Register
     - Bits
     - Field
     - Reset
     - Function
   * - ``Q_BASE_LO``
     - 31:6
     - ``ADDR``
     - 0
     - Bits 31:6 of the descriptor ring base. The base is 64-byte aligned.
   * - ``Q_BASE_HI``
     - 31:0
     - ``ADDR``
     - 0
     - Bits 63:32 of the base.
   * - ``Q_SIZE``
     - 3:0
     - ``LG_ENTRIES``
     - 1
     - The ring has 2^LG_ENTRIES slots, 1 to 15. A write of 0 stores 1.
   * - ``Q_TAIL``
     - 15:0
     - ``INDEX``
     - 0
     - Slot after the last descriptor that software has made ready. Bits at and
       above ``LG_ENTRIES`` are ignored on write and read as zero. Software only
       moves it forward (see Descriptor rings).
   * - ``Q_HEAD``
     - 15:0
     - ``INDEX``
     - 0
     - Slot of the next descriptor that has not been started.
   * - ``Q_CTRL``
     - 0
     - ``ENABLE``
     - 0
     - RW. Queue enable. Writes of 1 are ignored while ``Q_STATUS.ABORTING`` is
       set. Hardware clears it on an abort and on a descriptor fetch error.
   * - ``Q_CTRL``
     - 1
     - ``ABORT``
     - 0
     - WO. Writing 1 starts an abort of the queue. It takes precedence over
       ``ENABLE`` in the same write.
   * - ``Q_CTRL``
     - 11:8
     - ``WEIGHT``
     - 0
     - The queue gets WEIGHT + 1 dispatches in a row when it has work.
   * - ``Q_STATUS``
     - 0
     - ``ENABLED``
     - 0
     - Copy of ``Q_CTRL.ENABLE``.
   * - ``Q_STATUS``
     - 1
     - ``ABORTING``
     - 0
     - An abort is in progress.
   * - ``Q_STATUS``
     - 2
     - ``HALTED``
     - 0
     - The queue stopped on a descriptor fetch error. Cleared when ``ENABLE`` is
       written with 1 and accepted.
   * - ``Q_STATUS``
     - 3
     - ``FETCHING``
     - 0
     - A descriptor fetch of this queue is outstanding.
   * - ``Q_STATUS``
     - 4
     - ``PREFETCHED``
     - 0
     - The queue's descriptor buffer entry holds the descriptor at ``Q_HEAD``
       (or its fetch error).
   * - ``Q_STATUS``
     - 5
     - ``RUNNING``
     - 0
     - A job of this queue has been dispatched and its completion is not yet
       finished.
   * - ``Q_COAL``
     - 7:0
     - ``COUNT``
     - 0
     - Completions per coalesced interrupt. 0 and 1 both mean every completion.
   * - ``Q_COAL``
     - 31:16
     - ``TIMEOUT``
     - 0
     - Coalescing timeout in units of 16 cycles. 0 turns the timer off.
   * - ``Q_IRQ_STATUS``
     - 0
     - ``COMPLETION``
     - 0
     - W1C. Coalesced completion interrupt.
   * - ``Q_IRQ_STATUS``
     - 1
     - ``HALTED``
     - 0
     - W1C. The queue halted on a descriptor fetch error.
   * - ``Q_IRQ_STATUS``
     - 2
     - ``ABORT_DONE``
     - 0
     - W1C. An abort of the queue has been acknowledged.
   * - ``Q_IRQ_STATUS``
     - 3
     - ``GLOBAL_ERROR``
     - 0
     - RO. Copy of ``STATUS.HALTED``.
   * - ``Q_IRQ_ENABLE``
     - 3:0
     - ``ENABLE``
     - 0
     - One enable per cause, in the bit positions of ``Q_IRQ_STATUS``.
   * - ``Q_PENDING``
     - 7:0
     - ``COUNT``
     - 0
     - Completions of the queue since its last coalesced interrupt.

``Q_BASE_LO``, ``Q_BASE_HI`` and ``Q_SIZE`` ignore writes while
``Q_STATUS.ENABLED`` or ``Q_STATUS.ABORTING`` is set. An accepted write of
``Q_SIZE`` also sets ``Q_HEAD`` and ``Q_TAIL`` to 0. ``Q_TAIL`` can be written at
any time.

Descriptor rings
----------------

A descriptor ring is an array of 2^LG_ENTRIES slots of 64 bytes starting at its
base. Slot i is at base + 64 i. Software owns the slots from ``Q_TAIL`` up to, but
not including, ``Q_HEAD`` (modulo the ring size). The ring is empty when head equals
tail and holds (tail - head) mod 2^LG_ENTRIES descriptors, so at most
2^LG_ENTRIES - 1. To submit, software writes the descriptor into slot ``Q_TAIL``,
then writes ``Q_TAIL`` with the next index. Several descriptors can be submitted with
one doorbell. Hardware never checks the value written to the tail. A tail that skips
past the head makes the ring look like it holds the descriptors from head to the new
tail, old or not.

While the queue is enabled, ``CTRL.ENABLE`` is 1, ``STATUS.HALTED`` is 0 and the
ring is not empty, the engine reads the descriptor at ``Q_HEAD`` into the queue's
one-entry descriptor buffer. That read is one 64-byte beat at base + 64 head.
``Q_HEAD`` moves on by one when the descriptor is dispatched, not when it is
fetched, so the descriptor buffer always holds the descriptor at the head. Once the
head has moved past a slot, software may reuse the slot, since the engine keeps its
own copy of the descriptor. A fetch that is in flight when the queue is disabled or
aborted is waited for and its data is discarded. The next fetch after re-enabling
reads the slot at the head again, so software may rewrite the slots from the head
onward while the queue is disabled and not aborting.

Clearing ``Q_CTRL.ENABLE`` pauses the queue. Its buffered descriptor is dropped, a
job of the queue that is already running finishes normally, and the descriptors from
the head onward stay in the ring.

Submitted descriptors cannot be taken back by moving ``Q_TAIL`` backward, because the
engine may already hold the descriptor at ``Q_HEAD`` in its buffer and may dispatch it
at any time. Such a write still has a defined outcome, which depends on the head in the
cycle that the write lands. A tail written back to equal the head makes the ring empty,
and nothing more is dispatched, but the buffered descriptor is kept. Once the tail moves
past the head again, that descriptor runs as it was fetched, even if software has since
rewritten the slot, and the slot is not read again. For example, with head 1, tail 2 and
slot 1 buffered, a write of 1 to ``Q_TAIL`` stops the queue at head 1. If software then
writes a new descriptor into slot 1 and writes 2 to ``Q_TAIL``, the old descriptor of
slot 1 runs.

A write that lands in the cycle that the head descriptor is dispatched does not stop
that dispatch. If it writes the value of that head, the tail is set to the next slot
instead, so the descriptor runs, the ring ends empty with nothing buffered, and the head
never passes the tail. For example, with head 1 and tail 3, a write of 1 to ``Q_TAIL``
that meets the dispatch of slot 1 leaves ``Q_HEAD`` and ``Q_TAIL`` at 2. Slot 1 runs and
slot 2 does not. Any other value written in that cycle is the new tail, counted from the
new head, so a write of 2 there gives the same result and a write of 3 leaves slot 2 to
run.

Any other backward value is a new tail like any other, and the ring then holds
(tail - head) mod 2^LG_ENTRIES descriptors. That includes the old head written one cycle
or more after its dispatch. The head has already moved on, so the tail is then one
behind it, the ring looks full and its old slots run. The engine cannot tell such a
write from one that fills the ring, and software cannot know in which cycle its write
lands. The way to withdraw submitted descriptors is therefore to clear
``Q_CTRL.ENABLE``, which drops the buffered descriptor, read ``Q_HEAD``, then rewrite
the slots and the tail before enabling the queue again.

Scheduling
----------

A queue is a candidate when it is enabled, its ring is not empty and its descriptor
buffer entry is full, with either a descriptor or a fetch error. The scheduler
dispatches when all of these hold:

* ``CTRL.ENABLE`` is 1 and ``STATUS.HALTED`` is 0;
* the previous job has ended and its record has been formed, and no FETCH_ERROR
  record or record that raises the global halt is being written;
* the completion ring has a free slot for the job, that is (``CQ_PROD`` + 1) mod size
  is not ``CQ_CONS``, and also (``CQ_PROD`` + 2) mod size is not ``CQ_CONS`` while a
  record is being written;
* no quiesce request is being handled;
* at least one queue is a candidate.

Among the candidates it picks by weighted round-robin. The scheduler keeps the
queue that it last picked, g, and the credit c left to that queue. Both reset to
g = 7 and c = 0. At each dispatch:

1. If queue g is a candidate and c > 0, queue g is picked and c becomes c - 1.
2. Otherwise the first candidate in the order g + 1, g + 2, ... g + 8 (modulo 8)
   is picked, so g itself comes last. It becomes the new g, and c becomes its
   ``WEIGHT``.

For example, with queues 0 and 3 both always ready, queue 0 at ``WEIGHT`` 2 and
queue 3 at ``WEIGHT`` 0, the dispatch order is 0, 0, 0, 3, 0, 0, 0, 3 and so on.
A queue that has no candidate at its turn loses the rest of its credit. With every
``WEIGHT`` at 0 the scheduler is a plain round-robin in queue order. The weight is
read at the dispatch that makes the queue g, so a changed weight takes effect at the
queue's next turn.

A dispatched descriptor takes the next completion slot and is started. A buffer
entry that holds a fetch error is dispatched the same way. It produces a FETCH_ERROR
completion without any data traffic, after which the queue halts.

Descriptor
----------

A descriptor is 64 bytes, little-endian. Fields that a job does not use are ignored,
except the reserved ones, which must be zero.

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - Offset
     - Type
     - Field
   * - 0x00
     - u8
     - Opcode: 1 ENCODE, 2 DELTA, 3 VERIFY, 4 RECOVER, 5 REPAIR. Any other value is
       invalid.
   * - 0x01
     - u8
     - lg_t, with T = n - k = 2^lg_t, 0 to 11.
   * - 0x02
     - u8
     - Flags. Bit 0 is STATUS_EN (write the status array). Bits 7:1 are reserved.
   * - 0x03
     - u8
     - Solve limit (REPAIR).
   * - 0x04
     - u16
     - n, the number of shards, 2 to 4,096 and no more than 2^MAX_LG_N.
   * - 0x06
     - u16
     - Delta index j (DELTA), the list index of the changed data shard, 0 to k - 1.
   * - 0x08
     - u32
     - Tag, returned in the completion.
   * - 0x0C
     - u32
     - Shard length in bytes, even, 2 to 1 MiB.
   * - 0x10
     - u64
     - Address of the shard-pointer list, 8-byte aligned.
   * - 0x18
     - u64
     - Address of the status array (n bytes, any alignment), used when STATUS_EN.
   * - 0x20
     - u64
     - Address of the new data (DELTA), 2-byte aligned.
   * - 0x28 to 0x3F
     - 
     - Reserved, zero.

Validation
~~~~~~~~~~

N is the smallest power of two not below n, and m is ``BUILD.SYM_BITS``. A
descriptor is completed as INVALID, with no status-array write and no other traffic
on the AXI4 manager, when any of these holds:

* the opcode is not 1 to 5, or its bit in ``JOBS`` is clear;
* a flags bit 7:1 is set, or a byte from 0x28 to 0x3F is not zero;
* n is below 2 or above 4,096;
* lg_t is above 11, or 2 x 2^lg_t is greater than n (k must be at least T);
* lg N is greater than m - 1 or than ``BUILD.MAX_LG_N``;
* the shard length is zero, odd or greater than 2^20;
* the pointer-list address is not a multiple of 8;
* DELTA with a delta index of k or more, or with an odd new-data address;
* REPAIR with T greater than the build's solver limit (``kes_max_t`` of the
  configuration, 256 in both shipped builds).

RECOVER and REPAIR also count the erased shards once the pointer list has been read.
With more than T erased the job completes as INVALID, and only the pointer list has
been read. Every field of an INVALID record other than tag, ring index, queue, status
and phase is zero, with the error index 0xFFFF.

Shard-pointer list
------------------

The list holds n little-endian 64-bit entries. Data shards come first and parity
shards after them:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - List index
     - Code position
     - Shard
   * - 0 to k - 1
     - T to n - 1
     - data
   * - k to n - 1
     - 0 to T - 1
     - parity

Bit 0 of an entry marks the shard as erased. The shard's address is the entry with
bit 0 cleared, so it is 2-byte aligned and need not be 64-byte aligned. Every shard of
a job has the descriptor's shard length. RECOVER and REPAIR honour the erased mark.
ENCODE, DELTA and VERIFY ignore it.

Two entries may hold the same address, or shards may overlap, when the job only
reads them. The result is then the same as if the data had been copied to separate
buffers. When a shard that the job writes overlaps another shard of the job, the
status array, the pointer list, a descriptor ring or the completion ring, the values
written are undefined. The job still completes and nothing outside those buffers is
written. The DELTA new-data buffer counts as an input.

Jobs
----

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Job
     - Reads
     - Writes
   * - ENCODE
     - all data shards
     - all parity shards
   * - DELTA
     - data shard j (old data), the new data, all parity shards
     - all parity shards, updated for the change of shard j
   * - VERIFY
     - all shards
     - nothing but the status array and the record
   * - RECOVER
     - every shard not marked erased
     - every shard marked erased
   * - REPAIR
     - every shard not marked erased, again after a shard is located
     - every shard marked erased, and every shard that it locates

A job reads nothing else apart from its pointer list and the bytes that share an
aligned 64-byte block with what it reads.

DELTA does not write shard j. Software writes the new data into shard j itself, after
the DELTA completes. A data shard is written only when RECOVER or REPAIR rebuilds it,
and VERIFY writes no shard at all.

VERIFY completes OK when every column is a codeword and MISMATCH otherwise. On a
MISMATCH it reports the shards that it locates as suspects, and sets UNLOCATED when a
failing column could not be explained. The columns are taken in order. A column that
is not a codeword is first tested with the suspects found so far as erasures, and is
solved for new suspects only when they do not explain it. With at most
min(T, ``kes_max_t``) / 2 bad shards the suspects are exactly the bad shards. Beyond
that they are those of the reference model. There are never more than T suspects, because a larger set cannot
be used as erasures: a solve whose roots would take the suspects past T adds none of
them, and its column counts as unlocated.

RECOVER rebuilds up to T erased shards exactly. REPAIR corrects e errors and f
erasures whenever 2e + f <= T. Beyond that bound it either corrects the stripe or
completes as FAILED, and it never writes a tile that failed its check. The solve
limit in the descriptor is raised to floor((T - f)/2) when it is lower.

With n - k = 1 no solve can locate a shard, because 2e + f <= 1 leaves e = 0. A
failing column then costs one solve, which fails. VERIFY completes MISMATCH with no
suspects and UNLOCATED set, and its solves count the failing columns (up to 255). REPAIR with no
shard marked erased completes FAILED at its first failing column, with one solve, or
with none when the descriptor's limit is 0. With the one erased shard marked, REPAIR
rebuilds it and has no check left, so it completes OK.

RECOVER checks every column it rebuilds in the same way. A column whose kept shards
are not consistent with any codeword (a shard is corrupt but not marked) fails the
check, and RECOVER then completes as FAILED without writing that tile or any later
one. Tiles written before it hold rebuilt columns that passed. When the write-out of
the tile before it is still running, it runs to its end before the job completes.

The shards of a stripe are processed in tiles of columns, in column order. A RECOVER,
REPAIR or VERIFY tile is min(``half_symbols`` / N, 32,768) columns wide, where
``half_symbols`` is the size of a scratchpad half in the configuration (32 columns at
N = 4,096 in the default build), and the last tile holds the columns left. Each tile
is written as soon as it has passed, so a job that stops part way has written the
tiles before the one it stopped in. ``DATA_WRITTEN`` in the record says whether
any shard write was issued.

In this build ``JOBS`` reads 0x3E: ENCODE, DELTA, VERIFY, RECOVER and REPAIR.

Completion ring
---------------

The completion ring is an array of 2^LG_ENTRIES records of 16 bytes starting at
``CQ_BASE``. Slot i is at base + 16 i. The engine writes each record into slot
``CQ_PROD.INDEX``, then increments ``CQ_PROD``. Software reads records from
``CQ_CONS`` onward and writes ``CQ_CONS`` with the slot after the last record that it
has consumed. The ring is full when ``CQ_PROD`` + 1 equals ``CQ_CONS`` modulo the
size, so it holds at most 2^LG_ENTRIES - 1 unread records.

Software can poll either the register or memory. Every record carries a phase bit,
which is 1 on the first pass round the ring after reset or a ``CQ_SIZE`` write, 0 on
the second, and so on. If software zeroes the ring before use, a slot holds a new
record exactly when its phase bit equals the phase that software expects next.

A job is dispatched only when a slot is free, and that slot is reserved for it until
its record is written. When the ring is full nothing is dispatched, descriptors stay
in their buffer entries, and no error is raised. Dispatch resumes once ``CQ_CONS`` is
written.

Completion record
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - Offset
     - Type
     - Field
   * - 0x00
     - u32
     - Tag from the descriptor (0 for FETCH_ERROR).
   * - 0x04
     - u16
     - Ring index (slot) of the descriptor.
   * - 0x06
     - u8
     - Queue, 0 to 7.
   * - 0x07
     - u8
     - Status, from the table below.
   * - 0x08
     - u16
     - Bad-shard count: erased plus located shards (RECOVER and REPAIR). For VERIFY,
       the number of suspects. Zero for ENCODE and DELTA.
   * - 0x0A
     - u16
     - List index of the shard of the first read or write error, 0xFFFE for an
       error on the pointer list, 0xFFFD for an error on the DELTA new data, 0xFFFF
       if none.
   * - 0x0C
     - u8
     - Key-equation solves used (REPAIR, VERIFY). A VERIFY count stops at 255.
   * - 0x0D
     - u8
     - Flags: bit 0 DATA_WRITTEN, bit 1 UNLOCATED, bit 7 PHASE. Bits 6:2 are zero.
   * - 0x0E
     - u16
     - Zero.

A FETCH_ERROR record carries the tag 0, a bad-shard count of 0, the error index
0xFFFF, no solves and no DATA_WRITTEN, like an INVALID record apart from its status.

DATA_WRITTEN is set when at least one shard write burst was issued. A stopped DELTA
with DATA_WRITTEN set has left the parity partly updated. It must not be submitted
again, and the stripe must be rebuilt with ENCODE. A stopped job without
DATA_WRITTEN has changed nothing in the shards.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Status
     - Meaning
   * - 0
     - OK
     - The job finished. For VERIFY, every column is a codeword.
   * - 1
     - INVALID
     - The descriptor failed validation.
   * - 2
     - READ_ERROR
     - A read of the pointer list, a shard or the new data got an error response.
   * - 3
     - WRITE_ERROR
     - A shard write got an error response.
   * - 4
     - ABORTED
     - The job was stopped by an abort of its queue.
   * - 5
     - FAILED
     - REPAIR found the stripe beyond its bound.
   * - 6
     - FETCH_ERROR
     - The descriptor read got an error response.
   * - 7
     - MISMATCH
     - VERIFY found a column that is not a codeword.

Status array
~~~~~~~~~~~~

When STATUS_EN is set, the job writes n bytes at the status-array address, one per
shard in list order. It does so for OK, MISMATCH, FAILED and WRITE_ERROR, and for
READ_ERROR unless the error was on the pointer list. INVALID, FETCH_ERROR, ABORTED
and a pointer-list READ_ERROR never write it.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Status
     - Meaning
   * - 0
     - OK
     - Nothing to report.
   * - 1
     - ERASED
     - Marked erased, rebuilt and written.
   * - 2
     - LOCATED
     - Found bad by REPAIR and corrected, or a VERIFY suspect.
   * - 3
     - READ_ERROR
     - A read of this shard got an error response.
   * - 4
     - WRITE_ERROR
     - A write of this shard got an error response.
   * - 5
     - UNRECOVERED
     - Marked erased or located in a stripe that failed or stopped.

The shard of the first error always carries its error code. Other shards whose
transfers also failed before the job stopped may carry one too. READ_ERROR and
WRITE_ERROR take precedence over UNRECOVERED.

For RECOVER and REPAIR every shard in the bad set (marked erased, or located by
REPAIR) has a code other than OK. When the job completes OK, a marked shard is ERASED
and a located one LOCATED. After FAILED, READ_ERROR or WRITE_ERROR they are
UNRECOVERED, even though tiles before the stop were written, because the shard is not
whole. VERIFY writes LOCATED for every suspect and OK for the other shards, also
after an error, because it changes no shard. ENCODE and DELTA report only the shard
of their first error. For example, a RECOVER of (16, 12) with shards 2 and 13 marked erased and a read error on shard 5
writes the array 0, 0, 5, 0, 0, 3, 0, 0, 0, 0, 0, 0, 0, 5, 0, 0.

Ordering
--------

Within a job, every data write has its B response before the status array is
written, the status array has its B response before the record is written, and the
record has its B response before ``CQ_PROD`` moves and the interrupt logic counts the
completion. ``CQ_PROD`` moves one cycle after the record's B handshake, and
``Q_PENDING`` counts the completion one cycle later. A job ends only when every read
that it issued has returned its last beat and every write its B response.

The write of a record overlaps the next job. Once a job has ended and its record has
been formed, the next job can be dispatched, so its descriptor goes to the datapath
and its reads and writes start while the record is still on its way to memory. A
small job therefore does not wait a memory latency for the previous record.
Nothing else overlaps:

* The shard, pointer-list and status-array transfers of two jobs never overlap,
  because a job is dispatched only after the previous one has ended.
* Records are written one at a time. A record is offered only after the previous
  record has its B response, so records reach memory, and ``CQ_PROD`` moves, in
  dispatch order.
* A job dispatched beside a record needs a second free completion slot, the one after
  the slot that the record is written to.
* A FETCH_ERROR record and the record of a job that had a status-array write error
  are never overlapped. The next dispatch waits for their B response, so that the
  queue halt or the global halt that they cause comes first. A buffer entry that holds
  a fetch error is likewise dispatched only when no record is being written.

Descriptor fetches run at any time and can overlap a job and a record.

So, once software sees a record (by the phase bit or by ``CQ_PROD``), the job's
shard and status-array writes are visible to it. Records appear in dispatch order,
and the records of one queue appear in ring order. A queue counts as running
(``Q_STATUS.RUNNING``, and for the abort acknowledgement) from the dispatch of its job
until that job's record has its B response, so after ABORT_DONE no transfer of the
queue's jobs is left, record included.

A completion-record write error cannot be foreseen, so a job may already run beside
the record that fails. That job runs to its end and its record is written into the
slot that the failed record left free, after which nothing more is dispatched until
``STATUS.HALTED`` is cleared.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Error
     - Outcome
   * - Invalid descriptor
     - INVALID completion, no status array, no other traffic.
   * - Read error on a shard, the pointer list or the new data
     - The job stops issuing reads and new write bursts. No read and no new write
       burst of the job starts more than 16 cycles after the error response. Bursts
       already started finish, and every outstanding read and write response is
       collected. READ_ERROR completion with the error index, and the status array
       as above.
   * - Write error on a shard
     - As for a read error, with WRITE_ERROR.
   * - REPAIR beyond its bound
     - FAILED completion. No tile that failed its check is written. Every earlier tile
       is written in full and is a codeword, and DATA_WRITTEN says whether there were
       any.
   * - Descriptor fetch error
     - The entry keeps the error and is dispatched in queue order like a job. It
       takes its own completion slot and completes as FETCH_ERROR with the tag 0.
       The head moves past the slot, then the queue halts (``Q_CTRL.ENABLE``
       cleared, ``Q_STATUS.HALTED`` and ``Q_IRQ_STATUS.HALTED`` set).
   * - Status-array write error
     - The record is still written, with the job's own status. Then
       ``STATUS.HALTED`` is set with cause 1 and nothing more is dispatched.
   * - Completion-record write error
     - ``CQ_PROD`` does not move and the slot is released. ``STATUS.HALTED`` is set
       with cause 2 and nothing more is dispatched. A job already dispatched beside
       the failing record (see Ordering) runs to its end, and its record is written
       into the slot that the failed record left free.

An error that follows the first one in the same job does not change the status or
the error index. A failed check is not such a first error: an abort or an error
response in the drain of a FAILED job takes over its outcome (see Outcomes of the data
jobs).

Outcomes of the data jobs
~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives what a host sees for the cases where a job stops part way. "Earlier
tiles" are the tiles of columns that were written before the stop.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - RECOVER or REPAIR with more than T shards marked erased
     - INVALID after the pointer list has been read, nothing else read or written.
       Bad-shard count 0, no status array.
   * - SLVERR or DECERR on a shard read, RECOVER or REPAIR
     - READ_ERROR with the shard's list index. No read and no new write burst starts
       more than 16 cycles after the error response, so a tile whose write-out had
       begun can be left written in part. Earlier tiles stay written and
       DATA_WRITTEN says so. The bad-shard count is
       the size of B. Status array: READ_ERROR for the shard, UNRECOVERED for every shard in B.
   * - SLVERR or DECERR on the pointer list, RECOVER or REPAIR
     - READ_ERROR with 0xFFFE, no status array. The bad-shard count is free, from 0 to
       the number of entries marked erased, and no solve is counted.
   * - SLVERR or DECERR on a read, DELTA
     - READ_ERROR with the list index of the parity shard or shard j, or 0xFFFD for
       the new data. Status array: the shard's code, all OK for the new data.
   * - SLVERR or DECERR on a rebuilt-shard write
     - WRITE_ERROR with the shard's list index, DATA_WRITTEN set. Bursts already
       started finish. Status array: WRITE_ERROR for the shard, UNRECOVERED for the
       rest of B.
   * - Abort while a tile is computed
     - The passes running finish, no read and no new write burst starts more than
       16 cycles after the B response of the ABORT write, and the job completes
       ABORTED with the bad-shard count and solves as they stood, without
       a status array. Earlier tiles stay written. A REPAIR or VERIFY solve in
       progress is cut short after the pass that it has running, so the
       acknowledgement comes about one pass later, not after the whole solve.
   * - Abort while a tile is written
     - Write bursts already started finish with their responses, the rest of the
       tile is not written, and the job completes ABORTED with DATA_WRITTEN set. The
       shards in B then hold rebuilt data in earlier tiles and partly in this one.
   * - Reset in the middle of a RECOVER
     - The job is forgotten and no record is written. Memory is reset with the
       engine, so the shards in B hold whatever the writes before the reset left.
       Software submits the RECOVER again.
   * - DELTA stopped after some parity was written (error or abort)
     - DATA_WRITTEN set. The parity of earlier tiles, and possibly part of the
       current one, is updated and the rest is not. The DELTA must not be submitted
       again, and the parity must be rebuilt with ENCODE.
   * - SLVERR or DECERR on a shard read, VERIFY
     - READ_ERROR with the shard's list index. The bad-shard count and the status
       array's LOCATED shards are the suspects found before the error.
   * - RECOVER tile that fails its check
     - FAILED. Earlier tiles are written in full, the write-out of the tile before it
       included, even when that write-out is still running when the check fails. Loads
       stop as after an error, and nothing of the failing tile or a later one is
       written. Status array: UNRECOVERED for every shard in B.
   * - REPAIR beyond its bound
     - FAILED with the solves used and the bad-shard count including the shards
       located so far. Earlier tiles are written in full, as for RECOVER. Status array:
       UNRECOVERED for every shard in B.
   * - ABORT or error response while a FAILED job drains
     - The job stops as a running job would, and its outcome replaces FAILED, because
       the tile being written out can then be left written in part. An ABORT gives
       ABORTED without a status array, and an error response on a shard read or write
       gives READ_ERROR or WRITE_ERROR with the shard's list index and status array as
       above. This holds for a read error on a load that the failed check cancelled
       too. No read and no new write burst starts more than 16 cycles after the B
       response of the ABORT write or the error response. A FAILED record therefore
       always has every tile before the failing one written in full.

After a global halt, software can inspect the rings, fix the cause,
and clear ``STATUS.HALTED`` to resume. A queue halted by a fetch error resumes at the
descriptor after the failed one when it is enabled again.

Interrupts
----------

Each queue has one level interrupt, ``irq_o[q]``, which is high while
``Q_IRQ_STATUS & Q_IRQ_ENABLE`` is not zero. The line follows the status within two
cycles, and software clears a cause by writing 1 to it.

The COMPLETION cause is coalesced. Every completion of the queue, whatever its status,
adds one to ``Q_PENDING`` one cycle after ``CQ_PROD`` moves. The cause is raised when
``Q_PENDING`` reaches ``COUNT`` (or 1 when ``COUNT`` is 0), when the timer expires, or
on a flush. Raising sets ``Q_IRQ_STATUS.COMPLETION``, sets ``Q_PENDING`` to 0 and
stops the timer. The comparison is made every cycle, so lowering ``COUNT`` below
``Q_PENDING`` raises the cause at once.

The timer starts when ``Q_PENDING`` goes from 0 to 1. It counts ticks of a
free-running divide-by-16 of the clock and expires at its ``TIMEOUT``-th tick. A
completion that finds ``Q_PENDING`` at 0 therefore raises the cause, unless the
count gets there first, between 16 (``TIMEOUT`` - 1) + 1 and 16 ``TIMEOUT`` + 4
cycles after the record's write response is accepted, and the line follows as
above. A ``TIMEOUT`` of 0 leaves only the count.

A flush raises the cause at once on every queue whose ``Q_PENDING`` is not zero. The
power control issues one before it accepts a quiesce, so no coalesced completion is
left waiting while the clock is stopped.

HALTED is raised when the queue halts on a fetch error, ABORT_DONE when an abort is
acknowledged, and GLOBAL_ERROR follows ``STATUS.HALTED``. A global halt therefore
shows on every queue line that has GLOBAL_ERROR enabled.

Abort
-----

Writing 1 to ``Q_CTRL.ABORT`` aborts queue q. The sequence is:

1. ``Q_CTRL.ENABLE`` is cleared and ``Q_STATUS.ABORTING`` set.
2. The queue's descriptor buffer entry is emptied. A fetch in flight is waited for
   and its data discarded.
3. If a job of the queue is running, it stops issuing reads and new write bursts.
   No read and no new write burst starts more than 16 cycles after the B response of
   the ABORT write. Bursts already started finish, every read returns its last beat
   and every write its B response. The job then completes as ABORTED, without a
   status array, and its record is written.
4. ``Q_STATUS.ABORTING`` is cleared and ``Q_IRQ_STATUS.ABORT_DONE`` set. This is
   the acknowledgement.

No write of the aborted job is issued after the acknowledgement. The descriptors
that were not started stay in the ring from ``Q_HEAD`` on, and the job that was
aborted is not among them, since its head step happened at dispatch. After the
acknowledgement software may rewrite ring slots and re-enable the queue, which then
fetches from ``Q_HEAD``. An abort of a queue with no running job and no fetch in
flight is acknowledged within a few cycles and writes no record.

An ABORTED record carries the bad-shard count, the solves and DATA_WRITTEN as they
stood when the job stopped, and an error index of 0xFFFF.

Quiesce
-------

The Q-channel follows the AMBA low-power interface. ``qreqn_i`` may come from the
clock domain of the power controller. It passes a two-flop synchronizer, so the block
sees each of its edges two cycles late. ``qacceptn_o`` and ``qdeny_o`` come from flops.
``qactive_o`` is a level: it is high while any ring has runnable work (queue enabled,
ring not empty, a completion slot free, ``CTRL.ENABLE`` set and no global halt),
while any job, descriptor fetch or AXI4 transaction is outstanding, while a datapath
unit has work, while an AXI4-Lite access is pending, or while the AXI4-Lite AWVALID or
ARVALID input is high. It comes from no flop, so a register access raises it even when
the clock is stopped.

A quiesce goes through these steps, as seen from the host:

1. ``qreqn_i`` falls. Two cycles later the block stops dispatching jobs and starting
   descriptor fetches, and one cycle after that AWREADY, WREADY and ARREADY are low.
   An access whose address was taken before then is answered normally, and since it
   is pending, the request is denied.
2. For the next four cycles the block looks for work. It denies (``qdeny_o`` high)
   when any ring has runnable work, when any job, fetch or AXI4 transaction is
   outstanding, when a datapath unit is busy, or when any AXI4-Lite access is
   pending, meaning a VALID input is high or a response has not yet been accepted.
   A response counts as pending up to and including the cycle of its handshake.
3. Otherwise it raises every coalesced completion interrupt whose ``Q_PENDING`` is
   not zero, as a flush does (see Interrupts), and then accepts (``qacceptn_o`` low).
   The interrupt lines have their new values before the accept.
4. After the accept the clock may be stopped. Every register, ring pointer, ring
   configuration, coalescing count, timer and interrupt cause is kept, and
   ``irq_o`` holds its value.
5. When ``qreqn_i`` rises, dispatch and fetch resume two cycles later, and the readys
   return and ``qacceptn_o`` rises in the cycle after that.

The cycle counts are exact. Cycle 0 is the first cycle in which ``qreqn_i`` is low,
that is, the cycle that ends with the first rising edge of ``clk_i`` to sample it low.
For the exit, cycle 0 is the first cycle in which it is high. An edge of ``qreqn_i``
that is asynchronous to ``clk_i`` and misses the setup time of the first flop may be
seen one cycle later, which moves every later count by one.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - No job dispatched and no descriptor fetch started, from
     - 2
   * - AWREADY, WREADY and ARREADY low, from
     - 3
   * - Cycles in which work is looked for
     - 3 to 6
   * - ``qdeny_o`` high, in the cycle after the first of cycles 3 to 6 with work
     - 4 to 7
   * - ``qacceptn_o`` low, when no work was seen
     - 11
   * - After ``qreqn_i`` rises: dispatch and fetch resume
     - 2
   * - After ``qreqn_i`` rises: ``qacceptn_o`` high or ``qdeny_o`` low, and the
       readys high again
     - 3

An idle block therefore accepts 11 cycles after ``qreqn_i`` falls, within the limit of
256. A ready that is already low at cycle 3, because its port holds an access, stays
low. After an accept all three readys are high at cycle 3 of the exit. After a deny a
ready whose access is still pending stays low until that access is answered.

After a deny the block stays in the denied state, with the readys low and nothing
dispatched, until ``qreqn_i`` rises. A job that was running goes on to its completion
meanwhile. When ``qreqn_i`` rises the block drops ``qdeny_o`` at cycle 3, as in the
table, and runs again.

A doorbell (a ``Q_TAIL`` write) while quiesced is held off by AWREADY, which stays
low. Its AWVALID raises ``qactive_o`` at once, without a clock edge, which asks the
controller to restart the clock and raise ``qreqn_i``. The write is then accepted and
answered as usual and the ring is served. A doorbell that arrives while the request is
still being decided makes it a deny. One that arrives after the decision, while the
interrupts are flushed, does not stop the accept but raises ``qactive_o``, so the
block is woken straight away. A register read behaves the same way through ARVALID.

Reset
-----

One reset is shared by the engine, the AXI fabric and the memory, because AXI cannot
cancel a transfer in flight. A reset of the engine alone while transfers are
outstanding is not supported. The testbench resets its memory model with the engine.

``rst_ni`` is asserted asynchronously and released through a two-stage
synchronizer, so the block leaves reset on the second rising edge of ``clk_i`` after
``rst_ni`` rises. During reset no port accepts a transfer, every VALID and READY
output is low, ``irq_o`` is 0, ``qacceptn_o`` and ``qdeny_o`` are low and
``qactive_o`` is low. The synchronizer of ``qreqn_i`` is reset low, so the block leaves
reset stopped and then follows ``qreqn_i`` as it would after a quiesce. Counted from
the rising edge of ``clk_i`` at which ``rst_ni`` is first seen high, the block leaves
reset at the second edge and the synchronizer passes ``qreqn_i`` at the fourth. If
``qreqn_i`` is high, ``qacceptn_o`` rises at the fifth edge and the block runs. An
AXI4-Lite access presented in the first cycle after reset is held by its VALID and
accepted at the sixth edge. If ``qreqn_i`` is low the block stays stopped until it
rises.

A reset returns every register to the reset value in the tables. In particular all
queues are disabled with head and tail at 0, the completion ring indices are 0 with
phase 1, every interrupt cause, count and timer is cleared, the scheduler state is
g = 7, c = 0, and jobs, fetches and aborts in progress are forgotten. Nothing in host
memory is changed by a reset.

Every control flop has the asynchronous reset, so an internal reset of a single cycle
leaves the block in the same state as a long one, and nothing that the block does
after reset depends on a value from before it. The few flops without a reset hold
data only (for example the body of a buffered descriptor), and each is read only
while a valid flag that is reset says that it was written after reset.

Concurrent requests
-------------------

These are the outcomes where two requests meet on one register, slot or resource.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - Doorbell (``Q_TAIL`` write) during a descriptor fetch of the same queue
     - The fetch in flight is for the head slot and is unaffected. The new tail is
       used from the next fetch decision on.
   * - Doorbell in the cycle that ``Q_HEAD`` moves
     - Both take effect. Emptiness is decided from the values after both.
   * - ``CQ_CONS`` write while a record is written or ``CQ_PROD`` moves
     - Both take effect. The free-slot check uses the values after both.
   * - Job ends while the previous record is still being written
     - The job's record waits for the previous record's B response, then is
       written. The next job can be dispatched once it has been formed.
   * - Two or more rings ready at once
     - Weighted round-robin as in Scheduling, which fixes the order exactly.
   * - Abort while the same job completes
     - The order is free. The record carries either the job's own status or
       ABORTED, exactly one record is written, and it is written before the
       acknowledgement.
   * - Abort of a job that is stopping or has stopped on an error
     - Between the error response and the end of the job's drain the order is free,
       so the record carries the error status or ABORTED. A job that failed its check
       completes ABORTED when the abort comes before its drain ends (see Outcomes of
       the data jobs). Once the job has collected its outstanding responses the error
       status is kept. The abort is acknowledged after that record.
   * - Abort of a queue whose buffer entry holds a fetch error not yet dispatched
     - The entry is dropped and no record is written. The descriptor stays at the
       head, so the fetch is tried again on re-enable.
   * - Abort of a queue whose fetch error has been dispatched
     - The FETCH_ERROR record is written, the queue halts, then the abort is
       acknowledged.
   * - Abort of a queue with no job
     - Acknowledged after any fetch in flight has returned. No record.
   * - Second abort write during an abort
     - No effect.
   * - ``Q_CTRL.ENABLE`` written with 1 during its abort
     - Ignored. Software must wait for ABORT_DONE, then enable.
   * - ``Q_CTRL.ENABLE`` cleared while a job of the queue runs
     - The job finishes normally. Only the buffered descriptor is dropped.
   * - ``Q_CTRL.ENABLE`` set again before a discarded fetch has returned
     - The stale data is still discarded. The next fetch starts after it returns.
   * - Ring configuration write while the queue is enabled or aborting
     - Ignored.
   * - W1C write in the cycle that hardware sets the same cause
     - The cause stays set.
   * - Completion ring full
     - Nothing is dispatched, without error. Fetches continue. A quiesce may be
       accepted, because no ring has runnable work.
   * - Two jobs writing the same addresses, in one queue or in two
     - Jobs never overlap, so the later job in dispatch order wins.
   * - Aliased inputs of one job
     - Defined, as if the data were copied.
   * - Output shard overlapping another buffer of the same job
     - Undefined data. The job completes and writes nothing outside its buffers.
   * - Register read and write at once
     - The order is free unless software waits for one response first.
   * - Doorbell or consumer write during a quiesce request
     - Held off by the low readys. Its AWVALID raises ``qactive_o`` and denies the
       request if it is still being decided.
