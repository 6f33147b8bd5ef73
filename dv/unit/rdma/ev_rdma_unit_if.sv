// Pins of ev_rdma other than the AXI4 port, as the unit testbench sees them
interface ev_rdma_unit_if (
    input logic clk_i
);
  import ev_dma_tb_pkg::*;

  logic rst_ni;

  logic desc_req_valid;
  logic desc_req_ready;
  ev_pkg::desc_fetch_req_t desc_req;
  logic desc_rsp_valid;
  logic desc_rsp_ready;
  ev_pkg::desc_fetch_rsp_t desc_rsp;

  ev_pkg::job_ctx_t job_ctx;
  logic job_start;
  logic job_stop;
  logic job_halt;

  logic load_valid;
  logic load_ready;
  load_cmd_t load;
  logic load_done_valid;
  load_done_t load_done;
  logic read_fail_valid;
  logic [ev_pkg::ShardIndexWidth-1:0] read_fail_index;

  logic spad_wr_valid;
  logic spad_wr_ready;
  spad_wr_t spad_wr;

  logic ptr_req_valid;
  logic ptr_req_ready;
  ev_pkg::ptr_lookup_req_t ptr_req;
  logic ptr_rsp_valid;
  ev_pkg::ptr_lookup_rsp_t ptr_rsp;

  logic mark_valid;
  logic mark_ready;
  row_t mark_row;

  logic [MaxRows-1:0] bad_rows;
  logic [ev_pkg::ShardIndexWidth-1:0] bad_count;
  logic [MaxRows-1:0] located_rows;
  logic idle;
endinterface
