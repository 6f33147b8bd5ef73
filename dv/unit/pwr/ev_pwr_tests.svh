// Tests of tb_ev_pwr, run in order from one reset. The monitor checks every cycle.

localparam int unsigned NumCauses = 6 + NumGates;

function automatic string cause_name(int unsigned cause);
  case (cause)
    0: return "runnable";
    1: return "csr_busy";
    2: return "axil_pending";
    3: return "awvalid";
    4: return "arvalid";
    5: return "axi_outstanding";
    default: return $sformatf("unit_active[%0d]", cause - 6);
  endcase
endfunction

task automatic set_cause(int unsigned cause, logic value);
  case (cause)
    0: csr_runnable = value;
    1: csr_busy = value;
    2: csr_axil_pending = value;
    3: axil_awvalid = value;
    4: axil_arvalid = value;
    5: axi_outstanding = value;
    default: unit_active[cause-6] = value;
  endcase
endtask

task automatic begin_test(string name);
  test_name = name;
  idle_inputs();
  run_state();
endtask

task automatic end_test(int unsigned errors_before);
  if (errors == errors_before) $display("PASS ev_pwr %s:", test_name);
  else $display("FAIL ev_pwr %s: %0d errors", test_name, errors - errors_before);
endtask

// Reset with qreqn_i high: the register port opens and the block runs as soon as the
// synchronizer passes qreqn_i
task automatic test_reset_run();
  idle_inputs();
  axil_awvalid = 1;
  axil_arvalid = 1;
  apply_reset(1);
  axil_awvalid = 0;
  axil_arvalid = 0;
  repeat (HoldCycles) begin
    expect_true(csr_hold && !qacceptn,
                "register port open before qreqn_i is through the synchronizer");
    step();
  end
  expect_true(!csr_hold, $sformatf("register port held in cycle %0d after reset", HoldCycles + 1));
  step();
  expect_true(qacceptn && !qdeny, $sformatf("not running in cycle %0d after reset", ExitCycles + 1
              ));
  step(8);
endtask

// Reset with qreqn_i low: stopped, port held, until qreqn_i rises
task automatic test_reset_stopped();
  idle_inputs();
  apply_reset(0);
  repeat (300) begin
    expect_true(!qacceptn && !qdeny && csr_hold, "left the stopped state without an exit");
    step();
  end
  exit_stopped();
  expect_true(!csr_hold, "register port held after the exit");
  step(4);
endtask

// Idle request: accepted after exactly AcceptCycles, port held, then the exit
task automatic test_accept_idle();
  int unsigned taken;
  begin_test("accept_idle");
  step(100);
  request_accept(taken);
  expect_true(taken == AcceptCycles, $sformatf(
              "idle accept after %0d cycles, expected %0d", taken, AcceptCycles));
  $display("INFO  [accept_idle] accepted %0d cycles after qreqn_i fell", taken);
  repeat (50) begin
    expect_true(csr_hold && !qacceptn && !qdeny, "stopped state not kept");
    step();
  end
  exit_stopped();
  step(10);
endtask

// Every cause present when qreqn_i falls denies, and the deny holds until qreqn_i rises
task automatic test_deny_causes();
  int unsigned taken;
  begin_test("deny_causes");
  for (int unsigned cause = 0; cause < NumCauses; cause++) begin
    set_cause(cause, 1);
    step();
    qreqn = 0;
    wait_q(1, 1, AcceptBound, taken);
    expect_true(qacceptn, $sformatf("accepted with %s", cause_name(cause)));
    repeat ($urandom_range(
        40, 1
    )) begin
      expect_true(qdeny && csr_hold && !csr_irq_flush, $sformatf(
                  "denied state not kept with %s", cause_name(cause)));
      step();
    end
    set_cause(cause, 0);
    step($urandom_range(5, 0));
    expect_true(qdeny, "deny dropped before qreqn_i rose");
    qreqn = 1;
    wait_q(1, 0, ExitCycles + 1, taken);
    expect_true(taken == ExitCycles, $sformatf(
                "QDENY fell %0d cycles after qreqn_i rose, expected %0d", taken, ExitCycles));
    step(2);
  end
endtask

