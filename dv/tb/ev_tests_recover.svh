// RECOVER tests

// Directed erasure sets, then random sets of every size on three codes
class ev_test_recover extends ev_decode_test;
  function new(ev_env env);
    super.new(env, "recover", ev_pkg::OpRecover);
    budget = 4_000_000;
  endfunction

  virtual function void configure();
    mem.set_backpressure(80);
  endfunction

  task every_size(string code_name, int unsigned n, int unsigned lg_t, int unsigned bytes,
                  bit scatter);
    for (int unsigned f = 1; f <= (1 << lg_t); f++) begin
      ev_place_e place = ev_place_e'(f % 3);
      ev_job job = stripe_job(
          $sformatf(
              "%s_f%0d_%s", code_name, f, place.name()
          ),
          ev_pkg::OpRecover,
          n,
          lg_t,
          bytes,
          scatter
      );
      erase_random(job, f, place);
      host.submit(job, $urandom_range(ev_pkg::NumQueues - 1, 0));
    end
  endtask

  virtual task body();
    ev_job job;
    int unsigned chosen[$];
    start_host();

    // Every parity shard, which is exactly n - k
    job = stripe_job("recover_parity", ev_pkg::OpRecover, 64, 4, 512);
    erase_random(job, 16, PlaceParity);
    host.submit(job, 0);

    // n - k shards spread over data and parity
    job = stripe_job("recover_mixed", ev_pkg::OpRecover, 64, 4, 256);
    for (int i = 0; i < 16; i++) chosen.push_back(4 * i + 1);
    erase_shards(job, chosen);
    host.submit(job, 1);

    // n - k data shards
    job = stripe_job("recover_data", ev_pkg::OpRecover, 64, 4, 256);
    erase_random(job, 16, PlaceData);
    host.submit(job, 2);

    // One shard, shortened code, odd length
    job = stripe_job("recover_one", ev_pkg::OpRecover, 200, 6, 130);
    chosen = '{77};
    erase_shards(job, chosen);
    host.submit(job, 3);

    // T = 1, parity and data
    job = stripe_job("recover_t1", ev_pkg::OpRecover, 9, 0, 64);
    chosen = '{8};
    erase_shards(job, chosen);
    host.submit(job, 4);
    job = stripe_job("recover_t1_data", ev_pkg::OpRecover, 9, 0, 64);
    chosen = '{3};
    erase_shards(job, chosen);
    host.submit(job, 5);

    // Random sets of every size from 1 to n - k
    every_size("full16", 32, 4, 64, 0);
    every_size("short8", 24, 3, 66, 0);
    every_size("ragged32", 100, 5, 130, 1);
    host.wait_done(budget);
  endtask
endclass

// Constrained-random codes, lengths, alignments and erasure sets
class ev_test_recover_random extends ev_decode_test;
  int unsigned jobs = 32;

  function new(ev_env env);
    super.new(env, "recover_random", ev_pkg::OpRecover);
    budget = 4_000_000;
  endfunction

  virtual function void configure();
    mem.read_latency_max = 80;
    mem.set_backpressure(60);
    void'($value$plusargs("jobs=%d", jobs));
  endfunction

  virtual task body();
    start_host();
    for (int i = 0; i < jobs; i++) begin
      ev_decode_shape shape = new();
      ev_job job;
      if (!shape.randomize()) ev_tb_log::error(name, "randomize failed");
      job = stripe_job(
          $sformatf(
              "random%0d", i
          ),
          ev_pkg::OpRecover,
          shape.n,
          shape.lg_t,
          2 * shape.symbols,
          shape.scatter
      );
      if ($urandom_range(3, 0) == 0) job.flags = 0;
      erase_random(job, shape.bad, shape.place);
      ev_tb_log::debug(name, $sformatf("%s: %s", job.name, shape.describe()));
      host.submit(job, $urandom_range(ev_pkg::NumQueues - 1, 0));
    end
    host.wait_done(budget);
  endtask
endclass

