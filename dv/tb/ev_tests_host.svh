// Rings, arbitration, interrupts, aborts, errors and reset

// Weighted round-robin over eight busy queues. The completion ring is filled
// first, so every queue has its descriptor buffered when dispatch resumes and
// the order is fixed exactly by the weights.
class ev_test_all_queues extends ev_test_base;
  int unsigned rounds = 2;

  function new(ev_env env);
    super.new(env, "all_queues");
  endfunction

  virtual function void configure();
    mem.set_fast();
    host.cq_lg = 3;
    foreach (host.weight[q]) begin
      host.weight[q]  = q;
      host.ring_lg[q] = 5;
    end
  endfunction

  // Order of dispatches for the given job counts, from scheduler state (g, c)
  static function void wrr_order(int unsigned counts[ev_pkg::NumQueues],
                                 int unsigned weights[ev_pkg::NumQueues], ref int unsigned g,
                                 ref int unsigned c, ref int order[$]);
    forever begin
      int pick = -1;
      if (counts[g] > 0 && c > 0) begin
        pick = g;
        c--;
      end else begin
        for (int step = 1; step <= ev_pkg::NumQueues; step++) begin
          int unsigned q = (g + step) % ev_pkg::NumQueues;
          if (counts[q] > 0) begin
            pick = q;
            g = q;
            c = weights[q];
            break;
          end
        end
      end
      if (pick < 0) return;
      counts[pick]--;
      order.push_back(pick);
    end
  endfunction

  virtual task body();
    int unsigned filler = (1 << host.cq_lg) - 1;
    int unsigned counts[ev_pkg::NumQueues];
    int unsigned g = ev_pkg::NumQueues - 1;
    int unsigned c = 0;
    int expected[$];
    int unsigned first_record;
    bit [31:0] status;

    host.setup();
    host.service_enabled = 0;

    // Fill the completion ring from queue 0
    foreach (counts[q]) counts[q] = 0;
    counts[0] = filler;
    for (int i = 0; i < filler; i++)
      host.submit(encode_job($sformatf("filler%0d", i), 8, 2, 64), 0);
    wait_records(filler, 100_000);
    wrr_order(counts, host.weight, g, c, expected);
    expected.delete();

    // Every queue gets (weight + 1) jobs per round
    first_record = sb.records;
    foreach (counts[q]) counts[q] = rounds * (host.weight[q] + 1);
    foreach (counts[q]) begin
      for (int i = 0; i < counts[q]; i++) begin
        host.submit(encode_job($sformatf("q%0d_%0d", q, i), 16, 3, 512), q, i == counts[q] - 1);
      end
    end

    // Full ring: nothing may be dispatched, fetches go on
    foreach (counts[q]) begin
      longint unsigned start = env.ctrl.cycle;
      do begin
        host.read_reg(queue_reg(q, RegQStatus), status);
      end while (!status[QStatusPrefetchedBit] && env.ctrl.cycle - start < 20_000);
      if (!status[QStatusPrefetchedBit]) begin
        ev_tb_log::error(name, $sformatf(
                         "queue %0d never prefetched while the completion ring was full", q));
      end
    end
    env.wait_cycles(2000);
    if (sb.records != first_record) begin
      ev_tb_log::error(name, $sformatf(
                       "%0d records written into a full completion ring", sb.records - first_record
                       ));
    end

    host.service_enabled = 1;
    host.wait_done(budget);

    wrr_order(counts, host.weight, g, c, expected);
    if (sb.record_queues.size() != first_record + expected.size()) begin
      ev_tb_log::error(
          name, $sformatf(
          "%0d records for %0d jobs", sb.record_queues.size() - first_record, expected.size()));
    end else begin
      foreach (expected[i]) begin
        if (sb.record_queues[first_record+i] != expected[i]) begin
          ev_tb_log::error(name, $sformatf(
                           "dispatch %0d went to queue %0d, weighted round-robin gives %0d",
                           i,
                           sb.record_queues[first_record+i],
                           expected[i]
                           ));
          break;
        end
      end
    end
  endtask
endclass

// A small completion ring that fills up and drains
class ev_test_cq_full extends ev_test_base;
  function new(ev_env env);
    super.new(env, "cq_full");
  endfunction

  virtual function void configure();
    host.cq_lg = 2;
  endfunction

  virtual task body();
    bit [31:0] value;
    host.setup();
    host.service_enabled = 0;
    for (int i = 0; i < 6; i++) host.submit(encode_job($sformatf("full%0d", i), 8, 2, 128), i % 2);
    wait_records(3, 100_000);
    env.wait_cycles(3000);
    if (sb.records != 3)
      ev_tb_log::error(name, $sformatf("%0d records in a ring of three", sb.records));
    host.read_reg(RegCqProd, value);
    if (value[15:0] != 3)
      ev_tb_log::error(name, $sformatf("CQ_PROD reads 0x%0h with the ring full", value));
    host.service_enabled = 1;
    host.wait_done(budget);
  endtask
endclass

