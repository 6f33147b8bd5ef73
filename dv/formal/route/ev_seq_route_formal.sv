// ev_seq_route with three owners offering at once, every input free, small payloads

module ev_seq_route_formal (
    input logic                      clk_i,
    input logic                      rst_ni,
    input ev_pkg::pass_owner_e       owner_i,
    input logic                      seq_pass_valid_i,
    input logic                      loc_pass_valid_i,
    input logic                      kes_pass_valid_i,
    input logic                [3:0] seq_tag_i,
    input logic                [3:0] loc_tag_i,
    input logic                [3:0] kes_tag_i,
    input ev_pkg::xf_buffer_e        seq_buffer_i,
    input ev_pkg::xf_buffer_e        loc_buffer_i,
    input ev_pkg::xf_buffer_e        kes_buffer_i,
    input ev_pkg::fix_mode_e         seq_fix_mode_i,
    input logic                [1:0] seq_fix_arg_i,
    input logic                      pass_ready_i,
    input logic                      pass_done_valid_i,
    input logic                      pass_done_i,
    input logic                      fix_busy_i,
    input logic                      xf_buf_req_valid_i,
    input logic                [3:0] xf_buf_req_i,
    input logic                [3:0] pbuf_rsp_i,
    input logic                [3:0] loc_buf_rsp_i,
    input logic                [3:0] kes_buf_rsp_i,
    input logic                      coef_req_valid_i,
    input logic                [3:0] coef_req_i
);

  typedef struct packed {
    ev_pkg::xf_buffer_e buffer;
    logic [3:0] tag;
  } pass_t;

  typedef struct packed {
    ev_pkg::fix_mode_e mode;
    logic [1:0] arg;
  } fix_cfg_t;

  typedef logic [3:0] word_t;

  pass_t    seq_pass;
  pass_t    loc_pass;
  pass_t    kes_pass;
  fix_cfg_t seq_fix_cfg;
  logic     seq_pass_ready;
  logic     loc_pass_ready;
  logic     kes_pass_ready;
  logic     seq_pass_done_valid;
  logic     loc_pass_done_valid;
  logic     kes_pass_done_valid;
  logic     pass_valid;
  pass_t    pass;
  fix_cfg_t fix_cfg;
  word_t    xf_buf_rsp;
  logic     pbuf_req_valid;
  word_t    pbuf_req;
  logic     loc_buf_req_valid;
  word_t    loc_buf_req;
  logic     kes_buf_req_valid;
  word_t    kes_buf_req;
  logic     in_flight;
  logic     ext_pass_done;

  assign seq_pass = '{buffer: seq_buffer_i, tag: seq_tag_i};
  assign loc_pass = '{buffer: loc_buffer_i, tag: loc_tag_i};
  assign kes_pass = '{buffer: kes_buffer_i, tag: kes_tag_i};
  assign seq_fix_cfg = '{mode: seq_fix_mode_i, arg: seq_fix_arg_i};

  ev_seq_route #(
      .arr_req_t  (word_t),
      .arr_rsp_t  (word_t),
      .pass_t     (pass_t),
      .pass_done_t(logic),
      .fix_cfg_t  (fix_cfg_t)
  ) u_route (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .owner_i              (owner_i),
      .seq_pass_valid_i     (seq_pass_valid_i),
      .seq_pass_ready_o     (seq_pass_ready),
      .seq_pass_i           (seq_pass),
      .seq_fix_cfg_i        (seq_fix_cfg),
      .seq_pass_done_valid_o(seq_pass_done_valid),
      .loc_pass_valid_i     (loc_pass_valid_i),
      .loc_pass_ready_o     (loc_pass_ready),
      .loc_pass_i           (loc_pass),
      .loc_pass_done_valid_o(loc_pass_done_valid),
      .kes_pass_valid_i     (kes_pass_valid_i),
      .kes_pass_ready_o     (kes_pass_ready),
      .kes_pass_i           (kes_pass),
      .kes_pass_done_valid_o(kes_pass_done_valid),
      .pass_done_i          (pass_done_i),
      .ext_pass_done_o      (ext_pass_done),
      .pass_valid_o         (pass_valid),
      .pass_ready_i         (pass_ready_i),
      .pass_o               (pass),
      .pass_done_valid_i    (pass_done_valid_i),
      .fix_busy_i           (fix_busy_i),
      .fix_cfg_o            (fix_cfg),
      .xf_buf_req_valid_i   (xf_buf_req_valid_i),
      .xf_buf_req_i         (xf_buf_req_i),
      .xf_buf_rsp_o         (xf_buf_rsp),
      .pbuf_req_valid_o     (pbuf_req_valid),
      .pbuf_req_o           (pbuf_req),
      .pbuf_rsp_i           (pbuf_rsp_i),
      .loc_buf_req_valid_o  (loc_buf_req_valid),
      .loc_buf_req_o        (loc_buf_req),
      .loc_buf_rsp_i        (loc_buf_rsp_i),
      .kes_buf_req_valid_o  (kes_buf_req_valid),
      .kes_buf_req_o        (kes_buf_req),
      .kes_buf_rsp_i        (kes_buf_rsp_i),
      .coef_req_valid_i     (coef_req_valid_i),
      .coef_req_i           (coef_req_i),
      .in_flight_o          (in_flight)
  );

  ev_seq_route_props #(
      .PassBits($bits(pass_t)),
      .ReqBits ($bits(word_t)),
      .RspBits ($bits(word_t)),
      .DoneBits(1)
  ) u_props (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .owner_i              (owner_i),
      .seq_pass_valid_i     (seq_pass_valid_i),
      .seq_pass_ready_o     (seq_pass_ready),
      .seq_pass_i           (seq_pass),
      .seq_buffer_i         (seq_pass.buffer),
      .seq_pass_done_valid_o(seq_pass_done_valid),
      .loc_pass_valid_i     (loc_pass_valid_i),
      .loc_pass_ready_o     (loc_pass_ready),
      .loc_pass_i           (loc_pass),
      .loc_buffer_i         (loc_pass.buffer),
      .loc_pass_done_valid_o(loc_pass_done_valid),
      .kes_pass_valid_i     (kes_pass_valid_i),
      .kes_pass_ready_o     (kes_pass_ready),
      .kes_pass_i           (kes_pass),
      .kes_buffer_i         (kes_pass.buffer),
      .kes_pass_done_valid_o(kes_pass_done_valid),
      .pass_valid_o         (pass_valid),
      .pass_ready_i         (pass_ready_i),
      .pass_o               (pass),
      .pass_done_valid_i    (pass_done_valid_i),
      .pass_done_i          (pass_done_i),
      .ext_pass_done_o      (ext_pass_done),
      .xf_buf_req_valid_i   (xf_buf_req_valid_i),
      .xf_buf_req_i         (xf_buf_req_i),
      .xf_buf_rsp_o         (xf_buf_rsp),
      .pbuf_req_valid_o     (pbuf_req_valid),
      .pbuf_req_o           (pbuf_req),
      .pbuf_rsp_i           (pbuf_rsp_i),
      .loc_buf_req_valid_o  (loc_buf_req_valid),
      .loc_buf_req_o        (loc_buf_req),
      .loc_buf_rsp_i        (loc_buf_rsp_i),
      .kes_buf_req_valid_o  (kes_buf_req_valid),
      .kes_buf_req_o        (kes_buf_req),
      .kes_buf_rsp_i        (kes_buf_rsp_i),
      .coef_req_valid_i     (coef_req_valid_i),
      .in_flight_o          (in_flight)
  );

endmodule
