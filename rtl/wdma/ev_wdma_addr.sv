// Address and realignment stages of ev_wdma.
// The first stage adds the byte offset to the base address and masks the bytes
// past the end of the shard. The second rotates data and enables left by the
// address offset inside its 64-byte line, which gives the strobes of the two
// lines that the beat can touch. A lone beat leaves as one burst of those lines, or
// two bursts when the second line starts a new 4 KiB page. The beats of a run share
// one offset, so the second stage joins the spill of each beat with the next beat
// into whole lines and marks where a burst starts: at the run's first line and at
// every page boundary. If the run's command is cancelled midway, the remaining lines
// still leave, with no strobes, so that a burst already started gets all its beats.
module ev_wdma_addr #(
    parameter int unsigned RunItemsWidth = 8,
    parameter int unsigned RunBytesWidth = 16,
    parameter type slot_t = logic,
    parameter type item_t = logic,
    parameter type burst_t = logic,
    localparam int unsigned SlotWidth = ev_wdma_pkg::SlotWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input slot_t [ev_wdma_pkg::CmdSlots-1:0] slots_i,

    input  logic  item_valid_i,
    output logic  item_ready_o,
    input  item_t item_i,

    output logic   burst_valid_o,
    input  logic   burst_ready_i,
    output burst_t burst_o,

    output logic busy_o
);
  import ev_wdma_pkg::*;

  localparam int unsigned Bytes = ev_pkg::AxiBeatBytes;
  localparam int unsigned LineBits = $clog2(Bytes);
  localparam int unsigned LineWidth = ev_pkg::HostAddrWidth - LineBits;
  localparam int unsigned PageLines = ev_pkg::AxiPageBytes / Bytes;
  localparam int unsigned PageLineBits = $clog2(PageLines);
  // Offset + run_bytes + 63 for any run_bytes value, and the run's line count. The offset
  // and the 63 together stay below 2^(LineBits + 1), so a bit above the wider term holds it.
  localparam int unsigned SumWidth =
      ((RunBytesWidth > LineBits + 1) ? RunBytesWidth : LineBits + 1) + 1;
  localparam int unsigned LinesWidth = SumWidth - LineBits;

  typedef logic [7:0] byte_t;

  // Row beat at its byte address
  typedef struct packed {
    item_kind_e kind;
    logic [SlotWidth-1:0] slot;
    logic [ev_pkg::ShardIndexWidth-1:0] list_index;
    logic [ev_pkg::HostAddrWidth-1:0] addr;
    logic [ev_pkg::AxiDataWidth-1:0] data;
    logic [Bytes-1:0] byte_en;
    logic last;
    logic run_start;
    logic [RunItemsWidth-1:0] run_items;
    logic [RunBytesWidth-1:0] run_bytes;
  } placed_t;

  logic placed_valid_q;
  placed_t placed_q;
  logic placed_dead;
  logic placed_advance;
  logic placed_free;
  logic burst_valid_q;
  burst_t burst_q;
  logic burst_free;

  // Address stage, with a skid register in front of it. The item ready comes from the
  // skid register alone, so the realign stage's handshake with the issue stage and the
  // slot state stay off it.
  placed_t placed_in;
  logic skid_valid_q;
  placed_t skid_q;
  logic item_take;

  always_comb begin
    placed_in.kind = item_i.kind;
    placed_in.slot = item_i.slot;
    placed_in.list_index = item_i.list_index;
    placed_in.addr = item_i.base + ev_pkg::HostAddrWidth'(item_i.offset);
    placed_in.data = item_i.data;
    for (int unsigned b = 0; b < Bytes; b++) begin
      placed_in.byte_en[b] = item_i.enable[b] && (LimitWidth'(b) < item_i.limit) &&
          !item_i.null_item;
    end
    placed_in.last = item_i.last;
    placed_in.run_start = item_i.run_start;
    placed_in.run_items = item_i.run_items;
    placed_in.run_bytes = item_i.run_bytes;
  end

  assign item_ready_o = !skid_valid_q;
  assign item_take = item_valid_i && item_ready_o;
  assign placed_free = !placed_valid_q || placed_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_valid_q <= 1'b0;
      placed_q <= '0;
    end else if (skid_valid_q && placed_free) begin
      placed_valid_q <= 1'b1;
      placed_q <= skid_q;
    end else if (item_take && placed_free) begin
      placed_valid_q <= 1'b1;
      placed_q <= placed_in;
    end else if (placed_advance) begin
      placed_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) skid_valid_q <= 1'b0;
    else if (item_take && !placed_free) skid_valid_q <= 1'b1;
    else if (placed_free) skid_valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (item_take && !placed_free) skid_q <= placed_in;
  end

  // Realign stage
  byte_t [Bytes-1:0] in_bytes;
  byte_t [Bytes-1:0] rotated;
  logic [Bytes-1:0] rotated_en;
  logic [LineBits-1:0] offset;
  logic [Bytes-1:0] first_strb;
  logic [Bytes-1:0] second_strb;

  assign in_bytes = placed_q.data;
  assign offset   = placed_q.addr[LineBits-1:0];

  always_comb begin
    for (int unsigned lane = 0; lane < Bytes; lane++) begin
      rotated[lane] = in_bytes[(lane+Bytes-32'(offset))%Bytes];
      rotated_en[lane] = placed_q.byte_en[(lane+Bytes-32'(offset))%Bytes];
      first_strb[lane] = rotated_en[lane] && (lane >= 32'(offset));
      second_strb[lane] = rotated_en[lane] && (lane < 32'(offset));
    end
  end

  // Run state: items still to come, lines still to send, the next line, and the
  // spill of the last beat into it
  logic run_q;
  logic [RunItemsWidth-1:0] run_items_left_q;
  logic [LinesWidth-1:0] run_lines_left_q;
  logic [LineWidth-1:0] run_line_q;
  logic [LineBits-1:0] run_offset_q;
  byte_t [Bytes-1:0] carry_q;
  logic [Bytes-1:0] carry_strb_q;
  item_kind_e run_kind_q;
  logic [SlotWidth-1:0] run_slot_q;
  logic [ev_pkg::ShardIndexWidth-1:0] run_list_index_q;
  logic run_last_q;

  logic run_dead;
  logic start_run;
  logic take_item;
  logic [LinesWidth-1:0] start_lines;
  logic [LineWidth-1:0] placed_line;

  assign placed_line = placed_q.addr[ev_pkg::HostAddrWidth-1:LineBits];
  assign start_lines = LinesWidth'((SumWidth'(offset) + SumWidth'(placed_q.run_bytes) +
                                    SumWidth'(Bytes - 1)) >> LineBits);
  assign run_dead = run_q && (run_kind_q == ItemShard) && slots_i[run_slot_q].dead;
  assign placed_dead = (placed_q.kind == ItemShard) && slots_i[placed_q.slot].dead;
  assign burst_free = !burst_valid_q || burst_ready_i;
  assign start_run = placed_valid_q && !placed_dead && placed_q.run_start && !run_q;
  // Items are taken alone, to start a run, or as the next beat of a live run
  assign take_item = placed_valid_q && !placed_dead && burst_free &&
      (!run_q || (!run_dead && run_items_left_q != '0));
  assign placed_advance = placed_valid_q && (placed_dead || take_item);

  // A line of a run: the spill of the previous beat below the offset, then this beat
  byte_t [Bytes-1:0] line_data;
  logic [Bytes-1:0] line_strb;
  logic run_end_now;

  always_comb begin
    for (int unsigned lane = 0; lane < Bytes; lane++) begin
      line_data[lane] = (lane < 32'(run_offset_q)) ? carry_q[lane] : rotated[lane];
      line_strb[lane] = (lane < 32'(run_offset_q)) ? carry_strb_q[lane] : first_strb[lane];
    end
  end
  assign run_end_now = (run_items_left_q == RunItemsWidth'(1)) &&
      (run_lines_left_q <= LinesWidth'(1));

  // Length of the burst that starts at a line, with the lines still to send
  function automatic logic [AxiLenWidth-1:0] burst_len(logic [PageLineBits-1:0] page_line,
                                                       logic [LinesWidth-1:0] lines);
    logic [PageLineBits:0] to_page_end;
    to_page_end = (PageLineBits + 1)'(PageLines) - (PageLineBits + 1)'(page_line);
    if (32'(lines) < 32'(to_page_end)) return AxiLenWidth'(lines - LinesWidth'(1));
    return AxiLenWidth'(to_page_end - 1'b1);
  endfunction

  // One line of a run
  function automatic burst_t run_burst(
      item_kind_e kind, logic [SlotWidth-1:0] slot, logic [ev_pkg::ShardIndexWidth-1:0] list_index,
      logic [LineWidth-1:0] line, logic first, logic [LinesWidth-1:0] lines,
      byte_t [Bytes-1:0] data, logic [Bytes-1:0] strb, logic last);
    burst_t value;
    value = '0;
    value.kind = kind;
    value.slot = slot;
    value.list_index = list_index;
    value.line = line;
    value.data = data;
    value.first_strb = strb;
    value.first_used = 1'b1;
    value.last = last;
    value.run = 1'b1;
    value.aw = first || (line[PageLineBits-1:0] == '0);
    value.len = burst_len(line[PageLineBits-1:0], lines);
    return value;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid_q <= 1'b0;
      burst_q <= '0;
      run_q <= 1'b0;
      run_items_left_q <= '0;
      run_lines_left_q <= '0;
      run_line_q <= '0;
      run_offset_q <= '0;
      carry_q <= '0;
      carry_strb_q <= '0;
      run_kind_q <= ItemShard;
      run_slot_q <= '0;
      run_list_index_q <= '0;
      run_last_q <= 1'b0;
    end else if (burst_free) begin
      burst_valid_q <= 1'b0;
      if (run_dead) begin
        // Cancelled run: the rest of its lines without strobes
        if (run_lines_left_q != '0) begin
          burst_valid_q <= 1'b1;
          burst_q <= run_burst(
              run_kind_q,
              run_slot_q,
              run_list_index_q,
              run_line_q,
              1'b0,
              run_lines_left_q,
              carry_q,
              '0,
              1'b0
          );
          run_line_q <= run_line_q + LineWidth'(1);
          run_lines_left_q <= run_lines_left_q - LinesWidth'(1);
          if (run_lines_left_q == LinesWidth'(1)) run_q <= 1'b0;
        end else begin
          run_q <= 1'b0;
        end
      end else if (run_q && run_items_left_q == '0) begin
        // The spill of the run's last beat
        burst_valid_q <= 1'b1;
        burst_q <= run_burst(
            run_kind_q,
            run_slot_q,
            run_list_index_q,
            run_line_q,
            1'b0,
            run_lines_left_q,
            carry_q,
            carry_strb_q,
            run_last_q
        );
        run_q <= 1'b0;
      end else if (run_q && take_item) begin
        // Next beat of the run: its line, or nothing once the run's bytes are out
        burst_valid_q <= 1'b1;
        if (run_lines_left_q != '0) begin
          burst_q <= run_burst(
              run_kind_q,
              run_slot_q,
              run_list_index_q,
              run_line_q,
              1'b0,
              run_lines_left_q,
              line_data,
              line_strb,
              run_end_now && placed_q.last
          );
          run_line_q <= run_line_q + LineWidth'(1);
          run_lines_left_q <= run_lines_left_q - LinesWidth'(1);
        end else begin
          burst_q <= '0;
          burst_q.kind <= run_kind_q;
          burst_q.slot <= run_slot_q;
          burst_q.list_index <= run_list_index_q;
          burst_q.last <= placed_q.last;
        end
        carry_q <= rotated;
        carry_strb_q <= second_strb;
        run_last_q <= placed_q.last;
        run_items_left_q <= run_items_left_q - RunItemsWidth'(1);
        if (run_end_now) run_q <= 1'b0;
      end else if (start_run && take_item) begin
        // First beat of a run: the first line opens a burst
        burst_valid_q <= 1'b1;
        burst_q <= run_burst(
            placed_q.kind,
            placed_q.slot,
            placed_q.list_index,
            placed_line,
            1'b1,
            start_lines,
            rotated,
            first_strb,
            1'b0
        );
        run_q <= 1'b1;
        run_items_left_q <= placed_q.run_items - RunItemsWidth'(1);
        run_lines_left_q <= start_lines - LinesWidth'(1);
        run_line_q <= placed_line + LineWidth'(1);
        run_offset_q <= offset;
        carry_q <= rotated;
        carry_strb_q <= second_strb;
        run_kind_q <= placed_q.kind;
        run_slot_q <= placed_q.slot;
        run_list_index_q <= placed_q.list_index;
        run_last_q <= 1'b0;
      end else if (take_item) begin
        // A lone beat: one or two lines
        burst_valid_q <= 1'b1;
        burst_q <= '0;
        burst_q.kind <= placed_q.kind;
        burst_q.slot <= placed_q.slot;
        burst_q.list_index <= placed_q.list_index;
        burst_q.line <= placed_line;
        burst_q.data <= rotated;
        burst_q.first_strb <= first_strb;
        burst_q.second_strb <= second_strb;
        burst_q.first_used <= (first_strb != '0);
        burst_q.second_used <= (second_strb != '0);
        burst_q.split <= (placed_q.addr[LineBits+:PageLineBits] == '1);
        burst_q.last <= placed_q.last;
      end
    end
  end

  assign burst_valid_o = burst_valid_q;
  assign burst_o = burst_q;

  assign busy_o = skid_valid_q || placed_valid_q || burst_valid_q || run_q;

  // Assertions
  a_skid_behind_placed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> placed_valid_q)
  else $error("ev_wdma_addr: skid register holds an item ahead of the address stage");

  a_strobes_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o |-> (burst_o.first_strb & burst_o.second_strb) == '0)
  else $error("ev_wdma_addr: a byte in both lines");

  a_burst_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o && !burst_ready_i |=> burst_valid_o && $stable(
      burst_o
  ))
  else $error("ev_wdma_addr: burst changed before it was taken");

  a_run_item_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_q && !run_dead && run_items_left_q != '0 && placed_valid_q && !placed_dead |->
      !placed_q.run_start && placed_q.slot == run_slot_q && placed_q.kind == run_kind_q &&
      placed_q.addr[LineBits-1:0] == run_offset_q)
  else $error("ev_wdma_addr: beat of a run out of place");

  a_run_lines_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_run && take_item |-> start_lines != '0 &&
      32'(start_lines) <= 32'(placed_q.run_items) + 1)
  else $error("ev_wdma_addr: run length does not match its beats");

  a_run_lines_cover :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_run && take_item |->
      (64'(start_lines) << LineBits) >= 64'(offset) + 64'(placed_q.run_bytes) &&
      (64'(start_lines) << LineBits) < 64'(offset) + 64'(placed_q.run_bytes) + 64'(Bytes))
  else $error("ev_wdma_addr: line count of a run does not match its bytes");

  a_run_spill_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_q && !run_dead && run_items_left_q == '0 |-> run_lines_left_q == LinesWidth'(1))
  else $error("ev_wdma_addr: more than one line left after the run's last beat");
endmodule
