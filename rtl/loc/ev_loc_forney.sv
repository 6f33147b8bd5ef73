// Forney factors F_e = Dh_r / (s_r-hat(omega_e + beta*) Lambda_B'(omega_e)) for every row e in
// B. Groups of eight rows whose bitmap byte is empty are skipped, the others are read once from
// the tile of Lambda_B' values and their rows in B enter the pipeline one per cycle: coset term,
// denominator, inverter, and the product with Dh_r, which is written to the Forney table. Before
// that, at the start of LocBuild, every row of the table is set to one, the factor ev_fix applies
// to rows outside B. The walk reads the bitmap byte of the next group a cycle ahead.

module ev_loc_forney #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type acc_t = logic,
    parameter type arr_rsp_t = logic,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned SymWidth = Cfg.sym_width,
    localparam int unsigned Slots = ev_pkg::AccessSlots,
    localparam int unsigned TableWords = (1 << RowWidth) / Slots,
    localparam int unsigned TableAddrWidth = $clog2(TableWords)
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic start_i,
    input logic fill_i,
    input logic [RowWidth-4:0] read_mask_i,  // group bits of the tile row of each group
    input logic [3:0] lg_t_i,
    input logic [3:0] lg_n_i,
    input logic [(1 << RowWidth)-1:0] bad_rows_i,
    // Only the array and the layout of the read tile are used
    /* verilator lint_off UNUSEDSIGNAL */
    input acc_t tile_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [SymWidth-1:0] top_factor_i,  // Dh_r

    output logic [2:0] acc_valid_o,
    output acc_t [2:0] acc_o,
    input arr_rsp_t rsp_i,

    output logic [Slots-1:0] table_en_o,
    output logic [TableAddrWidth-1:0] table_addr_o,
    output logic [Slots-1:0][SymWidth-1:0] table_data_o,
    output logic done_o,
    output logic fill_busy_o
);

  localparam int unsigned SlotCols = Cfg.lanes / 4;
  localparam int unsigned Latency = ev_pkg::SpadReadLatency;
  localparam int unsigned GroupWidth = RowWidth - 3;
  localparam int unsigned Poly = Cfg.field_poly;
  localparam int unsigned CountWidth = RowWidth + 1;

  typedef logic [SymWidth-1:0] sym_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [GroupWidth:0] group_t;
  typedef sym_t [RowWidth-1:0] terms_t;
  typedef terms_t [15:0] term_table_t;
  typedef sym_t [15:0][15:0] image_table_t;

  // s_r-hat(v_t) for every r and row bit t: zero below r, one at r
  function automatic term_table_t term_table();
    term_table_t terms;
    terms = '0;
    for (int unsigned r = 0; r < 16; r++) begin
      for (int unsigned t = 0; t < RowWidth; t++) begin
        if (t == r) terms[r][t] = sym_t'(1);
        else if (t > r) terms[r][t] = sym_t'(ev_loc_pkg::image(r, t, SymWidth));
      end
    end
    return terms;
  endfunction

  function automatic image_table_t image_table();
    image_table_t images;
    for (int unsigned r = 0; r < 16; r++) begin
      for (int unsigned t = 0; t < 16; t++)
      images[r][t] = sym_t'(ev_loc_pkg::image(r, t, SymWidth));
    end
    return images;
  endfunction

  localparam term_table_t Terms = term_table();
  localparam image_table_t Images = image_table();

  terms_t terms;
  sym_t   beta_term;

  assign terms = Terms[lg_t_i];
  assign beta_term = Images[lg_t_i][lg_n_i];

  // Group walk: one group per cycle and a read for each group with a row of B, with the bitmap
  // byte of the next group fetched a cycle ahead. Reads run up to Credits groups ahead of the
  // emitter, and their values wait in a FIFO, so the emitter takes one row of B per cycle.
  localparam int unsigned Credits = 4;
  localparam int unsigned CreditWidth = $clog2(Credits + 1);

  typedef struct packed {
    logic [GroupWidth-1:0] group;
    logic [7:0] mask;
    sym_t [Slots-1:0] values;
  } entry_t;

  logic walking_q;
  group_t group_q;
  group_t fetch_q;
  group_t groups;
  logic [7:0] byte_q;
  logic [7:0] ahead_q;
  logic [CreditWidth-1:0] outstanding_q;
  logic walk_end;
  logic issue;
  logic visit;
  logic pop;

  function automatic logic [7:0] byte_of(logic [GroupWidth-1:0] index);
    return bad_rows_i[{index, 3'b000}+:8];
  endfunction

  assign groups = (lg_n_i > 4'd3) ? group_t'(1) << (lg_n_i - 4'd3) : group_t'(1);
  assign walk_end = (group_q == groups - group_t'(1));
  assign issue = walking_q && byte_q != '0 && outstanding_q != CreditWidth'(Credits);
  assign visit = walking_q && (byte_q == '0 || issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q <= 1'b0;
      group_q <= '0;
      fetch_q <= '0;
      byte_q <= '0;
      ahead_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (start_i) begin
        walking_q <= 1'b1;
        group_q <= '0;
        fetch_q <= group_t'(2);
        byte_q <= byte_of('0);
        ahead_q <= byte_of(GroupWidth'(1));
      end else if (visit) begin
        if (walk_end) begin
          walking_q <= 1'b0;
        end else begin
          group_q <= group_q + group_t'(1);
          fetch_q <= fetch_q + group_t'(1);
          byte_q  <= ahead_q;
          ahead_q <= byte_of(GroupWidth'(fetch_q));
        end
      end
      outstanding_q <= outstanding_q + CreditWidth'(issue) - CreditWidth'(pop);
    end
  end

  // The read tile and its group mask are taken at the start, so the read request leaves
  // registers only. Both hold for the whole step.
  acc_t read_tile_q;
  logic [GroupWidth-1:0] read_mask_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      read_tile_q <= '0;
      read_tile_q.array <= tile_i.array;
      read_tile_q.narrow <= tile_i.narrow;
      read_tile_q.lg_cols <= tile_i.lg_cols;
      read_mask_q <= read_mask_i;
    end
  end

  always_comb begin
    acc_valid_o = {2'b00, issue};
    acc_o = '0;
    acc_o[0] = read_tile_q;
    acc_o[0].group = GroupWidth'(group_q) & read_mask_q;
  end

  // Read tags, and the values of each read into the FIFO
  logic [Latency-1:0] tag_valid_q;
  logic [Latency-1:0][GroupWidth-1:0] tag_group_q;
  logic [Latency-1:0][7:0] tag_mask_q;
  entry_t arrival;
  logic pending_ready;
  logic pending_valid;
  entry_t pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tag_valid_q <= '0;
    else tag_valid_q <= {tag_valid_q[Latency-2:0], issue};
  end

  always_ff @(posedge clk_i) begin
    tag_group_q <= {tag_group_q[Latency-2:0], GroupWidth'(group_q)};
    tag_mask_q  <= {tag_mask_q[Latency-2:0], byte_q};
  end

  always_comb begin
    arrival.group = tag_group_q[Latency-1];
    arrival.mask  = tag_mask_q[Latency-1];
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      arrival.values[slot] = rsp_i.rdata[slot*SlotCols];
    end
  end

  ev_fifo #(
      .Depth (Credits),
      .data_t(entry_t)
  ) u_pending (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(tag_valid_q[Latency-1]),
      .in_ready_o(pending_ready),
      .in_data_i(arrival),
      .out_valid_o(pending_valid),
      .out_ready_i(pop),
      .out_data_o(pending)
  );

  // Emitter: the rows of B of one group, lowest first
  logic cur_valid_q;
  logic [GroupWidth-1:0] cur_group_q;
  logic [7:0] mask_q;
  sym_t [Slots-1:0] values_q;
  logic [7:0] mask_rest;
  logic [2:0] low_bit;
  logic emit;

  assign emit = cur_valid_q;
  assign mask_rest = mask_q & (mask_q - 8'd1);
  assign pop = pending_valid && (!cur_valid_q || mask_rest == '0);

  always_comb begin
    low_bit = '0;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      if (mask_q[bit_index]) low_bit = 3'(bit_index);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      mask_q <= '0;
    end else if (pop) begin
      cur_valid_q <= 1'b1;
      mask_q <= pending.mask;
    end else if (emit) begin
      mask_q <= mask_rest;
      if (mask_rest == '0) cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      cur_group_q <= pending.group;
      values_q <= pending.values;
    end
  end

  // Coset term and denominator
  row_t emit_row;
  sym_t coset_term;

  assign emit_row = row_t'({cur_group_q, low_bit});

  always_comb begin
    coset_term = beta_term;
    for (int unsigned t = 0; t < RowWidth; t++) begin
      if (emit_row[t]) coset_term ^= terms[t];
    end
  end

  logic term_valid_q;
  row_t term_row_q;
  sym_t term_q;
  sym_t deriv_q;
  sym_t denominator;
  logic den_valid_q;
  row_t den_row_q;
  sym_t den_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
      den_valid_q  <= 1'b0;
    end else begin
      term_valid_q <= emit;
      den_valid_q  <= term_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      term_row_q <= emit_row;
      term_q <= coset_term;
      deriv_q <= values_q[low_bit];
    end
    if (term_valid_q) begin
      den_row_q <= term_row_q;
      den_q <= denominator;
    end
  end

  ev_gf_mul #(
      .Width(SymWidth),
      .Poly (Poly)
  ) u_den_mul (
      .a_i(term_q),
      .b_i(deriv_q),
      .p_o(denominator)
  );

  // Inverse, then the product with Dh_r
  logic inv_valid;
  sym_t inverse;
  row_t inv_row;
  sym_t factor;

  ev_loc_inv #(
      .Width(SymWidth),
      .Poly(Poly),
      .TagWidth(RowWidth)
  ) u_inv (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(den_valid_q),
      .value_i(den_q),
      .tag_i(den_row_q),
      .valid_o(inv_valid),
      .inverse_o(inverse),
      .tag_o(inv_row)
  );

  ev_gf_mul #(
      .Width(SymWidth),
      .Poly (Poly)
  ) u_factor_mul (
      .a_i(inverse),
      .b_i(top_factor_i),
      .p_o(factor)
  );

  logic out_valid_q;
  row_t out_row_q;
  sym_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_valid_q <= 1'b0;
    else out_valid_q <= inv_valid;
  end

  always_ff @(posedge clk_i) begin
    if (inv_valid) begin
      out_row_q <= inv_row;
      out_q <= factor;
    end
  end

  // Table fill with ones, one word of eight rows per cycle
  logic   filling_q;
  group_t fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_q <= 1'b0;
      fill_q <= '0;
    end else if (fill_i) begin
      filling_q <= 1'b1;
      fill_q <= '0;
    end else if (filling_q) begin
      fill_q <= fill_q + group_t'(1);
      if (fill_q == groups - group_t'(1)) filling_q <= 1'b0;
    end
  end

  assign fill_busy_o = filling_q;

  always_comb begin
    table_en_o   = '0;
    table_addr_o = TableAddrWidth'(out_row_q >> 3);
    table_data_o = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      table_data_o[slot] = out_q;
      if (out_valid_q && out_row_q[2:0] == 3'(slot)) table_en_o[slot] = 1'b1;
    end
    if (filling_q) begin
      table_en_o   = '1;
      table_addr_o = TableAddrWidth'(fill_q);
      table_data_o = {Slots{sym_t'(1)}};
    end
  end

  // Done once the walk has ended and the pipeline is empty
  logic [CountWidth-1:0] pending_q;
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      active_q  <= 1'b0;
    end else begin
      pending_q <= pending_q + CountWidth'(emit) - CountWidth'(out_valid_q);
      if (start_i) active_q <= 1'b1;
      if (done_o) active_q <= 1'b0;
    end
  end

  assign done_o = active_q && !walking_q && outstanding_q == '0 && pending_q == '0 && !emit;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !walking_q && !active_q)
  else $error("ev_loc_forney: start while active");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active_q |-> tile_i.array == read_tile_q.array && read_mask_i == read_mask_q)
  else $error("ev_loc_forney: read tile or group mask changed during the walk");
  assert property (@(posedge clk_i) disable iff (!rst_ni) den_valid_q |-> den_q != '0)
  else $error("ev_loc_forney: zero denominator for a row in B");
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_valid_q[Latency-1] |-> pending_ready)
  else $error("ev_loc_forney: read values with no room in the FIFO");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (start_i || fill_i) |-> !filling_q)
  else $error("ev_loc_forney: walk or fill started while the table is filled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) filling_q |-> !out_valid_q)
  else $error("ev_loc_forney: factor written while the table is filled");
`endif

endmodule
