// ev_wdma with every input free, and the stop, record and shard-error checks at its ports

module ev_wdma_formal
  import ev_dma_tb_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input ev_pkg::axi_rsp_t        m_axi_rsp_i,
    input logic                    write_valid_i,
    input write_cmd_t              write_i,
    input logic                    beat_valid_i,
    input row_beat_t               beat_i,
    input logic                    spad_rd_req_ready_i,
    input logic                    spad_rd_rsp_valid_i,
    input spad_rd_rsp_t            spad_rd_rsp_i,
    input logic                    status_valid_i,
    input status_beat_t            status_i,
    input logic                    cpl_req_valid_i,
    input ev_pkg::cpl_write_req_t  cpl_req_i,
    input logic                    cpl_rsp_ready_i,
    input logic                    ptr_req_ready_i,
    input logic                    ptr_rsp_valid_i,
    input ev_pkg::ptr_lookup_rsp_t ptr_rsp_i,
    input ev_pkg::job_ctx_t        job_ctx_i,
    input logic                    job_start_i,
    input logic                    job_stop_i
);

  ev_pkg::axi_req_t        m_axi_req;
  logic                    write_ready;
  logic                    write_done_valid;
  write_done_t             write_done;
  logic                    beat_ready;
  logic                    spad_rd_req_valid;
  spad_rd_req_t            spad_rd_req;
  logic                    spad_rd_rsp_ready;
  logic                    status_ready;
  logic                    cpl_req_ready;
  logic                    cpl_rsp_valid;
  ev_pkg::cpl_write_rsp_t  cpl_rsp;
  logic                    ptr_req_valid;
  ev_pkg::ptr_lookup_req_t ptr_req;
  logic                    data_written;
  logic                    idle;

  // Shard and status bytes are zero, so their data paths drop out of the proof. Only
  // record_data reads data, and the other checks never depend on it.
  row_beat_t               beat;
  spad_rd_rsp_t            spad_rd_rsp;
  status_beat_t            status;

  always_comb begin
    beat = beat_i;
    beat.data = '0;
    spad_rd_rsp = spad_rd_rsp_i;
    spad_rd_rsp.data = '0;
    status = status_i;
    status.bytes = '0;
  end

  logic        write_fail_valid;
  logic [15:0] write_fail_index;

  // Read apart from this file with the unit's own assertions left out
  ev_wdma_lint u_wdma (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .m_axi_req_o        (m_axi_req),
      .m_axi_rsp_i        (m_axi_rsp_i),
      .write_valid_i      (write_valid_i),
      .write_ready_o      (write_ready),
      .write_i            (write_i),
      .write_done_valid_o (write_done_valid),
      .write_done_o       (write_done),
      .write_fail_valid_o (write_fail_valid),
      .write_fail_index_o (write_fail_index),
      .beat_valid_i       (beat_valid_i),
      .beat_ready_o       (beat_ready),
      .beat_i             (beat),
      .spad_rd_req_valid_o(spad_rd_req_valid),
      .spad_rd_req_ready_i(spad_rd_req_ready_i),
      .spad_rd_req_o      (spad_rd_req),
      .spad_rd_rsp_valid_i(spad_rd_rsp_valid_i),
      .spad_rd_rsp_ready_o(spad_rd_rsp_ready),
      .spad_rd_rsp_i      (spad_rd_rsp),
      .status_valid_i     (status_valid_i),
      .status_ready_o     (status_ready),
      .status_i           (status),
      .cpl_req_valid_i    (cpl_req_valid_i),
      .cpl_req_ready_o    (cpl_req_ready),
      .cpl_req_i          (cpl_req_i),
      .cpl_rsp_valid_o    (cpl_rsp_valid),
      .cpl_rsp_ready_i    (cpl_rsp_ready_i),
      .cpl_rsp_o          (cpl_rsp),
      .ptr_req_valid_o    (ptr_req_valid),
      .ptr_req_ready_i    (ptr_req_ready_i),
      .ptr_req_o          (ptr_req),
      .ptr_rsp_valid_i    (ptr_rsp_valid_i),
      .ptr_rsp_i          (ptr_rsp_i),
      .job_ctx_i          (job_ctx_i),
      .job_start_i        (job_start_i),
      .job_stop_i         (job_stop_i),
      // The halt level takes the cancel path of job_stop_i, which the proofs drive
      .job_halt_i         (1'b0),
      .data_written_o     (data_written),
      .idle_o             (idle)
  );

`ifdef FORMAL
  // Shards below 2^61, the status array between 2^62 and 2^62 + 2^61 and records above
  // 2^63, so that the checks can tell the three kinds of write apart by address
  always_comb begin
    assume (ptr_rsp_i.addr[ev_pkg::HostAddrWidth-1-:3] == '0);
    assume (job_ctx_i.status_addr[ev_pkg::HostAddrWidth-1-:3] == 3'b010);
    assume (cpl_req_i.addr[ev_pkg::HostAddrWidth-1]);
  end
`endif

  ev_wdma_props u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (job_start_i),
      .job_stop_i     (job_stop_i),
      .idle_o         (idle),
      .write_valid_i  (write_valid_i),
      .write_ready_o  (write_ready),
      .write_status_i (write_i.kind == ev_pkg::WriteStatus),
      .cpl_req_valid_i(cpl_req_valid_i),
      .cpl_req_ready_o(cpl_req_ready),
      .cpl_addr_i     (cpl_req_i.addr),
      .cpl_record_i   (cpl_req_i.record),
      .cpl_rsp_valid_o(cpl_rsp_valid),
      .cpl_rsp_ready_i(cpl_rsp_ready_i),
      .aw_valid_o     (m_axi_req.aw_valid),
      .aw_ready_i     (m_axi_rsp_i.aw_ready),
      .aw_id_o        (m_axi_req.aw.id),
      .aw_addr_o      (m_axi_req.aw.addr),
      .w_valid_o      (m_axi_req.w_valid),
      .w_ready_i      (m_axi_rsp_i.w_ready),
      .w_data_o       (m_axi_req.w.data),
      .w_strb_o       (m_axi_req.w.strb),
      .w_last_o       (m_axi_req.w.last),
      .b_valid_i      (m_axi_rsp_i.b_valid),
      .b_ready_o      (m_axi_req.b_ready),
      .b_id_i         (m_axi_rsp_i.b.id)
  );

  ev_wdma_fail_props u_fail_props (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_start_i       (job_start_i),
      .write_fail_valid_o(write_fail_valid),
      .aw_valid_o        (m_axi_req.aw_valid),
      .aw_ready_i        (m_axi_rsp_i.aw_ready),
      .aw_id_o           (m_axi_req.aw.id),
      .aw_shard_i        (m_axi_req.aw.addr[ev_pkg::HostAddrWidth-1-:2] == '0),
      .b_valid_i         (m_axi_rsp_i.b_valid),
      .b_ready_o         (m_axi_req.b_ready),
      .b_id_i            (m_axi_rsp_i.b.id),
      .b_error_i         (m_axi_rsp_i.b.resp[1])
  );

endmodule
