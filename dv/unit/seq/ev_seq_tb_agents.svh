// Transaction-level stand-ins for ev_csr, ev_rdma, ev_xform and ev_wdma around ev_seq.
// Every agent samples in sample(), right at the clock edge, and drives in drive(),
// one time step later, so that no agent races the DUT or another agent.

typedef class ev_seq_tb_env;

// ev_csr: offers jobs, takes job ends, holds the abort level
class ev_seq_tb_csr;
  ev_seq_tb_env env;
  ev_seq_tb_job job;
  bit offering;
  bit running;
  bit ended;
  longint unsigned start_cycle;
  longint unsigned end_cycle;
  ev_pkg::job_end_t end_record;
  int unsigned end_ready_percent;

  function new(ev_seq_tb_env env);
    this.env = env;
    end_ready_percent = 70;
    clear();
  endfunction

  function void clear();
    job = null;
    offering = 0;
    running = 0;
    ended = 0;
  endfunction

  function void offer(ev_seq_tb_job next);
    job = next;
    offering = 1;
    running = 0;
    ended = 0;
  endfunction

  function void sample ();
    if (job_valid && job_ready) begin
      offering = 0;
      running = 1;
      start_cycle = env.cycle;
      env.job_accepted();
    end
    if (job_end_valid && job_end_ready) begin
      end_record = job_end;
      end_cycle = env.cycle;
      running = 0;
      ended = 1;
      env.job_ended(end_record);
    end
  endfunction

  function void drive();
    job_valid = offering;
    job_in = (job != null) ? job.descriptor() : '0;
    job_end_ready = ($urandom_range(99) < end_ready_percent);
    job_abort = running && job != null &&
        ((job.abort_cycle >= 0 && env.cycle >= start_cycle + longint'(job.abort_cycle)) ||
         (job.abort_on_read_fail && (env.rdma.fail_armed || env.rdma.failed)));
  endfunction
endclass

// ev_rdma: load commands into the scratchpad model, dones in order. The halt and the stop
// pulse cancel every load held, one taken in that cycle included, and a cancelled load
// has no done. A done driven in the first cycle of the halt still counts.
class ev_seq_tb_rdma;
  ev_seq_tb_env env;

  // A cancelled load gives no done and leaves once its reads in flight would have
  // returned, at its due cycle or sooner. The load whose read fails keeps its failing
  // response among those reads, so it stays until its fail event has been sent.
  typedef struct {
    load_cmd_t cmd;
    longint unsigned due;
    bit cancelled;
    bit fails;
  } load_entry_t;

  load_entry_t pending[$];
  longint unsigned busy_until;
  bit error_sticky;
  logic [15:0] error_index_sticky;

  // Fail event of a job whose read error comes as ev_rdma's event. It is due at fail_due,
  // the failing command's done comes after it, and from the event on every done carries
  // the error. The event is sent also when the load was cancelled, once per job. ev_seq
  // must be stopping in the cycle after an event that finds the job running.
  bit fail_armed;
  longint unsigned fail_due;
  logic [15:0] fail_index_q;
  bit failed;
  longint unsigned fail_cycle;
  bit halt_expected;
  bit stopped;

  int unsigned ready_percent;
  int unsigned latency_min;
  int unsigned latency_max;

  function new(ev_seq_tb_env env);
    this.env = env;
    ready_percent = 70;
    latency_min = 1;
    latency_max = 40;
    clear();
  endfunction

  function void clear();
    pending.delete();
    busy_until = 0;
    error_sticky = 0;
    fail_armed = 0;
    failed = 0;
    halt_expected = 0;
    stopped = 0;
  endfunction

  // List index that the command's event reports, or -1 when it reads nothing that fails
  function int fail_index_of(load_cmd_t cmd);
    ev_seq_tb_job job = env.job;
    if (job.pointer_error) begin
      if (cmd.kind == ev_pkg::LoadPointers && !job.pointer_error_late) return 'hFFFE;
      if (cmd.kind != ev_pkg::LoadPointers && job.pointer_error_late && error_sticky) return 'hFFFE;
      return -1;
    end
    if (cmd.kind == ev_pkg::LoadPointers) return -1;
    for (int unsigned row = 0; row < cmd.row_count; row++) begin
      int unsigned position = cmd.pos_base + row;
      if (position < job.n && int'(job.list_index_of(position)) == job.read_error_index) begin
        return job.read_error_index;
      end
    end
    return -1;
  endfunction

  // Shard data of one row, zero for padding positions
  function ev_model_pkg::ev_sym_t symbol_at(int unsigned position, int unsigned p);
    ev_seq_tb_job job = env.job;
    if (position >= job.n) return '0;
    if (position < job.t()) return ev_model_pkg::ev_sym_t'($urandom);
    return job.data[job.list_index_of(position)][p];
  endfunction

  // Executes a load when its done reaches ev_seq: data into the half, error and zero flag
  function load_done_t execute(load_cmd_t cmd);
    ev_seq_tb_job job = env.job;
    load_done_t done;
    bit all_zero = 1;
    done = '0;
    done.tag = cmd.tag;
    if (cmd.kind == ev_pkg::LoadPointers) begin
      // ev_rdma may attach a pointer-list error to the next command instead
      if (job.pointer_error) begin
        error_sticky = 1;
        error_index_sticky = 16'hFFFE;
        if (job.pointer_error_late) begin
          done.error = 1'b0;
          done.error_index = ev_pkg::NoShard;
          return done;
        end
      end
    end else begin
      for (int unsigned row = 0; row < cmd.row_count; row++) begin
        int unsigned position = cmd.pos_base + row;
        if (position < job.n && int'(job.list_index_of(
                position
            )) == job.read_error_index && !error_sticky) begin
          error_sticky = 1;
          error_index_sticky = 16'(job.read_error_index);
        end
        for (int unsigned col = 0; col < cmd.col_count; col++) begin
          ev_model_pkg::ev_sym_t value = symbol_at(position, cmd.col_base + col);
          env.spad_write(cmd.half, cmd.lg_cols, cmd.dst_row + row, col, value);
          if (value != 0) all_zero = 0;
        end
      end
    end
    done.all_zero = cmd.zero_detect && all_zero;
    done.error = error_sticky;
    done.error_index = error_sticky ? error_index_sticky : '0;
    return done;
  endfunction

  function void sample ();
    if (load_done_valid) pending.pop_front();

    // ev_seq enters STOP in the cycle after the event
    if (halt_expected && !job_halt)
      env.fail("job_halt_o low in the cycle after the read fail event");
    halt_expected = 0;
    if (read_fail_valid) begin
      halt_expected = !job_halt && !stopped;
      fail_armed = 0;
      failed = 1;
      fail_cycle = env.cycle;
      error_sticky = 1;
      error_index_sticky = fail_index_q;
    end

    if (load_valid && load_ready) accept(load_cmd);
    if (job_halt || job_stop) begin
      cancel();
      stopped = 1;
    end
    if (job_start) begin
      if (fail_armed) env.fail("read fail event of the last job never sent");
      error_sticky = 0;
      failed = 0;
      stopped = 0;
    end

    foreach (pending[i]) begin
      if (!pending[i].cancelled && pending[i].cmd.kind == ev_pkg::LoadRows &&
          pending[i].cmd.half == array_half) begin
        env.fail($sformatf(
                 "load %0d targets half %0d while the array owns it",
                 pending[i].cmd.tag,
                 pending[i].cmd.half
                 ));
      end
    end
  endfunction

  function void cancel();
    foreach (pending[i]) begin
      if (!pending[i].cancelled) begin
        longint unsigned leave = env.cycle + longint'($urandom_range(latency_max, 1));
        pending[i].cancelled = 1;
        if (leave < pending[i].due) pending[i].due = leave;
        if (pending[i].fails && fail_armed && pending[i].due <= fail_due) begin
          pending[i].due = fail_due + 1;
        end
      end
    end
  endfunction

  function void accept(load_cmd_t cmd);
    load_entry_t entry;
    longint unsigned beats;
    longint unsigned begin_cycle;
    env.check_load(cmd);
    beats = longint'(cmd.row_count) *
        ((longint'(cmd.col_count) + longint'(EvBeatSyms) - 1) / longint'(EvBeatSyms));
    if (cmd.kind == ev_pkg::LoadPointers) beats = (longint'(cmd.row_count) + 7) / 8;
    begin_cycle = (busy_until > env.cycle) ? busy_until : env.cycle;
    busy_until = begin_cycle + beats;
    entry.cmd = cmd;
    entry.due = busy_until + longint'($urandom_range(latency_max, latency_min));
    entry.cancelled = 0;
    entry.fails = 0;
    if (env.job.read_fail_event && !fail_armed && !failed && fail_index_of(cmd) >= 0) begin
      entry.fails = 1;
      fail_armed = 1;
      fail_due = env.cycle + longint'($urandom_range(48, 2)) + longint'(env.job.read_fail_delay);
      fail_index_q = 16'(fail_index_of(cmd));
      if (entry.due <= fail_due) entry.due = fail_due + longint'($urandom_range(400, 50));
    end
    if (pending.size() != 0 && entry.due < pending[$].due) entry.due = pending[$].due;
    pending.push_back(entry);
  endfunction

  function void drive();
    load_ready = ($urandom_range(99) < ready_percent);
    load_done_valid = 0;
    load_done = '0;
    while (pending.size() != 0 && pending[0].cancelled && pending[0].due <= env.cycle) begin
      pending.pop_front();
    end
    if (pending.size() != 0 && !pending[0].cancelled && pending[0].due <= env.cycle) begin
      load_done_valid = 1;
      load_done = execute(pending[0].cmd);
    end
    read_fail_valid = fail_armed && fail_due <= env.cycle;
    read_fail_index = read_fail_valid ? fail_index_q : '0;
    rdma_idle = (pending.size() == 0);
  endfunction
endclass

// ev_xform: executes every pass on the memory models with the reference butterflies
class ev_seq_tb_xform;
  ev_seq_tb_env env;
  pass_t inflight[$];
  longint unsigned due[$];
  int unsigned ready_percent;
  int unsigned latency_min;
  int unsigned latency_max;
  bit timed;
  int unsigned write_latency;
  bit reset_seen;

  function new(ev_seq_tb_env env);
    this.env = env;
    ready_percent = 70;
    latency_min = 2;
    latency_max = 30;
    timed = 0;
    write_latency = 0;
    clear();
  endfunction

  function void clear();
    inflight.delete();
    due.delete();
    reset_seen = 1;
  endfunction

  function void sample ();
    if (pass_done_valid) begin
      inflight.pop_front();
      due.pop_front();
    end
    if (pass_valid && pass_ready) begin
      if (inflight.size() != 0) env.fail("a second pass issued before pass_done");
      if (pass_cmd.half != array_half) env.fail("pass for the half that the array does not own");
      env.check_pass(pass_cmd);
      execute(pass_cmd);
      inflight.push_back(pass_cmd);
      due.push_back(env.cycle + duration(pass_cmd));
    end
  endfunction

  // Cycles that the real array would need, when timed, else a random latency
  function longint unsigned duration(pass_t pass);
    longint unsigned rows = longint'(1) << pass.lg_size;
    longint unsigned cols;
    longint unsigned work;
    if (!timed) return longint'($urandom_range(latency_max, latency_min));
    cols = (longint'(pass.col_count) + Cfg.lanes / 4 - 1) / (Cfg.lanes / 4) * (Cfg.lanes / 4);
    if (pass.num_layers == 0) work = rows * cols / (2 * Cfg.lanes);
    else work = rows * cols * pass.num_layers / (2 * Cfg.lanes);

    // ev_wdma sends one burst per row beat, so a write-out pass runs at most at
    // max_writes beats per write latency
    if (pass.dst == ev_pkg::XfDstWrite && write_latency != 0) begin
      longint unsigned beats = rows * ((longint'(pass.col_count) + EvBeatSyms - 1) / EvBeatSyms);
      longint unsigned drain = beats * write_latency / Cfg.max_writes;
      if (drain > work) work = drain;
    end
    return work + 24;
  endfunction

  function ev_model_pkg::ev_sym_t read_src(pass_t pass, int unsigned row, int unsigned col);
    if (pass.src == ev_pkg::XfSrcPbuf) return env.pbuf_read(pass.lg_cols, row, col);
    return env.spad_read(pass.half, pass.lg_cols, row, col);
  endfunction

  function void execute(pass_t pass);
    int unsigned rows = 1 << pass.lg_size;
    ev_model_pkg::ev_sym_t column[];
    ev_model_pkg::ev_sym_t outgoing[][];
    row_beat_t beat;
    column = new[rows];
    if (pass.dst == ev_pkg::XfDstWrite) begin
      outgoing = new[rows];
      foreach (outgoing[row]) outgoing[row] = new[pass.col_count];
    end
    for (int unsigned col = 0; col < pass.col_count; col++) begin
      for (int unsigned row = 0; row < rows; row++) begin
        column[row] = read_src(pass, pass.row_base + row, col);
      end
      if (pass.mode == ev_pkg::XfInverse) begin
        for (int j = pass.first_layer; j < pass.first_layer + pass.num_layers; j++) begin
          env.fft.ifft_layer(column, j, ev_model_pkg::ev_sym_t'(pass.beta));
        end
      end else if (pass.mode == ev_pkg::XfForward) begin
        for (int j = pass.first_layer + pass.num_layers - 1; j >= int'(pass.first_layer); j--) begin
          env.fft.fft_layer(column, j, ev_model_pkg::ev_sym_t'(pass.beta));
        end
      end
      for (int unsigned row = 0; row < rows; row++) begin
        case (pass.dst)
          ev_pkg::XfDstSpad:
          env.spad_write(pass.half, pass.lg_cols, pass.row_base + row, col, column[row]);
          ev_pkg::XfDstPbuf: env.pbuf_write(pass.lg_cols, pass.row_base + row, col, column[row]);
          ev_pkg::XfDstPbufAccum: begin
            env.pbuf_write(pass.lg_cols, pass.row_base + row, col, column[row] ^ env.pbuf_read(
                           pass.lg_cols, pass.row_base + row, col));
          end
          default: ;
        endcase
      end
      if (pass.dst == ev_pkg::XfDstWrite) begin
        for (int unsigned row = 0; row < rows; row++) outgoing[row][col] = column[row];
      end
    end

    // Write stream: beats of beat_syms adjacent columns, row by row
    if (pass.dst == ev_pkg::XfDstWrite) begin
      for (int unsigned row = 0; row < rows; row++) begin
        for (int unsigned col = 0; col < pass.col_count; col += EvBeatSyms) begin
          beat = '0;
          beat.row = row_t'(row);
          beat.col = col_t'(col);
          for (int unsigned s = 0; s < EvBeatSyms; s++) begin
            if (col + s < pass.col_count) begin
              beat.sym_en[s] = 1'b1;
              beat.data[s]   = sym_t'(outgoing[row][col+s]);
            end
          end
          env.wdma.take_beat(beat);
        end
      end
    end
  endfunction

  // Ready only while idle, as ev_xform: never in the cycle of pass_done_valid, nor in
  // the first cycle after reset
  function void drive();
    pass_ready = !reset_seen && inflight.size() == 0 && ($urandom_range(99) < ready_percent);
    reset_seen = 0;
    pass_done_valid = (due.size() != 0) && (due[0] <= env.cycle);
    pass_done = '0;
    if (inflight.size() != 0) pass_done.tag = inflight[0].tag;
  endfunction
endclass

// ev_wdma: write commands, row beats and status beats into the output model. It takes
// the stop and halt toward ev_wdma (write_stop_o, write_halt_o), not the job's.
class ev_seq_tb_wdma;
  ev_seq_tb_env env;

  typedef struct {
    write_cmd_t cmd;
    longint unsigned beats_needed;
    longint unsigned beats_seen;
    bit complete;
    longint unsigned due;
    bit error;
    logic [15:0] error_index;
    bit cancelled;
  } write_entry_t;

  write_entry_t pending[$];
  bit discard_beats;
  bit data_written;

  // Fail event of a job whose write error comes as ev_wdma's event: its B is due at
  // fail_due, and from the event until the next job start every data command is
  // cancelled as a stop cancels it
  bit fail_armed;
  longint unsigned fail_due;
  logic [15:0] fail_index_q;
  bit failed;
  longint unsigned fail_cycle;

  int unsigned ready_percent;
  int unsigned status_ready_percent;
  int unsigned latency_min;
  int unsigned latency_max;

  function new(ev_seq_tb_env env);
    this.env = env;
    ready_percent = 70;
    status_ready_percent = 60;
    latency_min = 1;
    latency_max = 40;
    clear();
  endfunction

  function void clear();
    pending.delete();
    discard_beats = 0;
    data_written = 0;
    fail_armed = 0;
    failed = 0;
  endfunction

  // Data commands go without a done once their bursts would have had their B, the status
  // array stays
  function void cancel_data();
    foreach (pending[i]) begin
      if (pending[i].cmd.kind != ev_pkg::WriteStatus && !pending[i].cancelled) begin
        longint unsigned leave = env.cycle + longint'($urandom_range(latency_max, 1));
        pending[i].cancelled = 1;
        if (!pending[i].complete || leave < pending[i].due) pending[i].due = leave;
        pending[i].complete = 1;
      end
    end
    discard_beats = 1;
  endfunction

  function void finish(int index);
    pending[index].complete = 1;
    pending[index].due = env.cycle + longint'($urandom_range(latency_max, latency_min));
  endfunction

  // A data command taken while the write-out is stopped is cancelled as it is taken
  function void accept(write_cmd_t cmd, bit stopped);
    write_entry_t entry;
    ev_seq_tb_job job = env.job;
    env.check_write(cmd);
    entry.cmd = cmd;
    entry.beats_seen = 0;
    entry.complete = 0;
    entry.cancelled = 0;
    entry.error = 0;
    entry.error_index = '0;
    entry.beats_needed = 0;
    case (cmd.kind)
      ev_pkg::WriteRows: begin
        entry.beats_needed = longint'(cmd.row_count) *
            ((longint'(cmd.col_count) + longint'(EvBeatSyms) - 1) / longint'(EvBeatSyms));
      end
      ev_pkg::WriteStatus: entry.beats_needed = (longint'(job.n) + 63) / 64;
      default: entry.beats_needed = 0;
    endcase
    if (cmd.kind != ev_pkg::WriteStatus) begin
      for (int unsigned row = 0; row < cmd.row_count; row++) begin
        int unsigned list_index = job.list_index_of(cmd.pos_base + row);
        if (int'(list_index) == job.write_error_index && !entry.error) begin
          entry.error = 1;
          entry.error_index = 16'(list_index);
        end
      end
    end
    if (job.write_fail_event && entry.error && !fail_armed && !failed && !stopped) begin
      fail_armed = 1;
      fail_due = env.cycle + longint'($urandom_range(latency_max + 8, latency_min + 2)) +
          longint'(job.write_fail_delay);
      fail_index_q = entry.error_index;
    end
    pending.push_back(entry);
    if (stopped && cmd.kind != ev_pkg::WriteStatus) begin
      cancel_data();
      return;
    end
    if (cmd.kind == ev_pkg::WriteZeroRows) begin
      for (int unsigned row = 0; row < cmd.row_count; row++) begin
        for (int unsigned col = 0; col < cmd.col_count; col++) begin
          env.shard_write(cmd.pos_base + row, cmd.col_base + col, '0);
        end
      end
      data_written = 1;
      finish(pending.size() - 1);
    end
  endfunction

  // One row beat from the ev_xform model
  function void take_beat(row_beat_t beat);
    int target = -1;
    if (discard_beats) return;
    foreach (pending[i]) begin
      if (target < 0 && pending[i].cmd.kind == ev_pkg::WriteRows && !pending[i].complete &&
          !pending[i].cancelled)
        target = i;
    end
    if (target < 0) begin
      env.fail("row beat with no WriteRows command waiting for it");
      return;
    end
    for (int unsigned s = 0; s < EvBeatSyms; s++) begin
      bit in_tile = (int'(beat.col) + s) < pending[target].cmd.col_count;
      if (beat.sym_en[s] != in_tile) env.fail("row beat enables symbols outside the tile width");
      if (beat.sym_en[s]) begin
        env.shard_write(pending[target].cmd.pos_base + beat.row,
                        pending[target].cmd.col_base + beat.col + s, beat.data[s]);
      end
    end
    data_written = 1;
    pending[target].beats_seen++;
    if (pending[target].beats_seen == pending[target].beats_needed) finish(target);
  endfunction

  function void take_status(status_beat_t beat);
    int target = -1;
    foreach (pending[i]) begin
      if (target < 0 && pending[i].cmd.kind == ev_pkg::WriteStatus && !pending[i].complete)
        target = i;
    end
    if (target < 0) begin
      env.fail("status beat with no WriteStatus command waiting for it");
      return;
    end
    for (int unsigned j = 0; j < 64; j++) begin
      longint unsigned index = pending[target].beats_seen * 64 + j;
      if (index < env.job.n) env.status_bytes[index] = beat.bytes[8*j+:8];
    end
    pending[target].beats_seen++;
    if (beat.last != (pending[target].beats_seen == pending[target].beats_needed)) begin
      env.fail("status beat last flag out of place");
    end
    if (pending[target].beats_seen == pending[target].beats_needed) begin
      if (env.job.status_write_error) begin
        pending[target].error = 1;
        pending[target].error_index = '0;
      end
      finish(target);
    end
  endfunction

  function void sample ();
    if (write_done_valid) pending.pop_front();
    if (job_start) begin
      discard_beats = 0;
      data_written = 0;
      failed = 0;
      fail_armed = 0;
    end
    // The fail event, the halt and the stop cancel the data commands, one accepted in
    // their cycle as well, and drop later row beats
    if (write_fail_valid) begin
      fail_armed = 0;
      failed = 1;
      fail_cycle = env.cycle;
      data_written = 1;
    end
    if (write_valid && write_ready) accept(write_cmd, failed || write_halt || write_stop);
    if (status_valid && status_ready) take_status(status_beat);
    if (failed || write_halt || write_stop) cancel_data();
  endfunction

  function void drive();
    write_ready = ($urandom_range(99) < ready_percent);
    status_ready = ($urandom_range(99) < status_ready_percent);
    write_done_valid = 0;
    write_done = '0;
    write_fail_valid = fail_armed && fail_due <= env.cycle;
    write_fail_index = write_fail_valid ? fail_index_q : '0;
    while (pending.size() != 0 && pending[0].cancelled && pending[0].due <= env.cycle) begin
      pending.pop_front();
    end
    // A command whose error comes as the event never ends: it waits for the event
    if (!write_fail_valid && pending.size() != 0 && pending[0].complete &&
        !pending[0].cancelled && pending[0].due <= env.cycle &&
        !(pending[0].error && env.job.write_fail_event &&
                                         pending[0].cmd.kind != ev_pkg::WriteStatus)) begin
      write_done_valid = 1;
      write_done.tag = pending[0].cmd.tag;
      write_done.error = pending[0].error;
      write_done.error_index = pending[0].error_index;
    end
    wdma_idle = (pending.size() == 0);
    wdma_data_written = data_written;
  endfunction
endclass
