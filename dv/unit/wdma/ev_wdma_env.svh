// Environment of the ev_wdma unit testbench

typedef virtual ev_wdma_unit_if ev_wdma_vif_t;

// One write command with the bytes it must write
class ev_wdma_write;

  write_cmd_t cmd;
  bit expect_error;
  int unsigned expect_error_index;
  bit cancelled;
  longint unsigned cancel_cycle;
  longint unsigned addresses[$];
endclass

// Every written byte must be expected, with its value
class ev_wdma_checker extends ev_mem_listener;
  string name = "writes";
  byte unsigned expected[longint unsigned];
  bit written[longint unsigned];
  bit stop_armed;
  longint unsigned stop_cycle;
  int unsigned bad_bytes;
  longint unsigned aw_count;
  longint unsigned aw_beats;
  int unsigned aw_max_len;

  function void expect_byte(longint unsigned addr, byte unsigned value);
    expected[addr] = value;
    if (written.exists(addr)) written.delete(addr);
  endfunction

  function void clear();
    expected.delete();
    written.delete();
  endfunction

  virtual function void address_accepted(bit is_write, ev_pkg::axi_ax_t ax, longint unsigned cycle);
    if (!is_write) return;
    aw_count++;
    aw_beats += ax.len + 1;
    if (ax.len > aw_max_len) aw_max_len = ax.len;
    if (ax.cache != 4'b0010 || ax.prot != 3'b010) begin
      ev_tb_log::error(name, $sformatf("AW cache %b prot %b", ax.cache, ax.prot));
    end
  endfunction

  virtual function void write_beat(longint unsigned line, ev_line_t data, ev_strb_t strb,
                                   logic [1:0] resp, longint unsigned beat_cycle);
    for (int unsigned lane = 0; lane < ev_pkg::AxiBeatBytes; lane++) begin
      longint unsigned addr = (line << 6) + lane;
      if (!strb[lane]) continue;
      if (!expected.exists(addr)) begin
        bad_bytes++;
        if (bad_bytes <= 8)
          ev_tb_log::error(name, $sformatf("byte %0h written, not expected", addr));
      end else if (expected[addr] != data[lane*8+:8]) begin
        bad_bytes++;
        if (bad_bytes <= 8) begin
          ev_tb_log::error(
              name, $sformatf(
              "byte %0h written %0h, expected %0h", addr, data[lane*8+:8], expected[addr]));
        end
      end
      if (resp == ev_pkg::AxiRespOkay) written[addr] = 1;
    end
  endfunction
endclass

