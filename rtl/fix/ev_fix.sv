// Decode fix-up on the scratchpad request path of ev_xform. Every array request goes through a
// fixed pipeline of FixLatency stages. In FixForney mode the write data of every enabled slot is
// multiplied by its row's Forney factor, which ev_loc returns two cycles after the registered
// request leaves this unit and which is one for every row outside B. The factor goes straight
// into the product in the last stage. In FixCheck mode the unit watches the buffer-port writes
// and fails every column below cfg.col_count that has a nonzero symbol at a row from
// cfg.erasures to cfg.rows - 1, keeping the lowest failing column at or above cfg.col_from.

module ev_fix #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type arr_req_t = logic,
    // The response goes from ev_spad straight to ev_xform
    /* verilator lint_off UNUSEDPARAM */
    parameter type arr_rsp_t = logic,
    /* verilator lint_on UNUSEDPARAM */
    parameter type fix_cfg_t = logic,
    parameter type fix_result_t = logic,
    localparam int unsigned FixLatency = ev_pkg::FixLatency,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned SymWidth = Cfg.sym_width,
    localparam int unsigned Slots = ev_pkg::AccessSlots
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input fix_cfg_t cfg_i,
    input logic     clear_i,

    input  logic     xf_req_valid_i,
    input  arr_req_t xf_req_i,
    output logic     spad_req_valid_o,
    output arr_req_t spad_req_o,

    // Only the rows, columns and data of buffer-port writes are checked
    input logic     buf_req_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input arr_req_t buf_req_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                           forney_req_valid_o,
    output logic [Slots-1:0][RowWidth-1:0] forney_req_row_o,
    input  logic [Slots-1:0][SymWidth-1:0] forney_factor_i,

    // B only checks ev_loc's factors in simulation: a row outside B must get the factor one
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [(1 << RowWidth)-1:0] bad_rows_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output fix_result_t result_o,
    output logic        busy_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned SlotCols = Lanes / 4;
  localparam int unsigned ColBits = $clog2(SlotCols);
  localparam int unsigned AccessSyms = 2 * Lanes;
  localparam int unsigned ColWidth = $clog2(Cfg.half_symbols);
  localparam int unsigned CountWidth = ev_pkg::ShardIndexWidth;
  localparam int unsigned ForneyLatency = ev_pkg::TwidLatency;

  typedef logic [SymWidth-1:0] sym_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [ColWidth-1:0] col_t;

  localparam col_t NoColumn = '1;

  if (FixLatency != ForneyLatency + 2) begin : g_latency_check
    $error("ev_fix: the Forney factors must arrive in the last stage");
  end

  // Request pipeline
  logic forney_mode;
  logic check_mode;

  assign forney_mode = (cfg_i.mode == ev_pkg::FixForney);
  assign check_mode  = (cfg_i.mode == ev_pkg::FixCheck);

  logic [FixLatency-2:0] valid_q;
  arr_req_t request_q[FixLatency-1];
  logic [Slots-1:0] scale_q[FixLatency-1];
  logic [Slots-1:0] scale_next;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      scale_next[slot] = forney_mode && xf_req_i.write && xf_req_i.slot_en[slot];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[FixLatency-3:0], xf_req_valid_i};
  end

  always_ff @(posedge clk_i) begin
    if (xf_req_valid_i) begin
      request_q[0] <= xf_req_i;
      scale_q[0]   <= scale_next;
    end
    for (int stage = 1; stage < FixLatency - 1; stage++) begin
      if (valid_q[stage-1]) begin
        request_q[stage] <= request_q[stage-1];
        scale_q[stage]   <= scale_q[stage-1];
      end
    end
  end

  // Forney factors, asked for from the first stage. The request leaves a register because the
  // row goes through the top-level wiring and ev_loc to the table RAMs with no cycle to spare.
  logic forney_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) forney_valid_q <= 1'b0;
    else forney_valid_q <= xf_req_valid_i && xf_req_i.write && forney_mode;
  end

  assign forney_req_valid_o = forney_valid_q;
  assign forney_req_row_o   = request_q[0].row;

  // Forney product in the last stage, where the factors arrive
  arr_req_t last_request;
  logic [Slots-1:0] last_scale;
  sym_t [AccessSyms-1:0] product;
  sym_t [AccessSyms-1:0] fixed_data;

  assign last_request = request_q[FixLatency-2];
  assign last_scale   = scale_q[FixLatency-2];

  for (genvar symbol = 0; symbol < AccessSyms; symbol++) begin : g_product
    ev_gf_mul #(
        .Width(SymWidth),
        .Poly (Cfg.field_poly)
    ) u_mul (
        .a_i(forney_factor_i[symbol/SlotCols]),
        .b_i(last_request.wdata[symbol]),
        .p_o(product[symbol])
    );

    assign fixed_data[symbol] = last_scale[symbol/SlotCols] ? product[symbol] :
        last_request.wdata[symbol];
  end

  logic spad_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) spad_valid_q <= 1'b0;
    else spad_valid_q <= valid_q[FixLatency-2];
  end

  // A read keeps the last write data, so the data lines only toggle on writes
  arr_req_t spad_req_next;

  always_comb begin
    spad_req_next = last_request;
    spad_req_next.wdata = last_request.write ? fixed_data : spad_req_o.wdata;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[FixLatency-2]) spad_req_o <= spad_req_next;
  end

  assign spad_req_valid_o = spad_valid_q;

  // Omega check, stage one: failing symbols and slot columns
  typedef logic [AccessSyms-1:0] symbol_mask_t;

  function automatic col_t block_of(col_t column);
    return column >> ColBits;
  endfunction

  function automatic int unsigned offset_of(col_t column);
    return int'(column) & (SlotCols - 1);
  endfunction

  logic observe;
  logic check_valid_q;
  symbol_mask_t failing_q;
  col_t [Slots-1:0] slot_col_q;
  symbol_mask_t failing_next;

  assign observe = buf_req_valid_i && buf_req_i.write && check_mode;

  always_comb begin
    for (int unsigned symbol = 0; symbol < AccessSyms; symbol++) begin
      int unsigned slot;
      logic checked_row;
      logic in_tile;
      slot = symbol / SlotCols;
      checked_row = (CountWidth'(buf_req_i.row[slot]) >= cfg_i.erasures) &&
          (CountWidth'(buf_req_i.row[slot]) < cfg_i.rows);
      in_tile = (block_of(buf_req_i.col[slot]) < block_of(cfg_i.col_count)) ||
          (block_of(buf_req_i.col[slot]) == block_of(cfg_i.col_count) &&
           symbol % SlotCols < offset_of(cfg_i.col_count));
      failing_next[symbol] = buf_req_i.slot_en[slot] && checked_row && in_tile &&
          (buf_req_i.wdata[symbol] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) check_valid_q <= 1'b0;
    else check_valid_q <= observe;
  end

  always_ff @(posedge clk_i) begin
    if (observe) begin
      failing_q  <= failing_next;
      slot_col_q <= buf_req_i.col;
    end
  end

  // Stage two: lowest failing column at or above col_from in each slot
  logic candidate_valid_q;
  logic candidate_fail_q;
  col_t [Slots-1:0] candidate_q;
  col_t [Slots-1:0] candidate_next;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      candidate_next[slot] = NoColumn;
      for (int offset = SlotCols - 1; offset >= 0; offset--) begin
        logic eligible;
        eligible = (block_of(slot_col_q[slot]) > block_of(cfg_i.col_from)) ||
            (block_of(slot_col_q[slot]) == block_of(cfg_i.col_from) &&
             offset_of(cfg_i.col_from) <= offset);
        if (failing_q[slot*SlotCols+offset] && eligible) begin
          candidate_next[slot] = slot_col_q[slot] | col_t'(offset);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) candidate_valid_q <= 1'b0;
    else candidate_valid_q <= check_valid_q && !clear_i;
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_q) begin
      candidate_fail_q <= |failing_q;
      candidate_q <= candidate_next;
    end
  end

  // Stage three: eight slots down to two
  function automatic col_t lower(col_t a, col_t b);
    return (a < b) ? a : b;
  endfunction

  logic pair_valid_q;
  logic pair_fail_q;
  col_t [1:0] pair_q;
  col_t [1:0] pair_next;

  always_comb begin
    for (int unsigned half = 0; half < 2; half++) begin
      col_t first_two;
      col_t last_two;
      first_two = lower(candidate_q[4*half], candidate_q[4*half+1]);
      last_two = lower(candidate_q[4*half+2], candidate_q[4*half+3]);
      pair_next[half] = lower(first_two, last_two);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pair_valid_q <= 1'b0;
    else pair_valid_q <= candidate_valid_q && !clear_i;
  end

  always_ff @(posedge clk_i) begin
    if (candidate_valid_q) begin
      pair_fail_q <= candidate_fail_q;
      pair_q <= pair_next;
    end
  end

  // Result
  logic fail_q;
  col_t first_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= 1'b0;
      first_col_q <= NoColumn;
    end else if (clear_i) begin
      fail_q <= 1'b0;
      first_col_q <= NoColumn;
    end else if (pair_valid_q) begin
      fail_q <= fail_q || pair_fail_q;
      first_col_q <= lower(first_col_q, lower(pair_q[0], pair_q[1]));
    end
  end

  always_comb begin
    result_o = '0;
    result_o.fail = fail_q;
    result_o.first_col = first_col_q;
  end

  assign busy_o = (valid_q != '0) || spad_valid_q || check_valid_q || candidate_valid_q ||
      pair_valid_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> $stable(cfg_i))
  else $error("ev_fix: configuration changed with requests in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni) forney_req_valid_o |-> forney_mode)
  else $error("ev_fix: Forney request outside FixForney");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      spad_valid_q
  ) || spad_valid_q |-> !$isunknown(
      spad_req_o.write
  ))
  else $error("ev_fix: request of unknown direction");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_q && !clear_i |=> fail_q)
  else $error("ev_fix: failure dropped without a clear");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> first_col_q <= $past(
      first_col_q
  ))
  else $error("ev_fix: first failing column rose without a clear");
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_col_q != NoColumn |-> fail_q)
  else $error("ev_fix: failing column without a failure");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[FixLatency-2] &&
                   last_scale != '0 |-> !$isunknown(
      forney_factor_i
  ))
  else $error("ev_fix: Forney factor unknown when it is used");

  logic factors_agree;

  always_comb begin
    factors_agree = 1'b1;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (last_scale[slot] && !bad_rows_i[last_request.row[slot]] &&
          forney_factor_i[slot] != sym_t'(1))
        factors_agree = 1'b0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[FixLatency-2] |-> factors_agree)
  else $error("ev_fix: Forney factor of a row outside B is not one");
`endif

endmodule
