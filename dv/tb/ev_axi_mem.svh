// Host memory behind the AXI4 manager, with its protocol checks

typedef bit [ev_pkg::AxiDataWidth-1:0] ev_line_t;
typedef bit [ev_pkg::AxiStrbWidth-1:0] ev_strb_t;

class ev_axi_burst;
  ev_pkg::axi_ax_t ax;
  int unsigned beats_done;
  longint unsigned due;
  longint unsigned seq;
  longint unsigned accept_cycle;
  ev_line_t data[$];
  ev_strb_t strb[$];
  longint unsigned beat_cycle[$];
endclass

class ev_axi_wbeat;
  ev_line_t data;
  ev_strb_t strb;
  bit last;
  longint unsigned cycle;
endclass

class ev_axi_bresp;
  logic [ev_pkg::AxiIdWidth-1:0] id;
  logic [1:0] resp;
  longint unsigned due;
  longint unsigned seq;
  ev_axi_burst burst;
endclass

// Observers of the traffic (scoreboard, performance counters)
virtual class ev_mem_listener;
  // Address phase accepted
  pure virtual function void address_accepted(bit is_write, ev_pkg::axi_ax_t ax,
                                              longint unsigned cycle);
  // One write beat landed (or was refused with an error response)
  pure virtual function void write_beat(longint unsigned line, ev_line_t data, ev_strb_t strb,
                                        logic [1:0] resp, longint unsigned beat_cycle);
  // A whole write burst, paired with its address, before its beats are reported
  virtual function void write_burst(ev_axi_burst burst, const ref ev_axi_wbeat beats[$]);
  endfunction
  // A burst taken on AR or AW, and its last read beat or its write response
  virtual function void burst_accepted(bit is_write, ev_axi_burst burst);
  endfunction
  virtual function void burst_completed(bit is_write, ev_axi_burst burst, longint unsigned cycle);
  endfunction
endclass