// One stripe for every lg N of the build, from 2 positions up
class ev_test_recover_sizes extends ev_decode_test;
  function new(ev_env env);
    super.new(env, "recover_sizes", ev_pkg::OpRecover);
    budget = 6_000_000;
  endfunction

  virtual task body();
    int unsigned top;
    start_host();
    top = (model.max_lg_n < model.sym_bits - 1) ? model.max_lg_n : model.sym_bits - 1;
    for (int unsigned lg_n = 1; lg_n <= top; lg_n++) begin
      int unsigned n = (lg_n == 1) ? 2 : $urandom_range(1 << lg_n, (1 << (lg_n - 1)) + 1);
      int unsigned lg_t = $urandom_range(ev_job_model::lg_ceil(n + 1) - 2, 0);
      int unsigned tile = model.half_symbols >> lg_n;
      int unsigned symbols = (tile + 3 < 200) ? tile + 3 : 200;
      ev_job job;
      if (lg_t > 11) lg_t = 11;
      if ((2 << lg_t) > n) lg_t--;
      job = stripe_job($sformatf("size_lgn%0d", lg_n), ev_pkg::OpRecover, n, lg_t,
                       model.symbol_bytes() * symbols);
      erase_random(job, $urandom_range(1 << lg_t, 1), PlaceMixed);
      ev_tb_log::info(name, $sformatf(
                      "lg N %0d: (%0d, %0d), %0d erased, %0d symbols",
                      lg_n,
                      n,
                      job.k(),
                      job.erased_count(),
                      symbols
                      ));
      host.submit(job, lg_n % ev_pkg::NumQueues);
    end
    host.wait_done(budget);
  endtask
endclass

// k/n = 0.5 with a lone shard off the 64-byte grid, read or rebuilt
class ev_test_recover_half_rate extends ev_decode_test;
  function new(ev_env env);
    super.new(env, "recover_half_rate", ev_pkg::OpRecover);
  endfunction

  virtual task body();
    ev_job job;
    int unsigned chosen[$];
    start_host();

    // Rebuilt at 2 bytes off the grid, with 31 more
    job = host.new_job("half_rebuilt", ev_pkg::OpRecover, 64, 5, 1024);
    move_shard(job, 5, 2);
    host.place_job(job);
    make_codeword(job);
    pick(0, 63, 32, chosen);
    if (!(5 inside {chosen})) chosen[0] = 5;
    erase_shards(job, chosen);
    host.submit(job, 0);

    // Read at 34 bytes off the grid, every data shard erased
    job = host.new_job("half_read", ev_pkg::OpRecover, 64, 5, 1024);
    move_shard(job, 40, 34);
    host.place_job(job);
    make_codeword(job);
    erase_random(job, 32, PlaceData);
    host.submit(job, 1);

    // (2, 1): the parity rebuilt off the grid, then the data shard
    job = host.new_job("pair_parity", ev_pkg::OpRecover, 2, 0, 640);
    move_shard(job, 1, 34);
    host.place_job(job);
    make_codeword(job);
    chosen = '{1};
    erase_shards(job, chosen);
    host.submit(job, 2);

    job = host.new_job("pair_data", ev_pkg::OpRecover, 2, 0, 640);
    move_shard(job, 0, 2);
    move_shard(job, 1, 34);
    host.place_job(job);
    make_codeword(job);
    chosen = '{0};
    erase_shards(job, chosen);
    host.submit(job, 3);
    host.wait_done(budget);
  endtask
endclass

// More than n - k marked: INVALID after the pointer list, then a legal job
class ev_test_recover_invalid extends ev_decode_test;
  function new(ev_env env);
    super.new(env, "recover_invalid", ev_pkg::OpRecover);
  endfunction

  virtual task body();
    ev_job job;
    start_host();
    job = stripe_job("over_by_one", ev_pkg::OpRecover, 64, 4, 256);
    erase_random(job, 17, PlaceMixed);
    host.submit(job, 0);

    job = stripe_job("t1_two", ev_pkg::OpRecover, 9, 0, 64);
    erase_random(job, 2, PlaceMixed);
    host.submit(job, 0);

    job = stripe_job("all_marked", ev_pkg::OpRecover, 16, 3, 128);
    erase_random(job, 16, PlaceMixed);
    host.submit(job, 0);

    job = stripe_job("legal_after", ev_pkg::OpRecover, 16, 3, 128);
    erase_random(job, 8, PlaceMixed);
    host.submit(job, 0);
    host.wait_done(budget);
  endtask
