// Top two coefficients of the reciprocal mu = floor(X_h / b), which start the Newton steps with
// two correct coefficients instead of one. With D = b_d kappa_d, the leading one is
// lambda = kappa_h / (kappa_(h-d) D), and the next one, at X_(h-d-1), is
// kappa_h / (kappa_(h-d-1) D) (c + b_(d-1) kappa_(d-1) / D), where c is bit 1 of h, d and h - d
// summed. It comes from the x^(h-1) coefficient of mu b = X_h, because the x^(i-1) coefficient of
// X_i / kappa_i is bit 1 of i. Each kappa is the product of two small tables built at
// elaboration, and 1 / D comes from the pipelined inverter. One value is in flight at a time.
//
// When the dividend a has degree d + 1, the quotient q1 X_1 + q0 comes out directly, from the
// x^(d+1) and x^d coefficients of a = q b + r: q1 = A / D and q0 = (c' A + A1 + q1 B1) / D, with
// A = a_(d+1) kappa_(d+1), A1 = a_d kappa_d, B1 = b_(d-1) kappa_(d-1) and c' bit 1 of d and d + 1
// summed.

module ev_kes_lambda #(
    parameter int unsigned Width = 16,
    parameter int unsigned Poly = 32'h1002D,
    parameter int unsigned DegreeWidth = 10
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                   start_i,
    input logic [      Width-1:0] lead_i,
    input logic [      Width-1:0] next_i,
    input logic [      Width-1:0] dividend_lead_i,
    input logic [      Width-1:0] dividend_next_i,
    input logic [DegreeWidth-1:0] degree_i,
    input logic [            3:0] lg_half_i,

    output logic             valid_o,
    output logic [Width-1:0] lambda_o,
    output logic [Width-1:0] second_o,
    output logic [Width-1:0] slope_o,
    output logic [Width-1:0] offset_o
);

  localparam int unsigned LowBits = ev_kes_pkg::KappaLowBits;
  localparam int unsigned HighBits = ev_kes_pkg::KappaHighBits;
  localparam int unsigned IndexWidth = ev_kes_pkg::KappaIndexBits;
  localparam ev_kes_pkg::kappa_part_t KappaLow = ev_kes_pkg::kappa_part(
      Width, Poly, 0, LowBits, 1'b0
  );
  localparam ev_kes_pkg::kappa_part_t KappaHigh = ev_kes_pkg::kappa_part(
      Width, Poly, LowBits, HighBits, 1'b0
  );
  localparam ev_kes_pkg::kappa_part_t InverseLow = ev_kes_pkg::kappa_part(
      Width, Poly, 0, LowBits, 1'b1
  );
  localparam ev_kes_pkg::kappa_part_t InverseHigh = ev_kes_pkg::kappa_part(
      Width, Poly, LowBits, HighBits, 1'b1
  );
  localparam ev_kes_pkg::basis_table_t KappaPower = ev_kes_pkg::basis_inverses(Width, Poly);

  typedef logic [Width-1:0] sym_t;
  typedef logic [IndexWidth-1:0] index_t;

  typedef struct packed {
    sym_t low;
    sym_t high;
  } parts_t;

  function automatic parts_t kappa_of(index_t index);
    return
    '{
        low: sym_t'(KappaLow[index[LowBits-1:0]]),
        high: sym_t'(KappaHigh[index[IndexWidth-1:LowBits]])
    }
    ;
  endfunction

  function automatic parts_t inverse_of(index_t index);
    return
    '{
        low: sym_t'(InverseLow[index[LowBits-1:0]]),
        high: sym_t'(InverseHigh[index[IndexWidth-1:LowBits]])
    }
    ;
  endfunction

  // Indices d, d - 1, d + 1, h - d and h - d - 1
  logic index_valid_q;
  sym_t lead_q;
  sym_t next_q;
  sym_t dividend_lead_q;
  sym_t dividend_next_q;
  index_t degree_q;
  index_t above_q;
  logic above_carry_q;
  index_t below_q;
  index_t rest_q;
  index_t rest_below_q;
  logic [3:0] lg_half_q;
  logic carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) index_valid_q <= 1'b0;
    else index_valid_q <= start_i;
  end

  index_t half;
  index_t rest;
  index_t above;

  assign half  = index_t'(1) << lg_half_i;
  assign rest  = half - index_t'(degree_i);
  assign above = index_t'(degree_i) + index_t'(1);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      lead_q <= lead_i;
      next_q <= next_i;
      dividend_lead_q <= dividend_lead_i;
      dividend_next_q <= dividend_next_i;
      degree_q <= index_t'(degree_i);
      above_q <= above;
      above_carry_q <= degree_i[1] ^ above[1];
      below_q <= index_t'(degree_i) - index_t'(1);
      rest_q <= rest;
      rest_below_q <= rest - index_t'(1);
      lg_half_q <= lg_half_i;
      carry_q <= half[1] ^ degree_i[1] ^ rest[1];
    end
  end

  // Table reads
  logic   read_valid_q;
  sym_t   lead_read_q;
  sym_t   next_read_q;
  sym_t   dividend_lead_read_q;
  sym_t   dividend_next_read_q;
  parts_t kappa_above_q;
  logic   above_carry_read_q;
  parts_t kappa_degree_q;
  parts_t kappa_below_q;
  parts_t inverse_rest_q;
  parts_t inverse_rest_below_q;
  sym_t   kappa_half_q;
  logic   carry_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_valid_q <= 1'b0;
    else read_valid_q <= index_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (index_valid_q) begin
      lead_read_q <= lead_q;
      next_read_q <= next_q;
      dividend_lead_read_q <= dividend_lead_q;
      dividend_next_read_q <= dividend_next_q;
      kappa_above_q <= kappa_of(above_q);
      above_carry_read_q <= above_carry_q;
      kappa_degree_q <= kappa_of(degree_q);
      kappa_below_q <= kappa_of(below_q);
      inverse_rest_q <= inverse_of(rest_q);
      inverse_rest_below_q <= inverse_of(rest_below_q);
      kappa_half_q <= sym_t'(KappaPower[lg_half_q]);
      carry_read_q <= carry_q;
    end
  end

  // Whole kappa values, then D, b_(d-1) kappa_(d-1), kappa_h / kappa_(h-d) and
  // kappa_h / kappa_(h-d-1), one product level per stage
  sym_t [4:0] join_a;
  sym_t [4:0] join_b;
  sym_t [4:0] join_product;
  sym_t [5:0] scale_a;
  sym_t [5:0] scale_b;
  sym_t [5:0] scale_product;
  logic join_valid_q;
  logic scale_valid_q;
  sym_t [4:0] joined_q;
  sym_t dividend_lead_join_q;
  sym_t dividend_next_join_q;
  logic above_carry_join_q;
  sym_t dividend_term_q;
  sym_t dividend_next_term_q;
  logic above_carry_scale_q;
  sym_t lead_join_q;
  sym_t next_join_q;
  sym_t half_join_q;
  sym_t divisor_q;
  sym_t next_term_q;
  sym_t lead_ratio_q;
  sym_t next_ratio_q;

  assign join_a = {
    kappa_above_q.low,
    inverse_rest_below_q.low,
    inverse_rest_q.low,
    kappa_below_q.low,
    kappa_degree_q.low
  };
  assign join_b = {
    kappa_above_q.high,
    inverse_rest_below_q.high,
    inverse_rest_q.high,
    kappa_below_q.high,
    kappa_degree_q.high
  };
  assign scale_a = {
    dividend_next_join_q, dividend_lead_join_q, half_join_q, half_join_q, next_join_q, lead_join_q
  };
  assign scale_b = {joined_q[0], joined_q[4], joined_q[3:0]};

  for (genvar index = 0; index < 5; index++) begin : g_join
    ev_gf_mul #(
        .Width(Width),
        .Poly (Poly)
    ) u_join (
        .a_i(join_a[index]),
        .b_i(join_b[index]),
        .p_o(join_product[index])
    );
  end

  for (genvar index = 0; index < 6; index++) begin : g_scale
    ev_gf_mul #(
        .Width(Width),
        .Poly (Poly)
    ) u_scale (
        .a_i(scale_a[index]),
        .b_i(scale_b[index]),
        .p_o(scale_product[index])
    );
  end

  logic carry_join_q;
  logic carry_scale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_valid_q  <= 1'b0;
      scale_valid_q <= 1'b0;
    end else begin
      join_valid_q  <= read_valid_q;
      scale_valid_q <= join_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      joined_q <= join_product;
      lead_join_q <= lead_read_q;
      next_join_q <= next_read_q;
      half_join_q <= kappa_half_q;
      carry_join_q <= carry_read_q;
      dividend_lead_join_q <= dividend_lead_read_q;
      dividend_next_join_q <= dividend_next_read_q;
      above_carry_join_q <= above_carry_read_q;
    end
    if (join_valid_q) begin
      divisor_q <= scale_product[0];
      next_term_q <= scale_product[1];
      lead_ratio_q <= scale_product[2];
      next_ratio_q <= scale_product[3];
      dividend_term_q <= scale_product[4];
      dividend_next_term_q <= scale_product[5];
      carry_scale_q <= carry_join_q;
      above_carry_scale_q <= above_carry_join_q;
    end
  end

  // 1 / D, then lambda, the ratio b_(d-1) kappa_(d-1) / D and kappa_h / (kappa_(h-d-1) D)
  logic inverse_valid;
  sym_t inverse;
  sym_t [3:0] final_a;
  sym_t [3:0] final_b;
  sym_t [3:0] final_product;
  logic final_valid_q;
  logic sum_valid_q;
  logic product_valid_q;
  logic out_valid_q;
  sym_t slope_q;
  sym_t known_q;
  sym_t cross_q;
  sym_t offset_sum_q;
  sym_t offset_q;
  sym_t cross_product;
  sym_t offset_product;
  sym_t lambda_q;
  sym_t term_q;
  sym_t factor_q;
  sym_t sum_q;
  sym_t factor_sum_q;
  sym_t second_q;

  ev_kes_inv #(
      .Width(Width),
      .Poly (Poly)
  ) u_inv (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (scale_valid_q),
      .value_i  (divisor_q),
      .valid_o  (inverse_valid),
      .inverse_o(inverse)
  );

  assign final_a = {dividend_term_q, next_ratio_q, next_term_q, lead_ratio_q};
  assign final_b = {inverse, inverse, inverse, inverse};

  for (genvar index = 0; index < 4; index++) begin : g_final
    ev_gf_mul #(
        .Width(Width),
        .Poly (Poly)
    ) u_final (
        .a_i(final_a[index]),
        .b_i(final_b[index]),
        .p_o(final_product[index])
    );
  end

  sym_t second_product;

  ev_gf_mul #(
      .Width(Width),
      .Poly (Poly)
  ) u_second (
      .a_i(factor_sum_q),
      .b_i(sum_q),
      .p_o(second_product)
  );

  // q1 B1, then the sum, then the sum over D
  ev_gf_mul #(
      .Width(Width),
      .Poly (Poly)
  ) u_cross (
      .a_i(slope_q),
      .b_i(next_term_q),
      .p_o(cross_product)
  );

  ev_gf_mul #(
      .Width(Width),
      .Poly (Poly)
  ) u_offset (
      .a_i(offset_sum_q),
      .b_i(inverse),
      .p_o(offset_product)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_valid_q   <= 1'b0;
      sum_valid_q     <= 1'b0;
      product_valid_q <= 1'b0;
      out_valid_q     <= 1'b0;
    end else begin
      final_valid_q   <= inverse_valid;
      sum_valid_q     <= final_valid_q;
      product_valid_q <= sum_valid_q;
      out_valid_q     <= product_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inverse_valid) begin
      lambda_q <= final_product[0];
      term_q   <= final_product[1];
      factor_q <= final_product[2];
      slope_q  <= final_product[3];
    end
    if (final_valid_q) begin
      sum_q <= term_q ^ sym_t'(carry_scale_q);
      factor_sum_q <= factor_q;
      cross_q <= cross_product;
      known_q <= (above_carry_scale_q ? dividend_term_q : '0) ^ dividend_next_term_q;
    end
    if (sum_valid_q) begin
      second_q <= second_product;
      offset_sum_q <= cross_q ^ known_q;
    end
    if (product_valid_q) offset_q <= offset_product;
  end

  assign valid_o  = out_valid_q;
  assign lambda_o = lambda_q;
  assign second_o = second_q;
  assign slope_o  = slope_q;
  assign offset_o = offset_q;

  // Assertions
`ifndef SYNTHESIS
  logic in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_flight_q <= 1'b0;
    else if (start_i) in_flight_q <= 1'b1;
    else if (out_valid_q) in_flight_q <= 1'b0;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !in_flight_q)
  else $error("ev_kes_lambda: start while a value is in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i |-> (lead_i != '0 && degree_i != '0 &&
                                32'(degree_i) < (32'd1 << lg_half_i) && lg_half_i <= 4'd8))
  else $error("ev_kes_lambda: zero leading coefficient, degree not in 1 to h - 1, or h above 256");
`endif

endmodule
