// Pass port and buffer port router. ev_seq, ev_loc and ev_kes share ev_xform's pass port,
// and the granted owner's pass goes through while the others wait. The store behind
// ev_xform's buffer port is chosen by the buffer field of each pass and held from its
// handshake until the next one, and the ev_fix configuration of a pass is held the same
// way. A pass that would change that configuration waits until ev_fix is idle. Every store
// takes ev_xform's request BufReqLatency cycles after it is issued. The router registers it
// for the parity buffer and ev_loc's store, and ev_seq registers the one toward ev_kes and
// the answer toward ev_xform.
//
// ev_seq is a layout part of its own, so the pass port must not pass logic from one of its
// ports to another. A pass of ev_loc or ev_kes is taken into a one-entry register first,
// their pass dones are registered, and the wait for ev_fix uses its busy a cycle late,
// widened by the pass in flight.

module ev_seq_route #(
    parameter type arr_req_t = logic,
    parameter type arr_rsp_t = logic,
    parameter type pass_t = logic,
    parameter type pass_done_t = logic,
    parameter type fix_cfg_t = logic
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input ev_pkg::pass_owner_e owner_i,

    // Pass requests of the three owners
    input  logic       seq_pass_valid_i,
    output logic       seq_pass_ready_o,
    input  pass_t      seq_pass_i,
    input  fix_cfg_t   seq_fix_cfg_i,
    output logic       seq_pass_done_valid_o,
    input  logic       loc_pass_valid_i,
    output logic       loc_pass_ready_o,
    input  pass_t      loc_pass_i,
    output logic       loc_pass_done_valid_o,
    input  logic       kes_pass_valid_i,
    output logic       kes_pass_ready_o,
    input  pass_t      kes_pass_i,
    output logic       kes_pass_done_valid_o,
    input  pass_done_t pass_done_i,
    output pass_done_t ext_pass_done_o,

    // ev_xform's pass port
    output logic  pass_valid_o,
    input  logic  pass_ready_i,
    output pass_t pass_o,
    input  logic  pass_done_valid_i,

    // Fix configuration of the pass in ev_xform
    input  logic     fix_busy_i,
    output fix_cfg_t fix_cfg_o,

    // ev_xform's buffer port and the three stores
    input  logic     xf_buf_req_valid_i,
    input  arr_req_t xf_buf_req_i,
    output arr_rsp_t xf_buf_rsp_o,
    output logic     pbuf_req_valid_o,
    output arr_req_t pbuf_req_o,
    input  arr_rsp_t pbuf_rsp_i,
    output logic     loc_buf_req_valid_o,
    output arr_req_t loc_buf_req_o,
    input  arr_rsp_t loc_buf_rsp_i,
    output logic     kes_buf_req_valid_o,
    output arr_req_t kes_buf_req_o,
    input  arr_rsp_t kes_buf_rsp_i,

    // Column reads of the parity buffer while no pass runs
    input logic     coef_req_valid_i,
    input arr_req_t coef_req_i,

    output logic in_flight_o
);

  ev_pkg::pass_owner_e flight_owner_q;
  ev_pkg::xf_buffer_e buffer_q;
  fix_cfg_t fix_cfg_q;
  fix_cfg_t next_cfg;
  logic hold;
  logic in_flight_q;
  logic fix_busy_q;

  logic offer;
  pass_t offered;
  logic handshake;
  logic seq_owns;

  // Pass register of ev_loc and ev_kes
  logic ext_valid_q;
  pass_t ext_pass_q;
  logic ext_take;

  assign seq_owns = (owner_i == ev_pkg::PassOwnerSeq);
  assign loc_pass_ready_o = !ext_valid_q && (owner_i == ev_pkg::PassOwnerLoc);
  assign kes_pass_ready_o = !ext_valid_q && (owner_i == ev_pkg::PassOwnerKes);
  assign ext_take = (loc_pass_valid_i && loc_pass_ready_o) ||
      (kes_pass_valid_i && kes_pass_ready_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ext_valid_q <= 1'b0;
    else if (ext_take) ext_valid_q <= 1'b1;
    else if (handshake && !seq_owns) ext_valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (ext_take) ext_pass_q <= (owner_i == ev_pkg::PassOwnerLoc) ? loc_pass_i : kes_pass_i;
  end

  assign offer   = seq_owns ? seq_pass_valid_i : ext_valid_q;
  assign offered = seq_owns ? seq_pass_i : ext_pass_q;

  // Passes of ev_loc and ev_kes run with ev_fix off
  always_comb begin
    next_cfg = seq_fix_cfg_i;
    if (!seq_owns) next_cfg.mode = ev_pkg::FixOff;
  end

  // ev_fix only turns busy on requests of a pass in flight, so the registered busy and the
  // pass in flight together cover every cycle in which it is busy
  assign hold = (fix_busy_q || in_flight_q) && (next_cfg != fix_cfg_q);
  assign pass_valid_o = offer && !hold;
  assign pass_o = offered;
  assign handshake = pass_valid_o && pass_ready_i;
  assign seq_pass_ready_o = pass_ready_i && !hold && seq_owns;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_owner_q <= ev_pkg::PassOwnerSeq;
      buffer_q <= ev_pkg::BufParity;
      fix_cfg_q <= '0;
      in_flight_q <= 1'b0;
      fix_busy_q <= 1'b0;
    end else begin
      fix_busy_q <= fix_busy_i;
      if (handshake) begin
        flight_owner_q <= owner_i;
        buffer_q <= offered.buffer;
        fix_cfg_q <= next_cfg;
        in_flight_q <= 1'b1;
      end else if (pass_done_valid_i) begin
        in_flight_q <= 1'b0;
      end
    end
  end

  // Pass done, registered toward ev_loc and ev_kes
  logic loc_done_valid_q;
  logic kes_done_valid_q;
  pass_done_t ext_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loc_done_valid_q <= 1'b0;
      kes_done_valid_q <= 1'b0;
    end else begin
      loc_done_valid_q <= pass_done_valid_i && (flight_owner_q == ev_pkg::PassOwnerLoc);
      kes_done_valid_q <= pass_done_valid_i && (flight_owner_q == ev_pkg::PassOwnerKes);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_done_valid_i) ext_done_q <= pass_done_i;
  end

  assign seq_pass_done_valid_o = pass_done_valid_i && (flight_owner_q == ev_pkg::PassOwnerSeq);
  assign loc_pass_done_valid_o = loc_done_valid_q;
  assign kes_pass_done_valid_o = kes_done_valid_q;
  assign ext_pass_done_o = ext_done_q;
  assign fix_cfg_o = fix_cfg_q;
  assign in_flight_o = in_flight_q;

  // Buffer port request register of the parity buffer and ev_loc's store
  logic pbuf_xf_valid_q;
  logic loc_valid_q;
  arr_req_t xf_req_q;

  if (ev_pkg::BufReqLatency != 1) begin : g_latency_check
    $error("ev_seq_route: the buffer-port request register is one stage");
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pbuf_xf_valid_q <= 1'b0;
      loc_valid_q <= 1'b0;
    end else begin
      pbuf_xf_valid_q <= xf_buf_req_valid_i && (buffer_q == ev_pkg::BufParity);
      loc_valid_q <= xf_buf_req_valid_i && (buffer_q == ev_pkg::BufLocator);
    end
  end

  always_ff @(posedge clk_i) begin
    if (xf_buf_req_valid_i && buffer_q != ev_pkg::BufSolver) xf_req_q <= xf_buf_req_i;
  end

  // Buffer port
  always_comb begin
    pbuf_req_valid_o = coef_req_valid_i || pbuf_xf_valid_q;
    pbuf_req_o = coef_req_valid_i ? coef_req_i : xf_req_q;
    loc_buf_req_valid_o = loc_valid_q;
    loc_buf_req_o = xf_req_q;
    kes_buf_req_valid_o = xf_buf_req_valid_i && (buffer_q == ev_pkg::BufSolver);
    kes_buf_req_o = xf_buf_req_i;
    case (buffer_q)
      ev_pkg::BufLocator: xf_buf_rsp_o = loc_buf_rsp_i;
      ev_pkg::BufSolver: xf_buf_rsp_o = kes_buf_rsp_i;
      default: xf_buf_rsp_o = pbuf_rsp_i;
    endcase
  end

  // Assertions
