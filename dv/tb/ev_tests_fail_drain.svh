// Write-out of the tiles that passed, after a later tile of the job fails its check

// One write burst into a job's shards
class ev_drain_burst;
  longint unsigned start_cycle;
  longint unsigned b_cycle;
  longint unsigned first_line;
  int unsigned ok_bytes;
  bit refused;

  // Cycle of each W beat that carried shard bytes the memory took, and their count
  longint unsigned beat_cycle[$];
  int unsigned beat_bytes[$];
endclass

// Every write burst into a job's shards, byte by byte, and the reads of its failing tile.
// The memory keeps AWREADY high in these tests, so a burst starts in the cycle its
// address is taken.
class ev_drain_watch extends ev_mem_listener;
  ev_axi_mem mem;
  ev_job job;
  int unsigned symbol_bytes;
  int unsigned failing_column;

  // Shard bytes strobed in a burst the memory took with OKAY, and in any burst
  bit written_ok[][];
  bit strobed[][];

  // Strobed bytes from the failing tile on, and in shards the job does not write
  longint unsigned failing_bytes;
  longint unsigned foreign_bytes;

  // Last read beat of the failing tile, and the B of the first refused burst
  longint unsigned last_failing_read;
  longint unsigned first_refusal;

  ev_drain_burst bursts[$];
  protected ev_drain_burst of_burst[ev_axi_burst];

  function new(ev_axi_mem mem, ev_job job, int unsigned symbol_bytes, int unsigned failing_column);
    this.mem = mem;
    this.job = job;
    this.symbol_bytes = symbol_bytes;
    this.failing_column = failing_column;
    written_ok = new[job.n];
    strobed = new[job.n];
    foreach (written_ok[i]) begin
      written_ok[i] = new[job.shard_bytes];
      strobed[i] = new[job.shard_bytes];
    end
  endfunction

  function int shard_at(longint unsigned addr);
    foreach (job.shard_addr[i]) begin
      if (addr >= job.shard_addr[i] && addr < job.shard_addr[i] + job.shard_bytes) return i;
    end
    return -1;
  endfunction

  // Whether lines first to last hold a byte of a shard at or after a column
  function bit touches(longint unsigned first, longint unsigned last, int unsigned column);
    foreach (job.shard_addr[i]) begin
      longint unsigned low = job.shard_addr[i] + symbol_bytes * column;
      longint unsigned high = job.shard_addr[i] + job.shard_bytes - 1;
      if (low <= high && first <= high >> 6 && last >= low >> 6) return 1;
    end
    return 0;
  endfunction

  virtual function void address_accepted(bit is_write, ev_pkg::axi_ax_t ax, longint unsigned cycle);
  endfunction

  virtual function void write_beat(longint unsigned line, ev_line_t data, ev_strb_t strb,
                                   logic [1:0] resp, longint unsigned beat_cycle);
  endfunction

  virtual function void burst_accepted(bit is_write, ev_axi_burst burst);
    longint unsigned first = burst.ax.addr >> 6;
    ev_drain_burst   record;
    if (!is_write || !touches(first, first + burst.ax.len, 0)) return;
    record = new();
    record.start_cycle = burst.accept_cycle;
    record.first_line = first;
    bursts.push_back(record);
    of_burst[burst] = record;
  endfunction

  // The memory takes or refuses a burst whole, by the error ranges of its lines
  virtual function void write_burst(ev_axi_burst burst, const ref ev_axi_wbeat beats[$]);
    ev_drain_burst record;
    if (!of_burst.exists(burst)) return;
    record = of_burst[burst];
    foreach (beats[b]) begin
      if (mem.error_for(record.first_line + b, 1) != ev_pkg::AxiRespOkay) record.refused = 1;
    end
    foreach (beats[b]) begin
      int unsigned taken = 0;
      for (int unsigned lane = 0; lane < 64; lane++) begin
        longint unsigned addr = ((record.first_line + b) << 6) + lane;
        int shard;
        longint unsigned offset;
        if (!beats[b].strb[lane]) continue;
        shard = shard_at(addr);
        if (shard < 0) continue;
        offset = addr - job.shard_addr[shard];
        strobed[shard][offset] = 1;
        if (!record.refused) begin
          written_ok[shard][offset] = 1;
          taken++;
        end
        if (offset / symbol_bytes >= failing_column) failing_bytes++;
        if (!job.prediction.output_shard[shard]) foreign_bytes++;
      end
      if (taken != 0) begin
        record.ok_bytes += taken;
        record.beat_cycle.push_back(beats[b].cycle);
        record.beat_bytes.push_back(taken);
      end
    end
  endfunction

  virtual function void burst_completed(bit is_write, ev_axi_burst burst, longint unsigned cycle);
    longint unsigned first = burst.ax.addr >> 6;
    if (!is_write) begin
      if (touches(first, first + burst.ax.len, failing_column)) last_failing_read = cycle;
      return;
    end
    if (!of_burst.exists(burst)) return;
    of_burst[burst].b_cycle = cycle;
    if (of_burst[burst].refused && first_refusal == 0) first_refusal = cycle;
    of_burst.delete(burst);
  endfunction

  function int unsigned started_between(longint unsigned after, longint unsigned last_cycle = '1);
    int unsigned count = 0;
    foreach (bursts[i]) begin
      if (bursts[i].start_cycle > after && bursts[i].start_cycle <= last_cycle) count++;
    end
    return count;
  endfunction

  // Bytes taken with OKAY in W beats after a cycle
  function longint unsigned bytes_after(longint unsigned cycle);
    longint unsigned bytes = 0;
    foreach (bursts[i]) begin
      foreach (bursts[i].beat_cycle[b]) begin
        if (bursts[i].beat_cycle[b] > cycle) bytes += bursts[i].beat_bytes[b];
      end
    end
    return bytes;
  endfunction

  function int unsigned open_at(longint unsigned cycle);
    int unsigned count = 0;
    foreach (bursts[i]) if (bursts[i].b_cycle == 0 || bursts[i].b_cycle >= cycle) count++;
    return count;
  endfunction
endclass

// A stripe whose tile t fails its check, with what the test kept of it
class ev_drain_case;
  ev_job job;
  ev_drain_watch watch;
  int unsigned marked[$];
  int unsigned tile_columns;
  int unsigned failing_column;

  // First cycle of the job control in its stop or drain state, after the failed check
  longint unsigned failure_cycle;

  // Marked shards as a codeword before erasure and as submitted, and the status array
  byte unsigned codeword[int unsigned][$];
  byte unsigned submitted[int unsigned][$];
  byte unsigned status_before[$];
endclass

virtual class ev_fail_drain_test extends ev_decode_test;
  localparam int unsigned StopCycles = ev_stop_watch::StopCycles;

  // An ABORT or an error comes this long after the failed check, so that the write-out
  // is seen to go on first
  localparam longint unsigned CutDelay = 8_000;

  // The read errors come while the cancelled loads of the next tile still return
  localparam longint unsigned ReadCutDelay = 8_000;

  // W channel ready in this percentage of cycles, so that a tile's write-out is still
  // running when the next tile has been loaded and checked
  int unsigned w_ready_percent = 2;

  function new(ev_env env, string name, bit [7:0] opcode);
    super.new(env, name, opcode);
    budget = 4_000_000;
  endfunction

  // OKAY on every response, 2 to 12 cycles of latency, a slow W channel
  virtual function void configure();
    mem.set_fast();
    mem.write_latency_min = 2;
    mem.write_latency_max = 12;
    mem.w_ready_percent   = w_ready_percent;
  endfunction

  function int unsigned tile_of(int unsigned n);
    int unsigned width = model.half_symbols >> ev_job_model::lg_ceil(n);
    return (width > (1 << 15)) ? (1 << 15) : width;
  endfunction

  // A codeword with list entry 0 at byte 30 of its block, the listed shards marked erased
  // and one symbol of an unmarked shard changed
  function ev_drain_case make_case(string job_name, bit [7:0] op, int unsigned n, int unsigned lg_t,
                                   int unsigned columns, const ref int unsigned marked[$],
                                   input int unsigned bad_shard, input int unsigned bad_column);
    ev_drain_case drain = new();
    int unsigned bytes = columns * model.symbol_bytes();
    ev_job job = host.new_job(job_name, op, n, lg_t, bytes);
    byte unsigned image[$];
    job.shard_addr[0] = host.alloc(bytes, 64, 30);
    host.place_job(job);
    make_codeword(job);
    foreach (marked[i]) begin
      mem.read_bytes(job.shard_addr[marked[i]], bytes, image);
      drain.codeword[marked[i]] = image;
    end
    erase_shards(job, marked);
    corrupt_symbol(job, bad_shard, bad_column);
    foreach (marked[i]) begin
      mem.read_bytes(job.shard_addr[marked[i]], bytes, image);
      drain.submitted[marked[i]] = image;
    end
    mem.read_bytes(job.status_addr, n, drain.status_before);

    drain.job = job;
    drain.marked = marked;
    drain.tile_columns = tile_of(n);
    drain.failing_column = bad_column / drain.tile_columns * drain.tile_columns;
    return drain;
  endfunction

  // Submits the case and follows the job control until the record
  task start_case(ev_drain_case drain, int unsigned queue);
    ev_job job = drain.job;
    host.submit(job, queue, 0);
    drain.watch = new(mem, job, model.symbol_bytes(), drain.failing_column);
    mem.listeners.push_back(drain.watch);
    check_prediction(drain);
    host.doorbell(queue);
    fork
      watch_failure(drain);
    join_none
  endtask

  task watch_failure(ev_drain_case drain);
    while (!drain.job.done) begin
      @(posedge env.ctrl.clk_i);
      #(SampleDelay);
      if (drain.failure_cycle == 0 && drain.job.started &&
          env.ctrl.job_state inside {ev_stop_states_test::JobStop, ev_stop_states_test::JobDrain}) begin
        drain.failure_cycle = env.ctrl.cycle;
      end
    end
  endtask

  function void forget_case(ev_drain_case drain);
    foreach (mem.listeners[i]) begin
      if (mem.listeners[i] == drain.watch) begin
        mem.listeners.delete(i);
        return;
      end
    end
  endfunction

  // The model must see the stimulus as the test built it: FAILED in the tile of the
  // changed symbol, the marked shards as B, and the codeword in every earlier column
  function void check_prediction(ev_drain_case drain);
    ev_job job = drain.job;
    ev_job_expect prediction = job.prediction;
    int unsigned wrong = 0;
    if (prediction.status != ev_pkg::CplFailed ||
        prediction.codeword_columns != int'(drain.failing_column) ||
        prediction.bad_count != drain.marked.size()) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: the model gives %s with %0d columns written and %0d bad, the stimulus needs FAILED with %0d and %0d",
                       job.name,
                       prediction.status.name(),
                       prediction.codeword_columns,
                       prediction.bad_count,
                       drain.failing_column,
                       drain.marked.size()
                       ));
    end
    foreach (drain.codeword[i]) begin
      for (
          int unsigned offset = 0; offset < model.symbol_bytes() * drain.failing_column; offset++
      ) begin
        longint unsigned addr = job.shard_addr[i] + offset;
        if (!prediction.out_mask.exists(
                addr >> 6
            ) || !prediction.out_mask[addr>>6][addr%64] ||
                prediction.out_data[addr>>6][(addr%64)*8+:8] != drain.codeword[i][offset]) begin
          wrong++;
        end
      end
    end
    if (wrong != 0) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s: %0d bytes of the model's rebuilt shards are not the codeword", job.name, wrong));
    end
  endfunction

  // Shard bytes in memory against the model's, which check_prediction has held to the
  // codeword. Every byte of the tiles that passed must have been written, or with a cut
  // write-out must hold the model's value when its burst was taken and its old value
  // otherwise. Nothing from the failing tile on is written.
  function void check_columns(ev_drain_case drain, bit whole, output longint unsigned unwritten);
    ev_job job = drain.job;
    ev_drain_watch watch = drain.watch;
    int unsigned passed_bytes = model.symbol_bytes() * drain.failing_column;
    int unsigned wrong = 0;
    int unsigned changed = 0;
    unwritten = 0;
    foreach (drain.marked[m]) begin
      int unsigned i = drain.marked[m];
      for (int unsigned offset = 0; offset < job.shard_bytes; offset++) begin
        longint unsigned addr = job.shard_addr[i] + offset;
        byte unsigned seen = mem.read_byte(addr);
        if (offset >= passed_bytes) begin
          if (seen != drain.submitted[i][offset] || watch.strobed[i][offset]) begin
            if (changed++ < 4) begin
              ev_tb_log::error(name, $sformatf(
                               "%s shard %0d byte %0d (column %0d, failing tile) was written",
                               job.name,
                               i,
                               offset,
                               offset / model.symbol_bytes()
                               ));
            end
          end
          continue;
        end
        if (!watch.written_ok[i][offset]) unwritten++;
        if (whole && (!watch.written_ok[i][offset] || seen != drain.codeword[i][offset])) begin
          if (wrong++ < 4) begin
            ev_tb_log::error(name, $sformatf(
                             "%s shard %0d byte %0d (column %0d) is 0x%02h, %s, the model's is 0x%02h",
                             job.name,
                             i,
                             offset,
                             offset / model.symbol_bytes(),
                             seen,
                             watch.written_ok[i][offset] ? "written" : "never written",
                             drain.codeword[i][offset]
                             ));
          end
        end else if (!whole && seen != (watch.written_ok[i][offset] ?
                                        drain.codeword[i][offset] : drain.submitted[i][offset])) begin
          if (wrong++ < 4) begin
            ev_tb_log::error(name, $sformatf(
                             "%s shard %0d byte %0d (column %0d) is 0x%02h, expected 0x%02h",
                             job.name,
                             i,
                             offset,
                             offset / model.symbol_bytes(),
                             seen,
                             watch.written_ok[i][offset] ? drain.codeword[i][offset] :
                                 drain.submitted[i][offset]
                             ));
          end
        end
      end
    end
    if (wrong != 0 || changed != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %0d wrong bytes before column %0d and %0d written from it on",
                       job.name,
                       wrong,
                       drain.failing_column,
                       changed
                       ));
    end
    if (watch.failing_bytes != 0 || watch.foreign_bytes != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s strobed %0d bytes from column %0d on and %0d bytes of shards it does not write",
                       job.name,
                       watch.failing_bytes,
                       drain.failing_column,
                       watch.foreign_bytes
                       ));
    end
  endfunction

  // Record of a FAILED job, and the status array: UNRECOVERED for B, OK elsewhere
  function void check_failed(ev_drain_case drain);
    ev_job job = drain.job;
    bit in_set[int unsigned];
    int unsigned wrong = 0;
    check_outcome(job, ev_pkg::CplFailed, 1);
    if (!job.done) return;
    if (job.record.bad_count != drain.marked.size()) begin
      ev_tb_log::error(name, $sformatf(
                       "%s bad-shard count %0d, %0d shards are marked and none can be located",
                       job.name,
                       job.record.bad_count,
                       drain.marked.size()
                       ));
    end
    if (job.record.error_index != ErrorIndexNone) begin
      ev_tb_log::error(name, $sformatf(
                       "%s FAILED with error index 0x%0h", job.name, job.record.error_index));
    end
    if (job.record.solves != job.prediction.solves) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s used %0d solves, the model %0d", job.name, job.record.solves, job.prediction.solves));
    end
    foreach (drain.marked[m]) in_set[drain.marked[m]] = 1;
    for (int unsigned i = 0; i < job.n; i++) begin
      byte unsigned code = mem.read_byte(job.status_addr + i);
      byte unsigned wanted = in_set.exists(i) ? ev_pkg::ShardUnrecovered : ev_pkg::ShardOk;
      if (code != wanted && wrong++ < 4) begin
        ev_tb_log::error(name, $sformatf(
                         "%s status byte %0d is %0d, expected %0d", job.name, i, code, wanted));
      end
    end
  endfunction

  // Record and status array of a drain cut by an error response on shard index: the
  // shard carries the error's code, the rest of B UNRECOVERED, the others OK
  function void check_error_cut(ev_drain_case drain, ev_pkg::cpl_status_e status,
                                int unsigned index);
    ev_job job = drain.job;
    bit in_set[int unsigned];
    int unsigned wrong = 0;
    check_outcome(job, status, 1);
    if (!job.done) return;
    if (job.record.error_index != 16'(index)) begin
      ev_tb_log::error(name, $sformatf(
                       "%s error index 0x%0h, the error was on shard %0d",
                       job.name,
                       job.record.error_index,
                       index
                       ));
    end
    foreach (drain.marked[m]) in_set[drain.marked[m]] = 1;
    for (int unsigned i = 0; i < job.n; i++) begin
      byte unsigned code = mem.read_byte(job.status_addr + i);
      byte unsigned wanted;
      if (i == index) begin
        wanted = (status == ev_pkg::CplReadError) ? ev_pkg::ShardReadError :
            ev_pkg::ShardWriteError;
      end else begin
        wanted = in_set.exists(i) ? ev_pkg::ShardUnrecovered : ev_pkg::ShardOk;
      end
      if (code != wanted && wrong++ < 4) begin
        ev_tb_log::error(name, $sformatf(
                         "%s status byte %0d is %0d, expected %0d", job.name, i, code, wanted));
      end
    end
  endfunction

  function void check_array_kept(ev_drain_case drain);
    for (int unsigned i = 0; i < drain.job.n; i++) begin
      if (mem.read_byte(drain.job.status_addr + i) != drain.status_before[i]) begin
        ev_tb_log::error(name, $sformatf(
                         "%s ABORTED, but status byte %0d changed", drain.job.name, i));
        return;
      end
    end
  endfunction

  // Every burst into the shards had its B response before the record
  function void check_drained(ev_drain_case drain);
    int unsigned open;
    if (!drain.job.done) return;
    open = drain.watch.open_at(drain.job.record_cycle);
    if (open != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %0d shard write bursts had no B response by the record at cycle %0d",
                       drain.job.name,
                       open,
                       drain.job.record_cycle
                       ));
    end
  endfunction

  // The write-out of the passed tiles must have been running at the failed check, or
  // the case shows nothing: their bytes still go out after the failing tile's last read
  // beat, and more than StopCycles after the job control left its run state. Before a
  // cut, new bursts must also have started in that time.
  function void check_overlap(ev_drain_case drain, bit need_bursts = 0,
                              longint unsigned last_cycle = '1);
    ev_drain_watch watch = drain.watch;
    longint unsigned after_loads;
    longint unsigned after_failure;
    int unsigned bursts;
    if (drain.failure_cycle == 0) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s: the job control was never seen in its stop or drain state", drain.job.name));
      return;
    end
    after_loads = watch.bytes_after(watch.last_failing_read);
    after_failure = watch.bytes_after(drain.failure_cycle + StopCycles);
    bursts = watch.started_between(drain.failure_cycle + StopCycles, last_cycle);
    ev_tb_log::info(name, $sformatf(
                    "%s: last read of tile %0d at cycle %0d, stop or drain from cycle %0d, then %0d of %0d bytes written after the reads and %0d after the stop, in %0d bursts that started after it",
                    drain.job.name,
                    drain.failing_column / drain.tile_columns,
                    watch.last_failing_read,
                    drain.failure_cycle,
                    after_loads,
                    drain.marked.size() * model.symbol_bytes() * drain.failing_column,
                    after_failure,
                    bursts
                    ));
    if (watch.last_failing_read == 0 || after_loads == 0 || after_failure == 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: the write-out of the passed tiles was over before the failing tile was loaded and checked (%0d bytes after its reads, %0d more than %0d cycles after the stop)",
                       drain.job.name,
                       after_loads,
                       after_failure,
                       StopCycles
                       ));
    end
    if (need_bursts && bursts == 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: no write burst started after the failed check, so a cut cannot be told from it",
                       drain.job.name
                       ));
    end
  endfunction

  // No write burst more than StopCycles after a cut, and the cut met a write-out that
  // had bytes left to write
  function void check_cut(ev_drain_case drain, longint unsigned cut_cycle, string cut,
                          longint unsigned unwritten);
    int unsigned late = drain.watch.started_between(cut_cycle + StopCycles);
    ev_tb_log::info(name, $sformatf(
                    "%s: %s at cycle %0d, %0d bursts started after it, %0d of them late, %0d bytes of the passed tiles left unwritten",
                    drain.job.name,
                    cut,
                    cut_cycle,
                    drain.watch.started_between(
                        cut_cycle
                    ),
                    late,
                    unwritten
                    ));
    if (late != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %0d write bursts started more than %0d cycles after the %s",
                       drain.job.name,
                       late,
                       StopCycles,
                       cut
                       ));
    end
    if (unwritten == 0) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s: the %s came after the whole write-out, so it cut nothing", drain.job.name, cut));
    end
  endfunction

  task wait_failure(ev_drain_case drain, output bit reached);
    longint unsigned start = env.ctrl.cycle;
    while (drain.failure_cycle == 0 && !drain.job.done && env.ctrl.cycle - start < 2_000_000) begin
      @(posedge env.ctrl.clk_i);
    end
    if (drain.failure_cycle != 0) env.wait_cycles(CutDelay);
    reached = drain.failure_cycle != 0 && !drain.job.done;
    if (!reached) begin
      ev_tb_log::error(name, $sformatf(
                       "%s ended before it had drained %0d cycles after its failed check",
                       drain.job.name,
                       CutDelay
                       ));
    end
  endtask

  // Cycle of the B response of the register write that sets ABORT on the queue
  task abort_write_b(int unsigned queue, output longint unsigned b_cycle);
    bit [31:0] addr;
    bit [31:0] data;
    bit [ 3:0] strb;
    b_cycle = 0;
    while (b_cycle == 0) begin
      @(posedge env.ctrl.clk_i);
      #(SampleDelay);
      if (env.lite_if.req.aw_valid && env.lite_if.rsp.aw_ready) addr = env.lite_if.req.aw.addr;
      if (env.lite_if.req.w_valid && env.lite_if.rsp.w_ready) begin
        data = env.lite_if.req.w.data;
        strb = env.lite_if.req.w.strb;
      end
      if (env.lite_if.rsp.b_valid && env.lite_if.req.b_ready && (addr & 32'hFFF) == queue_reg(
              queue, RegQCtrl
          ) && strb[0] && data[QCtrlAbortBit]) begin
        b_cycle = env.ctrl.cycle;
      end
    end
  endtask

  // ABORT of the queue while the job drains. It takes over the outcome (Outcomes of the
  // data jobs), so the record is ABORTED with no status array, and ABORT_DONE must come
  // after it.
  task abort_drain(ev_drain_case drain);
    ev_job job = drain.job;
    longint unsigned b_cycle;
    longint unsigned ack;
    longint unsigned start;
    longint unsigned unwritten;
    bit [31:0] value;
    longint unsigned records;
    bit done_at_ack;
    bit reached;
    wait_failure(drain, reached);
    if (!reached) return;
    records = sb.records;

    job.prediction.status = ev_pkg::CplAborted;
    fork
      abort_write_b(job.queue, b_cycle);
      host.write_reg(queue_reg(job.queue, RegQCtrl), host.q_ctrl_value(job.queue, 0, 1));
    join
    host.queue_enabled[job.queue] = 0;
    start = env.ctrl.cycle;
    do begin
      host.read_reg(queue_reg(job.queue, RegQStatus), value);
    end while (value[QStatusAbortingBit] && env.ctrl.cycle - start < 1_000_000);
    done_at_ack = job.done;
    host.wait_abort_ack(job.queue, ack, 1_000_000);
    host.enable_queue(job.queue);
    host.wait_done(budget);

    if (!done_at_ack) begin
      ev_tb_log::error(name, $sformatf("%s: ABORTING cleared before its record", job.name));
    end
    if (sb.records != records + 1) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %0d records landed for the aborted job", job.name, sb.records - records
                       ));
    end
    if (!job.done) begin
      ev_tb_log::error(name, $sformatf("%s completed nothing", job.name));
      return;
    end
    ev_tb_log::info(name, $sformatf(
                    "%s completed %s at cycle %0d with the ABORT in its drain, acknowledged by cycle %0d",
                    job.name,
                    job.seen_status.name(),
                    job.record_cycle,
                    ack
                    ));
    check_columns(drain, 0, unwritten);
    check_overlap(drain, 1, b_cycle);
    check_cut(drain, b_cycle, "B of the ABORT write", unwritten);
    check_drained(drain);
    check_outcome(job, ev_pkg::CplAborted, 1);
    check_array_kept(drain);
  endtask

  // SLVERR on every later write burst of the marked shards while the job drains. The
  // error takes over the outcome: WRITE_ERROR with the refused shard.
  task refuse_drain(ev_drain_case drain);
    ev_job job = drain.job;
    longint unsigned unwritten;
    longint unsigned start;
    bit reached;
    wait_failure(drain, reached);
    if (!reached) return;

    job.prediction.status = ev_pkg::CplWriteError;
    foreach (drain.marked[m]) begin
      mem.add_error_range(job.shard_addr[drain.marked[m]],
                          model.symbol_bytes() * drain.failing_column, 0, 1, ev_pkg::AxiRespSlverr);
    end
    start = env.ctrl.cycle;
    while (drain.watch.first_refusal == 0 && !job.done && env.ctrl.cycle - start < 1_000_000) begin
      @(posedge env.ctrl.clk_i);
    end
    host.wait_done(budget);
    mem.clear_error_ranges();
    if (drain.watch.first_refusal == 0) begin
      ev_tb_log::error(name, $sformatf("%s: no write burst was refused in its drain", job.name));
      return;
    end
    ev_tb_log::info(name, $sformatf(
                    "%s completed %s at cycle %0d after the refused B at cycle %0d",
                    job.name,
                    job.seen_status.name(),
                    job.record_cycle,
                    drain.watch.first_refusal
                    ));
    check_columns(drain, 0, unwritten);
    check_overlap(drain, 1, drain.watch.first_refusal);
    check_cut(drain, drain.watch.first_refusal, "refused B", unwritten);
    check_drained(drain);
    check_error_cut(drain, ev_pkg::CplWriteError, drain.marked[0]);
    if (job.done) begin
      ev_tb_log::info(name, $sformatf(
                      "%s error index 0x%0h, status byte %0d is %0d",
                      job.name,
                      job.record.error_index,
                      drain.marked[0],
                      mem.read_byte(
                          job.status_addr + drain.marked[0]
                      )
                      ));
    end
  endtask

  // SLVERR on every read of the unmarked shards from ReadCutDelay cycles after the
  // failed check, so that the loads of the next tile, which the stop cancelled, come back
  // with errors while the passed tile is still written out. The first error response
  // takes over the outcome: READ_ERROR with its shard.
  task read_error_drain(ev_drain_case drain);
    ev_job job = drain.job;
    ev_stop_record state;
    longint unsigned unwritten;
    longint unsigned start = env.ctrl.cycle;
    int unsigned reads;
    bit marked[int unsigned];
    while (drain.failure_cycle == 0 && !job.done && env.ctrl.cycle - start < 2_000_000) begin
      @(posedge env.ctrl.clk_i);
    end
    if (drain.failure_cycle != 0) env.wait_cycles(ReadCutDelay);
    reads = mem.outstanding_reads();
    foreach (drain.marked[m]) marked[drain.marked[m]] = 1;
    for (int unsigned i = 0; i < job.n; i++) begin
      if (!marked.exists(i)) begin
        mem.add_error_range(job.shard_addr[i], job.shard_bytes, 1, 0, ev_pkg::AxiRespSlverr);
      end
    end
    job.prediction.status = ev_pkg::CplReadError;
    host.wait_done(budget);
    mem.clear_error_ranges();
    if (drain.failure_cycle == 0 || reads == 0) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s: %0d reads outstanding in its drain, so no read error can come there", job.name, reads
          ));
      return;
    end
    state = env.stop_watch.result(job);
    if (state == null || !state.has_error || state.error_on_write) begin
      ev_tb_log::error(name, $sformatf("%s: no read error response in its drain", job.name));
      return;
    end
    ev_tb_log::info(name, $sformatf(
                    "%s completed %s at cycle %0d, %0d reads outstanding %0d cycles after the failed check, the first error response at cycle %0d",
                    job.name,
                    job.seen_status.name(),
                    job.record_cycle,
                    reads,
                    ReadCutDelay,
                    state.error_cycle
                    ));
    check_columns(drain, 0, unwritten);
    // The loads of the next tile end after the write-out, so the overlap is shown by the
    // bursts that started in the drain before the error
    if (drain.watch.started_between(drain.failure_cycle + StopCycles, state.error_cycle) == 0) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s: no write burst started between the failed check and the read error", job.name));
    end
    check_cut(drain, state.error_cycle, "read error response", unwritten);
    check_drained(drain);
    if (job.done && marked.exists(job.record.error_index)) begin
      ev_tb_log::error(name, $sformatf(
                       "%s READ_ERROR names shard %0d, which is marked erased and never read",
                       job.name,
                       job.record.error_index
                       ));
    end else if (job.done) begin
      check_error_cut(drain, ev_pkg::CplReadError, job.record.error_index);
    end
  endtask

  // The case as the check leaves it: the passed tiles written in full, then FAILED
  task run_full(ev_drain_case drain, int unsigned queue);
    longint unsigned unwritten;
    start_case(drain, queue);
    host.wait_done(budget);
    check_failed(drain);
    check_columns(drain, 1, unwritten);
    check_overlap(drain);
    check_drained(drain);
    if (drain.job.done) begin
      ev_tb_log::info(name, $sformatf(
                      "%s: FAILED at cycle %0d, submitted at %0d, %0d write bursts",
                      drain.job.name,
                      drain.job.record_cycle,
                      drain.job.submit_cycle,
                      drain.watch.bursts.size()
                      ));
    end
    forget_case(drain);
  endtask

  // A legal RECOVER on the queue behind the failed one
  task run_after(int unsigned queue);
    ev_job after = stripe_job("recover_after", ev_pkg::OpRecover, 16, 3, 512);
    erase_random(after, 8, PlaceMixed);
    host.submit(after, queue);
    host.wait_done(budget);
    check_outcome(after, ev_pkg::CplOk, 1);
  endtask

  // RECOVER or REPAIR (4, 2) of the host interface's case: 95,028-byte shards, list
  // entry 0 marked and at byte 30, one symbol of shard 1 changed in column 45,023
  function ev_drain_case four_two_case(string job_name, bit [7:0] op);
    int unsigned marked[$] = '{0};
    return make_case(job_name, op, 4, 1, 47_514, marked, 1, 45_023);
  endfunction
