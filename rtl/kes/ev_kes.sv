// Key-equation solver of REPAIR and VERIFY. It runs the Euclidean algorithm in the novel basis
// on s_r(x) - s_r(beta*) and the streamed r_0, and returns the Bezout factor t_i at the first
// remainder of degree below (T + f) / 2. Every product goes through ev_xform transforms of up to
// 512 points on the polynomials in its own store (BufSolver on the buffer port), and the
// point-by-point work runs on its own multipliers while no pass runs. A quotient of degree 1
// comes from the leading terms, a longer one from Newton steps. stop_i ends a solve early with
// a fail. ev_seq registers a buffer-port request before it arrives, so the store takes it
// at once and answers the buffer port with its array's latency.

module ev_kes #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type arr_req_t = logic,
    parameter type arr_rsp_t = logic,
    parameter type pass_t = logic,
    parameter type pass_done_t = logic,
    parameter type kes_cmd_t = logic,
    parameter type kes_done_t = logic,
    localparam int unsigned SymWidth = Cfg.sym_width
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  kes_cmd_t cmd_i,
    input  logic     stop_i,

    input  logic                coef_valid_i,
    output logic                coef_ready_o,
    input  logic [SymWidth-1:0] coef_i,
    input  logic                coef_last_i,

    output logic      done_valid_o,
    output kes_done_t done_o,

    output logic       pass_valid_o,
    input  logic       pass_ready_i,
    output pass_t      pass_o,
    input  logic       pass_done_valid_i,
    input  pass_done_t pass_done_i,

    input  logic     buf_req_valid_i,
    input  arr_req_t buf_req_i,
    output arr_rsp_t buf_rsp_o,

    output logic                loc_coef_valid_o,
    input  logic                loc_coef_ready_i,
    output logic [SymWidth-1:0] loc_coef_o,
    output logic                loc_coef_last_o,

    output logic busy_o
);

  // Store geometry: the window of four polynomials that every transform covers, t_(i-1) in
  // the next block, and rows for transforms of 2 max(16, T) points
  localparam int unsigned Banks = 2 * Cfg.lanes;
  localparam int unsigned SlotCols = Cfg.lanes / 4;
  localparam int unsigned WindowCols = 4;
  localparam int unsigned WindowBlocks = (WindowCols + SlotCols - 1) / SlotCols;
  localparam int unsigned TpCol = WindowBlocks * SlotCols;
  localparam int unsigned RowLimitT = 1 << (Cfg.lg_n_max - 1);
  localparam int unsigned MaxT = (Cfg.kes_max_t < RowLimitT) ? Cfg.kes_max_t : RowLimitT;
  localparam int unsigned StoreRows = 2 * ((MaxT > 16) ? MaxT : 16);
  // Only the blocks of the window and tp are ever addressed, so every bank holds, per eight
  // rows, one word for each of them (a power of two of blocks, rounded up)
  localparam int unsigned UsedBits = $clog2(WindowBlocks + 1);
  localparam int unsigned StoreSymbols = (StoreRows / 8) * (1 << UsedBits) * Banks;
  localparam int unsigned LgCols = $clog2(Banks);
  localparam int unsigned GroupWidth = $clog2(StoreRows / 8 + 1);
  localparam int unsigned DegreeWidth = Cfg.lg_n_max + 1;
  localparam int unsigned RowWidth = Cfg.lg_n_max;
  localparam int unsigned ColIndexWidth = $clog2(Banks);

  // Controller
  logic sweep_start;
  logic sweep_abort;
  logic sweep_affine;
  logic [SymWidth-1:0] sweep_slope;
  logic [SymWidth-1:0] sweep_offset;
  ev_kes_pkg::sweep_op_e sweep_op;
  logic [GroupWidth-1:0] sweep_groups;
  logic [GroupWidth-1:0] sweep_shift;
  logic [ColIndexWidth-1:0] sweep_col_x;
  logic [ColIndexWidth-1:0] sweep_col_y;
  logic [ColIndexWidth-1:0] sweep_col_z;
  logic [ColIndexWidth-1:0] sweep_col_w;
  logic sweep_all_cols;
  logic [RowWidth-1:0] sweep_row_a;
  logic [SymWidth-1:0] sweep_value_a;
  logic [RowWidth-1:0] sweep_row_b;
  logic [SymWidth-1:0] sweep_value_b;
  logic sweep_busy;
  logic sweep_done;
  logic sweep_written_valid;
  logic [RowWidth-1:0] sweep_written_row;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SymWidth-1:0] sweep_written_lead;
  /* verilator lint_on UNUSEDSIGNAL */

  logic coef_drop;
  logic io_col_valid;
  logic [ColIndexWidth-1:0] io_col;
  logic load;
  logic [RowWidth:0] load_limit;
  logic load_done;
  logic load_degree_valid;
  logic [RowWidth-1:0] load_degree;
  logic [SymWidth-1:0] load_lead;
  logic stream;
  logic [RowWidth-1:0] stream_last;
  logic stream_done;
  logic peek;
  logic [RowWidth-1:0] peek_row;
  logic peek_done;
  logic [SymWidth-1:0] peek_value;
  logic io_busy;

  logic xform_start;
  logic xform_inverse;
  logic [3:0] xform_lg_size;
  logic xform_window;
  logic xform_stop;
  logic xform_busy;
  logic xform_done;
  logic xform_last_pass;

  logic track_clear;
  logic track_arm;
  logic [ColIndexWidth-1:0] track_col;
  logic track_busy;
  logic track_valid;
  logic [RowWidth-1:0] track_row;
  logic [SymWidth-1:0] track_lead;

  logic lambda_start;
  logic [SymWidth-1:0] lambda_lead;
  logic [SymWidth-1:0] lambda_next;
  logic [SymWidth-1:0] lambda_dividend_lead;
  logic [SymWidth-1:0] lambda_dividend_next;
  logic [SymWidth-1:0] lambda_slope;
  logic [SymWidth-1:0] lambda_offset;
  logic [DegreeWidth-1:0] lambda_degree;
  logic [3:0] lambda_lg_half;
  logic lambda_valid;
  logic [SymWidth-1:0] lambda;
  logic [SymWidth-1:0] lambda_second;

  ev_kes_ctrl #(
      .Cfg(Cfg),
      .kes_cmd_t(kes_cmd_t),
      .kes_done_t(kes_done_t),
      .GroupWidth(GroupWidth),
      .DegreeWidth(DegreeWidth),
      .TpCol(TpCol),
      .WindowBlocks(WindowBlocks),
      .StoreRows(StoreRows)
  ) u_ctrl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cmd_valid_i(cmd_valid_i),
      .cmd_ready_o(cmd_ready_o),
      .cmd_i(cmd_i),
      .stop_i(stop_i),
      .done_valid_o(done_valid_o),
      .done_o(done_o),
      .busy_o(busy_o),
      .sweep_start_o(sweep_start),
      .sweep_op_o(sweep_op),
      .sweep_groups_o(sweep_groups),
      .sweep_shift_o(sweep_shift),
      .sweep_col_x_o(sweep_col_x),
      .sweep_col_y_o(sweep_col_y),
      .sweep_col_z_o(sweep_col_z),
      .sweep_col_w_o(sweep_col_w),
      .sweep_all_cols_o(sweep_all_cols),
      .sweep_row_a_o(sweep_row_a),
      .sweep_value_a_o(sweep_value_a),
      .sweep_row_b_o(sweep_row_b),
      .sweep_value_b_o(sweep_value_b),
      .sweep_affine_o(sweep_affine),
      .sweep_slope_o(sweep_slope),
      .sweep_offset_o(sweep_offset),
      .sweep_abort_o(sweep_abort),
      .sweep_done_i(sweep_done),
      .sweep_written_valid_i(sweep_written_valid),
      .sweep_written_row_i(sweep_written_row),
      .coef_valid_i(coef_valid_i),
      .coef_ready_i(coef_ready_o),
      .coef_last_i(coef_last_i),
      .coef_drop_o(coef_drop),
      .io_col_valid_o(io_col_valid),
      .io_col_o(io_col),
      .load_o(load),
      .load_limit_o(load_limit),
      .load_done_i(load_done),
      .load_degree_valid_i(load_degree_valid),
      .load_degree_i(load_degree),
      .load_lead_i(load_lead),
      .stream_o(stream),
      .stream_last_o(stream_last),
      .stream_done_i(stream_done),
      .peek_o(peek),
      .peek_row_o(peek_row),
      .peek_done_i(peek_done),
      .peek_value_i(peek_value),
      .io_busy_i(io_busy),
      .xform_start_o(xform_start),
      .xform_inverse_o(xform_inverse),
      .xform_lg_size_o(xform_lg_size),
      .xform_window_o(xform_window),
      .xform_stop_o(xform_stop),
      .xform_busy_i(xform_busy),
      .xform_done_i(xform_done),
      .xform_last_pass_i(xform_last_pass),
      .track_clear_o(track_clear),
      .track_arm_o(track_arm),
      .track_col_o(track_col),
      .track_busy_i(track_busy),
      .track_valid_i(track_valid),
      .track_row_i(track_row),
      .track_lead_i(track_lead),
      .lambda_start_o(lambda_start),
      .lambda_lead_o(lambda_lead),
      .lambda_next_o(lambda_next),
      .lambda_dividend_lead_o(lambda_dividend_lead),
      .lambda_dividend_next_o(lambda_dividend_next),
      .lambda_degree_o(lambda_degree),
      .lambda_lg_half_o(lambda_lg_half),
      .lambda_valid_i(lambda_valid),
      .lambda_i(lambda),
      .second_i(lambda_second),
      .slope_i(lambda_slope),
      .offset_i(lambda_offset)
  );

  // Own access to the store
  logic sweep_req_valid;
  arr_req_t sweep_req;
  logic [Banks-1:0] sweep_sym_en;
  logic io_req_valid;
  arr_req_t io_req;
  logic [Banks-1:0] io_sym_en;
  arr_rsp_t store_rsp;

  ev_kes_sweep #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .GroupWidth(GroupWidth)
  ) u_sweep (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(sweep_start),
      .op_i(sweep_op),
      .groups_i(sweep_groups),
      .shift_groups_i(sweep_shift),
      .col_x_i(sweep_col_x),
      .col_y_i(sweep_col_y),
      .col_z_i(sweep_col_z),
      .col_w_i(sweep_col_w),
      .all_cols_i(sweep_all_cols),
      .fill_row_a_i(sweep_row_a),
      .fill_value_a_i(sweep_value_a),
      .fill_row_b_i(sweep_row_b),
      .fill_value_b_i(sweep_value_b),
      .affine_i(sweep_affine),
      .slope_i(sweep_slope),
      .offset_i(sweep_offset),
      .abort_i(sweep_abort),
      .busy_o(sweep_busy),
      .done_o(sweep_done),
      .req_valid_o(sweep_req_valid),
      .req_o(sweep_req),
      .sym_en_o(sweep_sym_en),
      .rsp_i(store_rsp),
      .written_valid_o(sweep_written_valid),
      .written_row_o(sweep_written_row),
      .written_lead_o(sweep_written_lead)
  );

  ev_kes_io #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t)
  ) u_io (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .col_valid_i(io_col_valid),
      .col_i(io_col),
      .load_i(load),
      .load_limit_i(load_limit),
      .coef_valid_i(coef_valid_i),
      .coef_ready_o(coef_ready_o),
      .coef_i(coef_i),
      .coef_last_i(coef_last_i),
      .drop_i(coef_drop),
      .load_done_o(load_done),
      .load_degree_valid_o(load_degree_valid),
      .load_degree_o(load_degree),
      .load_lead_o(load_lead),
      .stream_i(stream),
      .stream_last_i(stream_last),
      .loc_coef_valid_o(loc_coef_valid_o),
      .loc_coef_ready_i(loc_coef_ready_i),
      .loc_coef_o(loc_coef_o),
      .loc_coef_last_o(loc_coef_last_o),
      .stream_done_o(stream_done),
      .peek_i(peek),
      .peek_row_i(peek_row),
      .peek_done_o(peek_done),
      .peek_value_o(peek_value),
      .busy_o(io_busy),
      .req_valid_o(io_req_valid),
      .req_o(io_req),
      .sym_en_o(io_sym_en),
      .rsp_i(store_rsp)
  );

  // Transforms and the degree of the new remainder
  ev_kes_pass #(
      .Cfg(Cfg),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t),
      .WindowCols(WindowCols)
  ) u_pass (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(xform_start),
      .inverse_i(xform_inverse),
      .lg_size_i(xform_lg_size),
      .window_i(xform_window),
      .stop_i(xform_stop),
      .busy_o(xform_busy),
      .done_o(xform_done),
      .last_pass_o(xform_last_pass),
      .pass_valid_o(pass_valid_o),
      .pass_ready_i(pass_ready_i),
      .pass_o(pass_o),
      .pass_done_valid_i(pass_done_valid_i),
      .pass_done_i(pass_done_i)
  );

  ev_kes_track #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t)
  ) u_track (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(track_clear),
      .arm_i(track_arm),
      .col_i(track_col),
      .req_valid_i(buf_req_valid_i),
      .req_i(buf_req_i),
      .busy_o(track_busy),
      .valid_o(track_valid),
      .row_o(track_row),
      .lead_o(track_lead)
  );

  ev_kes_lambda #(
      .Width(SymWidth),
      .Poly(Cfg.field_poly),
      .DegreeWidth(DegreeWidth)
  ) u_lambda (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(lambda_start),
      .lead_i(lambda_lead),
      .next_i(lambda_next),
      .dividend_lead_i(lambda_dividend_lead),
      .dividend_next_i(lambda_dividend_next),
      .degree_i(lambda_degree),
      .lg_half_i(lambda_lg_half),
      .valid_o(lambda_valid),
      .lambda_o(lambda),
      .second_o(lambda_second),
      .slope_o(lambda_slope),
      .offset_o(lambda_offset)
  );

  // Store: ev_xform's buffer-port requests during a pass, own requests otherwise
  logic store_valid;
  arr_req_t store_req;
  logic [Banks-1:0] store_sym_en;

  always_comb begin
    store_valid = buf_req_valid_i || sweep_req_valid || io_req_valid;
    store_req = buf_req_i;
    store_sym_en = '1;
    if (sweep_req_valid) begin
      store_req = sweep_req;
      store_sym_en = sweep_sym_en;
    end else if (io_req_valid) begin
      store_req = io_req;
      store_sym_en = io_sym_en;
    end
  end

  // Store addresses packed onto the used blocks: a slot keeps its bank (block XOR fold3 of the
  // row) and moves to the word of its eight-row group and block. The map is a few XORs in
  // front of the bank array, so the read latency stays the array's.
  localparam int unsigned ColBits = $clog2(SlotCols);
  localparam int unsigned KeyWidth = 3;

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [$clog2(Cfg.half_symbols)-1:0] col_t;
  typedef logic [KeyWidth-1:0] key_t;

  function automatic key_t fold_of(row_t row);
    return key_t'(ev_pkg::fold3(16'(row)));
  endfunction

  arr_req_t packed_req;

  // The tile width is the store's own for every client, so the bank array's word address
  // becomes plain wiring instead of a shifter on the request path
  always_comb begin
    packed_req = store_req;
    packed_req.lg_cols = 4'(LgCols);
    for (int unsigned slot = 0; slot < ev_pkg::AccessSlots; slot++) begin
      key_t block;
      key_t key;
      key_t packed_block;
      row_t row;
      block = key_t'(int'(store_req.col[slot]) >> ColBits);
      key = block ^ fold_of(store_req.row[slot]);
      row = row_t'(((int'(store_req.row[slot]) >> 3) << UsedBits) |
                   (int'(block) & ((1 << UsedBits) - 1)));
      packed_block = key ^ fold_of(row);
      packed_req.row[slot] = row;
      packed_req.col[slot] = col_t'(int'(store_req.col[slot]) & ((1 << ColBits) - 1)) |
          (col_t'(packed_block) << ColBits);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] store_reads;
  /* verilator lint_on UNUSEDSIGNAL */

  ev_bank_array #(
      .Cfg(Cfg),
      .Symbols(StoreSymbols),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t)
  ) u_store (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(store_valid),
      .req_i(packed_req),
      .sym_en_i(store_sym_en),
      .rsp_o(store_rsp),
      .count_reads_o(store_reads)
  );

  assign buf_rsp_o = store_rsp;

  if (Cfg.lg_n_max < 5 || Cfg.lanes < 4) begin : g_size_check
    $error("ev_kes: the store needs rows for 32-point transforms (lg_n_max >= 5)");
  end

  // Assertions
`ifndef SYNTHESIS
  logic one_client;
  logic blocks_used;

  assign one_client = $onehot0({buf_req_valid_i, sweep_req_valid, io_req_valid});

  always_comb begin
    blocks_used = 1'b1;
    for (int unsigned slot = 0; slot < ev_pkg::AccessSlots; slot++) begin
      if (store_req.slot_en[slot] && (int'(store_req.col[slot]) >> ColBits) >= (1 << UsedBits)) begin
        blocks_used = 1'b0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) one_client)
  else $error("ev_kes: two clients on the store in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_valid |-> blocks_used)
  else $error("ev_kes: store access outside the window and tp blocks");
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_req_valid_i |-> busy_o && !sweep_busy)
  else $error("ev_kes: buffer-port access outside a solve or during an own sweep");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   buf_req_valid_i |-> int'(buf_req_i.lg_cols) == LgCols)
  else $error("ev_kes: buffer-port access with another tile width than the store's");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_valid_o |-> !sweep_busy && busy_o)
  else $error("ev_kes: pass requested during an own sweep or outside a solve");
`endif

endmodule
