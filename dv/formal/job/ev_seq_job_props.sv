// Stop and halt of ev_wdma against the job's own, and the FAILED status, at ev_seq_job's ports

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

    input logic load_done_valid_i,
    input logic load_error_i,
    input logic read_fail_valid_i,
    input logic write_done_valid_i,
    input logic write_error_i,
    input logic write_fail_valid_i,
    input logic run_o,
    input logic engine_offering_i,
    input logic engine_fail_i,
    input logic status_send_o
);

  logic load_error;
  logic write_error;
  logic dispatch;
  logic record_taken;

  assign load_error = read_fail_valid_i || (load_done_valid_i && load_error_i);
  assign write_error = write_fail_valid_i || (write_done_valid_i && write_error_i);
  assign dispatch = job_valid_i && job_ready_o;
  assign record_taken = job_end_valid_o && job_end_ready_i;

  // A failed check is the job's stop when no error response or abort comes in the same
  // cycle. The interface leaves the order free for such a tie, and we take the design's
  // choice, which gives the error or the abort.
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

  // Abort or read error in the stop or the drain, the cycle after it, and the cycles of
  // the stop and drain before it
  logic cut;
  logic cut_q;
  logic cut_next_q;
  logic held_q;

  assign cut = (in_stop || in_drain) && (job_abort_i || load_error);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q <= 1'b0;
      cut_next_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      if (!failed_q) cut_q <= 1'b0;
      else if (cut) cut_q <= 1'b1;
      cut_next_q <= cut;
      held_q <= in_stop || in_drain;
    end
  end

  // Status and error index of the previous cycle, and the stop that made it FAILED
  ev_pkg::cpl_status_e                               status_q;
  logic                [ev_pkg::ShardIndexWidth-1:0] error_index_q;
  logic                                              check_stop_q;

  always_ff @(posedge clk_i) begin
    status_q <= job_end_status_o;
    error_index_q <= job_end_error_index_o;
  end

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

  // P2: in a FAILED job no stop pulse reaches ev_wdma, and its halt is low until the
  // cycle after an abort or read error in the stop or drain, high from then to the end of
  // the drain, and low again from the second cycle after the drain
  logic write_no_stop;
  logic write_halt_late;
  logic write_halt_cut;
  logic write_halt_released;

  assign write_no_stop = !(failed_q && write_stop_o);
  assign write_halt_late = !(failed_q && !cut_q && write_halt_o);
  assign write_halt_cut = !(cut_next_q || (cut_q && (in_stop || in_drain))) || write_halt_o;
  assign write_halt_released = !(failed_q && !in_stop && !in_drain && !held_q && write_halt_o);

  // The drain of a FAILED job opens with the stop pulse, which ev_rdma still gets
  logic drain_opened;

  assign drain_opened = !(failed_q && halt_q && !job_halt_o) || job_stop_o;

  // P3: FAILED is the outcome exactly when the job stopped on its check, and an abort or
  // error after that changes neither the status nor the error index
  logic status_failed;
  logic status_kept;

  assign status_failed = (job_end_status_o == ev_pkg::CplFailed) == outcome_failed_q;
  assign status_kept = !(failed_q && !check_stop_q) ||
      (job_end_status_o == status_q && job_end_error_index_o == error_index_q);

  // verilog_format: off
`ifdef FORMAL
  logic formal_started = 1'b0;
  always_ff @(posedge clk_i) formal_started <= 1'b1;
  always_comb if (!formal_started) assume (!rst_ni);

  load_in_job_m : assume property (@(posedge clk_i) disable iff (!rst_ni) load_in_job);
  write_in_job_m : assume property (@(posedge clk_i) disable iff (!rst_ni) write_in_job);
  offer_in_run_m : assume property (@(posedge clk_i) disable iff (!rst_ni) offer_in_run);

  write_same_a : assert property (@(posedge clk_i) disable iff (!rst_ni) write_same);
  write_no_stop_a : assert property (@(posedge clk_i) disable iff (!rst_ni) write_no_stop);
  write_halt_late_a : assert property (@(posedge clk_i) disable iff (!rst_ni) write_halt_late);
  write_halt_cut_a : assert property (@(posedge clk_i) disable iff (!rst_ni) write_halt_cut);
  write_halt_released_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) write_halt_released);
  drain_opened_a : assert property (@(posedge clk_i) disable iff (!rst_ni) drain_opened);
  status_failed_a : assert property (@(posedge clk_i) disable iff (!rst_ni) status_failed);
  status_kept_a : assert property (@(posedge clk_i) disable iff (!rst_ni) status_kept);

  abort_drain_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                  cut_next_q && in_drain && job_abort_i && write_halt_o);
  read_error_stop_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                      in_stop && read_fail_valid_i && !job_abort_i);
  write_error_drain_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                        in_drain && write_fail_valid_i && !cut_q);
  failed_status_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                    failed_q && status_send_o && !write_halt_o);
  // The halt of a cut is still high in the first cycle of the status array
  cut_status_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                 failed_q && status_send_o && write_halt_o);
  failed_record_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                    failed_q && cut_q && record_taken);
`else
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  load_in_job_a : assert property (load_in_job);
  write_in_job_a : assert property (write_in_job);
  offer_in_run_a : assert property (offer_in_run);

  write_same_a : assert property (write_same);
  write_no_stop_a : assert property (write_no_stop);
  write_halt_late_a : assert property (write_halt_late);
  write_halt_cut_a : assert property (write_halt_cut);
  write_halt_released_a : assert property (write_halt_released);
  drain_opened_a : assert property (drain_opened);
  status_failed_a : assert property (status_failed);
  status_kept_a : assert property (status_kept);
`endif
  // verilog_format: on

endmodule
