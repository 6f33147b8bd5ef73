// Abort and reset while ev_kes solves, for REPAIR and VERIFY

// Stop steps shared by the two tests. ev_kes's activity bit in ev_top's
// unit_active tells when the engine is inside a solve.
class ev_solve_stop;
  ev_env env;
  ev_host_driver host;
  ev_write_watch watch;
  string name;

  // ev_kes stops within one pass plus 64 cycles, and the whole abort at the
  // top level gets 20,000
  longint unsigned ack_bound = 20_000;

  // ev_kes must have been active this long in a row before we stop the job
  longint unsigned settle_cycles = 2_000;

  function new(ev_env env, ev_write_watch watch, string name);
    this.env   = env;
    this.host  = env.host;
    this.watch = watch;
    this.name  = name;
  endfunction

  function bit kes_active();
    return env.ctrl.unit_active[ev_pkg::GateKes];
  endfunction

  // Returns once ev_kes has been active for settle_cycles + extra cycles in a row
  task wait_solving(ev_job job, longint unsigned extra, output bit solving);
    longint unsigned start = env.ctrl.cycle;
    longint unsigned run = 0;
    solving = 0;
    if (!env.ctrl.activity_probes_present) begin
      ev_tb_log::error(
          name, "ev_kes activity is not probed (u_dut.unit_active), so a solve cannot be found");
      return;
    end
    while (run < settle_cycles + extra) begin
      @(posedge env.ctrl.clk_i);
      #(SampleDelay);
      run = kes_active() ? run + 1 : 0;
      if (job.done || env.ctrl.cycle - start > 4_000_000) begin
        ev_tb_log::error(
            name, $sformatf(
            "%s: ev_kes never active for %0d cycles in a row", job.name, settle_cycles + extra));
        return;
      end
    end
    solving = 1;
  endtask

  // Aborts the victim's queue inside a solve. The acknowledgement must come
  // within ack_bound, the job completes ABORTED with nothing written, no write
  // burst follows its record, and the queue is enabled again afterwards.
  task abort_in_solve(ev_job victim, longint unsigned extra, string what);
    longint unsigned start;
    longint unsigned ack;
    longint unsigned quiet;
    longint unsigned after;
    longint unsigned first;
    int unsigned late;
    bit solving;

    wait_solving(victim, extra, solving);
    if (!solving) return;
    victim.prediction.allow(ev_pkg::CplAborted);
    start = env.ctrl.cycle;
    fork
      begin
        while (kes_active() && env.ctrl.cycle - start < 1_000_000) begin
          @(posedge env.ctrl.clk_i);
          #(SampleDelay);
        end
        quiet = env.ctrl.cycle;
      end
      host.abort_queue(victim.queue, ack, 1_000_000);
    join
    $display(
        "MEASURE %s: ABORT_DONE %0d cycles after the ABORT write (bound %0d), ev_kes idle after %0d",
        what, ack - start, ack_bound, quiet - start);
    if (ack - start > ack_bound) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s: the abort took %0d cycles, the bound is %0d", what, ack - start, ack_bound));
    end

    // No write burst of any kind after the record, while the queue is off
    env.wait_cycles(2_000);
    // The record's own address phase may come after its data beat, so the
    // completion ring is left out
    after = victim.done ? victim.record_cycle : ack;
    late  = watch.bursts_since(after, host.cq_base, ev_pkg::CplBytes << host.cq_lg, first);
    if (late != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %0d write bursts after the aborted job's record, the first at 0x%0h",
                       what,
                       late,
                       first
                       ));
    end
    if (!victim.done) begin
      ev_tb_log::error(name, $sformatf("%s: no record at the acknowledgement", what));
    end else begin
      if (victim.seen_status != ev_pkg::CplAborted || victim.record.flags[RecordDataWrittenBit]) begin
        ev_tb_log::error(name, $sformatf(
                         "%s: completed %s with DATA_WRITTEN %0d, expected ABORTED with nothing written",
                         what,
                         victim.seen_status.name(),
                         victim.record.flags[RecordDataWrittenBit]
                         ));
      end
      // A solve stopped within the bound has located nothing
      if (ack - start <= ack_bound && victim.record.bad_count != victim.erased_count()) begin
        ev_tb_log::error(name, $sformatf(
                         "%s: ABORTED in its first solve with bad-shard count %0d, %0d marked erased",
                         what,
                         victim.record.bad_count,
                         victim.erased_count()
                         ));
      end
      ev_tb_log::info(name, $sformatf(
                      "%s: ABORTED record with %0d solves", what, victim.record.solves));
    end
    host.enable_queue(victim.queue);
  endtask

  // Resets engine, fabric and memory inside a solve. Nothing may be written
  // after the reset until software submits again.
  task reset_in_solve(ev_job victim, longint unsigned extra, string what);
    longint unsigned start;
    longint unsigned first;
    int unsigned late;
    bit solving;
    wait_solving(victim, extra, solving);
    if (!solving) return;
    start = env.ctrl.cycle;
    host.service_enabled = 0;
    env.reset();
    host.service_enabled = 1;
    host.setup();
    env.wait_cycles(2_000);
    if (victim.done)
      ev_tb_log::error(name, $sformatf("%s: the job finished before the reset", what));
    late = watch.bursts_since(start, 0, 0, first);
    if (late != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %0d write bursts after the reset, the first at 0x%0h", what, late, first
                       ));
    end
  endtask
