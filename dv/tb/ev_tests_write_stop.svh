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

// Read lines that a job asks for in each tile of its data shards, the read bursts
// of each tile still out, and a budget of B responses to let through
class ev_tile_reads extends ev_mem_listener;
  ev_axi_mem mem;
  int unsigned tile_of[longint unsigned];
  int unsigned shard_of[longint unsigned];
  int unsigned lines_total[int unsigned];
  int unsigned lines_asked[int unsigned];
  ev_axi_burst open[int unsigned][$];

  // B responses still allowed through before the memory holds them again, none when zero
  int unsigned answers_left;

  function new(ev_axi_mem mem, ev_job job, int unsigned tile_columns, int unsigned tiles);
    int unsigned tile_bytes = 2 * tile_columns;
    this.mem = mem;
    for (int unsigned tile = 0; tile < tiles; tile++) begin
      lines_total[tile] = 0;
      lines_asked[tile] = 0;
      open[tile] = {};
    end
    for (int unsigned i = 0; i < job.k(); i++) begin
      for (int unsigned tile = 0; tile < tiles; tile++) begin
        longint unsigned first = (job.shard_addr[i] + tile * tile_bytes) >> 6;
        longint unsigned last = (job.shard_addr[i] + (tile + 1) * tile_bytes - 1) >> 6;
        for (longint unsigned line = first; line <= last; line++) begin
          tile_of[line]  = tile;
          shard_of[line] = i;
          lines_total[tile]++;
        end
      end
    end
  endfunction

  virtual function void address_accepted(bit is_write, ev_pkg::axi_ax_t ax, longint unsigned cycle);
    if (is_write) return;
    for (longint unsigned line = ax.addr >> 6; line <= (ax.addr >> 6) + ax.len; line++) begin
      if (tile_of.exists(line)) lines_asked[tile_of[line]]++;
    end
  endfunction

  virtual function void write_beat(longint unsigned line, ev_line_t data, ev_strb_t strb,
                                   logic [1:0] resp, longint unsigned beat_cycle);
  endfunction

  virtual function void burst_accepted(bit is_write, ev_axi_burst burst);
    longint unsigned line = burst.ax.addr >> 6;
    if (!is_write && tile_of.exists(line)) open[tile_of[line]].push_back(burst);
  endfunction

  // The memory is told to hold its B responses in the cycle of the last one allowed
  virtual function void burst_completed(bit is_write, ev_axi_burst burst, longint unsigned cycle);
    longint unsigned line = burst.ax.addr >> 6;
    int unsigned tile;
    if (is_write) begin
      if (answers_left != 0 && --answers_left == 0) mem.b_valid_percent = 0;
      return;
    end
    if (!tile_of.exists(line)) return;
    tile = tile_of[line];
    foreach (open[tile][i]) begin
      if (open[tile][i] == burst) begin
        open[tile].delete(i);
        break;
      end
    end
  endfunction

  // The longest burst of a tile that no beat has come back for yet
  function ev_axi_burst unanswered(int unsigned tile);
    ev_axi_burst chosen;
    if (!open.exists(tile)) return null;
    foreach (open[tile][i]) begin
      if (open[tile][i].beats_done == 0 &&
          (chosen == null || open[tile][i].ax.len > chosen.ax.len)) begin
        chosen = open[tile][i];
      end
    end
    return chosen;
  endfunction
endclass

// What the test saw in the cycle that the stop watch first showed the job's stop
class ev_slots_state;
  longint unsigned stop_cycle;
  longint unsigned offered;
  int unsigned asked;
  int unsigned total;
  int unsigned open_reads;
  int unsigned writes_out;
endclass

