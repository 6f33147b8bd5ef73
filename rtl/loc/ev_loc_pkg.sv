// Constants and helpers of the erasure locator unit
package ev_loc_pkg;

  localparam int unsigned MaxWidth = 16;
  localparam int unsigned MaxPasses = 5;
  localparam int unsigned LayersPerPass = ev_pkg::MaxPassLayers;

  typedef logic [MaxWidth-1:0] wide_sym_t;

  // Steps of a command
  typedef enum logic [4:0] {
    Idle,
    Ones,
    Form,
    TreeInv,
    TreeFwd,
    Prod,
    RootProd,
    RootInv,
    Deriv,
    CosetFwd,
    DerivFwd,
    Copy,
    Table,
    Forney,
    Kes,
    RootsFwd,
    Roots,
    Unit,
    DeltaInv,
    DeltaFwd,
    Finish
  } step_e;

  // Field product for constants, evaluated at elaboration. The polynomial has m + 1 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wide_sym_t gf_mul(wide_sym_t a, wide_sym_t b, int unsigned width,
                                       int unsigned poly);
    logic [MaxWidth:0] shifted;
    wide_sym_t product;
    product = '0;
    shifted = {1'b0, a};
    for (int unsigned bit_index = 0; bit_index < width; bit_index++) begin
      if (b[bit_index]) product ^= shifted[MaxWidth-1:0];
      shifted = shifted << 1;
      if (shifted[width]) shifted ^= (MaxWidth + 1)'(poly);
    end
    return product;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic wide_sym_t gf_pow(wide_sym_t a, int unsigned exponent, int unsigned width,
                                       int unsigned poly);
    wide_sym_t result;
    wide_sym_t base;
    result = wide_sym_t'(1);
    base   = a;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      if (exponent[bit_index]) result = gf_mul(result, base, width, poly);
      base = gf_mul(base, base, width, poly);
    end
    return result;
  endfunction

  function automatic wide_sym_t gf_inv(wide_sym_t a, int unsigned width, int unsigned poly);
    return gf_pow(a, (1 << width) - 2, width, poly);
  endfunction

  // s_j(v_j) by s_(i+1)(x) = s_i(x) (s_i(x) + s_i(v_i))
  function automatic wide_sym_t subspace_at_basis(int unsigned j, int unsigned width,
                                                  int unsigned poly);
    wide_sym_t at_basis[MaxWidth];
    wide_sym_t value;
    for (int unsigned i = 0; i < MaxWidth; i++) at_basis[i] = '0;
    for (int unsigned index = 0; index <= j && index < width; index++) begin
      value = wide_sym_t'(1) << index;
      for (int unsigned i = 0; i < index; i++) begin
        value = gf_mul(value, value ^ at_basis[i], width, poly);
      end
      at_basis[index] = value;
    end
    return at_basis[j];
  endfunction

  // Dh_j, the constant derivative of s_j-hat: the product of s_i(v_i) for i < j over s_j(v_j)
  function automatic wide_sym_t derivative_factor(int unsigned j, int unsigned width,
                                                  int unsigned poly);
    wide_sym_t linear;
    linear = wide_sym_t'(1);
    for (int unsigned i = 0; i < j; i++) begin
      linear = gf_mul(linear, subspace_at_basis(i, width, poly), width, poly);
    end
    return gf_mul(linear, gf_inv(subspace_at_basis(j, width, poly), width, poly), width, poly);
  endfunction

  // Basis image s_j-hat(v_t) for t > j, from ev_twid's table
  function automatic wide_sym_t image(int unsigned j, int unsigned t, int unsigned width);
    if (j >= width || t >= width) return '0;
    if (width == 16) return wide_sym_t'(ev_twid_table_pkg::ImagesM16[j][t]);
    return wide_sym_t'(ev_twid_table_pkg::ImagesM8[j][t]);
  endfunction

  // Itoh-Tsujii chain on the bits of an exponent k: one doubling stage per bit below the top
  // one, and one increment stage per set bit among them
  function automatic int unsigned msb_of(int unsigned value);
    int unsigned msb;
    msb = 0;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      if (value[bit_index]) msb = bit_index;
    end
    return msb;
  endfunction

  function automatic int unsigned chain_stages(int unsigned exponent);
    int unsigned stages;
    stages = 0;
    for (int bit_index = int'(msb_of(exponent)) - 1; bit_index >= 0; bit_index--) begin
      stages++;
      if (exponent[bit_index]) stages++;
    end
    return stages;
  endfunction

  // Pass split of a transform of lg size r, bottom pass first: r = 3a + b gives a three-layer
  // passes, then one two-layer pass for b = 2, or a - 1 three-layer passes and two two-layer
  // passes for b = 1. One layer is one one-layer pass.
  typedef struct packed {
    logic [2:0] count;
    logic [MaxPasses-1:0][3:0] first;
    logic [MaxPasses-1:0][1:0] layers;
  } plan_t;

  function automatic plan_t plan_of(int unsigned r);
    plan_t plan;
    int unsigned threes;
    int unsigned index;
    plan = '0;
    if (r == 0 || r > 15) return plan;
    if (r == 1) begin
      plan.count = 3'd1;
      plan.layers[0] = 2'd1;
      return plan;
    end
    threes = (r % LayersPerPass == 1) ? r / LayersPerPass - 1 : r / LayersPerPass;
    index  = 0;
    for (int unsigned i = 0; i < threes; i++) begin
      plan.first[index]  = 4'(LayersPerPass * i);
      plan.layers[index] = 2'(LayersPerPass);
      index++;
    end
    if (r % LayersPerPass == 1) begin
      plan.first[index]  = 4'(r - 4);
      plan.layers[index] = 2'd2;
      index++;
    end
    if (r % LayersPerPass != 0) begin
      plan.first[index]  = 4'(r - 2);
      plan.layers[index] = 2'd2;
      index++;
    end
    plan.count = 3'(index);
    return plan;
  endfunction

endpackage
