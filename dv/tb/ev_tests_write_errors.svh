// Shard-write errors against the host interface's error, abort and record rules

// First refused write beat of each line, and its cycle
class ev_refusal_watch extends ev_mem_listener;
  longint unsigned refused_lines[longint unsigned];

  virtual function void address_accepted(bit is_write, ev_pkg::axi_ax_t ax, longint unsigned cycle);
  endfunction

  virtual function void write_beat(longint unsigned line, ev_line_t data, ev_strb_t strb,
                                   logic [1:0] resp, longint unsigned beat_cycle);
    if (resp != ev_pkg::AxiRespOkay && !refused_lines.exists(line))
      refused_lines[line] = beat_cycle;
  endfunction
endclass

virtual class ev_write_errors_test extends ev_decode_test;
  ev_write_watch watch;
  ev_refusal_watch refusals;

  // Output lines and status array of each job as they stood before its doorbell
  protected ev_line_t lines_before[ev_job][longint unsigned];
  protected byte unsigned status_before[ev_job][$];

  function new(ev_env env, string name, bit [7:0] opcode);
    super.new(env, name, opcode);
    watch = new();
    refusals = new();
    mem.listeners.push_back(watch);
    mem.listeners.push_back(refusals);
  endfunction

  // Submits with the doorbell held, takes the snapshot, then rings
  task start_job(ev_job job, int unsigned queue, bit ring = 1);
    byte unsigned status[$];
    host.submit(job, queue, 0);
    foreach (job.prediction.out_mask[line]) lines_before[job][line] = mem.get_line(line);
    mem.read_bytes(job.status_addr, job.n, status);
    status_before[job] = status;
    if (ring) host.doorbell(queue);
  endtask

  // Where one tile of a RECOVER, REPAIR or VERIFY shard starts, and its length
  function longint unsigned tile_addr(ev_job job, int unsigned list_index, int unsigned tile);
    return job.shard_addr[list_index] + model.symbol_bytes() * tile * model.decode_tile_width(job);
  endfunction

  function int unsigned tile_bytes(ev_job job);
    return model.symbol_bytes() * model.decode_tile_width(job);
  endfunction

  // Output shard that holds a line, or -1
  function int shard_of_line(ev_job job, longint unsigned line);
    foreach (job.shard_addr[i]) begin
      if (job.prediction.output_shard[i] && job.shard_addr[i] >> 6 <= line &&
          (job.shard_addr[i] + job.shard_bytes - 1) >> 6 >= line) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Every output byte holds the model's value or the one from before the job.
  // Columns below whole_columns must hold the model's.
  function void check_bytes(ev_job job, int unsigned whole_columns = 0);
    int unsigned symbol_bytes = model.symbol_bytes();
    longint unsigned written = 0;
    longint unsigned kept = 0;
    int unsigned wrong = 0;
    foreach (job.prediction.output_shard[i]) begin
      longint unsigned first = job.shard_addr[i];
      longint unsigned last = first + job.shard_bytes - 1;
      if (!job.prediction.output_shard[i]) continue;
      for (longint unsigned line = first >> 6; line <= last >> 6; line++) begin
        ev_line_t stored = mem.get_line(line);
        ev_line_t wanted = job.prediction.out_data[line];
        ev_line_t old = lines_before[job][line];
        for (int unsigned lane = 0; lane < 64; lane++) begin
          longint unsigned addr = (line << 6) + lane;
          bit [7:0] value = stored[lane*8+:8];
          if (addr < first || addr > last || !job.prediction.out_mask.exists(
                  line
              ) || !job.prediction.out_mask[line][lane]) begin
            continue;
          end
          if (value == wanted[lane*8+:8]) begin
            if (value != old[lane*8+:8]) written++;
            continue;
          end
          if (value == old[lane*8+:8] && (addr - first) / symbol_bytes >= whole_columns) begin
            kept++;
            continue;
          end
          if (wrong++ < 4) begin
            ev_tb_log::error(name, $sformatf(
                             "%s shard %0d byte %0d is 0x%02h: model 0x%02h, before the job 0x%02h",
                             job.name,
                             i,
                             addr - first,
                             value,
                             wanted[lane*8+:8],
                             old[lane*8+:8]
                             ));
          end
        end
      end
    end
    ev_tb_log::info(name, $sformatf(
                    "%s: %0d output bytes changed to the model's, %0d left as they were",
                    job.name,
                    written,
                    kept
                    ));
  endfunction

  // The record of a write-out stopped on the error response that named shard index,
  // and the stop as the watch saw it
  function void check_write_stop(ev_job job, int index);
    ev_stop_record state = env.stop_watch.result(job);
    int first_shard;
    check_outcome(job, ev_pkg::CplWriteError, 1);
    if (!job.done) return;
    if (job.record.error_index != 16'(index)) begin
      ev_tb_log::error(name, $sformatf(
                       "%s error index %0d, expected %0d", job.name, job.record.error_index, index
                       ));
    end
    if (state == null || !state.has_error || !state.error_on_write) begin
      ev_tb_log::error(name, $sformatf("%s: the stop watch saw no write error response", job.name));
      return;
    end
    first_shard = shard_of_line(job, state.error_line);
    if (first_shard != index) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: the first error response on the bus was on shard %0d, not %0d",
                       job.name,
                       first_shard,
                       index
                       ));
    end
    report_stop(job, state);
  endfunction

  function void report_stop(ev_job job, ev_stop_record state);
    if (state.has_error) begin
      ev_tb_log::info(name, $sformatf(
                      "%s: error response at cycle %0d, %0d bursts started after it, %0d of them late",
                      job.name,
                      state.error_cycle,
                      state.error_after,
                      state.error_late()
                      ));
    end
    if (state.has_abort) begin
      ev_tb_log::info(name, $sformatf(
                      "%s: ABORT B at cycle %0d, %0d bursts started after it, %0d of them late",
                      job.name,
                      state.abort_cycle,
                      state.abort_after,
                      state.abort_late()
                      ));
    end
  endfunction

  // Status array after a WRITE_ERROR. The named shard carries WRITE_ERROR, and a
  // shard in refused may carry it too. RECOVER and REPAIR mark the rest of B
  // UNRECOVERED, and ENCODE and DELTA mark no other shard.
  function void check_error_array(ev_job job, int index, bit refused[int unsigned]);
    int unsigned wrong = 0;
    for (int unsigned i = 0; i < job.n; i++) begin
      byte unsigned code = mem.read_byte(job.status_addr + i);
      bit in_set = job.prediction.status_bytes[i] inside {ev_pkg::ShardErased, ev_pkg::ShardLocated};
      bit decode = job.opcode inside {ev_pkg::OpRecover, ev_pkg::OpRepair};
      byte unsigned wanted = (decode && in_set) ? ev_pkg::ShardUnrecovered : ev_pkg::ShardOk;
      if (i == index) wanted = ev_pkg::ShardWriteError;
      else if (decode && refused.exists(i) && code == ev_pkg::ShardWriteError) continue;
      if (code != wanted && wrong++ < 4) begin
        ev_tb_log::error(name, $sformatf(
                         "%s status byte %0d is %0d, expected %0d", job.name, i, code, wanted));
      end
    end
  endfunction

  function void check_array_untouched(ev_job job);
    for (int unsigned i = 0; i < job.n; i++) begin
      if (mem.read_byte(job.status_addr + i) != status_before[job][i]) begin
        ev_tb_log::error(name, $sformatf(
                         "%s has no STATUS_EN, but status byte %0d changed", job.name, i));
        return;
      end
    end
  endfunction

  function void check_bad_count(ev_job job, int unsigned count);
    if (job.done && job.record.bad_count != count) begin
      ev_tb_log::error(name, $sformatf(
                       "%s bad-shard count %0d, B held %0d shards at the stop",
                       job.name,
                       job.record.bad_count,
                       count
                       ));
    end
  endfunction

  // Corrupts each shard in a few columns of one tile
  function void corrupt_in_tile(ev_job job, const ref int unsigned shards[$],
                                input int unsigned tile);
    int unsigned width = model.decode_tile_width(job);
    foreach (shards[s]) begin
      int unsigned columns[$];
      pick(tile * width, (tile + 1) * width - 1, 3, columns);
      foreach (columns[c]) corrupt_symbol(job, shards[s], columns[c]);
    end
  endfunction

  // Count shards at random, none of them in taken
  function void pick_clean(ev_job job, int unsigned count, const ref int unsigned taken[$],
                           ref int unsigned picked[$]);
    int unsigned pool[$];
    bit used[int unsigned];
    foreach (taken[i]) used[taken[i]] = 1;
    for (int unsigned i = 0; i < job.n; i++) if (!used.exists(i)) pool.push_back(i);
    pool.shuffle();
    picked.delete();
    for (int unsigned i = 0; i < count; i++) picked.push_back(pool[i]);
  endfunction

  task expect_no_halt(string what);
    bit [31:0] value;
    host.read_reg(RegStatus, value);
    if (value[StatusHaltedBit]) begin
      ev_tb_log::error(name, $sformatf("%s: STATUS.HALTED is set (STATUS 0x%0h)", what, value));
    end
    host.read_reg(RegError, value);
    if (value != 0) ev_tb_log::error(name, $sformatf("%s: ERROR reads 0x%08h", what, value));
  endtask
