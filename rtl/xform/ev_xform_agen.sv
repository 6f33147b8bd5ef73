// Group address generator. It walks the row sets of a pass (the row offsets whose shape
// bits are zero) and, inside each, the column blocks that the shape leaves free, column
// blocks fastest. Both counters step with a masked increment, ((x | shape) + 1) & ~shape,
// so the free bits count up in order with no search.

module ev_xform_agen #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter int unsigned XformRunBeats = 1,
    parameter type pass_t = logic,
    parameter type group_t = logic
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the geometry fields of the pass are used
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t                pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input ev_xform_pkg::shape_e shape_i,
    input logic                 setup_i,

    input  logic   next_i,
    output logic   valid_o,
    output group_t group_o,
    output logic   last_o
);

  import ev_xform_pkg::*;

  localparam int unsigned RowWidth = Cfg.lg_n_max;
  localparam int unsigned ColWidth = $clog2(Cfg.half_symbols);
  localparam int unsigned SlotCols = Cfg.lanes / 4;
  localparam int unsigned ColBits = $clog2(SlotCols);
  localparam int unsigned BlockWidth = ColWidth - ColBits;
  localparam int unsigned LimitWidth = BlockWidth + 1;
  localparam int unsigned BeatSyms = Cfg.axi_data_width / Cfg.sym_width;
  localparam int unsigned AccessSyms = 2 * Cfg.lanes;
  localparam int unsigned WindowSyms = (BeatSyms > AccessSyms) ? BeatSyms : AccessSyms;
  localparam int unsigned WindowBlocksLog = 3;
  localparam int unsigned BlockSyms =
      (XformRunBeats * BeatSyms > WindowSyms) ? XformRunBeats * BeatSyms : WindowSyms;
  localparam int unsigned MaxBlockAccesses = 8 * BlockSyms / AccessSyms;
  localparam int unsigned KWidth = (MaxBlockAccesses > 1) ? $clog2(MaxBlockAccesses) : 1;

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [LimitWidth-1:0] limit_t;
  typedef logic [KWidth-1:0] k_t;

  // Accesses per transposer block: the row set's rows times the block's window of columns,
  // over the 2 x lanes symbols of an access
  localparam k_t KMaskSingle = k_t'(8 * BlockSyms / AccessSyms - 1);
  localparam k_t KMaskTwoZero = k_t'(4 * BlockSyms / AccessSyms - 1);
  localparam k_t KMaskOne = k_t'(2 * BlockSyms / AccessSyms - 1);
  localparam k_t KMaskCopy = k_t'(BlockSyms / AccessSyms - 1);

  // Pass geometry, registered at setup
  row_t   row_free_q;
  block_t block_shape_q;
  limit_t block_limit_q;
  k_t     k_mask_q;

  row_t   row_shape;
  block_t block_shape;
  limit_t blocks;
  logic   single_block;
  k_t     k_mask;

  always_comb begin
    logic [1:0] low_bit;
    logic [1:0] high_bit;
    low_bit = one_layer_low(pass_i.first_layer);
    high_bit = one_layer_high(pass_i.first_layer);
    row_shape = '0;
    block_shape = '0;
    single_block = 1'b0;
    k_mask = KMaskSingle;
    case (shape_i)
      ShapeThree: begin
        row_shape = row_t'(3'b111) << pass_i.first_layer;
        single_block = 1'b1;
      end
      ShapeTwo: begin
        row_shape = row_t'(3'b111) << (pass_i.first_layer - 4'd1);
        single_block = 1'b1;
      end
      ShapeTwoZero: begin
        row_shape = row_t'(2'b11);
        block_shape = block_t'(3'b100);
        k_mask = KMaskTwoZero;
      end
      ShapeOne: begin
        row_shape = row_t'(1'b1) << pass_i.first_layer;
        block_shape = (block_t'(1'b1) << low_bit) | (block_t'(1'b1) << high_bit);
        k_mask = KMaskOne;
      end
      default: begin
        block_shape = block_t'(3'b111);
        k_mask = KMaskCopy;
      end
    endcase
    blocks = limit_t'(((LimitWidth + ColBits)'(pass_i.col_count) + (LimitWidth + ColBits)'(SlotCols - 1)) >>
                      ColBits);
  end

  always_ff @(posedge clk_i) begin
    if (setup_i) begin
      row_free_q <= ~row_shape & row_t'((RowWidth + 1)'((1 << pass_i.lg_size) - 1));
      block_shape_q <= block_shape;
      block_limit_q <= single_block ? blocks :
          (blocks + limit_t'((1 << WindowBlocksLog) - 1)) & ~limit_t'((1 << WindowBlocksLog) - 1);
      k_mask_q <= k_mask;
    end
  end

  // Counters
  logic valid_q;
  row_t row_q;
  block_t block_q;
  k_t k_q;

  row_t row_next;
  limit_t block_next;
  logic row_last;
  logic block_last;

  assign row_next = ((row_q | ~row_free_q) + row_t'(1)) & row_free_q;
  assign row_last = (row_q == row_free_q);
  assign block_next = ((limit_t'(block_q) | limit_t'(block_shape_q)) + limit_t'(1)) & ~limit_t'(block_shape_q);
  assign block_last = (block_next >= block_limit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      row_q <= '0;
      block_q <= '0;
      k_q <= '0;
    end else if (setup_i) begin
      valid_q <= 1'b1;
      row_q <= '0;
      block_q <= '0;
      k_q <= '0;
    end else if (next_i) begin
      if (block_last) begin
        valid_q <= !row_last;
        row_q <= row_next;
        block_q <= '0;
        k_q <= '0;
      end else begin
        block_q <= block_t'(block_next);
        k_q <= (k_q + k_t'(1)) & k_mask_q;
      end
    end
  end

  always_comb begin
    group_o = '0;
    group_o.row = row_q;
    group_o.block = block_q;
    group_o.k = k_q;
    group_o.block_last = block_last || (k_q == k_mask_q);
  end

  assign valid_o = valid_q;
  assign last_o  = block_last && row_last;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_i |-> valid_q)
  else $error("ev_xform_agen: group taken after the last one");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q |-> (row_q & ~row_free_q) == '0 && (block_q & block_shape_q) == '0)
  else $error("ev_xform_agen: counter has a shape bit set");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q |-> limit_t'(block_q) < block_limit_q)
  else $error("ev_xform_agen: column block beyond the pass");
`endif

endmodule
