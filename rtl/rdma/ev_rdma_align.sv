// Realigner of ev_rdma.
// A row that starts at byte offset o of its first beat is realigned without any
// storage per ID: every AXI beat is rotated right by o bytes, its upper 64 - o
// bytes become the low part of scratchpad beat h and its lower o bytes the top
// of scratchpad beat h - 1. The emitter sends each non-empty part as its own
// partial write, so an unaligned beat costs two cycles at the write port.
// Every output comes from a register. A beat that arrives while the emitter is
// busy waits in a skid register, so the input ready depends on no input, and the
// emitter sees a slot turn dead one cycle late (ev_rdma_wrmux drops such a write).
module ev_rdma_align #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type slot_t = logic,
    parameter type data_beat_t = logic,
    parameter type wr_item_t = logic,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned ColWidth = $clog2(Cfg.half_symbols),
    localparam int unsigned SymShift = $clog2(Cfg.sym_width / 8),
    localparam int unsigned LenWidth = ((ColWidth + SymShift) > (Cfg.lg_n_max + 3) ?
                                        (ColWidth + SymShift) : (Cfg.lg_n_max + 3)) + 1,
    localparam int unsigned BeatIdxWidth = LenWidth - ev_rdma_pkg::LineOffsetWidth + 1,
    localparam int unsigned SlotWidth = ev_rdma_pkg::SlotWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input slot_t [ev_rdma_pkg::CmdSlots-1:0] slots_i,

    input  logic       data_valid_i,
    output logic       data_ready_o,
    input  data_beat_t data_i,

    output logic     wr_valid_o,
    input  logic     wr_ready_i,
    output wr_item_t wr_o,

    // A beat of a dead command, or with nothing to write, ends its burst here
    output logic                 dec_valid_o,
    output logic [SlotWidth-1:0] dec_slot_o,

    output logic busy_o
);
  localparam int unsigned Units = ev_pkg::AxiBeatBytes / ev_rdma_pkg::UnitBytes;
  localparam int unsigned UnitBits = 8 * ev_rdma_pkg::UnitBytes;
  localparam int unsigned UnitWidth = $clog2(Units);
  localparam int unsigned BeatSyms = Cfg.axi_data_width / Cfg.sym_width;
  localparam int unsigned LgBeatSyms = $clog2(BeatSyms);
  localparam int unsigned SymBytes = Cfg.sym_width / 8;

  typedef logic [UnitBits-1:0] unit_t;

  // Realigned beat waiting at the emitter
  typedef struct packed {
    logic [ev_pkg::AxiDataWidth-1:0] data;
    logic [BeatSyms-1:0] low_en;
    logic [BeatSyms-1:0] high_en;
    logic [BeatSyms-1:0] sym_nonzero;
    logic [BeatIdxWidth-1:0] beat;
    logic half;
    logic [ev_rdma_pkg::LgColsWidth-1:0] lg_cols;
    logic [RowWidth-1:0] row;
    logic [SlotWidth-1:0] slot;
    logic last;
  } aligned_t;

  // Every submodule reads only the slot fields that concern it
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t in_slot;
  slot_t held_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  unit_t [Units-1:0] in_units;
  unit_t [Units-1:0] rotated;
  logic [BeatSyms-1:0][Cfg.sym_width-1:0] rotated_syms;
  logic [BeatSyms-1:0] low_en;
  logic [BeatSyms-1:0] high_en;
  logic [BeatSyms-1:0] sym_nonzero;
  logic [UnitWidth-1:0] offset;
  logic [BeatIdxWidth-1:0] low_beat;

  logic skid_q;
  data_beat_t skid;
  data_beat_t in_beat;
  logic in_valid;
  logic load;

  logic held_q;
  aligned_t held;
  logic low_pending_q;
  logic high_pending_q;
  logic [SlotWidth-1:0] next_slot;
  logic held_dead_q;
  logic emit_low;
  logic finish;

  // Skid register, filled only while the emitter holds a beat
  assign data_ready_o = !skid_q;
  assign in_valid = skid_q || data_valid_i;
  assign in_beat = skid_q ? skid : data_i;
  assign load = in_valid && (!held_q || finish);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_q <= 1'b0;
      skid   <= '0;
    end else if (skid_q) begin
      if (load) skid_q <= 1'b0;
    end else if (data_valid_i && !load) begin
      skid_q <= 1'b1;
      skid   <= data_i;
    end
  end

  assign in_slot  = slots_i[in_beat.slot];
  assign in_units = in_beat.data;
  assign offset   = in_beat.offset;
  assign low_beat = in_beat.beat - BeatIdxWidth'(1);

  // Rotation, then the enables of both parts by symbol. The row end is kept in
  // bytes because an m = 8 row can end inside a 2-byte unit.
  always_comb begin
    for (int unsigned unit = 0; unit < Units; unit++) begin
      rotated[unit] = in_units[(unit+32'(offset))%Units];
    end
    rotated_syms = rotated;
    for (int unsigned sym = 0; sym < BeatSyms; sym++) begin
      int unsigned first_byte;
      logic [ev_rdma_pkg::LineOffsetWidth-1:0] last_byte;
      first_byte = sym * SymBytes;
      last_byte = ev_rdma_pkg::LineOffsetWidth'(first_byte + SymBytes - 1);
      sym_nonzero[sym] = (rotated_syms[sym] != '0);
      high_en[sym] = (first_byte + ev_rdma_pkg::UnitBytes * 32'(offset) < ev_pkg::AxiBeatBytes) &&
          ((in_beat.beat < in_slot.q_last) ||
           (in_beat.beat == in_slot.q_last && last_byte <= in_slot.end_byte));
      low_en[sym] = (first_byte + ev_rdma_pkg::UnitBytes * 32'(offset) >= ev_pkg::AxiBeatBytes) &&
          (in_beat.beat != '0) &&
          ((low_beat < in_slot.q_last) ||
           (low_beat == in_slot.q_last && last_byte <= in_slot.end_byte));
    end
  end

  // Emitter: low part first, then the high part
  assign next_slot = load ? in_beat.slot : held.slot;
  assign held_slot = slots_i[next_slot];
  assign emit_low  = low_pending_q;

  always_comb begin
    finish = 1'b0;
    if (held_q) begin
      if (held_dead_q || (!low_pending_q && !high_pending_q)) finish = 1'b1;
      else if (wr_ready_i && (low_pending_q ^ high_pending_q)) finish = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held <= '0;
      low_pending_q <= 1'b0;
      high_pending_q <= 1'b0;
    end else if (load) begin
      held_q <= 1'b1;
      held.data <= rotated;
      held.low_en <= low_en;
      held.high_en <= high_en;
      held.sym_nonzero <= sym_nonzero;
      held.beat <= in_beat.beat;
      held.half <= in_slot.half;
      held.lg_cols <= in_slot.lg_cols;
      held.row <= in_slot.dst_row + in_beat.row;
      held.slot <= in_beat.slot;
      held.last <= in_beat.last;
      low_pending_q <= (low_en != '0);
      high_pending_q <= (high_en != '0);
    end else if (finish) begin
      held_q <= 1'b0;
      low_pending_q <= 1'b0;
      high_pending_q <= 1'b0;
    end else if (wr_valid_o && wr_ready_i) begin
      low_pending_q <= 1'b0;
    end
  end

  // Dead flag of the held beat's slot, one cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_dead_q <= 1'b0;
    else held_dead_q <= held_slot.dead;
  end

  always_comb begin
    logic [BeatSyms-1:0] sym_en;
    logic [BeatIdxWidth-1:0] beat;
    sym_en = emit_low ? held.low_en : held.high_en;
    beat = emit_low ? held.beat - BeatIdxWidth'(1) : held.beat;
    wr_o = '0;
    wr_o.wr.half = held.half;
    wr_o.wr.lg_cols = held.lg_cols;
    wr_o.wr.row = held.row;
    wr_o.wr.col = ColWidth'(beat) << LgBeatSyms;
    wr_o.wr.sym_en = sym_en;
    wr_o.wr.data = held.data;
    wr_o.slot = held.slot;
    wr_o.dec = held.last && (low_pending_q ^ high_pending_q);
    wr_o.nonzero = ((held.sym_nonzero & sym_en) != '0);
  end

  assign wr_valid_o = held_q && !held_dead_q && (low_pending_q || high_pending_q);

  assign dec_valid_o = held_q && held.last && (held_dead_q || (!low_pending_q && !high_pending_q));
  assign dec_slot_o = held.slot;

  assign busy_o = held_q || skid_q;

  // Assertions
  a_write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && !wr_ready_i |=> held_dead_q || (wr_valid_o && $stable(
      wr_o
  )))
  else $error("ev_rdma_align: write changed before it was accepted");

  a_parts_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q |-> (held.low_en & held.high_en) == '0)
  else $error("ev_rdma_align: both parts enable one unit");

  a_beat_in_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid |-> in_beat.beat <= in_slot.q_last + BeatIdxWidth'(1))
  else $error("ev_rdma_align: beat past the end of its row");
endmodule