// A cause that shows up inside the decision window denies. One that shows up before it,
// while qreqn_i is still in the synchronizer, or after it, while the interrupts are
// flushed, does not, and the accept goes ahead.
task automatic test_decision_window();
  int unsigned taken;
  begin_test("decision_window");
  for (int unsigned cause = 0; cause < NumCauses; cause++) begin
    for (int unsigned offset = 1; offset <= SyncCycles + DecideCycles + 4; offset++) begin
      qreqn = 0;
      step(offset);
      set_cause(cause, 1);
      step();
      set_cause(cause, 0);
      if (offset > SyncCycles && offset <= SyncCycles + DecideCycles) begin
        wait_q(1, 1, AcceptBound, taken);
      end else begin
        wait_q(0, 0, AcceptBound, taken);
      end
      qreqn = 1;
      wait_q(1, 0, ExitCycles + 1, taken);
      step(2);
    end
  end
endtask

// With the clock stopped after an accept, a raw AWVALID or ARVALID raises qactive_o
task automatic test_wake_stopped();
  int unsigned taken;
  begin_test("wake_stopped");
  for (int unsigned wake = 0; wake < 2; wake++) begin
    request_accept(taken);
    step(2);
    clk_run = 0;
    #(20 * HalfPeriod);
    expect_true(!qactive, "qactive_o high while stopped and idle");
    if (wake == 0) axil_awvalid = 1;
    else axil_arvalid = 1;
    #(HalfPeriod);
    expect_true(
        qactive, $sformatf(
        "%s did not raise qactive_o with the clock stopped", (wake == 0) ? "AWVALID" : "ARVALID"));
    expect_true(csr_hold, "register port open with the clock stopped");
    #(4 * HalfPeriod);
    clk_run = 1;
    step(3);
    expect_true(qactive && !qacceptn, "stopped state or qactive_o lost on the clock restart");
    exit_stopped();
    step(3);
    axil_awvalid = 0;
    axil_arvalid = 0;
    step(3);
  end
endtask

