// VERIFY tests

virtual class ev_verify_test extends ev_decode_test;
  function new(ev_env env, string name);
    super.new(env, name, ev_pkg::OpVerify);
  endfunction

  // Corrupts the listed shards, each in every listed column
  function void corrupt(ev_job job, const ref int unsigned shards[$],
                        const ref int unsigned columns[$]);
    foreach (shards[s]) foreach (columns[c]) corrupt_symbol(job, shards[s], columns[c]);
  endfunction

  // The suspects are exactly the corrupted shards, whatever the model says
  function void expect_suspects(ev_job job, int unsigned suspects[$]);
    bit is_suspect[int unsigned];
    int unsigned wrong = 0;
    if (!built) return;
    foreach (suspects[i]) is_suspect[suspects[i]] = 1;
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
    for (int unsigned i = 0; i < job.n; i++) begin
      byte unsigned code = mem.read_byte(job.status_addr + i);
      byte unsigned wanted = is_suspect.exists(i) ? ev_pkg::ShardLocated : ev_pkg::ShardOk;
      if (code != wanted && wrong++ < 4) begin
        ev_tb_log::error(name, $sformatf(
                         "%s status byte %0d is %0d, expected %0d", job.name, i, code, wanted));
      end
    end
  endfunction
endclass

// Clean stripes, the two-suspect example, a bad parity symbol, and one bad
// symbol located from the top 256 coefficients
class ev_test_verify extends ev_verify_test;
  function new(ev_env env);
    super.new(env, "verify");
  endfunction

  virtual task body();
    ev_job clean;
    ev_job clean_wide;
    ev_job two_bad;
    ev_job parity_bad;
    ev_job wide_bad;
    int unsigned expected[$];
    start_host();

    clean = stripe_job("verify_clean", ev_pkg::OpVerify, 64, 4, 512);
    host.submit(clean, 0);
    clean_wide = stripe_job("verify_clean_wide", ev_pkg::OpVerify, 1024, 6, 4096, 1);
    host.submit(clean_wide, 4);

    // Shard 3 wrong only at symbol 0, shard 9 only at symbol 1
    two_bad = stripe_job("verify_two_suspects", ev_pkg::OpVerify, 1024, 6, 4);
    corrupt_symbol(two_bad, 3, 0);
    corrupt_symbol(two_bad, 9, 1);
    host.submit(two_bad, 1);

    parity_bad = stripe_job("verify_parity", ev_pkg::OpVerify, 48, 4, 256);
    corrupt_symbol(parity_bad, 40, 17);
    host.submit(parity_bad, 2);

    // n - k above 256
    wide_bad = stripe_job("verify_wide", ev_pkg::OpVerify, 4096, 11, 4);
    corrupt_symbol(wide_bad, 1234, 1);
    host.submit(wide_bad, 3);
    host.wait_done(budget);

    if (built) check_outcome(clean, ev_pkg::CplOk);
    if (built) check_outcome(clean_wide, ev_pkg::CplOk);
    expected = '{3, 9};
    expect_suspects(two_bad, expected);
    expected = '{40};
    expect_suspects(parity_bad, expected);
    expected = '{1234};
    expect_suspects(wide_bad, expected);
  endtask
endclass

// Bad shards up to min(n - k, 256) / 2 over one or several columns, located
// exactly, and beyond it in one column, where the model gives the outcome
class ev_test_verify_bound extends ev_verify_test;
  function new(ev_env env);
    super.new(env, "verify_bound");
    budget = 4_000_000;
  endfunction

  virtual task body();
    ev_job inside_bound[$];
    int unsigned planted[$][$];
    ev_job job;
    int unsigned shards[$];
    int unsigned columns[$];
    start_host();

    // T/2 bad shards, two per column over four columns
    job = stripe_job("half_t_spread", ev_pkg::OpVerify, 64, 4, 256);
    pick(0, 63, 8, shards);
    for (int unsigned s = 0; s < 8; s++) corrupt_symbol(job, shards[s], 10 * (s / 2) + 3);
    host.submit(job, 0);
    inside_bound.push_back(job);
    planted.push_back(shards);

    // Every bad shard wrong in every column
    job = stripe_job("all_columns", ev_pkg::OpVerify, 200, 6, 130);
    pick(0, 199, 32, shards);
    columns.delete();
    for (int unsigned c = 0; c < 65; c++) columns.push_back(c);
    corrupt(job, shards, columns);
    host.submit(job, 1);
    inside_bound.push_back(job);
    planted.push_back(shards);

    // n - k = 512: 128 bad shards in one column, then 100 over four columns
    job = stripe_job("wide_one_column", ev_pkg::OpVerify, 1024, 9, 64);
    pick(0, 1023, 128, shards);
    columns = '{5};
    corrupt(job, shards, columns);
    host.submit(job, 2);
    inside_bound.push_back(job);
    planted.push_back(shards);

    job = stripe_job("wide_four_columns", ev_pkg::OpVerify, 1024, 9, 64);
    pick(0, 1023, 100, shards);
    for (int unsigned s = 0; s < 100; s++) corrupt_symbol(job, shards[s], 7 * (s % 4) + 1);
    host.submit(job, 3);
    inside_bound.push_back(job);
    planted.push_back(shards);

    // Beyond: 9, 13 and 17 bad shards at T = 16, and 140 at T = 512
    for (int unsigned extra = 1; extra <= 3; extra++) begin
      job = stripe_job($sformatf("beyond_%0d", extra), ev_pkg::OpVerify, 64, 4, 64);
      pick(0, 63, 8 + 4 * extra - 3, shards);
      columns = '{2};
      corrupt(job, shards, columns);
      host.submit(job, 4 + extra);
    end
    job = stripe_job("beyond_wide", ev_pkg::OpVerify, 1024, 9, 64);
    pick(0, 1023, 140, shards);
    columns = '{9};
    corrupt(job, shards, columns);
    host.submit(job, 4);
    host.wait_done(budget);

    foreach (inside_bound[i]) expect_suspects(inside_bound[i], planted[i]);
  endtask

endclass
