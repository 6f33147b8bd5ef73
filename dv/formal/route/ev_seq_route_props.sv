// Exclusive ownership of ev_xform's pass port and buffer port in ev_seq_route

module ev_seq_route_props #(
    parameter int unsigned PassBits = 8,
    parameter int unsigned ReqBits  = 8,
    parameter int unsigned RspBits  = 8,
    parameter int unsigned DoneBits = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input ev_pkg::pass_owner_e owner_i,

    // Pass port, with the buffer field of each pass
    input logic                              seq_pass_valid_i,
    input logic                              seq_pass_ready_o,
    input logic               [PassBits-1:0] seq_pass_i,
    input ev_pkg::xf_buffer_e                seq_buffer_i,
    input logic                              seq_pass_done_valid_o,
    input logic                              loc_pass_valid_i,
    input logic                              loc_pass_ready_o,
    input logic               [PassBits-1:0] loc_pass_i,
    input ev_pkg::xf_buffer_e                loc_buffer_i,
    input logic                              loc_pass_done_valid_o,
    input logic                              kes_pass_valid_i,
    input logic                              kes_pass_ready_o,
    input logic               [PassBits-1:0] kes_pass_i,
    input ev_pkg::xf_buffer_e                kes_buffer_i,
    input logic                              kes_pass_done_valid_o,
    input logic                              pass_valid_o,
    input logic                              pass_ready_i,
    input logic               [PassBits-1:0] pass_o,
    input logic                              pass_done_valid_i,
    input logic               [DoneBits-1:0] pass_done_i,
    input logic               [DoneBits-1:0] ext_pass_done_o,

    // Buffer port and the three stores
    input logic               xf_buf_req_valid_i,
    input logic [ReqBits-1:0] xf_buf_req_i,
    input logic [RspBits-1:0] xf_buf_rsp_o,
    input logic               pbuf_req_valid_o,
    input logic [ReqBits-1:0] pbuf_req_o,
    input logic [RspBits-1:0] pbuf_rsp_i,
    input logic               loc_buf_req_valid_o,
    input logic [ReqBits-1:0] loc_buf_req_o,
    input logic [RspBits-1:0] loc_buf_rsp_i,
    input logic               kes_buf_req_valid_o,
    input logic [ReqBits-1:0] kes_buf_req_o,
    input logic [RspBits-1:0] kes_buf_rsp_i,
    input logic               coef_req_valid_i,
    input logic               in_flight_o
);

  // Pass in flight as the ports show it
  logic                flight_q;
  ev_pkg::pass_owner_e flight_owner_q;
  ev_pkg::xf_buffer_e  flight_buffer_q;
  logic                port_take;
  logic                seq_take;
  logic                loc_take;
  logic                kes_take;
  ev_pkg::xf_buffer_e  take_buffer;

  assign port_take = pass_valid_o && pass_ready_i;
  assign seq_take  = seq_pass_valid_i && seq_pass_ready_o;
  assign loc_take  = loc_pass_valid_i && loc_pass_ready_o;
  assign kes_take  = kes_pass_valid_i && kes_pass_ready_o;

  // Pass of ev_loc or ev_kes waiting in the router's register
  logic                               ext_q;
  ev_pkg::pass_owner_e                ext_owner_q;
  logic                [PassBits-1:0] ext_pass_q;
  ev_pkg::xf_buffer_e                 ext_buffer_q;
  logic                               seq_owns;

  assign seq_owns = owner_i == ev_pkg::PassOwnerSeq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_q <= 1'b0;
      ext_owner_q <= ev_pkg::PassOwnerLoc;
      ext_buffer_q <= ev_pkg::BufParity;
    end else if (loc_take || kes_take) begin
      ext_q <= 1'b1;
      ext_owner_q <= loc_take ? ev_pkg::PassOwnerLoc : ev_pkg::PassOwnerKes;
      ext_buffer_q <= loc_take ? loc_buffer_i : kes_buffer_i;
    end else if (port_take && !seq_owns) begin
      ext_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (loc_take || kes_take) ext_pass_q <= loc_take ? loc_pass_i : kes_pass_i;
  end

  assign take_buffer = seq_owns ? seq_buffer_i : ext_buffer_q;

  // Pass done toward ev_loc and ev_kes, a cycle after ev_xform's
  logic                loc_done_q;
  logic                kes_done_q;
  logic [DoneBits-1:0] done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loc_done_q <= 1'b0;
      kes_done_q <= 1'b0;
    end else begin
      loc_done_q <= pass_done_valid_i && flight_owner_q == ev_pkg::PassOwnerLoc;
      kes_done_q <= pass_done_valid_i && flight_owner_q == ev_pkg::PassOwnerKes;
    end
  end

  always_ff @(posedge clk_i) done_q <= pass_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= 1'b0;
      flight_owner_q <= ev_pkg::PassOwnerSeq;
      flight_buffer_q <= ev_pkg::BufParity;
    end else if (port_take) begin
      flight_q <= 1'b1;
      flight_owner_q <= owner_i;
      flight_buffer_q <= take_buffer;
    end else if (pass_done_valid_i) begin
      flight_q <= 1'b0;
    end
  end

  // The parity buffer and ev_loc's store take ev_xform's request BufReqLatency (one)
  // cycle after it is issued, ev_kes takes it at once and registers it itself
  logic                             late_valid_q;
  ev_pkg::xf_buffer_e               late_buffer_q;
  logic               [ReqBits-1:0] late_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q  <= 1'b0;
      late_buffer_q <= ev_pkg::BufParity;
    end else begin
      late_valid_q  <= xf_buf_req_valid_i && flight_buffer_q != ev_pkg::BufSolver;
      late_buffer_q <= flight_buffer_q;
    end
  end

  always_ff @(posedge clk_i) late_req_q <= xf_buf_req_i;

  // Neighbours: ev_seq names a legal owner and buffer, keeps its coefficient reads out
  // of a parity pass and keeps the owner while a pass of ev_loc or ev_kes waits, ev_xform
  // takes one pass at a time and ends only the one it took
  logic owner_legal;
  logic owner_kept;
  logic buffer_legal;
  logic xform_one_pass;
  logic xform_done_taken;
  logic coef_outside_pass;

  assign owner_legal = owner_i != ev_pkg::pass_owner_e'(2'd3);
  assign owner_kept = !ext_q || owner_i == ext_owner_q;
  assign buffer_legal = !(seq_pass_valid_i && seq_buffer_i == ev_pkg::xf_buffer_e'(2'd3)) &&
      !(loc_pass_valid_i && loc_buffer_i == ev_pkg::xf_buffer_e'(2'd3)) &&
      !(kes_pass_valid_i && kes_buffer_i == ev_pkg::xf_buffer_e'(2'd3));
  assign xform_one_pass = !(pass_ready_i && flight_q);
  assign xform_done_taken = !pass_done_valid_i || flight_q;
  assign coef_outside_pass = !(coef_req_valid_i &&
                               ((flight_q && flight_buffer_q == ev_pkg::BufParity) ||
                                (late_valid_q && late_buffer_q == ev_pkg::BufParity)));

  // Pass port: one owner's handshake at a time, and it is the port's handshake
  logic pass_single;
  logic pass_match;
  logic pass_payload;
  logic done_owner;
  logic flight_match;

  assign pass_single = !(seq_pass_ready_o && loc_pass_ready_o) &&
      !(seq_pass_ready_o && kes_pass_ready_o) && !(loc_pass_ready_o && kes_pass_ready_o);
  assign pass_match = seq_owns ? port_take == seq_take && !loc_take && !kes_take :
      !seq_take && (!port_take || ext_q) && !(ext_q && (loc_take || kes_take));
  assign pass_payload = !port_take || (seq_owns ? pass_o == seq_pass_i : pass_o == ext_pass_q);
  assign done_owner =
      seq_pass_done_valid_o == (pass_done_valid_i && flight_owner_q == ev_pkg::PassOwnerSeq) &&
      loc_pass_done_valid_o == loc_done_q && kes_pass_done_valid_o == kes_done_q &&
      (!(loc_done_q || kes_done_q) || ext_pass_done_o == done_q);
  assign flight_match = in_flight_o == flight_q;

  // Buffer port: while a pass runs, only the store its handshake chose sees ev_xform's
  // requests, and the parity buffer otherwise only ev_seq's coefficient reads
  logic store_select;
  logic store_data;

  assign store_select = (!flight_q && !late_valid_q) ||
      (loc_buf_req_valid_o == (late_valid_q && late_buffer_q == ev_pkg::BufLocator) &&
       kes_buf_req_valid_o == (xf_buf_req_valid_i && flight_buffer_q == ev_pkg::BufSolver) &&
       pbuf_req_valid_o == (coef_req_valid_i ||
                            (late_valid_q && late_buffer_q == ev_pkg::BufParity)));
  always_comb begin
    store_data = 1'b1;
    if (flight_q && xf_buf_req_valid_i) begin
      case (flight_buffer_q)
        ev_pkg::BufLocator: store_data = xf_buf_rsp_o == loc_buf_rsp_i;
        ev_pkg::BufSolver:
        store_data = kes_buf_req_o == xf_buf_req_i && xf_buf_rsp_o == kes_buf_rsp_i;
        default: store_data = xf_buf_rsp_o == pbuf_rsp_i;
      endcase
    end
    if (late_valid_q) begin
      case (late_buffer_q)
        ev_pkg::BufLocator: store_data &= loc_buf_req_o == late_req_q;
        default: store_data &= pbuf_req_o == late_req_q;
      endcase
    end
  end

  // verilog_format: off
