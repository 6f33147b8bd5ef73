// Stop checks at the ports of every ev_wdma of a simulation build

bind ev_wdma ev_wdma_props u_stop_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .job_start_i    (job_start_i),
    .job_stop_i     (job_stop_i),
    .idle_o         (idle_o),
    .write_valid_i  (write_valid_i),
    .write_ready_o  (write_ready_o),
    .write_status_i (write_i.kind == ev_pkg::WriteStatus),
    .cpl_req_valid_i(cpl_req_valid_i),
    .cpl_req_ready_o(cpl_req_ready_o),
    .cpl_addr_i     (cpl_req_i.addr),
    .cpl_rsp_valid_o(cpl_rsp_valid_o),
    .cpl_rsp_ready_i(cpl_rsp_ready_i),
    .aw_valid_o     (m_axi_req_o.aw_valid),
    .aw_ready_i     (m_axi_rsp_i.aw_ready),
    .aw_id_o        (m_axi_req_o.aw.id),
    .aw_addr_o      (m_axi_req_o.aw.addr),
    .w_valid_o      (m_axi_req_o.w_valid),
    .w_ready_i      (m_axi_rsp_i.w_ready),
    .b_valid_i      (m_axi_rsp_i.b_valid),
    .b_ready_o      (m_axi_req_o.b_ready),
    .b_id_i         (m_axi_rsp_i.b.id)
);
