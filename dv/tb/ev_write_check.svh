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
// completion record. The buffer must be the running job's, the live job whose
// reads began last, because jobs never overlap: a queued job has not started,
// and an earlier one has ended. The byte values are the scoreboard's business.
class ev_write_check;
  string name = "write_check";
  int unsigned report_limit = 8;

  // Bursts by destination and length in beats
  longint unsigned length_count[int][int unsigned];
  longint unsigned violations;

  // Shard bursts kept for the tests that measure write-out
  bit keep_bursts;
  ev_shard_burst shard_bursts[$];

  // Output shards of every job the scoreboard has seen, by line: job slot and
  // list index packed as slot * 65536 + index
  protected ev_job jobs[$];
  protected int unsigned line_owners[longint unsigned][$];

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
    if (violations <= report_limit) ev_tb_log::error(name, message);
  endfunction

  // A job starts with its first read. Its started flag is no use here, because
  // the scoreboard also sets it when a write burst to its outputs is accepted.
  protected static function bit has_read(ev_job job);
    return job.first_read_cycle != 0;
  endfunction

  // Of two candidate owners, the one whose reads began last; a job that has
  // not started loses to one that has
  protected static function bit started_later(ev_job job, ev_job than);
    if (than == null) return 1;
    if (!has_read(job)) return 0;
    return !has_read(than) || job.first_read_cycle > than.first_read_cycle;
  endfunction

  // Output shard of a live job that holds the byte, or null. When the shards
  // of several live jobs hold it, the latest started job owns it.
  protected function ev_job shard_at(longint unsigned addr, const ref ev_job live[$],
                                     output int unsigned shard);
    int unsigned owners[$];
    ev_job owner;
    shard = 0;
    if (!line_owners.exists(addr >> 6)) return null;
    owners = line_owners[addr>>6];
    foreach (owners[k]) begin
      ev_job job = jobs[owners[k]/65536];
      int unsigned index = owners[k] % 65536;
      if (addr < job.shard_addr[index] || addr >= job.shard_addr[index] + job.shard_bytes) continue;
      foreach (live[j]) begin
        if (live[j] == job && started_later(job, owner)) begin
          owner = job;
          shard = index;
        end
      end
    end
    return owner;
  endfunction

  // The running job: the live job whose reads began last
  protected static function ev_job running_job(const ref ev_job live[$]);
    ev_job running;
    foreach (live[j]) if (has_read(live[j]) && started_later(live[j], running)) running = live[j];
    return running;
  endfunction

  protected function int slot_of(ev_job job);
    foreach (jobs[i]) if (jobs[i] == job) return i;
    return -1;
  endfunction

  // Whether two jobs read a common line. A job whose inputs alias another's is
  // marked started by the other's reads, so its start says nothing.
  protected bit inputs_shared[longint unsigned];

  protected function bit share_inputs(ev_job first, ev_job second);
    longint unsigned key = (longint'(slot_of(first)) << 32) | longint'(slot_of(second));
    bit shared = 0;
    if (first.prediction == null || second.prediction == null) return 0;
    if (!inputs_shared.exists(key)) begin
      foreach (second.prediction.read_lines[line]) begin
        if (first.prediction.read_lines.exists(line)) begin
          shared = 1;
          break;
        end
      end
      inputs_shared[key] = shared;
    end
    return inputs_shared[key];
  endfunction

  // A write into a job other than the running one: one that has not started is
  // queued behind it, one that started earlier has ended
  protected function void check_running(ev_axi_burst burst, int unsigned length, ev_job owner,
                                        string where, const ref ev_job live[$]);
    ev_job running = running_job(live);
    if (!has_read(owner)) begin
      violation($sformatf(
                "write burst at 0x%0h (%0d beats) into %s, a job queued behind %s",
                burst.ax.addr,
                length,
                where,
                (running == null) ? "no running job" : running.describe()
                ));
    end else if (running != owner && running.first_read_cycle > owner.first_read_cycle &&
                 !share_inputs(
            owner, running
        )) begin
      violation($sformatf(
                "write burst at 0x%0h (%0d beats) into %s after %s started",
                burst.ax.addr,
                length,
                where,
                running.describe()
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
    int unsigned shard;
    int unsigned length = int'(burst.ax.len) + 1;
    longint unsigned outside = 0;
    longint unsigned outside_addr = 0;
    string where;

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

    // Destination of the first strobed byte, and its bounds
    if (first_addr >= cq_base && first_addr < cq_base + ev_pkg::CplBytes * cq_entries) begin
      kind  = WriteRecord;
      low   = cq_base + (first_addr - cq_base) / ev_pkg::CplBytes * ev_pkg::CplBytes;
      high  = low + ev_pkg::CplBytes;
      where = "its completion record";
    end else begin
      owner = shard_at(first_addr, live, shard);
      if (owner != null) begin
        kind  = WriteShard;
        low   = owner.shard_addr[shard];
        high  = low + owner.shard_bytes;
        where = $sformatf("shard %0d of %s", shard, owner.describe());
      end else begin
        foreach (live[j]) begin
          if (live[j].status_enabled() && first_addr >= live[j].status_addr &&
              first_addr < live[j].status_addr + live[j].n && started_later(
                  live[j], owner
              )) begin
            kind  = WriteStatus;
            owner = live[j];
            low   = live[j].status_addr;
            high  = low + live[j].n;
            where = $sformatf("the status array of %s", live[j].describe());
          end
        end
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

    if (kind != WriteRecord) check_running(burst, length, owner, where, live);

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
  // listed ones written, reads at read_addr, started at a cycle (0: queued)
  protected static function ev_job self_job(
      string job_name, int unsigned n, longint unsigned base, int unsigned outputs[$],
      longint unsigned read_addr, longint unsigned status_addr, longint unsigned start_cycle);
    ev_job job = new(job_name);
    job.n = 16'(n);
    job.lg_t = 0;
    job.shard_bytes = 128;
    job.status_addr = status_addr;
    job.first_read_cycle = start_cycle;
    job.started = start_cycle != 0;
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
    ev_job running = self_job("running", 4, 64'h1000, '{2, 3}, 64'h6000, 64'h3800, 10);
    ev_job queued = self_job("queued", 4, 64'h2000, '{1, 2}, 64'h7000, 64'h3000, 0);
    ev_job earlier = self_job("earlier", 2, 64'h4000, '{1}, 64'h5000, 64'h3400, 5);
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
