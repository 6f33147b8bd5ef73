// VERIFY tests

virtual class ev_verify_test extends ev_decode_test;
  ev_write_watch watch;
  ev_job jobs[$];

  // Where the bad symbols of a stripe sit
  typedef enum int {
    SpreadOneColumn,
    SpreadSomeColumns,
    SpreadWholeTile,
    SpreadTiles
  } spread_e;

  function new(ev_env env, string name);
    super.new(env, name, ev_pkg::OpVerify);
    watch = new();
    mem.listeners.push_back(watch);
  endfunction

  task submit(ev_job job, int unsigned queue);
    host.submit(job, queue);
    jobs.push_back(job);
  endtask

  function int unsigned tile_columns(ev_job job);
    return model.half_symbols >> ev_job_model::lg_ceil(job.n);
  endfunction

  // Shard length in bytes for a number of symbols, even at m = 8
  function int unsigned bytes_of(int unsigned symbols);
    int unsigned bytes = symbols * model.symbol_bytes();
    return bytes + bytes % 2;
  endfunction

  // Corrupts the listed shards, each in every listed column
  function void corrupt(ev_job job, const ref int unsigned shards[$],
                        const ref int unsigned columns[$]);
    foreach (shards[s]) foreach (columns[c]) corrupt_symbol(job, shards[s], columns[c]);
  endfunction

  // Corrupts the shards as the spread says: all in one column, each in one to
  // three columns of tile 0, each in every column of tile 0, or each in one
  // column of a random tile
  function void plant(ev_job job, const ref int unsigned shards[$], input spread_e spread);
    int unsigned symbols = model.shard_symbols(job);
    int unsigned width = (tile_columns(job) < symbols) ? tile_columns(job) : symbols;
    int unsigned tiles = (symbols + tile_columns(job) - 1) / tile_columns(job);
    int unsigned column = $urandom_range(width - 1, 0);
    foreach (shards[s]) begin
      case (spread)
        SpreadOneColumn: corrupt_symbol(job, shards[s], column);
        SpreadSomeColumns: begin
          int unsigned columns[$];
          pick(0, width - 1, $urandom_range(3, 1), columns);
          foreach (columns[c]) corrupt_symbol(job, shards[s], columns[c]);
        end
        SpreadWholeTile: begin
          for (int unsigned c = 0; c < width; c++) corrupt_symbol(job, shards[s], c);
        end
        default: begin
          int unsigned tile = $urandom_range(tiles - 1, 0);
          int unsigned first = tile * tile_columns(job);
          int unsigned last = first + tile_columns(job);
          if (last > symbols) last = symbols;
          corrupt_symbol(job, shards[s], $urandom_range(last - 1, first));
        end
      endcase
    end
  endfunction

  // VERIFY writes no shard, so the memory must see no write burst to one
  function void check_no_shard_writes();
    foreach (jobs[j]) begin
      int unsigned count = watch.shard_bursts(jobs[j]);
      if (count != 0) begin
        ev_tb_log::error(name, $sformatf("%s: %0d write bursts to its shards", jobs[j].name, count
                         ));
      end
    end
  endfunction

  function void report_outcome(ev_job job);
    if (!built || !job.done) return;
    ev_tb_log::info(name, $sformatf(
                    "%s: %s, %0d suspects, %0d solves, UNLOCATED %0d (model: %s, %0d, %0d, %0d)",
                    job.name,
                    job.seen_status.name(),
                    job.record.bad_count,
                    job.record.solves,
                    job.record.flags[RecordUnlocatedBit],
                    job.prediction.status.name(),
                    job.prediction.bad_count,
                    job.prediction.solves,
                    job.prediction.unlocated
                    ));
  endfunction

  // Within min(n - k, 256) / 2 the suspects are exactly the corrupted shards,
  // whatever the model says; the model must say the same, or the stimulus is wrong
  function void expect_suspects(ev_job job, int unsigned suspects[$]);
    bit is_suspect[int unsigned];
    int unsigned wrong = 0;
    int unsigned model_wrong = 0;
    if (!built) return;
    foreach (suspects[i]) is_suspect[suspects[i]] = 1;
    if (job.prediction.status != ev_pkg::CplMismatch || job.prediction.bad_count != suspects.size() ||
        job.prediction.unlocated) begin
      model_wrong++;
    end
    for (int unsigned i = 0; i < job.n; i++) begin
      byte unsigned wanted = is_suspect.exists(i) ? ev_pkg::ShardLocated : ev_pkg::ShardOk;
      if (job.prediction.status_bytes[i] != wanted) model_wrong++;
    end
    if (model_wrong != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: the model gives %s with %0d suspects for %0d planted bad shards",
                       job.name,
                       job.prediction.status.name(),
                       job.prediction.bad_count,
                       suspects.size()
                       ));
    end
    if (!job.done) return;
    if (job.seen_status != ev_pkg::CplMismatch || job.record.bad_count != suspects.size() ||
        job.record.flags[RecordUnlocatedBit]) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %s, %0d suspects, UNLOCATED %0d, the test planted %0d bad shards",
                       job.name,
                       job.seen_status.name(),
                       job.record.bad_count,
                       job.record.flags[RecordUnlocatedBit],
                       suspects.size()
                       ));
    end
    if (!job.status_enabled()) return;
    for (int unsigned i = 0; i < job.n; i++) begin
      byte unsigned code = mem.read_byte(job.status_addr + i);
      byte unsigned wanted = is_suspect.exists(i) ? ev_pkg::ShardLocated : ev_pkg::ShardOk;
      if (code != wanted && wrong++ < 4) begin
        ev_tb_log::error(name, $sformatf(
                         "%s status byte %0d is %0d, expected %0d", job.name, i, code, wanted));
      end
    end
  endfunction

  // A stripe built to a known outcome: the suspects, the solves and UNLOCATED.
  // The model must agree, or the stimulus missed its case.
  function void expect_outcome(ev_job job, int unsigned suspects[$], int unsigned solves,
                               bit unlocated);
    bit is_suspect[int unsigned];
    int unsigned model_wrong = 0;
    int unsigned wrong = 0;
    if (!built) return;
    foreach (suspects[i]) is_suspect[suspects[i]] = 1;
    if (job.prediction.status != ev_pkg::CplMismatch || job.prediction.bad_count != suspects.size() ||
        job.prediction.solves != solves || job.prediction.unlocated != unlocated) begin
      model_wrong++;
    end
    for (int unsigned i = 0; i < job.n; i++) begin
      if (job.prediction.status_bytes[i] != (is_suspect.exists(
              i
          ) ? ev_pkg::ShardLocated : ev_pkg::ShardOk)) begin
        model_wrong++;
      end
    end
    if (model_wrong != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: the model gives %0d suspects, %0d solves, UNLOCATED %0d, the stripe was built for %0d, %0d, %0d",
                       job.name,
                       job.prediction.bad_count,
                       job.prediction.solves,
                       job.prediction.unlocated,
                       suspects.size(),
                       solves,
                       unlocated
                       ));
    end
    if (!job.done) return;
    if (job.seen_status != ev_pkg::CplMismatch || job.record.bad_count != suspects.size() ||
        job.record.solves != solves || job.record.flags[RecordUnlocatedBit] != unlocated) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %s, %0d suspects, %0d solves, UNLOCATED %0d, the stripe was built for MISMATCH, %0d, %0d, %0d",
                       job.name,
                       job.seen_status.name(),
                       job.record.bad_count,
                       job.record.solves,
                       job.record.flags[RecordUnlocatedBit],
                       suspects.size(),
                       solves,
                       unlocated
                       ));
    end
    for (int unsigned i = 0; i < job.n; i++) begin
      byte unsigned code = mem.read_byte(job.status_addr + i);
      byte unsigned wanted = is_suspect.exists(i) ? ev_pkg::ShardLocated : ev_pkg::ShardOk;
      if (code != wanted && wrong++ < 4) begin
        ev_tb_log::error(name, $sformatf(
                         "%s status byte %0d is %0d, expected %0d", job.name, i, code, wanted));
      end
    end
  endfunction

  // Sets the erased bit of list entries and leaves the shards' data as it is
  function void mark_erased(ev_job job, int unsigned indices[$]);
    foreach (indices[i]) job.erased[indices[i]] = 1;
    host.write_pointer_list(job);
  endfunction

  // A codeword: OK, no suspects, every status byte OK
  function void expect_clean(ev_job job);
    int unsigned none[$];
    if (!built) return;
    check_outcome(job, ev_pkg::CplOk, 0);
    if (job.done && (job.record.bad_count != 0 || job.record.flags[RecordUnlocatedBit] ||
                     job.record.solves != 0)) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: a codeword reported %0d suspects, %0d solves, UNLOCATED %0d",
                       job.name,
                       job.record.bad_count,
                       job.record.solves,
                       job.record.flags[RecordUnlocatedBit]
                       ));
    end
  endfunction
