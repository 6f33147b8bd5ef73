// Eaves-RS top level: reset synchronizer, one clock gate per datapath unit under the power
// control, the units, and the merge of ev_rdma's read channels and ev_wdma's write channels
// into one AXI4 manager. ev_fix sits on ev_xform's scratchpad request path, so ev_xform sees
// the scratchpad FixLatency cycles further away than ev_spad's own latencies. ev_seq
// registers ev_xform's buffer-port request on its way to every store (BufReqLatency) and
// the answer on its way back (BufRspLatency).

`include "ev_typedef.svh"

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

  `EV_TYPEDEF_ALL(Cfg)

  localparam int unsigned Rows = 1 << Cfg.lg_n_max;
  localparam int unsigned FixLatency = ev_pkg::FixLatency;
  // Beats of one row that ev_xform sends back to back and ev_wdma writes as one burst: a whole
  // tile row of 1,024 columns at the default build
  localparam int unsigned XformRunBeats = (Cfg.half_symbols >= 65536) ? 32 : 8;

  // Reset. The port gating below and the assertions read the synchronized reset as data.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  ev_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Clock gates of the datapath units, enables from ev_pwr
  localparam int unsigned Gates = ev_pkg::NumGates;

  logic [Gates-1:0] gate_en;
  logic [Gates-1:0] gate_clk;
  logic [Gates-1:0] unit_active;

  for (genvar gate = 0; gate < Gates; gate++) begin : g_gate
    ev_clock_gate u_clock_gate (
        .clk_i(clk_i),
        .en_i(gate_en[gate]),
        .test_en_i(test_en_i),
        .clk_o(gate_clk[gate])
    );
  end

  // ev_csr and ev_seq
  ev_pkg::job_t job;
  logic job_valid;
  logic job_ready;
  logic job_abort;
  ev_pkg::job_end_t job_end;
  logic job_end_valid;
  logic job_end_ready;
  logic [5:1] jobs_built;

  // ev_csr and the DMA units
  ev_pkg::desc_fetch_req_t fetch_req;
  logic fetch_req_valid;
  logic fetch_req_ready;
  ev_pkg::desc_fetch_rsp_t fetch_rsp;
  logic fetch_rsp_valid;
  logic fetch_rsp_ready;
  ev_pkg::cpl_write_req_t cpl_req;
  logic cpl_req_valid;
  logic cpl_req_ready;
  ev_pkg::cpl_write_rsp_t cpl_rsp;
  logic cpl_rsp_valid;
  logic cpl_rsp_ready;

  // Power control
  logic csr_runnable;
  logic csr_busy;
  logic csr_axil_held;
  logic csr_axil_pending;
  logic csr_hold;
  logic csr_irq_flush;
  logic xform_busy;
  logic seq_idle;

  axil_rsp_t csr_axil_rsp;

  ev_csr #(
      .Cfg(Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_csr (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .jobs_built_i(jobs_built),
      .axil_req_i(s_axil_req_i),
      .axil_rsp_o(csr_axil_rsp),
      .fetch_req_o(fetch_req),
      .fetch_req_valid_o(fetch_req_valid),
      .fetch_req_ready_i(fetch_req_ready),
      .fetch_rsp_i(fetch_rsp),
      .fetch_rsp_valid_i(fetch_rsp_valid),
      .fetch_rsp_ready_o(fetch_rsp_ready),
      .job_o(job),
      .job_valid_o(job_valid),
      .job_ready_i(job_ready),
      .job_abort_o(job_abort),
      .job_end_i(job_end),
      .job_end_valid_i(job_end_valid),
      .job_end_ready_o(job_end_ready),
      .cpl_req_o(cpl_req),
      .cpl_req_valid_o(cpl_req_valid),
      .cpl_req_ready_i(cpl_req_ready),
      .cpl_rsp_i(cpl_rsp),
      .cpl_rsp_valid_i(cpl_rsp_valid),
      .cpl_rsp_ready_o(cpl_rsp_ready),
      .hold_i(csr_hold),
      .irq_flush_i(csr_irq_flush),
      .runnable_o(csr_runnable),
      .busy_o(csr_busy),
      .axil_pending_o(csr_axil_held),
      .irq_o(irq_o)
  );

  // Job broadcast
  ev_pkg::job_ctx_t job_ctx;
  logic job_start;
  logic job_stop;
  logic job_halt;
  logic write_stop;
  logic write_halt;

  // ev_seq and ev_rdma
  logic load_valid;
  logic load_ready;
  load_cmd_t load;
  logic load_done_valid;
  load_done_t load_done;
  logic rdma_idle;

  // ev_seq and ev_wdma
  logic write_valid;
  logic write_ready;
  write_cmd_t write;
  logic write_done_valid;
  write_done_t write_done;
  logic write_fail_valid;
  logic read_fail_valid;
  logic [ev_pkg::ShardIndexWidth-1:0] read_fail_index;
  logic [ev_pkg::ShardIndexWidth-1:0] write_fail_index;
  logic status_valid;
  logic status_ready;
  status_beat_t status;
  logic wdma_idle;
  logic wdma_data_written;

  // ev_seq and ev_xform
  logic pass_valid;
  logic pass_ready;
  pass_t pass;
  logic pass_done_valid;
  pass_done_t pass_done;
  logic pbuf_req_valid;
  arr_req_t pbuf_req;
  arr_rsp_t pbuf_rsp;

  logic array_half;

  // ev_seq, ev_loc, ev_kes and ev_fix
  logic loc_pass_valid;
  logic loc_pass_ready;
  pass_t loc_pass;
  logic loc_pass_done_valid;
  pass_done_t loc_pass_done;
  logic kes_pass_valid;
  logic kes_pass_ready;
  pass_t kes_pass;
  logic kes_pass_done_valid;
  pass_done_t kes_pass_done;
  logic loc_buf_req_valid;
  arr_req_t loc_buf_req;
  arr_rsp_t loc_buf_rsp;
  logic kes_buf_req_valid;
  arr_req_t kes_buf_req;
  arr_rsp_t kes_buf_rsp;
  logic loc_cmd_valid;
  logic loc_cmd_ready;
  loc_cmd_t loc_cmd;
  logic loc_done_valid;
  loc_done_t loc_done;
  logic kes_cmd_valid;
  logic kes_cmd_ready;
  kes_cmd_t kes_cmd;
  logic kes_done_valid;
  kes_done_t kes_done;
  logic kes_coef_valid;
  logic kes_coef_ready;
  sym_t kes_coef;
  logic kes_coef_last;
  logic loc_coef_valid;
  logic loc_coef_ready;
  sym_t loc_coef;
  logic loc_coef_last;
  fix_cfg_t fix_cfg;
  logic fix_clear;
  fix_result_t fix_result;
  logic fix_busy;
  logic loc_busy;
  logic kes_busy;
  logic kes_stop;

  // Bad set from ev_rdma, marks from ev_loc
  logic [Rows-1:0] bad_rows;
  logic [ev_pkg::ShardIndexWidth-1:0] bad_count;
  logic [Rows-1:0] located_rows;
  logic mark_valid;
  logic mark_ready;
  row_t mark_row;

  // Read by the testbench for the reads-per-butterfly figure
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] count_pbuf_reads;
  logic [31:0] count_arr_reads;
  logic [31:0] count_dma_reads;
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
  ) u_seq (
      .clk_i(gate_clk[ev_pkg::GateSeq]),
      .rst_ni(rst_n),
      .job_valid_i(job_valid),
      .job_ready_o(job_ready),
      .job_i(job),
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
      .load_o(load),
      .load_done_valid_i(load_done_valid),
      .load_done_i(load_done),
      .rdma_idle_i(rdma_idle),
      .write_valid_o(write_valid),
      .write_ready_i(write_ready),
      .write_o(write),
      .write_done_valid_i(write_done_valid),
      .write_done_i(write_done),
      .write_fail_valid_i(write_fail_valid),
      .read_fail_valid_i(read_fail_valid),
      .read_fail_index_i(read_fail_index),
      .write_fail_index_i(write_fail_index),
      .status_valid_o(status_valid),
      .status_ready_i(status_ready),
      .status_o(status),
      .wdma_idle_i(wdma_idle),
      .wdma_data_written_i(wdma_data_written),
      .pass_valid_o(pass_valid),
      .pass_ready_i(pass_ready),
      .pass_o(pass),
      .pass_done_valid_i(pass_done_valid),
      .pass_done_i(pass_done),
      .array_half_o(array_half),
      .pbuf_req_valid_i(pbuf_req_valid),
      .pbuf_req_i(pbuf_req),
      .pbuf_rsp_o(pbuf_rsp),
      .count_pbuf_reads_o(count_pbuf_reads),
      .jobs_built_o(jobs_built),
      .idle_o(seq_idle),
      .loc_pass_valid_i(loc_pass_valid),
      .loc_pass_ready_o(loc_pass_ready),
      .loc_pass_i(loc_pass),
      .loc_pass_done_valid_o(loc_pass_done_valid),
      .loc_pass_done_o(loc_pass_done),
      .kes_pass_valid_i(kes_pass_valid),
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
      .loc_cmd_ready_i(loc_cmd_ready),
      .loc_cmd_o(loc_cmd),
      .loc_done_valid_i(loc_done_valid),
      .loc_done_i(loc_done),
      .kes_cmd_valid_o(kes_cmd_valid),
      .kes_cmd_ready_i(kes_cmd_ready),
      .kes_cmd_o(kes_cmd),
      .kes_done_valid_i(kes_done_valid),
      .kes_done_i(kes_done),
      .kes_stop_o(kes_stop),
      .kes_coef_valid_o(kes_coef_valid),
      .kes_coef_ready_i(kes_coef_ready),
      .kes_coef_o(kes_coef),
      .kes_coef_last_o(kes_coef_last),
      .fix_cfg_o(fix_cfg),
      .fix_clear_o(fix_clear),
      .fix_result_i(fix_result),
      .fix_busy_i(fix_busy),
      .bad_rows_i(bad_rows),
      .bad_count_i(bad_count),
      .located_rows_i(located_rows)
  );

  // ev_rdma. Each DMA unit drives a full request struct and only its own channels of it.
  /* verilator lint_off UNUSEDSIGNAL */
  axi_req_t rdma_axi_req;
  axi_req_t wdma_axi_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic spad_wr_valid;
  logic spad_wr_ready;
  spad_wr_t spad_wr;
  logic ptr_req_valid;
  logic ptr_req_ready;
  ev_pkg::ptr_lookup_req_t ptr_req;
  logic ptr_rsp_valid;
  ev_pkg::ptr_lookup_rsp_t ptr_rsp;


  ev_rdma #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .load_cmd_t(load_cmd_t),
      .load_done_t(load_done_t),
      .spad_wr_t(spad_wr_t)
  ) u_rdma (
      .clk_i(gate_clk[ev_pkg::GateRdma]),
      .rst_ni(rst_n),
      .m_axi_req_o(rdma_axi_req),
      .m_axi_rsp_i(m_axi_rsp_i),
      .desc_req_valid_i(fetch_req_valid),
      .desc_req_ready_o(fetch_req_ready),
      .desc_req_i(fetch_req),
      .desc_rsp_valid_o(fetch_rsp_valid),
      .desc_rsp_ready_i(fetch_rsp_ready),
      .desc_rsp_o(fetch_rsp),
      .job_ctx_i(job_ctx),
      .job_start_i(job_start),
      .job_stop_i(job_stop),
      .job_halt_i(job_halt),
      .load_valid_i(load_valid),
      .load_ready_o(load_ready),
      .load_i(load),
      .load_done_valid_o(load_done_valid),
      .load_done_o(load_done),
      .read_fail_valid_o(read_fail_valid),
      .read_fail_index_o(read_fail_index),
      .spad_wr_valid_o(spad_wr_valid),
      .spad_wr_ready_i(spad_wr_ready),
      .spad_wr_o(spad_wr),
      .ptr_req_valid_i(ptr_req_valid),
      .ptr_req_ready_o(ptr_req_ready),
      .ptr_req_i(ptr_req),
      .ptr_rsp_valid_o(ptr_rsp_valid),
      .ptr_rsp_o(ptr_rsp),
      .mark_valid_i(mark_valid),
      .mark_ready_o(mark_ready),
      .mark_row_i(mark_row),
      .bad_rows_o(bad_rows),
      .bad_count_o(bad_count),
      .located_rows_o(located_rows),
      .idle_o(rdma_idle)
  );

  // ev_wdma
  logic beat_valid;
  logic beat_ready;
  row_beat_t beat;
  logic spad_rd_req_valid;
  logic spad_rd_req_ready;
  spad_rd_req_t spad_rd_req;
  logic spad_rd_rsp_valid;
  logic spad_rd_rsp_ready;
  spad_rd_rsp_t spad_rd_rsp;

  ev_wdma #(
      .Cfg(Cfg),
      .XformRunBeats(XformRunBeats),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .write_cmd_t(write_cmd_t),
      .write_done_t(write_done_t),
      .row_beat_t(row_beat_t),
      .spad_rd_req_t(spad_rd_req_t),
      .spad_rd_rsp_t(spad_rd_rsp_t),
      .status_beat_t(status_beat_t)
  ) u_wdma (
      .clk_i(gate_clk[ev_pkg::GateWdma]),
      .rst_ni(rst_n),
      .m_axi_req_o(wdma_axi_req),
      .m_axi_rsp_i(m_axi_rsp_i),
      .write_valid_i(write_valid),
      .write_ready_o(write_ready),
      .write_i(write),
      .write_done_valid_o(write_done_valid),
      .write_done_o(write_done),
      .write_fail_valid_o(write_fail_valid),
      .write_fail_index_o(write_fail_index),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i(beat),
      .spad_rd_req_valid_o(spad_rd_req_valid),
      .spad_rd_req_ready_i(spad_rd_req_ready),
      .spad_rd_req_o(spad_rd_req),
      .spad_rd_rsp_valid_i(spad_rd_rsp_valid),
      .spad_rd_rsp_ready_o(spad_rd_rsp_ready),
      .spad_rd_rsp_i(spad_rd_rsp),
      .status_valid_i(status_valid),
      .status_ready_o(status_ready),
      .status_i(status),
      .cpl_req_valid_i(cpl_req_valid),
      .cpl_req_ready_o(cpl_req_ready),
      .cpl_req_i(cpl_req),
      .cpl_rsp_valid_o(cpl_rsp_valid),
      .cpl_rsp_ready_i(cpl_rsp_ready),
      .cpl_rsp_o(cpl_rsp),
      .ptr_req_valid_o(ptr_req_valid),
      .ptr_req_ready_i(ptr_req_ready),
      .ptr_req_o(ptr_req),
      .ptr_rsp_valid_i(ptr_rsp_valid),
      .ptr_rsp_i(ptr_rsp),
      .job_ctx_i(job_ctx),
      .job_start_i(job_start),
      .job_stop_i(write_stop),
      .job_halt_i(write_halt),
      .data_written_o(wdma_data_written),
      .idle_o(wdma_idle)
  );

  // ev_spad, its array port behind ev_fix
  logic xf_spad_req_valid;
  arr_req_t xf_spad_req;
  logic spad_req_valid;
  arr_req_t spad_req;
  arr_rsp_t spad_rsp;

  ev_spad #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .spad_wr_t(spad_wr_t),
      .spad_rd_req_t(spad_rd_req_t),
      .spad_rd_rsp_t(spad_rd_rsp_t)
  ) u_spad (
      .clk_i(gate_clk[ev_pkg::GateSpad]),
      .rst_ni(rst_n),
      .array_half_i(array_half),
      .arr_req_valid_i(spad_req_valid),
      .arr_req_i(spad_req),
      .arr_rsp_o(spad_rsp),
      .dma_wr_valid_i(spad_wr_valid),
      .dma_wr_ready_o(spad_wr_ready),
      .dma_wr_i(spad_wr),
      .dma_rd_req_valid_i(spad_rd_req_valid),
      .dma_rd_req_ready_o(spad_rd_req_ready),
      .dma_rd_req_i(spad_rd_req),
      .dma_rd_rsp_valid_o(spad_rd_rsp_valid),
      .dma_rd_rsp_ready_i(spad_rd_rsp_ready),
      .dma_rd_rsp_o(spad_rd_rsp),
      .count_arr_reads_o(count_arr_reads),
      .count_dma_reads_o(count_dma_reads)
  );

  // ev_twid
  logic twid_req_valid;
  twid_req_t twid_req;
  twid_rsp_t twid_rsp;

  ev_twid #(
      .Cfg(Cfg),
      .twid_req_t(twid_req_t),
      .twid_rsp_t(twid_rsp_t)
  ) u_twid (
      .clk_i(gate_clk[ev_pkg::GateTwid]),
      .rst_ni(rst_n),
      .twid_req_valid_i(twid_req_valid),
      .twid_req_i(twid_req),
      .twid_rsp_o(twid_rsp)
  );

  // ev_xform, with the scale port served by ev_loc
  logic scale_req_valid;
  row_t [ev_pkg::AccessSlots-1:0] scale_req_row;
  sym_t [ev_pkg::AccessSlots-1:0] scale_factor;

  ev_xform #(
      .Cfg(Cfg),
      .SpadReadLatency(ev_pkg::SpadReadLatency + FixLatency),
      .SpadWriteLatency(ev_pkg::SpadWriteLatency + FixLatency),
      .BufReadLatency(ev_pkg::SpadReadLatency + ev_pkg::BufReqLatency + ev_pkg::BufRspLatency),
      .BufWriteLatency(ev_pkg::SpadWriteLatency + ev_pkg::BufReqLatency),
      .XformRunBeats(XformRunBeats),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .row_beat_t(row_beat_t),
      .twid_req_t(twid_req_t),
      .twid_rsp_t(twid_rsp_t),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t)
  ) u_xform (
      .clk_i(gate_clk[ev_pkg::GateXform]),
      .rst_ni(rst_n),
      .pass_valid_i(pass_valid),
      .pass_ready_o(pass_ready),
      .pass_i(pass),
      .pass_done_valid_o(pass_done_valid),
      .pass_done_o(pass_done),
      .spad_req_valid_o(xf_spad_req_valid),
      .spad_req_o(xf_spad_req),
      .spad_rsp_i(spad_rsp),
      .pbuf_req_valid_o(pbuf_req_valid),
      .pbuf_req_o(pbuf_req),
      .pbuf_rsp_i(pbuf_rsp),
      .twid_req_valid_o(twid_req_valid),
      .twid_req_o(twid_req),
      .twid_rsp_i(twid_rsp),
      .scale_req_valid_o(scale_req_valid),
      .scale_req_row_o(scale_req_row),
      .scale_factor_i(scale_factor),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_o(beat),
      .bad_rows_i(bad_rows),
      .busy_o(xform_busy)
  );

  // ev_fix
  logic forney_req_valid;
  row_t [ev_pkg::AccessSlots-1:0] forney_req_row;
  sym_t [ev_pkg::AccessSlots-1:0] forney_factor;

  ev_fix #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .fix_cfg_t(fix_cfg_t),
      .fix_result_t(fix_result_t)
  ) u_fix (
      .clk_i(gate_clk[ev_pkg::GateFix]),
      .rst_ni(rst_n),
      .cfg_i(fix_cfg),
      .clear_i(fix_clear),
      .xf_req_valid_i(xf_spad_req_valid),
      .xf_req_i(xf_spad_req),
      .spad_req_valid_o(spad_req_valid),
      .spad_req_o(spad_req),
      .buf_req_valid_i(pbuf_req_valid),
      .buf_req_i(pbuf_req),
      .forney_req_valid_o(forney_req_valid),
      .forney_req_row_o(forney_req_row),
      .forney_factor_i(forney_factor),
      .bad_rows_i(bad_rows),
      .result_o(fix_result),
      .busy_o(fix_busy)
  );

  // ev_loc
  ev_loc #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t),
      .loc_cmd_t(loc_cmd_t),
      .loc_done_t(loc_done_t)
  ) u_loc (
      .clk_i(gate_clk[ev_pkg::GateLoc]),
      .rst_ni(rst_n),
      .cmd_valid_i(loc_cmd_valid),
      .cmd_ready_o(loc_cmd_ready),
      .cmd_i(loc_cmd),
      .done_valid_o(loc_done_valid),
      .done_o(loc_done),
      .bad_rows_i(bad_rows),
      .bad_count_i(bad_count),
      .pass_valid_o(loc_pass_valid),
      .pass_ready_i(loc_pass_ready),
      .pass_o(loc_pass),
      .pass_done_valid_i(loc_pass_done_valid),
      .pass_done_i(loc_pass_done),
      .buf_req_valid_i(loc_buf_req_valid),
      .buf_req_i(loc_buf_req),
      .buf_rsp_o(loc_buf_rsp),
      .scale_req_valid_i(scale_req_valid),
      .scale_req_row_i(scale_req_row),
      .scale_factor_o(scale_factor),
      .forney_req_valid_i(forney_req_valid),
      .forney_req_row_i(forney_req_row),
      .forney_factor_o(forney_factor),
      .kes_coef_valid_i(loc_coef_valid),
      .kes_coef_ready_o(loc_coef_ready),
      .kes_coef_i(loc_coef),
      .kes_coef_last_i(loc_coef_last),
      .mark_valid_o(mark_valid),
      .mark_ready_i(mark_ready),
      .mark_row_o(mark_row),
      .busy_o(loc_busy)
  );

  // ev_kes
  ev_kes #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t),
      .kes_cmd_t(kes_cmd_t),
      .kes_done_t(kes_done_t)
  ) u_kes (
      .clk_i(gate_clk[ev_pkg::GateKes]),
      .rst_ni(rst_n),
      .cmd_valid_i(kes_cmd_valid),
      .cmd_ready_o(kes_cmd_ready),
      .cmd_i(kes_cmd),
      .stop_i(kes_stop),
      .coef_valid_i(kes_coef_valid),
      .coef_ready_o(kes_coef_ready),
      .coef_i(kes_coef),
      .coef_last_i(kes_coef_last),
      .done_valid_o(kes_done_valid),
      .done_o(kes_done),
      .pass_valid_o(kes_pass_valid),
      .pass_ready_i(kes_pass_ready),
      .pass_o(kes_pass),
      .pass_done_valid_i(kes_pass_done_valid),
      .pass_done_i(kes_pass_done),
      .buf_req_valid_i(kes_buf_req_valid),
      .buf_req_i(kes_buf_req),
      .buf_rsp_o(kes_buf_rsp),
      .loc_coef_valid_o(loc_coef_valid),
      .loc_coef_ready_i(loc_coef_ready),
      .loc_coef_o(loc_coef),
      .loc_coef_last_o(loc_coef_last),
      .busy_o(kes_busy)
  );

  // Activity of each gated unit: its own busy state or a valid toward it, in the same cycle
  always_comb begin
    unit_active = '0;
    unit_active[ev_pkg::GateRdma] = !rdma_idle || fetch_req_valid || load_valid ||
        ptr_req_valid || mark_valid || m_axi_rsp_i.r_valid || job_start || job_stop;
    unit_active[ev_pkg::GateWdma] = !wdma_idle || write_valid || beat_valid || status_valid ||
        cpl_req_valid || spad_rd_rsp_valid || ptr_rsp_valid || m_axi_rsp_i.b_valid ||
        job_start || write_stop || write_halt;
    // ev_spad pops its read-data FIFO on ev_wdma's ready, so it must run while the FIFO
    // holds data, however long ev_wdma stalls
    unit_active[ev_pkg::GateSpad] = spad_req_valid || spad_wr_valid || spad_rd_req_valid ||
        spad_rd_rsp_valid;
    unit_active[ev_pkg::GateTwid] = twid_req_valid;
    unit_active[ev_pkg::GateXform] = xform_busy || pass_valid;
    unit_active[ev_pkg::GateSeq] = !seq_idle || job_valid || job_abort || load_done_valid ||
        read_fail_valid ||
        write_done_valid || write_fail_valid || pass_done_valid || loc_done_valid ||
        kes_done_valid || loc_pass_valid || kes_pass_valid || pbuf_req_valid;
    unit_active[ev_pkg::GateLoc] = loc_busy || loc_cmd_valid || loc_coef_valid ||
        scale_req_valid || forney_req_valid || loc_buf_req_valid;
    unit_active[ev_pkg::GateKes] = kes_busy || kes_cmd_valid || kes_coef_valid ||
        kes_buf_req_valid || kes_stop;
    unit_active[ev_pkg::GateFix] = fix_busy || xf_spad_req_valid || pbuf_req_valid || fix_clear;
  end

  // An access is pending from its VALID on, and ev_csr only counts what its port holds
  assign csr_axil_pending = csr_axil_held || s_axil_req_i.aw_valid || s_axil_req_i.w_valid ||
      s_axil_req_i.ar_valid;

  ev_pwr #(
      .Cfg(Cfg)
  ) u_pwr (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .unit_active_i(unit_active),
      .csr_runnable_i(csr_runnable),
      .csr_busy_i(csr_busy),
      .csr_axil_pending_i(csr_axil_pending),
      .axil_awvalid_i(s_axil_req_i.aw_valid),
      .axil_arvalid_i(s_axil_req_i.ar_valid),
      .axi_outstanding_i(!rdma_idle || !wdma_idle),
      .gate_en_o(gate_en),
      .csr_hold_o(csr_hold),
      .csr_irq_flush_o(csr_irq_flush),
      .qreqn_i(qreqn_i),
      .qacceptn_o(qacceptn_o),
      .qdeny_o(qdeny_o),
      .qactive_o(qactive_o)
  );

  // AXI4 manager: reads from ev_rdma, writes from ev_wdma. Every VALID and READY is held low
  // while the synchronized reset is asserted, whatever the units drive.
  always_comb begin
    m_axi_req_o = '0;
    m_axi_req_o.ar = rdma_axi_req.ar;
    m_axi_req_o.ar_valid = rdma_axi_req.ar_valid && rst_n;
    m_axi_req_o.r_ready = rdma_axi_req.r_ready && rst_n;
    m_axi_req_o.aw = wdma_axi_req.aw;
    m_axi_req_o.aw_valid = wdma_axi_req.aw_valid && rst_n;
    m_axi_req_o.w = wdma_axi_req.w;
    m_axi_req_o.w_valid = wdma_axi_req.w_valid && rst_n;
    m_axi_req_o.b_ready = wdma_axi_req.b_ready && rst_n;
  end

  // AXI4-Lite subordinate
  always_comb begin
    s_axil_rsp_o = csr_axil_rsp;
    s_axil_rsp_o.aw_ready = csr_axil_rsp.aw_ready && rst_n;
    s_axil_rsp_o.w_ready = csr_axil_rsp.w_ready && rst_n;
    s_axil_rsp_o.b_valid = csr_axil_rsp.b_valid && rst_n;
    s_axil_rsp_o.ar_ready = csr_axil_rsp.ar_ready && rst_n;
    s_axil_rsp_o.r_valid = csr_axil_rsp.r_valid && rst_n;
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_n)
      m_axi_req_o.ar_valid && !m_axi_rsp_i.ar_ready |=> m_axi_req_o.ar_valid &&
      $stable(
      m_axi_req_o.ar
  ))
  else $error("ev_top: AR dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_n)
      m_axi_req_o.aw_valid && !m_axi_rsp_i.aw_ready |=> m_axi_req_o.aw_valid &&
      $stable(
      m_axi_req_o.aw
  ))
  else $error("ev_top: AW dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_n)
      m_axi_req_o.w_valid && !m_axi_rsp_i.w_ready |=> m_axi_req_o.w_valid &&
      $stable(
      m_axi_req_o.w
  ))
  else $error("ev_top: W dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_n)
      s_axil_rsp_o.b_valid && !s_axil_req_i.b_ready |=> s_axil_rsp_o.b_valid)
  else $error("ev_top: AXI4-Lite B dropped before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_n)
      s_axil_rsp_o.r_valid && !s_axil_req_i.r_ready |=> s_axil_rsp_o.r_valid &&
      $stable(
      s_axil_rsp_o.r
  ))
  else $error("ev_top: AXI4-Lite R dropped or changed before it was taken");

  // A job is open in the DMA units from job_start to its end record
  logic job_open_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) job_open_q <= 1'b0;
    else if (job_start) job_open_q <= 1'b1;
    else if (job_end_valid && job_end_ready) job_open_q <= 1'b0;
  end

  // Clock gating, checked on each unit's own ports rather than on unit_active, so that a
  // valid left out of the activity terms shows here. No valid may reach a unit whose
  // enable is low, and no handshake or pulse of its own outputs may happen then, since a
  // gated unit would miss the one and repeat the other.
  // verilog_format: off
  rdma_gated_in_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      fetch_req_valid || load_valid || ptr_req_valid || mark_valid || m_axi_rsp_i.r_valid ||
      job_start || job_stop |-> gate_en[ev_pkg::GateRdma])
  else $error("ev_top: a valid reaches ev_rdma with its clock gated");
  rdma_gated_out_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      (fetch_rsp_valid && fetch_rsp_ready) || load_done_valid || read_fail_valid ||
      (spad_wr_valid && spad_wr_ready) ||
      ptr_rsp_valid || (m_axi_req_o.ar_valid && m_axi_rsp_i.ar_ready) ||
      (m_axi_rsp_i.r_valid && m_axi_req_o.r_ready) |-> gate_en[ev_pkg::GateRdma])
  else $error("ev_top: an ev_rdma output moves with its clock gated");

  wdma_gated_in_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      write_valid || beat_valid || status_valid || cpl_req_valid || spad_rd_rsp_valid ||
      ptr_rsp_valid || m_axi_rsp_i.b_valid || job_start || write_stop || write_halt |->
      gate_en[ev_pkg::GateWdma])
  else $error("ev_top: a valid reaches ev_wdma with its clock gated");
  wdma_gated_out_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      (cpl_rsp_valid && cpl_rsp_ready) || write_done_valid || write_fail_valid ||
      (spad_rd_req_valid && spad_rd_req_ready) || (ptr_req_valid && ptr_req_ready) ||
      (m_axi_req_o.aw_valid && m_axi_rsp_i.aw_ready) ||
      (m_axi_req_o.w_valid && m_axi_rsp_i.w_ready) ||
      (m_axi_rsp_i.b_valid && m_axi_req_o.b_ready) |-> gate_en[ev_pkg::GateWdma])
  else $error("ev_top: an ev_wdma output moves with its clock gated");

  spad_gated_in_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      spad_req_valid || spad_wr_valid || spad_rd_req_valid |-> gate_en[ev_pkg::GateSpad])
  else $error("ev_top: a valid reaches ev_spad with its clock gated");
  spad_gated_out_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      spad_rd_rsp_valid && spad_rd_rsp_ready |-> gate_en[ev_pkg::GateSpad])
  else $error("ev_top: an ev_spad output moves with its clock gated");

  twid_gated_in_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      twid_req_valid |-> gate_en[ev_pkg::GateTwid])
  else $error("ev_top: a valid reaches ev_twid with its clock gated");

  xform_gated_in_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      pass_valid |-> gate_en[ev_pkg::GateXform])
  else $error("ev_top: a valid reaches ev_xform with its clock gated");
  xform_gated_out_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      pass_done_valid || xf_spad_req_valid || pbuf_req_valid || twid_req_valid ||
      scale_req_valid || (beat_valid && beat_ready) |-> gate_en[ev_pkg::GateXform])
  else $error("ev_top: an ev_xform output moves with its clock gated");

  seq_gated_in_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      job_valid || job_abort || load_done_valid || read_fail_valid || write_done_valid ||
      write_fail_valid ||
      pass_done_valid || pbuf_req_valid || loc_pass_valid || kes_pass_valid || loc_done_valid ||
      kes_done_valid |-> gate_en[ev_pkg::GateSeq])
  else $error("ev_top: a valid reaches ev_seq with its clock gated");
  seq_gated_out_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      (job_end_valid && job_end_ready) || (load_valid && load_ready) ||
      (write_valid && write_ready) || (status_valid && status_ready) ||
      (pass_valid && pass_ready) || (loc_cmd_valid && loc_cmd_ready) ||
      (kes_cmd_valid && kes_cmd_ready) || (kes_coef_valid && kes_coef_ready) ||
      loc_pass_done_valid || kes_pass_done_valid || loc_buf_req_valid || kes_buf_req_valid ||
      job_start || job_stop || fix_clear |-> gate_en[ev_pkg::GateSeq])
  else $error("ev_top: an ev_seq output moves with its clock gated");

  loc_gated_in_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      loc_cmd_valid || loc_coef_valid || loc_pass_done_valid || loc_buf_req_valid ||
      scale_req_valid || forney_req_valid |-> gate_en[ev_pkg::GateLoc])
  else $error("ev_top: a valid reaches ev_loc with its clock gated");
  loc_gated_out_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      loc_done_valid || (loc_pass_valid && loc_pass_ready) || (mark_valid && mark_ready)
      |-> gate_en[ev_pkg::GateLoc])
  else $error("ev_top: an ev_loc output moves with its clock gated");

  kes_gated_in_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      kes_cmd_valid || kes_coef_valid || kes_pass_done_valid || kes_buf_req_valid || kes_stop
      |-> gate_en[ev_pkg::GateKes])
  else $error("ev_top: a valid reaches ev_kes with its clock gated");
  kes_gated_out_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      kes_done_valid || (kes_pass_valid && kes_pass_ready) || (loc_coef_valid && loc_coef_ready)
      |-> gate_en[ev_pkg::GateKes])
  else $error("ev_top: an ev_kes output moves with its clock gated");

  fix_gated_in_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      xf_spad_req_valid || pbuf_req_valid || fix_clear |-> gate_en[ev_pkg::GateFix])
  else $error("ev_top: a valid reaches ev_fix with its clock gated");
  fix_gated_out_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      spad_req_valid || forney_req_valid |-> gate_en[ev_pkg::GateFix])
  else $error("ev_top: an ev_fix output moves with its clock gated");

  // Level inputs. ev_seq registers the erasure count and ev_fix's busy in every cycle, so
  // neither may change while its clock is gated.
  seq_levels_gated_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      !gate_en[ev_pkg::GateSeq] |-> $stable(bad_count) && $stable(fix_busy))
  else $error("ev_top: the erasure count or ev_fix's busy changed with ev_seq's clock gated");

  // Both DMA units register the job context in every cycle and first use it after
  // job_start, which wakes them. Between jobs it may change with their clocks gated, but
  // not while a job is open.
  rdma_context_gated_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      job_open_q && !gate_en[ev_pkg::GateRdma] |-> $stable(job_ctx))
  else $error("ev_top: the job context changed in a job with ev_rdma's clock gated");
  wdma_context_gated_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      job_open_q && !gate_en[ev_pkg::GateWdma] |-> $stable(job_ctx))
  else $error("ev_top: the job context changed in a job with ev_wdma's clock gated");

  // ev_fix reads its configuration without a register, from the request that wakes it
  // until its pipeline is empty, so the configuration must settle before that request
  fix_config_settled_a : assert property (@(posedge clk_i) disable iff (!rst_n)
      fix_busy || xf_spad_req_valid || (pbuf_req_valid && pbuf_req.write) |-> $stable(fix_cfg))
  else $error("ev_top: ev_fix's configuration changed under a request");
  // verilog_format: on
`endif

endmodule