endclass

// SLVERR and DECERR on shard reads, SLVERR on a write-out
class ev_test_recover_errors extends ev_decode_test;
  function new(ev_env env);
    super.new(env, "recover_errors", ev_pkg::OpRecover);
  endfunction

  virtual function void configure();
    mem.set_backpressure(80);
  endfunction

  virtual task body();
    ev_job data_read;
    ev_job parity_read;
    ev_job write_out;
    ev_job after;
    int unsigned chosen[$];
    start_host();

    // Tiles of 512 columns, so a 4 KiB shard has four; the error sits in tile 1
    data_read = stripe_job("read_slverr", ev_pkg::OpRecover, 256, 6, 4096);
    pick(0, 69, 10, chosen);
    erase_shards(data_read, chosen);
    mem.add_error_range(data_read.shard_addr[70] + 1536, 64, 1, 0, ev_pkg::AxiRespSlverr);
    host.submit(data_read, 0, 0);
    expect_status(data_read, ev_pkg::CplReadError);

    parity_read = stripe_job("read_decerr", ev_pkg::OpRecover, 256, 6, 4096);
    erase_random(parity_read, 30, PlaceData);
    mem.add_error_range(parity_read.shard_addr[200] + 256, 64, 1, 0, ev_pkg::AxiRespDecerr);
    host.submit(parity_read, 0, 0);
    expect_status(parity_read, ev_pkg::CplReadError);

    // The rebuilt shard 30 is refused in tile 2
    write_out = stripe_job("write_slverr", ev_pkg::OpRecover, 256, 6, 4096);
    pick(0, 255, 20, chosen);
    foreach (chosen[i]) if (chosen[i] == 30) chosen.delete(i);
    chosen.push_back(30);
    erase_shards(write_out, chosen);
    mem.add_error_range(write_out.shard_addr[30] + 2048 + 128, 64, 0, 1, ev_pkg::AxiRespSlverr);
    host.submit(write_out, 0, 0);
    expect_status(write_out, ev_pkg::CplWriteError);

    after = stripe_job("after_errors", ev_pkg::OpRecover, 32, 4, 512);
    erase_random(after, 16, PlaceMixed);
    host.submit(after, 0);
    host.wait_done(budget);

    check_error_index(data_read, 70);
    check_error_index(parity_read, 200);
    check_error_index(write_out, 30);
  endtask
endclass

