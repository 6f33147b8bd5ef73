// One level of the product tree. The children of level q hold their values on V_(q+1) in the
// saved tile and on v_(q+1) + V_(q+1) in the work tile (after its two transforms). Parent j
// takes children 2j and 2j + 1, which sit side by side in one column block, so each read of
// eight rows and one block gives the products for half a block of parents. Rows below h come
// from the saved tile and rows from h up from the work tile. Every output access is written to
// the next level's work tile and saved copy in the same cycle. The top level, whose parent is
// the root, only needs the rows below h: the rows from h up get the root's coefficient at h
// (lead) and zeros instead, since the root IFFT then runs on h points.

module ev_loc_prod #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type acc_t = logic,
    parameter type arr_rsp_t = logic,
    localparam int unsigned RowWidth = Cfg.lg_n_max
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                     start_i,
    input logic [              3:0] lg_rows_i,         // lg h, rows per child in each input tile
    input logic [              3:0] lg_children_i,     // lg K
    input acc_t                     work_i,            // input work tile (extension values)
    input logic [              1:0] saved_array_i,     // input saved tile, same layout
    input acc_t                     out_i,             // output work tile
    input logic [              1:0] out_copy_array_i,
    input logic                     out_copy_i,
    input logic                     top_i,
    input logic [Cfg.sym_width-1:0] lead_i,

    output logic [2:0] acc_valid_o,
    output acc_t [2:0] acc_o,
    input arr_rsp_t rsp_i,
    output logic done_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned SlotCols = Lanes / 4;
  localparam int unsigned ColBits = $clog2(SlotCols);
  localparam int unsigned Banks = 2 * Lanes;
  localparam int unsigned Slots = ev_pkg::AccessSlots;
  localparam int unsigned SymWidth = Cfg.sym_width;
  localparam int unsigned Latency = ev_pkg::SpadReadLatency;
  localparam int unsigned GroupWidth = RowWidth - 3;
  localparam int unsigned Products = (SlotCols == 1) ? Slots : Banks / 2;

  typedef logic [SymWidth-1:0] sym_t;
  // One bit more than a tile's group index, for the loop bound
  typedef logic [GroupWidth:0] group_t;
  typedef logic [RowWidth-1:0] block_t;

  typedef struct packed {
    group_t group;
    block_t block;
    logic   second;
    logic   last;
    logic   final_read;
  } tag_t;

  // Loop bounds
  logic   two_reads;
  group_t out_groups;
  group_t saved_groups;
  block_t out_blocks;

  assign two_reads = 32'(lg_children_i) > ColBits;
  assign saved_groups = group_t'(1) << (lg_rows_i - 4'd3);
  assign out_groups = group_t'(1) << (lg_rows_i - 4'd2);
  assign out_blocks = (32'(lg_children_i) > ColBits + 1) ?
      block_t'(1) << (32'(lg_children_i) - ColBits - 1) : block_t'(1);

  // Read issue: output groups outermost, then output blocks, then the two input blocks
  logic   active_q;
  logic   issuing_q;
  group_t group_q;
  block_t block_q;
  logic   second_q;
  logic   last_read;
  logic   final_read;

  assign last_read = !two_reads || second_q;
  assign final_read = last_read && (block_q == out_blocks - block_t'(1)) &&
      (group_q == out_groups - group_t'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      issuing_q <= 1'b0;
      group_q   <= '0;
      block_q   <= '0;
      second_q  <= 1'b0;
    end else begin
      if (start_i) begin
        active_q  <= 1'b1;
        issuing_q <= 1'b1;
        group_q   <= '0;
        block_q   <= '0;
        second_q  <= 1'b0;
      end else if (issuing_q) begin
        second_q <= two_reads && !second_q;
        if (last_read) begin
          if (block_q == out_blocks - block_t'(1)) begin
            block_q <= '0;
            group_q <= group_q + group_t'(1);
            if (final_read) issuing_q <= 1'b0;
          end else begin
            block_q <= block_q + block_t'(1);
          end
        end
      end
      if (done_o) active_q <= 1'b0;
    end
  end

  acc_t read;

  always_comb begin
    read = work_i;
    read.write = 1'b0;
    read.sym_en = '0;
    read.wdata = '0;
    if (group_q < saved_groups) begin
      read.array = saved_array_i;
      read.group = GroupWidth'(group_q);
    end else begin
      read.group = GroupWidth'(group_q - saved_groups);
    end
    read.block = work_i.narrow ? '0 : (block_q << 1) | block_t'(second_q);
  end

  // Read tags, aligned with the read data
  logic [Latency-1:0] tag_valid_q;
  tag_t [Latency-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[Latency-2:0], issuing_q};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= '{
        group: group_q,
        block: block_q,
        second: second_q,
        last: last_read,
        final_read: final_read
    };
    for (int unsigned stage = 1; stage < Latency; stage++) tag_q[stage] <= tag_q[stage-1];
  end

  // Products: neighbouring columns within a slot, or for one column per slot the same slot
  // of the two reads
  sym_t [Products-1:0] mul_a;
  sym_t [Products-1:0] mul_b;
  sym_t [Products-1:0] product;
  sym_t [Banks-1:0] first_q;

  always_comb begin
    for (int unsigned index = 0; index < Products; index++) begin
      if (SlotCols == 1) begin
        mul_a[index] = first_q[index];
        mul_b[index] = rsp_i.rdata[index];
      end else begin
        mul_a[index] = rsp_i.rdata[2*index];
        mul_b[index] = rsp_i.rdata[2*index+1];
      end
    end
  end

  for (genvar index = 0; index < Products; index++) begin : g_mul
    ev_gf_mul #(
        .Width(SymWidth),
        .Poly (Cfg.field_poly)
    ) u_mul (
        .a_i(mul_a[index]),
        .b_i(mul_b[index]),
        .p_o(product[index])
    );
  end

  logic arrive;
  tag_t arrive_tag;

  assign arrive = tag_valid_q[Latency-1];
  assign arrive_tag = tag_q[Latency-1];

  logic prod_valid_q;
  // The product stage no longer needs to know which read it came from
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t prod_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  sym_t [Products-1:0] prod_q;
  // With one column per slot the two reads meet in the multipliers, and prev_q stays unused
  /* verilator lint_off UNUSEDSIGNAL */
  sym_t [Products-1:0] prev_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) prod_valid_q <= 1'b0;
    else prod_valid_q <= arrive;
  end

  always_ff @(posedge clk_i) begin
    if (arrive && !arrive_tag.second) first_q <= rsp_i.rdata;
    if (arrive) begin
      prod_q <= product;
      prod_tag_q <= arrive_tag;
    end
    if (prod_valid_q) prev_q <= prod_q;
  end

  // Output access: the first read fills the low half of each slot, the second the high half
  sym_t [Banks-1:0] out_data;

  if (SlotCols == 1) begin : g_single
    assign out_data = prod_q;
  end else begin : g_pairs
    always_comb begin
      out_data = '0;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        for (int unsigned column = 0; column < SlotCols / 2; column++) begin
          if (two_reads) begin
            out_data[slot*SlotCols+column] = prev_q[slot*SlotCols/2+column];
            out_data[slot*SlotCols+SlotCols/2+column] = prod_q[slot*SlotCols/2+column];
          end else begin
            out_data[slot*SlotCols+column] = prod_q[slot*SlotCols/2+column];
          end
        end
      end
    end
  end

  logic write_valid_q;
  logic done_q;
  acc_t write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      write_valid_q <= prod_valid_q && prod_tag_q.last;
      done_q <= prod_valid_q && prod_tag_q.last && prod_tag_q.final_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_valid_q && prod_tag_q.last) begin
      write_q <= out_i;
      write_q.write <= 1'b1;
      write_q.group <= GroupWidth'(prod_tag_q.group);
      write_q.block <= out_i.narrow ? '0 : prod_tag_q.block;
      write_q.sym_en <= '1;
      write_q.wdata <= out_data;
      if (top_i && prod_tag_q.group >= saved_groups) begin
        write_q.wdata <= '0;
        if (prod_tag_q.group == saved_groups) write_q.wdata[0] <= lead_i;
      end
    end
  end

  always_comb begin
    acc_valid_o = {out_copy_i && write_valid_q, write_valid_q, issuing_q};
    acc_o = '0;
    acc_o[0] = read;
    acc_o[1] = write_q;
    acc_o[2] = write_q;
    acc_o[2].array = out_copy_array_i;
  end

  assign done_o = done_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q)
  else $error("ev_loc_prod: start while active");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> lg_rows_i >= 4'd3)
  else $error("ev_loc_prod: children of fewer than eight rows");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrive && arrive_tag.second |-> tag_q[Latency-1].second && two_reads)
  else $error("ev_loc_prod: second read without a first");
`endif

endmodule
