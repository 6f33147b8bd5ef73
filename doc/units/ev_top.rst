ev_top
======

ev_top is the block as the SoC sees it. It holds no function of its own beyond the
reset synchronizer, the clock gates, the merge of the two AXI4 managers into one
port, and the wiring between the units. Every unit gets the same configuration, and
ev_top expands ``EV_TYPEDEF_ALL(Cfg)`` once and passes the resulting struct types to
the units as type parameters.

Block diagram
-------------

::

   s_axil_req_i / s_axil_rsp_o      irq_o[7:0]      qreqn_i, qacceptn_o, qdeny_o, qactive_o
              |                        ^                        |
          +--------+  job / job end  +---------+           +--------+
          | ev_csr |<--------------->| ev_seq  |           | ev_pwr |--> gate_en to the
          +--------+    abort        |  pbuf   |           +--------+    nine clock gates
            |    |                   |  router |
            |    |        commands   +---------+  passes, buffer port  +----------+
            |    |     +-------------|  |  |  |<--------------------->| ev_xform |<-> ev_twid
            |    |     |   +---------+  |  |                         +----------+
            |    |     v   v            |  |  coefficients           | scale |  | array port
            |    |  +--------+ t_i  +--------+                        v       |  v
            |    |  | ev_kes |----->| ev_loc |<---- scale, Forney -----+   +--------+
            |    |  +--------+      +--------+<------------------------- | ev_fix |
            |    |                     | marks                           +--------+
   desc fetch   completion             v                                     |
            v    v       loads   +---------+   spad writes              +----------+
        +---------+<-------------| ev_rdma |--------------------------->| ev_spad  |
        | ev_wdma |  pointer     +---------+  B, |B|, located rows      |  A | B   |
        +---------+  lookups        |   to ev_seq, ev_loc, ev_fix,      +----------+
          ^   |  ^                  |   ev_xform                             |
          |   |  +------------------+--- row beats from ev_xform,  row reads +
          |   | AW, W, B            | AR, R
          |   +----------+  +-------+
                         v  v
                  m_axi_req_o / m_axi_rsp_i

Clocks and reset
----------------

There is one clock, ``clk_i``. ev_csr and ev_pwr run on it directly, because they are
the always-on part. The nine datapath units run on the output of their own
``ev_clock_gate``, in the order of ``ev_pkg::gate_e``: ev_rdma, ev_wdma, ev_spad,
ev_twid, ev_xform, ev_seq, ev_loc, ev_kes and ev_fix. ``test_en_i`` goes to every gate
and forces the clock on in test mode.

``rst_ni`` goes through ``ev_reset_sync``: asserted at once, released on the second
rising edge of ``clk_i``. Its output resets every unit. Because a unit's own ready may
be a combinational function of reset state (an empty FIFO is ready), ev_top also
forces every VALID and READY output of the AXI4 and AXI4-Lite ports low while the
synchronized reset is asserted. No port therefore accepts a transfer while the logic
behind it is in reset.

Power control
-------------

ev_pwr drives the nine clock enables, ev_csr's ``hold_i`` and ``irq_flush_i``, and the
Q-channel outputs. ev_top feeds it one activity bit per gate, the net ``unit_active``,
and its enables come back on the net ``gate_en``. The testbench reads both nets by
name. An activity bit is the OR of the unit's own busy state and the valid of every
request toward the unit, in the same cycle, so that a stopped unit is woken by the
request that needs it.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Gate
     - Activity
   * - ev_rdma
     - not idle, descriptor fetch request, load command, pointer lookup, mark from
       ev_loc, AXI4 R valid, job start and stop
   * - ev_wdma
     - not idle, write command, row beat, status beat, completion record, scratchpad
       read data, pointer lookup response, AXI4 B valid, job start and stop
   * - ev_spad
     - array request (from ev_fix), DMA write, DMA read request, DMA read data
       waiting for ev_wdma
   * - ev_twid
     - factor request
   * - ev_xform
     - busy, pass offered
   * - ev_seq
     - not idle, job offered, abort, every done that ev_seq takes (load, write, pass,
       ev_loc, ev_kes), pass requests of ev_loc and ev_kes, parity-buffer request
   * - ev_loc
     - busy, command, locator coefficient from ev_kes, scale and Forney requests,
       buffer-port request
   * - ev_kes
     - busy, command, coefficient from ev_seq, buffer-port request, stop from
       ev_seq
   * - ev_fix
     - busy, scratchpad and buffer-port requests of ev_xform, check clear

