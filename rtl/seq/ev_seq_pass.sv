// Pass program generator. A transform of lg size r is split into passes of at most three
// layers from a constant table, run bottom up for an inverse transform and top down for a
// forward one. Passes go to ev_xform one at a time, because each reads what the one before
// it wrote. The first pass reads the source, intermediate passes work in place in the work
// store, and the last one writes the destination. A scale request is a single pass.

module ev_seq_pass #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type pass_t = logic,
    parameter type pass_done_t = logic,
    localparam int unsigned ColWidth = $clog2(Cfg.half_symbols),
    localparam int unsigned SymWidth = Cfg.sym_width,
    localparam int unsigned RowWidth = Cfg.lg_n_max
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Transform request
    input  logic                             xf_valid_i,
    output logic                             xf_ready_o,
    input  logic                             xf_forward_i,
    input  ev_pkg::xf_src_e                  xf_src_i,
    input  ev_pkg::xf_dst_e                  xf_dst_i,
    input  logic                             xf_half_i,
    input  logic              [SymWidth-1:0] xf_beta_i,
    input  logic              [         3:0] xf_lg_size_i,
    input  logic              [         3:0] xf_lg_cols_i,
    input  logic              [ColWidth-1:0] xf_col_count_i,
    input  logic                             xf_work_spad_i,
    input  logic              [RowWidth-1:0] xf_row_base_i,
    input  logic                             xf_mask_first_i,
    input  logic                             xf_scale_i,
    input  logic                             xf_scale_accum_i,
    input  ev_pkg::fix_mode_e                xf_fix_mode_i,
    input  logic                             halt_i,

    // Passes to ev_xform
    output logic              pass_valid_o,
    input  logic              pass_ready_i,
    output pass_t             pass_o,
    input  logic              pass_done_valid_i,
    input  pass_done_t        pass_done_i,
    output ev_pkg::fix_mode_e fix_mode_o,

    output logic idle_o
);

  localparam int unsigned MaxPasses = 4;
  localparam int unsigned MaxLgSize = 11;
  localparam int unsigned Sizes = 16;
  localparam int unsigned LayersPerPass = ev_pkg::MaxPassLayers;
  localparam int unsigned TagWidth = 8;

  typedef struct packed {
    logic [2:0] count;
    logic [MaxPasses-1:0][3:0] first;
    logic [MaxPasses-1:0][1:0] layers;
  } plan_t;

  typedef plan_t [Sizes-1:0] plan_table_t;

  // Split of r = 3a + b: a three-layer passes, then one two-layer pass on the top layers
  // for b = 2, or a - 1 three-layer passes and two two-layer passes for b = 1. A transform
  // of one layer is a single one-layer pass, and r = 0 is one XOR pass with no layers.
  function automatic plan_t plan_of(int unsigned r);
    plan_t plan;
    int unsigned threes;
    int unsigned index;
    plan = '0;
    if (r > MaxLgSize) return plan;
    if (r <= 1) begin
      plan.count = 3'd1;
      plan.layers[0] = 2'(r);
      return plan;
    end
    threes = (r % LayersPerPass == 1) ? r / LayersPerPass - 1 : r / LayersPerPass;
    index  = 0;
    for (int unsigned i = 0; i < threes; i++) begin
      plan.first[index]  = 4'(LayersPerPass * i);
      plan.layers[index] = 2'(LayersPerPass);
      index++;
    end
    if (r % LayersPerPass == 1) begin
      plan.first[index]  = 4'(r - 4);
      plan.layers[index] = 2'd2;
      index++;
    end
    if (r % LayersPerPass != 0) begin
      plan.first[index]  = 4'(r - 2);
      plan.layers[index] = 2'd2;
      index++;
    end
    plan.count = 3'(index);
    return plan;
  endfunction

  function automatic plan_table_t plan_table();
    plan_table_t table_value;
    for (int unsigned r = 0; r < Sizes; r++) table_value[r] = plan_of(r);
    return table_value;
  endfunction

  localparam plan_table_t Plans = plan_table();

  // Scale pass: one pass with the access shape of up to three layers at layer 0
  function automatic plan_t scale_plan(logic [3:0] r);
    plan_t plan;
    plan = '0;
    plan.count = 3'd1;
    plan.layers[0] = (r >= 4'(LayersPerPass)) ? 2'(LayersPerPass) : 2'(r);
    return plan;
  endfunction

  // Request and progress
  logic active_q;
  logic in_flight_q;
  logic pass_valid_q;
  logic [1:0] index_q;
  logic [TagWidth-1:0] tag_q;
  plan_t plan_q;
  logic forward_q;
  ev_pkg::xf_src_e src_q;
  ev_pkg::xf_dst_e dst_q;
  logic half_q;
  logic [SymWidth-1:0] beta_q;
  logic [3:0] lg_size_q;
  logic [3:0] lg_cols_q;
  logic [ColWidth-1:0] col_count_q;
  logic work_spad_q;
  logic [RowWidth-1:0] row_base_q;
  logic mask_first_q;
  logic scale_q;
  logic scale_accum_q;
  ev_pkg::fix_mode_e fix_mode_q;

  logic accept;
  logic handshake;
  logic last;

  assign accept = xf_valid_i && xf_ready_o;
  assign handshake = pass_valid_q && pass_ready_i;
  assign last = ({1'b0, index_q} == plan_q.count - 3'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      in_flight_q <= 1'b0;
      pass_valid_q <= 1'b0;
      index_q <= '0;
      tag_q <= '0;
      plan_q <= '0;
      forward_q <= 1'b0;
      src_q <= ev_pkg::XfSrcSpad;
      dst_q <= ev_pkg::XfDstPbuf;
      half_q <= 1'b0;
      beta_q <= '0;
      lg_size_q <= '0;
      lg_cols_q <= '0;
      col_count_q <= '0;
      work_spad_q <= 1'b0;
      row_base_q <= '0;
      mask_first_q <= 1'b0;
      scale_q <= 1'b0;
      scale_accum_q <= 1'b0;
      fix_mode_q <= ev_pkg::FixOff;
    end else begin
      if (accept) begin
        active_q <= 1'b1;
        pass_valid_q <= 1'b1;
        index_q <= '0;
        plan_q <= xf_scale_i ? scale_plan(xf_lg_size_i) : Plans[xf_lg_size_i];
        forward_q <= xf_forward_i;
        src_q <= xf_src_i;
        dst_q <= xf_dst_i;
        half_q <= xf_half_i;
        beta_q <= xf_beta_i;
        lg_size_q <= xf_lg_size_i;
        lg_cols_q <= xf_lg_cols_i;
        col_count_q <= xf_col_count_i;
        work_spad_q <= xf_work_spad_i;
        row_base_q <= xf_row_base_i;
        mask_first_q <= xf_mask_first_i;
        scale_q <= xf_scale_i;
        scale_accum_q <= xf_scale_accum_i;
        fix_mode_q <= xf_fix_mode_i;
      end
      if (handshake) begin
        pass_valid_q <= 1'b0;
        in_flight_q  <= 1'b1;
      end
      if (pass_done_valid_i && in_flight_q) begin
        in_flight_q <= 1'b0;
        tag_q <= tag_q + TagWidth'(1);
        if (last || halt_i) begin
          active_q <= 1'b0;
        end else begin
          index_q <= index_q + 2'd1;
          pass_valid_q <= 1'b1;
        end
      end
    end
  end

  // Current pass
  logic [1:0] group;

  assign group = forward_q ? 2'(plan_q.count - 3'd1) - index_q : index_q;

  always_comb begin
    pass_o = '0;
    if (scale_q) pass_o.mode = ev_pkg::XfScale;
    else if (lg_size_q == '0) pass_o.mode = ev_pkg::XfXor;
    else pass_o.mode = forward_q ? ev_pkg::XfForward : ev_pkg::XfInverse;
    if (index_q == '0) pass_o.src = src_q;
    else pass_o.src = work_spad_q ? ev_pkg::XfSrcSpad : ev_pkg::XfSrcPbuf;
    if (last) pass_o.dst = dst_q;
    else pass_o.dst = work_spad_q ? ev_pkg::XfDstSpad : ev_pkg::XfDstPbuf;
    pass_o.half = half_q;
    pass_o.lg_size = lg_size_q;
    pass_o.first_layer = plan_q.first[group];
    pass_o.num_layers = plan_q.layers[group];
    pass_o.row_base = row_base_q;
    pass_o.beta = beta_q;
    pass_o.lg_cols = lg_cols_q;
    pass_o.col_count = col_count_q;
    pass_o.mask_bad_rows = mask_first_q && (index_q == '0);
    pass_o.scale_accum = scale_accum_q;
    pass_o.buffer = ev_pkg::BufParity;
    pass_o.last_of_transform = last;
    pass_o.tag = tag_q;
  end

  assign fix_mode_o = last ? fix_mode_q : ev_pkg::FixOff;
  assign xf_ready_o = !active_q && !halt_i;
  assign pass_valid_o = pass_valid_q;
  assign idle_o = !active_q;

  // Assertions
`ifndef SYNTHESIS
  // The gated clock may stop for the whole of a reset, so an attempt that spans a reset
  // would end at the first edge after it, where nothing of the old state is left to check
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settled_q <= 1'b0;
    else settled_q <= 1'b1;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid_o && !pass_ready_i |=> !settled_q || pass_valid_o && $stable(
      pass_o
  ))
  else $error("ev_seq_pass: pass dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_valid_o |-> !in_flight_q)
  else $error("ev_seq_pass: second pass offered while one is in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_done_valid_i |-> in_flight_q)
  else $error("ev_seq_pass: pass done with no pass in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_done_valid_i |-> pass_done_i.tag == tag_q)
  else $error("ev_seq_pass: pass done carries another tag");
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> xf_lg_size_i <= 4'(MaxLgSize))
  else $error("ev_seq_pass: transform larger than the pass table");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid_o |-> 5'(pass_o.first_layer) + 5'(pass_o.num_layers) <= 5'(pass_o.lg_size))
  else $error("ev_seq_pass: pass layers outside the transform");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid_o && pass_o.num_layers == 2'd1 |-> pass_o.first_layer == '0)
  else $error("ev_seq_pass: one-layer pass above layer 0, a shape with no proof");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid_o && !scale_q |-> (pass_o.num_layers == '0) == (pass_o.lg_size == '0))
  else $error("ev_seq_pass: XOR pass on a transform with layers, or a layer pass without");
`endif

endmodule
