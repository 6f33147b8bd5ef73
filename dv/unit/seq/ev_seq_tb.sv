// ev_seq unit testbench
`timescale 1ns / 1ps

`include "ev_typedef.svh"

module ev_seq_tb;

`ifdef EV_SEQ_TB_LAYOUT
  localparam ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgLayout;
`else
  localparam ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault;
`endif

  `EV_TYPEDEF_ALL(Cfg)

  localparam int unsigned LgShards = Cfg.lg_n_max;
  localparam int unsigned MaxN = 1 << Cfg.lg_n_max;

  logic clk_i;
  logic rst_ni;

  // ev_csr side
  logic job_valid;
  logic job_ready;
  ev_pkg::job_t job_in;
  logic job_end_valid;
  logic job_end_ready;
  ev_pkg::job_end_t job_end;
  logic job_abort;

  // ev_rdma and ev_wdma side
  ev_pkg::job_ctx_t job_ctx;
  logic job_start;
  logic job_stop;
  logic job_halt;
  logic write_stop;
  logic write_halt;
  logic load_valid;
  logic load_ready;
  load_cmd_t load_cmd;
  logic load_done_valid;
  load_done_t load_done;
  logic rdma_idle;
  logic write_valid;
  logic write_ready;
  write_cmd_t write_cmd;
  logic write_done_valid;
  write_done_t write_done;
  logic write_fail_valid;
  logic [ev_pkg::ShardIndexWidth-1:0] write_fail_index;
  logic read_fail_valid;
  logic [ev_pkg::ShardIndexWidth-1:0] read_fail_index;
  logic status_valid;
  logic status_ready;
  status_beat_t status_beat;
  logic wdma_idle;
  logic wdma_data_written;

  // ev_xform and ev_spad side
  logic pass_valid;
  logic pass_ready;
  pass_t pass_cmd;
  logic pass_done_valid;
  pass_done_t pass_done;
  logic array_half;
  logic pbuf_req_valid;
  arr_req_t pbuf_req;
  arr_rsp_t pbuf_rsp;
  logic [31:0] count_pbuf_reads;
  logic [5:1] jobs_built;
  logic idle;

  // ev_loc, ev_kes and ev_fix side: no ENCODE test reaches them
  localparam int unsigned Rows = 1 << Cfg.lg_n_max;
  /* verilator lint_off UNUSEDSIGNAL */
  logic loc_pass_ready;
  logic loc_pass_done_valid;
  pass_done_t loc_pass_done;
  logic kes_pass_ready;
  logic kes_pass_done_valid;
  pass_done_t kes_pass_done;
  logic loc_buf_req_valid;
  arr_req_t loc_buf_req;
  logic kes_buf_req_valid;
  arr_req_t kes_buf_req;
  logic loc_cmd_valid;
  loc_cmd_t loc_cmd;
  logic kes_cmd_valid;
  kes_cmd_t kes_cmd;
  logic kes_coef_valid;
  sym_t kes_coef;
  logic kes_coef_last;
  fix_cfg_t fix_cfg;
  logic fix_clear;
  /* verilator lint_on UNUSEDSIGNAL */

  ev_seq #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t),
      .load_cmd_t(load_cmd_t),
      .load_done_t(load_done_t),
      .write_cmd_t(write_cmd_t),
      .write_done_t(write_done_t),
      .status_beat_t(status_beat_t),
      .loc_cmd_t(loc_cmd_t),
      .loc_done_t(loc_done_t),
      .kes_cmd_t(kes_cmd_t),
      .kes_done_t(kes_done_t),
      .fix_cfg_t(fix_cfg_t),
      .fix_result_t(fix_result_t)
  ) dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_valid_i(job_valid),
      .job_ready_o(job_ready),
      .job_i(job_in),
      .job_end_valid_o(job_end_valid),
      .job_end_ready_i(job_end_ready),
      .job_end_o(job_end),
      .job_abort_i(job_abort),
      .job_ctx_o(job_ctx),
      .job_start_o(job_start),
      .job_stop_o(job_stop),
      .job_halt_o(job_halt),
      .write_stop_o(write_stop),
      .write_halt_o(write_halt),
      .load_valid_o(load_valid),
      .load_ready_i(load_ready),
      .load_o(load_cmd),
      .load_done_valid_i(load_done_valid),
      .load_done_i(load_done),
      .rdma_idle_i(rdma_idle),
      .write_valid_o(write_valid),
      .write_ready_i(write_ready),
      .write_o(write_cmd),
      .write_done_valid_i(write_done_valid),
      .write_done_i(write_done),
      .write_fail_valid_i(write_fail_valid),
      .read_fail_valid_i(read_fail_valid),
      .read_fail_index_i(read_fail_index),
      .write_fail_index_i(write_fail_index),
      .status_valid_o(status_valid),
      .status_ready_i(status_ready),
      .status_o(status_beat),
      .wdma_idle_i(wdma_idle),
      .wdma_data_written_i(wdma_data_written),
      .pass_valid_o(pass_valid),
      .pass_ready_i(pass_ready),
      .pass_o(pass_cmd),
      .pass_done_valid_i(pass_done_valid),
      .pass_done_i(pass_done),
      .array_half_o(array_half),
      .pbuf_req_valid_i(pbuf_req_valid),
      .pbuf_req_i(pbuf_req),
      .pbuf_rsp_o(pbuf_rsp),
      .count_pbuf_reads_o(count_pbuf_reads),
      .jobs_built_o(jobs_built),
      .idle_o(idle),
      .loc_pass_valid_i(1'b0),
      .loc_pass_ready_o(loc_pass_ready),
      .loc_pass_i('0),
      .loc_pass_done_valid_o(loc_pass_done_valid),
      .loc_pass_done_o(loc_pass_done),
      .kes_pass_valid_i(1'b0),
      .kes_pass_ready_o(kes_pass_ready),
      .kes_pass_i('0),
      .kes_pass_done_valid_o(kes_pass_done_valid),
      .kes_pass_done_o(kes_pass_done),
      .loc_buf_req_valid_o(loc_buf_req_valid),
      .loc_buf_req_o(loc_buf_req),
      .loc_buf_rsp_i('0),
      .kes_buf_req_valid_o(kes_buf_req_valid),
      .kes_buf_req_o(kes_buf_req),
      .kes_buf_rsp_i('0),
      .loc_cmd_valid_o(loc_cmd_valid),
      .loc_cmd_ready_i(1'b1),
      .loc_cmd_o(loc_cmd),
      .loc_done_valid_i(1'b0),
      .loc_done_i('0),
      .kes_cmd_valid_o(kes_cmd_valid),
      .kes_cmd_ready_i(1'b1),
      .kes_cmd_o(kes_cmd),
      .kes_done_valid_i(1'b0),
      .kes_done_i('0),
      .kes_stop_o(),
      .kes_coef_valid_o(kes_coef_valid),
      .kes_coef_ready_i(1'b1),
      .kes_coef_o(kes_coef),
      .kes_coef_last_o(kes_coef_last),
      .fix_cfg_o(fix_cfg),
      .fix_clear_o(fix_clear),
      .fix_result_i('0),
      .fix_busy_i(1'b0),
      .bad_rows_i('0),
      .bad_count_i('0),
      .located_rows_i('0)
  );

  `include "ev_seq_tb_job.svh"
  `include "ev_seq_tb_plan.svh"
  `include "ev_seq_tb_agents.svh"
  `include "ev_seq_tb_env.svh"
  `include "ev_seq_tb_pbuf.svh"
  `include "ev_seq_tb_tests.svh"

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // Reset starts high, so that the first reset of the test has an edge
  initial rst_ni = 1'b1;

  initial begin
    ev_seq_tb_tests tests;
    string name;
    int unsigned seed;
    #1;
    if (!$value$plusargs("test=%s", name)) name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    tests = new();
    tests.run(name);
    if (tests.env.errors != 0) begin
      $display("ev_seq_tb: %s: FAIL (%0d errors)", name, tests.env.errors);
      $fatal(1);
    end
    $display("ev_seq_tb: %s: PASS", name);
    $finish;
  end

endmodule