// A shard that is bad but not marked: the tile that holds it fails its check,
// so the RECOVER completes FAILED with only the earlier tiles written
class ev_test_recover_failed extends ev_decode_test;
  // Erased bytes from the failing tile on, as they stood before the job
  protected byte unsigned kept[ev_job][longint unsigned];

  function new(ev_env env);
    super.new(env, "recover_failed", ev_pkg::OpRecover);
    budget = 3_000_000;
  endfunction

  // Erases the listed shards and corrupts one symbol of an unmarked one
  function ev_job failing_job(string job_name, int unsigned n, int unsigned lg_t,
                              int unsigned bytes, int unsigned erased_count, int unsigned bad_shard,
                              int unsigned bad_column);
    ev_job job = stripe_job(job_name, ev_pkg::OpRecover, n, lg_t, bytes);
    int unsigned chosen[$];
    pick(0, n - 1, erased_count + 1, chosen);
    foreach (chosen[i]) begin
      if (chosen[i] == bad_shard) begin
        chosen.delete(i);
        break;
      end
    end
    while (chosen.size() > erased_count) void'(chosen.pop_back());
    erase_shards(job, chosen);
    corrupt_symbol(job, bad_shard, bad_column);
    return job;
  endfunction

  function void keep_tail(ev_job job, int unsigned first_column);
    foreach (job.erased[i]) begin
      if (!job.erased[i]) continue;
      for (int unsigned b = 2 * first_column; b < job.shard_bytes; b++) begin
        kept[job][job.shard_addr[i]+b] = mem.read_byte(job.shard_addr[i] + b);
      end
    end
  endfunction

  // Record, status array and unwritten tiles, from what the test planted
  function void check_failed(ev_job job, bit data_written);
    int unsigned changed = 0;
    int unsigned wrong_codes = 0;
    check_outcome(job, ev_pkg::CplFailed, data_written);
    if (job.done && job.record.bad_count != job.erased_count()) begin
      ev_tb_log::error(name, $sformatf(
                       "%s bad-shard count %0d, %0d shards are marked",
                       job.name,
                       job.record.bad_count,
                       job.erased_count()
                       ));
    end
    if (job.done && job.record.error_index != ErrorIndexNone) begin
      ev_tb_log::error(name, $sformatf(
                       "%s error index 0x%0h on FAILED", job.name, job.record.error_index));
    end
    if (kept.exists(job)) begin
      byte unsigned stored[longint unsigned] = kept[job];
      foreach (stored[addr]) if (mem.read_byte(addr) != stored[addr]) changed++;
    end
    if (changed != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s changed %0d bytes of its erased shards in or after the failing tile",
                       job.name,
                       changed
                       ));
    end
    if (!job.status_enabled()) return;
    for (int unsigned i = 0; i < job.n; i++) begin
      byte unsigned wanted = job.erased[i] ? ev_pkg::ShardUnrecovered : ev_pkg::ShardOk;
      if (mem.read_byte(job.status_addr + i) != wanted && wrong_codes++ < 4) begin
        ev_tb_log::error(name, $sformatf(
                         "%s status byte %0d is %0d, expected %0d",
                         job.name,
                         i,
                         mem.read_byte(
                             job.status_addr + i
                         ),
                         wanted
                         ));
      end
    end
  endfunction

  virtual task body();
    ev_job late;
    ev_job early;
    ev_job single;
    ev_job after;
    start_host();

    // Tiles of 512 columns, four to a 4 KiB shard. The bad symbol sits in
    // column 1,100 of tile 2, so tiles 0 and 1 are written.
    late = failing_job("bad_in_tile2", 256, 6, 4096, 20, 40, 1100);
    keep_tail(late, 1024);
    host.submit(late, 0, 0);

    // Parity shard bad in column 7, 63 of 64 erased: nothing written
    early = failing_job("bad_in_tile0", 256, 6, 4096, 63, 230, 7);
    keep_tail(early, 0);
    host.submit(early, 0, 0);

    // One tile, no status array
    single = failing_job("one_tile", 16, 3, 64, 2, 3, 5);
    single.flags = 0;
    keep_tail(single, 0);
    host.submit(single, 0, 0);

    after = stripe_job("legal_after", ev_pkg::OpRecover, 32, 4, 512);
    erase_random(after, 16, PlaceMixed);
    host.submit(after, 0);
    host.wait_done(budget);
    if (!built) return;

    check_failed(late, 1);
    check_failed(early, 0);
    check_failed(single, 0);
    check_outcome(after, ev_pkg::CplOk);
  endtask
endclass

