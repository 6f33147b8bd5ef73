// Stop and halt of ev_wdma against the job's own, and the status of a FAILED job, at ev_seq_job's ports

module ev_seq_job_props (
    input logic clk_i,
    input logic rst_ni,

    input logic                                              job_valid_i,
    input logic                                              job_ready_o,
    input logic                                              job_end_valid_o,
    input logic                                              job_end_ready_i,
    input ev_pkg::cpl_status_e                               job_end_status_o,
    input logic                [ev_pkg::ShardIndexWidth-1:0] job_end_error_index_o,
    input logic                                              job_abort_i,

    input logic job_start_o,
    input logic job_stop_o,
    input logic job_halt_o,
    input logic write_stop_o,
    input logic write_halt_o,

    input logic                               load_done_valid_i,
    input logic                               load_error_i,
    input logic [ev_pkg::ShardIndexWidth-1:0] load_error_index_i,
    input logic                               read_fail_valid_i,
    input logic [ev_pkg::ShardIndexWidth-1:0] read_fail_index_i,
    input logic                               write_done_valid_i,
    input logic                               write_error_i,
    input logic [ev_pkg::ShardIndexWidth-1:0] write_error_index_i,
    input logic                               write_fail_valid_i,
    input logic [ev_pkg::ShardIndexWidth-1:0] write_fail_index_i,
    input logic                               run_o,
    input logic                               engine_offering_i,
    input logic                               engine_fail_i,
    input logic                               engine_busy_i,
    input logic                               passes_idle_i,
    input logic                               rdma_idle_i,
    input logic                               wdma_idle_i,

    input logic                                                record_valid_o,
    input logic                  [ev_pkg::ShardIndexWidth-1:0] record_index_o,
    input ev_pkg::shard_status_e                               record_code_o,
    input logic                                                status_send_o
);

  logic load_error;
  logic write_error;
  logic dispatch;
  logic record_taken;

  assign load_error = read_fail_valid_i || (load_done_valid_i && load_error_i);
  assign write_error = write_fail_valid_i || (write_done_valid_i && write_error_i);
  assign dispatch = job_valid_i && job_ready_o;
  assign record_taken = job_end_valid_o && job_end_ready_i;

  // Outcome of an abort or error as ev_seq_job takes it. A read error wins a tie with a
  // write error and both win over an abort. The interface leaves that order free, and we
  // take the design's. The fail event carries its index, and a done with an error the
  // index beside it. The pointer-list and new-data codes of a read error name no shard,
  // so they get no mark.
  ev_pkg::cpl_status_e                               event_status;
  logic                [ev_pkg::ShardIndexWidth-1:0] event_index;
  logic                                              event_shard;

  always_comb begin
    if (load_error) begin
      event_status = ev_pkg::CplReadError;
      event_index  = read_fail_valid_i ? read_fail_index_i : load_error_index_i;
      event_shard  = event_index != ev_pkg::PtrListError && event_index != ev_pkg::DeltaDataError;
    end else if (write_error) begin
      event_status = ev_pkg::CplWriteError;
      event_index  = write_fail_valid_i ? write_fail_index_i : write_error_index_i;
      event_shard  = 1'b1;
    end else begin
      event_status = ev_pkg::CplAborted;
      event_index  = ev_pkg::NoShard;
      event_shard  = 1'b0;
    end
  end

  // A failed check is the job's stop only when no error response or abort comes in the
  // same cycle, since those win the tie
  logic check_stop;

  assign check_stop = run_o && engine_fail_i && !load_error && !write_error && !job_abort_i;

  // FAILED job from the cycle after its stop until its record is taken, and its
  // outcome until the next dispatch
  logic failed_q;
  logic outcome_failed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q <= 1'b0;
      outcome_failed_q <= 1'b0;
    end else begin
      if (check_stop) failed_q <= 1'b1;
      else if (record_taken) failed_q <= 1'b0;
      if (check_stop) outcome_failed_q <= 1'b1;
      else if (dispatch) outcome_failed_q <= 1'b0;
    end
  end

  // Phases of the FAILED job: the stop (job_halt_o), then the drain, which starts with the
  // stop pulse and lasts until the status array is sent or the record is offered
  logic drained_q;
  logic in_stop;
  logic in_drain;
  logic halt_q;

  assign in_stop  = failed_q && job_halt_o;
  assign in_drain = failed_q && !job_halt_o && !drained_q && !status_send_o && !job_end_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= 1'b0;
      halt_q <= 1'b0;
    end else begin
      halt_q <= job_halt_o;
      if (!failed_q) drained_q <= 1'b0;
      else if (status_send_o || job_end_valid_o) drained_q <= 1'b1;
    end
  end

  // First abort or error in the stop or the drain, with its outcome kept until the next
  // dispatch, and whether the cycle before was in the stop or the drain
  logic                                              cut;
  logic                                              cut_q;
  ev_pkg::cpl_status_e                               cut_status_q;
  logic                [ev_pkg::ShardIndexWidth-1:0] cut_index_q;
  logic                                              held_q;

  // The last cycle of the drain has every response collected, so an abort there keeps
  // FAILED and its status array
  logic                                              drain_last;

  assign drain_last = !job_stop_o && passes_idle_i && !engine_busy_i && rdma_idle_i && wdma_idle_i;
  assign cut = (in_stop || (in_drain && !drain_last)) && !cut_q &&
      (load_error || write_error || job_abort_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q <= 1'b0;
      cut_status_q <= ev_pkg::CplOk;
      cut_index_q <= ev_pkg::NoShard;
      held_q <= 1'b0;
    end else begin
      if (dispatch) cut_q <= 1'b0;
      else if (cut) cut_q <= 1'b1;
      if (cut) begin
        cut_status_q <= event_status;
        cut_index_q  <= event_index;
      end
      held_q <= in_stop || in_drain;
    end
  end

  // Error index of the previous cycle, and the stop that made the job FAILED
  logic [ev_pkg::ShardIndexWidth-1:0] error_index_q;
  logic                               check_stop_q;

  always_ff @(posedge clk_i) error_index_q <= job_end_error_index_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) check_stop_q <= 1'b0;
    else check_stop_q <= check_stop;
  end

  // Neighbours, assumed for the cover only, so that its traces are ones the engine can
  // produce: ev_rdma answers only the job's own loads, which start after job_start_o,
  // ev_wdma only the runner's writes and the status array, and the runners offer
  // commands only while they run or in the stop. Every check holds without them.
  logic loads_q;
  logic writes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loads_q  <= 1'b0;
      writes_q <= 1'b0;
    end else begin
      if (job_start_o) loads_q <= 1'b1;
      else if (job_end_valid_o) loads_q <= 1'b0;
      if (run_o || status_send_o) writes_q <= 1'b1;
      else if (job_end_valid_o) writes_q <= 1'b0;
    end
  end

  logic load_in_job;
  logic write_in_job;
  logic offer_in_run;

  assign load_in_job = !(load_done_valid_i || read_fail_valid_i) || (loads_q && !job_end_valid_o);
  assign write_in_job = !(write_done_valid_i || write_fail_valid_i) ||
      (writes_q && !job_end_valid_o);
  assign offer_in_run = !engine_offering_i || run_o || job_halt_o;

  // P1: ev_wdma sees the job's stop and halt outside a FAILED job
  logic write_same;

  assign write_same = failed_q || (write_halt_o == job_halt_o && write_stop_o == job_stop_o);

  // P2: in a FAILED job the halt of ev_wdma is high exactly from the cycle after the cut
  // to the cycle after the drain, and the stop pulse reaches ev_wdma only after a cut in
  // the stop. Without a cut both stay low.
  logic write_halt_cut;
  logic write_stop_cut;

  assign write_halt_cut = !failed_q || (write_halt_o == (cut_q && held_q));
  assign write_stop_cut = !failed_q || (write_stop_o == (job_stop_o && cut_q));

  // The drain of a FAILED job opens with the stop pulse, which ev_rdma still gets
  logic drain_opened;

  assign drain_opened = !(failed_q && halt_q && !job_halt_o) || job_stop_o;

  // P3: FAILED is the outcome exactly when the job stopped on its check and saw no cut,
  // and its error index does not move. After a cut the outcome is the cut's, with its
  // index, whatever comes later.
  logic status_failed;
  logic failed_kept;
  logic status_cut;

  assign status_failed = (job_end_status_o == ev_pkg::CplFailed) == (outcome_failed_q && !cut_q);
  assign failed_kept = !(outcome_failed_q && !cut_q && !check_stop_q) ||
      job_end_error_index_o == error_index_q;
  assign status_cut = !(outcome_failed_q && cut_q) ||
      (job_end_status_o == cut_status_q && job_end_error_index_o == cut_index_q);

  // P4: the status-array mark of a FAILED job is the cut's, for a shard that a read or
  // write error names, and there is no other
  ev_pkg::shard_status_e event_code;
  logic                  record_cut;

  assign event_code = (event_status == ev_pkg::CplReadError) ?
      ev_pkg::ShardReadError : ev_pkg::ShardWriteError;
  assign record_cut = !outcome_failed_q ||
      (record_valid_o == (cut && event_shard)) &&
      (!record_valid_o || (record_index_o == event_index && record_code_o == event_code));

  // P5: the status array follows OK, MISMATCH, FAILED, WRITE_ERROR and a READ_ERROR other
  // than on the pointer list, and no other outcome. It runs as a task of its own, so that
  // the other checks give their result apart from it.
  logic status_array;

  assign status_array = !status_send_o ||
      job_end_status_o inside {ev_pkg::CplOk, ev_pkg::CplMismatch, ev_pkg::CplFailed,
                               ev_pkg::CplWriteError} ||
      (job_end_status_o == ev_pkg::CplReadError && job_end_error_index_o != ev_pkg::PtrListError);

  // verilog_format: off
