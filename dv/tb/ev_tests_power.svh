// Clock gating, quiesce and reset around a quiesce

// Common set-up: a clock controller on the Q-channel, fast memory, and register
// accesses that may wait out a stopped clock
virtual class ev_test_power_base extends ev_test_base;
  ev_clock_ctrl qc;

  function new(ev_env env, string name);
    super.new(env, name);
    qc = new(env.ctrl, env.lite_if, env.axi, env.mem);
  endfunction

  virtual function void configure();
    mem.set_fast();
    env.lite.timeout = 200_000;
  endfunction

  // Edges of each unit's clock while its enable and test_en_i were low, and cycles in
  // which an enabled unit's clock stood still, from clock_monitor
  longint unsigned gated_edges  [ev_pkg::NumGates];
  longint unsigned missed_edges [ev_pkg::NumGates];
  longint unsigned clock_cycles;

  task start_power();
    if (!env.ctrl.gate_probes_present || !env.ctrl.unit_clock_probes_present) begin
      ev_tb_log::error(name,
                       "the enables or the unit clocks are not probed, gated clocks unchecked");
    end
    fork
      qc.monitor();
      clock_monitor();
    join_none
  endtask

  static function string gate_name(int unsigned gate);
    ev_pkg::gate_e value = ev_pkg::gate_e'(gate);
    return value.name();
  endfunction

  // Each unit's clock against its enable. The gate latches enable or test_en_i in the low
  // phase, so the edge that ends a cycle is there exactly when the engine clock runs and
  // either was high in that cycle. A cycle in which the testbench changed test_en_i is
  // skipped, because the change may land after the sample and before the edge.
  task clock_monitor();
    longint unsigned last_edges[ev_pkg::NumGates];
    longint unsigned last_engine_cycle;
    logic [ev_pkg::NumGates-1:0] last_gate_en;
    logic last_test_en;
    bit primed = 0;
    if (!env.ctrl.gate_probes_present || !env.ctrl.unit_clock_probes_present) return;
    forever begin
      @(posedge env.ctrl.clk_i);
      #(SampleDelay);
      if (primed && env.ctrl.test_en === last_test_en) begin
        longint unsigned engine_edges = env.ctrl.engine_cycle - last_engine_cycle;
        clock_cycles++;
        for (int g = 0; g < ev_pkg::NumGates; g++) begin
          longint unsigned edges = env.ctrl.unit_edges[g] - last_edges[g];
          longint unsigned expected = (last_gate_en[g] || last_test_en) ? engine_edges : 0;
          if (edges > expected) begin
            gated_edges[g] += edges - expected;
            if (gated_edges[g] <= 4) begin
              ev_tb_log::error(name, $sformatf(
                               "%s clock rose at cycle %0d with its enable and test_en_i low",
                               gate_name(
                                   g
                               ),
                               env.ctrl.cycle
                               ));
            end
          end else if (edges < expected) begin
            missed_edges[g] += expected - edges;
            if (missed_edges[g] <= 4) begin
              ev_tb_log::error(name, $sformatf(
                               "%s clock stood still at cycle %0d with %s high",
                               gate_name(
                                   g
                               ),
                               env.ctrl.cycle,
                               last_gate_en[g] ? "its enable" : "test_en_i"
                               ));
            end
          end
        end
      end
      primed = !$isunknown(env.ctrl.gate_en) && !$isunknown(env.ctrl.test_en);
      last_gate_en = env.ctrl.gate_en;
      last_test_en = env.ctrl.test_en;
      last_engine_cycle = env.ctrl.engine_cycle;
      for (int g = 0; g < ev_pkg::NumGates; g++) last_edges[g] = env.ctrl.unit_edges[g];
    end
  endtask

  function void report_power();
    qc.report();
    ev_tb_log::info(name, $sformatf(
                    "unit clocks checked against their enables in %0d cycles", clock_cycles));
    for (int g = 0; g < ev_pkg::NumGates; g++) begin
      if (gated_edges[g] != 0 || missed_edges[g] != 0) begin
        ev_tb_log::info(name, $sformatf(
                        "%s clock: %0d edges while gated, %0d missing while enabled",
                        gate_name(
                            g
                        ),
                        gated_edges[g],
                        missed_edges[g]
                        ));
      end
    end
  endfunction


  // Small ENCODE job, run to its record with software servicing the ring
  task run_job(string job_name, int unsigned queue, int unsigned n = 16, int unsigned lg_t = 3,
               int unsigned shard_bytes = 64);
    host.service_enabled = 1;
    host.submit(encode_job(job_name, n, lg_t, shard_bytes), queue);
    host.wait_done(400_000, job_name);
  endtask

  // Software stops polling and both buses fall quiet
  task settle(int unsigned quiet_cycles = 32);
    host.service_enabled = 0;
    qc.wait_quiet(quiet_cycles);
  endtask

  task service_all(longint unsigned timeout_cycles = 400_000, string what = "jobs");
    host.service_enabled = 1;
    host.wait_done(timeout_cycles, what);
  endtask

  // Register state that a quiesce must keep
  task snapshot(ref bit [31:0] values[bit [31:0]]);
    bit [31:0] regs[$] = '{
        RegCtrl,
        RegStatus,
        RegError,
        RegIrqLines,
        RegCqBaseLo,
        RegCqBaseHi,
        RegCqProd,
        RegCqCons,
        RegCqSize
    };
    values.delete();
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      regs.push_back(queue_reg(q, RegQBaseLo));
      regs.push_back(queue_reg(q, RegQBaseHi));
      regs.push_back(queue_reg(q, RegQSize));
      regs.push_back(queue_reg(q, RegQCtrl));
      regs.push_back(queue_reg(q, RegQHead));
      regs.push_back(queue_reg(q, RegQTail));
      regs.push_back(queue_reg(q, RegQStatus));
      regs.push_back(queue_reg(q, RegQCoal));
      regs.push_back(queue_reg(q, RegQIrqStatus));
      regs.push_back(queue_reg(q, RegQIrqEnable));
      regs.push_back(queue_reg(q, RegQPending));
    end
    foreach (regs[i]) begin
      bit [31:0] value;
      host.read_reg(regs[i], value);
      values[regs[i]] = value;
    end
  endtask

  task compare_snapshot(bit [31:0] saved[bit [31:0]], string when);
    bit [31:0] after[bit [31:0]];
    snapshot(after);
    foreach (saved[addr]) begin
      if (after[addr] != saved[addr]) begin
        ev_tb_log::error(
            name, $sformatf(
            "register 0x%03h reads 0x%08h %s, 0x%08h before", addr, after[addr], when, saved[addr]
            ));
      end
    end
  endtask

  // Waits until the given free-running cycle has started, just after its edge
  task wait_until(longint unsigned cycle);
    while (env.ctrl.cycle < cycle) @(posedge env.ctrl.clk_i);
  endtask

  // Register write whose AWVALID and WVALID rise in exactly the given cycle
  task write_at(longint unsigned cycle, bit [31:0] addr, bit [31:0] data,
                output longint unsigned done_cycle);
    wait_until(cycle - 1);
    host.write_reg(addr, data);
    done_cycle = env.ctrl.cycle;
  endtask

  // Q-channel request whose QREQn falls in exactly the given cycle
  task quiesce_at(longint unsigned cycle, longint unsigned hold);
    wait_until(cycle - 1);
    qc.quiesce(hold, 1);
  endtask

  // Read with RREADY held low, left pending until release_read
  task hold_read(bit [31:0] addr);
    @(posedge env.ctrl.clk_i);
    #(DriveDelay);
    env.lite_if.req.ar_valid = 1;
    env.lite_if.req.ar.addr  = addr;
    env.lite_if.req.ar.prot  = 0;
    env.lite_if.req.r_ready  = 0;
    do begin
      #(SampleDelay - DriveDelay);
      if (env.lite_if.rsp.ar_ready) break;
      @(posedge env.ctrl.clk_i);
      #(DriveDelay);
    end while (1);
    @(posedge env.ctrl.clk_i);
    #(DriveDelay);
    env.lite_if.req.ar_valid = 0;
    while (!env.lite_if.rsp.r_valid) @(posedge env.ctrl.clk_i);
  endtask

  task release_read(output bit [31:0] data);
    @(posedge env.ctrl.clk_i);
    #(DriveDelay);
    env.lite_if.req.r_ready = 1;
    do begin
      #(SampleDelay - DriveDelay);
      if (env.lite_if.rsp.r_valid) break;
      @(posedge env.ctrl.clk_i);
      #(DriveDelay);
    end while (1);
    data = env.lite_if.rsp.r.data;
    @(posedge env.ctrl.clk_i);
    #(DriveDelay);
    env.lite_if.req.r_ready = 0;
  endtask

  // Write with BREADY held low, left pending until release_write
  task hold_write(bit [31:0] addr, bit [31:0] data);
    bit aw_done = 0;
    bit w_done = 0;
    @(posedge env.ctrl.clk_i);
    #(DriveDelay);
    env.lite_if.req.aw.addr = addr;
    env.lite_if.req.aw.prot = 0;
    env.lite_if.req.w.data  = data;
    env.lite_if.req.w.strb  = 4'hF;
    env.lite_if.req.b_ready = 0;
    while (!(aw_done && w_done)) begin
      env.lite_if.req.aw_valid = !aw_done;
      env.lite_if.req.w_valid  = !w_done;
      #(SampleDelay - DriveDelay);
      if (env.lite_if.req.aw_valid && env.lite_if.rsp.aw_ready) aw_done = 1;
      if (env.lite_if.req.w_valid && env.lite_if.rsp.w_ready) w_done = 1;
      @(posedge env.ctrl.clk_i);
      #(DriveDelay);
    end
    env.lite_if.req.aw_valid = 0;
    env.lite_if.req.w_valid  = 0;
    while (!env.lite_if.rsp.b_valid) @(posedge env.ctrl.clk_i);
  endtask

  task release_write(output logic [1:0] resp);
    @(posedge env.ctrl.clk_i);
    #(DriveDelay);
    env.lite_if.req.b_ready = 1;
    do begin
      #(SampleDelay - DriveDelay);
      if (env.lite_if.rsp.b_valid) break;
      @(posedge env.ctrl.clk_i);
      #(DriveDelay);
    end while (1);
    resp = env.lite_if.rsp.b_resp;
    @(posedge env.ctrl.clk_i);
    #(DriveDelay);
    env.lite_if.req.b_ready = 0;
  endtask