endclass

// REPAIR: (1024, 768) with 2-byte shards and 128 bad shards in the one
// column, so that nearly all of the job is one long solve
class ev_test_repair_stop extends ev_repair_test;
  ev_write_watch watch;
  ev_solve_stop  stop;

  function new(ev_env env);
    super.new(env, "repair_stop");
    budget = 6_000_000;
    watch  = new();
    mem.listeners.push_back(watch);
    stop = new(env, watch, name);
  endfunction

  virtual function void configure();
    mem.set_backpressure(90);
  endfunction

  function ev_job solving_job(string job_name, int unsigned errors, ref int unsigned shards[$]);
    ev_job job = stripe_job(job_name, ev_pkg::OpRepair, 1024, 8, 2);
    pick(0, 1023, errors, shards);
    foreach (shards[s]) corrupt_symbol(job, shards[s], 0);
    return job;
  endfunction

  virtual task body();
    ev_job victims[3];
    ev_job followers[3];
    int unsigned planted[3][$];
    int unsigned unused[$];
    start_host();

    victims[0]   = solving_job("abort_early", 128, unused);
    followers[0] = solving_job("after_early_abort", 6, planted[0]);
    victims[1]   = solving_job("abort_late", 128, unused);
    followers[1] = solving_job("after_late_abort", 6, planted[1]);
    victims[2]   = solving_job("reset_in_solve", 128, unused);
    followers[2] = solving_job("after_reset", 6, planted[2]);
    if (!built) begin
      foreach (victims[i]) begin
        host.submit(victims[i], i);
        host.submit(followers[i], i);
      end
      host.wait_done(budget);
      return;
    end

    // The follower waits in the ring behind the aborted job
    host.submit(victims[0], 0);
    host.submit(followers[0], 0);
    stop.abort_in_solve(victims[0], 0, "REPAIR abort early in a solve");
    host.wait_done(budget);

    host.submit(victims[1], 0);
    host.submit(followers[1], 0);
    stop.abort_in_solve(victims[1], 30_000, "REPAIR abort late in a solve");
    host.wait_done(budget);

    host.submit(victims[2], 1);
    stop.reset_in_solve(victims[2], 10_000, "REPAIR reset in a solve");
    host.submit(followers[2], 1);
    host.wait_done(budget);

    foreach (followers[i]) expect_repaired(followers[i], planted[i]);
  endtask
endclass

// VERIFY: the same stripe shape, 128 bad shards in the one column, located
// from S with B empty
class ev_test_verify_stop extends ev_verify_test;
  ev_solve_stop stop;

  function new(ev_env env);
    super.new(env, "verify_stop");
    budget = 6_000_000;
    stop   = new(env, watch, name);
  endfunction

  virtual function void configure();
    mem.set_backpressure(90);
  endfunction

  function ev_job solving_job(string job_name, int unsigned errors, ref int unsigned shards[$]);
    ev_job job = stripe_job(job_name, ev_pkg::OpVerify, 1024, 8, 2);
    pick(0, 1023, errors, shards);
    foreach (shards[s]) corrupt_symbol(job, shards[s], 0);
    return job;
  endfunction

  virtual task body();
    ev_job victims[3];
    ev_job followers[3];
    int unsigned planted[3][$];
    int unsigned unused[$];
    start_host();

    victims[0]   = solving_job("abort_early", 128, unused);
    followers[0] = solving_job("after_early_abort", 6, planted[0]);
    victims[1]   = solving_job("abort_late", 128, unused);
    followers[1] = solving_job("after_late_abort", 6, planted[1]);
    victims[2]   = solving_job("reset_in_solve", 128, unused);
    followers[2] = solving_job("after_reset", 6, planted[2]);
    if (!built) begin
      foreach (victims[i]) begin
        submit(victims[i], i);
        submit(followers[i], i);
      end
      host.wait_done(budget);
      check_no_shard_writes();
      return;
    end

    submit(victims[0], 0);
    submit(followers[0], 0);
    stop.abort_in_solve(victims[0], 0, "VERIFY abort early in a solve");
    host.wait_done(budget);

    submit(victims[1], 0);
    submit(followers[1], 0);
    stop.abort_in_solve(victims[1], 30_000, "VERIFY abort late in a solve");
    host.wait_done(budget);

    submit(victims[2], 1);
    stop.reset_in_solve(victims[2], 10_000, "VERIFY reset in a solve");
    submit(followers[2], 1);
    host.wait_done(budget);

    foreach (followers[i]) expect_suspects(followers[i], planted[i]);
    check_no_shard_writes();
  endtask
endclass
