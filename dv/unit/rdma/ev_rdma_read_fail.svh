// Read fail event: soon after the error beat and once per job, also for a load that a stop
// has cancelled, and none for a descriptor fetch or a clean job

class ev_rdma_read_fail;

  ev_rdma_env env;
  string name = "read_fail";
  int unsigned tag = 160;

  // Cycles from the error beat's R handshake to the event while the scratchpad is always
  // ready. The host interface gives a stop 16 cycles from the error response, and ev_seq
  // and ev_wdma take three of them after the event. Pointer-list beats still waiting for
  // the pointer writer add their eight cycles each.
  localparam int unsigned FailLimit = 8;

  // Fixed read latency of the stop sweep, so that the error beat's cycle can be planned
  localparam int unsigned SweepLatency = 40;

  function new(ev_rdma_env env);
    this.env = env;
  endfunction

  function int unsigned next_tag();
    tag = (tag + 1) % 256;
    return tag;
  endfunction

  task load_pointers(bit expect_error = 0);
    env.table_loaded = 0;
    env.send_load(env.pointers_cmd(next_tag()), expect_error, 16'hFFFE);
    env.wait_loads();
    env.table_loaded = !expect_error;
  endtask

  // Exactly one event since the job started, for index, in time after the job's first
  // error beat
  function void check_event(string what, int unsigned fails, int unsigned index);
    longint unsigned delay = env.fail_cycle - env.error_cycle;
    if (env.fails != fails + 1) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %0d read fail events, expected one", what, env.fails - fails));
    end else if (env.error_beats == 0) begin
      ev_tb_log::error(name, $sformatf("%s: event with no error beat on R", what));
    end else if (env.fail_index != index) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: event names %0h, expected %0h", what, env.fail_index, index));
    end else begin
      $display("read_fail: %s: index %0h, event %0d cycles after the error beat (limit %0d)", what,
               env.fail_index, delay, FailLimit + env.error_wait);
      if (env.fail_cycle < env.error_cycle || delay > FailLimit + env.error_wait) begin
        ev_tb_log::error(name, $sformatf(
                         "%s: event %0d cycles after the error beat, limit %0d",
                         what,
                         delay,
                         FailLimit + env.error_wait
                         ));
      end
    end
  endfunction

  // Cycle of the next AR of the job
  task wait_ar(int unsigned ars, output longint unsigned cycle);
    longint unsigned since = env.ctrl.cycle;
    while (env.job_ars == ars) begin
      env.drive_edge();
      env.watchdog("AR of the load", since, env.drain_limit());
    end
    cycle = env.last_ar_cycle;
  endtask

  // The stop pulse lands in cycle stop_cycle
  task stop_at(longint stop_cycle);
    while (longint'(env.ctrl.cycle) + 1 < stop_cycle) env.drive_edge();
    env.stop_job();
  endtask

  // One failing job: exactly one event, in time, after the error beat
  task failing_job(int unsigned round);
    ev_dma_job   job = env.make_job(64, 4, 4096, round % 2, 0, 0);
    int unsigned bad_position = 5 + round / 3;
    int unsigned bad_index = job.list_index(bad_position);
    int unsigned fails = env.fails;
    int unsigned index;
    load_cmd_t   cmd;
    if (round % 2 == 0) env.mem.set_far();
    else env.mem.set_fast();
    env.mem.set_backpressure(round % 3 == 0 ? 60 : 100);
    env.start_job(job);
    case (round % 3)
      0: begin
        // A shard late in the first of three loads, so that many reads are in flight
        index = bad_index;
        load_pointers();
        env.mem.add_error_range(job.shard_addr(bad_index) + SymBytes * 150, 4, 1, 0,
                                round % 2 ? ev_pkg::AxiRespDecerr : ev_pkg::AxiRespSlverr);
        for (int unsigned i = 0; i < 3; i++) begin
          env.send_load(env.rows_cmd(i % 2, 8, 8 * i, 8, 0, 0, 256, 0, 0, next_tag()), 1, index);
        end
      end
      1: begin
        index = 16'hFFFE;
        env.mem.add_error_range(job.ptr_list_addr + 8 * (3 * round % job.n), 8, 1, 0,
                                ev_pkg::AxiRespDecerr);
        load_pointers(1);
        env.send_load(env.rows_cmd(0, 8, 0, 4, 0, 0, 256, 0, 0, next_tag()), 1, index);
      end
      default: begin
        index = 16'hFFFD;
        load_pointers();
        env.mem.add_error_range(job.delta_addr + 64 * (round % 5), 2, 1, 0, ev_pkg::AxiRespSlverr);
        cmd = env.rows_cmd(0, 8, 0, 1, 3, 0, 256, 0, 0, next_tag());
        cmd.kind = ev_pkg::LoadDelta;
        env.send_load(cmd, 1, index);
      end
    endcase
    env.wait_loads();
    env.wait_idle();
    env.mem.clear_error_ranges();
    check_event($sformatf("round %0d", round), fails, index);
    env.stop_job();
    env.wait_idle();
  endtask

  // Loads cancelled by a stop long before their error beats return
  task cancelled_far(int unsigned round);
    ev_dma_job   job = env.make_job(64, 4, 4096, round % 2, 0, 0);
    int unsigned index = job.list_index(2);
    int unsigned fails;
    env.mem.set_far();
    env.mem.set_backpressure(round == 1 ? 60 : 100);
    env.start_job(job);
    load_pointers();
    fails = env.fails;
    env.mem.add_error_range(job.shard_addr(index), 512, 1, 0, ev_pkg::AxiRespSlverr);
    env.send_load(env.rows_cmd(0, 8, 0, 8, 0, 0, 256, 0, 0, next_tag()), 1, index);
    env.send_load(env.rows_cmd(1, 8, 8, 8, 0, 0, 256, 0, 0, next_tag()), 1, index);
    env.wait_cycles(40 + 80 * round);
    if (env.mem.outstanding_reads() == 0) ev_tb_log::error(name, "no read out at the stop");
    env.stop_job();
    env.wait_idle();
    env.mem.clear_error_ranges();
    if (env.error_beats != 0 && env.error_cycle <= env.spad.stop_cycle) begin
      ev_tb_log::error(name, $sformatf("cancelled load %0d: error beat before the stop", round));
    end
    check_event($sformatf("cancelled load %0d", round), fails, index);
  endtask

  // The stop pulse from eight cycles after the error beat to eight before it. With a fixed
  // latency, no other read out and R always valid the beat comes a fixed number of cycles
  // after its AR, which the first round measures.
  task stop_sweep();
    ev_dma_job   job = env.make_job(64, 4, 4096, 1, 0, 0);
    int unsigned index = job.list_index(2);
    int unsigned lag = 0;
    for (longint offset = -20; offset <= 8; offset++) begin
      int unsigned fails;
      longint unsigned ar_cycle;
      longint stop_cycle;
      longint seen;
      if (offset > -20 && offset < -8) continue;
      env.mem.set_fast();
      env.start_job(job);
      load_pointers();
      fails = env.fails;
      env.mem.read_latency_min = SweepLatency;
      env.mem.read_latency_max = SweepLatency;
      env.mem.add_error_range(job.shard_addr(index), 2, 1, 0, ev_pkg::AxiRespSlverr);

      // One row of 32 columns on an aligned base is a single beat
      env.send_load(env.rows_cmd(offset % 2 != 0, 5, 2, 1, 0, 0, 32, 0, 0, next_tag()), 1, index);
      wait_ar(env.job_ars, ar_cycle);
      stop_cycle = longint'(ar_cycle) + longint'(lag == 0 ? SweepLatency : lag) - offset;
      stop_at(stop_cycle);
      env.wait_idle();
      env.wait_loads();
      env.mem.clear_error_ranges();
      if (env.error_beats == 0) begin
        ev_tb_log::error(name, $sformatf("stop sweep %0d: no error beat", offset));
        continue;
      end
      seen = longint'(env.error_cycle) - longint'(env.spad.stop_cycle);
      if (lag == 0) lag = env.error_cycle - ar_cycle;
      else if (seen != offset) begin
        ev_tb_log::error(name, $sformatf(
                         "stop sweep %0d: error beat %0d cycles after the stop", offset, seen));
      end
      check_event($sformatf("error beat %0d cycles after the stop", seen), fails, index);
    end
  endtask

  // A stop straight after the event, with error beats of the job still to come: the job
  // gives no second event
  task stop_after_event(int unsigned round);
    ev_dma_job job = env.make_job(64, 4, 4096, round % 2, 0, 0);
    int unsigned index = job.list_index(2);
    int unsigned fails;
    int unsigned beats;
    longint unsigned since;
    env.mem.set_far();
    env.mem.set_backpressure(100);
    env.start_job(job);
    load_pointers();
    fails = env.fails;
    env.mem.add_error_range(job.shard_addr(index), 4096, 1, 0,
                            round % 2 ? ev_pkg::AxiRespDecerr : ev_pkg::AxiRespSlverr);
    for (int unsigned i = 0; i < 4; i++) begin
      env.send_load(env.rows_cmd(i % 2, 8, 0, 8, 8 * (i / 2), 256 * i, 256, 0, 0, next_tag()), 1,
                    index);
    end
    since = env.ctrl.cycle;
    while (env.fails == fails) begin
      env.drive_edge();
      env.watchdog("read fail event", since, env.queue_limit());
    end
    beats = env.error_beats;
    env.stop_job();
    env.wait_idle();
    env.wait_loads();
    env.mem.clear_error_ranges();
    $display("read_fail: stop after the event %0d: %0d error beats before the stop, %0d after",
             round, beats, env.error_beats - beats);
    if (env.last_error_cycle <= env.spad.stop_cycle) begin
      ev_tb_log::error(name, $sformatf(
                       "stop after the event %0d: no error beat after the stop", round));
    end
    check_event($sformatf("stop after the event %0d", round), fails, index);
  endtask

  task run();
    ev_dma_job   job;
    int unsigned fails;
    env.spad.ready_percent = 100;
    for (int unsigned round = 0; round < 9; round++) failing_job(round);
    for (int unsigned round = 0; round < 3; round++) cancelled_far(round);
    stop_sweep();
    for (int unsigned round = 0; round < 2; round++) stop_after_event(round);

    // Descriptor fetch errors beside a clean job give no event
    fails = env.fails;
    job   = env.make_job(64, 4, 4096, 0, 0, 0);
    env.mem.set_fast();
    env.mem.set_backpressure(100);
    env.start_job(job);
    load_pointers();
    env.mem.add_error_range(env.desc_base + 64 * 3, 64 * 9, 1, 0, ev_pkg::AxiRespSlverr);
    env.desc_slots  = 16;
    env.desc_enable = 1;
    for (int unsigned i = 0; i < 6; i++) begin
      env.send_load(env.rows_cmd(i % 2, 8, 4 * i, 4, 0, 0, 256, 0, 0, next_tag()));
      env.wait_loads();
    end
    for (int unsigned round = 0; round < 100 && env.desc_checked < 4; round++) env.wait_cycles(100);
    env.desc_enable = 0;
    env.wait_idle();
    env.mem.clear_error_ranges();
    if (env.desc_checked < 4) ev_tb_log::error(name, "too few descriptor fetches were checked");
    if (env.fails != fails) begin
      ev_tb_log::error(name, $sformatf(
                       "%0d read fail events for descriptor fetch errors", env.fails - fails));
    end
  endtask
endclass