class ev_axi_mem;
  localparam int unsigned NumIds = 1 << ev_pkg::AxiIdWidth;
  localparam int unsigned LineShift = $clog2(ev_pkg::AxiBeatBytes);
  localparam int unsigned LineBytes = ev_pkg::AxiBeatBytes;
  localparam int unsigned PageBytes = ev_pkg::AxiPageBytes;

  typedef struct {
    longint unsigned base;
    longint unsigned limit;  // last byte, inclusive
    bit on_read;
    bit on_write;
    logic [1:0] resp;
  } error_range_t;

  typedef struct {
    longint unsigned base;
    longint unsigned limit;  // last byte, inclusive
    int unsigned cycles;
  } delay_range_t;

  virtual ev_axi_if vif;
  virtual ev_tb_ctrl_if ctrl;
  string name = "mem";

  // Timing knobs
  int unsigned read_latency_min = 4;
  int unsigned read_latency_max = 40;
  int unsigned write_latency_min = 2;
  int unsigned write_latency_max = 30;
  int unsigned ar_ready_percent = 80;
  int unsigned aw_ready_percent = 80;
  int unsigned w_ready_percent = 80;
  int unsigned r_valid_percent = 90;
  int unsigned b_valid_percent = 90;
  bit reorder = 1;
  bit interleave = 1;

  // Limits stated for the engine
  int unsigned read_limit = 64;
  int unsigned write_limit = 32;

  error_range_t error_ranges[$];
  delay_range_t write_delays[$];
  ev_mem_listener listeners[$];

  // Storage, one entry per 64-byte line
  protected ev_line_t lines[longint unsigned];

  // Read side
  protected ev_axi_burst reads[NumIds][$];
  protected int unsigned reads_outstanding;
  protected bit r_busy;
  protected ev_axi_burst r_burst;
  protected ev_axi_burst r_locked;
  protected logic [1:0] r_resp;
  protected ev_line_t r_data;

  // Write side
  protected ev_axi_burst aw_waiting[$];
  protected ev_axi_wbeat w_current[$];
  protected ev_axi_wbeat w_complete[$][$];
  protected ev_axi_bresp bresps[NumIds][$];
  protected int unsigned writes_outstanding;
  protected int unsigned bresps_pending;
  protected bit b_busy;
  protected ev_axi_bresp b_current;

  // Address-phase stability
  protected bit ar_held;
  protected ev_pkg::axi_ax_t ar_last;
  protected bit aw_held;
  protected ev_pkg::axi_ax_t aw_last;
  protected bit w_held;
  protected ev_pkg::axi_w_t w_last;
  protected bit in_reset;

  longint unsigned seq_counter;

  // Statistics
  longint unsigned read_beats;
  longint unsigned write_beats;
  longint unsigned read_bursts;
  longint unsigned write_bursts;
  longint unsigned protocol_errors;
  int unsigned peak_reads;
  int unsigned peak_writes;

  // Write bursts by length in beats, every burst since the last clear
  longint unsigned write_length_count[int unsigned];

  function new(virtual ev_axi_if vif, virtual ev_tb_ctrl_if ctrl);
    this.vif  = vif;
    this.ctrl = ctrl;
    clear_traffic();
  endfunction

  // Preset timing profiles
  function void set_fast();
    read_latency_min  = 2;
    read_latency_max  = 12;
    write_latency_min = 1;
    write_latency_max = 8;
    ar_ready_percent  = 100;
    aw_ready_percent  = 100;
    w_ready_percent   = 100;
    r_valid_percent   = 100;
    b_valid_percent   = 100;
  endfunction

  function void set_far();
    read_latency_min  = 300;
    read_latency_max  = 400;
    write_latency_min = 300;
    write_latency_max = 400;
  endfunction

  function void set_backpressure(int unsigned percent);
    ar_ready_percent = percent;
    aw_ready_percent = percent;
    w_ready_percent  = percent;
    r_valid_percent  = percent;
    b_valid_percent  = percent;
  endfunction

  function void add_error_range(longint unsigned base, longint unsigned bytes, bit on_read,
                                bit on_write, logic [1:0] resp = ev_pkg::AxiRespSlverr);
    error_range_t range;
    range.base = base;
    range.limit = base + bytes - 1;
    range.on_read = on_read;
    range.on_write = on_write;
    range.resp = resp;
    error_ranges.push_back(range);
  endfunction

  function void clear_error_ranges();
    error_ranges.delete();
  endfunction

  // Holds back the B response of every write burst that touches the range
  function void add_write_delay(longint unsigned base, longint unsigned bytes, int unsigned cycles);
    delay_range_t range;
    range.base   = base;
    range.limit  = base + bytes - 1;
    range.cycles = cycles;
    write_delays.push_back(range);
  endfunction

  function void clear_write_delays();
    write_delays.delete();
  endfunction

  protected function int unsigned write_delay(ev_pkg::axi_ax_t ax);
    longint unsigned first = ax.addr;
    longint unsigned last = (((ax.addr >> LineShift) + ax.len + 1) << LineShift) - 1;
    int unsigned cycles = 0;
    foreach (write_delays[i]) begin
      if (first <= write_delays[i].limit && last >= write_delays[i].base &&
          write_delays[i].cycles > cycles) begin
        cycles = write_delays[i].cycles;
      end
    end
    return cycles;
  endfunction

  // Drops every transfer in flight; the stored bytes stay
  function void clear_traffic();
    foreach (reads[id]) reads[id].delete();
    foreach (bresps[id]) bresps[id].delete();
    aw_waiting.delete();
    w_current.delete();
    w_complete.delete();
    reads_outstanding = 0;
    writes_outstanding = 0;
    bresps_pending = 0;
    r_busy = 0;
    r_burst = null;
    r_locked = null;
    b_busy = 0;
    b_current = null;
    ar_held = 0;
    aw_held = 0;
    w_held = 0;
  endfunction

  function void clear_write_lengths();
    write_length_count.delete();
  endfunction

  function real mean_write_length();
    longint unsigned bursts = 0;
    longint unsigned beats = 0;
    foreach (write_length_count[length]) begin
      bursts += write_length_count[length];
      beats += length * write_length_count[length];
    end
    return (bursts == 0) ? 0.0 : real'(beats) / real'(bursts);
  endfunction

  function string write_length_text();
    string text = "";
    foreach (write_length_count[length]) begin
      text = {text, $sformatf(" %0d:%0d", length, write_length_count[length])};
    end
    return text;
  endfunction

  function bit idle();
    return reads_outstanding == 0 && writes_outstanding == 0 && aw_waiting.size() == 0 &&
        w_current.size() == 0 && w_complete.size() == 0;
  endfunction

  function int unsigned outstanding_reads();
    return reads_outstanding;
  endfunction

  function int unsigned outstanding_writes();
    return writes_outstanding;
  endfunction

  // Backdoor access

  // Unwritten lines read as a pattern of their address so that stray reads show up
  function ev_line_t get_line(longint unsigned line);
    ev_line_t value;
    if (lines.exists(line)) return lines[line];
    for (int word = 0; word < LineBytes / 8; word++) begin
      value[word*64+:64] = {line[31:0], 24'hBADA7A, 8'(word)};
    end
    return value;
  endfunction

  function void set_line(longint unsigned line, ev_line_t value);
    lines[line] = value;
  endfunction

  function void write_byte(longint unsigned addr, byte unsigned value);
    ev_line_t line_value = get_line(addr >> LineShift);
    line_value[(addr%LineBytes)*8+:8] = value;
    lines[addr>>LineShift] = line_value;
  endfunction

  function byte unsigned read_byte(longint unsigned addr);
    ev_line_t line_value = get_line(addr >> LineShift);
    return line_value[(addr%LineBytes)*8+:8];
  endfunction

  function void write_bytes(longint unsigned addr, byte unsigned data[$]);
    foreach (data[i]) write_byte(addr + i, data[i]);
  endfunction

  function void read_bytes(longint unsigned addr, int unsigned count, ref byte unsigned data[$]);
    data.delete();
    for (int unsigned i = 0; i < count; i++) data.push_back(read_byte(addr + i));
  endfunction

  function void write16(longint unsigned addr, bit [15:0] value);
    for (int i = 0; i < 2; i++) write_byte(addr + i, value[i*8+:8]);
  endfunction

  function void write32(longint unsigned addr, bit [31:0] value);
    for (int i = 0; i < 4; i++) write_byte(addr + i, value[i*8+:8]);
  endfunction

  function void write64(longint unsigned addr, bit [63:0] value);
    for (int i = 0; i < 8; i++) write_byte(addr + i, value[i*8+:8]);
  endfunction

  function bit [15:0] read16(longint unsigned addr);
    bit [15:0] value;
    for (int i = 0; i < 2; i++) value[i*8+:8] = read_byte(addr + i);
    return value;
  endfunction

  function bit [31:0] read32(longint unsigned addr);
    bit [31:0] value;
    for (int i = 0; i < 4; i++) value[i*8+:8] = read_byte(addr + i);
    return value;
  endfunction

  function bit [63:0] read64(longint unsigned addr);
    bit [63:0] value;
    for (int i = 0; i < 8; i++) value[i*8+:8] = read_byte(addr + i);
    return value;
  endfunction

  // Fills bytes with $urandom data, whole lines where the range allows
  function void fill_random(longint unsigned addr, longint unsigned count);
    longint unsigned end_addr = addr + count;
    longint unsigned cursor = addr;
    while (cursor < end_addr) begin
      if (cursor % LineBytes == 0 && end_addr - cursor >= LineBytes) begin
        ev_line_t value;
        for (int word = 0; word < LineBytes / 4; word++) value[word*32+:32] = $urandom();
        lines[cursor>>LineShift] = value;
        cursor += LineBytes;
      end else begin
        write_byte(cursor, 8'($urandom()));
        cursor++;
      end
    end
  endfunction

  function void fill_zero(longint unsigned addr, longint unsigned count);
    longint unsigned end_addr = addr + count;
    longint unsigned cursor = addr;
    while (cursor < end_addr) begin
      if (cursor % LineBytes == 0 && end_addr - cursor >= LineBytes) begin
        lines[cursor>>LineShift] = '0;
        cursor += LineBytes;
      end else begin
        write_byte(cursor, 8'h00);
        cursor++;
      end
    end
  endfunction

  // Little-endian 16-bit symbols
  function void read_symbols(longint unsigned addr, int unsigned count, ref bit [15:0] symbols[]);
    symbols = new[count];
    for (int unsigned i = 0; i < count; i++) begin
      longint unsigned byte_addr = addr + 2 * i;
      if (byte_addr % 2 == 0 && byte_addr % LineBytes <= LineBytes - 2) begin
        ev_line_t line_value = get_line(byte_addr >> LineShift);
        symbols[i] = line_value[(byte_addr%LineBytes)*8+:16];
      end else begin
        symbols[i] = read16(byte_addr);
      end
    end
  endfunction

  function void write_symbols(longint unsigned addr, const ref bit [15:0] symbols[]);
    foreach (symbols[i]) write16(addr + 2 * i, symbols[i]);
  endfunction

  // Traffic

  function logic [1:0] error_for(longint unsigned line, bit is_write);
    longint unsigned first = line << LineShift;
    longint unsigned last = first + LineBytes - 1;
    foreach (error_ranges[i]) begin
      if ((is_write ? error_ranges[i].on_write : error_ranges[i].on_read) &&
          first <= error_ranges[i].limit && last >= error_ranges[i].base) begin
        return error_ranges[i].resp;
      end
    end
    return ev_pkg::AxiRespOkay;
  endfunction

  // A check of the checker can announce the faults it provokes, and reads
  // back what was caught
  int unsigned expected_faults;
  string caught_faults[$];

  protected function void protocol_error(string message);
    protocol_errors++;
    if (expected_faults != 0) begin
      expected_faults--;
      caught_faults.push_back(message);
      ev_tb_log::info(name, {"expected fault caught: ", message});
      return;
    end
    ev_tb_log::error(name, message);
  endfunction

  protected function int unsigned latency(bit is_write);
    if (is_write) return $urandom_range(write_latency_max, write_latency_min);
    return $urandom_range(read_latency_max, read_latency_min);
  endfunction

  protected function bit chance(int unsigned percent);
    if (percent >= 100) return 1;
    return $urandom_range(99, 0) < percent;
  endfunction

  // Burst rules shared by AR and AW
  protected function void check_address(bit is_write, ev_pkg::axi_ax_t ax);
    string channel = is_write ? "AW" : "AR";
    longint unsigned first = ax.addr;
    longint unsigned last_line_end;
    if (ax.burst != ev_pkg::AxiBurstIncr) begin
      protocol_error($sformatf(
                     "%s burst type %0d is not INCR (addr 0x%0h)", channel, ax.burst, ax.addr));
    end
    if (ax.size != ev_pkg::AxiSize64B) begin
      protocol_error(
          $sformatf("%s size %0d is not a full 64-byte beat (addr 0x%0h)", channel, ax.size, ax.addr
          ));
    end
    if (!is_write && ax.addr % LineBytes != 0) begin
      protocol_error($sformatf("AR addr 0x%0h is not a whole aligned beat", ax.addr));
    end
    if (ax.lock != 0 || ax.cache != 4'b0010 || ax.prot != 3'b010 || ax.qos != 0 || ax.region != 0) begin
      protocol_error($sformatf(
                     "%s addr 0x%0h attributes lock %0d cache %b prot %b qos %0d region %0d",
                     channel,
                     ax.addr,
                     ax.lock,
                     ax.cache,
                     ax.prot,
                     ax.qos,
                     ax.region
                     ));
    end
    if (int'(ax.len) + 1 > PageBytes / LineBytes) begin
      protocol_error($sformatf(
                     "%s addr 0x%0h len %0d is longer than the %0d beats of a 4 KiB page",
                     channel,
                     ax.addr,
                     ax.len,
                     PageBytes / LineBytes
                     ));
    end
    last_line_end = ((first >> LineShift) + ax.len + 1) << LineShift;
    if ((first / PageBytes) != ((last_line_end - 1) / PageBytes)) begin
      protocol_error($sformatf(
                     "%s crosses a 4 KiB boundary: addr 0x%0h len %0d", channel, ax.addr, ax.len));
    end
  endfunction

  // Runs for ever; everything the memory drives changes just after the clock
  // edge and everything it samples is read just before the next one.
  task run();
    forever begin
      @(posedge vif.clk_i);
      #(DriveDelay);
      drive();
      #(SampleDelay - DriveDelay);
      sample ();
    end
  endtask

  protected function void drive_idle();
    vif.rsp.ar_ready = 0;
    vif.rsp.aw_ready = 0;
    vif.rsp.w_ready = 0;
    vif.rsp.r_valid = 0;
    vif.rsp.b_valid = 0;
    vif.rsp.r = '0;
    vif.rsp.b = '0;
  endfunction

  protected function void drive();
    longint unsigned now = ctrl.cycle;
    if (!vif.rst_ni) begin
      if (!in_reset) clear_traffic();
      in_reset = 1;
      drive_idle();
      return;
    end
    in_reset = 0;

    vif.rsp.ar_ready = chance(ar_ready_percent);
    vif.rsp.aw_ready = chance(aw_ready_percent);
    vif.rsp.w_ready = chance(w_ready_percent);

    // Read data, held until accepted
    if (!r_busy) pick_read(now);
    vif.rsp.r_valid = r_busy;
    if (r_busy) begin
      vif.rsp.r.id   = r_burst.ax.id;
      vif.rsp.r.data = r_data;
      vif.rsp.r.resp = r_resp;
      vif.rsp.r.last = (r_burst.beats_done == 32'(r_burst.ax.len));
    end else begin
      vif.rsp.r = '0;
    end

    // Write responses, held until accepted
    if (!b_busy) pick_bresp(now);
    vif.rsp.b_valid = b_busy;
    if (b_busy) begin
      vif.rsp.b.id   = b_current.id;
      vif.rsp.b.resp = b_current.resp;
    end else begin
      vif.rsp.b = '0;
    end
  endfunction

  protected function void pick_read(longint unsigned now);
    ev_axi_burst chosen;
    ev_axi_burst candidates[$];
    longint unsigned beat_line;
    if (reads_outstanding == 0 || !chance(r_valid_percent)) return;

    if (r_locked != null) begin
      // Without interleaving a started burst runs to its end
      chosen = r_locked;
    end else if (!reorder) begin
      foreach (reads[id]) begin
        if (reads[id].size() != 0 && (chosen == null || reads[id][0].seq < chosen.seq)) begin
          chosen = reads[id][0];
        end
      end
      if (chosen.due > now) chosen = null;
    end else begin
      foreach (reads[id]) begin
        if (reads[id].size() != 0 && reads[id][0].due <= now) candidates.push_back(reads[id][0]);
      end
      if (candidates.size() != 0) chosen = candidates[$urandom_range(candidates.size()-1, 0)];
    end
    if (chosen == null) return;

    r_busy = 1;
    r_burst = chosen;
    beat_line = (chosen.ax.addr >> LineShift) + chosen.beats_done;
    r_resp = error_for(beat_line, 0);
    if (r_resp == ev_pkg::AxiRespOkay) begin
      r_data = get_line(beat_line);
    end else begin
      for (int word = 0; word < LineBytes / 4; word++) r_data[word*32+:32] = $urandom();
    end
  endfunction

  protected function void pick_bresp(longint unsigned now);
    ev_axi_bresp candidates[$];
    ev_axi_bresp chosen;
    if (bresps_pending == 0 || !chance(b_valid_percent)) return;
    if (!reorder) begin
      foreach (bresps[id]) begin
        if (bresps[id].size() != 0 && (chosen == null || bresps[id][0].seq < chosen.seq)) begin
          chosen = bresps[id][0];
        end
      end
      if (chosen.due > now) chosen = null;
    end else begin
      foreach (bresps[id]) begin
        if (bresps[id].size() != 0 && bresps[id][0].due <= now) begin
          candidates.push_back(bresps[id][0]);
        end
      end
      if (candidates.size() != 0) chosen = candidates[$urandom_range(candidates.size()-1, 0)];
    end
    if (chosen == null) return;
    b_busy = 1;
    b_current = chosen;
  endfunction

  protected function void sample ();
    longint unsigned now = ctrl.cycle;
    if (!vif.rst_ni) begin
      if (vif.req.ar_valid || vif.req.aw_valid || vif.req.w_valid || vif.req.r_ready ||
          vif.req.b_ready) begin
        protocol_error("a valid or ready output of the engine is high during reset");
      end
      return;
    end
    sample_ar(now);
    sample_r(now);
    sample_aw(now);
    sample_w(now);
    match_writes(now);
    sample_b(now);
  endfunction

  protected function void sample_ar(longint unsigned now);
    if (ar_held && (!vif.req.ar_valid || vif.req.ar != ar_last)) begin
      protocol_error("AR changed or dropped before it was accepted");
    end
    ar_held = vif.req.ar_valid && !vif.rsp.ar_ready;
    ar_last = vif.req.ar;
    if (vif.req.ar_valid && vif.rsp.ar_ready) begin
      ev_axi_burst burst = new();
      check_address(0, vif.req.ar);
      burst.ax = vif.req.ar;
      burst.due = now + latency(0);
      burst.seq = seq_counter++;
      burst.accept_cycle = now;
      reads[vif.req.ar.id].push_back(burst);
      reads_outstanding++;
      read_bursts++;
      if (reads_outstanding > peak_reads) peak_reads = reads_outstanding;
      if (reads_outstanding > read_limit) begin
        protocol_error($sformatf(
                       "%0d reads outstanding, the limit is %0d", reads_outstanding, read_limit));
      end
      foreach (listeners[i]) listeners[i].address_accepted(0, vif.req.ar, now);
      foreach (listeners[i]) listeners[i].burst_accepted(0, burst);
    end
  endfunction

  protected function void sample_r(longint unsigned now);
    if (!(vif.rsp.r_valid && vif.req.r_ready)) return;
    read_beats++;
    r_busy = 0;
    if (r_burst.beats_done == 32'(r_burst.ax.len)) begin
      void'(reads[r_burst.ax.id].pop_front());
      reads_outstanding--;
      r_locked = null;
      foreach (listeners[i]) listeners[i].burst_completed(0, r_burst, now);
    end else begin
      r_burst.beats_done++;
      if (!interleave) r_locked = r_burst;
    end
  endfunction

  protected function void sample_aw(longint unsigned now);
    if (aw_held && (!vif.req.aw_valid || vif.req.aw != aw_last)) begin
      protocol_error("AW changed or dropped before it was accepted");
    end
    aw_held = vif.req.aw_valid && !vif.rsp.aw_ready;
    aw_last = vif.req.aw;
    if (vif.req.aw_valid && vif.rsp.aw_ready) begin
      ev_axi_burst burst = new();
      check_address(1, vif.req.aw);
      burst.ax = vif.req.aw;
      burst.seq = seq_counter++;
      burst.accept_cycle = now;
      aw_waiting.push_back(burst);
      if (!write_length_count.exists(int'(burst.ax.len) + 1)) begin
        write_length_count[int'(burst.ax.len)+1] = 0;
      end
      write_length_count[int'(burst.ax.len)+1]++;
      writes_outstanding++;
      write_bursts++;
      if (writes_outstanding > peak_writes) peak_writes = writes_outstanding;
      if (writes_outstanding > write_limit) begin
        protocol_error(
            $sformatf("%0d writes outstanding, the limit is %0d", writes_outstanding, write_limit));
      end
      foreach (listeners[i]) listeners[i].address_accepted(1, vif.req.aw, now);
      foreach (listeners[i]) listeners[i].burst_accepted(1, burst);
    end
  endfunction

  protected function void sample_w(longint unsigned now);
    if (w_held && (!vif.req.w_valid || vif.req.w != w_last)) begin
      protocol_error("W changed or dropped before it was accepted");
    end
    w_held = vif.req.w_valid && !vif.rsp.w_ready;
    w_last = vif.req.w;
    if (vif.req.w_valid && vif.rsp.w_ready) begin
      ev_axi_wbeat beat = new();
      check_wlast(vif.req.w.last);
      beat.data  = vif.req.w.data;
      beat.strb  = vif.req.w.strb;
      beat.last  = vif.req.w.last;
      beat.cycle = now;
      w_current.push_back(beat);
      write_beats++;
      if (beat.last) begin
        w_complete.push_back(w_current);
        w_current.delete();
      end else if (w_current.size() > ev_pkg::AxiMaxBurst) begin
        protocol_error("W burst runs past 256 beats without WLAST");
        w_current.delete();
      end
    end
  endfunction

  // WLAST against the AW of the W burst in progress, once that AW has been seen
  protected function void check_wlast(bit last);
    int unsigned beat_index = w_current.size();
    ev_axi_burst burst;
    if (aw_waiting.size() <= w_complete.size()) return;
    burst = aw_waiting[w_complete.size()];
    if (last && beat_index != int'(burst.ax.len)) begin
      protocol_error($sformatf(
                     "WLAST on beat %0d of the %0d-beat burst at 0x%0h",
                     beat_index + 1,
                     int'(burst.ax.len) + 1,
                     burst.ax.addr
                     ));
    end else if (!last && beat_index == int'(burst.ax.len)) begin
      protocol_error($sformatf(
                     "no WLAST on the last beat of the %0d-beat burst at 0x%0h",
                     int'(burst.ax.len) + 1,
                     burst.ax.addr
                     ));
    end
  endfunction

  // Pairs whole W bursts with their AW in order, then commits them
  protected function void match_writes(longint unsigned now);
    while (aw_waiting.size() != 0 && w_complete.size() != 0) begin
      ev_axi_burst burst = aw_waiting.pop_front();
      ev_axi_wbeat beats[$] = w_complete.pop_front();
      ev_axi_bresp bresp = new();
      logic [1:0] resp = ev_pkg::AxiRespOkay;
      int unsigned offset = burst.ax.addr % LineBytes;
      if (beats.size() != int'(burst.ax.len) + 1) begin
        protocol_error(
            $sformatf(
            "AW addr 0x%0h len %0d got %0d W beats", burst.ax.addr, burst.ax.len, beats.size()));
      end
      if (offset != 0 && (beats[0].strb & ((ev_strb_t'(1) << offset) - 1)) != 0) begin
        protocol_error($sformatf(
                       "WSTRB 0x%0h below the start address 0x%0h", beats[0].strb, burst.ax.addr));
      end
      foreach (beats[b]) begin
        logic [1:0] beat_resp = error_for((burst.ax.addr >> LineShift) + b, 1);
        if (beat_resp != ev_pkg::AxiRespOkay) resp = beat_resp;
      end
      foreach (listeners[i]) listeners[i].write_burst(burst, beats);
      foreach (beats[b]) begin
        longint unsigned line = (burst.ax.addr >> LineShift) + b;
        if (resp == ev_pkg::AxiRespOkay) begin
          ev_line_t merged = get_line(line);
          for (int unsigned lane = 0; lane < LineBytes; lane++) begin
            if (beats[b].strb[lane]) merged[lane*8+:8] = beats[b].data[lane*8+:8];
          end
          lines[line] = merged;
        end
        foreach (listeners[i]) begin
          listeners[i].write_beat(line, beats[b].data, beats[b].strb, resp, beats[b].cycle);
        end
      end
      bresp.id = burst.ax.id;
      bresp.resp = resp;
      bresp.due = now + latency(1) + write_delay(burst.ax);
      bresp.seq = burst.seq;
      bresp.burst = burst;
      bresps[bresp.id].push_back(bresp);
      bresps_pending++;
    end
  endfunction

  protected function void sample_b(longint unsigned now);
    if (!(vif.rsp.b_valid && vif.req.b_ready)) return;
    b_busy = 0;
    void'(bresps[b_current.id].pop_front());
    bresps_pending--;
    writes_outstanding--;
    foreach (listeners[i]) listeners[i].burst_completed(1, b_current.burst, now);
  endfunction
endclass
