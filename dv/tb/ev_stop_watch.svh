// Bursts of a stopped job: none may start more than StopCycles after the stop

typedef class ev_stop_record;

// One AR or AW burst from the cycle its VALID rose until its last R beat or its B
class ev_stop_burst;
  bit is_write;
  longint unsigned first_line;
  int unsigned beats;
  int unsigned beats_done;
  longint unsigned start_cycle;
  ev_stop_record owners[$];
endclass

// What the watch saw of one job after an error response on its data or an abort
class ev_stop_record;
  ev_job job;

  bit has_error;
  longint unsigned error_cycle;
  longint unsigned error_line;
  bit error_on_write;

  bit has_abort;
  longint unsigned abort_cycle;
  bit abort_running;

  // Bursts that started after the stop, and those of them that started late
  int unsigned error_after;
  int unsigned error_late_reads;
  int unsigned error_late_writes;
  longint unsigned error_last_late;
  int unsigned abort_after;
  int unsigned abort_late_reads;
  int unsigned abort_late_writes;
  longint unsigned abort_last_late;

  // Bursts of the job still open, counted from the stop
  int unsigned open_bursts;

  function int unsigned error_late();
    return error_late_reads + error_late_writes;
  endfunction

  function int unsigned abort_late();
    return abort_late_reads + abort_late_writes;
  endfunction
endclass