endclass

// REPAIR (256, 224), 4 KiB shards in four tiles. DECERR on a shard located in tile 1
// with shards erased, then SLVERR on an erased shard in tile 2 with shards located
// in tile 0. Every shard in B is known at the refused write.
class ev_test_write_error_repair extends ev_write_errors_test;
  function new(ev_env env);
    super.new(env, "write_error_repair", ev_pkg::OpRepair);
    budget = 6_000_000;
  endfunction

  virtual task body();
    ev_job located;
    ev_job erased;
    ev_job after;
    int unsigned marked[$];
    int unsigned planted[$];
    int unsigned refused;
    bit others[int unsigned];
    start_host();

    // A located shard refused in tile 1
    located = stripe_job("repair_located_decerr", ev_pkg::OpRepair, 256, 5, 4096);
    pick_shards(located, 4, PlaceMixed, marked);
    erase_shards(located, marked);
    pick_clean(located, 3, marked, planted);
    corrupt_in_tile(located, planted, 1);
    refused = planted[0];
    mem.add_error_range(tile_addr(located, refused, 1), tile_bytes(located), 0, 1,
                        ev_pkg::AxiRespDecerr);
    start_job(located, 0);
    expect_status(located, ev_pkg::CplWriteError);
    host.wait_done(budget);
    check_write_stop(located, refused);
    check_error_array(located, refused, others);
    check_bad_count(located, marked.size() + planted.size());
    check_bytes(located, model.decode_tile_width(located));
    mem.clear_error_ranges();

    // An erased data shard refused in tile 2
    erased = stripe_job("repair_erased_slverr", ev_pkg::OpRepair, 256, 5, 4096);
    pick_shards(erased, 6, PlaceMixed, marked);
    marked.sort();
    erase_shards(erased, marked);
    pick_clean(erased, 2, marked, planted);
    corrupt_in_tile(erased, planted, 0);
    refused = marked[0];
    mem.add_error_range(tile_addr(erased, refused, 2), tile_bytes(erased), 0, 1,
                        ev_pkg::AxiRespSlverr);
    start_job(erased, 0);
    expect_status(erased, ev_pkg::CplWriteError);
    host.wait_done(budget);
    check_write_stop(erased, refused);
    check_error_array(erased, refused, others);
    check_bad_count(erased, marked.size() + planted.size());
    check_bytes(erased, 2 * model.decode_tile_width(erased));
    mem.clear_error_ranges();

    // The queue runs on
    after = stripe_job("repair_after", ev_pkg::OpRepair, 64, 4, 1024);
    corrupt_symbol(after, 9, 5);
    start_job(after, 0);
    host.wait_done(budget);
    expect_repaired(after, '{9});
    expect_no_halt("after the refused REPAIR writes");
  endtask
endclass

// VERIFY with every shard refused on write: a clean stripe and one with two bad
// shards. VERIFY writes no shard, so no shard write burst may be issued and
// neither job sees a write error.
class ev_test_write_error_verify extends ev_write_errors_test;
  function new(ev_env env);
    super.new(env, "write_error_verify", ev_pkg::OpVerify);
  endfunction

  task run_refused(ev_job job, logic [1:0] resp, ev_pkg::cpl_status_e status);
    foreach (job.shard_addr[i]) mem.add_error_range(job.shard_addr[i], job.shard_bytes, 0, 1, resp);
    start_job(job, 0);
    host.wait_done(budget);
    check_outcome(job, status, 0);
    if (watch.shard_bursts(job) != 0) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s issued %0d write bursts into its shards", job.name, watch.shard_bursts(job)));
    end
    if (!job.status_written)
      ev_tb_log::error(name, $sformatf("%s wrote no status array", job.name));
    if (env.stop_watch.result(job) != null) begin
      ev_tb_log::error(name, $sformatf("%s was seen stopped", job.name));
    end
    mem.clear_error_ranges();
  endtask

  virtual task body();
    ev_job clean;
    ev_job faulty;
    start_host();

    clean = stripe_job("verify_clean_slverr", ev_pkg::OpVerify, 128, 5, 2048);
    run_refused(clean, ev_pkg::AxiRespSlverr, ev_pkg::CplOk);

    faulty = stripe_job("verify_faulty_decerr", ev_pkg::OpVerify, 128, 5, 2048);
    corrupt_symbol(faulty, 17, 40);
    corrupt_symbol(faulty, 110, 700);
    run_refused(faulty, ev_pkg::AxiRespDecerr, ev_pkg::CplMismatch);
    if (faulty.done && faulty.record.bad_count != 2) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s has %0d suspects, two shards are bad", faulty.name, faulty.record.bad_count));
    end
    expect_no_halt("after VERIFY with refused shards");
  endtask
endclass

// Two refused shards in one job, the later list index refused first in time. The
// B responses of both bursts are held back, the lower index's the longer, so the
// second burst is out before the first error comes back.
class ev_test_write_error_two_shards extends ev_write_errors_test;
  localparam int unsigned ShortDelay = 300;
  localparam int unsigned LongDelay = 900;

  function new(ev_env env);
    super.new(env, "write_error_two_shards", ev_pkg::OpRecover);
    budget = 4_000_000;
  endfunction

  // Refuses both ranges, the lower index's response held back the longer
  function void refuse_pair(longint unsigned low_addr, longint unsigned high_addr,
                            longint unsigned bytes);
    mem.add_error_range(low_addr, bytes, 0, 1, ev_pkg::AxiRespSlverr);
    mem.add_error_range(high_addr, bytes, 0, 1, ev_pkg::AxiRespDecerr);
    mem.add_write_delay(low_addr, bytes, LongDelay);
    mem.add_write_delay(high_addr, bytes, ShortDelay);
  endfunction

  // Index of the shard of the first error response on the bus
  function int first_refused(ev_job job);
    ev_stop_record state = env.stop_watch.result(job);
    if (state == null || !state.has_error) return -1;
    return shard_of_line(job, state.error_line);
  endfunction

  function void report_pair(ev_job job, int unsigned low, int unsigned high);
    int unsigned low_bursts = watch.bursts_into(job.shard_addr[low], job.shard_bytes);
    int unsigned high_bursts = watch.bursts_into(job.shard_addr[high], job.shard_bytes);
    ev_tb_log::info(name, $sformatf(
                    "%s: shards %0d and %0d got %0d and %0d write bursts and status bytes %0d and %0d, the first error response was on shard %0d",
                    job.name,
                    low,
                    high,
                    low_bursts,
                    high_bursts,
                    mem.read_byte(
                        job.status_addr + low
                    ),
                    mem.read_byte(
                        job.status_addr + high
                    ),
                    first_refused(
                        job
                    )
                    ));
  endfunction

  virtual task body();
    ev_job recover;
    ev_job encode;
    ev_job after;
    int unsigned marked[$];
    int unsigned low = 10;
    int unsigned high = 200;
    int unsigned pair[$];
    int first;
    bit refused[int unsigned];
    start_host();

    // RECOVER (256, 192) with a data and a parity shard refused in tile 1
    recover = stripe_job("recover_pair", ev_pkg::OpRecover, 256, 6, 4096);
    pair = '{low, high};
    pick_clean(recover, 8, pair, marked);
    marked.push_back(low);
    marked.push_back(high);
    erase_shards(recover, marked);
    refuse_pair(tile_addr(recover, low, 1), tile_addr(recover, high, 1), tile_bytes(recover));
    start_job(recover, 0);
    expect_status(recover, ev_pkg::CplWriteError);
    host.wait_done(budget);
    report_pair(recover, low, high);
    refused[low] = 1;
    check_write_stop(recover, high);
    check_error_array(recover, high, refused);
    check_bad_count(recover, marked.size());
    check_bytes(recover, model.decode_tile_width(recover));
    mem.clear_error_ranges();
    mem.clear_write_delays();

    // ENCODE (256, 192): the record names whichever error came back first
    encode = encode_job("encode_pair", 256, 6, 2048);
    low = 200;
    high = 202;
    refuse_pair(encode.shard_addr[low] + 1024, encode.shard_addr[high] + 1024, 64);
    start_job(encode, 1);
    encode.prediction.status = ev_pkg::CplWriteError;
    host.wait_done(budget);
    report_pair(encode, low, high);
    first = first_refused(encode);
    refused.delete();
    check_write_stop(encode, first);
    check_error_array(encode, first, refused);
    check_bytes(encode);
    mem.clear_error_ranges();
    mem.clear_write_delays();

    after = stripe_job("recover_after", ev_pkg::OpRecover, 64, 4, 512);
    erase_random(after, 10, PlaceMixed);
    start_job(after, 0);
    host.wait_done(budget);
    check_outcome(after, ev_pkg::CplOk);
  endtask
endclass

// Write errors with STATUS_EN off: ENCODE with DECERR and RECOVER with SLVERR.
// The record is the same and the status array is left as it was.
class ev_test_write_error_status_off extends ev_write_errors_test;
  function new(ev_env env);
    super.new(env, "write_error_status_off", ev_pkg::OpRecover);
    budget = 3_000_000;
  endfunction

  virtual task body();
    ev_job encode;
    ev_job recover;
    int unsigned marked[$];
    start_host();

    encode = encode_job("encode_no_status", 128, 6, 2048);
    encode.flags = 0;
    mem.add_error_range(encode.shard_addr[100] + 128, 64, 0, 1, ev_pkg::AxiRespDecerr);
    start_job(encode, 0);
    encode.prediction.status = ev_pkg::CplWriteError;
    host.wait_done(budget);
    check_write_stop(encode, 100);
    check_array_untouched(encode);
    check_bytes(encode);
    mem.clear_error_ranges();

    recover = stripe_job("recover_no_status", ev_pkg::OpRecover, 256, 6, 4096);
    recover.flags = 0;
    pick(0, 255, 30, marked);
    marked.sort();
    erase_shards(recover, marked);
    mem.add_error_range(tile_addr(recover, marked[5], 2), tile_bytes(recover), 0, 1,
                        ev_pkg::AxiRespSlverr);
    start_job(recover, 0);
    expect_status(recover, ev_pkg::CplWriteError);
    host.wait_done(budget);
    check_write_stop(recover, marked[5]);
    check_array_untouched(recover);
    check_bad_count(recover, marked.size());
    check_bytes(recover, 2 * model.decode_tile_width(recover));
    mem.clear_error_ranges();
    expect_no_halt("after the write errors without a status array");
  endtask
endclass

// A refused ENCODE on queue 0 while the next job of queue 0 and jobs of queues 1
// and 2 wait in their buffers. They run after it and complete with their own records.
class ev_test_write_error_next_jobs extends ev_write_errors_test;
  function new(ev_env env);
    super.new(env, "write_error_next_jobs", ev_pkg::OpEncode);
    budget = 3_000_000;
  endfunction

  virtual task body();
    ev_job failing;
    ev_job same_queue;
    ev_job other_queue;
    ev_job repair;
    ev_job delta;
    ev_job jobs[$];
    start_host();

    failing = encode_job("encode_decerr", 256, 6, 4096);
    mem.add_error_range(failing.shard_addr[230] + 1024 + 512, 64, 0, 1, ev_pkg::AxiRespDecerr);
    start_job(failing, 0);
    failing.prediction.status = ev_pkg::CplWriteError;

    same_queue = stripe_job("recover_same_queue", ev_pkg::OpRecover, 64, 4, 1024);
    erase_random(same_queue, 12, PlaceMixed);
    start_job(same_queue, 0, 0);
    other_queue = encode_job("encode_other_queue", 64, 5, 512);
    start_job(other_queue, 1, 0);
    repair = stripe_job("repair_other_queue", ev_pkg::OpRepair, 64, 4, 1024);
    corrupt_symbol(repair, 40, 100);
    start_job(repair, 1, 0);
    delta = stripe_job("delta_third_queue", ev_pkg::OpDelta, 32, 3, 512);
    delta.delta_index = 7;
    delta.delta_addr = host.alloc(512);
    mem.fill_random(delta.delta_addr, 512);
    start_job(delta, 2, 0);

    // The others are rung while the refused job runs
    wait_started(failing, 100_000);
    for (int unsigned q = 0; q < 3; q++) host.doorbell(q);
    host.wait_done(budget);

    check_write_stop(failing, 230);
    check_bytes(failing);
    jobs.push_back(same_queue);
    jobs.push_back(other_queue);
    jobs.push_back(repair);
    jobs.push_back(delta);
    foreach (jobs[i]) begin
      check_outcome(jobs[i], ev_pkg::CplOk, 1);
      if (jobs[i].done && jobs[i].record_cycle < failing.record_cycle) begin
        ev_tb_log::error(name, $sformatf("%s completed before the refused job", jobs[i].name));
      end
    end
    expect_repaired(repair, '{40});
    expect_no_halt("after the refused ENCODE");
  endtask
endclass

// A refused ENCODE whose own record is refused too, with its B response held back
// so that a job of another queue runs beside it. CQ_PROD stays, the engine halts
// with cause 2, and the job beside writes its record into the freed slot. Nothing
// else starts until STATUS.HALTED is cleared.
class ev_test_write_error_record extends ev_write_errors_test;
  localparam int unsigned RecordDelay = 3000;

  function new(ev_env env);
    super.new(env, "write_error_record", ev_pkg::OpEncode);
  endfunction

  virtual function void configure();
    mem.set_fast();
  endfunction

  virtual task body();
    ev_job failing;
    ev_job behind[$];
    bit started_at_halt[$];
    ev_stop_record state;
    bit [31:0] prod;
    bit [31:0] value;
    bit refused[int unsigned];
    longint unsigned start;
    longint unsigned slot_addr;
    int unsigned beside = 0;
    start_host();

    host.read_reg(RegCqProd, prod);
    slot_addr = host.cq_base + ev_pkg::CplBytes * prod[15:0];
    failing   = encode_job("encode_record_refused", 64, 5, 1024);
    mem.add_error_range(failing.shard_addr[40] + 512, 64, 0, 1, ev_pkg::AxiRespSlverr);
    mem.add_error_range(slot_addr, ev_pkg::CplBytes, 0, 1, ev_pkg::AxiRespDecerr);
    mem.add_write_delay(slot_addr, ev_pkg::CplBytes, RecordDelay);
    start_job(failing, 3);
    for (int unsigned q = 4; q < 7; q++) begin
      ev_job job = encode_job($sformatf("encode_q%0d", q), 16, 2, 256);
      start_job(job, q, 0);
      behind.push_back(job);
    end
    wait_started(failing, 100_000);
    for (int unsigned q = 4; q < 7; q++) host.doorbell(q);

    // The record beside goes to the same slot, so only the first write there is refused
    start = env.ctrl.cycle;
    while (!refusals.refused_lines.exists(
        slot_addr >> 6
    ) && env.ctrl.cycle - start < 100_000) begin
      @(posedge env.ctrl.clk_i);
    end
    mem.clear_error_ranges();
    mem.clear_write_delays();

    // The halt, with the refused job's queue and slot
    start = env.ctrl.cycle;
    do begin
      host.read_reg(RegStatus, value);
    end while (!value[StatusHaltedBit] && env.ctrl.cycle - start < 50_000);
    if (!value[StatusHaltedBit]) begin
      ev_tb_log::error(name, "STATUS.HALTED never set after the refused record");
      return;
    end
    foreach (behind[i]) started_at_halt.push_back(behind[i].started);
    host.read_reg(RegError, value);
    if (value != ((32'(failing.ring_index) << 16) | (32'd3 << 4) | 32'd2)) begin
      ev_tb_log::error(
          name, $sformatf(
          "ERROR reads 0x%08h, expected cause 2 from queue 3 slot %0d", value, failing.ring_index));
    end
    sb.lose(failing);
    if (host.in_ring[3] != 0) host.in_ring[3]--;

    // The refused job stopped as usual and wrote its status array
    if (!failing.status_written) ev_tb_log::error(name, "the refused job wrote no status array");
    refused[40] = 1;
    check_error_array(failing, 40, refused);
    check_bytes(failing);
    state = env.stop_watch.result(failing);
    if (state == null || !state.has_error || !state.error_on_write) begin
      ev_tb_log::error(name, "the stop watch saw no write error of the refused job");
    end else begin
      report_stop(failing, state);
      if (state.error_late() != 0 || state.open_bursts != 0) begin
        ev_tb_log::error(name, $sformatf(
                         "the refused job had %0d late bursts and %0d open at the halt",
                         state.error_late(),
                         state.open_bursts
                         ));
      end
    end

    // A job beside the record runs to its end into the freed slot, no other starts
    env.wait_cycles(RecordDelay);
    foreach (behind[i]) begin
      if (started_at_halt[i]) begin
        beside++;
        check_outcome(behind[i], ev_pkg::CplOk);
        if (behind[i].done && behind[i].record.flags[RecordPhaseBit] != prod[CqPhaseBit]) begin
          ev_tb_log::error(name, $sformatf("%s record has the wrong phase", behind[i].name));
        end
      end else if (behind[i].started) begin
        ev_tb_log::error(name, $sformatf("%s started during the halt", behind[i].name));
      end
    end
    ev_tb_log::info(name, $sformatf("%0d jobs ran beside the refused record", beside));
    if (beside > 1)
      ev_tb_log::error(name, $sformatf("%0d jobs ran beside the refused record", beside));
    host.read_reg(RegCqProd, value);
    if (value[15:0] != (prod[15:0] + beside) % (1 << host.cq_lg)) begin
      ev_tb_log::error(
          name, $sformatf(
          "CQ_PROD 0x%0h after the refused record at 0x%0h and %0d beside it", value, prod, beside
          ));
    end

    mem.clear_error_ranges();
    mem.clear_write_delays();
    host.write_reg(RegStatus, 1 << StatusHaltedBit);
    host.wait_done(budget);
    foreach (behind[i]) check_outcome(behind[i], ev_pkg::CplOk);
    expect_no_halt("after the halt was cleared");
  endtask
endclass

// ABORT during the write-out with B responses 300 to 400 cycles late: an ENCODE
// with 6 writes outstanding and a RECOVER with 16, and an ENCODE whose abort comes while it drains after a write
// error. Bursts already started finish before the record, and the acknowledgement
// follows it.
class ev_test_write_error_abort extends ev_write_errors_test;
  function new(ev_env env);
    super.new(env, "write_error_abort", ev_pkg::OpRecover);
    budget = 4_000_000;
  endfunction

  virtual function void configure();
    mem.write_latency_min = 300;
    mem.write_latency_max = 400;
  endfunction

  task wait_outstanding(ev_job job, int unsigned count);
    longint unsigned start = env.ctrl.cycle;
    wait_writing(job, 1_000_000);
    while (mem.outstanding_writes() < count && !job.done && env.ctrl.cycle - start < 1_000_000) begin
      @(posedge env.ctrl.clk_i);
    end
    if (mem.outstanding_writes() < count) begin
      ev_tb_log::error(name, $sformatf("%s never had %0d writes outstanding", job.name, count));
    end
  endtask

  task abort_writing(ev_job job);
    longint unsigned ack;
    int unsigned open = mem.outstanding_writes();
    job.prediction.status = ev_pkg::CplAborted;
    host.abort_queue(job.queue, ack, 200_000);
    host.enable_queue(job.queue);
    ev_tb_log::info(
        name, $sformatf(
        "%s aborted with %0d writes outstanding, acknowledged at cycle %0d", job.name, open, ack));
  endtask

  function void check_aborted(ev_job job);
    ev_stop_record state = env.stop_watch.result(job);
    check_outcome(job, ev_pkg::CplAborted, 1);
    if (state == null || !state.has_abort) begin
      ev_tb_log::error(name, $sformatf("%s: the stop watch saw no ABORT", job.name));
    end else begin
      report_stop(job, state);
    end
    check_bytes(job);
  endfunction

  virtual task body();
    ev_job encode;
    ev_job recover;
    ev_job draining;
    ev_job after;
    ev_stop_record state;
    longint unsigned start;
    longint unsigned ack;
    bit refused[int unsigned];
    start_host();

    encode = encode_job("encode_abort", 256, 6, 4096);
    start_job(encode, 0);
    wait_outstanding(encode, 6);
    abort_writing(encode);
    host.wait_done(budget);
    check_aborted(encode);

    recover = stripe_job("recover_abort", ev_pkg::OpRecover, 256, 6, 4096);
    erase_random(recover, 40, PlaceMixed);
    start_job(recover, 1);
    wait_outstanding(recover, 16);
    abort_writing(recover);
    host.wait_done(budget);
    check_aborted(recover);

    // Between the error and the end of the drain either status is right
    draining = encode_job("encode_error_abort", 256, 6, 4096);
    mem.add_error_range(draining.shard_addr[200], 64, 0, 1, ev_pkg::AxiRespSlverr);
    start_job(draining, 2);
    draining.prediction.status = ev_pkg::CplWriteError;
    draining.prediction.allow(ev_pkg::CplAborted);
    start = env.ctrl.cycle;
    do begin
      @(posedge env.ctrl.clk_i);
      state = env.stop_watch.result(draining);
    end while ((state == null || !state.has_error) && !draining.done &&
               env.ctrl.cycle - start < 1_000_000);
    host.abort_queue(2, ack, 200_000);
    host.enable_queue(2);
    host.wait_done(budget);
    if (draining.seen_status == ev_pkg::CplWriteError) begin
      check_write_stop(draining, 200);
      check_error_array(draining, 200, refused);
      check_bytes(draining);
    end else begin
      check_aborted(draining);
    end
    ev_tb_log::info(
        name, $sformatf(
        "%s completed %s with the abort in its drain", draining.name, draining.seen_status.name()));
    mem.clear_error_ranges();

    after = encode_job("encode_after_aborts", 64, 4, 1024);
    start_job(after, 2);
    host.wait_done(budget);
    check_outcome(after, ev_pkg::CplOk);
  endtask
endclass

function automatic ev_test_base create_write_errors_test(string test_name, ev_env env);
  ev_test_write_error_repair repair;
  ev_test_write_error_verify verify;
  ev_test_write_error_two_shards two_shards;
  ev_test_write_error_status_off status_off;
  ev_test_write_error_next_jobs next_jobs;
  ev_test_write_error_record record;
  ev_test_write_error_abort abort;
  case (test_name)
    "write_error_repair": begin
      repair = new(env);
      return repair;
    end
    "write_error_verify": begin
      verify = new(env);
      return verify;
    end
    "write_error_two_shards": begin
      two_shards = new(env);
      return two_shards;
    end
    "write_error_status_off": begin
      status_off = new(env);
      return status_off;
    end
    "write_error_next_jobs": begin
      next_jobs = new(env);
      return next_jobs;
    end
    "write_error_record": begin
      record = new(env);
      return record;
    end
    "write_error_abort": begin
      abort = new(env);
      return abort;
    end
    default: return null;
  endcase
endfunction
