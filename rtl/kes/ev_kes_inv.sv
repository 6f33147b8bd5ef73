// Pipelined field inverter: x^(2^m - 2) as the product of x^(2^j) for j = 1 to m - 1. Each
// stage multiplies the running product by the current power and squares the power beside it,
// so a stage holds one multiplier and the squaring does not add to its depth. The inverse of
// zero comes out as zero.

module ev_kes_inv #(
    parameter int unsigned Width = 16,
    parameter int unsigned Poly = 32'h1002D,
    localparam int unsigned Latency = Width - 1
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic             valid_i,
    input logic [Width-1:0] value_i,

    output logic             valid_o,
    output logic [Width-1:0] inverse_o
);

  typedef logic [Width-1:0] sym_t;

  function automatic sym_t square(sym_t value);
    return sym_t'(ev_kes_pkg::gf_mul(ev_kes_pkg::const_sym_t'(value),
                                     ev_kes_pkg::const_sym_t'(value), Width, Poly));
  endfunction

  // Stage inputs: x^2 and a product of one into the first stage
  sym_t [Latency-1:0] power_in;
  sym_t [Latency-1:0] product_in;
  logic [Latency-1:0] valid_in;
  sym_t [Latency-1:0] product_next;
  // The power after the last stage is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  sym_t [Latency-1:0] power_q;
  /* verilator lint_on UNUSEDSIGNAL */
  sym_t [Latency-1:0] product_q;
  logic [Latency-1:0] valid_q;

  for (genvar stage = 0; stage < Latency; stage++) begin : g_stage
    if (stage == 0) begin : g_first
      assign power_in[stage]   = square(value_i);
      assign product_in[stage] = sym_t'(1);
      assign valid_in[stage]   = valid_i;
    end else begin : g_next
      assign power_in[stage]   = power_q[stage-1];
      assign product_in[stage] = product_q[stage-1];
      assign valid_in[stage]   = valid_q[stage-1];
    end

    ev_gf_mul #(
        .Width(Width),
        .Poly (Poly)
    ) u_mul (
        .a_i(product_in[stage]),
        .b_i(power_in[stage]),
        .p_o(product_next[stage])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) valid_q[stage] <= 1'b0;
      else valid_q[stage] <= valid_in[stage];
    end

    always_ff @(posedge clk_i) begin
      if (valid_in[stage]) begin
        product_q[stage] <= product_next[stage];
        power_q[stage]   <= square(power_in[stage]);
      end
    end
  end

  assign valid_o   = valid_q[Latency-1];
  assign inverse_o = product_q[Latency-1];

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(value_i))
  else $error("ev_kes_inv: unknown operand");
`endif

endmodule
