// Pins of ev_csr as the unit testbench sees them
interface ev_csr_unit_if (
    input logic clk_i
);
  logic rst_ni;

  ev_pkg::axil_req_t axil_req;
  ev_pkg::axil_rsp_t axil_rsp;

  ev_pkg::desc_fetch_req_t fetch_req;
  logic fetch_req_valid;
  logic fetch_req_ready;
  ev_pkg::desc_fetch_rsp_t fetch_rsp;
  logic fetch_rsp_valid;
  logic fetch_rsp_ready;

  ev_pkg::job_t job;
  logic job_valid;
  logic job_ready;
  logic job_abort;
  ev_pkg::job_end_t job_end;
  logic job_end_valid;
  logic job_end_ready;

  ev_pkg::cpl_write_req_t cpl_req;
  logic cpl_req_valid;
  logic cpl_req_ready;
  ev_pkg::cpl_write_rsp_t cpl_rsp;
  logic cpl_rsp_valid;
  logic cpl_rsp_ready;

  logic hold;
  logic irq_flush;
  logic runnable;
  logic busy;
  logic axil_pending;
  logic [ev_pkg::NumQueues-1:0] irq;

  longint unsigned cycle = 0;
  int unsigned abort_grant_hits = 0;
  int unsigned halt_clear_hits = 0;

  // Stamps for the tail_race test
  longint unsigned tail_write_cycles[$];
  longint unsigned dispatch_cycles[$];
  longint unsigned blocker_form_cycles[$];

  always @(posedge clk_i) cycle++;
endinterface
