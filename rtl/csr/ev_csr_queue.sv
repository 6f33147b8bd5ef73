// State of one descriptor ring: configuration, head and tail, the one-entry
// descriptor buffer, fetch and abort bookkeeping, and the queue's interrupt.
// The buffer always holds the descriptor at the head, since the head only moves when
// the scheduler dispatches that descriptor. Disabling or aborting drops the buffer and
// marks a fetch in flight for discard, so its data can never fill the buffer later.

module ev_csr_queue #(
    parameter int unsigned QueueIndex = 0,
    parameter int unsigned NumQueues  = 8
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Register access
    input  logic                                                              write_valid_i,
    input  ev_csr_regs_pkg::reg_addr_t                                        write_addr_i,
    input  ev_csr_regs_pkg::reg_data_t                                        write_data_i,
    input  logic                       [ev_csr_regs_pkg::QueueBlockShift-1:0] read_offset_i,
    output ev_csr_regs_pkg::reg_data_t                                        read_data_o,

    // Global state
    input logic fetch_allowed_i,
    input logic global_error_i,
    input logic tick_i,
    input logic flush_i,

    // Descriptor fetch
    output logic                                           fetch_need_o,
    output logic          [     ev_pkg::HostAddrWidth-1:0] fetch_addr_o,
    output logic          [ev_csr_regs_pkg::SlotWidth-1:0] fetch_slot_o,
    input  logic                                           fetch_grant_i,
    input  logic                                           fetch_rsp_valid_i,
    input  ev_pkg::desc_t                                  fetch_rsp_desc_i,
    input  logic          [    ev_pkg::RingIndexWidth-1:0] fetch_rsp_slot_i,
    input  logic                                           fetch_rsp_error_i,

    // Scheduling
    output logic                                                  candidate_o,
    output ev_pkg::desc_t                                         entry_o,
    output logic                                                  entry_error_o,
    output logic          [       ev_csr_regs_pkg::SlotWidth-1:0] head_o,
    output logic          [ev_csr_regs_pkg::QCtrlWeightWidth-1:0] weight_o,
    input  logic                                                  dispatch_i,
    input  logic                                                  running_i,
    input  logic                                                  finish_i,
    input  logic                                                  finish_halt_i,
    input  logic                                                  completion_i,

    // Status
    output logic aborting_o,
    output logic runnable_o,
    output logic fetching_o,
    output logic irq_o
);

  import ev_csr_regs_pkg::*;

  localparam int unsigned BaseWidth = ev_pkg::HostAddrWidth - BaseLoAddrShift;
  localparam int unsigned EntryBodyBits = $bits(ev_pkg::desc_t) - $bits(fetch_rsp_desc_i.reserved);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [BaseWidth-1:0] base_t;
  typedef logic [SizeLgEntriesWidth-1:0] lg_t;

  // Configuration
  base_t base_q;
  lg_t lg_entries_q;
  slot_t head_q;
  slot_t tail_q;
  logic enable_q;
  logic [QCtrlWeightWidth-1:0] weight_q;
  logic [QCoalCountWidth-1:0] coal_count_q;
  logic [QCoalTimeoutWidth-1:0] coal_timeout_q;

  // Ring state
  logic aborting_q;
  logic halted_q;
  logic fetching_q;
  logic discard_q;
  logic entry_valid_q;
  logic entry_error_q;
  logic [EntryBodyBits-1:0] entry_body_q;
  logic entry_reserved_q;
  logic [ev_pkg::HostAddrWidth-1:0] slot_addr_q;
  logic slot_stale_q;

  // Interrupts
  logic [IrqGlobalErrorBit-1:0] irq_sticky_q;
  logic [IrqCauses-1:0] irq_enable_q;
  logic irq_q;
  reg_data_t read_data_q;

  slot_t index_mask;
  slot_t head_next;
  slot_t tail_written;
  slot_t tail_next;
  logic selected;
  logic [QueueBlockShift-1:0] offset;
  logic write_base_lo;
  logic write_base_hi;
  logic write_size;
  logic write_tail;
  logic write_ctrl;
  logic write_coal;
  logic write_irq_status;
  logic write_irq_enable;
  logic config_open;
  logic abort_start;
  logic enable_set;
  logic enable_clear;
  logic stop_fetching;
  logic abort_done;
  logic coal_raise;
  logic [PendingWidth-1:0] coal_pending;
  lg_t lg_written;
  logic [IrqCauses-1:0] irq_causes;

  // Index mask of a ring with 2^lg_entries slots
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < SlotWidth; bit_index++) begin
      index_mask[bit_index] = bit_index < 32'(lg_entries_q);
    end
  end

  assign head_next = (head_q + 1'b1) & index_mask;

  // A tail written back to the head in the cycle that the head is dispatched is taken as
  // the new head, so that descriptor still runs and the ring ends empty. Withdrawing the
  // dispatch instead would put the write decode in front of the arbiter.
  assign tail_written = slot_t'(write_data_i[SlotWidth-1:0]) & index_mask;
  assign tail_next = (dispatch_i && tail_written == head_q) ? head_next : tail_written;

  // Register decode
  assign selected = write_valid_i && reg_is_queue(
      write_addr_i, NumQueues
  ) && (32'(reg_queue_block(
      write_addr_i
  )) == QueueIndex);
  assign offset = write_addr_i[QueueBlockShift-1:0];
  assign write_base_lo = selected && (32'(offset) == QRegBaseLo);
  assign write_base_hi = selected && (32'(offset) == QRegBaseHi);
  assign write_size = selected && (32'(offset) == QRegSize);
  assign write_tail = selected && (32'(offset) == QRegTail);
  assign write_ctrl = selected && (32'(offset) == QRegCtrl);
  assign write_coal = selected && (32'(offset) == QRegCoal);
  assign write_irq_status = selected && (32'(offset) == QRegIrqStatus);
  assign write_irq_enable = selected && (32'(offset) == QRegIrqEnable);

  assign config_open = !enable_q && !aborting_q;
  assign lg_written = (write_data_i[SizeLgEntriesShift+:SizeLgEntriesWidth] == '0) ?
      lg_t'(LgEntriesMin) : write_data_i[SizeLgEntriesShift+:SizeLgEntriesWidth];

  // Abort wins over enable in one write, and enable is refused while aborting
  assign abort_start = write_ctrl && write_data_i[QCtrlAbortBit] && !aborting_q;
  assign enable_set = write_ctrl && !write_data_i[QCtrlAbortBit] &&
      write_data_i[QCtrlEnableBit] && !aborting_q;
  assign enable_clear = write_ctrl && (write_data_i[QCtrlAbortBit] ||
      !write_data_i[QCtrlEnableBit]);
  assign stop_fetching = abort_start || (enable_clear && enable_q) || (finish_i && finish_halt_i);

  // The acknowledgement waits for the fetch in flight and the running job's record
  assign abort_done = aborting_q && !fetching_q && !running_i;

  // Configuration and ring pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      lg_entries_q <= lg_t'(LgEntriesMin);
      head_q <= '0;
      tail_q <= '0;
      enable_q <= 1'b0;
      weight_q <= '0;
      coal_count_q <= '0;
      coal_timeout_q <= '0;
      halted_q <= 1'b0;
      aborting_q <= 1'b0;
    end else begin
      if (write_base_lo && config_open) begin
        base_q[BaseLoAddrWidth-1:0] <= write_data_i[BaseLoAddrShift+:BaseLoAddrWidth];
      end
      if (write_base_hi && config_open) begin
        base_q[BaseWidth-1:BaseLoAddrWidth] <= write_data_i[BaseWidth-BaseLoAddrWidth-1:0];
      end
      if (write_coal) begin
        coal_count_q   <= write_data_i[QCoalCountShift+:QCoalCountWidth];
        coal_timeout_q <= write_data_i[QCoalTimeoutShift+:QCoalTimeoutWidth];
      end

      // A size write restarts the ring, a tail write is masked to the ring
      if (write_size && config_open) begin
        lg_entries_q <= lg_written;
        head_q <= '0;
        tail_q <= '0;
      end else begin
        if (dispatch_i) head_q <= head_next;
        if (write_tail) tail_q <= tail_next;
      end

      if (write_ctrl) weight_q <= write_data_i[QCtrlWeightShift+:QCtrlWeightWidth];
      if (enable_set) begin
        enable_q <= 1'b1;
        halted_q <= 1'b0;
      end
      if (enable_clear) enable_q <= 1'b0;
      if (finish_i && finish_halt_i) begin
        enable_q <= 1'b0;
        halted_q <= 1'b1;
      end

      if (abort_start) aborting_q <= 1'b1;
      else if (abort_done) aborting_q <= 1'b0;
    end
  end

  // Descriptor buffer and fetch bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetching_q <= 1'b0;
      discard_q <= 1'b0;
      entry_valid_q <= 1'b0;
      entry_error_q <= 1'b0;
      entry_reserved_q <= 1'b0;
    end else begin
      if (fetch_grant_i) fetching_q <= 1'b1;
      else if (fetch_rsp_valid_i) fetching_q <= 1'b0;

      if (stop_fetching && ((fetching_q && !fetch_rsp_valid_i) || fetch_grant_i)) discard_q <= 1'b1;
      else if (fetch_rsp_valid_i) discard_q <= 1'b0;

      if (stop_fetching || dispatch_i) begin
        entry_valid_q <= 1'b0;
      end else if (fetch_rsp_valid_i && !discard_q) begin
        entry_valid_q <= 1'b1;
        entry_error_q <= fetch_rsp_error_i;
        entry_reserved_q <= |fetch_rsp_desc_i.reserved;
      end
    end
  end

  // The descriptor body is data, qualified by entry_valid_q
  always_ff @(posedge clk_i) begin
    if (fetch_rsp_valid_i && !discard_q) entry_body_q <= fetch_rsp_desc_i[EntryBodyBits-1:0];
  end

  // Slot address one cycle behind head and base, with the fetch held while it catches up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_addr_q  <= '0;
      slot_stale_q <= 1'b1;
    end else begin
      slot_addr_q  <= {base_q + base_t'(head_q), BaseLoAddrShift'(0)};
      slot_stale_q <= dispatch_i || write_size || write_base_lo || write_base_hi;
    end
  end

  assign fetch_need_o = enable_q && fetch_allowed_i && !entry_valid_q && !fetching_q &&
      !slot_stale_q && (head_q != tail_q);
  assign fetch_addr_o = slot_addr_q;
  assign fetch_slot_o = head_q;

  // Interrupt causes and coalescing
  ev_csr_coal u_coal (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .count_i     (coal_count_q),
      .timeout_i   (coal_timeout_q),
      .completion_i(completion_i),
      .tick_i      (tick_i),
      .flush_i     (flush_i),
      .raise_o     (coal_raise),
      .pending_o   (coal_pending)
  );

  assign irq_causes = {global_error_i, irq_sticky_q};

  // Hardware sets win over a W1C in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_sticky_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      if (write_irq_status) irq_sticky_q <= irq_sticky_q & ~write_data_i[IrqGlobalErrorBit-1:0];
      if (coal_raise) irq_sticky_q[IrqCompletionBit] <= 1'b1;
      if (finish_i && finish_halt_i) irq_sticky_q[IrqHaltedBit] <= 1'b1;
      if (abort_done) irq_sticky_q[IrqAbortDoneBit] <= 1'b1;
      if (write_irq_enable) irq_enable_q <= write_data_i[IrqCauses-1:0];
      irq_q <= |(irq_causes & irq_enable_q);
    end
  end

  // Read word at the requested offset, registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
    end else begin
      read_data_q <= '0;
      case (32'(read_offset_i))
        QRegBaseLo: read_data_q[BaseLoAddrShift+:BaseLoAddrWidth] <= base_q[BaseLoAddrWidth-1:0];
        QRegBaseHi:
        read_data_q[BaseWidth-BaseLoAddrWidth-1:0] <= base_q[BaseWidth-1:BaseLoAddrWidth];
        QRegSize: read_data_q[SizeLgEntriesShift+:SizeLgEntriesWidth] <= lg_entries_q;
        QRegTail: read_data_q[SlotWidth-1:0] <= tail_q;
        QRegHead: read_data_q[SlotWidth-1:0] <= head_q;
        QRegCtrl: begin
          read_data_q[QCtrlEnableBit] <= enable_q;
          read_data_q[QCtrlWeightShift+:QCtrlWeightWidth] <= weight_q;
        end
        QRegStatus: begin
          read_data_q[QStatusEnabledBit] <= enable_q;
          read_data_q[QStatusAbortingBit] <= aborting_q;
          read_data_q[QStatusHaltedBit] <= halted_q;
          read_data_q[QStatusFetchingBit] <= fetching_q;
          read_data_q[QStatusPrefetchedBit] <= entry_valid_q;
          read_data_q[QStatusRunningBit] <= running_i;
        end
        QRegCoal: begin
          read_data_q[QCoalCountShift+:QCoalCountWidth] <= coal_count_q;
          read_data_q[QCoalTimeoutShift+:QCoalTimeoutWidth] <= coal_timeout_q;
        end
        QRegIrqStatus: read_data_q[IrqCauses-1:0] <= irq_causes;
        QRegIrqEnable: read_data_q[IrqCauses-1:0] <= irq_enable_q;
        QRegPending: read_data_q[PendingWidth-1:0] <= coal_pending;
        default: read_data_q <= '0;
      endcase
    end
  end

  assign read_data_o = read_data_q;
  // A tail written back to the head leaves the prefetched entry in place. It waits,
  // unchanged, until the tail moves past the head again.
  assign candidate_o = enable_q && entry_valid_q && (head_q != tail_q);
  assign entry_o = {
    {($bits(fetch_rsp_desc_i.reserved) - 1) {1'b0}}, entry_reserved_q, entry_body_q
  };
  assign entry_error_o = entry_error_q;
  assign head_o = head_q;
  assign weight_o = weight_q;
  assign aborting_o = aborting_q;
  assign runnable_o = enable_q && (head_q != tail_q);
  assign fetching_o = fetching_q;
  assign irq_o = irq_q;

  // Assertions
`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  head_in_ring_a : assert property ((head_q & ~index_mask) == '0);
  tail_in_ring_a : assert property ((tail_q & ~index_mask) == '0);
  rsp_expected_a : assert property (fetch_rsp_valid_i |-> fetching_q);
  rsp_for_head_a : assert property (fetch_rsp_valid_i && !discard_q
      |-> fetch_rsp_slot_i == ev_pkg::RingIndexWidth'(head_q));
  one_fetch_a : assert property (fetch_grant_i |-> fetch_need_o && !fetching_q);
  dispatch_from_entry_a : assert property (dispatch_i |-> candidate_o);
  not_past_tail_a : assert property (dispatch_i |-> head_q != tail_q);
  head_not_passed_a : assert property (dispatch_i |=> tail_q != $past(head_q));
  entry_excludes_fetch_a : assert property (entry_valid_q |-> !fetching_q);
  entry_only_enabled_a : assert property (entry_valid_q |-> enable_q);
  aborting_disabled_a : assert property (aborting_q |-> !enable_q);
  abort_fetch_dropped_a : assert property (aborting_q && fetching_q |-> discard_q);
  finish_while_running_a : assert property (finish_i |-> running_i);
  // verilog_format: on
`endif

endmodule