// Coalescing by count, by timeout, and by lowering the count
class ev_test_irq_coalesce extends ev_test_base;
  function new(ev_env env);
    super.new(env, "irq_coalesce");
  endfunction

  virtual function void configure();
    mem.set_fast();
    foreach (host.irq_enable[q]) host.irq_enable[q] = 1 << IrqCompletionBit;
    host.coal_count[0]   = 4;
    host.coal_count[1]   = 100;
    host.coal_timeout[1] = 4;
    host.coal_count[2]   = 10;
  endfunction

  task expect_line(int unsigned queue, bit level, string when);
    bit [31:0] lines;
    if (env.ctrl.irq[queue] !== level) begin
      ev_tb_log::error(name, $sformatf("irq_o[%0d] is %b %s", queue, env.ctrl.irq[queue], when));
    end
    host.read_reg(RegIrqLines, lines);
    if (lines[queue] !== level) begin
      ev_tb_log::error(name, $sformatf("IRQ_LINES bit %0d is %b %s", queue, lines[queue], when));
    end
  endtask

  task check_pending(int unsigned queue, int unsigned count);
    bit [31:0] value;
    host.read_reg(queue_reg(queue, RegQPending), value);
    if (value[7:0] != count) begin
      ev_tb_log::error(name, $sformatf(
                       "Q_PENDING of queue %0d is %0d, expected %0d", queue, value[7:0], count));
    end
  endtask

  virtual task body();
    ev_job job;
    longint unsigned rise;
    longint unsigned landed;
    int unsigned low;
    int unsigned high;
    bit [31:0] value;

    host.setup();
    host.service_enabled = 0;

    // By count: three completions stay quiet, the fourth raises the line
    for (int i = 0; i < 3; i++) host.submit(encode_job($sformatf("count%0d", i), 4, 1, 64), 0);
    wait_records(3, 50_000);
    env.wait_cycles(200);
    expect_line(0, 0, "after three of four completions");
    check_pending(0, 3);
    host.submit(encode_job("count3", 4, 1, 64), 0);
    wait_records(4, 50_000);
    env.wait_cycles(40);
    expect_line(0, 1, "after the fourth completion");
    check_pending(0, 0);
    host.write_reg(queue_reg(0, RegQIrqStatus), 1 << IrqCompletionBit);
    env.wait_cycles(3);
    expect_line(0, 0, "after COMPLETION was cleared");
    host.consume();

    // By timeout: raised between 16 (TIMEOUT - 1) + 1 and 16 TIMEOUT cycles
    // after CQ_PROD moves, which is after the record lands
    job = encode_job("timeout", 4, 1, 64);
    host.submit(job, 1);
    wait_records(5, 50_000);
    landed = job.record_cycle;
    while (host.irq_rises[1].size() == 0 && env.ctrl.cycle - landed < 1000)
      @(posedge env.ctrl.clk_i);
    if (host.irq_rises[1].size() == 0) begin
      ev_tb_log::error(name, "coalescing timeout never raised the line");
    end else begin
      rise = host.irq_rises[1][0];
      low  = CoalTimerTick * (host.coal_timeout[1] - 1) + 1;
      high = CoalTimerTick * host.coal_timeout[1] + 2 + mem.write_latency_max + 4;
      if (rise - landed < low || rise - landed > high) begin
        ev_tb_log::error(name, $sformatf(
                         "timeout raised the line %0d cycles after the record, allowed %0d to %0d",
                         rise - landed,
                         low,
                         high
                         ));
      end
    end
    host.write_reg(queue_reg(1, RegQIrqStatus), 1 << IrqCompletionBit);
    host.consume();

    // Lowering COUNT below Q_PENDING raises at once
    for (int i = 0; i < 3; i++) host.submit(encode_job($sformatf("lower%0d", i), 4, 1, 64), 2);
    wait_records(8, 50_000);
    env.wait_cycles(100);
    expect_line(2, 0, "with three of ten completions");
    host.write_reg(queue_reg(2, RegQCoal), 2);
    env.wait_cycles(3);
    expect_line(2, 1, "after COUNT was lowered to 2");
    host.read_reg(queue_reg(2, RegQIrqStatus), value);
    if (!value[IrqCompletionBit])
      ev_tb_log::error(name, "COMPLETION not set after COUNT was lowered");
    host.write_reg(queue_reg(2, RegQIrqStatus), 1 << IrqCompletionBit);
    host.consume();
    host.service_enabled = 1;
    host.wait_done(budget);
  endtask
endclass

