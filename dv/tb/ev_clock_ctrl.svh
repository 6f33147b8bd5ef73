// Clock controller and Q-channel requester of the system around the engine

class ev_clock_ctrl;
  virtual ev_tb_ctrl_if ctrl;
  virtual ev_axil_if lite_if;
  virtual ev_axi_if axi_if;
  ev_axi_mem mem;
  string name = "qchannel";

  // Idle accept bound of the specification
  int unsigned accept_limit = 256;
  // Cycle counts of the host interface, from the first cycle with QREQn low (or high,
  // for the exit): the readys fall in cycle 3, a deny shows in cycle 4 to 7, an accept
  // in cycle 11, and the block runs again with its readys up in cycle 3 after the rise
  int unsigned ready_cycles = 3;
  int unsigned deny_first = 4;
  int unsigned deny_last = 7;
  int unsigned accept_cycles = 11;
  int unsigned exit_cycles = 3;
  // Cycles the engine may take to show outstanding AXI4 traffic on QACTIVE
  int unsigned active_lag = 2;

  // Result of the last request
  bit accepted;
  bit denied;
  longint unsigned request_cycle;
  longint unsigned answer_cycle;
  longint unsigned stop_cycle;
  longint unsigned restart_cycle;
  longint unsigned exit_cycle;

  // Totals
  int unsigned requests;
  int unsigned accepts;
  int unsigned denies;
  int unsigned wakes;

  // Clock stopped by this controller
  bit stopped;
  // Set when nothing may wake the block while its clock is stopped
  bit expect_quiet;

  // Violations per rule; each rule prints its first few
  int unsigned report_limit = 3;
  int unsigned violations[string];

  // Monitor state
  protected bit monitor_running;
  protected logic last_qacceptn;
  protected logic last_qdeny;
  protected logic last_qreqn;
  // A two-state simulator has no X, so the first sample after reset is marked instead
  protected bit last_qreqn_seen;
  protected longint unsigned qreqn_low_samples;
  protected longint unsigned qreqn_high_samples;
  protected bit readys_at_fall;
  protected bit lite_valid_after_fall;
  protected bit quiesced_at_rise;
  protected bit stopped_at_rise;
  protected int unsigned outstanding_samples;
  protected logic frozen_qacceptn;
  protected logic frozen_qdeny;
  protected logic [ev_pkg::NumQueues-1:0] frozen_irq;

  function new(virtual ev_tb_ctrl_if ctrl, virtual ev_axil_if lite_if, virtual ev_axi_if axi_if,
               ev_axi_mem mem);
    this.ctrl = ctrl;
    this.lite_if = lite_if;
    this.axi_if = axi_if;
    this.mem = mem;
  endfunction

  protected function void violation(string rule, string message);
    if (!violations.exists(rule)) violations[rule] = 0;
    violations[rule]++;
    if (violations[rule] <= report_limit) ev_tb_log::error(name, message);
    else if (violations[rule] == report_limit + 1) begin
      ev_tb_log::info(name, $sformatf("further '%s' violations are counted, not printed", rule));
    end
  endfunction

  function string answer();
    if (accepted) return "accepted";
    if (denied) return "denied";
    return "not answered";
  endfunction

  function void report();
    foreach (violations[rule]) begin
      ev_tb_log::info(name, $sformatf("%0d cycles broke '%s'", violations[rule], rule));
    end
  endfunction

  // Clock

  task stop_clock();
    @(posedge ctrl.clk_i);
    #(DriveDelay);
    ctrl.clock_stop = 1;
    stopped = 1;
    stop_cycle = ctrl.cycle;
    frozen_qacceptn = ctrl.qacceptn;
    frozen_qdeny = ctrl.qdeny;
    frozen_irq = ctrl.irq;
  endtask

  task start_clock();
    @(posedge ctrl.clk_i);
    #(DriveDelay);
    ctrl.clock_stop = 0;
    stopped = 0;
    restart_cycle = ctrl.cycle;
  endtask

  // Handshake steps

  // Lowers QREQn and waits for the accept or the deny
  task request(int unsigned limit = 0);
    longint unsigned waited = 0;
    if (limit == 0) limit = accept_limit;
    accepted = 0;
    denied   = 0;
    @(posedge ctrl.clk_i);
    #(DriveDelay);
    ctrl.qreqn = 0;
    request_cycle = ctrl.cycle;
    requests++;
    forever begin
      #(SampleDelay - DriveDelay);
      if (ctrl.qacceptn === 1'b0) accepted = 1;
      else if (ctrl.qdeny === 1'b1) denied = 1;
      if (accepted || denied || !ctrl.rst_ni) break;
      if (++waited > 4 * limit) break;
      @(posedge ctrl.clk_i);
      #(DriveDelay);
    end
    answer_cycle = ctrl.cycle;
    if (accepted) accepts++;
    if (denied) denies++;
    if (accepted && answer_cycle - request_cycle != accept_cycles) begin
      violation("accept cycles", $sformatf(
                "accepted %0d cycles after QREQn fell, the count is %0d",
                answer_cycle - request_cycle,
                accept_cycles
                ));
    end
    if (denied && (answer_cycle - request_cycle < deny_first ||
                   answer_cycle - request_cycle > deny_last)) begin
      violation("deny cycles", $sformatf(
                "denied %0d cycles after QREQn fell, the count is %0d to %0d",
                answer_cycle - request_cycle,
                deny_first,
                deny_last
                ));
    end
    if (!accepted && !denied && ctrl.rst_ni) begin
      ev_tb_log::error(
          name, $sformatf(
          "no accept and no deny %0d cycles after QREQn fell", answer_cycle - request_cycle));
    end
  endtask

  // Restarts the clock if it is stopped, raises QREQn and waits for the block to run
  task exit();
    longint unsigned waited = 0;
    bit quiesced;
    if (stopped) begin
      start_clock();
      wakes++;
      repeat (2) @(posedge ctrl.clk_i);
    end
    @(posedge ctrl.clk_i);
    #(DriveDelay);
    quiesced   = ctrl.qacceptn === 1'b0 || ctrl.qdeny === 1'b1;
    ctrl.qreqn = 1;
    forever begin
      #(SampleDelay - DriveDelay);
      if (ctrl.qacceptn === 1'b1 && ctrl.qdeny === 1'b0) break;
      if (!ctrl.rst_ni) break;
      if (++waited > 4 * exit_cycles) begin
        ev_tb_log::error(name, $sformatf(
                         "block not running %0d cycles after QREQn rose (qacceptn %b qdeny %b)",
                         waited,
                         ctrl.qacceptn,
                         ctrl.qdeny
                         ));
        break;
      end
      @(posedge ctrl.clk_i);
      #(DriveDelay);
    end
    exit_cycle = ctrl.cycle;
    if (quiesced && ctrl.rst_ni && waited != exit_cycles) begin
      violation("exit cycles", $sformatf(
                "running again %0d cycles after QREQn rose, the count is %0d", waited, exit_cycles
                ));
    end
  endtask

  // A whole quiesce. After an accept the clock stops for hold cycles, or until
  // QACTIVE rises when wake_on_active is set, then the block is brought back.
  // A deny is answered by raising QREQn at once.
  task quiesce(longint unsigned hold, bit wake_on_active = 1, bit expect_accept = 0,
               bit expect_deny = 0);
    request();
    if (expect_accept && !accepted) begin
      ev_tb_log::error(
          name, $sformatf(
          "request not accepted (%s after %0d cycles)", answer(), answer_cycle - request_cycle));
    end
    if (expect_deny && !denied) begin
      ev_tb_log::error(
          name, $sformatf(
          "request not denied (%s after %0d cycles)", answer(), answer_cycle - request_cycle));
    end
    if (accepted) begin
      if (!(wake_on_active && ctrl.qactive === 1'b1)) begin
        stop_clock();
        for (longint unsigned i = 0; i < hold; i++) begin
          @(posedge ctrl.clk_i);
          #(SampleDelay);
          if (wake_on_active && ctrl.qactive === 1'b1) break;
        end
      end
    end
    exit();
  endtask

  // Waits until the block has been seen to stay quiet: nothing on either bus
  task wait_quiet(int unsigned cycles);
    int unsigned quiet = 0;
    while (quiet < cycles) begin
      @(posedge ctrl.clk_i);
      #(SampleDelay);
      if (mem.idle() && !lite_if.req.aw_valid && !lite_if.req.w_valid && !lite_if.req.ar_valid &&
          !lite_if.rsp.b_valid && !lite_if.rsp.r_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  // Q-channel rules, the register readys around a quiesce, and a stopped clock
  task monitor();
    if (monitor_running) return;
    monitor_running = 1;
    forever begin
      @(posedge ctrl.clk_i);
      #(SampleDelay);
      check_cycle();
    end
  endtask

  protected function void check_cycle();
    bit readys;
    bit held;
    if (!ctrl.rst_ni) begin
      last_qacceptn = 1'b0;
      last_qdeny = 1'b0;
      last_qreqn_seen = 0;
      qreqn_low_samples = 0;
      qreqn_high_samples = 0;
      readys_at_fall = 0;
      quiesced_at_rise = 0;
      stopped_at_rise = 0;
      outstanding_samples = 0;
      return;
    end

    if (ctrl.qacceptn === 1'b0 && ctrl.qdeny === 1'b1) begin
      violation("accept and deny", "qacceptn_o low and qdeny_o high together");
    end

    // Four-phase handshake
    if (last_qacceptn === 1'b1 && ctrl.qacceptn === 1'b0 && ctrl.qreqn !== 1'b0) begin
      violation("accept without request", "qacceptn_o fell while qreqn_i is high");
    end
    if (last_qacceptn === 1'b0 && ctrl.qacceptn === 1'b1 && ctrl.qreqn !== 1'b1) begin
      violation("exit without request", "qacceptn_o rose while qreqn_i is low");
    end
    if (last_qdeny === 1'b0 && ctrl.qdeny === 1'b1 && ctrl.qreqn !== 1'b0) begin
      violation("deny without request", "qdeny_o rose while qreqn_i is high");
    end
    if (last_qdeny === 1'b1 && ctrl.qdeny === 1'b0 && ctrl.qreqn !== 1'b1) begin
      violation("deny dropped early", "qdeny_o fell while qreqn_i is low");
    end

    // Register readys low from cycle 3 after the fall of QREQn until cycle 3 after its
    // rise. A ready that was high at the fall stays high through cycle 2 unless an access
    // arrives, and after an accept every ready is high in cycle 3 after the rise.
    qreqn_low_samples = ctrl.qreqn ? 0 : qreqn_low_samples + 1;
    qreqn_high_samples = ctrl.qreqn ? qreqn_high_samples + 1 : 0;
    readys = lite_if.rsp.aw_ready || lite_if.rsp.w_ready || lite_if.rsp.ar_ready;
    if (last_qreqn_seen && ctrl.qreqn === 1'b0 && last_qreqn === 1'b1) begin
      readys_at_fall = lite_if.rsp.aw_ready && lite_if.rsp.w_ready && lite_if.rsp.ar_ready;
      lite_valid_after_fall = 0;
    end
    if (last_qreqn_seen && ctrl.qreqn === 1'b1 && last_qreqn === 1'b0) begin
      quiesced_at_rise = ctrl.qacceptn === 1'b0 || ctrl.qdeny === 1'b1;
      stopped_at_rise  = ctrl.qacceptn === 1'b0;
    end
    if (qreqn_low_samples == ready_cycles && readys_at_fall && !lite_valid_after_fall &&
        !(lite_if.rsp.aw_ready && lite_if.rsp.w_ready && lite_if.rsp.ar_ready)) begin
      violation("readys early", $sformatf(
                "a register ready low %0d cycles after QREQn fell, the count is %0d",
                qreqn_low_samples - 1,
                ready_cycles
                ));
    end
    if (qreqn_low_samples >= 1 && qreqn_low_samples < ready_cycles) begin
      lite_valid_after_fall |= lite_if.req.aw_valid || lite_if.req.w_valid || lite_if.req.ar_valid;
    end
    if (stopped_at_rise && qreqn_high_samples == exit_cycles + 1 &&
        !(lite_if.rsp.aw_ready && lite_if.rsp.w_ready && lite_if.rsp.ar_ready)) begin
      violation("readys late", $sformatf(
                "a register ready still low %0d cycles after QREQn rose, the count is %0d",
                exit_cycles,
                exit_cycles
                ));
    end
    held = qreqn_low_samples > ready_cycles ||
        (quiesced_at_rise && qreqn_high_samples >= 1 && qreqn_high_samples <= exit_cycles) ||
        stopped;
    if (held && readys) begin
      violation("readys low", $sformatf(
                "register ready high during a quiesce (awready %b wready %b arready %b, qreqn %b qacceptn %b qdeny %b)",
                lite_if.rsp.aw_ready,
                lite_if.rsp.w_ready,
                lite_if.rsp.ar_ready,
                ctrl.qreqn,
                ctrl.qacceptn,
                ctrl.qdeny
                ));
    end

    // QACTIVE follows the raw AWVALID and ARVALID in the same cycle, and
    // outstanding AXI4 traffic
    if ((lite_if.req.aw_valid || lite_if.req.ar_valid) && ctrl.qactive !== 1'b1) begin
      violation("qactive on access", $sformatf(
                "qactive_o low while %s is high", lite_if.req.aw_valid ? "AWVALID" : "ARVALID"));
    end
    outstanding_samples = mem.idle() ? 0 : outstanding_samples + 1;
    if (outstanding_samples > active_lag && ctrl.qactive !== 1'b1) begin
      violation("qactive on traffic", "qactive_o low while AXI4 transactions are outstanding");
    end

    // Nothing may move while the clock is stopped
    if (stopped) begin
      if (ctrl.qacceptn !== frozen_qacceptn || ctrl.qdeny !== frozen_qdeny) begin
        violation("stopped outputs", "qacceptn_o or qdeny_o changed while the clock is stopped");
      end
      if (ctrl.irq !== frozen_irq) begin
        violation(
            "stopped irq", $sformatf(
            "irq_o changed from 0x%02h to 0x%02h while the clock is stopped", frozen_irq, ctrl.irq
            ));
      end
      if (readys || lite_if.rsp.b_valid || lite_if.rsp.r_valid) begin
        violation("stopped register port",
                  "a register ready or response valid is high with the clock stopped");
      end
      if (axi_if.req.ar_valid || axi_if.req.aw_valid || axi_if.req.w_valid) begin
        violation("stopped AXI4 request", "an AXI4 request is valid with the clock stopped");
      end
      if (expect_quiet && ctrl.qactive !== 1'b0) begin
        violation("qactive idle", "qactive_o high with the block idle and its clock stopped");
      end
      if (!mem.idle()) begin
        violation("stopped AXI4 traffic",
                  "AXI4 transactions are outstanding with the clock stopped");
      end
    end

    last_qacceptn = ctrl.qacceptn;
    last_qdeny = ctrl.qdeny;
    last_qreqn = ctrl.qreqn;
    last_qreqn_seen = 1;
  endfunction
endclass
