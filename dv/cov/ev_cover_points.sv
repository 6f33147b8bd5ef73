// Cover points of the verification plan, bound into tb_top
module ev_cover_points #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault
);
  import ev_pkg::*;
  import ev_csr_regs_pkg::*;

  localparam int unsigned MaxReads = 64;
  localparam int unsigned MaxWrites = 32;
  localparam int unsigned LongQuiesce = 200;
  localparam int unsigned PageMask = AxiPageBytes - 1;
  localparam int unsigned NumIds = 1 << AxiIdWidth;
  localparam int unsigned WordsPerBeat = AxiDataWidth / 64;
  localparam int unsigned LineShift = $clog2(AxiBeatBytes);

  wire clk = tb_top.clk;
  wire engine_clk = tb_top.engine_clk;
  wire rst_n = tb_top.ctrl.rst_ni;
  wire clock_run = tb_top.clock_run;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  axil_req_t lite_req;
  axil_rsp_t lite_rsp;
  assign axi_req  = tb_top.axi.req;
  assign axi_rsp  = tb_top.axi.rsp;
  assign lite_req = tb_top.lite.req;
  assign lite_rsp = tb_top.lite.rsp;

  // Manager port handshakes
  wire ar_fire = axi_req.ar_valid && axi_rsp.ar_ready;
  wire r_fire = axi_rsp.r_valid && axi_req.r_ready;
  wire aw_fire = axi_req.aw_valid && axi_rsp.aw_ready;
  wire w_fire = axi_req.w_valid && axi_rsp.w_ready;
  wire b_fire = axi_rsp.b_valid && axi_req.b_ready;
  wire lite_aw_fire = lite_req.aw_valid && lite_rsp.aw_ready;
  wire doorbell = lite_req.aw_valid && reg_is_queue(
      lite_req.aw.addr, NumQueues
  ) && 32'(lite_req.aw.addr[QueueBlockShift-1:0]) == QRegTail;

  function automatic logic [AxiAddrWidth-1:0] burst_end(axi_ax_t ax);
    return ax.addr + ((AxiAddrWidth'(ax.len) + 1) << ax.size);
  endfunction

  // Ring placement as software last wrote it, from the register port
  logic [AxilAddrWidth-1:0] lite_aw_addr;
  logic lite_aw_held;
  logic [AxilDataWidth-1:0] lite_w_data;
  logic lite_w_held;
  logic [31:0] cq_base_lo;
  logic [31:0] cq_base_hi;
  logic [3:0] cq_lg;
  logic [31:0] ring_base_lo[NumQueues];
  logic [31:0] ring_base_hi[NumQueues];
  logic [3:0] ring_lg[NumQueues];

  function automatic logic [3:0] lg_entries(logic [AxilDataWidth-1:0] data);
    return data[3:0] == '0 ? 4'd1 : data[3:0];
  endfunction

  always @(posedge clk) begin
    logic [AxilAddrWidth-1:0] addr;
    logic [AxilDataWidth-1:0] data;
    logic aw_now;
    logic w_now;
    if (!rst_n) begin
      lite_aw_held <= 1'b0;
      lite_w_held <= 1'b0;
      cq_base_lo <= '0;
      cq_base_hi <= '0;
      cq_lg <= 4'd1;
      for (int q = 0; q < NumQueues; q++) begin
        ring_base_lo[q] <= '0;
        ring_base_hi[q] <= '0;
        ring_lg[q] <= 4'd1;
      end
    end else begin
      aw_now = lite_aw_held || lite_aw_fire;
      w_now  = lite_w_held || (lite_req.w_valid && lite_rsp.w_ready);
      addr   = lite_aw_held ? lite_aw_addr : lite_req.aw.addr;
      data   = lite_w_held ? lite_w_data : lite_req.w.data;
      if (lite_aw_fire) lite_aw_addr <= lite_req.aw.addr;
      if (lite_req.w_valid && lite_rsp.w_ready) lite_w_data <= lite_req.w.data;
      if (aw_now && w_now) begin
        lite_aw_held <= 1'b0;
        lite_w_held  <= 1'b0;
        if (reg_is_queue(addr[RegAddrWidth-1:0], NumQueues)) begin
          case (32'(addr[QueueBlockShift-1:0]))
            QRegBaseLo: ring_base_lo[reg_queue_block(addr[RegAddrWidth-1:0])] <= data;
            QRegBaseHi: ring_base_hi[reg_queue_block(addr[RegAddrWidth-1:0])] <= data;
            QRegSize: ring_lg[reg_queue_block(addr[RegAddrWidth-1:0])] <= lg_entries(data);
            default: ;
          endcase
        end else begin
          case (32'(addr[RegAddrWidth-1:0]))
            RegCqBaseLo: cq_base_lo <= data;
            RegCqBaseHi: cq_base_hi <= data;
            RegCqSize: cq_lg <= lg_entries(data);
            default: ;
          endcase
        end
      end else begin
        lite_aw_held <= aw_now;
        lite_w_held  <= w_now;
      end
    end
  end

  function automatic logic in_cq(logic [AxiAddrWidth-1:0] addr);
    logic [AxiAddrWidth-1:0] base = {cq_base_hi, cq_base_lo[31:6], 6'b0};
    return addr >= base && addr < base + (AxiAddrWidth'(CplBytes) << cq_lg);
  endfunction

  function automatic logic in_rings(logic [AxiAddrWidth-1:0] addr);
    for (int q = 0; q < NumQueues; q++) begin
      logic [AxiAddrWidth-1:0] base = {ring_base_hi[q], ring_base_lo[q][31:6], 6'b0};
      if (addr >= base && addr < base + (AxiAddrWidth'(DescBytes) << ring_lg[q])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Bursts in flight, and the order of the read IDs. The flags that covers sample start
  // at zero, because a random initial value would count as a hit at the first edge.
  int unsigned reads_open = '0;
  int unsigned writes_open = '0;
  logic [AxiIdWidth-1:0] read_ids[$];
  logic read_out_of_order = '0;
  logic read_interleaved = '0;
  logic r_in_burst;
  logic [AxiIdWidth-1:0] r_last_id;
  logic rst_prev = '0;
  logic qreqn_prev = '0;
  logic qacceptn_prev = '0;
  logic qdeny_prev = '0;
  int unsigned quiesce_cycles = '0;

  always @(posedge clk) begin
    read_out_of_order <= 1'b0;
    read_interleaved <= 1'b0;
    rst_prev <= rst_n;
    qreqn_prev <= tb_top.ctrl.qreqn;
    qacceptn_prev <= tb_top.ctrl.qacceptn;
    qdeny_prev <= tb_top.ctrl.qdeny;
    quiesce_cycles <= tb_top.ctrl.qacceptn ? 0 : quiesce_cycles + 1;
    if (!rst_n) begin
      reads_open  <= 0;
      writes_open <= 0;
      read_ids.delete();
      r_in_burst <= 1'b0;
    end else begin
      reads_open  <= reads_open + 32'(ar_fire) - 32'(r_fire && axi_rsp.r.last);
      writes_open <= writes_open + 32'(aw_fire) - 32'(b_fire);
      if (r_fire) begin
        if (r_in_burst && axi_rsp.r.id != r_last_id) read_interleaved <= 1'b1;
        r_in_burst <= !axi_rsp.r.last;
        r_last_id  <= axi_rsp.r.id;
        if (axi_rsp.r.last) begin
          for (int i = 0; i < read_ids.size(); i++) begin
            if (read_ids[i] == axi_rsp.r.id) begin
              if (i != 0) read_out_of_order <= 1'b1;
              read_ids.delete(i);
              break;
            end
          end
        end
      end
      if (ar_fire) read_ids.push_back(axi_req.ar.id);
    end
  end

  wire reset_start = rst_prev && !rst_n;

  // Jobs between ev_csr and ev_seq
  job_t job;
  job_end_t job_end;
  job_ctx_t ctx;
  desc_fetch_rsp_t fetch_rsp;
  assign job = tb_top.u_dut.job;
  assign job_end = tb_top.u_dut.job_end;
  assign ctx = tb_top.u_dut.job_ctx;
  wire load_all_zero = tb_top.u_dut.load_done.all_zero;
  assign fetch_rsp = tb_top.u_dut.fetch_rsp;
  wire dispatch = tb_top.u_dut.job_valid && tb_top.u_dut.job_ready;
  wire job_done = tb_top.u_dut.job_end_valid && tb_top.u_dut.job_end_ready;
  wire job_start = tb_top.u_dut.job_start;
  wire load_done_valid = tb_top.u_dut.load_done_valid;
  wire [5:1] jobs_built = tb_top.u_dut.jobs_built;

  // Validation rules of the host interface, from the dispatched descriptor
  desc_t desc;
  int unsigned lg_n;
  int parity;
  assign desc = job.desc;
  always_comb begin
    lg_n   = $clog2(int'(desc.n));
    parity = 1 << desc.lg_t[3:0];
  end
  wire bad_opcode = desc.opcode < 8'd1 || desc.opcode > 8'd5 || !jobs_built[desc.opcode[2:0]];
  wire bad_flags = desc.flags[7:1] != '0 || desc.reserved != '0;
  wire bad_n = desc.n < 2 || desc.n > 4096;
  wire bad_t = desc.lg_t > 8'd11 || 2 * parity > int'(desc.n);
  wire bad_lg_n = lg_n > Cfg.sym_width - 1 || lg_n > Cfg.lg_n_max;
  wire bad_bytes = desc.shard_bytes == '0 || desc.shard_bytes[0] || desc.shard_bytes > (1 << 20);
  wire bad_ptr = desc.ptr_list_addr[2:0] != '0;
  wire bad_delta = desc.opcode == OpDelta &&
      (int'(desc.delta_index) >= int'(desc.n) - parity || desc.delta_addr[0]);
  wire bad_repair_t = desc.opcode == OpRepair && desc.lg_t > 8'd8;
  wire bad_any = bad_opcode || bad_flags || bad_n || bad_t || bad_lg_n || bad_bytes || bad_ptr ||
      bad_delta || bad_repair_t;
  wire [8:0] bad_rules = {
    bad_opcode, bad_flags, bad_n, bad_t, bad_lg_n, bad_bytes, bad_ptr, bad_delta, bad_repair_t
  };
  wire bad_alone = $onehot(bad_rules);
  // n below 2 breaks the t rule too, because T is at least 1
  wire bad_other_than_n = bad_opcode || bad_flags || bad_lg_n || bad_bytes || bad_ptr ||
      bad_delta || bad_repair_t;
  wire bad_n_alone = bad_n && !bad_other_than_n && (!bad_t || (desc.n < 2 && desc.lg_t <= 8'd11));

  // The job in flight, and what its loads found
  logic job_active = '0;
  logic [QueueWidth-1:0] job_queue;
  logic job_legal;
  logic zero_after_nonzero = '0;
  logic [NumQueues-1:0] abort_start;
  logic [NumQueues-1:0] prefetched;
  logic [NumQueues-1:0] loaded;
  logic [NumQueues-1:0] loaded_prev = '0;
  logic [NumQueues-1:0] idle;
  logic [NumQueues-1:0] raise_count;
  logic [NumQueues-1:0] raise_timeout;
  logic [NumQueues-1:0] raise_over;
  logic phase_prev;
  int unsigned job_seq;
  logic [AxiAddrWidth-1:0] list_base;
  logic [AxiAddrWidth-1:0] list_end;
  logic [NumQueues-1:0] running;
  logic [NumQueues-1:0] enabled;
  logic [NumQueues-1:0] enabled_prev;
  logic [NumQueues-1:0] aborted_loaded = '0;

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    assign abort_start[q] = tb_top.u_dut.u_csr.g_queue[q].u_queue.abort_start;
    assign prefetched[q] = tb_top.u_dut.u_csr.g_queue[q].u_queue.entry_valid_q;
    assign running[q] = tb_top.u_dut.u_csr.running[q];
    assign enabled[q] = tb_top.u_dut.u_csr.g_queue[q].u_queue.enable_q;
    assign loaded[q] = prefetched[q] || running[q];
    assign idle[q] = !prefetched[q] && !running[q] &&
        !tb_top.u_dut.u_csr.g_queue[q].u_queue.fetching_q &&
        tb_top.u_dut.u_csr.g_queue[q].u_queue.head_q == tb_top.u_dut.u_csr.g_queue[q].u_queue.tail_q;
    assign raise_count[q] = tb_top.u_dut.u_csr.g_queue[q].u_queue.u_coal.raise &&
        !tb_top.u_dut.u_csr.g_queue[q].u_queue.u_coal.expired &&
        tb_top.u_dut.u_csr.g_queue[q].u_queue.u_coal.pending_q ==
        tb_top.u_dut.u_csr.g_queue[q].u_queue.u_coal.threshold;
    assign raise_timeout[q] = tb_top.u_dut.u_csr.g_queue[q].u_queue.u_coal.raise &&
        tb_top.u_dut.u_csr.g_queue[q].u_queue.u_coal.expired &&
        tb_top.u_dut.u_csr.g_queue[q].u_queue.u_coal.pending_q <
        tb_top.u_dut.u_csr.g_queue[q].u_queue.u_coal.threshold;
    assign raise_over[q] = tb_top.u_dut.u_csr.g_queue[q].u_queue.u_coal.raise &&
        tb_top.u_dut.u_csr.g_queue[q].u_queue.u_coal.pending_q >
        tb_top.u_dut.u_csr.g_queue[q].u_queue.u_coal.threshold;
  end

  always @(posedge engine_clk) begin
    zero_after_nonzero <= 1'b0;
    phase_prev <= tb_top.u_dut.u_csr.u_sched.phase_q;
    enabled_prev <= enabled;
    if (!rst_n) begin
      job_active <= 1'b0;
      aborted_loaded <= '0;
    end else begin
      // A queue counts from an abort that found a job buffered or running until it is enabled again
      for (int q = 0; q < NumQueues; q++) begin
        if (abort_start[q] && loaded[q]) aborted_loaded[q] <= 1'b1;
        else if (enabled[q] && !enabled_prev[q]) aborted_loaded[q] <= 1'b0;
      end
      if (dispatch) begin
        job_seq <= job_seq + 1;
        list_base <= desc.ptr_list_addr;
        job_shard_bytes <= AxiAddrWidth'(desc.shard_bytes);
        list_end <= desc.ptr_list_addr + AxiAddrWidth'(desc.n) * 8;
        job_active <= 1'b1;
        job_queue <= job.queue;
        job_legal <= !bad_any;
      end else if (job_done) begin
        job_active <= 1'b0;
      end
      // ev_seq reports the first load of a job as nonzero even when it is all zero, so a
      // nonzero chunk before this one is taken from the job's read data instead
      if (load_done_valid && load_all_zero && job_read_nonzero) zero_after_nonzero <= 1'b1;
    end
  end

  always @(posedge clk) loaded_prev <= loaded;

  // Bursts by ID, each marked with the job it was issued for. A job's bursts are those
  // issued while it runs, less descriptor fetches and completion records, because a
  // fetch for another queue and the previous job's record can overlap the job.
  typedef struct packed {
    logic [AxiAddrWidth-1:0] line;
    logic [7:0] beat;
    logic of_job;
    logic [31:0] seq;
  } burst_t;

  burst_t read_bursts[NumIds][$];
  burst_t write_bursts[NumIds][$];
  int unsigned seq_seen;
  int unsigned job_reads_open = '0;
  int unsigned job_writes_open = '0;

  // Lines of the running job that hold a shard start off a line, taken from its pointer
  // list as it is read, and page boundaries where the first part of a split burst ended
  bit unaligned_starts[bit [AxiAddrWidth-1:0]];
  bit read_splits[bit [AxiAddrWidth-1:0]];
  bit write_splits[bit [AxiAddrWidth-1:0]];
  logic read_start_unaligned = '0;
  logic write_start_unaligned = '0;
  // Shard data read by the running job, all zero so far. Only the bytes inside the job's
  // shards are compared: a line that a shard covers in part has its byte mask here, taken
  // from the pointer list, and any other line read for the job lies inside one shard.
  logic [63:0] part_lines[bit [AxiAddrWidth-1:0]];
  logic [AxiAddrWidth-1:0] job_shard_bytes;
  logic job_read_data = '0;
  logic job_read_nonzero = '0;
  logic ar_page_split = '0;
  logic aw_page_split = '0;

  function automatic void mark_shard_lines(logic [AxiAddrWidth-1:0] start);
    logic [AxiAddrWidth-1:0] last = start + job_shard_bytes - 1;
    logic [AxiAddrWidth-1:0] first_line = start >> LineShift;
    logic [AxiAddrWidth-1:0] last_line = last >> LineShift;
    int unsigned first_byte = int'(start[LineShift-1:0]);
    int unsigned last_byte = int'(last[LineShift-1:0]);
    logic [63:0] mask;
    if (job_shard_bytes == 0) return;
    if (first_line == last_line) begin
      mask = '0;
      for (int unsigned b = first_byte; b <= last_byte; b++) mask[b] = 1'b1;
      part_lines[first_line] = (part_lines.exists(first_line) ? part_lines[first_line] : '0) | mask;
      return;
    end
    if (first_byte != 0) begin
      mask = '1 << first_byte;
      part_lines[first_line] = (part_lines.exists(first_line) ? part_lines[first_line] : '0) | mask;
    end
    if (last_byte != AxiBeatBytes - 1) begin
      mask = '1 >> (AxiBeatBytes - 1 - last_byte);
      part_lines[last_line] = (part_lines.exists(last_line) ? part_lines[last_line] : '0) | mask;
    end
  endfunction

  always @(posedge clk) begin
    int unsigned reads_now;
    int unsigned writes_now;
    burst_t burst;
    logic [AxiAddrWidth-1:0] word_addr;
    logic [63:0] entry;
    logic [AxiAddrWidth-1:0] first_line;
    logic [63:0] line_mask;
    read_start_unaligned <= 1'b0;
    write_start_unaligned <= 1'b0;
    ar_page_split <= 1'b0;
    aw_page_split <= 1'b0;
    if (!rst_n) begin
      foreach (read_bursts[i]) read_bursts[i].delete();
      foreach (write_bursts[i]) write_bursts[i].delete();
      unaligned_starts.delete();
      part_lines.delete();
      read_splits.delete();
      write_splits.delete();
      seq_seen <= job_seq;
      job_reads_open <= 0;
      job_writes_open <= 0;
      job_read_data <= 1'b0;
      job_read_nonzero <= 1'b0;
    end else begin
      reads_now  = job_reads_open;
      writes_now = job_writes_open;
      if (job_seq != seq_seen) begin
        seq_seen <= job_seq;
        reads_now  = 0;
        writes_now = 0;
        job_read_data <= 1'b0;
        job_read_nonzero <= 1'b0;
        unaligned_starts.delete();
        part_lines.delete();
        read_splits.delete();
        write_splits.delete();
      end

      // Read data, and the pointer list in it
      if (r_fire && read_bursts[axi_rsp.r.id].size() != 0) begin
        burst = read_bursts[axi_rsp.r.id].pop_front();
        word_addr = (burst.line + AxiAddrWidth'(burst.beat)) << LineShift;
        if (burst.of_job && burst.seq == job_seq &&
            (word_addr + AxiBeatBytes <= list_base || word_addr >= list_end)) begin
          job_read_data <= 1'b1;
          line_mask = part_lines.exists(word_addr >> LineShift) ? part_lines[word_addr>>LineShift] :
              '1;
          for (int b = 0; b < AxiBeatBytes; b++) begin
            if (line_mask[b] && axi_rsp.r.data[8*b+:8] != '0) job_read_nonzero <= 1'b1;
          end
        end
        for (int w = 0; w < WordsPerBeat; w++) begin
          word_addr = ((burst.line + AxiAddrWidth'(burst.beat)) << LineShift) + AxiAddrWidth'(8 * w);
          entry = axi_rsp.r.data[64*w+:64];
          if (burst.of_job && burst.seq == job_seq && word_addr >= list_base &&
              word_addr < list_end) begin
            if (entry[LineShift-1:1] != '0) unaligned_starts[entry>>LineShift] = 1'b1;
            mark_shard_lines({entry[AxiAddrWidth-1:1], 1'b0});
          end
        end
        burst.beat++;
        if (!axi_rsp.r.last) read_bursts[axi_rsp.r.id].push_front(burst);
        else if (burst.of_job && burst.seq == job_seq) reads_now--;
      end

      if (b_fire && write_bursts[axi_rsp.b.id].size() != 0) begin
        burst = write_bursts[axi_rsp.b.id].pop_front();
        if (burst.of_job && burst.seq == job_seq) writes_now--;
      end

      if (ar_fire) begin
        first_line = axi_req.ar.addr >> LineShift;
        burst = '{
            line: first_line,
            beat: '0,
            of_job: job_active && !in_rings(axi_req.ar.addr),
            seq: job_seq
        };
        read_bursts[axi_req.ar.id].push_back(burst);
        if (burst.of_job) reads_now++;
        for (int beat = 0; beat <= int'(axi_req.ar.len); beat++) begin
          if (unaligned_starts.exists(first_line + AxiAddrWidth'(beat)))
            read_start_unaligned <= 1'b1;
        end
        if (read_splits.exists(axi_req.ar.addr)) begin
          ar_page_split <= 1'b1;
          read_splits.delete(axi_req.ar.addr);
        end
        if ((burst_end(axi_req.ar) & PageMask) == 0 && (axi_req.ar.addr & PageMask) != 0) begin
          read_splits[burst_end(axi_req.ar)] = 1'b1;
        end
      end

      if (aw_fire) begin
        first_line = axi_req.aw.addr >> LineShift;
        burst = '{
            line: first_line,
            beat: '0,
            of_job: job_active && !in_cq(axi_req.aw.addr),
            seq: job_seq
        };
        write_bursts[axi_req.aw.id].push_back(burst);
        if (burst.of_job) writes_now++;
        for (int beat = 0; beat <= int'(axi_req.aw.len); beat++) begin
          if (unaligned_starts.exists(first_line + AxiAddrWidth'(beat)))
            write_start_unaligned <= 1'b1;
        end
        if (write_splits.exists(axi_req.aw.addr)) begin
          aw_page_split <= 1'b1;
          write_splits.delete(axi_req.aw.addr);
        end
        if ((burst_end(axi_req.aw) & PageMask) == 0 && (axi_req.aw.addr & PageMask) != 0) begin
          write_splits[burst_end(axi_req.aw)] = 1'b1;
        end
      end
      job_reads_open  <= reads_now;
      job_writes_open <= writes_now;
    end
  end

  wire phase_flip = tb_top.u_dut.u_csr.u_sched.phase_q != phase_prev;
  wire cq_full = !tb_top.u_dut.u_csr.u_sched.room;
  wire [NumQueues-1:0] candidate = tb_top.u_dut.u_csr.u_sched.candidate_i;
  wire sched_keep = tb_top.u_dut.u_csr.u_sched.keep;
  wire credit_left = tb_top.u_dut.u_csr.u_sched.credit_q != '0;
  wire last_candidate =
      tb_top.u_dut.u_csr.u_sched.candidate_i[tb_top.u_dut.u_csr.u_sched.last_q];
  wire sched_dispatch = tb_top.u_dut.u_csr.u_sched.dispatch;

  // verilog_format: off
  // Bus traffic
  rw_overlap_c : cover property (@(posedge clk) job_reads_open != 0 && job_writes_open != 0);
  reads_max_c : cover property (@(posedge clk) reads_open == MaxReads);
  writes_max_c : cover property (@(posedge clk) writes_open == MaxWrites);
  read_out_of_order_c : cover property (@(posedge clk) read_out_of_order);
  read_interleaved_c : cover property (@(posedge clk) read_interleaved);
  read_page_split_c : cover property (@(posedge clk) ar_page_split);
  write_page_split_c : cover property (@(posedge clk) aw_page_split);
  read_start_unaligned_c : cover property (@(posedge clk) read_start_unaligned);
  write_start_unaligned_c : cover property (@(posedge clk) write_start_unaligned);
  write_end_unaligned_c : cover property (@(posedge clk)
      w_fire && axi_req.w.last && !axi_req.w.strb[AxiStrbWidth-1] && axi_req.w.strb != '0);
  read_slverr_c : cover property (@(posedge clk) r_fire && axi_rsp.r.resp == AxiRespSlverr);
  read_decerr_c : cover property (@(posedge clk) r_fire && axi_rsp.r.resp == AxiRespDecerr);
  write_resp_error_c : cover property (@(posedge clk) b_fire && axi_rsp.b.resp[1]);
  write_out_page_split_c : cover property (@(posedge clk) aw_page_split && ctx.opcode == OpRecover);

  // Job shapes and data
  t1_c : cover property (@(posedge engine_clk) job_start && ctx.lg_t == 4'd0);
  t2_c : cover property (@(posedge engine_clk) job_start && ctx.lg_t == 4'd1);
  t2048_c : cover property (@(posedge engine_clk) job_start && ctx.lg_t == 4'd11);
  shortened_c : cover property (@(posedge engine_clk)
      job_start && 32'(ctx.n) != (32'd1 << ctx.lg_n));
  n_not_multiple_of_t_c : cover property (@(posedge engine_clk)
      job_start && (32'(ctx.n) & ((32'd1 << ctx.lg_t) - 1)) != 0);
  zero_chunk_c : cover property (@(posedge engine_clk) load_done_valid && load_all_zero);
  zero_after_nonzero_c : cover property (@(posedge engine_clk) zero_after_nonzero);
  zero_stripe_c : cover property (@(posedge engine_clk)
      job_done && job_end.status == CplOk && job_read_data && !job_read_nonzero);

  // Rings, scheduling and interrupts
  cq_full_prefetched_c : cover property (@(posedge engine_clk) cq_full && |prefetched);
  cq_wrap_c : cover property (@(posedge engine_clk) rst_n && phase_flip);
  wrr_all_candidates_c : cover property (@(posedge engine_clk) &candidate);
  wrr_credit_kept_c : cover property (@(posedge engine_clk) sched_dispatch && sched_keep);
  wrr_credit_lost_c : cover property (@(posedge engine_clk)
      sched_dispatch && credit_left && !last_candidate);
  coalesce_count_c : cover property (@(posedge engine_clk) |raise_count);
  coalesce_timeout_c : cover property (@(posedge engine_clk) |raise_timeout);
  coalesce_lowered_c : cover property (@(posedge engine_clk) |raise_over);

  // Stops and errors
  abort_with_traffic_c : cover property (@(posedge engine_clk)
      tb_top.u_dut.job_abort && (reads_open != 0 || writes_open != 0));
  abort_prefetched_c : cover property (@(posedge engine_clk) |(abort_start & prefetched));
  abort_idle_c : cover property (@(posedge engine_clk) |(abort_start & idle));
  abort_all_queues_c : cover property (@(posedge engine_clk) &aborted_loaded);
  data_read_error_c : cover property (@(posedge engine_clk)
      job_done && job_end.status == CplReadError && job_end.error_index < DeltaDataError);
  ptr_list_read_error_c : cover property (@(posedge engine_clk)
      job_done && job_end.status == CplReadError && job_end.error_index == PtrListError);
  write_error_c : cover property (@(posedge engine_clk) job_done && job_end.status == CplWriteError);
  fetch_error_behind_job_c : cover property (@(posedge engine_clk)
      tb_top.u_dut.fetch_rsp_valid && fetch_rsp.error && job_active && fetch_rsp.queue == job_queue);
  reset_with_traffic_c : cover property (@(posedge clk)
      reset_start && (reads_open != 0 || writes_open != 0));
  access_after_reset_c : cover property (@(posedge clk)
      rst_n && !rst_prev && (lite_req.aw_valid || lite_req.ar_valid));
  reset_queues_loaded_c : cover property (@(posedge clk) reset_start && &loaded_prev);

  // Validation, one cover point per rule
  invalid_opcode_c : cover property (@(posedge engine_clk) dispatch && bad_opcode && bad_alone);
  invalid_flags_c : cover property (@(posedge engine_clk) dispatch && bad_flags && bad_alone);
  invalid_n_c : cover property (@(posedge engine_clk) dispatch && bad_n_alone);
  invalid_t_c : cover property (@(posedge engine_clk) dispatch && bad_t && bad_alone);
  invalid_lg_n_c : cover property (@(posedge engine_clk) dispatch && bad_lg_n && bad_alone);
  invalid_bytes_c : cover property (@(posedge engine_clk) dispatch && bad_bytes && bad_alone);
  invalid_ptr_list_c : cover property (@(posedge engine_clk) dispatch && bad_ptr && bad_alone);
  invalid_delta_c : cover property (@(posedge engine_clk) dispatch && bad_delta && bad_alone);
  invalid_repair_t_c : cover property (@(posedge engine_clk) dispatch && bad_repair_t && bad_alone);
  invalid_erasures_c : cover property (@(posedge engine_clk)
      job_done && job_end.status == CplInvalid && job_legal);

  // Q-channel
  quiesce_long_c : cover property (@(posedge clk) quiesce_cycles == LongQuiesce);
  doorbell_stopped_c : cover property (@(posedge clk) doorbell && !clock_run);
  write_stopped_c : cover property (@(posedge clk) lite_req.aw_valid && !doorbell && !clock_run);
  read_stopped_c : cover property (@(posedge clk) lite_req.ar_valid && !clock_run);
  deny_runnable_c : cover property (@(posedge clk)
      tb_top.ctrl.qdeny && !qdeny_prev && tb_top.u_dut.csr_runnable);
  deny_running_c : cover property (@(posedge clk)
      tb_top.ctrl.qdeny && !qdeny_prev && tb_top.u_dut.csr_busy);
  deny_register_c : cover property (@(posedge clk)
      tb_top.ctrl.qdeny && !qdeny_prev && tb_top.u_dut.csr_axil_pending);
  accept_irq_pending_c : cover property (@(posedge clk)
      !tb_top.ctrl.qacceptn && qacceptn_prev && |tb_top.ctrl.irq);
  request_with_doorbell_c : cover property (@(posedge clk)
      !tb_top.ctrl.qreqn && qreqn_prev && doorbell && lite_aw_fire);
  exit_at_deny_c : cover property (@(posedge clk)
      tb_top.ctrl.qreqn && !qreqn_prev && tb_top.ctrl.qdeny);
  reset_quiesced_c : cover property (@(posedge clk) reset_start && !qacceptn_prev);
  reset_accepting_c : cover property (@(posedge clk)
      reset_start && !qreqn_prev && qacceptn_prev);
  // verilog_format: on
endmodule

bind tb_top ev_cover_points #(.Cfg(Cfg)) u_cover_points ();
