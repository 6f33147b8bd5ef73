// Pins of ev_wdma other than the AXI4 port, as the unit testbench sees them
interface ev_wdma_unit_if (
    input logic clk_i
);
  import ev_dma_tb_pkg::*;

  logic rst_ni;

  logic write_valid;
  logic write_ready;
  write_cmd_t write;
  logic write_done_valid;
  write_done_t write_done;
  logic write_fail_valid;
  logic [ev_pkg::ShardIndexWidth-1:0] write_fail_index;

  logic beat_valid;
  logic beat_ready;
  row_beat_t beat;

  logic spad_rd_req_valid;
  logic spad_rd_req_ready;
  spad_rd_req_t spad_rd_req;
  logic spad_rd_rsp_valid;
  logic spad_rd_rsp_ready;
  spad_rd_rsp_t spad_rd_rsp;

  logic status_valid;
  logic status_ready;
  status_beat_t status;

  logic cpl_req_valid;
  logic cpl_req_ready;
  ev_pkg::cpl_write_req_t cpl_req;
  logic cpl_rsp_valid;
  logic cpl_rsp_ready;
  ev_pkg::cpl_write_rsp_t cpl_rsp;

  logic ptr_req_valid;
  logic ptr_req_ready;
  ev_pkg::ptr_lookup_req_t ptr_req;
  logic ptr_rsp_valid;
  ev_pkg::ptr_lookup_rsp_t ptr_rsp;

  ev_pkg::job_ctx_t job_ctx;
  logic job_start;
  logic job_stop;
  logic job_halt;
  logic data_written;
  logic idle;

  // From the stop checker bound into ev_wdma
  logic stop_acked;
endinterface