// ENCODE (256, 128) of 8 KiB shards has eight tiles of 512 columns, and each tile is one
// data chunk of 128 rows of 1 KiB. ev_rdma reads a chunk in about 160 bursts, so it runs
// out of its 64 read IDs and issues the rest only as reads return, 1,000 to 1,200 cycles
// later. Tile 0 and tiles 5 to 7 hold random data, tiles 1 to 4 zeros. The memory holds
// every B, so tile 0's write-out stops at 32 bursts, the WriteZeroRows commands of tiles 1
// to 3 take the other three command slots, and tile 4's command is offered while tile 5's
// chunk loads. The tests stop the job there and keep the B responses held a while longer,
// so that a load that is not stopped goes on issuing reads in that time.
virtual class ev_slots_loading_test extends ev_decode_test;
  localparam int unsigned Shards = 256;
  localparam int unsigned LgT = 7;
  localparam int unsigned Tiles = 8;
  localparam int unsigned LastZeroTile = 4;
  localparam int unsigned LoadingTile = LastZeroTile + 1;
  localparam longint unsigned WaitCycles = ev_test_abort_slots_full::WaitCycles;
  localparam longint unsigned HoldCycles = 4_000;

  int unsigned tile_columns;
  ev_tile_reads reads;
  int unsigned b_percent;

  // Cycles in a row, up to the last one sampled, that a write command has been offered
  longint unsigned offered;

  function new(ev_env env, string name);
    super.new(env, name, ev_pkg::OpEncode);
  endfunction

  virtual function void configure();
    slow_reads();
  endfunction

  function void slow_reads();
    mem.set_far();
    mem.read_latency_min = 1_000;
    mem.read_latency_max = 1_200;
  endfunction

  // ENCODE with zeros in tiles 1 to LastZeroTile of every data shard
  function ev_job loading_job(string job_name);
    ev_job job;
    int unsigned tile_bytes;
    tile_columns = ev_pkg::EvCfgDefault.pbuf_symbols >> LgT;
    tile_bytes = 2 * tile_columns;
    job = encode_job(job_name, Shards, LgT, Tiles * tile_bytes);
    for (int unsigned i = 0; i < job.k(); i++) begin
      mem.fill_zero(job.shard_addr[i] + tile_bytes, LastZeroTile * tile_bytes);
    end
    reads = new(mem, job, tile_columns, Tiles);
    mem.listeners.push_back(reads);
    return job;
  endfunction

  function void forget_reads();
    foreach (mem.listeners[i]) begin
      if (mem.listeners[i] == reads) begin
        mem.listeners.delete(i);
        break;
      end
    end
  endfunction

  function void hold_answers();
    b_percent = mem.b_valid_percent;
    mem.b_valid_percent = 0;
  endfunction

  function void release_answers();
    reads.answers_left  = 0;
    mem.b_valid_percent = b_percent;
  endfunction

  // One B response, then the memory holds the rest again
  function void release_one_answer();
    reads.answers_left  = 1;
    mem.b_valid_percent = 100;
  endfunction

  // Fails the test unless the checks can see ev_seq's states and the build's tiles are
  // those of the default parity buffer
  function bit can_run();
    if (!env.ctrl.probes_present) begin
      ev_tb_log::error(name, "ev_seq's states are not probed, so the write command cannot be seen");
      return 0;
    end
    if (model.half_symbols != ev_pkg::EvCfgDefault.half_symbols) begin
      ev_tb_log::error(name, "runs on the default build only, whose parity buffer sets the tiles");
      return 0;
    end
    return 1;
  endfunction

  function bit write_offered();
    return env.ctrl.job_state == ev_test_abort_slots_full::JobRunState &&
        env.ctrl.encode_state == ev_test_abort_slots_full::TileWriteState;
  endfunction

  // Waits until a write command has been offered for WaitCycles in a row
  task wait_slots_full(ev_job job, output bit reached);
    longint unsigned start = env.ctrl.cycle;
    offered = 0;
    while (offered < WaitCycles && !job.done && env.ctrl.cycle - start < 1_000_000) begin
      @(posedge env.ctrl.clk_i);
      #(SampleDelay);
      offered = write_offered() ? offered + 1 : 0;
    end
    reached = offered >= WaitCycles;
    if (!reached) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: no write command waited %0d cycles for ev_wdma", job.name, WaitCycles));
    end
  endtask

  // Follows the write command and the load from the end of wait_slots_full until the
  // stop watch shows the job's stop, and keeps what they were in the cycle before
  task watch_stop(ev_job job, bit on_error, output ev_slots_state state);
    ev_stop_record   record;
    longint unsigned start = env.ctrl.cycle;
    state = new();
    forever begin
      @(posedge env.ctrl.clk_i);
      #(SampleDelay);
      record = env.stop_watch.result(job);
      if (record != null && (on_error ? record.has_error : record.has_abort)) break;
      if (job.done || env.ctrl.cycle - start > 100_000) begin
        ev_tb_log::error(
            name, $sformatf(
            "%s: the stop watch saw no %s", job.name, on_error ? "error response" : "ABORT write"));
        state = null;
        return;
      end
      offered = write_offered() ? offered + 1 : 0;
      state.offered = offered;
      state.asked = reads.lines_asked[LoadingTile];
      state.open_reads = reads.open[LoadingTile].size();
      state.writes_out = mem.outstanding_writes();
    end
    state.stop_cycle = on_error ? record.error_cycle : record.abort_cycle;
    state.total = reads.lines_total[LoadingTile];
  endtask

  // The stop must meet the write command still waiting, tile 0's bursts out and tile 5's
  // load part way through its reads
  function void check_state(ev_job job, ev_slots_state state, string stop);
    if (state == null) return;
    ev_tb_log::info(name, $sformatf(
                    "%s: at the %s (cycle %0d), write command offered %0d cycles, %0d writes out, tile %0d load asked %0d of %0d lines with %0d bursts out",
                    job.name,
                    stop,
                    state.stop_cycle,
                    state.offered,
                    state.writes_out,
                    LoadingTile,
                    state.asked,
                    state.total,
                    state.open_reads
                    ));
    if (state.offered < WaitCycles || state.writes_out == 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: the %s came with the write command offered %0d cycles and %0d writes out, not in busy slots",
                       job.name,
                       stop,
                       state.offered,
                       state.writes_out
                       ));
    end
    if (state.asked == 0 || state.asked >= state.total || state.open_reads == 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: the %s came with tile %0d's load not part way through its reads (%0d of %0d lines asked, %0d bursts out)",
                       job.name,
                       stop,
                       LoadingTile,
                       state.asked,
                       state.total,
                       state.open_reads
                       ));
    end
  endfunction

  // Bursts that started after the stop, and how late the last of them was
  function void report_stop(ev_job job, string stop);
    ev_stop_record record = env.stop_watch.result(job);
    bit on_error = stop != "ABORT write";
    if (record == null) return;
    $display(
        "MEASURE %s %s: %0d bursts after the %s, %0d reads and %0d writes more than %0d cycles after it, the last %0d cycles after it",
        name, job.name, on_error ? record.error_after : record.abort_after, stop,
        on_error ? record.error_late_reads : record.abort_late_reads,
        on_error ? record.error_late_writes : record.abort_late_writes, ev_stop_watch::StopCycles,
        on_error ? record.error_last_late : record.abort_last_late);
  endfunction

  // Status array of an ENCODE stopped on an error: only the shard of the error is marked
  function void check_status(ev_job job, int unsigned index, byte unsigned code);
    int unsigned wrong = 0;
    for (int unsigned i = 0; i < job.n; i++) begin
      byte unsigned seen = mem.read_byte(job.status_addr + i);
      byte unsigned wanted = (i == index) ? code : ev_pkg::ShardOk;
      if (seen != wanted && wrong++ < 4) begin
        ev_tb_log::error(name, $sformatf(
                         "%s status byte %0d is %0d, expected %0d", job.name, i, seen, wanted));
      end
    end
  endfunction

  task run_clean();
    ev_job after;
    mem.set_far();
    after = encode_job("encode_after", 64, 5, 1024);
    host.submit(after, 0);
    host.wait_done(budget);
    check_outcome(after, ev_pkg::CplOk);
    slow_reads();
  endtask