endclass

// Every datapath enable low within 64 cycles of idle, high while its unit has
// work, and ENCODE results unchanged with gating on
class ev_test_power_idle_gating extends ev_test_power_base;
  // Every enable falls in the 64th cycle after the last cycle in which a unit was
  // active. After a job's record that is the cycle of the record's write response.
  int unsigned idle_cycles = 64;
  int unsigned response_idle_cycles = 64;
  int unsigned watch_cycles = 600;

  protected bit watching;
  protected longint unsigned last_active_cycle;
  protected longint unsigned last_response_cycle;
  protected longint unsigned all_low_cycle;
  protected logic [ev_pkg::NumGates-1:0] last_gate_en;
  protected longint unsigned job_cycles;
  protected longint unsigned high_cycles[ev_pkg::NumGates];
  protected int unsigned misses[ev_pkg::NumGates];
  protected int unsigned stalls;

  // Stalls of this mode are never made (+skip_stall=MODE). A run with it shows
  // that a required stall that does not happen fails the test.
  protected int skip_stall_mode = -1;

  function new(ev_env env);
    super.new(env, "power_idle_gating");
    budget = 3_000_000;
  endfunction

  virtual function void configure();
    super.configure();
    mem.set_backpressure(70);
    if ($value$plusargs("skip_stall=%d", skip_stall_mode)) begin
      ev_tb_log::info(name, $sformatf("stalls with mode %0d are not made", skip_stall_mode));
    end
  endfunction

  protected function void miss(int unsigned gate, string what);
    misses[gate]++;
    if (misses[gate] <= 4) begin
      ev_tb_log::error(name, $sformatf("%s enable low while %s", gate_name(gate), what));
    end
  endfunction

  // Enables against the work that the bus and the unit activity show
  task gate_monitor();
    forever begin
      @(posedge env.ctrl.clk_i);
      #(SampleDelay);
      if (!env.ctrl.rst_ni || !env.ctrl.gate_probes_present) continue;
      if (mem.outstanding_reads() != 0 && !env.ctrl.gate_en[ev_pkg::GateRdma]) begin
        miss(ev_pkg::GateRdma, "AXI4 reads are outstanding");
      end
      if (mem.outstanding_writes() != 0 && !env.ctrl.gate_en[ev_pkg::GateWdma]) begin
        miss(ev_pkg::GateWdma, "AXI4 writes are outstanding");
      end
      if (env.axi.rsp.r_valid && !env.ctrl.gate_en[ev_pkg::GateRdma]) begin
        miss(ev_pkg::GateRdma, "read data is presented");
      end
      if (env.axi.rsp.b_valid && !env.ctrl.gate_en[ev_pkg::GateWdma]) begin
        miss(ev_pkg::GateWdma, "a write response is presented");
      end
      if (env.axi.rsp.b_valid && env.axi.req.b_ready) last_response_cycle = env.ctrl.cycle;
      if (env.ctrl.gate_en == '0 && last_gate_en != '0) all_low_cycle = env.ctrl.cycle;
      last_gate_en = env.ctrl.gate_en;
      if (env.ctrl.activity_probes_present) begin
        for (int g = 0; g < ev_pkg::NumGates; g++) begin
          if (env.ctrl.unit_active[g] && !env.ctrl.gate_en[g]) miss(g, "its unit is active");
        end
        if (env.ctrl.unit_active != '0) last_active_cycle = env.ctrl.cycle;
      end
      if (watching) begin
        job_cycles++;
        for (int g = 0; g < ev_pkg::NumGates; g++) high_cycles[g] += env.ctrl.gate_en[g];
      end
    end
  endtask

  // Waits for reads in flight (mode 0), writes in flight (1) or writes with no
  // read in flight (2), then stops every channel of the memory for a while.
  // Gives up when the job has its record or after 400,000 cycles, which fails
  // the test unless the stall was marked optional.
  task stall_bus(int unsigned mode, int unsigned cycles, ev_job job, bit optional = 0);
    int unsigned saved[5];
    longint unsigned start = env.ctrl.cycle;
    string modes[3] = '{"reads in flight", "writes in flight", "writes with no read in flight"};
    forever begin
      @(posedge env.ctrl.clk_i);
      #(SampleDelay);
      if ((job != null && job.done) || env.ctrl.cycle - start > 400_000) begin
        if (!optional) begin
          ev_tb_log::error(name, $sformatf(
                           "the planned stall with %s never happened (%s)",
                           modes[mode],
                           (job != null && job.done) ? {job.name, " ended first"} : "400,000 cycles"
                           ));
        end
        return;
      end
      if (int'(mode) == skip_stall_mode) continue;
      if (mode == 0 && mem.outstanding_reads() != 0) break;
      if (mode == 1 && mem.outstanding_writes() != 0) break;
      if (mode == 2 && mem.outstanding_writes() != 0 && mem.outstanding_reads() == 0) break;
    end
    saved = '{
        mem.ar_ready_percent,
        mem.aw_ready_percent,
        mem.w_ready_percent,
        mem.r_valid_percent,
        mem.b_valid_percent
    };
    mem.set_backpressure(0);
    stalls++;
    env.wait_cycles(cycles);
    mem.ar_ready_percent = saved[0];
    mem.aw_ready_percent = saved[1];
    mem.w_ready_percent  = saved[2];
    mem.r_valid_percent  = saved[3];
    mem.b_valid_percent  = saved[4];
  endtask

  // Once both buses are quiet, every enable must fall exactly response_idle_cycles after
  // the last write response and 64 cycles after the last unit activity, and stay low
  task check_idle(string when);
    longint unsigned idle_start;
    longint unsigned response_to_low = 0;
    longint unsigned active_to_low = 0;
    bit low_seen = 0;
    bit late_reported = 0;
    bit pulse_reported = 0;
    bit active_reported = 0;
    host.service_enabled = 0;
    qc.wait_quiet(1);
    idle_start = env.ctrl.cycle - 1;
    for (int unsigned c = 0; c < watch_cycles; c++) begin
      @(posedge env.ctrl.clk_i);
      #(SampleDelay);
      if (!mem.idle() || env.lite_if.req.aw_valid || env.lite_if.req.ar_valid) begin
        ev_tb_log::error(name, $sformatf("bus activity %0d cycles into the idle window", c));
        break;
      end
      // The enables may have fallen before the bus went quiet, so the fall is taken from
      // the monitor's record of it
      if (env.ctrl.gate_en == '0 && !low_seen) begin
        longint unsigned fall;
        fall = (c == 0 && all_low_cycle > last_response_cycle) ? all_low_cycle : env.ctrl.cycle;
        low_seen = 1;
        response_to_low = fall - last_response_cycle;
        active_to_low = fall - last_active_cycle;
      end
      if (env.ctrl.gate_en != '0 && low_seen && !pulse_reported) begin
        pulse_reported = 1;
        ev_tb_log::error(name, $sformatf(
                         "%s: enables 0x%03h rose again %0d cycles into idle",
                         when,
                         env.ctrl.gate_en,
                         env.ctrl.cycle - idle_start
                         ));
      end
      if (env.ctrl.cycle - last_response_cycle > response_idle_cycles &&
          env.ctrl.gate_en != '0 && !late_reported) begin
        late_reported = 1;
        ev_tb_log::error(name, $sformatf(
                         "%s: enables 0x%03h still high %0d cycles after the last write response",
                         when,
                         env.ctrl.gate_en,
                         env.ctrl.cycle - last_response_cycle
                         ));
      end
      if (c > 32 && env.ctrl.qactive !== 1'b0 && !active_reported) begin
        active_reported = 1;
        ev_tb_log::error(name, $sformatf("%s: qactive_o high with the block idle", when));
      end
    end
    if (!low_seen) begin
      $display("MEASURE %s: idle to every enable low = never within %0d cycles MISSED", when,
               watch_cycles);
      return;
    end
    $display(
        "MEASURE %s: every enable low %0d cycles after the last unit activity (target %0d), %0d after the last write response (count %0d)",
        when, active_to_low, idle_cycles, response_to_low, response_idle_cycles);
    if (response_to_low != response_idle_cycles) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: every enable low %0d cycles after the last write response, the count is %0d",
                       when,
                       response_to_low,
                       response_idle_cycles
                       ));
    end
    if (env.ctrl.activity_probes_present && active_to_low != idle_cycles) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: every enable low %0d cycles after the last unit activity, the count is %0d",
                       when,
                       active_to_low,
                       idle_cycles
                       ));
    end
  endtask

  task set_test_en(bit value);
    @(posedge env.ctrl.clk_i);
    #(DriveDelay);
    env.ctrl.test_en = value;
  endtask

  // Waits for every enable to be low, then counts each unit's clock edges over
  // watch_cycles engine cycles: all of them with test_en_i high, none without
  task check_test_clocks(bit test_en);
    longint unsigned start;
    longint unsigned first_edges[ev_pkg::NumGates];
    longint unsigned first_engine_cycle;
    string mode = test_en ? "with test_en_i high" : "with test_en_i low";
    if (!env.ctrl.unit_clock_probes_present) begin
      ev_tb_log::error(name, $sformatf("unit clocks not probed, clocks %s unchecked", mode));
      return;
    end
    host.service_enabled = 0;
    qc.wait_quiet(1);
    start = env.ctrl.cycle;
    while (env.ctrl.gate_en != '0 && env.ctrl.cycle - start < 2000) begin
      @(posedge env.ctrl.clk_i);
      #(SampleDelay);
    end
    if (env.ctrl.gate_en != '0) begin
      ev_tb_log::error(name, $sformatf(
                       "enables 0x%03h still high, clocks %s unchecked", env.ctrl.gate_en, mode));
      return;
    end
    first_engine_cycle = env.ctrl.engine_cycle;
    for (int g = 0; g < ev_pkg::NumGates; g++) first_edges[g] = env.ctrl.unit_edges[g];
    for (int unsigned c = 0; c < watch_cycles; c++) begin
      @(posedge env.ctrl.clk_i);
      #(SampleDelay);
      if (env.ctrl.gate_en != '0) begin
        ev_tb_log::error(name, $sformatf(
                         "enables 0x%03h rose in the idle stretch %s", env.ctrl.gate_en, mode));
        break;
      end
    end
    for (int g = 0; g < ev_pkg::NumGates; g++) begin
      longint unsigned edges = env.ctrl.unit_edges[g] - first_edges[g];
      longint unsigned expected = test_en ? env.ctrl.engine_cycle - first_engine_cycle : 0;
      if (edges != expected) begin
        ev_tb_log::error(name, $sformatf(
                         "%s clock made %0d edges in %0d idle cycles %s, expected %0d",
                         gate_name(
                             g
                         ),
                         edges,
                         env.ctrl.engine_cycle - first_engine_cycle,
                         mode,
                         expected
                         ));
      end
    end
    ev_tb_log::info(name, $sformatf(
                    "unit clocks over %0d idle cycles %s checked",
                    env.ctrl.engine_cycle - first_engine_cycle,
                    mode
                    ));
  endtask

  virtual task body();
    longint unsigned records;
    ev_job stalled;
    if (!env.ctrl.gate_probes_present) begin
      ev_tb_log::error(name, "the clock enables are not probed (u_dut.gate_en), nothing to check");
    end
    if (!env.ctrl.activity_probes_present) begin
      ev_tb_log::error(name,
                       "unit activity is not probed (u_dut.unit_active), enables are checked against bus traffic only"
      );
    end
    host.setup();
    start_power();
    fork
      gate_monitor();
    join_none

    // Jobs of several shapes on several queues, results checked by the
    // scoreboard. Software stays away until the idle check is over.
    settle();
    watching = 1;
    host.submit(encode_job("gated_wide", 256, 6, 4096), 0);
    host.submit(encode_job("gated_mid", 64, 4, 1024), 1);
    host.submit(encode_job("gated_small", 16, 3, 64), 2);
    host.submit(encode_job("gated_ragged", 200, 6, 130), 3);
    wait_records(sb.records + 4, budget);
    watching = 0;
    for (int g = 0; g < ev_pkg::NumGates; g++) begin
      $display("MEASURE %s enable high in %0.3f of the job cycles", gate_name(g),
               real'(high_cycles[g]) / real'(job_cycles));
    end
    check_idle("after the first jobs");
    service_all(100_000, "first jobs");

    // Woken from the gated state by a doorbell
    settle();
    host.submit(encode_job("after_gating", 100, 5, 4096), 4);
    wait_records(sb.records + 1, 400_000);
    check_idle("after a job started from the gated state");
    service_all(100_000, "job after gating");

    // Every memory channel held still for longer than the idle count, twice in
    // one job, so that units wait with work pending and must stay clocked
    settle();
    records = sb.records;
    stalled = encode_job("stalled", 256, 6, 4096);
    fork
      host.submit(stalled, 7);
      stall_bus(0, 300, stalled);
    join
    stall_bus(1, 300, stalled);
    wait_records(records + 1, 400_000);
    check_idle("after a job with stalled channels");
    service_all(100_000, "stalled job");

    // The same with RECOVER, whose write-out reads rows back from the scratchpad
    if (model.built(ev_pkg::OpRecover)) begin
      ev_job rebuild = host.new_job("stalled_recover", ev_pkg::OpRecover, 256, 6, 4096);
      host.place_job(rebuild);
      make_codeword(rebuild);
      for (int i = 0; i < 12; i++) erase(rebuild, 16 * i + 5);
      erase(rebuild, 200);
      erase(rebuild, 251);
      host.write_pointer_list(rebuild);
      settle();
      records = sb.records;
      fork
        host.submit(rebuild, 6);
        stall_bus(0, 300, rebuild);
      join

      // The last write-out has no read beside it, so the first of these stalls
      // is certain. The job may end before the later ones.
      stalls = 0;
      for (int i = 0; i < 6; i++) begin
        stall_bus(2, 300, rebuild, i != 0);
        env.wait_cycles($urandom_range(400, 50));
      end
      ev_tb_log::info(
          name, $sformatf(
          "%0d of 6 stalls with writes and no read in flight before the RECOVER record", stalls));
      wait_records(records + 1, 1_000_000);
      check_idle("after a RECOVER job with stalled channels");
      service_all(100_000, "stalled RECOVER job");
    end else begin
      ev_tb_log::info(name, "RECOVER is not built, the stalled RECOVER job is left out");
    end

    // One job while test_en_i holds every gated clock running, then an idle stretch with
    // every enable low in which each unit's clock must still run, and one without
    set_test_en(1);
    run_job("test_enable", 5, 24, 3, 320);
    check_test_clocks(1);
    set_test_en(0);
    check_test_clocks(0);
    host.service_enabled = 1;
    run_job("after_test_enable", 6, 16, 3, 64);
    report_power();
  endtask
endclass

// Idle quiesce: accepted after exactly the count of the host interface (within the
// 256 cycles of the specification), clock stopped for a random time, state kept,
// then jobs run
class ev_test_power_quiesce extends ev_test_power_base;
  int unsigned rounds = 6;

  function new(ev_env env);
    super.new(env, "power_quiesce");
  endfunction

  virtual task body();
    bit [31:0] saved[bit [31:0]];
    longint unsigned worst = 0;
    void'($value$plusargs("rounds=%d", rounds));
    host.setup();
    start_power();
    run_job("warm_up", 0);

    // A completion left unserviced, so that a line is high through the quiesce
    settle();
    host.submit(encode_job("line_high", 16, 3, 64), 2);
    wait_records(sb.records + 1, 50_000);
    qc.wait_quiet(64);
    if (!env.ctrl.irq[2]) ev_tb_log::error(name, "irq_o[2] not raised by the unserviced record");
    snapshot(saved);

    for (int round = 0; round < rounds; round++) begin
      longint unsigned hold = (round == 0) ? 1 : $urandom_range(4000, 2);
      qc.expect_quiet = 1;
      qc.quiesce(hold, 0, 1);
      qc.expect_quiet = 0;
      if (qc.accepted) begin
        longint unsigned latency = qc.answer_cycle - qc.request_cycle;
        if (latency > worst) worst = latency;
        if (latency != qc.accept_cycles || latency > qc.accept_limit) begin
          ev_tb_log::error(
              name, $sformatf(
              "idle quiesce accepted after %0d cycles, the count is %0d", latency, qc.accept_cycles
              ));
        end
      end
      ev_tb_log::info(name, $sformatf(
                      "round %0d: %s after %0d cycles, clock stopped for %0d cycles",
                      round,
                      qc.answer(),
                      qc.answer_cycle - qc.request_cycle,
                      hold
                      ));
      compare_snapshot(saved, $sformatf("after quiesce round %0d", round));
    end
    if (qc.accepts == rounds) begin
      $display("MEASURE idle quiesce accept latency = %0d cycles, worst of %0d (target <= 256)",
               worst, rounds);
    end else begin
      $display("MEASURE idle quiesce accept latency = %0d of %0d requests not accepted MISSED",
               rounds - qc.accepts, rounds);
    end

    // Jobs after the last exit
    service_all();
    run_job("after_quiesce_0", 0, 64, 4, 1024);
    run_job("after_quiesce_7", 7);
    report_power();
  endtask
endclass

// Accesses while quiesced: QACTIVE rises, the readys stay low, and the access
// completes after the exit; a doorbell's job then runs
class ev_test_power_wake extends ev_test_power_base;
  function new(ev_env env);
    super.new(env, "power_wake");
  endfunction

  // Quiesces, presents the access with the clock stopped, holds it there,
  // then brings the block back. kind: 0 doorbell, 1 register write, 2 read.
  task access_while_stopped(int unsigned kind, int unsigned queue, bit [31:0] value,
                            output bit [31:0] read_value);
    longint unsigned done_cycle = 0;
    longint unsigned start;
    bit [31:0] addr;
    read_value = 0;
    settle();
    qc.request();
    case (kind)
      0: addr = queue_reg(queue, RegQTail);
      1: addr = queue_reg(queue, RegQCoal);
      default: addr = RegId;
    endcase
    if (!qc.accepted) begin
      ev_tb_log::error(name, "idle request not accepted, access made without a quiesce");
      qc.exit();
      if (kind == 2) host.read_reg(addr, read_value);
      else host.write_reg(addr, value);
      return;
    end
    qc.stop_clock();
    env.wait_cycles($urandom_range(500, 10));
    fork
      begin
        if (kind == 2) host.read_reg(addr, read_value);
        else host.write_reg(addr, value);
        done_cycle = env.ctrl.cycle;
      end
    join_none

    // The access waits at the stopped block, with QACTIVE high
    start = env.ctrl.cycle;
    while (!(env.lite_if.req.aw_valid || env.lite_if.req.ar_valid) && env.ctrl.cycle - start < 20) begin
      @(posedge env.ctrl.clk_i);
    end
    env.wait_cycles($urandom_range(800, 50));
    if (env.ctrl.qactive !== 1'b1) begin
      ev_tb_log::error(name, "qactive_o low with an access waiting at the stopped block");
    end
    if (done_cycle != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "access to 0x%03h completed while the clock was stopped", addr));
    end
    qc.exit();
    start = env.ctrl.cycle;
    while (done_cycle == 0 && env.ctrl.cycle - start < 2000) @(posedge env.ctrl.clk_i);
    if (done_cycle == 0) begin
      ev_tb_log::error(name, $sformatf("access to 0x%03h not completed after the exit", addr));
    end else if (done_cycle < qc.exit_cycle) begin
      ev_tb_log::error(name, $sformatf(
                       "access to 0x%03h completed at cycle %0d, before the block ran again at %0d",
                       addr,
                       done_cycle,
                       qc.exit_cycle
                       ));
    end
  endtask

  virtual task body();
    ev_job job;
    bit [31:0] value;
    host.setup();
    start_power();
    run_job("warm_up", 0);

    // Doorbell while quiesced: the job must run
    job = encode_job("woken", 64, 4, 1024);
    host.submit(job, 1, 0);
    access_while_stopped(0, 1, host.tail[1], value);
    service_all(400_000, "job rung in while quiesced");

    // Register write while quiesced
    access_while_stopped(1, 5, 32'h0030_0005, value);
    host.read_reg(queue_reg(5, RegQCoal), value);
    if (value != 32'h0030_0005) begin
      ev_tb_log::error(name, $sformatf("Q_COAL written while quiesced reads 0x%08h", value));
    end

    // Register read while quiesced
    access_while_stopped(2, 0, 0, value);
    if (value != IdValue)
      ev_tb_log::error(name, $sformatf("ID read while quiesced: 0x%08h", value));

    // The clock controller wakes the block on QACTIVE, as a system would
    for (int round = 0; round < 4; round++) begin
      longint unsigned done_cycle;
      longint unsigned ring_cycle;
      job = encode_job($sformatf("auto_wake%0d", round), 16, 3, 64);
      settle();
      host.submit(job, 2 + round, 0);
      fork
        qc.quiesce(20_000, 1, 1);
        begin
          longint unsigned start = env.ctrl.cycle;
          while (!qc.stopped && env.ctrl.cycle - start < 2000) @(posedge env.ctrl.clk_i);
          ring_cycle = env.ctrl.cycle + $urandom_range(300, 1);
          write_at(ring_cycle, queue_reg(2 + round, RegQTail), host.tail[2+round], done_cycle);
        end
      join
      if (qc.accepted && (qc.restart_cycle < ring_cycle || qc.restart_cycle - ring_cycle > 50)) begin
        ev_tb_log::error(
            name, $sformatf(
            "doorbell at cycle %0d, clock restarted at %0d", ring_cycle, qc.restart_cycle));
      end
      service_all(200_000, job.name);
    end
    report_power();
  endtask
endclass

// Denied requests: runnable work, a running job, a pending register access;
// and an accept with the completion ring full
class ev_test_power_deny extends ev_test_power_base;
  function new(ev_env env);
    super.new(env, "power_deny");
    budget = 3_000_000;
  endfunction

  virtual function void configure();
    super.configure();
    host.cq_lg = 2;
  endfunction

  // The work is there when QREQn falls, so the deny shows at the first count
  task expect_deny(string what, int unsigned hold_low = 0);
    qc.request();
    if (!qc.denied) begin
      ev_tb_log::error(name, $sformatf("%s: request %s", what, qc.answer()));
    end else if (qc.answer_cycle - qc.request_cycle != qc.deny_first) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: denied %0d cycles after QREQn fell, the count is %0d",
                       what,
                       qc.answer_cycle - qc.request_cycle,
                       qc.deny_first
                       ));
    end
    env.wait_cycles(hold_low);
    if (qc.denied && env.ctrl.qdeny !== 1'b1) begin
      ev_tb_log::error(name, $sformatf("%s: qdeny_o fell before qreqn_i rose", what));
    end
    qc.exit();
  endtask

  virtual task body();
    ev_job first;
    ev_job second;
    ev_job big;
    bit [31:0] value;
    logic [1:0] resp;
    longint unsigned start;
    host.setup();
    start_power();
    run_job("warm_up", 0);

    // Runnable work: the request falls right after the doorbell's response
    for (int delay = 0; delay < 4; delay++) begin
      settle();
      host.submit(encode_job($sformatf("runnable%0d", delay), 16, 3, 64), 1, 0);
      host.doorbell(1);
      env.wait_cycles(delay);
      expect_deny($sformatf("doorbell %0d cycles before the request", delay), $urandom_range(200, 0
                  ));
      service_all(200_000, "runnable job");
    end

    // Nothing is dispatched while the request is denied
    settle();
    first  = encode_job("before_deny", 32, 4, 512);
    second = encode_job("held_by_deny", 16, 3, 64);
    host.submit(first, 2, 0);
    host.submit(second, 3, 0);
    host.doorbell(2);
    host.doorbell(3);
    qc.request();
    if (!qc.denied) ev_tb_log::error(name, "request with two jobs rung in was not denied");
    start = env.ctrl.cycle;
    while (!first.done && !second.done && env.ctrl.cycle - start < 100_000) begin
      @(posedge env.ctrl.clk_i);
    end
    env.wait_cycles(2000);
    if (first.started && second.started) begin
      ev_tb_log::error(name, "a second job was dispatched while QREQn was low");
    end
    qc.exit();
    service_all(200_000, "jobs held by a deny");

    // A running job with far memory
    mem.set_far();
    settle();
    big = encode_job("running", 256, 6, 4096);
    host.submit(big, 4);
    wait_traffic(100_000);
    expect_deny("job running", $urandom_range(500, 0));
    service_all(1_000_000, "running job");
    mem.set_fast();

    // Register read whose response is not yet accepted
    settle();
    hold_read(RegId);
    expect_deny("read response pending");
    release_read(value);
    if (value != IdValue) ev_tb_log::error(name, $sformatf("held read returned 0x%08h", value));

    // Register write whose response is not yet accepted
    settle();
    hold_write(queue_reg(6, RegQCoal), 32'h0000_0003);
    expect_deny("write response pending");
    release_write(resp);
    if (resp !== ev_pkg::AxiRespOkay) ev_tb_log::error(name, "held write got an error response");

    // Completion ring full with descriptors buffered: no ring is runnable, so
    // the request must be accepted
    settle();
    for (int i = 0; i < 3; i++) host.submit(encode_job($sformatf("fill%0d", i), 16, 3, 64), 0);
    wait_records(sb.records + 3, 100_000);
    host.submit(encode_job("buffered5", 16, 3, 64), 5);
    host.submit(encode_job("buffered6", 16, 3, 64), 6);
    foreach (host.weight[q]) begin
      if (q != 5 && q != 6) continue;
      start = env.ctrl.cycle;
      do begin
        host.read_reg(queue_reg(q, RegQStatus), value);
      end while (!value[QStatusPrefetchedBit] && env.ctrl.cycle - start < 20_000);
      if (!value[QStatusPrefetchedBit]) begin
        ev_tb_log::error(name, $sformatf("queue %0d never prefetched", q));
      end
    end
    qc.wait_quiet(32);
    qc.quiesce($urandom_range(500, 20), 0, 1);
    service_all(400_000, "jobs behind the full ring");
    report_power();
  endtask
endclass

// Coalesced completions pending at a quiesce are raised before the accept
class ev_test_power_flush extends ev_test_power_base;
  function new(ev_env env);
    super.new(env, "power_flush");
  endfunction

  virtual function void configure();
    super.configure();
    foreach (host.irq_enable[q]) host.irq_enable[q] = 1 << IrqCompletionBit;
    host.coal_count[3]   = 8;
    host.coal_count[4]   = 100;
    host.coal_timeout[4] = 200;
  endfunction

  task expect_pending(int unsigned queue, int unsigned count, string when);
    bit [31:0] value;
    host.read_reg(queue_reg(queue, RegQPending), value);
    if (value[7:0] != count) begin
      ev_tb_log::error(
          name, $sformatf(
          "Q_PENDING of queue %0d is %0d %s, expected %0d", queue, value[7:0], when, count));
    end
  endtask

  virtual task body();
    bit [31:0] value;
    bit [ev_pkg::NumQueues-1:0] lines;
    host.setup();
    start_power();
    run_job("warm_up", 0);
    host.write_reg(queue_reg(0, RegQIrqStatus), 1 << IrqCompletionBit);
    settle();

    // Three of eight completions on queue 3, one on queue 4 with its timer running
    for (int i = 0; i < 3; i++) host.submit(encode_job($sformatf("coal%0d", i), 16, 3, 64), 3);
    host.submit(encode_job("timed", 16, 3, 64), 4);
    wait_records(sb.records + 4, 100_000);
    qc.wait_quiet(32);
    expect_pending(3, 3, "before the quiesce");
    expect_pending(4, 1, "before the quiesce");
    if (env.ctrl.irq != '0) begin
      ev_tb_log::error(name, $sformatf("irq_o 0x%02h before the quiesce", env.ctrl.irq));
    end

    // Both causes must be raised and on the lines before the clock stops
    qc.request();
    if (!qc.accepted)
      ev_tb_log::error(name, "request with only coalesced completions not accepted");
    if (qc.accepted) begin
      qc.stop_clock();
      env.wait_cycles(2);
      lines = env.ctrl.irq;
      if (lines != 8'h18) begin
        ev_tb_log::error(
            name, $sformatf(
            "irq_o 0x%02h with the clock stopped after the accept, expected 0x18", lines));
      end
      env.wait_cycles($urandom_range(2000, 100));
    end
    qc.exit();
    for (int q = 3; q <= 4; q++) begin
      expect_pending(q, 0, "after the flush");
      host.read_reg(queue_reg(q, RegQIrqStatus), value);
      if (!value[IrqCompletionBit]) begin
        ev_tb_log::error(name, $sformatf("queue %0d COMPLETION not set by the flush", q));
      end
      host.write_reg(queue_reg(q, RegQIrqStatus), 1 << IrqCompletionBit);
    end
    service_all(100_000, "records after the flush");
    run_job("after_flush", 5);
    report_power();
  endtask
endclass

// Request, deny and exit racing a doorbell in every cycle of a window
class ev_test_power_race extends ev_test_power_base;
  int window = 8;
  int unsigned outcomes[string];

  function new(ev_env env);
    super.new(env, "power_race");
    budget = 4_000_000;
  endfunction

  virtual function void configure();
    super.configure();
    env.lite.max_skew = 0;
  endfunction

  function void count(string outcome);
    if (!outcomes.exists(outcome)) outcomes[outcome] = 0;
    outcomes[outcome]++;
  endfunction

  // The doorbell's AWVALID rises at base, the request's QREQn falls at base + offset
  task request_race(int offset, int unsigned queue);
    ev_job job = encode_job($sformatf("request_race%0d", offset), 16, 3, 64);
    longint base;
    longint unsigned done_cycle;
    settle();
    host.submit(job, queue, 0);
    base = env.ctrl.cycle + 4 + window;
    fork
      write_at(base, queue_reg(queue, RegQTail), host.tail[queue], done_cycle);
      quiesce_at(base + offset, 400);
    join
    if (qc.accepted) count("request accepted");
    else if (qc.denied) count("request denied");
    else count("request unanswered");
    service_all(100_000, job.name);
  endtask

  // Quiesced with the clock stopped; the doorbell rises at base and QREQn at
  // base + offset, with the clock restarted four cycles before QREQn
  task exit_race(int offset, int unsigned queue);
    ev_job job = encode_job($sformatf("exit_race%0d", offset), 16, 3, 64);
    longint base;
    longint unsigned done_cycle;
    settle();
    host.submit(job, queue, 0);
    qc.request();
    if (!qc.accepted) begin
      ev_tb_log::error(name, "idle request not accepted, doorbell rung without a quiesce");
      qc.exit();
      host.doorbell(queue);
      service_all(100_000, job.name);
      return;
    end
    qc.stop_clock();
    base = env.ctrl.cycle + 8 + window;
    fork
      write_at(base, queue_reg(queue, RegQTail), host.tail[queue], done_cycle);
      begin
        wait_until(base + offset - 4);
        qc.exit();
      end
    join
    if (done_cycle < qc.exit_cycle) begin
      ev_tb_log::error(name, $sformatf(
                       "exit race %0d: doorbell completed at %0d, before the block ran at %0d",
                       offset,
                       done_cycle,
                       qc.exit_cycle
                       ));
    end
    count("exit");
    service_all(100_000, job.name);
  endtask

  // Denied by a held read response; QREQn rises at base + offset
  task deny_race(int offset, int unsigned queue);
    ev_job job = encode_job($sformatf("deny_race%0d", offset), 16, 3, 64);
    longint base;
    longint unsigned done_cycle;
    bit [31:0] value;
    settle();
    host.submit(job, queue, 0);
    hold_read(RegId);
    qc.request();
    if (!qc.denied) ev_tb_log::error(name, "request with a read response pending not denied");
    base = env.ctrl.cycle + 4 + window;
    fork
      write_at(base, queue_reg(queue, RegQTail), host.tail[queue], done_cycle);
      begin
        wait_until(base + offset - 1);
        qc.exit();
      end
    join
    release_read(value);
    if (value != IdValue) ev_tb_log::error(name, $sformatf("held read returned 0x%08h", value));
    count("deny");
    service_all(100_000, job.name);
  endtask

  virtual task body();
    void'($value$plusargs("window=%d", window));
    host.setup();
    start_power();
    run_job("warm_up", 0);
    for (int offset = -window; offset <= window; offset++) begin
      request_race(offset, (offset + window) % ev_pkg::NumQueues);
    end
    for (int offset = -window; offset <= window; offset++) begin
      exit_race(offset, (offset + window + 3) % ev_pkg::NumQueues);
    end
    for (int offset = -window; offset <= window; offset++) begin
      deny_race(offset, (offset + window + 5) % ev_pkg::NumQueues);
    end
    foreach (outcomes[outcome]) begin
      ev_tb_log::info(name, $sformatf("%s: %0d", outcome, outcomes[outcome]));
    end
    report_power();
  endtask
endclass

// Reset while quiesced with the clock stopped and while a request is being
// accepted; a register write in the first cycle after reset
class ev_test_power_reset extends ev_test_power_base;
  function new(ev_env env);
    super.new(env, "power_reset");
    budget = 3_000_000;
  endfunction

  task assert_reset();
    @(posedge env.ctrl.clk_i);
    #(DriveDelay);
    env.ctrl.rst_ni = 0;
    env.lite.drive_idle();
  endtask

  // Releases reset with the clock running and presents a register write in the
  // first cycle after reset. Edges are counted from the one at which rst_ni is
  // first seen high; the block leaves reset at the second. With qreqn_i high, the
  // synchronizer passes it at the fourth, QACCEPTn rises at the fifth and the write
  // is taken at the sixth.
  task release_with_write(bit [31:0] addr, bit [31:0] data, bit expect_running);
    localparam int unsigned RunEdge = 5;
    localparam int unsigned AcceptEdge = 6;
    int unsigned edge_count = 0;
    int unsigned accepted_edge = 0;
    bit aw_done = 0;
    bit w_done = 0;
    bit b_done = 0;
    bit exited = expect_running;
    longint unsigned start;
    sb.on_reset();
    host.on_reset();
    @(posedge env.ctrl.clk_i);
    #(DriveDelay);
    env.ctrl.rst_ni = 1;
    @(posedge env.ctrl.clk_i);
    edge_count = 1;
    @(posedge env.ctrl.clk_i);
    edge_count = 2;
    #(DriveDelay);
    env.lite_if.req.aw.addr = addr;
    env.lite_if.req.aw.prot = 0;
    env.lite_if.req.w.data = data;
    env.lite_if.req.w.strb = 4'hF;
    env.lite_if.req.b_ready = 1;
    start = env.ctrl.cycle;
    while (!b_done) begin
      env.lite_if.req.aw_valid = !aw_done;
      env.lite_if.req.w_valid  = !w_done;
      #(SampleDelay - DriveDelay);
      if (expect_running && env.ctrl.qacceptn !== 1'(edge_count >= RunEdge)) begin
        ev_tb_log::error(name, $sformatf(
                         "qacceptn_o %b after edge %0d of the exit from reset with qreqn_i high",
                         env.ctrl.qacceptn,
                         edge_count
                         ));
      end
      if (!exited && (env.ctrl.qacceptn !== 1'b0 || env.ctrl.qdeny !== 1'b0)) begin
        ev_tb_log::error(name, $sformatf(
                         "left reset with qreqn_i low but qacceptn_o %b qdeny_o %b",
                         env.ctrl.qacceptn,
                         env.ctrl.qdeny
                         ));
        exited = 1;
      end
      if (!exited && (env.lite_if.rsp.aw_ready || env.lite_if.rsp.w_ready)) begin
        ev_tb_log::error(name, "register write accepted while the block left reset stopped");
        exited = 1;
      end
      if (env.lite_if.req.aw_valid && env.lite_if.rsp.aw_ready) aw_done = 1;
      if (env.lite_if.req.w_valid && env.lite_if.rsp.w_ready) w_done = 1;
      if (aw_done && w_done && env.lite_if.rsp.b_valid) b_done = 1;
      @(posedge env.ctrl.clk_i);
      edge_count++;
      if (aw_done && w_done && accepted_edge == 0) accepted_edge = edge_count;

      // Held by the stopped block until the controller lets it run
      if (!exited && env.ctrl.cycle - start >= 100) begin
        if (env.ctrl.qactive !== 1'b1) begin
          ev_tb_log::error(name, "qactive_o low with a register write waiting after reset");
        end
        fork
          qc.exit();
        join_none
        exited = 1;
      end
      if (env.ctrl.cycle - start > 2000) begin
        ev_tb_log::error(name, "register write presented after reset never completed");
        break;
      end
      #(DriveDelay);
    end
    if (expect_running && accepted_edge != AcceptEdge) begin
      ev_tb_log::error(name, $sformatf(
                       "write presented in the first cycle after reset accepted at edge %0d, not %0d",
                       accepted_edge,
                       AcceptEdge
                       ));
    end
    env.lite_if.req.aw_valid = 0;
    env.lite_if.req.w_valid = 0;
    env.lite_if.req.b_ready = 0;
    start = env.ctrl.cycle;
    while ((env.ctrl.qreqn !== 1'b1 || env.ctrl.qacceptn !== 1'b1) && env.ctrl.cycle - start < 200) begin
      @(posedge env.ctrl.clk_i);
    end
    if (env.ctrl.qreqn !== 1'b1) qc.exit();
  endtask

  task check_after_reset(string when);
    bit [31:0] value;
    host.read_reg(RegCqProd, value);
    if (value != (1 << CqPhaseBit)) begin
      ev_tb_log::error(name, $sformatf("%s: CQ_PROD 0x%0h", when, value));
    end
    host.read_reg(RegStatus, value);
    if (value != 0) ev_tb_log::error(name, $sformatf("%s: STATUS 0x%0h", when, value));
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      host.read_reg(queue_reg(q, RegQHead), value);
      if (value != 0)
        ev_tb_log::error(name, $sformatf("%s: Q_HEAD of queue %0d is %0d", when, q, value));
      host.read_reg(queue_reg(q, RegQStatus), value);
      if (value != 0) begin
        ev_tb_log::error(name, $sformatf("%s: Q_STATUS of queue %0d is 0x%0h", when, q, value));
      end
    end
    if (env.ctrl.irq != 0)
      ev_tb_log::error(name, $sformatf("%s: irq_o 0x%02h", when, env.ctrl.irq));
  endtask

  virtual task body();
    bit [31:0] value;
    host.setup();
    start_power();
    run_job("warm_up", 0);

    // Reset while quiesced with the clock stopped; the block leaves reset
    // stopped because QREQn is still low
    settle();
    host.submit(encode_job("lost_in_reset", 16, 3, 64), 1, 0);
    qc.request();
    if (!qc.accepted) ev_tb_log::error(name, "idle request not accepted");
    qc.stop_clock();
    env.wait_cycles($urandom_range(200, 5));
    ev_tb_log::info(name, $sformatf("cycle %0d: reset with the clock stopped", env.ctrl.cycle));
    assert_reset();
    env.wait_cycles($urandom_range(100, 3));
    ev_tb_log::info(name, $sformatf("cycle %0d: clock restarted in reset", env.ctrl.cycle));
    qc.start_clock();
    env.wait_cycles(8);
    release_with_write(queue_reg(3, RegQCoal), 32'h0000_0002, 0);
    host.read_reg(queue_reg(3, RegQCoal), value);
    if (value != 32'h0000_0002) begin
      ev_tb_log::error(name, $sformatf("Q_COAL written at the exit from reset reads 0x%08h", value
                       ));
    end
    check_after_reset("after reset while quiesced");
    host.setup();
    run_job("after_quiesced_reset", 1);

    // Reset a few cycles into a request, before or as it is accepted
    for (int round = 0; round < 8; round++) begin
      int unsigned delay = (round < 6) ? round : $urandom_range(300, 6);
      bit low_at_release = round % 2;
      settle();
      @(posedge env.ctrl.clk_i);
      #(DriveDelay);
      env.ctrl.qreqn = 0;
      env.wait_cycles(delay);
      ev_tb_log::info(name, $sformatf(
                      "cycle %0d: reset %0d cycles after the request, released with qreqn_i %0d",
                      env.ctrl.cycle,
                      delay,
                      !low_at_release
                      ));
      assert_reset();
      env.wait_cycles(8);
      env.ctrl.qreqn = !low_at_release;
      release_with_write(queue_reg(2, RegQCoal), 32'h0000_0004 + round, !low_at_release);
      host.read_reg(queue_reg(2, RegQCoal), value);
      if (value != 32'h0000_0004 + round) begin
        ev_tb_log::error(name, $sformatf(
                         "round %0d: Q_COAL written after reset reads 0x%08h", round, value));
      end
      check_after_reset($sformatf("reset %0d cycles into a request", delay));
      host.setup();
      run_job($sformatf("after_accept_reset%0d", round), round % ev_pkg::NumQueues);
    end
    report_power();
  endtask
endclass

function automatic ev_test_base create_power_test(string test_name, ev_env env);
  ev_test_power_idle_gating idle_gating;
  ev_test_power_quiesce quiesce;
  ev_test_power_wake wake;
  ev_test_power_deny deny;
  ev_test_power_flush flush;
  ev_test_power_race race;
  ev_test_power_reset power_reset;
  case (test_name)
    "power_idle_gating": begin
      idle_gating = new(env);
      return idle_gating;
    end
    "power_quiesce": begin
      quiesce = new(env);
      return quiesce;
    end
    "power_wake": begin
      wake = new(env);
      return wake;
    end
    "power_deny": begin
      deny = new(env);
      return deny;
    end
    "power_flush": begin
      flush = new(env);
      return flush;
    end
    "power_race": begin
      race = new(env);
      return race;
    end
    "power_reset": begin
      power_reset = new(env);
      return power_reset;
    end
    default: return null;
  endcase
endfunction
