ev_csr
======

ev_csr is the host-facing control unit. It holds the register file, the eight
descriptor rings with their one-entry descriptor buffers, the scheduler that picks
the next job by weighted round-robin, the completion ring, interrupt coalescing and
the abort sequencing. It sits in the always-on part of the block with ev_pwr. What
software sees of it is specified in the host interface chapter, and this section
covers how it is built.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``ev_csr``
     - Unit top. Instantiates the modules below, owns the global registers
       (``CTRL``, ``STATUS``, ``ERROR``) and the second stage of the read mux.
   * - ``ev_csr_axil``
     - AXI4-Lite subordinate. Holds one write (AW and W captured separately) and
       one read, turns them into register write and read strobes, and returns the
       responses. Drops its readys while the quiesce hold is high.
   * - ``ev_csr_queue``
     - One per queue. Ring configuration, head and tail, enable, weight, the
       descriptor buffer entry, fetch bookkeeping, the abort state, interrupt
       causes and enables, and the queue's share of the read mux.
   * - ``ev_csr_coal``
     - One per queue. The pending count and the timer of the coalesced
       completion interrupt.
   * - ``ev_csr_sched``
     - Weighted round-robin, the job and completion sequence, the completion ring
       indices and the completion-record write.
   * - ``ev_csr_fetch``
     - Round-robin among queues that need a descriptor, and the fetch request to
       ev_rdma.
   * - ``ev_csr_regs_pkg``
     - Register offsets and field positions. ``sw/ev_regs.h`` holds the same
       numbers, and a test compares the two.

Operation
---------

A register write goes from ``ev_csr_axil`` as a one-cycle strobe with the word
index and data. Each queue module decodes its own block, and the global registers
are decoded in ``ev_csr``. Because every register updates on that strobe and BVALID
rises in the next cycle, a write has taken effect by the time its response is seen.
Reads take three cycles: the address is registered, every queue module and the
global block register the word that they hold at that offset, and then ``ev_csr``
picks one of the nine words. Only one read and one write are in flight, which is
plenty for a control port and keeps the mux off the critical path.

A queue asks for a fetch when it is enabled, the global enable is set, there is no
global halt or quiesce hold, its ring is not empty, its buffer entry is empty and
no fetch of it is outstanding. ``ev_csr_fetch`` grants one request by round-robin,
registers the request (queue, ring index and address base + 64 head) and holds it
until ev_rdma takes it. Each queue module keeps the slot address (base + 64 head)
in a register that is recomputed every cycle, so the 58-bit add is never in series
with the arbiter. The register lags a head or base change by one cycle, and the
queue does not ask for a fetch in that cycle. The response carries the queue number
and fills that queue's entry, unless the queue has been disabled or aborted since
the request, in which case a discard flag set at that moment drops it.

A queue is a candidate for the scheduler while it is enabled, its buffer entry is
full and its head differs from its tail. The last term only matters when software
writes the tail back to the head while the head slot is buffered. We keep the entry
then, so it waits, unchanged, until the tail moves on, and it runs as it was
fetched, which is the outcome that the host interface chapter gives for that write.
The head and tail compare is the one that ``runnable_o`` already uses, a 15-bit
compare of two registers in front of the arbiter.

The candidate cannot see a tail write in the cycle that it lands, so a write of the
head's value can meet the dispatch of that head. Left alone, it would leave the head
one past the tail, and the ring would look full. We let the dispatch go ahead and load
the tail with the next slot instead, which is the new head, so the ring ends empty.
That costs a 15-bit compare of the write data with the head and a mux on the tail's
input, selected late by the dispatch. Withdrawing the dispatch would have put the
register decode and that compare in front of the arbiter and the job register. Any
other value written in the dispatch cycle leaves the ring short of full, so only the
head's value needs the exception.

The descriptor entry keeps bytes 0x00 to 0x27 of the descriptor and one flag that
says whether any reserved byte (0x28 to 0x3F) was nonzero. On dispatch the flag is
placed in bit 0 of the reserved field, so ev_seq's validation gives the same answer
as with the full descriptor, and each entry costs 321 flops instead of 512.

``ev_csr_sched`` has a job side and a record side, which run apart. The job side
holds one dispatched job until its record has been formed:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Action
   * - ``JobIdle``
     - When dispatch is allowed (see the host interface chapter), pick a queue by
       weighted round-robin, register the job and step that queue's head. A
       buffer entry holding a fetch error goes straight to ``JobEnded``.
   * - ``JobOffer``
     - ``job_valid_o`` high until ev_seq takes the job.
   * - ``JobRun``
     - Wait for ``job_end``. ``job_abort_o`` is high while the job's queue is
       aborting.
   * - ``JobEnded``
     - Wait until the record side has formed the record, then go back to
       ``JobIdle``.

