// Environment of the ev_rdma unit testbench

typedef virtual ev_rdma_unit_if ev_rdma_vif_t;

// Scratchpad write port: random backpressure, sparse storage, stop check
class ev_rdma_spad;

  ev_rdma_vif_t vif;
  virtual ev_tb_ctrl_if ctrl;
  string name = "spad";
  int unsigned ready_percent = 80;

  protected sym_t store[longint unsigned];
  protected bit held;
  protected spad_wr_t held_value;
  longint unsigned stop_cycle;
  bit stop_armed;
  longint unsigned writes;

  function new(ev_rdma_vif_t vif, virtual ev_tb_ctrl_if ctrl);
    this.vif  = vif;
    this.ctrl = ctrl;
  endfunction

  static function longint unsigned key(bit half, int unsigned row, int unsigned col);
    return (longint'(half) << 48) | (longint'(row) << 24) | longint'(col);
  endfunction

  function sym_t get(bit half, int unsigned row, int unsigned col);
    longint unsigned address = key(half, row, col);
    if (store.exists(address)) return store[address];
    return '0;
  endfunction

  function void set(bit half, int unsigned row, int unsigned col, sym_t value);
    store[key(half, row, col)] = value;
  endfunction

  function void clear();
    store.delete();
  endfunction

  // Writes presented after this cycle fail the stop check
  function void arm_stop(longint unsigned cycle);
    stop_cycle = cycle;
    stop_armed = 1;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk_i);
      #(DriveDelay);
      vif.spad_wr_ready = vif.rst_ni && ($urandom_range(99, 0) < ready_percent);
      #(SampleDelay - DriveDelay);
      sample ();
    end
  endtask

  protected function void sample ();
    spad_wr_t beat;
    if (!vif.rst_ni) begin
      if (vif.spad_wr_valid) ev_tb_log::error(name, "spad_wr_valid high during reset");
      held = 0;
      return;
    end
    beat = vif.spad_wr;
    if (held && (!vif.spad_wr_valid || beat != held_value)) begin
      ev_tb_log::error(name, "write changed or dropped before it was accepted");
    end
    if (vif.spad_wr_valid && !held && stop_armed && ctrl.cycle > stop_cycle) begin
      ev_tb_log::error(
          name, $sformatf(
          "write to row %0d col %0d presented after the halt or stop", beat.row, beat.col));
    end
    held = vif.spad_wr_valid && !vif.spad_wr_ready;
    held_value = beat;
    if (!(vif.spad_wr_valid && vif.spad_wr_ready)) return;
    writes++;
    if (beat.col % EvBeatSyms != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "beat column %0d is not a multiple of %0d", beat.col, EvBeatSyms));
    end
    for (int unsigned i = 0; i < EvBeatSyms; i++) begin
      if (!beat.sym_en[i]) continue;
      if (int'(beat.col) + i >= (1 << beat.lg_cols)) begin
        ev_tb_log::error(name, $sformatf(
                         "symbol %0d of row %0d col %0d is past the tile (%0d)",
                         i,
                         beat.row,
                         beat.col,
                         1 << beat.lg_cols
                         ));
      end
      set(beat.half, beat.row, beat.col + i, beat.data[i]);
    end
  endfunction
endclass

// One load command with the expectation of its result
class ev_rdma_load;

  load_cmd_t cmd;
  bit expect_error;
  int unsigned expect_error_index;
  bit cancelled;
  longint unsigned cancel_cycle;
  longint unsigned accepted_cycle;
endclass

class ev_rdma_env;

  localparam sym_t Sentinel = sym_t'('hA5C3);

  ev_rdma_vif_t vif;
  virtual ev_tb_ctrl_if ctrl;
  ev_axi_mem mem;
  ev_rdma_spad spad;
  ev_dma_job job;
  string name = "rdma";

  ev_rdma_load pending[$];
  bit [MaxRows-1:0] located;
  int unsigned marks_checked;
  int unsigned loads_done;
  int unsigned loads_checked;
  int unsigned desc_checked;
  int unsigned lookups_checked;
  bit check_data = 1;
  string test_name = "aligned";

  // Background descriptor fetches and pointer lookups
  bit desc_enable;
  bit lookup_enable;
  longint unsigned desc_base = 64'h0000_0040_0000_0000;
  int unsigned desc_slots = 64;

  // Read fail event: at most one from one job start to the next, before the first
  // load_done with the error, and naming the first error response of the job's reads
  bit fail_seen;
  longint unsigned fail_cycle;
  int unsigned fail_index;
  int unsigned fails;

  // Reads of the job as seen on AR and R, descriptor fetches left out
  localparam int unsigned NoOwner = 32'hFFFF_FFFF;
  localparam int unsigned DescOwner = 32'hFFFF_FFFE;
  int unsigned job_ars;
  longint unsigned last_ar_cycle;
  int unsigned error_beats;
  int unsigned error_index;
  longint unsigned error_cycle;
  longint unsigned last_error_cycle;

  // The pointer writer takes a beat of the list in eight cycles, one entry a cycle, and
  // list beats taken before the first error beat hold the return path ahead of it
  localparam int unsigned PointerBeatCycles = 8;
  longint unsigned pointer_busy_until;
  longint unsigned error_wait;
  protected longint unsigned id_line[int unsigned];

  function new(ev_rdma_vif_t vif, virtual ev_axi_if axi, virtual ev_tb_ctrl_if ctrl);
    this.vif = vif;
    this.ctrl = ctrl;
    mem = new(axi, ctrl);
    mem.name = "axi";
    spad = new(vif, ctrl);
  endfunction

  function void drive_idle();
    vif.desc_req_valid = 0;
    vif.desc_req = '0;
    vif.desc_rsp_ready = 0;
    vif.job_ctx = '0;
    vif.job_start = 0;
    vif.job_stop = 0;
    vif.job_halt = 0;
    vif.load_valid = 0;
    vif.load = '0;
    vif.ptr_req_valid = 0;
    vif.ptr_req = '0;
    vif.mark_valid = 0;
    vif.mark_row = '0;
    vif.spad_wr_ready = 0;
  endfunction

  task start();
    fork
      mem.run();
      spad.run();
      monitor_done();
      desc_loop();
      lookup_loop();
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
    $display("tb_ev_rdma %s: FAIL", test_name);
    $finish;
  endfunction

  function void watchdog(string what, longint unsigned since, longint unsigned bound);
    if (ctrl.cycle - since > bound) expire(what, bound);
  endfunction

  // The slowest of the random readys that a load waits on, in percent
  function int unsigned slowest_percent();
    int unsigned value = spad.ready_percent;
    if (mem.r_valid_percent < value) value = mem.r_valid_percent;
    if (mem.ar_ready_percent < value) value = mem.ar_ready_percent;
    return value == 0 ? 1 : value;
  endfunction

  // Reads already issued: every ID's burst of up to 64 beats returns within the longest
  // latency, one beat per cycle on the R channel at its random valid
  function longint unsigned drain_limit();
    longint unsigned beats = longint'(Cfg.max_reads) * 64;
    return 2 * (longint'(mem.read_latency_max) + 64 + beats * 100 / slowest_percent());
  endfunction

  // Longest legal run of one command at the test's settings. Its bursts wait the
  // longest latency once per max_reads of them, every beat may take two writes and the
  // pointer writer eight cycles, each at the slowest ready, and the walker steps a row
  // per cycle. Twice that is allowed.
  function longint unsigned load_limit(load_cmd_t cmd);
    longint unsigned rows = cmd.row_count;
    longint unsigned row_bytes = longint'(cmd.col_count) * SymBytes;
    longint unsigned beats;
    longint unsigned bursts;
    longint unsigned cycles;
    int unsigned cost = 2;
    if (cmd.kind == ev_pkg::LoadPointers) begin
      row_bytes = 8 * longint'(cmd.row_count);
      rows = 1;
      cost = 8;
    end
    beats = rows * (row_bytes / 64 + 2);
    bursts = rows * (row_bytes / 4096 + 2);
    cycles = (bursts + Cfg.max_reads - 1) / Cfg.max_reads * (mem.read_latency_max + 16) +
        beats * cost * 100 / slowest_percent() + 8 * rows + 64;
    return 2 * cycles;
  endfunction

  // A command waits for the commands ahead of it and for cancelled ones to drain
  function longint unsigned queue_limit();
    longint unsigned value = drain_limit();
    foreach (pending[i]) if (!pending[i].cancelled) value += load_limit(pending[i].cmd);
    return value;
  endfunction

  // Job set-up

  // A job of n shards with random, 2-byte aligned bases (or 64-byte aligned)
  function ev_dma_job make_job(int unsigned n, int unsigned lg_t, int unsigned shard_bytes,
                               bit aligned, int unsigned erased_percent = 0,
                               int unsigned zero_percent = 0);
    ev_dma_job value = new();
    longint unsigned cursor = 64'h0000_0001_0000_0000 + 64'($urandom_range(255, 0)) * 64'h1000;
    value.n = n;
    value.lg_t = lg_t;
    value.t = 1 << lg_t;
    value.k = n - value.t;
    value.lg_n = $clog2(n);
    value.shard_bytes = shard_bytes;
    value.entries = new[n];
    value.ptr_list_addr = 64'h0000_0002_0000_0000 + 64'($urandom_range(4095, 0)) * 8;
    for (int unsigned index = 0; index < n; index++) begin
      longint unsigned base;
      cursor += 64'($urandom_range(3, 0)) * 64'h40 + 64'h40;
      base = aligned ? cursor : cursor + 64'($urandom_range(31, 0)) * 2;
      value.entries[index] = base;
      if ($urandom_range(99, 0) < erased_percent) value.entries[index][0] = 1'b1;
      if ($urandom_range(99, 0) < zero_percent) mem.fill_zero(base, shard_bytes);
      else mem.fill_random(base, shard_bytes);
      cursor = (base + shard_bytes + 63) & ~64'd63;
    end
    for (int unsigned index = 0; index < n; index++) begin
      mem.write64(value.ptr_list_addr + 8 * index, value.entries[index]);
    end
    value.delta_index = $urandom_range(value.k - 1, 0);
    value.delta_addr  = cursor + 64'h1000 + (aligned ? 0 : 64'($urandom_range(31, 0)) * 2);
    mem.fill_random(value.delta_addr, shard_bytes);
    return value;
  endfunction

  task start_job(ev_dma_job value);
    job = value;
    located = '0;
    spad.stop_armed = 0;
    drive_edge();
    vif.job_ctx   = value.ctx();
    vif.job_start = 1;
    drive_edge();
    vif.job_start = 0;
  endtask

  task stop_job();
    drive_edge();
    vif.job_stop = 1;
    spad.arm_stop(ctrl.cycle);
    foreach (pending[i]) begin
      pending[i].cancelled = 1;
      pending[i].cancel_cycle = ctrl.cycle;
    end
    drive_edge();
    vif.job_stop = 0;
  endtask

  // Load commands

  function load_cmd_t rows_cmd(bit half, int unsigned lg_cols, int unsigned pos_base,
                               int unsigned row_count, int unsigned dst_row, int unsigned col_base,
                               int unsigned col_count, bit skip_bad, bit zero_detect,
                               int unsigned tag);
    load_cmd_t cmd;
    cmd = '0;
    cmd.kind = ev_pkg::LoadRows;
    cmd.half = half;
    cmd.lg_cols = 4'(lg_cols);
    cmd.pos_base = ev_pkg::ShardIndexWidth'(pos_base);
    cmd.row_count = ev_pkg::ShardIndexWidth'(row_count);
    cmd.dst_row = row_t'(dst_row);
    cmd.col_base = ev_pkg::ShardBytesWidth'(col_base);
    cmd.col_count = col_t'(col_count);
    cmd.skip_bad = skip_bad;
    cmd.zero_detect = zero_detect;
    cmd.tag = 8'(tag);
    return cmd;
  endfunction

  function load_cmd_t pointers_cmd(int unsigned tag);
    load_cmd_t cmd;
    cmd = '0;
    cmd.kind = ev_pkg::LoadPointers;
    cmd.row_count = ev_pkg::ShardIndexWidth'(job.n);
    cmd.tag = 8'(tag);
    return cmd;
  endfunction

  // Fills the command's target rows with a sentinel so that rows it must not
  // touch, and columns past col_count, can be checked
  function void mark_target(load_cmd_t cmd);
    int unsigned width = 1 << cmd.lg_cols;
    if (cmd.kind == ev_pkg::LoadPointers) return;
    for (int unsigned r = 0; r < cmd.row_count; r++) begin
      for (int unsigned c = 0; c < width; c++) begin
        spad.set(cmd.half, cmd.dst_row + r, c, Sentinel ^ sym_t'(c));
      end
    end
  endfunction

  task send_load(load_cmd_t cmd, bit expect_error = 0, int unsigned expect_error_index = 0);
    ev_rdma_load load = new();
    longint unsigned since;
    longint unsigned bound;
    load.cmd = cmd;
    load.expect_error = expect_error;
    load.expect_error_index = expect_error_index;
    mark_target(cmd);
    drive_edge();
    vif.load_valid = 1;
    vif.load = cmd;
    bound = queue_limit();
    since = ctrl.cycle;
    pending.push_back(load);
    forever begin
      #(SampleDelay - DriveDelay);
      if (vif.load_ready) break;
      watchdog($sformatf("load_ready for tag %0d", cmd.tag), since, bound);
      drive_edge();
    end
    load.accepted_cycle = ctrl.cycle;
    drive_edge();
    vif.load_valid = 0;
    vif.load = '0;
  endtask

  // Cancelled commands never complete, so they leave the queue here. Commands end in
  // order, so each load_done must follow the one before it within the head's own limit.
  task wait_loads();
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
        bound = load_limit(pending[0].cmd) + drain_limit();
        left = pending.size();
        head_tag = pending[0].cmd.tag;
      end
      @(posedge vif.clk_i);
      watchdog($sformatf("load_done of tag %0d", head_tag), since, bound);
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

  // Expected value of one tile symbol, or skip when the row must stay untouched
  function sym_t expected_symbol(load_cmd_t cmd, int unsigned r, int unsigned c, output bit keep);
    int unsigned position = cmd.pos_base + r;
    int unsigned shard_cols = job.shard_bytes / SymBytes;
    int unsigned column = cmd.col_base + c;
    longint unsigned base;
    sym_t value;
    keep = 0;
    if (cmd.kind == ev_pkg::LoadDelta) begin
      base = job.delta_addr;
    end else begin
      int unsigned index;
      if (position >= job.n) return '0;
      index = job.list_index(position);
      if (cmd.skip_bad && job.erased(index)) begin
        keep = 1;
        return '0;
      end
      base = job.shard_addr(index);
    end
    if (column >= shard_cols) return '0;
    value = '0;
    for (int unsigned b = 0; b < SymBytes; b++) begin
      value[8*b+:8] = mem.read_byte(base + SymBytes * column + b);
    end
    return value;
  endfunction

  function void check_rows(ev_rdma_load load, bit all_zero);
    load_cmd_t cmd = load.cmd;
    int unsigned width = 1 << cmd.lg_cols;
    bit nonzero = 0;
    int unsigned mismatches = 0;
    for (int unsigned r = 0; r < cmd.row_count; r++) begin
      for (int unsigned c = 0; c < width; c++) begin
        bit   keep;
        sym_t expected;
        sym_t actual = spad.get(cmd.half, cmd.dst_row + r, c);
        if (c >= cmd.col_count) begin
          keep = 1;
          expected = '0;
        end else begin
          expected = expected_symbol(cmd, r, c, keep);
        end
        if (keep) expected = Sentinel ^ sym_t'(c);
        else if (expected != '0) nonzero = 1;
        if (actual != expected) begin
          mismatches++;
          if (mismatches <= 8) begin
            ev_tb_log::error(name, $sformatf(
                             "tag %0d row %0d (pos %0d) col %0d: got %0h, expected %0h%s",
                             cmd.tag,
                             r,
                             cmd.pos_base + r,
                             c,
                             actual,
                             expected,
                             keep ? " (untouched)" : ""
                             ));
          end
        end
      end
    end
    if (mismatches > 8) ev_tb_log::error(name, $sformatf("%0d mismatches in all", mismatches));
    if (cmd.zero_detect && all_zero == nonzero) begin
      ev_tb_log::error(name, $sformatf(
                       "tag %0d: all_zero %0d, data nonzero %0d", cmd.tag, all_zero, nonzero));
    end
  endfunction

  // Bad set: every entry marked erased in the list or by a located row
  function void check_pointers();
    bit [MaxRows-1:0] bad_rows = '0;
    int unsigned bad_count = 0;
    foreach (job.entries[index]) begin
      if (job.erased(index)) begin
        bad_rows[job.position_of(index)] = 1'b1;
        bad_count++;
      end
    end
    if (vif.bad_rows != bad_rows || vif.bad_count != bad_count || vif.located_rows != located) begin
      ev_tb_log::error(name, $sformatf(
                       "bad rows %0h count %0d located %0h, expected %0h count %0d located %0h",
                       vif.bad_rows,
                       vif.bad_count,
                       vif.located_rows,
                       bad_rows,
                       bad_count,
                       located
                       ));
    end
  endfunction

  // A mark waits only for the pointer writer, one entry per cycle of the whole list, and
  // for the two cycles of the mark before it
  function longint unsigned mark_limit();
    return 2 * (longint'(job.n) + 16);
  endfunction

  // A located row: the table entry gets its erased bit, the row joins the bad set
  task send_mark(int unsigned position);
    longint unsigned since;
    drive_edge();
    vif.mark_valid = 1;
    vif.mark_row = row_t'(position);
    since = ctrl.cycle;
    forever begin
      #(SampleDelay - DriveDelay);
      if (vif.mark_ready) break;
      watchdog($sformatf("mark_ready for row %0d", position), since, mark_limit());
      drive_edge();
    end
    if (!job.erased(job.list_index(position))) located[position] = 1'b1;
    job.entries[job.list_index(position)][0] = 1'b1;
    marks_checked++;
    drive_edge();
    vif.mark_valid = 0;
    vif.mark_row   = '0;
  endtask

  protected task monitor_done();
    bit job_clear = 0;
    forever begin
      @(posedge vif.clk_i);
      #(SampleDelay);
      // An event in the cycle of a start still belongs to the job before
      if (job_clear || !vif.rst_ni) begin
        fail_seen = 0;
        job_ars = 0;
        error_beats = 0;
        pointer_busy_until = 0;
      end
      if (!vif.rst_ni) id_line.delete();
      job_clear = vif.job_start;
      if (!vif.rst_ni) continue;
      watch_reads();
      if (vif.read_fail_valid) take_fail();
      if (vif.load_done_valid && vif.idle) ev_tb_log::error(name, "load_done while idle");
      if (vif.idle && (mem.outstanding_reads() != 0 || mem.vif.req.ar_valid)) begin
        ev_tb_log::error(name, $sformatf(
                         "idle_o high with %0d reads outstanding, AR valid %0d",
                         mem.outstanding_reads(),
                         mem.vif.req.ar_valid
                         ));
      end
      if (!vif.load_done_valid) continue;
      // A command that ends in the cycle of the stop still reports
      while (pending.size() != 0 && pending[0].cancelled) begin
        if (pending[0].cancel_cycle == ctrl.cycle) break;
        void'(pending.pop_front());
      end
      if (pending.size() == 0) begin
        ev_tb_log::error(name, $sformatf(
                         "load_done tag %0d with no command pending", vif.load_done.tag));
        continue;
      end
      begin
        ev_rdma_load load = pending.pop_front();
        load_done_t  done = vif.load_done;
        loads_done++;
        if (done.tag != load.cmd.tag) begin
          ev_tb_log::error(name, $sformatf("load_done tag %0d, expected %0d", done.tag, load.cmd.tag
                           ));
        end
        if (done.error != load.expect_error ||
            (load.expect_error && done.error_index != load.expect_error_index)) begin
          ev_tb_log::error(name, $sformatf(
                           "tag %0d: error %0d index %0h, expected %0d index %0h",
                           done.tag,
                           done.error,
                           done.error_index,
                           load.expect_error,
                           load.expect_error_index
                           ));
        end
        if (done.error && !fail_seen) begin
          ev_tb_log::error(name, $sformatf(
                           "tag %0d: load_done error before the read fail event", done.tag));
        end else if (done.error && done.error_index != fail_index) begin
          ev_tb_log::error(name, $sformatf(
                           "tag %0d: load_done error index %0h, the read fail event named %0h",
                           done.tag,
                           done.error_index,
                           fail_index
                           ));
        end
        if (!done.error && check_data) begin
          if (load.cmd.kind == ev_pkg::LoadPointers) check_pointers();
          else check_rows(load, done.all_zero);
          loads_checked++;
        end
      end
    end
  endtask

  function void take_fail();
    if (fail_seen) ev_tb_log::error(name, "second read fail event in one job");
    fail_seen  = 1;
    fail_cycle = ctrl.cycle;
    fail_index = vif.read_fail_index;
    fails++;
    if (error_beats == 0) begin
      ev_tb_log::error(
          name, $sformatf(
          "read fail event names %0h, and no read of the job got an error response", fail_index));
    end else if (fail_index != error_index) begin
      ev_tb_log::error(name, $sformatf(
                       "read fail event names %0h, the first error response of the job was for %0h",
                       fail_index,
                       error_index
                       ));
    end
  endfunction

  // Who a line belongs to: a shard's list index, 0xFFFE for the pointer list, 0xFFFD for
  // the DELTA new data, or a slot of the descriptor ring (64 at most)
  function int unsigned line_owner(longint unsigned line);
    longint unsigned first = line * ev_pkg::AxiBeatBytes;
    longint unsigned last = first + ev_pkg::AxiBeatBytes - 1;
    if (first < desc_base + 64 * 64 && last >= desc_base) return DescOwner;
    if (job == null) return NoOwner;
    if (first < job.ptr_list_addr + 8 * job.n && last >= job.ptr_list_addr) return 16'hFFFE;
    if (first < job.delta_addr + job.shard_bytes && last >= job.delta_addr) return 16'hFFFD;
    foreach (job.entries[index]) begin
      longint unsigned base = job.shard_addr(index);
      if (first < base + job.shard_bytes && last >= base) return index;
    end
    return NoOwner;
  endfunction

  // Every burst has an ID of its own while it is out, so a beat's line follows from the
  // AR of its ID and the beats of that ID before it
  protected function void watch_reads();
    if (mem.vif.rsp.r_valid && mem.vif.req.r_ready) begin
      int unsigned id = mem.vif.rsp.r.id;
      longint unsigned line = id_line.exists(id) ? id_line[id] : 0;
      if (!id_line.exists(id)) ev_tb_log::error(name, $sformatf("R beat on ID %0d with no AR", id));
      id_line[id] = line + 1;
      if (mem.vif.rsp.r.last) id_line.delete(id);
      if (mem.vif.rsp.r.resp[1] && line_owner(line) != DescOwner) begin
        int unsigned owner = line_owner(line);
        if (owner == NoOwner) begin
          ev_tb_log::error(name, $sformatf(
                           "error response for line %0h, outside every region of the job", line));
        end
        if (error_beats == 0) begin
          error_index = owner;
          error_cycle = ctrl.cycle;
          error_wait  = pointer_busy_until > ctrl.cycle ? pointer_busy_until - ctrl.cycle : 0;
        end
        last_error_cycle = ctrl.cycle;
        error_beats++;
      end else if (line_owner(line) == 16'hFFFE) begin
        if (pointer_busy_until < ctrl.cycle) pointer_busy_until = ctrl.cycle;
        pointer_busy_until += PointerBeatCycles;
      end
    end
    if (mem.vif.req.ar_valid && mem.vif.rsp.ar_ready) begin
      id_line[mem.vif.req.ar.id] = mem.vif.req.ar.addr / ev_pkg::AxiBeatBytes;
      if (line_owner(mem.vif.req.ar.addr / ev_pkg::AxiBeatBytes) != DescOwner) begin
        job_ars++;
        last_ar_cycle = ctrl.cycle;
      end
    end
  endfunction

  // Descriptor fetches from random ring slots, some of them into an error range
  protected task desc_loop();
    forever begin
      ev_pkg::desc_fetch_req_t req;
      ev_pkg::desc_fetch_rsp_t rsp;
      ev_line_t line;
      logic [1:0] resp;
      int unsigned gap;
      longint unsigned since;
      drive_edge();
      if (!desc_enable || !vif.rst_ni) continue;
      gap = $urandom_range(200, 0);
      repeat (gap) drive_edge();
      if (!desc_enable || !vif.rst_ni) continue;
      req.queue = 3'($urandom_range(7, 0));
      req.ring_index = 16'($urandom_range(desc_slots - 1, 0));
      req.addr = desc_base + 64 * req.ring_index;
      vif.desc_req_valid = 1;
      vif.desc_req = req;
      since = ctrl.cycle;
      forever begin
        #(SampleDelay - DriveDelay);
        if (vif.desc_req_ready || !vif.rst_ni) break;
        watchdog("desc_req_ready", since, drain_limit());
        drive_edge();
      end
      line = mem.get_line(req.addr >> 6);
      resp = mem.error_for(req.addr >> 6, 0);
      drive_edge();
      vif.desc_req_valid = 0;
      if (!vif.rst_ni) continue;
      since = ctrl.cycle;
      forever begin
        vif.desc_rsp_ready = ($urandom_range(3, 0) != 0);
        #(SampleDelay - DriveDelay);
        if (!vif.rst_ni) break;
        watchdog($sformatf("descriptor response of slot %0d", req.ring_index), since,
                 drain_limit());
        if (vif.desc_rsp_valid && vif.desc_rsp_ready) begin
          rsp = vif.desc_rsp;
          if (rsp.queue != req.queue || rsp.ring_index != req.ring_index ||
              rsp.error != (resp != ev_pkg::AxiRespOkay) ||
              (!rsp.error && rsp.desc != line)) begin
            ev_tb_log::error(
                name, $sformatf(
                "descriptor q %0d slot %0d error %0d mismatch", rsp.queue, rsp.ring_index, rsp.error
                ));
          end
          desc_checked++;
          break;
        end
        drive_edge();
      end
      drive_edge();
      vif.desc_rsp_ready = 0;
    end
  endtask

  // Random pointer lookups once a pointer table is loaded
  bit table_loaded;

  protected task lookup_loop();
    int unsigned expected_index[$];
    bit holding = 0;
    longint unsigned since = 0;
    forever begin
      drive_edge();
      if (holding) watchdog("ptr_req_ready", since, mark_limit());
      else since = ctrl.cycle;
      if (!holding) begin
        vif.ptr_req_valid = vif.rst_ni && lookup_enable && table_loaded &&
            ($urandom_range(3, 0) == 0);
        vif.ptr_req.list_index = 16'($urandom_range(job == null ? 0 : job.n - 1, 0));
      end
      #(SampleDelay - DriveDelay);
      if (!vif.rst_ni) begin
        expected_index.delete();
        holding = 0;
        continue;
      end
      if (vif.ptr_rsp_valid) begin
        if (expected_index.size() == 0) begin
          ev_tb_log::error(name, "pointer response with no lookup");
        end else begin
          int unsigned index = expected_index.pop_front();
          if (vif.ptr_rsp.addr != job.shard_addr(
                  index
              ) || vif.ptr_rsp.erased != job.erased(
                  index
              )) begin
            ev_tb_log::error(
                name, $sformatf(
                "lookup %0d: addr %0h erased %0d", index, vif.ptr_rsp.addr, vif.ptr_rsp.erased));
          end
          lookups_checked++;
        end
      end
      if (expected_index.size() != 0) begin
        ev_tb_log::error(name, "pointer response missing one cycle after the lookup");
        expected_index.delete();
      end
      if (vif.ptr_req_valid && vif.ptr_req_ready) expected_index.push_back(vif.ptr_req.list_index);
      holding = vif.ptr_req_valid && !vif.ptr_req_ready;
    end
  endtask
endclass
