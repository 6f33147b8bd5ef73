// Every write burst the memory accepts, with its cycle and the lines it covers

class ev_write_watch extends ev_mem_listener;
  typedef struct {
    longint unsigned cycle;
    longint unsigned first_line;
    longint unsigned last_line;
  } burst_t;

  burst_t bursts[$];

  virtual function void address_accepted(bit is_write, ev_pkg::axi_ax_t ax, longint unsigned cycle);
    burst_t burst;
    if (!is_write) return;
    burst.cycle = cycle;
    burst.first_line = ax.addr >> 6;
    burst.last_line = (ax.addr >> 6) + ax.len;
    bursts.push_back(burst);
  endfunction

  virtual function void write_beat(longint unsigned line, ev_line_t data, ev_strb_t strb,
                                   logic [1:0] resp, longint unsigned beat_cycle);
  endfunction

  // Bursts accepted at or after a cycle that touch a line of the buffer
  function int unsigned bursts_into(longint unsigned addr, longint unsigned bytes,
                                    longint unsigned from_cycle = 0);
    longint unsigned first = addr >> 6;
    longint unsigned last = (addr + bytes - 1) >> 6;
    int unsigned count = 0;
    if (bytes == 0) return 0;
    foreach (bursts[i]) begin
      if (bursts[i].cycle >= from_cycle && bursts[i].first_line <= last &&
          bursts[i].last_line >= first) begin
        count++;
      end
    end
    return count;
  endfunction

  // Bursts accepted at or after a cycle outside one buffer (the completion ring),
  // and the address of the first of them
  function int unsigned bursts_since(longint unsigned from_cycle, longint unsigned skip_addr,
                                     longint unsigned skip_bytes,
                                     output longint unsigned first_addr);
    longint unsigned skip_first = skip_addr >> 6;
    longint unsigned skip_last = (skip_addr + skip_bytes - 1) >> 6;
    int unsigned count = 0;
    first_addr = 0;
    foreach (bursts[i]) begin
      if (bursts[i].cycle < from_cycle) continue;
      if (skip_bytes != 0 && bursts[i].first_line >= skip_first && bursts[i].last_line <= skip_last) begin
        continue;
      end
      if (count++ == 0) first_addr = bursts[i].first_line << 6;
    end
    return count;
  endfunction

  // Write bursts that touch any shard of the job
  function int unsigned shard_bursts(ev_job job, longint unsigned from_cycle = 0);
    int unsigned count = 0;
    foreach (job.shard_addr[i])
    count += bursts_into(job.shard_addr[i], job.shard_bytes, from_cycle);
    return count;
  endfunction
endclass
