// Pipelined GF(2^m) inverter: x^(2^m - 2) = (x^(2^(m-1) - 1))^2, with x^(2^k - 1) built by the
// Itoh-Tsujii chain on the bits of m - 1. Each stage raises to a power of two (a fixed XOR map)
// and multiplies once, so m = 16 takes six stages and m = 8 four. Zero maps to zero. A tag
// travels with each value.

module ev_loc_inv #(
    parameter int unsigned Width = 16,
    parameter int unsigned Poly = 32'h1002D,
    parameter int unsigned TagWidth = 16,
    localparam int unsigned Exponent = Width - 1,
    localparam int unsigned Stages = ev_loc_pkg::chain_stages(Width - 1)
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                valid_i,
    input logic [   Width-1:0] value_i,
    input logic [TagWidth-1:0] tag_i,

    output logic                valid_o,
    output logic [   Width-1:0] inverse_o,
    output logic [TagWidth-1:0] tag_o
);

  typedef logic [Width-1:0] sym_t;
  typedef sym_t [Width-1:0] map_t;

  // Shift (power of two) and increment flag of stage s
  function automatic int unsigned stage_shift(int unsigned stage);
    int unsigned index;
    int unsigned current;
    index   = 0;
    current = 1;
    for (int bit_index = int'(ev_loc_pkg::msb_of(Exponent)) - 1; bit_index >= 0; bit_index--) begin
      if (index == stage) return current;
      index++;
      current = 2 * current;
      if (Exponent[bit_index]) begin
        if (index == stage) return 1;
        index++;
        current = current + 1;
      end
    end
    return 1;
  endfunction

  function automatic logic stage_increment(int unsigned stage);
    int unsigned index;
    index = 0;
    for (int bit_index = int'(ev_loc_pkg::msb_of(Exponent)) - 1; bit_index >= 0; bit_index--) begin
      if (index == stage) return 1'b0;
      index++;
      if (Exponent[bit_index]) begin
        if (index == stage) return 1'b1;
        index++;
      end
    end
    return 1'b0;
  endfunction

  // Image of each basis bit under x -> x^(2^shift)
  function automatic map_t frobenius(int unsigned shift);
    map_t map;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
      map[bit_index] = sym_t
          '(ev_loc_pkg::gf_pow(ev_loc_pkg::wide_sym_t'(1) << bit_index, 1 << shift, Width, Poly));
    end
    return map;
  endfunction

  function automatic sym_t apply(map_t map, sym_t value);
    sym_t result;
    result = '0;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
      if (value[bit_index]) result ^= map[bit_index];
    end
    return result;
  endfunction

  localparam map_t Square = frobenius(1);

  // Stage registers: the input x and the running power b
  logic [Stages:0] valid_q;
  // The last stage has no use for x
  /* verilator lint_off UNUSEDSIGNAL */
  sym_t [Stages:0] x_q;
  /* verilator lint_on UNUSEDSIGNAL */
  sym_t [Stages:0] power_q;
  logic [Stages:0][TagWidth-1:0] tag_q;

  always_comb begin
    valid_q[0] = valid_i;
    x_q[0] = value_i;
    power_q[0] = value_i;
    tag_q[0] = tag_i;
  end

  for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
    localparam map_t Map = frobenius(stage_shift(stage));
    localparam logic Increment = stage_increment(stage);
    sym_t raised;
    sym_t product;

    assign raised = apply(Map, power_q[stage]);

    ev_gf_mul #(
        .Width(Width),
        .Poly (Poly)
    ) u_mul (
        .a_i(raised),
        .b_i(Increment ? x_q[stage] : power_q[stage]),
        .p_o(product)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) valid_q[stage+1] <= 1'b0;
      else valid_q[stage+1] <= valid_q[stage];
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[stage]) begin
        x_q[stage+1] <= x_q[stage];
        power_q[stage+1] <= product;
        tag_q[stage+1] <= tag_q[stage];
      end
    end
  end

  assign valid_o   = valid_q[Stages];
  assign inverse_o = apply(Square, power_q[Stages]);
  assign tag_o     = tag_q[Stages];

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(value_i))
  else $error("ev_loc_inv: unknown value");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##Stages valid_o)
  else $error("ev_loc_inv: value lost in the pipeline");
`endif

endmodule
