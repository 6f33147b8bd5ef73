// ev_rdma unit testbench top
`timescale 1ns / 1ps

module tb_ev_rdma;
  import ev_dma_tb_pkg::*;
  import ev_rdma_tb_env_pkg::*;

  logic clk = 0;
  always #(ClockPeriod / 2) clk = !clk;

  ev_tb_ctrl_if ctrl_if (.clk_i(clk));
  ev_rdma_unit_if unit_if (.clk_i(clk));
  ev_axi_if axi_if (
      .clk_i (clk),
      .rst_ni(unit_if.rst_ni)
  );

  ev_pkg::axi_req_t axi_req;
  assign axi_if.req = axi_req;

  ev_rdma #(
      .Cfg             (Cfg),
      .axi_req_t       (ev_pkg::axi_req_t),
      .axi_rsp_t       (ev_pkg::axi_rsp_t),
      .desc_fetch_req_t(ev_pkg::desc_fetch_req_t),
      .desc_fetch_rsp_t(ev_pkg::desc_fetch_rsp_t),
      .job_ctx_t       (ev_pkg::job_ctx_t),
      .load_cmd_t      (load_cmd_t),
      .load_done_t     (load_done_t),
      .spad_wr_t       (spad_wr_t),
      .ptr_lookup_req_t(ev_pkg::ptr_lookup_req_t),
      .ptr_lookup_rsp_t(ev_pkg::ptr_lookup_rsp_t)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (unit_if.rst_ni),
      .m_axi_req_o      (axi_req),
      .m_axi_rsp_i      (axi_if.rsp),
      .desc_req_valid_i (unit_if.desc_req_valid),
      .desc_req_ready_o (unit_if.desc_req_ready),
      .desc_req_i       (unit_if.desc_req),
      .desc_rsp_valid_o (unit_if.desc_rsp_valid),
      .desc_rsp_ready_i (unit_if.desc_rsp_ready),
      .desc_rsp_o       (unit_if.desc_rsp),
      .job_ctx_i        (unit_if.job_ctx),
      .job_start_i      (unit_if.job_start),
      .job_stop_i       (unit_if.job_stop),
      .job_halt_i       (unit_if.job_halt),
      .load_valid_i     (unit_if.load_valid),
      .load_ready_o     (unit_if.load_ready),
      .load_i           (unit_if.load),
      .load_done_valid_o(unit_if.load_done_valid),
      .load_done_o      (unit_if.load_done),
      .read_fail_valid_o(unit_if.read_fail_valid),
      .read_fail_index_o(unit_if.read_fail_index),
      .spad_wr_valid_o  (unit_if.spad_wr_valid),
      .spad_wr_ready_i  (unit_if.spad_wr_ready),
      .spad_wr_o        (unit_if.spad_wr),
      .ptr_req_valid_i  (unit_if.ptr_req_valid),
      .ptr_req_ready_o  (unit_if.ptr_req_ready),
      .ptr_req_i        (unit_if.ptr_req),
      .ptr_rsp_valid_o  (unit_if.ptr_rsp_valid),
      .ptr_rsp_o        (unit_if.ptr_rsp),
      .mark_valid_i     (unit_if.mark_valid),
      .mark_ready_o     (unit_if.mark_ready),
      .mark_row_i       (unit_if.mark_row),
      .bad_rows_o       (unit_if.bad_rows),
      .bad_count_o      (unit_if.bad_count),
      .located_rows_o   (unit_if.located_rows),
      .idle_o           (unit_if.idle)
  );

  // Context of each looked-up beat against the AR that carried its ID
  bind ev_rdma ev_rdma_ctx_check #(
      .NumIds (Cfg.max_reads),
      .IdWidth(IdWidth),
      .ctx_t  (ctx_t)
  ) u_ctx_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (u_issue.load),
      .load_ctx_i  (u_issue.load_ctx),
      .ar_valid_i  (ar_valid),
      .ar_ready_i  (m_axi_rsp_i.ar_ready),
      .ar_id_i     (ar.id),
      .look_valid_i(u_ret.look_valid_q),
      .look_id_i   (u_ret.look_q.id),
      .look_ctx_i  (u_ret.ctx)
  );

  // Write channels must stay quiet
  always @(posedge clk) begin
    if (unit_if.rst_ni && (axi_req.aw_valid || axi_req.w_valid)) begin
      ev_tb_log::error("tb", "ev_rdma drives a write channel");
    end
  end

  initial begin
    ev_rdma_env env;
    ev_rdma_tests tests;
    string test_name;
    string summary;
    int unsigned seed;
    int unsigned timeout_cycles;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "aligned";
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

    summary = $sformatf(
        "%0d loads checked, %0d descriptors, %0d lookups, %0d context checks",
        env.loads_checked,
        env.desc_checked,
        env.lookups_checked,
        dut.u_ctx_check.checked
    );
    $display("tb_ev_rdma %s (%s): %s, %0d errors", test_name, Cfg.sym_width == 8 ? "m8" : "m16",
             summary, ev_tb_log::errors + env.mem.protocol_errors);
    if (ev_tb_log::errors == 0 && env.loads_checked != 0 && dut.u_ctx_check.checked != 0)
      $display("tb_ev_rdma %s: PASS", test_name);
    else $display("tb_ev_rdma %s: FAIL", test_name);
    $finish;
  end
endmodule
