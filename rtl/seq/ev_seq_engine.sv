// Job runners of ev_seq: the ENCODE chunk loader and tile runner, the decode runner of
// RECOVER and REPAIR, the VERIFY runner and the DELTA runner. Only the runner of the job's
// type is started, and its load, write, transform and ev_loc and ev_kes requests are
// selected onto the shared ports here.

module ev_seq_engine #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type load_cmd_t = logic,
    parameter type load_done_t = logic,
    parameter type write_cmd_t = logic,
    parameter type write_done_t = logic,
    parameter type job_ctx_t = ev_pkg::job_ctx_t,
    parameter type loc_cmd_t = logic,
    parameter type loc_done_t = logic,
    parameter type kes_cmd_t = logic,
    parameter type kes_done_t = logic,
    parameter type fix_result_t = logic,
    localparam int unsigned Rows = 1 << Cfg.lg_n_max,
    localparam int unsigned IndexWidth = ev_pkg::ShardIndexWidth,
    localparam int unsigned ColWidth = $clog2(Cfg.half_symbols),
    localparam int unsigned TileWidth = $clog2(ev_pkg::MaxShardBytes),
    localparam int unsigned SymWidth = Cfg.sym_width,
    localparam int unsigned RowWidth = Cfg.lg_n_max
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Job
    input logic                      start_i,
    input logic                      run_i,
    input job_ctx_t                  ctx_i,
    input logic     [IndexWidth-1:0] last_chunk_i,
    input logic     [           3:0] lg_tile_i,
    input logic     [ TileWidth-1:0] last_tile_i,
    input logic     [  ColWidth-1:0] last_width_i,
    input logic     [           7:0] solve_limit_i,
    input logic     [      Rows-1:0] bad_rows_i,
    input logic     [IndexWidth-1:0] bad_count_i,

    // ev_rdma and ev_wdma
    output logic        load_valid_o,
    input  logic        load_ready_i,
    output load_cmd_t   load_o,
    input  logic        load_done_valid_i,
    input  load_done_t  load_done_i,
    output logic        write_valid_o,
    input  logic        write_ready_i,
    output write_cmd_t  write_o,
    input  logic        write_done_valid_i,
    input  write_done_t write_done_i,
    output logic        array_half_o,

    // Transform request toward the pass generator
    output logic                             xf_valid_o,
    input  logic                             xf_ready_i,
    output logic                             xf_forward_o,
    output ev_pkg::xf_src_e                  xf_src_o,
    output ev_pkg::xf_dst_e                  xf_dst_o,
    output logic                             xf_half_o,
    output logic              [SymWidth-1:0] xf_beta_o,
    output logic              [         3:0] xf_lg_size_o,
    output logic              [         3:0] xf_lg_cols_o,
    output logic              [ColWidth-1:0] xf_col_count_o,
    output logic                             xf_work_spad_o,
    output logic              [RowWidth-1:0] xf_row_base_o,
    output logic                             xf_mask_first_o,
    output logic                             xf_scale_o,
    output logic                             xf_scale_accum_o,
    output ev_pkg::fix_mode_e                xf_fix_mode_o,
    input  logic                             passes_idle_i,
    input  logic                             generator_idle_i,

    // ev_loc and ev_kes
    output logic      loc_cmd_valid_o,
    input  logic      loc_cmd_ready_i,
    output loc_cmd_t  loc_cmd_o,
    input  logic      loc_done_valid_i,
    input  loc_done_t loc_done_i,
    output logic      own_loc_o,
    output logic      kes_cmd_valid_o,
    input  logic      kes_cmd_ready_i,
    output kes_cmd_t  kes_cmd_o,
    input  logic      kes_done_valid_i,
    input  kes_done_t kes_done_i,
    output logic      own_kes_o,
    output logic      kes_stop_o,

    // Parity-buffer column toward ev_kes
    output logic                coef_start_o,
    output logic [ColWidth-1:0] coef_col_o,
    output logic [RowWidth-1:0] coef_base_o,
    output logic [  RowWidth:0] coef_count_o,
    input  logic                coef_busy_i,

    // ev_fix
    output logic                       fix_clear_o,
    output logic        [ColWidth-1:0] fix_col_from_o,
    output logic        [ColWidth-1:0] fix_col_count_o,
    input  fix_result_t                fix_result_i,
    input  logic                       fix_busy_i,

    // Outcome and state toward the job state machine
    output logic [7:0] solves_o,
    output logic       mismatch_o,
    output logic       unlocated_o,
    output logic       offering_o,
    output logic       fail_o,
    output logic       busy_o,
    output logic       done_o
);

  // Job type
  logic is_decode;
  logic is_delta;
  logic is_verify;
  logic is_encode;

  assign is_decode = (ctx_i.opcode == ev_pkg::OpRecover) || (ctx_i.opcode == ev_pkg::OpRepair);
  assign is_delta  = (ctx_i.opcode == ev_pkg::OpDelta);
  assign is_verify = (ctx_i.opcode == ev_pkg::OpVerify);
  assign is_encode = !is_decode && !is_delta && !is_verify;

  // ENCODE chunk loader
  logic enc_half;
  logic enc_run;
  logic rows_valid;
  load_cmd_t rows;
  logic chunk_full;
  logic chunk_all_zero;
  logic chunk_take;
  logic chunk_loading;

  assign enc_run = run_i && is_encode;

  ev_seq_load #(
      .Cfg(Cfg),
      .load_cmd_t(load_cmd_t)
  ) u_load (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .run_i(enc_run),
      .lg_t_i(ctx_i.lg_t),
      .last_chunk_i(last_chunk_i),
      .lg_tile_i(lg_tile_i),
      .last_tile_i(last_tile_i),
      .last_width_i(last_width_i),
      .array_half_i(enc_half),
      .load_valid_o(rows_valid),
      .load_ready_i(load_ready_i),
      .load_o(rows),
      .load_done_valid_i(load_done_valid_i && is_encode),
      .load_done_tag_i(load_done_i.tag),
      .load_all_zero_i(load_done_i.all_zero),
      .load_error_i(load_done_i.error),
      .full_o(chunk_full),
      .all_zero_o(chunk_all_zero),
      .take_i(chunk_take),
      .loading_o(chunk_loading)
  );

  // ENCODE runner
  logic enc_xf_valid;
  logic enc_xf_forward;
  ev_pkg::xf_src_e enc_xf_src;
  ev_pkg::xf_dst_e enc_xf_dst;
  logic enc_xf_half;
  logic [SymWidth-1:0] enc_xf_beta;
  logic [3:0] enc_xf_lg_size;
  logic [3:0] enc_xf_lg_cols;
  logic [ColWidth-1:0] enc_xf_col_count;
  logic enc_write_valid;
  write_cmd_t enc_write;
  logic enc_done;

  ev_seq_tile #(
      .Cfg(Cfg),
      .write_cmd_t(write_cmd_t)
  ) u_tile (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .run_i(enc_run),
      .lg_t_i(ctx_i.lg_t),
      .last_chunk_i(last_chunk_i),
      .lg_tile_i(lg_tile_i),
      .last_tile_i(last_tile_i),
      .last_width_i(last_width_i),
      .full_i(chunk_full),
      .all_zero_i(chunk_all_zero),
      .take_o(chunk_take),
      .array_half_o(enc_half),
      .xf_valid_o(enc_xf_valid),
      .xf_ready_i(xf_ready_i && is_encode),
      .xf_forward_o(enc_xf_forward),
      .xf_src_o(enc_xf_src),
      .xf_dst_o(enc_xf_dst),
      .xf_half_o(enc_xf_half),
      .xf_beta_o(enc_xf_beta),
      .xf_lg_size_o(enc_xf_lg_size),
      .xf_lg_cols_o(enc_xf_lg_cols),
      .xf_col_count_o(enc_xf_col_count),
      .write_valid_o(enc_write_valid),
      .write_ready_i(write_ready_i),
      .write_o(enc_write),
      .write_done_valid_i(write_done_valid_i && enc_run),
      .write_done_tag_i(write_done_i.tag),
      .done_o(enc_done)
  );

  // RECOVER and REPAIR runner
  logic dec_run;
  logic dec_load_valid;
  load_cmd_t dec_load;
  logic dec_write_valid;
  write_cmd_t dec_write;
  logic dec_half;
  logic dec_xf_valid;
  logic dec_xf_forward;
  ev_pkg::xf_src_e dec_xf_src;
  ev_pkg::xf_dst_e dec_xf_dst;
  logic dec_xf_work_spad;
  logic [SymWidth-1:0] dec_xf_beta;
  logic [RowWidth-1:0] dec_xf_row_base;
  logic dec_xf_mask_first;
  logic dec_xf_scale;
  ev_pkg::fix_mode_e dec_xf_fix_mode;
  logic [ColWidth-1:0] dec_xf_col_count;
  logic dec_loc_valid;
  loc_cmd_t dec_loc;
  logic dec_own_loc;
  logic dec_own_kes;
  logic dec_solving;
  logic dec_kes_valid;
  kes_cmd_t dec_kes;
  logic dec_coef_start;
  logic [ColWidth-1:0] dec_coef_col;
  logic [7:0] dec_solves;
  logic dec_fix_clear;
  logic dec_offering;
  logic dec_busy;
  logic dec_fail;
  logic dec_done;

  assign dec_run = run_i && is_decode;

  ev_seq_dec #(
      .Cfg(Cfg),
      .load_cmd_t(load_cmd_t),
      .write_cmd_t(write_cmd_t),
      .loc_cmd_t(loc_cmd_t),
      .kes_cmd_t(kes_cmd_t)
  ) u_dec (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .run_i(dec_run),
      .n_i(ctx_i.n),
      .lg_t_i(ctx_i.lg_t),
      .lg_n_i(ctx_i.lg_n),
      .last_chunk_i(last_chunk_i),
      .lg_tile_i(lg_tile_i),
      .last_tile_i(last_tile_i),
      .last_width_i(last_width_i),
      .bad_rows_i(bad_rows_i),
      .bad_count_i(bad_count_i),
      .repair_i(ctx_i.opcode == ev_pkg::OpRepair),
      .solve_limit_i(solve_limit_i),
      .load_valid_o(dec_load_valid),
      .load_ready_i(load_ready_i),
      .load_o(dec_load),
      .load_done_valid_i(load_done_valid_i && is_decode),
      .load_done_tag_i(load_done_i.tag),
      .load_error_i(load_done_i.error),
      .write_valid_o(dec_write_valid),
      .write_ready_i(write_ready_i),
      .write_o(dec_write),
      .write_done_valid_i(write_done_valid_i && dec_run),
      .write_done_tag_i(write_done_i.tag),
      .array_half_o(dec_half),
      .xf_valid_o(dec_xf_valid),
      .xf_ready_i(xf_ready_i && is_decode),
      .xf_forward_o(dec_xf_forward),
      .xf_src_o(dec_xf_src),
      .xf_dst_o(dec_xf_dst),
      .xf_work_spad_o(dec_xf_work_spad),
      .xf_beta_o(dec_xf_beta),
      .xf_row_base_o(dec_xf_row_base),
      .xf_mask_first_o(dec_xf_mask_first),
      .xf_scale_o(dec_xf_scale),
      .xf_fix_mode_o(dec_xf_fix_mode),
      .xf_col_count_o(dec_xf_col_count),
      .passes_idle_i(passes_idle_i),
      .loc_valid_o(dec_loc_valid),
      .loc_ready_i(loc_cmd_ready_i),
      .loc_o(dec_loc),
      .loc_done_valid_i(loc_done_valid_i && is_decode),
      .loc_fail_i(loc_done_i.fail),
      .loc_new_roots_i(loc_done_i.new_roots),
      .own_loc_o(dec_own_loc),
      .kes_valid_o(dec_kes_valid),
      .kes_ready_i(kes_cmd_ready_i),
      .kes_o(dec_kes),
      .kes_done_valid_i(kes_done_valid_i && is_decode),
      .kes_fail_i(kes_done_i.fail),
      .kes_degree_i(kes_done_i.degree),
      .own_kes_o(dec_own_kes),
      .solving_o(dec_solving),
      .coef_start_o(dec_coef_start),
      .coef_col_o(dec_coef_col),
      .coef_busy_i(coef_busy_i),
      .solves_o(dec_solves),
      .fix_clear_o(dec_fix_clear),
      .fix_busy_i(fix_busy_i),
      .fix_fail_i(fix_result_i.fail),
      .fix_first_col_i(fix_result_i.first_col),
      .offering_o(dec_offering),
      .busy_o(dec_busy),
      .fail_o(dec_fail),
      .done_o(dec_done)
  );

  // VERIFY runner
  logic ver_run;
  logic ver_load_valid;
  load_cmd_t ver_load;
  logic ver_half;
  logic ver_xf_valid;
  logic ver_xf_forward;
  ev_pkg::xf_src_e ver_xf_src;
  ev_pkg::xf_dst_e ver_xf_dst;
  logic ver_xf_work_spad;
  logic [SymWidth-1:0] ver_xf_beta;
  logic [RowWidth-1:0] ver_xf_row_base;
  logic ver_xf_scale;
  ev_pkg::fix_mode_e ver_xf_fix_mode;
  logic [ColWidth-1:0] ver_xf_col_count;
  logic ver_loc_valid;
  loc_cmd_t ver_loc;
  logic ver_own_loc;
  logic ver_kes_valid;
  kes_cmd_t ver_kes;
  logic ver_own_kes;
  logic ver_solving;
  logic ver_coef_start;
  logic [ColWidth-1:0] ver_coef_col;
  logic [RowWidth-1:0] ver_coef_base;
  logic [RowWidth:0] ver_coef_count;
  logic [7:0] ver_solves;
  logic ver_fix_clear;
  logic [ColWidth-1:0] ver_fix_col_from;
  logic ver_mismatch;
  logic ver_unlocated;
  logic ver_offering;
  logic ver_busy;
  logic ver_done;

  assign ver_run = run_i && is_verify;

  ev_seq_verify #(
      .Cfg(Cfg),
      .load_cmd_t(load_cmd_t),
      .loc_cmd_t(loc_cmd_t),
      .kes_cmd_t(kes_cmd_t)
  ) u_verify (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .run_i(ver_run),
      .n_i(ctx_i.n),
      .lg_t_i(ctx_i.lg_t),
      .lg_n_i(ctx_i.lg_n),
      .last_chunk_i(last_chunk_i),
      .lg_tile_i(lg_tile_i),
      .last_tile_i(last_tile_i),
      .last_width_i(last_width_i),
      .bad_count_i(bad_count_i),
      .load_valid_o(ver_load_valid),
      .load_ready_i(load_ready_i),
      .load_o(ver_load),
      .load_done_valid_i(load_done_valid_i && is_verify),
      .load_done_tag_i(load_done_i.tag),
      .load_error_i(load_done_i.error),
      .array_half_o(ver_half),
      .xf_valid_o(ver_xf_valid),
      .xf_ready_i(xf_ready_i && is_verify),
      .xf_forward_o(ver_xf_forward),
      .xf_src_o(ver_xf_src),
      .xf_dst_o(ver_xf_dst),
      .xf_work_spad_o(ver_xf_work_spad),
      .xf_beta_o(ver_xf_beta),
      .xf_row_base_o(ver_xf_row_base),
      .xf_scale_o(ver_xf_scale),
      .xf_fix_mode_o(ver_xf_fix_mode),
      .xf_col_count_o(ver_xf_col_count),
      .passes_idle_i(passes_idle_i),
      .loc_valid_o(ver_loc_valid),
      .loc_ready_i(loc_cmd_ready_i),
      .loc_o(ver_loc),
      .loc_done_valid_i(loc_done_valid_i && is_verify),
      .loc_fail_i(loc_done_i.fail),
      .loc_new_roots_i(loc_done_i.new_roots),
      .own_loc_o(ver_own_loc),
      .kes_valid_o(ver_kes_valid),
      .kes_ready_i(kes_cmd_ready_i),
      .kes_o(ver_kes),
      .kes_done_valid_i(kes_done_valid_i && is_verify),
      .kes_fail_i(kes_done_i.fail),
      .kes_degree_i(kes_done_i.degree),
      .own_kes_o(ver_own_kes),
      .solving_o(ver_solving),
      .coef_start_o(ver_coef_start),
      .coef_col_o(ver_coef_col),
      .coef_base_o(ver_coef_base),
      .coef_count_o(ver_coef_count),
      .coef_busy_i(coef_busy_i),
      .solves_o(ver_solves),
      .fix_clear_o(ver_fix_clear),
      .fix_col_from_o(ver_fix_col_from),
      .fix_busy_i(fix_busy_i),
      .fix_fail_i(fix_result_i.fail),
      .fix_first_col_i(fix_result_i.first_col),
      .mismatch_o(ver_mismatch),
      .unlocated_o(ver_unlocated),
      .offering_o(ver_offering),
      .busy_o(ver_busy),
      .done_o(ver_done)
  );

  // DELTA runner
  logic delta_run;
  logic delta_load_valid;
  load_cmd_t delta_load;
  logic delta_write_valid;
  write_cmd_t delta_write;
  logic delta_half;
  logic delta_xf_valid;
  ev_pkg::xf_dst_e delta_xf_dst;
  logic [3:0] delta_xf_lg_size;
  logic [RowWidth-1:0] delta_xf_row_base;
  logic delta_xf_scale;
  logic [ColWidth-1:0] delta_xf_col_count;
  logic delta_loc_valid;
  loc_cmd_t delta_loc;
  logic delta_own_loc;
  logic delta_offering;
  logic delta_busy;
  logic delta_done;

  assign delta_run = run_i && is_delta;

  ev_seq_delta #(
      .Cfg(Cfg),
      .load_cmd_t(load_cmd_t),
      .write_cmd_t(write_cmd_t),
      .loc_cmd_t(loc_cmd_t)
  ) u_delta (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .run_i(delta_run),
      .n_i(ctx_i.n),
      .lg_t_i(ctx_i.lg_t),
      .lg_n_i(ctx_i.lg_n),
      .delta_index_i(ctx_i.delta_index),
      .lg_tile_i(lg_tile_i),
      .last_tile_i(last_tile_i),
      .last_width_i(last_width_i),
      .load_valid_o(delta_load_valid),
      .load_ready_i(load_ready_i),
      .load_o(delta_load),
      .load_done_valid_i(load_done_valid_i && is_delta),
      .load_done_tag_i(load_done_i.tag),
      .load_error_i(load_done_i.error),
      .write_valid_o(delta_write_valid),
      .write_ready_i(write_ready_i),
      .write_o(delta_write),
      .write_done_valid_i(write_done_valid_i && delta_run),
      .write_done_tag_i(write_done_i.tag),
      .array_half_o(delta_half),
      .xf_valid_o(delta_xf_valid),
      .xf_ready_i(xf_ready_i && is_delta),
      .xf_dst_o(delta_xf_dst),
      .xf_lg_size_o(delta_xf_lg_size),
      .xf_row_base_o(delta_xf_row_base),
      .xf_scale_o(delta_xf_scale),
      .xf_col_count_o(delta_xf_col_count),
      .passes_idle_i(passes_idle_i),
      .loc_valid_o(delta_loc_valid),
      .loc_ready_i(loc_cmd_ready_i),
      .loc_o(delta_loc),
      .loc_done_valid_i(loc_done_valid_i && is_delta),
      .own_loc_o(delta_own_loc),
      .offering_o(delta_offering),
      .busy_o(delta_busy),
      .done_o(delta_done)
  );


  // Transform request of the running job
  always_comb begin
    xf_valid_o = enc_xf_valid;
    xf_forward_o = enc_xf_forward;
    xf_src_o = enc_xf_src;
    xf_dst_o = enc_xf_dst;
    xf_half_o = enc_xf_half;
    xf_beta_o = enc_xf_beta;
    xf_lg_size_o = enc_xf_lg_size;
    xf_lg_cols_o = enc_xf_lg_cols;
    xf_col_count_o = enc_xf_col_count;
    xf_work_spad_o = (enc_xf_src == ev_pkg::XfSrcSpad);
    xf_row_base_o = '0;
    xf_mask_first_o = 1'b0;
    xf_scale_o = 1'b0;
    xf_scale_accum_o = 1'b0;
    xf_fix_mode_o = ev_pkg::FixOff;
    if (is_decode) begin
      xf_valid_o = dec_xf_valid;
      xf_forward_o = dec_xf_forward;
      xf_src_o = dec_xf_src;
      xf_dst_o = dec_xf_dst;
      xf_half_o = dec_half;
      xf_beta_o = dec_xf_beta;
      xf_lg_size_o = ctx_i.lg_t;
      xf_lg_cols_o = lg_tile_i;
      xf_col_count_o = dec_xf_col_count;
      xf_work_spad_o = dec_xf_work_spad;
      xf_row_base_o = dec_xf_row_base;
      xf_mask_first_o = dec_xf_mask_first;
      xf_scale_o = dec_xf_scale;
      xf_fix_mode_o = dec_xf_fix_mode;
    end else if (is_verify) begin
      xf_valid_o = ver_xf_valid;
      xf_forward_o = ver_xf_forward;
      xf_src_o = ver_xf_src;
      xf_dst_o = ver_xf_dst;
      xf_half_o = ver_half;
      xf_beta_o = ver_xf_beta;
      xf_lg_size_o = ctx_i.lg_t;
      xf_lg_cols_o = lg_tile_i;
      xf_col_count_o = ver_xf_col_count;
      xf_work_spad_o = ver_xf_work_spad;
      xf_row_base_o = ver_xf_row_base;
      xf_scale_o = ver_xf_scale;
      xf_fix_mode_o = ver_xf_fix_mode;
    end else if (is_delta) begin
      xf_valid_o = delta_xf_valid;
      xf_forward_o = 1'b0;
      xf_src_o = ev_pkg::XfSrcSpad;
      xf_dst_o = delta_xf_dst;
      xf_half_o = delta_half;
      xf_beta_o = '0;
      xf_lg_size_o = delta_xf_lg_size;
      xf_lg_cols_o = lg_tile_i;
      xf_col_count_o = delta_xf_col_count;
      xf_work_spad_o = 1'b1;
      xf_row_base_o = delta_xf_row_base;
      xf_scale_o = delta_xf_scale;
      xf_scale_accum_o = delta_xf_scale;
    end
  end


  // Command ports, each shared by sources that are never active together
  always_comb begin
    load_valid_o = rows_valid;
    load_o = rows;
    write_valid_o = enc_write_valid;
    write_o = enc_write;
    array_half_o = enc_half;
    done_o = enc_done;
    if (is_decode) begin
      load_valid_o = dec_load_valid;
      load_o = dec_load;
      write_valid_o = dec_write_valid;
      write_o = dec_write;
      array_half_o = dec_half;
      done_o = dec_done;
    end else if (is_verify) begin
      load_valid_o = ver_load_valid;
      load_o = ver_load;
      write_valid_o = 1'b0;
      array_half_o = ver_half;
      done_o = ver_done;
    end else if (is_delta) begin
      load_valid_o = delta_load_valid;
      load_o = delta_load;
      write_valid_o = delta_write_valid;
      write_o = delta_write;
      array_half_o = delta_half;
      done_o = delta_done;
    end
  end


  assign loc_cmd_valid_o = dec_loc_valid || delta_loc_valid || ver_loc_valid;
  assign loc_cmd_o = is_delta ? delta_loc : (is_verify ? ver_loc : dec_loc);
  assign own_loc_o = dec_own_loc || delta_own_loc || ver_own_loc;
  assign kes_cmd_valid_o = dec_kes_valid || ver_kes_valid;
  assign kes_cmd_o = is_verify ? ver_kes : dec_kes;
  assign own_kes_o = dec_own_kes || ver_own_kes;

  // A solve in progress when the job stops is cut short by ev_kes, which then reports a
  // failed solve. The level stays up until that done.
  assign kes_stop_o = (dec_solving || ver_solving) && !run_i;

  // Omega of the failing column, T coefficients, or the top min(T, kes_max_t) coefficients of S
  assign coef_start_o = dec_coef_start || ver_coef_start;
  assign coef_col_o = is_verify ? ver_coef_col : dec_coef_col;
  assign coef_base_o = is_verify ? ver_coef_base : '0;
  assign coef_count_o = is_verify ? ver_coef_count : (RowWidth + 1)'(1) << ctx_i.lg_t;

  assign fix_clear_o = dec_fix_clear || ver_fix_clear;
  assign fix_col_from_o = is_verify ? ver_fix_col_from : '0;
  assign fix_col_count_o = is_verify ? ver_xf_col_count : dec_xf_col_count;

  assign solves_o = is_verify ? ver_solves : dec_solves;
  assign mismatch_o = is_verify && ver_mismatch;
  assign unlocated_o = is_verify && ver_unlocated;
  assign offering_o = rows_valid || enc_write_valid || dec_offering || delta_offering ||
      ver_offering;
  assign fail_o = dec_fail;
  assign busy_o = dec_busy || delta_busy || ver_busy;

  // Context fields and done fields that no runner reads (addresses, ev_loc's root count)
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{ctx_i, load_done_i, write_done_i, loc_done_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // Assertions
`ifndef SYNTHESIS
  // The gated clock may stop for the whole of a reset, so an attempt that spans a reset
  // would end at the first edge after it, where nothing of the old state is left to check
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settled_q <= 1'b0;
    else settled_q <= 1'b1;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {dec_loc_valid, delta_loc_valid, ver_loc_valid}
  ))
  else $error("ev_seq_engine: two ev_loc command sources at once");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dec_kes_valid && ver_kes_valid))
  else $error("ev_seq_engine: two ev_kes command sources at once");
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled_q && $changed(
      array_half_o
  ) && $past(
      is_encode
  ) && is_encode |-> $past(
      generator_idle_i
  ) && !$past(
      chunk_loading
  ))
  else $error("ev_seq_engine: halves swapped under a pass or a load");
`endif

endmodule