endclass

// ABORT of the job while tile 4's write command waits for a slot and tile 5 loads
class ev_test_abort_slots_loading extends ev_slots_loading_test;
  function new(ev_env env);
    super.new(env, "abort_slots_loading");
  endfunction

  virtual task body();
    ev_job job;
    ev_slots_state state;
    bit reached;
    longint unsigned ack;
    host.setup();
    if (!can_run()) return;

    job = loading_job("abort_loading");
    hold_answers();
    host.submit(job, 0);
    wait_slots_full(job, reached);
    if (!reached) begin
      release_answers();
      host.wait_done(budget);
      return;
    end

    job.prediction.allow(ev_pkg::CplAborted);
    fork
      host.abort_queue(job.queue, ack, 1_000_000);
      begin
        watch_stop(job, 0, state);
        repeat (HoldCycles) @(posedge env.ctrl.clk_i);
        release_answers();
      end
    join
    check_state(job, state, "ABORT write");
    check_outcome(job, ev_pkg::CplAborted, 1);
    if (job.done && job.record.error_index != ErrorIndexNone) begin
      ev_tb_log::error(name, $sformatf(
                       "%s ABORTED with error index 0x%0h", job.name, job.record.error_index));
    end
    report_stop(job, "ABORT write");
    forget_reads();
    host.enable_queue(job.queue);
    run_clean();
  endtask
endclass

