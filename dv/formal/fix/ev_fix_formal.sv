// ev_fix of the default build with every input free, and when busy_o may be high

module ev_fix_formal
  import ev_fix_formal_pkg::*;
(
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input fix_cfg_t                                           cfg_i,
    input logic                                               clear_i,
    input logic                                               xf_req_valid_i,
    input arr_req_t                                           xf_req_i,
    input logic                                               buf_req_valid_i,
    input arr_req_t                                           buf_req_i,
    input logic     [ev_pkg::AccessSlots-1:0][EvSymWidth-1:0] forney_factor_i,
    input logic     [  (1 << EvRowWidth)-1:0]                 bad_rows_i
);

  localparam int unsigned FixLatency = ev_pkg::FixLatency;

  logic                                                  spad_req_valid;
  arr_req_t                                              spad_req;
  logic                                                  forney_req_valid;
  logic        [ev_pkg::AccessSlots-1:0][EvRowWidth-1:0] forney_req_row;
  fix_result_t                                           result;
  logic                                                  busy;

  ev_fix #(
      .Cfg         (ev_pkg::EvCfgDefault),
      .arr_req_t   (arr_req_t),
      .arr_rsp_t   (arr_rsp_t),
      .fix_cfg_t   (fix_cfg_t),
      .fix_result_t(fix_result_t)
  ) u_fix (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .clear_i           (clear_i),
      .xf_req_valid_i    (xf_req_valid_i),
      .xf_req_i          (xf_req_i),
      .spad_req_valid_o  (spad_req_valid),
      .spad_req_o        (spad_req),
      .buf_req_valid_i   (buf_req_valid_i),
      .buf_req_i         (buf_req_i),
      .forney_req_valid_o(forney_req_valid),
      .forney_req_row_o  (forney_req_row),
      .forney_factor_i   (forney_factor_i),
      .bad_rows_i        (bad_rows_i),
      .result_o          (result),
      .busy_o            (busy)
  );

  // A request is an array request of ev_xform or a buffer-port write that the check watches
  logic request;
  assign request = xf_req_valid_i ||
      (buf_req_valid_i && buf_req_i.write && cfg_i.mode == ev_pkg::FixCheck);

  // Cycles since the last request, saturating
  localparam int unsigned QuietWidth = $clog2(FixLatency + 1) + 1;
  localparam logic [QuietWidth-1:0] QuietMax = '1;

  logic [QuietWidth-1:0] quiet_q;
  logic                  busy_prev_q;
  logic                  request_prev_q;
  logic                  xf_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= QuietMax;
      busy_prev_q <= 1'b0;
      request_prev_q <= 1'b0;
      xf_prev_q <= 1'b0;
    end else begin
      if (request) quiet_q <= '0;
      else if (quiet_q != QuietMax) quiet_q <= quiet_q + 1'b1;
      busy_prev_q <= busy;
      request_prev_q <= request;
      xf_prev_q <= xf_req_valid_i;
    end
  end

  // verilog_format: off
`ifdef FORMAL
  // Reset for the first cycle, then free
  logic formal_started = 1'b0;
  always_ff @(posedge clk_i) formal_started <= 1'b1;
  always_comb begin
    if (!formal_started) assume (!rst_ni);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && formal_started) begin
      busy_rise : assert (!busy || busy_prev_q || request_prev_q);
      busy_recent : assert (!busy || 32'(quiet_q) < FixLatency);

      cover_xf_busy : cover (busy && !busy_prev_q && xf_prev_q);
      cover_check_busy : cover (busy && !busy_prev_q && request_prev_q && !xf_prev_q);
      cover_busy_last : cover (busy && 32'(quiet_q) == FixLatency - 1);
      cover_idle_again : cover (!busy && busy_prev_q);
    end
  end
`endif
  // verilog_format: on

endmodule
