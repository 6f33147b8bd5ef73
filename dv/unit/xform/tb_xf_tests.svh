// Test sequences of the ev_xform testbench

class xf_tests;
  xf_env env;
  int budget;  // symbols (rows x columns) per random job
  int jobs_run;

  function new(xf_env env_handle);
    env = env_handle;
    budget = 1 << 14;
    jobs_run = 0;
  endfunction

  static function int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  static function int max_int(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function int pick_col_count(int limit);
    int choice;
    int cols;
    choice = $urandom_range(9);
    case (choice)
      0: cols = 1;
      1: cols = Lanes / 4;
      2: cols = Lanes / 4 + 1;
      3: cols = BeatSyms - 1;
      4: cols = BeatSyms;
      5: cols = BeatSyms + 1;
      6: cols = 2 * Lanes;
      7: cols = 2 * Lanes + 3;
      default: cols = 1 + $urandom_range(limit - 1);
    endcase
    return max_int(1, min_int(cols, limit));
  endfunction

  // Random placement of a job in the memories; 0 when the size does not fit
  function bit place(xf_job job, int max_cols);
    bit uses_spad;
    bit uses_pbuf;
    int lg_min;
    int lg_max;
    int rows;
    int row_sets;
    uses_spad = (job.src == ev_pkg::XfSrcSpad) || (job.dst == ev_pkg::XfDstSpad);
    uses_pbuf = (job.src == ev_pkg::XfSrcPbuf) || (job.dst == ev_pkg::XfDstPbuf) ||
        (job.dst == ev_pkg::XfDstPbufAccum);
    lg_min = ColBits + 3;
    lg_max = 15;
    if (uses_spad) lg_max = min_int(lg_max, LgHalf - job.lg_size);
    if (uses_pbuf) lg_max = min_int(lg_max, LgPbuf - job.lg_size);
    if (job.scale_accum) lg_max = min_int(lg_max, LgPbuf);
    if (lg_max < lg_min) return 1'b0;

    // Narrow tiles mostly, the widest now and then
    job.lg_cols = lg_min + $urandom_range(min_int(lg_max - lg_min, 2));
    if ($urandom_range(5) == 0) job.lg_cols = lg_max;

    rows = min_int(1 << LgNMax, Cfg.half_symbols >> job.lg_cols);
    row_sets = max_int(1, rows >> job.lg_size);
    job.row_base = $urandom_range(row_sets - 1) << job.lg_size;
    job.col_count = pick_col_count(min_int(1 << job.lg_cols, max_int(1, max_cols)));
    job.half = 1'($urandom);
    job.beta = env.random_sym() & ~ev_sym_t'((1 << job.lg_size) - 1);
    return 1'b1;
  endfunction

  function void randomize_bad_rows(int percent);
    foreach (env.bad_row[r]) begin
      env.bad_row[r] = ($urandom_range(99) < percent);
      bad_rows[r] = env.bad_row[r];
    end
  endfunction

  function void randomize_scale_table();
    foreach (env.scale_table[r]) env.scale_table[r] = env.random_sym();
  endfunction

  task automatic run(xf_job job);
    jobs_run++;
    if (Verbose) $display("job %0d %s", jobs_run, job.describe());
    env.run_job(job);
  endtask

  // A whole transform split by the planner
  function xf_job transform(ev_pkg::xf_mode_e mode, int lg_size, ev_pkg::xf_src_e src,
                            ev_pkg::xf_dst_e dst, bit mask, string label);
    xf_job job;
    job = new();
    job.mode = mode;
    job.lg_size = lg_size;
    job.src = src;
    job.dst = dst;
    job.mask = mask;
    job.spans = xf_planner::split(lg_size, mode == ev_pkg::XfForward);
    job.whole_transform = (mode == ev_pkg::XfForward || mode == ev_pkg::XfInverse);
    job.label = label;
    return job;
  endfunction

  function xf_job single(ev_pkg::xf_mode_e mode, int lg_size, xf_layer_span_t span,
                         ev_pkg::xf_src_e src, ev_pkg::xf_dst_e dst, bit mask, string label);
    xf_job job;
    job = new();
    job.mode = mode;
    job.lg_size = lg_size;
    job.src = src;
    job.dst = dst;
    job.mask = mask;
    job.spans.push_back(span);
    job.label = label;
    return job;
  endfunction

  task automatic smoke();
    xf_job job;
    job = transform(ev_pkg::XfInverse, 3, ev_pkg::XfSrcSpad, ev_pkg::XfDstSpad, 1'b0,
                    "smoke inverse");
    void'(place(job, 64));
    run(job);
    job = transform(ev_pkg::XfForward, 5, ev_pkg::XfSrcSpad, ev_pkg::XfDstSpad, 1'b0,
                    "smoke forward");
    void'(place(job, 64));
    run(job);
    job = transform(ev_pkg::XfInverse, 6, ev_pkg::XfSrcSpad, ev_pkg::XfDstPbufAccum, 1'b0,
                    "smoke accumulate");
    void'(place(job, 64));
    run(job);
    job =
        transform(ev_pkg::XfForward, 4, ev_pkg::XfSrcPbuf, ev_pkg::XfDstWrite, 1'b0, "smoke write");
    void'(place(job, 64));
    job.ready_pct = 60;
    run(job);
  endtask

  // Every size, ENCODE-like and write-out transforms, in place and masked
  task automatic sizes();
    for (int lg_size = 1; lg_size <= LgNMax; lg_size++) begin
      xf_job job;
      int cols;
      cols = max_int(1, budget >> lg_size);
      randomize_bad_rows(25);

      job = transform(
          ev_pkg::XfInverse,
          lg_size,
          ev_pkg::XfSrcSpad,
          ev_pkg::XfDstPbuf,
          1'b0,
          $sformatf(
              "chunk ifft to parity, l=%0d", lg_size)
      );
      if (place(job, cols)) run(job);
      job = transform(
          ev_pkg::XfInverse,
          lg_size,
          ev_pkg::XfSrcSpad,
          ev_pkg::XfDstPbufAccum,
          1'b0,
          $sformatf(
              "chunk ifft accumulate, l=%0d", lg_size)
      );
      if (place(job, cols)) run(job);
      job = transform(
          ev_pkg::XfForward,
          lg_size,
          ev_pkg::XfSrcPbuf,
          ev_pkg::XfDstWrite,
          1'b0,
          $sformatf(
              "parity fft write-out, l=%0d", lg_size)
      );
      job.ready_pct = 50;
      if (place(job, cols)) run(job);
      job = transform(
          ev_pkg::XfForward,
          lg_size,
          ev_pkg::XfSrcSpad,
          ev_pkg::XfDstSpad,
          1'b0,
          $sformatf(
              "forward in place, l=%0d", lg_size)
      );
      if (place(job, cols)) run(job);
      job = transform(
          ev_pkg::XfInverse,
          lg_size,
          ev_pkg::XfSrcSpad,
          ev_pkg::XfDstSpad,
          1'b1,
          $sformatf(
              "masked inverse, l=%0d", lg_size)
      );
      if (place(job, cols)) run(job);
      job = transform(
          ev_pkg::XfForward,
          lg_size,
          ev_pkg::XfSrcSpad,
          ev_pkg::XfDstWrite,
          1'b0,
          $sformatf(
              "forward write-out, l=%0d", lg_size)
      );
      job.ready_pct = 100;
      if (place(job, cols)) run(job);
    end
  endtask

  // XOR transforms, scale and copy passes on every legal shape, parity-buffer sources
  task automatic modes();
    randomize_scale_table();
    for (int lg_size = 1; lg_size <= min_int(LgNMax, 8); lg_size++) begin
      xf_job job;
      job = transform(
          ev_pkg::XfXor,
          lg_size,
          ev_pkg::XfSrcSpad,
          ev_pkg::XfDstSpad,
          1'b0,
          $sformatf(
              "xor transform, l=%0d", lg_size)
      );
      if (place(job, budget >> lg_size)) run(job);
      job = transform(
          ev_pkg::XfInverse,
          lg_size,
          ev_pkg::XfSrcPbuf,
          ev_pkg::XfDstSpad,
          1'b0,
          $sformatf(
              "parity source to scratchpad, l=%0d", lg_size)
      );
      if (place(job, budget >> lg_size)) run(job);
    end

    for (int lg_size = 0; lg_size <= min_int(LgNMax, 6); lg_size++) begin
      xf_span_q_t spans;
      spans = xf_planner::single_spans(lg_size);
      foreach (spans[s]) begin
        ev_pkg::xf_dst_e dst;
        xf_job job;
        dst = ev_pkg::xf_dst_e'($urandom_range(3));
        job = single(
            ev_pkg::XfScale,
            lg_size,
            spans[s],
            ev_pkg::XfSrcSpad,
            dst,
            1'($urandom),
            $sformatf(
                "scale %0d+%0d, l=%0d", spans[s].first_layer, spans[s].num_layers, lg_size)
        );
        job.mask = job.mask && spans[s].first_layer + spans[s].num_layers <= 3;
        job.ready_pct = 70;
        randomize_bad_rows(30);
        if (place(job, budget >> lg_size)) run(job);
      end
      for (int dst = 0; dst < 4; dst++) begin
        xf_job job;
        job = single(
            ev_pkg::XfXor,
            lg_size,
            '{0, 0},
            ev_pkg::XfSrcPbuf,
            ev_pkg::xf_dst_e'(dst),
            1'b0,
            $sformatf(
                "copy from parity, l=%0d", lg_size)
        );
        if (dst == int'(ev_pkg::XfDstPbufAccum)) job.src = ev_pkg::XfSrcSpad;
        if (place(job, budget >> lg_size)) run(job);
      end
    end

    // One-layer passes away from layer 0, in place
    for (int first = 1; first < min_int(LgNMax, 6); first++) begin
      xf_job job;
      job = single(
          ev_pkg::XfInverse,
          first + 1,
          '{first, 1},
          ev_pkg::XfSrcSpad,
          ev_pkg::XfDstSpad,
          1'b0,
          $sformatf(
              "one layer at %0d", first)
      );
      if (place(job, budget >> (first + 1))) run(job);
      job = single(
          ev_pkg::XfForward,
          first + 1,
          '{first, 1},
          ev_pkg::XfSrcSpad,
          ev_pkg::XfDstPbuf,
          1'b0,
          $sformatf(
              "forward one layer at %0d", first)
      );
      if (place(job, budget >> (first + 1))) run(job);
    end
  endtask

  // Random jobs: every mode, source, destination, size and stall pattern
  task automatic random_jobs(int count);
    randomize_scale_table();
    for (int n = 0; n < count; n++) begin
      xf_job job;
      int lg_size;
      int kind;
      bit placed;
      randomize_bad_rows($urandom_range(50));
      lg_size = $urandom_range(LgNMax);
      kind = $urandom_range(9);
      if (kind < 6 && lg_size > 0) begin
        ev_pkg::xf_mode_e mode;
        mode = ev_pkg::xf_mode_e'($urandom_range(2));
        job = transform(
            mode,
            lg_size,
            ev_pkg::xf_src_e'($urandom_range(
                1
            )),
            ev_pkg::xf_dst_e'($urandom_range(
                3
            )),
            1'b0,
            $sformatf(
                "random %0d", n)
        );
        job.mask = (mode != ev_pkg::XfForward) && ($urandom_range(2) == 0);
      end else begin
        xf_span_q_t spans;
        xf_layer_span_t span;
        spans = xf_planner::single_spans(lg_size);
        span = spans[$urandom_range(spans.size()-1)];
        job = single(
            ev_pkg::xf_mode_e'($urandom_range(
                3
            )),
            lg_size,
            span,
            ev_pkg::xf_src_e'($urandom_range(
                1
            )),
            ev_pkg::xf_dst_e'($urandom_range(
                3
            )),
            1'b0,
            $sformatf(
                "random single %0d", n)
        );
        job.mask = (span.first_layer + span.num_layers <= 3) && ($urandom_range(2) == 0);
        if (span.num_layers == 1 && span.first_layer != 0 && job.dst == ev_pkg::XfDstWrite)
          job.dst = ev_pkg::XfDstSpad;
      end
      if (job.src == ev_pkg::XfSrcPbuf && job.dst == ev_pkg::XfDstPbufAccum)
        job.dst = ev_pkg::XfDstPbuf;
      job.scale_accum = (job.mode == ev_pkg::XfScale) && (job.src == ev_pkg::XfSrcSpad) &&
          (job.dst != ev_pkg::XfDstPbuf) && (job.dst != ev_pkg::XfDstPbufAccum);
      if ($urandom_range(1) == 0) job.scale_accum = 1'b0;
      job.ready_pct = ($urandom_range(2) == 0) ? 100 : 10 + $urandom_range(80);
      job.gap_max = $urandom_range(6);
      placed = place(job, budget >> lg_size);
      if (!placed) begin
        job.src = ev_pkg::XfSrcSpad;
        if (job.dst != ev_pkg::XfDstWrite) job.dst = ev_pkg::XfDstSpad;
        job.scale_accum = 1'b0;
        placed = place(job, budget >> lg_size);
      end
      if (placed) run(job);
    end
  endtask

  // Accumulating scale passes (DELTA) on every shape a scale pass can take, for T from 1 to
  // 2,048, in place and to the write stream
  task automatic scale_accum();
    randomize_scale_table();
    for (int lg_size = 0; lg_size <= min_int(LgNMax, 11); lg_size++) begin
      xf_span_q_t spans;
      spans = xf_planner::single_spans(lg_size);
      foreach (spans[s]) begin
        xf_job job;
        ev_pkg::xf_dst_e dst;
        dst = ($urandom_range(2) == 0) ? ev_pkg::XfDstWrite : ev_pkg::XfDstSpad;
        if (spans[s].num_layers == 1 && spans[s].first_layer != 0) dst = ev_pkg::XfDstSpad;
        job = single(
            ev_pkg::XfScale,
            lg_size,
            spans[s],
            ev_pkg::XfSrcSpad,
            dst,
            1'($urandom),
            $sformatf(
                "accumulating scale %0d+%0d, l=%0d",
                spans[s].first_layer,
                spans[s].num_layers,
                lg_size)
        );
        job.scale_accum = 1'b1;
        job.mask = job.mask && spans[s].first_layer + spans[s].num_layers <= 3;
        job.ready_pct = 30 + $urandom_range(70);
        job.gap_max = $urandom_range(3);
        randomize_bad_rows(20);
        if (place(job, max_int(1, budget >> lg_size))) run(job);
      end
    end
  endtask

  // Reset in mid-pass: idle ports during reset, then a pass in the first cycle after it
  task automatic reset_in_pass(int rounds);
    for (int n = 0; n < rounds; n++) begin
      xf_job job;
      pass_t pass;
      int cycles;
      int waited;
      job = transform(
          n % 2 ? ev_pkg::XfForward : ev_pkg::XfInverse,
          6,
          ev_pkg::XfSrcSpad,
          n % 2 ? ev_pkg::XfDstWrite : ev_pkg::XfDstSpad,
          1'b0,
          $sformatf(
              "reset victim %0d", n)
      );
      void'(place(job, 256));
      pass = '0;
      pass.mode = job.mode;
      pass.src = job.src;
      pass.dst = job.dst;
      pass.half = job.half;
      pass.lg_size = 4'(job.lg_size);
      pass.first_layer = 4'(job.spans[0].first_layer);
      pass.num_layers = 2'(job.spans[0].num_layers);
      pass.row_base = row_t'(job.row_base);
      pass.beta = sym_t'(job.beta);
      pass.lg_cols = 4'(job.lg_cols);
      pass.col_count = col_t'(job.col_count);
      pass.tag = 8'hEE;

      @(negedge clk);
      env.ignore_beats = 1'b1;
      env.current_pass = pass;
      env.spad_vif.expect_half = pass.half;
      env.spad_vif.pass_active = 1'b1;
      env.pbuf_vif.pass_active = 1'b1;
      beat_ready_pct = 40;
      pass_valid = 1'b1;
      pass_in = pass;
      waited = 0;
      while (!pass_ready) begin
        @(negedge clk);
        waited++;
        if (waited > 400_000) begin
          env.error("watchdog: pass before the reset never taken");
          $finish;
        end
      end
      @(negedge clk);
      pass_valid = 1'b0;
      cycles = 5 + $urandom_range(120);
      repeat (cycles) @(negedge clk);

      rst_n = 1'b0;
      repeat (3) begin
        @(negedge clk);
        if (pass_ready || pass_done_valid || spad_req_valid || pbuf_req_valid || twid_req_valid ||
            beat_valid || scale_req_valid) begin
          env.error("ev_xform output active during reset");
        end
      end
      env.spad_vif.pass_active = 1'b0;
      env.pbuf_vif.pass_active = 1'b0;
      env.current_pass.dst = ev_pkg::XfDstSpad;
      env.beat_expect.delete();
      env.beat_seen.delete();
      env.beats_received = 0;
      env.beats_expected = 0;
      env.run_open = 1'b0;
      // Responses still in flight in the models must be ignored, and the shadow
      // follows the memories, which hold part of the interrupted pass
      env.resync_shadow();
      env.ignore_beats = 1'b0;

      // The first pass after reset is presented in the cycle the reset ends
      job = transform(
          ev_pkg::XfInverse,
          4,
          ev_pkg::XfSrcSpad,
          ev_pkg::XfDstSpad,
          1'b0,
          $sformatf(
              "after reset %0d", n)
      );
      void'(place(job, 64));
      job.gap_max = 0;
      env.present_now = 1'b1;
      rst_n = 1'b1;
      run(job);
    end
  endtask

  // Write-out runs: every shape that a write-out pass can have, at column counts around one
  // beat, one run and a few runs, with and without backpressure. The env checks the data and
  // that the beats of each group of a row come back to back in column order.
  task automatic runs();
    xf_layer_span_t spans[$];
    int sizes[$];
    int col_counts[$];
    int ready[4] = '{100, 70, 25, 5};
    int lg_max;
    spans = '{'{0, 3}, '{3, 3}, '{1, 2}, '{0, 2}, '{0, 1}, '{0, 0}};
    sizes = '{3, 6, 3, 2, 1, 0};
    col_counts = '{
        1,
        BeatSyms - 1,
        BeatSyms,
        BeatSyms + 1,
        2 * Lanes + 3,
        max_int(1, RunBeats - 1) * BeatSyms,
        RunBeats * BeatSyms,
        RunBeats * BeatSyms + 5,
        2 * RunBeats * BeatSyms + BeatSyms,
        3 * RunBeats * BeatSyms + BeatSyms / 2
    };
    foreach (spans[shape]) begin
      if (sizes[shape] > int'(LgNMax)) continue;
      lg_max = min_int(15, LgHalf - sizes[shape]);
      foreach (col_counts[index]) begin
        xf_job job;
        int lg_cols;
        lg_cols = ColBits + 3;
        while ((1 << lg_cols) < col_counts[index] && lg_cols < lg_max) lg_cols++;
        if (col_counts[index] > (1 << lg_cols)) continue;
        job = single(
            spans[shape].num_layers == 0 ? ev_pkg::XfXor : ev_pkg::XfForward,
            sizes[shape],
            spans[shape],
            ev_pkg::XfSrcSpad,
            ev_pkg::XfDstWrite,
            1'b0,
            $sformatf(
                "runs, layers %0d at %0d, %0d columns",
                spans[shape].num_layers,
                spans[shape].first_layer,
                col_counts[index])
        );
        void'(place(job, col_counts[index]));
        job.lg_cols = lg_cols;
        job.row_base = $urandom_range(max_int(1, min_int(1 << LgNMax, Cfg.half_symbols >> lg_cols)
                                              >> sizes[shape]) - 1) << sizes[shape];
        job.col_count = col_counts[index];
        job.ready_pct = ready[(shape+index)%4];
        run(job);
      end
    end
    $display("runs: %0d groups of more than one beat checked, the longest %0d beats",
             env.runs_seen, env.longest_run);
    if (RunBeats > 1 && env.longest_run != RunBeats) begin
      env.error($sformatf("runs: longest run %0d beats, expected %0d", env.longest_run, RunBeats));
    end
  endtask

  // Butterflies per cycle of long passes
  task automatic perf();
    perf_pass("three-layer", 3, '{0, 3}, ev_pkg::XfInverse, ev_pkg::XfDstSpad, Lanes);
    perf_pass("three-layer write-out", 3, '{0, 3}, ev_pkg::XfForward, ev_pkg::XfDstWrite, Lanes);
    perf_pass("two-layer at 0", 2, '{0, 2}, ev_pkg::XfForward, ev_pkg::XfDstSpad, Lanes);
    perf_pass("two-layer at 1", 3, '{1, 2}, ev_pkg::XfInverse, ev_pkg::XfDstSpad, Lanes);
    perf_pass("one-layer", 1, '{0, 1}, ev_pkg::XfInverse, ev_pkg::XfDstSpad, Lanes / 2);

    // Write-out of the other shapes, reported only
    perf_pass("two-layer at 0 write-out", 2, '{0, 2}, ev_pkg::XfForward, ev_pkg::XfDstWrite, 0);
    perf_pass("one-layer write-out", 1, '{0, 1}, ev_pkg::XfForward, ev_pkg::XfDstWrite, 0);
  endtask

  task automatic perf_pass(string name, int lg_size, xf_layer_span_t span, ev_pkg::xf_mode_e mode,
                           ev_pkg::xf_dst_e dst, int floor_rate);
    xf_job job;
    longint unsigned start;
    longint unsigned stop;
    longint unsigned butterflies;
    real steady;
    real overall;
    int frame;
    job = single(mode, lg_size, span, ev_pkg::XfSrcSpad, dst, 1'b0, {"perf ", name});
    job.lg_cols = min_int(15, LgHalf - lg_size);
    job.row_base = 0;
    job.col_count = 1 << job.lg_cols;
    job.half = 1'b1;
    job.beta = env.random_sym() & ~ev_sym_t'((1 << lg_size) - 1);
    env.spad_vif.clear_counts();
    start = env.cycle;
    run(job);
    stop = env.pass_done_cycle;
    butterflies = longint'(span.num_layers) * (longint'(1) << (lg_size - 1)) * longint'(job.col_count);
    frame = (span.num_layers == 3) ? 6 : 4;
    steady = real'(butterflies) /
        real'(env.spad_vif.last_read_cycle - env.spad_vif.first_read_cycle + frame - 1);
    overall = real'(butterflies) / real'(stop - env.pass_accept_cycle);
    $display(
        "perf: %s pass, %0d butterflies: %0.2f per cycle steady, %0.2f per cycle with setup and drain (lanes %0d)",
        name, butterflies, steady, overall, Lanes);
    if (floor_rate > 0 && steady < 0.99 * real'(floor_rate))
      env.error($sformatf(
                "perf %s: %0.2f butterflies per cycle, expected %0d", name, steady, floor_rate));
    if (start == 0) env.error("perf: no start cycle");
  endtask
endclass
