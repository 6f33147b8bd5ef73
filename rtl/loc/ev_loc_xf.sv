// Pass program of one transform on a tile of the store: passes of up to three layers, bottom
// up for an inverse and top down for a forward transform, one at a time because each reads
// what the one before it wrote. A transform of one point has no pass.

module ev_loc_xf #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type pass_t = logic,
    parameter type pass_done_t = logic,
    localparam int unsigned SymWidth = Cfg.sym_width,
    localparam int unsigned ColWidth = $clog2(Cfg.half_symbols)
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic start_i,
    input logic forward_i,
    input logic [3:0] lg_size_i,
    input logic [3:0] lg_cols_i,
    input logic [ColWidth-1:0] col_count_i,
    input logic [SymWidth-1:0] beta_i,
    output logic done_o,

    output logic       pass_valid_o,
    input  logic       pass_ready_i,
    output pass_t      pass_o,
    input  logic       pass_done_valid_i,
    // Passes run one at a time, so the returned tag carries nothing new
    /* verilator lint_off UNUSEDSIGNAL */
    input  pass_done_t pass_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       pass_active_o
);

  localparam int unsigned Sizes = 16;
  localparam int unsigned TagWidth = 8;

  typedef ev_loc_pkg::plan_t [Sizes-1:0] plan_table_t;

  function automatic plan_table_t plan_table();
    plan_table_t plans;
    for (int unsigned r = 0; r < Sizes; r++) plans[r] = ev_loc_pkg::plan_of(r);
    return plans;
  endfunction

  localparam plan_table_t Plans = plan_table();

  logic active_q;
  logic valid_q;
  logic in_flight_q;
  logic done_q;
  logic [2:0] index_q;
  logic [TagWidth-1:0] tag_q;
  ev_loc_pkg::plan_t plan;
  logic [2:0] group;
  logic last;

  assign plan  = Plans[lg_size_i];
  assign last  = (index_q == plan.count - 3'd1);
  assign group = forward_i ? plan.count - 3'd1 - index_q : index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      valid_q <= 1'b0;
      in_flight_q <= 1'b0;
      done_q <= 1'b0;
      index_q <= '0;
      tag_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        index_q <= '0;
        if (plan.count == '0) begin
          done_q <= 1'b1;
        end else begin
          active_q <= 1'b1;
          valid_q  <= 1'b1;
        end
      end
      if (valid_q && pass_ready_i) begin
        valid_q <= 1'b0;
        in_flight_q <= 1'b1;
      end
      if (pass_done_valid_i && in_flight_q) begin
        in_flight_q <= 1'b0;
        tag_q <= tag_q + TagWidth'(1);
        if (last) begin
          active_q <= 1'b0;
          done_q   <= 1'b1;
        end else begin
          index_q <= index_q + 3'd1;
          valid_q <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    pass_o = '0;
    pass_o.mode = forward_i ? ev_pkg::XfForward : ev_pkg::XfInverse;
    pass_o.src = ev_pkg::XfSrcPbuf;
    pass_o.dst = ev_pkg::XfDstPbuf;
    pass_o.lg_size = lg_size_i;
    pass_o.first_layer = plan.first[group];
    pass_o.num_layers = plan.layers[group];
    pass_o.beta = beta_i;
    pass_o.lg_cols = lg_cols_i;
    pass_o.col_count = col_count_i;
    pass_o.buffer = ev_pkg::BufLocator;
    pass_o.last_of_transform = last;
    pass_o.tag = tag_q;
  end

  assign pass_valid_o = valid_q;
  assign pass_active_o = active_q;
  assign done_o = done_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid_o && !pass_ready_i |=> pass_valid_o && $stable(
      pass_o
  ))
  else $error("ev_loc_xf: pass dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q)
  else $error("ev_loc_xf: start while a transform runs");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_done_valid_i |-> in_flight_q)
  else $error("ev_loc_xf: pass done without a pass");
`endif

endmodule
