// Decode runner of RECOVER and REPAIR. It has ev_loc build the erasure locator while the
// first tile loads, then runs every tile through the decode program: chunk inverse
// transforms into the parity buffer, the syndrome's forward transform at beta*, the locator
// scale, the inverse transform that ev_fix checks, and the forward transforms that ev_fix
// corrects. The halves swap once a tile is computed and the next one loaded, and the
// corrected rows of a tile are written from the DMA half while the refill skips them. When
// a REPAIR tile fails, its first failing column is solved by ev_kes, ev_loc marks the roots
// and rebuilds the locator, and the tile is loaded and decoded again.

module ev_seq_dec #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type load_cmd_t = logic,
    parameter type write_cmd_t = logic,
    parameter type loc_cmd_t = logic,
    parameter type kes_cmd_t = logic,
    localparam int unsigned Rows = 1 << Cfg.lg_n_max,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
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
    input logic [IndexWidth-1:0] n_i,
    input logic [           3:0] lg_t_i,
    input logic [           3:0] lg_n_i,
    input logic [IndexWidth-1:0] last_chunk_i,
    input logic [           3:0] lg_tile_i,
    input logic [ TileWidth-1:0] last_tile_i,
    input logic [  ColWidth-1:0] last_width_i,
    input logic [      Rows-1:0] bad_rows_i,
    input logic [IndexWidth-1:0] bad_count_i,
    input logic                  repair_i,
    input logic [           7:0] solve_limit_i,

    // Loads
    output logic            load_valid_o,
    input  logic            load_ready_i,
    output load_cmd_t       load_o,
    input  logic            load_done_valid_i,
    input  logic      [7:0] load_done_tag_i,
    input  logic            load_error_i,

    // Write-out of the corrected rows
    output logic             write_valid_o,
    input  logic             write_ready_i,
    output write_cmd_t       write_o,
    input  logic             write_done_valid_i,
    input  logic       [7:0] write_done_tag_i,

    output logic array_half_o,

    // Transforms toward the pass generator
    output logic                             xf_valid_o,
    input  logic                             xf_ready_i,
    output logic                             xf_forward_o,
    output ev_pkg::xf_src_e                  xf_src_o,
    output ev_pkg::xf_dst_e                  xf_dst_o,
    output logic                             xf_work_spad_o,
    output logic              [SymWidth-1:0] xf_beta_o,
    output logic              [RowWidth-1:0] xf_row_base_o,
    output logic                             xf_mask_first_o,
    output logic                             xf_scale_o,
    output ev_pkg::fix_mode_e                xf_fix_mode_o,
    output logic              [ColWidth-1:0] xf_col_count_o,
    input  logic                             passes_idle_i,

    // ev_loc
    output logic                      loc_valid_o,
    input  logic                      loc_ready_i,
    output loc_cmd_t                  loc_o,
    input  logic                      loc_done_valid_i,
    input  logic                      loc_fail_i,
    input  logic     [IndexWidth-1:0] loc_new_roots_i,
    output logic                      own_loc_o,

    // ev_kes and the column of the failing column's Omega
    output logic                      kes_valid_o,
    input  logic                      kes_ready_i,
    output kes_cmd_t                  kes_o,
    input  logic                      kes_done_valid_i,
    input  logic                      kes_fail_i,
    input  logic     [IndexWidth-1:0] kes_degree_i,
    output logic                      own_kes_o,
    output logic                      coef_start_o,
    output logic     [  ColWidth-1:0] coef_col_o,
    input  logic                      coef_busy_i,
    output logic     [           7:0] solves_o,

    // ev_fix
    output logic fix_clear_o,
    input logic fix_busy_i,
    input logic fix_fail_i,
    input logic [ColWidth-1:0] fix_first_col_i,

    output logic offering_o,
    output logic busy_o,
    output logic fail_o,
    output logic done_o
);

  localparam int unsigned TagWidth = 8;
  localparam int unsigned SettleCycles = 2;

  typedef enum logic [1:0] {
    HalfFree,
    HalfLoading,
    HalfFull
  } half_e;

  typedef enum logic [1:0] {
    ArrayEmpty,
    ArrayComputing,
    ArrayComputed
  } array_e;

  typedef enum logic [4:0] {
    CmpIdle,
    CmpFwdLook,
    CmpFwdAct,
    CmpFwdWait,
    CmpSyndrome,
    CmpScale,
    CmpCheck,
    CmpJudge,
    CmpBackLook,
    CmpBackAct,
    CmpBackWait,
    CmpDrain,
    CmpSolve,
    CmpKes,
    CmpRoots,
    CmpSettle,
    CmpRebuild,
    CmpReload
  } cmp_e;

  // Stripe and halves
  logic built_q;
  logic build_issued_q;
  logic own_loc_q;
  logic loc_valid_q;
  logic array_half_q;
  half_e dma_q;
  array_e array_q;
  logic [TileWidth-1:0] load_tile_q;
  logic loads_left_q;
  logic [TileWidth-1:0] dma_tile_q;
  logic [TileWidth-1:0] array_tile_q;
  logic load_valid_q;
  load_cmd_t load_q;
  logic [TagWidth-1:0] load_tag_q;
  logic write_valid_q;
  write_cmd_t write_q;
  logic [TagWidth-1:0] write_tag_q;
  logic write_busy_q;
  logic fail_q;
  ev_pkg::loc_op_e loc_op_q;
  logic [IndexWidth-1:0] loc_degree_q;
  logic kes_valid_q;
  logic own_kes_q;
  logic [7:0] solves_q;
  logic [7:0] limit_q;
  logic [ColWidth-1:0] fail_col_q;

  // Tile program
  cmp_e cmp_q;
  logic [RowWidth-1:0] chunk_q;
  logic pbuf_started_q;
  logic [1:0] settle_q;
  logic xf_valid_q;
  logic xf_forward_q;
  ev_pkg::xf_src_e xf_src_q;
  ev_pkg::xf_dst_e xf_dst_q;
  logic xf_work_spad_q;
  logic [SymWidth-1:0] xf_beta_q;
  logic [RowWidth-1:0] xf_row_base_q;
  logic xf_mask_first_q;
  logic xf_scale_q;
  ev_pkg::fix_mode_e xf_fix_mode_q;
  logic fix_clear_q;

  logic has_bad;
  logic has_live;
  logic refresh;
  logic [7:0] floor_limit;

  ev_seq_chunks #(
      .Cfg(Cfg)
  ) u_chunks (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .refresh_i(refresh),
      .n_i(n_i),
      .bad_rows_i(bad_rows_i),
      .lg_t_i(lg_t_i),
      .chunk_i(chunk_q),
      .has_bad_o(has_bad),
      .has_live_o(has_live)
  );

  // Geometry
  logic [ColWidth-1:0] load_width;
  logic [ColWidth-1:0] array_width;
  logic [SymWidth-1:0] beta_star;
  logic [SymWidth-1:0] chunk_point;
  logic [RowWidth-1:0] chunk_row;
  logic last_chunk;

  assign load_width  = (load_tile_q == last_tile_i) ? last_width_i : (ColWidth'(1) << lg_tile_i);
  assign array_width = (array_tile_q == last_tile_i) ? last_width_i : (ColWidth'(1) << lg_tile_i);
  assign beta_star   = SymWidth'(1) << lg_n_i;
  assign chunk_row   = chunk_q << lg_t_i;
  assign chunk_point = SymWidth'(chunk_row);
  assign last_chunk  = (IndexWidth'(chunk_q) == last_chunk_i);

  // Handshakes
  logic load_handshake;
  logic write_handshake;
  logic loc_handshake;
  logic xf_handshake;

  assign load_handshake = load_valid_q && load_ready_i;
  assign write_handshake = write_valid_q && write_ready_i;
  assign loc_handshake = loc_valid_q && loc_ready_i;
  assign xf_handshake = xf_valid_q && xf_ready_i;
  // The locator is built at stripe start and again after every accepted solve, and the
  // live-row map is taken with it
  logic rebuild;
  logic roots;
  logic reload;
  logic first_build;

  assign first_build = run_i && !build_issued_q && !loc_valid_q;
  assign refresh = first_build || rebuild;

  // Halves swap once the array is free and the DMA half holds a tile (or the array holds a
  // computed tile that has to go out), with no DMA traffic on the DMA half
  logic swap;

  assign swap = run_i && built_q && (array_q != ArrayComputing) && (cmp_q == CmpIdle) &&
      passes_idle_i && !write_busy_q && !load_valid_q && (dma_q != HalfLoading) &&
      ((dma_q == HalfFull) || (array_q == ArrayComputed));

  // Commands
  load_cmd_t  next_load;
  write_cmd_t next_write;

  always_comb begin
    next_load = '0;
    next_load.kind = ev_pkg::LoadRows;
    next_load.half = !array_half_q;
    next_load.lg_cols = lg_tile_i;
    next_load.pos_base = '0;
    next_load.row_count = IndexWidth'(1) << lg_n_i;
    next_load.dst_row = '0;
    next_load.col_base = ev_pkg::ShardBytesWidth'(load_tile_q) << lg_tile_i;
    next_load.col_count = load_width;
    next_load.skip_bad = 1'b1;
    next_load.zero_detect = 1'b0;
    next_load.tag = load_tag_q;
  end

  // The write-out leaves in the swap cycle, from the half that the array has just left
  always_comb begin
    next_write = '0;
    next_write.kind = ev_pkg::WriteRows;
    next_write.src = ev_pkg::WriteSrcSpad;
    next_write.half = array_half_q;
    next_write.lg_cols = lg_tile_i;
    next_write.pos_base = '0;
    next_write.row_count = n_i;
    next_write.src_row = '0;
    next_write.col_base = ev_pkg::ShardBytesWidth'(array_tile_q) << lg_tile_i;
    next_write.col_count = array_width;
    next_write.only_bad = 1'b1;
    next_write.tag = write_tag_q;
  end

  always_comb begin
    loc_o = '0;
    loc_o.op = loc_op_q;
    loc_o.lg_t = lg_t_i;
    loc_o.lg_n = lg_n_i;
    loc_o.n = n_i;
    loc_o.degree = loc_degree_q;
  end

  always_comb begin
    kes_o = '0;
    kes_o.lg_t = lg_t_i;
    kes_o.lg_n = lg_n_i;
    kes_o.erasures = bad_count_i;
  end

  // Stripe state, loads and write-outs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      built_q <= 1'b0;
      build_issued_q <= 1'b0;
      own_loc_q <= 1'b0;
      loc_valid_q <= 1'b0;
      loc_op_q <= ev_pkg::LocBuild;
      loc_degree_q <= '0;
      array_half_q <= 1'b0;
      dma_q <= HalfFree;
      array_q <= ArrayEmpty;
      load_tile_q <= '0;
      loads_left_q <= 1'b0;
      dma_tile_q <= '0;
      array_tile_q <= '0;
      load_valid_q <= 1'b0;
      load_q <= '0;
      load_tag_q <= '0;
      write_valid_q <= 1'b0;
      write_q <= '0;
      write_tag_q <= '0;
      write_busy_q <= 1'b0;
    end else if (start_i) begin
      built_q <= 1'b0;
      build_issued_q <= 1'b0;
      own_loc_q <= 1'b0;
      loc_valid_q <= 1'b0;
      dma_q <= HalfFree;
      array_q <= ArrayEmpty;
      load_tile_q <= '0;
      loads_left_q <= 1'b1;
      load_valid_q <= 1'b0;
      write_valid_q <= 1'b0;
      write_busy_q <= 1'b0;
    end else begin
      // Locator of the stripe, and the roots of a solve
      if (refresh) begin
        loc_valid_q <= 1'b1;
        loc_op_q <= ev_pkg::LocBuild;
        build_issued_q <= 1'b1;
      end else if (roots) begin
        loc_valid_q <= 1'b1;
        loc_op_q <= ev_pkg::LocRoots;
        loc_degree_q <= kes_degree_i;
      end else if (loc_handshake) begin
        loc_valid_q <= 1'b0;
      end
      if (loc_handshake) own_loc_q <= 1'b1;
      else if (loc_done_valid_i) own_loc_q <= 1'b0;
      if (loc_done_valid_i && loc_op_q == ev_pkg::LocBuild) built_q <= 1'b1;

      // A solve discards the tile in the array and whatever the DMA half holds, and the
      // tile is loaded again with the grown bad set
      if (reload) begin
        load_tile_q <= array_tile_q;
        loads_left_q <= 1'b1;
        dma_q <= HalfFree;
      end

      // Next tile into the DMA half
      if (run_i && loads_left_q && (dma_q == HalfFree) && !load_valid_q && !swap && !reload) begin
        load_valid_q <= 1'b1;
        load_q <= next_load;
      end else if (load_handshake) begin
        load_valid_q <= 1'b0;
      end
      if (load_handshake) begin
        load_tag_q <= load_tag_q + TagWidth'(1);
        dma_tile_q <= load_tile_q;
        load_tile_q <= load_tile_q + TileWidth'(1);
        loads_left_q <= (load_tile_q != last_tile_i);
        dma_q <= HalfLoading;
      end
      if (load_done_valid_i && !load_error_i && dma_q == HalfLoading) dma_q <= HalfFull;

      // Swap
      if (swap) begin
        array_half_q <= !array_half_q;
        if (array_q == ArrayComputed) begin
          write_valid_q <= 1'b1;
          write_q <= next_write;
          write_busy_q <= 1'b1;
        end
        if (dma_q == HalfFull) begin
          array_q <= ArrayComputing;
          array_tile_q <= dma_tile_q;
          dma_q <= HalfFree;
        end else begin
          array_q <= ArrayEmpty;
        end
      end else if (array_q == ArrayComputing && cmp_q == CmpDrain && passes_idle_i &&
                   !fix_busy_i) begin
        array_q <= ArrayComputed;
      end else if (reload) begin
        array_q <= ArrayEmpty;
      end

      if (write_handshake) begin
        write_valid_q <= 1'b0;
        write_tag_q   <= write_tag_q + TagWidth'(1);
      end
      if (write_done_valid_i && write_busy_q && !write_valid_q) write_busy_q <= 1'b0;
    end
  end

  // Tile program
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_q <= CmpIdle;
      chunk_q <= '0;
      pbuf_started_q <= 1'b0;
      settle_q <= '0;
      xf_valid_q <= 1'b0;
      xf_forward_q <= 1'b0;
      xf_src_q <= ev_pkg::XfSrcSpad;
      xf_dst_q <= ev_pkg::XfDstPbuf;
      xf_work_spad_q <= 1'b0;
      xf_beta_q <= '0;
      xf_row_base_q <= '0;
      xf_mask_first_q <= 1'b0;
      xf_scale_q <= 1'b0;
      xf_fix_mode_q <= ev_pkg::FixOff;
      fix_clear_q <= 1'b0;
      fail_q <= 1'b0;
      kes_valid_q <= 1'b0;
      own_kes_q <= 1'b0;
      solves_q <= '0;
      limit_q <= '0;
      fail_col_q <= '0;
    end else if (start_i) begin
      cmp_q <= CmpIdle;
      xf_valid_q <= 1'b0;
      fix_clear_q <= 1'b0;
      fail_q <= 1'b0;
      kes_valid_q <= 1'b0;
      own_kes_q <= 1'b0;
      solves_q <= '0;
    end else begin
      // Solve limit, raised to floor((T - f) / 2) with f the shards marked erased
      if (first_build) begin
        limit_q <= (solve_limit_i > floor_limit) ? solve_limit_i : floor_limit;
      end
      // Every solve counts, including one that fails
      if (kes_valid_q && kes_ready_i) begin
        kes_valid_q <= 1'b0;
        own_kes_q <= 1'b1;
        solves_q <= solves_q + 8'd1;
      end else if (kes_done_valid_i) begin
        own_kes_q <= 1'b0;
      end

      fix_clear_q <= 1'b0;
      fail_q <= 1'b0;
      if (xf_handshake) xf_valid_q <= 1'b0;

      case (cmp_q)
        CmpIdle: begin
          if (swap && dma_q == HalfFull) begin
            cmp_q <= CmpFwdLook;
            chunk_q <= '0;
            pbuf_started_q <= 1'b0;
          end
        end

        // Syndrome: chunk inverse transforms, bad rows masked on the first pass
        CmpFwdLook: cmp_q <= CmpFwdAct;
        CmpFwdAct: begin
          if (!run_i) begin
            cmp_q <= CmpIdle;
          end else if (has_live) begin
            xf_valid_q <= 1'b1;
            xf_forward_q <= 1'b0;
            xf_src_q <= ev_pkg::XfSrcSpad;
            xf_dst_q <= pbuf_started_q ? ev_pkg::XfDstPbufAccum : ev_pkg::XfDstPbuf;
            xf_work_spad_q <= 1'b1;
            xf_beta_q <= chunk_point;
            xf_row_base_q <= chunk_row;
            xf_mask_first_q <= 1'b1;
            xf_scale_q <= 1'b0;
            xf_fix_mode_q <= ev_pkg::FixOff;
            pbuf_started_q <= 1'b1;
            cmp_q <= CmpFwdWait;
          end else if (last_chunk) begin
            cmp_q <= CmpSyndrome;
          end else begin
            chunk_q <= chunk_q + RowWidth'(1);
            cmp_q   <= CmpFwdLook;
          end
        end
        CmpFwdWait: begin
          if (xf_handshake) begin
            if (last_chunk) begin
              cmp_q <= CmpSyndrome;
            end else begin
              chunk_q <= chunk_q + RowWidth'(1);
              cmp_q   <= CmpFwdLook;
            end
          end
        end

        // Forward transform of S at beta*, in the parity buffer
        CmpSyndrome: begin
          if (!run_i) begin
            cmp_q <= CmpIdle;
          end else if (!xf_valid_q) begin
            xf_valid_q <= 1'b1;
            xf_forward_q <= 1'b1;
            xf_src_q <= ev_pkg::XfSrcPbuf;
            xf_dst_q <= ev_pkg::XfDstPbuf;
            xf_work_spad_q <= 1'b0;
            xf_beta_q <= beta_star;
            xf_row_base_q <= '0;
            xf_mask_first_q <= 1'b0;
            xf_scale_q <= 1'b0;
            xf_fix_mode_q <= ev_pkg::FixOff;
          end else if (xf_handshake) begin
            cmp_q <= CmpScale;
          end
        end

        // Times Lambda_B on the coset, factors from ev_loc
        CmpScale: begin
          if (!run_i) begin
            cmp_q <= CmpIdle;
          end else if (!xf_valid_q) begin
            xf_valid_q <= 1'b1;
            xf_forward_q <= 1'b0;
            xf_beta_q <= '0;
            xf_scale_q <= 1'b1;
          end else if (xf_handshake) begin
            cmp_q <= CmpCheck;
          end
        end

        // Omega by the inverse transform at beta*, checked by ev_fix on its last pass
        CmpCheck: begin
          if (!run_i) begin
            cmp_q <= CmpIdle;
          end else if (!xf_valid_q) begin
            xf_valid_q <= 1'b1;
            xf_forward_q <= 1'b0;
            xf_beta_q <= beta_star;
            xf_scale_q <= 1'b0;
            xf_fix_mode_q <= ev_pkg::FixCheck;
            fix_clear_q <= 1'b1;
          end else if (xf_handshake) begin
            cmp_q <= CmpJudge;
            settle_q <= '0;
          end
        end

        // ev_fix holds the result once the check pass is done and its pipeline empty
        CmpJudge: begin
          if (passes_idle_i && settle_q != 2'(SettleCycles)) settle_q <= settle_q + 2'd1;
          if (!run_i) begin
            cmp_q <= CmpIdle;
          end else if (passes_idle_i && settle_q == 2'(SettleCycles) && !fix_busy_i) begin
            // Columns past the tile width hold stale data, so only a failing column
            // inside the tile fails it
            if (fix_fail_i && fix_first_col_i < array_width) begin
              fail_col_q <= fix_first_col_i;
              if (repair_i) begin
                cmp_q <= CmpSolve;
              end else begin
                fail_q <= 1'b1;
                cmp_q  <= CmpIdle;
              end
            end else begin
              chunk_q <= '0;
              cmp_q   <= CmpBackLook;
            end
          end
        end

        // Correction: forward transforms of Omega into the chunks that hold bad rows
        CmpBackLook: cmp_q <= CmpBackAct;
        CmpBackAct: begin
          if (!run_i) begin
            cmp_q <= CmpIdle;
          end else if (has_bad) begin
            xf_valid_q <= 1'b1;
            xf_forward_q <= 1'b1;
            xf_src_q <= ev_pkg::XfSrcPbuf;
            xf_dst_q <= ev_pkg::XfDstSpad;
            xf_work_spad_q <= 1'b1;
            xf_beta_q <= chunk_point;
            xf_row_base_q <= chunk_row;
            xf_mask_first_q <= 1'b0;
            xf_scale_q <= 1'b0;
            xf_fix_mode_q <= ev_pkg::FixForney;
            cmp_q <= CmpBackWait;
          end else if (last_chunk) begin
            cmp_q <= CmpDrain;
          end else begin
            chunk_q <= chunk_q + RowWidth'(1);
            cmp_q   <= CmpBackLook;
          end
        end
        CmpBackWait: begin
          if (xf_handshake) begin
            if (last_chunk) begin
              cmp_q <= CmpDrain;
            end else begin
              chunk_q <= chunk_q + RowWidth'(1);
              cmp_q   <= CmpBackLook;
            end
          end
        end

        CmpDrain: if (passes_idle_i && !fix_busy_i) cmp_q <= CmpIdle;

        // Solve of the first failing column. Marks may only come once the write-out of the
        // tile before has read its rows, because that tile passed without the new shards.
        CmpSolve: begin
          if (!run_i) begin
            cmp_q <= CmpIdle;
          end else if (solves_q == limit_q) begin
            fail_q <= 1'b1;
            cmp_q  <= CmpIdle;
          end else if (!write_busy_q && !coef_busy_i) begin
            kes_valid_q <= 1'b1;
            cmp_q <= CmpKes;
          end
        end
        // ev_kes holds a successful solve's t_i until ev_loc takes it, so LocRoots follows
        // even when the job has stopped meanwhile
        CmpKes: begin
          if (kes_done_valid_i) begin
            if (kes_fail_i) begin
              fail_q <= run_i;
              cmp_q  <= CmpIdle;
            end else begin
              cmp_q <= CmpRoots;
            end
          end
        end
        CmpRoots: begin
          if (loc_done_valid_i) begin
            if (!run_i) begin
              cmp_q <= CmpIdle;
            end else if (loc_fail_i || loc_new_roots_i == '0) begin
              fail_q <= 1'b1;
              cmp_q  <= CmpIdle;
            end else begin
              settle_q <= '0;
              cmp_q <= CmpSettle;
            end
          end
        end

        // ev_rdma shows the marks in the bad set a few cycles after the last one
        CmpSettle: begin
          settle_q <= settle_q + 2'd1;
          if (settle_q == 2'd3) cmp_q <= CmpRebuild;
        end
        CmpRebuild: begin
          if (loc_done_valid_i) cmp_q <= run_i ? CmpReload : CmpIdle;
        end
        CmpReload: begin
          if (!run_i || reload) cmp_q <= CmpIdle;
        end

        default: cmp_q <= CmpIdle;
      endcase
    end
  end

  assign load_valid_o = load_valid_q;
  assign load_o = load_q;
  assign write_valid_o = write_valid_q;
  assign write_o = write_q;
  assign array_half_o = array_half_q;
  assign xf_valid_o = xf_valid_q;
  assign xf_forward_o = xf_forward_q;
  assign xf_src_o = xf_src_q;
  assign xf_dst_o = xf_dst_q;
  assign xf_work_spad_o = xf_work_spad_q;
  assign xf_beta_o = xf_beta_q;
  assign xf_row_base_o = xf_row_base_q;
  assign xf_mask_first_o = xf_mask_first_q;
  assign xf_scale_o = xf_scale_q;
  assign xf_fix_mode_o = xf_fix_mode_q;
  assign xf_col_count_o = array_width;
  assign rebuild = (cmp_q == CmpSettle) && (settle_q == 2'd3) && run_i;
  assign roots = (cmp_q == CmpKes) && kes_done_valid_i && !kes_fail_i;
  assign reload = (cmp_q == CmpReload) && run_i && (dma_q != HalfLoading) && !load_valid_q &&
      !write_busy_q && passes_idle_i;
  assign floor_limit = 8'(((IndexWidth'(1) << lg_t_i) - bad_count_i) >> 1);
  assign kes_valid_o = kes_valid_q;
  assign own_kes_o = own_kes_q || kes_valid_q;
  assign coef_start_o = kes_valid_q && kes_ready_i;
  assign coef_col_o = fail_col_q;
  assign solves_o = solves_q;
  assign loc_valid_o = loc_valid_q;
  assign own_loc_o = own_loc_q || loc_valid_q;
  assign fix_clear_o = fix_clear_q;
  assign offering_o = load_valid_q || write_valid_q || loc_valid_q || kes_valid_q;
  assign busy_o = own_loc_q || loc_valid_q || own_kes_q || kes_valid_q;
  assign fail_o = fail_q;
  assign done_o = run_i && built_q && !loads_left_q && (dma_q == HalfFree) &&
      (array_q == ArrayEmpty) && (cmp_q == CmpIdle) && !write_busy_q && !load_valid_q &&
      passes_idle_i;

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
  else $error("ev_seq_dec: load dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid_o && !write_ready_i && !start_i |=> !settled_q || write_valid_o && $stable(
      write_o
  ))
  else $error("ev_seq_dec: write-out dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xf_valid_o && !xf_ready_i && !start_i |=> !settled_q || xf_valid_o)
  else $error("ev_seq_dec: transform request dropped before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_valid_o |-> load_o.half != array_half_o)
  else $error("ev_seq_dec: load into the half that the array owns");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_done_valid_i && run_i |-> dma_q == HalfLoading && load_done_tag_i == load_q.tag)
  else $error("ev_seq_dec: load done with no tile load outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_done_valid_i && run_i |-> write_busy_q && write_done_tag_i == write_q.tag)
  else $error("ev_seq_dec: write done with no write-out outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      swap |-> passes_idle_i && dma_q != HalfLoading && !write_busy_q)
  else $error("ev_seq_dec: halves swapped under a pass, a load or a write-out");
  assert property (@(posedge clk_i) disable iff (!rst_ni) xf_valid_o && !own_loc_q |-> built_q)
  else $error("ev_seq_dec: tile transform before the locator was built");
`endif

endmodule
