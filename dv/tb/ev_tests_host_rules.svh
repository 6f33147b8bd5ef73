// Abort against a dispatched fetch error, the RO fields of the global halt, and rings
// of more than 128 slots

// Completion-record writes and descriptor fetches as the bus shows them
class ev_host_rules_watch extends ev_mem_listener;
  longint unsigned cq_base;
  int unsigned cq_entries;
  longint unsigned ring_base[ev_pkg::NumQueues];
  int unsigned ring_entries[ev_pkg::NumQueues];

  // Record bursts in bus order: AW accepted, B given
  longint unsigned record_aw[$];
  longint unsigned record_b[$];

  // Descriptor fetches per queue: AR accepted, last beat returned
  int unsigned fetches_started[ev_pkg::NumQueues];
  longint unsigned fetch_ar[ev_pkg::NumQueues][$];
  longint unsigned fetch_done[ev_pkg::NumQueues][$];

  function void configure_cq(longint unsigned base, int unsigned lg_entries);
    cq_base = base;
    cq_entries = 1 << lg_entries;
  endfunction

  function void configure_ring(int unsigned queue, longint unsigned base, int unsigned lg_entries);
    ring_base[queue] = base;
    ring_entries[queue] = 1 << lg_entries;
  endfunction

  function int ring_of(longint unsigned addr);
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      if (ring_entries[q] != 0 && addr >= ring_base[q] &&
          addr < ring_base[q] + ev_pkg::DescBytes * ring_entries[q]) begin
        return q;
      end
    end
    return -1;
  endfunction

  virtual function void address_accepted(bit is_write, ev_pkg::axi_ax_t ax, longint unsigned cycle);
    int queue;
    if (is_write) return;
    queue = ring_of(ax.addr);
    if (queue >= 0) fetches_started[queue]++;
  endfunction

  virtual function void write_beat(longint unsigned line, ev_line_t data, ev_strb_t strb,
                                   logic [1:0] resp, longint unsigned beat_cycle);
  endfunction

  virtual function void burst_completed(bit is_write, ev_axi_burst burst, longint unsigned cycle);
    int queue;
    if (is_write) begin
      if (burst.ax.addr >= cq_base && burst.ax.addr < cq_base + ev_pkg::CplBytes * cq_entries) begin
        record_aw.push_back(burst.accept_cycle);
        record_b.push_back(cycle);
      end
      return;
    end
    queue = ring_of(burst.ax.addr);
    if (queue >= 0) begin
      fetch_ar[queue].push_back(burst.accept_cycle);
      fetch_done[queue].push_back(cycle);
    end
  endfunction
endclass