// Aborts with reads and writes in flight: first one queue, then all eight
class ev_test_abort_busy extends ev_test_base;
  function new(ev_env env);
    super.new(env, "abort_busy");
    budget = 3_000_000;
  endfunction

  // Reads far away; writes answer sooner, because single-beat parity writes at
  // 400 cycles would make the test long without reaching anything new
  int unsigned shape_n = 12;
  int unsigned shape_lg_t = 2;
  int unsigned shape_bytes = 32768 + 64;

  virtual function void configure();
    mem.set_far();
    mem.write_latency_min = 20;
    mem.write_latency_max = 60;
    mem.set_backpressure(90);
    void'($value$plusargs("shape_n=%d", shape_n));
    void'($value$plusargs("shape_lg_t=%d", shape_lg_t));
    void'($value$plusargs("shape_bytes=%d", shape_bytes));
  endfunction

  function ev_job running_job();
    foreach (sb.pending[q]) begin
      if (sb.pending[q].size() != 0 && sb.pending[q][0].started) return sb.pending[q][0];
    end
    return null;
  endfunction

  function void allow_abort(int unsigned queue);
    foreach (sb.pending[queue][i]) sb.pending[queue][i].prediction.allow(ev_pkg::CplAborted);
  endfunction

  virtual task body();
    ev_job victim;
    longint unsigned ack;
    int unsigned aborted;
    host.setup();

    // Two chunks per tile and a short second tile, so that the second tile's
    // reads overlap the first tile's parity writes
    foreach (host.ring_base[q]) begin
      for (int i = 0; i < 2; i++) begin
        host.submit(encode_job($sformatf("busy_q%0d_%0d", q, i), shape_n, shape_lg_t, shape_bytes),
                    q);
      end
    end

    // One queue, while its job has reads and writes in flight
    wait_traffic(200_000);
    victim = running_job();
    if (victim == null) begin
      ev_tb_log::error(name, "no job is running while transfers are in flight");
    end else begin
      ev_tb_log::info(name, $sformatf(
                      "aborting queue %0d during %s", victim.queue, victim.describe()));
      allow_abort(victim.queue);
      host.abort_queue(victim.queue, ack);
    end

    // All eight at once
    wait_traffic(400_000);
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      allow_abort(q);
      host.write_reg(queue_reg(q, RegQCtrl), host.q_ctrl_value(q, 0, 1));
    end
    for (int q = 0; q < ev_pkg::NumQueues; q++) host.wait_abort_ack(q, ack);

    // The descriptors that were not started run after re-enabling
    env.wait_cycles(500);
    foreach (sb.pending[q])
      foreach (sb.pending[q][i]) sb.pending[q][i].prediction.alternatives.delete();
    for (int q = 0; q < ev_pkg::NumQueues; q++) host.enable_queue(q);
    host.wait_done(budget);

    // Both aborts come while a job moves data, so at least one job must have
    // stopped, or the test has not reached what it is for
    aborted = 0;
    foreach (sb.completed[i]) aborted += sb.completed[i].seen_status == ev_pkg::CplAborted;
    if (aborted == 0) ev_tb_log::error(name, "no job completed ABORTED");
  endtask
endclass

// Abort of a queue whose next descriptor is already buffered; software then
// rewrites that slot, and the new descriptor must be the one that runs
class ev_test_abort_prefetched extends ev_test_base;
  function new(ev_env env);
    super.new(env, "abort_prefetched");
  endfunction

  virtual function void configure();
    mem.set_far();
  endfunction

  virtual task body();
    ev_job first;
    ev_job stale;
    ev_job fresh;
    bit [31:0] value;
    longint unsigned ack;
    longint unsigned start;
    int unsigned records_before;

    host.setup();
    first = encode_job("long", 256, 6, 4096);
    stale = encode_job("stale", 16, 3, 256);
    host.submit(first, 0, 0);
    host.submit(stale, 0);

    // Running, with the second slot in the buffer
    start = env.ctrl.cycle;
    do begin
      host.read_reg(queue_reg(0, RegQStatus), value);
    end while (!(value[QStatusRunningBit] && value[QStatusPrefetchedBit]) &&
               env.ctrl.cycle - start < 100_000);
    if (!(value[QStatusRunningBit] && value[QStatusPrefetchedBit])) begin
      ev_tb_log::error(name, $sformatf(
                       "queue 0 never showed RUNNING and PREFETCHED (Q_STATUS 0x%0h)", value));
    end
    first.prediction.allow(ev_pkg::CplAborted);
    host.abort_queue(0, ack);

    host.read_reg(queue_reg(0, RegQHead), value);
    if (value[15:0] != 1)
      ev_tb_log::error(name, $sformatf("Q_HEAD is %0d after the abort, expected 1", value[15:0]));
    host.read_reg(queue_reg(0, RegQStatus), value);
    if (value[QStatusPrefetchedBit] || value[QStatusEnabledBit]) begin
      ev_tb_log::error(name, $sformatf("Q_STATUS 0x%0h after the abort", value));
    end

    fresh = encode_job("fresh", 24, 3, 320);
    host.rewrite_slot(stale, fresh);
    host.enable_queue(0);
    host.wait_done(budget);

    // An abort of an idle queue is acknowledged quickly and writes no record
    records_before = sb.records;
    start = env.ctrl.cycle;
    host.abort_queue(5, ack);
    if (ack - start > 200)
      ev_tb_log::error(name, $sformatf("idle abort took %0d cycles", ack - start));
    env.wait_cycles(200);
    if (sb.records != records_before) ev_tb_log::error(name, "an idle abort wrote a record");
  endtask
endclass