endclass

// Clean stripes, the two-suspect example, a bad parity symbol, one bad symbol
// located from the top 256 coefficients, and the status array switched off
class ev_test_verify extends ev_verify_test;
  function new(ev_env env);
    super.new(env, "verify");
  endfunction

  virtual task body();
    ev_job clean;
    ev_job clean_wide;
    ev_job clean_quiet;
    ev_job two_bad;
    ev_job parity_bad;
    ev_job wide_bad;
    ev_job quiet_bad;
    ev_job marked;
    ev_job clean_marked;
    int unsigned marks[$];
    int unsigned expected[$];
    int unsigned columns[$];
    start_host();

    clean = stripe_job("verify_clean", ev_pkg::OpVerify, 64, 4, 512);
    submit(clean, 0);
    clean_wide = stripe_job("verify_clean_wide", ev_pkg::OpVerify, 1024, 6, 4096, 1);
    submit(clean_wide, 4);
    clean_quiet = stripe_job("verify_clean_no_status", ev_pkg::OpVerify, 16, 3, 96);
    clean_quiet.flags = 0;
    submit(clean_quiet, 5);

    // Shard 3 wrong only at symbol 0, shard 9 only at symbol 1
    two_bad = stripe_job("verify_two_suspects", ev_pkg::OpVerify, 1024, 6, 4);
    corrupt_symbol(two_bad, 3, 0);
    corrupt_symbol(two_bad, 9, 1);
    submit(two_bad, 1);

    parity_bad = stripe_job("verify_parity", ev_pkg::OpVerify, 48, 4, 256);
    corrupt_symbol(parity_bad, 40, 17);
    submit(parity_bad, 2);

    // n - k above 256
    wide_bad = stripe_job("verify_wide", ev_pkg::OpVerify, 4096, 11, 4);
    corrupt_symbol(wide_bad, 1234, 1);
    submit(wide_bad, 3);

    // MISMATCH without STATUS_EN: the record alone reports the suspects
    quiet_bad = stripe_job("verify_no_status", ev_pkg::OpVerify, 64, 4, 128);
    quiet_bad.flags = 0;
    pick(0, 63, 3, expected);
    columns = '{11};
    corrupt(quiet_bad, expected, columns);
    submit(quiet_bad, 6);

    // Erased marks in the pointer list, which VERIFY ignores: one marked shard
    // is also bad, one bad shard is not marked, and a clean stripe is marked too
    marked = stripe_job("verify_marked", ev_pkg::OpVerify, 64, 4, 128);
    marks  = '{2, 17, 50};
    mark_erased(marked, marks);
    corrupt_symbol(marked, 17, 30);
    corrupt_symbol(marked, 33, 31);
    submit(marked, 7);
    clean_marked = stripe_job("verify_clean_marked", ev_pkg::OpVerify, 24, 3, 64);
    marks = '{0, 20};
    mark_erased(clean_marked, marks);
    submit(clean_marked, 7);
    host.wait_done(budget);

    expect_clean(clean);
    expect_clean(clean_marked);
    expect_clean(clean_wide);
    expect_clean(clean_quiet);
    expect_suspects(quiet_bad, expected);
    expected = '{3, 9};
    expect_suspects(two_bad, expected);
    expected = '{40};
    expect_suspects(parity_bad, expected);
    expected = '{1234};
    expect_suspects(wide_bad, expected);
    expected = '{17, 33};
    expect_suspects(marked, expected);
    check_no_shard_writes();
  endtask