// Abort of a queue whose fetch error is dispatched. Memory latencies are fixed and the
// register port has no skew or backpressure, so each round moves the ABORT write by
// exactly one cycle against the dispatch. A dry run finds the FETCH_ERROR record on the
// bus, and the rounds then sweep the write from well before the dispatch to after the
// record's B response, on every queue and across the wrap of its four-slot ring.
class ev_test_abort_fetch_error_record extends ev_test_base;
  typedef enum int {
    Dropped,
    Formed,
    InFlight,
    AfterRecord
  } landing_e;

  int unsigned fetch_latency = 24;
  int unsigned record_latency = 48;

  // ABORT launches from this many cycles before the dry run's record AW to this many
  // after its B response
  int unsigned lead_cycles = 40;
  int unsigned trail_cycles = 8;

  ev_host_rules_watch watch;
  int unsigned landing_count[4];
  longint ack_lag_min = -1;
  longint ack_lag_max = -1;
  int unsigned outcome_changes;

  function new(ev_env env);
    super.new(env, "abort_fetch_error_record");
    budget = 1_500_000;
  endfunction

  virtual function void configure();
    mem.set_backpressure(100);
    mem.read_latency_min = fetch_latency;
    mem.read_latency_max = fetch_latency;
    mem.write_latency_min = record_latency;
    mem.write_latency_max = record_latency;
    mem.reorder = 0;
    mem.interleave = 0;
    env.lite.max_skew = 0;
    env.lite.ready_percent = 100;
    host.service_enabled = 0;
    foreach (host.ring_lg[q]) begin
      host.ring_lg[q] = 2;
      // The line of every queue shows ABORT_DONE alone
      host.irq_enable[q] = 4'(1 << IrqAbortDoneBit);
    end
    watch = new();
    watch.configure_cq(host.cq_base, host.cq_lg);
    foreach (host.ring_base[q]) watch.configure_ring(q, host.ring_base[q], host.ring_lg[q]);
    mem.listeners.push_back(watch);
  endfunction

  task wait_until(longint unsigned cycle);
    while (env.ctrl.cycle < cycle) @(posedge env.ctrl.clk_i);
  endtask

  task expect_reg(bit [31:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    host.read_reg(addr, value);
    if (value != expected) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, value, expected));
    end
  endtask

  task wait_done_job(ev_job job, string what, longint unsigned limit = 50_000);
    longint unsigned start = env.ctrl.cycle;
    while (!job.done) begin
      @(posedge env.ctrl.clk_i);
      if (env.ctrl.cycle - start > limit) begin
        ev_tb_log::error(name, $sformatf(
                         "%s: %s has no record after %0d cycles", what, job.describe(), limit));
        host.dump_state();
        return;
      end
    end
  endtask

  // Every fetch of the queue that was issued before the acknowledgement has returned
  // by then, and none was issued after it
  function void check_fetches(int unsigned queue, longint unsigned ack, string what);
    if (watch.fetch_done[queue].size() != watch.fetches_started[queue]) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %0d fetches of queue %0d never returned",
                       what,
                       watch.fetches_started[queue] - watch.fetch_done[queue].size(),
                       queue
                       ));
    end
    foreach (watch.fetch_ar[queue][i]) begin
      if (watch.fetch_ar[queue][i] >= ack) begin
        ev_tb_log::error(name, $sformatf(
                         "%s: descriptor fetch of queue %0d at cycle %0d, after ABORT_DONE at %0d",
                         what,
                         queue,
                         watch.fetch_ar[queue][i],
                         ack
                         ));
      end else if (watch.fetch_done[queue][i] >= ack) begin
        ev_tb_log::error(name, $sformatf(
                         "%s: ABORT_DONE at cycle %0d before the fetch issued at %0d returned at %0d",
                         what,
                         ack,
                         watch.fetch_ar[queue][i],
                         watch.fetch_done[queue][i]
                         ));
      end
    end
  endfunction

  // One fetch error with a good descriptor behind it, and the ABORT write launched
  // delay cycles after the doorbell (none when delay is negative). Returns where the
  // abort landed and, for the dry run, the record's AW and B against the doorbell.
  task round(int unsigned index, int unsigned queue, int delay, output landing_e landing,
             output longint aw_offset, output longint b_offset);
    int unsigned size = 1 << host.ring_lg[queue];
    int unsigned broken_slot = host.tail[queue];
    int unsigned behind_slot = (broken_slot + 1) % size;
    int unsigned after_slot = (broken_slot + 2) % size;
    int unsigned records_before;
    int unsigned bus_records_before;
    int unsigned rises_before;
    longint unsigned rung;
    longint unsigned landed = 0;
    longint unsigned ack = 0;
    longint unsigned start;
    bit [31:0] value;
    bit dispatched;
    string what = (delay < 0) ? "dry run" : $sformatf("round %0d (delay %0d)", index, delay);
    ev_job broken = encode_job($sformatf("fetch_fails%0d", index), 16, 3, 128);
    ev_job behind = encode_job($sformatf("behind%0d", index), 16, 3, 64);

    aw_offset = 0;
    b_offset  = 0;
    while (!mem.idle()) @(posedge env.ctrl.clk_i);
    env.wait_cycles(16);

    mem.add_error_range(host.ring_base[queue] + ev_pkg::DescBytes * broken_slot, ev_pkg::DescBytes,
                        1, 0, ev_pkg::AxiRespSlverr);
    host.submit(broken, queue, 0);
    host.submit(behind, queue, 0);
    broken.prediction.status = ev_pkg::CplFetchError;
    behind.may_stay = 1;
    records_before = sb.records;
    bus_records_before = watch.record_b.size();
    rises_before = host.irq_rises[queue].size();
    host.doorbell(queue);
    rung = env.ctrl.cycle;

    if (delay >= 0) begin
      wait_until(rung + longint'(delay));
      host.write_reg(queue_reg(queue, RegQCtrl), host.q_ctrl_value(queue, 0, 1));
      host.queue_enabled[queue] = 0;
      // The write took effect by its B handshake, one cycle before the driver returns
      landed = env.ctrl.cycle - 1;
      start = env.ctrl.cycle;
      forever begin
        host.read_reg(queue_reg(queue, RegQStatus), value);
        if (!value[QStatusAbortingBit]) break;
        if (env.ctrl.cycle - start > 20_000) begin
          ev_tb_log::error(name, $sformatf("%s: abort of queue %0d not acknowledged", what, queue));
          host.dump_state();
          break;
        end
      end
      if (host.irq_rises[queue].size() > rises_before) ack = host.irq_rises[queue][rises_before];
      else ev_tb_log::error(name, $sformatf("%s: ABORT_DONE never raised irq_o[%0d]", what, queue));
      sb.abort_acknowledged(queue, env.ctrl.cycle);
    end else begin
      wait_done_job(broken, what);
      start = env.ctrl.cycle;
      do begin
        host.read_reg(queue_reg(queue, RegQStatus), value);
      end while (!value[QStatusHaltedBit] && env.ctrl.cycle - start < 2_000);
    end

    // Long enough for a record that was still to come to land
    env.wait_cycles(2 * record_latency + 200);
    dispatched = broken.done;

    if (watch.record_b.size() - bus_records_before != int'(dispatched) ||
        sb.records - records_before != int'(dispatched)) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %0d record bursts and %0d records landed, %0d expected",
                       what,
                       watch.record_b.size() - bus_records_before,
                       sb.records - records_before,
                       dispatched
                       ));
    end

    if (dispatched) begin
      longint unsigned record_aw = watch.record_aw[bus_records_before];
      longint unsigned record_b = watch.record_b[bus_records_before];
      aw_offset = longint'(record_aw) - longint'(rung);
      b_offset  = longint'(record_b) - longint'(rung);
      if (delay < 0) landing = AfterRecord;
      else if (landed < record_aw) landing = Formed;
      else if (landed < record_b) landing = InFlight;
      else landing = AfterRecord;
      if (delay >= 0 && ack != 0) begin
        longint lag = longint'(ack) - longint'(record_b);
        if (ack <= record_b) begin
          ev_tb_log::error(name, $sformatf(
                           "%s: ABORT_DONE on irq_o at cycle %0d, the FETCH_ERROR record's B at %0d",
                           what,
                           ack,
                           record_b
                           ));
        end
        if (ack_lag_min < 0 || lag < ack_lag_min) ack_lag_min = lag;
        if (lag > ack_lag_max) ack_lag_max = lag;
      end
      expect_reg(queue_reg(queue, RegQStatus), 1 << QStatusHaltedBit, $sformatf(
                 "%s: Q_STATUS of the halted queue", what));
      expect_reg(
          queue_reg(queue, RegQIrqStatus),
          (1 << IrqCompletionBit) | (1 << IrqHaltedBit) | (32'(delay >= 0) << IrqAbortDoneBit),
          $sformatf("%s: Q_IRQ_STATUS after the FETCH_ERROR record", what));
      expect_reg(queue_reg(queue, RegQHead), behind_slot, $sformatf(
                 "%s: Q_HEAD past the failed slot", what));
    end else begin
      landing = Dropped;
      broken.prediction.status = ev_pkg::CplOk;
      expect_reg(queue_reg(queue, RegQStatus), 0, $sformatf(
                 "%s: Q_STATUS after an error dropped before its dispatch", what));
      expect_reg(queue_reg(queue, RegQIrqStatus), 1 << IrqAbortDoneBit, $sformatf(
                 "%s: Q_IRQ_STATUS after an error dropped before its dispatch", what));
      expect_reg(queue_reg(queue, RegQHead), broken_slot, $sformatf(
                 "%s: Q_HEAD on the failed slot", what));
    end
    expect_reg(queue_reg(queue, RegQTail), after_slot, $sformatf("%s: Q_TAIL", what));
    expect_reg(queue_reg(queue, RegQCtrl), 32'(host.weight[queue]) << QCtrlWeightLsb, $sformatf(
               "%s: Q_CTRL", what));
    expect_reg(queue_reg(queue, RegQPending), 0, $sformatf("%s: Q_PENDING", what));
    expect_reg(RegCqProd, (32'(sb.cq_phase) << CqPhaseBit) | sb.cq_prod, $sformatf(
               "%s: CQ_PROD", what));
    expect_reg(RegStatus, 0, $sformatf("%s: STATUS", what));
    if (behind.done) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %s ran before the queue was enabled again", what, behind.describe()));
    end
    if (delay >= 0 && ack != 0) check_fetches(queue, ack, what);

    // Enabled again: the rest of the ring runs once
    mem.clear_error_ranges();
    host.write_reg(queue_reg(queue, RegQIrqStatus), 32'hF);
    behind.may_stay = 0;
    host.enable_queue(queue);
    host.read_reg(queue_reg(queue, RegQStatus), value);
    if (value[QStatusHaltedBit] || !value[QStatusEnabledBit]) begin
      ev_tb_log::error(name, $sformatf("%s: Q_STATUS 0x%0h after ENABLE was written", what, value));
    end
    if (!dispatched) wait_done_job(broken, what);
    wait_done_job(behind, what);
    while (!mem.idle()) @(posedge env.ctrl.clk_i);
    host.consume();
    host.write_reg(queue_reg(queue, RegQIrqStatus), 32'hF);
    ev_tb_log::debug(name, $sformatf(
                     "%s queue %0d slot %0d: %s, abort landed by %0d, ABORT_DONE at %0d",
                     what,
                     queue,
                     broken_slot,
                     landing.name(),
                     landed,
                     ack
                     ));
  endtask

  virtual task body();
    landing_e landing;
    landing_e last_landing;
    longint aw_offset;
    longint b_offset;
    longint unused_aw;
    longint unused_b;
    int first_delay;
    int last_delay;
    int unsigned index = 0;

    host.setup();
    round(0, 1, -1, landing, aw_offset, b_offset);
    ev_tb_log::info(name, $sformatf(
                    "dry run: FETCH_ERROR record AW %0d and B %0d cycles after the doorbell",
                    aw_offset,
                    b_offset
                    ));
    if (b_offset <= aw_offset || aw_offset <= 0) begin
      ev_tb_log::error(name, "the dry run found no FETCH_ERROR record to aim at");
      return;
    end

    first_delay = int'(aw_offset) - int'(lead_cycles);
    if (first_delay < 0) first_delay = 0;
    last_delay = int'(b_offset) + int'(trail_cycles);
    for (int delay = first_delay; delay <= last_delay; delay++) begin
      index++;
      round(index, index % ev_pkg::NumQueues, delay, landing, unused_aw, unused_b);
      landing_count[landing]++;
      if (index > 1 && (landing == Dropped) != (last_landing == Dropped)) outcome_changes++;
      last_landing = landing;
    end

    $display(
        "MEASURE %s: %0d rounds, abort landed before the dispatch %0d, before the record's AW %0d, with the record in flight %0d, after its B %0d; ABORT_DONE %0d to %0d cycles after the record's B; %0d changes of outcome along the sweep",
        name, index, landing_count[Dropped], landing_count[Formed], landing_count[InFlight],
        landing_count[AfterRecord], ack_lag_min, ack_lag_max, outcome_changes);
    if (landing_count[Dropped] == 0 || landing_count[InFlight] == 0 ||
        landing_count[AfterRecord] == 0) begin
      ev_tb_log::error(name, "the sweep missed the dispatch, the record's flight or its end");
    end
  endtask
endclass

// The RO and W1C fields around a global halt. ERROR and every queue's GLOBAL_ERROR
// ignore writes of any value before, during and after a halt of each cause, while the
// W1C bits beside GLOBAL_ERROR clear and STATUS.HALTED clears only when written with 1.
// GLOBAL_ERROR shows on every queue, and on the lines of the queues that enable it.
class ev_test_global_error_rules extends ev_test_base;
  // Queues whose line shows GLOBAL_ERROR; the others enable no cause
  bit [ev_pkg::NumQueues-1:0] global_lines = 8'b0110_0101;

  function new(ev_env env);
    super.new(env, "global_error_rules");
  endfunction

  virtual function void configure();
    mem.set_fast();
    foreach (host.irq_enable[q])
    host.irq_enable[q] = global_lines[q] ? 4'(1 << IrqGlobalErrorBit) : 4'h0;
    host.poll_interval = 32;
  endfunction

  task expect_reg(bit [31:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    host.read_reg(addr, value);
    if (value != expected) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, value, expected));
    end
  endtask

  // Writes that must answer OKAY and leave the register as it was
  task write_ignored(bit [31:0] addr, bit [31:0] data, string what);
    logic [ 1:0] resp;
    bit   [31:0] old_value;
    host.read_reg(addr, old_value);
    env.lite.write(addr, data, resp);
    if (resp !== ev_pkg::AxiRespOkay) begin
      ev_tb_log::error(name, $sformatf("%s: write of 0x%08h answered %b", what, data, resp));
    end
    expect_reg(addr, old_value, $sformatf("%s after a write of 0x%08h", what, data));
  endtask

  // GLOBAL_ERROR on every queue and the lines, against STATUS.HALTED
  task expect_global(bit halted, string what);
    bit [31:0] value;
    bit [31:0] lines;
    env.wait_cycles(4);
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      host.read_reg(queue_reg(q, RegQIrqStatus), value);
      if (value[IrqGlobalErrorBit] != halted) begin
        ev_tb_log::error(
            name, $sformatf(
            "%s: queue %0d Q_IRQ_STATUS 0x%0h, GLOBAL_ERROR should be %0d", what, q, value, halted
            ));
      end
    end
    host.read_reg(RegIrqLines, lines);
    if (env.ctrl.irq !== (halted ? global_lines : '0) || lines[7:0] != env.ctrl.irq) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: irq_o %b and IRQ_LINES 0x%02h, expected %b",
                       what,
                       env.ctrl.irq,
                       lines[7:0],
                       halted ? global_lines : 8'h00
                       ));
    end
  endtask

  task wait_halt(string what);
    bit [31:0] value;
    longint unsigned start = env.ctrl.cycle;
    do begin
      host.read_reg(RegStatus, value);
    end while (!value[StatusHaltedBit] && env.ctrl.cycle - start < 20_000);
    if (!value[StatusHaltedBit])
      ev_tb_log::error(name, $sformatf("%s: STATUS.HALTED never set", what));
  endtask

  // The writes that must not touch a halt of the given ERROR value, raised by a job of
  // the given queue
  task poke_halted(bit [31:0] error_value, int unsigned queue, string what);
    bit [31:0] value;
    expect_reg(RegError, error_value, {what, ": ERROR"});
    expect_global(1, what);

    // RO GLOBAL_ERROR, alone and with every other cause
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      write_ignored(queue_reg(q, RegQIrqStatus), 1 << IrqGlobalErrorBit, $sformatf(
                    "%s: queue %0d GLOBAL_ERROR", what, q));
    end
    host.read_reg(queue_reg(queue, RegQIrqStatus), value);
    if (!value[IrqCompletionBit]) begin
      ev_tb_log::error(name, $sformatf("%s: queue %0d has no COMPLETION cause to clear", what, queue
                       ));
    end
    host.write_reg(queue_reg(queue, RegQIrqStatus), 32'hFFFF_FFFF);
    expect_reg(queue_reg(queue, RegQIrqStatus), 1 << IrqGlobalErrorBit, $sformatf(
               "%s: queue %0d Q_IRQ_STATUS after a write of all ones", what, queue));

    // RO ERROR, whatever is written
    write_ignored(RegError, 32'h0, {what, ": ERROR"});
    write_ignored(RegError, 32'hFFFF_FFFF, {what, ": ERROR"});
    write_ignored(RegError, ~error_value, {what, ": ERROR"});

    // STATUS: BUSY is RO, and HALTED clears only on a 1
    host.write_reg(RegStatus, 1 << StatusBusyBit);
    host.write_reg(RegStatus, 32'hFFFF_FFFF & ~(32'(1) << StatusHaltedBit));
    host.read_reg(RegStatus, value);
    if (!value[StatusHaltedBit]) ev_tb_log::error(name, {what, ": HALTED cleared without a 1"});
    expect_reg(RegError, error_value, {what, ": ERROR after STATUS writes without HALTED"});
    expect_global(1, {what, ", after the ignored writes"});

    // The line follows the enable; the cause stays
    host.write_reg(queue_reg(0, RegQIrqEnable), 0);
    env.wait_cycles(4);
    if (env.ctrl.irq[0]) ev_tb_log::error(name, {what, ": irq_o[0] high with no cause enabled"});
    host.write_reg(queue_reg(0, RegQIrqEnable), 1 << IrqGlobalErrorBit);
    env.wait_cycles(4);
    if (!env.ctrl.irq[0])
      ev_tb_log::error(name, {what, ": irq_o[0] low with GLOBAL_ERROR enabled"});
  endtask

  task clear_halt(string what);
    host.write_reg(RegStatus, 1 << StatusHaltedBit);
    expect_reg(RegError, 0, {what, ": ERROR once HALTED is cleared"});
    expect_global(0, {what, ", HALTED cleared"});
    host.write_reg(RegStatus, 1 << StatusHaltedBit);
    write_ignored(RegError, 32'h1234_5672, {what, ": ERROR, no halt"});
    expect_global(0, {what, ", HALTED written again"});
  endtask

  virtual task body();
    ev_job refused;
    ev_job held;
    ev_job lost;
    bit [31:0] prod;
    host.setup();

    // No halt: GLOBAL_ERROR and ERROR cannot be set by a write
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      write_ignored(queue_reg(q, RegQIrqStatus), 1 << IrqGlobalErrorBit, $sformatf(
                    "queue %0d GLOBAL_ERROR without a halt", q));
    end
    write_ignored(RegError, 32'hFFFF_FFFF, "ERROR without a halt");
    write_ignored(RegError, 32'h0053_0071, "ERROR without a halt");
    host.write_reg(RegStatus, 32'hFFFF_FFFF);
    expect_reg(RegStatus, 0, "STATUS after a write of all ones");
    expect_global(0, "before any halt");

    // Cause 1 from queue 5, slot 3
    for (int i = 0; i < 3; i++) host.submit(encode_job($sformatf("lead%0d", i), 16, 2, 128), 5);
    host.wait_done(50_000);
    refused = encode_job("status_refused", 16, 2, 256);
    mem.add_error_range(refused.status_addr, refused.n, 0, 1, ev_pkg::AxiRespSlverr);
    host.submit(refused, 5);
    refused.prediction.check_status_array = 0;
    wait_halt("status-array error");
    held = encode_job("held", 16, 2, 256);
    host.submit(held, 1);
    poke_halted((32'(refused.ring_index) << 16) | (32'd5 << 4) | 32'd1, 5, "status-array halt");
    if (held.done) ev_tb_log::error(name, "a job ran during the status-array halt");
    mem.clear_error_ranges();
    clear_halt("status-array halt");
    host.wait_done(50_000);

    // Cause 2 from queue 6, slot 2
    for (int i = 0; i < 2; i++) host.submit(encode_job($sformatf("lead6_%0d", i), 16, 2, 128), 6);
    host.wait_done(50_000);
    host.read_reg(RegCqProd, prod);
    lost = encode_job("record_refused", 16, 2, 256);
    mem.add_error_range(host.cq_base + ev_pkg::CplBytes * prod[15:0], ev_pkg::CplBytes, 0, 1,
                        ev_pkg::AxiRespSlverr);
    host.submit(lost, 6);
    wait_halt("record error");
    sb.lose(lost);
    if (host.in_ring[6] != 0) host.in_ring[6]--;
    held = encode_job("held2", 16, 2, 256);
    host.submit(held, 2);
    poke_halted((32'(lost.ring_index) << 16) | (32'd6 << 4) | 32'd2, 6, "record halt");
    expect_reg(RegCqProd, prod, "CQ_PROD after the refused record");
    if (held.done) ev_tb_log::error(name, "a job ran during the record halt");
    mem.clear_error_ranges();
    clear_halt("record halt");
    host.wait_done(50_000);
  endtask
endclass

// Descriptor rings of 256 to 32,768 slots and completion rings of 512 and 32,768
// records, each taken round its wrap with jobs on several queues at once. Most
// descriptors fail validation, which costs the engine no data traffic, and every
// eighth is a small ENCODE, as is every descriptor near the wrap of the largest ring.
// A full ring of 255 descriptors is rung with one doorbell, and doorbells carry
// junk in the bits above LG_ENTRIES.
class ev_test_large_rings extends ev_test_base;
  int unsigned max_lg = 15;
  int unsigned window = 200;
  int unsigned submitted[ev_pkg::NumQueues];

  function new(ev_env env);
    super.new(env, "large_rings");
    budget = 20_000_000;
  endfunction

  virtual function void configure();
    void'($value$plusargs("max_lg=%d", max_lg));
    mem.set_fast();
    host.cq_lg = 9;
    host.ring_lg[0] = max_lg;
    host.ring_base[0] = 64'h0000_0000_4000_0000;
    host.ring_lg[1] = 8;
    host.ring_lg[2] = 9;
    host.ring_lg[3] = 10;
    foreach (host.irq_enable[q]) host.irq_enable[q] = 0;
    host.poll_interval = 32;
  endfunction

  function ev_job next_job(int unsigned queue, bit force_encode);
    ev_job job;
    int unsigned count = submitted[queue];
    if (force_encode || count % 8 == 7) begin
      job = encode_job($sformatf("q%0d_%0d", queue, count), 8, 2, 64);
    end else begin
      job = host.new_job($sformatf("q%0d_%0d_invalid", queue, count), 8'd0, 2, 0, 2);
      host.place_job(job);
    end
    return job;
  endfunction

  // Doorbell with junk above LG_ENTRIES, which the tail must ignore
  task doorbell(int unsigned queue);
    bit [31:0] value;
    bit [15:0] junk = 16'($urandom) << host.ring_lg[queue];
    host.write_reg(queue_reg(queue, RegQTail), {16'h0, junk | 16'(host.tail[queue])});
    if ($urandom_range(15, 0) == 0) begin
      host.read_reg(queue_reg(queue, RegQTail), value);
      if (value != host.tail[queue]) begin
        ev_tb_log::error(name, $sformatf(
                         "queue %0d Q_TAIL reads 0x%0h after a doorbell of %0d with junk 0x%0h",
                         queue,
                         value,
                         host.tail[queue],
                         junk
                         ));
      end
    end
  endtask

  // Streams count descriptors into a queue with at most window in its ring, ringing
  // the doorbell after one to sixteen of them
  task stream(int unsigned queue, int unsigned count, int unsigned limit, bit encode_near_wrap = 0);
    int unsigned batch = 0;
    int unsigned size = 1 << host.ring_lg[queue];
    int unsigned batch_size = $urandom_range(16, 1);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned slot = host.tail[queue];
      bit near_wrap = encode_near_wrap && (slot < 8 || slot >= size - 8);
      longint unsigned start = env.ctrl.cycle;
      while (host.in_ring[queue] >= limit) begin
        if (batch != 0) begin
          doorbell(queue);
          batch = 0;
        end
        @(posedge env.ctrl.clk_i);
        if (env.ctrl.cycle - start > 200_000) begin
          ev_tb_log::error(
              name, $sformatf(
              "queue %0d holds %0d descriptors for 200,000 cycles", queue, host.in_ring[queue]));
          host.dump_state();
          return;
        end
      end
      host.submit(next_job(queue, near_wrap), queue, 0);
      submitted[queue]++;
      if (++batch >= batch_size) begin
        doorbell(queue);
        batch = 0;
        batch_size = $urandom_range(16, 1);
      end
    end
    if (batch != 0) doorbell(queue);
  endtask

  task expect_reg(bit [31:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    host.read_reg(addr, value);
    if (value != expected) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, value, expected));
    end
  endtask

  task wait_idle(string what);
    bit [31:0] value;
    longint unsigned start = env.ctrl.cycle;
    do begin
      host.read_reg(RegStatus, value);
    end while (value[StatusBusyBit] && env.ctrl.cycle - start < 100_000);
    if (value[StatusBusyBit]) ev_tb_log::error(name, $sformatf("%s: STATUS.BUSY stays set", what));
  endtask

  // Every queue at rest with head and tail at software's tail
  task check_rings(string what);
    bit [31:0] value;
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      expect_reg(queue_reg(q, RegQHead), host.tail[q], $sformatf("%s: queue %0d Q_HEAD", what, q));
      expect_reg(queue_reg(q, RegQTail), host.tail[q], $sformatf("%s: queue %0d Q_TAIL", what, q));
      host.read_reg(queue_reg(q, RegQStatus), value);
      if (value & ~(32'(1) << QStatusEnabledBit)) begin
        ev_tb_log::error(name, $sformatf("%s: queue %0d Q_STATUS 0x%0h at rest", what, q, value));
      end
    end
    expect_reg(RegCqProd, (32'(sb.cq_phase) << CqPhaseBit) | sb.cq_prod, {what, ": CQ_PROD"});
  endtask

  virtual task body();
    longint unsigned records;
    int unsigned head;
    bit [31:0] value;
    host.setup();

    // Rings of 256, 512 and 1,024 slots round their wrap, the completion ring of 512
    // records round it four times
    fork
      stream(1, 300, window);
      stream(2, 560, window);
      stream(3, 1100, window);
    join
    host.wait_done(500_000, "first streams");
    check_rings("after the first streams");

    // A full ring of 255 descriptors from the middle of ring 1, one doorbell
    host.set_scheduler(0);
    wait_idle("full ring");
    head = host.tail[1];
    for (int unsigned i = 0; i < 255; i++) begin
      host.submit(next_job(1, 0), 1, 0);
      submitted[1]++;
    end
    doorbell(1);
    expect_reg(queue_reg(1, RegQTail), (head + 255) % 256, "full ring 1: Q_TAIL");
    expect_reg(queue_reg(1, RegQHead), head, "full ring 1: Q_HEAD");
    host.set_scheduler(1);
    host.wait_done(500_000, "full ring");
    check_rings("after the full ring");

    // Completion ring of 2^max_lg records, taken round once from the largest ring
    // beside two others
    host.set_scheduler(0);
    wait_idle("completion ring resize");
    // No service pass may straddle the resize, because it would read the old indices
    host.service_enabled = 0;
    env.wait_cycles(200);
    host.cq_lg = max_lg;
    mem.fill_zero(host.cq_base, ev_pkg::CplBytes << host.cq_lg);
    host.write_reg(RegCqSize, host.cq_lg);
    sb.configure_cq(host.cq_base, host.cq_lg);
    host.cq_cons  = 0;
    host.cq_phase = 1;
    expect_reg(RegCqSize, host.cq_lg, "CQ_SIZE");
    expect_reg(RegCqProd, 32'(1) << CqPhaseBit, "CQ_PROD after the resize");
    expect_reg(RegCqCons, 0, "CQ_CONS after the resize");
    host.service_enabled = 1;
    host.set_scheduler(1);
    records = sb.records;
    fork
      stream(0, (1 << max_lg) + 16, window, 1);
      stream(1, 300, window);
      stream(2, 100, window);
    join
    host.wait_done(2_000_000, "largest ring");
    check_rings("after the largest ring");
    if (sb.records - records <= (1 << host.cq_lg) || sb.records - records >= (2 << host.cq_lg)) begin
      ev_tb_log::error(name, $sformatf(
                       "%0d records do not take a completion ring of %0d round once",
                       sb.records - records,
                       1 << host.cq_lg
                       ));
    end
    expect_reg(RegCqProd, 32'(sb.records - records - (1 << host.cq_lg)),
               "CQ_PROD after one pass, phase 0");

    $display("MEASURE %s: %0d descriptors on queues 0 to 3 (%0d, %0d, %0d, %0d), %0d records",
             name, submitted[0] + submitted[1] + submitted[2] + submitted[3], submitted[0],
             submitted[1], submitted[2], submitted[3], sb.records);
  endtask
endclass

function automatic ev_test_base create_host_rules_test(string test_name, ev_env env);
  ev_test_abort_fetch_error_record abort_fetch_error_record;
  ev_test_global_error_rules global_error_rules;
  ev_test_large_rings large_rings;
  case (test_name)
    "abort_fetch_error_record": begin
      abort_fetch_error_record = new(env);
      return abort_fetch_error_record;
    end
    "global_error_rules": begin
      global_error_rules = new(env);
      return global_error_rules;
    end
    "large_rings": begin
      large_rings = new(env);
      return large_rings;
    end
    default: return null;
  endcase
endfunction
