// Top-level testbench: the engine, its host memory and register driver
module tb_top;
  timeunit 1ns; timeprecision 1ps;

  import ev_tb_pkg::*;

  // Sweep point from the command line (m, lanes, largest lg N), else the default build
`ifdef EV_SWEEP_M
  localparam int unsigned SweepM = `EV_SWEEP_M;
`else
  localparam int unsigned SweepM = 0;
`endif
`ifdef EV_SWEEP_LANES
  localparam int unsigned SweepLanes = `EV_SWEEP_LANES;
`else
  localparam int unsigned SweepLanes = 0;
`endif
`ifdef EV_SWEEP_LG_N
  localparam int unsigned SweepLgN = `EV_SWEEP_LG_N;
`else
  localparam int unsigned SweepLgN = 0;
`endif

  localparam bit SweepAny = SweepM != 0 || SweepLanes != 0 || SweepLgN != 0;
  localparam bit SweepAll = SweepM != 0 && SweepLanes != 0 && SweepLgN != 0;
  localparam int unsigned SweepMinHalf = 4096;

  // A half holds the widest decode tile at least, and never less than 4 Ki symbols
  function automatic ev_pkg::ev_cfg_t sweep_cfg(int unsigned m, int unsigned lanes,
                                                int unsigned lg_n);
    ev_pkg::ev_cfg_t cfg = ev_pkg::EvCfgDefault;
    int unsigned tile_symbols = (2 * lanes) << lg_n;
    cfg.sym_width = m;
    cfg.field_poly = (m == 8) ? ev_pkg::GfPolyM8 : ev_pkg::GfPolyM16;
    cfg.lanes = lanes;
    cfg.lg_n_max = lg_n;
    cfg.half_symbols = (tile_symbols > SweepMinHalf) ? tile_symbols : SweepMinHalf;
    cfg.pbuf_symbols = cfg.half_symbols / 2;
    return cfg;
  endfunction

  localparam ev_pkg::ev_cfg_t Cfg = SweepAny ? sweep_cfg(
      SweepM, SweepLanes, SweepLgN
  ) : ev_pkg::EvCfgDefault;

  if (SweepAny && !SweepAll) begin : g_sweep_partial
    $fatal(1, "tb_top: give EV_SWEEP_M, EV_SWEEP_LANES and EV_SWEEP_LG_N together");
  end
  if (!ev_pkg::cfg_legal(Cfg)) begin : g_cfg_illegal
    $fatal(
        1,
        "tb_top: m %0d, %0d lanes, lg N %0d, %0d-symbol halves fail ev_pkg::cfg_legal",
        Cfg.sym_width,
        Cfg.lanes,
        Cfg.lg_n_max,
        Cfg.half_symbols
    );
  end

  // Free clock, and the engine's clock as the clock controller gates it. The
  // stop request is taken in the low phase, so a stop or restart set just after a
  // rising edge removes or restores the next edge. Both clocks come from one timed
  // process rather than a gate on clk, because Verilator schedules a clock derived
  // by logic very slowly on the full design. The memory and the register driver
  // stay on the free clock.
  logic clk = 1'b0;
  logic engine_clk = 1'b0;
  logic clock_run = 1'b1;

  ev_tb_ctrl_if ctrl (.clk_i(clk));

  always begin
    #(ClockPeriod / 2);
    clk = 1'b1;
    if (clock_run) engine_clk = 1'b1;
    #(ClockPeriod / 2);
    clk = 1'b0;
    engine_clk = 1'b0;
    clock_run = !ctrl.clock_stop;
  end
  assign ctrl.engine_clk = engine_clk;
  ev_axi_if axi (
      .clk_i (clk),
      .rst_ni(ctrl.rst_ni)
  );
  ev_axil_if lite (
      .clk_i (clk),
      .rst_ni(ctrl.rst_ni)
  );

  ev_top #(
      .Cfg       (Cfg),
      .axil_req_t(ev_pkg::axil_req_t),
      .axil_rsp_t(ev_pkg::axil_rsp_t),
      .axi_req_t (ev_pkg::axi_req_t),
      .axi_rsp_t (ev_pkg::axi_rsp_t)
  ) u_dut (
      .clk_i       (engine_clk),
      .rst_ni      (ctrl.rst_ni),
      .test_en_i   (ctrl.test_en),
      .s_axil_req_i(lite.req),
      .s_axil_rsp_o(lite.rsp),
      .m_axi_req_o (axi.req),
      .m_axi_rsp_i (axi.rsp),
      .irq_o       (ctrl.irq),
      .qreqn_i     (ctrl.qreqn),
      .qacceptn_o  (ctrl.qacceptn),
      .qdeny_o     (ctrl.qdeny),
      .qactive_o   (ctrl.qactive)
  );

  // Read counters of the scratchpad and the parity buffer, and the state
  // registers of ev_seq's job control and runners, the only internal signals
  // that the testbench looks at
