// Write errors that must stop the write-out of ENCODE, RECOVER and DELTA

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

function automatic ev_test_base create_write_stop_test(string test_name, ev_env env);
  ev_test_write_error_stop write_error_stop;
  case (test_name)
    "write_error_stop": begin
      write_error_stop = new(env);
      return write_error_stop;
    end
    default: return null;
  endcase
endfunction
