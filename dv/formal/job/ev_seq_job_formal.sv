// ev_seq_job with every input free, and the checks of ev_wdma's stop and a FAILED job's outcome

module ev_seq_job_formal (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               job_valid_i,
    input logic                               job_end_ready_i,
    input logic                               job_abort_i,
    input logic                               decode_done_i,
    input logic                               decode_invalid_i,
    input logic                               status_en_i,
    input logic [       ev_pkg::TagWidth-1:0] tag_i,
    input logic [     ev_pkg::QueueWidth-1:0] job_queue_i,
    input logic [ ev_pkg::RingIndexWidth-1:0] ring_index_i,
    input logic [ev_pkg::ShardIndexWidth-1:0] n_i,
    input logic [                        3:0] lg_t_i,
    input logic                               decode_job_i,
    input logic                               report_bad_i,
    input logic [ev_pkg::ShardIndexWidth-1:0] bad_count_i,
    input logic                               pointers_ready_i,
    input logic                               load_done_valid_i,
    input logic                               load_error_i,
    input logic [ev_pkg::ShardIndexWidth-1:0] load_error_index_i,
    input logic                               write_done_valid_i,
    input logic                               write_error_i,
    input logic [ev_pkg::ShardIndexWidth-1:0] write_error_index_i,
    input logic                               write_fail_valid_i,
    input logic                               read_fail_valid_i,
    input logic [ev_pkg::ShardIndexWidth-1:0] read_fail_index_i,
    input logic [ev_pkg::ShardIndexWidth-1:0] write_fail_index_i,
    input logic                               engine_done_i,
    input logic                               engine_offering_i,
    input logic                               engine_fail_i,
    input logic                               engine_busy_i,
    input logic [                        7:0] solves_i,
    input logic                               mismatch_i,
    input logic                               unlocated_i,
    input logic                               passes_idle_i,
    input logic                               rdma_idle_i,
    input logic                               wdma_idle_i,
    input logic                               wdma_data_written_i
);

  // Only the kind and row count of the pointer-list command are driven
  typedef struct packed {
    ev_pkg::load_kind_e kind;
    logic [ev_pkg::ShardIndexWidth-1:0] row_count;
  } load_cmd_t;

  logic                                                job_ready;
  logic                                                job_end_valid;
  ev_pkg::job_end_t                                    job_end;
  logic                                                decode;
  logic                                                job_start;
  logic                                                job_stop;
  logic                                                job_halt;
  logic                                                write_stop;
  logic                                                write_halt;
  logic                                                pointers_valid;
  load_cmd_t                                           pointers;
  logic                                                run;
  logic                                                record_valid;
  logic                  [ev_pkg::ShardIndexWidth-1:0] record_index;
  ev_pkg::shard_status_e                               record_code;
  logic                                                status_send;
  logic                                                rebuilt;
  logic                                                idle;

  ev_seq_job #(
      .job_end_t (ev_pkg::job_end_t),
      .load_cmd_t(load_cmd_t)
  ) u_job (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .job_valid_i        (job_valid_i),
      .job_ready_o        (job_ready),
      .job_end_valid_o    (job_end_valid),
      .job_end_ready_i    (job_end_ready_i),
      .job_end_o          (job_end),
      .job_abort_i        (job_abort_i),
      .decode_o           (decode),
      .decode_done_i      (decode_done_i),
      .decode_invalid_i   (decode_invalid_i),
      .status_en_i        (status_en_i),
      .tag_i              (tag_i),
      .job_queue_i        (job_queue_i),
      .ring_index_i       (ring_index_i),
      .n_i                (n_i),
      .lg_t_i             (lg_t_i),
      .decode_job_i       (decode_job_i),
      .report_bad_i       (report_bad_i),
      .bad_count_i        (bad_count_i),
      .job_start_o        (job_start),
      .job_stop_o         (job_stop),
      .job_halt_o         (job_halt),
      .write_stop_o       (write_stop),
      .write_halt_o       (write_halt),
      .pointers_valid_o   (pointers_valid),
      .pointers_ready_i   (pointers_ready_i),
      .pointers_o         (pointers),
      .load_done_valid_i  (load_done_valid_i),
      .load_error_i       (load_error_i),
      .load_error_index_i (load_error_index_i),
      .write_done_valid_i (write_done_valid_i),
      .write_error_i      (write_error_i),
      .write_error_index_i(write_error_index_i),
      .write_fail_valid_i (write_fail_valid_i),
      .read_fail_valid_i  (read_fail_valid_i),
      .read_fail_index_i  (read_fail_index_i),
      .write_fail_index_i (write_fail_index_i),
      .run_o              (run),
      .engine_done_i      (engine_done_i),
      .engine_offering_i  (engine_offering_i),
      .engine_fail_i      (engine_fail_i),
      .engine_busy_i      (engine_busy_i),
      .solves_i           (solves_i),
      .mismatch_i         (mismatch_i),
      .unlocated_i        (unlocated_i),
      .passes_idle_i      (passes_idle_i),
      .rdma_idle_i        (rdma_idle_i),
      .wdma_idle_i        (wdma_idle_i),
      .wdma_data_written_i(wdma_data_written_i),
      .record_valid_o     (record_valid),
      .record_index_o     (record_index),
      .record_code_o      (record_code),
      .status_send_o      (status_send),
      .rebuilt_o          (rebuilt),
      .idle_o             (idle)
  );

  ev_seq_job_props u_props (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .job_valid_i          (job_valid_i),
      .job_ready_o          (job_ready),
      .job_end_valid_o      (job_end_valid),
      .job_end_ready_i      (job_end_ready_i),
      .job_end_status_o     (job_end.status),
      .job_end_error_index_o(job_end.error_index),
      .job_abort_i          (job_abort_i),
      .job_start_o          (job_start),
      .job_stop_o           (job_stop),
      .job_halt_o           (job_halt),
      .write_stop_o         (write_stop),
      .write_halt_o         (write_halt),
      .load_done_valid_i    (load_done_valid_i),
      .load_error_i         (load_error_i),
      .load_error_index_i   (load_error_index_i),
      .read_fail_valid_i    (read_fail_valid_i),
      .read_fail_index_i    (read_fail_index_i),
      .write_done_valid_i   (write_done_valid_i),
      .write_error_i        (write_error_i),
      .write_error_index_i  (write_error_index_i),
      .write_fail_valid_i   (write_fail_valid_i),
      .write_fail_index_i   (write_fail_index_i),
      .run_o                (run),
      .engine_offering_i    (engine_offering_i),
      .engine_fail_i        (engine_fail_i),
      .engine_busy_i        (engine_busy_i),
      .passes_idle_i        (passes_idle_i),
      .rdma_idle_i          (rdma_idle_i),
      .wdma_idle_i          (wdma_idle_i),
      .record_valid_o       (record_valid),
      .record_index_o       (record_index),
      .record_code_o        (record_code),
      .status_send_o        (status_send)
  );

endmodule
