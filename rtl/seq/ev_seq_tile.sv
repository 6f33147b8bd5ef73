// ENCODE runner. It takes the loaded chunks in walk order, drops the all-zero ones, and for
// every other chunk swaps the scratchpad halves and asks the pass generator for the chunk's
// inverse transform into the parity buffer. After the last chunk of a tile it issues the
// tile's write command and the forward transform of the parity buffer, or a zero write when
// no chunk of the tile entered the array.

module ev_seq_tile #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type write_cmd_t = logic,
    localparam int unsigned IndexWidth = ev_pkg::ShardIndexWidth,
    localparam int unsigned ColWidth = $clog2(Cfg.half_symbols),
    localparam int unsigned TileWidth = $clog2(ev_pkg::MaxShardBytes),
    localparam int unsigned SymWidth = Cfg.sym_width
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Job
    input logic                  start_i,
    input logic                  run_i,
    input logic [           3:0] lg_t_i,
    input logic [IndexWidth-1:0] last_chunk_i,
    input logic [           3:0] lg_tile_i,
    input logic [ TileWidth-1:0] last_tile_i,
    input logic [  ColWidth-1:0] last_width_i,

    // Loaded chunk from the loader
    input  logic full_i,
    input  logic all_zero_i,
    output logic take_o,

    output logic array_half_o,

    // Transforms toward the pass generator
    output logic                           xf_valid_o,
    input  logic                           xf_ready_i,
    output logic                           xf_forward_o,
    output ev_pkg::xf_src_e                xf_src_o,
    output ev_pkg::xf_dst_e                xf_dst_o,
    output logic                           xf_half_o,
    output logic            [SymWidth-1:0] xf_beta_o,
    output logic            [         3:0] xf_lg_size_o,
    output logic            [         3:0] xf_lg_cols_o,
    output logic            [ColWidth-1:0] xf_col_count_o,

    // Write commands to ev_wdma
    output logic             write_valid_o,
    input  logic             write_ready_i,
    output write_cmd_t       write_o,
    input  logic             write_done_valid_i,
    input  logic       [7:0] write_done_tag_i,

    output logic done_o
);

  localparam int unsigned TagWidth = 8;

  typedef enum logic [2:0] {
    StChunk,
    StTileWrite,
    StTileFft,
    StNextTile,
    StFinish,
    StDone
  } state_e;

  state_e state_q;
  logic [TileWidth-1:0] tile_q;
  logic [IndexWidth-1:0] chunk_q;
  logic tile_written_q;
  logic array_half_q;
  logic xf_valid_q;
  logic xf_forward_q;
  ev_pkg::xf_src_e xf_src_q;
  ev_pkg::xf_dst_e xf_dst_q;
  logic [SymWidth-1:0] xf_beta_q;
  logic [ColWidth-1:0] xf_col_count_q;
  logic write_valid_q;
  write_cmd_t write_q;
  logic [TagWidth-1:0] write_tag_q;
  logic [TileWidth:0] writes_out_q;

  logic last_chunk;
  logic last_tile;
  logic [ColWidth-1:0] width;
  logic skip;
  logic enter;
  logic write_handshake;
  logic xf_handshake;

  assign last_chunk = (chunk_q == last_chunk_i);
  assign last_tile = (tile_q == last_tile_i);
  assign width = last_tile ? last_width_i : (ColWidth'(1) << lg_tile_i);
  assign write_handshake = write_valid_q && write_ready_i;
  assign xf_handshake = xf_valid_q && xf_ready_i;

  // A chunk is dropped at once when it is all zero, and otherwise enters the array as
  // soon as the pass generator is free. The halves swap in the same cycle.
  assign skip = run_i && (state_q == StChunk) && full_i && all_zero_i;
  assign enter = run_i && (state_q == StChunk) && full_i && !all_zero_i && xf_ready_i &&
      !xf_valid_q;

  // Write command of the tile
  write_cmd_t next_write;

  always_comb begin
    next_write = '0;
    next_write.kind = tile_written_q ? ev_pkg::WriteRows : ev_pkg::WriteZeroRows;
    next_write.src = ev_pkg::WriteSrcXform;
    next_write.half = array_half_q;
    next_write.lg_cols = lg_tile_i;
    next_write.pos_base = '0;
    next_write.row_count = IndexWidth'(1) << lg_t_i;
    next_write.src_row = '0;
    next_write.col_base = ev_pkg::ShardBytesWidth'(tile_q) << lg_tile_i;
    next_write.col_count = width;
    next_write.only_bad = 1'b0;
    next_write.tag = write_tag_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StChunk;
      tile_q <= '0;
      chunk_q <= '0;
      tile_written_q <= 1'b0;
      array_half_q <= 1'b0;
      xf_valid_q <= 1'b0;
      xf_forward_q <= 1'b0;
      xf_src_q <= ev_pkg::XfSrcSpad;
      xf_dst_q <= ev_pkg::XfDstPbuf;
      xf_beta_q <= '0;
      xf_col_count_q <= '0;
      write_valid_q <= 1'b0;
      write_q <= '0;
      write_tag_q <= '0;
      writes_out_q <= '0;
    end else if (start_i) begin
      state_q <= StChunk;
      tile_q <= '0;
      chunk_q <= IndexWidth'(1);
      tile_written_q <= 1'b0;
      xf_valid_q <= 1'b0;
      write_valid_q <= 1'b0;
      writes_out_q <= '0;
    end else begin
      // Handshakes
      if (xf_handshake) xf_valid_q <= 1'b0;
      if (write_handshake) begin
        write_valid_q <= 1'b0;
        write_tag_q   <= write_tag_q + TagWidth'(1);
      end
      if (write_handshake && !(write_done_valid_i && run_i)) begin
        writes_out_q <= writes_out_q + (TileWidth + 1)'(1);
      end else if (!write_handshake && write_done_valid_i && run_i) begin
        writes_out_q <= writes_out_q - (TileWidth + 1)'(1);
      end

      case (state_q)
        StChunk: begin
          if (enter) begin
            array_half_q <= !array_half_q;
            tile_written_q <= 1'b1;
            xf_valid_q <= 1'b1;
            xf_forward_q <= 1'b0;
            xf_src_q <= ev_pkg::XfSrcSpad;
            xf_dst_q <= tile_written_q ? ev_pkg::XfDstPbufAccum : ev_pkg::XfDstPbuf;
            xf_beta_q <= SymWidth'(chunk_q) << lg_t_i;
            xf_col_count_q <= width;
          end
          if (skip || enter) begin
            if (last_chunk) state_q <= StTileWrite;
            else chunk_q <= chunk_q + IndexWidth'(1);
          end
        end

        // The write command goes first, so ev_wdma waits for the beats of the FFT
        StTileWrite: begin
          if (run_i && !write_valid_q) begin
            write_valid_q <= 1'b1;
            write_q <= next_write;
          end
          if (write_handshake) state_q <= tile_written_q ? StTileFft : StNextTile;
        end

        StTileFft: begin
          if (run_i && xf_ready_i && !xf_valid_q) begin
            xf_valid_q <= 1'b1;
            xf_forward_q <= 1'b1;
            xf_src_q <= ev_pkg::XfSrcPbuf;
            xf_dst_q <= ev_pkg::XfDstWrite;
            xf_beta_q <= '0;
            xf_col_count_q <= width;
            state_q <= StNextTile;
          end
        end

        StNextTile: begin
          tile_written_q <= 1'b0;
          chunk_q <= IndexWidth'(1);
          if (last_tile) begin
            state_q <= StFinish;
          end else begin
            tile_q  <= tile_q + TileWidth'(1);
            state_q <= StChunk;
          end
        end

        StFinish: begin
          if (!xf_valid_q && xf_ready_i && writes_out_q == '0) state_q <= StDone;
        end

        StDone: ;

        default: state_q <= StChunk;
      endcase
    end
  end

  assign take_o = skip || enter;
  assign array_half_o = array_half_q;
  assign xf_valid_o = xf_valid_q;
  assign xf_forward_o = xf_forward_q;
  assign xf_src_o = xf_src_q;
  assign xf_dst_o = xf_dst_q;
  assign xf_half_o = array_half_q;
  assign xf_beta_o = xf_beta_q;
  assign xf_lg_size_o = lg_t_i;
  assign xf_lg_cols_o = lg_tile_i;
  assign xf_col_count_o = xf_col_count_q;
  assign write_valid_o = write_valid_q;
  assign write_o = write_q;
  assign done_o = (state_q == StDone);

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
      write_valid_o && !write_ready_i && !start_i |=> !settled_q || write_valid_o && $stable(
      write_o
  ))
  else $error("ev_seq_tile: write command dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xf_valid_o && !xf_ready_i && !start_i |=> !settled_q || xf_valid_o &&
      $stable(
      {xf_forward_o, xf_src_o, xf_dst_o, xf_half_o, xf_beta_o, xf_col_count_o}
  ))
  else $error("ev_seq_tile: transform request dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_done_valid_i && run_i |-> writes_out_q != '0)
  else $error("ev_seq_tile: write done with no write outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_done_valid_i && run_i |-> write_done_tag_i == write_tag_q - TagWidth'(writes_out_q))
  else $error("ev_seq_tile: write done out of command order");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xf_valid_o && xf_dst_o == ev_pkg::XfDstPbuf |-> !xf_forward_o)
  else $error("ev_seq_tile: parity overwrite by a forward transform");
`endif

endmodule