// Read errors in mid-tile (SLVERR and DECERR) and on the pointer list
class ev_test_read_error extends ev_test_base;
  function new(ev_env env);
    super.new(env, "read_error");
    budget = 500_000;
  endfunction

  virtual function void configure();
    mem.set_backpressure(80);
  endfunction

  // +cases=N runs a subset (bit 0 tile 0, bit 1 tile 1, bit 2 pointer list)
  int unsigned cases = 7;

  virtual task body();
    ev_job early;
    ev_job late;
    ev_job list;
    ev_job after;
    void'($value$plusargs("cases=%d", cases));
    host.setup();

    if (cases[0]) begin
      early = encode_job("slverr_tile0", 256, 6, 4096);
      mem.add_error_range(early.shard_addr[70] + 1024, 64, 1, 0, ev_pkg::AxiRespSlverr);
      host.submit(early, 0, 0);
      early.prediction.status = ev_pkg::CplReadError;
    end

    if (cases[1]) begin
      late = encode_job("decerr_tile1", 256, 6, 4096);
      mem.add_error_range(late.shard_addr[10] + 2048 + 512, 64, 1, 0, ev_pkg::AxiRespDecerr);
      host.submit(late, 0, 0);
      late.prediction.status = ev_pkg::CplReadError;
    end

    if (cases[2]) begin
      list = encode_job("list_error", 16, 2, 256);
      mem.add_error_range(list.ptr_list_addr + 64, 8, 1, 0, ev_pkg::AxiRespSlverr);
      host.submit(list, 0, 0);
      list.prediction.status = ev_pkg::CplReadError;
    end

    after = encode_job("after_errors", 32, 4, 512);
    host.submit(after, 0);
    host.wait_done(budget);

    if (early != null && early.record.error_index != 70) begin
      ev_tb_log::error(name, $sformatf(
                       "SLVERR job error index %0d, expected 70", early.record.error_index));
    end
    if (late != null && late.record.error_index != 10) begin
      ev_tb_log::error(name, $sformatf(
                       "DECERR job error index %0d, expected 10", late.record.error_index));
    end
    if (list != null && list.record.error_index != ErrorIndexPointerList) begin
      ev_tb_log::error(name, $sformatf("pointer-list job error index 0x%0h", list.record.error_index
                       ));
    end
  endtask
endclass

// A parity write refused in mid-tile
class ev_test_write_error extends ev_test_base;
  function new(ev_env env);
    super.new(env, "write_error");
  endfunction

  virtual function void configure();
    mem.set_backpressure(80);
  endfunction

  virtual task body();
    ev_job failing;
    ev_job after;
    host.setup();
    failing = encode_job("slverr_parity", 256, 6, 4096);
    mem.add_error_range(failing.shard_addr[197] + 1024, 64, 0, 1, ev_pkg::AxiRespSlverr);
    host.submit(failing, 0, 0);
    failing.prediction.status = ev_pkg::CplWriteError;
    after = encode_job("after_write_error", 32, 4, 512);
    host.submit(after, 0);
    host.wait_done(budget);
    if (failing.record.error_index != 197) begin
      ev_tb_log::error(name, $sformatf("error index %0d, expected 197", failing.record.error_index
                       ));
    end
  endtask
endclass

// Descriptor fetch error behind a running job of the same queue
class ev_test_fetch_error extends ev_test_base;
  function new(ev_env env);
    super.new(env, "fetch_error");
  endfunction

  virtual function void configure();
    mem.read_latency_min = 20;
    mem.read_latency_max = 60;
  endfunction

  virtual task body();
    ev_job first;
    ev_job broken;
    ev_job third;
    ev_job other;
    bit [31:0] value;
    host.setup();

    first  = encode_job("before_fetch_error", 256, 6, 4096);
    broken = encode_job("fetch_fails", 16, 3, 128);
    third  = encode_job("after_halt", 16, 3, 128);
    other  = encode_job("other_queue", 64, 5, 1024);
    mem.add_error_range(host.ring_base[0] + ev_pkg::DescBytes, ev_pkg::DescBytes, 1, 0,
                        ev_pkg::AxiRespSlverr);
    host.submit(first, 0, 0);
    host.submit(broken, 0, 0);
    host.submit(third, 0);
    broken.prediction.status = ev_pkg::CplFetchError;
    third.may_stay = 1;
    host.submit(other, 1);

    wait_records(3, 500_000);
    env.wait_cycles(200);
    host.read_reg(queue_reg(0, RegQStatus), value);
    if (!value[QStatusHaltedBit] || value[QStatusEnabledBit]) begin
      ev_tb_log::error(name, $sformatf("queue 0 Q_STATUS 0x%0h after the fetch error", value));
    end
    host.read_reg(queue_reg(0, RegQIrqStatus), value);
    if (!value[IrqHaltedBit]) ev_tb_log::error(name, "HALTED cause not raised");
    host.read_reg(queue_reg(0, RegQHead), value);
    if (value[15:0] != 2)
      ev_tb_log::error(name, $sformatf("Q_HEAD %0d after the fetch error, expected 2", value[15:0]
                       ));
    if (third.done)
      ev_tb_log::error(name, "the descriptor after the fetch error ran before re-enable");

    // Resumes at the descriptor after the failed one
    mem.clear_error_ranges();
    host.write_reg(queue_reg(0, RegQIrqStatus), 1 << IrqHaltedBit);
    third.may_stay = 0;
    host.enable_queue(0);
    host.wait_done(budget);
  endtask
endclass

