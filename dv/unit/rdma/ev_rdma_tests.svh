// Tests of the ev_rdma unit testbench

class ev_rdma_tests;

  ev_rdma_env env;
  string name = "rdma_test";
  int unsigned tag;

  function new(ev_rdma_env env);
    this.env = env;
  endfunction

  function int unsigned next_tag();
    tag = (tag + 1) % 256;
    return tag;
  endfunction

  task load_pointers();
    env.table_loaded = 0;
    env.send_load(env.pointers_cmd(next_tag()));
    env.wait_loads();
    env.table_loaded = 1;
  endtask

  // Largest tile width (log2) for rows rows in one half
  function int unsigned max_lg_cols(int unsigned rows);
    int unsigned lg_rows = $clog2(rows);
    int unsigned lg_half = $clog2(Cfg.half_symbols);
    int unsigned limit = lg_half - lg_rows;
    return limit > 15 ? 15 : limit;
  endfunction

  // A random LoadRows command into rows band * band_rows of half half
  function load_cmd_t random_rows(bit half, int unsigned band, int unsigned bands, bit skip_bad);
    int unsigned n_padded = 1 << env.job.lg_n;
    int unsigned band_rows = MaxRows / bands;
    int unsigned row_count = $urandom_range(band_rows < 24 ? band_rows : 24, 1);
    int unsigned pos_base = $urandom_range(n_padded - 1, 0);
    int unsigned lg_cols;
    int unsigned width;
    int unsigned shard_cols = env.job.shard_bytes / SymBytes;
    int unsigned tiles;
    int unsigned col_base;
    int unsigned col_count;
    if (pos_base + row_count > n_padded) row_count = n_padded - pos_base;
    lg_cols = $urandom_range(
        max_lg_cols(
            MaxRows
        ) + 2 > 9 ? 9 : max_lg_cols(
            MaxRows
        ) + 2,
        LgBeatSyms > 1 ? LgBeatSyms - 1 : 1
    );
    if (lg_cols > max_lg_cols(band_rows * bands)) lg_cols = max_lg_cols(band_rows * bands);
    width = 1 << lg_cols;
    if ((band + 1) * band_rows << lg_cols > Cfg.half_symbols) begin
      band = 0;
    end
    tiles = (shard_cols + width - 1) / width;
    case ($urandom_range(
        3, 0
    ))
      0: col_base = 0;
      1: col_base = (tiles - 1) * width;
      2: col_base = $urandom_range(tiles - 1, 0) * width;
      default: col_base = 2 * $urandom_range(shard_cols / 2, 0);
    endcase
    col_count = ($urandom_range(1, 0) != 0) ? width : $urandom_range(width, 1);
    return env.rows_cmd(
        half,
        lg_cols,
        pos_base,
        row_count,
        band * band_rows,
        col_base,
        col_count,
        skip_bad,
        $urandom_range(
            1, 0
        ),
        next_tag()
    );
  endfunction

  // ENCODE-like: a chunk of T rows, tile P_e wide, aligned or not
  task encode_chunks(int unsigned n, int unsigned lg_t, int unsigned shard_bytes, bit aligned,
                     int unsigned zero_percent);
    ev_dma_job   job = env.make_job(n, lg_t, shard_bytes, aligned, 0, zero_percent);
    int unsigned t = 1 << lg_t;
    int unsigned lg_cols = max_lg_cols(t) > 10 ? 10 : max_lg_cols(t);
    int unsigned width = 1 << lg_cols;
    int unsigned shard_cols = shard_bytes / SymBytes;
    env.start_job(job);
    load_pointers();
    for (int unsigned col_base = 0; col_base < shard_cols; col_base += width) begin
      for (int unsigned chunk = 1; chunk < n / t; chunk++) begin
        int unsigned count = shard_cols - col_base < width ? shard_cols - col_base : width;
        env.send_load(env.rows_cmd(
                      chunk % 2, lg_cols, chunk * t, t, 0, col_base, count, 0, 1, next_tag()));
        env.wait_loads();
      end
    end
    env.wait_idle();
  endtask

  task test_aligned();
    env.mem.set_fast();
    encode_chunks(64, 4, 4096, 1, 20);
    encode_chunks(32, 3, 1024, 1, 0);
  endtask

  task test_unaligned();
    encode_chunks(64, 4, 4096, 0, 20);
    encode_chunks(48, 4, 2050, 0, 10);
  endtask

  // Random commands, four in flight in separate row bands
  task random_job(int unsigned commands, bit far);
    int unsigned lg_n = $urandom_range(Cfg.lg_n_max, 2);
    int unsigned n = $urandom_range(1 << lg_n, (1 << (lg_n - 1)) + 1);
    int unsigned lg_t = $urandom_range($clog2(n) - 1, 0);
    int unsigned shard_bytes = 2 * $urandom_range(3000, 1);
    ev_dma_job   job;
    if ((2 << lg_t) > n) lg_t = lg_t - 1;
    job = env.make_job(n, lg_t, shard_bytes, $urandom_range(3, 0) == 0, 20, 10);
    env.start_job(job);
    load_pointers();
    env.lookup_enable = 1;
    for (int unsigned i = 0; i < commands; i++) begin
      bit skip_bad = $urandom_range(1, 0);
      load_cmd_t cmd;
      if (env.pending.size() >= 4) env.wait_loads();
      if ($urandom_range(9, 0) == 0) begin
        cmd = random_rows(i % 2, i % 4, 4, 0);
        cmd.kind = ev_pkg::LoadDelta;
        cmd.row_count = 1;
        cmd.pos_base = '0;
        cmd.skip_bad = 0;
      end else begin
        cmd = random_rows(i % 2, i % 4, 4, skip_bad);
      end
      env.send_load(cmd);
      if (!far && $urandom_range(3, 0) == 0) env.wait_loads();
    end
    env.wait_loads();
    env.lookup_enable = 0;
    env.wait_idle();
  endtask

  task test_random();
    env.desc_enable = 1;
    for (int unsigned round = 0; round < 6; round++) begin
      env.mem.read_latency_min = 4;
      env.mem.read_latency_max = 60;
      env.mem.set_backpressure(round % 2 == 0 ? 70 : 100);
      env.spad.ready_percent = round % 3 == 0 ? 50 : 95;
      env.mem.interleave = (round % 2);
      random_job(40, 0);
    end
    env.desc_enable = 0;
    env.wait_idle();
  endtask

  task test_far();
    env.mem.set_far();
    env.desc_enable = 1;
    random_job(24, 1);
    env.desc_enable = 0;
    env.wait_idle();
  endtask

  // Rows that cross one or more 4 KiB pages at every alignment near the boundary
  task test_pages();
    ev_dma_job job = env.make_job(16, 2, 8192, 0, 0, 0);
    for (int unsigned index = 0; index < job.n; index++) begin
      // Bases just below a page, one line below it, and on the page itself
      longint unsigned page = 64'h0000_0003_0000_0000 + 64'h4000 * index + 64'h1000;
      longint unsigned base;
      case (index % 4)
        0: base = page - 64'(2 * index + 2) - 64'h40;
        1: base = page;
        2: base = page - 64'h40 * index;
        default: base = page - 64'(2 * index + 2);
      endcase
      job.entries[index] = base;
      env.mem.write64(job.ptr_list_addr + 8 * index, job.entries[index]);
      env.mem.fill_random(base, job.shard_bytes);
    end
    env.start_job(job);
    load_pointers();
    for (
        int unsigned lg_cols = LgBeatSyms;
        lg_cols <= 11 && (16 << lg_cols) <= Cfg.half_symbols;
        lg_cols++
    ) begin
      for (int unsigned col_base = 0; col_base < 4096 / SymBytes; col_base += 1 << lg_cols) begin
        env.send_load(env.rows_cmd(
                      lg_cols % 2, lg_cols, 0, 16, 0, col_base, 1 << lg_cols, 0, 0, next_tag()));
        env.wait_loads();
      end
    end
    env.wait_idle();
  endtask

  // Read errors on a shard, the pointer list, the DELTA data and a descriptor
  task test_errors();
    ev_dma_job   job = env.make_job(32, 3, 512, 0, 0, 0);
    int unsigned bad_position = 5;
    int unsigned bad_index = job.list_index(bad_position);
    load_cmd_t   cmd;
    env.start_job(job);
    load_pointers();

    // Shard error: the failing command and the one after it report it
    env.mem.add_error_range(job.shard_addr(bad_index) + 100, 4, 1, 0, ev_pkg::AxiRespSlverr);
    env.send_load(env.rows_cmd(0, 8, 0, 8, 0, 0, 256, 0, 0, next_tag()), 1, bad_index);
    env.send_load(env.rows_cmd(1, 8, 8, 8, 0, 0, 256, 0, 0, next_tag()), 1, bad_index);
    env.wait_loads();
    env.wait_idle();
    env.mem.clear_error_ranges();

    // A new job runs normally
    env.start_job(job);
    env.send_load(env.rows_cmd(0, 8, 0, 16, 0, 0, 256, 0, 1, next_tag()));
    env.wait_loads();

    // DECERR on the pointer list
    env.mem.add_error_range(job.ptr_list_addr + 8 * 20, 8, 1, 0, ev_pkg::AxiRespDecerr);
    env.start_job(job);
    env.table_loaded = 0;
    env.send_load(env.pointers_cmd(next_tag()), 1, 16'hFFFE);
    env.wait_loads();
    env.wait_idle();
    env.mem.clear_error_ranges();

    // DELTA new data
    env.start_job(job);
    load_pointers();
    env.mem.add_error_range(job.delta_addr + 64, 2, 1, 0, ev_pkg::AxiRespSlverr);
    cmd = env.rows_cmd(0, 8, 0, 1, 3, 0, 256, 0, 0, next_tag());
    cmd.kind = ev_pkg::LoadDelta;
    env.send_load(cmd, 1, 16'hFFFD);
    env.wait_loads();
    env.wait_idle();
    env.mem.clear_error_ranges();

    // Errors on the very last beat of a command, then a command that fails on
    // arrival, then a stop and a clean job
    env.start_job(job);
    env.table_loaded = 0;
    env.mem.add_error_range(job.ptr_list_addr + 8 * (job.n - 1), 8, 1, 0, ev_pkg::AxiRespSlverr);
    env.send_load(env.pointers_cmd(next_tag()), 1, 16'hFFFE);
    env.wait_loads();
    env.send_load(env.rows_cmd(0, 8, 0, 4, 0, 0, 256, 0, 0, next_tag()), 1, 16'hFFFE);
    env.wait_loads();
    env.stop_job();
    env.wait_idle();
    env.mem.clear_error_ranges();
    env.start_job(job);
    load_pointers();
    env.mem.add_error_range(job.shard_addr(bad_index) + SymBytes * 255, SymBytes, 1, 0,
                            ev_pkg::AxiRespDecerr);
    env.send_load(env.rows_cmd(1, 8, bad_position, 1, 0, 0, 256, 0, 0, next_tag()), 1, bad_index);
    env.wait_loads();
    env.send_load(env.rows_cmd(0, 8, 0, 4, 0, 0, 256, 0, 0, next_tag()), 1, bad_index);
    env.wait_loads();
    env.stop_job();
    env.wait_idle();
    env.mem.clear_error_ranges();
    env.start_job(job);
    load_pointers();
    env.send_load(env.rows_cmd(0, 8, 0, 16, 0, 0, 256, 0, 1, next_tag()));
    env.wait_loads();

    // Descriptor fetch errors beside a clean job
    env.start_job(job);
    env.mem.add_error_range(env.desc_base + 64 * 7, 64 * 9, 1, 0, ev_pkg::AxiRespSlverr);
    env.desc_slots  = 32;
    env.desc_enable = 1;
    for (int unsigned i = 0; i < 8; i++) begin
      env.send_load(env.rows_cmd(i % 2, 8, 4 * i, 4, 0, 0, 256, 0, 0, next_tag()));
      env.wait_loads();
    end
    for (int unsigned round = 0; round < 100 && env.desc_checked < 4; round++) env.wait_cycles(100);
    env.desc_enable = 0;
    env.wait_idle();
    env.mem.clear_error_ranges();
    if (env.desc_checked < 4) ev_tb_log::error(name, "too few descriptor fetches were checked");
  endtask

  // Stop with reads in flight: late beats are dropped, the next job is clean
  task test_stop();
    for (int unsigned round = 0; round < 6; round++) begin
      ev_dma_job job = env.make_job(64, 4, 4096, round % 2, 0, 0);
      env.mem.set_far();
      env.mem.set_backpressure(round % 3 == 0 ? 60 : 100);
      env.start_job(job);
      load_pointers();
      for (int unsigned i = 0; i < 4; i++) begin
        env.send_load(env.rows_cmd(i % 2, 5, 16 * i, 16, (i / 2) * 32, 32 * i, 32, 0, 0, next_tag()
                      ));
      end
      env.wait_cycles($urandom_range(500, 20));
      ev_tb_log::info(name, $sformatf("stop with %0d reads in flight", env.mem.outstanding_reads()
                      ));
      env.stop_job();
      env.wait_idle();
      env.wait_loads();

      // Same halves and rows, new data
      env.mem.set_fast();
      job = env.make_job(64, 4, 4096, 1, 0, 0);
      env.start_job(job);
      load_pointers();
      for (int unsigned i = 0; i < 4; i++) begin
        env.send_load(env.rows_cmd(
                      i % 2, 5, 16 * i + 1, 16, (i / 2) * 32, 32 * i, 32, 0, 1, next_tag()));
      end
      env.wait_loads();
      env.wait_idle();
    end
  endtask

  // Reset in mid-traffic, then a command in the first cycle after reset
  task test_reset();
    ev_dma_job job = env.make_job(64, 4, 4096, 0, 0, 0);
    env.mem.set_far();
    env.desc_enable = 1;
    env.start_job(job);
    load_pointers();
    fork
      begin
        for (int unsigned i = 0; i < 4; i++) begin
          env.send_load(env.rows_cmd(
                        i % 2, 5, 16 * i, 16, (i / 2) * 32, 32 * i, 32, 0, 0, next_tag()));
        end
      end
      env.wait_cycles(300);
    join
    env.drive_edge();
    env.vif.rst_ni = 0;
    env.pending.delete();
    env.table_loaded = 0;
    env.desc_enable  = 0;
    env.wait_cycles(5);
    env.drive_edge();
    env.vif.rst_ni = 1;
    env.mem.set_fast();
    env.spad.clear();
    env.start_job(job);
    load_pointers();
    env.send_load(env.rows_cmd(0, 5, 0, 16, 0, 0, 32, 0, 1, next_tag()));
    env.wait_loads();
    env.wait_idle();

    // A command presented in the first cycle after reset
    env.drive_edge();
    env.vif.rst_ni = 0;
    env.wait_cycles(3);
    env.drive_edge();
    env.vif.rst_ni   = 1;
    env.vif.job_ctx  = job.ctx();
    env.table_loaded = 0;
    env.send_load(env.pointers_cmd(next_tag()));
    env.wait_loads();
    env.table_loaded = 1;
    env.send_load(env.rows_cmd(1, 5, 16, 16, 0, 32, 32, 0, 0, next_tag()));
    env.wait_loads();
    env.wait_idle();
  endtask

  // RECOVER-like single-beat rows and ENCODE-like chunks at 300 to 400 cycles
  task test_rate();
    ev_dma_job job;
    longint unsigned first_cycle;
    longint unsigned beats_before;
    real rate;
    int unsigned rows = MaxRows;
    int unsigned lg_cols = LgBeatSyms;
    env.mem.set_far();
    env.mem.set_backpressure(100);
    env.spad.ready_percent = 100;
    env.check_data = 1;
    if (rows << lg_cols > Cfg.half_symbols) rows = Cfg.half_symbols >> lg_cols;

    // Single-beat rows: the reads in flight must reach the limit
    job = env.make_job(MaxRows, Cfg.lg_n_max - 1, 4096, 0, 0, 0);
    env.start_job(job);
    load_pointers();
    env.mem.peak_reads = 0;
    first_cycle = env.ctrl.cycle;
    env.send_load(env.rows_cmd(0, lg_cols, 0, rows, 0, 0, EvBeatSyms, 0, 0, next_tag()));
    env.wait_loads();
    rate = real'(rows) / real'(env.ctrl.cycle - first_cycle);
    $display("RATE single-beat rows: %0d rows in %0d cycles, %f rows per cycle, peak %0d reads",
             rows, env.ctrl.cycle - first_cycle, rate, env.mem.peak_reads);
    if (env.mem.peak_reads != Cfg.max_reads) begin
      ev_tb_log::error(name, $sformatf(
                       "peak reads in flight %0d, expected %0d", env.mem.peak_reads, Cfg.max_reads
                       ));
    end

    // ENCODE chunks of (1024, 960) shape: 64 rows of 2 KiB
    if (Cfg.lg_n_max >= 10 && Cfg.half_symbols >= 65536) begin
      job = env.make_job(1024, 6, 4096, 0, 0, 0);
      env.start_job(job);
      load_pointers();
      beats_before = env.mem.read_beats;
      first_cycle  = env.ctrl.cycle;
      for (int unsigned chunk = 1; chunk < 5; chunk++) begin
        env.send_load(env.rows_cmd(chunk % 2, 10, 64 * chunk, 64, 0, 0, 1024, 0, 1, next_tag()));
        env.wait_loads();
      end
      rate = real'(env.mem.read_beats - beats_before) / real'(env.ctrl.cycle - first_cycle);
      $display("RATE encode chunks: %f beats per cycle (0.17 needed), peak %0d reads", rate,
               env.mem.peak_reads);
      if (rate < 0.17) ev_tb_log::error(name, "ENCODE chunk load rate below 0.17 beats per cycle");
    end
    env.wait_idle();
  endtask

  // Loads of the decode flow with erased and located rows: N rows with skip_bad and
  // zero-filled padding, the old data of one shard, and the DELTA new data
  task test_decode();
    for (int unsigned round = 0; round < 4; round++) begin
      int unsigned lg_n = $urandom_range(Cfg.lg_n_max, 3);
      int unsigned big_n = 1 << lg_n;
      int unsigned n = $urandom_range(big_n, big_n / 2 + 1);
      int unsigned lg_t = $urandom_range(lg_n - 2, 1);
      int unsigned lg_cols = max_lg_cols(big_n) > 8 ? 8 : max_lg_cols(big_n);
      int unsigned width = 1 << lg_cols;
      int unsigned shard_bytes = 2 * $urandom_range(3 * width, width / 2);
      int unsigned marks = 0;
      int unsigned delta_position;
      ev_dma_job   job;
      load_cmd_t   cmd;
      if ((2 << lg_t) > n) lg_t = lg_t - 1;
      job = env.make_job(n, lg_t, shard_bytes, round % 2 == 0, 10, 5);
      env.mem.set_backpressure(round % 2 == 0 ? 70 : 100);
      env.spad.ready_percent = round % 2 == 0 ? 60 : 100;
      env.start_job(job);
      if (env.vif.bad_rows != '0 || env.vif.bad_count != 0 || env.vif.located_rows != '0) begin
        ev_tb_log::error(name, "bad set not cleared at job start");
      end
      load_pointers();

      // Located rows while a plain load runs, one of them already erased
      fork
        env.send_load(env.rows_cmd(1, lg_cols, 0, big_n, 0, 0, width, 0, 0, next_tag()));
        begin
          for (int unsigned position = 0; position < n && marks < 4; position++) begin
            if ($urandom_range(3, 0) == 0) continue;
            if (job.erased(job.list_index(position)) && marks != 0) continue;
            env.send_mark(position);
            marks++;
          end
        end
      join
      env.wait_loads();
      env.wait_cycles(4);
      env.check_pointers();

      // Every lookup now sees the located rows as erased
      env.lookup_enable = 1;
      env.wait_cycles(400);
      env.lookup_enable = 0;
      env.wait_cycles(4);

      // N rows of every chunk, rows in B kept, padding rows zero-filled
      env.send_load(env.rows_cmd(0, lg_cols, 0, big_n, 0, 0, width, 1, 1, next_tag()));
      env.wait_loads();
      if (width < shard_bytes / SymBytes) begin
        env.send_load(env.rows_cmd(1, lg_cols, 0, big_n, 0, width, width, 1, 0, next_tag()));
        env.wait_loads();
      end

      // DELTA: the old data of shard j as one row, then the new data
      delta_position = job.t + job.delta_index;
      env.send_load(env.rows_cmd(0, lg_cols, delta_position, 1, 0, 0, width, 0, 0, next_tag()));
      cmd = env.rows_cmd(0, lg_cols, 0, 1, 1, 0, width, 0, 0, next_tag());
      cmd.kind = ev_pkg::LoadDelta;
      env.send_load(cmd);
      env.wait_loads();
      env.wait_idle();
    end
    if (env.marks_checked == 0) ev_tb_log::error(name, "no located row was marked");
  endtask

  // A load that is zero fill alone, with no read of its own and none in flight. It must
  // end with zeros in every column and all_zero set, and issue no AR.
  task zero_only(load_cmd_t cmd);
    longint unsigned bursts_before = env.mem.read_bursts;
    if (env.mem.outstanding_reads() != 0) begin
      ev_tb_log::error(name, "reads in flight before a zero-fill load");
    end
    env.send_load(cmd);
    env.wait_loads();
    if (env.mem.read_bursts != bursts_before) begin
      ev_tb_log::error(
          name, $sformatf(
          "zero-fill load tag %0d issued %0d reads", cmd.tag, env.mem.read_bursts - bursts_before));
    end
  endtask

  // Padding rows and columns past the end of the shard, first straight after a reset,
  // before the scratchpad port has carried any data, then after a load with data
  task test_zero_fill();
    int unsigned lg_cols = max_lg_cols(64) > 8 ? 8 : max_lg_cols(64);
    int unsigned width = 1 << lg_cols;
    for (int unsigned round = 0; round < 4; round++) begin
      int unsigned shard_bytes = 2 * $urandom_range(3 * width, width / 2);
      int unsigned shard_cols = shard_bytes / SymBytes;
      int unsigned past_end = (shard_cols + width - 1) / width * width;
      ev_dma_job job = env.make_job(40, 3, shard_bytes, round % 2 == 0, 0, 0);
      bit half = round % 2;
      env.mem.set_fast();
      env.spad.ready_percent = round % 2 == 0 ? 100 : 50;
      if (round != 0) begin
        env.drive_edge();
        env.vif.rst_ni = 0;
        env.pending.delete();
        env.table_loaded = 0;
        env.wait_cycles(5);
        env.drive_edge();
        env.vif.rst_ni = 1;
        env.spad.clear();
      end
      env.start_job(job);
      load_pointers();

      // Rows n to N - 1, then columns past the end of the shard
      zero_only(env.rows_cmd(half, lg_cols, job.n, 64 - job.n, 0, 0, width, 0, 1, next_tag()));
      zero_only(env.rows_cmd(!half, lg_cols, 0, 16, 32, past_end, width, round % 2, 1, next_tag()));

      // The same after rows with data
      env.send_load(env.rows_cmd(half, lg_cols, 0, 8, 0, 0, width, 0, 1, next_tag()));
      env.wait_loads();
      env.wait_idle();
      zero_only(env.rows_cmd(half, lg_cols, job.n + 4, 20, 8, 0, width, 1, 1, next_tag()));
      zero_only(env.rows_cmd(!half, lg_cols, 24, 8, 0, past_end, width, 0, 1, next_tag()));
      env.wait_idle();
    end
  endtask

  task run(string test_name);
    case (test_name)
      "aligned": test_aligned();
      "unaligned": test_unaligned();
      "random": test_random();
      "far": test_far();
      "pages": test_pages();
      "errors": test_errors();
      "stop": test_stop();
      "reset": test_reset();
      "rate": test_rate();
      "decode": test_decode();
      "zero_fill": test_zero_fill();
      "read_fail": begin
        ev_rdma_read_fail read_fail = new(env);
        read_fail.run();
      end
      "halt": begin
        ev_rdma_halt halt = new(env);
        halt.run();
      end
      default: ev_tb_log::error(name, $sformatf("unknown test %s", test_name));
    endcase
  endtask
endclass