// Abort while a tile is computed (nothing written) and while a tile is written
class ev_test_recover_abort extends ev_decode_test;
  function new(ev_env env);
    super.new(env, "recover_abort", ev_pkg::OpRecover);
    budget = 3_000_000;
  endfunction

  virtual function void configure();
    mem.set_far();
    mem.set_backpressure(90);
  endfunction

  virtual task body();
    ev_job computing;
    ev_job writing;
    ev_job after;
    longint unsigned beats;
    start_host();

    // One tile of 128 columns with n - k = 512, so the compute is long
    computing = stripe_job("abort_compute", ev_pkg::OpRecover, 1024, 9, 256);
    erase_random(computing, 512, PlaceParity);

    // Four tiles of 2,048 columns and slow write responses
    writing = stripe_job("abort_write", ev_pkg::OpRecover, 64, 5, 16384);
    erase_random(writing, 32, PlaceMixed);
    after = stripe_job("after_aborts", ev_pkg::OpRecover, 64, 4, 1024);
    erase_random(after, 16, PlaceMixed);

    if (!built) begin
      host.submit(computing, 0);
      host.submit(writing, 1);
      host.submit(after, 1);
      host.wait_done(budget);
      return;
    end

    beats = mem.read_beats;
    host.submit(computing, 0);
    wait_computing(computing, beats, 1_000_000);
    env.wait_cycles(2000);
    abort_job(computing);

    host.submit(writing, 1);
    host.submit(after, 1);
    wait_writing(writing, 1_000_000);
    abort_job(writing);
    host.wait_done(budget);

    check_outcome(computing, ev_pkg::CplAborted, 0);
    check_outcome(writing, ev_pkg::CplAborted, 1);
    check_outcome(after, ev_pkg::CplOk);
  endtask
endclass

// Reset while a RECOVER reads and writes, then RECOVER again after reprogramming
class ev_test_recover_reset extends ev_decode_test;
  function new(ev_env env);
    super.new(env, "recover_reset", ev_pkg::OpRecover);
    budget = 3_000_000;
  endfunction

  virtual function void configure();
    mem.set_far();
  endfunction

  virtual task body();
    ev_job cut;
    ev_job again;
    start_host();
    cut = stripe_job("cut", ev_pkg::OpRecover, 256, 6, 4096);
    erase_random(cut, 64, PlaceMixed);
    host.submit(cut, 3);
    if (built) begin
      wait_writing(cut, 1_000_000);
      env.wait_cycles($urandom_range(400, 0));
      ev_tb_log::info(name, $sformatf(
                      "reset with %0d reads and %0d writes outstanding",
                      mem.outstanding_reads(),
                      mem.outstanding_writes()
                      ));
      reset_engine();
      if (cut.done) ev_tb_log::error(name, "the RECOVER finished before the reset");
    end
    again = stripe_job("after_reset", ev_pkg::OpRecover, 256, 6, 1024);
    erase_random(again, 64, PlaceMixed);
    host.submit(again, 3);
    host.wait_done(budget);
  endtask
endclass

// Rows in B are never loaded, and read as zero though the half holds stale
// rows: an ENCODE fills both halves, then RECOVER runs four tiles per half pair
class ev_test_recover_masked extends ev_decode_test;
  function new(ev_env env);
    super.new(env, "recover_masked", ev_pkg::OpRecover);
    budget = 4_000_000;
  endfunction

  virtual task body();
    ev_job fill;
    ev_job first;
    ev_job second;
    int unsigned chosen[$];
    start_host();
    fill = encode_job("stale_fill", 1024, 6, 2048);
    host.submit(fill, 0);

    // Data rows only, the ones that the ENCODE loaded
    first = stripe_job("masked_data", ev_pkg::OpRecover, 1024, 6, 1024);
    erase_random(first, 64, PlaceData);
    host.submit(first, 0);

    // Same shape, another set, so rows rebuilt by the first are now read
    second = stripe_job("masked_again", ev_pkg::OpRecover, 1024, 6, 1024);
    pick_shards(second, 64, PlaceMixed, chosen);
    erase_shards(second, chosen);
    host.submit(second, 0);
    host.wait_done(budget);
  endtask
endclass

// Refill of a half while the other half's rebuilt rows are written out, with
// slow reads and writes, at n = N and with padding rows
class ev_test_recover_refill extends ev_decode_test;
  function new(ev_env env);
    super.new(env, "recover_refill", ev_pkg::OpRecover);
    budget = 4_000_000;
  endfunction

  virtual function void configure();
    mem.set_far();
    mem.set_backpressure(70);
  endfunction

  virtual task body();
    ev_job full;
    ev_job padded;
    start_host();

    // 32-column tiles, four of them
    full = stripe_job("refill_4096", ev_pkg::OpRecover, 4096, 11, 256);
    erase_random(full, 2048, PlaceMixed);
    host.submit(full, 0);

    padded = stripe_job("refill_3000", ev_pkg::OpRecover, 3000, 10, 256);
    erase_random(padded, 1024, PlaceMixed);
    host.submit(padded, 1);
    host.wait_done(budget);
  endtask
