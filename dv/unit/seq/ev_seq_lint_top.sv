// ev_seq with the struct types of one build, for lint of the unit alone

`include "ev_typedef.svh"

`ifdef EV_SEQ_LINT_LAYOUT
`define EV_SEQ_LINT_CFG ev_pkg::EvCfgLayout
`else
`define EV_SEQ_LINT_CFG ev_pkg::EvCfgDefault
`endif

module ev_seq_lint_top #(
    parameter ev_pkg::ev_cfg_t Cfg = `EV_SEQ_LINT_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_valid_i,
    output logic job_ready_o,
    input ev_pkg::job_t job_i,
    output logic job_end_valid_o,
    input logic job_end_ready_i,
    output ev_pkg::job_end_t job_end_o,
    input logic job_abort_i,
    output ev_pkg::job_ctx_t job_ctx_o,
    output logic job_start_o,
    output logic job_stop_o,
    output logic job_halt_o,
    output logic write_stop_o,
    output logic write_halt_o,
    output logic load_valid_o,
    input logic load_ready_i,
    output logic [255:0] load_bits_o,
    input logic load_done_valid_i,
    input logic [63:0] load_done_bits_i,
    input logic rdma_idle_i,
    output logic write_valid_o,
    input logic write_ready_i,
    output logic [255:0] write_bits_o,
    input logic write_done_valid_i,
    input logic [63:0] write_done_bits_i,
    input logic write_fail_valid_i,
    input logic read_fail_valid_i,
    input logic [ev_pkg::ShardIndexWidth-1:0] read_fail_index_i,
    input logic [ev_pkg::ShardIndexWidth-1:0] write_fail_index_i,
    output logic status_valid_o,
    input logic status_ready_i,
    output logic [ev_pkg::AxiDataWidth:0] status_bits_o,
    input logic wdma_idle_i,
    input logic wdma_data_written_i,
    output logic pass_valid_o,
    input logic pass_ready_i,
    output logic [255:0] pass_bits_o,
    input logic pass_done_valid_i,
    input logic [7:0] pass_done_bits_i,
    output logic array_half_o,
    input logic pbuf_req_valid_i,
    input logic [4095:0] pbuf_req_bits_i,
    output logic [1023:0] pbuf_rsp_bits_o,
    output logic [31:0] count_pbuf_reads_o,
    output logic [5:1] jobs_built_o,
    output logic idle_o,
    input logic [16383:0] decode_bits_i,
    output logic [8191:0] decode_bits_o
);

  `EV_TYPEDEF_ALL(Cfg)

  load_cmd_t load;
  load_done_t load_done;
  write_cmd_t write;
  write_done_t write_done;
  status_beat_t status;
  pass_t pass;
  pass_done_t pass_done;
  arr_req_t pbuf_req;
  arr_rsp_t pbuf_rsp;

  assign load_bits_o = $bits(load_bits_o)'(load);
  assign load_done = load_done_t'(load_done_bits_i[$bits(load_done_t)-1:0]);
  assign write_bits_o = $bits(write_bits_o)'(write);
  assign write_done = write_done_t'(write_done_bits_i[$bits(write_done_t)-1:0]);
  assign status_bits_o = $bits(status_bits_o)'(status);
  assign pass_bits_o = $bits(pass_bits_o)'(pass);
  assign pass_done = pass_done_t'(pass_done_bits_i[$bits(pass_done_t)-1:0]);
  assign pbuf_req = arr_req_t'(pbuf_req_bits_i[$bits(arr_req_t)-1:0]);
  assign pbuf_rsp_bits_o = $bits(pbuf_rsp_bits_o)'(pbuf_rsp);

  localparam int unsigned Rows = 1 << Cfg.lg_n_max;

  // Decode-job ports, packed onto two generic buses
  pass_t loc_pass;
  pass_t kes_pass;
  arr_rsp_t loc_buf_rsp;
  arr_rsp_t kes_buf_rsp;
  loc_done_t loc_done;
  kes_done_t kes_done;
  fix_result_t fix_result;
  logic [Rows-1:0] bad_rows;
  logic [Rows-1:0] located_rows;
  logic [15:0] bad_count;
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
  logic kes_stop;

  assign loc_pass = pass_t'(decode_bits_i[255:0]);
  assign kes_pass = pass_t'(decode_bits_i[511:256]);
  assign loc_buf_rsp = arr_rsp_t'(decode_bits_i[1535:512]);
  assign kes_buf_rsp = arr_rsp_t'(decode_bits_i[2559:1536]);
  assign loc_done = loc_done_t'(decode_bits_i[2623:2560]);
  assign kes_done = kes_done_t'(decode_bits_i[2687:2624]);
  assign fix_result = fix_result_t'(decode_bits_i[2751:2688]);
  assign bad_count = decode_bits_i[2767:2752];
  assign bad_rows = decode_bits_i[2768+:Rows];
  assign located_rows = decode_bits_i[2768+Rows+:Rows];
  assign decode_bits_o = $bits(
          decode_bits_o
      )'({
        loc_pass_ready,
        loc_pass_done_valid,
        loc_pass_done,
        kes_pass_ready,
        kes_pass_done_valid,
        kes_pass_done,
        loc_buf_req_valid,
        loc_buf_req,
        kes_buf_req_valid,
        kes_buf_req,
        loc_cmd_valid,
        loc_cmd,
        kes_cmd_valid,
        kes_cmd,
        kes_coef_valid,
        kes_coef,
        kes_coef_last,
        fix_cfg,
        fix_clear,
        kes_stop
      });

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
  ) u_seq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_valid_i(job_valid_i),
      .job_ready_o(job_ready_o),
      .job_i(job_i),
      .job_end_valid_o(job_end_valid_o),
      .job_end_ready_i(job_end_ready_i),
      .job_end_o(job_end_o),
      .job_abort_i(job_abort_i),
      .job_ctx_o(job_ctx_o),
      .job_start_o(job_start_o),
      .job_stop_o(job_stop_o),
      .job_halt_o(job_halt_o),
      .write_stop_o(write_stop_o),
      .write_halt_o(write_halt_o),
      .load_valid_o(load_valid_o),
      .load_ready_i(load_ready_i),
      .load_o(load),
      .load_done_valid_i(load_done_valid_i),
      .load_done_i(load_done),
      .rdma_idle_i(rdma_idle_i),
      .write_valid_o(write_valid_o),
      .write_ready_i(write_ready_i),
      .write_o(write),
      .write_done_valid_i(write_done_valid_i),
      .write_done_i(write_done),
      .write_fail_valid_i(write_fail_valid_i),
      .read_fail_valid_i(read_fail_valid_i),
      .read_fail_index_i(read_fail_index_i),
      .write_fail_index_i(write_fail_index_i),
      .status_valid_o(status_valid_o),
      .status_ready_i(status_ready_i),
      .status_o(status),
      .wdma_idle_i(wdma_idle_i),
      .wdma_data_written_i(wdma_data_written_i),
      .pass_valid_o(pass_valid_o),
      .pass_ready_i(pass_ready_i),
      .pass_o(pass),
      .pass_done_valid_i(pass_done_valid_i),
      .pass_done_i(pass_done),
      .array_half_o(array_half_o),
      .pbuf_req_valid_i(pbuf_req_valid_i),
      .pbuf_req_i(pbuf_req),
      .pbuf_rsp_o(pbuf_rsp),
      .count_pbuf_reads_o(count_pbuf_reads_o),
      .jobs_built_o(jobs_built_o),
      .idle_o(idle_o),
      .loc_pass_valid_i(decode_bits_i[16000]),
      .loc_pass_ready_o(loc_pass_ready),
      .loc_pass_i(loc_pass),
      .loc_pass_done_valid_o(loc_pass_done_valid),
      .loc_pass_done_o(loc_pass_done),
      .kes_pass_valid_i(decode_bits_i[16001]),
      .kes_pass_ready_o(kes_pass_ready),
      .kes_pass_i(kes_pass),
      .kes_pass_done_valid_o(kes_pass_done_valid),
      .kes_pass_done_o(kes_pass_done),
      .loc_buf_req_valid_o(loc_buf_req_valid),
      .loc_buf_req_o(loc_buf_req),
      .loc_buf_rsp_i(loc_buf_rsp),
      .kes_buf_req_valid_o(kes_buf_req_valid),
      .kes_buf_req_o(kes_buf_req),
      .kes_buf_rsp_i(kes_buf_rsp),
      .loc_cmd_valid_o(loc_cmd_valid),
      .loc_cmd_ready_i(decode_bits_i[16002]),
      .loc_cmd_o(loc_cmd),
      .loc_done_valid_i(decode_bits_i[16003]),
      .loc_done_i(loc_done),
      .kes_cmd_valid_o(kes_cmd_valid),
      .kes_cmd_ready_i(decode_bits_i[16004]),
      .kes_cmd_o(kes_cmd),
      .kes_done_valid_i(decode_bits_i[16005]),
      .kes_done_i(kes_done),
      .kes_stop_o(kes_stop),
      .kes_coef_valid_o(kes_coef_valid),
      .kes_coef_ready_i(decode_bits_i[16006]),
      .kes_coef_o(kes_coef),
      .kes_coef_last_o(kes_coef_last),
      .fix_cfg_o(fix_cfg),
      .fix_clear_o(fix_clear),
      .fix_result_i(fix_result),
      .fix_busy_i(decode_bits_i[16007]),
      .bad_rows_i(bad_rows),
      .bad_count_i(bad_count),
      .located_rows_i(located_rows)
  );

endmodule