// Random activity with long idle stretches, units used in bursts and two never
task automatic test_gates_random();
  logic [NumGates-1:0] used;
  begin_test("gates_random");
  used = '1;
  used[ev_pkg::GateLoc] = 0;
  used[ev_pkg::GateKes] = 0;
  for (int unsigned burst = 0; burst < 60; burst++) begin
    int unsigned length;
    length = $urandom_range(200, 1);
    for (int unsigned cycle_index = 0; cycle_index < length; cycle_index++) begin
      for (int unsigned gate = 0; gate < NumGates; gate++) begin
        unit_active[gate] = used[gate] && ($urandom_range(99, 0) < 30);
      end
      step();
    end
    unit_active = '0;
    step($urandom_range(2 * IdleCycles, 1));
  end
  step(IdleCycles);
  expect_true(gate_en == '0, "enables high after the engine went idle");
endtask

// Units the job does not use are never enabled (ev_loc and ev_kes during ENCODE)
task automatic test_gates_unused();
  int unsigned seen_loc = 0;
  int unsigned seen_kes = 0;
  begin_test("gates_unused");
  repeat (2000) begin
    unit_active = NumGates'($urandom());
    unit_active[ev_pkg::GateLoc] = 0;
    unit_active[ev_pkg::GateKes] = 0;
    step();
    seen_loc += gate_en[ev_pkg::GateLoc];
    seen_kes += gate_en[ev_pkg::GateKes];
  end
  expect_true(seen_loc == 0 && seen_kes == 0, $sformatf(
              "ev_loc enabled %0d cycles, ev_kes %0d, with no activity", seen_loc, seen_kes));
  unit_active = '0;
  step(IdleCycles);
endtask

// Once idle for 64 cycles, no enable pulses while everything but the units moves,
// including whole quiesce handshakes. New work enables its unit in its first cycle.
task automatic test_gates_asleep();
  int unsigned taken;
  begin_test("gates_asleep");
  unit_active = '1;
  step();
  unit_active = '0;
  step(IdleCycles);
  for (int unsigned round = 0; round < 20; round++) begin
    repeat ($urandom_range(
        50, 1
    )) begin
      {csr_runnable, csr_busy, csr_axil_pending, axil_awvalid, axil_arvalid,
       axi_outstanding} = 6'($urandom());
      expect_true(gate_en == '0, "clock enable pulse while asleep");
      step();
    end
    idle_inputs();
    request_accept(taken);
    step($urandom_range(10, 0));
    expect_true(gate_en == '0, "clock enable pulse while quiesced");
    exit_stopped();
  end
  for (int unsigned gate = 0; gate < NumGates; gate++) begin
    unit_active = '0;
    unit_active[gate] = 1;
    #(DriveDelay);
    expect_true(gate_en == unit_active, $sformatf(
                "unit %0d not enabled alone in its first active cycle", gate));
    step();
    unit_active = '0;
    step(IdleCycles);
  end
endtask

// Reset while stopped, while the request is decided or flushed, and while denied
task automatic test_reset_in_quiesce();
  int unsigned taken;
  begin_test("reset_in_quiesce");
  for (int unsigned qreqn_at_reset = 0; qreqn_at_reset < 2; qreqn_at_reset++) begin
    // Stopped
    request_accept(taken);
    step(5);
    apply_reset(qreqn_at_reset[0]);
    step(ExitCycles);
    expect_true(qacceptn == qreqn_at_reset[0] && !qdeny, "state after reset from stopped");
    if (!qacceptn) exit_stopped();
    step(3);

    // Every cycle of the decision and the flush
    for (int unsigned offset = 1; offset <= AcceptCycles + 1; offset++) begin
      qreqn = 0;
      step(offset);
      apply_reset(qreqn_at_reset[0], $urandom_range(3, 1));
      step(ExitCycles);
      expect_true(qacceptn == qreqn_at_reset[0] && !qdeny, $sformatf(
                  "state after reset %0d cycles into a request", offset));
      if (!qacceptn) exit_stopped();
      step(2);
    end

    // Denied
    csr_busy = 1;
    qreqn = 0;
    wait_q(1, 1, AcceptBound, taken);
    csr_busy = 0;
    step(3);
    apply_reset(qreqn_at_reset[0]);
    step(ExitCycles);
    expect_true(qacceptn == qreqn_at_reset[0] && !qdeny, "state after reset from denied");
    if (!qacceptn) exit_stopped();
    step(3);
  end
endtask

// Random handshakes with random work, checked by the monitor alone
task automatic test_random_handshakes();
  int unsigned taken;
  int unsigned clear_at;
  begin_test("random_handshakes");
  repeat (300) begin
    for (int unsigned cause = 0; cause < NumCauses; cause++) set_cause(cause, 0);
    if ($urandom_range(1, 0)) set_cause($urandom_range(NumCauses - 1, 0), 1);
    step($urandom_range(3, 0));
    qreqn = 0;
    clear_at = $urandom_range(8, 0);
    taken = 0;
    while (qacceptn && !qdeny && taken < AcceptBound) begin
      if (taken == clear_at) idle_inputs();
      step();
      taken++;
    end
    idle_inputs();
    step($urandom_range(20, 0));
    qreqn = 1;
    wait_q(1, 0, 2 * ExitCycles, taken);
    step($urandom_range(5, 0));
  end
endtask

task automatic run_tests(string only);
  int unsigned errors_before;
  string names[$];
  names = '{
      "reset_run",
      "reset_stopped",
      "accept_idle",
      "deny_causes",
      "decision_window",
      "wake_stopped",
      "gates_random",
      "gates_unused",
      "gates_asleep",
      "reset_in_quiesce",
      "random_handshakes"
  };
  foreach (names[index]) begin
    if (only != "all" && only != names[index]) continue;
    errors_before = errors;
    test_name = names[index];
    case (names[index])
      "reset_run": test_reset_run();
      "reset_stopped": test_reset_stopped();
      "accept_idle": test_accept_idle();
      "deny_causes": test_deny_causes();
      "decision_window": test_decision_window();
      "wake_stopped": test_wake_stopped();
      "gates_random": test_gates_random();
      "gates_unused": test_gates_unused();
      "gates_asleep": test_gates_asleep();
      "reset_in_quiesce": test_reset_in_quiesce();
      "random_handshakes": test_random_handshakes();
      default: fail($sformatf("unknown test %s", names[index]));
    endcase
    end_test(errors_before);
  end
endtask
