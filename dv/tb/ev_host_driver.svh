// Software side: buffers, rings, doorbells and the completion service

class ev_host_driver;
  ev_axil_driver lite;
  ev_axi_mem mem;
  ev_scoreboard sb;
  ev_job_model model;
  virtual ev_tb_ctrl_if ctrl;
  string name = "host";

  // Completion ring
  longint unsigned cq_base = 64'h0000_0000_0100_0000;
  int unsigned cq_lg = 6;
  int unsigned cq_cons;
  bit cq_phase = 1;

  // Descriptor rings
  longint unsigned ring_base[ev_pkg::NumQueues];
  int unsigned ring_lg[ev_pkg::NumQueues];
  int unsigned weight[ev_pkg::NumQueues];
  bit [7:0] coal_count[ev_pkg::NumQueues];
  bit [15:0] coal_timeout[ev_pkg::NumQueues];
  bit [3:0] irq_enable[ev_pkg::NumQueues];
  bit queue_enabled[ev_pkg::NumQueues];
  int unsigned tail[ev_pkg::NumQueues];
  int unsigned in_ring[ev_pkg::NumQueues];
  ev_job slot_job[ev_pkg::NumQueues][int unsigned];

  // Completion service
  bit service_enabled = 1;
  int unsigned poll_interval = 64;
  // Set while the service is in a pass, so that a test that stops it can wait for the pass
  bit consuming;
  longint unsigned records_consumed;
  longint unsigned records_by_queue[ev_pkg::NumQueues];
  longint unsigned service_passes;

  // Interrupt lines, rising edges by cycle
  longint unsigned irq_rises[ev_pkg::NumQueues][$];
  protected bit [ev_pkg::NumQueues-1:0] irq_last;

  // Bump allocator for buffers, with a gap between them
  longint unsigned next_free = 64'h0000_0001_0000_0000;
  longint unsigned guard_bytes = 192;
  bit [31:0] next_tag = 32'h7A60_0001;

  function new(ev_axil_driver lite, ev_axi_mem mem, ev_scoreboard sb, ev_job_model model,
               virtual ev_tb_ctrl_if ctrl);
    this.lite = lite;
    this.mem = mem;
    this.sb = sb;
    this.model = model;
    this.ctrl = ctrl;
    foreach (ring_base[q]) begin
      ring_base[q] = 64'h0000_0000_0200_0000 + 64'h10_0000 * q;
      ring_lg[q] = 4;
      weight[q] = 0;
      coal_count[q] = 1;
      coal_timeout[q] = 0;
      irq_enable[q] = 4'b1111;
    end
  endfunction

  // Buffers

  function longint unsigned alloc(longint unsigned bytes, longint unsigned align = 64,
                                  longint unsigned offset = 0);
    longint unsigned addr = (next_free + align - 1) / align * align + offset;
    next_free = addr + bytes + guard_bytes;
    return addr;
  endfunction

  // A buffer of the given length that ends exactly at a 4 KiB boundary
  function longint unsigned alloc_page_end(longint unsigned bytes);
    longint unsigned page_end = (next_free + bytes + 4095) / 4096 * 4096;
    next_free = page_end + guard_bytes;
    return page_end - bytes;
  endfunction

  // Buffer that starts at the given offset into a fresh 4 KiB page
  function longint unsigned alloc_page_offset(longint unsigned bytes, longint unsigned offset);
    longint unsigned page = (next_free + 4095) / 4096 * 4096;
    next_free = page + offset + bytes + guard_bytes;
    return page + offset;
  endfunction

  function bit [31:0] new_tag();
    return next_tag++;
  endfunction

  // A job with every shard allocated 64-byte aligned, data random and parity
  // filled with a pattern that no correct write leaves behind
  function ev_job new_job(string job_name, bit [7:0] opcode, int unsigned n, int unsigned lg_t,
                          int unsigned shard_bytes);
    ev_job job = new(job_name);
    job.opcode = opcode;
    job.n = 16'(n);
    job.lg_t = 8'(lg_t);
    job.shard_bytes = shard_bytes;
    job.tag = new_tag();
    job.shard_addr = new[n];
    job.erased = new[n];
    foreach (job.shard_addr[i]) job.shard_addr[i] = alloc(shard_bytes);
    return job;
  endfunction

  // Pointer list, status array and shard contents into host memory
  function void place_job(ev_job job, bit fill_data = 1);
    if (job.ptr_list_addr == 0) job.ptr_list_addr = alloc(8 * job.n);
    if (job.status_addr == 0) job.status_addr = alloc(job.n, 1);
    write_pointer_list(job);
    mem.fill_random(job.status_addr, job.n);
    if (fill_data) begin
      foreach (job.shard_addr[i]) mem.fill_random(job.shard_addr[i], job.shard_bytes);
    end
  endfunction

  function void write_pointer_list(ev_job job);
    foreach (job.shard_addr[i]) begin
      mem.write64(job.ptr_list_addr + 8 * i, job.shard_addr[i] | 64'(job.erased[i]));
    end
  endfunction

  // Registers

  task write_reg(bit [31:0] addr, bit [31:0] data);
    lite.write_reg(addr, data);
  endtask

  task read_reg(bit [31:0] addr, output bit [31:0] data);
    lite.read_reg(addr, data);
  endtask

  function bit [31:0] q_ctrl_value(int unsigned queue, bit enable, bit abort = 0);
    return (32'(weight[queue]) << QCtrlWeightLsb) | (32'(abort) << QCtrlAbortBit) |
        (32'(enable) << QCtrlEnableBit);
  endfunction

  // Programs the completion ring and every queue, then starts the scheduler
  task setup(bit enable_scheduler = 1, bit enable_queues = 1);
    bit [31:0] value;
    read_reg(RegId, value);
    if (value != IdValue) ev_tb_log::error(name, $sformatf("ID reads 0x%08h", value));
    read_reg(RegBuild, value);
    if (value[7:0] != model.sym_bits || value[15:8] != model.lanes ||
        value[19:16] != model.max_lg_n || value[23:20] != ev_pkg::NumQueues) begin
      ev_tb_log::error(name, $sformatf(
                       "BUILD reads m %0d, %0d lanes, lg N %0d, %0d queues for a build of m %0d, %0d lanes, lg N %0d",
                       value[7:0],
                       value[15:8],
                       value[19:16],
                       value[23:20],
                       model.sym_bits,
                       model.lanes,
                       model.max_lg_n
                       ));
    end
    // Every build runs all five job types. The model still follows the register, so
    // that a wrong value also shows which descriptors then complete INVALID.
    read_reg(RegJobs, value);
    if (value != JobsFullBuild) begin
      ev_tb_log::error(name, $sformatf("JOBS reads 0x%02h, expected 0x%02h", value, JobsFullBuild));
    end
    model.jobs_built = value;

    mem.fill_zero(cq_base, ev_pkg::CplBytes << cq_lg);
    write_reg(RegCtrl, 0);
    write_reg(RegCqBaseLo, cq_base[31:0]);
    write_reg(RegCqBaseHi, cq_base[63:32]);
    write_reg(RegCqSize, cq_lg);
    sb.configure_cq(cq_base, cq_lg);
    cq_cons  = 0;
    cq_phase = 1;
    foreach (ring_base[q]) begin
      write_reg(queue_reg(q, RegQCtrl), 0);
      write_reg(queue_reg(q, RegQBaseLo), ring_base[q][31:0]);
      write_reg(queue_reg(q, RegQBaseHi), ring_base[q][63:32]);
      write_reg(queue_reg(q, RegQSize), ring_lg[q]);
      write_reg(queue_reg(q, RegQCoal), (32'(coal_timeout[q]) << QCoalTimeoutLsb) | coal_count[q]);
      write_reg(queue_reg(q, RegQIrqEnable), irq_enable[q]);
      sb.configure_ring(q, ring_base[q], ring_lg[q]);
      tail[q] = 0;
      in_ring[q] = 0;
      slot_job[q].delete();
      if (enable_queues) begin
        write_reg(queue_reg(q, RegQCtrl), q_ctrl_value(q, 1));
        queue_enabled[q] = 1;
      end
    end
    if (enable_scheduler) write_reg(RegCtrl, 1 << CtrlEnableBit);
  endtask

  task enable_queue(int unsigned queue, bit enable = 1);
    write_reg(queue_reg(queue, RegQCtrl), q_ctrl_value(queue, enable));
    queue_enabled[queue] = enable;
  endtask

  task set_scheduler(bit enable);
    write_reg(RegCtrl, 32'(enable) << CtrlEnableBit);
  endtask

  // Submission

  function int unsigned ring_capacity(int unsigned queue);
    return (1 << ring_lg[queue]) - 1;
  endfunction

  // Writes the descriptor into the next slot, predicts the job, and rings the
  // doorbell unless asked to hold it
  task submit(ev_job job, int unsigned queue, bit ring_doorbell = 1);
    byte unsigned image[$];
    int unsigned waited = 0;
    while (in_ring[queue] >= ring_capacity(
        queue
    )) begin
      @(posedge ctrl.clk_i);
      if (++waited > 2_000_000) begin
        ev_tb_log::error(name, $sformatf("queue %0d ring stays full", queue));
        return;
      end
    end
    job.queue = queue;
    job.ring_index = tail[queue];
    job.submit_cycle = ctrl.cycle;
    job.to_bytes(image);
    mem.write_bytes(ring_base[queue] + ev_pkg::DescBytes * job.ring_index, image);
    model.predict(job);
    sb.submitted(job);
    slot_job[queue][job.ring_index] = job;
    in_ring[queue]++;
    tail[queue] = (tail[queue] + 1) % (1 << ring_lg[queue]);
    if (ring_doorbell) doorbell(queue);
  endtask

  task doorbell(int unsigned queue);
    write_reg(queue_reg(queue, RegQTail), tail[queue]);
  endtask

  // Software rewrites a slot that the engine has not started; the old job is withdrawn
  task rewrite_slot(ev_job old_job, ev_job new_job);
    byte unsigned image[$];
    new_job.queue = old_job.queue;
    new_job.ring_index = old_job.ring_index;
    new_job.submit_cycle = ctrl.cycle;
    new_job.to_bytes(image);
    mem.write_bytes(ring_base[old_job.queue] + ev_pkg::DescBytes * old_job.ring_index, image);
    model.predict(new_job);
    sb.replace(old_job, new_job);
    slot_job[old_job.queue][old_job.ring_index] = new_job;
  endtask

  // Completion service

  task irq_monitor();
    forever begin
      @(posedge ctrl.clk_i);
      #(SampleDelay);
      if (!ctrl.rst_ni) begin
        if (ctrl.irq !== '0) ev_tb_log::error(name, "irq_o is not zero during reset");
        irq_last = '0;
        continue;
      end
      for (int q = 0; q < ev_pkg::NumQueues; q++) begin
        if (ctrl.irq[q] && !irq_last[q]) irq_rises[q].push_back(ctrl.cycle);
      end
      irq_last = ctrl.irq;
    end
  endtask

  task service();
    int unsigned idle_cycles = 0;
    forever begin
      @(posedge ctrl.clk_i);
      if (!ctrl.rst_ni || !service_enabled) continue;
      idle_cycles++;
      if (ctrl.irq != '0 || idle_cycles >= poll_interval) begin
        idle_cycles = 0;
        consuming   = 1;
        consume();
        consuming = 0;
      end
    end
  endtask

  // Reads CQ_PROD, takes every new record, moves CQ_CONS, clears COMPLETION causes
  task consume();
    bit [31:0] prod_reg;
    int unsigned prod;
    int unsigned entries = 1 << cq_lg;
    bit [ev_pkg::NumQueues-1:0] lines;
    service_passes++;
    read_reg(RegCqProd, prod_reg);
    if (!ctrl.rst_ni) return;
    prod = prod_reg[15:0];
    if (prod >= entries) begin
      ev_tb_log::error(name, $sformatf("CQ_PROD index %0d outside a ring of %0d", prod, entries));
      return;
    end

    // CQ_PROD may only count records that are already in memory
    if (((prod - cq_cons) % entries) > ((sb.cq_prod - cq_cons) % entries)) begin
      ev_tb_log::error(name, $sformatf(
                       "CQ_PROD is %0d but records reach only slot %0d", prod, sb.cq_prod));
    end
    if (prod == cq_cons) begin
      lines = ctrl.irq;
    end else begin
      while (cq_cons != prod) begin
        ev_pkg::cpl_t record;
        longint unsigned addr = cq_base + ev_pkg::CplBytes * cq_cons;
        for (int i = 0; i < ev_pkg::CplBytes; i++) record[i*8+:8] = mem.read_byte(addr + i);
        if (record.flags[RecordPhaseBit] != cq_phase) begin
          ev_tb_log::error(
              name, $sformatf(
              "slot %0d below CQ_PROD has phase %0d", cq_cons, record.flags[RecordPhaseBit]));
        end
        if (record.queue < ev_pkg::NumQueues) begin
          if (in_ring[record.queue] != 0) in_ring[record.queue]--;
          records_by_queue[record.queue]++;
        end
        records_consumed++;
        cq_cons = (cq_cons + 1) % entries;
        if (cq_cons == 0) cq_phase = !cq_phase;
      end
      sb.consumer_moved(cq_cons);
      write_reg(RegCqCons, cq_cons);
      lines = ctrl.irq;
    end

    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      if (lines[q] && irq_enable[q][IrqCompletionBit]) begin
        write_reg(queue_reg(q, RegQIrqStatus), 1 << IrqCompletionBit);
      end
    end
  endtask

  // Waits until the scoreboard has every submitted job and software consumed them
  task wait_done(longint unsigned timeout_cycles, string what = "jobs");
    longint unsigned start = ctrl.cycle;
    while (sb.pending_count() != stay_count() || cq_cons != sb.cq_prod) begin
      @(posedge ctrl.clk_i);
      if (ctrl.cycle - start > timeout_cycles) begin
        ev_tb_log::error(
            name, $sformatf(
            "%s not done after %0d cycles: %0d pending", what, timeout_cycles, sb.pending_count()));
        dump_state();
        return;
      end
    end
  endtask

  function int unsigned stay_count();
    int unsigned count = 0;
    foreach (sb.pending[q]) foreach (sb.pending[q][i]) count += sb.pending[q][i].may_stay;
    return count;
  endfunction

  task dump_state();
    bit [31:0] value;
    read_reg(RegStatus, value);
    ev_tb_log::info(name, $sformatf("STATUS 0x%08h", value));
    read_reg(RegCqProd, value);
    ev_tb_log::info(name, $sformatf("CQ_PROD 0x%08h (software cons %0d)", value, cq_cons));
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      bit [31:0] head;
      read_reg(queue_reg(q, RegQStatus), value);
      read_reg(queue_reg(q, RegQHead), head);
      ev_tb_log::info(name, $sformatf(
                      "queue %0d Q_STATUS 0x%02h head %0d tail %0d pending %0d",
                      q,
                      value,
                      head,
                      tail[q],
                      sb.queue_pending(
                          q
                      )
                      ));
    end
    ev_tb_log::info(name, $sformatf(
                    "memory: %0d reads and %0d writes outstanding",
                    mem.outstanding_reads(),
                    mem.outstanding_writes()
                    ));
  endtask

  // Abort: write ABORT, then poll until ABORTING clears. Returns the cycle at
  // which the acknowledgement was certainly given.
  task abort_queue(int unsigned queue, output longint unsigned ack_cycle,
                   input longint unsigned timeout_cycles = 200_000);
    write_reg(queue_reg(queue, RegQCtrl), q_ctrl_value(queue, 0, 1));
    queue_enabled[queue] = 0;
    wait_abort_ack(queue, ack_cycle, timeout_cycles);
  endtask

  task wait_abort_ack(int unsigned queue, output longint unsigned ack_cycle,
                      input longint unsigned timeout_cycles = 200_000);
    bit [31:0] value;
    longint unsigned start = ctrl.cycle;
    forever begin
      read_reg(queue_reg(queue, RegQStatus), value);
      if (!value[QStatusAbortingBit]) break;
      if (ctrl.cycle - start > timeout_cycles) begin
        ev_tb_log::error(name, $sformatf(
                         "abort of queue %0d not acknowledged in %0d cycles", queue, timeout_cycles
                         ));
        break;
      end
    end
    ack_cycle = ctrl.cycle;
    read_reg(queue_reg(queue, RegQIrqStatus), value);
    if (!value[IrqAbortDoneBit]) begin
      ev_tb_log::error(name, $sformatf(
                       "queue %0d ABORTING is clear but ABORT_DONE is not set", queue));
    end
    write_reg(queue_reg(queue, RegQIrqStatus), 1 << IrqAbortDoneBit);
    sb.abort_acknowledged(queue, ack_cycle);
  endtask

  // Reset forgets everything the engine held
  function void on_reset();
    cq_cons  = 0;
    cq_phase = 1;
    foreach (tail[q]) begin
      tail[q] = 0;
      in_ring[q] = 0;
      queue_enabled[q] = 0;
      slot_job[q].delete();
      irq_rises[q].delete();
    end
  endfunction
endclass
