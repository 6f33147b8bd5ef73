// ev_wdma unit testbench top
`timescale 1ns / 1ps

module tb_ev_wdma;
  import ev_dma_tb_pkg::*;
  import ev_wdma_tb_env_pkg::*;

  logic clk = 0;
  always #(ClockPeriod / 2) clk = !clk;

  ev_tb_ctrl_if ctrl_if (.clk_i(clk));
  ev_wdma_unit_if unit_if (.clk_i(clk));
  ev_axi_if axi_if (
      .clk_i (clk),
      .rst_ni(unit_if.rst_ni)
  );

  ev_pkg::axi_req_t axi_req;
  assign axi_if.req = axi_req;

  ev_wdma #(
      .Cfg             (Cfg),
      .axi_req_t       (ev_pkg::axi_req_t),
      .axi_rsp_t       (ev_pkg::axi_rsp_t),
      .job_ctx_t       (ev_pkg::job_ctx_t),
      .write_cmd_t     (write_cmd_t),
      .write_done_t    (write_done_t),
      .row_beat_t      (row_beat_t),
      .spad_rd_req_t   (spad_rd_req_t),
      .spad_rd_rsp_t   (spad_rd_rsp_t),
      .status_beat_t   (status_beat_t),
      .cpl_write_req_t (ev_pkg::cpl_write_req_t),
      .cpl_write_rsp_t (ev_pkg::cpl_write_rsp_t),
      .ptr_lookup_req_t(ev_pkg::ptr_lookup_req_t),
      .ptr_lookup_rsp_t(ev_pkg::ptr_lookup_rsp_t),
      .XformRunBeats   (XformRunBeats)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (unit_if.rst_ni),
      .m_axi_req_o        (axi_req),
      .m_axi_rsp_i        (axi_if.rsp),
      .write_valid_i      (unit_if.write_valid),
      .write_ready_o      (unit_if.write_ready),
      .write_i            (unit_if.write),
      .write_done_valid_o (unit_if.write_done_valid),
      .write_done_o       (unit_if.write_done),
      .write_fail_valid_o (unit_if.write_fail_valid),
      .write_fail_index_o (unit_if.write_fail_index),
      .beat_valid_i       (unit_if.beat_valid),
      .beat_ready_o       (unit_if.beat_ready),
      .beat_i             (unit_if.beat),
      .spad_rd_req_valid_o(unit_if.spad_rd_req_valid),
      .spad_rd_req_ready_i(unit_if.spad_rd_req_ready),
      .spad_rd_req_o      (unit_if.spad_rd_req),
      .spad_rd_rsp_valid_i(unit_if.spad_rd_rsp_valid),
      .spad_rd_rsp_ready_o(unit_if.spad_rd_rsp_ready),
      .spad_rd_rsp_i      (unit_if.spad_rd_rsp),
      .status_valid_i     (unit_if.status_valid),
      .status_ready_o     (unit_if.status_ready),
      .status_i           (unit_if.status),
      .cpl_req_valid_i    (unit_if.cpl_req_valid),
      .cpl_req_ready_o    (unit_if.cpl_req_ready),
      .cpl_req_i          (unit_if.cpl_req),
      .cpl_rsp_valid_o    (unit_if.cpl_rsp_valid),
      .cpl_rsp_ready_i    (unit_if.cpl_rsp_ready),
      .cpl_rsp_o          (unit_if.cpl_rsp),
      .ptr_req_valid_o    (unit_if.ptr_req_valid),
      .ptr_req_ready_i    (unit_if.ptr_req_ready),
      .ptr_req_o          (unit_if.ptr_req),
      .ptr_rsp_valid_i    (unit_if.ptr_rsp_valid),
      .ptr_rsp_i          (unit_if.ptr_rsp),
      .job_ctx_i          (unit_if.job_ctx),
      .job_start_i        (unit_if.job_start),
      .job_stop_i         (unit_if.job_stop),
      .job_halt_i         (unit_if.job_halt),
      .data_written_o     (unit_if.data_written),
      .idle_o             (unit_if.idle)
  );

  assign unit_if.stop_acked = dut.u_stop_props.acked_q;

  // Read channels must stay quiet
  always @(posedge clk) begin
    if (unit_if.rst_ni && axi_req.ar_valid) ev_tb_log::error("tb", "ev_wdma drives AR");
  end

  initial begin
    ev_wdma_env env;
    ev_wdma_tests tests;
    string test_name;
    int unsigned seed;
    int unsigned timeout_cycles;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rows";
    if (!$value$plusargs("TIMEOUT=%d", timeout_cycles)) timeout_cycles = 3000000;
    if ($value$plusargs("SEED=%d", seed)) process::self().srandom(seed);

    ctrl_if.rst_ni = 0;
    unit_if.rst_ni = 0;
    env = new(unit_if, axi_if, ctrl_if);
    env.test_name = test_name;
    env.drive_idle();
    tests = new(env);
    env.start();

    fork
      begin
        repeat (5) @(posedge clk);
        #(DriveDelay);
        unit_if.rst_ni = 1;
        tests.run(test_name);
      end
      begin
        repeat (timeout_cycles) @(posedge clk);
        ev_tb_log::error("tb", $sformatf("time-out after %0d cycles", timeout_cycles));
      end
    join_any

    $display("tb_ev_wdma %s (%s): %0d writes checked, %0d records, %0d errors", test_name,
             Cfg.sym_width == 8 ? "m8" : "m16", env.writes_checked, env.cpl_checked,
             ev_tb_log::errors);
    if (ev_tb_log::errors == 0 && env.writes_checked != 0) begin
      $display("tb_ev_wdma %s: PASS", test_name);
    end else begin
      $display("tb_ev_wdma %s: FAIL", test_name);
    end
    $finish;
  end
endmodule
