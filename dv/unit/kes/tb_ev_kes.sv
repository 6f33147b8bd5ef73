// ev_kes unit testbench: the solver with the real ev_xform and ev_twid behind a forwarder, fed
// with Omega_B of model codewords and checked against the reference model's solver

`include "ev_typedef.svh"

module tb_ev_kes #(
    parameter int unsigned SymWidth = 16,
    parameter int unsigned Lanes = 16,
    parameter int unsigned LgNMax = 12
);

  import ev_model_pkg::*;

  localparam int unsigned HalfSymbols = ((2 * Lanes) << LgNMax) > 131072 ? ((2 * Lanes) << LgNMax) : 131072;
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
  localparam longint unsigned SolveTimeout = 4_000_000;

  `EV_TYPEDEF_ALL(Cfg)

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Solver
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  kes_cmd_t cmd = '0;
  logic stop = 1'b0;
  logic coef_valid = 1'b0;
  logic coef_ready;
  sym_t coef = '0;
  logic coef_last = 1'b0;
  logic done_valid;
  kes_done_t done;
  logic kes_pass_valid;
  logic kes_pass_ready;
  pass_t kes_pass;
  logic kes_pass_done_valid;
  pass_done_t kes_pass_done;
  logic kes_buf_req_valid;
  arr_req_t kes_buf_req;
  arr_rsp_t kes_buf_rsp;
  logic loc_valid;
  logic loc_ready = 1'b0;
  sym_t loc_coef;
  logic loc_last;
  logic kes_busy;

  ev_kes #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t),
      .kes_cmd_t(kes_cmd_t),
      .kes_done_t(kes_done_t)
  ) u_kes (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cmd_valid_i(cmd_valid),
      .cmd_ready_o(cmd_ready),
      .cmd_i(cmd),
      .stop_i(stop),
      .coef_valid_i(coef_valid),
      .coef_ready_o(coef_ready),
      .coef_i(coef),
      .coef_last_i(coef_last),
      .done_valid_o(done_valid),
      .done_o(done),
      .pass_valid_o(kes_pass_valid),
      .pass_ready_i(kes_pass_ready),
      .pass_o(kes_pass),
      .pass_done_valid_i(kes_pass_done_valid),
      .pass_done_i(kes_pass_done),
      .buf_req_valid_i(kes_buf_req_valid),
      .buf_req_i(kes_buf_req),
      .buf_rsp_o(kes_buf_rsp),
      .loc_coef_valid_o(loc_valid),
      .loc_coef_ready_i(loc_ready),
      .loc_coef_o(loc_coef),
      .loc_coef_last_o(loc_last),
      .busy_o(kes_busy)
  );

  // Butterfly array, factor generator and forwarder
  logic xf_pass_valid;
  logic xf_pass_ready;
  pass_t xf_pass;
  logic xf_pass_done_valid;
  pass_done_t xf_pass_done;
  logic xf_spad_req_valid;
  arr_req_t xf_spad_req;
  logic xf_pbuf_req_valid;
  arr_req_t xf_pbuf_req;
  arr_rsp_t xf_pbuf_rsp;
  logic twid_req_valid;
  twid_req_t twid_req;
  twid_rsp_t twid_rsp;
  logic scale_req_valid;
  row_t [ev_pkg::AccessSlots-1:0] scale_req_row;
  logic beat_valid;
  row_beat_t beat;
  logic xf_busy;
  logic stray;
  logic grant;

  bit random_grant = 1'b1;
  bit hold_grant = 1'b0;
  logic grant_random = 1'b1;

  always @(negedge clk) grant_random <= !random_grant || ($urandom_range(3) != 0);
  assign grant = !hold_grant && grant_random;

  ev_xform #(
      .Cfg(Cfg),
      .BufReadLatency(ev_pkg::SpadReadLatency + ev_pkg::BufReqLatency + ev_pkg::BufRspLatency),
      .BufWriteLatency(ev_pkg::SpadWriteLatency + ev_pkg::BufReqLatency),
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
      .pass_i(xf_pass),
      .pass_done_valid_o(xf_pass_done_valid),
      .pass_done_o(xf_pass_done),
      .spad_req_valid_o(xf_spad_req_valid),
      .spad_req_o(xf_spad_req),
      .spad_rsp_i('0),
      .pbuf_req_valid_o(xf_pbuf_req_valid),
      .pbuf_req_o(xf_pbuf_req),
      .pbuf_rsp_i(xf_pbuf_rsp),
      .twid_req_valid_o(twid_req_valid),
      .twid_req_o(twid_req),
      .twid_rsp_i(twid_rsp),
      .scale_req_valid_o(scale_req_valid),
      .scale_req_row_o(scale_req_row),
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

  tb_kes_fwd #(
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t)
  ) u_fwd (
      .clk_i(clk),
      .rst_ni(rst_n),
      .grant_i(grant),
      .kes_pass_valid_i(kes_pass_valid),
      .kes_pass_ready_o(kes_pass_ready),
      .kes_pass_i(kes_pass),
      .kes_pass_done_valid_o(kes_pass_done_valid),
      .kes_pass_done_o(kes_pass_done),
      .xf_pass_valid_o(xf_pass_valid),
      .xf_pass_ready_i(xf_pass_ready),
      .xf_pass_o(xf_pass),
      .xf_pass_done_valid_i(xf_pass_done_valid),
      .xf_pass_done_i(xf_pass_done),
      .xf_buf_req_valid_i(xf_pbuf_req_valid),
      .xf_buf_req_i(xf_pbuf_req),
      .xf_buf_rsp_o(xf_pbuf_rsp),
      .kes_buf_req_valid_o(kes_buf_req_valid),
      .kes_buf_req_o(kes_buf_req),
      .kes_buf_rsp_i(kes_buf_rsp),
      .stray_o(stray)
  );

  // Port rules the units must keep in this set-up
  int errors = 0;
  longint unsigned cycle = 0;
  longint unsigned xform_cycles = 0;
  int passes = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (stray) begin
        $display("ERROR: buffer-port access outside a solver pass at cycle %0d", cycle);
        errors++;
      end
      if (xf_spad_req_valid || beat_valid || scale_req_valid) begin
        $display("ERROR: solver pass touched the scratchpad, write stream or scale port");
        errors++;
      end
      if (xf_pass_valid && xf_pass_ready) passes++;
      if (xf_busy) xform_cycles <= xform_cycles + 1;
    end
  end

  // Events that a stop is timed against, and the stop rules at the port
  int dones = 0;
  bit last_done_fail = 1'b0;
  longint unsigned done_cycle = 0;
  longint unsigned pass_done_cycle = 0;
  longint unsigned coef_last_cycle = 0;
  logic kes_pass_valid_q = 1'b0;
  logic kes_pass_taken_q = 1'b0;
  logic stop_q = 1'b0;
  int stopped_waiting = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (done_valid) begin
        dones++;
        done_cycle = cycle;
        last_done_fail = done.fail;
      end
      if (kes_pass_done_valid) pass_done_cycle = cycle;
      if (coef_valid && coef_ready && coef_last) coef_last_cycle = cycle;
      if (kes_pass_valid_q && !kes_pass_taken_q && !kes_pass_valid) begin
        $display("ERROR: pass request withdrawn before it was taken at cycle %0d", cycle);
        errors++;
      end
      if (stop && kes_pass_valid && !kes_pass_ready) stopped_waiting++;
      // The unit sees the stop a cycle late, so a request may still rise in its first cycle
      if (stop && stop_q && kes_pass_valid && !kes_pass_valid_q) begin
        $display("ERROR: pass request raised after the first cycle of stop_i at cycle %0d", cycle);
        errors++;
      end
      // The ready is a register, so it falls in the second cycle of a stop
      if (stop && stop_q && cmd_ready) begin
        $display("ERROR: command ready in the second cycle of stop_i at cycle %0d", cycle);
        errors++;
      end
    end
    stop_q <= stop;
    kes_pass_valid_q <= kes_pass_valid;
    kes_pass_taken_q <= kes_pass_valid && kes_pass_ready;
  end

  // Reference model
  ev_gf gf;
  ev_fft fft;
  ev_kes model;
  int seed = 1;
  string test_name;
  int solves = 0;
  int within_solves = 0;
  int beyond_fail = 0;
  int beyond_ok = 0;

  function automatic ev_sym_t random_symbol();
    return ev_sym_t'($urandom) & ev_sym_t'((1 << SymWidth) - 1);
  endfunction

  function automatic ev_sym_t random_nonzero();
    ev_sym_t value;
    do value = random_symbol(); while (value == 0);
    return value;
  endfunction

  // Hooks of run_solve for the stop test: stop_i high for idle_stop cycles while the command
  // waits (raised a cycle ahead of it, so that the ready has fallen), and stop_i raised after
  // stream_stop_at locator coefficients
  int idle_stop = 0;
  int stream_stop_at = -1;

  // Random r_0 of exactly the given degree, zero above it
  function automatic ev_vec_t random_poly(int size, int degree);
    ev_vec_t poly = new[size];
    foreach (poly[i])
    poly[i] = (i < degree) ? random_symbol() : (i == degree) ? random_nonzero() : '0;
    return poly;
  endfunction

  // Cycle watchdog of every wait on the solver. The bound is a few times the longest legal
  // solve at the T of the case: at most T steps of about 13 T lg T / Lanes cycles each (the
  // perf test's T = 256 solve of 128 errors takes 213,501 cycles at 16 lanes), plus a fixed
  // allowance for the pipeline and the port handshakes of a small T.
  longint unsigned wait_limit = 20_000;

  function automatic longint unsigned solve_limit(int t);
    longint unsigned lg = 1;
    while ((1 << lg) < t) lg++;
    return 20_000 + 32 * longint'(t) * longint'(t) * lg / Lanes;
  endfunction

  task automatic watchdog(input string what, input longint unsigned since);
    if (cycle - since > wait_limit) begin
      $display("ERROR: %s: watchdog: %s within %0d cycles", test_name, what, wait_limit);
      $display("FAIL tb_ev_kes %s: %0d errors", test_name, errors + 1);
      $finish;
    end
  endtask

  // Drive one solve and collect the result
  task automatic run_solve(input ev_vec_t omega, input int lg_t, input int lg_n, input int erasures,
                           output bit fail, output int degree, output ev_vec_t locator,
                           output longint unsigned cycles);
    int t = 1 << lg_t;
    longint unsigned start;
    ev_sym_t collected[$];
    bit finished = 0;
    int dones_before = dones;
    longint unsigned since;

    wait_limit = solve_limit(t);
    @(negedge clk);
    if (idle_stop > 0) begin
      stop = 1'b1;
      @(negedge clk);
    end
    cmd_valid = 1'b1;
    cmd = '0;
    cmd.lg_t = 4'(lg_t);
    cmd.lg_n = 4'(lg_n);
    cmd.erasures = 16'(erasures);
    if (idle_stop > 0) begin
      repeat (idle_stop) @(negedge clk);
      stop = 1'b0;
      if (dones != dones_before || kes_busy) begin
        $display("ERROR: %s: stop while idle started something", test_name);
        errors++;
      end
    end
    since = cycle;
    do begin
      @(posedge clk);
      watchdog("no command ready", since);
    end while (!cmd_ready);
    start = cycle;
    @(negedge clk);
    cmd_valid = 1'b0;

    // r_0, with random gaps
    for (int i = 0; i < t; i++) begin
      while (random_grant && $urandom_range(3) == 0) @(negedge clk);
      coef_valid = 1'b1;
      coef = sym_t'(omega[i]);
      coef_last = (i == t - 1);
      since = cycle;
      do begin
        @(posedge clk);
        watchdog($sformatf("coefficient %0d of r_0 not taken", i), since);
      end while (!coef_ready);
      @(negedge clk);
      coef_valid = 1'b0;
      coef_last  = 1'b0;
    end

    // Done, then the locator stream under backpressure
    since = cycle;
    while (!done_valid) begin
      @(posedge clk);
      watchdog("no done", since);
      if (cycle - start > SolveTimeout) begin
        $display("ERROR: %s: no done within %0d cycles", test_name, SolveTimeout);
        errors++;
        fail = 1;
        degree = -1;
        locator = new[0];
        cycles = cycle - start;
        return;
      end
      #1;
    end
    cycles = cycle - start;
    fail   = done.fail;
    degree = int'(done.degree);
    @(negedge clk);
    if (!fail) begin
      bit in_done_cycle = 1;
      since = cycle;
      while (!finished) begin
        loc_ready = ($urandom_range(3) != 0);
        // Raised from the first cycle after the done at the earliest, as ev_seq's register would
        if (!in_done_cycle && collected.size() == stream_stop_at) stop = 1'b1;
        in_done_cycle = 0;
        @(posedge clk);
        if (loc_valid && loc_ready) begin
          collected.push_back(ev_sym_t'(loc_coef));
          finished = loc_last;
        end
        watchdog("no last locator coefficient", since);
        if (cycle - start > SolveTimeout + 10000) begin
          $display("ERROR: %s: locator stream did not end", test_name);
          errors++;
          break;
        end
        @(negedge clk);
      end
      loc_ready = 1'b0;
      // A stop during the stream lets it end, and no second done follows
      if (stop) begin
        repeat (3) @(negedge clk);
        if (kes_busy || dones != dones_before + 1) begin
          $display("ERROR: %s: busy or a second done after a stream with stop_i high", test_name);
          errors++;
        end
        stop = 1'b0;
      end
    end
    locator = new[collected.size()];
    foreach (collected[i]) locator[i] = collected[i];
    since = cycle;
    while (kes_busy) begin
      @(posedge clk);
      watchdog("busy still high after the solve", since);
    end
    @(negedge clk);
  endtask

  // One column: f erasures, e errors outside them, checked against the model solver, and
  // within the bound the roots of the result must be exactly the errors
  task automatic run_case(input int n, input int k, input int erasures, input int errors_count,
                          input bit timed = 0);
    ev_code code = new(fft, n, k);
    ev_vec_t data = new[k];
    ev_vec_t column;
    ev_vec_t omega;
    bit erased[];
    bit wrong[];
    int placed;
    ev_solve_result expected;
    bit fail;
    int degree;
    ev_vec_t locator;
    longint unsigned cycles;
    bit in_bound;
    string label;
    longint unsigned xform_start;

    foreach (data[i]) data[i] = random_symbol();
    column = code.encode(data);
    erased = new[n];
    wrong  = new[n];
    placed = 0;
    while (placed < erasures) begin
      int position = $urandom_range(n - 1);
      if (!erased[position]) begin
        erased[position] = 1;
        placed++;
      end
    end
    placed = 0;
    while (placed < errors_count) begin
      int position = $urandom_range(n - 1);
      if (!erased[position] && !wrong[position]) begin
        wrong[position] = 1;
        column[position] ^= random_nonzero();
        placed++;
      end
    end
    code.set_erasures(erased);
    omega = code.omega(column);
    in_bound = (2 * errors_count + erasures <= code.t);
    label = $sformatf("(%0d, %0d) f=%0d e=%0d", n, k, erasures, errors_count);

    fft.reset_counts();
    expected = model.solve_key_equation(omega, erasures, code.beta_star);
    xform_start = xform_cycles;
    run_solve(omega, code.r, code.lg_big_n, erasures, fail, degree, locator, cycles);
    solves++;

    // Same verdict and, on success, the same Bezout factor as the model
    if (fail != (expected.status == EV_SOLVE_INCONSISTENT)) begin
      $display("ERROR: %s: fail %0b, model status %s", label, fail, expected.status.name());
      errors++;
    end else if (!fail) begin
      ev_vec_t model_locator = ev_kes::trim(expected.locator);
      if (degree != ev_kes::degree(model_locator) || locator.size() != degree + 1) begin
        $display("ERROR: %s: degree %0d with %0d coefficients, model degree %0d", label, degree,
                 locator.size(), ev_kes::degree(model_locator));
        errors++;
      end else begin
        foreach (locator[i]) begin
          if (locator[i] != model_locator[i]) begin
            $display("ERROR: %s: coefficient %0d is %h, model %h", label, i, locator[i],
                     model_locator[i]);
            errors++;
            break;
          end
        end
      end
    end

    // Within the bound: success, degree e and roots exactly at the errors
    if (in_bound) begin
      within_solves++;
      if (fail) begin
        $display("ERROR: %s: solve failed within the bound", label);
        errors++;
      end else if (degree != errors_count) begin
        $display("ERROR: %s: degree %0d within the bound", label, degree);
        errors++;
      end else begin
        ev_vec_t padded = new[code.big_n];
        ev_vec_t values;
        foreach (padded[i]) padded[i] = (i < locator.size()) ? locator[i] : '0;
        values = fft.fft(padded, 0);
        foreach (values[i]) begin
          if ((values[i] == 0) != (i < n && wrong[i])) begin
            $display("ERROR: %s: position %0d root %0b, error %0b", label, i, values[i] == 0,
                     i < n && wrong[i]);
            errors++;
            break;
          end
        end
      end
    end else if (fail) beyond_fail++;
    else beyond_ok++;

    if (timed) begin
      $display("%s%s", $sformatf("perf: T=%0d e=%0d f=%0d steps=%0d cycles=%0d", code.t,
                                 errors_count, erasures, expected.steps, cycles),
               $sformatf(" model=%0d at 16 and %0d at %0d butterflies per cycle xform_busy=%0d",
                         expected.butterflies / 16, expected.butterflies / Lanes, Lanes,
                         xform_cycles - xform_start));
    end
  endtask

  // Stop of a solve in progress. The stop rises on the entry into a controller phase, while a
  // pass is in flight, or while a pass request waits for the grant, and stays high until the
  // done, as ev_seq drives it. The r_0 column is always sent in full, as ev_seq sends it.
  typedef enum int {
    StopAtPhase,
    StopInPass,
    StopPending,
    StopWithCommand
  } stop_kind_e;

  localparam int StopBound = 64;
  localparam int PhaseCount = 28;
  // Controller phases in the order of ev_kes_ctrl's phase_e
  string phase_names[PhaseCount] = '{
      "idle",
      "clear",
      "init_a",
      "init_t",
      "load",
      "check",
      "lambda",
      "mu",
      "first_fwd",
      "newton_mul",
      "newton_inv",
      "newton_shift",
      "newton_fwd",
      "quot_mul",
      "quot_inv",
      "quot_shift",
      "quot_fwd",
      "update_r",
      "update_t",
      "final_inv",
      "add_t",
      "copy_t",
      "move_t",
      "rotate",
      "done",
      "stream",
      "stop",
      "peek"
  };
  int stop_phase_hits[PhaseCount];
  int stop_in_pass = 0;
  int stop_pending = 0;
  int stop_mid_column = 0;
  int stop_before_column = 0;
  int stop_with_command = 0;
  longint unsigned stop_worst = 0;

  function automatic int ctrl_phase();
    return int'(u_kes.u_ctrl.phase_q);
  endfunction

  task automatic run_stop_case(input int n, input int k, input int erasures, input int errors_count,
                               input stop_kind_e kind, input int target, input int skip,
                               input int offset, input int gap = 0);
    ev_code code = new(fft, n, k);
    ev_vec_t data = new[k];
    ev_vec_t column;
    ev_vec_t omega;
    bit erased[];
    int placed;
    int t;
    int dones_before;
    int passes_before;
    int coefs_taken;
    int coefs_at_stop;
    int waiting_before;
    int phase_at_stop;
    bit stopped;
    bit column_started;
    longint unsigned stop_cycle;
    longint unsigned reference;
    longint unsigned latency;
    longint unsigned since;
    string label;

    foreach (data[i]) data[i] = random_symbol();
    column = code.encode(data);
    erased = new[n];
    placed = 0;
    while (placed < erasures) begin
      int position = $urandom_range(n - 1);
      if (!erased[position]) begin
        erased[position] = 1;
        placed++;
      end
    end
    placed = 0;
    while (placed < errors_count) begin
      int position = $urandom_range(n - 1);
      if (!erased[position]) begin
        column[position] ^= random_nonzero();
        placed++;
      end
    end
    code.set_erasures(erased);
    omega = code.omega(column);
    t = code.t;
    if (gap > 0) omega = random_poly(t, t - gap);
    label = $sformatf(
        "stop (%0d, %0d) f=%0d e=%0d kind %s target %0d skip %0d offset %0d",
        n,
        k,
        erasures,
        errors_count,
        kind.name(),
        target,
        skip,
        offset
    );

    @(negedge clk);
    cmd_valid = 1'b1;
    cmd = '0;
    cmd.lg_t = 4'(code.r);
    cmd.lg_n = 4'(code.lg_big_n);
    cmd.erasures = 16'(erasures);
    dones_before = dones;
    passes_before = passes;
    coefs_taken = 0;
    coefs_at_stop = 0;
    waiting_before = stopped_waiting;
    stopped = 0;
    stop_cycle = 0;
    phase_at_stop = -1;
    column_started = 0;
    wait_limit = solve_limit(t);
    // The stop rises with a command that the registered ready still takes
    if (kind == StopWithCommand) begin
      if (!cmd_ready) begin
        $display("ERROR: %s: not ready before the stop", label);
        errors++;
      end
      stop = 1'b1;
      stopped = 1;
      stop_cycle = cycle;
      phase_at_stop = ctrl_phase();
    end
    since = cycle;
    do begin
      @(posedge clk);
      watchdog($sformatf("%s: no command ready", label), since);
    end while (!cmd_ready);
    if (kind == StopWithCommand && cycle != stop_cycle) begin
      $display("ERROR: %s: command not taken in the first cycle of the stop", label);
      errors++;
    end
    @(negedge clk);
    cmd_valid = 1'b0;

    fork
      // The whole column, with random gaps, whatever happens to the solve
      begin
        for (int i = 0; i < t; i++) begin
          longint unsigned offered;
          while ($urandom_range(3) == 0) @(negedge clk);
          coef_valid = 1'b1;
          coef = sym_t'(omega[i]);
          coef_last = (i == t - 1);
          offered = cycle;
          do begin
            @(posedge clk);
            watchdog($sformatf("%s: coefficient %0d of r_0 not taken", label, i), offered);
          end while (!coef_ready);
          coefs_taken++;
          @(negedge clk);
          coef_valid = 1'b0;
          coef_last  = 1'b0;
        end
      end
      // The stop, held until the done
      begin
        int entries = 0;
        int previous = 0;
        bit armed = 0;
        longint unsigned started = cycle;
        while (!stopped && dones == dones_before) begin
          @(negedge clk);
          watchdog($sformatf("%s: neither the stop condition nor a done", label), started);
          case (kind)
            StopAtPhase: begin
              if (ctrl_phase() == target && previous != target) begin
                if (entries == skip) armed = 1;
                entries++;
              end
              previous = ctrl_phase();
              if (armed) begin
                if (offset == 0) stopped = 1;
                else offset--;
              end
            end
            StopInPass: begin
              if (passes - passes_before > skip && u_fwd.held_q) stopped = 1;
            end
            default: begin
              // The request must have been up at a clock edge already
              if (hold_grant && kes_pass_valid && kes_pass_valid_q) stopped = 1;
              if (passes - passes_before >= skip) hold_grant = 1'b1;
            end
          endcase
          if (stopped) begin
            stop = 1'b1;
            stop_cycle = cycle;
            phase_at_stop = ctrl_phase();
            coefs_at_stop = coefs_taken;
            column_started = (coefs_taken > 0);
          end
        end
        // A waiting request stays up while the grant is held back (checked by the monitor)
        if (stopped && kind == StopPending) begin
          repeat (30) @(negedge clk);
          if (stopped_waiting - waiting_before < 30) begin
            $display("ERROR: %s: request waiting under the stop in %0d cycles of 30", label,
                     stopped_waiting - waiting_before);
            errors++;
          end
          hold_grant = 1'b0;
        end
        started = cycle;
        while (dones == dones_before) begin
          @(negedge clk);
          watchdog($sformatf("%s: no done after the stop", label), started);
          if (cycle - stop_cycle > SolveTimeout) begin
            $display("ERROR: %s: no done after the stop", label);
            errors++;
            break;
          end
        end
        stop = 1'b0;
        hold_grant = 1'b0;
      end
    join

    if (!stopped) begin
      $display("ERROR: %s: solve ended before the stop condition", label);
      errors++;
      if (!last_done_fail) begin
        bit finished = 0;
        since = cycle;
        while (!finished) begin
          loc_ready = 1'b1;
          @(posedge clk);
          watchdog($sformatf("%s: no last locator coefficient", label), since);
          finished = loc_valid && loc_last;
          @(negedge clk);
        end
        loc_ready = 1'b0;
      end
    end else begin
      // One done with a fail, bounded after the last of the stop, the pass in flight and the
      // column; then idle, no locator stream, and ready once the stop is low
      reference = stop_cycle;
      if (pass_done_cycle > reference) reference = pass_done_cycle;
      if (coef_last_cycle > reference) reference = coef_last_cycle;
      latency = done_cycle - reference;
      if (latency > stop_worst) stop_worst = latency;
      if (!last_done_fail) begin
        $display("ERROR: %s: done without a fail after the stop", label);
        errors++;
      end
      if (latency > StopBound) begin
        $display("ERROR: %s: done %0d cycles after the stop, pass and column", label, latency);
        errors++;
      end
      repeat (20) begin
        @(negedge clk);
        if (loc_valid || kes_busy || !cmd_ready) begin
          $display("ERROR: %s: stream, busy or not ready after a stopped solve", label);
          errors++;
          break;
        end
      end
      if (dones != dones_before + 1) begin
        $display("ERROR: %s: %0d dones", label, dones - dones_before);
        errors++;
      end
      if (phase_at_stop >= 0) stop_phase_hits[phase_at_stop]++;
      if (kind == StopInPass) stop_in_pass++;
      if (kind == StopPending) stop_pending++;
      if (kind == StopWithCommand) stop_with_command++;
      if (phase_at_stop == 4 && coefs_at_stop > 0 && coefs_at_stop < t) stop_mid_column++;
      if (!column_started) stop_before_column++;
      $display("%s%s", $sformatf("stop: %s in phase %s, %0d of %0d coefficients taken,",
                                 kind.name(), phase_names[phase_at_stop], coefs_at_stop, t),
               $sformatf(" done %0d cycles after the stop and %0d after the last pass or column",
                         done_cycle - stop_cycle, latency));
    end
    solves++;
  endtask

  // A random r_0 whose degree is T - gap, so that the first step has a quotient of degree gap
  // and takes Newton steps. Compared with the model's solver only.
  task automatic run_poly_case(input int n, input int k, input int erasures, input int gap);
    ev_code code = new(fft, n, k);
    ev_vec_t omega = random_poly(code.t, code.t - gap);
    ev_solve_result expected;
    bit fail;
    int degree;
    ev_vec_t locator;
    longint unsigned cycles;
    string label = $sformatf("r_0 of degree T - %0d, (%0d, %0d) f=%0d", gap, n, k, erasures);

    expected = model.solve_key_equation(omega, erasures, code.beta_star);
    run_solve(omega, code.r, code.lg_big_n, erasures, fail, degree, locator, cycles);
    solves++;
    if (fail != (expected.status == EV_SOLVE_INCONSISTENT)) begin
      $display("ERROR: %s: fail %0b, model status %s", label, fail, expected.status.name());
      errors++;
    end else if (!fail) begin
      ev_vec_t model_locator = ev_kes::trim(expected.locator);
      if (degree != ev_kes::degree(model_locator) || locator.size() != degree + 1) begin
        $display("ERROR: %s: degree %0d, model degree %0d", label, degree, ev_kes::degree(
                 model_locator));
        errors++;
      end else begin
        foreach (locator[i]) begin
          if (locator[i] != model_locator[i]) begin
            $display("ERROR: %s: coefficient %0d is %h, model %h", label, i, locator[i],
                     model_locator[i]);
            errors++;
            break;
          end
        end
      end
    end
    if (fail) beyond_fail++;
    else beyond_ok++;
  endtask

  // VERIFY location: the syndrome itself, or its top 256 coefficients above T = 256, with no
  // erasures, must locate exactly the errors within min(T, 256) / 2
  task automatic run_verify_case(input int n, input int k, input int errors_count);
    ev_code code = new(fft, n, k);
    ev_repair repair = new(code);
    ev_vec_t data = new[k];
    ev_vec_t column;
    ev_vec_t top;
    bit wrong[];
    int placed = 0;
    int lg_t;
    ev_solve_result expected;
    bit fail;
    int degree;
    ev_vec_t locator;
    longint unsigned cycles;
    string label;

    foreach (data[i]) data[i] = random_symbol();
    column = code.encode(data);
    wrong  = new[n];
    while (placed < errors_count) begin
      int position = $urandom_range(n - 1);
      if (!wrong[position]) begin
        wrong[position] = 1;
        column[position] ^= random_nonzero();
        placed++;
      end
    end
    top = repair.location_syndrome(code.syndrome(column));
    lg_t = ev_fft::log2_exact(top.size());
    label = $sformatf("verify (%0d, %0d) e=%0d", n, k, errors_count);

    expected = model.solve_key_equation(top, 0, code.beta_star);
    run_solve(top, lg_t, code.lg_big_n, 0, fail, degree, locator, cycles);
    solves++;
    within_solves++;
    if (fail || expected.status != EV_SOLVE_OK || degree != errors_count ||
        locator.size() != degree + 1) begin
      $display("ERROR: %s: fail %0b, degree %0d, model status %s", label, fail, degree,
               expected.status.name());
      errors++;
    end else begin
      ev_vec_t padded = new[code.big_n];
      ev_vec_t values;
      ev_vec_t model_locator = ev_kes::trim(expected.locator);
      foreach (locator[i]) begin
        if (locator[i] != model_locator[i]) begin
          $display("ERROR: %s: coefficient %0d differs from the model", label, i);
          errors++;
          break;
        end
      end
      foreach (padded[i]) padded[i] = (i < locator.size()) ? locator[i] : '0;
      values = fft.fft(padded, 0);
      foreach (values[i]) begin
        if ((values[i] == 0) != (i < n && wrong[i])) begin
          $display("ERROR: %s: position %0d root %0b, error %0b", label, i, values[i] == 0,
                   i < n && wrong[i]);
          errors++;
          break;
        end
      end
    end
  endtask

  // Random cases of one code: e = 0, e at the bound, random within, and beyond. At least
  // least_erasures rows are erased, and with none required every fourth case has no erasure.
  task automatic run_code(input int n, input int k, input int count, input int beyond,
                          input int least_erasures = 0);
    int t = n - k;
    for (int i = 0; i < count; i++) begin
      int erasures = (i % 4 == 0 && least_erasures == 0) ? 0 : $urandom_range(t, least_erasures);
      int most = (t - erasures) / 2;
      int errors_count;
      case (i % 3)
        0: errors_count = most;
        1: errors_count = 0;
        default: errors_count = $urandom_range(most);
      endcase
      run_case(n, k, erasures, errors_count);
    end
    for (int i = 0; i < beyond; i++) begin
      int erasures = (i % 2 == 0) ? least_erasures : $urandom_range(t - 1, least_erasures);
      int most = (t - erasures) / 2;
      int errors_count = most + 1 + $urandom_range(2);
      if (erasures + errors_count > n) errors_count = n - erasures;
      run_case(n, k, erasures, errors_count);
    end
  endtask

  int gap_list[] = '{2, 3, 4, 5, 8, 9, 16, 17};

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    gf = new(SymWidth);
    fft = new(gf);
    model = new(fft);

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    case (test_name)
      "smoke": begin
        run_case(32, 24, 0, 1);
        run_case(32, 24, 2, 3);
        run_case(32, 24, 0, 0);
      end
      "sizes": begin
        if (SymWidth == 16 && Lanes == 16) begin
          run_code(8, 6, 6, 3);
          run_code(32, 24, 9, 4);
          run_code(256, 192, 5, 2);
          run_code(1024, 768, 2, 1, 192);
        end else if (SymWidth == 16) begin
          run_code(8, 6, 4, 2);
          run_code(64, 48, 12, 4);
          run_code(256, 192, 3, 1, 16);
        end else begin
          run_code(16, 8, 6, 3);
          run_code(64, 48, 12, 4);
          run_code(128, 64, 3, 1, 16);
        end
      end
      "gaps": begin
        // Quotients of degree 2 to 17 in the first step: one to four Newton steps
        foreach (gap_list[i]) begin
          if (SymWidth == 16) begin
            run_poly_case(1024, 768, 0, gap_list[i]);
            run_poly_case(64, 48, 3, gap_list[i]);
          end else begin
            run_poly_case(128, 64, 0, gap_list[i]);
            run_poly_case(64, 48, 3, gap_list[i]);
          end
        end
      end
      "verify": begin
        run_verify_case(64, 48, 8);
        run_verify_case(64, 32, 11);
        if (SymWidth == 16) run_verify_case(1024, 512, 24);
      end
      "reset": begin
        // Reset in mid-solve, then solves from a clean start
        fork
          run_case(256, 192, 0, 32);
        join_none
        repeat (3000) @(posedge clk);
        disable fork;
        @(negedge clk);
        rst_n = 1'b0;
        cmd_valid = 1'b0;
        coef_valid = 1'b0;
        coef_last = 1'b0;
        loc_ready = 1'b0;
        repeat (2) begin
          @(negedge clk);
          if (kes_busy || done_valid || kes_pass_valid || loc_valid || coef_ready ||
              cmd_ready) begin
            $display("ERROR: outputs active during reset");
            errors++;
          end
        end
        rst_n = 1'b1;
        repeat (2) @(negedge clk);
        if (kes_busy || !cmd_ready) begin
          $display("ERROR: not idle after reset");
          errors++;
        end
        solves = 0;
        within_solves = 0;
        run_case(256, 192, 0, 32);
        run_case(32, 24, 4, 2);
      end
      "stop": begin
        // Idle: no command taken while stop_i is high, then a normal solve
        idle_stop = 40;
        run_case(64, 48, 2, 3);
        idle_stop = 0;
        // During the locator stream: it runs to its last coefficient
        stream_stop_at = 2;
        run_case(256, 192, 0, 20);
        stream_stop_at = 0;
        run_case(32, 24, 0, 4);
        stream_stop_at = -1;
        // Every phase of a step, a few entries in, each followed by a normal solve. The Newton
        // phases only come with a quotient of degree 2 or more, so those solves start with a
        // degree gap.
        for (int phase = 1; phase <= 27; phase++) begin
          if (phase inside {[24 : 26]}) continue;
          run_stop_case(256, 192, 8, 20, StopAtPhase, phase,
                        (phase <= 4 || phase inside {7, [9 : 16]}) ? 0 : $urandom_range(2),
                        (phase inside {3, 5, 7, 23, 27}) ? 0 : $urandom_range(3),
                        (phase inside {7, [9 : 16]}) ? 5 : 0);
          run_case(32, 24, 2, 3);
        end
        // An inversion and a coefficient read in flight
        run_stop_case(256, 192, 8, 20, StopAtPhase, 6, 1, 8);
        run_stop_case(256, 192, 8, 20, StopAtPhase, 27, 1, 2);
        // Mid-column and before the column
        run_stop_case(64, 48, 0, 6, StopAtPhase, 4, 0, 9);
        run_stop_case(64, 48, 0, 6, StopAtPhase, 1, 0, 0);
        // A command taken in the first cycle of a stop
        run_stop_case(64, 48, 0, 6, StopWithCommand, 0, 0, 0);
        run_case(32, 24, 0, 4);
        // A pass in flight, and a pass request waiting for the grant, early enough that every
        // solve reaches it
        repeat (6) begin
          run_stop_case(256, 192, 4, 25, StopInPass, 0, $urandom_range(100), 0);
          run_case(32, 24, 0, 4);
        end
        repeat (4) begin
          run_stop_case(256, 192, 4, 25, StopPending, 0, $urandom_range(100), 0);
          run_case(32, 24, 0, 4);
        end
        // The largest transforms
        run_stop_case(1024, 768, 200, 20, StopInPass, 0, 40, 0);
        run_stop_case(1024, 768, 200, 20, StopAtPhase, 17, 1, 0);
        run_case(1024, 768, 192, 30);
        for (int phase = 1; phase <= 27; phase++) begin
          if (!(phase inside {[24 : 26]}) && stop_phase_hits[phase] == 0) begin
            $display("ERROR: no stop in phase %s", phase_names[phase]);
            errors++;
          end
        end
        if (stop_in_pass == 0 || stop_pending == 0 || stop_mid_column == 0 ||
            stop_before_column == 0 || stop_with_command == 0) begin
          $display(
              "ERROR: stop cases missing: %0d in a pass, %0d waiting, %0d mid-column, %0d before, %0d with the command",
              stop_in_pass, stop_pending, stop_mid_column, stop_before_column, stop_with_command);
          errors++;
        end
        $display(
            "stop: worst done %0d cycles after the stop, pass in flight and column (bound %0d)",
            stop_worst, StopBound);
      end
      "perf": begin
        random_grant = 1'b0;
        run_case(1024, 768, 0, 1, 1);
        run_case(1024, 768, 0, 16, 1);
        run_case(1024, 768, 0, 128, 1);
      end
      default: begin
        $display("ERROR: unknown test %s", test_name);
        errors++;
      end
    endcase

    $display("%s%s", $sformatf("tb_ev_kes %s: %0d solves (%0d within the bound;", test_name,
                               solves, within_solves),
             $sformatf(" beyond: %0d failed, %0d answered), %0d passes", beyond_fail, beyond_ok,
                       passes));
    if (errors == 0) $display("PASS tb_ev_kes %s: m=%0d lanes=%0d", test_name, SymWidth, Lanes);
    else $display("FAIL tb_ev_kes %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