`ifdef FORMAL
  logic formal_started = 1'b0;
  always_ff @(posedge clk_i) formal_started <= 1'b1;
  always_comb if (!formal_started) assume (!rst_ni);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      owner_legal_m : assume (owner_legal);
      owner_kept_m : assume (owner_kept);
      buffer_legal_m : assume (buffer_legal);
      xform_one_pass_m : assume (xform_one_pass);
      xform_done_taken_m : assume (xform_done_taken);
      coef_outside_pass_m : assume (coef_outside_pass);

      pass_single_a : assert (pass_single);
      pass_match_a : assert (pass_match);
      pass_payload_a : assert (pass_payload);
      done_owner_a : assert (done_owner);
      flight_match_a : assert (flight_match);
      store_select_a : assert (store_select);
      store_data_a : assert (store_data);

      all_offer_c : cover (seq_pass_valid_i && loc_pass_valid_i && kes_pass_valid_i && port_take);
      loc_store_c : cover (flight_q && flight_buffer_q == ev_pkg::BufLocator && xf_buf_req_valid_i &&
                           seq_pass_valid_i && kes_pass_valid_i);
      kes_done_c : cover (kes_pass_done_valid_o && loc_pass_valid_i);
    end
  end
`else
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  owner_legal_a : assert property (owner_legal);
  owner_kept_a : assert property (owner_kept);
  buffer_legal_a : assert property (buffer_legal);
  xform_one_pass_a : assert property (xform_one_pass);
  xform_done_taken_a : assert property (xform_done_taken);
  coef_outside_pass_a : assert property (coef_outside_pass);

  pass_single_a : assert property (pass_single);
  pass_match_a : assert property (pass_match);
  pass_payload_a : assert property (pass_payload);
  done_owner_a : assert property (done_owner);
  flight_match_a : assert property (flight_match);
  store_select_a : assert property (store_select);
  store_data_a : assert property (store_data);
`endif
  // verilog_format: on

endmodule