A unit that holds data for another unit must count that data as its own activity.
ev_spad is the example. Its DMA read data waits in a FIFO until ev_wdma takes it, and
the pop happens on ev_spad's clock, so ev_spad stays enabled while the FIFO is not
empty. Without that, an ev_wdma stalled by W backpressure for more than 64 cycles let
ev_spad's clock stop, the pop was lost and the same beat came out twice. Likewise a
level that a unit registers without a valid beside it (a bitmap or a configuration)
must either be used combinationally or change only while the unit is active. ev_seq's
pulse ``job_start_o`` counts as activity of both DMA units for that reason, as do
``job_stop_o`` for ev_rdma and ``write_stop_o`` and ``write_halt_o`` for ev_wdma.

An AXI4 transaction is outstanding for ev_pwr whenever ev_rdma or ev_wdma is not
idle. The AXI4-Lite AWVALID and ARVALID inputs reach ev_pwr directly, with no
register, so that a register access raises ``qactive_o`` while the clocks are stopped.

Decode units
------------

ev_fix sits on ev_xform's scratchpad array request path. Every request takes
``FixLatency`` (4) more cycles to reach ev_spad, so ev_xform is built with its
scratchpad read and write latencies raised by 4. Its buffer-port read latency is raised
by ``BufReqLatency`` and ``BufRspLatency`` (1 each), for the registers in ev_seq on the
request to every buffer-port store and on the answer, and its buffer-port write latency
by ``BufReqLatency``. The scratchpad read data goes straight from ev_spad to ev_xform.
ev_fix also watches ev_xform's buffer-port writes for the Omega check.

ev_seq owns ev_xform's pass port and buffer port and shares them with ev_loc and
ev_kes, as its own unit chapter describes. It also drives ev_kes's stop input, which
cuts a solve short when the job stops. ev_loc answers the scale port of ev_xform
and the Forney port of ev_fix, takes the error-locator coefficients from ev_kes, and
marks located rows in ev_rdma. ev_rdma's bad set (bitmap and count) goes to ev_seq,
ev_loc, ev_fix and ev_xform's read mask, and its located rows to ev_seq.

Write-out runs
--------------

ev_xform hands write-out beats to ev_wdma in runs of consecutive beats of one row, and
ev_wdma writes each run as one burst. Both units take the run length from one ev_top
localparam, ``XformRunBeats``, so that they always agree. It is 32 beats (2 KiB, a
whole tile row of 1,024 columns of the (1024, 960) workload) when ``half_symbols`` is
at least 65,536, and 8 beats in the smaller builds. The run contract is given in the
ev_xform and ev_wdma chapters.

AXI4 manager merge
------------------

ev_rdma drives the read channels and ev_wdma the write channels, each on a full
``axi_req_t``. ev_top takes AR, ``ar_valid`` and ``r_ready`` from ev_rdma and AW, W,
``aw_valid``, ``w_valid`` and ``b_ready`` from ev_wdma. Both units see the whole
``m_axi_rsp_i`` and use only their own channels. The ID spaces need no split, because
AXI orders reads and writes independently.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Parameter
     - Function
   * - ``Cfg``
     - Build configuration, ``ev_pkg::ev_cfg_t``, default ``EvCfgDefault``.
   * - ``axi_req_t``, ``axi_rsp_t``
     - AXI4 manager structs, default ``ev_pkg::axi_req_t`` and
       ``ev_pkg::axi_rsp_t``.
   * - ``axil_req_t``, ``axil_rsp_t``
     - AXI4-Lite subordinate structs, default ``ev_pkg::axil_req_t`` and
       ``ev_pkg::axil_rsp_t``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Function
   * - ``clk_i``
     - in
     - Clock, 360 MHz.
   * - ``rst_ni``
     - in
     - Asynchronous active-low reset.
   * - ``test_en_i``
     - in
     - Clock-gate test enable.
   * - ``s_axil_req_i``, ``s_axil_rsp_o``
     - in, out
     - AXI4-Lite subordinate (register file in ev_csr).
   * - ``m_axi_req_o``, ``m_axi_rsp_i``
     - out, in
     - AXI4 manager, reads from ev_rdma, writes from ev_wdma.
   * - ``irq_o[7:0]``
     - out
     - Interrupt lines from ev_csr.
   * - ``qreqn_i``
     - in
     - Q-channel quiesce request, to ev_pwr.
   * - ``qacceptn_o``, ``qdeny_o``, ``qactive_o``
     - out
     - Q-channel accept, deny and activity from ev_pwr.

Assertions
----------

ev_top checks the handshake rules at its own ports: AR, AW and W each held with a
stable payload until taken, and the AXI4-Lite B and R held until taken.

It also checks the clock gating on the ports of every gated unit rather than on
``unit_active``, so that a valid left out of an activity term shows up. No valid may
reach a unit while its enable is low, and no handshake or pulse of the unit's own
outputs may happen then, because a gated unit would miss the one and repeat the other.
Level inputs that a unit registers without a valid beside them are checked as well.
The erasure count and ev_fix's busy hold still while ev_seq is gated, the job context
holds still while a job is open and either DMA unit is gated, and ``fix_cfg`` does not
change while ev_fix is busy or is offered a request.
