// Leading term of the Newton reciprocal: lambda = kappa_h / (b_d kappa_d kappa_(h-d)), with the
// kappa values from a table built at elaboration and the inverse from the pipelined inverter.
// One value is in flight at a time, and the controller waits for valid_o.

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
    input logic [DegreeWidth-1:0] degree_i,
    input logic [            3:0] lg_half_i,

    output logic             valid_o,
    output logic [Width-1:0] lambda_o
);

  localparam int unsigned IndexWidth = $clog2(ev_kes_pkg::KappaEntries);
  localparam ev_kes_pkg::kappa_table_t Kappa = ev_kes_pkg::kappa_table(Width, Poly);

  typedef logic [Width-1:0] sym_t;
  typedef logic [IndexWidth-1:0] index_t;

  function automatic sym_t kappa_of(index_t index);
    return sym_t'(Kappa[index]);
  endfunction

  // Table reads
  index_t half_index;
  index_t low_index;
  index_t high_index;

  assign half_index = index_t'(1) << lg_half_i;
  assign low_index  = index_t'(degree_i);
  assign high_index = half_index - index_t'(degree_i);

  logic read_valid_q;
  sym_t lead_q;
  sym_t kappa_low_q;
  sym_t kappa_high_q;
  sym_t kappa_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_valid_q <= 1'b0;
    else read_valid_q <= start_i;
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      lead_q       <= lead_i;
      kappa_low_q  <= kappa_of(low_index);
      kappa_high_q <= kappa_of(high_index);
      kappa_half_q <= kappa_of(half_index);
    end
  end

  // Denominator b_d kappa_d kappa_(h-d), one product per stage
  sym_t first_product;
  sym_t second_product;
  logic first_valid_q;
  logic second_valid_q;
  sym_t first_q;
  sym_t second_q;

  ev_gf_mul #(
      .Width(Width),
      .Poly (Poly)
  ) u_first (
      .a_i(lead_q),
      .b_i(kappa_low_q),
      .p_o(first_product)
  );

  ev_gf_mul #(
      .Width(Width),
      .Poly (Poly)
  ) u_second (
      .a_i(first_q),
      .b_i(kappa_high_q),
      .p_o(second_product)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      first_valid_q  <= read_valid_q;
      second_valid_q <= first_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) first_q <= first_product;
    if (first_valid_q) second_q <= second_product;
  end

  // Inverse, then the numerator
  logic inverse_valid;
  sym_t inverse;
  sym_t lambda_next;
  logic lambda_valid_q;
  sym_t lambda_q;

  ev_kes_inv #(
      .Width(Width),
      .Poly (Poly)
  ) u_inv (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (second_valid_q),
      .value_i  (second_q),
      .valid_o  (inverse_valid),
      .inverse_o(inverse)
  );

  ev_gf_mul #(
      .Width(Width),
      .Poly (Poly)
  ) u_numerator (
      .a_i(inverse),
      .b_i(kappa_half_q),
      .p_o(lambda_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lambda_valid_q <= 1'b0;
    else lambda_valid_q <= inverse_valid;
  end

  always_ff @(posedge clk_i) begin
    if (inverse_valid) lambda_q <= lambda_next;
  end

  assign valid_o  = lambda_valid_q;
  assign lambda_o = lambda_q;

  // Assertions
`ifndef SYNTHESIS
  logic in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_flight_q <= 1'b0;
    else if (start_i) in_flight_q <= 1'b1;
    else if (lambda_valid_q) in_flight_q <= 1'b0;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !in_flight_q)
  else $error("ev_kes_lambda: start while a value is in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i |-> (lead_i != '0 && 32'(degree_i) < (32'd1 << lg_half_i)))
  else $error("ev_kes_lambda: zero leading coefficient or degree not below h");
`endif

endmodule
