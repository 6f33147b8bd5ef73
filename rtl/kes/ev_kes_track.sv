// Degree of a remainder as ev_xform writes it: while armed, every buffer-port write is checked
// for nonzero symbols of one column, and the highest such row and its symbol are kept. The
// rows of a pass arrive in any order, so each access is reduced to its highest hit and then
// compared with the running maximum, one step per stage.

module ev_kes_track #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type arr_req_t = logic,
    localparam int unsigned SymWidth = Cfg.sym_width,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned ColIndexWidth = $clog2(2 * Cfg.lanes)
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                     clear_i,
    input logic                     arm_i,
    input logic [ColIndexWidth-1:0] col_i,

    input logic req_valid_i,
    // Only the rows, columns and data of writes are observed
    /* verilator lint_off UNUSEDSIGNAL */
    input arr_req_t req_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                busy_o,
    output logic                valid_o,
    output logic [RowWidth-1:0] row_o,
    output logic [SymWidth-1:0] lead_o
);

  localparam int unsigned Slots = ev_pkg::AccessSlots;
  localparam int unsigned Pairs = Slots / 2;
  localparam int unsigned SlotCols = Cfg.lanes / 4;
  localparam int unsigned ColBits = $clog2(SlotCols);
  localparam int unsigned ColWidth = $clog2(Cfg.half_symbols);

  typedef logic [SymWidth-1:0] sym_t;
  typedef logic [RowWidth-1:0] row_t;

  typedef struct packed {
    logic hit;
    row_t row;
    sym_t lead;
  } hit_t;

  function automatic hit_t higher(hit_t a, hit_t b);
    if (!b.hit) return a;
    if (!a.hit) return b;
    return (b.row > a.row) ? b : a;
  endfunction

  // Stage 1: hits of the column in each slot
  hit_t [Slots-1:0] slot_hit;
  hit_t [Slots-1:0] slot_hit_q;
  logic stage1_q;
  int unsigned offset;

  assign offset = int'(col_i) & (SlotCols - 1);

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      sym_t symbol;
      logic in_block;
      symbol = req_i.wdata[slot*SlotCols+offset];
      in_block = ((int'(req_i.col[slot]) >> ColBits) == (int'(col_i) >> ColBits));
      slot_hit[slot].hit = in_block && (symbol != '0);
      slot_hit[slot].row = req_i.row[slot];
      slot_hit[slot].lead = symbol;
    end
  end

  logic observe;
  assign observe = arm_i && req_valid_i && req_i.write;

  // Stage 2: pairs, stage 3: the access, stage 4: the running maximum
  hit_t [Pairs-1:0] pair_hit_q;
  hit_t access_hit_q;
  hit_t best_q;
  logic stage2_q;
  logic stage3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= 1'b0;
      stage2_q <= 1'b0;
      stage3_q <= 1'b0;
      best_q   <= '0;
    end else begin
      stage1_q <= observe;
      stage2_q <= stage1_q;
      stage3_q <= stage2_q;
      if (clear_i) best_q <= '0;
      else if (stage3_q) best_q <= higher(best_q, access_hit_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (observe) slot_hit_q <= slot_hit;
    if (stage1_q) begin
      for (int unsigned pair = 0; pair < Pairs; pair++) begin
        pair_hit_q[pair] <= higher(slot_hit_q[2*pair], slot_hit_q[2*pair+1]);
      end
    end
    if (stage2_q) begin
      access_hit_q <=
          higher(higher(pair_hit_q[0], pair_hit_q[1]), higher(pair_hit_q[2], pair_hit_q[3]));
    end
  end

  assign busy_o  = stage1_q || stage2_q || stage3_q;
  assign valid_o = best_q.hit;
  assign row_o   = best_q.row;
  assign lead_o  = best_q.lead;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !busy_o && !observe)
  else $error("ev_kes_track: cleared while writes are in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni) observe |-> !$isunknown(req_i.row))
  else $error("ev_kes_track: unknown row on an observed write");
`endif

  if (ColWidth < ColBits) begin : g_width_check
    $error("ev_kes_track: column field narrower than a slot");
  end

endmodule
