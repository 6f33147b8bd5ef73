// Write bursts: one destination per burst, and the burst statistics of shard writes

typedef enum int {
  WriteShard,
  WriteStatus,
  WriteRecord,
  WriteStray
} ev_write_kind_e;

// One write burst into a shard, as the tests read it back
class ev_shard_burst;
  ev_job job;
  int unsigned shard;
  int unsigned first_byte;
  int unsigned beats;
  longint unsigned aw_cycle;
  longint unsigned first_beat_cycle;
  longint unsigned last_beat_cycle;
endclass

// Every write burst must land in exactly one buffer: one output shard of a job
// (its strobed bytes inside that shard), one job's status array, or one
// completion record. The buffers come from the descriptors, and the job that
// owns one must be able to run when the burst's address is taken. We follow
// the host interface's ordering for that. One job runs at a time and ends only
// when every transfer it issued is complete, and the next dispatch waits for
// the previous record's B response, so at most two jobs without a record in
// memory have been dispatched, each queue's in ring order. A transfer is
// charged to a job only when no other job that could be running may own it,
// so a read of a line that a queued job shares with the running one proves
// nothing. Reads are held to the same order line by line: a read burst with a
// line that only jobs unable to run may read is flagged, and so is one that no
// single job may read whole. The byte values are the scoreboard's business.
class ev_write_check;
  string name = "write_check";
  int unsigned report_limit = 8;

  // Bursts by destination and length in beats
  longint unsigned length_count[int][int unsigned];
  longint unsigned violations;

  // Shard bursts kept for the tests that measure write-out
  bit keep_bursts;
  ev_shard_burst shard_bursts[$];

  // A check of the checker can announce the faults it plants, and reads back
  // what was caught
  int unsigned expected_faults;
  string caught_faults[$];

  // Output shards of every job the scoreboard has seen, by line: job slot and
  // list index packed as slot * 65536 + index
  protected ev_job jobs[$];
  protected int unsigned line_owners[longint unsigned][$];

  // Index that stands for the status array among a job's buffers
  localparam int unsigned StatusArray = 32'hFFFF_FFFF;

  // Dispatch as the traffic shows it: the cycle of each job's first transfer
  // that only it can own, its transfers still open, and the owner of each
  protected longint unsigned dispatch_cycle[ev_job];
  protected int unsigned open_transfers[ev_job];
  protected ev_job transfer_owner[ev_axi_burst];

  // Jobs that could be running when each write burst's address was taken
  protected ev_job could_run[ev_axi_burst][$];

  function void add_job(ev_job job);
    int unsigned slot = jobs.size();
    jobs.push_back(job);
    if (job.prediction == null) return;
    foreach (job.prediction.output_shard[i]) begin
      longint unsigned first;
      longint unsigned last;
      if (!job.prediction.output_shard[i] || job.shard_bytes == 0) continue;
      first = job.shard_addr[i] >> 6;
      last  = (job.shard_addr[i] + job.shard_bytes - 1) >> 6;
      for (longint unsigned line = first; line <= last; line++) begin
        line_owners[line].push_back(slot * 65536 + i);
      end
    end
  endfunction

  function void clear_stats();
    length_count.delete();
    shard_bursts.delete();
  endfunction

  function real mean_length(ev_write_kind_e kind);
    longint unsigned bursts = 0;
    longint unsigned beats = 0;
    longint unsigned counts[int unsigned];
    if (!length_count.exists(int'(kind))) return 0.0;
    counts = length_count[int'(kind)];
    foreach (counts[length]) begin
      bursts += counts[length];
      beats += length * counts[length];
    end
    return (bursts == 0) ? 0.0 : real'(beats) / real'(bursts);
  endfunction

  function string length_text(ev_write_kind_e kind);
    string text = "";
    longint unsigned counts[int unsigned];
    if (!length_count.exists(int'(kind))) return " none";
    counts = length_count[int'(kind)];
    foreach (counts[length]) text = {text, $sformatf(" %0d:%0d", length, counts[length])};
    return text;
  endfunction

  protected function void violation(string message);
    violations++;
    if (expected_faults != 0) begin
      expected_faults--;
      caught_faults.push_back(message);
      ev_tb_log::info(name, {"expected fault caught: ", message});
      return;
    end
    if (violations <= report_limit) ev_tb_log::error(name, message);
  endfunction

  // Reset drops every transfer in flight without its completion
  function void on_reset();
    open_transfers.delete();
    transfer_owner.delete();
    could_run.delete();
  endfunction

  protected function bit seen(ev_job job);
    return dispatch_cycle.exists(job);
  endfunction

  protected function bit busy(ev_job job);
    return open_transfers.exists(job) && open_transfers[job] != 0;
  endfunction

  // The live job seen last, or null
  protected function ev_job latest(const ref ev_job live[$]);
    ev_job found;
    foreach (live[j]) begin
      if (seen(live[j]) && (found == null || dispatch_cycle[live[j]] > dispatch_cycle[found])) begin
        found = live[j];
      end
    end
    return found;
  endfunction

  // Live jobs that could be running now. A job with a transfer open has not
  // ended, so it is the running one. Otherwise a job can run unless a job seen
  // after it has started, or its dispatch would leave more than two jobs
  // dispatched without a record in memory: every job seen, the job itself, and
  // those ahead of them in their rings. Live jobs come queue by queue in ring
  // order.
  function void running_candidates(const ref ev_job live[$], ref ev_job candidates[$]);
    ev_job last = latest(live);
    int position[$];
    int deepest[int];
    int next_position[int];
    int unsigned dispatched = 0;
    candidates.delete();
    foreach (live[j]) if (busy(live[j])) candidates.push_back(live[j]);
    if (candidates.size() != 0) return;

    foreach (live[j]) begin
      int queue = live[j].queue;
      if (!next_position.exists(queue)) next_position[queue] = 0;
      position.push_back(next_position[queue]);
      if (seen(live[j])) deepest[queue] = next_position[queue];
      next_position[queue]++;
    end
    foreach (deepest[queue]) dispatched += deepest[queue] + 1;

    foreach (live[j]) begin
      int queue = live[j].queue;
      int unsigned with_job = dispatched;
      if (seen(live[j]) && live[j] != last) continue;
      if (!deepest.exists(queue)) with_job += position[j] + 1;
      else if (position[j] > deepest[queue]) with_job += position[j] - deepest[queue];
      if (with_job <= 2) candidates.push_back(live[j]);
    end
  endfunction

  protected function void charge(ev_axi_burst burst, ev_job owner);
    transfer_owner[burst] = owner;
    if (!open_transfers.exists(owner)) open_transfers[owner] = 0;
    open_transfers[owner]++;
    if (!seen(owner)) dispatch_cycle[owner] = burst.accept_cycle;
  endfunction

  protected static function bit contains(const ref ev_job list[$], input ev_job job);
    foreach (list[i]) if (list[i] == job) return 1;
    return 0;
  endfunction

  protected static function bit reads_line(ev_job job, longint unsigned line);
    return job.prediction != null && job.prediction.read_lines.exists(line);
  endfunction

  protected static function bit reads_burst(ev_job job, ev_axi_burst burst);
    longint unsigned first = burst.ax.addr >> 6;
    for (longint unsigned line = first; line <= first + burst.ax.len; line++) begin
      if (!reads_line(job, line)) return 0;
    end
    return 1;
  endfunction

  // Read burst taken. Only descriptors are fetched ahead of dispatch, so every
  // line of it must be one that a job able to run may read. A line that no
  // live job may read is the scoreboard's to report. The burst is one job's
  // transfer, so it is charged to the one job that could be running and may
  // read all of it, and returned, or null when there is no such job.
  function ev_job read_accepted(ev_axi_burst burst, const ref ev_job live[$]);
    ev_job candidates[$];
    ev_job owner;
    int unsigned owners = 0;
    longint unsigned first = burst.ax.addr >> 6;
    bit every_line_read = 1;
    running_candidates(live, candidates);

    // Each line on its own
    for (longint unsigned line = first; line <= first + burst.ax.len; line++) begin
      ev_job reader = null;
      bit runnable = 0;
      foreach (live[j]) begin
        if (!reads_line(live[j], line)) continue;
        if (reader == null) reader = live[j];
        if (contains(candidates, live[j])) runnable = 1;
      end
      if (reader == null) every_line_read = 0;
      if (reader != null && !runnable) begin
        report_not_running($sformatf(
                           "read burst at 0x%0h (%0d beats) reads line 0x%0h of %s",
                           burst.ax.addr,
                           int'(burst.ax.len) + 1,
                           line << 6,
                           reader.describe()
                           ), reader, live, candidates);
        return null;
      end
    end

    foreach (candidates[c]) begin
      if (reads_burst(candidates[c], burst)) begin
        owner = candidates[c];
        owners++;
      end
    end
    if (owners == 1) begin
      charge(burst, owner);
      return owner;
    end

    // Every line is a runnable job's, but no one job may read them all
    if (owners == 0 && every_line_read) begin
      violation($sformatf(
                "read burst at 0x%0h (%0d beats) runs over the inputs of several jobs, none of which may read all of it",
                burst.ax.addr,
                int'(burst.ax.len) + 1
                ));
    end
    return null;
  endfunction

  // Live jobs whose output shard or status array holds the byte
  protected function void holders(longint unsigned addr, const ref ev_job live[$],
                                  ref ev_job found[$], ref int unsigned shard[$]);
    found.delete();
    shard.delete();
    if (line_owners.exists(addr >> 6)) begin
      foreach (line_owners[addr>>6][k]) begin
        ev_job job = jobs[line_owners[addr>>6][k]/65536];
        int unsigned index = line_owners[addr>>6][k] % 65536;
        if (addr < job.shard_addr[index] || addr >= job.shard_addr[index] + job.shard_bytes)
          continue;
        if (!contains(live, job)) continue;
        found.push_back(job);
        shard.push_back(index);
      end
    end
    foreach (live[j]) begin
      if (live[j].status_enabled() && addr >= live[j].status_addr &&
          addr < live[j].status_addr + live[j].n) begin
        found.push_back(live[j]);
        shard.push_back(StatusArray);
      end
    end
  endfunction

  // Write burst taken: which jobs could run now, and the burst charged to the
  // one of them whose buffer holds its address
  function void write_accepted(ev_axi_burst burst, const ref ev_job live[$]);
    ev_job candidates[$];
    ev_job found[$];
    int unsigned shard[$];
    ev_job owner;
    int unsigned owners = 0;
    running_candidates(live, candidates);
    could_run[burst] = candidates;
    holders(burst.ax.addr, live, found, shard);
    foreach (found[i]) begin
      if (contains(candidates, found[i]) && found[i] != owner) begin
        owner = found[i];
        owners++;
      end
    end
    if (owners == 1) charge(burst, owner);
  endfunction

  function void transfer_done(ev_axi_burst burst);
    if (!transfer_owner.exists(burst)) return;
    open_transfers[transfer_owner[burst]]--;
    transfer_owner.delete(burst);
  endfunction

  // A transfer of a job that could not run: one seen before the latest has
  // ended, any other is queued behind the running one
  protected function void report_not_running(
      string transfer, ev_job owner, const ref ev_job live[$], const ref ev_job candidates[$]);
    ev_job last = latest(live);
    ev_job running = last;
    foreach (candidates[c]) if (busy(candidates[c])) running = candidates[c];
    if (seen(owner) && last != null && last != owner) begin
      violation($sformatf("%s after %s started", transfer, last.describe()));
    end else begin
      violation($sformatf(
                "%s, a job queued behind %s",
                transfer,
                (running == null) ? "no running job" : running.describe()
                ));
    end
  endfunction

  // Classifies the burst by its first strobed byte, then holds every other
  // strobed byte to the same buffer
  function void check_burst(ev_axi_burst burst, const ref ev_axi_wbeat beats[$],
                            const ref ev_job live[$], input longint unsigned cq_base,
                            input int unsigned cq_entries);
    longint unsigned base_line = burst.ax.addr >> 6;
    longint unsigned first_addr = 0;
    longint unsigned low = 0;
    longint unsigned high = 0;
    bit found = 0;
    ev_write_kind_e kind = WriteStray;
    ev_job owner;
    ev_job candidates[$];
    ev_job held[$];
    int unsigned held_shard[$];
    int unsigned shard;
    int unsigned length = int'(burst.ax.len) + 1;
    longint unsigned outside = 0;
    longint unsigned outside_addr = 0;
    bit can_run = 0;
    string where;

    if (could_run.exists(burst)) begin
      candidates = could_run[burst];
      could_run.delete(burst);
    end else begin
      running_candidates(live, candidates);
    end

    foreach (beats[b]) begin
      for (int unsigned lane = 0; lane < 64; lane++) begin
        if (beats[b].strb[lane] && !found) begin
          first_addr = ((base_line + b) << 6) + lane;
          found = 1;
        end
      end
    end
    if (!found) begin
      violation($sformatf("write burst at 0x%0h (%0d beats) strobes no byte", burst.ax.addr, length
                ));
      return;
    end

    // Destination of the first strobed byte, and its bounds. Of several
    // buffers that hold it, one whose job could run is taken.
    if (first_addr >= cq_base && first_addr < cq_base + ev_pkg::CplBytes * cq_entries) begin
      kind  = WriteRecord;
      low   = cq_base + (first_addr - cq_base) / ev_pkg::CplBytes * ev_pkg::CplBytes;
      high  = low + ev_pkg::CplBytes;
      where = "its completion record";
    end else begin
      holders(first_addr, live, held, held_shard);
      foreach (held[i]) begin
        if (owner == null || (!can_run && contains(candidates, held[i]))) begin
          owner   = held[i];
          shard   = held_shard[i];
          can_run = contains(candidates, held[i]);
        end
      end
      if (owner != null && shard == StatusArray) begin
        kind  = WriteStatus;
        low   = owner.status_addr;
        high  = low + owner.n;
        where = $sformatf("the status array of %s", owner.describe());
      end else if (owner != null) begin
        kind  = WriteShard;
        low   = owner.shard_addr[shard];
        high  = low + owner.shard_bytes;
        where = $sformatf("shard %0d of %s", shard, owner.describe());
      end
    end
    if (!length_count.exists(int'(kind)) || !length_count[int'(kind)].exists(length)) begin
      length_count[int'(kind)][length] = 0;
    end
    length_count[int'(kind)][length]++;
    if (kind == WriteStray) begin
      violation($sformatf(
                "write burst at 0x%0h (%0d beats) starts at 0x%0h, outside every live buffer",
                burst.ax.addr,
                length,
                first_addr
                ));
      return;
    end

    if (kind != WriteRecord && !can_run) begin
      report_not_running($sformatf(
                         "write burst at 0x%0h (%0d beats) into %s", burst.ax.addr, length, where),
                         owner, live, candidates);
    end

    foreach (beats[b]) begin
      for (int unsigned lane = 0; lane < 64; lane++) begin
        longint unsigned addr = ((base_line + b) << 6) + lane;
        if (beats[b].strb[lane] && (addr < low || addr >= high)) begin
          if (outside == 0) outside_addr = addr;
          outside++;
        end
      end
    end
    if (outside != 0) begin
      violation($sformatf(
                "write burst at 0x%0h (%0d beats) into %s strobes %0d bytes outside it, the first at 0x%0h",
                burst.ax.addr,
                length,
                where,
                outside,
                outside_addr
                ));
    end

    if (kind == WriteShard && keep_bursts) begin
      ev_shard_burst kept = new();
      kept.job = owner;
      kept.shard = shard;
      kept.first_byte = first_addr - low;
      kept.beats = length;
      kept.aw_cycle = burst.accept_cycle;
      kept.first_beat_cycle = beats[0].cycle;
      kept.last_beat_cycle = beats[beats.size()-1].cycle;
      shard_bursts.push_back(kept);
    end
  endfunction

  // A made-up job for the self-check: n shards of 128 bytes from base, the
  // listed ones written, reads at read_addr
  static function ev_job self_job(string job_name, int queue, int unsigned n, longint unsigned base,
                                  int unsigned outputs[$], longint unsigned read_addr,
                                  longint unsigned status_addr);
    ev_job job = new(job_name);
    job.queue = queue;
    job.ring_index = 0;
    job.n = 16'(n);
    job.lg_t = 0;
    job.shard_bytes = 128;
    job.status_addr = status_addr;
    job.shard_addr = new[n];
    foreach (job.shard_addr[i]) job.shard_addr[i] = base + 128 * i;
    job.prediction = new();
    job.prediction.output_shard = new[n];
    foreach (outputs[i]) job.prediction.output_shard[outputs[i]] = 1;
    job.prediction.may_read(read_addr, 64);
    return job;
  endfunction

  // The checker on made-up bursts, with a running job, a job queued behind it
  // whose third shard overlaps the running job's, and an earlier job whose
  // record is still on its way. Returns the cases it missed.
  static function int unsigned self_check();
    ev_write_check check = new();
    ev_job running = self_job("running", 1, 4, 64'h1000, '{2, 3}, 64'h6000, 64'h3800);
    ev_job queued = self_job("queued", 2, 4, 64'h2000, '{1, 2}, 64'h7000, 64'h3000);
    ev_job earlier = self_job("earlier", 0, 2, 64'h4000, '{1}, 64'h5000, 64'h3400);
    ev_job live[$];
    int unsigned missed = 0;
    longint unsigned expected = 0;
    // Cases: address, beats, bytes strobed per beat (none, the low four or all), faulty
    longint unsigned case_addr[9] = '{
        64'h1100,
        64'h1140,
        64'h1180,
        64'h1000,
        64'h2080,
        64'h3000,
        64'h4080,
        64'h3800,
        64'h1180
    };
    int unsigned case_beats[9] = '{2, 2, 1, 1, 1, 1, 2, 1, 2};
    int unsigned case_strobed[9] = '{64, 64, 0, 64, 64, 4, 64, 4, 64};
    bit case_faulty[9] = '{0, 1, 1, 1, 1, 1, 1, 0, 0};
    queued.shard_addr[2] = 64'h1100;
    check.report_limit   = 0;
    check.add_job(earlier);
    check.add_job(running);
    check.add_job(queued);
    check.dispatch_cycle[earlier] = 5;
    check.dispatch_cycle[running] = 10;
    live = '{earlier, running, queued};
    foreach (case_addr[c]) begin
      ev_axi_burst burst = new();
      ev_axi_wbeat beats[$];
      burst.ax = '0;
      burst.ax.addr = case_addr[c];
      burst.ax.len = 8'(case_beats[c] - 1);
      for (int unsigned b = 0; b < case_beats[c]; b++) begin
        ev_axi_wbeat beat = new();
        beat.strb = (case_strobed[c] == 64) ? '1 : ev_strb_t'((64'(1) << case_strobed[c]) - 1);
        beat.last = b == case_beats[c] - 1;
        beats.push_back(beat);
      end
      check.check_burst(burst, beats, live, 64'h8000, 2);
      expected += case_faulty[c];
      if (check.violations != expected) begin
        missed++;
        expected = check.violations;
      end
    end
    return missed;
  endfunction
endclass
