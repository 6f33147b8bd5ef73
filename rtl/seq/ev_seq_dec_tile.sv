// Decode program of one tile for RECOVER and REPAIR: the chunk inverse transforms into the
// parity buffer, the syndrome's forward transform at beta*, the locator scale, the inverse
// transform that ev_fix checks, and the forward transforms that ev_fix corrects. A REPAIR
// tile that fails its check has its first failing column solved by ev_kes, the roots
// marked by ev_loc and the locator rebuilt, and then asks for the tile to be loaded again.

module ev_seq_dec_tile #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type kes_cmd_t = logic,
    localparam int unsigned Rows = 1 << Cfg.lg_n_max,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned IndexWidth = ev_pkg::ShardIndexWidth,
    localparam int unsigned ColWidth = $clog2(Cfg.half_symbols),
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
    input logic [      Rows-1:0] bad_rows_i,
    input logic [IndexWidth-1:0] bad_count_i,
    input logic                  repair_i,
    input logic [           7:0] solve_limit_i,

    // Stripe state
    input  logic                first_build_i,
    input  logic                refresh_i,
    input  logic                begin_i,
    input  logic [ColWidth-1:0] array_width_i,
    input  logic                write_busy_i,
    input  logic                reload_i,
    output logic                idle_o,
    output logic                drain_o,
    output logic                rebuild_o,
    output logic                roots_o,
    output logic                reload_o,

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
    input  logic                             passes_idle_i,

    // ev_loc dones
    input logic                  loc_done_valid_i,
    input logic                  loc_fail_i,
    input logic [IndexWidth-1:0] loc_new_roots_i,

    // ev_kes and the column of the failing column's Omega
    output logic                    kes_valid_o,
    input  logic                    kes_ready_i,
    output kes_cmd_t                kes_o,
    input  logic                    kes_done_valid_i,
    input  logic                    kes_fail_i,
    output logic                    own_kes_o,
    output logic                    solving_o,
    output logic                    coef_start_o,
    output logic     [ColWidth-1:0] coef_col_o,
    input  logic                    coef_busy_i,
    output logic     [         7:0] solves_o,

    // ev_fix
    output logic fix_clear_o,
    input logic fix_busy_i,
    input logic fix_fail_i,
    input logic [ColWidth-1:0] fix_first_col_i,

    output logic fail_o
);

  localparam int unsigned SettleCycles = 2;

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
  logic fail_q;
  logic kes_valid_q;
  logic own_kes_q;
  logic [7:0] solves_q;
  logic [7:0] limit_q;
  logic [ColWidth-1:0] fail_col_q;
  logic [7:0] floor_limit;

  // Chunk flags
  logic has_bad;
  logic has_live;

  ev_seq_chunks #(
      .Cfg(Cfg)
  ) u_chunks (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .refresh_i(refresh_i),
      .n_i(n_i),
      .bad_rows_i(bad_rows_i),
      .lg_t_i(lg_t_i),
      .chunk_i(chunk_q),
      .has_bad_o(has_bad),
      .has_live_o(has_live)
  );

  // Geometry
  logic [SymWidth-1:0] beta_star;
  logic [SymWidth-1:0] chunk_point;
  logic [RowWidth-1:0] chunk_row;
  logic last_chunk;
  logic xf_handshake;

  assign beta_star = SymWidth'(1) << lg_n_i;
  assign chunk_row = chunk_q << lg_t_i;
  assign chunk_point = SymWidth'(chunk_row);
  assign last_chunk = (IndexWidth'(chunk_q) == last_chunk_i);
  assign xf_handshake = xf_valid_q && xf_ready_i;

  // At T = 1 a key equation locates nothing (2e + f <= 1 gives e = 0), so the solve fails
  // without a command to ev_kes, which takes lg T from 1 only. It still counts.
  logic no_solver;

  assign no_solver = run_i && (cmp_q == CmpSolve) && (solves_q != limit_q) && !write_busy_i &&
      !coef_busy_i && (lg_t_i == '0);

  // The erasure count of the command is registered when the solve is offered, to keep
  // ev_rdma's count off the command port (it is settled long before a solve)
  logic [IndexWidth-1:0] kes_erasures_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) kes_erasures_q <= '0;
    else if (!kes_valid_q) kes_erasures_q <= bad_count_i;
  end

  always_comb begin
    kes_o = '0;
    kes_o.lg_t = lg_t_i;
    kes_o.lg_n = lg_n_i;
    kes_o.erasures = kes_erasures_q;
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
      if (first_build_i) begin
        limit_q <= (solve_limit_i > floor_limit) ? solve_limit_i : floor_limit;
      end
      if (kes_valid_q && kes_ready_i) begin
        kes_valid_q <= 1'b0;
        own_kes_q   <= 1'b1;
      end else if (kes_done_valid_i) begin
        own_kes_q <= 1'b0;
      end

      // Every solve counts, including one that fails
      if ((kes_valid_q && kes_ready_i) || no_solver) solves_q <= solves_q + 8'd1;

      fix_clear_q <= 1'b0;
      fail_q <= 1'b0;
      if (xf_handshake) xf_valid_q <= 1'b0;

      case (cmp_q)
        CmpIdle: begin
          if (begin_i) begin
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
            if (fix_fail_i && fix_first_col_i < array_width_i) begin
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
          end else if (no_solver) begin
            fail_q <= 1'b1;
            cmp_q  <= CmpIdle;
          end else if (!write_busy_i && !coef_busy_i) begin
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
          if (!run_i || reload_i) cmp_q <= CmpIdle;
        end

        default: cmp_q <= CmpIdle;
      endcase
    end
  end

  assign idle_o = (cmp_q == CmpIdle);
  assign drain_o = (cmp_q == CmpDrain);
  assign reload_o = (cmp_q == CmpReload);
  assign rebuild_o = (cmp_q == CmpSettle) && (settle_q == 2'd3) && run_i;
  assign roots_o = (cmp_q == CmpKes) && kes_done_valid_i && !kes_fail_i;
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
  assign floor_limit = 8'(((IndexWidth'(1) << lg_t_i) - bad_count_i) >> 1);
  assign kes_valid_o = kes_valid_q;
  assign own_kes_o = own_kes_q || kes_valid_q;
  assign solving_o = own_kes_q;
  assign coef_start_o = kes_valid_q && kes_ready_i;
  assign coef_col_o = fail_col_q;
  assign solves_o = solves_q;
  assign fix_clear_o = fix_clear_q;
  assign fail_o = fail_q;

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
      xf_valid_o && !xf_ready_i && !start_i |=> !settled_q || xf_valid_o)
  else $error("ev_seq_dec_tile: transform request dropped before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kes_valid_o && !kes_ready_i && !start_i |=> !settled_q || kes_valid_o)
  else $error("ev_seq_dec_tile: solve dropped before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) begin_i |-> cmp_q == CmpIdle)
  else $error("ev_seq_dec_tile: tile started while the program runs");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kes_valid_o |-> kes_o.erasures == bad_count_i)
  else $error("ev_seq_dec_tile: erasure count moved under an offered solve");
`endif

endmodule
