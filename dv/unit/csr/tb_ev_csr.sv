// ev_csr unit testbench top

import ev_csr_regs_pkg::*;

`include "ev_tb_log.svh"
`include "ev_csr_env.svh"
`include "ev_csr_sw.svh"
`include "ev_csr_tests.svh"

module tb_ev_csr;
  localparam ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault;
  localparam logic [5:1] JobsBuilt = 5'b11111;
  localparam time ClockPeriod = 10ns;

  logic clk = 0;
  always #(ClockPeriod / 2) clk = !clk;

  ev_csr_unit_if unit_if (.clk_i(clk));

  ev_csr #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (unit_if.rst_ni),
      .jobs_built_i     (JobsBuilt),
      .axil_req_i       (unit_if.axil_req),
      .axil_rsp_o       (unit_if.axil_rsp),
      .fetch_req_o      (unit_if.fetch_req),
      .fetch_req_valid_o(unit_if.fetch_req_valid),
      .fetch_req_ready_i(unit_if.fetch_req_ready),
      .fetch_rsp_i      (unit_if.fetch_rsp),
      .fetch_rsp_valid_i(unit_if.fetch_rsp_valid),
      .fetch_rsp_ready_o(unit_if.fetch_rsp_ready),
      .job_o            (unit_if.job),
      .job_valid_o      (unit_if.job_valid),
      .job_ready_i      (unit_if.job_ready),
      .job_abort_o      (unit_if.job_abort),
      .job_end_i        (unit_if.job_end),
      .job_end_valid_i  (unit_if.job_end_valid),
      .job_end_ready_o  (unit_if.job_end_ready),
      .cpl_req_o        (unit_if.cpl_req),
      .cpl_req_valid_o  (unit_if.cpl_req_valid),
      .cpl_req_ready_i  (unit_if.cpl_req_ready),
      .cpl_rsp_i        (unit_if.cpl_rsp),
      .cpl_rsp_valid_i  (unit_if.cpl_rsp_valid),
      .cpl_rsp_ready_o  (unit_if.cpl_rsp_ready),
      .hold_i           (unit_if.hold),
      .irq_flush_i      (unit_if.irq_flush),
      .runnable_o       (unit_if.runnable),
      .busy_o           (unit_if.busy),
      .axil_pending_o   (unit_if.axil_pending),
      .irq_o            (unit_if.irq)
  );

  // A global halt in the cycle that software clears the one before it
  always @(posedge clk) begin
    if (unit_if.rst_ni && dut.write_status && dut.write_data[ev_csr_regs_pkg::StatusHaltedBit] &&
        dut.halt && dut.halted_q)
      unit_if.halt_clear_hits++;
  end

  // Aborts written in the cycle of their queue's fetch grant
  for (genvar queue = 0; queue < ev_pkg::NumQueues; queue++) begin : g_abort_grant
    always @(posedge clk) begin
      if (unit_if.rst_ni && dut.g_queue[queue].u_queue.abort_start &&
          dut.g_queue[queue].u_queue.fetch_grant_i)
        unit_if.abort_grant_hits++;
    end
  end

  // Tail writes and dispatches of queue 0, and the records formed for queue 1
  always @(posedge clk) begin
    if (unit_if.rst_ni) begin
      if (dut.g_queue[0].u_queue.write_tail) unit_if.tail_write_cycles.push_back(unit_if.cycle);
      if (dut.g_queue[0].u_queue.dispatch_i) unit_if.dispatch_cycles.push_back(unit_if.cycle);
      if (dut.u_sched.record_form && dut.u_sched.active_q == 1)
        unit_if.blocker_form_cycles.push_back(unit_if.cycle);
    end
  end

  // Expected BUILD and JOBS words, from the configuration
  function automatic bit [31:0] build_word();
    bit [31:0] value;
    value = '0;
    value[ev_csr_regs_pkg::BuildSymBitsShift+:ev_csr_regs_pkg::BuildSymBitsWidth] =
        8'(Cfg.sym_width);
    value[ev_csr_regs_pkg::BuildLanesShift+:ev_csr_regs_pkg::BuildLanesWidth] = 8'(Cfg.lanes);
    value[ev_csr_regs_pkg::BuildMaxLgNShift+:ev_csr_regs_pkg::BuildMaxLgNWidth] = 4'(Cfg.lg_n_max);
    value[ev_csr_regs_pkg::BuildQueuesShift+:ev_csr_regs_pkg::BuildQueuesWidth] =
        4'(ev_pkg::NumQueues);
    value[ev_csr_regs_pkg::BuildVersionShift+:ev_csr_regs_pkg::BuildVersionWidth] =
        ev_csr_regs_pkg::BuildVersion;
    return value;
  endfunction

  initial begin
    ev_csr_tests tests;
    string test_name;
    int unsigned timeout_cycles;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("TIMEOUT=%d", timeout_cycles)) timeout_cycles = 2000000;
    ev_csr_watchdog::test_name = test_name;

    unit_if.rst_ni = 0;
    unit_if.axil_req = '0;
    unit_if.hold = 0;
    unit_if.irq_flush = 0;
    tests = new(unit_if, build_word(), 32'(JobsBuilt) << 1);
    tests.start_models();
    tests.reset_block();

    fork
      begin
        tests.run(test_name);
        repeat (20) @(negedge clk);
      end
      begin
        repeat (timeout_cycles) @(negedge clk);
        ev_tb_log::error("tb", $sformatf(
                         "test %s hit the %0d-cycle limit", test_name, timeout_cycles));
      end
    join_any

    if (ev_tb_log::errors == 0 && tests.host.accesses > 0) begin
      int unsigned aborted = 0;
      foreach (tests.sb.records[i])
      if (tests.sb.records[i].req.record.status == ev_pkg::CplAborted) aborted++;
      $display(
          "PASS ev_csr %s: %0d register accesses, %0d jobs, %0d records (%0d aborted), %0d cycles",
          test_name, tests.host.accesses, tests.sb.jobs.size(), tests.sb.records.size(), aborted,
          unit_if.cycle);
    end else begin
      $display("FAIL ev_csr %s: %0d errors", test_name, ev_tb_log::errors);
    end
    $finish;
  end
endmodule
