// DELTA tests

virtual class ev_delta_test extends ev_decode_test;
  function new(ev_env env, string name);
    super.new(env, name, ev_pkg::OpDelta);
  endfunction

  // A codeword stripe and new data for data shard index, at the given offset
  // from a 64-byte line
  function ev_job delta_job(string job_name, int unsigned n, int unsigned lg_t, int unsigned bytes,
                            int unsigned index, int unsigned new_offset = 0);
    ev_job job = stripe_job(job_name, ev_pkg::OpDelta, n, lg_t, bytes);
    job.delta_index = 16'(index);
    job.delta_addr  = host.alloc(bytes, 64, new_offset);
    mem.fill_random(job.delta_addr, bytes);
    return job;
  endfunction
endclass

// Random shards of a wide and a small code, shortened codes, T = 1 and k/n = 0.5
// with lone shards off the 64-byte grid
class ev_test_delta extends ev_delta_test;
  function new(ev_env env);
    super.new(env, "delta");
  endfunction

  virtual function void configure();
    mem.set_backpressure(80);
  endfunction

  virtual task body();
    ev_job job;
    start_host();
    host.submit(delta_job("delta_first", 64, 4, 512, 0), 0);
    host.submit(delta_job("delta_last", 200, 6, 130, 135), 1);
    host.submit(delta_job("delta_t1", 9, 0, 64, 4), 2);
    host.submit(delta_job("delta_wide", 1024, 6, 4096, $urandom_range(959, 0)), 3);
    host.submit(delta_job("delta_small", 24, 3, 66, $urandom_range(15, 0), 2 * $urandom_range(31, 0)
                ), 4);

    // Old data, new data and one parity shard off the grid
    job = host.new_job("delta_half", ev_pkg::OpDelta, 64, 5, 1024);
    move_shard(job, 7, 2);
    move_shard(job, 50, 34);
    host.place_job(job);
    make_codeword(job);
    job.delta_index = 7;
    job.delta_addr  = host.alloc(1024, 64, 6);
    mem.fill_random(job.delta_addr, 1024);
    host.submit(job, 5);

    job = host.new_job("delta_pair", ev_pkg::OpDelta, 2, 0, 640);
    move_shard(job, 0, 2);
    move_shard(job, 1, 34);
    host.place_job(job);
    make_codeword(job);
    job.delta_index = 0;
    job.delta_addr  = host.alloc(640, 64, 62);
    mem.fill_random(job.delta_addr, 640);
    host.submit(job, 6);
    host.wait_done(budget);
  endtask
endclass

// SLVERR on the new data (error index 0xFFFD) and on a parity write
class ev_test_delta_errors extends ev_delta_test;
  function new(ev_env env);
    super.new(env, "delta_errors");
  endfunction

  virtual function void configure();
    mem.set_backpressure(80);
  endfunction

  virtual task body();
    ev_job new_data;
    ev_job parity_write;
    ev_job after;
    start_host();

    new_data = delta_job("new_data_slverr", 256, 6, 4096, 100);
    mem.add_error_range(new_data.delta_addr + 2048, 64, 1, 0, ev_pkg::AxiRespSlverr);
    host.submit(new_data, 0, 0);
    expect_status(new_data, ev_pkg::CplReadError);

    parity_write = delta_job("parity_slverr", 256, 6, 4096, 3);
    mem.add_error_range(parity_write.shard_addr[200] + 1024, 64, 0, 1, ev_pkg::AxiRespSlverr);
    host.submit(parity_write, 0, 0);
    expect_status(parity_write, ev_pkg::CplWriteError);

    after = delta_job("after_errors", 32, 4, 512, 9);
    host.submit(after, 0);
    host.wait_done(budget);

    check_error_index(new_data, ErrorIndexDeltaData);
    check_error_index(parity_write, 200);
  endtask
endclass

// A stopped DELTA: DATA_WRITTEN clear when nothing was written, set when the
// parity was partly updated; that stripe is then rebuilt with ENCODE
class ev_test_delta_stopped extends ev_delta_test;
  function new(ev_env env);
    super.new(env, "delta_stopped");
    budget = 3_000_000;
  endfunction

  virtual function void configure();
    mem.set_far();
    mem.set_backpressure(90);
  endfunction

  virtual task body();
    ev_job early;
    ev_job partial;
    ev_job rebuild;
    start_host();

    // 16 KiB shards at n - k = 64, many tiles
    early   = delta_job("stopped_early", 128, 6, 16384, 20);
    partial = delta_job("stopped_partial", 128, 6, 16384, 45);
    if (!built) begin
      host.submit(early, 0);
      host.submit(partial, 1);
      host.wait_done(budget);
      return;
    end

    host.submit(early, 0);
    wait_started(early, 100_000);
    abort_job(early);

    host.submit(partial, 1);
    wait_writing(partial, 1_000_000);
    abort_job(partial);
    host.wait_done(budget);
    check_outcome(early, ev_pkg::CplAborted, 0);
    check_outcome(partial, ev_pkg::CplAborted, 1);

    // The partly updated stripe is rebuilt with ENCODE from its data shards
    rebuild = host.new_job("rebuild", ev_pkg::OpEncode, 128, 6, 16384);
    rebuild.shard_addr = partial.shard_addr;
    rebuild.ptr_list_addr = partial.ptr_list_addr;
    rebuild.status_addr = host.alloc(128, 1);
    host.submit(rebuild, 1);
    host.wait_done(budget);
  endtask
endclass
