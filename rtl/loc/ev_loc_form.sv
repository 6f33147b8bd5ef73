// Bottom of the product tree. The set bits of the bad-row bitmap are taken in row order, one
// per cycle, as leaves x + omega_e, and padded to 2^L leaves with the constant 1. Groups of
// 2^F leaves (F = min(L, 2)) are multiplied into the values of their product at omega_0 to
// omega_(2^(F+1) - 1), one multiply per point and leaf, and each finished node is written as
// one column of its tile, in the work tile and its saved copy at once. The bitmap byte after the
// current one is fetched a cycle ahead, so the byte select sees only a register.

module ev_loc_form #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type acc_t = logic,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned SymWidth = Cfg.sym_width
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic start_i,
    input logic [3:0] lg_leaves_i,
    input logic [1:0] lg_node_i,
    input logic [15:0] count_i,
    input logic [(1 << RowWidth)-1:0] bad_rows_i,
    input acc_t tile_i,
    input logic [1:0] copy_array_i,
    input logic copy_i,

    output logic [2:0] acc_valid_o,
    output acc_t [2:0] acc_o,
    output logic done_o,

    // Lowest and highest row of B
    output logic [RowWidth-1:0] first_row_o,
    output logic [RowWidth-1:0] last_row_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned SlotCols = Lanes / 4;
  localparam int unsigned ColBits = $clog2(SlotCols);
  localparam int unsigned Points = ev_pkg::AccessSlots;
  localparam int unsigned Bytes = (1 << RowWidth) / 8;
  localparam int unsigned ByteWidth = RowWidth - 3;
  localparam int unsigned LeafWidth = RowWidth + 1;

  typedef logic [SymWidth-1:0] sym_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [LeafWidth-1:0] leaf_count_t;

  // Scanner over the bitmap, one byte of rows at a time, with the next byte already fetched
  logic active_q;
  logic scanning_q;
  logic [ByteWidth-1:0] byte_q;
  logic [ByteWidth-1:0] fetch_q;
  logic [7:0] mask_q;
  logic [7:0] ahead_q;
  logic [15:0] found_q;
  leaf_count_t emitted_q;
  leaf_count_t leaves;
  logic [2:0] low_bit;
  logic real_leaf;
  logic emit;
  logic advance;
  logic [7:0] mask_rest;

  assign leaves = leaf_count_t'(1) << lg_leaves_i;
  assign real_leaf = (found_q != count_i);
  assign emit = active_q && scanning_q && (!real_leaf || mask_q != '0);
  assign mask_rest = mask_q & (mask_q - 8'd1);
  assign advance = active_q && scanning_q && 32'(byte_q) < Bytes - 1 &&
      (emit ? real_leaf && mask_rest == '0 : 1'b1);

  function automatic logic [7:0] byte_of(logic [ByteWidth-1:0] index);
    return bad_rows_i[{index, 3'b000}+:8];
  endfunction

  always_comb begin
    low_bit = '0;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      if (mask_q[bit_index]) low_bit = 3'(bit_index);
    end
  end

  // Leaf register: position, padding flag and place in its node
  logic leaf_valid_q;
  row_t leaf_row_q;
  logic leaf_pad_q;
  logic leaf_first_q;
  logic leaf_last_q;
  leaf_count_t leaf_node_q;
  leaf_count_t node_mask;

  assign node_mask = (leaf_count_t'(1) << lg_node_i) - leaf_count_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      scanning_q <= 1'b0;
      byte_q <= '0;
      fetch_q <= '0;
      mask_q <= '0;
      ahead_q <= '0;
      found_q <= '0;
      emitted_q <= '0;
      leaf_valid_q <= 1'b0;
    end else begin
      leaf_valid_q <= emit;
      if (start_i) begin
        active_q <= 1'b1;
        scanning_q <= 1'b1;
        byte_q <= '0;
        fetch_q <= ByteWidth'(2);
        mask_q <= byte_of('0);
        ahead_q <= byte_of(ByteWidth'(1));
        found_q <= '0;
        emitted_q <= '0;
      end else begin
        if (emit) begin
          emitted_q <= emitted_q + leaf_count_t'(1);
          if (emitted_q == leaves - leaf_count_t'(1)) scanning_q <= 1'b0;
          if (real_leaf) begin
            found_q <= found_q + 16'd1;
            mask_q  <= mask_rest;
          end
        end
        if (advance) begin
          byte_q  <= byte_q + ByteWidth'(1);
          fetch_q <= fetch_q + ByteWidth'(1);
          mask_q  <= ahead_q;
          ahead_q <= byte_of(fetch_q);
        end
      end
      if (done_o) active_q <= 1'b0;
    end
  end

  logic [RowWidth-1:0] first_row_q;
  logic [RowWidth-1:0] last_row_q;

  always_ff @(posedge clk_i) begin
    if (emit && real_leaf) begin
      if (found_q == '0) first_row_q <= row_t'({byte_q, low_bit});
      last_row_q <= row_t'({byte_q, low_bit});
    end
  end

  assign first_row_o = first_row_q;
  assign last_row_o  = last_row_q;

  always_ff @(posedge clk_i) begin
    if (emit) begin
      leaf_row_q   <= row_t'({byte_q, low_bit});
      leaf_pad_q   <= !real_leaf;
      leaf_first_q <= (emitted_q & node_mask) == '0;
      leaf_last_q  <= (emitted_q & node_mask) == node_mask;
      leaf_node_q  <= emitted_q >> lg_node_i;
    end
  end

  // Node values: one multiply per point and leaf
  sym_t [Points-1:0] value_q;
  sym_t [Points-1:0] product;

  for (genvar point = 0; point < Points; point++) begin : g_point
    sym_t factor;
    assign factor = leaf_pad_q ? sym_t'(1) : (sym_t'(leaf_row_q) ^ sym_t'(point));
    ev_gf_mul #(
        .Width(SymWidth),
        .Poly (Cfg.field_poly)
    ) u_mul (
        .a_i(leaf_first_q ? sym_t'(1) : value_q[point]),
        .b_i(factor),
        .p_o(product[point])
    );
  end

  logic node_done_q;
  logic final_q;
  leaf_count_t node_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_done_q <= 1'b0;
      final_q <= 1'b0;
    end else begin
      node_done_q <= leaf_valid_q && leaf_last_q;
      final_q <= leaf_valid_q && leaf_last_q && !scanning_q && !emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (leaf_valid_q) value_q <= product;
    if (leaf_valid_q && leaf_last_q) node_q <= leaf_node_q;
  end

  // Node write: rows 0 to 2^(F+1) - 1 of column node_q, in the tile and its copy
  acc_t write;
  logic [ColBits:0] offset;

  assign offset = (ColBits + 1)'(node_q) & (ColBits + 1)'(SlotCols - 1);

  always_comb begin
    write = tile_i;
    write.write = 1'b1;
    write.group = '0;
    write.block = tile_i.narrow ? '0 : RowWidth'(node_q >> ColBits);
    write.sym_en = '0;
    for (int unsigned point = 0; point < Points; point++) begin
      if (point < (2 << lg_node_i)) write.sym_en[point*SlotCols+32'(offset)] = 1'b1;
      for (int unsigned column = 0; column < SlotCols; column++) begin
        write.wdata[point*SlotCols+column] = value_q[point];
      end
    end
  end

  always_comb begin
    acc_valid_o = {copy_i && node_done_q, node_done_q, 1'b0};
    acc_o = '0;
    acc_o[1] = write;
    acc_o[2] = write;
    acc_o[2].array = copy_array_i;
  end

  assign done_o = final_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q)
  else $error("ev_loc_form: start while active");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q && scanning_q && real_leaf && mask_q == '0 |-> 32'(byte_q) < Bytes - 1)
  else $error("ev_loc_form: bitmap holds fewer rows than the count");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> lg_node_i <= 2'd2)
  else $error("ev_loc_form: node of more than four leaves");
`endif

endmodule
