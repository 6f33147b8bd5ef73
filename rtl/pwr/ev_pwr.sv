// Power control: one clock enable per datapath unit and the Q-channel of the block.
// A unit's enable follows its activity input in the same cycle and stays high for 63
// cycles after the last active cycle, so a unit that the running job does not use is
// gated, and 64 idle cycles leave every enable low. A quiesce request holds the register
// port and the scheduler, watches for work for a few cycles, then denies, or flushes the
// coalesced interrupts and accepts. QREQn may come from another clock domain, so it
// passes a two-flop synchronizer and the block sees each of its edges two cycles late.

module ev_pwr #(
    /* verilator lint_off UNUSEDPARAM */
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned NumGates = ev_pkg::NumGates
) (
    input logic clk_i,
    // The reset also masks qactive_o and forces the enables, which Verilator counts as a
    // synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Activity
    input logic [NumGates-1:0] unit_active_i,
    input logic                csr_runnable_i,
    input logic                csr_busy_i,
    input logic                csr_axil_pending_i,
    input logic                axil_awvalid_i,
    input logic                axil_arvalid_i,
    input logic                axi_outstanding_i,

    // Clock enables
    output logic [NumGates-1:0] gate_en_o,

    // ev_csr
    output logic csr_hold_o,
    output logic csr_irq_flush_o,

    // Q-channel
    input  logic qreqn_i,
    output logic qacceptn_o,
    output logic qdeny_o,
    output logic qactive_o
);

  localparam int unsigned IdleCycles = 64;
  localparam int unsigned LingerWidth = $clog2(IdleCycles);
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned FlushCycles = 4;
  localparam int unsigned StepWidth = 2;

  typedef logic [LingerWidth-1:0] linger_t;
  typedef logic [StepWidth-1:0] step_t;

  localparam linger_t LingerLoad = linger_t'(IdleCycles - 1);
  localparam step_t SettleLast = step_t'(SettleCycles - 1);
  localparam step_t FlushLast = step_t'(FlushCycles - 1);

  typedef enum logic [2:0] {
    QStopped = 3'd0,
    QRun     = 3'd1,
    QSettle  = 3'd2,
    QFlush   = 3'd3,
    QDenied  = 3'd4
  } q_state_e;

  // Clock enables
  linger_t [NumGates-1:0] linger_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linger_q <= '0;
    end else begin
      for (int unsigned gate = 0; gate < NumGates; gate++) begin
        if (unit_active_i[gate]) linger_q[gate] <= LingerLoad;
        else if (linger_q[gate] != '0) linger_q[gate] <= linger_q[gate] - 1'b1;
      end
    end
  end

  // Every clock runs while the reset is asserted, so the units see the edges that a
  // design without gates would see, and nothing sampled before the reset outlives it
  always_comb begin
    for (int unsigned gate = 0; gate < NumGates; gate++) begin
      gate_en_o[gate] = !rst_ni || unit_active_i[gate] || (linger_q[gate] != '0);
    end
  end

  // Work that denies a quiesce
  logic work;

  assign work = csr_runnable_i || csr_busy_i || csr_axil_pending_i || axil_awvalid_i ||
      axil_arvalid_i || axi_outstanding_i || (|unit_active_i);

  // QACTIVE is combinational. With the clock stopped every registered term is frozen at
  // its idle value, so only the raw AWVALID and ARVALID inputs can raise it.
  assign qactive_o = rst_ni && work;

  // QREQn in the clock domain of the block, low (a request) during reset
  logic qreqn_sync;

  ev_sync #(
      .ResetValue(1'b0)
  ) u_qreqn_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (qreqn_i),
      .q_o   (qreqn_sync)
  );

  // Q-channel state
  q_state_e state_q;
  q_state_e state_d;
  step_t step_q;
  step_t step_d;
  logic qacceptn_q;
  logic qdeny_q;

  always_comb begin
    state_d = state_q;
    step_d  = '0;
    unique case (state_q)
      QStopped: if (qreqn_sync) state_d = QRun;
      QRun: if (!qreqn_sync) state_d = QSettle;
      QSettle: begin
        if (work) begin
          state_d = QDenied;
        end else if (step_q == SettleLast) begin
          state_d = QFlush;
        end else begin
          step_d = step_q + 1'b1;
        end
      end
      QFlush: begin
        if (step_q == FlushLast) state_d = QStopped;
        else step_d = step_q + 1'b1;
      end
      QDenied: if (qreqn_sync) state_d = QRun;
      default: state_d = QStopped;
    endcase
  end

  // Reset leaves the block stopped, so it runs only once QREQn is seen high
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= QStopped;
      step_q <= '0;
      qacceptn_q <= 1'b0;
      qdeny_q <= 1'b0;
    end else begin
      state_q <= state_d;
      step_q <= step_d;
      qacceptn_q <= state_d != QStopped;
      qdeny_q <= state_d == QDenied;
    end
  end

  assign qacceptn_o = qacceptn_q;
  assign qdeny_o = qdeny_q;

  // The hold follows the synchronized QREQn at once in the run, stopped and denied
  // states, so the register port opens in the cycle that QREQn is seen high after reset
  // or a quiesce.
  assign csr_hold_o = !qreqn_sync || (state_q == QSettle) || (state_q == QFlush);
  assign csr_irq_flush_o = state_q == QFlush;

  // Assertions
`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar gate = 0; gate < NumGates; gate++) begin : g_gate_checks
    active_enabled_a : assert property (unit_active_i[gate] |-> gate_en_o[gate])
    else $error("ev_pwr: unit %0d active with its clock enable low", gate);
    idle_gated_a : assert property (!unit_active_i[gate] [* IdleCycles] |-> !gate_en_o[gate])
    else $error("ev_pwr: unit %0d enabled after %0d idle cycles", gate, IdleCycles);
  end

  // Controller side of the handshake, as the block sees it
  qreqn_fall_a : assert property ($fell(qreqn_sync) |-> qacceptn_q && !qdeny_q)
  else $error("ev_pwr: QREQn fell outside the run state");
  qreqn_rise_a : assert property ($rose(qreqn_sync) |-> !qacceptn_q || qdeny_q)
  else $error("ev_pwr: QREQn rose before the accept or the deny");

  deny_in_request_a : assert property (qdeny_q |-> qacceptn_q)
  else $error("ev_pwr: QDENY with QACCEPTn low");
  hold_while_deciding_a : assert property (state_q inside {QSettle, QFlush} |-> csr_hold_o)
  else $error("ev_pwr: register port open while a quiesce is decided");
  accept_after_flush_a : assert property ($fell(qacceptn_q) |-> $past(state_q) == QFlush)
  else $error("ev_pwr: accept without the interrupt flush");
  hold_when_stopped_a : assert property (!qacceptn_q && !qreqn_sync |-> csr_hold_o)
  else $error("ev_pwr: register port open while stopped");
  // verilog_format: on
`endif

endmodule
