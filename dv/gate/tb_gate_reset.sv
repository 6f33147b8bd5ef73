// Gate-level reset check in Icarus: the netlist starts from X, and every control output
// must be known from the first cycle after reset ends
`timescale 1ns / 1ps
`include "ev_gate_controls.svh"

`ifndef EV_GATE_NETLIST_TOP
`define EV_GATE_NETLIST_TOP ev_top_gate
`endif

module tb_gate_reset;

  localparam integer PowerCycles = 2;
  localparam integer ResetCycles = 8;
  localparam integer CheckCycles = 32;

  reg clk;
  reg rst_n;
  reg report;
  wire [`EV_GATE_AXIL_RSP_BITS-1:0] s_axil_rsp_o;
  wire [`EV_GATE_AXI_REQ_BITS-1:0] m_axi_req_o;
  wire [`EV_GATE_QUEUES-1:0] irq_o;
  wire [0:0] qacceptn_o;
  wire [0:0] qdeny_o;
  wire [0:0] qactive_o;
  integer unknown;
  integer unknown_at_power_up;
  integer cycle;

  // Inputs are idle and known throughout; only the netlist starts unknown
  `EV_GATE_NETLIST_TOP u_netlist (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .test_en_i   (1'b0),
      .s_axil_req_i({`EV_GATE_AXIL_REQ_BITS{1'b0}}),
      .s_axil_rsp_o(s_axil_rsp_o),
      .m_axi_req_o (m_axi_req_o),
      .m_axi_rsp_i ({`EV_GATE_AXI_RSP_BITS{1'b0}}),
      .irq_o       (irq_o),
      .qreqn_i     (1'b1),
      .qacceptn_o  (qacceptn_o[0]),
      .qdeny_o     (qdeny_o[0]),
      .qactive_o   (qactive_o[0])
  );

  task check_bit(input [8*32-1:0] name, input value);
    if (value !== 1'b0 && value !== 1'b1) begin
      if (report) $display("ERROR cycle %0d after reset: %0s is %b", cycle, name, value);
      unknown = unknown + 1;
    end
  endtask

  always #1.389 clk = (clk === 1'b0);

  initial begin
    unknown = 0;
    report  = 1'b0;
    cycle   = 0;

    // Clocked with reset not yet asserted. Some control must still be X here, or the
    // netlist or a model has an initial value and the check below proves nothing.
    rst_n   = 1'b1;
    repeat (PowerCycles) @(posedge clk);
    #1.2;
    `EV_GATE_CHECK_CONTROLS
    unknown_at_power_up = unknown;
    $display("INFO %0d control bits unknown before reset", unknown_at_power_up);

    unknown = 0;
    report  = 1'b1;
    rst_n   = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Sampled before each rising edge, from the first edge with reset released
    for (cycle = 1; cycle <= CheckCycles; cycle = cycle + 1) begin
      @(posedge clk);
      #1.2;
      `EV_GATE_CHECK_CONTROLS
    end
    if (unknown_at_power_up == 0) begin
      $display("FAIL gate_reset (every control bit known before reset, so not run from X)");
    end else if (unknown != 0) begin
      $display("FAIL gate_reset (%0d unknown control bits)", unknown);
    end else begin
      $display("PASS gate_reset (%0d cycles checked)", CheckCycles);
    end
    $finish;
  end

endmodule