The record side writes one record at a time:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Action
   * - ``RecordIdle``
     - Take the job in the cycle that it ends (or that a fetch-error entry is
       dispatched), or once the previous record has its response.
   * - ``RecordAddr``
     - Form the record and its address, ``CQ_BASE`` + 16 ``CQ_PROD``, from the
       job side, which is then free for the next dispatch.
   * - ``RecordOffer``
     - ``cpl_valid_o`` high until ev_wdma takes the record.
   * - ``RecordWait``
     - Wait for the write response. On OKAY, step ``CQ_PROD`` (toggling the phase
       on wrap) and signal the completion to the queue's coalescing. On an error,
       leave ``CQ_PROD`` and raise the global halt with cause 2. A job that ended
       with a status-array write error raises the halt with cause 1 here too. A
       fetch-error record halts its queue.

So the next job runs while the previous record is written, and a small job does not
wait a memory latency for it. The record of the next job cannot pass the previous
one, because the record side takes it only once the previous record has its
response, so ``CQ_PROD`` moves in dispatch order. While a record is outstanding, a
dispatch needs the slot after ``CQ_PROD`` free as well, since ``CQ_PROD`` itself is
taken by that record. A fetch-error record and a record that raises the global halt
are never overlapped, and neither is the dispatch of a fetch-error entry. This keeps
the queue halt and the global halt ahead of the next dispatch. A record error can
still meet a job that is already running: that job ends normally and its record
takes the slot that the failed record released.

A halt loads ``ERROR`` (cause, queue and ring index) when ``STATUS.HALTED`` is clear
or is being cleared by a W1C in the same cycle. The set wins over the clear, so a
second failure that meets the clear of the first leaves ``HALTED`` set with its own
cause. Otherwise the first cause is kept until software clears it.

A queue is ``RUNNING`` from its dispatch until its record's response, on either
side, and an abort is acknowledged only when its queue is neither running nor
fetching, which gives the ordering that the interface promises. Two queues can be
running at once, one on each side.

The weighted round-robin keeps the last queue g and its credit c. A rotate and
find-first over the eight candidate bits, starting after g, gives the next queue,
and the weight of the chosen queue loads the credit. It is one cycle of logic
on eight bits.

Each ``ev_csr_coal`` counts the completions of its queue and, from the first of
them, the ticks of the divide-by-16 time base. The timer also runs while ``TIMEOUT``
is 0, and it stops at its ceiling of 2^16 - 1 ticks rather than wrapping. A
``TIMEOUT`` written while completions are pending is therefore compared with the
time since the first of them, and a value at or below it raises the interrupt at
once. A raise, by count, timer or flush, starts both again.

Ports
-----

Every struct port has its own valid and ready, and every struct type is a type
parameter with the ``ev_pkg`` type as its default.

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and the synchronized active-low reset.
   * - ``jobs_built_i[5:1]``
     - in
     - Job types of the build, bit i for opcode i, shown in ``JOBS``. ev_top ties
       it to ev_seq's constant.
   * - ``axil_req_i``, ``axil_rsp_o``
     - in, out
     - AXI4-Lite subordinate.
   * - ``fetch_req_o``, ``fetch_req_valid_o``, ``fetch_req_ready_i``
     - out
     - Descriptor fetch request to ev_rdma (``desc_fetch_req_t``).
   * - ``fetch_rsp_i``, ``fetch_rsp_valid_i``, ``fetch_rsp_ready_o``
     - in
     - Descriptor or fetch error from ev_rdma (``desc_fetch_rsp_t``). Always
       ready.
   * - ``job_o``, ``job_valid_o``, ``job_ready_i``
     - out
     - Job to ev_seq (``job_t``).
   * - ``job_abort_o``
     - out
     - Stop the running job. Held until its ``job_end`` is accepted.
   * - ``job_end_i``, ``job_end_valid_i``, ``job_end_ready_o``
     - in
     - End of the job from ev_seq (``job_end_t``), after its data and status
       writes have their responses.
   * - ``cpl_req_o``, ``cpl_req_valid_o``, ``cpl_req_ready_i``
     - out
     - Completion record write to ev_wdma (``cpl_write_req_t``).
   * - ``cpl_rsp_i``, ``cpl_rsp_valid_i``, ``cpl_rsp_ready_o``
     - in
     - Its write response (``cpl_write_rsp_t``).
   * - ``hold_i``
     - in
     - Quiesce hold from ev_pwr. Stops dispatch and new fetch grants in the cycle
       it is high, and drops the AXI4-Lite readys from the next cycle.
   * - ``irq_flush_i``
     - in
     - Raise every pending coalesced interrupt (one-cycle pulse). ``irq_o`` has
       its new value two cycles later.
   * - ``runnable_o``
     - out
     - Registered: ``CTRL.ENABLE`` set, no global halt, room in the completion
       ring for a dispatch, and some queue enabled with a non-empty ring.
   * - ``busy_o``
     - out
     - Registered: a job or its record is outstanding, or a fetch is granted or
       outstanding. A dispatch or grant shows two cycles after its cycle.
   * - ``axil_pending_o``
     - out
     - Registered: an address or data beat is held in the port, or an access has
       been taken and its response not yet accepted. ev_top adds the raw VALID
       inputs for ev_pwr, so that no path runs from ``axil_req_i`` to this output.
   * - ``irq_o``
     - out
     - One interrupt line per queue.