`ifdef EV_TB_NO_PROBES
  assign ctrl.probes_present = 1'b0;
  assign ctrl.spad_array_reads = '0;
  assign ctrl.spad_dma_reads = '0;
  assign ctrl.pbuf_reads = '0;
  assign ctrl.job_state = 0;
  assign ctrl.encode_state = 0;
  assign ctrl.decode_state = 0;
  assign ctrl.verify_state = 0;
  assign ctrl.delta_state = 0;
`else
  assign ctrl.probes_present = 1'b1;
  assign ctrl.spad_array_reads = u_dut.u_spad.count_arr_reads_o;
  assign ctrl.spad_dma_reads = u_dut.u_spad.count_dma_reads_o;
  assign ctrl.pbuf_reads = u_dut.u_seq.count_pbuf_reads_o;
  assign ctrl.job_state = int'(u_dut.u_seq.u_job.state_q);
  assign ctrl.encode_state = int'(u_dut.u_seq.u_engine.u_tile.state_q);
  assign ctrl.decode_state = int'(u_dut.u_seq.u_engine.u_dec.u_tile.cmp_q);
  assign ctrl.verify_state = int'(u_dut.u_seq.u_engine.u_verify.ver_q);
  assign ctrl.delta_state = int'(u_dut.u_seq.u_engine.u_delta.run_q);
`endif

  // Clock enables and unit activity, read from the nets that feed ev_pwr
`ifdef EV_TB_GATE_PROBES
  assign ctrl.gate_probes_present = 1'b1;
  assign ctrl.gate_en = ev_pkg::NumGates'(u_dut.gate_en);
`else
  assign ctrl.gate_probes_present = 1'b0;
  assign ctrl.gate_en = '0;
`endif

  // Clock pin of each gated unit, in the order of ev_pkg::gate_e, so that a clock gate that
  // ignores its enables or a unit wired to the wrong gate shows in the edge counts
`ifdef EV_TB_UNIT_CLOCK_PROBES
  assign ctrl.unit_clock_probes_present   = 1'b1;
  assign ctrl.unit_clk[ev_pkg::GateRdma]  = u_dut.u_rdma.clk_i;
  assign ctrl.unit_clk[ev_pkg::GateWdma]  = u_dut.u_wdma.clk_i;
  assign ctrl.unit_clk[ev_pkg::GateSpad]  = u_dut.u_spad.clk_i;
  assign ctrl.unit_clk[ev_pkg::GateTwid]  = u_dut.u_twid.clk_i;
  assign ctrl.unit_clk[ev_pkg::GateXform] = u_dut.u_xform.clk_i;
  assign ctrl.unit_clk[ev_pkg::GateSeq]   = u_dut.u_seq.clk_i;
  assign ctrl.unit_clk[ev_pkg::GateLoc]   = u_dut.u_loc.clk_i;
  assign ctrl.unit_clk[ev_pkg::GateKes]   = u_dut.u_kes.clk_i;
  assign ctrl.unit_clk[ev_pkg::GateFix]   = u_dut.u_fix.clk_i;
`else
  assign ctrl.unit_clock_probes_present = 1'b0;
  assign ctrl.unit_clk = '0;
`endif
`ifdef EV_TB_ACTIVITY_PROBES
  assign ctrl.activity_probes_present = 1'b1;
  assign ctrl.unit_active = ev_pkg::NumGates'(u_dut.unit_active);
`else
  assign ctrl.activity_probes_present = 1'b0;
  assign ctrl.unit_active = '0;
`endif

  initial begin
    string test_name;
    ev_env env;
    ev_test_base test;

    // The reset is low from power-up. Its falling edge just after time 0 clears every
    // flop with an asynchronous reset before the first clock edge, as the level does in
    // silicon, whatever the random initial value of the reset net was.
    ctrl.rst_ni = 1'b1;
    #1ps ctrl.rst_ni = 1'b0;
    ctrl.test_en = 1'b0;
    ctrl.qreqn = 1'b1;
    ctrl.clock_stop = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "tb_top: give the test with +test=NAME");
    if ($test$plusargs("verbose")) ev_tb_log::verbose = 1;
    env = new(ctrl, axi, lite);
    env.model.configure(Cfg);
    ev_tb_sweep_pkg::build_cfg = Cfg;
    test = create_test(test_name, env);
    if (test == null) test = create_power_host_test(test_name, env);
    if (test == null) test = ev_tb_sweep_pkg::create_sweep_test(test_name, env);
    if (test == null) $fatal(1, "tb_top: no test named %s", test_name);

    test.run();
    if (ev_tb_log::errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, ev_tb_log::errors);
    $display("PASS %s%s", test_name, (env.pass_note == "") ? "" : {" ", env.pass_note});
    $finish;
  end
endmodule