`ifdef FORMAL
  logic formal_started = 1'b0;
  always_ff @(posedge clk_i) formal_started <= 1'b1;
  always_comb if (!formal_started) assume (!rst_ni);

  load_in_job_m : assume property (@(posedge clk_i) disable iff (!rst_ni) load_in_job);
  write_in_job_m : assume property (@(posedge clk_i) disable iff (!rst_ni) write_in_job);
  offer_in_run_m : assume property (@(posedge clk_i) disable iff (!rst_ni) offer_in_run);

  write_same_a : assert property (@(posedge clk_i) disable iff (!rst_ni) write_same);
  write_halt_cut_a : assert property (@(posedge clk_i) disable iff (!rst_ni) write_halt_cut);
  write_stop_cut_a : assert property (@(posedge clk_i) disable iff (!rst_ni) write_stop_cut);
  drain_opened_a : assert property (@(posedge clk_i) disable iff (!rst_ni) drain_opened);
  status_failed_a : assert property (@(posedge clk_i) disable iff (!rst_ni) status_failed);
  failed_kept_a : assert property (@(posedge clk_i) disable iff (!rst_ni) failed_kept);
  status_cut_a : assert property (@(posedge clk_i) disable iff (!rst_ni) status_cut);
  record_cut_a : assert property (@(posedge clk_i) disable iff (!rst_ni) record_cut);
  status_array_a : assert property (@(posedge clk_i) disable iff (!rst_ni) status_array);

  // One cut of each kind, with the halt in the next cycle and the outcome the cut's
  abort_cut_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                in_drain && cut_q && write_halt_o &&
                                job_end_status_o == ev_pkg::CplAborted);
  read_cut_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                               cut && read_fail_valid_i && in_drain && record_valid_o &&
                               record_code_o == ev_pkg::ShardReadError);
  write_cut_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                cut && write_fail_valid_i && in_drain && record_valid_o &&
                                record_code_o == ev_pkg::ShardWriteError);
  abort_drain_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                  cut_q && in_drain && job_abort_i && write_halt_o);
  read_error_stop_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                      cut && in_stop && read_fail_valid_i && !job_abort_i);
  write_error_drain_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                        cut && in_drain && write_fail_valid_i);
  // A cut in the stop lets the stop pulse through to ev_wdma
  stop_after_cut_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                     failed_q && write_stop_o);
  // A second event after the cut, which changes nothing
  second_event_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                   cut_q && in_drain && write_fail_valid_i &&
                                   job_end_status_o == ev_pkg::CplReadError);
  failed_status_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                    failed_q && status_send_o && !write_halt_o);
  // The halt of a cut is still high in the first cycle of the status array
  cut_status_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                 failed_q && status_send_o && write_halt_o);
  failed_record_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                    failed_q && !cut_q && record_taken);
  cut_record_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                 failed_q && cut_q && record_taken);
`else
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  load_in_job_a : assert property (load_in_job);
  write_in_job_a : assert property (write_in_job);
  offer_in_run_a : assert property (offer_in_run);

  write_same_a : assert property (write_same);
  write_halt_cut_a : assert property (write_halt_cut);
  write_stop_cut_a : assert property (write_stop_cut);
  drain_opened_a : assert property (drain_opened);
  status_failed_a : assert property (status_failed);
  failed_kept_a : assert property (failed_kept);
  status_cut_a : assert property (status_cut);
  record_cut_a : assert property (record_cut);
  status_array_a : assert property (status_array);
`endif
  // verilog_format: on

endmodule