endclass

// RECOVER (4, 2) whose tile 1 fails while tile 0 is still written out
class ev_test_recover_fail_drain extends ev_fail_drain_test;
  function new(ev_env env);
    super.new(env, "recover_fail_drain", ev_pkg::OpRecover);
  endfunction

  virtual task body();
    start_host();
    run_full(four_two_case("recover_tile1_bad", ev_pkg::OpRecover), 0);
    run_after(0);
  endtask
endclass

// REPAIR (4, 2) with one shard marked and one error in tile 1, beyond its bound there
class ev_test_repair_fail_drain extends ev_fail_drain_test;
  int first_bad;

  function new(ev_env env);
    super.new(env, "repair_fail_drain", ev_pkg::OpRepair);
  endfunction

  virtual task body();
    ev_drain_case drain;
    int unsigned  bad;
    start_host();
    drain = four_two_case("repair_tile1_beyond", ev_pkg::OpRepair);
    run_full(drain, 0);
    bad = model.count_bad_columns(drain.job, first_bad, drain.failing_column);
    if (bad != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s left %0d of its first %0d columns no codeword, the first %0d",
                       drain.job.name,
                       bad,
                       drain.failing_column,
                       first_bad
                       ));
    end
    run_after(0);
  endtask
endclass

// The RECOVER of recover_fail_drain, aborted while tile 0 is written out after the
// failed check
class ev_test_abort_fail_drain extends ev_fail_drain_test;
  function new(ev_env env);
    super.new(env, "abort_fail_drain", ev_pkg::OpRecover);
  endfunction

  virtual task body();
    ev_drain_case drain;
    start_host();
    drain = four_two_case("recover_abort_drain", ev_pkg::OpRecover);
    start_case(drain, 0);
    abort_drain(drain);
    forget_case(drain);
    run_after(0);
  endtask
