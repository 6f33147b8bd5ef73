// Field constants of the key-equation solver, evaluated at elaboration

// The functions run at elaboration only, where Verilator reports their loops as unused
/* verilator lint_off UNUSEDLOOP */
package ev_kes_pkg;

  localparam int unsigned MaxSymWidth = 16;
  localparam int unsigned MaxBasis = 16;

  typedef logic [MaxSymWidth-1:0] const_sym_t;
  typedef const_sym_t [MaxBasis-1:0] basis_table_t;

  // Own sweeps over the polynomial store
  typedef enum logic [2:0] {
    SweepFill   = 3'd0,  // write a column (or a whole block) with at most two nonzero rows
    SweepNewton = 3'd1,  // w = x^2 y
    SweepMul    = 3'd2,  // w = x y
    SweepMulAdd = 3'd3,  // w = z + x y
    SweepAdd    = 3'd4,  // w = z + x
    SweepCopy   = 3'd5,  // w = x
    SweepShift  = 3'd6   // w[i] = x[i + h], then w[i + h] = 0
  } sweep_op_e;

  function automatic const_sym_t gf_mul(const_sym_t a, const_sym_t b, int unsigned width,
                                        int unsigned poly);
    logic [2*MaxSymWidth-1:0] product;
    product = '0;
    for (int unsigned i = 0; i < width; i++) begin
      if (b[i]) product = product ^ ((2 * MaxSymWidth)'(a) << i);
    end
    for (int degree = 2 * int'(width) - 2; degree >= int'(width); degree--) begin
      if (product[degree]) product = product ^ ((2 * MaxSymWidth)'(poly) << (degree - int'(width)));
    end
    return const_sym_t'(product);
  endfunction

  // x^(2^m - 2)
  function automatic const_sym_t gf_inv(const_sym_t a, int unsigned width, int unsigned poly);
    const_sym_t result;
    const_sym_t power;
    result = const_sym_t'(1);
    power  = a;
    for (int unsigned j = 1; j < width; j++) begin
      power  = gf_mul(power, power, width, poly);
      result = gf_mul(result, power, width, poly);
    end
    return result;
  endfunction

  // s_j(v_j) for every j, by s_(j+1)(x) = s_j(x) (s_j(x) + s_j(v_j))
  function automatic basis_table_t subspace_at_basis(int unsigned width, int unsigned poly);
    basis_table_t images;
    basis_table_t result;
    for (int unsigned t = 0; t < MaxBasis; t++) images[t] = (t < width) ? const_sym_t'(1 << t) : '0;
    for (int unsigned j = 0; j < MaxBasis; j++) begin
      const_sym_t anchor;
      anchor = images[j];
      result[j] = anchor;
      for (int unsigned t = 0; t < MaxBasis; t++) begin
        images[t] = gf_mul(images[t], images[t] ^ anchor, width, poly);
      end
    end
    return result;
  endfunction

  // s_r(v_t) for every t, the values of s_r on the basis
  function automatic basis_table_t subspace_images(int unsigned r, int unsigned width,
                                                   int unsigned poly);
    basis_table_t images;
    for (int unsigned t = 0; t < MaxBasis; t++) images[t] = (t < width) ? const_sym_t'(1 << t) : '0;
    for (int unsigned j = 0; j < r; j++) begin
      const_sym_t anchor;
      anchor = images[j];
      for (int unsigned t = 0; t < MaxBasis; t++) begin
        images[t] = gf_mul(images[t], images[t] ^ anchor, width, poly);
      end
    end
    return images;
  endfunction

  // kappa_i, the monomial leading coefficient of X_i, is the product of 1 / s_j(v_j) over the set
  // bits j of i. Indices go up to 256, and a read is the product of two small tables, one for
  // bits 4:0 and one for bits 8:5, so no table comes near the size of a RAM.
  localparam int unsigned KappaLowBits = 5;
  localparam int unsigned KappaHighBits = 4;
  localparam int unsigned KappaIndexBits = KappaLowBits + KappaHighBits;
  typedef const_sym_t [(1 << KappaLowBits)-1:0] kappa_part_t;

  // 1 / s_j(v_j) for every j, which is kappa at 2^j
  function automatic basis_table_t basis_inverses(int unsigned width, int unsigned poly);
    basis_table_t anchors;
    basis_table_t result;
    anchors = subspace_at_basis(width, poly);
    for (int unsigned j = 0; j < MaxBasis; j++) result[j] = gf_inv(anchors[j], width, poly);
    return result;
  endfunction

  // kappa of the index bits first to first + bits - 1, for every value of those bits, or with
  // inverse set its reciprocal (the product of s_j(v_j) over the same bits)
  function automatic kappa_part_t kappa_part(int unsigned width, int unsigned poly,
                                             int unsigned first, int unsigned bits, bit inverse);
    basis_table_t factors;
    kappa_part_t  result;
    factors = inverse ? subspace_at_basis(width, poly) : basis_inverses(width, poly);
    for (int unsigned index = 0; index < (1 << KappaLowBits); index++) begin
      result[index] = const_sym_t'(1);
      for (int unsigned j = 0; j < bits; j++) begin
        if (index[j]) result[index] = gf_mul(result[index], factors[first+j], width, poly);
      end
      if (index >= (1 << bits)) result[index] = '0;
    end
    return result;
  endfunction

  localparam int unsigned MaxLgT = 8;
  typedef basis_table_t [MaxLgT:0] image_table_t;

  // s_r(v_t) for r up to 8, so gamma = s_r(beta*) with beta* = v_lgN is entry [r][lg N]
  function automatic image_table_t image_table(int unsigned width, int unsigned poly);
    image_table_t result;
    for (int unsigned r = 0; r <= MaxLgT; r++) result[r] = subspace_images(r, width, poly);
    return result;
  endfunction

endpackage
/* verilator lint_on UNUSEDLOOP */