`ifndef SYNTHESIS
  // The gated clock may stop for the whole of a reset, so an attempt that spans a reset
  // would end at the first edge after it, where nothing of the old state is left to check
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settled_q <= 1'b0;
    else settled_q <= 1'b1;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_done_valid_i |-> in_flight_q)
  else $error("ev_seq_route: pass done with no pass in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_flight_q && !pass_done_valid_i |=> !settled_q || $stable(
      buffer_q
  ))
  else $error("ev_seq_route: buffer select changed under a pass");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(coef_req_valid_i && in_flight_q && buffer_q == ev_pkg::BufParity))
  else $error("ev_seq_route: column read of the parity buffer while a pass runs");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(coef_req_valid_i && pbuf_xf_valid_q))
  else $error("ev_seq_route: column read of the parity buffer beside a pass request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fix_busy_i |=> !settled_q || $stable(
      fix_cfg_q
  ))
  else $error("ev_seq_route: fix configuration changed while ev_fix was busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_flight_q && !pass_done_valid_i |=> !settled_q || $stable(
      flight_owner_q
  ))
  else $error("ev_seq_route: pass owner changed under a pass");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fix_busy_i |-> fix_busy_q || in_flight_q)
  else $error("ev_seq_route: ev_fix busy outside the cover of the pass hold");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ext_valid_q |-> !seq_owns)
  else $error("ev_seq_route: pass of ev_loc or ev_kes left behind at a change of owner");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ext_valid_q && !handshake |=> !settled_q || $stable(
      owner_i
  ))
  else $error("ev_seq_route: owner changed under a registered pass");
`endif

endmodule
