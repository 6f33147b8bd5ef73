// Driver software for the ev_csr unit testbench, written from the host interface chapter

class ev_csr_sw;
  typedef struct {
    int unsigned slot;
    bit [31:0] tag;
    bit fetch_error;
    bit may_abort;
  } expect_t;

  ev_csr_host host;
  ev_csr_mem mem;
  ev_csr_scoreboard sb;
  ev_csr_rdma rdma;

  longint unsigned queue_base[ev_pkg::NumQueues];
  int unsigned queue_lg[ev_pkg::NumQueues];
  int unsigned queue_tail[ev_pkg::NumQueues];
  expect_t expected[ev_pkg::NumQueues][$];
  int unsigned next_tag = 1;

  longint unsigned cq_base;
  int unsigned cq_lg;
  int unsigned cq_cons;
  bit cq_phase;
  int unsigned consume_batch = 1;
  ev_pkg::cpl_t seen[$];
  int unsigned completions[ev_pkg::NumQueues];

  function new(ev_csr_host host, ev_csr_mem mem, ev_csr_scoreboard sb, ev_csr_rdma rdma);
    this.host = host;
    this.mem  = mem;
    this.sb   = sb;
    this.rdma = rdma;
  endfunction

  static function bit [31:0] qreg(int unsigned queue, bit [31:0] offset);
    return ev_csr_regs_pkg::QueueFirst + ev_csr_regs_pkg::QueueStride * queue + offset;
  endfunction

  // Software view after a reset of the block
  function void forget();
    foreach (expected[q]) begin
      expected[q].delete();
      queue_tail[q] = 0;
    end
    cq_cons  = 0;
    cq_phase = 1;
    seen.delete();
  endfunction

  task automatic setup_cq(longint unsigned base, int unsigned lg);
    cq_base = base;
    cq_lg = lg;
    cq_cons = 0;
    cq_phase = 1;
    mem.fill(base, 16 << lg, 8'h00);
    host.write_ok(ev_csr_regs_pkg::RegCqBaseLo, base[31:0]);
    host.write_ok(ev_csr_regs_pkg::RegCqBaseHi, base[63:32]);
    host.write_ok(ev_csr_regs_pkg::RegCqSize, lg);
    sb.set_cq(base, lg);
  endtask

  task automatic setup_queue(int unsigned queue, longint unsigned base, int unsigned lg,
                             int unsigned weight, bit enable = 1);
    queue_base[queue] = base;
    queue_lg[queue] = lg;
    queue_tail[queue] = 0;
    sb.queue_base[queue] = base;
    sb.queue_lg[queue] = lg;
    host.write_ok(qreg(queue, ev_csr_regs_pkg::QRegBaseLo), base[31:0]);
    host.write_ok(qreg(queue, ev_csr_regs_pkg::QRegBaseHi), base[63:32]);
    host.write_ok(qreg(queue, ev_csr_regs_pkg::QRegSize), lg);
    set_queue_ctrl(queue, enable, weight);
  endtask

  task automatic set_queue_ctrl(int unsigned queue, bit enable, int unsigned weight, bit abort = 0);
    bit [31:0] value;
    value = 0;
    value[ev_csr_regs_pkg::QCtrlEnableBit] = enable;
    value[ev_csr_regs_pkg::QCtrlAbortBit] = abort;
    value[ev_csr_regs_pkg::QCtrlWeightShift+:ev_csr_regs_pkg::QCtrlWeightWidth] = 4'(weight);
    host.write_ok(qreg(queue, ev_csr_regs_pkg::QRegCtrl), value);
  endtask

  task automatic global_enable(bit enable);
    host.write_ok(ev_csr_regs_pkg::RegCtrl, 32'(enable));
  endtask

  function int unsigned ring_free(int unsigned queue);
    return (1 << queue_lg[queue]) - 1 - expected[queue].size();
  endfunction

  function ev_pkg::desc_t make_desc(int unsigned queue);
    ev_pkg::desc_t desc;
    desc = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    if ($urandom_range(3) != 0) desc.reserved = '0;
    desc.tag = {4'h8, 4'(queue), 24'(next_tag)};
    next_tag++;
    return desc;
  endfunction

  // Write descriptors into the ring, then ring the doorbell once
  task automatic submit(int unsigned queue, int unsigned count, bit doorbell = 1);
    for (int unsigned i = 0; i < count; i++) begin
      expect_t item;
      ev_pkg::desc_t desc;
      if (ring_free(queue) == 0) begin
        ev_tb_log::error("sw", $sformatf("q%0d ring full in submit", queue));
        break;
      end
      desc = make_desc(queue);
      mem.write_desc(queue_base[queue] + 64 * queue_tail[queue], desc);
      item.slot = queue_tail[queue];
      item.tag = desc.tag;
      item.fetch_error = rdma.error_at.exists(queue_base[queue] + 64 * queue_tail[queue]);
      item.may_abort = 0;
      expected[queue].push_back(item);
      queue_tail[queue] = (queue_tail[queue] + 1) % (1 << queue_lg[queue]);
    end
    if (doorbell) ring_doorbell(queue);
  endtask

  task automatic ring_doorbell(int unsigned queue);
    host.write_ok(qreg(queue, ev_csr_regs_pkg::QRegTail), queue_tail[queue]);
  endtask

  function bit queue_idle_expected();
    foreach (expected[q]) if (expected[q].size() != 0) return 0;
    return 1;
  endfunction

  function int unsigned outstanding_total();
    int unsigned total = 0;
    foreach (expected[q]) total += expected[q].size();
    return total;
  endfunction

  // Read every new record by its phase bit and check it against the submitted order
  task automatic collect(output int unsigned count);
    count = 0;
    forever begin
      ev_pkg::cpl_t record;
      longint unsigned addr = cq_base + 16 * longint'(cq_cons);
      record = mem.read_cpl(addr);
      if (record.flags[ev_pkg::CplFlagPhase] != cq_phase) break;
      check_record(record);
      count++;
      cq_cons++;
      if (cq_cons == (1 << cq_lg)) begin
        cq_cons  = 0;
        cq_phase = !cq_phase;
      end
      if ((count % consume_batch) == 0) host.write_ok(ev_csr_regs_pkg::RegCqCons, cq_cons);
    end
    if (count != 0 && (count % consume_batch) != 0)
      host.write_ok(ev_csr_regs_pkg::RegCqCons, cq_cons);
  endtask

  function void check_record(ev_pkg::cpl_t record);
    expect_t item;
    int unsigned queue = record.queue;
    seen.push_back(record);
    if (queue >= ev_pkg::NumQueues || expected[queue].size() == 0) begin
      ev_tb_log::error("sw", $sformatf("unexpected record %p", record));
      return;
    end
    item = expected[queue].pop_front();
    completions[queue]++;
    if (record.ring_index != item.slot)
      ev_tb_log::error(
          "sw", $sformatf(
          "q%0d record for slot %0d, expected slot %0d", queue, record.ring_index, item.slot));
    if (item.fetch_error) begin
      if (record.status != ev_pkg::CplFetchError || record.tag != 0)
        ev_tb_log::error("sw", $sformatf(
                         "q%0d slot %0d expected FETCH_ERROR, got %p", queue, item.slot, record));
    end else begin
      ev_csr_job_plan plan = sb.plan_of(item.tag);
      bit status_ok;
      status_ok = record.status == plan.status ||
          (item.may_abort && record.status == ev_pkg::CplAborted);
      if (record.tag != item.tag || !status_ok)
        ev_tb_log::error("sw", $sformatf(
                         "q%0d slot %0d expected tag %0h status %0d, got %p",
                         queue,
                         item.slot,
                         item.tag,
                         plan.status,
                         record
                         ));
    end
  endfunction

  // Collect until every submitted descriptor has its record. Records come one at a time,
  // so each must follow the one before it within the time of one job.
  task automatic drain();
    longint unsigned since = host.vif.cycle;
    longint unsigned bound = 2 * rdma.knobs.job_limit();
    int unsigned count;
    while (!queue_idle_expected()) begin
      collect(count);
      if (count != 0) since = host.vif.cycle;
      if (host.vif.cycle - since > bound) begin
        foreach (expected[q])
        if (expected[q].size() != 0)
          ev_tb_log::error("sw", $sformatf("q%0d waits for slot %0d", q, expected[q][0].slot));
        ev_csr_watchdog::expire($sformatf("record of %0d missing", outstanding_total()), bound);
      end
      host.wait_cycles(8);
    end
  endtask

  task automatic read_queue_status(int unsigned queue, output bit [31:0] value);
    host.read_ok(qreg(queue, ev_csr_regs_pkg::QRegStatus), value);
  endtask

  task automatic wait_queue_status(int unsigned queue, int unsigned bit_index, bit level);
    bit [31:0] value;
    longint unsigned start = host.vif.cycle;
    forever begin
      read_queue_status(queue, value);
      if (value[bit_index] == level) break;
      if (host.vif.cycle - start > rdma.knobs.job_limit()) begin
        ev_csr_watchdog::expire($sformatf("q%0d status bit %0d at %0d", queue, bit_index, level),
                                rdma.knobs.job_limit());
      end
    end
  endtask
endclass
