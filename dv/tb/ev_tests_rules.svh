// Ring and buffer addresses across the 64-bit space, the global scheduler enable and
// the register rules around an abort

// Descriptor fetches as the bus shows them: every AR into a descriptor ring
class ev_fetch_watch extends ev_mem_listener;
  longint unsigned ring_base[ev_pkg::NumQueues];
  longint unsigned ring_bytes[ev_pkg::NumQueues];
  int fetch_queue[$];

  function void watch_ring(int unsigned queue, longint unsigned base, int unsigned lg_entries);
    ring_base[queue]  = base;
    ring_bytes[queue] = longint'(ev_pkg::DescBytes) << lg_entries;
  endfunction

  virtual function void address_accepted(bit is_write, ev_pkg::axi_ax_t ax, longint unsigned cycle);
    if (is_write) return;
    foreach (ring_base[q]) begin
      if (ring_bytes[q] != 0 && ax.addr >= ring_base[q] && ax.addr < ring_base[q] + ring_bytes[q])
      begin
        fetch_queue.push_back(q);
      end
    end
  endfunction

  virtual function void write_beat(longint unsigned line, ev_line_t data, ev_strb_t strb,
                                   logic [1:0] resp, longint unsigned beat_cycle);
  endfunction

  function int unsigned fetches_of(int unsigned queue);
    int unsigned count = 0;
    foreach (fetch_queue[i]) count += fetch_queue[i] == queue;
    return count;
  endfunction
endclass

