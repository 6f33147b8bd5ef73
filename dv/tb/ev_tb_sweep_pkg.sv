// Tests of the configuration sweep
package ev_tb_sweep_pkg;
  timeunit 1ns; timeprecision 1ps;

  import ev_model_pkg::*;
  import ev_tb_pkg::*;

  // Build under test, set by the testbench top before the test starts
  ev_pkg::ev_cfg_t build_cfg = ev_pkg::EvCfgDefault;

  // Short ENCODE run whose shapes follow the build's largest N: full length,
  // k/n = 0.5, shortened, n not a multiple of T, T = 1 and a few tiny codes
  class ev_test_encode_sweep extends ev_test_base;
    ev_pkg::ev_cfg_t cfg;

    function new(ev_env env);
      super.new(env, "encode_sweep");
      cfg = build_cfg;
    endfunction

    virtual function void configure();
      mem.set_backpressure(70);
    endfunction

    // An ENCODE chunk holds T rows of the parity buffer
    function int unsigned chunk_columns(int unsigned lg_t);
      return cfg.pbuf_symbols >> lg_t;
    endfunction

    // Shard length in bytes for a number of symbols, even at m = 8
    function int unsigned shard_bytes_of(int unsigned symbols);
      int unsigned bytes = symbols * model.symbol_bytes();
      return bytes + bytes % 2;
    endfunction

    function ev_job shape(string job_name, int unsigned n, int unsigned lg_t, int unsigned symbols,
                          bit unaligned = 0);
      ev_job job = host.new_job(job_name, ev_pkg::OpEncode, n, lg_t, shard_bytes_of(symbols));
      if (unaligned) begin
        foreach (job.shard_addr[s]) begin
          job.shard_addr[s] = host.alloc(job.shard_bytes, 64, 2 * $urandom_range(31, 0));
        end
      end
      host.place_job(job);
      return job;
    endfunction

    virtual task body();
      int unsigned lg_n = cfg.lg_n_max;
      int unsigned max_n = 1 << lg_n;
      ev_job jobs[$];

      ev_tb_log::info(name, $sformatf(
                      "build m %0d, %0d lanes, lg N up to %0d, halves of %0d symbols, parity buffer %0d",
                      cfg.sym_width,
                      cfg.lanes,
                      cfg.lg_n_max,
                      cfg.half_symbols,
                      cfg.pbuf_symbols
                      ));
      host.setup();

      // Two chunk tiles where the length allows
      jobs.push_back(shape("full", max_n, lg_n - 2, chunk_columns(lg_n - 2) + 3));
      jobs.push_back(shape("half_rate", max_n, lg_n - 1, 40));
      jobs.push_back(shape("shortened", max_n / 4 * 3, lg_n - 3, chunk_columns(lg_n - 3) + 1));
      jobs.push_back(shape("ragged", max_n / 2 + 3, lg_n - 3, 65, 1));
      jobs.push_back(shape("just_over_half", max_n / 2 + 1, lg_n - 2, 24));
      jobs.push_back(shape("t1", max_n - 1, 0, 33));
      jobs.push_back(shape("t1_pair", 2, 0, 17));
      jobs.push_back(shape("t2_tiny", 5, 1, 1));

      foreach (jobs[i]) begin
        host.submit(jobs[i], i % ev_pkg::NumQueues);
        ev_tb_log::info(name, jobs[i].describe());
        if (jobs[i].prediction.status != ev_pkg::CplOk) begin
          ev_tb_log::error(name, $sformatf(
                           "%s is not a legal job for this build (%s)",
                           jobs[i].describe(),
                           model.invalid_reason(
                               jobs[i]
                           )
                           ));
        end
      end
      host.wait_done(budget);
    endtask
  endclass

  // Columns of a stripe: one tile of the code's length plus a few, so that a
  // second, short tile follows, and no more than most
  function automatic int unsigned sweep_symbols(ev_job_model model, int unsigned n,
                                                int unsigned extra, int unsigned most = 200);
    int unsigned symbols = (model.half_symbols >> ev_job_model::lg_ceil(n)) + extra;
    return (symbols < most) ? symbols : most;
  endfunction

  // Codes of the sweep, as lg T for a length: n - k = n / 2^shift, at most 2^most
  function automatic int unsigned sweep_lg_t(int unsigned lg_n, int unsigned shift,
                                             int unsigned most = 11);
    int unsigned lg_t = (lg_n > shift) ? lg_n - shift : 0;
    return (lg_t < most) ? lg_t : most;
  endfunction

  function automatic void sweep_announce(string name, ev_pkg::ev_cfg_t cfg);
    ev_tb_log::info(name, $sformatf(
                    "build m %0d, %0d lanes, lg N up to %0d, halves of %0d symbols",
                    cfg.sym_width,
                    cfg.lanes,
                    cfg.lg_n_max,
                    cfg.half_symbols
                    ));
  endfunction

  // DELTA on random stripes of the build's codes: full length at k/n = 3/4,
  // shortened at 2/3, ragged with the new data off the 64-byte grid, T = 1
  // and the pair. The scoreboard holds the parity writes to the model.
  class ev_test_delta_sweep extends ev_delta_test;
    ev_pkg::ev_cfg_t cfg;

    function new(ev_env env);
      super.new(env, "delta_sweep");
      cfg = build_cfg;
      budget = 4_000_000;
    endfunction

    virtual function void configure();
      mem.set_backpressure(70);
    endfunction

    task add(string job_name, int unsigned n, int unsigned lg_t, int unsigned symbols,
             int unsigned queue, int unsigned new_offset = 0);
      int unsigned k = n - (1 << lg_t);
      ev_job job = delta_job(
          job_name,
          n,
          lg_t,
          model.symbol_bytes() * (symbols + symbols % 2),
          $urandom_range(
              k - 1, 0
          ),
          new_offset
      );
      if ($urandom_range(3, 0) == 0) job.flags = 0;
      host.submit(job, queue);
      ev_tb_log::info(name, job.describe());
    endtask

    virtual task body();
      int unsigned lg_n = cfg.lg_n_max;
      int unsigned max_n = 1 << lg_n;
      sweep_announce(name, cfg);
      start_host();
      add("full", max_n, sweep_lg_t(lg_n, 2), sweep_symbols(model, max_n, 3), 0);
      add("shortened", max_n / 4 * 3, sweep_lg_t(lg_n, 2), sweep_symbols(model, max_n, 1), 1);
      add("ragged", max_n / 2 + 3, sweep_lg_t(lg_n, 3), 65, 2, 2 * $urandom_range(31, 1));
      add("t1", max_n - 1, 0, 33, 3);
      add("pair", 2, 0, 17, 4, 62);
      add("t2_tiny", 5, 1, 3, 5);
      host.wait_done(budget);
    endtask
  endclass

  // RECOVER on random stripes of the build's codes: T erasures at full length
  // and k/n = 1/2, random counts at 3/4 on data shards, T parity shards of a
  // shortened code, a ragged code at random offsets, T = 1 and tiny codes
  class ev_test_recover_sweep extends ev_decode_test;
    ev_pkg::ev_cfg_t cfg;

    function new(ev_env env);
      super.new(env, "recover_sweep", ev_pkg::OpRecover);
      cfg = build_cfg;
      budget = 6_000_000;
    endfunction

    virtual function void configure();
      mem.read_latency_max = 80;
      mem.set_backpressure(60);
    endfunction

    task add(string job_name, int unsigned n, int unsigned lg_t, int unsigned symbols,
             int unsigned erasures, ev_place_e place, int unsigned queue, bit scatter = 0);
      ev_job job = stripe_job(
          job_name,
          ev_pkg::OpRecover,
          n,
          lg_t,
          model.symbol_bytes() * (symbols + symbols % 2),
          scatter
      );
      if ($urandom_range(3, 0) == 0) job.flags = 0;
      erase_random(job, erasures, place);
      host.submit(job, queue);
      ev_tb_log::info(name, $sformatf("%s, %0d erased", job.describe(), job.erased_count()));
    endtask

    virtual task body();
      int unsigned lg_n = cfg.lg_n_max;
      int unsigned max_n = 1 << lg_n;
      int unsigned t;
      sweep_announce(name, cfg);
      start_host();

      t = 1 << sweep_lg_t(lg_n, 1);
      add("half_rate", max_n, sweep_lg_t(lg_n, 1), sweep_symbols(model, max_n, 3), t, PlaceMixed,
          0);
      t = 1 << sweep_lg_t(lg_n, 2);
      add("data", max_n, sweep_lg_t(lg_n, 2), sweep_symbols(model, max_n, 1), $urandom_range(t, 1),
          PlaceData, 1);
      t = 1 << sweep_lg_t(lg_n, 3);
      add("shortened", max_n / 4 * 3, sweep_lg_t(lg_n, 3), 40, t, PlaceParity, 2);
      add("ragged", max_n / 2 + 3, sweep_lg_t(lg_n, 3), 65, $urandom_range(t, 1), PlaceMixed, 3, 1);
      add("t1", max_n - 1, 0, 33, 1, PlaceData, 4);
      add("pair", 2, 0, 17, 1, PlaceData, 5);
      add("t2_tiny", 5, 1, 3, 2, PlaceMixed, 6);
      host.wait_done(budget);
    endtask
  endclass

  // REPAIR on random stripes of the build's codes with 2e + f <= n - k, e
  // errors in one column, a few columns or a whole tile, and the reported bad
  // shards checked against those planted. n - k goes up to the solver's 256
  // where the build's N allows.
  class ev_test_repair_sweep extends ev_repair_test;
    ev_pkg::ev_cfg_t cfg;
    ev_job jobs[$];
    int unsigned planted[$][$];

    function new(ev_env env);
      super.new(env, "repair_sweep");
      cfg = build_cfg;
      budget = 6_000_000;
    endfunction

    virtual function void configure();
      mem.set_backpressure(70);
    endfunction

    // e errors at random, at most T / 2, and f erasures: T - 2e on the bound,
    // else fewer
    task add(string job_name, int unsigned n, int unsigned lg_t, int unsigned symbols,
             int unsigned most_errors, spread_e spread, bit on_bound, int unsigned queue,
             bit scatter = 0);
      int unsigned t = 1 << lg_t;
      int unsigned e = $urandom_range(most_errors, 1);
      int unsigned f;
      int unsigned chosen[$];
      int unsigned shards[$];
      ev_job job;
      if (2 * e > t) e = t / 2;
      f = on_bound ? t - 2 * e : $urandom_range(t - 2 * e, 0);
      job = stripe_job(
          job_name,
          ev_pkg::OpRepair,
          n,
          lg_t,
          model.symbol_bytes() * (symbols + symbols % 2),
          scatter
      );
      if (f != 0) begin
        pick(0, n - 1, f, chosen);
        erase_shards(job, chosen);
      end
      pick_errors(job, e, shards);
      plant(job, shards, spread);
      job.solve_limit = 8'($urandom_range(2, 0));
      host.submit(job, queue);
      jobs.push_back(job);
      planted.push_back(shards);
      ev_tb_log::info(name, $sformatf(
                      "%s, %0d erased, %0d bad in %s", job.describe(), f, e, spread.name()));
    endtask

    virtual task body();
      int unsigned lg_n = cfg.lg_n_max;
      int unsigned max_n = 1 << lg_n;
      sweep_announce(name, cfg);
      start_host();

      add("full", max_n, sweep_lg_t(lg_n, 2, 5), sweep_symbols(model, max_n, 3), 16,
          SpreadOneColumn, 1, 0);
      add("ragged", max_n / 2 + 3, sweep_lg_t(lg_n, 3, 4), 65, 4, SpreadSomeColumns, $urandom_range(
          1, 0), 1, 1);
      add("tile", max_n / 4 * 3, sweep_lg_t(lg_n, 3, 3), sweep_symbols(model, max_n, 0, 64), 4,
          SpreadWholeTile, 1, 2);
      add("t2_tiny", 5, 1, 3, 1, SpreadOneColumn, 1, 3);
      if (lg_n >= 9) begin
        add("solver_limit", max_n, 8, sweep_symbols(model, max_n, 1, 40), 3, SpreadOneColumn, 0, 4);
      end
      host.wait_done(budget);
      foreach (jobs[i]) expect_repaired(jobs[i], planted[i]);
    endtask
  endclass

  // Long rows at the build's sizes: one beat short of a full RECOVER (4, 2) tile,
  // then RECOVER (8, 6) rows of exactly one tile
  class ev_test_long_rows_sweep extends ev_long_rows_base;
    ev_pkg::ev_cfg_t cfg;

    function new(ev_env env);
      super.new(env, "long_rows_sweep");
      cfg = build_cfg;
      min_row_beats = (cfg.sym_width == 8) ? 8 : 16;
      budget = 4_000_000;
    endfunction

    virtual task body();
      int unsigned tile = cfg.half_symbols >> 2;
      if (tile > (1 << 15)) tile = 1 << 15;
      sweep_announce(name, cfg);
      run_jobs(row_bytes(tile * model.symbol_bytes() / 64 - 1));
    endtask
  endclass

  function automatic ev_test_base create_sweep_test(string test_name, ev_env env);
    ev_test_encode_sweep encode_sweep;
    ev_test_delta_sweep delta_sweep;
    ev_test_recover_sweep recover_sweep;
    ev_test_repair_sweep repair_sweep;
    ev_test_long_rows_sweep long_rows_sweep;
    case (test_name)
      "encode_sweep": begin
        encode_sweep = new(env);
        return encode_sweep;
      end
      "delta_sweep": begin
        delta_sweep = new(env);
        return delta_sweep;
      end
      "recover_sweep": begin
        recover_sweep = new(env);
        return recover_sweep;
      end
      "repair_sweep": begin
        repair_sweep = new(env);
        return repair_sweep;
      end
      "long_rows_sweep": begin
        long_rows_sweep = new(env);
        return long_rows_sweep;
      end
      default: return null;
    endcase
  endfunction
endpackage