endclass

// The same RECOVER with SLVERR on the rest of tile 0's write-out after the failed check
class ev_test_write_error_fail_drain extends ev_fail_drain_test;
  function new(ev_env env);
    super.new(env, "write_error_fail_drain", ev_pkg::OpRecover);
  endfunction

  virtual task body();
    ev_drain_case drain;
    start_host();
    drain = four_two_case("recover_refused_drain", ev_pkg::OpRecover);
    start_case(drain, 0);
    refuse_drain(drain);
    forget_case(drain);
    run_after(0);
  endtask
endclass

// RECOVER (4, 2) of three tiles with slow reads, whose tile 1 fails while tile 0 is
// written out and tile 2 is loaded, and whose cancelled tile-2 loads then get SLVERR
class ev_test_read_error_fail_drain extends ev_fail_drain_test;
  function new(ev_env env);
    super.new(env, "read_error_fail_drain", ev_pkg::OpRecover);
    w_ready_percent = 1;
  endfunction

  virtual function void configure();
    super.configure();
    mem.r_valid_percent = 6;
  endfunction

  virtual task body();
    ev_drain_case drain;
    int unsigned  marked[$] = '{0};
    start_host();
    drain =
        make_case("recover_read_error_drain", ev_pkg::OpRecover, 4, 1, 90_000, marked, 1, 45_023);
    start_case(drain, 0);
    read_error_drain(drain);
    forget_case(drain);
    run_after(0);
  endtask
