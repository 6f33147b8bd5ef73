// Directed AXI4 manager and AXI4-Lite register file for the self-test
package ev_selftest_pkg;
  timeunit 1ns; timeprecision 1ps;

  import ev_tb_pkg::*;
  import ev_model_pkg::*;


  class ev_axi_command;
    bit is_write;
    ev_pkg::axi_ax_t ax;
    ev_line_t data[$];
    ev_strb_t strb[$];
    longint unsigned issue_cycle;
    longint unsigned first_beat_cycle;
    int unsigned beats_seen;
    logic [1:0] expect_resp;

    // WLAST per beat when it is not on the last one, and W held until the AW is taken
    bit last[$];
    bit wait_aw;
    bit aw_done;
  endclass

  class ev_axi_manager_stub;
    virtual ev_axi_if vif;
    virtual ev_tb_ctrl_if ctrl;
    string name = "manager";

    ev_axi_command ar_queue[$];
    ev_axi_command aw_queue[$];
    ev_axi_command w_queue[$];
    ev_axi_command reads_open[64][$];
    ev_axi_command writes_open[64][$];
    int unsigned w_beat;
    int unsigned ready_percent = 70;

    // Shadow of what the memory must hold, with the bytes that were written
    ev_line_t shadow[longint unsigned];
    ev_line_t shadow_mask[longint unsigned];

    longint unsigned reads_done;
    longint unsigned writes_done;
    longint unsigned out_of_order;
    longint unsigned interleaved;
    longint unsigned min_latency = '1;
    int unsigned reads_in_flight;
    int unsigned writes_in_flight;
    protected bit ar_held;
    protected bit aw_held;
    protected longint unsigned last_ar_seq;
    protected int last_r_id = -1;
    protected bit last_r_last = 1;
    protected longint unsigned ar_seq[ev_axi_command];

    function new(virtual ev_axi_if vif, virtual ev_tb_ctrl_if ctrl);
      this.vif  = vif;
      this.ctrl = ctrl;
    endfunction

    function bit idle();
      foreach (reads_open[id]) if (reads_open[id].size() != 0) return 0;
      foreach (writes_open[id]) if (writes_open[id].size() != 0) return 0;
      return ar_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0;
    endfunction

    function void clear();
      ar_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      foreach (reads_open[id]) reads_open[id].delete();
      foreach (writes_open[id]) writes_open[id].delete();
      w_beat = 0;
      last_r_last = 1;
      reads_in_flight = 0;
      writes_in_flight = 0;
      ar_held = 0;
      aw_held = 0;
    endfunction

    function ev_pkg::axi_ax_t make_ax(int unsigned id, longint unsigned addr, int unsigned beats);
      ev_pkg::axi_ax_t ax = '0;
      ax.id = 6'(id);
      ax.addr = addr;
      ax.len = 8'(beats - 1);
      ax.size = ev_pkg::AxiSize64B;
      ax.burst = ev_pkg::AxiBurstIncr;
      ax.cache = 4'b0010;
      ax.prot = 3'b010;
      return ax;
    endfunction

    function void write(int unsigned id, longint unsigned addr, int unsigned beats,
                        logic [1:0] expect_resp = ev_pkg::AxiRespOkay, bit stray_strobe = 0);
      ev_axi_command command = new();
      command.is_write = 1;
      command.ax = make_ax(id, addr, beats);
      command.expect_resp = expect_resp;
      for (int b = 0; b < beats; b++) begin
        ev_line_t value;
        ev_strb_t strb;
        for (int word = 0; word < 16; word++) value[word*32+:32] = $urandom();
        strb = {$urandom(), $urandom()};
        if (b == 0) strb &= ~((ev_strb_t'(1) << (addr % 64)) - 1);
        if (b == 0 && stray_strobe) strb[0] = 1'b1;
        command.data.push_back(value);
        command.strb.push_back(strb);
        if (expect_resp == ev_pkg::AxiRespOkay && !stray_strobe) begin
          longint unsigned line = (addr >> 6) + b;
          ev_line_t merged = shadow.exists(line) ? shadow[line] : '0;
          ev_line_t mask = shadow_mask.exists(line) ? shadow_mask[line] : '0;
          for (int lane = 0; lane < 64; lane++) begin
            if (strb[lane]) begin
              merged[lane*8+:8] = value[lane*8+:8];
              mask[lane*8+:8]   = 8'hFF;
            end
          end
          shadow[line] = merged;
          shadow_mask[line] = mask;
        end
      end
      aw_queue.push_back(command);
      w_queue.push_back(command);
    endfunction

    // A faulty write: an AW of aw_beats, then w_beats of W with WLAST on beat
    // last_beat only (none when negative). The memory is not shadowed.
    function void write_fault(int unsigned id, longint unsigned addr, int unsigned aw_beats,
                              int unsigned w_beats, int last_beat);
      ev_axi_command command = new();
      command.is_write = 1;
      command.ax = make_ax(id, addr, aw_beats);
      command.expect_resp = ev_pkg::AxiRespOkay;
      command.wait_aw = 1;
      for (int b = 0; b < w_beats; b++) begin
        command.data.push_back('0);
        command.strb.push_back('1);
        command.last.push_back(b == last_beat);
      end
      aw_queue.push_back(command);
      w_queue.push_back(command);
    endfunction

    function void read(int unsigned id, longint unsigned addr, int unsigned beats,
                       logic [1:0] expect_resp = ev_pkg::AxiRespOkay);
      ev_axi_command command = new();
      command.is_write = 0;
      command.ax = make_ax(id, addr, beats);
      command.expect_resp = expect_resp;
      ar_queue.push_back(command);
    endfunction

    task run();
      forever begin
        @(posedge vif.clk_i);
        #(DriveDelay);
        drive();
        #(SampleDelay - DriveDelay);
        sample ();
      end
    endtask

    protected function void drive();
      if (!vif.rst_ni) begin
        vif.req = '0;
        return;
      end
      // A raised VALID stays up; a new one waits for room under the limits
      vif.req.ar_valid = ar_queue.size() != 0 && (ar_held || reads_in_flight < 64);
      if (ar_queue.size() != 0) vif.req.ar = ar_queue[0].ax;
      vif.req.aw_valid = aw_queue.size() != 0 && (aw_held || writes_in_flight < 32);
      if (aw_queue.size() != 0) vif.req.aw = aw_queue[0].ax;
      vif.req.w_valid = w_queue.size() != 0 && (w_queue[0].aw_done || !w_queue[0].wait_aw);
      if (w_queue.size() != 0) begin
        vif.req.w.data = w_queue[0].data[w_beat];
        vif.req.w.strb = w_queue[0].strb[w_beat];
        if (w_queue[0].last.size() != 0) vif.req.w.last = w_queue[0].last[w_beat];
        else vif.req.w.last = (w_beat == w_queue[0].data.size() - 1);
      end
      vif.req.r_ready = $urandom_range(99, 0) < ready_percent;
      vif.req.b_ready = $urandom_range(99, 0) < ready_percent;
    endfunction

    protected function void sample ();
      longint unsigned now = ctrl.cycle;
      if (!vif.rst_ni) return;
      ar_held = vif.req.ar_valid && !vif.rsp.ar_ready;
      aw_held = vif.req.aw_valid && !vif.rsp.aw_ready;
      if (vif.req.ar_valid && vif.rsp.ar_ready) begin
        ev_axi_command command = ar_queue.pop_front();
        command.issue_cycle = now;
        ar_seq[command] = last_ar_seq++;
        reads_open[command.ax.id].push_back(command);
        reads_in_flight++;
      end
      if (vif.req.aw_valid && vif.rsp.aw_ready) begin
        ev_axi_command command = aw_queue.pop_front();
        command.issue_cycle = now;
        command.aw_done = 1;
        writes_open[command.ax.id].push_back(command);
        writes_in_flight++;
      end
      if (vif.req.w_valid && vif.rsp.w_ready) begin
        w_beat++;
        if (w_beat == w_queue[0].data.size()) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end
      end
      if (vif.rsp.r_valid && vif.req.r_ready) take_read_beat(now);
      if (vif.rsp.b_valid && vif.req.b_ready) take_write_response();
    endfunction

    protected function void take_read_beat(longint unsigned now);
      ev_pkg::axi_r_t  r = vif.rsp.r;
      ev_axi_command   command;
      longint unsigned line;
      if (reads_open[r.id].size() == 0) begin
        ev_tb_log::error(name, $sformatf("read beat for ID %0d with no read open", r.id));
        return;
      end
      command = reads_open[r.id][0];
      if (command.beats_seen == 0) begin
        command.first_beat_cycle = now;
        if (now - command.issue_cycle < min_latency) min_latency = now - command.issue_cycle;
        foreach (reads_open[id]) begin
          if (reads_open[id].size() != 0 && ar_seq[reads_open[id][0]] < ar_seq[command]) begin
            out_of_order++;
            break;
          end
        end
      end
      if (!last_r_last && last_r_id != int'(r.id)) interleaved++;
      last_r_id = r.id;
      last_r_last = r.last;
      line = (command.ax.addr >> 6) + command.beats_seen;
      if (r.resp != command.expect_resp) begin
        ev_tb_log::error(name, $sformatf(
                         "read of 0x%0h beat %0d response %0d, expected %0d",
                         command.ax.addr,
                         command.beats_seen,
                         r.resp,
                         command.expect_resp
                         ));
      end else if (r.resp == ev_pkg::AxiRespOkay && shadow.exists(
              line
          ) && (r.data & shadow_mask[line]) != shadow[line]) begin
        ev_tb_log::error(name, $sformatf("read of line 0x%0h returned other data", line << 6));
      end
      command.beats_seen++;
      if (r.last != (command.beats_seen == int'(command.ax.len) + 1)) begin
        ev_tb_log::error(
            name, $sformatf(
            "RLAST %0d on beat %0d of %0d", r.last, command.beats_seen, command.ax.len + 1));
      end
      if (command.beats_seen == int'(command.ax.len) + 1) begin
        void'(reads_open[r.id].pop_front());
        ar_seq.delete(command);
        reads_in_flight--;
        reads_done++;
      end
    endfunction

    protected function void take_write_response();
      ev_pkg::axi_b_t b = vif.rsp.b;
      ev_axi_command  command;
      if (writes_open[b.id].size() == 0) begin
        ev_tb_log::error(name, $sformatf("B for ID %0d with no write open", b.id));
        return;
      end
      command = writes_open[b.id].pop_front();
      if (b.resp != command.expect_resp) begin
        ev_tb_log::error(
            name, $sformatf(
            "write of 0x%0h got %0d, expected %0d", command.ax.addr, b.resp, command.expect_resp));
      end
      writes_in_flight--;
      writes_done++;
    endfunction
  endclass

  // The write check on the memory's traffic, with made-up jobs standing in for
  // the scoreboard's pending ones
  class ev_write_probe extends ev_mem_listener;
    ev_write_check check;
    ev_job live[$];
    longint unsigned cq_base;
    int unsigned cq_entries = 2;

    // Job charged with each read, by AR ID, null when none is
    ev_job read_owner[int unsigned];

    function new(longint unsigned cq_base);
      this.cq_base = cq_base;
      check = new();
    endfunction

    // Jobs come queue by queue in ring order, as the scoreboard holds them
    function void add(ev_job job);
      int unsigned at = live.size();
      foreach (live[j]) begin
        if (live[j].queue > job.queue && at == live.size()) at = j;
      end
      live.insert(at, job);
      check.add_job(job);
    endfunction

    virtual function void address_accepted(bit is_write, ev_pkg::axi_ax_t ax,
                                           longint unsigned cycle);
    endfunction

    virtual function void write_beat(longint unsigned line, ev_line_t data, ev_strb_t strb,
                                     logic [1:0] resp, longint unsigned beat_cycle);
    endfunction

    virtual function void burst_accepted(bit is_write, ev_axi_burst burst);
      if (is_write) check.write_accepted(burst, live);
      else read_owner[burst.ax.id] = check.read_accepted(burst, live);
    endfunction

    virtual function void burst_completed(bit is_write, ev_axi_burst burst, longint unsigned cycle);
      check.transfer_done(burst);
    endfunction

    virtual function void write_burst(ev_axi_burst burst, const ref ev_axi_wbeat beats[$]);
      check.check_burst(burst, beats, live, cq_base, cq_entries);
    endfunction
  endclass

  // Register file behind the AXI4-Lite port, with random readys
  class ev_axil_register_stub;
    virtual ev_axil_if vif;
    bit [31:0] registers[1024];
    int unsigned ready_percent = 60;

    protected bit aw_taken;
    protected bit w_taken;
    protected bit [31:0] aw_addr;
    protected ev_pkg::axil_w_t w_data;
    protected bit b_pending;
    protected logic [1:0] b_resp;
    protected bit ar_taken;
    protected bit [31:0] ar_addr;
    protected bit r_pending;

    function new(virtual ev_axil_if vif);
      this.vif = vif;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk_i);
        #(DriveDelay);
        if (!vif.rst_ni) begin
          vif.rsp   = '0;
          aw_taken  = 0;
          w_taken   = 0;
          b_pending = 0;
          ar_taken  = 0;
          r_pending = 0;
          continue;
        end
        vif.rsp.aw_ready = !aw_taken && !b_pending && $urandom_range(99, 0) < ready_percent;
        vif.rsp.w_ready  = !w_taken && !b_pending && $urandom_range(99, 0) < ready_percent;
        vif.rsp.ar_ready = !ar_taken && !r_pending && $urandom_range(99, 0) < ready_percent;
        vif.rsp.b_valid  = b_pending;
        vif.rsp.b_resp   = b_resp;
        vif.rsp.r_valid  = r_pending;
        vif.rsp.r.data   = registers[ar_addr[11:2]];
        vif.rsp.r.resp   = ev_pkg::AxiRespOkay;
        #(SampleDelay - DriveDelay);
        if (vif.req.aw_valid && vif.rsp.aw_ready) begin
          aw_taken = 1;
          aw_addr  = vif.req.aw.addr;
        end
        if (vif.req.w_valid && vif.rsp.w_ready) begin
          w_taken = 1;
          w_data  = vif.req.w;
        end
        if (vif.rsp.b_valid && vif.req.b_ready) b_pending = 0;
        else if (aw_taken && w_taken && !b_pending) begin
          b_pending = 1;
          b_resp = (w_data.strb == 4'hF) ? ev_pkg::AxiRespOkay : ev_pkg::AxiRespSlverr;
          if (w_data.strb == 4'hF) registers[aw_addr[11:2]] = w_data.data;
          aw_taken = 0;
          w_taken  = 0;
        end
        if (vif.rsp.r_valid && vif.req.r_ready) begin
          r_pending = 0;
          ar_taken  = 0;
        end
        if (vif.req.ar_valid && vif.rsp.ar_ready) begin
          ar_taken = 1;
          ar_addr  = vif.req.ar.addr;
        end
        if (ar_taken && !r_pending && !(vif.rsp.r_valid && vif.req.r_ready)) r_pending = 1;
      end
    endtask
  endclass
endpackage
