// Base of every top-level test, with the helpers that build stripes

virtual class ev_test_base;
  ev_env env;
  ev_host_driver host;
  ev_axi_mem mem;
  ev_scoreboard sb;
  ev_job_model model;
  string name;

  // Upper bound on the whole test, in cycles
  longint unsigned budget = 2_000_000;

  function new(ev_env env, string name);
    this.env = env;
    this.name = name;
    host = env.host;
    mem = env.mem;
    sb = env.sb;
    model = env.model;
  endfunction

  pure virtual task body();

  // Memory profile unless a test picks another: random latency, light
  // backpressure, reordering and interleaving across IDs
  virtual function void configure();
  endfunction

  task run();
    configure();
    env.start();
    env.reset();
    fork
      body();
      begin
        env.wait_cycles(budget);
        ev_tb_log::error(name, $sformatf("test did not finish within %0d cycles", budget));
        host.dump_state();
      end
    join_any
    disable fork;
    sb.final_check();
    env.stop_watch.final_check();
    env.report();
  endtask

  // ENCODE job with aligned shards, random data, placed in memory
  function ev_job encode_job(string job_name, int unsigned n, int unsigned lg_t,
                             int unsigned shard_bytes);
    ev_job job = host.new_job(job_name, ev_pkg::OpEncode, n, lg_t, shard_bytes);
    host.place_job(job);
    return job;
  endfunction

  // Writes parity computed by the model, so that the stripe is a codeword
  // without running ENCODE on the engine
  function void make_codeword(ev_job job);
    ev_code code = model.code_for(job.n, job.k());
    int unsigned symbols = model.shard_symbols(job);
    ev_stripe_t shards = code.new_stripe(symbols);
    for (int unsigned i = 0; i < job.k(); i++) begin
      ev_vec_t values;
      model.read_shard(job.shard_addr[i], symbols, values);
      shards[job.position_of(i)] = values;
    end
    code.encode_stripe(shards);
    for (int unsigned i = job.k(); i < job.n; i++) begin
      ev_vec_t values = shards[job.position_of(i)];
      model.write_shard(job.shard_addr[i], values);
    end
  endfunction

  // Corrupts one symbol of a shard, never leaving it unchanged
  function void corrupt_symbol(ev_job job, int unsigned list_index, int unsigned column);
    longint unsigned addr = job.shard_addr[list_index] + model.symbol_bytes() * column;
    if (model.symbol_bytes() == 2) begin
      bit [15:0] value = mem.read16(addr);
      mem.write16(addr, value ^ 16'($urandom_range(16'hFFFF, 1)));
    end else begin
      byte unsigned value = mem.read_byte(addr);
      mem.write_byte(addr, value ^ 8'($urandom_range(8'hFF, 1)));
    end
  endfunction

  // Fills a shard's erased copy with garbage and marks it in the pointer list
  function void erase(ev_job job, int unsigned list_index);
    job.erased[list_index] = 1;
    mem.fill_random(job.shard_addr[list_index], job.shard_bytes);
  endfunction

  // Says which branch a test of a job type runs: the model's result when the
  // build runs the type, INVALID with no traffic when it does not
  function bit announce_built(bit [7:0] opcode, string what);
    bit built = model.built(opcode);
    if (built) ev_tb_log::info(name, $sformatf("%s is built: expecting the model's results", what));
    else
      ev_tb_log::info(
          name, $sformatf(
          "%s is not built (JOBS 0x%02h): expecting INVALID with no traffic", what, model.jobs_built
          ));
    return built;
  endfunction

  task wait_records(longint unsigned count, longint unsigned timeout_cycles);
    longint unsigned start = env.ctrl.cycle;
    while (sb.records < count) begin
      @(posedge env.ctrl.clk_i);
      if (env.ctrl.cycle - start > timeout_cycles) begin
        ev_tb_log::error(
            name, $sformatf(
            "only %0d of %0d records after %0d cycles", sb.records, count, timeout_cycles));
        host.dump_state();
        return;
      end
    end
  endtask

  // Waits for some job to have both reads and writes on the bus
  task wait_traffic(longint unsigned timeout_cycles, bit need_writes = 1);
    longint unsigned start = env.ctrl.cycle;
    while (!(mem.outstanding_reads() > 0 && (!need_writes || mem.outstanding_writes() > 0))) begin
      @(posedge env.ctrl.clk_i);
      if (env.ctrl.cycle - start > timeout_cycles) begin
        ev_tb_log::error(name, "no reads and writes in flight together");
        return;
      end
    end
  endtask

  function void measure(string figure, real value, real target, bit at_least);
    bit met = at_least ? value >= target : value <= target;
    string relation = at_least ? ">=" : "<=";
    string line = $sformatf(
        "MEASURE %s = %0.3f (target %s %0.2f)", figure, value, relation, target
    );
    if (!met) line = {line, " MISSED"};
    $display("%s", line);
  endfunction
endclass
