// Host-facing control unit: registers, descriptor rings, scheduler and completions.
// Software writes descriptors into eight rings and rings doorbells. Each enabled ring
// keeps its next descriptor prefetched, the scheduler dispatches one job at a time by
// weighted round-robin, and each job ends with a completion record and a coalesced
// interrupt. This module holds the global registers and joins the pieces.

module ev_csr #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type axil_req_t = ev_pkg::axil_req_t,
    parameter type axil_rsp_t = ev_pkg::axil_rsp_t,
    parameter type fetch_req_t = ev_pkg::desc_fetch_req_t,
    parameter type fetch_rsp_t = ev_pkg::desc_fetch_rsp_t,
    parameter type job_t = ev_pkg::job_t,
    parameter type job_end_t = ev_pkg::job_end_t,
    parameter type cpl_req_t = ev_pkg::cpl_write_req_t,
    parameter type cpl_rsp_t = ev_pkg::cpl_write_rsp_t,
    localparam int unsigned NumQueues = ev_pkg::NumQueues,
    localparam int unsigned JobsMsb =
        ev_csr_regs_pkg::JobsOpcodesShift + ev_csr_regs_pkg::JobsOpcodesWidth - 1
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Job types of this build, bit i for opcode i
    input logic [JobsMsb:ev_csr_regs_pkg::JobsOpcodesShift] jobs_built_i,

    // Register port
    input  axil_req_t axil_req_i,
    output axil_rsp_t axil_rsp_o,

    // Descriptor fetch through ev_rdma
    output fetch_req_t fetch_req_o,
    output logic       fetch_req_valid_o,
    input  logic       fetch_req_ready_i,
    input  fetch_rsp_t fetch_rsp_i,
    input  logic       fetch_rsp_valid_i,
    output logic       fetch_rsp_ready_o,

    // Jobs to ev_seq
    output job_t     job_o,
    output logic     job_valid_o,
    input  logic     job_ready_i,
    output logic     job_abort_o,
    input  job_end_t job_end_i,
    input  logic     job_end_valid_i,
    output logic     job_end_ready_o,

    // Completion records through ev_wdma
    output cpl_req_t cpl_req_o,
    output logic     cpl_req_valid_o,
    input  logic     cpl_req_ready_i,
    input  cpl_rsp_t cpl_rsp_i,
    input  logic     cpl_rsp_valid_i,
    output logic     cpl_rsp_ready_o,

    // Power control
    input  logic hold_i,
    input  logic irq_flush_i,
    output logic runnable_o,
    output logic busy_o,
    output logic axil_pending_o,

    output logic [NumQueues-1:0] irq_o
);

  import ev_csr_regs_pkg::*;

  localparam int unsigned QueueWidth = $clog2(NumQueues);
  localparam int unsigned BaseWidth = ev_pkg::HostAddrWidth - BaseLoAddrShift;
  localparam int unsigned TickWidth = $clog2(CoalTickCycles);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [SizeLgEntriesWidth-1:0] lg_t;
  typedef logic [QueueWidth-1:0] queue_t;

  localparam reg_data_t BuildWord = reg_data_t'(
      ((Cfg.sym_width & ((1 << BuildSymBitsWidth) - 1)) << BuildSymBitsShift) |
      ((Cfg.lanes & ((1 << BuildLanesWidth) - 1)) << BuildLanesShift) |
      ((Cfg.lg_n_max & ((1 << BuildMaxLgNWidth) - 1)) << BuildMaxLgNShift) |
      ((NumQueues & ((1 << BuildQueuesWidth) - 1)) << BuildQueuesShift) |
      ((BuildVersion & ((1 << BuildVersionWidth) - 1)) << BuildVersionShift));

  // Register port
  logic write_valid;
  reg_addr_t write_addr;
  reg_data_t write_data;
  logic read_valid;
  reg_addr_t read_addr;
  logic read_data_valid_q;
  reg_data_t read_data_q;
  logic read_stage_valid_q;
  logic read_stage_queue_q;
  queue_t read_stage_index_q;
  reg_data_t global_word_q;
  reg_data_t queue_word[NumQueues];

  // Global registers
  logic ctrl_enable_q;
  logic halted_q;
  logic [ErrorCauseWidth-1:0] error_cause_q;
  queue_t error_queue_q;
  logic [ev_pkg::RingIndexWidth-1:0] error_ring_index_q;
  logic [BaseWidth-1:0] cq_base_q;
  lg_t cq_lg_q;
  slot_t cq_cons_q;
  logic [TickWidth-1:0] tick_count_q;
  logic runnable_q;
  logic busy_q;

  // Queue and scheduler signals
  logic [NumQueues-1:0] fetch_need;
  logic [NumQueues-1:0][ev_pkg::HostAddrWidth-1:0] fetch_addr;
  logic [NumQueues-1:0][SlotWidth-1:0] fetch_slot;
  logic [NumQueues-1:0] fetch_grant;
  logic [NumQueues-1:0] fetch_rsp_hit;
  logic [NumQueues-1:0] candidate;
  ev_pkg::desc_t [NumQueues-1:0] entry;
  logic [NumQueues-1:0] entry_error;
  logic [NumQueues-1:0][SlotWidth-1:0] head;
  logic [NumQueues-1:0][QCtrlWeightWidth-1:0] weight;
  logic [NumQueues-1:0] dispatch;
  logic [NumQueues-1:0] running;
  logic [NumQueues-1:0] finish;
  logic finish_halt;
  logic [NumQueues-1:0] completion;
  logic [NumQueues-1:0] aborting;
  logic [NumQueues-1:0] queue_runnable;
  logic [NumQueues-1:0] fetching;
  slot_t cq_prod;
  logic cq_phase;
  logic cq_room;
  logic halt;
  logic [ErrorCauseWidth-1:0] halt_cause;
  queue_t halt_queue;
  logic [ev_pkg::RingIndexWidth-1:0] halt_ring_index;
  logic sched_busy;

  slot_t cq_mask;
  logic scheduler_on;
  logic busy;
  logic tick;
  logic cq_config_open;
  logic write_ctrl;
  logic write_status;
  logic halt_clear;
  logic write_cq_base_lo;
  logic write_cq_base_hi;
  logic write_cq_size;
  logic write_cq_cons;
  logic cq_reset;
  lg_t lg_written;

  ev_csr_axil #(
      .NumQueues (NumQueues),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_axil (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .axil_req_i       (axil_req_i),
      .axil_rsp_o       (axil_rsp_o),
      .hold_i           (hold_i),
      .pending_o        (axil_pending_o),
      .write_valid_o    (write_valid),
      .write_addr_o     (write_addr),
      .write_data_o     (write_data),
      .read_valid_o     (read_valid),
      .read_addr_o      (read_addr),
      .read_data_valid_i(read_data_valid_q),
      .read_data_i      (read_data_q)
  );

  // Global write decode
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < SlotWidth; bit_index++) begin
      cq_mask[bit_index] = bit_index < 32'(cq_lg_q);
    end
  end

  assign scheduler_on = ctrl_enable_q && !halted_q && !hold_i;
  assign busy = sched_busy || (|fetching) || fetch_req_valid_o;
  assign cq_config_open = !ctrl_enable_q && !busy;

  assign write_ctrl = write_valid && (32'(write_addr) == RegCtrl);
  assign write_status = write_valid && (32'(write_addr) == RegStatus);
  assign halt_clear = write_status && write_data[StatusHaltedBit];
  assign write_cq_base_lo = write_valid && (32'(write_addr) == RegCqBaseLo) && cq_config_open;
  assign write_cq_base_hi = write_valid && (32'(write_addr) == RegCqBaseHi) && cq_config_open;
  assign write_cq_size = write_valid && (32'(write_addr) == RegCqSize) && cq_config_open;
  assign write_cq_cons = write_valid && (32'(write_addr) == RegCqCons);
  assign cq_reset = write_cq_size;
  assign lg_written = (write_data[SizeLgEntriesShift+:SizeLgEntriesWidth] == '0) ?
      lg_t'(LgEntriesMin) : write_data[SizeLgEntriesShift+:SizeLgEntriesWidth];

  // Global registers. A halt in the cycle of a clear stays set and loads its own cause.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_enable_q <= 1'b0;
      halted_q <= 1'b0;
      error_cause_q <= '0;
      error_queue_q <= '0;
      error_ring_index_q <= '0;
      cq_base_q <= '0;
      cq_lg_q <= lg_t'(LgEntriesMin);
      cq_cons_q <= '0;
    end else begin
      if (write_ctrl) ctrl_enable_q <= write_data[CtrlEnableBit];

      if (halt_clear) begin
        halted_q <= 1'b0;
        error_cause_q <= '0;
        error_queue_q <= '0;
        error_ring_index_q <= '0;
      end
      if (halt) begin
        halted_q <= 1'b1;
        if (!halted_q || halt_clear) begin
          error_cause_q <= halt_cause;
          error_queue_q <= halt_queue;
          error_ring_index_q <= halt_ring_index;
        end
      end

      if (write_cq_base_lo)
        cq_base_q[BaseLoAddrWidth-1:0] <= write_data[BaseLoAddrShift+:BaseLoAddrWidth];
      if (write_cq_base_hi) begin
        cq_base_q[BaseWidth-1:BaseLoAddrWidth] <= write_data[BaseWidth-BaseLoAddrWidth-1:0];
      end
      if (write_cq_size) begin
        cq_lg_q   <= lg_written;
        cq_cons_q <= '0;
      end else if (write_cq_cons) begin
        cq_cons_q <= slot_t'(write_data[SlotWidth-1:0]) & cq_mask;
      end
    end
  end

  // Coalescing time base
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tick_count_q <= '0;
    else tick_count_q <= tick_count_q + 1'b1;
  end

  assign tick = tick_count_q == '1;

  // Queues
  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_queue
    assign fetch_rsp_hit[queue] = fetch_rsp_valid_i && (32'(fetch_rsp_i.queue) == queue);

    ev_csr_queue #(
        .QueueIndex(queue),
        .NumQueues (NumQueues)
    ) u_queue (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .write_valid_i    (write_valid),
        .write_addr_i     (write_addr),
        .write_data_i     (write_data),
        .read_offset_i    (read_addr[QueueBlockShift-1:0]),
        .read_data_o      (queue_word[queue]),
        .fetch_allowed_i  (scheduler_on),
        .global_error_i   (halted_q),
        .tick_i           (tick),
        .flush_i          (irq_flush_i),
        .fetch_need_o     (fetch_need[queue]),
        .fetch_addr_o     (fetch_addr[queue]),
        .fetch_slot_o     (fetch_slot[queue]),
        .fetch_grant_i    (fetch_grant[queue]),
        .fetch_rsp_valid_i(fetch_rsp_hit[queue]),
        .fetch_rsp_desc_i (fetch_rsp_i.desc),
        .fetch_rsp_slot_i (fetch_rsp_i.ring_index),
        .fetch_rsp_error_i(fetch_rsp_i.error),
        .candidate_o      (candidate[queue]),
        .entry_o          (entry[queue]),
        .entry_error_o    (entry_error[queue]),
        .head_o           (head[queue]),
        .weight_o         (weight[queue]),
        .dispatch_i       (dispatch[queue]),
        .running_i        (running[queue]),
        .finish_i         (finish[queue]),
        .finish_halt_i    (finish_halt),
        .completion_i     (completion[queue]),
        .aborting_o       (aborting[queue]),
        .runnable_o       (queue_runnable[queue]),
        .fetching_o       (fetching[queue]),
        .irq_o            (irq_o[queue])
    );
  end

  assign fetch_rsp_ready_o = 1'b1;

  ev_csr_fetch #(
      .NumQueues  (NumQueues),
      .fetch_req_t(fetch_req_t)
  ) u_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .need_i           (fetch_need),
      .addr_i           (fetch_addr),
      .slot_i           (fetch_slot),
      .grant_o          (fetch_grant),
      .fetch_req_o      (fetch_req_o),
      .fetch_req_valid_o(fetch_req_valid_o),
      .fetch_req_ready_i(fetch_req_ready_i)
  );

  ev_csr_sched #(
      .NumQueues(NumQueues),
      .job_t    (job_t),
      .job_end_t(job_end_t),
      .cpl_req_t(cpl_req_t),
      .cpl_rsp_t(cpl_rsp_t)
  ) u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dispatch_allowed_i(scheduler_on),
      .candidate_i       (candidate),
      .weight_i          (weight),
      .entry_i           (entry),
      .entry_error_i     (entry_error),
      .head_i            (head),
      .aborting_i        (aborting),
      .dispatch_o        (dispatch),
      .running_o         (running),
      .finish_o          (finish),
      .finish_halt_o     (finish_halt),
      .completion_o      (completion),
      .cq_base_i         (cq_base_q),
      .cq_lg_i           (cq_lg_q),
      .cq_cons_i         (cq_cons_q),
      .cq_reset_i        (cq_reset),
      .cq_prod_o         (cq_prod),
      .cq_phase_o        (cq_phase),
      .cq_room_o         (cq_room),
      .halt_o            (halt),
      .halt_cause_o      (halt_cause),
      .halt_queue_o      (halt_queue),
      .halt_ring_index_o (halt_ring_index),
      .job_o             (job_o),
      .job_valid_o       (job_valid_o),
      .job_ready_i       (job_ready_i),
      .job_abort_o       (job_abort_o),
      .job_end_i         (job_end_i),
      .job_end_valid_i   (job_end_valid_i),
      .job_end_ready_o   (job_end_ready_o),
      .cpl_req_o         (cpl_req_o),
      .cpl_req_valid_o   (cpl_req_valid_o),
      .cpl_req_ready_i   (cpl_req_ready_i),
      .cpl_rsp_i         (cpl_rsp_i),
      .cpl_rsp_valid_i   (cpl_rsp_valid_i),
      .cpl_rsp_ready_o   (cpl_rsp_ready_o),
      .busy_o            (sched_busy)
  );

  // Read path: every block registers its word, then one of them is picked
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_word_q <= '0;
      read_stage_valid_q <= 1'b0;
      read_stage_queue_q <= 1'b0;
      read_stage_index_q <= '0;
      read_data_valid_q <= 1'b0;
      read_data_q <= '0;
    end else begin
      read_stage_valid_q <= read_valid;
      read_stage_queue_q <= reg_is_queue(read_addr, NumQueues);
      read_stage_index_q <= queue_t'(reg_queue_block(read_addr));
      global_word_q <= '0;
      case (32'(read_addr))
        RegId: global_word_q <= IdValue;
        RegBuild: global_word_q <= BuildWord;
        RegCtrl: global_word_q[CtrlEnableBit] <= ctrl_enable_q;
        RegStatus: begin
          global_word_q[StatusBusyBit]   <= busy;
          global_word_q[StatusHaltedBit] <= halted_q;
        end
        RegError: begin
          global_word_q[ErrorCauseShift+:ErrorCauseWidth] <= error_cause_q;
          global_word_q[ErrorQueueShift+:ErrorQueueWidth] <= error_queue_q;
          global_word_q[ErrorRingIndexShift+:ErrorRingIndexWidth] <= error_ring_index_q;
        end
        RegIrqLines: global_word_q[NumQueues-1:0] <= irq_o;
        RegJobs: global_word_q[JobsMsb:JobsOpcodesShift] <= jobs_built_i;
        RegCqBaseLo:
        global_word_q[BaseLoAddrShift+:BaseLoAddrWidth] <= cq_base_q[BaseLoAddrWidth-1:0];
        RegCqBaseHi:
        global_word_q[BaseWidth-BaseLoAddrWidth-1:0] <= cq_base_q[BaseWidth-1:BaseLoAddrWidth];
        RegCqSize: global_word_q[SizeLgEntriesShift+:SizeLgEntriesWidth] <= cq_lg_q;
        RegCqProd: begin
          global_word_q[IndexWidth-1:0] <= IndexWidth'(cq_prod);
          global_word_q[CqProdPhaseBit] <= cq_phase;
        end
        RegCqCons: global_word_q[SlotWidth-1:0] <= cq_cons_q;
        default: global_word_q <= '0;
      endcase

      read_data_valid_q <= read_stage_valid_q;
      read_data_q <= read_stage_queue_q ? queue_word[read_stage_index_q] : global_word_q;
    end
  end

  // Power control view
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      runnable_q <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      runnable_q <= ctrl_enable_q && !halted_q && cq_room && (|queue_runnable);
      busy_q <= busy;
    end
  end

  assign runnable_o = runnable_q;
  assign busy_o = busy_q;

  // Assertions
`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if ((NumQueues & (NumQueues - 1)) != 0) begin : g_queue_count_check
    $error("ev_csr needs a power-of-two queue count");
  end

  two_running_a : assert property ($countones(running) <= 2);
  one_dispatch_a : assert property ($onehot0(dispatch));
  cons_in_ring_a : assert property ((cq_cons_q & ~cq_mask) == '0);
  rsp_queue_valid_a : assert property (fetch_rsp_valid_i |-> |fetch_rsp_hit);
  abort_of_running_a : assert property (job_abort_o |-> |(running & aborting));
  // verilog_format: on
`endif

endmodule
