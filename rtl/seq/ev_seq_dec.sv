// Decode runner of RECOVER and REPAIR. It has ev_loc build the erasure locator while the
// first tile loads, and hands every tile to the decode program in ev_seq_dec_tile. The
// halves swap once a tile is computed and the next one loaded, and the corrected rows of a
// tile are written from the DMA half while the refill skips them. After a REPAIR solve the
// locator is built again with the grown bad set and the tile is loaded again.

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
    output logic                      solving_o,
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
  ev_pkg::loc_op_e loc_op_q;
  logic [IndexWidth-1:0] loc_degree_q;

  logic refresh;

  // Geometry
  logic [ColWidth-1:0] load_width;
  logic [ColWidth-1:0] array_width;

  assign load_width  = (load_tile_q == last_tile_i) ? last_width_i : (ColWidth'(1) << lg_tile_i);
  assign array_width = (array_tile_q == last_tile_i) ? last_width_i : (ColWidth'(1) << lg_tile_i);

  // Handshakes
  logic load_handshake;
  logic write_handshake;
  logic loc_handshake;

  assign load_handshake  = load_valid_q && load_ready_i;
  assign write_handshake = write_valid_q && write_ready_i;
  assign loc_handshake   = loc_valid_q && loc_ready_i;
  // The locator is built at stripe start and again after every accepted solve, and the
  // live-row map is taken with it
  logic rebuild;
  logic roots;
  logic reload;
  logic first_build;
  logic tile_idle;
  logic tile_drain;
  logic tile_reload;

  assign first_build = run_i && !build_issued_q && !loc_valid_q;
  assign refresh = first_build || rebuild;

  // Halves swap once the array is free and the DMA half holds a tile (or the array holds a
  // computed tile that has to go out), with no DMA traffic on the DMA half
  logic swap;

  assign swap = run_i && built_q && (array_q != ArrayComputing) && tile_idle &&
      passes_idle_i && !write_busy_q && !load_valid_q && (dma_q != HalfLoading) &&
      ((dma_q == HalfFull) || (array_q == ArrayComputed));

  // Tile program
  ev_seq_dec_tile #(
      .Cfg(Cfg),
      .kes_cmd_t(kes_cmd_t)
  ) u_tile (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .run_i(run_i),
      .n_i(n_i),
      .lg_t_i(lg_t_i),
      .lg_n_i(lg_n_i),
      .last_chunk_i(last_chunk_i),
      .bad_rows_i(bad_rows_i),
      .bad_count_i(bad_count_i),
      .repair_i(repair_i),
      .solve_limit_i(solve_limit_i),
      .first_build_i(first_build),
      .refresh_i(refresh),
      .begin_i(swap && dma_q == HalfFull),
      .array_width_i(array_width),
      .write_busy_i(write_busy_q),
      .reload_i(reload),
      .idle_o(tile_idle),
      .drain_o(tile_drain),
      .rebuild_o(rebuild),
      .roots_o(roots),
      .reload_o(tile_reload),
      .xf_valid_o(xf_valid_o),
      .xf_ready_i(xf_ready_i),
      .xf_forward_o(xf_forward_o),
      .xf_src_o(xf_src_o),
      .xf_dst_o(xf_dst_o),
      .xf_work_spad_o(xf_work_spad_o),
      .xf_beta_o(xf_beta_o),
      .xf_row_base_o(xf_row_base_o),
      .xf_mask_first_o(xf_mask_first_o),
      .xf_scale_o(xf_scale_o),
      .xf_fix_mode_o(xf_fix_mode_o),
      .passes_idle_i(passes_idle_i),
      .loc_done_valid_i(loc_done_valid_i),
      .loc_fail_i(loc_fail_i),
      .loc_new_roots_i(loc_new_roots_i),
      .kes_valid_o(kes_valid_o),
      .kes_ready_i(kes_ready_i),
      .kes_o(kes_o),
      .kes_done_valid_i(kes_done_valid_i),
      .kes_fail_i(kes_fail_i),
      .own_kes_o(own_kes_o),
      .solving_o(solving_o),
      .coef_start_o(coef_start_o),
      .coef_col_o(coef_col_o),
      .coef_busy_i(coef_busy_i),
      .solves_o(solves_o),
      .fix_clear_o(fix_clear_o),
      .fix_busy_i(fix_busy_i),
      .fix_fail_i(fix_fail_i),
      .fix_first_col_i(fix_first_col_i),
      .fail_o(fail_o)
  );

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
      end else if (array_q == ArrayComputing && tile_drain && passes_idle_i && !fix_busy_i) begin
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

  assign load_valid_o = load_valid_q;
  assign load_o = load_q;
  assign write_valid_o = write_valid_q;
  assign write_o = write_q;
  assign array_half_o = array_half_q;
  assign xf_col_count_o = array_width;
  assign reload = tile_reload && run_i && (dma_q != HalfLoading) && !load_valid_q &&
      !write_busy_q && passes_idle_i;
  assign loc_valid_o = loc_valid_q;
  assign own_loc_o = own_loc_q || loc_valid_q;
  // A successful done raises LocRoots in the next cycle, so it counts as offered. Otherwise
  // a stop that rises with the done would pulse job_stop_o with LocRoots up.
  assign offering_o = load_valid_q || write_valid_q || loc_valid_q || kes_valid_o || roots;
  assign busy_o = own_loc_q || loc_valid_q || own_kes_o;
  assign done_o = run_i && built_q && !loads_left_q && (dma_q == HalfFree) &&
      (array_q == ArrayEmpty) && tile_idle && !write_busy_q && !load_valid_q &&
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) xf_valid_o && !own_loc_q |-> built_q)
  else $error("ev_seq_dec: tile transform before the locator was built");
`endif

endmodule
