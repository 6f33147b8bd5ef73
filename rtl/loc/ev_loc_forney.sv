// Forney factors F_e = Dh_r / (s_r-hat(omega_e + beta*) Lambda_B'(omega_e)) for every row e in
// B. Groups of eight rows whose bitmap byte is empty are skipped, the others are read once from
// the tile of Lambda_B' values and their rows in B enter the pipeline one per cycle: coset term,
// denominator, inverter, and the product with Dh_r, which is written to the Forney table.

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
    input logic [3:0] lg_t_i,
    input logic [3:0] lg_n_i,
    input logic [(1 << RowWidth)-1:0] bad_rows_i,
    input acc_t tile_i,
    input logic [SymWidth-1:0] top_factor_i,  // Dh_r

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

  // Group walk
  typedef enum logic [1:0] {
    Idle,
    Scan,
    Wait,
    Serial
  } state_e;

  state_e state_q;
  group_t group_q;
  group_t groups;
  logic [7:0] mask_q;
  logic [2:0] wait_q;
  sym_t [Slots-1:0] values_q;
  logic [7:0] byte_mask;
  logic [2:0] low_bit;
  logic emit;
  logic walk_end;

  assign groups = (lg_n_i > 4'd3) ? group_t'(1) << (lg_n_i - 4'd3) : group_t'(1);
  assign byte_mask = bad_rows_i[{GroupWidth'(group_q), 3'b000}+:8];
  assign emit = (state_q == Serial);
  assign walk_end = (group_q == groups - group_t'(1));

  always_comb begin
    low_bit = '0;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      if (mask_q[bit_index]) low_bit = 3'(bit_index);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Idle;
      group_q <= '0;
      mask_q  <= '0;
      wait_q  <= '0;
    end else begin
      case (state_q)
        Idle: begin
          if (start_i) begin
            group_q <= '0;
            state_q <= Scan;
          end
        end
        Scan: begin
          if (byte_mask != '0) begin
            mask_q  <= byte_mask;
            wait_q  <= '0;
            state_q <= Wait;
          end else if (walk_end) begin
            state_q <= Idle;
          end else begin
            group_q <= group_q + group_t'(1);
          end
        end
        Wait: begin
          wait_q <= wait_q + 3'd1;
          if (wait_q == 3'(Latency - 1)) state_q <= Serial;
        end
        Serial: begin
          mask_q <= mask_q & (mask_q - 8'd1);
          if ((mask_q & (mask_q - 8'd1)) == '0) begin
            group_q <= group_q + group_t'(1);
            state_q <= walk_end ? Idle : Scan;
          end
        end
        default: state_q <= Idle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == Wait && wait_q == 3'(Latency - 1)) begin
      for (int unsigned slot = 0; slot < Slots; slot++)
      values_q[slot] <= rsp_i.rdata[slot*SlotCols];
    end
  end

  always_comb begin
    acc_valid_o = {2'b00, state_q == Scan && byte_mask != '0};
    acc_o = '0;
    acc_o[0] = tile_i;
    acc_o[0].write = 1'b0;
    acc_o[0].block = '0;
    acc_o[0].group = GroupWidth'(group_q);
    acc_o[0].sym_en = '0;
  end

  // Coset term and denominator
  row_t emit_row;
  sym_t coset_term;

  assign emit_row = row_t'({GroupWidth'(group_q), low_bit});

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

  always_comb begin
    table_en_o   = '0;
    table_addr_o = TableAddrWidth'(out_row_q >> 3);
    table_data_o = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      table_data_o[slot] = out_q;
      if (out_valid_q && out_row_q[2:0] == 3'(slot)) table_en_o[slot] = 1'b1;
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

  assign done_o = active_q && state_q == Idle && !start_i && pending_q == '0 && !emit;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == Idle && !active_q)
  else $error("ev_loc_forney: start while active");
  assert property (@(posedge clk_i) disable iff (!rst_ni) den_valid_q |-> den_q != '0)
  else $error("ev_loc_forney: zero denominator for a row in B");
`endif

endmodule
