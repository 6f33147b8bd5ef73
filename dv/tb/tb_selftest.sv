// Checks the memory model and the register driver without the engine
module tb_selftest;
  timeunit 1ns; timeprecision 1ps;

  import ev_tb_pkg::*;
  import ev_selftest_pkg::*;

  logic clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  ev_tb_ctrl_if ctrl (.clk_i(clk));
  ev_axi_if axi (
      .clk_i (clk),
      .rst_ni(ctrl.rst_ni)
  );
  ev_axil_if lite (
      .clk_i (clk),
      .rst_ni(ctrl.rst_ni)
  );

  ev_axi_mem mem;
  ev_axi_manager_stub manager;
  ev_axil_driver driver;
  ev_axil_register_stub registers;

  task automatic wait_idle(string what, longint unsigned limit);
    longint unsigned start = ctrl.cycle;
    while (!(manager.idle() && mem.idle())) begin
      @(posedge clk);
      if (ctrl.cycle - start > limit) begin
        ev_tb_log::error("selftest", $sformatf(
                         "%s: traffic still open after %0d cycles", what, limit));
        return;
      end
    end
  endtask

  // Random bursts over a few pages, none crossing 4 KiB
  task automatic random_traffic(int unsigned bursts, longint unsigned base);
    for (int i = 0; i < bursts; i++) begin
      longint unsigned page = base + 4096 * $urandom_range(15, 0);
      int unsigned first = $urandom_range(63, 0);
      int unsigned beats = $urandom_range(64 - first, 1);
      manager.write($urandom_range(63, 0), page + 64 * first, beats);
    end
    wait_idle("writes", 200_000);
    for (int i = 0; i < 4 * bursts; i++) begin
      longint unsigned page = base + 4096 * $urandom_range(15, 0);
      int unsigned first = $urandom_range(63, 0);
      int unsigned beats = $urandom_range(64 - first, 1);
      manager.read($urandom_range(63, 0), page + 64 * first, beats);
    end
    wait_idle("reads", 400_000);
  endtask

  function automatic bit has_text(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  // A planted fault must be flagged by every check that it names, each with
  // its own message
  task automatic expect_flagged(string what, string messages[$]);
    mem.caught_faults.delete();
    mem.expected_faults = messages.size();
    wait_idle(what, 20_000);
    foreach (messages[i]) begin
      bit found = 0;
      foreach (mem.caught_faults[c]) found |= has_text(mem.caught_faults[c], messages[i]);
      if (!found) begin
        ev_tb_log::error("selftest", $sformatf(
                         "%s: the memory did not flag \"%s\"", what, messages[i]));
      end
    end
    if (mem.caught_faults.size() != messages.size()) begin
      ev_tb_log::error(
          "selftest", $sformatf(
          "%s: %0d faults flagged, %0d planted", what, mem.caught_faults.size(), messages.size()));
    end
    mem.expected_faults = 0;
  endtask

  // A planted write fault must be flagged by the write check once, with its
  // own message, and legal traffic not at all
  task automatic expect_write_flagged(ev_write_probe probe, string what, string message);
    longint unsigned previous = probe.check.violations;
    int unsigned planted = (message == "") ? 0 : 1;
    probe.check.caught_faults.delete();
    probe.check.expected_faults = planted;
    wait_idle(what, 20_000);
    if (probe.check.violations - previous != planted) begin
      ev_tb_log::error("selftest", $sformatf(
                       "%s: the write check flagged %0d faults, %0d planted",
                       what,
                       probe.check.violations - previous,
                       planted
                       ));
    end else if (planted != 0 && !has_text(probe.check.caught_faults[0], message)) begin
      ev_tb_log::error("selftest", $sformatf(
                       "%s: the write check did not flag \"%s\"", what, message));
    end
    probe.check.expected_faults = 0;
  endtask

  // The job a read was charged to, against the one it belongs to
  function automatic void expect_read_owner(ev_write_probe probe, int unsigned id, ev_job owner,
                                            string what);
    string seen = "no job";
    if (probe.read_owner.exists(id) && probe.read_owner[id] != null) begin
      seen = probe.read_owner[id].name;
    end
    if (!probe.read_owner.exists(id) || probe.read_owner[id] != owner) begin
      ev_tb_log::error("selftest", $sformatf(
                       "%s: read ID %0d charged to %s, expected %s",
                       what,
                       id,
                       seen,
                       (owner == null) ? "no job" : owner.name
                       ));
    end
  endfunction

  // Write and read order on the memory's traffic. The running job and the job
  // queued behind it on another ring both read one line, and two more jobs wait
  // behind the running one on its own ring. The running job's own line and its
  // shard writes are legal. A write into the queued job's shard or a read of its
  // input while the running job still has a read open is not, though the
  // shared read came first, and neither is a read of the job two places behind
  // the running one on its ring. A burst from the running job's line into the
  // queued job's next line is flagged while the running job has a read open,
  // and also while no transfer is open, because no one job may read all of it.
  task automatic write_check_faults();
    ev_write_probe probe = new(64'h5_0008_0000);
    ev_job running = ev_write_check::self_job(
        "running", 0, 4, 64'h5_0000_0000, '{2, 3}, 64'h5_0001_0000, 64'h5_0003_0000
    );
    ev_job next = ev_write_check::self_job(
        "next", 0, 4, 64'h5_0000_2000, '{3}, 64'h5_0001_2000, 64'h5_0003_2000
    );
    ev_job after_next = ev_write_check::self_job(
        "after_next", 0, 4, 64'h5_0000_3000, '{3}, 64'h5_0001_3000, 64'h5_0003_3000
    );
    ev_job queued = ev_write_check::self_job(
        "queued", 1, 4, 64'h5_0000_1000, '{2, 3}, 64'h5_0001_1000, 64'h5_0003_1000
    );
    next.ring_index = 1;
    after_next.ring_index = 2;
    running.prediction.may_read(64'h5_0002_0000, 64);
    queued.prediction.may_read(64'h5_0002_0000, 64);
    queued.prediction.may_read(64'h5_0001_0040, 64);
    probe.add(running);
    probe.add(next);
    probe.add(after_next);
    probe.add(queued);
    mem.listeners.push_back(probe);

    manager.read(12, 64'h5_0002_0000, 1);
    manager.read(13, 64'h5_0001_0000, 1);
    wait_idle("job reads", 20_000);
    manager.write(14, 64'h5_0000_0100, 2);
    expect_write_flagged(probe, "running job's shard", "");
    expect_read_owner(probe, 12, null, "shared line before any job is seen");
    expect_read_owner(probe, 13, running, "running job's own line");

    mem.read_latency_min = 200;
    mem.read_latency_max = 200;
    manager.read(15, 64'h5_0002_0000, 1);
    manager.read(16, 64'h5_0001_0000, 1);
    repeat (20) @(posedge clk);
    manager.read(25, 64'h5_0002_0000, 1);
    manager.write(17, 64'h5_0000_1100, 1);
    expect_write_flagged(probe, "queued job's shard", "a job queued behind running");
    expect_read_owner(probe, 25, running, "shared line while the running job has a read open");

    manager.read(19, 64'h5_0001_0000, 1);
    repeat (20) @(posedge clk);
    manager.read(20, 64'h5_0001_1000, 1);
    expect_write_flagged(probe, "queued job's input",
                         "read burst at 0x500011000 (1 beats) reads line 0x500011000 of queued");

    manager.read(22, 64'h5_0001_0000, 1);
    repeat (20) @(posedge clk);
    manager.read(23, 64'h5_0001_0000, 2);
    expect_write_flagged(probe, "burst into the queued job's input",
                         "read burst at 0x500010000 (2 beats) reads line 0x500010040 of queued");
    mem.read_latency_min = 2;
    mem.read_latency_max = 20;

    manager.read(21, 64'h5_0001_3000, 1);
    expect_write_flagged(probe, "input two places behind", "of after_next q0 slot 2");

    manager.read(24, 64'h5_0001_0000, 2);
    expect_write_flagged(probe, "burst over two jobs' inputs",
                         "runs over the inputs of several jobs");

    manager.write(18, 64'h5_0004_0000, 1);
    expect_write_flagged(probe, "no buffer", "outside every live buffer");
    void'(mem.listeners.pop_back());
  endtask

  initial begin
    bit [31:0] value;
    logic [1:0] resp;
    longint unsigned protocol_before;

    ctrl.rst_ni = 1'b0;
    ctrl.test_en = 1'b0;
    ctrl.qreqn = 1'b1;
    mem = new(axi, ctrl);
    manager = new(axi, ctrl);
    driver = new(lite);
    registers = new(lite);
    driver.drive_idle();
    fork
      mem.run();
      manager.run();
      registers.run();
      driver.monitor();
    join_none
    repeat (4) @(posedge clk);
    #(DriveDelay);
    ctrl.rst_ni = 1'b1;

    // Random latency with reordering and interleaving
    random_traffic(120, 64'h1_0000_0000);
    if (manager.reads_done == 0 || manager.out_of_order == 0 || manager.interleaved == 0) begin
      ev_tb_log::error("selftest", $sformatf(
                       "reads %0d, out of order %0d, interleaved %0d",
                       manager.reads_done,
                       manager.out_of_order,
                       manager.interleaved
                       ));
    end

    // Far memory, in order, no interleaving
    mem.set_far();
    mem.reorder = 0;
    mem.interleave = 0;
    manager.min_latency = '1;
    manager.out_of_order = 0;
    manager.interleaved = 0;
    random_traffic(40, 64'h2_0000_0000);
    if (manager.min_latency < 300) begin
      ev_tb_log::error("selftest", $sformatf(
                       "far memory answered after %0d cycles", manager.min_latency));
    end
    if (manager.out_of_order != 0 || manager.interleaved != 0) begin
      ev_tb_log::error("selftest", "in-order memory reordered or interleaved");
    end
    mem.read_latency_min = 2;
    mem.read_latency_max = 20;
    mem.write_latency_min = 2;
    mem.write_latency_max = 20;
    mem.reorder = 1;
    mem.interleave = 1;

    // Injected errors; a refused write leaves the memory as it was
    mem.add_error_range(64'h3_0000_0100, 64, 1, 0, ev_pkg::AxiRespSlverr);
    mem.add_error_range(64'h3_0000_1000, 128, 0, 1, ev_pkg::AxiRespDecerr);
    manager.read(3, 64'h3_0000_0100, 1, ev_pkg::AxiRespSlverr);
    manager.read(4, 64'h3_0000_0140, 2, ev_pkg::AxiRespOkay);
    mem.set_line(64'h3_0000_1000 >> 6, '0);
    manager.write(5, 64'h3_0000_1000, 2, ev_pkg::AxiRespDecerr);
    wait_idle("errors", 10_000);
    if (mem.get_line(64'h3_0000_1000 >> 6) != '0) begin
      ev_tb_log::error("selftest", "a write with DECERR changed memory");
    end
    mem.clear_error_ranges();

    // Protocol faults must be caught: a burst over a 4 KiB boundary, and a
    // first-beat strobe below the start address
    protocol_before = mem.protocol_errors;
    mem.expected_faults = 2;
    manager.read(6, 64'h3_0000_0FC0, 2);
    manager.write(7, 64'h3_0000_2002, 1, ev_pkg::AxiRespOkay, 1);
    wait_idle("protocol faults", 10_000);
    if (mem.protocol_errors != protocol_before + 2 || mem.expected_faults != 0) begin
      ev_tb_log::error("selftest",
                       "a read across 4 KiB or a strobe below the address was not flagged");
    end
    mem.expected_faults = 0;

    // WLAST and burst-length faults, one burst at a time
    manager.write_fault(8, 64'h4_0000_0000, 4, 2, 1);
    expect_flagged("WLAST early", '{"WLAST on beat 2 of the 4-beat burst", "got 2 W beats"});
    manager.write_fault(9, 64'h4_0000_1000, 2, 3, 2);
    expect_flagged("W burst longer than its AW",
                   '{
                       "no WLAST on the last beat of the 2-beat burst",
                       "WLAST on beat 3 of the 2-beat burst",
                       "got 3 W beats"
                   });
    manager.write_fault(10, 64'h4_0000_2000, 65, 65, 64);
    expect_flagged("AW over a page", '{"longer than the 64 beats", "crosses a 4 KiB boundary"});
    manager.write_fault(11, 64'h4_0000_4000, 1, 258, 257);
    expect_flagged(
        "W without WLAST",
        '{"no WLAST on the last beat of the 1-beat burst", "runs past 256 beats without WLAST"});

    // Write bursts of a queued job, of an ended one, and the other buffer checks
    if (ev_write_check::self_check() != 0) begin
      ev_tb_log::error("selftest",
                       "the write-burst check misses a planted fault on made-up bursts");
    end
    write_check_faults();

    // Reset with traffic open clears the memory's transfers
    for (int i = 0; i < 20; i++) manager.read(i, 64'h1_0000_0000 + 4096 * i, 32);
    // Reset moves half-way between the clock edge and the drive point, as an
    // asynchronous reset of the stubs would
    repeat (30) @(posedge clk);
    #(DriveDelay / 2);
    ctrl.rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    manager.clear();
    #(DriveDelay / 2);
    ctrl.rst_ni = 1'b1;
    repeat (2) @(posedge clk);
    if (!mem.idle()) ev_tb_log::error("selftest", "memory kept transfers through reset");
    random_traffic(20, 64'h1_0000_0000);

    // Register driver against the register file
    for (int i = 0; i < 200; i++) begin
      bit [31:0] addr = 32'(4 * $urandom_range(1023, 0));
      bit [31:0] data = $urandom();
      driver.write_reg(addr, data);
      driver.read_reg(addr, value);
      if (value != data)
        ev_tb_log::error("selftest", $sformatf("register 0x%0h read 0x%0h", addr, value));
    end
    driver.write(32'h40, 32'h1234, resp, 4'h3);
    if (resp != ev_pkg::AxiRespSlverr)
      ev_tb_log::error("selftest", "partial strobe write not refused");

    if (ev_tb_log::errors != 0) $fatal(1, "FAIL selftest: %0d errors", ev_tb_log::errors);
    $display("PASS selftest: %0d reads, %0d writes, %0d register accesses", manager.reads_done,
             manager.writes_done, driver.accesses);
    $finish;
  end
endmodule
