// One butterfly lane. Stage one registers a, the b-side base (a + b, b or zero), the
// multiplier operand and the factor; stage two multiplies and adds the product to either
// side. Precomputing a + b leaves one multiply and one XOR in stage two for every step. The
// accumulating scale steps multiply the side input d instead of a symbol of the pair.

module ev_xform_lane #(
    parameter int unsigned Width = 16,
    parameter int unsigned Poly  = 32'h1002D
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                               issue_i,
    input ev_xform_pkg::lane_op_e             op_i,
    input logic                   [Width-1:0] a_i,
    input logic                   [Width-1:0] b_i,
    input logic                   [Width-1:0] d_i,
    input logic                   [Width-1:0] factor_i,

    output logic [Width-1:0] a_o,
    output logic [Width-1:0] b_o
);

  import ev_xform_pkg::*;

  typedef logic [Width-1:0] sym_t;

  // Step decode
  sym_t sum;
  sym_t base;
  sym_t operand;
  logic multiplies;
  logic keep_a;
  logic product_to_a;
  logic product_to_b;

  assign sum = a_i ^ b_i;

  always_comb begin
    base = sum;
    operand = b_i;
    multiplies = 1'b1;
    keep_a = 1'b1;
    product_to_a = 1'b1;
    product_to_b = 1'b0;
    case (op_i)
      LaneForward: product_to_b = 1'b1;
      LaneInverse: operand = sum;
      LaneScaleA: begin
        base = b_i;
        operand = a_i;
        keep_a = 1'b0;
      end
      LaneScaleB: begin
        base = '0;
        product_to_a = 1'b0;
        product_to_b = 1'b1;
      end
      LaneAccumA: begin
        base = b_i;
        operand = d_i;
      end
      LaneAccumB: begin
        base = b_i;
        operand = d_i;
        product_to_a = 1'b0;
        product_to_b = 1'b1;
      end
      default: begin
        multiplies   = 1'b0;
        product_to_a = 1'b0;
      end
    endcase
  end

  // Stage one
  logic stage1_valid_q;
  sym_t a_q;
  sym_t base_q;
  sym_t operand_q;
  sym_t factor_q;
  logic keep_a_q;
  logic product_to_a_q;
  logic product_to_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage1_valid_q <= 1'b0;
    else stage1_valid_q <= issue_i;
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      a_q <= a_i;
      base_q <= base;
      keep_a_q <= keep_a;
      product_to_a_q <= product_to_a;
      product_to_b_q <= product_to_b;
    end
    if (issue_i && multiplies) begin
      operand_q <= operand;
      factor_q  <= factor_i;
    end
  end

  // Stage two
  sym_t product;

  ev_gf_mul #(
      .Width(Width),
      .Poly (Poly)
  ) u_mul (
      .a_i(factor_q),
      .b_i(operand_q),
      .p_o(product)
  );

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      a_o <= (keep_a_q ? a_q : '0) ^ (product_to_a_q ? product : '0);
      b_o <= base_q ^ (product_to_b_q ? product : '0);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue_i && multiplies) |=> $stable(
      operand_q
  ) && $stable(
      factor_q
  ))
  else $error("ev_xform_lane: multiplier operands changed without a multiply");
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> !$isunknown(op_i))
  else $error("ev_xform_lane: step without an operation");
`endif

endmodule