Assertions
----------

Every module ends with its concurrent assertions, kept out of the formatter's reach
so that they stay readable. They cover:

* valid held and payload stable until ready on every outgoing port (fetch request,
  job, completion record, B and R);
* readys low one cycle after ``hold_i`` rises;
* a fetch response only for a queue with a fetch outstanding, for the slot at its
  head, and at most one fetch per queue;
* an aborting queue always disabled, with any fetch in flight marked for discard;
* head, tail, ``CQ_PROD`` and ``CQ_CONS`` within their rings, no dispatch while
  the head equals the tail, and never a tail at the old head after a dispatch
  (``head_not_passed_a``);
* a dispatch only from a full buffer entry, only with a free completion slot (two
  while a record is outstanding), never beside a fetch-error record or a record
  that raises the global halt, and at most two queues running;
* a record formed only from an ended job;
* a job end only for the running job, with its queue, slot and tag;
* ``job_abort_o`` only while the job of an aborting queue runs;
* no wrap of the coalescing count, and the timer at rest while nothing is pending.

Several of these restate the logic that they check and cannot fire: one dispatch at
a time, at most two queues running, room and no halting record at a dispatch, the
fetch grant only to a requesting queue, no wrap of the coalescing count (a count of
255 raises before it can wrap) and the readys after ``hold_i``. They guard later
edits but find no fault in the current logic.

Verification
------------

The unit testbench in ``dv/unit/csr`` drives the register port and plays ev_rdma,
ev_seq and ev_wdma, with descriptor rings kept in a small memory model. Its
scoreboard predicts the weighted round-robin order, the ring indices and tags of
every record, the phase bits and the interrupt timing from the host interface
chapter alone. It also checks that a job runs beside a record only as the Ordering
section allows: never beside a second job, a fetch-error record or a record that
halts the engine, and with records one at a time. The tests are the register map
(reset values, access types, SLVERR cases), ring wrap at several sizes, a full
completion ring, jobs overlapping the previous record with a nearly full completion
ring, weighted round-robin
with long jobs so that every queue is refilled before the next decision, abort of
a running job, of an idle queue and of a queue with a fetch in flight, fetch
errors in queue order, record and status write errors (with a job running beside
the failing record), coalescing by count, by
timeout and by flush, the quiesce hold, reset in mid-traffic with a read in the
first cycle after it, a long random mix with aborts and enable changes, aborts
written around the cycle of their queue's fetch grant (``abort_grant``), a tail
written back to the head while the head slot is prefetched (``tail_rewind``) and in the
cycles around its dispatch (``tail_race``), and a record error in the cycle that
software clears the halt before it (``halt_clear``).
Each runs as its own ``csr-test-<name>`` target on a fixed seed. ``tail_rewind``
also checks that the kept entry runs as it was fetched once the tail passes it
again, with a new descriptor in the slot by then and no second fetch of it.
``tail_race`` writes ``Q_TAIL`` back to the head at each offset from four cycles
before to four cycles after the dispatch of that head, on rings of 2, 4, 16 and 512
slots with one to five descriptors queued. Up to the dispatch cycle it writes the old
head, and after it the new one. A long job of another queue holds the dispatch back, so
the head is buffered by then, and the dispatch comes in the cycle after that job's
record is formed. Then it writes every tail value in the dispatch cycle of a 4-slot and
an 8-slot ring. For each case it checks that the write and the dispatch land where they
were placed, which slots and tags run, that ``Q_HEAD`` and ``Q_TAIL`` read equal at once
when the ring should be empty, that the buffered entry is kept only where the interface
says so, and that new submissions run normally after it. On a copy that takes the
written tail as it is (mutant row 84) it fails on ``head_not_passed_a``, and on that copy
without the assertion its own checks fail in each dispatch-cycle write of the head.
``coalescing`` also leaves a completion pending for 2^16 ticks with ``TIMEOUT`` at 0
and checks that a later ``TIMEOUT`` of 0xFFFF raises at once, which it does not if
the timer wraps.

A second test (``csr-regs-check``) builds a small C program against
``sw/ev_regs.h`` and a small SV program against ``ev_csr_regs_pkg`` and ``ev_pkg``.
Both print every register offset, field position, code and descriptor and record
layout, and the target fails on any difference.

An abort written in the very cycle that its queue's fetch is granted is reached by
``abort_grant``, which moves the abort across the grant cycle and fails unless at
least one abort lands in it. A disable written in that cycle is reached by no test,
and no assertion checks its discard flag.
