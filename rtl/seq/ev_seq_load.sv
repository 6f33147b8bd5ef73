// ENCODE chunk loader. It walks the data chunks of every tile in order and loads each one
// into the scratchpad half that the DMA owns, with zero detection. That half holds one
// chunk at a time: free, loading, or full until the runner takes the chunk.

module ev_seq_load #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type load_cmd_t = logic,
    localparam int unsigned IndexWidth = ev_pkg::ShardIndexWidth,
    localparam int unsigned ColWidth = $clog2(Cfg.half_symbols),
    localparam int unsigned TileWidth = $clog2(ev_pkg::MaxShardBytes)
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
    input logic                  array_half_i,

    // Commands to ev_rdma
    output logic            load_valid_o,
    input  logic            load_ready_i,
    output load_cmd_t       load_o,
    input  logic            load_done_valid_i,
    input  logic      [7:0] load_done_tag_i,
    input  logic            load_all_zero_i,
    input  logic            load_error_i,

    // Loaded chunk toward the runner
    output logic full_o,
    output logic all_zero_o,
    input  logic take_i,
    output logic loading_o
);

  localparam int unsigned TagWidth = 8;

  typedef enum logic [1:0] {
    SlotFree,
    SlotLoading,
    SlotFull
  } slot_e;

  slot_e slot_q;
  logic all_zero_q;
  logic walk_done_q;
  logic [TileWidth-1:0] tile_q;
  logic [IndexWidth-1:0] chunk_q;
  logic load_valid_q;
  load_cmd_t load_q;
  logic [TagWidth-1:0] tag_q;

  logic handshake;
  logic last_chunk;
  logic last_tile;
  logic issue;

  assign handshake = load_valid_q && load_ready_i;
  assign last_chunk = (chunk_q == last_chunk_i);
  assign last_tile = (tile_q == last_tile_i);
  assign issue = run_i && !walk_done_q && (slot_q == SlotFree) && !load_valid_q;

  // Command for the next chunk, into the half that the array does not own
  load_cmd_t next_load;

  always_comb begin
    next_load = '0;
    next_load.kind = ev_pkg::LoadRows;
    next_load.half = !array_half_i;
    next_load.lg_cols = lg_tile_i;
    next_load.pos_base = chunk_q << lg_t_i;
    next_load.row_count = IndexWidth'(1) << lg_t_i;
    next_load.dst_row = '0;
    next_load.col_base = ev_pkg::ShardBytesWidth'(tile_q) << lg_tile_i;
    next_load.col_count = last_tile ? last_width_i : (ColWidth'(1) << lg_tile_i);
    next_load.skip_bad = 1'b0;
    next_load.zero_detect = 1'b1;
    next_load.tag = tag_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= SlotFree;
      all_zero_q <= 1'b0;
      walk_done_q <= 1'b0;
      tile_q <= '0;
      chunk_q <= '0;
      load_valid_q <= 1'b0;
      load_q <= '0;
      tag_q <= '0;
    end else if (start_i) begin
      slot_q <= SlotFree;
      all_zero_q <= 1'b0;
      walk_done_q <= 1'b0;
      tile_q <= '0;
      chunk_q <= IndexWidth'(1);
      load_valid_q <= 1'b0;
    end else begin
      // Offer
      if (issue) begin
        load_valid_q <= 1'b1;
        load_q <= next_load;
      end else if (handshake) begin
        load_valid_q <= 1'b0;
      end

      // Walk: chunks of a tile, then the next tile
      if (handshake) begin
        tag_q <= tag_q + TagWidth'(1);
        if (!last_chunk) begin
          chunk_q <= chunk_q + IndexWidth'(1);
        end else begin
          chunk_q <= IndexWidth'(1);
          tile_q <= tile_q + TileWidth'(1);
          walk_done_q <= last_tile;
        end
      end

      // Half state. An error done leaves the half loading, the job stops on it.
      case (slot_q)
        SlotFree: if (handshake) slot_q <= SlotLoading;
        SlotLoading: begin
          if (load_done_valid_i && !load_error_i) begin
            slot_q <= SlotFull;
            all_zero_q <= load_all_zero_i;
          end
        end
        SlotFull: if (take_i) slot_q <= SlotFree;
        default:  slot_q <= SlotFree;
      endcase
    end
  end

  assign load_valid_o = load_valid_q;
  assign load_o = load_q;
  assign full_o = (slot_q == SlotFull);
  assign all_zero_o = all_zero_q;
  assign loading_o = (slot_q == SlotLoading) || load_valid_q;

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
      load_valid_o && !load_ready_i |=> !settled_q || load_valid_o && $stable(
      load_o
  ))
  else $error("ev_seq_load: load dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_valid_o |-> load_o.half != array_half_i)
  else $error("ev_seq_load: load into the half that the array owns");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (slot_q == SlotLoading) || load_valid_q |=> !settled_q || $stable(
      array_half_i
  ))
  else $error("ev_seq_load: halves swapped under a load");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_done_valid_i && run_i |-> slot_q == SlotLoading)
  else $error("ev_seq_load: load done with no load outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_done_valid_i && run_i |-> load_done_tag_i == load_q.tag)
  else $error("ev_seq_load: load done for another command");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> slot_q == SlotFull)
  else $error("ev_seq_load: chunk taken from a half that holds none");
`endif

endmodule