class ev_wdma_env;

  ev_wdma_vif_t vif;
  virtual ev_tb_ctrl_if ctrl;
  virtual ev_axi_if axi;
  ev_axi_mem mem;
  ev_wdma_checker bytes_seen;
  ev_dma_job job;
  string name = "wdma";

  ev_wdma_write pending[$];
  int unsigned writes_checked;
  int unsigned cpl_checked;

  // Sources
  row_beat_t xform_beats[$];
  status_beat_t status_beats[$];
  protected sym_t spad_store[longint unsigned];
  int unsigned spad_rows_read[longint unsigned];
  int unsigned beat_gap_percent = 20;
  int unsigned spad_ready_percent = 80;
  int unsigned ptr_ready_percent = 80;
  longint unsigned beats_sent;
  longint unsigned lookups;

  // Background completion writes
  bit cpl_enable;
  longint unsigned cpl_base = 64'h0000_0050_0000_0000;
  int unsigned cpl_errors_expected;

  // Cycle of the last stop, for the AW check, with the data AWs presented after it and
  // the writes outstanding when the halt rose
  longint unsigned stop_cycle;
  bit stop_armed;
  int unsigned stop_aws;
  longint unsigned stop_last_aw;
  int unsigned halt_outstanding;
  bit allow_status_after_stop = 1;
  string test_name = "rows";

  // Shard-write errors as seen at the port: the first error B of the job, the fail event
  // that must name its shard, and the shard bursts that start after it. The host interface
  // allows no new burst more than FailAwLimit cycles after the error response.
  localparam int unsigned FailAwLimit = 16;
  longint unsigned aw_addr_of_id[int unsigned];
  bit fail_b_seen;
  longint unsigned fail_b_cycle;
  int fail_b_index;
  bit fail_seen;
  longint unsigned fail_cycle;
  int unsigned fail_aws;
  longint unsigned fail_last_aw;
  bit fail_late_reported;
  int fail_expected_index = -1;

  function new(ev_wdma_vif_t vif, virtual ev_axi_if axi, virtual ev_tb_ctrl_if ctrl);
    this.vif = vif;
    this.axi = axi;
    this.ctrl = ctrl;
    mem = new(axi, ctrl);
    mem.name = "axi";
    bytes_seen = new();
    mem.listeners.push_back(bytes_seen);
  endfunction

  function void drive_idle();
    vif.write_valid = 0;
    vif.write = '0;
    vif.beat_valid = 0;
    vif.beat = '0;
    vif.spad_rd_req_ready = 0;
    vif.spad_rd_rsp_valid = 0;
    vif.spad_rd_rsp = '0;
    vif.status_valid = 0;
    vif.status = '0;
    vif.cpl_req_valid = 0;
    vif.cpl_req = '0;
    vif.cpl_rsp_ready = 0;
    vif.ptr_req_ready = 0;
    vif.ptr_rsp_valid = 0;
    vif.ptr_rsp = '0;
    vif.job_ctx = '0;
    vif.job_start = 0;
    vif.job_stop = 0;
    vif.job_halt = 0;
  endfunction

  task start();
    fork
      mem.run();
      monitor_done();
      xform_loop();
      status_loop();
      spad_loop();
      ptr_loop();
      cpl_loop();
      aw_watch();
      fail_watch();
    join_none
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge vif.clk_i);
  endtask

  task drive_edge();
    @(posedge vif.clk_i);
    #(DriveDelay);
  endtask

  // Cycle watchdog

  // Ends the test at once, so that a hung wait is named and not left to the cycle limit
  function void expire(string what, longint unsigned bound);
    ev_tb_log::error(name, $sformatf("watchdog: %s within %0d cycles", what, bound));
    $display("tb_ev_wdma %s: FAIL", test_name);
    $finish;
  endfunction

  function void watchdog(string what, longint unsigned since, longint unsigned bound);
    if (ctrl.cycle - since > bound) expire(what, bound);
  endfunction

  // The slowest of the random readys and gaps that a write waits on, in percent
  function int unsigned slowest_percent();
    int unsigned value = 100 - beat_gap_percent;
    if (mem.aw_ready_percent < value) value = mem.aw_ready_percent;
    if (mem.w_ready_percent < value) value = mem.w_ready_percent;
    if (mem.b_valid_percent < value) value = mem.b_valid_percent;
    if (spad_ready_percent < value) value = spad_ready_percent;
    if (ptr_ready_percent < value) value = ptr_ready_percent;
    return value == 0 ? 1 : value;
  endfunction

  // Bursts already started: every ID's burst of up to 64 beats is sent one beat per cycle
  // at the W ready and answered within the longest latency
  function longint unsigned drain_limit();
    longint unsigned beats = longint'(Cfg.max_writes) * 64;
    return 2 * (longint'(mem.write_latency_max) + 64 + beats * 100 / slowest_percent());
  endfunction

  // Longest legal run of one command at the test's settings. A row beat may make two
  // bursts, the bursts wait the longest latency once per max_writes of them, and every
  // beat may take its three lookup cycles and a cycle for each line at the slowest ready.
  // Twice that is allowed.
  function longint unsigned write_limit(write_cmd_t cmd);
    longint unsigned beats;
    longint unsigned bursts;
    longint unsigned cycles;
    if (cmd.kind == ev_pkg::WriteStatus) beats = (job.n + 63) / 64 + 1;
    else beats = longint'(cmd.row_count) * ((cmd.col_count + EvBeatSyms - 1) / EvBeatSyms + 1);
    bursts = 2 * beats;
    cycles = (bursts + Cfg.max_writes - 1) / Cfg.max_writes * (mem.write_latency_max + 32) +
        beats * 5 * 100 / slowest_percent() + 8 * longint'(cmd.row_count) + 64;
    return 2 * cycles;
  endfunction

  // A command or beat waits for the commands ahead of it and for started bursts
  function longint unsigned queue_limit();
    longint unsigned value = drain_limit();
    foreach (pending[i]) if (!pending[i].cancelled) value += write_limit(pending[i].cmd);
    return value;
  endfunction

  // Queued ev_xform beats: after a stop they are taken and dropped, otherwise they run
  // with the commands ahead of them
  task wait_beats();
    longint unsigned since = ctrl.cycle;
    longint unsigned bound = queue_limit() +
        2 * longint'(xform_beats.size()) * 100 / (100 - beat_gap_percent);
    while (xform_beats.size() != 0) begin
      @(posedge vif.clk_i);
      watchdog($sformatf("%0d queued beats taken", xform_beats.size()), since, bound);
    end
  endtask

  // Job set-up: shards with random bases and random background contents
  function ev_dma_job make_job(int unsigned n, int unsigned lg_t, int unsigned shard_bytes,
                               bit aligned, int unsigned erased_percent = 0);
    ev_dma_job value = new();
    longint unsigned cursor = 64'h0000_0001_0000_0000 + 64'($urandom_range(255, 0)) * 64'h1000;
    value.n = n;
    value.lg_t = lg_t;
    value.t = 1 << lg_t;
    value.k = n - value.t;
    value.lg_n = $clog2(n);
    value.shard_bytes = shard_bytes;
    value.entries = new[n];
    value.ptr_list_addr = 64'h0000_0002_0000_0000;
    for (int unsigned index = 0; index < n; index++) begin
      longint unsigned base;
      cursor += 64'($urandom_range(3, 0)) * 64'h40 + 64'h40;
      base = aligned ? cursor : cursor + 64'($urandom_range(31, 0)) * 2;
      value.entries[index] = base;
      if ($urandom_range(99, 0) < erased_percent) value.entries[index][0] = 1'b1;
      mem.fill_random(base - 64, shard_bytes + 128);
      cursor = (base + shard_bytes + 63) & ~64'd63;
    end
    value.status_addr = cursor + 64'h1000 + 64'($urandom_range(63, 0));
    mem.fill_random(value.status_addr - 64, n + 128);
    return value;
  endfunction

  task start_job(ev_dma_job value);
    job = value;
    bytes_seen.clear();
    drive_edge();
    vif.job_ctx = value.ctx();
    vif.job_start = 1;
    fail_b_seen = 0;
    fail_seen = 0;
    fail_aws = 0;
    fail_late_reported = 0;
    fail_expected_index = -1;
    drive_edge();
    vif.job_start = 0;
  endtask

  // Every data command pending is cancelled from this cycle, which starts the AW watch
  function void cancel_pending();
    stop_cycle = ctrl.cycle;
    stop_armed = 1;
    stop_aws = 0;
    stop_last_aw = 0;
    foreach (pending[i]) begin
      if (pending[i].cmd.kind != ev_pkg::WriteStatus) begin
        pending[i].cancelled = 1;
        pending[i].cancel_cycle = stop_cycle;
      end
    end
  endfunction

  task stop_job();
    drive_edge();
    vif.job_stop = 1;
    cancel_pending();
    drive_edge();
    vif.job_stop = 0;
  endtask

  function write_cmd_t rows_cmd(ev_pkg::write_kind_e kind, ev_pkg::write_src_e src, bit half,
                                int unsigned lg_cols, int unsigned pos_base, int unsigned row_count,
                                int unsigned src_row, int unsigned col_base, int unsigned col_count,
                                bit only_bad, int unsigned tag);
    write_cmd_t cmd;
    cmd = '0;
    cmd.kind = kind;
    cmd.src = src;
    cmd.half = half;
    cmd.lg_cols = 4'(lg_cols);
    cmd.pos_base = ev_pkg::ShardIndexWidth'(pos_base);
    cmd.row_count = ev_pkg::ShardIndexWidth'(row_count);
    cmd.src_row = row_t'(src_row);
    cmd.col_base = ev_pkg::ShardBytesWidth'(col_base);
    cmd.col_count = col_t'(col_count);
    cmd.only_bad = only_bad;
    cmd.tag = 8'(tag);
    return cmd;
  endfunction

  function void expect_symbol(ev_wdma_write write, int unsigned position, int unsigned column,
                              sym_t value);
    int unsigned index = job.list_index(position);
    longint unsigned addr = job.shard_addr(index) + SymBytes * column;
    if (column >= job.shard_bytes / SymBytes) return;
    for (int unsigned b = 0; b < SymBytes; b++) begin
      bytes_seen.expect_byte(addr + b, value[8*b+:8]);
      write.addresses.push_back(addr + b);
    end
  endfunction

  // Expectation and source data of one command. Status beats are queued at once, the
  // ev_xform beats are returned for the caller to queue.
  function ev_wdma_write build_write(write_cmd_t cmd, bit expect_error,
                                     int unsigned expect_error_index, ref row_beat_t beats[$]);
    ev_wdma_write write = new();
    int unsigned  beats_per_row = (cmd.col_count + EvBeatSyms - 1) / EvBeatSyms;
    write.cmd = cmd;
    write.expect_error = expect_error;
    write.expect_error_index = expect_error_index;
    case (cmd.kind)
      ev_pkg::WriteRows, ev_pkg::WriteZeroRows: begin
        for (int unsigned r = 0; r < cmd.row_count; r++) begin
          int unsigned position = cmd.pos_base + r;
          bit row_written = !(cmd.only_bad && !job.erased(job.list_index(position)));
          for (int unsigned b = 0; b < beats_per_row; b++) begin
            row_beat_t beat;
            beat = '0;
            beat.row = row_t'(r);
            beat.col = col_t'(b * EvBeatSyms);
            for (int unsigned i = 0; i < EvBeatSyms; i++) begin
              int unsigned c = b * EvBeatSyms + i;
              sym_t value = sym_t'($urandom());
              if (c >= cmd.col_count) continue;
              if (cmd.kind == ev_pkg::WriteZeroRows) value = '0;
              else if (cmd.src == ev_pkg::WriteSrcSpad) begin
                value = spad_get(cmd.half, cmd.src_row + r, c);
              end else begin
                beat.sym_en[i] = ($urandom_range(15, 0) != 0);
                beat.data[i]   = value;
                if (!beat.sym_en[i]) continue;
              end
              if (row_written) expect_symbol(write, position, cmd.col_base + c, value);
            end
            beats.push_back(beat);
          end
        end
        // Groups of XformRunBeats beats of one row stay together, in column order
        if (cmd.kind == ev_pkg::WriteRows && cmd.src == ev_pkg::WriteSrcXform) begin
          row_beat_t groups[$] [$];
          row_beat_t group [$];
          foreach (beats[i]) begin
            group.push_back(beats[i]);
            if ((i + 1) % beats_per_row == 0 || group.size() == XformRunBeats) begin
              groups.push_back(group);
              group.delete();
            end
          end
          groups.shuffle();
          beats.delete();
          foreach (groups[g]) foreach (groups[g][b]) beats.push_back(groups[g][b]);
        end
      end
      default: ;
    endcase
    if (cmd.kind == ev_pkg::WriteStatus) begin
      int unsigned count = (job.n + 63) / 64;
      for (int unsigned i = 0; i < count; i++) begin
        status_beat_t beat;
        beat.bytes = {16{$urandom()}};
        beat.last  = (i == count - 1);
        for (int unsigned b = 0; b < 64; b++) begin
          if (64 * i + b < job.n) begin
            bytes_seen.expect_byte(job.status_addr + 64 * i + b, beat.bytes[8*b+:8]);
            write.addresses.push_back(job.status_addr + 64 * i + b);
          end
        end
        status_beats.push_back(beat);
      end
    end
    return write;
  endfunction

  // Builds one command and sends it
  task send_write(write_cmd_t cmd, bit expect_error = 0, int unsigned expect_error_index = 0,
                  bit queue_beats = 1);
    row_beat_t beats[$];
    ev_wdma_write write = build_write(cmd, expect_error, expect_error_index, beats);
    longint unsigned since;
    longint unsigned bound;
    drive_edge();
    vif.write_valid = 1;
    vif.write = cmd;
    bound = queue_limit();
    since = ctrl.cycle;
    if ((fail_seen || vif.job_halt) && cmd.kind != ev_pkg::WriteStatus) begin
      write.cancelled = 1;
      write.cancel_cycle = ctrl.cycle;
    end
    pending.push_back(write);
    forever begin
      #(SampleDelay - DriveDelay);
      if (vif.write_ready) break;
      watchdog($sformatf("write_ready for tag %0d", cmd.tag), since, bound);
      drive_edge();
    end
    drive_edge();
    vif.write_valid = 0;
    vif.write = '0;
    if (cmd.kind == ev_pkg::WriteRows && cmd.src == ev_pkg::WriteSrcXform && queue_beats) begin
      foreach (beats[i]) xform_beats.push_back(beats[i]);
    end
  endtask

  // A write command offered as ev_seq stops. The halt rises after halt_delay cycles of
  // the offer and stays high until the command is taken, and the stop pulse replaces it in
  // the next cycle. halt_cycles is 0 when the command was taken before the halt, else the
  // number of cycles that the halt was high.
  task send_write_halted(write_cmd_t cmd, int unsigned halt_delay, output int unsigned halt_cycles);
    row_beat_t beats[$];
    ev_wdma_write write = build_write(cmd, 0, 0, beats);
    longint unsigned since;
    longint unsigned bound;
    bit taken = 0;
    halt_cycles = 0;
    drive_edge();
    vif.write_valid = 1;
    vif.write = cmd;
    pending.push_back(write);
    repeat (halt_delay) begin
      #(SampleDelay - DriveDelay);
      taken = vif.write_ready;
      drive_edge();
      if (taken) break;
    end

    // Halt until the command is taken
    if (!taken) begin
      vif.job_halt = 1;
      cancel_pending();
      halt_outstanding = mem.outstanding_writes();
      since = ctrl.cycle;
      bound = queue_limit();
      forever begin
        halt_cycles++;
        #(SampleDelay - DriveDelay);
        if (vif.write_ready) break;
        watchdog($sformatf("write_ready for tag %0d in the halt", cmd.tag), since, bound);
        drive_edge();
      end
      drive_edge();
    end
    vif.write_valid = 0;
    vif.write = '0;
    vif.job_halt = 0;
    vif.job_stop = 1;
    if (taken) cancel_pending();
    drive_edge();
    vif.job_stop = 0;
    if (cmd.kind == ev_pkg::WriteRows && cmd.src == ev_pkg::WriteSrcXform) begin
      foreach (beats[i]) xform_beats.push_back(beats[i]);
    end
  endtask

  // Acknowledgement of the last stop as the stop checker bound into the unit sees it
  task wait_stop_acked();
    longint unsigned since = ctrl.cycle;
    longint unsigned bound = queue_limit();
    forever begin
      @(posedge vif.clk_i);
      #(SampleDelay);
      if (vif.stop_acked) return;
      watchdog("stop acknowledgement", since, bound);
    end
  endtask

  // Cancelled commands never complete, so they leave the queue here. Commands end in
  // order, so each write_done must follow the one before it within the head's own limit.
  task wait_writes();
    longint unsigned since = ctrl.cycle;
    longint unsigned bound = 0;
    int unsigned left = pending.size();
    int unsigned head_tag;
    while (pending.size() != 0) begin
      if (pending[0].cancelled) begin
        void'(pending.pop_front());
        continue;
      end
      if (pending.size() != left || bound == 0) begin
        since = ctrl.cycle;
        bound = write_limit(pending[0].cmd) + drain_limit();
        left = pending.size();
        head_tag = pending[0].cmd.tag;
      end
      @(posedge vif.clk_i);
      watchdog($sformatf("write_done of tag %0d", head_tag), since, bound);
    end
  endtask

  task wait_idle();
    longint unsigned since = ctrl.cycle;
    longint unsigned bound = queue_limit();
    forever begin
      @(posedge vif.clk_i);
      #(SampleDelay);
      if (vif.idle && mem.idle()) return;
      watchdog("idle_o with the memory idle", since, bound);
    end
  endtask

  // Scratchpad storage for WriteRows from a half
  function sym_t spad_get(bit half, int unsigned row, int unsigned col);
    longint unsigned key = (longint'(half) << 48) | (longint'(row) << 24) | longint'(col);
    if (!spad_store.exists(key)) spad_store[key] = sym_t'($urandom());
    return spad_store[key];
  endfunction

  protected task monitor_done();
    forever begin
      @(posedge vif.clk_i);
      #(SampleDelay);
      if (!vif.rst_ni) continue;
      if (vif.write_done_valid && vif.idle) ev_tb_log::error(name, "write_done while idle");
      if (vif.idle && (mem.outstanding_writes() != 0 || axi.req.aw_valid || axi.req.w_valid)) begin
        ev_tb_log::error(name, $sformatf(
                         "idle_o high with %0d writes outstanding, AW valid %0d, W valid %0d",
                         mem.outstanding_writes(),
                         axi.req.aw_valid,
                         axi.req.w_valid
                         ));
      end
      if (vif.write_fail_valid) take_fail();
      if (!vif.write_done_valid) continue;
      // The oldest command may end in the cycle of the stop, all of its writes answered
      if (pending.size() != 0 && pending[0].cancelled && pending[0].cancel_cycle == ctrl.cycle) begin
        pending[0].cancelled = 0;
      end
      while (pending.size() != 0 && pending[0].cancelled) void'(pending.pop_front());
      if (pending.size() == 0) begin
        ev_tb_log::error(name, $sformatf(
                         "write_done tag %0d with no command pending", vif.write_done.tag));
        continue;
      end
      begin
        ev_wdma_write write = pending.pop_front();
        write_done_t  done = vif.write_done;
        int unsigned  missing = 0;
        if (done.tag != write.cmd.tag) begin
          ev_tb_log::error(name, $sformatf(
                           "write_done tag %0d, expected %0d", done.tag, write.cmd.tag));
        end
        if (done.error != write.expect_error ||
            (write.expect_error && done.error_index != write.expect_error_index)) begin
          ev_tb_log::error(name, $sformatf(
                           "tag %0d: error %0d index %0h, expected %0d index %0h",
                           done.tag,
                           done.error,
                           done.error_index,
                           write.expect_error,
                           write.expect_error_index
                           ));
        end
        if (!write.expect_error) begin
          foreach (write.addresses[i]) begin
            if (!bytes_seen.written.exists(write.addresses[i])) missing++;
          end
          if (missing != 0) begin
            ev_tb_log::error(name, $sformatf(
                             "tag %0d: %0d expected bytes never written", done.tag, missing));
          end
        end
        writes_checked++;
      end
    end
  endtask

  // Beats from ev_xform, in the order queued, with random gaps
  protected task xform_loop();
    bit holding = 0;
    longint unsigned since = 0;
    longint unsigned bound = 0;
    forever begin
      drive_edge();
      if (!vif.rst_ni) begin
        holding = 0;
        vif.beat_valid = 0;
        continue;
      end
      if (holding) watchdog("beat_ready", since, bound);
      if (!holding) begin
        since = ctrl.cycle;
        bound = queue_limit();
        if (xform_beats.size() != 0 && $urandom_range(99, 0) >= beat_gap_percent) begin
          vif.beat_valid = 1;
          vif.beat = xform_beats.pop_front();
        end else begin
          vif.beat_valid = 0;
        end
      end
      #(SampleDelay - DriveDelay);
      if (vif.beat_valid && vif.beat_ready) beats_sent++;
      holding = vif.beat_valid && !vif.beat_ready;
    end
  endtask

  protected task status_loop();
    bit holding = 0;
    longint unsigned since = 0;
    longint unsigned bound = 0;
    forever begin
      drive_edge();
      if (!vif.rst_ni) begin
        holding = 0;
        vif.status_valid = 0;
        continue;
      end
      if (holding) watchdog("status_ready", since, bound);
      if (!holding) begin
        since = ctrl.cycle;
        bound = queue_limit();
        if (status_beats.size() != 0 && $urandom_range(99, 0) >= beat_gap_percent) begin
          vif.status_valid = 1;
          vif.status = status_beats.pop_front();
        end else begin
          vif.status_valid = 0;
        end
      end
      #(SampleDelay - DriveDelay);
      holding = vif.status_valid && !vif.status_ready;
    end
  endtask

  // Scratchpad reads: random ready, data in order after a random delay
  protected task spad_loop();
    spad_rd_rsp_t responses[$];
    longint unsigned due[$];
    bit holding = 0;
    longint unsigned since = 0;
    longint unsigned bound = 0;
    forever begin
      drive_edge();
      if (!vif.rst_ni) begin
        responses.delete();
        due.delete();
        holding = 0;
        vif.spad_rd_rsp_valid = 0;
        vif.spad_rd_req_ready = 0;
        continue;
      end
      vif.spad_rd_req_ready = ($urandom_range(99, 0) < spad_ready_percent);
      if (holding) watchdog("spad_rd_rsp_ready", since, bound);
      if (!holding) begin
        since = ctrl.cycle;
        bound = queue_limit();
        vif.spad_rd_rsp_valid = (responses.size() != 0 && due[0] <= ctrl.cycle);
        if (vif.spad_rd_rsp_valid) vif.spad_rd_rsp = responses[0];
      end
      #(SampleDelay - DriveDelay);
      if (vif.spad_rd_rsp_valid && vif.spad_rd_rsp_ready) begin
        void'(responses.pop_front());
        void'(due.pop_front());
        holding = 0;
      end else begin
        holding = vif.spad_rd_rsp_valid;
      end
      if (vif.spad_rd_req_valid && vif.spad_rd_req_ready) begin
        spad_rd_req_t req = vif.spad_rd_req;
        spad_rd_rsp_t rsp;
        for (int unsigned i = 0; i < EvBeatSyms; i++) begin
          rsp.data[i] = spad_get(req.half, req.row, req.col + i);
        end
        responses.push_back(rsp);
        due.push_back(ctrl.cycle + 3 + $urandom_range(3, 0));
        spad_rows_read[(longint'(req.half)<<32)|longint'(req.row)]++;
      end
    end
  endtask

  // Pointer lookups: random ready, the answer exactly one cycle later
  protected task ptr_loop();
    bit answer = 0;
    int unsigned index;
    forever begin
      drive_edge();
      vif.ptr_rsp_valid = answer && vif.rst_ni;
      if (answer) begin
        vif.ptr_rsp.addr   = job.shard_addr(index);
        vif.ptr_rsp.erased = job.erased(index);
      end
      vif.ptr_req_ready = vif.rst_ni && ($urandom_range(99, 0) < ptr_ready_percent);
      #(SampleDelay - DriveDelay);
      answer = vif.rst_ni && vif.ptr_req_valid && vif.ptr_req_ready;
      if (answer) begin
        lookups++;
        index = vif.ptr_req.list_index;
        if (index >= job.n) ev_tb_log::error(name, $sformatf("lookup of list index %0d", index));
      end
    end
  endtask

  // Completion records into a small ring, some of them into an error range. The record
  // register is free again once the previous answer is taken, which this loop does
  // itself, so its ready needs no more than the few cycles of the record states.
  localparam int unsigned RecordReadyLimit = 16;

  protected task cpl_loop();
    int unsigned slot = 0;
    forever begin
      ev_pkg::cpl_write_req_t req;
      bit expect_error;
      longint unsigned since;
      longint unsigned bound;
      drive_edge();
      if (!cpl_enable || !vif.rst_ni) continue;
      repeat ($urandom_range(300, 0)) drive_edge();
      if (!cpl_enable || !vif.rst_ni) continue;
      req.addr = cpl_base + 16 * slot;
      req.record = {$urandom(), $urandom(), $urandom(), $urandom()};
      expect_error = (mem.error_for(req.addr >> 6, 1) != ev_pkg::AxiRespOkay);
      for (int unsigned b = 0; b < 16; b++)
      bytes_seen.expect_byte(req.addr + b, req.record[8*b+:8]);
      slot = (slot + 1) % 16;
      vif.cpl_req_valid = 1;
      vif.cpl_req = req;
      since = ctrl.cycle;
      forever begin
        #(SampleDelay - DriveDelay);
        if (vif.cpl_req_ready || !vif.rst_ni) break;
        watchdog("cpl_req_ready", since, RecordReadyLimit);
        drive_edge();
      end
      drive_edge();
      vif.cpl_req_valid = 0;
      since = ctrl.cycle;
      bound = queue_limit();
      forever begin
        vif.cpl_rsp_ready = ($urandom_range(3, 0) != 0);
        #(SampleDelay - DriveDelay);
        if (!vif.rst_ni) break;
        watchdog($sformatf("completion response for %0h", req.addr), since, bound);
        if (vif.cpl_rsp_valid && vif.cpl_rsp_ready) begin
          if (vif.cpl_rsp.error != expect_error) begin
            ev_tb_log::error(name, $sformatf(
                             "completion at %0h: error %0d, expected %0d",
                             req.addr,
                             vif.cpl_rsp.error,
                             expect_error
                             ));
          end
          if (!expect_error) begin
            for (int unsigned b = 0; b < 16; b++) begin
              if (!bytes_seen.written.exists(req.addr + b)) begin
                ev_tb_log::error(name, "completion answered before its bytes were written");
                break;
              end
            end
          end
          cpl_checked++;
          break;
        end
        drive_edge();
      end
      drive_edge();
      vif.cpl_rsp_ready = 0;
    end
  endtask

  // After a stop only bursts already presented, status and records may start. The AW of
  // a cancelled command can still be loaded in the stop's first cycle and is presented in
  // the next.
  protected task aw_watch();
    bit held = 0;
    forever begin
      @(posedge vif.clk_i);
      #(SampleDelay);
      if (!vif.rst_ni) begin
        held = 0;
        continue;
      end
      if (axi.req.aw_valid && !held && stop_armed && data_window(axi.req.aw.addr)) begin
        stop_aws++;
        stop_last_aw = ctrl.cycle - stop_cycle;
        if (stop_last_aw > 1) begin
          ev_tb_log::error(
              name, $sformatf(
              "AW %0h presented %0d cycles after the stop", axi.req.aw.addr, stop_last_aw));
        end
      end
      held = axi.req.aw_valid && !axi.rsp.aw_ready;
    end
  endtask

  // The fail event: once per job, after an error B of a shard write, naming its shard.
  // Every data command still pending is cancelled with it. The cancel cycle is set before
  // the event, because no command may end in the cycle of the event.
  function void take_fail();
    if (fail_seen) ev_tb_log::error(name, "second write_fail in one job");
    if (!fail_b_seen) begin
      ev_tb_log::error(name, $sformatf(
                       "write_fail for shard %0d with no shard-write error", vif.write_fail_index));
    end else if (vif.write_fail_index != fail_b_index) begin
      ev_tb_log::error(name, $sformatf(
                       "write_fail names shard %0d, the first error B was for shard %0d",
                       vif.write_fail_index,
                       fail_b_index
                       ));
    end
    if (fail_expected_index >= 0 && int'(vif.write_fail_index) != fail_expected_index) begin
      ev_tb_log::error(
          name, $sformatf(
          "write_fail names shard %0d, expected %0d", vif.write_fail_index, fail_expected_index));
    end
    fail_seen  = 1;
    fail_cycle = ctrl.cycle;
    foreach (pending[i]) begin
      if (pending[i].cmd.kind != ev_pkg::WriteStatus && !pending[i].cancelled) begin
        pending[i].cancelled = 1;
        pending[i].cancel_cycle = ctrl.cycle - 1;
      end
    end
  endfunction

  // List index of the shard that holds a line of the job
  function int shard_of_line(longint unsigned line);
    if (job == null) return -1;
    for (int unsigned index = 0; index < job.n; index++) begin
      longint unsigned first = job.shard_addr(index) >> 6;
      longint unsigned last = (job.shard_addr(index) + job.shard_bytes - 1) >> 6;
      if (line >= first && line <= last) return index;
    end
    return -1;
  endfunction

  // Shard bursts presented after the first error B, the B itself and the event's delay
  protected task fail_watch();
    bit held = 0;
    forever begin
      bit shard_aw;
      bit error_b;
      @(posedge vif.clk_i);
      #(SampleDelay);
      if (!vif.rst_ni) begin
        held = 0;
        aw_addr_of_id.delete();
        continue;
      end
      shard_aw = axi.req.aw_valid && !held && data_window(axi.req.aw.addr);
      if (shard_aw && fail_b_seen) begin
        fail_aws++;
        fail_last_aw = ctrl.cycle - fail_b_cycle;
        if (fail_last_aw > FailAwLimit) begin
          ev_tb_log::error(
              name, $sformatf(
              "shard AW %0h presented %0d cycles after the error B", axi.req.aw.addr, fail_last_aw
              ));
        end
      end
      held = axi.req.aw_valid && !axi.rsp.aw_ready;
      if (axi.req.aw_valid && axi.rsp.aw_ready)
        aw_addr_of_id[int'(axi.req.aw.id)] = axi.req.aw.addr;

      error_b = axi.rsp.b_valid && axi.req.b_ready && axi.rsp.b.resp[1] &&
          aw_addr_of_id.exists(int'(axi.rsp.b.id));
      if (error_b && !fail_b_seen && data_window(aw_addr_of_id[int'(axi.rsp.b.id)])) begin
        fail_b_seen  = 1;
        fail_b_cycle = ctrl.cycle;
        fail_b_index = shard_of_line(aw_addr_of_id[int'(axi.rsp.b.id)] >> 6);
        fail_last_aw = 0;
      end
      if (fail_b_seen && !fail_seen && !fail_late_reported &&
          ctrl.cycle > fail_b_cycle + FailAwLimit) begin
        ev_tb_log::error(name, $sformatf(
                         "no write_fail within %0d cycles of the error B", FailAwLimit));
        fail_late_reported = 1;
      end
    end
  endtask

  function bit data_window(longint unsigned addr);
    return !status_window(addr) && !cpl_window(addr);
  endfunction

  function bit status_window(longint unsigned addr);
    return job != null && addr + 64 > job.status_addr && addr < job.status_addr + job.n;
  endfunction

  function bit cpl_window(longint unsigned addr);
    return addr >= cpl_base && addr < cpl_base + 256;
  endfunction
endclass
