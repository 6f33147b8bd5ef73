// ev_top for gate-level runs: the flat synthesized netlist behind the RTL parameters and ports

module ev_top #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type axil_req_t = ev_pkg::axil_req_t,
    parameter type axil_rsp_t = ev_pkg::axil_rsp_t,
    parameter type axi_req_t = ev_pkg::axi_req_t,
    parameter type axi_rsp_t = ev_pkg::axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    input  axil_req_t s_axil_req_i,
    output axil_rsp_t s_axil_rsp_o,

    output axi_req_t m_axi_req_o,
    input  axi_rsp_t m_axi_rsp_i,

    output logic [ev_pkg::NumQueues-1:0] irq_o,

    input  logic qreqn_i,
    output logic qacceptn_o,
    output logic qdeny_o,
    output logic qactive_o
);

  // The netlist has one build baked in, so the testbench must ask for that build
`ifdef EV_GATE_LAYOUT
  localparam ev_pkg::ev_cfg_t NetlistCfg = ev_pkg::EvCfgLayout;
`else
  localparam ev_pkg::ev_cfg_t NetlistCfg = ev_pkg::EvCfgDefault;
`endif
  if (Cfg != NetlistCfg) begin : g_cfg_mismatch
    $fatal(1, "ev_top: the netlist is built for another configuration");
  end

  ev_top_gate u_netlist (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en_i),
      .s_axil_req_i(s_axil_req_i),
      .s_axil_rsp_o(s_axil_rsp_o),
      .m_axi_req_o (m_axi_req_o),
      .m_axi_rsp_i (m_axi_rsp_i),
      .irq_o       (irq_o),
      .qreqn_i     (qreqn_i),
      .qacceptn_o  (qacceptn_o),
      .qdeny_o     (qdeny_o),
      .qactive_o   (qactive_o)
  );

endmodule
