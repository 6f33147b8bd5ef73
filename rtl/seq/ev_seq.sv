// Transform sequencer: runs one job at a time from ev_csr's dispatch to its job end. It
// validates the descriptor, starts the DMA units with the job context and hands the job to
// the runner of its type: ENCODE chunks into the parity buffer, DELTA parity updates, the
// RECOVER and REPAIR decode tiles, or the VERIFY checks and solves. It shares ev_xform's
// pass and buffer ports with ev_loc and ev_kes. Errors and aborts stop the job and drain it.

module ev_seq #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type arr_req_t = logic,
    parameter type arr_rsp_t = logic,
    parameter type pass_t = logic,
    parameter type pass_done_t = logic,
    parameter type load_cmd_t = logic,
    parameter type load_done_t = logic,
    parameter type write_cmd_t = logic,
    parameter type write_done_t = logic,
    parameter type status_beat_t = logic,
    parameter type job_t = ev_pkg::job_t,
    parameter type job_end_t = ev_pkg::job_end_t,
    parameter type job_ctx_t = ev_pkg::job_ctx_t,
    parameter type loc_cmd_t = logic,
    parameter type loc_done_t = logic,
    parameter type kes_cmd_t = logic,
    parameter type kes_done_t = logic,
    parameter type fix_cfg_t = logic,
    parameter type fix_result_t = logic,
    localparam int unsigned Rows = 1 << Cfg.lg_n_max
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // ev_csr
    input  logic     job_valid_i,
    output logic     job_ready_o,
    input  job_t     job_i,
    output logic     job_end_valid_o,
    input  logic     job_end_ready_i,
    output job_end_t job_end_o,
    input  logic     job_abort_i,

    // Job broadcast to ev_rdma and ev_wdma
    output job_ctx_t job_ctx_o,
    output logic     job_start_o,
    output logic     job_stop_o,
    output logic     job_halt_o,
    // The stop toward ev_wdma, which a failed check leaves out
    output logic     write_stop_o,
    output logic     write_halt_o,

    // ev_rdma
    output logic       load_valid_o,
    input  logic       load_ready_i,
    output load_cmd_t  load_o,
    input  logic       load_done_valid_i,
    input  load_done_t load_done_i,
    input  logic       rdma_idle_i,

    // ev_wdma
    output logic         write_valid_o,
    input  logic         write_ready_i,
    output write_cmd_t   write_o,
    input  logic         write_done_valid_i,
    input  write_done_t  write_done_i,
    output logic         status_valid_o,
    input  logic         status_ready_i,
    output status_beat_t status_o,
    input  logic         wdma_idle_i,
    input  logic         wdma_data_written_i,

    // First read error from ev_rdma
    input logic                               read_fail_valid_i,
    input logic [ev_pkg::ShardIndexWidth-1:0] read_fail_index_i,

    // First shard-write error from ev_wdma
    input logic                               write_fail_valid_i,
    input logic [ev_pkg::ShardIndexWidth-1:0] write_fail_index_i,

    // ev_xform
    output logic       pass_valid_o,
    input  logic       pass_ready_i,
    output pass_t      pass_o,
    input  logic       pass_done_valid_i,
    input  pass_done_t pass_done_i,

    // Pass requests of ev_loc and ev_kes
    input  logic       loc_pass_valid_i,
    output logic       loc_pass_ready_o,
    input  pass_t      loc_pass_i,
    output logic       loc_pass_done_valid_o,
    output pass_done_t loc_pass_done_o,
    input  logic       kes_pass_valid_i,
    output logic       kes_pass_ready_o,
    input  pass_t      kes_pass_i,
    output logic       kes_pass_done_valid_o,
    output pass_done_t kes_pass_done_o,

    // Stores of ev_loc and ev_kes on ev_xform's buffer port
    output logic     loc_buf_req_valid_o,
    output arr_req_t loc_buf_req_o,
    input  arr_rsp_t loc_buf_rsp_i,
    output logic     kes_buf_req_valid_o,
    output arr_req_t kes_buf_req_o,
    input  arr_rsp_t kes_buf_rsp_i,

    // ev_loc and ev_kes commands
    output logic      loc_cmd_valid_o,
    input  logic      loc_cmd_ready_i,
    output loc_cmd_t  loc_cmd_o,
    input  logic      loc_done_valid_i,
    input  loc_done_t loc_done_i,
    output logic      kes_cmd_valid_o,
    input  logic      kes_cmd_ready_i,
    output kes_cmd_t  kes_cmd_o,
    input  logic      kes_done_valid_i,
    input  kes_done_t kes_done_i,
    output logic      kes_stop_o,

    // Parity-buffer column toward ev_kes
    output logic                     kes_coef_valid_o,
    input  logic                     kes_coef_ready_i,
    output logic [Cfg.sym_width-1:0] kes_coef_o,
    output logic                     kes_coef_last_o,

    // ev_fix
    output fix_cfg_t    fix_cfg_o,
    output logic        fix_clear_o,
    input  fix_result_t fix_result_i,
    input  logic        fix_busy_i,

    // Bad set from ev_rdma
    input logic [                   Rows-1:0] bad_rows_i,
    input logic [ev_pkg::ShardIndexWidth-1:0] bad_count_i,
    input logic [                   Rows-1:0] located_rows_i,

    // ev_spad
    output logic array_half_o,

    // Parity buffer, array port from ev_xform
    input  logic            pbuf_req_valid_i,
    input  arr_req_t        pbuf_req_i,
    output arr_rsp_t        pbuf_rsp_o,
    output logic     [31:0] count_pbuf_reads_o,

    output logic [5:1] jobs_built_o,
    output logic       idle_o
);

  // Opcodes whose datapath is in this build, bit i for opcode i
  localparam logic [5:1] JobsBuilt = 5'b11111;

  localparam int unsigned IndexWidth = ev_pkg::ShardIndexWidth;
  localparam int unsigned ColWidth = $clog2(Cfg.half_symbols);
  localparam int unsigned TileWidth = $clog2(ev_pkg::MaxShardBytes);
  localparam int unsigned SymWidth = Cfg.sym_width;
  localparam int unsigned RowWidth = Cfg.lg_n_max;

  // Decode
  logic decode;
  logic decode_done;
  logic decode_invalid;
  job_ctx_t ctx;
  logic status_en;
  logic [ev_pkg::TagWidth-1:0] tag;
  logic [ev_pkg::QueueWidth-1:0] job_queue;
  logic [ev_pkg::RingIndexWidth-1:0] ring_index;
  logic [IndexWidth-1:0] last_chunk;
  logic [3:0] lg_tile;
  logic [TileWidth-1:0] last_tile;
  logic [ColWidth-1:0] last_width;
  logic [7:0] solve_limit;

  ev_seq_decode #(
      .Cfg(Cfg),
      .JobsBuilt(JobsBuilt),
      .job_t(job_t),
      .job_ctx_t(job_ctx_t)
  ) u_decode (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_valid_i(decode),
      .job_i(job_i),
      .done_o(decode_done),
      .invalid_o(decode_invalid),
      .ctx_o(ctx),
      .status_en_o(status_en),
      .tag_o(tag),
      .job_queue_o(job_queue),
      .ring_index_o(ring_index),
      .last_chunk_o(last_chunk),
      .lg_tile_o(lg_tile),
      .last_tile_o(last_tile),
      .last_width_o(last_width),
      .solve_limit_o(solve_limit)
  );

  // Job type
  logic is_decode;
  logic is_verify;

  assign is_decode = (ctx.opcode == ev_pkg::OpRecover) || (ctx.opcode == ev_pkg::OpRepair);
  assign is_verify = (ctx.opcode == ev_pkg::OpVerify);

  // Job state machine
  logic run;
  logic engine_done;
  logic engine_offering;
  logic engine_fail;
  logic engine_busy;
  logic passes_idle;
  logic pointers_valid;
  load_cmd_t pointers;
  logic record_valid;
  logic [IndexWidth-1:0] record_index;
  ev_pkg::shard_status_e record_code;
  logic status_send;
  logic rebuilt;
  logic [7:0] solves;
  logic mismatch;
  logic unlocated;

  ev_seq_job #(
      .job_end_t (job_end_t),
      .load_cmd_t(load_cmd_t)
  ) u_job (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_valid_i(job_valid_i),
      .job_ready_o(job_ready_o),
      .job_end_valid_o(job_end_valid_o),
      .job_end_ready_i(job_end_ready_i),
      .job_end_o(job_end_o),
      .job_abort_i(job_abort_i),
      .decode_o(decode),
      .decode_done_i(decode_done),
      .decode_invalid_i(decode_invalid),
      .status_en_i(status_en),
      .tag_i(tag),
      .job_queue_i(job_queue),
      .ring_index_i(ring_index),
      .n_i(ctx.n),
      .lg_t_i(ctx.lg_t),
      .decode_job_i(is_decode),
      .report_bad_i(is_decode || is_verify),
      .bad_count_i(bad_count_i),
      .job_start_o(job_start_o),
      .job_stop_o(job_stop_o),
      .job_halt_o(job_halt_o),
      .write_stop_o(write_stop_o),
      .write_halt_o(write_halt_o),
      .pointers_valid_o(pointers_valid),
      .pointers_ready_i(load_ready_i),
      .pointers_o(pointers),
      .load_done_valid_i(load_done_valid_i),
      .load_error_i(load_done_i.error),
      .load_error_index_i(load_done_i.error_index),
      .write_done_valid_i(write_done_valid_i),
      .write_error_i(write_done_i.error),
      .write_error_index_i(write_done_i.error_index),
      .write_fail_valid_i(write_fail_valid_i),
      .read_fail_valid_i(read_fail_valid_i),
      .read_fail_index_i(read_fail_index_i),
      .write_fail_index_i(write_fail_index_i),
      .run_o(run),
      .engine_done_i(engine_done),
      .engine_offering_i(engine_offering),
      .engine_fail_i(engine_fail),
      .engine_busy_i(engine_busy),
      .solves_i(solves),
      .mismatch_i(mismatch),
      .unlocated_i(unlocated),
      .passes_idle_i(passes_idle),
      .rdma_idle_i(rdma_idle_i),
      .wdma_idle_i(wdma_idle_i),
      .wdma_data_written_i(wdma_data_written_i),
      .record_valid_o(record_valid),
      .record_index_o(record_index),
      .record_code_o(record_code),
      .status_send_o(status_send),
      .rebuilt_o(rebuilt),
      .idle_o(idle_o)
  );

  // Job runners
  logic xf_ready;
  logic xf_valid;
  logic xf_forward;
  ev_pkg::xf_src_e xf_src;
  ev_pkg::xf_dst_e xf_dst;
  logic xf_half;
  logic [SymWidth-1:0] xf_beta;
  logic [3:0] xf_lg_size;
  logic [3:0] xf_lg_cols;
  logic [ColWidth-1:0] xf_col_count;
  logic xf_work_spad;
  logic [RowWidth-1:0] xf_row_base;
  logic xf_mask_first;
  logic xf_scale;
  logic xf_scale_accum;
  ev_pkg::fix_mode_e xf_fix_mode;
  logic generator_idle;
  logic run_load_valid;
  load_cmd_t run_load;
  logic run_write_valid;
  write_cmd_t run_write;
  logic own_loc;
  logic own_kes;
  logic coef_start;
  logic [ColWidth-1:0] coef_col;
  logic [RowWidth-1:0] coef_base;
  logic [RowWidth:0] coef_count;
  logic coef_busy;
  logic [ColWidth-1:0] fix_col_from;
  logic [ColWidth-1:0] fix_col_count;
  logic engine_runner_busy;

  ev_seq_engine #(
      .Cfg(Cfg),
      .load_cmd_t(load_cmd_t),
      .load_done_t(load_done_t),
      .write_cmd_t(write_cmd_t),
      .write_done_t(write_done_t),
      .job_ctx_t(job_ctx_t),
      .loc_cmd_t(loc_cmd_t),
      .loc_done_t(loc_done_t),
      .kes_cmd_t(kes_cmd_t),
      .kes_done_t(kes_done_t),
      .fix_result_t(fix_result_t)
  ) u_engine (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(job_start_o),
      .run_i(run),
      .ctx_i(ctx),
      .last_chunk_i(last_chunk),
      .lg_tile_i(lg_tile),
      .last_tile_i(last_tile),
      .last_width_i(last_width),
      .solve_limit_i(solve_limit),
      .bad_rows_i(bad_rows_i),
      .bad_count_i(bad_count_i),
      .load_valid_o(run_load_valid),
      .load_ready_i(load_ready_i),
      .load_o(run_load),
      .load_done_valid_i(load_done_valid_i),
      .load_done_i(load_done_i),
      .write_valid_o(run_write_valid),
      .write_ready_i(write_ready_i),
      .write_o(run_write),
      .write_done_valid_i(write_done_valid_i),
      .write_done_i(write_done_i),
      .array_half_o(array_half_o),
      .xf_valid_o(xf_valid),
      .xf_ready_i(xf_ready),
      .xf_forward_o(xf_forward),
      .xf_src_o(xf_src),
      .xf_dst_o(xf_dst),
      .xf_half_o(xf_half),
      .xf_beta_o(xf_beta),
      .xf_lg_size_o(xf_lg_size),
      .xf_lg_cols_o(xf_lg_cols),
      .xf_col_count_o(xf_col_count),
      .xf_work_spad_o(xf_work_spad),
      .xf_row_base_o(xf_row_base),
      .xf_mask_first_o(xf_mask_first),
      .xf_scale_o(xf_scale),
      .xf_scale_accum_o(xf_scale_accum),
      .xf_fix_mode_o(xf_fix_mode),
      .passes_idle_i(passes_idle),
      .generator_idle_i(generator_idle),
      .loc_cmd_valid_o(loc_cmd_valid_o),
      .loc_cmd_ready_i(loc_cmd_ready_i),
      .loc_cmd_o(loc_cmd_o),
      .loc_done_valid_i(loc_done_valid_i),
      .loc_done_i(loc_done_i),
      .own_loc_o(own_loc),
      .kes_cmd_valid_o(kes_cmd_valid_o),
      .kes_cmd_ready_i(kes_cmd_ready_i),
      .kes_cmd_o(kes_cmd_o),
      .kes_done_valid_i(kes_done_valid_i),
      .kes_done_i(kes_done_i),
      .own_kes_o(own_kes),
      .kes_stop_o(kes_stop_o),
      .coef_start_o(coef_start),
      .coef_col_o(coef_col),
      .coef_base_o(coef_base),
      .coef_count_o(coef_count),
      .coef_busy_i(coef_busy),
      .fix_clear_o(fix_clear_o),
      .fix_col_from_o(fix_col_from),
      .fix_col_count_o(fix_col_count),
      .fix_result_i(fix_result_i),
      .fix_busy_i(fix_busy_i),
      .solves_o(solves),
      .mismatch_o(mismatch),
      .unlocated_o(unlocated),
      .offering_o(engine_offering),
      .fail_o(engine_fail),
      .busy_o(engine_runner_busy),
      .done_o(engine_done)
  );

  // Pass program generator
  logic seq_pass_valid;
  logic seq_pass_ready;
  pass_t seq_pass;
  logic seq_pass_done_valid;
  ev_pkg::fix_mode_e seq_fix_mode;

  ev_seq_pass #(
      .Cfg(Cfg),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t)
  ) u_pass (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .xf_valid_i(xf_valid),
      .xf_ready_o(xf_ready),
      .xf_forward_i(xf_forward),
      .xf_src_i(xf_src),
      .xf_dst_i(xf_dst),
      .xf_half_i(xf_half),
      .xf_beta_i(xf_beta),
      .xf_lg_size_i(xf_lg_size),
      .xf_lg_cols_i(xf_lg_cols),
      .xf_col_count_i(xf_col_count),
      .xf_work_spad_i(xf_work_spad),
      .xf_row_base_i(xf_row_base),
      .xf_mask_first_i(xf_mask_first),
      .xf_scale_i(xf_scale),
      .xf_scale_accum_i(xf_scale_accum),
      .xf_fix_mode_i(xf_fix_mode),
      .halt_i(!run),
      .pass_valid_o(seq_pass_valid),
      .pass_ready_i(seq_pass_ready),
      .pass_o(seq_pass),
      .pass_done_valid_i(seq_pass_done_valid),
      .pass_done_i(pass_done_i),
      .fix_mode_o(seq_fix_mode),
      .idle_o(generator_idle)
  );

  // Pass and buffer port router
  ev_pkg::pass_owner_e owner;
  fix_cfg_t seq_fix_cfg;
  logic xf_in_flight;
  logic coef_req_valid;
  arr_req_t coef_req;
  logic pbuf_valid;
  arr_req_t pbuf_req;
  arr_rsp_t pbuf_rsp;
  pass_done_t ext_pass_done;
  logic kes_req_valid;
  arr_req_t kes_req;
  arr_rsp_t xf_buf_rsp;

  always_comb begin
    if (own_loc) owner = ev_pkg::PassOwnerLoc;
    else if (own_kes) owner = ev_pkg::PassOwnerKes;
    else owner = ev_pkg::PassOwnerSeq;
  end

  ev_seq_route #(
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t),
      .fix_cfg_t(fix_cfg_t)
  ) u_route (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .owner_i(owner),
      .seq_pass_valid_i(seq_pass_valid),
      .seq_pass_ready_o(seq_pass_ready),
      .seq_pass_i(seq_pass),
      .seq_fix_cfg_i(seq_fix_cfg),
      .seq_pass_done_valid_o(seq_pass_done_valid),
      .loc_pass_valid_i(loc_pass_valid_i),
      .loc_pass_ready_o(loc_pass_ready_o),
      .loc_pass_i(loc_pass_i),
      .loc_pass_done_valid_o(loc_pass_done_valid_o),
      .kes_pass_valid_i(kes_pass_valid_i),
      .kes_pass_ready_o(kes_pass_ready_o),
      .kes_pass_i(kes_pass_i),
      .kes_pass_done_valid_o(kes_pass_done_valid_o),
      .pass_done_i(pass_done_i),
      .ext_pass_done_o(ext_pass_done),
      .pass_valid_o(pass_valid_o),
      .pass_ready_i(pass_ready_i),
      .pass_o(pass_o),
      .pass_done_valid_i(pass_done_valid_i),
      .fix_busy_i(fix_busy_i),
      .fix_cfg_o(fix_cfg_o),
      .xf_buf_req_valid_i(pbuf_req_valid_i),
      .xf_buf_req_i(pbuf_req_i),
      .xf_buf_rsp_o(xf_buf_rsp),
      .pbuf_req_valid_o(pbuf_valid),
      .pbuf_req_o(pbuf_req),
      .pbuf_rsp_i(pbuf_rsp),
      .loc_buf_req_valid_o(loc_buf_req_valid_o),
      .loc_buf_req_o(loc_buf_req_o),
      .loc_buf_rsp_i(loc_buf_rsp_i),
      .kes_buf_req_valid_o(kes_req_valid),
      .kes_buf_req_o(kes_req),
      .kes_buf_rsp_i(kes_buf_rsp_i),
      .coef_req_valid_i(coef_req_valid),
      .coef_req_i(coef_req),
      .in_flight_o(xf_in_flight)
  );

  assign loc_pass_done_o = ext_pass_done;
  assign kes_pass_done_o = ext_pass_done;
  assign passes_idle = generator_idle && !xf_in_flight;

  // Buffer-port registers at the part's ports. The router sends ev_xform's request on to
  // ev_kes and the chosen answer back to ev_xform unregistered, so both are registered
  // here, and ev_xform is built with BufRspLatency more read latency to match.
  logic kes_req_valid_q;
  arr_req_t kes_req_q;
  arr_rsp_t xf_buf_rsp_q;

  if (ev_pkg::BufReqLatency != 1 || ev_pkg::BufRspLatency != 1) begin : g_buf_latency_check
    $error("ev_seq: the buffer-port request and answer registers are one stage each");
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) kes_req_valid_q <= 1'b0;
    else kes_req_valid_q <= kes_req_valid;
  end

  always_ff @(posedge clk_i) begin
    if (kes_req_valid) kes_req_q <= kes_req;
    xf_buf_rsp_q <= xf_buf_rsp;
  end

  assign kes_buf_req_valid_o = kes_req_valid_q;
  assign kes_buf_req_o = kes_req_q;
  assign pbuf_rsp_o = xf_buf_rsp_q;

  // Parity-buffer column toward ev_kes

  ev_seq_coef #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t)
  ) u_coef (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(coef_start),
      .base_i(coef_base),
      .count_i(coef_count),
      .col_i(coef_col),
      .lg_cols_i(lg_tile),
      .busy_o(coef_busy),
      .req_valid_o(coef_req_valid),
      .req_o(coef_req),
      .rsp_i(pbuf_rsp),
      .coef_valid_o(kes_coef_valid_o),
      .coef_ready_i(kes_coef_ready_i),
      .coef_o(kes_coef_o),
      .coef_last_o(kes_coef_last_o)
  );

  // ev_fix configuration of the offered pass, held by the router with the pass in ev_xform.
  // The erasure count is taken a cycle late, to keep ev_rdma's count off the pass port.
  logic [IndexWidth-1:0] fix_erasures_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fix_erasures_q <= '0;
    else fix_erasures_q <= bad_count_i;
  end

  always_comb begin
    seq_fix_cfg = '0;
    seq_fix_cfg.mode = seq_fix_mode;
    if (seq_fix_mode != ev_pkg::FixOff) begin
      seq_fix_cfg.erasures = fix_erasures_q;
      seq_fix_cfg.rows = IndexWidth'(1) << ctx.lg_t;
      seq_fix_cfg.col_count = fix_col_count;
      seq_fix_cfg.col_from = fix_col_from;
    end
  end

  // Status store
  logic status_write_valid;
  write_cmd_t status_write;

  ev_seq_status #(
      .Cfg(Cfg),
      .write_cmd_t(write_cmd_t),
      .status_beat_t(status_beat_t)
  ) u_status (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(job_start_o),
      .n_i(ctx.n),
      .lg_t_i(ctx.lg_t),
      .decode_i(is_decode || is_verify),
      .verify_i(is_verify),
      .rebuilt_i(rebuilt),
      .bad_rows_i(bad_rows_i),
      .located_rows_i(located_rows_i),
      .record_valid_i(record_valid),
      .record_index_i(record_index),
      .record_code_i(record_code),
      .send_i(status_send),
      .write_valid_o(status_write_valid),
      .write_ready_i(write_ready_i),
      .write_o(status_write),
      .status_valid_o(status_valid_o),
      .status_ready_i(status_ready_i),
      .status_o(status_o)
  );

  // Parity buffer
  ev_seq_pbuf #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t)
  ) u_pbuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(pbuf_valid),
      .req_i(pbuf_req),
      .rsp_o(pbuf_rsp),
      .count_reads_o(count_pbuf_reads_o)
  );

  assign load_valid_o = pointers_valid || run_load_valid;
  assign load_o = pointers_valid ? pointers : run_load;
  assign write_valid_o = run_write_valid || status_write_valid;
  assign write_o = status_write_valid ? status_write : run_write;
  assign engine_busy = engine_runner_busy || coef_busy;
  assign job_ctx_o = ctx;
  assign jobs_built_o = JobsBuilt;

  // Assertions
