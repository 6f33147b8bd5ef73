// VERIFY runner. Each tile is loaded whole, its syndrome S is formed in the parity buffer
// as in ENCODE with the parity chunk included, and S on the coset beta* is kept in the
// scratchpad rows 0 to T - 1 of the array half. From there every check is one scale pass by
// the suspects' locator and one inverse transform that ev_fix checks, from the current
// column on. The first column that the suspects do not explain is solved from its S with
// no erasures, its roots join the suspects in ev_rdma's bad set, and the check resumes at
// the next column. No shard is written.

module ev_seq_verify #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type load_cmd_t = logic,
    parameter type loc_cmd_t = logic,
    parameter type kes_cmd_t = logic,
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
    input logic [IndexWidth-1:0] bad_count_i,

    // Loads
    output logic            load_valid_o,
    input  logic            load_ready_i,
    output load_cmd_t       load_o,
    input  logic            load_done_valid_i,
    input  logic      [7:0] load_done_tag_i,
    input  logic            load_error_i,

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

    // ev_kes and the syndrome column
    output logic                      kes_valid_o,
    input  logic                      kes_ready_i,
    output kes_cmd_t                  kes_o,
    input  logic                      kes_done_valid_i,
    input  logic                      kes_fail_i,
    input  logic     [IndexWidth-1:0] kes_degree_i,
    output logic                      own_kes_o,
    output logic                      solving_o,
    output logic                      coef_start_o,
    output logic     [  ColWidth-1:0] coef_col_o,
    output logic     [  RowWidth-1:0] coef_base_o,
    output logic     [    RowWidth:0] coef_count_o,
    input  logic                      coef_busy_i,
    output logic     [           7:0] solves_o,

    // ev_fix
    output logic                fix_clear_o,
    output logic [ColWidth-1:0] fix_col_from_o,
    input  logic                fix_busy_i,
    input  logic                fix_fail_i,
    input  logic [ColWidth-1:0] fix_first_col_i,

    // Outcome
    output logic mismatch_o,
    output logic unlocated_o,

    output logic offering_o,
    output logic busy_o,
    output logic done_o
);

  localparam int unsigned TagWidth = 8;
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned MarkCycles = 3;
  // Solve size of the build's ev_kes store, within ev_kes's lg T of 1 to 8
  localparam int unsigned KesLgT = $clog2(Cfg.kes_max_t);
  localparam int unsigned KesMaxLgT = (KesLgT < 1) ? 1 : (KesLgT > 8) ? 8 : KesLgT;

  typedef enum logic [1:0] {
    HalfFree,
    HalfLoading,
    HalfFull
  } half_e;

  typedef enum logic [3:0] {
    VerIdle,
    VerChunk,
    VerCoset,
    VerScale,
    VerCheck,
    VerJudge,
    VerSyndrome,
    VerSolve,
    VerKes,
    VerRoots,
    VerSettle,
    VerRebuild,
    VerNext
  } ver_e;

  // Stripe and halves
  logic built_q;
  logic build_issued_q;
  logic own_loc_q;
  logic loc_valid_q;
  ev_pkg::loc_op_e loc_op_q;
  logic [IndexWidth-1:0] loc_degree_q;
  logic array_half_q;
  half_e dma_q;
  logic computing_q;
  logic [TileWidth-1:0] load_tile_q;
  logic loads_left_q;
  logic [TileWidth-1:0] dma_tile_q;
  logic [TileWidth-1:0] array_tile_q;
  logic load_valid_q;
  load_cmd_t load_q;
  logic [TagWidth-1:0] load_tag_q;

  // Tile program
  ver_e ver_q;
  logic [RowWidth-1:0] chunk_q;
  logic pbuf_started_q;
  logic [1:0] settle_q;
  logic [ColWidth-1:0] col_from_q;
  logic [ColWidth-1:0] column_q;
  logic xf_valid_q;
  logic xf_forward_q;
  ev_pkg::xf_src_e xf_src_q;
  ev_pkg::xf_dst_e xf_dst_q;
  logic xf_work_spad_q;
  logic [SymWidth-1:0] xf_beta_q;
  logic [RowWidth-1:0] xf_row_base_q;
  logic xf_scale_q;
  ev_pkg::fix_mode_e xf_fix_mode_q;
  logic fix_clear_q;
  logic kes_valid_q;
  logic own_kes_q;
  logic [7:0] solves_q;
  logic mismatch_q;
  logic unlocated_q;

  // Geometry
  logic [ColWidth-1:0] load_width;
  logic [ColWidth-1:0] array_width;
  logic [SymWidth-1:0] beta_star;
  logic [RowWidth-1:0] chunk_row;
  logic last_chunk;
  logic [3:0] kes_lg_t;
  logic [RowWidth:0] top_count;
  logic [RowWidth:0] rows_t;
  logic explained;

  assign load_width = (load_tile_q == last_tile_i) ? last_width_i : (ColWidth'(1) << lg_tile_i);
  assign array_width = (array_tile_q == last_tile_i) ? last_width_i : (ColWidth'(1) << lg_tile_i);
  assign beta_star = SymWidth'(1) << lg_n_i;
  assign chunk_row = chunk_q << lg_t_i;
  assign last_chunk = (IndexWidth'(chunk_q) == last_chunk_i);
  assign kes_lg_t = (lg_t_i > 4'(KesMaxLgT)) ? 4'(KesMaxLgT) : lg_t_i;
  assign top_count = (RowWidth + 1)'(1) << kes_lg_t;
  assign rows_t = (RowWidth + 1)'(1) << lg_t_i;
  assign explained = (bad_count_i >= IndexWidth'(rows_t));

  // At T = 1 a key equation locates nothing, so a failing column counts as a failed solve
  // without a command to ev_kes, which takes lg T from 1 only
  logic no_solver;

  assign no_solver = run_i && (ver_q == VerSolve) && (lg_t_i == '0);

  // Handshakes
  logic load_handshake;
  logic loc_handshake;
  logic xf_handshake;
  logic kes_handshake;

  assign load_handshake = load_valid_q && load_ready_i;
  assign loc_handshake  = loc_valid_q && loc_ready_i;
  assign xf_handshake   = xf_valid_q && xf_ready_i;
  assign kes_handshake  = kes_valid_q && kes_ready_i;

  // The locator of the suspects is built at stripe start (no suspects yet) and again after
  // every solve that adds some
  logic first_build;
  logic rebuild;
  logic roots;
  logic tile_done;

  assign first_build = run_i && !build_issued_q && !loc_valid_q;

  // Halves swap once the array has finished its tile and the DMA half holds the next one
  logic swap;

  assign swap = run_i && built_q && !computing_q && (ver_q == VerIdle) && passes_idle_i &&
      !load_valid_q && (dma_q == HalfFull);

  // Every row of the tile is read, whatever the bad set holds
  load_cmd_t next_load;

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
    next_load.skip_bad = 1'b0;
    next_load.zero_detect = 1'b0;
    next_load.tag = load_tag_q;
  end

  always_comb begin
    loc_o = '0;
    loc_o.op = loc_op_q;
    loc_o.lg_t = lg_t_i;
    loc_o.lg_n = lg_n_i;
    loc_o.n = n_i;
    loc_o.degree = loc_degree_q;
  end

  // A solve sees the top min(T, kes_max_t) coefficients of S and no erasures
  always_comb begin
    kes_o = '0;
    kes_o.lg_t = kes_lg_t;
    kes_o.lg_n = lg_n_i;
    kes_o.erasures = '0;
  end

  // Stripe state and loads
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
      computing_q <= 1'b0;
      load_tile_q <= '0;
      loads_left_q <= 1'b0;
      dma_tile_q <= '0;
      array_tile_q <= '0;
      load_valid_q <= 1'b0;
      load_q <= '0;
      load_tag_q <= '0;
    end else if (start_i) begin
      built_q <= 1'b0;
      build_issued_q <= 1'b0;
      own_loc_q <= 1'b0;
      loc_valid_q <= 1'b0;
      dma_q <= HalfFree;
      computing_q <= 1'b0;
      load_tile_q <= '0;
      loads_left_q <= 1'b1;
      load_valid_q <= 1'b0;
    end else begin
      // Locator and roots
      if (first_build || rebuild) begin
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

      // Next tile into the DMA half
      if (run_i && loads_left_q && (dma_q == HalfFree) && !load_valid_q && !swap) begin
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

      // Swap, and the end of the array's tile
      if (swap) begin
        array_half_q <= !array_half_q;
        array_tile_q <= dma_tile_q;
        computing_q <= 1'b1;
        dma_q <= HalfFree;
      end else if (tile_done) begin
        computing_q <= 1'b0;
      end
    end
  end

  // Transform of each step, registered while no request is offered
  logic req_forward;
  ev_pkg::xf_src_e req_src;
  ev_pkg::xf_dst_e req_dst;
  logic req_work_spad;
  logic [SymWidth-1:0] req_beta;
  logic [RowWidth-1:0] req_row_base;
  logic req_scale;
  ev_pkg::fix_mode_e req_fix_mode;

  always_comb begin
    req_forward = 1'b0;
    req_src = ev_pkg::XfSrcSpad;
    req_dst = ev_pkg::XfDstPbuf;
    req_work_spad = 1'b0;
    req_beta = beta_star;
    req_row_base = '0;
    req_scale = 1'b0;
    req_fix_mode = ev_pkg::FixOff;
    case (ver_q)
      VerChunk: begin
        req_dst = pbuf_started_q ? ev_pkg::XfDstPbufAccum : ev_pkg::XfDstPbuf;
        req_work_spad = 1'b1;
        req_beta = SymWidth'(chunk_row);
        req_row_base = chunk_row;
      end
      VerCoset: begin
        req_forward = 1'b1;
        req_src = ev_pkg::XfSrcPbuf;
        req_dst = ev_pkg::XfDstSpad;
        req_work_spad = 1'b1;
      end
      VerScale: begin
        req_beta  = '0;
        req_scale = 1'b1;
      end
      VerCheck: begin
        req_src = (bad_count_i == '0) ? ev_pkg::XfSrcSpad : ev_pkg::XfSrcPbuf;
        req_fix_mode = ev_pkg::FixCheck;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xf_forward_q <= 1'b0;
      xf_src_q <= ev_pkg::XfSrcSpad;
      xf_dst_q <= ev_pkg::XfDstPbuf;
      xf_work_spad_q <= 1'b0;
      xf_beta_q <= '0;
      xf_row_base_q <= '0;
      xf_scale_q <= 1'b0;
      xf_fix_mode_q <= ev_pkg::FixOff;
    end else if (!xf_valid_q) begin
      xf_forward_q <= req_forward;
      xf_src_q <= req_src;
      xf_dst_q <= req_dst;
      xf_work_spad_q <= req_work_spad;
      xf_beta_q <= req_beta;
      xf_row_base_q <= req_row_base;
      xf_scale_q <= req_scale;
      xf_fix_mode_q <= req_fix_mode;
    end
  end

  // Tile program
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ver_q <= VerIdle;
      chunk_q <= '0;
      pbuf_started_q <= 1'b0;
      settle_q <= '0;
      col_from_q <= '0;
      column_q <= '0;
      xf_valid_q <= 1'b0;
      fix_clear_q <= 1'b0;
      kes_valid_q <= 1'b0;
      own_kes_q <= 1'b0;
      solves_q <= '0;
      mismatch_q <= 1'b0;
      unlocated_q <= 1'b0;
    end else if (start_i) begin
      ver_q <= VerIdle;
      xf_valid_q <= 1'b0;
      fix_clear_q <= 1'b0;
      kes_valid_q <= 1'b0;
      own_kes_q <= 1'b0;
      solves_q <= '0;
      mismatch_q <= 1'b0;
      unlocated_q <= 1'b0;
    end else begin
      if (kes_handshake) begin
        kes_valid_q <= 1'b0;
        own_kes_q   <= 1'b1;
      end else if (kes_done_valid_i) begin
        own_kes_q <= 1'b0;
      end

      // The record's solve count stops at 255
      if ((kes_handshake || no_solver) && solves_q != 8'hFF) solves_q <= solves_q + 8'd1;

      fix_clear_q <= 1'b0;
      if (xf_handshake) xf_valid_q <= 1'b0;

      case (ver_q)
        VerIdle: begin
          if (swap) begin
            ver_q <= VerChunk;
            chunk_q <= '0;
            pbuf_started_q <= 1'b0;
            col_from_q <= '0;
          end
        end

        // Syndrome of every column: each chunk's inverse transform, accumulated
        VerChunk: begin
          if (!run_i) begin
            ver_q <= VerIdle;
          end else if (!xf_valid_q) begin
            xf_valid_q <= 1'b1;
            pbuf_started_q <= 1'b1;
          end else if (xf_handshake) begin
            if (last_chunk) ver_q <= VerCoset;
            else chunk_q <= chunk_q + RowWidth'(1);
          end
        end

        // S on the coset beta*, from the parity buffer into scratchpad rows 0 to T - 1,
        // where it stays for the rest of the tile
        VerCoset: begin
          if (!run_i) begin
            ver_q <= VerIdle;
          end else if (!xf_valid_q) begin
            xf_valid_q <= 1'b1;
          end else if (xf_handshake) begin
            ver_q <= VerScale;
          end
        end

        // Times the suspects' locator on the coset, into the parity buffer. With no suspects
        // the factors are all one and the pass is left out. T suspects explain every column.
        VerScale: begin
          if (!run_i || explained) begin
            ver_q <= VerIdle;
          end else if (bad_count_i == '0) begin
            ver_q <= VerCheck;
          end else if (!xf_valid_q) begin
            xf_valid_q <= 1'b1;
          end else if (xf_handshake) begin
            ver_q <= VerCheck;
          end
        end

        // Omega with the suspects as erasures, checked by ev_fix from col_from on
        VerCheck: begin
          if (!run_i) begin
            ver_q <= VerIdle;
          end else if (!xf_valid_q) begin
            xf_valid_q  <= 1'b1;
            fix_clear_q <= 1'b1;
          end else if (xf_handshake) begin
            ver_q <= VerJudge;
            settle_q <= '0;
          end
        end

        // The first column that the suspects do not explain. Columns past the tile width
        // hold stale data and do not count.
        VerJudge: begin
          if (passes_idle_i && settle_q != 2'(SettleCycles)) settle_q <= settle_q + 2'd1;
          if (!run_i) begin
            ver_q <= VerIdle;
          end else if (passes_idle_i && settle_q == 2'(SettleCycles) && !fix_busy_i) begin
            if (fix_fail_i && fix_first_col_i < array_width) begin
              column_q <= fix_first_col_i;
              mismatch_q <= 1'b1;
              // With no suspects Omega is S itself
              ver_q <= (bad_count_i == '0) ? VerSolve : VerSyndrome;
            end else begin
              ver_q <= VerIdle;
            end
          end
        end

        // S again from its coset values, the parity buffer having held Omega
        VerSyndrome: begin
          if (!run_i) begin
            ver_q <= VerIdle;
          end else if (!xf_valid_q) begin
            xf_valid_q <= 1'b1;
          end else if (xf_handshake) begin
            ver_q <= VerSolve;
          end
        end

        // The column is streamed from the parity buffer, so no pass may run meanwhile
        VerSolve: begin
          if (!run_i) begin
            ver_q <= VerIdle;
          end else if (no_solver) begin
            unlocated_q <= 1'b1;
            ver_q <= VerNext;
          end else if (passes_idle_i && !coef_busy_i) begin
            kes_valid_q <= 1'b1;
            ver_q <= VerKes;
          end
        end
        // ev_kes holds a successful solve's t_i until ev_loc takes it, so LocRoots follows
        // even when the job has stopped meanwhile
        VerKes: begin
          if (kes_done_valid_i) begin
            if (kes_fail_i) begin
              unlocated_q <= unlocated_q || run_i;
              ver_q <= VerNext;
            end else begin
              ver_q <= VerRoots;
            end
          end
        end
        VerRoots: begin
          if (loc_done_valid_i) begin
            if (!run_i) begin
              ver_q <= VerIdle;
            end else if (loc_fail_i || loc_new_roots_i == '0) begin
              unlocated_q <= 1'b1;
              ver_q <= VerNext;
            end else begin
              settle_q <= '0;
              ver_q <= VerSettle;
            end
          end
        end

        // ev_rdma shows the marks in the bad set a few cycles after the last one
        VerSettle: begin
          settle_q <= settle_q + 2'd1;
          if (settle_q == 2'(MarkCycles)) ver_q <= explained ? VerNext : VerRebuild;
        end
        VerRebuild: begin
          if (loc_done_valid_i) ver_q <= run_i ? VerNext : VerIdle;
        end

        // Check again from the next column
        VerNext: begin
          if (!run_i || column_q + ColWidth'(1) == array_width) begin
            ver_q <= VerIdle;
          end else begin
            col_from_q <= column_q + ColWidth'(1);
            ver_q <= VerScale;
          end
        end

        default: ver_q <= VerIdle;
      endcase
    end
  end

  // A tile ends when its last check finds nothing, or after the solve of its last column
  assign tile_done = run_i && (((ver_q == VerJudge) && passes_idle_i &&
      (settle_q == 2'(SettleCycles)) && !fix_busy_i &&
      !(fix_fail_i && fix_first_col_i < array_width)) ||
      ((ver_q == VerNext) && (column_q + ColWidth'(1) == array_width)) ||
      ((ver_q == VerScale) && explained));
  assign rebuild = (ver_q == VerSettle) && (settle_q == 2'(MarkCycles)) && run_i && !explained;
  assign roots = (ver_q == VerKes) && kes_done_valid_i && !kes_fail_i;

  assign load_valid_o = load_valid_q;
  assign load_o = load_q;
  assign array_half_o = array_half_q;
  assign xf_valid_o = xf_valid_q;
  assign xf_forward_o = xf_forward_q;
  assign xf_src_o = xf_src_q;
  assign xf_dst_o = xf_dst_q;
  assign xf_work_spad_o = xf_work_spad_q;
  assign xf_beta_o = xf_beta_q;
  assign xf_row_base_o = xf_row_base_q;
  assign xf_scale_o = xf_scale_q;
  assign xf_fix_mode_o = xf_fix_mode_q;
  assign xf_col_count_o = array_width;
  assign loc_valid_o = loc_valid_q;
  assign own_loc_o = own_loc_q || loc_valid_q;
  assign kes_valid_o = kes_valid_q;
  assign own_kes_o = own_kes_q || kes_valid_q;
  assign solving_o = own_kes_q;
  assign coef_start_o = kes_handshake;
  assign coef_col_o = column_q;
  assign coef_base_o = RowWidth'(rows_t - top_count);
  assign coef_count_o = top_count;
  assign solves_o = solves_q;
  assign fix_clear_o = fix_clear_q;
  assign fix_col_from_o = col_from_q;
  assign mismatch_o = mismatch_q;
  assign unlocated_o = unlocated_q;
  // A successful done counts as offered, because its LocRoots rises in the next cycle
  assign offering_o = load_valid_q || loc_valid_q || kes_valid_q || roots;
  assign busy_o = own_loc_q || loc_valid_q || own_kes_q || kes_valid_q;
  assign done_o = run_i && built_q && !loads_left_q && (dma_q == HalfFree) && !computing_q &&
      (ver_q == VerIdle) && !load_valid_q && passes_idle_i;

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
  else $error("ev_seq_verify: load dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xf_valid_o && !xf_ready_i && !start_i |=> !settled_q || xf_valid_o)
  else $error("ev_seq_verify: transform request dropped before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kes_valid_o && !kes_ready_i && !start_i |=> !settled_q || kes_valid_o)
  else $error("ev_seq_verify: solve dropped before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_valid_o |-> load_o.half != array_half_o && !load_o.skip_bad)
  else $error("ev_seq_verify: load into the array half, or one that skips rows");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_done_valid_i && run_i |-> dma_q == HalfLoading && load_done_tag_i == load_q.tag)
  else $error("ev_seq_verify: load done with no tile load outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) xf_valid_o |-> built_q)
  else $error("ev_seq_verify: tile transform before the locator was built");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xf_valid_o |-> xf_dst_o != ev_pkg::XfDstWrite && !(xf_dst_o == ev_pkg::XfDstSpad &&
      xf_row_base_o != '0))
  else $error("ev_seq_verify: shard data written, or the coset rows moved");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coef_start_o |-> passes_idle_i && column_q < array_width)
  else $error("ev_seq_verify: column streamed under a pass, or outside the tile");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kes_valid_o |-> kes_o.lg_t <= 4'(KesMaxLgT) && kes_o.erasures == '0)
  else $error("ev_seq_verify: solve larger than kes_max_t coefficients or with erasures");
`endif

endmodule