endclass

// Bad shards up to min(n - k, 256) / 2 over one or several columns, located
// exactly, and beyond it, where the model gives the outcome
class ev_test_verify_bound extends ev_verify_test;
  function new(ev_env env);
    super.new(env, "verify_bound");
    budget = 6_000_000;
  endfunction

  virtual task body();
    ev_job inside_bound[$];
    int unsigned planted[$][$];
    ev_job beyond[$];
    ev_job job;
    int unsigned shards[$];
    int unsigned columns[$];
    start_host();

    // T/2 bad shards, two per column over four columns
    job = stripe_job("half_t_spread", ev_pkg::OpVerify, 64, 4, 256);
    pick(0, 63, 8, shards);
    for (int unsigned s = 0; s < 8; s++) corrupt_symbol(job, shards[s], 10 * (s / 2) + 3);
    submit(job, 0);
    inside_bound.push_back(job);
    planted.push_back(shards);

    // Every bad shard wrong in every column
    job = stripe_job("all_columns", ev_pkg::OpVerify, 200, 6, 130);
    pick(0, 199, 32, shards);
    columns.delete();
    for (int unsigned c = 0; c < 65; c++) columns.push_back(c);
    corrupt(job, shards, columns);
    submit(job, 1);
    inside_bound.push_back(job);
    planted.push_back(shards);

    // n - k = 512: 128 bad shards in one column, then 100 over four columns
    job = stripe_job("wide_one_column", ev_pkg::OpVerify, 1024, 9, 64);
    pick(0, 1023, 128, shards);
    columns = '{5};
    corrupt(job, shards, columns);
    submit(job, 2);
    inside_bound.push_back(job);
    planted.push_back(shards);

    job = stripe_job("wide_four_columns", ev_pkg::OpVerify, 1024, 9, 64);
    pick(0, 1023, 100, shards);
    for (int unsigned s = 0; s < 100; s++) corrupt_symbol(job, shards[s], 7 * (s % 4) + 1);
    submit(job, 3);
    inside_bound.push_back(job);
    planted.push_back(shards);

    // Beyond, in one column: 9, 13 and 17 bad shards at T = 16, and 140 at T = 512
    for (int unsigned extra = 1; extra <= 3; extra++) begin
      job = stripe_job($sformatf("beyond_%0d", extra), ev_pkg::OpVerify, 64, 4, 64);
      pick(0, 63, 8 + 4 * extra - 3, shards);
      columns = '{2};
      corrupt(job, shards, columns);
      submit(job, 4 + extra);
      beyond.push_back(job);
    end
    job = stripe_job("beyond_wide", ev_pkg::OpVerify, 1024, 9, 64);
    pick(0, 1023, 140, shards);
    columns = '{9};
    corrupt(job, shards, columns);
    submit(job, 4);
    beyond.push_back(job);

    // Beyond, over several columns, where the column order of the model decides
    // which shards are located first: six and six in two columns, eleven in one
    // column and two in another, ten in one or two of the first six columns
    for (int unsigned i = 0; i < 3; i++) begin
      int unsigned count = (i == 0) ? 12 : (i == 1) ? 13 : 10;
      job = stripe_job($sformatf("beyond_spread_%0d", i), ev_pkg::OpVerify, 64, 4, 64);
      pick(0, 63, count, shards);
      for (int unsigned s = 0; s < count; s++) begin
        case (i)
          0: corrupt_symbol(job, shards[s], (s < 6) ? 3 : 8);
          1: corrupt_symbol(job, shards[s], (s < 11) ? 3 : 9);
          default: begin
            corrupt_symbol(job, shards[s], $urandom_range(5, 0));
            if ($urandom_range(1, 0)) corrupt_symbol(job, shards[s], $urandom_range(5, 0));
          end
        endcase
      end
      submit(job, i);
      beyond.push_back(job);
    end
    job = stripe_job("beyond_tile_t8", ev_pkg::OpVerify, 24, 3, 48);
    pick(0, 23, 6, shards);
    columns.delete();
    for (int unsigned c = 0; c < 24; c++) columns.push_back(c);
    corrupt(job, shards, columns);
    submit(job, 7);
    beyond.push_back(job);
    host.wait_done(budget);

    foreach (inside_bound[i]) expect_suspects(inside_bound[i], planted[i]);
    foreach (beyond[i]) report_outcome(beyond[i]);
    check_no_shard_writes();
  endtask
