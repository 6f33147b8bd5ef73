// Command front end of ev_wdma.
// The head command decides where row beats come from: ev_xform beats, rows read
// back from a scratchpad half, zero rows, or the status stream. Shard rows get
// their address from a pointer lookup, then every beat leaves as one item with
// its base address, byte offset, byte enables and the number of bytes left in the
// shard. The first item of a run of consecutive beats of one row also carries the
// run's item count and byte length, and the output stays with the run's source
// until its last item has left. Items of a cancelled command are dropped on the way.
module ev_wdma_front #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type slot_t = logic,
    parameter type item_t = logic,
    parameter type row_beat_t = logic,
    parameter type status_beat_t = logic,
    parameter type spad_rd_req_t = logic,
    parameter type spad_rd_rsp_t = logic,
    parameter type ptr_lookup_req_t = logic,
    parameter type ptr_lookup_rsp_t = logic,
    parameter int unsigned XformRunBeats = 1,
    parameter int unsigned RunItemsWidth = 8,
    parameter int unsigned RunBytesWidth = 16,
    localparam int unsigned SlotWidth = ev_wdma_pkg::SlotWidth,
    localparam int unsigned IndexWidth = ev_pkg::ShardIndexWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    // Command slots
    input  slot_t [ev_wdma_pkg::CmdSlots-1:0] slots_i,
    output logic                              take_valid_o,
    output logic  [            SlotWidth-1:0] take_slot_o,

    // Job geometry
    input logic [             IndexWidth-1:0] n_i,
    input logic [             IndexWidth-1:0] t_i,
    input logic [             IndexWidth-1:0] k_i,
    input logic [ev_pkg::ShardBytesWidth-1:0] shard_cols_i,
    input logic [  ev_pkg::HostAddrWidth-1:0] status_addr_i,

    // ev_xform beats are dropped while no command takes them after a stop
    input logic discard_i,

    input  logic      beat_valid_i,
    output logic      beat_ready_o,
    input  row_beat_t beat_i,

    input  logic         status_valid_i,
    output logic         status_ready_o,
    input  status_beat_t status_i,

    // Pointer lookups, answered one cycle after the handshake
    output logic            ptr_req_valid_o,
    input  logic            ptr_req_ready_i,
    output ptr_lookup_req_t ptr_req_o,
    input  logic            ptr_rsp_valid_i,
    input  ptr_lookup_rsp_t ptr_rsp_i,

    // Scratchpad reads, answered in order
    output logic         spad_rd_req_valid_o,
    input  logic         spad_rd_req_ready_i,
    output spad_rd_req_t spad_rd_req_o,
    input  logic         spad_rd_rsp_valid_i,
    output logic         spad_rd_rsp_ready_o,
    input  spad_rd_rsp_t spad_rd_rsp_i,

    output logic  item_valid_o,
    input  logic  item_ready_i,
    output item_t item_o,

    // A run has started at the output and its last item has not left yet
    output logic run_open_o,

    output logic busy_o
);
  import ev_wdma_pkg::*;

  localparam int unsigned BeatSyms = Cfg.axi_data_width / Cfg.sym_width;
  localparam int unsigned LgBeatSyms = $clog2(BeatSyms);
  localparam int unsigned SymBytes = Cfg.sym_width / 8;
  localparam int unsigned SymShift = $clog2(SymBytes);
  localparam int unsigned RowWidth = Cfg.lg_n_max;
  localparam int unsigned ColWidth = $clog2(Cfg.half_symbols);
  localparam int unsigned PosWidth = ev_pkg::ShardBytesWidth + 1;
  localparam int unsigned BeatsWidth = IndexWidth + ColWidth;
  localparam int unsigned Bytes = ev_pkg::AxiBeatBytes;

  typedef enum logic [1:0] {
    FrontIdle,
    FrontSetup,
    FrontRun
  } front_state_e;

  // Source of an output item
  typedef enum logic [1:0] {
    SourceNone,
    SourceRead,
    SourceRow,
    SourceDirect
  } source_e;

  // One beat, or one generated row, between intake and lookup
  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    item_kind_e kind;
    logic row_mode;
    logic [IndexWidth-1:0] row;
    logic [IndexWidth-1:0] list_index;
    logic need_lookup;
    logic reuse;  // a later beat of a run takes the address of the beat before it
    logic [PosWidth-1:0] pos;
    logic [BeatSyms-1:0] sym_en;
    logic [ev_pkg::AxiDataWidth-1:0] data;
    logic last;
    logic null_item;
    logic run_start;
    logic [RunItemsWidth-1:0] run_items;
    logic [ColWidth:0] run_cols;
  } stage_t;

  // Scratchpad read in flight: the item without its data
  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic [IndexWidth-1:0] list_index;
    logic [ev_pkg::HostAddrWidth-1:0] base;
    logic [PosWidth:0] offset;
    logic [LimitWidth-1:0] limit;
    logic [Bytes-1:0] enable;
    logic last;
    logic null_item;
    logic run_start;
    logic [RunItemsWidth-1:0] run_items;
    logic [RunBytesWidth-1:0] run_bytes;
  } tag_t;

  // Byte enables of a beat from its symbol enables
  function automatic logic [Bytes-1:0] bytes_of(logic [BeatSyms-1:0] sym_en);
    logic [Bytes-1:0] enable;
    for (int unsigned b = 0; b < Bytes; b++) enable[b] = sym_en[b/SymBytes];
    return enable;
  endfunction

  // Command sequencing
  front_state_e state_q;
  logic [SlotWidth-1:0] ptr_q;
  // Each stage reads only the slot and item fields that concern it
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t cmd;
  stage_t e_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cmd_dead;
  logic [ColWidth:0] beats_per_row_q;
  logic [BeatsWidth-1:0] beats_left_q;
  logic [IndexWidth-1:0] rows_left_q;
  logic [IndexWidth-1:0] gen_row_q;
  logic [IndexWidth-1:0] gen_pos_q;
  logic [IndexWidth-1:0] gen_index_q;
  logic [IndexWidth-1:0] status_beat_q;
  logic empty_q;

  logic run_xform;
  logic run_rows;
  logic run_status;
  logic head_ready;
  logic intake;
  logic intake_last;
  stage_t intake_item;

  logic f1_valid_q;
  stage_t f1_q;
  logic f1_advance;
  logic f2_valid_q;
  stage_t f2_q;
  logic f2_got_q;
  logic [ev_pkg::HostAddrWidth-1:0] f2_addr_q;
  logic f2_erased_q;
  logic [PosWidth:0] f2_offset_q;
  logic [LimitWidth-1:0] f2_limit_q;
  logic [RunBytesWidth-1:0] f2_run_bytes_q;
  logic [ev_pkg::HostAddrWidth-1:0] f2_addr;
  logic f2_erased;
  logic f2_ready;
  logic f2_got;
  logic f2_dead;
  logic f2_advance;

  assign cmd = slots_i[ptr_q];
  assign cmd_dead = cmd.dead;
  assign head_ready = slots_i[ptr_q].valid && slots_i[ptr_q].queued;

  assign take_valid_o = (state_q == FrontIdle) && head_ready;
  assign take_slot_o = ptr_q;

  assign run_xform = (state_q == FrontRun) && !cmd_dead && cmd.kind == ev_pkg::WriteRows &&
      cmd.src == ev_pkg::WriteSrcXform;
  assign run_rows = (state_q == FrontRun) && !cmd_dead &&
      (cmd.kind == ev_pkg::WriteZeroRows ||
       (cmd.kind == ev_pkg::WriteRows && cmd.src == ev_pkg::WriteSrcSpad));
  assign run_status = (state_q == FrontRun) && !cmd_dead && cmd.kind == ev_pkg::WriteStatus;

  // Intake into the first stage, or into the skid register while the first stage is held.
  // The beat and status readys then come from the skid register alone, so the output
  // handshake, which runs back through both stages, stays off them.
  logic   f1_free;
  logic   skid_valid_q;
  stage_t skid_q;
  logic   intake_open;
  assign f1_free = !f1_valid_q || f1_advance;
  assign intake_open = !skid_valid_q;

  // Group of XformRunBeats beats that an ev_xform beat starts
  logic [ColWidth:0] beat_index;
  logic [ColWidth:0] group_items;
  logic [ColWidth:0] group_cols;
  logic group_first;

  assign beat_index  = (ColWidth + 1)'(beat_i.col) >> LgBeatSyms;
  assign group_first = ((beat_index & (ColWidth + 1)'(XformRunBeats - 1)) == '0);
  always_comb begin
    logic [ColWidth:0] beats_left;
    logic [ColWidth:0] cols_left;
    beats_left = beats_per_row_q - beat_index;
    cols_left = (ColWidth + 1)'(cmd.col_count) - (ColWidth + 1)'(beat_i.col);
    group_items = (beats_left < (ColWidth + 1)'(XformRunBeats)) ? beats_left :
        (ColWidth + 1)'(XformRunBeats);
    group_cols = (cols_left < (ColWidth + 1)'(XformRunBeats * BeatSyms)) ? cols_left :
        (ColWidth + 1)'(XformRunBeats * BeatSyms);
  end

  always_comb begin
    logic [IndexWidth-1:0] position;
    intake = 1'b0;
    intake_last = 1'b0;
    intake_item = '0;
    intake_item.slot = ptr_q;
    beat_ready_o = 1'b0;
    status_ready_o = 1'b0;
    position = cmd.pos_base + IndexWidth'(beat_i.row);
    if (run_xform && empty_q) begin
      intake = intake_open;
      intake_last = 1'b1;
      intake_item.kind = ItemShard;
      intake_item.last = 1'b1;
      intake_item.null_item = 1'b1;
    end else if (run_xform) begin
      beat_ready_o = active_i && intake_open;
      intake = beat_valid_i && beat_ready_o;
      intake_last = (beats_left_q == BeatsWidth'(1));
      intake_item.kind = ItemShard;
      intake_item.row = IndexWidth'(beat_i.row);
      intake_item.list_index = (position < t_i) ? k_i + position : position - t_i;
      intake_item.need_lookup = (XformRunBeats == 1) || group_first;
      intake_item.reuse = !intake_item.need_lookup;
      intake_item.pos = PosWidth'(cmd.col_base) + PosWidth'(beat_i.col);
      intake_item.sym_en = beat_i.sym_en;
      intake_item.data = beat_i.data;
      intake_item.last = intake_last;
      intake_item.run_start = (XformRunBeats > 1) && group_first &&
          (group_items > (ColWidth + 1)'(1));
      intake_item.run_items = RunItemsWidth'(group_items);
      intake_item.run_cols = group_cols;
    end else if (run_rows) begin
      intake = intake_open;
      intake_last = empty_q || (rows_left_q == IndexWidth'(1));
      intake_item.kind = ItemShard;
      intake_item.row_mode = !empty_q;
      intake_item.row = gen_row_q;
      intake_item.list_index = gen_index_q;
      intake_item.need_lookup = !empty_q;
      intake_item.last = intake_last;
      intake_item.null_item = empty_q;
    end else if (run_status) begin
      status_ready_o = active_i && intake_open;
      intake = status_valid_i && status_ready_o;
      intake_last = status_i.last;
      intake_item.kind = ItemStatus;
      intake_item.list_index = ev_pkg::NoShard;
      intake_item.pos = PosWidth'(status_beat_q) << $clog2(Bytes);
      intake_item.sym_en = '1;
      intake_item.data = status_i.bytes;
      intake_item.last = status_i.last;
    end else if (discard_i && !(state_q == FrontRun && cmd.kind == ev_pkg::WriteRows &&
                                cmd.src == ev_pkg::WriteSrcXform)) begin
      beat_ready_o = active_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FrontIdle;
      ptr_q <= '0;
      beats_per_row_q <= '0;
      beats_left_q <= '0;
      rows_left_q <= '0;
      gen_row_q <= '0;
      gen_pos_q <= '0;
      gen_index_q <= '0;
      status_beat_q <= '0;
      empty_q <= 1'b0;
    end else begin
      unique case (state_q)
        FrontIdle: begin
          if (head_ready) begin
            state_q <= slots_i[ptr_q].dead ? FrontIdle : FrontSetup;
            if (slots_i[ptr_q].dead) ptr_q <= ptr_q + SlotWidth'(1);
            beats_per_row_q <= (ColWidth + 1)'((slots_i[ptr_q].col_count + ColWidth'(BeatSyms - 1))
                                               >> LgBeatSyms);
            rows_left_q <= slots_i[ptr_q].row_count;
            gen_row_q <= '0;
            gen_pos_q <= slots_i[ptr_q].pos_base;
            gen_index_q <= (slots_i[ptr_q].pos_base < t_i) ? k_i + slots_i[ptr_q].pos_base :
                slots_i[ptr_q].pos_base - t_i;
            status_beat_q <= '0;
          end
        end
        FrontSetup: begin
          beats_left_q <= BeatsWidth'(cmd.row_count) * BeatsWidth'(beats_per_row_q);
          empty_q <= (cmd.row_count == '0) || (cmd.col_count == '0);
          state_q <= cmd_dead ? FrontIdle : FrontRun;
          if (cmd_dead) ptr_q <= ptr_q + SlotWidth'(1);
        end
        FrontRun: begin
          if (cmd_dead || (intake && intake_last)) begin
            state_q <= FrontIdle;
            ptr_q   <= ptr_q + SlotWidth'(1);
          end
          if (intake) begin
            beats_left_q <= beats_left_q - BeatsWidth'(1);
            rows_left_q <= rows_left_q - IndexWidth'(1);
            gen_row_q <= gen_row_q + IndexWidth'(1);
            gen_pos_q <= gen_pos_q + IndexWidth'(1);
            gen_index_q <= (gen_pos_q + IndexWidth'(1) == t_i) ? '0 : gen_index_q + IndexWidth'(1);
            status_beat_q <= status_beat_q + IndexWidth'(1);
          end
        end
        default: state_q <= FrontIdle;
      endcase
    end
  end

  // First stage: lookup request. It waits for an empty second stage, so a
  // request once raised stays up until the handshake. An item without a lookup
  // follows the second stage's item in the cycle that one leaves, so the beats
  // of a run pass at one per cycle.
  always_comb begin
    ptr_req_o = '0;
    ptr_req_o.list_index = f1_q.list_index;
  end
  assign ptr_req_valid_o = f1_valid_q && f1_q.need_lookup && !f2_valid_q;
  assign f1_advance = f1_valid_q && (f1_q.need_lookup ? (!f2_valid_q && ptr_req_ready_i) :
                                                        (!f2_valid_q || f2_advance));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f1_q <= '0;
    end else if (skid_valid_q && f1_free) begin
      f1_valid_q <= 1'b1;
      f1_q <= skid_q;
    end else if (intake && f1_free) begin
      f1_valid_q <= 1'b1;
      f1_q <= intake_item;
    end else if (f1_advance) begin
      f1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) skid_valid_q <= 1'b0;
    else if (intake && !f1_free) skid_valid_q <= 1'b1;
    else if (f1_free) skid_valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (intake && !f1_free) skid_q <= intake_item;
  end

  // Byte offset and bytes left in the shard (or the status array), and the byte
  // length of a run that the item starts
  logic [PosWidth:0] f1_offset;
  logic [LimitWidth-1:0] f1_limit;
  logic [RunBytesWidth-1:0] f1_run_bytes;
  always_comb begin
    logic [LeftWidth-1:0] shard_left;
    shard_left = LeftWidth'(shard_cols_i) - LeftWidth'(f1_q.pos);
    if (shard_left[LeftWidth-1] || shard_left == '0) begin
      f1_run_bytes = '0;
    end else if (shard_left < LeftWidth'(f1_q.run_cols)) begin
      f1_run_bytes = RunBytesWidth'(shard_left) << SymShift;
    end else begin
      f1_run_bytes = RunBytesWidth'(f1_q.run_cols) << SymShift;
    end
  end
  always_comb begin
    if (f1_q.kind == ItemStatus) begin
      f1_offset = (PosWidth + 1)'(f1_q.pos);
      f1_limit  = clamp_beat(LeftWidth'(n_i) - LeftWidth'(f1_q.pos));
    end else begin
      f1_offset = (PosWidth + 1)'(f1_q.pos) << SymShift;
      f1_limit  = clamp_beat((LeftWidth'(shard_cols_i) - LeftWidth'(f1_q.pos)) << SymShift);
    end
  end

  // Second stage: lookup response, kept for an item that goes straight out and used in
  // the cycle it arrives by the row expander. The address of the last item that had a
  // lookup stays for the rest of its run.
  logic [ev_pkg::HostAddrWidth-1:0] run_addr_q;
  logic [IndexWidth-1:0] run_index_q;

  assign f2_addr   = f2_q.reuse ? run_addr_q : f2_got_q ? f2_addr_q : ptr_rsp_i.addr;
  assign f2_erased = f2_got_q ? f2_erased_q : ptr_rsp_i.erased;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_addr_q  <= '0;
      run_index_q <= '0;
    end else if (f2_advance && f2_q.need_lookup) begin
      run_addr_q  <= f2_addr;
      run_index_q <= f2_q.list_index;
    end
  end
  assign f2_ready = !f2_q.need_lookup || f2_got_q || ptr_rsp_valid_i;
  assign f2_got   = !f2_q.need_lookup || f2_got_q;
  assign f2_dead  = slots_i[f2_q.slot].dead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
      f2_q <= '0;
      f2_got_q <= 1'b0;
      f2_addr_q <= '0;
      f2_erased_q <= 1'b0;
      f2_offset_q <= '0;
      f2_limit_q <= '0;
      f2_run_bytes_q <= '0;
    end else if (f1_advance) begin
      f2_valid_q <= 1'b1;
      f2_q <= f1_q;
      f2_got_q <= 1'b0;
      f2_offset_q <= f1_offset;
      f2_limit_q <= f1_limit;
      f2_run_bytes_q <= f1_run_bytes;
    end else if (f2_advance) begin
      f2_valid_q <= 1'b0;
      f2_got_q   <= 1'b0;
    end else if (f2_valid_q && ptr_rsp_valid_i && !f2_got_q) begin
      f2_got_q <= 1'b1;
      f2_addr_q <= ptr_rsp_i.addr;
      f2_erased_q <= ptr_rsp_i.erased;
    end
  end

  // Row expander: one item per beat of a generated row
  logic e_valid_q;
  logic [ev_pkg::HostAddrWidth-1:0] e_addr_q;
  logic e_skip_q;
  logic [ColWidth:0] e_col_q;
  logic [PosWidth-1:0] e_abs_q;
  logic [RunItemsWidth-1:0] e_run_items_q;
  logic [RunBytesWidth-1:0] e_run_bytes_q;
  logic [RunItemsWidth-1:0] load_run_items;
  logic [RunBytesWidth-1:0] load_run_bytes;
  logic e_dead;
  logic e_spad;
  logic e_last_beat;
  logic e_emit;
  logic e_finish;
  logic e_load;
  tag_t e_tag;
  logic tag_in_ready;
  logic tag_valid;
  tag_t tag_head;
  logic spad_hold_q;
  logic e_item_valid;
  logic e_item_ready;
  item_t e_item;

  assign e_dead = slots_i[e_q.slot].dead;
  assign e_spad = (slots_i[e_q.slot].kind == ev_pkg::WriteRows);
  assign e_last_beat = (e_col_q + (ColWidth + 1)'(BeatSyms) >=
                        (ColWidth + 1)'(slots_i[e_q.slot].col_count));

  always_comb begin
    logic [ColWidth:0] cols_left;
    cols_left = (ColWidth + 1)'(slots_i[e_q.slot].col_count) - e_col_q;
    e_tag = '0;
    e_tag.slot = e_q.slot;
    e_tag.list_index = e_q.list_index;
    e_tag.base = e_addr_q;
    e_tag.offset = (PosWidth + 1)'(e_abs_q) << SymShift;
    e_tag.limit = clamp_beat((LeftWidth'(shard_cols_i) - LeftWidth'(e_abs_q)) << SymShift);
    for (int unsigned sym = 0; sym < BeatSyms; sym++) begin
      e_tag.enable[sym*SymBytes+:SymBytes] = {SymBytes{(cols_left > (ColWidth + 1)'(sym))}};
    end
    e_tag.last = e_q.last && (e_skip_q || e_last_beat);
    e_tag.null_item = e_skip_q;
    e_tag.run_start = !e_skip_q && (e_col_q == '0) && (e_run_items_q > RunItemsWidth'(1)) &&
        (e_run_bytes_q != '0);
    e_tag.run_items = e_run_items_q;
    e_tag.run_bytes = e_run_bytes_q;
  end

  // A generated row is one run: all of its beats, up to the end of the shard
  always_comb begin
    logic [LeftWidth-1:0] shard_left;
    logic [ColWidth:0] row_cols;
    row_cols = (ColWidth + 1)'(slots_i[f2_q.slot].col_count);
    shard_left = LeftWidth'(shard_cols_i) - LeftWidth'(slots_i[f2_q.slot].col_base);
    load_run_items = RunItemsWidth'((row_cols + (ColWidth + 1)'(BeatSyms - 1)) >> LgBeatSyms);
    if (shard_left[LeftWidth-1] || shard_left == '0) begin
      load_run_bytes = '0;
    end else if (shard_left < LeftWidth'(row_cols)) begin
      load_run_bytes = RunBytesWidth'(shard_left) << SymShift;
    end else begin
      load_run_bytes = RunBytesWidth'(row_cols) << SymShift;
    end
  end

  // Zero rows leave directly, scratchpad rows through a read and the tag FIFO
  assign spad_rd_req_valid_o = e_valid_q && e_spad && !e_skip_q && tag_in_ready &&
      (!e_dead || spad_hold_q);
  always_comb begin
    spad_rd_req_o = '0;
    spad_rd_req_o.half = slots_i[e_q.slot].half;
    spad_rd_req_o.lg_cols = slots_i[e_q.slot].lg_cols;
    spad_rd_req_o.row = RowWidth'(slots_i[e_q.slot].src_row) + RowWidth'(e_q.row);
    spad_rd_req_o.col = ColWidth'(e_col_q);
  end

  always_comb begin
    e_item = '0;
    e_item.kind = ItemShard;
    e_item.slot = e_tag.slot;
    e_item.list_index = e_tag.list_index;
    e_item.base = e_tag.base;
    e_item.offset = e_tag.offset;
    e_item.limit = e_tag.limit;
    e_item.enable = e_tag.enable;
    e_item.data = '0;
    e_item.last = e_tag.last;
    e_item.null_item = e_tag.null_item;
    e_item.run_start = e_tag.run_start;
    e_item.run_items = e_tag.run_items;
    e_item.run_bytes = e_tag.run_bytes;
  end

  assign e_item_valid = e_valid_q && !e_dead && !e_spad && (!e_skip_q || e_q.last);

  always_comb begin
    e_emit = 1'b0;
    if (e_valid_q) begin
      if (e_spad) begin
        if (e_skip_q) e_emit = !e_q.last || tag_in_ready;
        else e_emit = spad_rd_req_valid_o && spad_rd_req_ready_i;
      end else begin
        e_emit = !e_item_valid || e_item_ready;
      end
    end
  end
  assign e_finish = e_valid_q && ((e_dead && !spad_hold_q && !spad_rd_req_valid_o) ||
                                  (e_emit && (e_skip_q || e_last_beat)));
  assign e_load = f2_valid_q && f2_q.row_mode && f2_ready && (!e_valid_q || e_finish);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
      e_q <= '0;
      e_addr_q <= '0;
      e_skip_q <= 1'b0;
      e_col_q <= '0;
      e_abs_q <= '0;
      e_run_items_q <= '0;
      e_run_bytes_q <= '0;
      spad_hold_q <= 1'b0;
    end else begin
      spad_hold_q <= spad_rd_req_valid_o && !spad_rd_req_ready_i;
      if (e_load && !f2_dead) begin
        e_valid_q <= 1'b1;
        e_q <= f2_q;
        e_addr_q <= f2_addr;
        e_skip_q <= slots_i[f2_q.slot].only_bad && !f2_erased;
        e_col_q <= '0;
        e_abs_q <= PosWidth'(slots_i[f2_q.slot].col_base);
        e_run_items_q <= load_run_items;
        e_run_bytes_q <= load_run_bytes;
      end else if (e_finish) begin
        e_valid_q <= 1'b0;
      end else if (e_emit) begin
        e_col_q <= e_col_q + (ColWidth + 1)'(BeatSyms);
        e_abs_q <= e_abs_q + PosWidth'(BeatSyms);
      end
    end
  end

  // Tags of scratchpad reads, in request order
  logic         tag_push;
  logic         tag_pop;
  logic         tag_dead;
  logic         rsp_valid;
  logic         rsp_pop;
  spad_rd_rsp_t rsp_head;
  logic         j_item_valid;
  logic         j_item_ready;
  item_t        j_item;

  assign tag_push = e_valid_q && e_spad &&
      (e_skip_q ? (e_q.last && tag_in_ready && !e_dead) :
                  (spad_rd_req_valid_o && spad_rd_req_ready_i));

  ev_fifo #(
      .Depth (TagDepth),
      .data_t(tag_t)
  ) u_tag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tag_push),
      .in_ready_o (tag_in_ready),
      .in_data_i  (e_tag),
      .out_valid_o(tag_valid),
      .out_ready_i(tag_pop),
      .out_data_o (tag_head)
  );

  // Read data waits in a FIFO of its own, so that the read ready is a register and the
  // data reaches ev_wdma_addr from a register
  ev_fifo #(
      .Depth (RspDepth),
      .data_t(spad_rd_rsp_t)
  ) u_rsp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (spad_rd_rsp_valid_i),
      .in_ready_o (spad_rd_rsp_ready_o),
      .in_data_i  (spad_rd_rsp_i),
      .out_valid_o(rsp_valid),
      .out_ready_i(rsp_pop),
      .out_data_o (rsp_head)
  );

  assign tag_dead = slots_i[tag_head.slot].dead;
  assign j_item_valid = tag_valid && !tag_dead && (tag_head.null_item || rsp_valid);
  assign rsp_pop = tag_valid && !tag_head.null_item && rsp_valid && (tag_dead || j_item_ready);
  assign tag_pop = tag_valid && (tag_head.null_item ? (tag_dead || j_item_ready) : rsp_pop);

  always_comb begin
    j_item = '0;
    j_item.kind = ItemShard;
    j_item.slot = tag_head.slot;
    j_item.list_index = tag_head.list_index;
    j_item.base = tag_head.base;
    j_item.offset = tag_head.offset;
    j_item.limit = tag_head.limit;
    j_item.enable = tag_head.enable;
    j_item.data = rsp_head.data;
    j_item.last = tag_head.last;
    j_item.null_item = tag_head.null_item;
    j_item.run_start = tag_head.run_start;
    j_item.run_items = tag_head.run_items;
    j_item.run_bytes = tag_head.run_bytes;
  end

  // Second-stage items that go straight out
  logic  d_item_valid;
  logic  d_item_ready;
  item_t d_item;

  always_comb begin
    d_item = '0;
    d_item.kind = f2_q.kind;
    d_item.slot = f2_q.slot;
    d_item.list_index = f2_q.list_index;
    d_item.base = (f2_q.kind == ItemStatus) ? status_addr_i : f2_q.reuse ? run_addr_q : f2_addr_q;
    d_item.offset = f2_offset_q;
    d_item.limit = f2_limit_q;
    d_item.enable = bytes_of(f2_q.sym_en);
    d_item.data = f2_q.data;
    d_item.last = f2_q.last;
    d_item.null_item = f2_q.null_item;
    d_item.run_start = f2_q.run_start && (f2_run_bytes_q != '0);
    d_item.run_items = f2_q.run_items;
    d_item.run_bytes = f2_run_bytes_q;
  end
  // The response is registered first, so that it does not run on into ev_wdma_addr
  assign d_item_valid = f2_valid_q && !f2_q.row_mode && f2_got && !f2_dead;

  always_comb begin
    f2_advance = 1'b0;
    if (f2_valid_q && f2_ready) begin
      if (f2_dead) f2_advance = 1'b1;
      else if (f2_q.row_mode) f2_advance = e_load;
      else f2_advance = d_item_ready;
    end
  end

  // Output: the oldest sources first, except that an open run keeps its source
  source_e run_source_q;
  logic [RunItemsWidth-1:0] run_left_q;
  logic [SlotWidth-1:0] run_slot_q;
  logic run_open;
  source_e out_source;

  assign run_open = (run_left_q != '0) && !slots_i[run_slot_q].dead;

  always_comb begin
    j_item_ready = 1'b0;
    e_item_ready = 1'b0;
    d_item_ready = 1'b0;
    item_valid_o = 1'b0;
    item_o = d_item;
    out_source = SourceNone;
    if (j_item_valid && (!run_open || run_source_q == SourceRead)) begin
      item_valid_o = 1'b1;
      item_o = j_item;
      j_item_ready = item_ready_i;
      out_source = SourceRead;
    end else if (e_item_valid && (!run_open || run_source_q == SourceRow)) begin
      item_valid_o = 1'b1;
      item_o = e_item;
      e_item_ready = item_ready_i;
      out_source = SourceRow;
    end else if (d_item_valid && (!run_open || run_source_q == SourceDirect)) begin
      item_valid_o = 1'b1;
      item_o = d_item;
      d_item_ready = item_ready_i;
      out_source = SourceDirect;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_source_q <= SourceNone;
      run_left_q   <= '0;
      run_slot_q   <= '0;
    end else if (item_valid_o && item_ready_i && item_o.run_start) begin
      run_source_q <= out_source;
      run_left_q   <= item_o.run_items - RunItemsWidth'(1);
      run_slot_q   <= item_o.slot;
    end else if (!run_open) begin
      run_left_q <= '0;
    end else if (item_valid_o && item_ready_i) begin
      run_left_q <= run_left_q - RunItemsWidth'(1);
    end
  end

  assign run_open_o = run_open;

  assign busy_o = (state_q != FrontIdle) || skid_valid_q || f1_valid_q || f2_valid_q ||
      e_valid_q || tag_valid || run_open;

  // Reads out at ev_spad. A null tag ahead of them does not wait for data.
  logic [$clog2(TagDepth+1)-1:0] spad_reads_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spad_reads_q <= '0;
    end else begin
      spad_reads_q <= spad_reads_q + $bits(spad_reads_q)'(spad_rd_req_valid_o && spad_rd_req_ready_i
          ) - $bits(spad_reads_q)'(spad_rd_rsp_valid_i && spad_rd_rsp_ready_o);
    end
  end

  // Assertions
  a_ptr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptr_req_valid_o && !ptr_req_ready_i |=> ptr_req_valid_o && $stable(
      ptr_req_o
  ))
  else $error("ev_wdma_front: pointer lookup changed before it was accepted");

  a_ptr_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptr_rsp_valid_i |-> f2_valid_q && f2_q.need_lookup && !f2_got_q)
  else $error("ev_wdma_front: pointer response with no lookup waiting");

  a_spad_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spad_rd_req_valid_o && !spad_rd_req_ready_i |=>
      spad_rd_req_valid_o && $stable(
      spad_rd_req_o
  ))
  else $error("ev_wdma_front: scratchpad read changed before it was accepted");

  a_spad_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spad_rd_rsp_valid_i |-> spad_reads_q != '0)
  else $error("ev_wdma_front: scratchpad data with no read outstanding");

  a_run_continues :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_open && item_valid_o |-> !item_o.run_start && item_o.slot == run_slot_q)
  else $error("ev_wdma_front: run broken by another item");

  a_run_reuse_same_shard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f2_valid_q && f2_q.reuse && !f2_dead |-> f2_q.list_index == run_index_q)
  else $error("ev_wdma_front: run beat reuses the address of another shard");

  a_skid_behind_f1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> f1_valid_q)
  else $error("ev_wdma_front: skid register holds an item ahead of the first stage");

  a_tag_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_push |-> tag_in_ready)
  else $error("ev_wdma_front: tag FIFO overflow");

  a_beat_row_in_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      intake && run_xform && !empty_q |-> IndexWidth'(beat_i.row) < cmd.row_count)
  else $error("ev_wdma_front: ev_xform beat outside the command's rows");

  a_status_beats_in_array :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      intake && run_status |-> status_beat_q < IndexWidth'((32'(n_i) + Bytes - 1) >> $clog2(
      Bytes
  )))
  else $error("ev_wdma_front: more status beats than the array holds");
endmodule
