// Job scheduler and completion ring.
// It picks a queue by weighted round-robin, offers its descriptor to ev_seq, waits
// for the job's end, and writes the completion record through ev_wdma. The job side
// and the record side run apart: once a job has ended and its record has been
// formed, the next job can be dispatched while the record is still being written.
// Records go out one at a time, so the producer index still moves in dispatch order.

module ev_csr_sched #(
    parameter int unsigned NumQueues = 8,
    parameter type job_t = ev_pkg::job_t,
    parameter type job_end_t = ev_pkg::job_end_t,
    parameter type cpl_req_t = ev_pkg::cpl_write_req_t,
    parameter type cpl_rsp_t = ev_pkg::cpl_write_rsp_t,
    localparam int unsigned QueueWidth = $clog2(NumQueues),
    localparam int unsigned SlotWidth = ev_csr_regs_pkg::SlotWidth,
    localparam int unsigned WeightWidth = ev_csr_regs_pkg::QCtrlWeightWidth,
    localparam int unsigned LgWidth = ev_csr_regs_pkg::SizeLgEntriesWidth,
    localparam int unsigned BaseWidth = ev_pkg::HostAddrWidth - ev_csr_regs_pkg::BaseLoAddrShift
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Queues
    input  logic                                           dispatch_allowed_i,
    input  logic          [NumQueues-1:0]                  candidate_i,
    input  logic          [NumQueues-1:0][WeightWidth-1:0] weight_i,
    input  ev_pkg::desc_t [NumQueues-1:0]                  entry_i,
    input  logic          [NumQueues-1:0]                  entry_error_i,
    input  logic          [NumQueues-1:0][  SlotWidth-1:0] head_i,
    input  logic          [NumQueues-1:0]                  aborting_i,
    output logic          [NumQueues-1:0]                  dispatch_o,
    output logic          [NumQueues-1:0]                  running_o,
    output logic          [NumQueues-1:0]                  finish_o,
    output logic                                           finish_halt_o,
    output logic          [NumQueues-1:0]                  completion_o,

    // Completion ring
    input  logic [BaseWidth-1:0] cq_base_i,
    input  logic [  LgWidth-1:0] cq_lg_i,
    input  logic [SlotWidth-1:0] cq_cons_i,
    input  logic                 cq_reset_i,
    output logic [SlotWidth-1:0] cq_prod_o,
    output logic                 cq_phase_o,
    output logic                 cq_room_o,

    // Global halt request
    output logic                                        halt_o,
    output logic [ev_csr_regs_pkg::ErrorCauseWidth-1:0] halt_cause_o,
    output logic [                      QueueWidth-1:0] halt_queue_o,
    output logic [          ev_pkg::RingIndexWidth-1:0] halt_ring_index_o,

    // ev_seq
    output job_t     job_o,
    output logic     job_valid_o,
    input  logic     job_ready_i,
    output logic     job_abort_o,
    input  job_end_t job_end_i,
    input  logic     job_end_valid_i,
    output logic     job_end_ready_o,

    // ev_wdma
    output cpl_req_t cpl_req_o,
    output logic     cpl_req_valid_o,
    input  logic     cpl_req_ready_i,
    input  cpl_rsp_t cpl_rsp_i,
    input  logic     cpl_rsp_valid_i,
    output logic     cpl_rsp_ready_o,

    output logic busy_o
);

  import ev_csr_regs_pkg::*;

  localparam int unsigned RecordShift = $clog2(ev_pkg::CplBytes);

  typedef logic [QueueWidth-1:0] queue_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [WeightWidth-1:0] credit_t;

  // What the record needs from the job's end
  typedef struct packed {
    ev_pkg::cpl_status_e                status;
    logic [ev_pkg::ShardIndexWidth-1:0] bad_count;
    logic [ev_pkg::ShardIndexWidth-1:0] error_index;
    logic [7:0]                         solves;
    logic                               data_written;
    logic                               unlocated;
    logic                               status_write_error;
  } result_t;

  typedef enum logic [1:0] {
    JobIdle,
    JobOffer,
    JobRun,
    JobEnded
  } job_state_e;

  typedef enum logic [1:0] {
    RecordIdle,
    RecordAddr,
    RecordOffer,
    RecordWait
  } record_state_e;

  // Job side: the dispatched job until its record has been formed
  job_state_e job_state_q;
  queue_t last_q;
  credit_t credit_q;
  queue_t active_q;
  slot_t active_slot_q;
  logic active_fetch_error_q;
  logic [ev_pkg::TagWidth-1:0] active_tag_q;
  job_t job_q;
  result_t end_q;

  // Record side: the record being written and what its response triggers
  record_state_e record_state_q;
  queue_t record_queue_q;
  slot_t record_slot_q;
  logic record_fetch_error_q;
  logic record_status_error_q;
  cpl_req_t cpl_q;
  slot_t prod_q;
  logic phase_q;
  logic [NumQueues-1:0] completion_q;

  slot_t cq_mask;
  slot_t prod_next;
  slot_t prod_after;
  logic record_busy;
  logic room;
  logic keep;
  queue_t rotate_pick;
  logic any_candidate;
  queue_t pick;
  logic overlap_ok;
  logic dispatch;
  logic record_start;
  logic record_form;
  logic record_done;
  logic record_error;

  // Completion ring room, with one slot always left empty. A record still being
  // written holds the slot at CQ_PROD, so the next job needs the one after it.
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < SlotWidth; bit_index++) begin
      cq_mask[bit_index] = bit_index < 32'(cq_lg_i);
    end
  end

  assign record_busy = record_state_q != RecordIdle;
  assign prod_next = (prod_q + 1'b1) & cq_mask;
  assign prod_after = (prod_q + slot_t'(2)) & cq_mask;
  assign room = (prod_next != cq_cons_i) && (!record_busy || prod_after != cq_cons_i);

  // Weighted round-robin: stay while credit lasts, then the next candidate after the
  // last queue, the last queue itself coming last
  always_comb begin
    rotate_pick   = last_q;
    any_candidate = 1'b0;
    for (int unsigned step = 1; step <= NumQueues; step++) begin
      queue_t candidate;
      candidate = last_q + queue_t'(step);
      if (!any_candidate && candidate_i[candidate]) begin
        rotate_pick   = candidate;
        any_candidate = 1'b1;
      end
    end
  end

  assign keep = candidate_i[last_q] && (credit_q != '0);
  assign pick = keep ? last_q : rotate_pick;

  // A fetch-error record or a record that will raise the global halt is never
  // overlapped, so its queue halt or the global halt lands before the next dispatch
  assign overlap_ok = !record_busy ||
      (!record_fetch_error_q && !record_status_error_q && !entry_error_i[pick]);
  assign dispatch = (job_state_q == JobIdle) && dispatch_allowed_i && room && any_candidate &&
      overlap_ok;

  // The record side takes a job in the cycle that it ends (or that a fetch error is
  // dispatched), so the record is formed in the next cycle as the job side's state lands
  assign record_start = (job_state_q == JobEnded) ||
      ((job_state_q == JobRun) && job_end_valid_i) ||
      (dispatch && entry_error_i[pick]);
  assign record_form = (record_state_q == RecordAddr);
  assign record_done = (record_state_q == RecordWait) && cpl_rsp_valid_i;
  assign record_error = record_done && cpl_rsp_i.error;

  // Job side
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state_q <= JobIdle;
      last_q <= queue_t'(NumQueues - 1);
      credit_q <= '0;
      active_q <= '0;
      active_slot_q <= '0;
      active_fetch_error_q <= 1'b0;
      active_tag_q <= '0;
      job_q <= '0;
      end_q <= '0;
    end else begin
      unique case (job_state_q)
        JobIdle: begin
          if (dispatch) begin
            if (keep) begin
              credit_q <= credit_q - 1'b1;
            end else begin
              last_q   <= pick;
              credit_q <= weight_i[pick];
            end
            active_q <= pick;
            active_slot_q <= head_i[pick];
            active_fetch_error_q <= entry_error_i[pick];
            active_tag_q <= entry_i[pick].tag;
            job_q <= '0;
            job_q.desc <= entry_i[pick];
            job_q.queue <= pick;
            job_q.ring_index <= ev_pkg::RingIndexWidth'(head_i[pick]);
            end_q <= '0;
            job_state_q <= entry_error_i[pick] ? JobEnded : JobOffer;
          end
        end
        JobOffer: begin
          if (job_ready_i) job_state_q <= JobRun;
        end
        JobRun: begin
          if (job_end_valid_i) begin
            end_q.status <= job_end_i.status;
            end_q.bad_count <= job_end_i.bad_count;
            end_q.error_index <= job_end_i.error_index;
            end_q.solves <= job_end_i.solves;
            end_q.data_written <= job_end_i.data_written;
            end_q.unlocated <= job_end_i.unlocated;
            end_q.status_write_error <= job_end_i.status_write_error;
            job_state_q <= JobEnded;
          end
        end
        JobEnded: begin
          if (record_form) job_state_q <= JobIdle;
        end
        default: job_state_q <= JobIdle;
      endcase
    end
  end

  // Record side: the record is formed from the ended job, which frees the job side
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_state_q <= RecordIdle;
      record_queue_q <= '0;
      record_slot_q <= '0;
      record_fetch_error_q <= 1'b0;
      record_status_error_q <= 1'b0;
      cpl_q <= '0;
    end else begin
      unique case (record_state_q)
        RecordIdle: begin
          if (record_start) record_state_q <= RecordAddr;
        end
        RecordAddr: begin
          record_queue_q <= active_q;
          record_slot_q <= active_slot_q;
          record_fetch_error_q <= active_fetch_error_q;
          record_status_error_q <= !active_fetch_error_q && end_q.status_write_error;
          cpl_q.addr <= {cq_base_i, BaseLoAddrShift'(0)} +
              (ev_pkg::HostAddrWidth'(prod_q) << RecordShift);
          cpl_q.record <= '0;
          cpl_q.record.tag <= active_fetch_error_q ? '0 : active_tag_q;
          cpl_q.record.ring_index <= ev_pkg::RingIndexWidth'(active_slot_q);
          cpl_q.record.queue <= 8'(active_q);
          cpl_q.record.error_index <= ev_pkg::NoShard;
          cpl_q.record.flags[ev_pkg::CplFlagPhase] <= phase_q;
          if (active_fetch_error_q) begin
            cpl_q.record.status <= ev_pkg::CplFetchError;
          end else begin
            cpl_q.record.status <= end_q.status;
            cpl_q.record.bad_count <= end_q.bad_count;
            cpl_q.record.error_index <= end_q.error_index;
            cpl_q.record.solves <= end_q.solves;
            cpl_q.record.flags[ev_pkg::CplFlagDataWritten] <= end_q.data_written;
            cpl_q.record.flags[ev_pkg::CplFlagUnlocated] <= end_q.unlocated;
          end
          record_state_q <= RecordOffer;
        end
        RecordOffer: begin
          if (cpl_req_ready_i) record_state_q <= RecordWait;
        end
        RecordWait: begin
          if (cpl_rsp_valid_i) record_state_q <= RecordIdle;
        end
        default: record_state_q <= RecordIdle;
      endcase
    end
  end

  // Producer index and phase move on the record's write response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_q <= '0;
      phase_q <= 1'b1;
      completion_q <= '0;
    end else begin
      completion_q <= '0;
      if (cq_reset_i) begin
        prod_q  <= '0;
        phase_q <= 1'b1;
      end else if (record_done && !record_error) begin
        prod_q <= prod_next;
        if (prod_next == '0) phase_q <= !phase_q;
        completion_q[record_queue_q] <= 1'b1;
      end
    end
  end

  // A failed record leaves the slot free; a status-array error still gets its record
  always_comb begin
    halt_o = 1'b0;
    halt_cause_o = ErrorCauseWidth'(ErrorCauseNone);
    if (record_error) begin
      halt_o = 1'b1;
      halt_cause_o = ErrorCauseWidth'(ErrorCauseRecordWrite);
    end else if (record_done && record_status_error_q) begin
      halt_o = 1'b1;
      halt_cause_o = ErrorCauseWidth'(ErrorCauseStatusWrite);
    end
  end

  assign halt_queue_o = record_queue_q;
  assign halt_ring_index_o = ev_pkg::RingIndexWidth'(record_slot_q);

  // A queue runs from its dispatch until its record's response, on either side
  always_comb begin
    dispatch_o = '0;
    running_o = '0;
    finish_o = '0;
    dispatch_o[pick] = dispatch;
    if (job_state_q != JobIdle) running_o[active_q] = 1'b1;
    if (record_busy && record_state_q != RecordAddr) running_o[record_queue_q] = 1'b1;
    finish_o[record_queue_q] = record_done;
  end

  assign finish_halt_o = record_fetch_error_q;
  assign completion_o = completion_q;
  assign cq_prod_o = prod_q;
  assign cq_phase_o = phase_q;
  assign cq_room_o = room;

  assign job_o = job_q;
  assign job_valid_o = job_state_q == JobOffer;
  assign job_abort_o = (job_state_q == JobRun) && aborting_i[active_q];
  assign job_end_ready_o = job_state_q == JobRun;
  assign cpl_req_o = cpl_q;
  assign cpl_req_valid_o = record_state_q == RecordOffer;
  assign cpl_rsp_ready_o = record_state_q == RecordWait;
  assign busy_o = (job_state_q != JobIdle) || record_busy;

  // Assertions
`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  job_stable_a : assert property (job_valid_o && !job_ready_i |=> job_valid_o && $stable(job_o));
  cpl_stable_a : assert property (cpl_req_valid_o && !cpl_req_ready_i
      |=> cpl_req_valid_o && $stable(cpl_req_o));
  end_only_running_a : assert property (job_end_valid_i |-> job_state_q == JobRun);
  rsp_only_waiting_a : assert property (cpl_rsp_valid_i |-> record_state_q == RecordWait);
  dispatch_with_room_a : assert property (dispatch |-> room && candidate_i[pick]);
  prod_in_ring_a : assert property ((prod_q & ~cq_mask) == '0);
  cq_reset_idle_a : assert property (cq_reset_i |-> job_state_q == JobIdle && !record_busy);
  abort_only_running_a : assert property (job_abort_o |-> job_state_q == JobRun);
  end_of_active_job_a : assert property (job_end_valid_i
      |-> job_end_i.queue == active_q
      && job_end_i.ring_index == ev_pkg::RingIndexWidth'(active_slot_q)
      && job_end_i.tag == active_tag_q);
  form_from_ended_a : assert property (record_form |-> job_state_q == JobEnded);
  start_when_idle_a : assert property (record_start && !record_busy |=> record_form);
  no_overlap_after_halt_a : assert property (dispatch && record_busy
      |-> !record_fetch_error_q && !record_status_error_q && !entry_error_i[pick]);
  // verilog_format: on
`endif

endmodule
