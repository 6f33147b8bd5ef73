// ev_csr unit tests, selected by +TEST=<name>

// Wait for cond with a cycle watchdog of bound cycles
`define EV_WAIT(what, bound, cond) \
  begin \
    longint unsigned since = vif.cycle; \
    longint unsigned limit = (bound); \
    while (!(cond)) begin \
      if (vif.cycle - since > limit) ev_csr_watchdog::expire(what, limit); \
      @(negedge vif.clk_i); \
    end \
  end

class ev_csr_tests;
  virtual ev_csr_unit_if vif;
  ev_csr_mem mem;
  ev_csr_knobs knobs;
  ev_csr_scoreboard sb;
  ev_csr_host host;
  ev_csr_rdma rdma;
  ev_csr_seq seq;
  ev_csr_wdma wdma;
  ev_csr_sw sw;
  bit [31:0] build_value;
  bit [31:0] jobs_value;

  function new(virtual ev_csr_unit_if vif, bit [31:0] build_value, bit [31:0] jobs_value);
    this.vif = vif;
    this.build_value = build_value;
    this.jobs_value = jobs_value;
    mem = new();
    knobs = new();
    sb = new();
    host = new(vif);
    rdma = new(vif, mem, sb, knobs);
    seq = new(vif, sb, knobs);
    wdma = new(vif, mem, sb, knobs);
    sw = new(host, mem, sb, rdma);
  endfunction

  task automatic start_models();
    fork
      rdma.run();
      seq.run();
      wdma.run();
    join_none
  endtask

  task automatic reset_block(int unsigned cycles = 5);
    vif.rst_ni = 0;
    host.idle();
    repeat (cycles) @(negedge vif.clk_i);
    sb.reset_state();
    sw.forget();
    vif.rst_ni = 1;
  endtask

  // Register map

  typedef struct {
    bit [31:0] offset;
    bit [31:0] reset_value;
    bit [31:0] writable;  // bits that read back what was written
  } reg_spec_t;

  function void reg_table(output reg_spec_t regs[$]);
    regs.delete();
    regs.push_back('{RegId, IdValue, 0});
    regs.push_back('{RegBuild, build_value, 0});
    regs.push_back('{RegCtrl, 0, 32'h1});
    regs.push_back('{RegStatus, 0, 0});
    regs.push_back('{RegError, 0, 0});
    regs.push_back('{RegIrqLines, 0, 0});
    regs.push_back('{RegJobs, jobs_value, 0});
    regs.push_back('{RegCqBaseLo, 0, 32'hFFFF_FFC0});
    regs.push_back('{RegCqBaseHi, 0, 32'hFFFF_FFFF});
    regs.push_back('{RegCqSize, 1, 0});
    regs.push_back('{RegCqProd, 32'h1_0000, 0});
    regs.push_back('{RegCqCons, 0, 0});
    for (int unsigned q = 0; q < ev_pkg::NumQueues; q++) begin
      regs.push_back('{ev_csr_sw::qreg(q, QRegBaseLo), 0, 32'hFFFF_FFC0});
      regs.push_back('{ev_csr_sw::qreg(q, QRegBaseHi), 0, 32'hFFFF_FFFF});
      regs.push_back('{ev_csr_sw::qreg(q, QRegSize), 1, 0});
      regs.push_back('{ev_csr_sw::qreg(q, QRegTail), 0, 0});
      regs.push_back('{ev_csr_sw::qreg(q, QRegHead), 0, 0});
      regs.push_back('{ev_csr_sw::qreg(q, QRegCtrl), 0, 32'h0000_0F00});
      regs.push_back('{ev_csr_sw::qreg(q, QRegStatus), 0, 0});
      regs.push_back('{ev_csr_sw::qreg(q, QRegCoal), 0, 32'hFFFF_00FF});
      regs.push_back('{ev_csr_sw::qreg(q, QRegIrqStatus), 0, 0});
      regs.push_back('{ev_csr_sw::qreg(q, QRegIrqEnable), 0, 32'hF});
      regs.push_back('{ev_csr_sw::qreg(q, QRegPending), 0, 0});
    end
  endfunction

  task automatic expect_read(bit [31:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    host.read_ok(addr, value);
    if (value !== expected)
      ev_tb_log::error("regs", $sformatf(
                       "%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, value, expected));
  endtask

  task automatic test_regs();
    reg_spec_t regs[$];
    bit mapped[bit [31:0]];
    bit [1:0] resp;
    bit [31:0] value;
    reg_table(regs);

    // reset values, also through an alias window
    foreach (regs[i]) begin
      mapped[regs[i].offset] = 1;
      expect_read(regs[i].offset, regs[i].reset_value, "reset");
    end
    foreach (regs[i])
      if ($urandom_range(3) == 0)
        expect_read(regs[i].offset + 32'h1000 * $urandom_range(1, 15), regs[i].reset_value,
                    "alias");

    // read-write fields
    foreach (regs[i]) begin
      bit [31:0] pattern = $urandom & regs[i].writable;
      if (regs[i].writable == 0) continue;
      host.write_ok(regs[i].offset, pattern);
      expect_read(regs[i].offset, pattern & regs[i].writable, "write pattern");
      host.write_ok(regs[i].offset, ~pattern & regs[i].writable);
      expect_read(regs[i].offset, ~pattern & regs[i].writable, "write inverse");
      host.write_ok(regs[i].offset, regs[i].reset_value);
    end

    // read-only registers ignore writes
    foreach (regs[i]) begin
      bit [31:0] queue_offset = (regs[i].offset - QueueFirst) % QueueStride;
      if (regs[i].writable != 0 || regs[i].offset == RegCqSize || regs[i].offset == RegCqCons)
        continue;
      if (regs[i].offset >= QueueFirst && (queue_offset == QRegSize || queue_offset == QRegTail))
        continue;
      host.write_ok(regs[i].offset, 32'hFFFF_FFFF);
      expect_read(regs[i].offset, regs[i].reset_value, "read-only");
    end

    // sizes: 0 stores 1, upper bits ignored, tail masked by the size
    host.write_ok(RegCqSize, 0);
    expect_read(RegCqSize, 1, "CQ_SIZE 0");
    host.write_ok(RegCqSize, 32'hFFFF_FFF7);
    expect_read(RegCqSize, 7, "CQ_SIZE 7");
    host.write_ok(RegCqCons, 32'hFFFF_FFFF);
    expect_read(RegCqCons, 32'h7F, "CQ_CONS masked");
    host.write_ok(RegCqSize, 15);
    expect_read(RegCqCons, 0, "CQ_SIZE clears CQ_CONS");
    host.write_ok(RegCqCons, 32'h1234_5678);
    expect_read(RegCqCons, 32'h5678 & 32'h7FFF, "CQ_CONS at size 15");
    host.write_ok(RegCqSize, 1);
    for (int unsigned q = 0; q < ev_pkg::NumQueues; q++) begin
      int unsigned lg = $urandom_range(15, 1);
      host.write_ok(ev_csr_sw::qreg(q, QRegSize), 0);
      expect_read(ev_csr_sw::qreg(q, QRegSize), 1, "Q_SIZE 0");
      host.write_ok(ev_csr_sw::qreg(q, QRegSize), lg);
      expect_read(ev_csr_sw::qreg(q, QRegSize), lg, "Q_SIZE");
      host.write_ok(ev_csr_sw::qreg(q, QRegTail), 32'hFFFF_FFFF);
      expect_read(ev_csr_sw::qreg(q, QRegTail), (1 << lg) - 1, "Q_TAIL masked");
      host.write_ok(ev_csr_sw::qreg(q, QRegSize), lg);
      expect_read(ev_csr_sw::qreg(q, QRegTail), 0, "Q_SIZE clears Q_TAIL");
      host.write_ok(ev_csr_sw::qreg(q, QRegSize), 1);
    end

    // ring configuration is locked while the queue is enabled
    sw.set_queue_ctrl(3, 1, 5);
    host.write_ok(ev_csr_sw::qreg(3, QRegBaseLo), 32'h1234_5640);
    host.write_ok(ev_csr_sw::qreg(3, QRegSize), 9);
    expect_read(ev_csr_sw::qreg(3, QRegBaseLo), 0, "Q_BASE_LO locked");
    expect_read(ev_csr_sw::qreg(3, QRegSize), 1, "Q_SIZE locked");
    expect_read(ev_csr_sw::qreg(3, QRegStatus), 1 << QStatusEnabledBit, "Q_STATUS enabled");
    sw.set_queue_ctrl(3, 0, 0);

    // completion ring configuration is locked while CTRL.ENABLE is set
    sw.global_enable(1);
    host.write_ok(RegCqBaseLo, 32'h4000);
    host.write_ok(RegCqSize, 4);
    expect_read(RegCqBaseLo, 0, "CQ_BASE_LO locked");
    expect_read(RegCqSize, 1, "CQ_SIZE locked");
    sw.global_enable(0);

    // partial strobes change nothing and get SLVERR
    host.write(ev_csr_sw::qreg(2, QRegCoal), 32'h1234_5678, resp, 4'b0011);
    if (resp != ev_pkg::AxiRespSlverr) ev_tb_log::error("regs", "partial write not SLVERR");
    expect_read(ev_csr_sw::qreg(2, QRegCoal), 0, "partial write ignored");

    // unmapped offsets
    for (int unsigned offset = 0; offset < 32'h1000; offset += 4) begin
      if (mapped.exists(offset)) continue;
      if ($urandom_range(
              7
          ) != 0 && offset != 32'h01C && offset != 32'h12C && offset != 32'h300 &&
              offset != 32'hFFC)
        continue;
      host.read(offset, value, resp);
      if (resp != ev_pkg::AxiRespSlverr || value != 0)
        ev_tb_log::error("regs", $sformatf(
                         "unmapped read 0x%03h: resp %0d data 0x%0h", offset, resp, value));
      host.write(offset, 32'hFFFF_FFFF, resp);
      if (resp != ev_pkg::AxiRespSlverr)
        ev_tb_log::error("regs", $sformatf("unmapped write 0x%03h: resp %0d", offset, resp));
    end

    // nothing above moved anything
    foreach (regs[i]) expect_read(regs[i].offset, regs[i].reset_value, "after map walk");
    if (rdma.fetches != 0 || sb.jobs.size() != 0)
      ev_tb_log::error("regs", "traffic from a map walk");
  endtask

  // Rings and the completion ring

  task automatic test_rings();
    int unsigned lg_of[ev_pkg::NumQueues] = '{1, 2, 3, 4, 5, 2, 1, 3};
    sw.setup_cq(64'h0000_0001_0000_0000, 2);
    sw.consume_batch = 2;
    for (int unsigned q = 0; q < ev_pkg::NumQueues; q++)
      sw.setup_queue(q, 64'h0000_0002_0000_0000 + 64'h10000 * q, lg_of[q], $urandom_range(3));
    sw.global_enable(1);
    for (int round = 0; round < 40; round++) begin
      int unsigned queue = $urandom_range(ev_pkg::NumQueues - 1);
      int unsigned count;
      int unsigned collected;
      if (sw.ring_free(queue) > 0) sw.submit(queue, $urandom_range(sw.ring_free(queue), 1));
      if ($urandom_range(2) == 0) host.wait_cycles($urandom_range(300));
      sw.collect(collected);
    end
    sw.drain();
    check_idle_pointers();
    if (sw.seen.size() < 40) ev_tb_log::error("rings", "too few records");
  endtask

  // Every queue's head has caught up with its tail
  task automatic check_idle_pointers();
    for (int unsigned q = 0; q < ev_pkg::NumQueues; q++) begin
      bit [31:0] head;
      host.read_ok(ev_csr_sw::qreg(q, QRegHead), head);
      if (head != sw.queue_tail[q])
        ev_tb_log::error("rings", $sformatf("q%0d head %0d, tail %0d", q, head, sw.queue_tail[q]));
    end
  endtask

  // A full completion ring stops dispatch until CQ_CONS moves
  task automatic test_cq_full();
    bit [31:0] value;
    int unsigned count;
    sw.setup_cq(64'h0000_0001_0000_0000, 2);
    sw.setup_queue(0, 64'h0000_0002_0000_0000, 4, 0);
    sw.global_enable(1);
    sw.submit(0, 10);
    host.wait_cycles(2000);
    if (sb.records.size() != 3)
      ev_tb_log::error("cq_full", $sformatf("%0d records in a 4-slot ring", sb.records.size()));
    host.read_ok(RegCqProd, value);
    if (value != (32'h1_0000 | 3)) ev_tb_log::error("cq_full", $sformatf("CQ_PROD 0x%0h", value));
    sw.read_queue_status(0, value);
    if (!value[QStatusPrefetchedBit]) ev_tb_log::error("cq_full", "next descriptor not prefetched");
    if (vif.runnable) ev_tb_log::error("cq_full", "runnable with a full completion ring");
    sw.drain();
    if (sb.records.size() != 10) ev_tb_log::error("cq_full", "records missing");
  endtask

  // The next job runs beside the previous record, but only with a second free slot
  task automatic test_overlap();
    bit [31:0] value;
    sw.setup_cq(64'h0000_0001_0000_0000, 2);
    sw.setup_queue(0, 64'h0000_0002_0000_0000, 4, 0);
    knobs.cpl_latency_min = 200;
    knobs.cpl_latency_max = 200;
    knobs.cpl_ready_pct   = 100;
    knobs.job_length_min  = 10;
    knobs.job_length_max  = 20;
    sw.global_enable(1);
    sw.submit(0, 8);
    host.wait_cycles(3000);
    if (sb.overlaps == 0) ev_tb_log::error("overlap", "no job ran beside a record");
    if (sb.jobs.size() != 3 || sb.records.size() != 3)
      ev_tb_log::error(
          "overlap", $sformatf(
          "%0d jobs and %0d records with a 4-slot ring", sb.jobs.size(), sb.records.size()));
    host.read_ok(RegCqProd, value);
    if (value != (32'h1_0000 | 3)) ev_tb_log::error("overlap", $sformatf("CQ_PROD 0x%0h", value));
    sw.drain();
    if (sb.records.size() != 8) ev_tb_log::error("overlap", "records missing");
    knobs.cpl_latency_min = 1;
    knobs.cpl_latency_max = 16;
    knobs.cpl_ready_pct   = 70;
    knobs.job_length_min  = 4;
    knobs.job_length_max  = 60;
  endtask

  // Weighted round-robin with every candidate refilled before each decision

  task automatic test_wrr();
    int unsigned weight[ev_pkg::NumQueues];
    int unsigned remaining[ev_pkg::NumQueues];
    bit used[ev_pkg::NumQueues];
    int unsigned last;
    int unsigned credit;
    int unsigned predicted[$];
    int unsigned total = 0;
    bit [31:0] value;

    knobs.job_length_min = 150;
    knobs.job_length_max = 200;
    knobs.fetch_latency_max = 30;
    knobs.fetch_ready_pct = 100;
    knobs.job_ready_pct = 100;
    sw.setup_cq(64'h0000_0001_0000_0000, 8);
    for (int unsigned q = 0; q < ev_pkg::NumQueues; q++) begin
      used[q] = (q != 2) && ($urandom_range(4) != 0);
      weight[q] = $urandom_range(15);
      remaining[q] = used[q] ? $urandom_range(30, 4) : 0;
      sw.setup_queue(q, 64'h0000_0003_0000_0000 + 64'h10000 * q, 6, weight[q], used[q]);
      if (used[q]) sw.submit(q, remaining[q]);
      total += remaining[q];
    end
    // CQ_CONS one ahead of CQ_PROD reads as a full ring, which holds dispatch while the
    // descriptor buffers fill
    host.write_ok(RegCqCons, 1);
    sw.global_enable(1);
    for (int unsigned q = 0; q < ev_pkg::NumQueues; q++)
      if (used[q]) sw.wait_queue_status(q, QStatusPrefetchedBit, 1);
    if (sb.jobs.size() != 0) ev_tb_log::error("wrr", "dispatch with a full completion ring");
    host.write_ok(RegCqCons, 0);

    // reference order
    last   = ev_pkg::NumQueues - 1;
    credit = 0;
    for (int unsigned n = 0; n < total; n++) begin
      int unsigned pick = ev_pkg::NumQueues;
      if (remaining[last] > 0 && credit > 0) begin
        pick = last;
        credit--;
      end else begin
        for (int unsigned step = 1; step <= ev_pkg::NumQueues; step++) begin
          int unsigned candidate = (last + step) % ev_pkg::NumQueues;
          if (remaining[candidate] > 0) begin
            pick = candidate;
            break;
          end
        end
        last   = pick;
        credit = weight[pick];
      end
      remaining[pick]--;
      predicted.push_back(pick);
    end

    sw.drain();
    if (sb.jobs.size() != total)
      ev_tb_log::error("wrr", $sformatf("%0d jobs, expected %0d", sb.jobs.size(), total));
    foreach (sb.jobs[i]) begin
      if (i >= predicted.size()) break;
      if (sb.jobs[i].job.queue != predicted[i]) begin
        ev_tb_log::error(
            "wrr", $sformatf(
            "dispatch %0d went to q%0d, expected q%0d", i, sb.jobs[i].job.queue, predicted[i]));
        break;
      end
    end
  endtask

  // Abort

  // The acknowledgement waits for the running job's abort drain and record, or for the
  // fetch in flight
  task automatic wait_abort_done(int unsigned queue);
    bit [31:0] value;
    longint unsigned start = vif.cycle;
    forever begin
      host.read_ok(ev_csr_sw::qreg(queue, QRegIrqStatus), value);
      if (value[IrqAbortDoneBit]) break;
      if (vif.cycle - start > knobs.job_limit())
        ev_csr_watchdog::expire($sformatf("abort acknowledgement of q%0d", queue),
                                knobs.job_limit());
    end
    sw.read_queue_status(queue, value);
    if (value[QStatusAbortingBit] || value[QStatusEnabledBit] || value[QStatusRunningBit] ||
        value[QStatusFetchingBit] || value[QStatusPrefetchedBit])
      ev_tb_log::error("abort", $sformatf(
                       "q%0d status 0x%0h after the acknowledgement", queue, value));
    host.write_ok(ev_csr_sw::qreg(queue, QRegIrqStatus), 1 << IrqAbortDoneBit);
  endtask

  task automatic test_abort();
    bit [31:0] value;
    int unsigned count;
    int unsigned records_before;
    int unsigned jobs_before;
    sw.setup_cq(64'h0000_0001_0000_0000, 6);
    for (int unsigned q = 0; q < ev_pkg::NumQueues; q++)
      sw.setup_queue(q, 64'h0000_0002_0000_0000 + 64'h10000 * q, 4, 0);
    sw.global_enable(1);

    // idle queue: acknowledged at once, no record
    records_before = sb.records.size();
    sw.set_queue_ctrl(1, 1, 0, 1);
    wait_abort_done(1);
    if (sb.records.size() != records_before) ev_tb_log::error("abort", "record from an idle abort");

    // running job: ABORTED record before the acknowledgement, the rest stay in the ring
    knobs.job_length_min = 3000;
    knobs.job_length_max = 3000;
    sw.submit(2, 4);
    `EV_WAIT("dispatch of the first job", knobs.job_limit(), sb.jobs.size() == 1)
    sw.expected[2][0].may_abort = 1;
    host.wait_cycles(50);
    sw.set_queue_ctrl(2, 1, 0, 1);
    sw.set_queue_ctrl(2, 1, 0, 0);  // ignored while aborting
    wait_abort_done(2);
    if (!sb.jobs[0].aborted) ev_tb_log::error("abort", "running job never saw job_abort");
    if (sb.records.size() != 1 || sb.records[0].req.record.status != ev_pkg::CplAborted)
      ev_tb_log::error("abort", "no ABORTED record before the acknowledgement");
    sw.collect(count);
    if (count != 1)
      ev_tb_log::error("abort", "ABORTED record not in memory at the acknowledgement");
    host.read_ok(ev_csr_sw::qreg(2, QRegHead), value);
    if (value != 1) ev_tb_log::error("abort", $sformatf("head %0d after abort, expected 1", value));
    host.wait_cycles(500);
    if (sb.jobs.size() != 1) ev_tb_log::error("abort", "dispatch from an aborted queue");
    knobs.job_length_min = 4;
    knobs.job_length_max = 60;
    sw.set_queue_ctrl(2, 1, 0);
    sw.drain();

    // fetch in flight: waited for and discarded, fetched again on re-enable
    jobs_before = sb.jobs.size();
    rdma.hold_responses = 1;
    sw.submit(5, 2);
    `EV_WAIT("fetch of q5", knobs.job_limit(), rdma.outstanding[5] == 1)
    sw.set_queue_ctrl(5, 0, 0, 1);
    host.wait_cycles(40);
    sw.read_queue_status(5, value);
    if (!value[QStatusAbortingBit] || !value[QStatusFetchingBit])
      ev_tb_log::error("abort", $sformatf("q5 status 0x%0h with its fetch held", value));
    rdma.hold_responses = 0;
    wait_abort_done(5);
    if (sb.jobs.size() != jobs_before) ev_tb_log::error("abort", "job from a discarded fetch");
    sw.set_queue_ctrl(5, 1, 0);
    sw.drain();

    // disable while a job runs: the job finishes normally
    knobs.job_length_min = 800;
    knobs.job_length_max = 800;
    jobs_before = sb.jobs.size();
    sw.submit(6, 3);
    `EV_WAIT("dispatch of the q6 job", knobs.job_limit(), sb.jobs.size() == jobs_before + 1)
    sw.set_queue_ctrl(6, 0, 0);
    host.wait_cycles(1200);
    if (sb.jobs[jobs_before].aborted) ev_tb_log::error("abort", "disable aborted the job");
    if (sb.jobs.size() != jobs_before + 1)
      ev_tb_log::error("abort", "dispatch from a disabled queue");
    knobs.job_length_min = 4;
    knobs.job_length_max = 60;
    sw.set_queue_ctrl(6, 1, 0);
    sw.drain();

    // abort racing the end of the job: either status, one record, before the acknowledgement
    for (int trial = 0; trial < 12; trial++) begin
      jobs_before = sb.jobs.size();
      knobs.job_length_min = 40;
      knobs.job_length_max = 40;
      sw.submit(7, 1);
      sw.expected[7][$].may_abort = 1;
      `EV_WAIT("dispatch of the q7 job", knobs.job_limit(), sb.jobs.size() == jobs_before + 1)
      host.wait_cycles(30 + trial);
      sw.set_queue_ctrl(7, 0, 0, 1);
      wait_abort_done(7);
      sw.collect(count);
      if (sw.expected[7].size() != 0) ev_tb_log::error("abort", "raced job has no record at ack");
      sw.set_queue_ctrl(7, 1, 0);
    end
    knobs.job_length_min = 4;
    knobs.job_length_max = 60;
    sw.drain();
  endtask

  // Abort in the cycle of the queue's fetch grant. Queue 3's request is held in the
  // fetch register while queue 4 waits for its grant, and the register is freed at a
  // stepped offset from the start of queue 4's abort write, so that the abort lands
  // before, on and after the grant cycle. The host does not stall during that write, to
  // keep its latency fixed, and the testbench counts the hits on the grant cycle.

  task automatic test_abort_grant();
    bit [31:0] value;
    int unsigned jobs_before;
    sw.setup_cq(64'h0000_0001_0000_0000, 6);
    sw.setup_queue(3, 64'h0000_0002_0003_0000, 4, 0);
    sw.setup_queue(4, 64'h0000_0002_0004_0000, 4, 0);
    sw.global_enable(1);

    for (int unsigned offset = 0; offset < 16; offset++) begin
      jobs_before = sb.jobs.size();
      knobs.fetch_ready_pct = 0;
      sw.submit(3, 1);
      `EV_WAIT("fetch request of q3", knobs.job_limit(),
               vif.fetch_req_valid && vif.fetch_req.queue == 3)
      sw.submit(4, 1);
      host.wait_cycles(4);
      host.stall_pct = 0;
      fork
        sw.set_queue_ctrl(4, 0, 0, 1);
        begin
          repeat (offset) @(negedge vif.clk_i);
          knobs.fetch_ready_pct = 100;
        end
      join
      host.stall_pct = 30;
      wait_abort_done(4);
      for (int unsigned i = jobs_before; i < sb.jobs.size(); i++)
      if (sb.jobs[i].job.queue == 4)
        ev_tb_log::error("abort_grant", $sformatf("job of q4 after its abort at offset %0d", offset
                         ));
      sw.set_queue_ctrl(4, 1, 0);
      sw.drain();
    end
    knobs.fetch_ready_pct = 70;

    if (vif.abort_grant_hits == 0)
      ev_tb_log::error("abort_grant", "no abort landed in its queue's fetch grant cycle");
    else
      $display("abort_grant: %0d aborts in their queue's fetch grant cycle", vif.abort_grant_hits);
  endtask

  // Descriptor fetch errors complete in queue order, then the queue halts

  task automatic test_fetch_error();
    bit [31:0] value;
    sw.setup_cq(64'h0000_0001_0000_0000, 6);
    for (int unsigned q = 0; q < ev_pkg::NumQueues; q++)
      sw.setup_queue(q, 64'h0000_0002_0000_0000 + 64'h10000 * q, 3, 1);
    host.write_ok(ev_csr_sw::qreg(3, QRegIrqEnable), 1 << IrqHaltedBit);
    rdma.error_at[sw.queue_base[3]+64*2] = 1;
    sw.global_enable(1);
    sw.submit(3, 5);
    sw.submit(4, 5);
    `EV_WAIT("halt interrupt of q3", 10 * knobs.job_limit(), vif.irq[3])
    host.wait_cycles(300);
    sw.read_queue_status(3, value);
    if (!value[QStatusHaltedBit] || value[QStatusEnabledBit])
      ev_tb_log::error("fetch_error", $sformatf("q3 status 0x%0h after the fetch error", value));
    host.read_ok(ev_csr_sw::qreg(3, QRegHead), value);
    if (value != 3) ev_tb_log::error("fetch_error", $sformatf("q3 head %0d, expected 3", value));
    rdma.error_at.delete();
    host.write_ok(ev_csr_sw::qreg(3, QRegIrqStatus), 1 << IrqHaltedBit);
    host.wait_cycles(3);
    if (vif.irq[3]) ev_tb_log::error("fetch_error", "line still high after W1C");
    sw.set_queue_ctrl(3, 1, 1);
    sw.read_queue_status(3, value);
    if (value[QStatusHaltedBit]) ev_tb_log::error("fetch_error", "HALTED kept after re-enable");
    sw.drain();
  endtask

  // Record and status-array write errors halt the scheduler

  task automatic test_write_errors();
    ev_csr_job_plan plan;
    bit [31:0] value;
    int unsigned count;
    sw.setup_cq(64'h0000_0001_0000_0000, 3);
    sw.setup_queue(0, 64'h0000_0002_0000_0000, 4, 0);
    sw.setup_queue(1, 64'h0000_0002_0001_0000, 4, 0);
    host.write_ok(ev_csr_sw::qreg(1, QRegIrqEnable), 1 << IrqGlobalErrorBit);
    sw.global_enable(1);

    // record write error: CQ_PROD stays, halt with cause 2. The record answers late and
    // jobs are short, so the next job runs beside it, ends, and writes its record into
    // the slot that the failed record left free.
    sw.submit(0, 2);
    sw.drain();
    knobs.cpl_latency_min = 300;
    knobs.cpl_latency_max = 300;
    knobs.job_length_min = 10;
    knobs.job_length_max = 20;
    wdma.fail_next = 1;
    sw.submit(0, 3, 0);
    sw.expected[0].pop_front();  // its record is lost
    sw.ring_doorbell(0);
    `EV_WAIT("global error interrupt", 3 * knobs.job_limit(), vif.irq[1])
    knobs.cpl_latency_min = 1;
    knobs.cpl_latency_max = 16;
    knobs.job_length_min  = 4;
    knobs.job_length_max  = 60;
    host.read_ok(RegStatus, value);
    if (!value[StatusHaltedBit]) ev_tb_log::error("write_errors", "no global halt");
    host.read_ok(RegError, value);
    if (value[ErrorCauseShift+:ErrorCauseWidth] != ErrorCauseRecordWrite ||
        value[ErrorQueueShift+:ErrorQueueWidth] != 0 ||
        value[ErrorRingIndexShift+:ErrorRingIndexWidth] != 2)
      ev_tb_log::error("write_errors", $sformatf("ERROR 0x%0h after a record write error", value));
    host.wait_cycles(500);
    if (sb.jobs.size() != 4)
      ev_tb_log::error("write_errors", "no job ran beside the failed record");
    if (sb.jobs.size() > 4) ev_tb_log::error("write_errors", "dispatch during a global halt");
    host.read_ok(RegCqProd, value);
    if (value[15:0] != 3) ev_tb_log::error("write_errors", "CQ_PROD after a failed record");
    if (sb.records.size() != 4 || sb.records[3].req.addr != sb.records[2].req.addr)
      ev_tb_log::error("write_errors", "record after a failed one not in the freed slot");
    host.write_ok(RegStatus, 1 << StatusHaltedBit);
    expect_read(RegError, 0, "ERROR cleared with HALTED");
    host.wait_cycles(3);
    if (vif.irq[1]) ev_tb_log::error("write_errors", "global error line after clearing");
    sw.drain();

    // status-array write error: record written, then halt with cause 1
    sw.submit(1, 1, 0);
    plan = sb.plan_of(sw.expected[1][0].tag);
    plan.status_write_error = 1;
    sw.submit(1, 1);
    `EV_WAIT("global error interrupt", 2 * knobs.job_limit(), vif.irq[1])
    sw.collect(count);
    if (count != 1) ev_tb_log::error("write_errors", "record missing after a status write error");
    host.read_ok(RegError, value);
    if (value[ErrorCauseShift+:ErrorCauseWidth] != ErrorCauseStatusWrite ||
        value[ErrorQueueShift+:ErrorQueueWidth] != 1)
      ev_tb_log::error("write_errors", $sformatf("ERROR 0x%0h after a status write error", value));
    host.write_ok(RegStatus, 1 << StatusHaltedBit);
    sw.drain();
  endtask

  // Interrupt coalescing

  task automatic test_coalescing();
    bit [31:0] value;
    int unsigned count;
    longint unsigned response_cycle;
    longint unsigned rise_cycle;
    int unsigned timeout_ticks;
    sw.setup_cq(64'h0000_0001_0000_0000, 6);
    for (int unsigned q = 0; q < 4; q++)
      sw.setup_queue(q, 64'h0000_0002_0000_0000 + 64'h10000 * q, 5, 0);
    for (int unsigned q = 0; q < 4; q++)
      host.write_ok(ev_csr_sw::qreg(q, QRegIrqEnable), 1 << IrqCompletionBit);
    sw.global_enable(1);

    // by count
    host.write_ok(ev_csr_sw::qreg(0, QRegCoal), 3);
    sw.submit(0, 2);
    sw.drain();
    host.wait_cycles(100);
    if (vif.irq[0]) ev_tb_log::error("coal", "raised below the count");
    expect_read(ev_csr_sw::qreg(0, QRegPending), 2, "Q_PENDING");
    sw.submit(0, 1);
    sw.drain();
    // The record is in memory before its write response, which is what counts it
    host.wait_cycles(knobs.cpl_latency_max + 4);
    if (!vif.irq[0]) ev_tb_log::error("coal", "not raised at the count");
    expect_read(ev_csr_sw::qreg(0, QRegPending), 0, "Q_PENDING after raise");
    host.write_ok(ev_csr_sw::qreg(0, QRegIrqStatus), 1 << IrqCompletionBit);
    host.wait_cycles(2);
    if (vif.irq[0]) ev_tb_log::error("coal", "line high after W1C");

    // lowering the count below the pending number raises at once
    host.write_ok(ev_csr_sw::qreg(0, QRegCoal), 10);
    sw.submit(0, 4);
    sw.drain();
    host.wait_cycles(knobs.cpl_latency_max + 4);
    host.write_ok(ev_csr_sw::qreg(0, QRegCoal), 2);
    host.wait_cycles(4);
    if (!vif.irq[0]) ev_tb_log::error("coal", "lowered count did not raise");
    host.write_ok(ev_csr_sw::qreg(0, QRegIrqStatus), 1 << IrqCompletionBit);

    // by timeout, measured from the record's write response
    for (int trial = 0; trial < 6; trial++) begin
      int unsigned records_before = sb.records.size();
      timeout_ticks = $urandom_range(40, 1);
      host.write_ok(ev_csr_sw::qreg(1, QRegCoal), (timeout_ticks << QCoalTimeoutShift) | 200);
      sw.submit(1, 1);
      `EV_WAIT("record of q1", knobs.job_limit(), sb.records.size() == records_before + 1)
      `EV_WAIT("record response of q1", knobs.job_limit(),
               sb.records[records_before].response_cycle != 0)
      response_cycle = sb.records[records_before].response_cycle;
      `EV_WAIT("coalescing timeout of q1", CoalTickCycles * timeout_ticks + 16, vif.irq[1])
      rise_cycle = vif.cycle;
      if (rise_cycle - response_cycle < CoalTickCycles * (timeout_ticks - 1) + 1 ||
          rise_cycle - response_cycle > CoalTickCycles * timeout_ticks + 4 + 2)
        ev_tb_log::error(
            "coal", $sformatf(
            "timeout %0d ticks raised after %0d cycles", timeout_ticks, rise_cycle - response_cycle
            ));
      sw.drain();
      host.write_ok(ev_csr_sw::qreg(1, QRegIrqStatus), 1 << IrqCompletionBit);
    end

    // with TIMEOUT at 0 the timer stops at its ceiling, so a later TIMEOUT of 0xFFFF expires
    host.write_ok(ev_csr_sw::qreg(1, QRegCoal), 200);
    begin
      int unsigned records_before = sb.records.size();
      sw.submit(1, 1);
      `EV_WAIT("record of q1", knobs.job_limit(), sb.records.size() == records_before + 1)
      `EV_WAIT("record response of q1", knobs.job_limit(),
               sb.records[records_before].response_cycle != 0)
    end
    host.wait_cycles(CoalTickCycles * (1 << QCoalTimeoutWidth) + 64);
    if (vif.irq[1]) ev_tb_log::error("coal", "raised by the timer with TIMEOUT 0");
    expect_read(ev_csr_sw::qreg(1, QRegPending), 1, "Q_PENDING with TIMEOUT 0");
    host.write_ok(ev_csr_sw::qreg(1, QRegCoal), (32'hFFFF << QCoalTimeoutShift) | 200);
    host.wait_cycles(4);
    if (!vif.irq[1]) ev_tb_log::error("coal", "timer past its ceiling did not expire");
    sw.drain();
    host.write_ok(ev_csr_sw::qreg(1, QRegIrqStatus), 1 << IrqCompletionBit);

    // flush raises every queue with a pending completion
    host.write_ok(ev_csr_sw::qreg(2, QRegCoal), 200);
    host.write_ok(ev_csr_sw::qreg(3, QRegCoal), 200);
    sw.submit(2, 2);
    sw.drain();
    host.wait_cycles(50);
    if (vif.irq[2] || vif.irq[3]) ev_tb_log::error("coal", "raised before the flush");
    @(negedge vif.clk_i);
    vif.irq_flush = 1;
    @(negedge vif.clk_i);
    vif.irq_flush = 0;
    host.wait_cycles(4);
    if (!vif.irq[2]) ev_tb_log::error("coal", "flush did not raise a pending queue");
    if (vif.irq[3]) ev_tb_log::error("coal", "flush raised a queue with nothing pending");
    expect_read(ev_csr_sw::qreg(2, QRegPending), 0, "Q_PENDING after flush");
    expect_read(RegIrqLines, 32'h4, "IRQ_LINES");
  endtask

  // Quiesce hold from ev_pwr

  task automatic test_hold();
    bit [31:0] value;
    bit [1:0] resp;
    int unsigned jobs_before;
    int unsigned fetches_before;
    sw.setup_cq(64'h0000_0001_0000_0000, 4);
    sw.setup_queue(0, 64'h0000_0002_0000_0000, 4, 0);
    sw.global_enable(1);
    host.wait_cycles(10);
    if (vif.runnable || vif.busy) ev_tb_log::error("hold", "runnable or busy while empty");

    // readys drop, and a waiting access is taken after the hold. The port holds nothing
    // meanwhile, so pending stays low (the top level adds the VALIDs)
    @(negedge vif.clk_i);
    vif.hold = 1;
    @(negedge vif.clk_i);
    if (vif.axil_rsp.aw_ready || vif.axil_rsp.w_ready || vif.axil_rsp.ar_ready)
      ev_tb_log::error("hold", "readys high under hold");
    if (vif.axil_pending) ev_tb_log::error("hold", "pending with no access");
    fork
      host.write(ev_csr_sw::qreg(0, QRegCoal), 32'h5, resp);
      begin
        `EV_WAIT("host's write valids", 1000, vif.axil_req.aw_valid || vif.axil_req.w_valid)
        #1;
        if (vif.axil_pending) ev_tb_log::error("hold", "held-off access seen as pending");
        repeat (30) begin
          @(negedge vif.clk_i);
          if (vif.axil_rsp.aw_ready || vif.axil_rsp.w_ready)
            ev_tb_log::error("hold", "write taken under hold");
        end
        vif.hold = 0;
        `EV_WAIT("BVALID after the hold", ev_csr_watchdog::port_limit, vif.axil_rsp.b_valid)
        if (!vif.axil_pending) ev_tb_log::error("hold", "write in the port not seen as pending");
      end
    join
    expect_read(ev_csr_sw::qreg(0, QRegCoal), 5, "write held over a hold");

    // an address taken ahead of its data keeps the port pending by itself
    host.send_aw(ev_csr_sw::qreg(0, QRegCoal));
    repeat (5) begin
      #1;
      if (!vif.axil_pending) ev_tb_log::error("hold", "address without its data not pending");
      @(negedge vif.clk_i);
    end
    host.send_w(32'h6, 4'hF);
    vif.axil_req.b_ready = 1;
    `EV_WAIT("BVALID of the late data", ev_csr_watchdog::port_limit, vif.axil_rsp.b_valid)
    @(negedge vif.clk_i);
    vif.axil_req.b_ready = 0;
    host.accesses++;
    expect_read(ev_csr_sw::qreg(0, QRegCoal), 6, "write with its data late");

    // a fetch may return under hold, but nothing is dispatched or fetched
    rdma.hold_responses = 1;
    sw.submit(0, 3);
    `EV_WAIT("fetch of q0", knobs.job_limit(), rdma.outstanding[0] == 1)
    jobs_before = sb.jobs.size();
    fetches_before = rdma.fetches;
    @(negedge vif.clk_i);
    vif.hold = 1;
    @(negedge vif.clk_i);
    if (!vif.busy) ev_tb_log::error("hold", "not busy with a fetch outstanding");
    rdma.hold_responses = 0;
    repeat (300) @(negedge vif.clk_i);
    if (sb.jobs.size() != jobs_before || rdma.fetches != fetches_before)
      ev_tb_log::error("hold", "work started under hold");
    if (!vif.runnable) ev_tb_log::error("hold", "not runnable with work waiting");
    if (vif.busy) ev_tb_log::error("hold", "busy with nothing outstanding");
    vif.hold = 0;
    sw.drain();
    host.wait_cycles(10);
    if (vif.runnable || vif.busy) ev_tb_log::error("hold", "runnable or busy after drain");
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it

  task automatic check_reset_outputs();
    if (vif.axil_rsp.aw_ready || vif.axil_rsp.w_ready || vif.axil_rsp.ar_ready ||
        vif.axil_rsp.b_valid || vif.axil_rsp.r_valid || vif.fetch_req_valid || vif.job_valid ||
        vif.job_abort || vif.cpl_req_valid || vif.irq != 0 || vif.runnable || vif.busy)
      ev_tb_log::error("reset", "an output is active during reset");
  endtask

  task automatic test_reset();
    reg_spec_t regs[$];
    bit [31:0] value;
    reg_table(regs);
    for (int round = 0; round < 4; round++) begin
      sw.setup_cq(64'h0000_0001_0000_0000, 3);
      for (int unsigned q = 0; q < ev_pkg::NumQueues; q++) begin
        sw.setup_queue(q, 64'h0000_0002_0000_0000 + 64'h10000 * q, 4, $urandom_range(3));
        host.write_ok(ev_csr_sw::qreg(q, QRegIrqEnable), 4'hF);
        host.write_ok(ev_csr_sw::qreg(q, QRegCoal), 2);
      end
      sw.global_enable(1);
      for (int unsigned q = 0; q < ev_pkg::NumQueues; q++) sw.submit(q, $urandom_range(8, 1));
      host.wait_cycles($urandom_range(400, 20));

      // mid-traffic reset, outputs checked while it is held
      @(negedge vif.clk_i);
      vif.rst_ni = 0;
      #1;
      check_reset_outputs();
      repeat ($urandom_range(
          4, 1
      )) begin
        @(negedge vif.clk_i);
        check_reset_outputs();
      end
      sb.reset_state();
      sw.forget();

      // a read presented in the first cycle out of reset
      vif.rst_ni = 1;
      vif.axil_req.ar.addr = RegId;
      vif.axil_req.ar_valid = 1;
      vif.axil_req.r_ready = 1;
      #1;
      `EV_WAIT("ARREADY after reset", ev_csr_watchdog::port_limit, vif.axil_rsp.ar_ready)
      @(negedge vif.clk_i);
      vif.axil_req.ar_valid = 0;
      #1;
      `EV_WAIT("RVALID after reset", ev_csr_watchdog::port_limit, vif.axil_rsp.r_valid)
      if (vif.axil_rsp.r.data != IdValue || vif.axil_rsp.r.resp != ev_pkg::AxiRespOkay)
        ev_tb_log::error("reset", "first read after reset");
      @(negedge vif.clk_i);
      vif.axil_req.r_ready = 0;

      foreach (regs[i]) expect_read(regs[i].offset, regs[i].reset_value, "after reset");
    end

    // the block works after the last reset
    sw.setup_cq(64'h0000_0001_0000_0000, 3);
    for (int unsigned q = 0; q < ev_pkg::NumQueues; q++)
      sw.setup_queue(q, 64'h0000_0002_0000_0000 + 64'h10000 * q, 4, 0);
    sw.global_enable(1);
    for (int unsigned q = 0; q < ev_pkg::NumQueues; q++) sw.submit(q, 5);
    sw.drain();
    check_idle_pointers();
  endtask

  // A tail written back to the head empties the ring, even while the head slot is
  // prefetched. Nothing more may be dispatched and the head must stay at the tail. The
  // entry is kept, so once the tail passes the slot again the descriptor runs as it was
  // fetched, not as the slot now reads.
  task automatic test_tail_rewind();
    bit [31:0] value;
    ev_csr_sw::expect_t taken_back;
    ev_pkg::desc_t fetched;
    int unsigned fetches_before;
    longint unsigned slot_addr = 64'h0000_0002_0000_0000 + 64;
    knobs.job_length_min = 400;
    knobs.job_length_max = 400;
    sw.setup_cq(64'h0000_0001_0000_0000, 4);
    sw.setup_queue(0, 64'h0000_0002_0000_0000, 3, 0);
    sw.global_enable(1);
    sw.submit(0, 2);
    sw.wait_queue_status(0, QStatusRunningBit, 1);
    sw.wait_queue_status(0, QStatusPrefetchedBit, 1);
    fetched = mem.read_desc(slot_addr);
    fetches_before = rdma.fetches;

    // take the second descriptor back
    taken_back = sw.expected[0].pop_back();
    sw.queue_tail[0] = 1;
    sw.ring_doorbell(0);
    sw.drain();
    host.wait_cycles(1000);

    host.read_ok(ev_csr_sw::qreg(0, QRegHead), value);
    if (value != 1) ev_tb_log::error("tail_rewind", $sformatf("head %0d, tail 1", value));
    if (sb.jobs.size() != 1)
      ev_tb_log::error("tail_rewind", $sformatf("%0d jobs from a ring that held one", sb.jobs.size()
                       ));
    sw.read_queue_status(0, value);
    if (!value[QStatusPrefetchedBit])
      ev_tb_log::error("tail_rewind", "prefetched entry dropped by the tail write");

    // new descriptor in the slot, then the tail past it again
    sw.submit(0, 1, 0);
    void'(sw.expected[0].pop_back());
    sw.expected[0].push_back(taken_back);
    sw.ring_doorbell(0);
    sw.drain();

    if (sb.jobs.size() != 2)
      ev_tb_log::error("tail_rewind", $sformatf("%0d jobs, expected 2", sb.jobs.size()));
    else if (sb.jobs[1].job.desc != ev_csr_scoreboard::compress(fetched))
      ev_tb_log::error("tail_rewind", $sformatf(
                       "slot 1 ran tag %0h, fetched tag %0h", sb.jobs[1].job.desc.tag, fetched.tag
                       ));
    if (rdma.fetches != fetches_before)
      ev_tb_log::error("tail_rewind", $sformatf(
                       "%0d fetches after the rewind", rdma.fetches - fetches_before));
    check_idle_pointers();
    knobs.job_length_min = 4;
    knobs.job_length_max = 60;
  endtask

  // Q_TAIL written back in the cycles around the dispatch of the head. Queue 1 runs a
  // long job while queue 0's head is buffered, and queue 0 is dispatched in the cycle
  // after that job's record is formed. The tail write of queue 0 is placed from four
  // cycles before to four after that dispatch, with the head as it stands when the write
  // lands (the old head up to and including the dispatch cycle). Then every tail value
  // is written in the dispatch cycle of two small rings. The host does not stall, so the
  // write's latency is fixed, and each write is checked to land at its offset.

  longint unsigned race_latency;  // from the write's start to its strobe
  longint unsigned race_dispatch;  // from the blocker's accept to queue 0's dispatch
  longint unsigned race_form;  // from the blocker's record form to that dispatch
  int unsigned race_cases;

  function longint unsigned race_slot_addr(int unsigned slot);
    return sw.queue_base[0] + 64 * longint'(slot);
  endfunction

  // Blocker on queue 1, then queue 0's descriptors with its head buffered
  task automatic race_setup(int unsigned queued, output longint unsigned accept);
    int unsigned jobs_before = sb.jobs.size();
    ev_csr_job_plan plan;
    sw.submit(1, 1, 0);
    plan = sb.plan_of(sw.expected[1][$].tag);
    plan.duration = 300;
    sw.ring_doorbell(1);
    `EV_WAIT("job of queue 1", knobs.job_limit(), sb.jobs.size() == jobs_before + 1)
    accept = sb.jobs[jobs_before].accept_cycle;
    sw.submit(0, queued);
    sw.wait_queue_status(0, QStatusPrefetchedBit, 1);
  endtask

  task automatic race_calibrate();
    longint unsigned start;
    longint unsigned accept;
    int unsigned dispatches_before;
    int unsigned forms_before;

    @(negedge vif.clk_i);
    start = vif.cycle;
    host.write_ok(ev_csr_sw::qreg(0, QRegTail), sw.queue_tail[0]);
    race_latency = vif.tail_write_cycles[$] - start;

    dispatches_before = vif.dispatch_cycles.size();
    forms_before = vif.blocker_form_cycles.size();
    race_setup(1, accept);
    sw.drain();
    if (vif.dispatch_cycles.size() != dispatches_before + 1 ||
        vif.blocker_form_cycles.size() != forms_before + 1) begin
      ev_tb_log::error("tail_race", "calibration round saw no dispatch of queue 0");
      return;
    end
    race_dispatch = vif.dispatch_cycles[dispatches_before] - accept;
    race_form = vif.dispatch_cycles[dispatches_before] - vif.blocker_form_cycles[forms_before];
    $display("tail_race: write strobe %0d cycles after its start, dispatch %0d after the accept",
             race_latency, race_dispatch);
  endtask

  // One case: the tail write lands offset cycles after the dispatch of the head
  task automatic race_case(int offset, int unsigned queued, int unsigned written);
    int unsigned ring = 1 << sw.queue_lg[0];
    int unsigned head = sw.queue_tail[0];
    int unsigned head_after;
    int unsigned tail_after;
    int unsigned slot;
    int unsigned jobs_before = sb.jobs.size();
    int unsigned dispatches_before = vif.dispatch_cycles.size();
    int unsigned forms_before = vif.blocker_form_cycles.size();
    int unsigned writes_before;
    int unsigned fresh = (ring > 2) ? 2 : 1;
    bit dispatch_expected;
    bit [31:0] value;
    bit [31:0] head_read;
    bit [31:0] tail_read;
    bit kept;
    ev_pkg::desc_t kept_desc;
    longint unsigned accept;
    longint unsigned reference;
    longint unsigned launch;
    longint unsigned landed;
    ev_csr_sw::expect_t runs[$];
    ev_csr_sw::expect_t ran[$];
    string name = $sformatf(
        "ring %0d, head %0d, %0d queued, offset %0d, tail %0d", ring, head, queued, offset, written
    );

    // descriptors the interface lets run after the write
    if (offset < 0) begin
      head_after = head;
      tail_after = written;
    end else begin
      head_after = (head + 1) % ring;
      tail_after = (offset == 0 && written == head) ? head_after : written;
    end
    slot = (offset < 0) ? head : head_after;
    while (slot != tail_after) begin
      ev_csr_sw::expect_t item;
      item.slot = slot;
      runs.push_back(item);
      slot = (slot + 1) % ring;
    end
    if (offset >= 0) begin
      ev_csr_sw::expect_t item;
      item.slot = head;
      runs.push_front(item);
    end
    dispatch_expected = runs.size() != 0;

    // write-back placed around the dispatch
    race_setup(queued, accept);
    foreach (runs[i]) runs[i].tag = mem.read_desc(race_slot_addr(runs[i].slot)).tag;
    reference = accept + race_dispatch;
    launch = reference + longint'(offset) - race_latency;
    writes_before = vif.tail_write_cycles.size();
    if (vif.cycle >= launch)
      ev_tb_log::error("tail_race", $sformatf("%s: set-up ran past the write's start", name));
    while (vif.cycle < launch) @(negedge vif.clk_i);
    host.write_ok(ev_csr_sw::qreg(0, QRegTail), written);
    `EV_WAIT("record of queue 1", knobs.job_limit(), vif.blocker_form_cycles.size() > forms_before)
    host.wait_cycles(8);

    // the write and the dispatch where they were meant to be
    landed = vif.tail_write_cycles[$];
    if (vif.tail_write_cycles.size() != writes_before + 1 || landed != reference + longint'(offset))
      ev_tb_log::error("tail_race", $sformatf(
                       "%s: write landed at offset %0d", name, longint'(landed - reference)));
    if (vif.blocker_form_cycles[forms_before] + race_form != reference)
      ev_tb_log::error("tail_race", $sformatf("%s: dispatch cycle moved", name));
    if (dispatch_expected != (vif.dispatch_cycles.size() > dispatches_before))
      ev_tb_log::error("tail_race", $sformatf(
                       "%s: %0d dispatches of queue 0 after the write-back",
                       name,
                       vif.dispatch_cycles.size() - dispatches_before
                       ));
    else if (dispatch_expected && vif.dispatch_cycles[dispatches_before] != reference)
      ev_tb_log::error("tail_race", $sformatf(
                       "%s: dispatch at offset %0d",
                       name,
                       longint'(vif.dispatch_cycles[dispatches_before] - reference)
                       ));

    // an emptied ring reads empty at once
    if (runs.size() <= 1) begin
      host.read_ok(ev_csr_sw::qreg(0, QRegHead), head_read);
      host.read_ok(ev_csr_sw::qreg(0, QRegTail), tail_read);
      if (head_read != tail_after || tail_read != tail_after)
        ev_tb_log::error("tail_race", $sformatf(
                         "%s: Q_HEAD %0d and Q_TAIL %0d, expected both at %0d",
                         name,
                         head_read,
                         tail_read,
                         tail_after
                         ));
    end

    sw.expected[0]   = runs;
    sw.queue_tail[0] = tail_after;
    sw.drain();

    // the head entry is kept only if it was buffered when the write landed
    sw.wait_queue_status(0, QStatusFetchingBit, 0);
    sw.read_queue_status(0, value);
    kept = value[QStatusPrefetchedBit];
    if (offset < 0 && !kept)
      ev_tb_log::error("tail_race", $sformatf("%s: buffered head dropped", name));
    if (offset == 0 && written == head && kept)
      ev_tb_log::error("tail_race", $sformatf("%s: entry buffered in an empty ring", name));
    kept_desc = mem.read_desc(race_slot_addr(sw.queue_tail[0]));

    // new submissions run normally, the kept entry first as it was fetched
    sw.submit(0, fresh, 0);
    if (kept) sw.expected[0][0].tag = kept_desc.tag;
    foreach (sw.expected[0][i]) runs.push_back(sw.expected[0][i]);
    sw.ring_doorbell(0);
    sw.drain();

    for (int unsigned i = jobs_before; i < sb.jobs.size(); i++) begin
      if (sb.jobs[i].job.queue == 0) begin
        ev_csr_sw::expect_t item;
        item.slot = sb.jobs[i].job.ring_index;
        item.tag  = sb.jobs[i].job.desc.tag;
        ran.push_back(item);
      end
    end
    if (ran.size() != runs.size())
      ev_tb_log::error("tail_race", $sformatf(
                       "%s: %0d jobs of queue 0, expected %0d", name, ran.size(), runs.size()));
    foreach (runs[i]) begin
      if (i < ran.size() && (ran[i].slot != runs[i].slot || ran[i].tag != runs[i].tag))
        ev_tb_log::error("tail_race", $sformatf(
                         "%s: job %0d ran slot %0d tag %0h, expected slot %0d tag %0h",
                         name,
                         i,
                         ran[i].slot,
                         ran[i].tag,
                         runs[i].slot,
                         runs[i].tag
                         ));
    end
    if (kept && sb.jobs[sb.jobs.size()-fresh].job.desc != ev_csr_scoreboard::compress(kept_desc))
      ev_tb_log::error("tail_race", $sformatf("%s: kept entry did not run as fetched", name));

    host.read_ok(ev_csr_sw::qreg(0, QRegHead), head_read);
    host.read_ok(ev_csr_sw::qreg(0, QRegTail), tail_read);
    if (head_read != sw.queue_tail[0] || tail_read != sw.queue_tail[0])
      ev_tb_log::error("tail_race", $sformatf(
                       "%s: after new submissions Q_HEAD %0d and Q_TAIL %0d, expected %0d",
                       name,
                       head_read,
                       tail_read,
                       sw.queue_tail[0]
                       ));
    $display("tail_race: %s: %0d jobs of queue 0, head entry %0s", name, ran.size(),
             kept ? "kept" : "not kept");
    race_cases++;
  endtask

  task automatic test_tail_race();
    int unsigned offset_lg[4] = '{1, 2, 4, 9};
    int unsigned offset_queued[4] = '{1, 3, 1, 5};
    int unsigned value_lg[2] = '{2, 3};
    int unsigned value_queued[2] = '{2, 3};
    knobs.job_length_min = 10;
    host.stall_pct = 0;
    race_cases = 0;
    sw.setup_cq(64'h0000_0001_0000_0000, 6);
    sw.setup_queue(0, 64'h0000_0002_0000_0000, 4, 0);
    sw.setup_queue(1, 64'h0000_0002_0001_0000, 4, 0);
    sw.global_enable(1);
    race_calibrate();

    foreach (offset_lg[config_index]) begin
      sw.set_queue_ctrl(0, 0, 0);
      sw.setup_queue(0, 64'h0000_0002_0000_0000, offset_lg[config_index], 0);
      for (int offset = -4; offset <= 4; offset++) begin
        int unsigned ring = 1 << offset_lg[config_index];
        int unsigned head = sw.queue_tail[0];
        race_case(offset, offset_queued[config_index], (offset > 0) ? (head + 1) % ring : head);
      end
    end

    foreach (value_lg[config_index]) begin
      sw.set_queue_ctrl(0, 0, 0);
      sw.setup_queue(0, 64'h0000_0002_0000_0000, value_lg[config_index], 0);
      for (int unsigned written = 0; written < (1 << value_lg[config_index]); written++) begin
        race_case(0, value_queued[config_index], written);
      end
    end

    check_idle_pointers();
    $display("tail_race: %0d cases", race_cases);
    knobs.job_length_min = 4;
    host.stall_pct = 30;
  endtask

  // A record error in the cycle that software clears the halt of the record before it.
  // Both records of each round go to one slot, which fails, and the clear of the first
  // halt is moved across the second record's response.
  task automatic test_halt_clear();
    bit [31:0] value;
    longint unsigned slot_addr;
    sw.setup_cq(64'h0000_0001_0000_0000, 3);
    sw.setup_queue(0, 64'h0000_0002_0000_0000, 4, 0);
    knobs.cpl_latency_min = 40;
    knobs.cpl_latency_max = 40;
    knobs.cpl_ready_pct = 100;
    knobs.job_length_min = 10;
    knobs.job_length_max = 12;
    host.stall_pct = 0;
    sw.global_enable(1);
    for (int unsigned offset = 24; offset < 48; offset++) begin
      int unsigned records_before;
      int unsigned hits_before = vif.halt_clear_hits;
      slot_addr = sw.cq_base + 16 * longint'(sb.cq_prod);
      wdma.error_at[slot_addr] = 1;
      records_before = sb.records.size();
      sw.submit(0, 2);
      sw.expected[0].pop_front();
      sw.expected[0].pop_front();
      `EV_WAIT("second record", 4 * knobs.job_limit(), sb.records.size() == records_before + 2)
      repeat (offset) @(negedge vif.clk_i);
      host.write_ok(RegStatus, 1 << StatusHaltedBit);
      host.wait_cycles(80);
      host.read_ok(RegStatus, value);
      if (vif.halt_clear_hits != hits_before) begin
        bit [31:0] error;
        host.read_ok(RegError, error);
        $display("halt_clear: offset %0d, STATUS 0x%0h, ERROR 0x%0h", offset, value, error);
        if (!value[StatusHaltedBit] ||
            error[ErrorCauseShift+:ErrorCauseWidth] != ErrorCauseRecordWrite)
          ev_tb_log::error("halt_clear", $sformatf(
                           "STATUS 0x%0h, ERROR 0x%0h after a record error", value, error));
      end
      wdma.error_at.delete();
      host.write_ok(RegStatus, 1 << StatusHaltedBit);
      sw.drain();
    end
    if (vif.halt_clear_hits == 0) ev_tb_log::error("halt_clear", "no clear met a halt");
    knobs.cpl_latency_min = 1;
    knobs.cpl_latency_max = 16;
    knobs.cpl_ready_pct = 70;
    knobs.job_length_min = 4;
    knobs.job_length_max = 60;
    host.stall_pct = 30;
  endtask

  // Everything at once, with random aborts and enables

  task automatic test_random();
    int unsigned count;
    knobs.job_length_min = 2;
    knobs.job_length_max = 120;
    knobs.fetch_latency_max = 60;
    sw.setup_cq(64'h0000_0001_0000_0000, 3);
    sw.consume_batch = 3;
    for (int unsigned q = 0; q < ev_pkg::NumQueues; q++) begin
      sw.setup_queue(q, 64'h0000_0004_0000_0000 + 64'h10000 * q, $urandom_range(4, 1),
                     $urandom_range(15));
      host.write_ok(ev_csr_sw::qreg(q, QRegCoal), ($urandom_range(8
                    ) << QCoalTimeoutShift) | $urandom_range(4));
    end
    sw.global_enable(1);
    for (int round = 0; round < 400; round++) begin
      int unsigned queue = $urandom_range(ev_pkg::NumQueues - 1);
      int unsigned action = $urandom_range(19);
      if (action < 12) begin
        if (sw.ring_free(queue) > 0) begin
          int unsigned first = sw.expected[queue].size();
          sw.submit(queue, $urandom_range(sw.ring_free(queue), 1), 0);
          for (int unsigned i = first; i < sw.expected[queue].size(); i++) begin
            ev_csr_job_plan plan = sb.plan_of(sw.expected[queue][i].tag);
            plan.randomize_result();
          end
          sw.ring_doorbell(queue);
        end
      end else if (action < 14) begin
        foreach (sw.expected[queue][i]) sw.expected[queue][i].may_abort = 1;
        sw.set_queue_ctrl(queue, 0, $urandom_range(15), 1);
        wait_abort_done(queue);
        sw.collect(count);
        foreach (sw.expected[queue][i]) sw.expected[queue][i].may_abort = 0;
        sw.set_queue_ctrl(queue, 1, $urandom_range(15));
      end else if (action < 15) begin
        sw.set_queue_ctrl(queue, 0, $urandom_range(15));
        host.wait_cycles($urandom_range(100));
        sw.set_queue_ctrl(queue, 1, $urandom_range(15));
      end else begin
        host.wait_cycles($urandom_range(200));
      end
      sw.collect(count);
    end
    sw.drain();
    check_idle_pointers();
  endtask

  task automatic run(string name);
    case (name)
      "regs": test_regs();
      "rings": test_rings();
      "cq_full": test_cq_full();
      "wrr": test_wrr();
      "abort": test_abort();
      "abort_grant": test_abort_grant();
      "fetch_error": test_fetch_error();
      "write_errors": test_write_errors();
      "coalescing": test_coalescing();
      "hold": test_hold();
      "overlap": test_overlap();
      "reset": test_reset();
      "random": test_random();
      "tail_rewind": test_tail_rewind();
      "tail_race": test_tail_race();
      "halt_clear": test_halt_clear();
      default: ev_tb_log::error("tb", $sformatf("unknown test %s", name));
    endcase
  endtask
endclass