`ifndef SYNTHESIS
  // The gated clock may stop for the whole of a reset, so an attempt that spans a reset
  // would end at the first edge after it, where nothing of the old state is left to check
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settled_q <= 1'b0;
    else settled_q <= 1'b1;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pointers_valid && run_load_valid))
  else $error("ev_seq: two load sources at once");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(run_write_valid && status_write_valid))
  else $error("ev_seq: two write sources at once");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_valid_o && !load_ready_i |=> !settled_q || load_valid_o && $stable(
      load_o
  ))
  else $error("ev_seq: load command dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid_o && !write_ready_i |=> !settled_q || write_valid_o && $stable(
      write_o
  ))
  else $error("ev_seq: write command dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loc_cmd_valid_o && !loc_cmd_ready_i |=> !settled_q || loc_cmd_valid_o && $stable(
      loc_cmd_o
  ))
  else $error("ev_seq: ev_loc command dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_pass_valid |-> seq_pass.half == array_half_o)
  else $error("ev_seq: pass for the half that the array does not own");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_o |-> !load_valid_o && !write_valid_o && !pass_valid_o && !status_valid_o &&
      !loc_cmd_valid_o && !kes_cmd_valid_o)
  else $error("ev_seq: command offered with no job");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_stop_o |-> !load_valid_o && !write_valid_o && !loc_cmd_valid_o)
  else $error("ev_seq: stop while a command is offered");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_pass_valid && seq_pass_ready && seq_fix_mode != ev_pkg::FixOff |->
      fix_erasures_q == bad_count_i)
  else $error("ev_seq: erasure count moved under a pass with ev_fix on");
`endif

endmodule
