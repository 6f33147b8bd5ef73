ev_pwr
======

ev_pwr drives the clock enables of the nine datapath units and answers the Q-channel.
It runs on the free clock next to ev_csr. Each unit's clock runs while the unit has
work and for a short while after, so a unit that the running job does not touch
(ev_kes and ev_loc during ENCODE) stays gated for the whole job. A quiesce request
closes the register port, looks for outstanding work, and then denies it or flushes
the coalesced interrupts and accepts. ``qreqn_i`` may come from another clock domain,
so it passes a two-flop synchronizer (``ev_sync``) before anything reads it.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Port
     - Dir
     - Meaning
   * - ``unit_active_i[g]``
     - in
     - Unit g (``ev_pkg::gate_e``) has work in this cycle: its own busy state, or the
       valid of a command, request or response toward it. ev_top forms it
       combinationally.
   * - ``csr_runnable_i``
     - in
     - Some ring has runnable work (ev_csr, registered).
   * - ``csr_busy_i``
     - in
     - A job or descriptor fetch is outstanding (ev_csr, registered).
   * - ``csr_axil_pending_i``
     - in
     - An AXI4-Lite VALID is high or an access has not had its response accepted.
   * - ``axil_awvalid_i``, ``axil_arvalid_i``
     - in
     - The raw AWVALID and ARVALID inputs of the block, with no flop in between.
   * - ``axi_outstanding_i``
     - in
     - An AXI4 transaction of the manager port is outstanding.
   * - ``gate_en_o[g]``
     - out
     - Enable of unit g's ``ev_clock_gate``.
   * - ``csr_hold_o``
     - out
     - To ev_csr: AXI4-Lite readys low, no dispatch, no fetch.
   * - ``csr_irq_flush_o``
     - out
     - To ev_csr: raise every pending coalesced completion interrupt.
   * - ``qreqn_i``, ``qacceptn_o``, ``qdeny_o``, ``qactive_o``
     - in, out
     - Q-channel of the AMBA low-power interface. ``qreqn_i`` may be asynchronous to
       ``clk_i``.

Clock enables
-------------

Every unit has a six-bit counter that is loaded with 63 in each cycle the unit is
active and counts down to zero otherwise. The enable is

    ``gate_en_o[g] = unit_active_i[g] || counter[g] != 0``

outside reset, so it is high in every active cycle and in the 63 cycles after the last
one, and low from the 64th idle cycle on. The engine as a whole is idle when no unit
is active, so 64 idle cycles leave every enable low. From then on an enable can only rise with its
``unit_active_i`` bit, which needs new work, and no enable pulses while the rest of
the block (registers, interrupts, Q-channel) moves.

The first cycle matters. Take a job offered to a gated ev_seq in cycle t. ev_top ORs
``job_valid`` into ``unit_active_i[GateSeq]`` in cycle t, so ``gate_en_o[GateSeq]`` is
high in cycle t. The clock gate's latch is open while the clock is low, so it passes
the enable in the second half of cycle t, and the gated clock rises at the end of
cycle t. ev_seq therefore sees the valid at that edge and the handshake completes as
if its clock had never stopped. The enable is a full-cycle path from the flop that
launches the valid through ev_top's OR to the latch, with the gate's setup time taken
off.

A gated unit keeps every register as it was, so a level that a unit registers
without a valid beside it would be stale after a gated stretch. A unit therefore uses
such inputs (``array_half_i``, the bad-row map) combinationally, or the event that
changes them is in its ``unit_active_i`` bit, as ``job_start`` and ``job_stop`` are
for the DMA units.

The 63 cycles after the last active cycle cover every pipeline that has no busy output
of its own. ev_spad answers a read SpadReadLatency cycles after the request and ev_twid
returns factors TwidLatency cycles after it, both well inside the window, and a unit
that raises a one-cycle done pulse as its busy state falls gets the edge that clears
it.

Quiesce
-------

The state machine reads ``qreqn_i`` only through the synchronizer, whose two flops
are reset low, so it sees every edge of ``qreqn_i`` two cycles after it happens. Below,
"QREQn" is that synchronized copy. The Q-channel has five states. The outputs are
registered, so they never glitch.

.. list-table::
   :header-rows: 1
   :widths: 14 12 10 12 52

   * - State
     - qacceptn_o
     - qdeny_o
     - csr_hold_o
     - Leaves when
   * - Run
     - 1
     - 0
     - !QREQn
     - QREQn is low: to Settle.
   * - Settle
     - 1
     - 0
     - 1
     - Work is seen: to Denied. Four cycles without work: to Flush.
   * - Flush
     - 1
     - 0
     - 1
     - After four cycles: to Stopped.
   * - Stopped
     - 0
     - 0
     - !QREQn
     - QREQn is high: to Run.
   * - Denied
     - 1
     - 1
     - !QREQn
     - QREQn is high: to Run.

