// Key-equation, division, REPAIR and VERIFY location proofs, one section per run

module ev_repair_proof;
  import ev_model_pkg::*;

  // Schoolbook polynomial arithmetic in the monomial basis, independent of the transforms
  class ev_monomial_reference;
    ev_gf gf;

    function new(ev_gf gf_handle);
      gf = gf_handle;
    endfunction

    function void divide(ev_vec_t dividend, ev_vec_t divisor, output ev_vec_t quotient,
                         output ev_vec_t remainder);
      int divisor_degree = ev_kes::degree(divisor);
      int dividend_degree = ev_kes::degree(dividend);
      int quotient_size = dividend_degree - divisor_degree + 1;
      ev_sym_t lead_inverse = gf.inv(divisor[divisor_degree]);
      remainder = dividend;
      quotient  = new[(quotient_size > 0) ? quotient_size : 1];
      foreach (quotient[i]) quotient[i] = '0;
      for (int top = dividend_degree; top >= divisor_degree; top--) begin
        ev_sym_t scale = gf.mul(remainder[top], lead_inverse);
        quotient[top-divisor_degree] = scale;
        if (scale != 0)
          for (int i = 0; i <= divisor_degree; i++)
          remainder[top-divisor_degree+i] ^= gf.mul(scale, divisor[i]);
      end
    endfunction
  endclass

  typedef bit bit_set_t[];

  string section;
  int slice;
  int slices;
  int errors = 0;

  function automatic void check(bit condition, string what);
    if (!condition) begin
      errors++;
      if (errors < 20) $display("ev_repair_proof %s: mismatch: %s", section, what);
    end
  endfunction

  function automatic ev_vec_t random_vector(ev_gf gf, int size);
    ev_vec_t v = new[size];
    foreach (v[i]) v[i] = ev_sym_t'($urandom) & ev_sym_t'(gf.order);
    return v;
  endfunction

  function automatic ev_sym_t random_symbol(ev_gf gf);
    return ev_sym_t'($urandom) & ev_sym_t'(gf.order);
  endfunction

  function automatic ev_sym_t random_nonzero(ev_gf gf);
    return ev_sym_t'($urandom_range(gf.order, 1));
  endfunction

  function automatic ev_vec_t random_poly(ev_gf gf, int poly_degree);
    ev_vec_t v = random_vector(gf, poly_degree + 1);
    v[poly_degree] = random_nonzero(gf);
    return v;
  endfunction

  // Distinct random positions below limit, none in the excluded set
  function automatic void random_positions(ref bit chosen[], input bit excluded[], input int count,
                                           input int limit);
    while (count > 0) begin
      int position = $urandom_range(limit - 1);
      if (!chosen[position] && !excluded[position]) begin
        chosen[position] = 1;
        count--;
      end
    end
  endfunction

  function automatic bit_set_t empty_set(int size);
    bit_set_t set = new[size];
    return set;
  endfunction

  function automatic ev_stripe_t random_stripe(ev_code code, int symbols);
    ev_stripe_t shards = code.new_stripe(symbols);
    for (int p = 0; p < symbols; p++) begin
      ev_vec_t column = code.encode(random_vector(code.gf, code.k));
      foreach (column[i]) shards[i][p] = column[i];
    end
    return shards;
  endfunction

  function automatic bit stripe_is_codeword(ev_code code, const ref ev_stripe_t shards,
                                            input int first, input int last);
    for (int p = first; p < last; p++) if (!code.is_codeword(code.column_of(shards, p))) return 0;
    return 1;
  endfunction

  function automatic bit columns_equal(const ref ev_stripe_t a, const ref ev_stripe_t b,
                                       input int first, input int last);
    foreach (a[i]) for (int p = first; p < last; p++) if (a[i][p] != b[i][p]) return 0;
    return 1;
  endfunction

  function automatic string set_text(bit set[]);
    string text = "{";
    foreach (set[i]) if (set[i]) text = {text, $sformatf(" %0d", i)};
    return {text, " }"};
  endfunction

  // Erased rows get garbage, and each bad shard a nonzero error in some of its columns
  // (all of them at random, or the given count)
  function automatic void corrupt(ev_code code, ref ev_stripe_t shards, input bit erased[],
                                  input bit bad[], input int columns_per_bad);
    int symbols = shards[0].size();
    for (int i = 0; i < code.n; i++) begin
      if (erased[i]) foreach (shards[i][p]) shards[i][p] = random_symbol(code.gf);
    end
    foreach (bad[i]) begin
      if (bad[i]) begin
        bit hit[] = new[symbols];
        int count = (columns_per_bad <= 0) ? $urandom_range(symbols, 1) : columns_per_bad;
        random_positions(hit, empty_set(symbols), count, symbols);
        foreach (hit[p]) if (hit[p]) shards[i][p] ^= random_nonzero(code.gf);
      end
    end
  endfunction

  // One REPAIR within the bound: corrected, the bad set is exactly erasures plus errors
  function automatic int repair_within(ev_repair repair, ev_stripe_t original, bit erased[],
                                       bit bad[], int descriptor_limit, string what);
    ev_code code = repair.code;
    ev_stripe_t shards = original;
    ev_repair_result result;
    bit expected[] = new[code.n];
    int error_count = ev_repair::count_of(bad);
    string failure;

    foreach (expected[i]) expected[i] = erased[i] | bad[i];
    corrupt(code, shards, erased, bad, 0);
    result = repair.repair(shards, erased, descriptor_limit);
    failure =
        $sformatf("%s: status %s solve %s", what, result.status.name(), result.solve_status.name());
    check(result.status == EV_REPAIR_OK, {
          failure, ", erased ", set_text(erased), ", bad ", set_text(bad)});
    if (result.status != EV_REPAIR_OK) return 0;
    check(columns_equal(shards, original, 0, original[0].size()), {what, ": stripe differs"});
    check(result.bad == expected, {what, ": bad set ", set_text(result.bad)});
    check(result.solves <= error_count, $sformatf("%s: %0d solves", what, result.solves));
    return result.most_tile_solves;
  endfunction

  //--------------------------------------------------------------------------
  // Division in the novel basis against schoolbook division
  //--------------------------------------------------------------------------

  task automatic prove_division(int m, int largest);
    ev_gf gf = new(m);
    ev_fft fft = new(gf);
    ev_kes kes = new(fft);
    ev_monomial_reference reference = new(gf);
    int cases = 0;

    for (int dividend_degree = 0; dividend_degree <= largest; dividend_degree++) begin
      for (int divisor_degree = 0; divisor_degree <= dividend_degree + 1; divisor_degree++) begin
        ev_vec_t dividend = random_poly(gf, dividend_degree);
        ev_vec_t divisor = random_poly(gf, divisor_degree);
        ev_vec_t quotient;
        ev_vec_t remainder;
        ev_vec_t expected_quotient;
        ev_vec_t expected_remainder;
        int size = kes.ceil_pow2(dividend_degree + 2);
        string what;

        kes.divide(dividend, divisor, quotient, remainder);
        dividend = fft.to_monomial(ev_kes::resize(dividend, size));
        divisor  = fft.to_monomial(ev_kes::resize(divisor, size));
        reference.divide(dividend, divisor, expected_quotient, expected_remainder);
        quotient = fft.to_monomial(ev_kes::resize(quotient, size));
        remainder = fft.to_monomial(ev_kes::resize(remainder, size));
        what = $sformatf("m=%0d degrees %0d / %0d", m, dividend_degree, divisor_degree);
        check(quotient == ev_kes::resize(expected_quotient, size), {what, " quotient"});
        check(remainder == ev_kes::resize(expected_remainder, size), {what, " remainder"});
        cases++;
      end
    end

    // Products through transforms against schoolbook products, via the same conversion
    for (int rep = 0; rep < 40; rep++) begin
      ev_vec_t a = random_poly(gf, $urandom_range(largest / 2));
      ev_vec_t b = random_poly(gf, $urandom_range(largest / 2));
      int size = kes.ceil_pow2(a.size() + b.size());
      ev_vec_t a_mono = fft.to_monomial(ev_kes::resize(a, size));
      ev_vec_t b_mono = fft.to_monomial(ev_kes::resize(b, size));
      ev_vec_t expected = new[size];
      ev_vec_t product;
      foreach (expected[i]) expected[i] = '0;
      foreach (a_mono[i]) begin
        foreach (b_mono[j]) if (i + j < size) expected[i+j] ^= gf.mul(a_mono[i], b_mono[j]);
      end
      product = fft.to_monomial(ev_kes::resize(kes.multiply(a, b), size));
      check(product == expected, $sformatf("m=%0d product", m));
      cases++;
    end
    $display("ev_repair_proof division: m=%0d, %0d divisions and products up to degree %0d", m,
             cases, largest);
  endtask

  //--------------------------------------------------------------------------
  // Root search rules on constructed locators
  //--------------------------------------------------------------------------

  // Locator with the given roots, built as a product of x + omega_i through transforms
  function automatic ev_vec_t locator_of(ev_kes kes, int roots[$]);
    ev_vec_t result = new[1];
    result[0] = 1;
    foreach (roots[i]) begin
      ev_vec_t factor = new[2];
      factor[0] = kes.fft.element(roots[i]);
      factor[1] = 1;
      result = kes.multiply(result, factor);
    end
    return result;
  endfunction

  task automatic prove_root_rules();
    ev_gf gf = new(8);
    ev_fft fft = new(gf);
    ev_kes kes = new(fft);
    ev_solve_result result = new();
    int roots[$];

    // Stripe positions only
    roots = '{1, 5, 9};
    result.locator = locator_of(kes, roots);
    result.status = EV_SOLVE_OK;
    kes.search_roots(result, 12, 16);
    check(result.status == EV_SOLVE_OK && result.positions == roots, "three stripe roots");

    // A root in the padding
    roots = '{2, 13};
    result.locator = locator_of(kes, roots);
    result.status = EV_SOLVE_OK;
    kes.search_roots(result, 12, 16);
    check(result.status == EV_SOLVE_PADDING_ROOT, "padding root");

    // A root outside the N points
    roots = '{3, 40};
    result.locator = locator_of(kes, roots);
    result.status = EV_SOLVE_OK;
    kes.search_roots(result, 12, 16);
    check(result.status == EV_SOLVE_ROOT_COUNT, "root outside the stripe");

    // A repeated root
    roots = '{4, 4};
    result.locator = locator_of(kes, roots);
    result.status = EV_SOLVE_OK;
    kes.search_roots(result, 12, 16);
    check(result.status == EV_SOLVE_ROOT_COUNT, "repeated root");
    $display("ev_repair_proof roots: padding, outside and repeated roots rejected");
  endtask

  //--------------------------------------------------------------------------
  // REPAIR, every error and erasure set of a small code
  //--------------------------------------------------------------------------

  task automatic prove_repair_exhaustive(int m, int n, int k);
    ev_gf gf = new(m);
    ev_fft fft = new(gf);
    ev_code code = new(fft, n, k);
    ev_repair repair = new(code);
    int unsigned full = (1 << n) - 1;
    longint index = 0;
    int cases = 0;
    int on_bound = 0;
    string what = $sformatf("(%0d, %0d) exhaustive", n, k);

    for (int unsigned error_mask = 0; error_mask <= full; error_mask++) begin
      int error_count = $countones(error_mask);
      int unsigned free_mask = full & ~error_mask;
      int unsigned erasure_mask;
      if (2 * error_count > code.t) continue;

      // Every subset of the other positions, small enough
      erasure_mask = free_mask;
      forever begin
        int erasure_count = $countones(erasure_mask);
        if (2 * error_count + erasure_count <= code.t) begin
          if (index % slices == slice) begin
            bit erased[] = new[n];
            bit bad[] = new[n];
            ev_stripe_t original = random_stripe(code, 1);
            foreach (erased[i]) erased[i] = erasure_mask[i];
            foreach (bad[i]) bad[i] = error_mask[i];
            void'(repair_within(repair, original, erased, bad, 0, what));
            cases++;
            if (2 * error_count + erasure_count == code.t) on_bound++;
          end
          index++;
        end
        if (erasure_mask == 0) break;
        erasure_mask = (erasure_mask - 1) & free_mask;
      end
    end
    $display("ev_repair_proof exhaustive: m=%0d %s slice %0d of %0d: %0d sets, %0d on the bound",
             m, what, slice, slices, cases, on_bound);
  endtask

  //--------------------------------------------------------------------------
  // REPAIR, random stripes within the bound, several columns and tiles
  //--------------------------------------------------------------------------

  task automatic prove_repair_random(int m, int n, int k, int symbols, int tile_width, int trials);
    ev_gf gf = new(m);
    ev_fft fft = new(gf);
    ev_code code = new(fft, n, k);
    ev_repair repair = new(code, tile_width);
    int on_bound = 0;
    int raised = 0;
    int several = 0;
    string what = $sformatf("(%0d, %0d)", n, k);

    for (int trial = 0; trial < trials; trial++) begin
      ev_stripe_t original = random_stripe(code, symbols);
      bit erased[] = new[n];
      bit bad[] = new[n];
      int erasure_count = $urandom_range(code.t);
      int error_count = (code.t - erasure_count) / 2;
      int limit;

      // Half the trials land exactly on 2e + f = n - k
      if (trial % 2 == 1) error_count = $urandom_range(error_count);
      if (trial % 2 == 0) erasure_count = code.t - 2 * error_count;
      random_positions(erased, empty_set(n), erasure_count, n);
      random_positions(bad, erased, error_count, n);
      if (2 * error_count + erasure_count == code.t) on_bound++;

      // Descriptor limits below the need are raised
      limit = $urandom_range(error_count);
      if (limit < (code.t - erasure_count) / 2) raised++;
      if (repair_within(repair, original, erased, bad, limit, what) > 1) several++;
    end
    $display("ev_repair_proof random: m=%0d %s, %0d x %0d symbols in tiles of %0d:", m, what,
             trials, symbols, tile_width);
    $display("ev_repair_proof random:   %0d on the bound, %0d limits raised", on_bound, raised);
    $display("ev_repair_proof random:   %0d stripes with a tile solved twice or more", several);
  endtask

  // Two bad shards in different columns of one tile, limit 1, T = 8 and f = 0
  task automatic prove_repair_two_columns();
    ev_gf gf = new(8);
    ev_fft fft = new(gf);
    ev_code code = new(fft, 16, 8);
    ev_repair repair = new(code, 4);
    ev_stripe_t original = random_stripe(code, 4);
    ev_stripe_t shards = original;
    ev_repair_result result;
    bit erased[] = new[16];
    string what;

    shards[2][0] ^= 1;
    shards[11][3] ^= 5;
    result = repair.repair(shards, erased, 1);
    what   = $sformatf("two columns: status %s, %0d solves", result.status.name(), result.solves);
    check(result.status == EV_REPAIR_OK && result.solves == 2 && result.solve_limit == 4, what);
    check(columns_equal(shards, original, 0, 4), "two columns: stripe differs");
    $display("ev_repair_proof two columns: %0d solves, descriptor limit 1 raised to %0d",
             result.solves, result.solve_limit);
  endtask

  //--------------------------------------------------------------------------
  // REPAIR beyond the bound: corrected, a different codeword, or failed unwritten
  //--------------------------------------------------------------------------

  task automatic prove_repair_beyond(int m, int n, int k, int symbols, int tile_width, int trials);
    ev_gf gf = new(m);
    ev_fft fft = new(gf);
    ev_code code = new(fft, n, k);
    ev_repair repair = new(code, tile_width);
    int corrected = 0;
    int other_codeword = 0;
    int failed = 0;
    int by_status[string];

    for (int trial = 0; trial < trials; trial++) begin
      ev_stripe_t original = random_stripe(code, symbols);
      ev_stripe_t received;
      ev_stripe_t shards;
      bit erased[] = new[n];
      bit bad[] = new[n];
      int erasure_count = $urandom_range(code.t);
      int error_count = (code.t - erasure_count) / 2 + 1 + $urandom_range(2);
      ev_repair_result result;
      int written;

      if (erasure_count + error_count > n) error_count = n - erasure_count;
      random_positions(erased, empty_set(n), erasure_count, n);
      random_positions(bad, erased, error_count, n);
      received = original;
      corrupt(code, received, erased, bad, (trial % 3 == 0) ? 1 : 0);
      shards  = received;
      result  = repair.repair(shards, erased, $urandom_range(3));
      written = result.tiles_written * tile_width;
      if (written > symbols) written = symbols;

      // Written tiles are codewords, the rest is untouched
      check(stripe_is_codeword(code, shards, 0, written), $sformatf(
            "beyond: trial %0d wrote a non-codeword", trial));
      check(columns_equal(shards, received, written, symbols), $sformatf(
            "beyond: trial %0d wrote past its tiles", trial));
      if (result.status == EV_REPAIR_OK) begin
        check(written == symbols, "beyond: OK with tiles left");
        if (columns_equal(shards, original, 0, symbols)) corrected++;
        else other_codeword++;
      end else begin
        failed++;
      end
      if (result.status == EV_REPAIR_SOLVE_FAILED) by_status[result.solve_status.name()]++;
      else by_status[result.status.name()]++;
    end
    $display("ev_repair_proof beyond: m=%0d (%0d, %0d), %0d stripes:", m, n, k, trials);
    $display("ev_repair_proof beyond:   %0d corrected, %0d another codeword, %0d failed",
             corrected, other_codeword, failed);
    foreach (by_status[name]) $display("ev_repair_proof beyond:   %0d %s", by_status[name], name);
  endtask

  //--------------------------------------------------------------------------
  // VERIFY location
  //--------------------------------------------------------------------------

  function automatic void verify_within(ev_repair repair, ev_stripe_t original, bit bad[],
                                        int columns_per_bad, string what);
    ev_stripe_t shards = original;
    ev_verify_result result;
    corrupt(repair.code, shards, empty_set(repair.code.n), bad, columns_per_bad);
    result = repair.verify(shards);
    check(result.suspect == bad, $sformatf(
          "%s: suspects %s, expected %s", what, set_text(result.suspect), set_text(bad)));
    check(result.unlocated_columns == 0, $sformatf(
          "%s: %0d unlocated columns", what, result.unlocated_columns));
  endfunction

  task automatic prove_verify_random(int m, int n, int k, int symbols, int trials);
    ev_gf gf = new(m);
    ev_fft fft = new(gf);
    ev_code code = new(fft, n, k);
    ev_repair repair = new(code);
    int locatable = ((code.t < EV_KES_MAX_T) ? code.t : EV_KES_MAX_T) / 2;

    for (int trial = 0; trial < trials; trial++) begin
      ev_stripe_t original = random_stripe(code, symbols);
      bit bad[] = new[n];
      random_positions(bad, empty_set(n), $urandom_range(locatable), n);
      verify_within(repair, original, bad, (trial % 2 == 0) ? 1 : 0, $sformatf(
                    "m=%0d (%0d, %0d) verify", m, n, k));
    end
    $display("ev_repair_proof verify: m=%0d (%0d, %0d), %0d x %0d symbols, up to %0d bad shards",
             m, n, k, trials, symbols, locatable);
  endtask

  // (1024, 960): shard 3 wrong only at symbol 0, shard 9 only at symbol 1
  task automatic prove_verify_two_columns();
    ev_gf gf = new(16);
    ev_fft fft = new(gf);
    ev_code code = new(fft, 1024, 960);
    ev_repair repair = new(code);
    ev_stripe_t shards = random_stripe(code, 2);
    ev_verify_result result;

    shards[3][0] ^= 16'h1234;
    shards[9][1] ^= 16'h0042;
    result = repair.verify(shards);
    check(result.suspects.size() == 2 && result.suspects[0] == 3 && result.suspects[1] == 9,
          $sformatf("(1024, 960) two columns: suspects %s", set_text(result.suspect)));
    $display("ev_repair_proof verify: (1024, 960) shard 3 at symbol 0, shard 9 at symbol 1: %s",
             set_text(result.suspect));
  endtask

  // T > 256: the top 256 coefficients are the nested code's syndrome, and locate from it
  task automatic prove_verify_nested();
    ev_gf gf = new(16);
    ev_fft fft = new(gf);
    ev_code code = new(fft, 1024, 512);
    ev_code nested = new(fft, 1024, 1024 - EV_KES_MAX_T);
    ev_repair repair = new(code);
    ev_stripe_t original = random_stripe(code, 4);
    ev_stripe_t shards;
    bit bad[] = new[1024];
    ev_verify_result result;

    // Nested syndrome on arbitrary words
    for (int rep = 0; rep < 4; rep++) begin
      ev_vec_t word = random_vector(gf, 1024);
      check(repair.location_syndrome(code.syndrome(word)) == nested.syndrome(word),
            "nested syndrome");
    end

    // 128 bad shards in one column, more spread over the others
    random_positions(bad, empty_set(1024), 128, 1024);
    shards = original;
    foreach (bad[i]) if (bad[i]) shards[i][0] ^= random_nonzero(gf);
    result = repair.verify(shards);
    check(result.suspect == bad, $sformatf(
          "(1024, 512) 128 bad in one column: %0d suspects", result.suspects.size()));

    foreach (bad[i]) bad[i] = 0;
    random_positions(bad, empty_set(1024), 100, 1024);
    verify_within(repair, original, bad, 0, "(1024, 512) 100 bad over four columns");
    $display("ev_repair_proof verify: (1024, 512) nested syndrome, 128 and 100 bad shards located");
  endtask

  // (64, 48), T = 16, positions in code order: 8 bad at column 0, 1 at column 1,
  // 8 new at column 2, whose roots would make 17 suspects and are dropped, and 1
  // new at column 3. Then 8, 1 and a column with one suspect and 7 new shards,
  // whose roots bring the suspects to exactly 16 and are kept.
  task automatic prove_verify_past_t();
    ev_gf gf = new(16);
    ev_fft fft = new(gf);
    ev_code code = new(fft, 64, 48);
    ev_repair repair = new(code);
    ev_stripe_t shards = random_stripe(code, 4);
    ev_verify_result result;
    bit expected[] = new[64];

    for (int i = 0; i < 18; i++) begin
      int column = (i < 8) ? 0 : (i == 8) ? 1 : (i < 17) ? 2 : 3;
      shards[i][column] ^= random_nonzero(gf);
      expected[i] = column != 2;
    end
    result = repair.verify(shards);
    check(
        result.suspect == expected && result.solves == 4 && result.unlocated_columns == 1 &&
          result.refused_columns == 1,
        $sformatf(
        "(64, 48) past T: suspects %s, %0d solves, %0d unlocated",
        set_text(
            result.suspect
        ),
        result.solves,
        result.unlocated_columns
        ));

    shards = random_stripe(code, 4);
    foreach (expected[i]) expected[i] = 0;
    for (int i = 0; i < 16; i++) begin
      shards[i][(i<8)?0 : (i==8)?1 : 2] ^= random_nonzero(gf);
      expected[i] = 1;
    end
    shards[5][2] ^= random_nonzero(gf);
    shards[50][3] ^= random_nonzero(gf);
    result = repair.verify(shards);
    check(result.suspect == expected && result.solves == 3 && result.unlocated_columns == 0,
          $sformatf(
          "(64, 48) exactly T: suspects %s, %0d solves, %0d unlocated",
          set_text(
              result.suspect
          ),
          result.solves,
          result.unlocated_columns
          ));
    $display("ev_repair_proof verify: (64, 48) roots past T dropped, up to exactly T kept");
  endtask

  //--------------------------------------------------------------------------
  // Butterflies of a REPAIR solve at T = 256
  //--------------------------------------------------------------------------

  task automatic report_solve_count();
    ev_gf gf = new(16);
    ev_fft fft = new(gf);
    ev_code code = new(fft, 1024, 768);
    ev_repair repair = new(code);
    int error_counts[] = '{1, 16, 128};

    foreach (error_counts[c]) begin
      ev_stripe_t original = random_stripe(code, 1);
      ev_stripe_t shards = original;
      bit erased[] = new[1024];
      bit bad[] = new[1024];
      ev_repair_result result;
      random_positions(bad, erased, error_counts[c], 1024);
      corrupt(code, shards, erased, bad, 1);
      repair.kes.reset_counts();
      result = repair.repair(shards, erased, 0);
      check(result.status == EV_REPAIR_OK && columns_equal(shards, original, 0, 1),
            "T = 256 solve");
      $display("ev_repair_proof count: (1024, 768), %0d errors: %0d butterflies, %0d cycles at 16",
               error_counts[c], result.solve_butterflies, (result.solve_butterflies + 15) / 16);
      $display("ev_repair_proof count:   %0d transforms, %0d Newton steps, %0d Euclid steps",
               repair.kes.transforms, repair.kes.newton_steps, repair.kes.divisions);
    end
  endtask

  //--------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("section=%s", section)) $fatal(1, "ev_repair_proof: no +section");
    if (!$value$plusargs("slice=%d", slice)) slice = 0;
    if (!$value$plusargs("slices=%d", slices)) slices = 1;
    process::self().srandom(1 + slice);

    case (section)
      "division": begin
        prove_division(8, 63);
        prove_division(16, 40);
        prove_root_rules();
      end
      "exhaustive": begin
        prove_repair_exhaustive(8, 8, 4);
        prove_repair_exhaustive(8, 12, 8);
        prove_repair_exhaustive(8, 16, 8);
      end
      "random": begin
        prove_repair_two_columns();
        prove_repair_random(8, 6, 4, 8, 4, 40);
        prove_repair_random(8, 16, 8, 24, 8, 150);
        prove_repair_random(8, 48, 40, 16, 4, 100);
        prove_repair_random(8, 128, 64, 4, 2, 40);
        prove_repair_random(16, 32, 16, 16, 4, 60);
        prove_repair_random(16, 200, 136, 4, 2, 20);
        prove_repair_random(16, 1024, 768, 2, 1, 2);
      end
      "beyond": begin
        prove_repair_beyond(8, 16, 8, 12, 4, 400);
        prove_repair_beyond(8, 24, 16, 8, 4, 200);
        prove_repair_beyond(16, 64, 32, 4, 2, 60);
      end
      "verify": begin
        prove_verify_two_columns();
        prove_verify_random(8, 32, 24, 6, 100);
        prove_verify_random(8, 48, 32, 6, 100);
        prove_verify_random(16, 128, 96, 8, 30);
        prove_verify_nested();
        prove_verify_past_t();
      end
      "count": report_solve_count();
      default: $fatal(1, "ev_repair_proof: unknown section %s", section);
    endcase

    if (errors != 0) begin
      $display("ev_repair_proof %s: FAIL (%0d mismatches)", section, errors);
      $fatal(1);
    end
    $display("ev_repair_proof %s: PASS", section);
    $finish;
  end
endmodule
