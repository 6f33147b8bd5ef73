// Read errors after a decode job has located shards, and on the inputs of DELTA

// VERIFY and REPAIR of (64, 48) with 16 KiB shards. Bad shards sit in the first
// columns, and a read of data shard 47 fails at column 5,984, in the last chunk of
// VERIFY's second tile and in the third decode tile of REPAIR. Both are loaded only
// after the first tile's solves, so the record and the status array must show the
// shards located before the stop: LOCATED for VERIFY suspects, UNRECOVERED for
// REPAIR's set B, and a bad-shard count to match.
class ev_test_decode_read_errors extends ev_decode_test;
  localparam int unsigned ErrorShard = 47;
  localparam int unsigned ErrorOffset = 11_968;

  // +plant=NAME: verify_unrecovered expects the old rule for VERIFY, not_suspect
  // takes shard 50 off the model's suspects, repair_count expects one shard less in B
  string plant = "";

  function new(ev_env env);
    super.new(env, "decode_read_errors", ev_pkg::OpVerify);
    budget = 3_000_000;
  endfunction

  virtual function void configure();
    void'($value$plusargs("plant=%s", plant));
    mem.set_backpressure(70);
  endfunction

  function void expect_stop(ev_job job, int unsigned bad_count, byte unsigned codes[int unsigned]);
    int unsigned wrong = 0;
    if (!built) return;
    if (!job.done) begin
      ev_tb_log::error(name, $sformatf("%s has no record", job.name));
      return;
    end
    if (job.seen_status != ev_pkg::CplReadError || job.record.error_index != ErrorShard ||
        job.record.bad_count != bad_count) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %s, error index %0d, %0d bad shards; the test needs READ_ERROR, %0d, %0d",
                       job.name,
                       job.seen_status.name(),
                       job.record.error_index,
                       job.record.bad_count,
                       ErrorShard,
                       bad_count
                       ));
    end
    for (int unsigned i = 0; i < job.n; i++) begin
      byte unsigned code = mem.read_byte(job.status_addr + i);
      byte unsigned wanted = codes.exists(i) ? codes[i] : ev_pkg::ShardOk;
      if (code != wanted && wrong++ < 4) begin
        ev_tb_log::error(name, $sformatf(
                         "%s status byte %0d is %0d, the test needs %0d", job.name, i, code, wanted
                         ));
      end
    end
  endfunction

  virtual task body();
    ev_job verify;
    ev_job repair;
    ev_job after;
    int unsigned erased[$];
    byte unsigned codes[int unsigned];
    byte unsigned suspect_code;
    start_host();

    verify = stripe_job("verify_late_error", ev_pkg::OpVerify, 64, 4, 16384);
    corrupt_symbol(verify, 3, 5);
    corrupt_symbol(verify, 50, 9);
    mem.add_error_range(verify.shard_addr[ErrorShard] + ErrorOffset, 64, 1, 0,
                        ev_pkg::AxiRespSlverr);
    host.submit(verify, 0);
    expect_status(verify, ev_pkg::CplReadError);
    if (plant == "not_suspect") verify.prediction.status_bytes[50] = ev_pkg::ShardOk;

    repair = stripe_job("repair_late_error", ev_pkg::OpRepair, 64, 4, 16384);
    erased = '{10, 60};
    erase_shards(repair, erased);
    corrupt_symbol(repair, 3, 5);
    repair.solve_limit = 1;
    mem.add_error_range(repair.shard_addr[ErrorShard] + ErrorOffset, 64, 1, 0,
                        ev_pkg::AxiRespDecerr);
    host.submit(repair, 1);
    expect_status(repair, ev_pkg::CplReadError);

    after = stripe_job("verify_after", ev_pkg::OpVerify, 64, 4, 1024);
    corrupt_symbol(after, 7, 100);
    host.submit(after, 0);
    host.wait_done(budget);

    suspect_code = (plant == "verify_unrecovered") ? ev_pkg::ShardUnrecovered :
        ev_pkg::ShardLocated;
    codes[3] = suspect_code;
    codes[50] = suspect_code;
    codes[ErrorShard] = ev_pkg::ShardReadError;
    expect_stop(verify, 2, codes);
    codes.delete();
    foreach (erased[i]) codes[erased[i]] = ev_pkg::ShardUnrecovered;
    codes[3] = ev_pkg::ShardUnrecovered;
    codes[ErrorShard] = ev_pkg::ShardReadError;
    expect_stop(repair, (plant == "repair_count") ? 2 : 3, codes);
    if (built && after.seen_status != ev_pkg::CplMismatch) begin
      ev_tb_log::error(name, $sformatf("%s completed %s", after.name, after.seen_status.name()));
    end
  endtask
endclass

// DELTA refused on a read of its old data shard j and on a read of a parity shard:
// READ_ERROR with that shard's list index and its code in the status array, then a
// legal DELTA on the same queue
class ev_test_delta_read_errors extends ev_delta_test;
  // +plant=wrong_index expects the neighbouring shard's index for the old-data error
  string plant = "";

  function new(ev_env env);
    super.new(env, "delta_read_errors");
  endfunction

  virtual function void configure();
    void'($value$plusargs("plant=%s", plant));
    mem.set_backpressure(80);
  endfunction

  virtual task body();
    ev_job old_data;
    ev_job parity;
    ev_job after;
    ev_job stopped  [2];
    start_host();

    old_data = delta_job("old_data_slverr", 64, 4, 1024, 20);
    mem.add_error_range(old_data.shard_addr[20] + 512, 64, 1, 0, ev_pkg::AxiRespSlverr);
    host.submit(old_data, 0, 0);
    expect_status(old_data, ev_pkg::CplReadError);

    parity = delta_job("parity_decerr", 64, 4, 1024, 7);
    mem.add_error_range(parity.shard_addr[55] + 256, 64, 1, 0, ev_pkg::AxiRespDecerr);
    host.submit(parity, 0, 0);
    expect_status(parity, ev_pkg::CplReadError);

    after = delta_job("after_errors", 32, 4, 512, 9);
    host.submit(after, 0);
    host.wait_done(budget);

    check_error_index(old_data, (plant == "wrong_index") ? 21 : 20);
    check_error_index(parity, 55);
    stopped[0] = old_data;
    stopped[1] = parity;
    foreach (stopped[j]) begin
      int unsigned index = (j == 0) ? 20 : 55;
      if (built && stopped[j].done && mem.read_byte(
              stopped[j].status_addr + index
          ) != ev_pkg::ShardReadError) begin
        ev_tb_log::error(name, $sformatf(
                         "%s status byte %0d is %0d, expected READ_ERROR",
                         stopped[j].name,
                         index,
                         mem.read_byte(
                             stopped[j].status_addr + index
                         )
                         ));
      end
    end
  endtask
endclass