endclass

// RECOVER (4096, 2048) with chunk 0 erased and 4 KiB shards, against the bound. The
// stripe is built from a few encoded columns, so the model neither encodes nor decodes it.
class ev_test_recover_perf extends ev_decode_test;
  // Model bound for this workload, printed by make model-count
  localparam real BoundCycles = 5_788_288.0;
  localparam real Target = 1.3;
  localparam int unsigned BaseColumns = 8;

  function new(ev_env env);
    super.new(env, "recover_perf", ev_pkg::OpRecover);
    budget = 12_000_000;
  endfunction

  virtual function void configure();
    mem.set_far();
    mem.set_backpressure(100);
  endfunction

  // Every column of the stripe is one of a few encoded columns times its own nonzero
  // factor. The code is linear, so each column is a codeword, and since no chunk of a
  // base column is zero, no chunk of the stripe is. The stripe is kept in the job as the
  // RECOVER result.
  function void scaled_stripe(ev_job job);
    ev_code code = model.code_for(job.n, job.k());
    int unsigned symbols = model.shard_symbols(job);
    ev_vec_t bases[BaseColumns];
    foreach (bases[b]) begin
      ev_vec_t data = new[job.k()];
      foreach (data[i]) data[i] = ev_sym_t'($urandom_range(model.gf.order, 1));
      bases[b] = code.encode(data);
      for (int unsigned c = 0; c < code.chunks; c++) begin
        bit live = 0;
        for (int unsigned i = c * job.t(); i < (c + 1) * job.t() && i < job.n; i++) begin
          live |= bases[b][i] != 0;
        end
        if (!live) ev_tb_log::error(name, $sformatf("base column %0d has chunk %0d zero", b, c));
      end
    end
    job.known_stripe = code.new_stripe(symbols);
    for (int unsigned p = 0; p < symbols; p++) begin
      ev_sym_t factor = ev_sym_t'($urandom_range(model.gf.order, 1));
      for (int unsigned position = 0; position < job.n; position++) begin
        job.known_stripe[position][p] = model.gf.mul(bases[p%BaseColumns][position], factor);
      end
    end
    foreach (job.shard_addr[i]) begin
      model.write_shard(job.shard_addr[i], job.known_stripe[job.position_of(i)]);
    end
  endfunction

  virtual task body();
    ev_job job;
    longint unsigned start;
    real bound;
    real ratio;
    start_host();
    job = host.new_job("recover_4096", ev_pkg::OpRecover, 4096, 11, 4096);
    host.place_job(job, 0);
    scaled_stripe(job);
    erase_random(job, 2048, PlaceParity);
    if (!built) begin
      host.submit(job, 0);
      host.wait_done(budget);
      ev_tb_log::error(name, "RECOVER is not built, so there is nothing to measure");
      return;
    end
    start = env.ctrl.cycle;
    host.submit(job, 0);
    host.wait_done(budget);
    if (!job.done) return;
    bound = real'(job.prediction.butterflies) / 16.0;
    if (bound != BoundCycles) begin
      ev_tb_log::error(
          name, $sformatf(
          "the model counts %0.0f cycles for this job, the bound is %0.0f", bound, BoundCycles));
    end
    ratio = real'(job.record_cycle - start) / BoundCycles;
    $display("MEASURE recover cycles = %0d, bound %0.0f cycles", job.record_cycle - start,
             BoundCycles);
    measure("recover_cycles_over_bound", ratio, Target, 0);
    if (ratio > Target) begin
      ev_tb_log::error(name, $sformatf("%0.3f times the bound, the target is %0.1f", ratio, Target
                       ));
    end
  endtask
endclass