endclass

// Random stripes within min(n - k, 256) / 2 over the codes that the build
// takes, m = 8 or 16, with every spread of the bad symbols
class ev_test_verify_random extends ev_verify_test;
  int unsigned rounds = 1;

  function new(ev_env env);
    super.new(env, "verify_random");
    budget = 8_000_000;
  endfunction

  virtual function void configure();
    mem.set_backpressure(60);
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  virtual task body();
    ev_job planted_jobs[$];
    int unsigned planted[$][$];
    // n, lg T, the most bad shards in one column or a whole tile, the most over
    // scattered columns, and the spreads the code gets (bit i for spread i).
    // Every failing column costs a check or a solve, and a long stripe a load
    // per tile, so the larger codes take fewer bad shards and spreads.
    int unsigned codes[8][5] = '{
        '{16, 3, 4, 4, 4'b1111},
        '{24, 3, 4, 4, 4'b1111},
        '{64, 4, 8, 8, 4'b0111},
        '{100, 5, 16, 8, 4'b0111},
        '{128, 5, 16, 8, 4'b1111},
        '{200, 6, 32, 8, 4'b0111},
        '{1024, 8, 16, 4, 4'b1111},
        '{1024, 9, 16, 4, 4'b0101}
    };
    int unsigned max_lg_n = (model.max_lg_n < model.sym_bits - 1) ? model.max_lg_n : model.sym_bits - 1;
    start_host();
    ev_tb_log::info(name, $sformatf("m %0d, lg N up to %0d", model.sym_bits, max_lg_n));

    for (int unsigned round = 0; round < rounds; round++) begin
      foreach (codes[c]) begin
        int unsigned n = codes[c][0];
        int unsigned lg_t = codes[c][1];
        if (ev_job_model::lg_ceil(n) > max_lg_n) continue;
        for (int spread = SpreadOneColumn; spread <= SpreadTiles; spread++) begin
          spread_e kind = spread_e'(spread);
          int unsigned tile = model.half_symbols >> ev_job_model::lg_ceil(n);
          int unsigned symbols;
          int unsigned most;
          int unsigned e;
          int unsigned shards[$];
          ev_job job;
          if (!codes[c][4][spread]) continue;

          // Short stripes unless the spread needs whole tiles, and no more
          // than 20,000 symbols a shard
          case (kind)
            SpreadWholeTile: symbols = (tile < 600) ? tile + $urandom_range(5, 0) : 600;
            SpreadTiles: begin
              if (2 * tile + 5 > 20_000) continue;
              symbols = 2 * tile + $urandom_range(tile, 1);
            end
            default: symbols = $urandom_range(300, 4);
          endcase
          most = (kind inside {SpreadOneColumn, SpreadWholeTile}) ? codes[c][2] : codes[c][3];
          e = $urandom_range(1, 0) ? most : $urandom_range(most, 1);
          job = stripe_job(
              $sformatf(
                  "r%0d_%0d_%0d_%s", round, n, n - (1 << lg_t), kind.name()
              ),
              ev_pkg::OpVerify,
              n,
              lg_t,
              bytes_of(
                  symbols
              ),
              round[0] ^ spread[0]
          );
          if ($urandom_range(3, 0) == 0) job.flags = 0;
          pick(0, n - 1, e, shards);
          plant(job, shards, kind);
          ev_tb_log::debug(name, $sformatf("%s: %0d bad, %0d symbols", job.name, e, symbols));
          submit(job, $urandom_range(ev_pkg::NumQueues - 1, 0));
          planted_jobs.push_back(job);
          planted.push_back(shards);
        end
      end
    end
    host.wait_done(budget);
    foreach (planted_jobs[i]) expect_suspects(planted_jobs[i], planted[i]);
    check_no_shard_writes();
  endtask