// Reset with all eight queues in flight, then a register read in the first
// cycle after it
class ev_test_reset_traffic extends ev_test_base;
  function new(ev_env env);
    super.new(env, "reset_traffic");
  endfunction

  virtual function void configure();
    mem.set_far();
  endfunction

  virtual task body();
    int unsigned waited;
    bit accepted;
    bit [31:0] value;

    host.setup();
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      host.submit(encode_job($sformatf("cut%0d", q), 256, 6, 4096), q);
    end

    // Every queue's descriptor is buffered or its job runs
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      longint unsigned start = env.ctrl.cycle;
      do begin
        host.read_reg(queue_reg(q, RegQStatus), value);
      end while (!(value[QStatusPrefetchedBit] || value[QStatusRunningBit]) &&
                 env.ctrl.cycle - start < 20_000);
      if (!(value[QStatusPrefetchedBit] || value[QStatusRunningBit])) begin
        ev_tb_log::error(
            name, $sformatf(
            "queue %0d neither prefetched nor running before the reset (Q_STATUS 0x%0h)", q, value
            ));
      end
    end
    wait_traffic(200_000);
    env.wait_cycles($urandom_range(300, 0));
    host.service_enabled = 0;

    // Reset with transfers in flight; the memory drops its own
    @(posedge env.ctrl.clk_i);
    #(DriveDelay);
    env.ctrl.rst_ni = 0;
    env.lite.drive_idle();
    env.wait_cycles(6);
    sb.on_reset();
    host.on_reset();

    // ID read presented in the same cycle that reset is released
    @(posedge env.ctrl.clk_i);
    #(DriveDelay);
    env.ctrl.rst_ni = 1;
    env.lite_if.req.ar_valid = 1;
    env.lite_if.req.ar.addr = RegId;
    env.lite_if.req.ar.prot = 0;
    env.lite_if.req.r_ready = 1;
    waited = 0;
    accepted = 0;
    while (!accepted) begin
      #(SampleDelay - DriveDelay);
      waited++;
      accepted = env.lite_if.rsp.ar_ready;
      @(posedge env.ctrl.clk_i);
      #(DriveDelay);
      if (waited > 16) break;
    end
    env.lite_if.req.ar_valid = 0;
    // The host interface takes an access held from the release at the sixth edge: two
    // edges of the reset synchronizer, two of the Q-channel synchronizer, one to leave
    // Q_STOPPED and one to open the register port
    if (!accepted || waited != 6) begin
      ev_tb_log::error(name, $sformatf(
                       "read presented at reset release accepted after %0d cycles (%0s), the count is 6",
                       waited,
                       accepted ? "wrong" : "never"
                       ));
    end
    waited = 0;
    while (!env.lite_if.rsp.r_valid && waited < 32) begin
      @(posedge env.ctrl.clk_i);
      #(DriveDelay);
      waited++;
    end
    if (!env.lite_if.rsp.r_valid || env.lite_if.rsp.r.data != IdValue) begin
      ev_tb_log::error(name, $sformatf(
                       "first read after reset returned 0x%0h", env.lite_if.rsp.r.data));
    end
    @(posedge env.ctrl.clk_i);
    #(DriveDelay);
    env.lite_if.req.r_ready = 0;

    // Reset values
    if (env.ctrl.qacceptn !== 1'b1) begin
      ev_tb_log::error(name,
                       "qacceptn_o is not high once the block has left reset with qreqn_i high");
    end
    host.read_reg(RegCqProd, value);
    if (value != (1 << CqPhaseBit))
      ev_tb_log::error(name, $sformatf("CQ_PROD 0x%0h after reset", value));
    host.read_reg(RegStatus, value);
    if (value != 0) ev_tb_log::error(name, $sformatf("STATUS 0x%0h after reset", value));
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      host.read_reg(queue_reg(q, RegQHead), value);
      if (value != 0) ev_tb_log::error(name, $sformatf("Q_HEAD %0d after reset", value));
      host.read_reg(queue_reg(q, RegQStatus), value);
      if (value != 0)
        ev_tb_log::error(name, $sformatf("Q_STATUS of queue %0d is 0x%0h after reset", q, value));
      host.read_reg(queue_reg(q, RegQPending), value);
      if (value != 0)
        ev_tb_log::error(name, $sformatf("Q_PENDING of queue %0d is %0d after reset", q, value));
    end
    if (env.ctrl.irq != 0) ev_tb_log::error(name, "irq_o is not zero after reset");

    // The engine works again
    env.wait_cycles(1000);
    host.service_enabled = 1;
    host.setup();
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      host.submit(encode_job($sformatf("after_reset%0d", q), 64, 5, 1024), q);
    end
    host.wait_done(budget);
  endtask
endclass

// One descriptor per illegal field, then a legal one on the same queue
class ev_test_invalid_desc extends ev_test_base;
  function new(ev_env env);
    super.new(env, "invalid_desc");
  endfunction

  virtual function void configure();
    mem.set_fast();
    host.ring_lg[0] = 5;
  endfunction

  function ev_job template(string job_name);
    return host.new_job(job_name, ev_pkg::OpEncode, 16, 2, 64);
  endfunction

  virtual task body();
    ev_job jobs [$];
    ev_job job;
    ev_job good;
    host.setup();

    job = template("opcode_0");
    job.opcode = 0;
    jobs.push_back(job);
    job = template("opcode_6");
    job.opcode = 6;
    jobs.push_back(job);
    job = template("flags_reserved");
    job.flags = 8'h02;
    jobs.push_back(job);
    job = template("reserved_byte");
    job.reserved[8'h30-8'h28] = 8'h01;
    jobs.push_back(job);
    job = template("reserved_last");
    job.reserved[$size(job.reserved)-1] = 8'h80;
    jobs.push_back(job);
    job = host.new_job("n_1", ev_pkg::OpEncode, 1, 0, 64);
    jobs.push_back(job);
    job = host.new_job("n_4097", ev_pkg::OpEncode, 4097, 6, 2);
    jobs.push_back(job);

    // One shard past the build's largest N; at lg N 12 that is n = 4,097 above
    if ((1 << model.max_lg_n) < ev_pkg::MaxShards) begin
      job = host.new_job("lg_n_over", ev_pkg::OpEncode, (1 << model.max_lg_n) + 1, 2, 64);
      jobs.push_back(job);
    end
    job = template("lg_t_12");
    job.lg_t = 12;
    jobs.push_back(job);
    job = host.new_job("rate_below_half", ev_pkg::OpEncode, 7, 2, 64);
    jobs.push_back(job);
    job = template("length_0");
    job.shard_bytes = 0;
    jobs.push_back(job);
    job = template("length_odd");
    job.shard_bytes = 63;
    jobs.push_back(job);
    job = template("length_over");
    job.shard_bytes = ev_pkg::MaxShardBytes + 2;
    jobs.push_back(job);
    job = template("list_misaligned");
    job.ptr_list_addr = host.alloc(8 * 16 + 8) + 4;
    jobs.push_back(job);
    job = host.new_job("delta_index", ev_pkg::OpDelta, 16, 2, 64);
    job.delta_index = 12;
    job.delta_addr = host.alloc(64);
    jobs.push_back(job);
    job = host.new_job("delta_odd_addr", ev_pkg::OpDelta, 16, 2, 64);
    job.delta_index = 3;
    job.delta_addr = host.alloc(64) + 1;
    jobs.push_back(job);
    job = host.new_job("repair_t512", ev_pkg::OpRepair, 1024, 9, 2);
    jobs.push_back(job);
    job = host.new_job("recover_too_many", ev_pkg::OpRecover, 16, 2, 64);
    for (int i = 0; i < 5; i++) job.erased[2*i] = 1;
    jobs.push_back(job);

    foreach (jobs[i]) begin
      host.place_job(jobs[i], jobs[i].n <= 64);
      host.submit(jobs[i], 0, 0);
      if (jobs[i].prediction.status != ev_pkg::CplInvalid) begin
        ev_tb_log::error(name, $sformatf("the model does not see %s as invalid", jobs[i].name));
      end
    end
    good = encode_job("legal_after", 16, 2, 64);
    host.submit(good, 0);
    host.wait_done(budget);
  endtask
endclass

// Status-array and completion-record write errors halt the engine
class ev_test_global_halt extends ev_test_base;
  function new(ev_env env);
    super.new(env, "global_halt");
  endfunction

  virtual function void configure();
    mem.set_fast();
  endfunction

  task expect_halt(int unsigned cause, int unsigned queue, int unsigned slot);
    bit [31:0] value;
    longint unsigned start = env.ctrl.cycle;
    do begin
      host.read_reg(RegStatus, value);
    end while (!value[StatusHaltedBit] && env.ctrl.cycle - start < 5000);
    if (!value[StatusHaltedBit]) begin
      ev_tb_log::error(name, $sformatf("STATUS.HALTED not set for cause %0d", cause));
      return;
    end
    host.read_reg(RegError, value);
    if (value[3:0] != cause || value[6:4] != queue || value[31:16] != slot) begin
      ev_tb_log::error(
          name, $sformatf(
          "ERROR reads 0x%08h, expected cause %0d queue %0d slot %0d", value, cause, queue, slot));
    end
    host.read_reg(queue_reg(queue, RegQIrqStatus), value);
    if (!value[IrqGlobalErrorBit]) ev_tb_log::error(name, "GLOBAL_ERROR cause not set");
    env.wait_cycles(4);
    if (!env.ctrl.irq[queue])
      ev_tb_log::error(name, $sformatf("irq_o[%0d] low during a global halt", queue));
  endtask

  task resume();
    bit [31:0] value;
    mem.clear_error_ranges();
    host.write_reg(RegStatus, 1 << StatusHaltedBit);
    host.read_reg(RegError, value);
    if (value != 0)
      ev_tb_log::error(name, $sformatf("ERROR reads 0x%08h after the halt was cleared", value));
  endtask

  virtual task body();
    ev_job refused;
    ev_job held;
    ev_job lost;
    ev_job after;
    bit [31:0] value;
    int unsigned records;
    host.setup();

    // Status array refused: the record still comes, with the job's own status
    refused = encode_job("status_refused", 16, 2, 256);
    mem.add_error_range(refused.status_addr, refused.n, 0, 1, ev_pkg::AxiRespSlverr);
    host.submit(refused, 0);
    refused.prediction.check_status_array = 0;
    wait_records(1, 50_000);
    expect_halt(1, 0, 0);

    // Nothing is dispatched while halted
    held = encode_job("held", 16, 2, 256);
    host.submit(held, 1);
    env.wait_cycles(2000);
    if (held.done) ev_tb_log::error(name, "a job ran during a global halt");
    resume();
    host.wait_done(50_000);

    // Record refused: CQ_PROD stays and the slot is used again
    host.read_reg(RegCqProd, value);
    lost = encode_job("record_refused", 16, 2, 256);
    mem.add_error_range(host.cq_base + ev_pkg::CplBytes * value[15:0], ev_pkg::CplBytes, 0, 1,
                        ev_pkg::AxiRespSlverr);
    records = sb.records;
    host.submit(lost, 2);
    expect_halt(2, 2, lost.ring_index);
    begin
      bit [31:0] after_value;
      host.read_reg(RegCqProd, after_value);
      if (after_value != value) begin
        ev_tb_log::error(name, $sformatf(
                         "CQ_PROD moved from 0x%0h to 0x%0h on a refused record", value, after_value
                         ));
      end
    end
    sb.lose(lost);
    resume();
    after = encode_job("after_halt", 16, 2, 256);
    host.submit(after, 3);
    host.wait_done(budget);
    if (after.record_cycle != 0 && sb.records != records + 1) begin
      ev_tb_log::error(name, $sformatf("%0d records after the refused one", sb.records - records));
    end
  endtask
endclass

// Register access rules: write locks, size encodings, strobes, unmapped
// offsets and the 4 KiB alias
class ev_test_register_rules extends ev_test_base;
  function new(ev_env env);
    super.new(env, "register_rules");
  endfunction

  task expect_value(bit [31:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    host.read_reg(addr, value);
    if (value != expected) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, value, expected));
    end
  endtask

  task expect_response(bit is_write, bit [31:0] addr, logic [1:0] expected, string what,
                       bit [3:0] strb = 4'hF);
    logic [ 1:0] resp;
    bit   [31:0] value;
    if (is_write) env.lite.write(addr, 32'hFFFF_FFFF, resp, strb);
    else env.lite.read(addr, value, resp);
    if (resp !== expected) begin
      ev_tb_log::error(name, $sformatf("%s: response %b, expected %b", what, resp, expected));
    end
    if (!is_write && resp == ev_pkg::AxiRespSlverr && value != 0) begin
      ev_tb_log::error(name, $sformatf("%s: unmapped read returned 0x%08h", what, value));
    end
  endtask

  virtual task body();
    bit [31:0] base_lo;
    host.setup();

    // Ring configuration is locked while the queue is enabled
    base_lo = host.ring_base[3][31:0];
    host.write_reg(queue_reg(3, RegQBaseLo), 32'h0ABC_DE40);
    expect_value(queue_reg(3, RegQBaseLo), base_lo, "Q_BASE_LO written while enabled");
    host.write_reg(queue_reg(3, RegQSize), 2);
    expect_value(queue_reg(3, RegQSize), host.ring_lg[3], "Q_SIZE written while enabled");

    // Accepted once disabled; a size write clears head and tail, 0 stores 1
    host.submit(encode_job("before_resize", 8, 2, 64), 3);
    host.wait_done(100_000);
    host.enable_queue(3, 0);
    host.write_reg(queue_reg(3, RegQSize), 0);
    expect_value(queue_reg(3, RegQSize), 1, "Q_SIZE written with 0");
    expect_value(queue_reg(3, RegQHead), 0, "Q_HEAD after a size write");
    expect_value(queue_reg(3, RegQTail), 0, "Q_TAIL after a size write");
    host.write_reg(queue_reg(3, RegQTail), 32'h0000_FFFF);
    expect_value(queue_reg(3, RegQTail), 1, "Q_TAIL bits above LG_ENTRIES");
    host.write_reg(queue_reg(3, RegQTail), 0);

    // Completion ring configuration is locked while the scheduler is enabled
    host.write_reg(RegCqSize, 3);
    expect_value(RegCqSize, host.cq_lg, "CQ_SIZE written while enabled");

    // Partial strobes change nothing, unmapped offsets answer SLVERR and read zero
    expect_response(1, queue_reg(2, RegQCoal), ev_pkg::AxiRespSlverr, "Q_COAL with WSTRB 0011",
                    4'h3);
    expect_value(queue_reg(2, RegQCoal),
                 (32'(host.coal_timeout[2]) << QCoalTimeoutLsb) | host.coal_count[2],
                 "Q_COAL after a partial write");
    expect_response(0, 32'h040, ev_pkg::AxiRespSlverr, "read of 0x040");
    expect_response(1, 32'h040, ev_pkg::AxiRespSlverr, "write of 0x040");
    expect_response(0, queue_reg(5, 32'h2C), ev_pkg::AxiRespSlverr, "read of queue offset 0x2C");
    expect_response(0, 32'h300, ev_pkg::AxiRespSlverr, "read of 0x300");

    // Address bits above 11 are ignored
    expect_value(32'h0000_5000 | RegId, IdValue, "ID through a 4 KiB alias");

    // The queue still works after its resize
    host.ring_lg[3] = 1;
    host.tail[3] = 0;
    host.in_ring[3] = 0;
    sb.configure_ring(3, host.ring_base[3], 1);
    host.enable_queue(3);
    host.submit(encode_job("after_resize", 8, 2, 64), 3);
    host.wait_done(100_000);
  endtask
endclass

// Small-job throughput: (16, 8) with 64-byte shards back to back, on one queue
// and spread over eight, near and far memory. Prints jobs per 1,000 cycles.
class ev_test_host_small_jobs extends ev_test_base;
  int unsigned jobs_one_queue = 96;
  int unsigned jobs_per_queue = 16;

  function new(ev_env env);
    super.new(env, "host_small_jobs");
    budget = 4_000_000;
  endfunction

  virtual function void configure();
    host.cq_lg = 8;
    foreach (host.ring_lg[q]) host.ring_lg[q] = 7;
  endfunction

  // Submits every job before the doorbells and times from the first doorbell
  // to the landing of the last record
  task measure_run(string profile, int unsigned queues, int unsigned per_queue);
    ev_job jobs[$];
    longint unsigned start_cycle;
    longint unsigned end_cycle = 0;
    real rate;
    for (int q = 0; q < queues; q++) begin
      for (int i = 0; i < per_queue; i++) begin
        ev_job job = encode_job($sformatf("%s_q%0d_%0d", profile, q, i), 16, 3, 64);
        jobs.push_back(job);
        host.submit(job, q, 0);
      end
    end
    start_cycle = env.ctrl.cycle;
    for (int q = 0; q < queues; q++) host.doorbell(q);
    host.wait_done(budget, $sformatf("%s jobs on %0d queues", profile, queues));
    foreach (jobs[i]) if (jobs[i].record_cycle > end_cycle) end_cycle = jobs[i].record_cycle;
    rate = 1000.0 * real'(jobs.size()) / real'(end_cycle - start_cycle);
    $display(
        "MEASURE small_jobs_%s_%0dq = %0.2f jobs per 1000 cycles (%0d jobs of (16, 8), 64-byte shards, %0d cycles)",
        profile, queues, rate, jobs.size(), end_cycle - start_cycle);
  endtask

  virtual task body();
    host.setup();
    mem.set_fast();
    measure_run("near", 1, jobs_one_queue);
    measure_run("near", ev_pkg::NumQueues, jobs_per_queue);
    mem.set_far();
    measure_run("far", 1, jobs_one_queue / 4);
    measure_run("far", ev_pkg::NumQueues, jobs_per_queue / 4);
  endtask
endclass

// Write-out of the encode_perf workload: beats per cycle while parity streams
// out, and the length of every write burst
class ev_write_out_stats extends ev_mem_listener;
  // Beats closer than this many cycles belong to one write-out run
  int unsigned run_gap = 16;

  longint unsigned bursts;
  longint unsigned burst_beats;
  int unsigned length_count[int unsigned];
  longint unsigned beats;
  longint unsigned runs;
  longint unsigned run_cycles;
  longint unsigned first_beat;
  longint unsigned last_beat;
  protected longint unsigned run_start;

  virtual function void address_accepted(bit is_write, ev_pkg::axi_ax_t ax, longint unsigned cycle);
    int unsigned length = int'(ax.len) + 1;
    if (!is_write) return;
    bursts++;
    burst_beats += length;
    if (!length_count.exists(length)) length_count[length] = 0;
    length_count[length]++;
  endfunction

  virtual function void write_beat(longint unsigned line, ev_line_t data, ev_strb_t strb,
                                   logic [1:0] resp, longint unsigned beat_cycle);
    if (beats == 0) begin
      first_beat = beat_cycle;
      run_start = beat_cycle;
      runs = 1;
    end else if (beat_cycle > last_beat + run_gap) begin
      run_cycles += last_beat - run_start + 1;
      run_start = beat_cycle;
      runs++;
    end
    beats++;
    last_beat = beat_cycle;
  endfunction

  function void report();
    string lengths = "";
    longint unsigned active = run_cycles + (beats != 0 ? last_beat - run_start + 1 : 0);
    foreach (length_count[length]) begin
      lengths = {lengths, $sformatf(" %0d:%0d", length, length_count[length])};
    end
    $display(
        "MEASURE write_out_beats_per_cycle = %0.3f (%0d beats in %0d write-out runs of %0d cycles)",
        active == 0 ? 0.0 : real'(beats) / real'(active), beats, runs, active);
    $display("MEASURE write_out_beats_per_cycle_whole_run = %0.3f (cycles %0d to %0d)",
             last_beat == first_beat ? 0.0 : real'(beats) / real'(last_beat - first_beat + 1),
             first_beat, last_beat);
    $display("MEASURE write_burst_mean_length = %0.2f beats over %0d bursts",
             bursts == 0 ? 0.0 : real'(burst_beats) / real'(bursts), bursts);
    $display("MEASURE write_burst_lengths (beats:bursts)%s", lengths);
  endfunction
endclass

class ev_test_host_write_out extends ev_test_encode_perf;
  ev_write_out_stats stats;

  function new(ev_env env);
    super.new(env);
    name  = "host_write_out";
    stats = new();
    mem.listeners.push_back(stats);
  endfunction

  virtual task body();
    super.body();
    stats.report();
  endtask
endclass

`include "ev_tests_write.svh"
`include "ev_clock_ctrl.svh"
`include "ev_tests_power.svh"
