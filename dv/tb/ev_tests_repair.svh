// REPAIR tests

virtual class ev_repair_test extends ev_decode_test;
  function new(ev_env env, string name);
    super.new(env, name, ev_pkg::OpRepair);
  endfunction

  // Where the errors of a stripe sit: all in one column, each bad shard in a
  // few columns of the first tile, or every bad shard in every column of a tile
  typedef enum int {
    SpreadOneColumn,
    SpreadSomeColumns,
    SpreadWholeTile
  } spread_e;

  function int unsigned tile_columns(ev_job job);
    int unsigned tile = model.half_symbols >> ev_job_model::lg_ceil(job.n);
    return (tile < model.shard_symbols(job)) ? tile : model.shard_symbols(job);
  endfunction

  // Corrupts the shards, from column first on, as the spread says
  function void plant(ev_job job, const ref int unsigned shards[$], input spread_e spread,
                      input int unsigned first = 0);
    int unsigned width = tile_columns(job);
    int unsigned symbols = model.shard_symbols(job);
    int unsigned column = first + $urandom_range(width - 1, 0);
    foreach (shards[s]) begin
      case (spread)
        SpreadOneColumn: corrupt_symbol(job, shards[s], column);
        SpreadSomeColumns: begin
          int unsigned columns[$];
          pick(first, first + width - 1, $urandom_range(3, 1), columns);
          foreach (columns[c]) corrupt_symbol(job, shards[s], columns[c]);
        end
        default: begin
          for (int unsigned c = first; c < first + width && c < symbols; c++) begin
            corrupt_symbol(job, shards[s], c);
          end
        end
      endcase
    end
  endfunction

  // e bad shards outside the f erased ones
  function void pick_errors(ev_job job, int unsigned e, ref int unsigned shards[$]);
    int unsigned pool[$];
    for (int unsigned i = 0; i < job.n; i++) if (!job.erased[i]) pool.push_back(i);
    pool.shuffle();
    shards.delete();
    for (int unsigned i = 0; i < e; i++) shards.push_back(pool[i]);
  endfunction
endclass

// Two directed cases: 2e + f = n - k with a solve limit of 1, and two bad
// shards in different columns of one tile at T = 8 with a solve limit of 1
class ev_test_repair extends ev_repair_test;
  function new(ev_env env);
    super.new(env, "repair");
  endfunction

  virtual task body();
    ev_job on_bound;
    ev_job two_columns;
    int unsigned planted_on_bound[$];
    int unsigned planted_two[$];
    int unsigned chosen[$];
    start_host();

    on_bound = stripe_job("repair_on_bound", ev_pkg::OpRepair, 64, 4, 256);
    chosen   = '{5, 50};
    erase_shards(on_bound, chosen);
    for (int e = 0; e < 7; e++) begin
      corrupt_symbol(on_bound, 8 * e + 3, 3 * e);
      planted_on_bound.push_back(8 * e + 3);
    end
    on_bound.solve_limit = 1;
    host.submit(on_bound, 0);

    two_columns = stripe_job("repair_two_columns", ev_pkg::OpRepair, 32, 3, 128);
    corrupt_symbol(two_columns, 4, 0);
    corrupt_symbol(two_columns, 20, 9);
    planted_two = '{4, 20};
    two_columns.solve_limit = 1;
    host.submit(two_columns, 1);
    host.wait_done(budget);

    expect_repaired(on_bound, planted_on_bound);
    expect_repaired(two_columns, planted_two);
  endtask
endclass

