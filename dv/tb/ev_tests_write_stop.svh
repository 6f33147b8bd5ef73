// Write errors and an abort that must stop the write-out

// Every shard is 2 bytes in a 64-byte block of its own, so each output shard is
// one single-beat burst and a job that goes on writing after the first SLVERR
// shows as many late bursts. The stop watch counts them; here we check the
// record, the status array and a clean job behind each failing one.
class ev_test_write_error_stop extends ev_decode_test;
  localparam int unsigned ShardBytes = 2;

  function new(ev_env env);
    super.new(env, "write_error_stop", ev_pkg::OpEncode);
    budget = 3_000_000;
  endfunction

  // Output shard whose buffer holds the line of the first error response
  function int error_shard(ev_job job, longint unsigned line);
    foreach (job.shard_addr[i]) begin
      if (job.prediction.output_shard[i] && job.shard_addr[i] >> 6 <= line &&
          (job.shard_addr[i] + job.shard_bytes - 1) >> 6 >= line) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Record, status array and stop figures of a job refused on write
  function void check_stop(ev_job job, int wanted_index);
    ev_stop_record state = env.stop_watch.result(job);
    int index;
    int unsigned wrong = 0;
    check_outcome(job, ev_pkg::CplWriteError, 1);
    if (!job.done) return;
    if (state == null || !state.has_error || !state.error_on_write) begin
      ev_tb_log::error(name, $sformatf("%s: the stop watch saw no write error response", job.name));
      return;
    end

    // With every parity shard refused, the first error on the bus names the shard
    index = (wanted_index >= 0) ? wanted_index : error_shard(job, state.error_line);
    if (index < 0 || job.record.error_index != 16'(index)) begin
      ev_tb_log::error(name, $sformatf(
                       "%s error index %0d, the first error response was on shard %0d",
                       job.name,
                       job.record.error_index,
                       index
                       ));
    end

    // ENCODE and DELTA mark only that shard, RECOVER also the rest of B
    for (int unsigned i = 0; i < job.n; i++) begin
      byte unsigned code = mem.read_byte(job.status_addr + i);
      byte unsigned wanted = ev_pkg::ShardOk;
      if (i == index) wanted = ev_pkg::ShardWriteError;
      else if (job.opcode == ev_pkg::OpRecover && job.erased[i]) wanted = ev_pkg::ShardUnrecovered;
      if (code != wanted && wrong++ < 4) begin
        ev_tb_log::error(name, $sformatf(
                         "%s status byte %0d is %0d, expected %0d", job.name, i, code, wanted));
      end
    end

    ev_tb_log::info(name, $sformatf(
                    "%s: first error response at cycle %0d on shard %0d, %0d bursts started after it, %0d of them more than %0d cycles after it (%0d reads, %0d writes)",
                    job.name,
                    state.error_cycle,
                    index,
                    state.error_after,
                    state.error_late(),
                    ev_stop_watch::StopCycles,
                    state.error_late_reads,
                    state.error_late_writes
                    ));
    if (state.error_late() != 0) begin
      ev_tb_log::info(name, $sformatf(
                      "%s: the last late burst started %0d cycles after the error",
                      job.name,
                      state.error_last_late
                      ));
    end
  endfunction

  task run_clean(ev_job job);
    host.submit(job, 0);
    host.wait_done(budget);
    check_outcome(job, ev_pkg::CplOk);
  endtask

  virtual task body();
    ev_job encode;
    ev_job recover;
    ev_job delta;
    int unsigned erased[$];
    int unsigned failing;
    // setup fails the test unless JOBS reads all five job types
    host.setup();
    built  = 1;

    // ENCODE (2048, 1024), every parity write refused
    encode = encode_job("encode_parity_slverr", 2048, 10, ShardBytes);
    for (int unsigned i = encode.k(); i < encode.n; i++) begin
      mem.add_error_range(encode.shard_addr[i], ShardBytes, 0, 1, ev_pkg::AxiRespSlverr);
    end
    host.submit(encode, 0);
    encode.prediction.status = ev_pkg::CplWriteError;
    host.wait_done(budget);
    check_stop(encode, -1);
    run_clean(encode_job("encode_after", 64, 5, 1024));

    // RECOVER (2114, 1090) of 400 data shards. The lowest of them comes first in
    // list and in code position order, and only its write is refused.
    recover = stripe_job("recover_one_slverr", ev_pkg::OpRecover, 2114, 10, ShardBytes);
    pick(0, recover.k() - 1, 400, erased);
    erased.sort();
    failing = erased[0];
    erase_shards(recover, erased);
    mem.add_error_range(recover.shard_addr[failing], ShardBytes, 0, 1, ev_pkg::AxiRespSlverr);
    host.submit(recover, 0);
    recover.prediction.status = ev_pkg::CplWriteError;
    host.wait_done(budget);
    check_stop(recover, failing);
    recover = stripe_job("recover_after", ev_pkg::OpRecover, 64, 4, 512);
    erase_random(recover, 12, PlaceMixed);
    run_clean(recover);

    // DELTA (1024, 512) of data shard 300, the first parity shard refused
    delta = stripe_job("delta_first_parity_slverr", ev_pkg::OpDelta, 1024, 9, ShardBytes);
    delta.delta_index = 300;
    delta.delta_addr = host.alloc(ShardBytes);
    mem.fill_random(delta.delta_addr, ShardBytes);
    failing = delta.k();
    mem.add_error_range(delta.shard_addr[failing], ShardBytes, 0, 1, ev_pkg::AxiRespSlverr);
    host.submit(delta, 0);
    delta.prediction.status = ev_pkg::CplWriteError;
    host.wait_done(budget);
    check_stop(delta, failing);
    delta = stripe_job("delta_after", ev_pkg::OpDelta, 32, 4, 512);
    delta.delta_index = 9;
    delta.delta_addr = host.alloc(512);
    mem.fill_random(delta.delta_addr, 512);
    run_clean(delta);
  endtask
endclass

// An all-zero ENCODE gets one WriteZeroRows command per tile and no transform, so with
// slow B responses the commands of four tiles wait in ev_wdma's command slots while the
// next tile's command is offered. The ABORT comes in that state. ev_wdma must drop the
// writes of the four commands at once, and not go on with them until the offered command
// has a slot. ev_stop_watch fails any burst of the job that starts more than 16 cycles
// after the ABORT write's B, and any burst still open at the record.
class ev_test_abort_slots_full extends ev_decode_test;
  // States of ev_seq's job control and ENCODE runner in which a tile's write command is
  // offered
  localparam int JobRunState = 5;
  localparam int TileWriteState = 1;
  // The write command must have waited this long before the abort
  localparam longint unsigned WaitCycles = 256;

  function new(ev_env env);
    super.new(env, "abort_slots_full", ev_pkg::OpEncode);
  endfunction

  // Reads as usual, B responses 20,000 cycles after the write, so that the first tile's
  // bursts hold every write ID while the loads of the next tiles go on
  virtual function void configure();
    mem.set_far();
    mem.write_latency_min = 20_000;
    mem.write_latency_max = 21_000;
  endfunction

  // Cycles in a row that the runner has offered a write command, up to the job's end
  task wait_write_offered(ev_job job, output longint unsigned waited);
    longint unsigned start = env.ctrl.cycle;
    waited = 0;
    while (waited < WaitCycles && !job.done && env.ctrl.cycle - start < 1_000_000) begin
      @(posedge env.ctrl.clk_i);
      #(SampleDelay);
      waited = (env.ctrl.job_state == JobRunState && env.ctrl.encode_state == TileWriteState) ?
          waited + 1 : 0;
    end
  endtask

  virtual task body();
    ev_job job;
    ev_job after;
    longint unsigned waited;
    longint unsigned start;
    longint unsigned ack;
    host.setup();
    if (!env.ctrl.probes_present) begin
      ev_tb_log::error(name, "ev_seq's states are not probed, so the write command cannot be seen");
      return;
    end

    // ENCODE (16, 8) of 128 KiB shards: eight tiles of 8,192 columns
    job = encode_job("zero_slow_b", 16, 3, 128 * 1024);
    for (int unsigned i = 0; i < job.k(); i++) mem.fill_zero(job.shard_addr[i], job.shard_bytes);
    host.submit(job, 0);
    wait_write_offered(job, waited);
    if (waited < WaitCycles) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: no write command waited %0d cycles for ev_wdma", job.name, WaitCycles));
      host.wait_done(budget);
      return;
    end

    job.prediction.allow(ev_pkg::CplAborted);
    start = env.ctrl.cycle;
    host.abort_queue(job.queue, ack, 1_000_000);
    $display(
        "MEASURE abort_slots_full: write command offered %0d cycles, ABORT_DONE %0d cycles after the ABORT write",
        waited, ack - start);
    check_outcome(job, ev_pkg::CplAborted, 1);
    host.enable_queue(job.queue);

    // A clean job behind it
    mem.set_far();
    after = encode_job("encode_after", 64, 5, 1024);
    host.submit(after, 0);
    host.wait_done(budget);
    check_outcome(after, ev_pkg::CplOk);
  endtask
endclass

function automatic ev_test_base create_write_stop_test(string test_name, ev_env env);
  ev_test_write_error_stop write_error_stop;
  ev_test_abort_slots_full abort_slots_full;
  case (test_name)
    "write_error_stop": begin
      write_error_stop = new(env);
      return write_error_stop;
    end
    "abort_slots_full": begin
      abort_slots_full = new(env);
      return abort_slots_full;
    end
    default: return null;
  endcase
endfunction
