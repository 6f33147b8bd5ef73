// Scale table fill: column 0 of a narrow tile, eight rows per read, into the eight banks of the
// table, or the constant 1 for an empty bad set

module ev_loc_copy #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type acc_t = logic,
    parameter type arr_rsp_t = logic,
    parameter int unsigned TableRows = 2048,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned SymWidth = Cfg.sym_width,
    localparam int unsigned Slots = ev_pkg::AccessSlots,
    localparam int unsigned TableWords = TableRows / Slots,
    localparam int unsigned TableAddrWidth = (TableWords > 1) ? $clog2(TableWords) : 1
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic start_i,
    input logic ones_i,
    input logic [3:0] lg_rows_i,
    input acc_t tile_i,

    output logic [2:0] acc_valid_o,
    output acc_t [2:0] acc_o,
    input arr_rsp_t rsp_i,

    output logic [Slots-1:0] table_en_o,
    output logic [TableAddrWidth-1:0] table_addr_o,
    output logic [Slots-1:0][SymWidth-1:0] table_data_o,
    output logic done_o
);

  localparam int unsigned SlotCols = Cfg.lanes / 4;
  localparam int unsigned Latency = ev_pkg::SpadReadLatency;
  localparam int unsigned GroupWidth = RowWidth - 3;

  typedef logic [SymWidth-1:0] sym_t;
  typedef logic [GroupWidth:0] group_t;

  group_t groups;
  logic [Slots-1:0] bank_mask;

  assign groups = (lg_rows_i > 4'd3) ? group_t'(1) << (lg_rows_i - 4'd3) : group_t'(1);
  assign bank_mask = (lg_rows_i > 4'd3) ? '1 : Slots'((1 << (1 << lg_rows_i)) - 1);

  logic   active_q;
  logic   ones_q;
  group_t group_q;
  logic   issue;
  logic   last;

  assign issue = active_q && group_q < groups;
  assign last  = issue && (group_q == groups - group_t'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      ones_q   <= 1'b0;
      group_q  <= '0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        ones_q   <= ones_i;
        group_q  <= '0;
      end else if (issue) begin
        group_q <= group_q + group_t'(1);
      end
      if (done_o) active_q <= 1'b0;
    end
  end

  // Reads and their return
  logic   [Latency-1:0] tag_valid_q;
  logic   [Latency-1:0] tag_last_q;
  group_t [Latency-1:0] tag_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
      tag_last_q  <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[Latency-2:0], issue && !ones_q};
      tag_last_q  <= {tag_last_q[Latency-2:0], last};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_group_q <= {tag_group_q[Latency-2:0], group_q};
  end

  always_comb begin
    acc_valid_o = {2'b00, issue && !ones_q};
    acc_o = '0;
    acc_o[0] = tile_i;
    acc_o[0].write = 1'b0;
    acc_o[0].block = '0;
    acc_o[0].group = GroupWidth'(group_q);
    acc_o[0].sym_en = '0;
  end

  // Table writes: straight from the counter for ones, else with the read data
  always_comb begin
    table_en_o   = '0;
    table_addr_o = '0;
    table_data_o = '0;
    if (ones_q) begin
      table_en_o   = issue ? bank_mask : '0;
      table_addr_o = TableAddrWidth'(group_q);
      for (int unsigned slot = 0; slot < Slots; slot++) table_data_o[slot] = sym_t'(1);
    end else begin
      table_en_o   = tag_valid_q[Latency-1] ? bank_mask : '0;
      table_addr_o = TableAddrWidth'(tag_group_q[Latency-1]);
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        table_data_o[slot] = rsp_i.rdata[slot*SlotCols];
      end
    end
  end

  assign done_o = ones_q ? last : tag_valid_q[Latency-1] && tag_last_q[Latency-1];

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q)
  else $error("ev_loc_copy: start while active");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> lg_rows_i < 4'(RowWidth))
  else $error("ev_loc_copy: more rows than the table holds");
`endif

endmodule
