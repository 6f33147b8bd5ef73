// ev_pwr unit testbench: clock enables and Q-channel against the host interface rules

module tb_ev_pwr;

  localparam int unsigned NumGates = ev_pkg::NumGates;
  localparam int unsigned IdleCycles = 64;
  localparam int unsigned AcceptBound = 256;
  localparam int unsigned DecideCycles = 4;
  localparam int unsigned FlushToAccept = 3;
  // Cycle counts of the host interface, from the first cycle with qreqn_i low or high
  localparam int unsigned SyncCycles = 2;
  localparam int unsigned HoldCycles = SyncCycles;
  localparam int unsigned FirstDenyCycles = SyncCycles + 2;
  localparam int unsigned LastDenyCycles = FirstDenyCycles + DecideCycles - 1;
  localparam int unsigned AcceptCycles = SyncCycles + 1 + DecideCycles + 4;
  localparam int unsigned ExitCycles = SyncCycles + 1;
  localparam time HalfPeriod = 5;
  localparam time DriveDelay = 1;

  // Clock that the tests can stop low
  logic clk;
  logic clk_run;

  initial begin
    clk = 1'b0;
    clk_run = 1'b1;
    forever begin
      #(HalfPeriod);
      if (clk_run || clk) clk = !clk;
    end
  end

  // Stimulus
  logic rst_n;
  logic [NumGates-1:0] unit_active;
  logic csr_runnable;
  logic csr_busy;
  logic csr_axil_pending;
  logic axil_awvalid;
  logic axil_arvalid;
  logic axi_outstanding;
  logic qreqn;

  // Design outputs
  logic [NumGates-1:0] gate_en;
  logic csr_hold;
  logic csr_irq_flush;
  logic qacceptn;
  logic qdeny;
  logic qactive;

  ev_pwr #(
      .Cfg(ev_pkg::EvCfgDefault)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .unit_active_i(unit_active),
      .csr_runnable_i(csr_runnable),
      .csr_busy_i(csr_busy),
      .csr_axil_pending_i(csr_axil_pending),
      .axil_awvalid_i(axil_awvalid),
      .axil_arvalid_i(axil_arvalid),
      .axi_outstanding_i(axi_outstanding),
      .gate_en_o(gate_en),
      .csr_hold_o(csr_hold),
      .csr_irq_flush_o(csr_irq_flush),
      .qreqn_i(qreqn),
      .qacceptn_o(qacceptn),
      .qdeny_o(qdeny),
      .qactive_o(qactive)
  );

  // Error counting
  int unsigned errors = 0;
  int unsigned checks = 0;
  string test_name = "";

  function automatic void fail(string message);
    errors++;
    $display("ERROR [%s] %0t: %s", test_name, $time, message);
    if (errors > 40) $fatal(1, "tb_ev_pwr: too many errors");
  endfunction

  function automatic void expect_true(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // Every deny cause, as the host interface lists it
  function automatic logic work_now();
    return csr_runnable || csr_busy || csr_axil_pending || axil_awvalid || axil_arvalid ||
        axi_outstanding || (|unit_active);
  endfunction

  // Monitor. Samples mid-cycle, after the stimulus of the cycle has settled. Its model
  // counts, per unit, the cycles since the unit was last active, and delays qreqn_i by
  // the two flops of the synchronizer (qreqn_seen), which reset low.
  int unsigned since_active[NumGates];
  int unsigned cycle = 0;
  int unsigned cycles_out_of_reset = 0;
  logic prev_qreqn;
  logic qreqn_seen;
  logic qreqn_delay[SyncCycles];
  int unsigned qreqn_age;
  int unsigned prev_qreqn_age;
  logic prev_qreqn_seen;
  logic prev_csr_hold;
  logic prev_qacceptn;
  logic prev_qdeny;
  logic prev_rst_n;
  logic first_qreqn;
  bit request_open;
  int unsigned request_age;
  bit request_work_seen;
  bit flush_seen;
  int unsigned flush_first_age;
  int unsigned accepts = 0;
  int unsigned denies = 0;
  int unsigned request_latency;

  function automatic void monitor_reset();
    for (int unsigned gate = 0; gate < NumGates; gate++) since_active[gate] = IdleCycles;
    request_open = 0;
    cycles_out_of_reset = 0;
    foreach (qreqn_delay[stage]) qreqn_delay[stage] = 1'b0;
    qreqn_seen = 1'b0;
    qreqn_age  = 0;
  endfunction

  initial monitor_reset();

  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      expect_true(qacceptn === 1'b0 && qdeny === 1'b0 && qactive === 1'b0, $sformatf(
                  "during reset qacceptn %b qdeny %b qactive %b", qacceptn, qdeny, qactive));
      expect_true(gate_en === '1, "a clock enable low during reset");
      monitor_reset();
    end else begin
      cycles_out_of_reset++;
      if (cycles_out_of_reset == 1) first_qreqn = qreqn;
      qreqn_seen = qreqn_delay[SyncCycles-1];
      for (int stage = SyncCycles - 1; stage > 0; stage--)
      qreqn_delay[stage] = qreqn_delay[stage-1];
      qreqn_delay[0] = qreqn;
      prev_qreqn_age = qreqn_age;
      qreqn_age = (cycles_out_of_reset == 1 || qreqn != prev_qreqn) ? 0 : qreqn_age + 1;
      check_gates();
      check_qchannel();
    end
    prev_qreqn = qreqn;
    prev_qreqn_seen = qreqn_seen;
    prev_csr_hold = csr_hold;
    prev_qacceptn = qacceptn;
    prev_qdeny = qdeny;
    prev_rst_n = rst_n;
  end

  // A unit's enable is high while it is active and for 63 cycles after, and low from
  // its 64th idle cycle on
  function automatic void check_gates();
    for (int unsigned gate = 0; gate < NumGates; gate++) begin
      logic expected;
      expected = unit_active[gate] || (since_active[gate] < IdleCycles);
      expect_true(!$isunknown(gate_en[gate]), $sformatf("gate_en[%0d] unknown", gate));
      if (unit_active[gate])
        expect_true(gate_en[gate], $sformatf("unit %0d active with its enable low", gate));
      if (since_active[gate] >= IdleCycles && !unit_active[gate])
        expect_true(!gate_en[gate], $sformatf(
                    "unit %0d enabled after %0d idle cycles", gate, since_active[gate]));
      else
        expect_true(gate_en[gate] == expected, $sformatf(
                    "unit %0d enable %b, expected %b (%0d cycles since active)",
                    gate,
                    gate_en[gate],
                    expected,
                    since_active[gate]
                    ));
      since_active[gate] = unit_active[gate] ? 1 :
          ((since_active[gate] < IdleCycles) ? since_active[gate] + 1 : IdleCycles);
    end
  endfunction

  function automatic void check_qchannel();
    expect_true(!$isunknown({qacceptn, qdeny, qactive, csr_hold, csr_irq_flush}),
                "Q-channel or ev_csr control output unknown");
    expect_true(qactive == work_now(), $sformatf("qactive %b with work %b", qactive, work_now()));
    expect_true(!qdeny || qacceptn, "QDENY high with QACCEPTn low");

    // The register port is held from the fall of qreqn_i, as the block sees it, until the
    // block runs again
    if (!qreqn_seen) expect_true(csr_hold, "readys not held with qreqn_i low");
    if (qreqn_seen && qacceptn && !qdeny) expect_true(!csr_hold, "readys held in the run state");
    if (qreqn_seen && (!qacceptn || qdeny))
      expect_true(!csr_hold, "readys still held after qreqn_i rose");
    if (csr_irq_flush)
      expect_true(!qreqn_seen && qacceptn && !qdeny, "interrupt flush outside a quiesce decision");

    // After reset the block runs only if qreqn_i was high, once the synchronizer passes it
    if (cycles_out_of_reset <= ExitCycles)
      expect_true(!qacceptn && !qdeny, $sformatf(
                  "Q-channel not stopped in cycle %0d after reset", cycles_out_of_reset));
    if (cycles_out_of_reset == ExitCycles + 1)
      expect_true(qacceptn == first_qreqn, $sformatf(
                  "qacceptn %b in cycle %0d after reset with qreqn_i %b",
                  qacceptn,
                  cycles_out_of_reset,
                  first_qreqn
                  ));

    if (cycles_out_of_reset >= 2) begin
      // Output edges allowed by the four-phase handshake
      if (prev_qacceptn && !qacceptn)
        expect_true(!prev_qreqn_seen && !prev_qdeny, "QACCEPTn fell without a request");
      if (!prev_qacceptn && qacceptn) expect_true(prev_qreqn_seen, "QACCEPTn rose without an exit");
      if (!prev_qdeny && qdeny)
        expect_true(!prev_qreqn_seen && prev_qacceptn, "QDENY rose without a request");
      if (prev_qdeny && !qdeny) expect_true(prev_qreqn_seen, "QDENY fell before QREQn rose");

      // Exact cycle counts of the host interface, from the last edge of qreqn_i before
      // this cycle, since the controller may answer in the cycle that it sees the change
      if (csr_hold != prev_csr_hold)
        expect_true(csr_hold == !prev_qreqn && prev_qreqn_age + 1 == HoldCycles, $sformatf(
                    "hold went to %b %0d cycles after qreqn_i went to %b, expected %0d",
                    csr_hold,
                    prev_qreqn_age + 1,
                    prev_qreqn,
                    HoldCycles
                    ));
      if (prev_qacceptn && !qacceptn)
        expect_true(
            !prev_qreqn && prev_qreqn_age + 1 == AcceptCycles, $sformatf(
            "accepted %0d cycles after qreqn_i fell, expected %0d", prev_qreqn_age + 1, AcceptCycles
            ));
      if (!prev_qdeny && qdeny)
        expect_true(
            !prev_qreqn && prev_qreqn_age + 1 >= FirstDenyCycles &&
                        prev_qreqn_age + 1 <= LastDenyCycles,
            $sformatf(
            "denied %0d cycles after qreqn_i fell, expected %0d to %0d",
            prev_qreqn_age + 1,
            FirstDenyCycles,
            LastDenyCycles
            ));
      if ((!prev_qacceptn && qacceptn) || (prev_qdeny && !qdeny))
        expect_true(
            prev_qreqn && prev_qreqn_age + 1 == ExitCycles, $sformatf(
            "running %0d cycles after qreqn_i rose, expected %0d", prev_qreqn_age + 1, ExitCycles));

      // Request bookkeeping: opened at the first cycle with qreqn_i seen low in the run state
      if (!request_open && prev_qreqn_seen && !qreqn_seen && prev_qacceptn && !prev_qdeny) begin
        request_open = 1;
        request_age = 0;
        request_work_seen = 0;
        flush_seen = 0;
      end
      if (request_open) begin
        if (qacceptn && !qdeny) begin
          if (request_age >= 1 && request_age <= DecideCycles) begin
            request_work_seen |= work_now();
          end
          if (csr_irq_flush && !flush_seen) begin
            flush_seen = 1;
            flush_first_age = request_age;
          end
          expect_true(request_age <= AcceptBound, $sformatf(
                      "request open for %0d cycles", request_age));
          request_age++;
        end else begin
          request_latency = request_age;
          if (!qacceptn) begin
            accepts++;
            expect_true(!request_work_seen, "accepted with work in the decision window");
            expect_true(flush_seen && request_age - flush_first_age >= FlushToAccept,
                        "accepted without the interrupt flush ahead of it");
          end else begin
            denies++;
            expect_true(request_work_seen, "denied with no work in the decision window");
            expect_true(!flush_seen, "interrupt flush ahead of a deny");
          end
          request_open = 0;
        end
      end
    end
  endfunction

  // Drivers
  task automatic idle_inputs();
    unit_active = '0;
    csr_runnable = 0;
    csr_busy = 0;
    csr_axil_pending = 0;
    axil_awvalid = 0;
    axil_arvalid = 0;
    axi_outstanding = 0;
  endtask

  task automatic step(int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
    #(DriveDelay);
  endtask

  // Reset as ev_top gives it: asserted at once, released after a clock edge
  task automatic apply_reset(bit qreqn_value, int unsigned cycles = 4);
    #(DriveDelay);
    rst_n = 0;
    qreqn = qreqn_value;
    step(cycles);
    rst_n = 1;
  endtask

  task automatic wait_q(bit want_acceptn, bit want_deny, int unsigned limit,
                        output int unsigned taken);
    taken = 0;
    while (!(qacceptn == want_acceptn && qdeny == want_deny) && taken < limit) begin
      step();
      taken++;
    end
    expect_true(qacceptn == want_acceptn && qdeny == want_deny, $sformatf(
                "no QACCEPTn %b QDENY %b within %0d cycles", want_acceptn, want_deny, limit));
  endtask

  task automatic run_state();
    int unsigned taken;
    if (!qacceptn || qdeny) begin
      qreqn = 1;
      wait_q(1, 0, 2 * ExitCycles, taken);
    end
    qreqn = 1;
    step();
  endtask

  task automatic request_accept(output int unsigned taken);
    qreqn = 0;
    wait_q(0, 0, AcceptBound, taken);
  endtask

  task automatic exit_stopped();
    int unsigned taken;
    qreqn = 1;
    wait_q(1, 0, ExitCycles + 1, taken);
    expect_true(taken == ExitCycles, $sformatf(
                "exit took %0d cycles, expected %0d", taken, ExitCycles));
  endtask

  `include "ev_pwr_tests.svh"

  initial begin
    string only;
    if (!$value$plusargs("TEST=%s", only)) only = "all";
    idle_inputs();
    qreqn = 1;
    rst_n = 0;
    step(4);
    rst_n = 1;
    step(4);
    run_tests(only);
    if (errors != 0) $fatal(1, "FAIL ev_pwr: %0d errors", errors);
    $display("PASS ev_pwr: %0d checks, %0d accepts, %0d denies", checks, accepts, denies);
    $finish;
  end

endmodule