// Random stripes with 2e + f <= n - k, half of them on the bound, over codes
// up to (1024, 768), with every spread of the errors
class ev_test_repair_random extends ev_repair_test;
  int unsigned rounds = 2;

  function new(ev_env env);
    super.new(env, "repair_random");
    budget = 6_000_000;
  endfunction

  virtual function void configure();
    mem.set_backpressure(70);
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  virtual task body();
    ev_job jobs[$];
    int unsigned planted[$][$];
    int unsigned shapes[5][4] = '{
        '{16, 3, 24, 4},
        '{24, 3, 40, 4},
        '{64, 4, 96, 8},
        '{128, 5, 300, 8},
        '{1024, 8, 260, 6}
    };
    start_host();
    for (int unsigned round = 0; round < rounds; round++) begin
      foreach (shapes[s]) begin
        for (int spread = SpreadOneColumn; spread <= SpreadWholeTile; spread++) begin
          spread_e kind = spread_e'(spread);
          int unsigned n = shapes[s][0];
          int unsigned t = 1 << shapes[s][1];
          int unsigned on_bound = $urandom_range(1, 0);
          int unsigned e = $urandom_range(shapes[s][3], 1);
          int unsigned f;
          int unsigned chosen[$];
          int unsigned shards[$];
          ev_job job;
          if (2 * e > t) e = t / 2;
          f = on_bound ? t - 2 * e : $urandom_range(t - 2 * e, 0);
          job = stripe_job(
              $sformatf(
                  "r%0d_%0d_%0d_%s", round, n, t, kind.name()
              ),
              ev_pkg::OpRepair,
              n,
              shapes[s][1],
              2 * shapes[s][2],
              round[0]
          );
          if (f != 0) begin
            pick(0, n - 1, f, chosen);
            erase_shards(job, chosen);
          end
          pick_errors(job, e, shards);
          plant(job, shards, kind);
          job.solve_limit = 8'($urandom_range(2, 0));
          ev_tb_log::debug(name, $sformatf("%s: f %0d, e %0d", job.name, f, e));
          host.submit(job, $urandom_range(ev_pkg::NumQueues - 1, 0));
          jobs.push_back(job);
          planted.push_back(shards);
        end
      end
    end
    host.wait_done(budget);
    foreach (jobs[i]) expect_repaired(jobs[i], planted[i]);
  endtask
endclass

