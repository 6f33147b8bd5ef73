// Pointer table of ev_rdma.
// One 64-bit entry per list index in a one-port RAM. The pointer writer unpacks
// each beat of the pointer list, one entry per cycle, and marks the erased
// positions. A located row from ev_loc is a read-modify-write that sets the
// entry's erased bit, so later skip_bad loads and only_bad writes see it. The
// writer and a mark have the port first, and the walker and ev_wdma's lookups
// share the rest by round-robin.
module ev_rdma_ptab #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type slot_t = logic,
    parameter type ptr_beat_t = logic,
    parameter type ptr_lookup_req_t = logic,
    parameter type ptr_lookup_rsp_t = logic,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned Rows = 1 << Cfg.lg_n_max,
    localparam int unsigned ColWidth = $clog2(Cfg.half_symbols),
    localparam int unsigned SymShift = $clog2(Cfg.sym_width / 8),
    localparam int unsigned LenWidth = ((ColWidth + SymShift) > (Cfg.lg_n_max + 3) ?
                                        (ColWidth + SymShift) : (Cfg.lg_n_max + 3)) + 1,
    localparam int unsigned BeatIdxWidth = LenWidth - ev_rdma_pkg::LineOffsetWidth + 1,
    localparam int unsigned SlotWidth = ev_rdma_pkg::SlotWidth,
    localparam int unsigned IndexWidth = ev_pkg::ShardIndexWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    input logic [IndexWidth-1:0] n_i,
    input logic [IndexWidth-1:0] t_i,
    input logic [IndexWidth-1:0] k_i,
    // VERIFY ignores the erased marks of its pointer list
    input logic                  count_erased_i,

    input slot_t [ev_rdma_pkg::CmdSlots-1:0] slots_i,

    // Pointer-list beats
    input  logic      ptr_valid_i,
    output logic      ptr_ready_o,
    input  ptr_beat_t ptr_i,

    output logic                 dec_valid_o,
    output logic [SlotWidth-1:0] dec_slot_o,

    // Walker reads
    input  logic                            table_req_i,
    input  logic [            RowWidth-1:0] table_addr_i,
    output logic                            table_gnt_o,
    output logic [ev_rdma_pkg::PtrBits-1:0] table_data_o,

    // Lookups from ev_wdma
    input  logic            ptr_req_valid_i,
    output logic            ptr_req_ready_o,
    input  ptr_lookup_req_t ptr_req_i,
    output logic            ptr_rsp_valid_o,
    output ptr_lookup_rsp_t ptr_rsp_o,

    // Located rows from ev_loc
    input  logic                mark_valid_i,
    output logic                mark_ready_o,
    input  logic [RowWidth-1:0] mark_row_i,

    // Bad set: erased rows of the list plus located rows
    input  logic                  clear_i,
    output logic [      Rows-1:0] bad_rows_o,
    output logic [IndexWidth-1:0] bad_count_o,
    output logic [      Rows-1:0] located_rows_o,

    output logic busy_o
);
  import ev_rdma_pkg::*;

  localparam int unsigned EntryWidth = BeatIdxWidth + PtrOffsetWidth + 1;

  logic held_q;
  ptr_beat_t held;
  logic [PtrOffsetWidth-1:0] index_q;
  logic held_dead;
  logic [EntryWidth-1:0] entry;
  logic entry_valid;
  logic [PtrBits-1:0] entry_data;
  logic finish;

  logic writer_req;
  logic walker_gnt;
  logic lookup_gnt;
  logic prefer_lookup_q;
  logic ram_req;
  logic [RowWidth-1:0] ram_addr;
  logic [PtrBits-1:0] ram_rdata;
  logic [PtrBits-1:0] ram_wdata;
  logic lookup_pending_q;

  typedef enum logic [1:0] {
    MarkIdle,
    MarkRead,
    MarkWrite
  } mark_state_e;

  mark_state_e mark_state_q;
  logic [RowWidth-1:0] mark_row_q;
  logic [RowWidth-1:0] mark_index_q;
  logic [IndexWidth-1:0] mark_position;
  logic mark_take;
  logic mark_read;
  logic mark_write;
  logic writer_stall;

  logic [Rows-1:0] bad_q;
  logic [Rows-1:0] located_q;
  logic [IndexWidth-1:0] bad_count_q;
  logic [IndexWidth-1:0] position;

  // Pointer writer
  assign held_dead = slots_i[held.slot].dead;
  assign entry = {1'b0, held.beat, index_q} - EntryWidth'(held.offset);
  assign entry_valid = !entry[EntryWidth-1] && (entry < EntryWidth'(n_i));
  assign entry_data = held.data[PtrBits*index_q+:PtrBits];
  // The write half of a mark owns the port, so the writer waits one cycle
  assign writer_stall = mark_write;
  assign finish = held_q && !writer_stall && (held_dead || index_q == '1);
  assign ptr_ready_o = !held_q || finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held <= '0;
      index_q <= '0;
    end else if (ptr_valid_i && ptr_ready_o) begin
      held_q <= 1'b1;
      held <= ptr_i;
      index_q <= '0;
    end else if (finish) begin
      held_q  <= 1'b0;
      index_q <= '0;
    end else if (held_q && !writer_stall) begin
      index_q <= index_q + 1'b1;
    end
  end

  assign dec_valid_o = finish && held.last;
  assign dec_slot_o = held.slot;

  // Located rows: read the entry, then write it back with the erased bit set
  assign mark_position = IndexWidth'(mark_row_i);
  assign mark_ready_o = active_i && (mark_state_q == MarkIdle);
  assign mark_take = mark_valid_i && mark_ready_o;
  assign mark_write = (mark_state_q == MarkWrite);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_state_q <= MarkIdle;
      mark_row_q   <= '0;
      mark_index_q <= '0;
    end else begin
      unique case (mark_state_q)
        MarkIdle: begin
          if (mark_take) begin
            mark_state_q <= MarkRead;
            mark_row_q <= mark_row_i;
            mark_index_q <= RowWidth'((mark_position < t_i) ? k_i + mark_position :
                                      mark_position - t_i);
          end
        end
        MarkRead:  if (mark_read) mark_state_q <= MarkWrite;
        MarkWrite: mark_state_q <= MarkIdle;
        default:   mark_state_q <= MarkIdle;
      endcase
    end
  end

  // Port arbitration
  assign writer_req = held_q && !held_dead && entry_valid && !writer_stall;
  assign mark_read = (mark_state_q == MarkRead) && !writer_req;
  assign walker_gnt = !writer_req && !mark_read && !mark_write && table_req_i &&
      (!ptr_req_valid_i || !prefer_lookup_q);
  // The lookup port is ready without looking at its valid
  assign ptr_req_ready_o = active_i && !writer_req && !mark_read && !mark_write &&
      (!table_req_i || prefer_lookup_q);
  assign lookup_gnt = ptr_req_ready_o && ptr_req_valid_i;
  assign ram_req = writer_req || mark_read || mark_write || walker_gnt || lookup_gnt;

  always_comb begin
    if (writer_req) ram_addr = RowWidth'(entry);
    else if (mark_read || mark_write) ram_addr = mark_index_q;
    else if (walker_gnt) ram_addr = table_addr_i;
    else ram_addr = RowWidth'(ptr_req_i.list_index);
  end

  always_comb begin
    ram_wdata = entry_data;
    if (mark_write) begin
      ram_wdata = ram_rdata;
      ram_wdata[ErasedBit] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_lookup_q  <= 1'b0;
      lookup_pending_q <= 1'b0;
    end else begin
      if (table_req_i && ptr_req_valid_i && (walker_gnt || lookup_gnt)) begin
        prefer_lookup_q <= walker_gnt;
      end
      lookup_pending_q <= lookup_gnt;
    end
  end

  ev_ram_1p #(
      .Words(Rows),
      .Width(PtrBits)
  ) u_table (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (writer_req || mark_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign table_gnt_o = walker_gnt;
  assign table_data_o = ram_rdata;
  assign ptr_rsp_valid_o = lookup_pending_q;
  always_comb begin
    ptr_rsp_o = '0;
    ptr_rsp_o.addr = {ram_rdata[PtrBits-1:ErasedBit+1], 1'b0};
    ptr_rsp_o.erased = ram_rdata[ErasedBit];
  end

  // Erasure marks, by code position
  assign position = (IndexWidth'(entry) < k_i) ? IndexWidth'(entry) + t_i :
      IndexWidth'(entry) - k_i;

  // A mark of a row that is already bad changes neither the set nor the count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_q <= '0;
      located_q <= '0;
      bad_count_q <= '0;
    end else if (clear_i) begin
      bad_q <= '0;
      located_q <= '0;
      bad_count_q <= '0;
    end else if (writer_req && entry_data[ErasedBit] && count_erased_i) begin
      bad_q[RowWidth'(position)] <= 1'b1;
      bad_count_q <= bad_count_q + IndexWidth'(1);
    end else if (mark_write && !bad_q[mark_row_q]) begin
      bad_q[mark_row_q] <= 1'b1;
      located_q[mark_row_q] <= 1'b1;
      bad_count_q <= bad_count_q + IndexWidth'(1);
    end
  end

  assign bad_rows_o = bad_q;
  assign bad_count_o = bad_count_q;
  assign located_rows_o = located_q;
  assign busy_o = held_q || (mark_state_q != MarkIdle);

  // Assertions
  a_lookup_in_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptr_req_valid_i && ptr_req_ready_o |-> ptr_req_i.list_index < n_i)
  else $error("ev_rdma_ptab: lookup past the pointer list");

  a_lookup_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptr_req_valid_i && !ptr_req_ready_o |=> ptr_req_valid_i && $stable(
      ptr_req_i
  ))
  else $error("ev_rdma_ptab: lookup dropped or changed before it was accepted");

  a_one_port_user :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {writer_req, mark_read, mark_write, walker_gnt, lookup_gnt}
  ))
  else $error("ev_rdma_ptab: two users on the table port");

  a_mark_in_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_valid_i && mark_ready_o |-> IndexWidth'(mark_row_i) < n_i)
  else $error("ev_rdma_ptab: located row past the list");

  a_mark_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_valid_i && !mark_ready_o |=> mark_valid_i && $stable(
      mark_row_i
  ))
  else $error("ev_rdma_ptab: mark dropped or changed before it was accepted");

  a_position_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writer_req |-> position < IndexWidth'(Rows))
  else $error("ev_rdma_ptab: erased position outside the bitmap");
endmodule
