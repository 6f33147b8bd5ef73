// ev_loc unit testbench: ev_loc on the design's ev_xform and ev_twid through a pass forwarder,
// checked against the reference model (coset values, Forney factors, roots and marks, g_j)

`include "ev_typedef.svh"

module tb_ev_loc #(
    parameter int unsigned SymWidth = 16,
    parameter int unsigned Lanes = 16,
    parameter int unsigned LgNMax = 12
);

  import ev_model_pkg::*;

  localparam int unsigned HalfSymbols =
      ((2 * Lanes) << LgNMax) > 131072 ? ((2 * Lanes) << LgNMax) : 131072;
  localparam ev_pkg::ev_cfg_t Cfg = '{
      sym_width: SymWidth,
      field_poly: (SymWidth == 8) ? ev_pkg::GfPolyM8 : ev_pkg::GfPolyM16,
      lanes: Lanes,
      lg_n_max: LgNMax,
      half_symbols: HalfSymbols,
      pbuf_symbols: HalfSymbols / 2,
      axi_addr_width: 64,
      axi_data_width: 512,
      axi_id_width: 6,
      max_reads: 64,
      max_writes: 32,
      num_queues: 8,
      kes_max_t: 256
  };
  localparam int unsigned Slots = ev_pkg::AccessSlots;
  localparam int unsigned MaxRows = 1 << LgNMax;
  localparam int unsigned Timeout = 400000;

  `EV_TYPEDEF_ALL(Cfg)

  typedef row_t [Slots-1:0] rows_t;
  typedef sym_t [Slots-1:0] syms_t;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ev_loc
  logic cmd_valid;
  logic cmd_ready;
  loc_cmd_t cmd;
  logic done_valid;
  loc_done_t done;
  logic [MaxRows-1:0] bad_rows;
  logic [15:0] bad_count;
  logic loc_pass_valid;
  logic loc_pass_ready;
  pass_t loc_pass;
  logic loc_pass_done_valid;
  pass_done_t loc_pass_done;
  logic loc_buf_req_valid;
  arr_req_t loc_buf_req;
  arr_rsp_t loc_buf_rsp;
  logic scale_req_valid;
  rows_t scale_req_row;
  syms_t scale_factor;
  logic forney_req_valid;
  rows_t forney_req_row;
  syms_t forney_factor;
  logic kes_coef_valid;
  logic kes_coef_ready;
  sym_t kes_coef;
  logic kes_coef_last;
  logic mark_valid;
  logic mark_ready;
  row_t mark_row;
  logic loc_busy;

  ev_loc #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t),
      .loc_cmd_t(loc_cmd_t),
      .loc_done_t(loc_done_t)
  ) u_loc (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cmd_valid_i(cmd_valid),
      .cmd_ready_o(cmd_ready),
      .cmd_i(cmd),
      .done_valid_o(done_valid),
      .done_o(done),
      .bad_rows_i(bad_rows),
      .bad_count_i(bad_count),
      .pass_valid_o(loc_pass_valid),
      .pass_ready_i(loc_pass_ready),
      .pass_o(loc_pass),
      .pass_done_valid_i(loc_pass_done_valid),
      .pass_done_i(loc_pass_done),
      .buf_req_valid_i(loc_buf_req_valid),
      .buf_req_i(loc_buf_req),
      .buf_rsp_o(loc_buf_rsp),
      .scale_req_valid_i(scale_req_valid),
      .scale_req_row_i(scale_req_row),
      .scale_factor_o(scale_factor),
      .forney_req_valid_i(forney_req_valid),
      .forney_req_row_i(forney_req_row),
      .forney_factor_o(forney_factor),
      .kes_coef_valid_i(kes_coef_valid),
      .kes_coef_ready_o(kes_coef_ready),
      .kes_coef_i(kes_coef),
      .kes_coef_last_i(kes_coef_last),
      .mark_valid_o(mark_valid),
      .mark_ready_i(mark_ready),
      .mark_row_o(mark_row),
      .busy_o(loc_busy)
  );

  // ev_xform and ev_twid of the design
  logic xf_pass_valid;
  logic xf_pass_ready;
  logic xf_pass_done_valid;
  pass_done_t xf_pass_done;
  logic spad_req_valid;
  arr_req_t spad_req;
  logic pbuf_req_valid;
  arr_req_t pbuf_req;
  logic twid_req_valid;
  twid_req_t twid_req;
  twid_rsp_t twid_rsp;
  logic xf_scale_req_valid;
  rows_t xf_scale_req_row;
  logic beat_valid;
  row_beat_t beat;
  logic xf_busy;

  ev_xform #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .row_beat_t(row_beat_t),
      .twid_req_t(twid_req_t),
      .twid_rsp_t(twid_rsp_t),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t)
  ) u_xform (
      .clk_i(clk),
      .rst_ni(rst_n),
      .pass_valid_i(xf_pass_valid),
      .pass_ready_o(xf_pass_ready),
      .pass_i(loc_pass),
      .pass_done_valid_o(xf_pass_done_valid),
      .pass_done_o(xf_pass_done),
      .spad_req_valid_o(spad_req_valid),
      .spad_req_o(spad_req),
      .spad_rsp_i('0),
      .pbuf_req_valid_o(pbuf_req_valid),
      .pbuf_req_o(pbuf_req),
      .pbuf_rsp_i(loc_buf_rsp),
      .twid_req_valid_o(twid_req_valid),
      .twid_req_o(twid_req),
      .twid_rsp_i(twid_rsp),
      .scale_req_valid_o(xf_scale_req_valid),
      .scale_req_row_o(xf_scale_req_row),
      .scale_factor_i('0),
      .beat_valid_o(beat_valid),
      .beat_ready_i(1'b1),
      .beat_o(beat),
      .bad_rows_i('0),
      .busy_o(xf_busy)
  );

  ev_twid #(
      .Cfg(Cfg),
      .twid_req_t(twid_req_t),
      .twid_rsp_t(twid_rsp_t)
  ) u_twid (
      .clk_i(clk),
      .rst_ni(rst_n),
      .twid_req_valid_i(twid_req_valid),
      .twid_req_i(twid_req),
      .twid_rsp_o(twid_rsp)
  );

  // Forwarder in ev_seq's place: passes go through when a random gate allows, the buffer port
  // goes to ev_loc's store for a pass that names it
  logic gate;
  int gate_pct;
  pass_t held_pass;

  always_ff @(posedge clk) gate <= ($urandom_range(99) < gate_pct);

  assign xf_pass_valid = loc_pass_valid && gate;
  assign loc_pass_ready = xf_pass_ready && gate;
  assign loc_pass_done_valid = xf_pass_done_valid;
  assign loc_pass_done = xf_pass_done;
  assign loc_buf_req_valid = pbuf_req_valid && held_pass.buffer == ev_pkg::BufLocator;
  assign loc_buf_req = pbuf_req;

  always_ff @(posedge clk) if (xf_pass_valid && xf_pass_ready) held_pass <= loc_pass;

  int passes;
  always_ff @(posedge clk) begin
    if (xf_pass_valid && xf_pass_ready) begin
      passes <= passes + 1;
      if (loc_pass.buffer != ev_pkg::BufLocator || loc_pass.src != ev_pkg::XfSrcPbuf ||
          loc_pass.dst != ev_pkg::XfDstPbuf)
        $error("tb_ev_loc: pass outside ev_loc's store");
    end
    if (spad_req_valid) $error("tb_ev_loc: scratchpad access by a pass of ev_loc");
    if (beat_valid) $error("tb_ev_loc: write-stream beat from a pass of ev_loc");
  end

  // ev_rdma's side of the mark port: a mark adds its row to B
  int mark_ready_pct;
  int marked[$];

  always_ff @(posedge clk) mark_ready <= ($urandom_range(99) < mark_ready_pct);

  always_ff @(posedge clk) begin
    if (mark_valid && mark_ready) begin
      if (bad_rows[mark_row]) $error("tb_ev_loc: mark of row %0d already in B", mark_row);
      bad_rows[mark_row] <= 1'b1;
      bad_count <= bad_count + 16'd1;
      marked.push_back(int'(mark_row));
    end
  end

  // Model
  ev_gf gf;
  ev_fft fft;
  int errors;
  int checks;
  longint unsigned last_cycles;
  longint unsigned cycle;

  always_ff @(posedge clk) cycle <= cycle + 1;

  // Cycles per step of ev_loc, for the breakdown of the largest locator
  longint unsigned step_cycles[string];

  always @(posedge clk) begin
    if (loc_busy)
      step_cycles[u_loc.u_ctrl.state_q.name()] = step_cycles[u_loc.u_ctrl.state_q.name()] + 1;
  end

  function automatic int lg_of(int value);
    int lg = 0;
    while ((1 << lg) < value) lg++;
    return lg;
  endfunction

  task automatic run_cmd(ev_pkg::loc_op_e op, int n, int t, int delta_row, int degree,
                         output loc_done_t result);
    longint unsigned start;
    int waited;
    @(negedge clk);
    cmd = '0;
    cmd.op = op;
    cmd.lg_t = 4'(lg_of(t));
    cmd.lg_n = 4'(lg_of(n));
    cmd.n = 16'(n);
    cmd.delta_row = row_t'(delta_row);
    cmd.degree = 16'(degree);
    cmd_valid = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > Timeout) $fatal(1, "tb_ev_loc: watchdog: command %s never taken", op.name());
    end while (!cmd_ready);
    start = cycle;
    @(negedge clk);
    cmd_valid = 1'b0;
    waited = 0;
    while (!done_valid) begin
      @(posedge clk);
      #1;
      waited++;
      if (waited > Timeout) $fatal(1, "tb_ev_loc: command %s timed out", op.name());
    end
    result = done;
    last_cycles = cycle - start;
    @(negedge clk);
    if (loc_busy) begin
      @(negedge clk);
      if (loc_busy) begin
        $error("tb_ev_loc: busy after done");
        errors++;
      end
    end
  endtask

  // Table reads through the two read ports, answered two cycles later
  task automatic read_scale(rows_t rows, output syms_t values);
    @(negedge clk);
    scale_req_valid = 1'b1;
    scale_req_row   = rows;
    @(negedge clk);
    scale_req_valid = 1'b0;
    @(negedge clk);
    values = scale_factor;
  endtask

  task automatic read_forney(rows_t rows, output syms_t values);
    @(negedge clk);
    forney_req_valid = 1'b1;
    forney_req_row   = rows;
    @(negedge clk);
    forney_req_valid = 1'b0;
    @(negedge clk);
    values = forney_factor;
  endtask

  task automatic check_scale(ev_vec_t expected, string what);
    int t = expected.size();
    for (int base = 0; base < t; base += Slots) begin
      rows_t rows;
      syms_t values;
      for (int slot = 0; slot < Slots; slot++)
      rows[slot] = row_t'((base + slot < t) ? base + slot : base);
      read_scale(rows, values);
      for (int slot = 0; slot < Slots && base + slot < t; slot++) begin
        checks++;
        if (values[slot] != sym_t'(expected[base+slot])) begin
          errors++;
          if (errors < 20)
            $display(
                "ERROR %s: scale row %0d is %h, model %h",
                what,
                base + slot,
                values[slot],
                expected[base+slot]
            );
        end
      end
    end
  endtask

  // Bad set helpers
  function automatic void set_bad(bit erased[]);
    bad_rows  = '0;
    bad_count = '0;
    foreach (erased[i]) begin
      if (erased[i]) begin
        bad_rows[i] = 1'b1;
        bad_count++;
      end
    end
  endfunction

  function automatic void random_set(ref bit erased[], input int n, input int count);
    int placed = 0;
    foreach (erased[i]) erased[i] = 0;
    while (placed < count) begin
      int row = $urandom_range(n - 1);
      if (!erased[row]) begin
        erased[row] = 1;
        placed++;
      end
    end
  endfunction

  // LocBuild of one bad set: every coset value, and the Forney table at every position, which
  // holds F_e for a row in B and one elsewhere
  task automatic build_case(int n, int k, bit erased[], string what);
    ev_code code;
    loc_done_t result;
    int t = n - k;
    int positions = 1 << lg_of(n);
    code = new(fft, n, k);
    code.set_erasures(erased);
    set_bad(erased);
    run_cmd(ev_pkg::LocBuild, n, t, 0, 0, result);
    check_scale(code.lambda_coset, what);
    for (int base = 0; base < positions; base += Slots) begin
      rows_t rows;
      syms_t values;
      for (int slot = 0; slot < Slots; slot++) rows[slot] = row_t'(base + slot);
      read_forney(rows, values);
      for (int slot = 0; slot < Slots && base + slot < positions; slot++) begin
        int e = base + slot;
        ev_sym_t expected = (e < n && erased[e]) ? code.forney[e] : ev_sym_t'(1);
        checks++;
        if (values[slot] != sym_t'(expected)) begin
          errors++;
          if (errors < 20)
            $display(
                "ERROR %s: Forney factor of row %0d is %h, model %h",
                what,
                e,
                values[slot],
                expected
            );
        end
      end
    end
    $display("build (%0d, %0d) f = %0d %s: %0d cycles", n, k, code.erased_count, what, last_cycles);
  endtask

  task automatic build_sizes(int n, int k, int counts[$]);
    bit erased[];
    erased = new[n];
    foreach (counts[i]) begin
      random_set(erased, n, counts[i]);
      build_case(n, k, erased, "random");
    end
  endtask

  // Bad rows in one chunk of n - k rows only, so the values of Lambda_B' come from that chunk
  task automatic build_in_chunk(int n, int k, int chunk, int count);
    bit erased[];
    int t = n - k;
    int placed = 0;
    erased = new[n];
    foreach (erased[i]) erased[i] = 0;
    while (placed < count) begin
      int row = chunk * t + $urandom_range(t - 1);
      if (!erased[row]) begin
        erased[row] = 1;
        placed++;
      end
    end
    build_case(n, k, erased, $sformatf("in chunk %0d", chunk));
  endtask

  task automatic build_chunk0(int n, int k);
    bit erased[];
    erased = new[n];
    foreach (erased[i]) erased[i] = (i < n - k);
    build_case(n, k, erased, "chunk 0 erased");
  endtask

  // LocRoots: a locator built by the model from a set of roots, optionally spoiled
  // A bound above n - k (cmd_t) is what VERIFY sends: lg T = lg N, so |B| never passes it
  task automatic roots_case(int n, int k, bit bad[], int roots[$], bit spoil, string what,
                            int cmd_t = 0);
    ev_code code;
    loc_done_t result;
    bit root_set[];
    ev_vec_t coef;
    ev_vec_t padded;
    ev_vec_t values;
    int degree;
    int zeros = 0;
    int pads = 0;
    int fresh[$];
    bit expect_fail;
    int t = (cmd_t > 0) ? cmd_t : n - k;

    code = new(fft, n, k);
    root_set = new[n];
    foreach (root_set[i]) root_set[i] = 0;
    // Roots at padding rows are added to the locator by hand below
    foreach (roots[i]) if (roots[i] < n) root_set[roots[i]] = 1;
    code.set_erasures(root_set);
    degree = code.erased_count;
    coef   = new[code.big_n];
    foreach (coef[i]) coef[i] = (i < code.lambda_coef.size()) ? code.lambda_coef[i] : 0;
    foreach (roots[i]) begin
      if (roots[i] >= n) begin
        // Multiply by (x + omega_p) in the novel basis through the model's transforms
        ev_vec_t v = fft.fft(coef, 0);
        foreach (v[j]) v[j] = gf.mul(v[j], fft.element(j) ^ fft.element(roots[i]));
        coef = fft.ifft(v, 0);
        degree++;
      end
    end
    if (spoil) coef[0] ^= ev_sym_t'($urandom_range(1, (1 << SymWidth) - 1));
    while (degree > 0 && coef[degree] == 0) degree--;

    // Expected verdict from the model's transform and the rules of the root search
    values = fft.fft(coef, 0);
    foreach (values[i]) begin
      if (values[i] == 0) begin
        zeros++;
        if (i >= n) pads++;
        else if (!bad[i]) fresh.push_back(i);
      end
    end
    expect_fail = (zeros != degree) || (pads != 0) || (fresh.size() == 0);
    set_bad(bad);
    expect_fail = expect_fail || (int'(bad_count) + fresh.size() > t);

    marked.delete();
    fork
      begin
        int waited;
        for (int i = 0; i <= degree; i++) begin
          @(negedge clk);
          while ($urandom_range(3) == 0) @(negedge clk);
          kes_coef_valid = 1'b1;
          kes_coef = sym_t'(coef[i]);
          kes_coef_last = (i == degree);
          waited = 0;
          do begin
            @(posedge clk);
            waited++;
            if (waited > Timeout)
              $fatal(1, "tb_ev_loc: watchdog: locator coefficient %0d never taken", i);
          end while (!kes_coef_ready);
          @(negedge clk);
          kes_coef_valid = 1'b0;
        end
      end
      run_cmd(ev_pkg::LocRoots, n, t, 0, degree, result);
    join

    checks += 4;
    if (result.fail != expect_fail || result.roots != 16'(zeros) ||
        (!expect_fail && result.new_roots != 16'(fresh.size()))) begin
      errors++;
      $display("ERROR roots %s: fail %0d roots %0d new %0d, expected fail %0d roots %0d new %0d",
               what, result.fail, result.roots, result.new_roots, expect_fail, zeros, fresh.size());
    end
    if (expect_fail) begin
      if (marked.size() != 0) begin
        errors++;
        $display("ERROR roots %s: %0d marks after a failed check", what, marked.size());
      end
    end else if (marked != fresh) begin
      errors++;
      $display("ERROR roots %s: marked %p, expected %p", what, marked, fresh);
    end
    $display("roots (%0d, %0d) %s: fail %0d, %0d roots, %0d new, %0d cycles", n, k, what,
             result.fail, result.roots, result.new_roots, last_cycles);
  endtask

  task automatic roots_suite(int n, int k);
    bit bad[];
    int roots[$];
    int t = n - k;
    int big_n = 1 << lg_of(n);
    bad = new[n];

    // Accepted: some roots in B, some new
    random_set(bad, n, t / 4);
    roots.delete();
    for (int i = 0; i < n && roots.size() < t / 4; i++)
      if (bad[i]) begin
        roots.push_back(i);
        break;
      end
    while (roots.size() < (t / 4 > 1 ? t / 4 : 1)) begin
      int row = $urandom_range(n - 1);
      if (!bad[row] && !(row inside {roots})) roots.push_back(row);
    end
    roots_case(n, k, bad, roots, 0, "accepted");

    // REPAIR goes on with a LocBuild of the grown bad set
    begin
      bit grown[];
      grown = new[n];
      foreach (grown[i]) grown[i] = bad_rows[i];
      build_case(n, k, grown, "after marks");
    end

    // Wrong root count
    roots_case(n, k, bad, roots, 1, "spoiled locator");

    // Nothing new
    roots.delete();
    foreach (bad[i]) if (bad[i] && roots.size() < 2) roots.push_back(i);
    roots_case(n, k, bad, roots, 0, "nothing new");

    // B past T
    random_set(bad, n, t - 1);
    roots.delete();
    while (roots.size() < 2) begin
      int row = $urandom_range(n - 1);
      if (!bad[row] && !(row inside {roots})) roots.push_back(row);
    end
    roots_case(n, k, bad, roots, 0, "B past T");
    roots_case(n, k, bad, roots, 0, "B past T, bound N", big_n);

    // Padding root
    if (big_n > n) begin
      random_set(bad, n, 1);
      roots.delete();
      roots.push_back(big_n - 1);
      while (roots.size() < 2) begin
        int row = $urandom_range(n - 1);
        if (!bad[row]) roots.push_back(row);
      end
      roots_case(n, k, bad, roots, 0, "padding root");
    end

    // A locator of degree zero has no root
    random_set(bad, n, 0);
    roots.delete();
    roots_case(n, k, bad, roots, 0, "degree zero");
  endtask

  // LocDelta: g_j of a data position
  task automatic delta_case(int n, int k, int j);
    ev_code code;
    loc_done_t result;
    code = new(fft, n, k);
    run_cmd(ev_pkg::LocDelta, n, n - k, j, 0, result);
    check_scale(code.delta_vector(j), $sformatf("delta j = %0d", j));
    $display("delta (%0d, %0d) j = %0d: %0d cycles", n, k, j, last_cycles);
  endtask

  task automatic delta_suite(int n, int k);
    delta_case(n, k, n - k);
    delta_case(n, k, n - 1);
    delta_case(n, k, $urandom_range(n - k, n - 1));
  endtask

  // Tests
  task automatic test_build();
    int t;
    build_sizes(2, 1, '{0, 1, 1});
    build_sizes(4, 2, '{0, 1, 2, 2});
    build_sizes(16, 8, '{0, 1, 2, 3, 4, 5, 6, 7, 8});
    build_chunk0(16, 8);
    build_in_chunk(16, 8, 1, 8);
    build_in_chunk(16, 8, 1, 3);
    build_sizes(24, 16, '{1, 5, 8});
    build_sizes(12, 8, '{3, 4});
    if (LgNMax >= 6) begin
      build_sizes(64, 32, '{0, 1, 2, 9, 17, 31, 32});
      build_chunk0(64, 32);
      build_in_chunk(64, 32, 1, 9);
    end
    if (LgNMax >= 7) begin
      build_sizes(128, 64, '{33, 64});
      build_sizes(100, 68, '{20, 32});
      build_in_chunk(100, 68, 2, 20);
    end
    if (LgNMax >= 10) begin
      build_sizes(1024, 960, '{1, 17, 63, 64});
      build_chunk0(1024, 960);
      build_in_chunk(1024, 960, 7, 40);
      build_in_chunk(1024, 960, 15, 64);
    end
  endtask

  task automatic test_big();
    bit erased[];
    if (LgNMax < 12) begin
      $display("big: (4096, 2048) needs lg N of 12, this build has %0d", LgNMax);
      return;
    end
    step_cycles.delete();
    build_chunk0(4096, 2048);
    $display("perf: locator of (4096, 2048) with 2048 erased: %0d cycles, %0d passes", last_cycles,
             passes);
    foreach (step_cycles[name]) $display("perf: step %s %0d cycles", name, step_cycles[name]);
    erased = new[4096];
    random_set(erased, 4096, 1500);
    build_case(4096, 2048, erased, "random");
  endtask

  task automatic test_roots();
    roots_suite(16, 8);
    roots_suite(24, 16);
    if (LgNMax >= 6) roots_suite(48, 32);
    if (LgNMax >= 7) roots_suite(128, 64);
    if (LgNMax >= 10) roots_suite(1000, 936);
  endtask

  task automatic test_delta();
    delta_suite(2, 1);
    delta_suite(4, 2);
    delta_suite(16, 8);
    delta_suite(24, 16);
    if (LgNMax >= 7) delta_suite(128, 96);
    if (LgNMax >= 10) delta_suite(1024, 960);
  endtask

  // Random codes and commands: n from N/2 + 1 to N, any T with 2T <= n
  task automatic test_random();
    int top = (LgNMax < 10) ? LgNMax : 10;
    for (int round = 0; round < 40; round++) begin
      int lg_n = $urandom_range(2, top);
      int n = $urandom_range((1 << (lg_n - 1)) + 1, 1 << lg_n);
      int r = $urandom_range(0, lg_n - 1);
      int k;
      int pick = $urandom_range(99);
      while ((2 << r) > n) r--;
      k = n - (1 << r);
      gate_pct = $urandom_range(30, 100);
      mark_ready_pct = $urandom_range(20, 100);
      if (pick < 60) begin
        bit erased[];
        erased = new[n];
        random_set(erased, n, $urandom_range(0, n - k));
        build_case(n, k, erased, "random code");
      end else if (pick < 80) begin
        delta_case(n, k, $urandom_range(n - k, n - 1));
      end else begin
        bit bad[];
        int roots[$];
        int fresh = $urandom_range(1, ((n - k) / 2 > 1) ? (n - k) / 2 : 1);
        bad = new[n];
        random_set(bad, n, $urandom_range(0, (n - k) / 2));
        while (roots.size() < fresh) begin
          int row = $urandom_range(n - 1);
          if (!(row inside {roots})) roots.push_back(row);
        end
        roots_case(n, k, bad, roots, ($urandom_range(3) == 0), "random code");
      end
    end
  endtask

  // Reset in the middle of a command, then whole commands again
  task automatic test_reset();
    int n = (LgNMax >= 10) ? 1024 : 64;
    int k = (LgNMax >= 10) ? 960 : 32;
    bit erased[];
    erased = new[n];
    for (int round = 0; round < 4; round++) begin
      int delay = $urandom_range(20, 1500);
      int waited;
      random_set(erased, n, n - k);
      set_bad(erased);
      @(negedge clk);
      cmd = '0;
      cmd.op = ev_pkg::LocBuild;
      cmd.lg_t = 4'(lg_of(n - k));
      cmd.lg_n = 4'(lg_of(n));
      cmd.n = 16'(n);
      cmd_valid = 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        if (waited > Timeout) $fatal(1, "tb_ev_loc: watchdog: build before the reset never taken");
      end while (!cmd_ready);
      @(negedge clk);
      cmd_valid = 1'b0;
      repeat (delay) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      checks++;
      if (loc_busy || done_valid || loc_pass_valid || mark_valid || kes_coef_ready) begin
        errors++;
        $display("ERROR reset: outputs active during reset");
      end
      rst_n = 1'b1;
      repeat (2) @(negedge clk);
      random_set(erased, n, $urandom_range(1, n - k));
      build_case(n, k, erased, $sformatf("after a reset at %0d cycles", delay));
    end
    delta_case(n, k, n - 1);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "build";
    gf = new(SymWidth);
    fft = new(gf);
    errors = 0;
    checks = 0;
    passes = 0;
    cycle = 0;
    gate_pct = 70;
    mark_ready_pct = 60;
    cmd_valid = 1'b0;
    cmd = '0;
    bad_rows = '0;
    bad_count = '0;
    scale_req_valid = 1'b0;
    scale_req_row = '0;
    forney_req_valid = 1'b0;
    forney_req_row = '0;
    kes_coef_valid = 1'b0;
    kes_coef = '0;
    kes_coef_last = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    case (test)
      "build":  test_build();
      "big": begin
        gate_pct = 100;
        test_big();
      end
      "roots":  test_roots();
      "delta":  test_delta();
      "reset":  test_reset();
      "random": test_random();
      default:  $fatal(1, "tb_ev_loc: no test %s", test);
    endcase

    repeat (10) @(posedge clk);
    if (errors == 0 && checks > 0) $display("PASS tb_ev_loc %s: %0d checks", test, checks);
    else $display("FAIL tb_ev_loc %s: %0d errors in %0d checks", test, errors, checks);
    $finish;
  end

endmodule