// The same state stopped by a read error on tile 5's load, then in a second job by an
// error B on tile 0's parity
class ev_test_error_slots_loading extends ev_slots_loading_test;
  function new(ev_env env);
    super.new(env, "error_slots_loading");
    budget = 3_000_000;
  endfunction

  // Record and status array of a job stopped by its first error response
  function void check_error(ev_job job, ev_pkg::cpl_status_e status, int index);
    check_outcome(job, status, 1);
    if (!job.done) return;
    if (index < 0) begin
      ev_tb_log::error(name, $sformatf("%s: the first error response was on no shard", job.name));
      return;
    end
    if (job.record.error_index != 16'(index)) begin
      ev_tb_log::error(name, $sformatf(
                       "%s error index %0d, the first error response was on shard %0d",
                       job.name,
                       job.record.error_index,
                       index
                       ));
    end
    check_status(
        job, index,
        (status == ev_pkg::CplReadError) ? ev_pkg::ShardReadError : ev_pkg::ShardWriteError);
  endfunction

  // Read error on a burst of tile 5 that has not answered yet
  task read_error_job();
    ev_job job;
    ev_slots_state state;
    ev_axi_burst target;
    bit reached;
    int index = -1;
    job = loading_job("read_error_loading");
    hold_answers();
    host.submit(job, 0);
    job.prediction.status = ev_pkg::CplReadError;
    wait_slots_full(job, reached);
    if (reached) target = reads.unanswered(LoadingTile);
    if (target == null) begin
      if (reached) begin
        ev_tb_log::error(name, $sformatf(
                         "%s: tile %0d has no read out that has not answered", job.name, LoadingTile
                         ));
      end
      release_answers();
      host.wait_done(budget);
      forget_reads();
      return;
    end
    index = reads.shard_of[target.ax.addr>>6];
    mem.add_error_range(target.ax.addr, 64 * (longint'(target.ax.len) + 1), 1, 0,
                        ev_pkg::AxiRespSlverr);

    watch_stop(job, 1, state);
    repeat (HoldCycles) @(posedge env.ctrl.clk_i);
    release_answers();
    host.wait_done(budget);
    check_state(job, state, "read error response");
    check_error(job, ev_pkg::CplReadError, index);
    report_stop(job, "read error response");
    forget_reads();
    mem.clear_error_ranges();
  endtask

  // Every tile 0 parity write refused, and one B let through in the busy-slot state
  task write_error_job();
    ev_job job;
    ev_slots_state state;
    ev_stop_record record;
    bit reached;
    int index = -1;
    job = loading_job("write_error_loading");
    for (int unsigned i = job.k(); i < job.n; i++) begin
      mem.add_error_range(job.shard_addr[i], 2 * tile_columns, 0, 1, ev_pkg::AxiRespSlverr);
    end
    hold_answers();
    host.submit(job, 0);
    job.prediction.status = ev_pkg::CplWriteError;
    wait_slots_full(job, reached);
    if (!reached) begin
      release_answers();
      host.wait_done(budget);
      forget_reads();
      mem.clear_error_ranges();
      return;
    end

    release_one_answer();
    watch_stop(job, 1, state);
    repeat (HoldCycles) @(posedge env.ctrl.clk_i);
    release_answers();
    host.wait_done(budget);
    check_state(job, state, "write error response");
    record = env.stop_watch.result(job);
    if (record != null && record.error_on_write) begin
      foreach (job.shard_addr[i]) begin
        if (i >= job.k() && record.error_line >= job.shard_addr[i] >> 6 &&
            record.error_line <= (job.shard_addr[i] + 2 * tile_columns - 1) >> 6) begin
          index = i;
        end
      end
    end
    check_error(job, ev_pkg::CplWriteError, index);
    report_stop(job, "write error response");
    forget_reads();
    mem.clear_error_ranges();
  endtask

  virtual task body();
    host.setup();
    if (!can_run()) return;
    read_error_job();
    run_clean();
    write_error_job();
    run_clean();
  endtask
endclass

function automatic ev_test_base create_write_stop_test(string test_name, ev_env env);
  ev_test_write_error_stop write_error_stop;
  ev_test_abort_slots_full abort_slots_full;
  ev_test_abort_slots_loading abort_slots_loading;
  ev_test_error_slots_loading error_slots_loading;
  case (test_name)
    "write_error_stop": begin
      write_error_stop = new(env);
      return write_error_stop;
    end
    "abort_slots_full": begin
      abort_slots_full = new(env);
      return abort_slots_full;
    end
    "abort_slots_loading": begin
      abort_slots_loading = new(env);
      return abort_slots_loading;
    end
    "error_slots_loading": begin
      error_slots_loading = new(env);
      return error_slots_loading;
    end
    default: return null;
  endcase
endfunction
