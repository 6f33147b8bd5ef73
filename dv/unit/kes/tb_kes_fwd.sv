// Pass and buffer-port forwarding in ev_seq's role: one requester (ev_kes) on ev_xform's pass
// port, and the buffer port steered by the buffer of the pass in flight, with the request and
// the answer registered as ev_seq does

module tb_kes_fwd #(
    parameter type arr_req_t = logic,
    parameter type arr_rsp_t = logic,
    parameter type pass_t = logic,
    parameter type pass_done_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic grant_i,

    input  logic       kes_pass_valid_i,
    output logic       kes_pass_ready_o,
    input  pass_t      kes_pass_i,
    output logic       kes_pass_done_valid_o,
    output pass_done_t kes_pass_done_o,

    output logic       xf_pass_valid_o,
    input  logic       xf_pass_ready_i,
    output pass_t      xf_pass_o,
    input  logic       xf_pass_done_valid_i,
    input  pass_done_t xf_pass_done_i,

    input  logic     xf_buf_req_valid_i,
    input  arr_req_t xf_buf_req_i,
    output arr_rsp_t xf_buf_rsp_o,

    output logic     kes_buf_req_valid_o,
    output arr_req_t kes_buf_req_o,
    input  arr_rsp_t kes_buf_rsp_i,

    output logic stray_o
);

  ev_pkg::xf_buffer_e buffer_q;
  logic held_q;

  // A pass waits for the grant, as it would for ev_seq's arbiter
  assign xf_pass_valid_o = kes_pass_valid_i && grant_i;
  assign kes_pass_ready_o = xf_pass_ready_i && grant_i;
  assign xf_pass_o = kes_pass_i;
  assign kes_pass_done_valid_o = xf_pass_done_valid_i;
  assign kes_pass_done_o = xf_pass_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= 1'b0;
      buffer_q <= ev_pkg::BufParity;
    end else if (xf_pass_valid_o && xf_pass_ready_i) begin
      held_q   <= 1'b1;
      buffer_q <= kes_pass_i.buffer;
    end else if (xf_pass_done_valid_i) begin
      held_q <= 1'b0;
    end
  end

  logic kes_req_valid_q;
  arr_req_t kes_req_q;
  arr_rsp_t xf_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) kes_req_valid_q <= 1'b0;
    else kes_req_valid_q <= xf_buf_req_valid_i && held_q && buffer_q == ev_pkg::BufSolver;
  end

  always_ff @(posedge clk_i) begin
    kes_req_q <= xf_buf_req_i;
    xf_rsp_q  <= kes_buf_rsp_i;
  end

  assign kes_buf_req_valid_o = kes_req_valid_q;
  assign kes_buf_req_o = kes_req_q;
  assign xf_buf_rsp_o = xf_rsp_q;
  assign stray_o = xf_buf_req_valid_i && !(held_q && buffer_q == ev_pkg::BufSolver);

endmodule
