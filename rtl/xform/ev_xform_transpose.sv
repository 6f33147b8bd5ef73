// Write-out transposer. A block is the accesses of one row set over a window of up to RunBeats
// beats of columns, and it is kept in eight one-port RAM banks. The word of a slot (its LANES/4
// columns of one row) goes to the bank given by its column block, XORed with a skew of its row,
// so the eight slots of every access shape land in eight different banks and the words of one
// beat of one row are read from all banks at one address. Once a block is complete, its rows
// leave one after another, each as consecutive beats in column order, so that ev_wdma can write
// the beats of one row of a block as one burst. A pass narrower than the deepest block gets
// smaller blocks and more of them in the same RAM.

module ev_xform_transpose #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter int unsigned RunBeats = 1,
    // Cycles from a group's start to its registered write, for three layers
    parameter int unsigned ResultAge = 16,
    parameter type row_beat_t = logic,
    parameter type group_t = logic,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned ColWidth = $clog2(Cfg.half_symbols),
    localparam int unsigned BlockWidth = ColWidth - $clog2(Cfg.lanes / 4),
    localparam int unsigned SymWidth = Cfg.sym_width,
    localparam int unsigned AccessSyms = 2 * Cfg.lanes
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input ev_xform_pkg::shape_e                                           shape_i,
    input logic                 [           RowWidth-1:0]                 row_base_i,
    input logic                 [           ColWidth-1:0]                 col_count_i,
    input logic                 [ev_pkg::AccessSlots-1:0][  RowWidth-1:0] slot_row_i,
    input logic                 [ev_pkg::AccessSlots-1:0][BlockWidth-1:0] slot_block_i,

    input  logic reserve_i,
    output logic credit_o,

    input logic                                  write_i,
    // The phase field is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input group_t                                group_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [AccessSyms-1:0][SymWidth-1:0] data_i,

    output logic      beat_valid_o,
    input  logic      beat_ready_i,
    output row_beat_t beat_o,

    output logic idle_o
);

  import ev_xform_pkg::*;

  localparam int unsigned Banks = Slots;
  localparam int unsigned SlotCols = Cfg.lanes / 4;
  localparam int unsigned ColBits = $clog2(SlotCols);
  localparam int unsigned BeatSyms = Cfg.axi_data_width / Cfg.sym_width;
  localparam int unsigned BeatBits = $clog2(BeatSyms);
  localparam int unsigned Chunks = BeatSyms / SlotCols;
  localparam int unsigned ReadChunks = (Chunks < Banks) ? Chunks : Banks;
  localparam int unsigned Parts = (Chunks > Banks) ? Chunks / Banks : 1;
  localparam int unsigned PartWidth = (Parts > 1) ? $clog2(Parts) : 1;
  localparam int unsigned WindowSyms = (BeatSyms > AccessSyms) ? BeatSyms : AccessSyms;
  localparam int unsigned BlockSyms =
      (RunBeats * BeatSyms > WindowSyms) ? RunBeats * BeatSyms : WindowSyms;
  localparam int unsigned BlockBeats = BlockSyms / BeatSyms;
  localparam int unsigned BlockBlocks = BlockSyms / SlotCols;
  localparam int unsigned BlockBlockWidth = $clog2(BlockBlocks);
  localparam int unsigned BeatWidth = (BlockBeats > 1) ? $clog2(BlockBeats) : 1;
  localparam int unsigned WordRowsMin = WindowSyms / AccessSyms;
  localparam int unsigned WordRowsMax = BlockSyms / AccessSyms;
  localparam int unsigned ShiftMin = $clog2(WordRowsMin);
  localparam int unsigned ShiftMax = $clog2(WordRowsMax);
  localparam int unsigned ShiftWidth = (ShiftMax > 0) ? $clog2(ShiftMax + 1) : 1;
  localparam int unsigned MaxBuffers = 4;
  localparam int unsigned WordWidth = SlotCols * SymWidth;
  localparam int unsigned BufferWidth = $clog2(MaxBuffers);
  localparam int unsigned CountWidth = $clog2(MaxBuffers + 1);
  localparam int unsigned BeatIndexWidth = ColWidth - BeatBits + 1;

  // A line holds its FIFO entry for three cycles from its read to its pop. Two entries cover two
  // lines per three cycles, which is more than an access brings unless one access fills two
  // beats (32 lanes at m = 16), where the reads must keep up with every free cycle.
  localparam int unsigned OutDepth = (Chunks < Banks) ? 3 : 2;
  localparam int unsigned OccupiedWidth = $clog2(OutDepth + 1);

  // Blocks a three-layer pass needs so that it never waits for a buffer, for blocks of 2^shift
  // word rows per row. A buffer is free again a result age after the last access of its block
  // started, plus its reads, at about two reads per three cycles because the writes come first.
  function automatic int unsigned blocks_needed(int unsigned shift);
    int unsigned fill_cycles;
    int unsigned reads;
    int unsigned read_cycles;
    fill_cycles = 3 * Slots * (1 << shift);
    reads = Slots * (1 << shift) * Banks / ReadChunks;
    read_cycles = (3 * reads + 1) / 2;
    return 1 + (ResultAge + 2 + read_cycles + fill_cycles - 1) / fill_cycles;
  endfunction

  // Words per bank: enough for the blocks that each block size needs, and at least two of the
  // deepest
  function automatic int unsigned words_needed();
    int unsigned words;
    words = 2 * Slots * WordRowsMax;
    for (int unsigned shift = ShiftMin; shift <= ShiftMax; shift++) begin
      int unsigned blocks;
      blocks = blocks_needed(shift);
      if (blocks > MaxBuffers) blocks = MaxBuffers;
      if (blocks * Slots * (1 << shift) > words) words = blocks * Slots * (1 << shift);
    end
    return words;
  endfunction

  localparam int unsigned Words = words_needed();
  localparam int unsigned AddrWidth = $clog2(Words);

  typedef logic [SymWidth-1:0] sym_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [ColWidth-1:0] col_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [BufferWidth-1:0] buffer_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [BeatIndexWidth-1:0] beat_index_t;

  // Row skew: row bit 0 flips all three bank bits, so that the one-layer shape, whose slots
  // span two of the three column block bits, still gives its second row four other banks
  function automatic logic [2:0] skew(logic [2:0] row);
    return {row[0] ^ row[2], row[0] ^ row[1], row[0]};
  endfunction

  // Blocks of 2^shift word rows per row that fit in the RAM
  function automatic logic [CountWidth-1:0] blocks_of(logic [ShiftWidth-1:0] shift);
    int unsigned blocks;
    blocks = 2;
    for (int depth = ShiftMin; depth <= ShiftMax; depth++) begin
      if (shift == ShiftWidth'(depth)) blocks = Words / (Slots << depth);
    end
    return CountWidth'((blocks > MaxBuffers) ? MaxBuffers : blocks);
  endfunction

  // Block depth of the pass: the word rows of one row of its columns, at most the deepest block.
  // It follows the pass register, which is stable long before the pass's first write.
  logic [ShiftWidth-1:0] pass_shift;
  logic [ShiftWidth-1:0] shift_q;
  logic [CountWidth-1:0] blocks_q;

  always_comb begin
    pass_shift = ShiftWidth'(ShiftMin);
    for (int depth = 0; depth < 16; depth++) begin
      if (depth >= int'(ShiftMin) && depth < int'(ShiftMax) &&
          32'(col_count_i) > (AccessSyms << depth)) begin
        pass_shift = ShiftWidth'(depth + 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q  <= ShiftWidth'(ShiftMax);
      blocks_q <= CountWidth'(2);
    end else begin
      shift_q  <= pass_shift;
      blocks_q <= blocks_of(pass_shift);
    end
  end

  function automatic addr_t address_of(buffer_t buffer, logic [2:0] row, addr_t word_row);
    return (addr_t'({buffer, row}) << shift_q) | word_row;
  endfunction

  // Rows of the pass's row set, as a mask of the row index
  logic [2:0] row_mask;

  always_comb begin
    case (shape_i)
      ShapeThree, ShapeTwo: row_mask = 3'd7;
      ShapeTwoZero: row_mask = 3'd3;
      ShapeOne: row_mask = 3'd1;
      default: row_mask = 3'd0;
    endcase
  end

  // Block state
  row_t row_q[MaxBuffers];
  col_t window_q[MaxBuffers];  // first column of the block
  beat_t last_beat_q[MaxBuffers];  // beats of each row, minus one
  logic [MaxBuffers-1:0] full_q;
  buffer_t write_buffer_q;
  buffer_t read_buffer_q;
  logic [CountWidth-1:0] reserved_q;

  // Beats of the pass and of a block starting at the group's column
  beat_index_t pass_beats;
  beat_index_t window_beat;
  beat_index_t beats_left;
  beat_t block_last_beat;

  always_comb begin
    pass_beats = beat_index_t'((BeatIndexWidth + BeatBits)'(col_count_i) +
                               (BeatIndexWidth + BeatBits)'(BeatSyms - 1) >> BeatBits);
    window_beat = beat_index_t'((col_t'(group_i.block) << ColBits) >> BeatBits);
    beats_left = pass_beats - window_beat;
    block_last_beat = (beats_left > beat_index_t'(BlockBeats)) ? beat_t'(BlockBeats - 1) :
        beat_t'(beats_left - beat_index_t'(1));
  end

  // Bank of each slot and the slot that each bank takes
  logic [Slots-1:0][2:0] slot_bank;
  addr_t [Slots-1:0] slot_addr;
  logic [Banks-1:0][Slots-1:0] bank_slot;
  logic [Banks-1:0] bank_write;
  word_t [Banks-1:0] bank_wdata;
  addr_t [Banks-1:0] bank_waddr;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      logic [2:0] row;
      logic [BlockBlockWidth-1:0] block;
      row = 3'(slot) & row_mask;
      block = BlockBlockWidth'(group_i.block | slot_block_i[slot]);
      slot_bank[slot] = block[2:0] ^ skew(row);
      slot_addr[slot] = address_of(write_buffer_q, row, addr_t'(32'(block) >> 3));
    end
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_wdata[bank] = '0;
      bank_waddr[bank] = '0;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        bank_slot[bank][slot] = (slot_bank[slot] == 3'(bank));
        if (bank_slot[bank][slot]) begin
          bank_wdata[bank] = bank_wdata[bank] | word_t'(data_i[slot*SlotCols+:SlotCols]);
          bank_waddr[bank] = bank_waddr[bank] | slot_addr[slot];
        end
      end
      bank_write[bank] = write_i && (bank_slot[bank] != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i && group_i.k == '0) begin
      row_q[write_buffer_q] <= group_i.row;
      window_q[write_buffer_q] <= col_t'(group_i.block) << ColBits;
      last_beat_q[write_buffer_q] <= block_last_beat;
    end
  end

  // Line walk: the rows of the read buffer in order, the beats of each row in column order
  // and, where a beat spans more words than there are banks, its parts
  logic [2:0] line_row_q;
  beat_t line_beat_q;
  logic [PartWidth-1:0] part_q;
  logic [OccupiedWidth-1:0] occupied_q;
  logic pop;
  logic issue;
  logic part_last;
  logic beat_last;
  logic row_last;
  logic release_buffer;
  int unsigned first_chunk;
  logic [2:0] read_pos;
  addr_t read_addr;
  logic [Banks-1:0] bank_read;

  assign pop = beat_valid_o && beat_ready_i;
  assign issue = full_q[read_buffer_q] && !write_i &&
      (part_q != '0 || occupied_q < OccupiedWidth'(OutDepth));
  assign part_last = (part_q == PartWidth'(Parts - 1));
  assign beat_last = (line_beat_q == last_beat_q[read_buffer_q]);
  assign row_last = (line_row_q == row_mask);
  assign release_buffer = issue && part_last && beat_last && row_last;

  always_comb begin
    first_chunk = int'(line_beat_q) * Chunks + int'(part_q) * ReadChunks;
    read_pos = 3'(first_chunk % Banks);
    read_addr = address_of(read_buffer_q, line_row_q, addr_t'(first_chunk / Banks));
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_read[bank] = issue &&
          (ReadChunks == Banks || (((3'(bank) ^ skew(line_row_q)) - read_pos) < 3'(ReadChunks)));
    end
  end

  // Banks
  word_t [Banks-1:0] bank_rdata;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    ev_ram_1p #(
        .Words(Words),
        .Width(WordWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_write[bank] || bank_read[bank]),
        .we_i   (bank_write[bank]),
        .addr_i (bank_write[bank] ? bank_waddr[bank] : read_addr),
        .wdata_i(bank_wdata[bank]),
        .rdata_o(bank_rdata[bank])
    );
  end

  // Beat of the line being read: row, column and the symbols of a tail beat
  logic [BeatBits-1:0] tail_syms;
  beat_index_t line_index;
  row_beat_t line_beat;

  always_comb begin
    tail_syms = col_count_i[BeatBits-1:0];
    line_index = beat_index_t'(window_q[read_buffer_q] >> BeatBits) | beat_index_t'(line_beat_q);
    line_beat = '0;
    line_beat.row = row_base_i | row_q[read_buffer_q] | slot_row_i[line_row_q];
    line_beat.col = col_t'(line_index) << BeatBits;
    for (int unsigned symbol = 0; symbol < BeatSyms; symbol++) begin
      line_beat.sym_en[symbol] = (line_index != pass_beats - beat_index_t'(1)) ||
          (tail_syms == '0) || (BeatBits'(symbol) < tail_syms);
    end
  end

  // Read data stage: the words come back in skewed bank order and are put in column order
  logic data_valid_q;
  logic data_last_q;
  // The part index is only read where a beat takes several reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PartWidth-1:0] data_part_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] data_row_q;
  logic [2:0] data_pos_q;
  row_beat_t data_beat_q;
  word_t [ReadChunks-1:0] data_words;
  logic [Chunks-1:0][WordWidth-1:0] beat_words;
  row_beat_t out_beat;
  logic out_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_last_q  <= 1'b0;
    end else begin
      data_valid_q <= issue;
      data_last_q  <= issue && part_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      data_part_q <= part_q;
      data_row_q  <= line_row_q;
      data_pos_q  <= read_pos;
      if (part_q == '0) data_beat_q <= line_beat;
    end
  end

  always_comb begin
    for (int unsigned chunk = 0; chunk < ReadChunks; chunk++) begin
      data_words[chunk] = bank_rdata[(data_pos_q+3'(chunk))^skew(data_row_q)];
    end
  end

  if (Parts > 1) begin : g_parts
    word_t [Parts-2:0][ReadChunks-1:0] gather_q;

    always_ff @(posedge clk_i) begin
      if (data_valid_q && !data_last_q) gather_q[data_part_q] <= data_words;
    end

    assign beat_words = {data_words, gather_q};
  end else begin : g_one_part
    assign beat_words = data_words;
  end

  always_comb begin
    out_beat = data_beat_q;
    out_beat.data = beat_words;
  end

  ev_fifo #(
      .Depth (OutDepth),
      .data_t(row_beat_t)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (data_valid_q && data_last_q),
      .in_ready_o (out_ready),
      .in_data_i  (out_beat),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (beat_o)
  );

  // Buffer state
  function automatic buffer_t next_buffer(buffer_t buffer);
    return (CountWidth'(buffer) == blocks_q - CountWidth'(1)) ? '0 : buffer + buffer_t'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
      write_buffer_q <= '0;
      read_buffer_q <= '0;
      reserved_q <= '0;
      line_row_q <= '0;
      line_beat_q <= '0;
      part_q <= '0;
      occupied_q <= '0;
    end else begin
      // With no block reserved the ring is empty, so a pass with another block depth starts
      // both pointers from buffer 0
      if (reserved_q == '0) begin
        write_buffer_q <= '0;
        read_buffer_q  <= '0;
      end
      if (write_i && group_i.block_last) begin
        full_q[write_buffer_q] <= 1'b1;
        write_buffer_q <= next_buffer(write_buffer_q);
      end
      if (issue) begin
        part_q <= part_last ? '0 : part_q + PartWidth'(1);
        if (part_last) begin
          line_beat_q <= beat_last ? '0 : line_beat_q + beat_t'(1);
          if (beat_last) line_row_q <= row_last ? 3'd0 : line_row_q + 3'd1;
        end
      end
      if (release_buffer) begin
        full_q[read_buffer_q] <= 1'b0;
        read_buffer_q <= next_buffer(read_buffer_q);
      end
      reserved_q <= reserved_q + CountWidth'(reserve_i) - CountWidth'(release_buffer);
      occupied_q <= occupied_q + OccupiedWidth'(issue && part_q == '0) - OccupiedWidth'(pop);
    end
  end

  assign credit_o = (reserved_q < blocks_q);
  assign idle_o   = (reserved_q == '0) && (occupied_q == '0);

  if (Words < 2 * Slots * WordRowsMax) begin : g_words_check
    $error("ev_xform_transpose needs room for two of the deepest blocks");
  end
  if (RunBeats < 1 || (RunBeats & (RunBeats - 1)) != 0) begin : g_run_check
    $error("ev_xform_transpose: RunBeats must be a power of two");
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> !full_q[write_buffer_q])
  else $error("ev_xform_transpose: block buffer written while it drains");
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_i |-> credit_o)
  else $error("ev_xform_transpose: more blocks reserved than buffers");
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> reserved_q != '0)
  else $error("ev_xform_transpose: block written without a reservation");
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_buffer |-> reserved_q != '0)
  else $error("ev_xform_transpose: buffer released twice");
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> bank_write == '1)
  else $error("ev_xform_transpose: two slots of an access in one bank");
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid_q && data_last_q |-> out_ready)
  else $error("ev_xform_transpose: beat FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> occupied_q != '0)
  else $error("ev_xform_transpose: beat sent that no read counted");
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_q <= blocks_q)
  else $error("ev_xform_transpose: more blocks reserved than fit at the pass's depth");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ))
  else $error("ev_xform_transpose: beat withdrawn or changed before it was taken");
`endif

endmodule
