// DELTA runner. ev_loc puts g_j into its scale table once per job. For every tile, the DMA
// half receives the old parity in rows 0 to T - 1, the new data in row T and the old data
// of shard j in row T + 1. After the swap, two one-row passes leave d = new - old in row 0
// of the parity buffer, and one scale pass adds g_j[p] d to parity row p on its way to
// ev_wdma.

module ev_seq_delta #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type load_cmd_t = logic,
    parameter type write_cmd_t = logic,
    parameter type loc_cmd_t = logic,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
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
    input logic [IndexWidth-1:0] n_i,
    input logic [           3:0] lg_t_i,
    input logic [           3:0] lg_n_i,
    input logic [IndexWidth-1:0] delta_index_i,
    input logic [           3:0] lg_tile_i,
    input logic [ TileWidth-1:0] last_tile_i,
    input logic [  ColWidth-1:0] last_width_i,

    // Loads
    output logic            load_valid_o,
    input  logic            load_ready_i,
    output load_cmd_t       load_o,
    input  logic            load_done_valid_i,
    input  logic      [7:0] load_done_tag_i,
    input  logic            load_error_i,

    // Parity writes
    output logic             write_valid_o,
    input  logic             write_ready_i,
    output write_cmd_t       write_o,
    input  logic             write_done_valid_i,
    input  logic       [7:0] write_done_tag_i,

    output logic array_half_o,

    // Transforms toward the pass generator
    output logic                           xf_valid_o,
    input  logic                           xf_ready_i,
    output ev_pkg::xf_dst_e                xf_dst_o,
    output logic            [         3:0] xf_lg_size_o,
    output logic            [RowWidth-1:0] xf_row_base_o,
    output logic                           xf_scale_o,
    output logic            [ColWidth-1:0] xf_col_count_o,
    input  logic                           passes_idle_i,

    // ev_loc
    output logic     loc_valid_o,
    input  logic     loc_ready_i,
    output loc_cmd_t loc_o,
    input  logic     loc_done_valid_i,
    output logic     own_loc_o,

    output logic offering_o,
    output logic busy_o,
    output logic done_o
);

  localparam int unsigned TagWidth = 8;
  localparam int unsigned LoadsPerTile = 3;

  typedef enum logic [1:0] {
    HalfFree,
    HalfLoading,
    HalfFull
  } half_e;

  typedef enum logic [2:0] {
    RunIdle,
    RunCopy,
    RunAccum,
    RunWrite,
    RunScale,
    RunFinish,
    RunDone
  } run_e;

  // Stripe
  logic build_issued_q;
  logic built_q;
  logic own_loc_q;
  logic loc_valid_q;
  logic array_half_q;

  // Loader
  half_e dma_q;
  logic [TileWidth-1:0] load_tile_q;
  logic [TileWidth-1:0] dma_tile_q;
  logic loads_left_q;
  logic [1:0] part_q;
  logic [1:0] dones_q;
  logic load_valid_q;
  load_cmd_t load_q;
  logic [TagWidth-1:0] load_tag_q;
  logic [TagWidth-1:0] done_tag_q;

  // Runner
  run_e run_q;
  logic [TileWidth-1:0] array_tile_q;
  logic xf_valid_q;
  ev_pkg::xf_dst_e xf_dst_q;
  logic [3:0] xf_lg_size_q;
  logic [RowWidth-1:0] xf_row_base_q;
  logic xf_scale_q;
  logic write_valid_q;
  write_cmd_t write_q;
  logic [TagWidth-1:0] write_tag_q;
  logic [TileWidth:0] writes_out_q;

  logic [IndexWidth-1:0] position;
  logic [RowWidth-1:0] t_rows;
  logic [ColWidth-1:0] load_width;
  logic [ColWidth-1:0] array_width;
  logic load_handshake;
  logic write_handshake;
  logic loc_handshake;
  logic xf_handshake;
  logic swap;

  assign position = delta_index_i + (IndexWidth'(1) << lg_t_i);
  assign t_rows = RowWidth'(1) << lg_t_i;
  assign load_width = (load_tile_q == last_tile_i) ? last_width_i : (ColWidth'(1) << lg_tile_i);
  assign array_width = (array_tile_q == last_tile_i) ? last_width_i : (ColWidth'(1) << lg_tile_i);
  assign load_handshake = load_valid_q && load_ready_i;
  assign write_handshake = write_valid_q && write_ready_i;
  assign loc_handshake = loc_valid_q && loc_ready_i;
  assign xf_handshake = xf_valid_q && xf_ready_i;
  assign swap = run_i && built_q && (run_q == RunIdle) && (dma_q == HalfFull) && passes_idle_i &&
      !xf_valid_q && !load_valid_q;

  always_comb begin
    loc_o = '0;
    loc_o.op = ev_pkg::LocDelta;
    loc_o.lg_t = lg_t_i;
    loc_o.lg_n = lg_n_i;
    loc_o.n = n_i;
    loc_o.delta_row = RowWidth'(position);
  end

  // Old parity, new data, old data of shard j
  load_cmd_t next_load;

  always_comb begin
    next_load = '0;
    next_load.half = !array_half_q;
    next_load.lg_cols = lg_tile_i;
    next_load.col_base = ev_pkg::ShardBytesWidth'(load_tile_q) << lg_tile_i;
    next_load.col_count = load_width;
    next_load.skip_bad = 1'b0;
    next_load.zero_detect = 1'b0;
    next_load.tag = load_tag_q;
    case (part_q)
      2'd0: begin
        next_load.kind = ev_pkg::LoadRows;
        next_load.pos_base = '0;
        next_load.row_count = IndexWidth'(t_rows);
        next_load.dst_row = '0;
      end
      2'd1: begin
        next_load.kind = ev_pkg::LoadDelta;
        next_load.pos_base = position;
        next_load.row_count = IndexWidth'(1);
        next_load.dst_row = t_rows;
      end
      default: begin
        next_load.kind = ev_pkg::LoadRows;
        next_load.pos_base = position;
        next_load.row_count = IndexWidth'(1);
        next_load.dst_row = t_rows + RowWidth'(1);
      end
    endcase
  end

  write_cmd_t next_write;

  always_comb begin
    next_write = '0;
    next_write.kind = ev_pkg::WriteRows;
    next_write.src = ev_pkg::WriteSrcXform;
    next_write.half = array_half_q;
    next_write.lg_cols = lg_tile_i;
    next_write.pos_base = '0;
    next_write.row_count = IndexWidth'(t_rows);
    next_write.src_row = '0;
    next_write.col_base = ev_pkg::ShardBytesWidth'(array_tile_q) << lg_tile_i;
    next_write.col_count = array_width;
    next_write.only_bad = 1'b0;
    next_write.tag = write_tag_q;
  end

  // g_j, loads and halves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_issued_q <= 1'b0;
      built_q <= 1'b0;
      own_loc_q <= 1'b0;
      loc_valid_q <= 1'b0;
      array_half_q <= 1'b0;
      dma_q <= HalfFree;
      load_tile_q <= '0;
      dma_tile_q <= '0;
      loads_left_q <= 1'b0;
      part_q <= '0;
      dones_q <= '0;
      load_valid_q <= 1'b0;
      load_q <= '0;
      load_tag_q <= '0;
      done_tag_q <= '0;
    end else if (start_i) begin
      done_tag_q <= load_tag_q;
      build_issued_q <= 1'b0;
      built_q <= 1'b0;
      own_loc_q <= 1'b0;
      loc_valid_q <= 1'b0;
      dma_q <= HalfFree;
      load_tile_q <= '0;
      loads_left_q <= 1'b1;
      part_q <= '0;
      dones_q <= '0;
      load_valid_q <= 1'b0;
    end else begin
      if (run_i && !build_issued_q) begin
        loc_valid_q <= 1'b1;
        build_issued_q <= 1'b1;
      end else if (loc_handshake) begin
        loc_valid_q <= 1'b0;
      end
      if (loc_handshake) own_loc_q <= 1'b1;
      else if (loc_done_valid_i) own_loc_q <= 1'b0;
      if (loc_done_valid_i) built_q <= 1'b1;

      if (swap) array_half_q <= !array_half_q;

      if (run_i && loads_left_q && !load_valid_q && !swap &&
          ((dma_q == HalfFree && part_q == 2'd0) || (dma_q == HalfLoading && part_q != 2'd0)))
      begin
        load_valid_q <= 1'b1;
        load_q <= next_load;
      end else if (load_handshake) begin
        load_valid_q <= 1'b0;
      end

      if (load_handshake) begin
        load_tag_q <= load_tag_q + TagWidth'(1);
        if (part_q == 2'(LoadsPerTile - 1)) begin
          part_q <= '0;
          dma_tile_q <= load_tile_q;
          load_tile_q <= load_tile_q + TileWidth'(1);
          loads_left_q <= (load_tile_q != last_tile_i);
        end else begin
          part_q <= part_q + 2'd1;
        end
      end

      if (load_done_valid_i && run_i) done_tag_q <= done_tag_q + TagWidth'(1);

      case (dma_q)
        HalfFree: begin
          if (load_handshake) begin
            dma_q   <= HalfLoading;
            dones_q <= '0;
          end
        end
        HalfLoading: begin
          if (load_done_valid_i && !load_error_i) begin
            dones_q <= dones_q + 2'd1;
            if (dones_q == 2'(LoadsPerTile - 1)) dma_q <= HalfFull;
          end
        end
        HalfFull: if (swap) dma_q <= HalfFree;
        default:  dma_q <= HalfFree;
      endcase
    end
  end

  // Tile passes and parity writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= RunIdle;
      array_tile_q <= '0;
      xf_valid_q <= 1'b0;
      xf_dst_q <= ev_pkg::XfDstPbuf;
      xf_lg_size_q <= '0;
      xf_row_base_q <= '0;
      xf_scale_q <= 1'b0;
      write_valid_q <= 1'b0;
      write_q <= '0;
      write_tag_q <= '0;
      writes_out_q <= '0;
    end else if (start_i) begin
      run_q <= RunIdle;
      xf_valid_q <= 1'b0;
      write_valid_q <= 1'b0;
      writes_out_q <= '0;
    end else begin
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

      case (run_q)
        RunIdle: begin
          if (swap) begin
            array_tile_q <= dma_tile_q;
            run_q <= RunCopy;
          end else if (run_i && built_q && !loads_left_q && dma_q == HalfFree &&
                       !load_valid_q) begin
            run_q <= RunFinish;
          end
        end

        // d = new - old into parity-buffer row 0
        RunCopy: begin
          if (!run_i) begin
            run_q <= RunIdle;
          end else if (!xf_valid_q) begin
            xf_valid_q <= 1'b1;
            xf_dst_q <= ev_pkg::XfDstPbuf;
            xf_lg_size_q <= '0;
            xf_row_base_q <= t_rows;
            xf_scale_q <= 1'b0;
            run_q <= RunAccum;
          end
        end
        RunAccum: begin
          if (!run_i) begin
            run_q <= RunIdle;
          end else if (xf_handshake) begin
            xf_valid_q <= 1'b1;
            xf_dst_q <= ev_pkg::XfDstPbufAccum;
            xf_row_base_q <= t_rows + RowWidth'(1);
            run_q <= RunWrite;
          end
        end

        // The write command goes first, so ev_wdma waits for the beats of the scale pass
        RunWrite: begin
          if (!run_i) begin
            run_q <= RunIdle;
          end else if (xf_handshake) begin
            write_valid_q <= 1'b1;
            write_q <= next_write;
            run_q <= RunScale;
          end
        end
        RunScale: begin
          if (!run_i) begin
            run_q <= RunIdle;
          end else if (write_handshake) begin
            xf_valid_q <= 1'b1;
            xf_dst_q <= ev_pkg::XfDstWrite;
            xf_lg_size_q <= lg_t_i;
            xf_row_base_q <= '0;
            xf_scale_q <= 1'b1;
          end else if (xf_handshake) begin
            run_q <= RunIdle;
          end
        end

        RunFinish: if (passes_idle_i && !xf_valid_q && writes_out_q == '0) run_q <= RunDone;
        RunDone:   ;
        default:   run_q <= RunIdle;
      endcase
    end
  end

  assign load_valid_o = load_valid_q;
  assign load_o = load_q;
  assign write_valid_o = write_valid_q;
  assign write_o = write_q;
  assign array_half_o = array_half_q;
  assign xf_valid_o = xf_valid_q;
  assign xf_dst_o = xf_dst_q;
  assign xf_lg_size_o = xf_lg_size_q;
  assign xf_row_base_o = xf_row_base_q;
  assign xf_scale_o = xf_scale_q;
  assign xf_col_count_o = array_width;
  assign loc_valid_o = loc_valid_q;
  assign own_loc_o = own_loc_q || loc_valid_q;
  assign offering_o = load_valid_q || write_valid_q || loc_valid_q;
  assign busy_o = own_loc_q || loc_valid_q;
  assign done_o = (run_q == RunDone);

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
      load_valid_o && !load_ready_i && !start_i |=> !settled_q || load_valid_o && $stable(
      load_o
  ))
  else $error("ev_seq_delta: load dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid_o && !write_ready_i && !start_i |=> !settled_q || write_valid_o && $stable(
      write_o
  ))
  else $error("ev_seq_delta: write command dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_valid_o |-> load_o.half != array_half_o)
  else $error("ev_seq_delta: load into the half that the array owns");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_done_valid_i && run_i |-> dma_q == HalfLoading)
  else $error("ev_seq_delta: load done with no tile load outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_done_valid_i && run_i |-> load_done_tag_i == done_tag_q)
  else $error("ev_seq_delta: load done out of command order");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_done_valid_i && run_i |-> writes_out_q != '0)
  else $error("ev_seq_delta: write done with no write outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_done_valid_i && run_i |-> write_done_tag_i == write_tag_q - TagWidth'(writes_out_q))
  else $error("ev_seq_delta: write done out of command order");
`endif

endmodule