endclass

// Solves whose roots would take the suspects past T. Each stripe is built so
// that every column is located exactly (at most T/2 bad shards in it) and the
// suspects grow in a known order: a refused column adds nothing and sets
// UNLOCATED, and a later column is still located.
class ev_test_verify_past_t extends ev_verify_test;
  function new(ev_env env);
    super.new(env, "verify_past_t");
    budget = 4_000_000;
  endfunction

  // Takes count shards of the pool, in order, into picked and corrupts them at
  // the column
  function void take(ev_job job, ref int unsigned pool[$], input int unsigned count,
                     input int unsigned column, ref int unsigned picked[$]);
    picked.delete();
    repeat (count) picked.push_back(pool.pop_front());
    foreach (picked[i]) corrupt_symbol(job, picked[i], column);
  endfunction

  virtual task body();
    ev_job refused;
    ev_job on_t;
    ev_job tiles;
    int unsigned tile = model.half_symbols >> ev_job_model::lg_ceil(24);
    int unsigned pool[$];
    int unsigned shards[4][$];
    int unsigned on_t_shards[4][$];
    int unsigned tile_shards[4][$];
    int unsigned expected[$];
    start_host();

    // (64, 48), T = 16: 8 shards at column 3, one at column 7, 8 new ones at
    // column 9 (9 + 8 > 16, refused), then one new shard at column 12
    refused = stripe_job("refused", ev_pkg::OpVerify, 64, 4, 64);
    pick(0, 63, 64, pool);
    take(refused, pool, 8, 3, shards[0]);
    take(refused, pool, 1, 7, shards[1]);
    take(refused, pool, 8, 9, shards[2]);
    take(refused, pool, 1, 12, shards[3]);
    submit(refused, 0);

    // (64, 48), T = 16: 8 shards, one more, then a column with one suspect and
    // 7 new shards, whose 8 roots bring the suspects to exactly 16, which is
    // allowed. A last column with a new bad shard is explained by the 16.
    on_t = stripe_job("exactly_t", ev_pkg::OpVerify, 64, 4, 64);
    pick(0, 63, 64, pool);
    take(on_t, pool, 8, 0, on_t_shards[0]);
    take(on_t, pool, 1, 1, on_t_shards[1]);
    take(on_t, pool, 7, 2, on_t_shards[2]);
    corrupt_symbol(on_t, on_t_shards[0][5], 2);
    take(on_t, pool, 1, 20, on_t_shards[3]);
    submit(on_t, 1);

    // (24, 16), T = 8, over three tiles: 4 shards in tile 0, one in tile 1,
    // 4 new ones in tile 1 (refused), one new in tile 2
    tiles = stripe_job("tiles", ev_pkg::OpVerify, 24, 3, model.symbol_bytes() * (2 * tile + 8));
    pick(0, 23, 24, pool);
    take(tiles, pool, 4, 5, tile_shards[0]);
    take(tiles, pool, 1, tile + 7, tile_shards[1]);
    take(tiles, pool, 4, tile + 9, tile_shards[2]);
    take(tiles, pool, 1, 2 * tile + 1, tile_shards[3]);
    submit(tiles, 2);
    host.wait_done(budget);

    expected = {shards[0], shards[1], shards[3]};
    expect_outcome(refused, expected, 4, 1);
    expected = {on_t_shards[0], on_t_shards[1], on_t_shards[2]};
    expect_outcome(on_t, expected, 3, 0);
    expected = {tile_shards[0], tile_shards[1], tile_shards[3]};
    expect_outcome(tiles, expected, 4, 1);
    check_no_shard_writes();
  endtask
endclass