Work means any of ``csr_runnable_i``, ``csr_busy_i``, ``csr_axil_pending_i``, the raw
AWVALID and ARVALID, ``axi_outstanding_i`` or any ``unit_active_i`` bit. The hold
follows QREQn combinationally, so ev_csr stops dispatching and fetching in the first
cycle that QREQn is low, two cycles after ``qreqn_i`` fell, and its registered readys
are low one cycle later.
An AXI4-Lite handshake can still complete in that first cycle. Its VALID was high,
which is work, and the access stays pending until its response is taken. The same
holds for a job dispatched in the cycle before the hold. ev_csr's busy output is
registered one cycle behind its scheduler, and ``job_valid`` toward ev_seq covers that
cycle. The four Settle cycles therefore see everything that was in flight when the
request arrived.

In Flush, ``csr_irq_flush_o`` is high for four cycles. ev_csr raises every coalesced
cause with a nonzero ``Q_PENDING`` in the first of them, and the interrupt lines
follow within two cycles, so they are settled when ``qacceptn_o`` falls. An idle
request is accepted 11 cycles after the first cycle with ``qreqn_i`` low (two in the
synchronizer, one Run cycle, four Settle, four Flush), against the limit of 256. A deny
shows 4 to 7 cycles after it, and on the exit ``qacceptn_o`` rises, or ``qdeny_o``
falls, three cycles after ``qreqn_i`` rises. These are the counts of the host
interface.

Work that appears during Flush does not turn the accept into a deny. Only the raw
AWVALID and ARVALID can appear then, because the readys are low, and they raise
``qactive_o``, so the controller wakes the block again at once. A deny stays until
QREQn rises. The block then drops ``qdeny_o`` in the next cycle and runs. The exit
from Stopped works the same way with ``qacceptn_o``.

``qactive_o`` is the same OR of work, masked only by reset. It has no flop, because
while the clock is stopped every registered term is frozen. ev_csr's runnable and busy
outputs and every busy state were low when the request was accepted and nothing can
change them without a clock, so only the raw AWVALID or ARVALID inputs can raise
``qactive_o`` then. A doorbell written to a stopped block therefore raises
``qactive_o`` and waits on AWREADY until the controller raises ``qreqn_i``.

Reset
-----

Reset puts the Q-channel in Stopped with ``qacceptn_o``, ``qdeny_o`` and
``qactive_o`` low and every counter at zero. Every clock enable is high while the
reset is asserted, so each unit sees the clock edges of the reset as it would without
gates. Otherwise a gated unit would see no edge in reset, and a ``$past`` or
``$changed`` in its assertions would compare its first edge after reset with values
from before it. The enables fall with the reset, since the counters start at zero.

The synchronizer comes out of reset low, so the block sees ``qreqn_i`` from the third
cycle after reset. If it is high then, ``csr_hold_o`` falls in that cycle and
``qacceptn_o`` rises at the next edge. Otherwise the block stays stopped, with the hold
on, until ``qreqn_i`` rises. A reset during Settle, Flush, Stopped or Denied behaves the
same way. A quiesce resets nothing, so ev_csr keeps every register through it.

Verification
------------

``make pwr-unit`` runs the unit testbench (dv/unit/pwr). A monitor checks every cycle
against its own model of the rules above: the enable of each unit against the cycles
since its last activity, ``qreqn_i`` delayed by the two synchronizer flops, the allowed
edges of the four-phase handshake, the hold, each change of the hold, accept, deny and
exit at exactly its count after the last edge of ``qreqn_i``,
the flush ahead of every accept (at least three cycles), ``qactive_o`` against the
deny causes, every request answered within 256 cycles, a deny only with work in the
Settle window and an accept only without it, and the reset values. The tests are:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Scenario
   * - reset_run, reset_stopped
     - Reset with ``qreqn_i`` high (AWVALID and ARVALID high during reset) and low,
       every enable high during reset, the hold until the synchronizer passes
       ``qreqn_i``.
   * - accept_idle
     - Idle request, accepted after exactly 11 cycles, stopped state, exit after 3.
   * - deny_causes
     - Each of the six deny causes and nine unit activities alone, deny held for a
       random time, continue.
   * - decision_window
     - Each cause for one cycle at offsets 1 to 10 after the fall of ``qreqn_i``:
       deny for 3 to 6, accept for the rest.
   * - wake_stopped
     - Clock stopped after an accept, AWVALID and then ARVALID raise ``qactive_o``
       without a clock edge.
   * - gates_random, gates_unused, gates_asleep
     - Random bursts and idle stretches, units never used, no pulse after 64 idle
       cycles while all else moves, each unit enabled alone in its first active
       cycle.
   * - reset_in_quiesce
     - Reset while stopped, at every cycle from the fall of ``qreqn_i`` to the
       accept, and while denied, with ``qreqn_i`` low and high.
   * - random_handshakes
     - 300 requests with random causes that clear at random times.

The top-level power tests (``tb-test-power_*``) check the same rules on the whole
block, with the testbench stopping the clock after every accept.