// Watches the AXI4 manager and the register port. A job's data bursts are
// reads of its pointer list, shards or new data, and writes into its output
// shards. The status array, the record and descriptor fetches are never a job's
// data. Jobs run one at a time, so of the jobs that may touch a burst's lines we
// take only those that can be running, as the write check sees dispatch order.
// We stop counting a job's bursts once its status array or its record is
// written, because the next job may start before the record lands.
class ev_stop_watch;
  localparam int unsigned StopCycles = 16;

  virtual ev_axi_if axi;
  virtual ev_axil_if lite;
  virtual ev_tb_ctrl_if ctrl;
  ev_scoreboard sb;
  string name = "stop_watch";

  // Jobs with a stop, until their record lands, then kept for the tests
  ev_stop_record watched[ev_job];
  ev_stop_record finished[ev_job];

  protected ev_stop_burst reads[int][$];
  protected ev_stop_burst writes[int][$];
  protected ev_stop_burst ar_pending;
  protected ev_stop_burst aw_pending;
  protected int unsigned records_seen;

  // Register write in progress
  protected bit [31:0] lite_addr;
  protected bit [31:0] lite_data;
  protected bit [3:0] lite_strb;

  function new(virtual ev_axi_if axi, virtual ev_axil_if lite, virtual ev_tb_ctrl_if ctrl,
               ev_scoreboard sb);
    this.axi = axi;
    this.lite = lite;
    this.ctrl = ctrl;
    this.sb = sb;
    sb.stop_watch = this;
  endfunction

  task run();
    forever begin
      @(posedge ctrl.clk_i);
      #(SampleDelay);
      if (!ctrl.rst_ni) begin
        forget();
        continue;
      end
      sample_address(0);
      sample_address(1);
      sample_r();
      sample_b();
      sample_lite();
      resolve();
    end
  endtask

  // Reset drops every transfer and job in flight
  protected function void forget();
    reads.delete();
    writes.delete();
    ar_pending = null;
    aw_pending = null;
    watched.delete();
  endfunction

  function ev_stop_record result(ev_job job);
    if (finished.exists(job)) return finished[job];
    if (watched.exists(job)) return watched[job];
    return null;
  endfunction

  // An error response on the job's data, or an abort of its queue while it ran
  function bit stopped_running(ev_job job);
    ev_stop_record state = result(job);
    return state != null && (state.has_error || (state.has_abort && state.abort_running));
  endfunction

  // Line ownership

  protected static function bit owns_line(ev_job job, longint unsigned line, bit is_write);
    if (job.prediction == null) return 0;
    if (is_write) return job.prediction.out_mask.exists(line);
    return job.prediction.read_lines.exists(line);
  endfunction

  protected static function bit owns_burst(ev_job job, ev_stop_burst burst);
    for (int unsigned beat = 0; beat < burst.beats; beat++) begin
      if (owns_line(job, burst.first_line + beat, burst.is_write)) return 1;
    end
    return 0;
  endfunction

  protected function void live_jobs(ref ev_job jobs[$]);
    jobs.delete();
    foreach (sb.pending[q]) foreach (sb.pending[q][i]) jobs.push_back(sb.pending[q][i]);
  endfunction

  protected static function bit contains(const ref ev_job jobs[$], input ev_job job);
    foreach (jobs[i]) if (jobs[i] == job) return 1;
    return 0;
  endfunction

  protected static function bit ended(ev_job job);
    return job.done || job.status_written || job.forgotten;
  endfunction

  // Channels

  protected function void sample_address(bit is_write);
    bit valid = is_write ? axi.req.aw_valid : axi.req.ar_valid;
    bit ready = is_write ? axi.rsp.aw_ready : axi.rsp.ar_ready;
    ev_pkg::axi_ax_t ax = is_write ? axi.req.aw : axi.req.ar;
    ev_stop_burst burst = is_write ? aw_pending : ar_pending;
    if (valid && burst == null) begin
      burst = new();
      burst.is_write = is_write;
      burst.first_line = ax.addr >> 6;
      burst.beats = int'(ax.len) + 1;
      burst.start_cycle = ctrl.cycle;
      burst_started(burst);
    end
    if (valid && ready) begin
      if (is_write) writes[int'(ax.id)].push_back(burst);
      else reads[int'(ax.id)].push_back(burst);
      burst = null;
    end
    if (is_write) aw_pending = burst;
    else ar_pending = burst;
  endfunction

  protected function void sample_r();
    ev_stop_burst burst;
    int id = int'(axi.rsp.r.id);
    if (!(axi.rsp.r_valid && axi.req.r_ready)) return;
    if (!reads.exists(id) || reads[id].size() == 0) return;
    burst = reads[id][0];
    if (axi.rsp.r.resp[1]) error_seen(burst, burst.first_line + burst.beats_done);
    burst.beats_done++;
    if (axi.rsp.r.last) begin
      void'(reads[id].pop_front());
      burst_done(burst);
    end
  endfunction

  protected function void sample_b();
    ev_stop_burst burst;
    int id = int'(axi.rsp.b.id);
    if (!(axi.rsp.b_valid && axi.req.b_ready)) return;
    if (!writes.exists(id) || writes[id].size() == 0) return;
    burst = writes[id].pop_front();
    if (axi.rsp.b.resp[1]) error_seen(burst, burst.first_line);
    burst_done(burst);
  endfunction

  // ABORT is bit 1 of Q_CTRL; the register file repeats every 4 KiB
  protected function void sample_lite();
    bit [31:0] offset;
    int unsigned queue;
    if (lite.req.aw_valid && lite.rsp.aw_ready) lite_addr = lite.req.aw.addr;
    if (lite.req.w_valid && lite.rsp.w_ready) begin
      lite_data = lite.req.w.data;
      lite_strb = lite.req.w.strb;
    end
    if (!(lite.rsp.b_valid && lite.req.b_ready)) return;
    offset = lite_addr & 32'hFFF;
    if (offset < RegQueueBase || offset >= RegQueueBase + RegQueueStride * ev_pkg::NumQueues)
      return;
    queue = (offset - RegQueueBase) / RegQueueStride;
    if ((offset - RegQueueBase) % RegQueueStride != RegQCtrl) return;
    if (lite_strb[0] && lite_data[QCtrlAbortBit]) abort_seen(queue);
  endfunction

  // Stops

  protected function ev_stop_record record_of(ev_job job);
    if (!watched.exists(job)) begin
      ev_stop_record state = new();
      state.job = job;
      watched[job] = state;
    end
    return watched[job];
  endfunction

  // Bursts already open are the job's if they touch its buffers
  protected function void adopt_open(ev_stop_record state);
    ev_stop_burst open[$];
    foreach (reads[id]) foreach (reads[id][i]) open.push_back(reads[id][i]);
    foreach (writes[id]) foreach (writes[id][i]) open.push_back(writes[id][i]);
    if (ar_pending != null) open.push_back(ar_pending);
    if (aw_pending != null) open.push_back(aw_pending);
    foreach (open[i]) begin
      bit known = 0;
      foreach (open[i].owners[o]) if (open[i].owners[o] == state) known = 1;
      if (!known && owns_burst(state.job, open[i])) begin
        open[i].owners.push_back(state);
        state.open_bursts++;
      end
    end
  endfunction

  // An error response on a line of a job's data. Of several live jobs that may
  // own the line, the ones that could be running are taken.
  protected function void error_seen(ev_stop_burst burst, longint unsigned line);
    ev_job live[$];
    ev_job owners[$];
    ev_job candidates[$];
    ev_stop_record state;
    live_jobs(live);
    foreach (live[j]) if (owns_line(live[j], line, burst.is_write)) owners.push_back(live[j]);
    if (owners.size() > 1) sb.writes.running_candidates(live, candidates);
    foreach (owners[j]) begin
      if (owners.size() > 1 && !contains(candidates, owners[j])) continue;
      state = record_of(owners[j]);
      if (state.has_error) continue;
      state.has_error = 1;
      state.error_cycle = ctrl.cycle;
      state.error_line = line;
      state.error_on_write = burst.is_write;
      adopt_open(state);
    end
  endfunction

  // Every live job of the queue is marked. One that was not running yet may run
  // after the queue is enabled again, so its late bursts count only if it then
  // completes ABORTED.
  protected function void abort_seen(int unsigned queue);
    ev_job live[$];
    ev_job candidates[$];
    live_jobs(live);
    sb.writes.running_candidates(live, candidates);
    foreach (sb.pending[queue][i]) begin
      ev_job job = sb.pending[queue][i];
      ev_stop_record state = record_of(job);
      state.has_abort = 1;
      state.abort_cycle = ctrl.cycle;
      state.abort_running = job.started && contains(candidates, job);
      state.abort_after = 0;
      state.abort_late_reads = 0;
      state.abort_late_writes = 0;
      state.abort_last_late = 0;
      adopt_open(state);
    end
  endfunction

  // A burst is a watched job's when it touches the job's buffers and the job can
  // still be running. A job stops running once a later job has shown itself on
  // the bus (the write check's view of dispatch order), or once its status array
  // or record is written.
  protected function void burst_started(ev_stop_burst burst);
    ev_job live[$];
    ev_job candidates[$];
    bit ordered = 0;
    foreach (watched[job]) begin
      ev_stop_record   state = watched[job];
      longint unsigned late;
      if (ended(job) || !owns_burst(job, burst)) continue;
      if (!ordered) begin
        live_jobs(live);
        sb.writes.running_candidates(live, candidates);
        ordered = 1;
      end
      if (!contains(candidates, job)) continue;
      burst.owners.push_back(state);
      state.open_bursts++;
      if (state.has_error) begin
        late = burst.start_cycle - state.error_cycle;
        state.error_after++;
        if (late > StopCycles) begin
          if (burst.is_write) state.error_late_writes++;
          else state.error_late_reads++;
          state.error_last_late = late;
        end
      end
      if (state.has_abort) begin
        late = burst.start_cycle - state.abort_cycle;
        state.abort_after++;
        if (late > StopCycles) begin
          if (burst.is_write) state.abort_late_writes++;
          else state.abort_late_reads++;
          state.abort_last_late = late;
        end
      end
    end
  endfunction

  protected function void burst_done(ev_stop_burst burst);
    foreach (burst.owners[o]) begin
      if (burst.owners[o].open_bursts != 0) burst.owners[o].open_bursts--;
    end
  endfunction

  // Checks, once the job's record has landed

  protected function void resolve();
    ev_job done_jobs[$];
    foreach (watched[job]) begin
      if (job.forgotten) done_jobs.push_back(job);
      else if (job.done) begin
        check_job(watched[job]);
        finished[job] = watched[job];
        done_jobs.push_back(job);
      end
    end
    foreach (done_jobs[j]) watched.delete(done_jobs[j]);
    while (records_seen < sb.completed.size()) record_landed(sb.completed[records_seen++]);
  endfunction

  protected function void report_late(ev_stop_record state, string what, longint unsigned cycle,
                                      int unsigned late_reads, int unsigned late_writes,
                                      int unsigned after, longint unsigned last_late);
    ev_tb_log::error(name, $sformatf(
                     "%s: %0d of %0d bursts (%0d reads, %0d writes) started more than %0d cycles after the %s at cycle %0d, the last %0d cycles after it",
                     state.job.describe(),
                     late_reads + late_writes,
                     after,
                     late_reads,
                     late_writes,
                     StopCycles,
                     what,
                     cycle,
                     last_late
                     ));
  endfunction

  protected function void check_job(ev_stop_record state);
    ev_job job = state.job;
    bit aborted = job.seen_status == ev_pkg::CplAborted;
    string error_kind = state.error_on_write ? "error response on a write" :
        "error response on a read";
    if (state.has_error && state.error_late() != 0) begin
      report_late(state, error_kind, state.error_cycle, state.error_late_reads,
                  state.error_late_writes, state.error_after, state.error_last_late);
    end
    if (state.has_abort && (aborted || state.abort_running) && state.abort_late() != 0) begin
      report_late(state, "B response of the ABORT write", state.abort_cycle, state.abort_late_reads,
                  state.abort_late_writes, state.abort_after, state.abort_last_late);
    end
    if (state.open_bursts != 0 && (state.has_error || aborted || state.abort_running)) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s: record written with %0d of its bursts still open", job.describe(), state.open_bursts
          ));
    end
  endfunction

  // A stop that the watch did not see cannot be checked
  protected function void record_landed(ev_job job);
    ev_stop_record state = result(job);
    bit saw_error = state != null && state.has_error;
    bit saw_abort = state != null && state.has_abort;
    if (!job.done) return;
    if (job.seen_status inside {ev_pkg::CplReadError, ev_pkg::CplWriteError} && !saw_error) begin
      ev_tb_log::error(name, $sformatf(
                       "%s completed %s, but no error response on its data was seen",
                       job.describe(),
                       job.seen_status.name()
                       ));
    end
    if (job.seen_status == ev_pkg::CplAborted && !saw_abort) begin
      ev_tb_log::error(name, $sformatf(
                       "%s completed ABORTED, but no ABORT write of queue %0d was seen",
                       job.describe(),
                       job.queue
                       ));
    end
  endfunction

  // Summary of the stops, and late bursts of a stopped job that never completed
  function void final_check();
    int unsigned errors = 0;
    int unsigned aborts = 0;
    int unsigned after = 0;
    int unsigned failed = 0;
    foreach (finished[job]) begin
      ev_stop_record state = finished[job];
      if (job.seen_status == ev_pkg::CplFailed && stopped_running(job)) failed++;
      if (state.has_error) begin
        errors++;
        after += state.error_after;
      end
      if (state.has_abort && (state.abort_running || job.seen_status == ev_pkg::CplAborted)) begin
        aborts++;
        after += state.abort_after;
      end
    end
    if (errors + aborts != 0) begin
      ev_tb_log::info(name, $sformatf(
                      "%0d jobs stopped by an error response and %0d by an abort, %0d bursts started after a stop, %0d of the jobs FAILED",
                      errors,
                      aborts,
                      after,
                      failed
                      ));
    end
    foreach (watched[job]) begin
      ev_stop_record state = watched[job];
      if (job.forgotten || !state.has_error || state.error_late() == 0) continue;
      report_late(state, "error response, with no record yet,", state.error_cycle,
                  state.error_late_reads, state.error_late_writes, state.error_after,
                  state.error_last_late);
    end
  endfunction
endclass