// One to three errors beyond the bound: corrected, another codeword or
// FAILED, never a written non-codeword and never a later tile touched
class ev_test_repair_beyond extends ev_repair_test;
  function new(ev_env env);
    super.new(env, "repair_beyond");
    budget = 6_000_000;
  endfunction

  virtual task body();
    ev_job jobs[$];
    int unsigned counts[ev_pkg::cpl_status_e];
    start_host();

    // Small codes, one tile
    for (int i = 0; i < 12; i++) begin
      int unsigned shape = i % 3;
      int unsigned n = (shape == 0) ? 16 : (shape == 1) ? 24 : 64;
      int unsigned lg_t = (shape == 2) ? 5 : 3;
      int unsigned t = 1 << lg_t;
      int unsigned over = $urandom_range(3, 1);
      int unsigned e = $urandom_range((t + over) / 2, 1);
      int unsigned f = (t + over > 2 * e) ? t + over - 2 * e : 0;
      int unsigned chosen[$];
      int unsigned shards[$];
      ev_job job;
      if (f > t) f = t;
      job = stripe_job($sformatf("small%0d_%0d", i, n), ev_pkg::OpRepair, n, lg_t, 16);
      if (f != 0) begin
        pick(0, n - 1, f, chosen);
        erase_shards(job, chosen);
      end
      pick_errors(job, e, shards);
      plant(job, shards, spread_e'(i % 3));
      host.submit(job, i % ev_pkg::NumQueues);
      jobs.push_back(job);
    end

    // Three tiles of 512 columns: tile 0 within the bound, tile 1 beyond it
    for (int i = 0; i < 3; i++) begin
      int unsigned chosen[$];
      int unsigned shards[$];
      ev_job job = stripe_job($sformatf("tiles%0d", i), ev_pkg::OpRepair, 256, 6, 3072);
      pick(0, 255, 50, chosen);
      erase_shards(job, chosen);
      pick_errors(job, 8 + i, shards);
      plant(job, shards, spread_e'(i), 512);
      host.submit(job, 5 + i);
      jobs.push_back(job);
    end
    host.wait_done(budget);

    foreach (jobs[i]) begin
      if (jobs[i].done) counts[jobs[i].seen_status]++;
    end
    foreach (counts[status]) begin
      ev_tb_log::info(name, $sformatf("%0d stripes %s", counts[status], status.name()));
    end
  endtask
endclass

// The solve limit: five bad shards in five columns at T = 8 need five solves
// (beyond the bound), so the raised limit of four fails and a limit of five passes
class ev_test_repair_limit extends ev_repair_test;
  function new(ev_env env);
    super.new(env, "repair_limit");
  endfunction

  virtual task body();
    ev_job limited;
    ev_job enough;
    int unsigned shards[$];
    start_host();

    limited = stripe_job("limit_raised", ev_pkg::OpRepair, 16, 3, 64);
    pick(0, 15, 5, shards);
    foreach (shards[s]) corrupt_symbol(limited, shards[s], 3 * s + 1);
    limited.solve_limit = 0;
    host.submit(limited, 0);

    enough = stripe_job("limit_enough", ev_pkg::OpRepair, 16, 3, 64);
    foreach (shards[s]) corrupt_symbol(enough, shards[s], 3 * s + 1);
    enough.solve_limit = 5;
    host.submit(enough, 1);
    host.wait_done(budget);

    if (!built) return;
    check_outcome(limited, ev_pkg::CplFailed, 0);
    if (limited.record.solves != 4) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s used %0d solves, the raised limit is 4", limited.name, limited.record.solves));
    end
    expect_repaired(enough, shards);
  endtask
endclass

// B grows in tile 1 while tile 2 is prefetched in the other half and tile 0's
// rows are still being written out (slow write responses); the located shards
// are also bad in tile 2, which must be decoded without them
class ev_test_repair_prefetch extends ev_repair_test;
  function new(ev_env env);
    super.new(env, "repair_prefetch");
    budget = 4_000_000;
  endfunction

  virtual function void configure();
    mem.read_latency_min  = 20;
    mem.read_latency_max  = 60;
    mem.write_latency_min = 300;
    mem.write_latency_max = 400;
    mem.set_backpressure(80);
  endfunction

  virtual task body();
    int unsigned chosen[$];
    int unsigned shards[$];
    ev_job job;
    start_host();

    // Tiles of 512 columns, four of them
    job = stripe_job("prefetch", ev_pkg::OpRepair, 256, 6, 4096);
    pick(0, 255, 20, chosen);
    erase_shards(job, chosen);
    pick_errors(job, 5, shards);
    plant(job, shards, SpreadSomeColumns, 512);
    plant(job, shards, SpreadOneColumn, 1024);
    host.submit(job, 0);
    host.wait_done(budget);
    expect_repaired(job, shards);
  endtask
endclass

// n - k = 1, where no key equation can locate an error. VERIFY with one bad shard,
// two in one column, two over two columns and two over two tiles gives MISMATCH
// with no suspects, a solve per failing column and UNLOCATED. REPAIR with one
// error fails, after one solve or at a limit of 0, and one erasure is rebuilt.
class ev_test_one_parity extends ev_verify_test;
  function new(ev_env env);
    super.new(env, "one_parity");
  endfunction

  // FAILED with nothing located and nothing written
  function void expect_failed(ev_job job, int unsigned solves);
    if (!built) return;
    check_outcome(job, ev_pkg::CplFailed, 0);
    if (job.done && (job.record.solves != solves || job.record.bad_count != 0)) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %0d solves and %0d bad shards, the test needs %0d and 0",
                       job.name,
                       job.record.solves,
                       job.record.bad_count,
                       solves
                       ));
    end
  endfunction

  virtual task body();
    ev_job clean;
    ev_job one_bad;
    ev_job one_column;
    ev_job two_columns;
    ev_job two_tiles;
    ev_job error_at_limit;
    ev_job error_solved;
    ev_job error_tile_1;
    ev_job erasure;
    ev_job erased_parity;
    ev_job erasure_and_error;
    int unsigned none[$];
    int unsigned chosen[$];
    int unsigned tile;
    start_host();

    // VERIFY
    clean = stripe_job("t1_clean", ev_pkg::OpVerify, 17, 0, 64);
    submit(clean, 0);
    one_bad = stripe_job("t1_one_bad", ev_pkg::OpVerify, 17, 0, 64);
    corrupt_symbol(one_bad, 5, 3);
    submit(one_bad, 1);
    one_column = stripe_job("t1_two_in_one_column", ev_pkg::OpVerify, 43, 0, 128);
    corrupt_symbol(one_column, 2, 7);
    corrupt_symbol(one_column, 42, 7);
    submit(one_column, 2);
    two_columns = stripe_job("t1_two_columns", ev_pkg::OpVerify, 43, 0, 128);
    corrupt_symbol(two_columns, 4, 1);
    corrupt_symbol(two_columns, 30, 50);
    submit(two_columns, 3);
    tile = model.half_symbols >> ev_job_model::lg_ceil(223);
    two_tiles = stripe_job("t1_two_tiles", ev_pkg::OpVerify, 223, 0, bytes_of(tile + 5));
    corrupt_symbol(two_tiles, 100, 3);
    corrupt_symbol(two_tiles, 222, tile + 2);
    submit(two_tiles, 4);

    // REPAIR
    error_at_limit = stripe_job("t1_error_limit_0", ev_pkg::OpRepair, 17, 0, 64);
    corrupt_symbol(error_at_limit, 6, 2);
    error_at_limit.solve_limit = 0;
    host.submit(error_at_limit, 5);
    error_solved = stripe_job("t1_error_limit_1", ev_pkg::OpRepair, 43, 0, 128);
    corrupt_symbol(error_solved, 11, 40);
    error_solved.solve_limit = 1;
    host.submit(error_solved, 6);
    error_tile_1 = stripe_job("t1_errors_tile_1", ev_pkg::OpRepair, 223, 0, bytes_of(tile + 5));
    corrupt_symbol(error_tile_1, 9, tile + 1);
    corrupt_symbol(error_tile_1, 200, tile + 4);
    error_tile_1.solve_limit = 2;
    host.submit(error_tile_1, 7);
    erasure = stripe_job("t1_erasure", ev_pkg::OpRepair, 17, 0, 64);
    chosen  = '{9};
    erase_shards(erasure, chosen);
    host.submit(erasure, 0);
    erased_parity = stripe_job("t1_erased_parity", ev_pkg::OpRepair, 43, 0, 128);
    chosen = '{42};
    erase_shards(erased_parity, chosen);
    erased_parity.solve_limit = 1;
    host.submit(erased_parity, 1);

    // Beyond the bound the erasure leaves no check, so the model alone gives the outcome
    erasure_and_error = stripe_job("t1_erasure_and_error", ev_pkg::OpRepair, 17, 0, 64);
    chosen = '{3};
    erase_shards(erasure_and_error, chosen);
    corrupt_symbol(erasure_and_error, 10, 20);
    host.submit(erasure_and_error, 2);
    host.wait_done(budget);

    expect_clean(clean);
    expect_outcome(one_bad, none, 1, 1);
    expect_outcome(one_column, none, 1, 1);
    expect_outcome(two_columns, none, 2, 1);
    expect_outcome(two_tiles, none, 2, 1);
    check_no_shard_writes();
    expect_failed(error_at_limit, 0);
    expect_failed(error_solved, 1);
    expect_failed(error_tile_1, 1);
    expect_repaired(erasure, none);
    expect_repaired(erased_parity, none);
    if (built && erasure_and_error.done) begin
      ev_tb_log::info(name, $sformatf(
                      "%s: %s, %0d bad shards, %0d solves (model: %s)",
                      erasure_and_error.name,
                      erasure_and_error.seen_status.name(),
                      erasure_and_error.record.bad_count,
                      erasure_and_error.record.solves,
                      erasure_and_error.prediction.status.name()
                      ));
    end
  endtask
endclass