// Rings, completion ring and job buffers above 4 GiB, each ring with a high address
// word of its own, rings and buffers that run across a 4 GiB boundary, a pointer list
// on an 8-byte offset and status arrays at odd addresses. Every job type runs once
// on such buffers, queue 0 runs enough jobs to wrap its ring, and one ENCODE has
// shards of the largest length, 1 MiB.
class ev_test_host_addresses extends ev_verify_test;
  // Each straddling buffer gets a 4 GiB boundary of its own
  bit [31:0] boundary_high = 32'hD000_0000;

  // +plant=NAME makes the stimulus or the expectation wrong on purpose, to show
  // that the checks catch it: queue_high, cq_high, no_carry or status_even
  string plant = "";

  localparam int unsigned WrapJobs = 20;

  function new(ev_env env);
    super.new(env, "host_addresses");
    budget = 1_500_000;
  endfunction

  virtual function void configure();
    longint unsigned bases[ev_pkg::NumQueues] = '{
        64'h0000_0001_FFFF_FE00,
        64'h8000_0000_FFFF_FFC0,
        64'hC3A5_5A0F_A5A5_A5C0,
        64'h7FFF_FFFF_5A5A_5A40,
        64'h0123_4567_89AB_CDC0,
        64'hFEDC_BA98_7654_3200,
        64'h3C3C_0000_0000_0040,
        64'hA000_0007_FFFF_FF00
    };
    int unsigned sizes[ev_pkg::NumQueues] = '{4, 5, 3, 4, 2, 3, 2, 2};
    void'($value$plusargs("plant=%s", plant));
    mem.set_backpressure(70);

    // The completion ring crosses a 4 GiB boundary at slot 4, ring 0 at slot 8 and
    // ring 1 at slot 1, so the carry into the high word is needed on every pass
    host.cq_base = 64'hE000_0003_FFFF_FFC0;
    host.cq_lg   = 3;
    foreach (bases[q]) begin
      host.ring_base[q] = bases[q];
      host.ring_lg[q]   = sizes[q];
    end
    host.next_free = 64'h5000_0000_0000_0000;
  endfunction

  // A buffer that starts the given number of bytes below a fresh 4 GiB boundary
  function longint unsigned straddle(longint unsigned bytes, longint unsigned below);
    longint unsigned boundary = {boundary_high, 32'h0};
    boundary_high += 32'h0001_0001;
    mem.fill_random(boundary - below, bytes);
    return boundary - below;
  endfunction

  // (24, 16) with 200-byte shards: a data shard 2 bytes into a line and a parity
  // shard 62 bytes into one, both running across a boundary, and so do the
  // pointer list and the status array
  function ev_job straddled_job(string job_name, bit [7:0] op, int unsigned data_shard,
                                int unsigned parity_shard);
    ev_job job = host.new_job(job_name, op, 24, 3, 200);
    job.shard_addr[data_shard] = straddle(200, 62);
    job.shard_addr[parity_shard] = straddle(200, 130);
    job.ptr_list_addr = straddle(8 * 24, 8 * 5);
    job.status_addr = straddle(24, 11);
    host.place_job(job);
    if (op != ev_pkg::OpEncode) make_codeword(job);
    return job;
  endfunction

  task expect_reg(bit [31:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    host.read_reg(addr, value);
    if (value != expected) begin
      ev_tb_log::error(name, $sformatf("%s reads 0x%08h, written 0x%08h", what, value, expected));
    end
  endtask

  // A descriptor placed where an engine without the carry into the high word would
  // look for it, and the real slot cleared
  function void move_without_carry(ev_job job);
    longint unsigned slot = host.ring_base[job.queue] + ev_pkg::DescBytes * job.ring_index;
    longint unsigned wrong = {host.ring_base[job.queue][63:32], slot[31:0]};
    byte unsigned image[$];
    if (wrong == slot) return;
    mem.read_bytes(slot, ev_pkg::DescBytes, image);
    mem.write_bytes(wrong, image);
    mem.fill_zero(slot, ev_pkg::DescBytes);
  endfunction

  virtual task body();
    ev_job wrap[$];
    ev_job encode;
    ev_job delta;
    ev_job verify;
    ev_job recover;
    ev_job repair;
    ev_job longest;
    int unsigned erased[$];
    int unsigned planted[$];
    int unsigned records_before;
    bit [31:0] value;
    longint unsigned timeout = (plant == "") ? budget : 200_000;

    start_host();
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      expect_reg(queue_reg(q, RegQBaseLo), host.ring_base[q][31:0], $sformatf("Q_BASE_LO of %0d", q
                 ));
      expect_reg(queue_reg(q, RegQBaseHi), host.ring_base[q][63:32], $sformatf("Q_BASE_HI of %0d", q
                 ));
    end
    expect_reg(RegCqBaseLo, host.cq_base[31:0], "CQ_BASE_LO");
    expect_reg(RegCqBaseHi, host.cq_base[63:32], "CQ_BASE_HI");

    if (plant == "queue_high") begin
      host.enable_queue(1, 0);
      host.write_reg(queue_reg(1, RegQBaseHi), 0);
      host.enable_queue(1);
    end
    if (plant == "cq_high") begin
      host.set_scheduler(0);
      host.write_reg(RegCqBaseHi, 0);
      host.set_scheduler(1);
    end
    records_before = sb.records;

    // Queue 0 passes its 4 GiB boundary and wraps round its 16 slots
    for (int i = 0; i < WrapJobs; i++) begin
      ev_job job = encode_job($sformatf("wrap%0d", i), 8, 2, 64);
      host.submit(job, 0, plant != "no_carry");
      if (plant == "no_carry") begin
        move_without_carry(job);
        host.doorbell(0);
      end
      wrap.push_back(job);
    end

    encode = straddled_job("encode_high", ev_pkg::OpEncode, 3, 20);
    host.submit(encode, 1, plant != "status_even");
    if (plant == "status_even") begin
      // The descriptor names the even byte below the status array, where an engine that
      // dropped address bit 0 would write it
      mem.write64(host.ring_base[1] + ev_pkg::DescBytes * encode.ring_index + 'h18,
                  encode.status_addr - 1);
      host.doorbell(1);
    end

    delta = straddled_job("delta_high", ev_pkg::OpDelta, 5, 17);
    delta.delta_index = 5;
    delta.delta_addr = straddle(200, 34);
    host.submit(delta, 1);

    verify = straddled_job("verify_high", ev_pkg::OpVerify, 3, 20);
    corrupt_symbol(verify, 3, 7);
    corrupt_symbol(verify, 20, 50);
    host.submit(verify, 2);
    jobs.push_back(verify);

    recover = straddled_job("recover_high", ev_pkg::OpRecover, 3, 20);
    erased  = '{0, 3, 20, 23};
    erase_shards(recover, erased);
    host.submit(recover, 3);

    repair = straddled_job("repair_high", ev_pkg::OpRepair, 3, 20);
    erased = '{20};
    erase_shards(repair, erased);
    corrupt_symbol(repair, 3, 9);
    repair.solve_limit = 1;
    host.submit(repair, 4);

    // The longest shard a descriptor allows, across a boundary at a 2-byte offset
    longest = host.new_job("longest", ev_pkg::OpEncode, 2, 0, ev_pkg::MaxShardBytes);
    longest.shard_addr[0] = straddle(ev_pkg::MaxShardBytes, ev_pkg::MaxShardBytes / 2 + 2);
    longest.shard_addr[1] = straddle(ev_pkg::MaxShardBytes, 3 * 4096 + 64);
    host.place_job(longest);
    host.submit(longest, 5);

    host.wait_done(timeout);

    if (sb.records - records_before != WrapJobs + 6) begin
      ev_tb_log::error(name, $sformatf(
                       "%0d records for %0d jobs", sb.records - records_before, WrapJobs + 6));
    end
    foreach (wrap[i]) begin
      if (!wrap[i].done || wrap[i].seen_status != ev_pkg::CplOk) begin
        ev_tb_log::error(
            name, $sformatf(
            "%s %s", wrap[i].describe(), wrap[i].done ? wrap[i].seen_status.name() : "has no record"
            ));
      end
    end
    planted = '{3, 20};
    expect_suspects(verify, planted);
    check_no_shard_writes();
    planted = '{3};
    expect_repaired(repair, planted);

    // The producer register after three passes round the ring
    host.read_reg(RegCqProd, value);
    if (value[15:0] != sb.cq_prod || value[CqPhaseBit] != sb.cq_phase) begin
      ev_tb_log::error(name, $sformatf(
                       "CQ_PROD reads 0x%0h, the records reach slot %0d with phase %0d",
                       value,
                       sb.cq_prod,
                       sb.cq_phase
                       ));
    end
    host.read_reg(queue_reg(0, RegQHead), value);
    if (value[15:0] != WrapJobs % (1 << host.ring_lg[0])) begin
      ev_tb_log::error(name, $sformatf(
                       "Q_HEAD of queue 0 is %0d after %0d jobs", value[15:0], WrapJobs));
    end
  endtask
endclass

// The global scheduler enable. With CTRL.ENABLE at 0 rung descriptors are neither
// fetched nor dispatched and the block is not active, a running job goes on to its
// record, and STATUS.BUSY follows fetches and jobs. The completion ring can be moved
// and resized only while the scheduler is off and nothing is busy, and an accepted
// resize starts both indices at 0 and the phase at 1.
class ev_test_scheduler_enable extends ev_test_base;
  ev_fetch_watch fetches;

  // +plant=NAME: enabled_early, stays_enabled, busy_inverted or resize_kept
  string plant = "";

  function new(ev_env env);
    super.new(env, "scheduler_enable");
    budget  = 1_500_000;
    fetches = new();
    mem.listeners.push_back(fetches);
  endfunction

  virtual function void configure();
    void'($value$plusargs("plant=%s", plant));
    mem.set_fast();
    host.cq_lg = 3;
  endfunction

  task expect_reg(bit [31:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    host.read_reg(addr, value);
    if (value != expected) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, value, expected));
    end
  endtask

  // Software stops polling, and no register access is left open
  task quiet_host();
    host.service_enabled = 0;
    env.wait_cycles(200);
  endtask

  // qactive_o must stay low for the given cycles, with no register access made
  task expect_inactive(int unsigned cycles, string when);
    int unsigned high = 0;
    repeat (cycles) begin
      @(posedge env.ctrl.clk_i);
      #(SampleDelay);
      if (env.ctrl.qactive !== 1'b0) high++;
    end
    if (high != 0) begin
      ev_tb_log::error(name, $sformatf("qactive_o high in %0d of %0d cycles %s", high, cycles, when
                       ));
    end
  endtask

  // Moves the completion ring, as software may only with the scheduler off and idle
  task move_cq(longint unsigned base, int unsigned lg_entries);
    mem.fill_zero(base, ev_pkg::CplBytes << lg_entries);
    host.write_reg(RegCqBaseLo, base[31:0]);
    host.write_reg(RegCqBaseHi, base[63:32]);
    host.write_reg(RegCqSize, lg_entries);
    host.cq_base = base;
    host.cq_lg = lg_entries;
    host.cq_cons = 0;
    host.cq_phase = 1;
    sb.configure_cq(base, lg_entries);
    expect_reg(RegCqBaseLo, base[31:0], "CQ_BASE_LO after a move");
    expect_reg(RegCqBaseHi, base[63:32], "CQ_BASE_HI after a move");
    expect_reg(RegCqSize, lg_entries, "CQ_SIZE after a move");
    expect_reg(RegCqProd, 1 << CqPhaseBit, "CQ_PROD after a move");
    expect_reg(RegCqCons, 0, "CQ_CONS after a move");
  endtask

  task wait_not_busy(string when);
    bit [31:0] value;
    longint unsigned start = env.ctrl.cycle;
    do begin
      host.read_reg(RegStatus, value);
    end while (value[StatusBusyBit] && env.ctrl.cycle - start < 5000);
    if (value != 0) ev_tb_log::error(name, $sformatf("STATUS 0x%0h %s", value, when));
  endtask

  virtual task body();
    ev_job warm[$];
    ev_job long_job;
    ev_job behind;
    ev_job other;
    ev_job late;
    bit [31:0] value;
    bit [31:0] prod;
    longint unsigned reads_before;
    longint unsigned start;
    int unsigned fetches_q1;
    int unsigned fetches_q2;
    int unsigned records_before;
    bit fetching_seen;

    host.setup();
    host.read_reg(RegBuild, value);
    if (value[31:24] != 1) ev_tb_log::error(name, $sformatf("BUILD.VERSION is %0d", value[31:24]));
    foreach (host.ring_base[q]) fetches.watch_ring(q, host.ring_base[q], host.ring_lg[q]);

    // Three records, so that the indices are away from zero
    for (int i = 0; i < 3; i++) begin
      warm.push_back(encode_job($sformatf("warm%0d", i), 16, 3, 128));
      host.submit(warm[i], i);
    end
    host.wait_done(100_000, "first jobs");

    // Scheduler off and idle: the completion ring takes a new size and place
    host.set_scheduler(0);
    wait_not_busy("with the scheduler off and every job done");
    quiet_host();
    host.consume();
    expect_reg(RegCqProd, (1 << CqPhaseBit) | 3, "CQ_PROD after three records");
    host.write_reg(RegCqCons, 32'hFFFF_FFF8 | host.cq_cons);
    expect_reg(RegCqCons, host.cq_cons, "CQ_CONS written with bits above LG_ENTRIES");
    host.write_reg(RegCqSize, 0);
    expect_reg(RegCqSize, 1, "CQ_SIZE written with 0");
    expect_reg(RegCqProd, (plant == "resize_kept") ? (1 << CqPhaseBit) | 3 : 1 << CqPhaseBit,
               "CQ_PROD after a CQ_SIZE write");
    expect_reg(RegCqCons, 0, "CQ_CONS after a CQ_SIZE write");
    move_cq(host.cq_base + 64'h4_0000, 4);

    // Doorbells while the scheduler is off: no fetch, no dispatch, no activity
    long_job = encode_job("long", 256, 6, 4096);
    behind = encode_job("behind", 16, 3, 128);
    other = encode_job("other", 16, 3, 128);
    late = encode_job("late", 16, 3, 128);
    if (plant == "enabled_early") host.set_scheduler(1);
    reads_before   = mem.read_bursts;
    records_before = sb.records;
    host.submit(long_job, 0);
    host.submit(behind, 0);
    env.wait_cycles(8);
    expect_inactive(1000, "with descriptors rung and the scheduler off");
    if (mem.read_bursts != reads_before) begin
      ev_tb_log::error(name, $sformatf(
                       "%0d reads with the scheduler off", mem.read_bursts - reads_before));
    end
    host.read_reg(queue_reg(0, RegQStatus), value);
    if (value[5:0] != (1 << QStatusEnabledBit)) begin
      ev_tb_log::error(name, $sformatf("Q_STATUS of queue 0 is 0x%0h with the scheduler off", value
                       ));
    end
    expect_reg(queue_reg(0, RegQHead), long_job.ring_index, "Q_HEAD with the scheduler off");
    expect_reg(queue_reg(0, RegQTail), host.tail[0], "Q_TAIL with the scheduler off");
    expect_reg(RegStatus, 0, "STATUS with the scheduler off");
    if (sb.records != records_before) ev_tb_log::error(name, "a record with the scheduler off");

    // Enabled: BUSY is set by the descriptor fetch alone, before any dispatch
    host.service_enabled = 1;
    mem.read_latency_min = 200;
    mem.read_latency_max = 260;
    host.set_scheduler(1);
    start = env.ctrl.cycle;
    fetching_seen = 0;
    forever begin
      host.read_reg(queue_reg(0, RegQStatus), value);
      if (value[QStatusFetchingBit] && !value[QStatusRunningBit]) begin
        fetching_seen = 1;
        host.read_reg(RegStatus, value);
        if (value[StatusBusyBit] == (plant == "busy_inverted")) begin
          ev_tb_log::error(name, $sformatf(
                           "STATUS 0x%0h while the first descriptor fetch is outstanding", value));
        end
        break;
      end
      if (value[QStatusPrefetchedBit] || value[QStatusRunningBit] ||
          env.ctrl.cycle - start > 5000) begin
        break;
      end
    end
    if (!fetching_seen) begin
      ev_tb_log::error(name, $sformatf(
                       "queue 0 never showed FETCHING before its first job (Q_STATUS 0x%0h)", value
                       ));
    end
    start = env.ctrl.cycle;
    do begin
      host.read_reg(queue_reg(0, RegQStatus), value);
    end while (!value[QStatusRunningBit] && env.ctrl.cycle - start < 5000);
    while (!long_job.started && !long_job.done && env.ctrl.cycle - start < 20_000) begin
      @(posedge env.ctrl.clk_i);
    end
    expect_reg(RegStatus, 1 << StatusBusyBit, "STATUS with a job running");

    // Off while the job runs: the job ends normally, the descriptor behind it is not
    // dispatched, and two rung now are not fetched. The completion ring cannot be
    // changed while BUSY is set.
    host.read_reg(RegCqProd, prod);
    host.set_scheduler(plant == "stays_enabled");
    fetches_q1 = fetches.fetches_of(1);
    fetches_q2 = fetches.fetches_of(2);
    if (long_job.done) ev_tb_log::error(name, "the long job ended before the scheduler was off");
    host.write_reg(RegCqSize, 2);
    host.write_reg(RegCqBaseLo, 32'h0000_0FC0);
    expect_reg(RegCqSize, 4, "CQ_SIZE written while BUSY");
    expect_reg(RegCqBaseLo, host.cq_base[31:0], "CQ_BASE_LO written while BUSY");
    if (!long_job.done) expect_reg(RegCqProd, prod, "CQ_PROD after a CQ_SIZE write while BUSY");
    host.submit(other, 1);
    host.submit(late, 2);
    start = env.ctrl.cycle;
    while (!long_job.done && env.ctrl.cycle - start < 400_000) @(posedge env.ctrl.clk_i);
    if (!long_job.done) ev_tb_log::error(name, "the running job did not finish");
    env.wait_cycles(3000);
    if (sb.records != records_before + 1) begin
      ev_tb_log::error(name, $sformatf(
                       "%0d records after the scheduler was turned off during one job",
                       sb.records - records_before
                       ));
    end
    if (fetches.fetches_of(1) != fetches_q1 || fetches.fetches_of(2) != fetches_q2) begin
      ev_tb_log::error(name, $sformatf(
                       "descriptors rung with the scheduler off were fetched (%0d on queue 1, %0d on queue 2)",
                       fetches.fetches_of(
                           1
                       ) - fetches_q1,
                       fetches.fetches_of(
                           2
                       ) - fetches_q2
                       ));
    end
    wait_not_busy("after the running job with the scheduler off");
    quiet_host();
    expect_inactive(300, "with descriptors waiting and the scheduler off");
    host.read_reg(queue_reg(0, RegQStatus), value);
    if (value[QStatusRunningBit] || value[QStatusFetchingBit]) begin
      ev_tb_log::error(name, $sformatf("Q_STATUS of queue 0 is 0x%0h after its job", value));
    end

    // Idle again, so the ring can be resized; then the held jobs run
    host.consume();
    move_cq(host.cq_base + 64'h4_0000, 3);
    host.service_enabled = 1;
    host.set_scheduler(1);
    host.wait_done(400_000, "jobs held while the scheduler was off");
    foreach (sb.completed[i]) begin
      if (sb.completed[i].seen_status != ev_pkg::CplOk) begin
        ev_tb_log::error(
            name, $sformatf(
            "%s completed %s", sb.completed[i].describe(), sb.completed[i].seen_status.name()));
      end
    end
  endtask
endclass

// Register rules around an abort and a fetch error. A long job runs on queue 0 while
// the fetch of the descriptor behind it fails. The abort is written together with
// ENABLE, and while it is in progress ENABLE, Q_SIZE and a second ABORT are written and
// must change nothing. After the acknowledgement the failed entry is gone without a
// record, the head stays on its slot, the queue is not halted and ABORT reads 0. RO
// registers ignore writes with OKAY. Then the slot is fetched again and runs, and on
// queue 1 a fetch error that is dispatched halts the queue until it is enabled again.
class ev_test_abort_rules extends ev_test_base;
  // +plant=NAME: late_enable writes ENABLE after the acknowledgement instead of during
  // the abort, keep_error leaves the failing fetch in place, ro_as_rw writes Q_TAIL
  // where the test writes an RO register
  string plant = "";

  function new(ev_env env);
    super.new(env, "abort_rules");
    budget = 2_000_000;
  endfunction

  virtual function void configure();
    void'($value$plusargs("plant=%s", plant));
    mem.set_far();
    mem.write_latency_min = 10;
    mem.write_latency_max = 40;
    host.weight[0] = 5;
  endfunction

  task expect_reg(bit [31:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    host.read_reg(addr, value);
    if (value != expected) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, value, expected));
    end
  endtask

  // Q_STATUS while the abort must still be in progress
  task expect_aborting(string after);
    bit [31:0] value;
    host.read_reg(queue_reg(0, RegQStatus), value);
    if (!value[QStatusAbortingBit] || value[QStatusEnabledBit]) begin
      ev_tb_log::error(name, $sformatf(
                       "Q_STATUS 0x%0h after %s, expected ABORTING and not ENABLED", value, after));
    end
  endtask

  virtual task body();
    ev_job long_job;
    ev_job behind;
    ev_job broken;
    ev_job resumed;
    bit [31:0] value;
    bit [31:0] ro_addr;
    longint unsigned start;
    longint unsigned ack;
    int unsigned records_before;

    host.setup();
    long_job = encode_job("long", 256, 6, 4096);
    behind   = encode_job("behind_fetch_error", 16, 3, 128);
    mem.add_error_range(host.ring_base[0] + ev_pkg::DescBytes, ev_pkg::DescBytes, 1, 0,
                        ev_pkg::AxiRespSlverr);
    host.submit(long_job, 0, 0);
    host.submit(behind, 0);

    // The fetch error sits in the buffer entry while the job runs
    start = env.ctrl.cycle;
    do begin
      host.read_reg(queue_reg(0, RegQStatus), value);
    end while (!(value[QStatusRunningBit] && value[QStatusPrefetchedBit]) &&
               env.ctrl.cycle - start < 100_000);
    if (!(value[QStatusRunningBit] && value[QStatusPrefetchedBit])) begin
      ev_tb_log::error(
          name, $sformatf(
          "queue 0 never held its failed fetch beside a running job (Q_STATUS 0x%0h)", value));
    end
    while (!long_job.started && env.ctrl.cycle - start < 100_000) @(posedge env.ctrl.clk_i);
    env.wait_cycles(500);
    long_job.prediction.allow(ev_pkg::CplAborted);

    // ABORT wins over ENABLE in one write; ENABLE, Q_SIZE and ABORT again do nothing
    records_before = sb.records;
    host.write_reg(queue_reg(0, RegQCtrl), host.q_ctrl_value(0, 1, 1));
    host.queue_enabled[0] = 0;
    expect_aborting("ABORT and ENABLE written together");
    if (plant != "late_enable") begin
      host.write_reg(queue_reg(0, RegQCtrl), host.q_ctrl_value(0, 1));
      expect_aborting("ENABLE written during the abort");
    end
    host.write_reg(queue_reg(0, RegQSize), 2);
    host.write_reg(queue_reg(0, RegQBaseLo), 32'h0BAD_0000);
    host.write_reg(queue_reg(0, RegQCtrl), host.q_ctrl_value(0, 0, 1));
    expect_aborting("Q_SIZE, Q_BASE_LO and a second ABORT written during the abort");
    expect_reg(queue_reg(0, RegQSize), host.ring_lg[0], "Q_SIZE written during the abort");
    expect_reg(queue_reg(0, RegQBaseLo), host.ring_base[0][31:0],
               "Q_BASE_LO written during the abort");
    host.wait_abort_ack(0, ack, 1_000_000);
    if (plant == "late_enable") host.write_reg(queue_reg(0, RegQCtrl), host.q_ctrl_value(0, 1));

    // The failed entry is dropped: no record, the head stays, no halt
    env.wait_cycles(2000);
    if (sb.records != records_before + (long_job.done ? 1 : 0)) begin
      ev_tb_log::error(name, $sformatf(
                       "%0d records after the abort, the running job accounts for %0d",
                       sb.records - records_before,
                       long_job.done
                       ));
    end
    if (!long_job.done) ev_tb_log::error(name, "the running job has no record after the abort");
    if (behind.done) ev_tb_log::error(name, $sformatf("%s completed at the abort", behind.name));
    expect_reg(queue_reg(0, RegQStatus), 0, "Q_STATUS after the abort");
    expect_reg(queue_reg(0, RegQHead), 1, "Q_HEAD after the abort");
    expect_reg(queue_reg(0, RegQCtrl), host.q_ctrl_value(0, 0), "Q_CTRL after the abort");
    // COMPLETION may still be set for the aborted job's record
    host.read_reg(queue_reg(0, RegQIrqStatus), value);
    if (value[IrqHaltedBit] || value[IrqAbortDoneBit] || value[IrqGlobalErrorBit]) begin
      ev_tb_log::error(name, $sformatf("Q_IRQ_STATUS 0x%0h after the abort was cleared", value));
    end

    // RO registers answer OKAY and keep their value
    ro_addr = (plant == "ro_as_rw") ? queue_reg(0, RegQTail) : queue_reg(0, RegQHead);
    host.write_reg(ro_addr, 32'h0000_0007);
    expect_reg(queue_reg(0, RegQHead), 1, "Q_HEAD after a write");
    expect_reg(queue_reg(0, RegQTail), 2, "Q_TAIL after a write to Q_HEAD");
    host.read_reg(RegCqProd, value);
    host.write_reg(RegCqProd, ~value);
    expect_reg(RegCqProd, value, "CQ_PROD after a write");
    host.write_reg(RegId, 0);
    expect_reg(RegId, IdValue, "ID after a write");
    host.write_reg(RegStatus, 1 << StatusBusyBit);
    expect_reg(RegStatus, 0, "STATUS after a write of BUSY");

    // The slot at the head is fetched again and runs
    if (plant != "keep_error") mem.clear_error_ranges();
    host.enable_queue(0);
    host.wait_done(400_000, "the descriptor behind the aborted job");

    // A dispatched fetch error halts queue 1 until ENABLE is written again
    mem.add_error_range(host.ring_base[1], ev_pkg::DescBytes, 1, 0, ev_pkg::AxiRespDecerr);
    broken  = encode_job("fetch_fails", 16, 3, 128);
    resumed = encode_job("after_halt", 16, 3, 128);
    host.submit(broken, 1, 0);
    host.submit(resumed, 1);
    broken.prediction.status = ev_pkg::CplFetchError;
    resumed.may_stay = 1;
    start = env.ctrl.cycle;
    while (!broken.done && env.ctrl.cycle - start < 100_000) @(posedge env.ctrl.clk_i);
    env.wait_cycles(500);
    host.read_reg(queue_reg(1, RegQStatus), value);
    if (!value[QStatusHaltedBit] || value[QStatusEnabledBit]) begin
      ev_tb_log::error(name, $sformatf("queue 1 Q_STATUS 0x%0h after the fetch error", value));
    end
    mem.clear_error_ranges();
    host.write_reg(queue_reg(1, RegQIrqStatus), 1 << IrqHaltedBit);
    resumed.may_stay = 0;
    host.enable_queue(1);
    host.read_reg(queue_reg(1, RegQStatus), value);
    if (value[QStatusHaltedBit] || !value[QStatusEnabledBit]) begin
      ev_tb_log::error(name, $sformatf("queue 1 Q_STATUS 0x%0h once enabled again", value));
    end
    host.wait_done(400_000, "the descriptor after the halt");
  endtask
endclass

function automatic ev_test_base create_rules_test(string test_name, ev_env env);
  ev_test_host_addresses host_addresses;
  ev_test_scheduler_enable scheduler_enable;
  ev_test_decode_read_errors decode_read_errors;
  ev_test_abort_rules abort_rules;
  ev_test_delta_read_errors delta_read_errors;
  case (test_name)
    "host_addresses": begin
      host_addresses = new(env);
      return host_addresses;
    end
    "scheduler_enable": begin
      scheduler_enable = new(env);
      return scheduler_enable;
    end
    "decode_read_errors": begin
      decode_read_errors = new(env);
      return decode_read_errors;
    end
    "abort_rules": begin
      abort_rules = new(env);
      return abort_rules;
    end
    "delta_read_errors": begin
      delta_read_errors = new(env);
      return delta_read_errors;
    end
    default: return null;
  endcase
endfunction
