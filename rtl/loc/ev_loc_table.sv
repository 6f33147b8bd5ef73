// Factor table of eight one-port RAMs, banked by row bits 2:0, so that the eight rows of one
// access are answered in one cycle. A read presented in cycle t addresses the RAMs in t, and the
// factors leave a register in t + 2. Rows of one read that share a bank must be the same row.
// Writes come from ev_loc between passes, reads only during passes.

module ev_loc_table #(
    parameter int unsigned Rows = 2048,
    parameter int unsigned SymWidth = 16,
    parameter int unsigned RowWidth = 12,
    localparam int unsigned Banks = ev_pkg::AccessSlots,
    localparam int unsigned Words = Rows / Banks,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                           rd_valid_i,
    input  logic [Banks-1:0][RowWidth-1:0] rd_row_i,
    output logic [Banks-1:0][SymWidth-1:0] rd_data_o,

    input logic [    Banks-1:0]               wr_en_i,
    input logic [AddrWidth-1:0]               wr_addr_i,
    input logic [    Banks-1:0][SymWidth-1:0] wr_data_i
);

  typedef logic [SymWidth-1:0] sym_t;
  typedef logic [AddrWidth-1:0] addr_t;

  function automatic addr_t addr_of(logic [RowWidth-1:0] row);
    return addr_t'(row >> 3);
  endfunction

  // Bank requests. The rows that share a bank are one row, so the address is an OR over the
  // matching slots rather than a priority chain, which keeps the path from the requester short.
  logic  [Banks-1:0][Banks-1:0] match;
  logic  [Banks-1:0]            bank_read;
  addr_t [Banks-1:0]            read_addr;
  addr_t [Banks-1:0]            bank_addr;
  sym_t  [Banks-1:0]            bank_rdata;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      read_addr[bank] = '0;
      for (int unsigned slot = 0; slot < Banks; slot++) begin
        match[bank][slot] = rd_row_i[slot][2:0] == 3'(bank);
        if (match[bank][slot]) read_addr[bank] |= addr_of(rd_row_i[slot]);
      end
      bank_read[bank] = rd_valid_i && !wr_en_i[bank] && (match[bank] != '0);
      bank_addr[bank] = wr_en_i[bank] ? wr_addr_i : read_addr[bank];
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    ev_ram_1p #(
        .Words(Words),
        .Width(SymWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_read[bank] || wr_en_i[bank]),
        .we_i   (wr_en_i[bank]),
        .addr_i (bank_addr[bank]),
        .wdata_i(wr_data_i[bank]),
        .rdata_o(bank_rdata[bank])
    );
  end

  // Each slot takes the bank of its row
  logic [Banks-1:0][2:0] slot_bank_q;
  logic read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_q <= 1'b0;
    else read_q <= rd_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      for (int unsigned slot = 0; slot < Banks; slot++) slot_bank_q[slot] <= rd_row_i[slot][2:0];
    end
    if (read_q) begin
      for (int unsigned slot = 0; slot < Banks; slot++) begin
        rd_data_o[slot] <= bank_rdata[slot_bank_q[slot]];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic rows_agree;

  always_comb begin
    rows_agree = 1'b1;
    for (int unsigned slot = 0; slot < Banks; slot++) begin
      for (int unsigned other = slot + 1; other < Banks; other++) begin
        if (rd_row_i[slot][2:0] == rd_row_i[other][2:0] && addr_of(
                rd_row_i[slot]
            ) != addr_of(
                rd_row_i[other]
            ))
          rows_agree = 1'b0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> rows_agree)
  else $error("ev_loc_table: two rows of one read in one bank");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_valid_i && |wr_en_i))
  else $error("ev_loc_table: read and write in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> !$isunknown(rd_row_i))
  else $error("ev_loc_table: read of an unknown row");
`endif

endmodule
