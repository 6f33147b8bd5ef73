// Generated rows of ev_wdma_front and the scratchpad reads behind them.
// A WriteZeroRows row or a scratchpad WriteRows row comes in with its shard address and
// leaves as one item per beat, and all of its beats make one run. Zero rows leave
// directly. Scratchpad rows go out as reads whose tags wait in request order and are
// joined with the read data, which waits in a FIFO of its own.
module ev_wdma_rows #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type slot_t = logic,
    parameter type item_t = logic,
    parameter type stage_t = logic,
    parameter type spad_rd_req_t = logic,
    parameter type spad_rd_rsp_t = logic,
    parameter int unsigned RunItemsWidth = 8,
    parameter int unsigned RunBytesWidth = 16,
    localparam int unsigned SlotWidth = ev_wdma_pkg::SlotWidth,
    localparam int unsigned IndexWidth = ev_pkg::ShardIndexWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input slot_t [  ev_wdma_pkg::CmdSlots-1:0] slots_i,
    input logic  [ev_pkg::ShardBytesWidth-1:0] shard_cols_i,

    // Row from the second stage, with the address and erased flag of its lookup
    input  logic                               row_valid_i,
    output logic                               row_ready_o,
    input  stage_t                             row_i,
    input  logic   [ev_pkg::HostAddrWidth-1:0] row_addr_i,
    input  logic                               row_erased_i,

    // Scratchpad reads, answered in order
    output logic         spad_rd_req_valid_o,
    input  logic         spad_rd_req_ready_i,
    output spad_rd_req_t spad_rd_req_o,
    input  logic         spad_rd_rsp_valid_i,
    output logic         spad_rd_rsp_ready_o,
    input  spad_rd_rsp_t spad_rd_rsp_i,

    // Zero-row items
    output logic  row_item_valid_o,
    input  logic  row_item_ready_i,
    output item_t row_item_o,

    // Scratchpad items with their data
    output logic  read_item_valid_o,
    input  logic  read_item_ready_i,
    output item_t read_item_o,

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
  localparam int unsigned Bytes = ev_pkg::AxiBeatBytes;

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

  // Row expander: one item per beat of a generated row
  logic e_valid_q;
  // The expander reads only the row fields that concern it
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t e_q;
  /* verilator lint_on UNUSEDSIGNAL */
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
  logic row_dead;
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
    row_cols = (ColWidth + 1)'(slots_i[row_i.slot].col_count);
    shard_left = LeftWidth'(shard_cols_i) - LeftWidth'(slots_i[row_i.slot].col_base);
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
  assign row_ready_o = !e_valid_q || e_finish;
  assign e_load = row_valid_i && row_ready_o;
  assign row_dead = slots_i[row_i.slot].dead;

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
      if (e_load && !row_dead) begin
        e_valid_q <= 1'b1;
        e_q <= row_i;
        e_addr_q <= row_addr_i;
        e_skip_q <= slots_i[row_i.slot].only_bad && !row_erased_i;
        e_col_q <= '0;
        e_abs_q <= PosWidth'(slots_i[row_i.slot].col_base);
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

  assign row_item_valid_o = e_item_valid;
  assign e_item_ready = row_item_ready_i;
  assign row_item_o = e_item;

  assign read_item_valid_o = j_item_valid;
  assign j_item_ready = read_item_ready_i;
  assign read_item_o = j_item;

  assign busy_o = e_valid_q || tag_valid;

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
  a_spad_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spad_rd_req_valid_o && !spad_rd_req_ready_i |=>
      spad_rd_req_valid_o && $stable(
      spad_rd_req_o
  ))
  else $error("ev_wdma_rows: scratchpad read changed before it was accepted");

  a_spad_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spad_rd_rsp_valid_i |-> spad_reads_q != '0)
  else $error("ev_wdma_rows: scratchpad data with no read outstanding");

  a_tag_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_push |-> tag_in_ready)
  else $error("ev_wdma_rows: tag FIFO overflow");
endmodule
