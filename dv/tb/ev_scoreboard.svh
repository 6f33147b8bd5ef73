// Scoreboard on the AXI4 manager traffic and the completion records

`include "ev_write_check.svh"

typedef class ev_stop_watch;

// Every read must fall in a ring or a live job's inputs, every written byte in a
// live job's outputs (with the predicted value), its status array or the
// completion ring. Records are checked as they land, and a stripe reported as
// written must have zero syndromes, whatever the predicted bytes say.
class ev_scoreboard extends ev_mem_listener;
  ev_axi_mem mem;
  ev_job_model model;
  virtual ev_tb_ctrl_if ctrl;
  string name = "scoreboard";

  // Completion ring as software configured it
  longint unsigned cq_base;
  int unsigned cq_entries = 2;
  int unsigned cq_prod;
  bit cq_phase = 1;
  int unsigned cq_cons;

  // Descriptor rings, for the read check
  longint unsigned ring_base[ev_pkg::NumQueues];
  int unsigned ring_entries[ev_pkg::NumQueues];

  // Jobs submitted and not yet completed, per queue in ring order
  ev_job pending[ev_pkg::NumQueues][$];
  ev_job completed[$];

  // Record order, for the arbitration check
  int record_queues[$];

  // Codeword checks can be limited to a few columns on very large stripes
  bit codeword_check = 1;
  int unsigned mismatch_reports = 8;

  longint unsigned records;
  longint unsigned checked_bytes;
  longint unsigned stripes_checked;

  // Abort acknowledgements seen, per queue
  longint unsigned abort_ack_cycle[ev_pkg::NumQueues];

  // Destination of every write burst, and the burst statistics
  ev_write_check writes;

  // Stops on the bus and the register port, set by the stop watch itself
  ev_stop_watch stop_watch;

  // Shards of each REPAIR that a write burst went to, by list index
  protected bit repair_shards_written[ev_job][int unsigned];

  // Bytes strobed by each job's own write bursts, by line, taken with OKAY or
  // refused with an error response
  protected ev_strb_t strobed_ok[ev_job][longint unsigned];
  protected ev_strb_t strobed_refused[ev_job][longint unsigned];

  // Bytes each job wrote outside its output bytes and status array
  protected longint unsigned outside_bytes[ev_job];

  // Jobs that could run when each write burst's address was taken, and the owner
  // of the burst whose beats the memory is reporting
  protected ev_job write_could_run[ev_axi_burst][$];
  protected ev_job beat_owner;
  protected int unsigned beats_left;

  // Write bursts of each job still waiting for their B response, shard bursts and
  // status-array bursts apart, the job and kind of each such burst, the cycle of
  // each job's last B of either kind, and the address cycle of the burst in hand
  protected int unsigned open_shard_writes[ev_job];
  protected int unsigned open_status_writes[ev_job];
  protected ev_job open_write_job[ev_axi_burst];
  protected bit open_write_shard[ev_axi_burst];
  protected longint unsigned last_shard_b[ev_job];
  protected longint unsigned last_status_b[ev_job];
  protected longint unsigned burst_accept_cycle;

  function new(ev_axi_mem mem, ev_job_model model, virtual ev_tb_ctrl_if ctrl);
    this.mem = mem;
    this.model = model;
    this.ctrl = ctrl;
    writes = new();
    mem.listeners.push_back(this);
  endfunction

  function void configure_cq(longint unsigned base, int unsigned lg_entries);
    cq_base = base;
    cq_entries = 1 << lg_entries;
    cq_prod = 0;
    cq_cons = 0;
    cq_phase = 1;
  endfunction

  function void configure_ring(int unsigned queue, longint unsigned base, int unsigned lg_entries);
    ring_base[queue] = base;
    ring_entries[queue] = 1 << lg_entries;
  endfunction

  // Software moved CQ_CONS; recorded as early as the write is issued
  function void consumer_moved(int unsigned index);
    cq_cons = index;
  endfunction

  function void submitted(ev_job job);
    pending[job.queue].push_back(job);
    writes.add_job(job);
  endfunction

  // A pending job that software takes back before it ran, replaced by another
  // descriptor in the same slot
  function void replace(ev_job old_job, ev_job new_job);
    foreach (pending[old_job.queue][i]) begin
      if (pending[old_job.queue][i] == old_job) begin
        if (old_job.started) begin
          ev_tb_log::error(name, $sformatf("%s had traffic but is replaced", old_job.describe()));
        end
        pending[old_job.queue][i] = new_job;
        writes.add_job(new_job);
        return;
      end
    end
    ev_tb_log::error(name, $sformatf("%s is not pending", old_job.describe()));
  endfunction

  // A job whose record was refused by the memory, so it never lands
  function void lose(ev_job job);
    foreach (pending[job.queue][i]) begin
      if (pending[job.queue][i] == job) begin
        pending[job.queue].delete(i);
        completed.push_back(job);
        return;
      end
    end
    ev_tb_log::error(name, $sformatf("%s is not pending", job.describe()));
  endfunction

  function int unsigned pending_count();
    int unsigned count = 0;
    foreach (pending[q]) count += pending[q].size();
    return count;
  endfunction

  function int unsigned queue_pending(int unsigned queue);
    return pending[queue].size();
  endfunction

  // Reset forgets every job in flight and the ring state
  function void on_reset();
    foreach (pending[q]) begin
      foreach (pending[q][i]) pending[q][i].forgotten = 1;
      pending[q].delete();
    end
    cq_prod  = 0;
    cq_cons  = 0;
    cq_phase = 1;
    repair_shards_written.delete();
    strobed_ok.delete();
    strobed_refused.delete();
    outside_bytes.delete();
    write_could_run.delete();
    open_shard_writes.delete();
    open_status_writes.delete();
    open_write_job.delete();
    open_write_shard.delete();
    last_shard_b.delete();
    last_status_b.delete();
    beats_left = 0;
    writes.on_reset();
  endfunction

  // Jobs whose buffers are live: pending, in every queue
  protected function void live_jobs(ref ev_job jobs[$]);
    jobs.delete();
    foreach (pending[q]) foreach (pending[q][i]) jobs.push_back(pending[q][i]);
  endfunction

  protected function bit in_cq(longint unsigned addr);
    return addr >= cq_base && addr < cq_base + ev_pkg::CplBytes * cq_entries;
  endfunction

  protected function bit in_rings(longint unsigned line);
    foreach (ring_base[q]) begin
      if (ring_entries[q] != 0 && (line << 6) >= ring_base[q] &&
          (line << 6) < ring_base[q] + ev_pkg::DescBytes * ring_entries[q]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Read lines must be inputs. Which job a read belongs to is left to the write
  // check, and a write burst is its owner's (see write_burst).
  virtual function void address_accepted(bit is_write, ev_pkg::axi_ax_t ax, longint unsigned cycle);
    ev_job jobs[$];
    longint unsigned first = ax.addr >> 6;
    if (is_write) return;
    live_jobs(jobs);
    for (longint unsigned line = first; line <= first + ax.len; line++) begin
      bit claimed = 0;
      if (in_rings(line)) continue;
      foreach (jobs[j]) if (jobs[j].prediction.read_lines.exists(line)) claimed = 1;
      if (!claimed) begin
        ev_tb_log::error(name, $sformatf(
                         "read of line 0x%0h (AR addr 0x%0h len %0d) is no live job's input",
                         line << 6,
                         ax.addr,
                         ax.len
                         ));
        return;
      end
    end
  endfunction

  // Transfers as the write check charges them to jobs; descriptor fetches are
  // no job's. A read marks only the job that it is charged to, so a read of a
  // line that another job may read as well starts no queued job.
  virtual function void burst_accepted(bit is_write, ev_axi_burst burst);
    ev_job jobs  [$];
    ev_job owner;
    live_jobs(jobs);
    if (is_write) begin
      ev_job candidates[$];
      writes.running_candidates(jobs, candidates);
      write_could_run[burst] = candidates;
      writes.write_accepted(burst, jobs);
      return;
    end
    for (
        longint unsigned line = burst.ax.addr >> 6;
        line <= (burst.ax.addr >> 6) + burst.ax.len;
        line++
    ) begin
      if (in_rings(line)) return;
    end
    owner = writes.read_accepted(burst, jobs);
    if (owner == null) return;
    owner.started = 1;
    if (owner.first_read_cycle == 0) owner.first_read_cycle = burst.accept_cycle;
  endfunction

  virtual function void burst_completed(bit is_write, ev_axi_burst burst, longint unsigned cycle);
    writes.transfer_done(burst);
    if (is_write && open_write_job.exists(burst)) begin
      ev_job job = open_write_job[burst];
      if (open_write_shard[burst]) begin
        open_shard_writes[job]--;
        last_shard_b[job] = cycle;
      end else begin
        open_status_writes[job]--;
        last_status_b[job] = cycle;
      end
      open_write_job.delete(burst);
      open_write_shard.delete(burst);
    end
  endfunction

  // Every data write has its B response before the status array is written, and
  // the status array its own before the record. The memory reports a burst once
  // its W beats are in, so the B responses are held against the cycle its address
  // was taken, and a B in that same cycle is too late, because the address valid
  // was up before it.
  protected function void note_write_order(ev_axi_burst burst, ev_job job, bit to_shard);
    if (!open_shard_writes.exists(job)) open_shard_writes[job] = 0;
    if (!open_status_writes.exists(job)) open_status_writes[job] = 0;
    if (!to_shard && (open_shard_writes[job] != 0 || (last_shard_b.exists(
            job
        ) && last_shard_b[job] >= burst.accept_cycle))) begin
      ev_tb_log::error(name, $sformatf(
                       "%s status array burst at 0x%0h taken at cycle %0d before the B response of every shard write (%0d still open)",
                       job.describe(),
                       burst.ax.addr,
                       burst.accept_cycle,
                       open_shard_writes[job]
                       ));
    end
    if (to_shard) open_shard_writes[job]++;
    else open_status_writes[job]++;
    open_write_job[burst]   = job;
    open_write_shard[burst] = to_shard;
  endfunction

  // The record burst in hand is the one whose beat reported the record
  protected function void check_record_order(ev_job job);
    int unsigned shard_open = open_shard_writes.exists(job) ? open_shard_writes[job] : 0;
    int unsigned status_open = open_status_writes.exists(job) ? open_status_writes[job] : 0;
    bit late_b = (last_shard_b.exists(
        job
    ) && last_shard_b[job] >= burst_accept_cycle) || (last_status_b.exists(
        job
    ) && last_status_b[job] >= burst_accept_cycle);
    if (shard_open + status_open != 0 || late_b) begin
      ev_tb_log::error(name, $sformatf(
                       "%s record burst taken at cycle %0d before the B response of every write of the job (%0d shard and %0d status-array bursts still open)",
                       job.describe(),
                       burst_accept_cycle,
                       shard_open,
                       status_open
                       ));
    end
    if (open_shard_writes.exists(job)) open_shard_writes.delete(job);
    if (open_status_writes.exists(job)) open_status_writes.delete(job);
    if (last_shard_b.exists(job)) last_shard_b.delete(job);
    if (last_status_b.exists(job)) last_status_b.delete(job);
  endfunction

  // The memory reports a burst whole, then each of its beats, so the owner found
  // here is the one that write_beat charges the bytes to
  virtual function void write_burst(ev_axi_burst burst, const ref ev_axi_wbeat beats[$]);
    ev_job jobs[$];
    ev_job candidates[$];
    bit to_shard;
    live_jobs(jobs);
    if (write_could_run.exists(burst)) begin
      candidates = write_could_run[burst];
      write_could_run.delete(burst);
    end else begin
      writes.running_candidates(jobs, candidates);
    end
    writes.check_burst(burst, beats, jobs, cq_base, cq_entries);
    note_repair_burst(burst, beats, jobs);
    beat_owner = burst_owner(burst, beats, jobs, candidates, to_shard);
    beats_left = beats.size();
    burst_accept_cycle = burst.accept_cycle;
    if (beat_owner != null) note_write_order(burst, beat_owner, to_shard);
    if (beat_owner != null && to_shard) begin
      beat_owner.shard_write_issued = 1;
      beat_owner.started = 1;
    end
  endfunction

  protected static function bit holds(const ref ev_job jobs[$], input ev_job job);
    foreach (jobs[i]) if (jobs[i] == job) return 1;
    return 0;
  endfunction

  protected static function bit in_output_shard(ev_job job, longint unsigned addr);
    longint unsigned line = addr >> 6;
    if (job.prediction == null) return 0;
    if (job.prediction.out_mask.exists(line) && job.prediction.out_mask[line][addr%64]) return 1;
    foreach (job.prediction.output_shard[i]) begin
      if (job.prediction.output_shard[i] && addr >= job.shard_addr[i] &&
          addr < job.shard_addr[i] + job.shard_bytes) begin
        return 1;
      end
    end
    return 0;
  endfunction

  protected static function bit in_status_array(ev_job job, longint unsigned addr);
    return job.status_enabled() && addr >= job.status_addr && addr < job.status_addr + job.n;
  endfunction

  // A write burst belongs to the job whose output shard or status array holds its
  // first strobed byte. Of several such jobs, the first that could run when the
  // address was taken is chosen, and the ordering rules of the write check make
  // that one job in every test. A record and a burst into no live buffer have no owner.
  protected function ev_job burst_owner(ev_axi_burst burst, const ref ev_axi_wbeat beats[$],
                                        const ref ev_job jobs[$], const ref ev_job candidates[$],
                                        output bit to_shard);
    longint unsigned addr = 0;
    bit found = 0;
    ev_job fallback;
    bit fallback_shard = 0;
    to_shard = 0;
    foreach (beats[b]) begin
      if (found || beats[b].strb == '0) continue;
      for (int unsigned lane = 0; lane < 64; lane++) begin
        if (beats[b].strb[lane] && !found) begin
          addr  = (((burst.ax.addr >> 6) + b) << 6) + lane;
          found = 1;
        end
      end
    end
    if (!found || in_cq(addr)) return null;
    foreach (jobs[j]) begin
      bit shard = in_output_shard(jobs[j], addr);
      if (!shard && !in_status_array(jobs[j], addr)) continue;
      if (holds(candidates, jobs[j])) begin
        to_shard = shard;
        return jobs[j];
      end
      if (fallback == null) begin
        fallback = jobs[j];
        fallback_shard = shard;
      end
    end
    to_shard = fallback_shard;
    return fallback;
  endfunction

  // REPAIR writes only shards in B, so the shard that holds a burst's first
  // strobed byte is in B from then on, whatever the response
  protected function void note_repair_burst(ev_axi_burst burst, const ref ev_axi_wbeat beats[$],
                                            const ref ev_job jobs[$]);
    longint unsigned first = 0;
    bit found = 0;
    foreach (beats[b]) begin
      for (int unsigned lane = 0; lane < 64; lane++) begin
        if (beats[b].strb[lane] && !found) begin
          first = (((burst.ax.addr >> 6) + b) << 6) + lane;
          found = 1;
        end
      end
    end
    if (!found) return;
    foreach (jobs[j]) begin
      ev_job job = jobs[j];
      if (job.opcode != ev_pkg::OpRepair) continue;
      foreach (job.prediction.output_shard[i]) begin
        if (job.prediction.output_shard[i] && first >= job.shard_addr[i] &&
            first < job.shard_addr[i] + job.shard_bytes) begin
          repair_shards_written[job][i] = 1;
        end
      end
    end
  endfunction

  virtual function void write_beat(longint unsigned line, ev_line_t data, ev_strb_t strb,
                                   logic [1:0] resp, longint unsigned beat_cycle);
    ev_job jobs[$];
    ev_job owner;
    ev_strb_t taken = '0;
    bit record_slot[int unsigned];
    if (beats_left != 0) begin
      owner = beat_owner;
      beats_left--;
    end
    if (strb == '0) return;
    if (owner == null) live_jobs(jobs);
    for (int unsigned lane = 0; lane < 64; lane++) begin
      longint unsigned addr = (line << 6) + lane;
      byte unsigned value = data[lane*8+:8];
      if (!strb[lane]) continue;
      if (in_cq(addr)) begin
        if (resp == ev_pkg::AxiRespOkay) record_slot[(addr-cq_base)/ev_pkg::CplBytes] = 1;
        continue;
      end
      if (owner == null) begin
        report_stray_write(addr, jobs);
      end else if (owner.prediction.out_mask.exists(
              line
          ) && owner.prediction.out_mask[line][lane]) begin
        taken[lane] = 1;
        owner.written_bytes++;
        owner.last_write_cycle = beat_cycle;
        if (resp == ev_pkg::AxiRespOkay && value != owner.prediction.out_data[line][lane*8+:8]) begin
          owner.wrong_bytes++;
          if (owner.wrong_bytes <= mismatch_reports) begin
            ev_tb_log::error(name, $sformatf(
                             "%s wrote 0x%02h at 0x%0h, expected 0x%02h",
                             owner.describe(),
                             value,
                             addr,
                             owner.prediction.out_data[line][lane*8+:8]
                             ));
          end
        end
      end else if (in_status_array(owner, addr)) begin
        taken[lane] = 1;
        owner.status_written = 1;
        if (owner.status_first_cycle == 0) owner.status_first_cycle = beat_cycle;
      end else begin
        report_outside_write(owner, addr);
      end
    end
    if (taken != '0) note_strobes(owner, line, taken, resp == ev_pkg::AxiRespOkay);
    foreach (record_slot[slot]) record_landed(slot, beat_cycle);
  endfunction

  protected function void note_strobes(ev_job job, longint unsigned line, ev_strb_t taken,
                                       bit okay);
    if (okay) begin
      if (strobed_ok.exists(job) && strobed_ok[job].exists(line)) taken |= strobed_ok[job][line];
      strobed_ok[job][line] = taken;
    end else begin
      if (strobed_refused.exists(job) && strobed_refused[job].exists(line)) begin
        taken |= strobed_refused[job][line];
      end
      strobed_refused[job][line] = taken;
    end
  endfunction

  protected function ev_strb_t strobes_of(ev_job job, longint unsigned line, bit okay);
    if (okay)
      return (strobed_ok.exists(job) && strobed_ok[job].exists(line)) ? strobed_ok[job][line] : '0;
    return (strobed_refused.exists(
        job
    ) && strobed_refused[job].exists(
        line
    )) ? strobed_refused[job][line] : '0;
  endfunction

  // A byte of the owner's burst that is none of its output bytes and not in its
  // status array, for example a column of a tile that failed its check
  protected function void report_outside_write(ev_job job, longint unsigned addr);
    if (!outside_bytes.exists(job)) outside_bytes[job] = 0;
    outside_bytes[job]++;
    if (outside_bytes[job] > mismatch_reports) return;
    if (job.prediction.data_lines.exists(addr >> 6)) begin
      ev_tb_log::error(name, $sformatf(
                       "%s wrote its systematic shard at 0x%0h", job.describe(), addr));
    end else begin
      ev_tb_log::error(name, $sformatf(
                       "%s wrote 0x%0h, which is none of its output bytes", job.describe(), addr));
    end
  endfunction

  protected function void report_stray_write(longint unsigned addr, const ref ev_job jobs[$]);
    foreach (jobs[j]) begin
      if (jobs[j].prediction.data_lines.exists(addr >> 6)) begin
        ev_tb_log::error(name, $sformatf(
                         "%s wrote its systematic shard at 0x%0h", jobs[j].describe(), addr));
        return;
      end
    end
    foreach (completed[i]) begin
      if (completed[i].prediction.out_mask.exists(addr >> 6)) begin
        ev_tb_log::error(name, $sformatf(
                         "write at 0x%0h into %s after its record (%0s)",
                         addr,
                         completed[i].describe(),
                         completed[i].seen_status.name()
                         ));
        return;
      end
    end
    ev_tb_log::error(name, $sformatf("write at 0x%0h is outside every live buffer", addr));
  endfunction

  protected function ev_pkg::cpl_t read_record(int unsigned slot);
    ev_pkg::cpl_t record;
    longint unsigned addr = cq_base + ev_pkg::CplBytes * slot;
    for (int i = 0; i < ev_pkg::CplBytes; i++) record[i*8+:8] = mem.read_byte(addr + i);
    return record;
  endfunction

  protected function void record_landed(int unsigned slot, longint unsigned cycle);
    ev_pkg::cpl_t record = read_record(slot);
    ev_job job;
    records++;

    if (slot != cq_prod) begin
      ev_tb_log::error(name, $sformatf(
                       "record written to slot %0d, the producer is at %0d", slot, cq_prod));
    end
    if ((cq_prod + 1) % cq_entries == cq_cons) begin
      ev_tb_log::error(name, $sformatf(
                       "record written to slot %0d while the ring is full (cons %0d)", slot, cq_cons
                       ));
    end
    if (record.flags[RecordPhaseBit] != cq_phase) begin
      ev_tb_log::error(name, $sformatf(
                       "record in slot %0d has phase %0d, expected %0d",
                       slot,
                       record.flags[RecordPhaseBit],
                       cq_phase
                       ));
    end
    cq_prod = (slot + 1) % cq_entries;
    if (cq_prod == 0) cq_phase = !cq_phase;

    if (record.queue >= ev_pkg::NumQueues) begin
      ev_tb_log::error(name, $sformatf("record in slot %0d names queue %0d", slot, record.queue));
      return;
    end
    record_queues.push_back(record.queue);
    if (pending[record.queue].size() == 0) begin
      ev_tb_log::error(name, $sformatf(
                       "record for queue %0d slot %0d tag 0x%0h with no job pending (duplicate?)",
                       record.queue,
                       record.ring_index,
                       record.tag
                       ));
      return;
    end
    job = pending[record.queue][0];
    if (record.ring_index != 16'(job.ring_index)) begin
      int found = -1;
      ev_tb_log::error(name, $sformatf(
                       "record for queue %0d names slot %0d, the next job in order is %s",
                       record.queue,
                       record.ring_index,
                       job.describe()
                       ));
      foreach (pending[record.queue][i]) begin
        if (found < 0 && 16'(pending[record.queue][i].ring_index) == record.ring_index) found = i;
      end
      if (found < 0) return;
      job = pending[record.queue][found];
      pending[record.queue].delete(found);
    end else begin
      void'(pending[record.queue].pop_front());
    end
    job.record = record;
    job.record_cycle = cycle;
    job.seen_status = ev_pkg::cpl_status_e'(record.status);
    job.done = 1;
    completed.push_back(job);
    check_record_order(job);
    check_record(job, record);
  endfunction

  protected function bit error_range_hits(longint unsigned addr, longint unsigned bytes,
                                          bit is_write);
    foreach (mem.error_ranges[i]) begin
      if ((is_write ? mem.error_ranges[i].on_write : mem.error_ranges[i].on_read) &&
          addr <= mem.error_ranges[i].limit && addr + bytes - 1 >= mem.error_ranges[i].base) begin
        return 1;
      end
    end
    return 0;
  endfunction

  protected function void check_record(ev_job job, ev_pkg::cpl_t record);
    ev_job_expect prediction = job.prediction;
    ev_pkg::cpl_status_e seen = ev_pkg::cpl_status_e'(record.status);
    string who = job.describe();
    bit stopped;

    ev_tb_log::debug(name, $sformatf(
                     "%s completed %s at cycle %0d", who, seen.name(), job.record_cycle));
    if (!prediction.allows(seen)) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s completed with %s, expected %s", who, seen.name(), prediction.status.name()));
    end
    if (record.tag != ((seen == ev_pkg::CplFetchError) ? 32'h0 : job.tag)) begin
      ev_tb_log::error(name, $sformatf("%s record tag 0x%08h", who, record.tag));
    end
    if (record.flags[6:2] != 0 || record.reserved != 0) begin
      ev_tb_log::error(name, $sformatf("%s record has reserved bits set", who));
    end

    // DATA_WRITTEN is set when the job issued a shard write burst, and a shard
    // write error implies one
    if (record.flags[RecordDataWrittenBit] != job.shard_write_issued) begin
      ev_tb_log::error(name, $sformatf(
                       "%s DATA_WRITTEN is %0d, shard write bursts issued: %0d",
                       who,
                       record.flags[RecordDataWrittenBit],
                       job.shard_write_issued
                       ));
    end else if (seen == ev_pkg::CplWriteError && !record.flags[RecordDataWrittenBit]) begin
      ev_tb_log::error(name, $sformatf("%s WRITE_ERROR without DATA_WRITTEN", who));
    end
    if (job.wrong_bytes != 0) begin
      ev_tb_log::error(name, $sformatf("%s wrote %0d wrong bytes", who, job.wrong_bytes));
    end
    if (job.status_first_cycle != 0 && job.status_first_cycle < job.last_write_cycle) begin
      ev_tb_log::error(name, $sformatf("%s wrote its status array before its last shard write", who
                       ));
    end

    stopped = seen inside {ev_pkg::CplReadError, ev_pkg::CplWriteError, ev_pkg::CplAborted};
    case (seen)
      ev_pkg::CplInvalid, ev_pkg::CplFetchError: begin
        if (record.bad_count != 0 || record.error_index != ErrorIndexNone || record.solves != 0 ||
            record.flags[RecordUnlocatedBit] || record.flags[RecordDataWrittenBit]) begin
          ev_tb_log::error(name, $sformatf(
                           "%s %s record fields: bad %0d error 0x%0h solves %0d flags 0x%0h",
                           who,
                           seen.name(),
                           record.bad_count,
                           record.error_index,
                           record.solves,
                           record.flags
                           ));
        end
        if (job.written_bytes != 0 || job.status_written) begin
          ev_tb_log::error(name, $sformatf("%s wrote data though it completed %s", who, seen.name()
                           ));
        end
        if (seen == ev_pkg::CplFetchError && job.started) begin
          ev_tb_log::error(name, $sformatf("%s read its inputs though its fetch failed", who));
        end
        if (seen == ev_pkg::CplInvalid && job.started && !prediction.read_lines.exists(
                job.ptr_list_addr >> 6
            )) begin
          ev_tb_log::error(name, $sformatf("%s moved data though it is INVALID", who));
        end
      end
      ev_pkg::CplReadError, ev_pkg::CplWriteError: check_error_record(job, record, seen);
      ev_pkg::CplAborted: begin
        if (record.error_index != ErrorIndexNone) begin
          ev_tb_log::error(name, $sformatf(
                           "%s ABORTED with error index 0x%0h", who, record.error_index));
        end
        if (job.status_written)
          ev_tb_log::error(name, $sformatf("%s ABORTED but wrote its status array", who));
        // Zero when the job stopped before its pointer list was counted
        if (job.opcode == ev_pkg::OpRecover && record.bad_count != 0 &&
            record.bad_count != prediction.bad_count) begin
          ev_tb_log::error(name, $sformatf(
                           "%s ABORTED with bad-shard count %0d, the list marks %0d",
                           who,
                           record.bad_count,
                           prediction.bad_count
                           ));
        end
      end
      default: begin
        if (seen == prediction.status) check_finished(job, record);
      end
    endcase

    if (stopped && seen != ev_pkg::CplAborted) check_status_array(job, seen, record);
    if (stopped && record.error_index != ErrorIndexPointerList)
      check_stop_counts(job, record, seen);
    if (stopped) check_kept_bytes(job);
    if (repair_shards_written.exists(job)) repair_shards_written.delete(job);
    if (strobed_ok.exists(job)) strobed_ok.delete(job);
    if (strobed_refused.exists(job)) strobed_refused.delete(job);
  endfunction

  // A stopped job leaves what it wrote: every output byte taken with OKAY still
  // holds the predicted value when the record lands
  protected function void check_kept_bytes(ev_job job);
    longint unsigned changed = 0;
    longint unsigned first = 0;
    if (!strobed_ok.exists(job)) return;
    foreach (strobed_ok[job][line]) begin
      ev_strb_t mask = strobed_ok[job][line];
      ev_line_t stored;
      if (!job.prediction.out_mask.exists(line)) continue;
      mask &= job.prediction.out_mask[line];
      if (mask == '0) continue;
      stored = mem.get_line(line);
      for (int unsigned lane = 0; lane < 64; lane++) begin
        if (mask[lane] && stored[lane*8+:8] != job.prediction.out_data[line][lane*8+:8]) begin
          if (changed == 0) first = (line << 6) + lane;
          changed++;
        end
      end
    end
    if (changed != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s %s: %0d bytes that it wrote no longer hold their value, the first at 0x%0h",
                       job.describe(),
                       job.seen_status.name(),
                       changed,
                       first
                       ));
    end
  endfunction

  // Every byte of the status array must come in a strobed beat of the job, taken or refused
  protected function void check_status_strobes(ev_job job);
    longint unsigned missing = 0;
    longint unsigned first = 0;
    for (longint unsigned addr = job.status_addr; addr < job.status_addr + job.n; addr++) begin
      ev_strb_t strobes = strobes_of(job, addr >> 6, 1) | strobes_of(job, addr >> 6, 0);
      if (!strobes[addr%64]) begin
        if (missing == 0) first = addr;
        missing++;
      end
    end
    if (missing != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s %s left %0d of its %0d status bytes unwritten, the first at 0x%0h",
                       job.describe(),
                       job.seen_status.name(),
                       missing,
                       job.n,
                       first
                       ));
    end
  endfunction

  // Bad-shard count and solves of a job stopped by an error or an abort, as they
  // stood at the stop. B and the suspects only grow and the solves only add up, so
  // each lies between what the bus has shown and the model's run of the whole job.
  protected function void check_stop_counts(ev_job job, ev_pkg::cpl_t record,
                                            ev_pkg::cpl_status_e seen);
    ev_job_expect prediction = job.prediction;
    string who = $sformatf("%s %s", job.describe(), seen.name());
    int unsigned marked = 0;
    int unsigned least = 0;
    int unsigned most = prediction.bad_count;
    int unsigned located;

    // ENCODE and DELTA count no shards, and only REPAIR and VERIFY solve
    if (job.opcode != ev_pkg::OpRepair && job.opcode != ev_pkg::OpVerify) begin
      if (record.solves != 0) begin
        ev_tb_log::error(name, $sformatf("%s with %0d solves", who, record.solves));
      end
      if (job.opcode != ev_pkg::OpRecover && record.bad_count != 0) begin
        ev_tb_log::error(name, $sformatf("%s with bad-shard count %0d", who, record.bad_count));
      end
      return;
    end

    // B holds the marked shards once the list is counted, and every shard that
    // was written. An abort before the count leaves it at zero.
    if (job.opcode == ev_pkg::OpRepair) begin
      foreach (prediction.erased[i]) marked += prediction.erased[i];
      least = marked;
      if (repair_shards_written.exists(job)) begin
        bit written[int unsigned] = repair_shards_written[job];
        foreach (written[i]) if (i >= prediction.erased.size() || !prediction.erased[i]) least++;
      end
      if (most < marked) most = marked;
    end
    if (seen == ev_pkg::CplAborted && record.bad_count == 0 && least == marked) least = 0;
    if (record.bad_count < least || record.bad_count > most) begin
      ev_tb_log::error(name, $sformatf(
                       "%s with bad-shard count %0d, the stop allows %0d to %0d",
                       who,
                       record.bad_count,
                       least,
                       most
                       ));
    end

    // A located shard needs a solve
    located = (record.bad_count > marked) ? record.bad_count - marked : 0;
    if (record.solves > prediction.solves || (located != 0 && record.solves == 0)) begin
      ev_tb_log::error(name, $sformatf(
                       "%s with %0d solves and %0d located, the whole job takes %0d solves",
                       who,
                       record.solves,
                       located,
                       prediction.solves
                       ));
    end
  endfunction

  protected function void check_error_record(ev_job job, ev_pkg::cpl_t record,
                                             ev_pkg::cpl_status_e seen);
    string who = job.describe();
    bit is_write = seen == ev_pkg::CplWriteError;
    int unsigned index = record.error_index;
    if (index == ErrorIndexPointerList && !is_write) begin
      if (!error_range_hits(job.ptr_list_addr, 8 * job.n, 0)) begin
        ev_tb_log::error(name, $sformatf(
                         "%s reports a pointer-list error that was not injected", who));
      end
      if (job.status_written)
        ev_tb_log::error(name, $sformatf("%s wrote a status array after a pointer-list error", who
                         ));
      return;
    end
    if (job.status_enabled() && !job.status_written) begin
      ev_tb_log::error(name, $sformatf("%s %s without its status array", who, seen.name()));
    end else if (job.status_enabled()) begin
      check_status_strobes(job);
    end
    if (job.opcode == ev_pkg::OpRecover && record.bad_count != job.prediction.bad_count) begin
      ev_tb_log::error(name, $sformatf(
                       "%s %s bad-shard count %0d, expected %0d",
                       who,
                       seen.name(),
                       record.bad_count,
                       job.prediction.bad_count
                       ));
    end
    if (index == ErrorIndexDeltaData && !is_write) begin
      if (!error_range_hits(job.delta_addr, job.shard_bytes, 0)) begin
        ev_tb_log::error(name, $sformatf("%s reports a new-data error that was not injected", who));
      end
      return;
    end
    if (index >= job.n) begin
      ev_tb_log::error(name, $sformatf("%s %s with error index 0x%0h", who, seen.name(), index));
      return;
    end
    if (!error_range_hits(job.shard_addr[index], job.shard_bytes, is_write)) begin
      ev_tb_log::error(name, $sformatf(
                       "%s %s names shard %0d, which has no injected error", who, seen.name(), index
                       ));
    end
    if (is_write && !job.prediction.output_shard[index]) begin
      ev_tb_log::error(name, $sformatf(
                       "%s WRITE_ERROR names shard %0d, which it does not write", who, index));
    end
  endfunction

  // The status array after an error: the named shard carries its code, others
  // may carry one only if their own transfers can fail. A stopped VERIFY keeps
  // LOCATED for the suspects it had found, which are as many as its record counts.
  protected function void check_status_array(ev_job job, ev_pkg::cpl_status_e seen,
                                             ev_pkg::cpl_t record);
    byte unsigned code;
    bit [15:0] error_index = record.error_index;
    int unsigned located = 0;
    int unsigned hidden = 0;
    int unsigned in_set = 0;
    int unsigned read_errors = 0;
    if (!job.status_enabled() || error_index == ErrorIndexPointerList) return;
    for (int unsigned i = 0; i < job.n; i++) begin
      code = mem.read_byte(job.status_addr + i);
      if (code inside {ev_pkg::ShardUnrecovered, ev_pkg::ShardWriteError}) in_set++;
      if (code == ev_pkg::ShardReadError) read_errors++;
      // An error code hides whether a VERIFY suspect had been found
      if ((i == error_index || code inside {ev_pkg::ShardReadError, ev_pkg::ShardWriteError}) &&
          job.opcode == ev_pkg::OpVerify && job.prediction.status_bytes[i] == ev_pkg::ShardLocated) begin
        hidden++;
      end
      if (i == error_index) begin
        bit [7:0] wanted = (seen == ev_pkg::CplReadError) ? ev_pkg::ShardReadError : ev_pkg::ShardWriteError;
        if (code != wanted) begin
          ev_tb_log::error(
              name, $sformatf(
              "%s status byte %0d is %0d, expected %0d", job.describe(), i, code, wanted));
        end
      end else if (code == ev_pkg::ShardReadError || code == ev_pkg::ShardWriteError) begin
        if (!error_range_hits(
                job.shard_addr[i], job.shard_bytes, code == ev_pkg::ShardWriteError
            )) begin
          ev_tb_log::error(
              name, $sformatf(
              "%s status byte %0d is %0d without an injected error", job.describe(), i, code));
        end
      end else if (job.opcode == ev_pkg::OpVerify) begin
        if (code == ev_pkg::ShardLocated && job.prediction.status_bytes[i] == ev_pkg::ShardLocated) begin
          located++;
        end else if (code != ev_pkg::ShardOk) begin
          ev_tb_log::error(name, $sformatf(
                           "%s status byte %0d is %0d, the model's suspects are LOCATED and the rest OK",
                           job.describe(),
                           i,
                           code
                           ));
        end
      end else if (job.prediction.status_bytes[i] inside {ev_pkg::ShardErased, ev_pkg::ShardLocated,
                                                          ev_pkg::ShardUnrecovered}) begin
        // A stripe that stopped recovered none of its bad shards
        if (code != ev_pkg::ShardUnrecovered) begin
          ev_tb_log::error(
              name, $sformatf(
              "%s status byte %0d is %0d, expected UNRECOVERED", job.describe(), i, code));
        end
      end else if (code != job.prediction.status_bytes[i]) begin
        ev_tb_log::error(name, $sformatf(
                         "%s status byte %0d is %0d, expected %0d",
                         job.describe(),
                         i,
                         code,
                         job.prediction.status_bytes[i]
                         ));
      end
    end
    if (job.opcode == ev_pkg::OpVerify &&
        (record.bad_count < located || record.bad_count > located + hidden)) begin
      ev_tb_log::error(name, $sformatf(
                       "%s %s with %0d suspects, its status array marks %0d LOCATED",
                       job.describe(),
                       seen.name(),
                       record.bad_count,
                       located
                       ));
    end

    // A REPAIR's count is the size of B, which the array marks. Only its shards are
    // written, and a shard refused on read may or may not have been in B.
    if (job.opcode == ev_pkg::OpRepair &&
        (record.bad_count < in_set || record.bad_count > in_set + read_errors)) begin
      ev_tb_log::error(name, $sformatf(
                       "%s %s with bad-shard count %0d, its status array marks %0d of B and %0d READ_ERROR",
                       job.describe(),
                       seen.name(),
                       record.bad_count,
                       in_set,
                       read_errors
                       ));
    end
  endfunction

  // Whether every byte of column p of an output shard was taken with OKAY
  protected function bit column_written(ev_job job, int unsigned list_index, int unsigned p);
    int unsigned bytes = model.symbol_bytes();
    for (int unsigned b = 0; b < bytes; b++) begin
      longint unsigned addr = job.shard_addr[list_index] + bytes * p + b;
      ev_strb_t strobes = strobes_of(job, addr >> 6, 1);
      if (!strobes[addr%64]) return 0;
    end
    return 1;
  endfunction

  // Where the unwritten output bytes sit, shard by shard in columns, for the report
  protected function void report_unwritten(ev_job job, longint unsigned unwritten,
                                           longint unsigned first_unwritten);
    ev_job_expect prediction = job.prediction;
    int unsigned shards = 0;
    string tile_text = (prediction.failed_tile >= 0) ? $sformatf(
        ", its check failed in tile %0d", prediction.failed_tile
    ) : "";
    ev_tb_log::error(name, $sformatf(
                     "%s %s never wrote %0d of its output bytes, the first at 0x%0h (tiles of %0d columns%s)",
                     job.describe(),
                     job.seen_status.name(),
                     unwritten,
                     first_unwritten,
                     prediction.tile_columns,
                     tile_text
                     ));
    foreach (prediction.first_column[i]) begin
      int first_gap = -1;
      int last_gap = -1;
      int gaps = 0;
      if (!prediction.output_shard[i]) continue;
      for (int p = prediction.first_column[i]; p < prediction.last_column[i]; p++) begin
        if (column_written(job, i, p)) continue;
        if (first_gap < 0) first_gap = p;
        last_gap = p;
        gaps++;
      end
      if (gaps == 0) continue;
      if (shards++ == 4) break;
      ev_tb_log::info(name, $sformatf(
                      "%s shard %0d: %0d of columns %0d to %0d unwritten, from %0d to %0d",
                      job.describe(),
                      i,
                      gaps,
                      prediction.first_column[i],
                      prediction.last_column[i] - 1,
                      first_gap,
                      last_gap
                      ));
    end
  endfunction

  // A job that ran to its end: record fields, every output byte in memory,
  // the status array, and the codeword check. A FAILED job has written every
  // column of the tiles before its failing one and nothing from that tile on, because
  // an abort or an error response in its drain would have replaced FAILED.
  protected function void check_finished(ev_job job, ev_pkg::cpl_t record);
    ev_job_expect prediction = job.prediction;
    string who = job.describe();
    int unsigned missing = 0;
    longint unsigned unwritten = 0;
    longint unsigned first_unwritten = 0;
    int codeword_columns = prediction.codeword_columns;

    if (record.error_index != ErrorIndexNone) begin
      ev_tb_log::error(name, $sformatf(
                       "%s error index 0x%0h on %s", who, record.error_index, job.seen_status.name()
                       ));
    end
    if (prediction.check_bad_count && record.bad_count != prediction.bad_count) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s bad-shard count %0d, expected %0d", who, record.bad_count, prediction.bad_count));
    end
    if (prediction.check_solves && record.solves != prediction.solves) begin
      ev_tb_log::error(name, $sformatf(
                       "%s solves %0d, expected %0d", who, record.solves, prediction.solves));
    end
    if (prediction.check_unlocated && record.flags[RecordUnlocatedBit] != prediction.unlocated) begin
      ev_tb_log::error(name, $sformatf(
                       "%s UNLOCATED %0d, expected %0d",
                       who,
                       record.flags[RecordUnlocatedBit],
                       prediction.unlocated
                       ));
    end
    if (prediction.check_data_written &&
        record.flags[RecordDataWrittenBit] != prediction.data_written) begin
      ev_tb_log::error(name, $sformatf(
                       "%s DATA_WRITTEN %0d, expected %0d",
                       who,
                       record.flags[RecordDataWrittenBit],
                       prediction.data_written
                       ));
    end

    // Every output byte must have come in a strobed beat of the job that memory
    // took, and be in memory now
    foreach (prediction.out_mask[line]) begin
      ev_line_t stored = mem.get_line(line);
      ev_strb_t needed = prediction.out_mask[line] & ~strobes_of(job, line, 1);
      for (int lane = 0; lane < 64; lane++) begin
        if (needed[lane]) begin
          if (unwritten == 0) first_unwritten = (line << 6) + lane;
          unwritten++;
        end
        if (prediction.out_mask[line][lane]) begin
          checked_bytes++;
          if (stored[lane*8+:8] != prediction.out_data[line][lane*8+:8]) missing++;
        end
      end
    end
    if (unwritten != 0) report_unwritten(job, unwritten, first_unwritten);
    if (missing != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s left %0d output bytes different from the model", who, missing));
    end

    if (job.status_enabled()) check_status_strobes(job);
    if (job.status_enabled() && prediction.check_status_array) begin
      for (int unsigned i = 0; i < job.n; i++) begin
        byte unsigned code = mem.read_byte(job.status_addr + i);
        if (code != prediction.status_bytes[i]) begin
          ev_tb_log::error(
              name, $sformatf(
              "%s status byte %0d is %0d, expected %0d", who, i, code, prediction.status_bytes[i]));
          break;
        end
      end
    end else if (!job.status_enabled() && job.status_written) begin
      ev_tb_log::error(name, $sformatf("%s wrote a status array without STATUS_EN", who));
    end

    // A failed REPAIR is read back only over the tiles that it wrote
    if (codeword_check && job.shard_write_issued &&
        job.seen_status inside {ev_pkg::CplOk, ev_pkg::CplFailed}) begin
      int first_bad;
      int unsigned bad = model.count_bad_columns(job, first_bad, codeword_columns);
      stripes_checked++;
      if (bad != 0) begin
        ev_tb_log::error(
            name, $sformatf(
            "%s left %0d columns that are not codewords, the first is %0d", who, bad, first_bad));
      end
    end
  endfunction

  // The acknowledgement of an abort of this queue was seen at this cycle
  function void abort_acknowledged(int unsigned queue, longint unsigned cycle);
    abort_ack_cycle[queue] = cycle;
    foreach (pending[queue][i]) begin
      if (pending[queue][i].started) begin
        ev_tb_log::error(name, $sformatf(
                         "%s moved data but has no record at the abort acknowledgement",
                         pending[queue][i].describe()
                         ));
      end
    end
  endfunction

  // Every job submitted must have completed, except those a test leaves in a ring
  function void final_check();
    foreach (pending[q]) begin
      foreach (pending[q][i]) begin
        if (!pending[q][i].may_stay) begin
          ev_tb_log::error(name, $sformatf("%s never completed", pending[q][i].describe()));
        end
      end
    end
  endfunction
endclass