endclass

// The same rule at the build's own tile widths: RECOVER (4, 2) and REPAIR (4, 2) with a
// tile 1 of 220 and 172 columns, and RECOVER (16, 8) with seven shards marked and a tile 1
// of 32 columns, each with its changed symbol in tile 1
class ev_test_fail_drain_sweep extends ev_fail_drain_test;
  function new(ev_env env);
    super.new(env, "fail_drain_sweep", ev_pkg::OpRecover);
  endfunction

  virtual task body();
    int unsigned marked[$];
    int unsigned tile4 = tile_of(4);
    int unsigned tile16 = tile_of(16);
    int first_bad;
    ev_drain_case drain;
    start_host();
    ev_tb_log::info(name, $sformatf(
                    "build m %0d, %0d lanes, lg N up to %0d, tiles of %0d columns at N = 4 and %0d at N = 16",
                    model.sym_bits,
                    model.lanes,
                    model.max_lg_n,
                    tile4,
                    tile16
                    ));

    marked = '{0};
    run_full(make_case("recover_4_2", ev_pkg::OpRecover, 4, 1, tile4 + 220, marked, 1, tile4 + 100),
             0);

    drain = make_case("repair_4_2", ev_pkg::OpRepair, 4, 1, tile4 + 172, marked, 3, tile4 + 100);
    run_full(drain, 1);
    if (model.count_bad_columns(drain.job, first_bad, drain.failing_column) != 0) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s left column %0d of its passed tile no codeword", drain.job.name, first_bad));
    end

    pick(0, 15, 7, marked);
    marked.sort();
    run_full(
        make_case(
        "recover_16_8", ev_pkg::OpRecover, 16, 3, tile16 + 32, marked, unmarked(marked), tile16 + 10
        ), 2);
    run_after(2);
  endtask

  function int unsigned unmarked(const ref int unsigned marked[$]);
    bit taken[int unsigned];
    foreach (marked[m]) taken[marked[m]] = 1;
    for (int unsigned i = 0; i < 16; i++) if (!taken.exists(i)) return i;
    return 0;
  endfunction
endclass

function automatic ev_test_base create_fail_drain_test(string test_name, ev_env env);
  ev_test_recover_fail_drain recover;
  ev_test_repair_fail_drain repair;
  ev_test_abort_fail_drain abort;
  ev_test_write_error_fail_drain write_error;
  ev_test_read_error_fail_drain read_error;
  ev_test_fail_drain_sweep sweep;
  case (test_name)
    "recover_fail_drain": begin
      recover = new(env);
      return recover;
    end
    "repair_fail_drain": begin
      repair = new(env);
      return repair;
    end
    "abort_fail_drain": begin
      abort = new(env);
      return abort;
    end
    "write_error_fail_drain": begin
      write_error = new(env);
      return write_error;
    end
    "read_error_fail_drain": begin
      read_error = new(env);
      return read_error;
    end
    "fail_drain_sweep": begin
      sweep = new(env);
      return sweep;
    end
    default: return null;
  endcase
endfunction
