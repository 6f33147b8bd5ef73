// Job state machine of ev_seq. A job is taken from ev_csr, decoded, started with its
// pointer list, and run by the runner of its type. A decode job with more than T erased
// shards ends as INVALID after the pointer list. An abort, the first read or write error,
// or a stripe that fails its check stops the job: new commands are held back, the offered
// ones are let through, and one stop pulse cancels what the DMA units still hold. ev_wdma
// also gets the stop as a level from its first cycle, because an offered write command may
// wait for a command slot, and the write-out must not go on meanwhile. A failed check is
// no such stop for ev_wdma: the tiles before it passed, so their write commands are let
// through and finish, unless an abort or an error comes while the job drains. The job
// ends after the drain and, when the outcome asks for it, the status array.

module ev_seq_job #(
    parameter type job_end_t = ev_pkg::job_end_t,
    parameter type load_cmd_t = logic,
    localparam int unsigned IndexWidth = ev_pkg::ShardIndexWidth
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Dispatch from ev_csr
    input  logic     job_valid_i,
    output logic     job_ready_o,
    output logic     job_end_valid_o,
    input  logic     job_end_ready_i,
    output job_end_t job_end_o,
    input  logic     job_abort_i,

    // Decoded job
    output logic                              decode_o,
    input  logic                              decode_done_i,
    input  logic                              decode_invalid_i,
    input  logic                              status_en_i,
    input  logic [      ev_pkg::TagWidth-1:0] tag_i,
    input  logic [    ev_pkg::QueueWidth-1:0] job_queue_i,
    input  logic [ev_pkg::RingIndexWidth-1:0] ring_index_i,
    input  logic [            IndexWidth-1:0] n_i,
    input  logic [                       3:0] lg_t_i,
    input  logic                              decode_job_i,
    input  logic                              report_bad_i,
    input  logic [            IndexWidth-1:0] bad_count_i,

    // Job broadcast: the stop and halt toward ev_rdma, and toward ev_wdma
    output logic job_start_o,
    output logic job_stop_o,
    output logic job_halt_o,
    output logic write_stop_o,
    output logic write_halt_o,

    // Pointer list and the done streams
    output logic                       pointers_valid_o,
    input  logic                       pointers_ready_i,
    output load_cmd_t                  pointers_o,
    input  logic                       load_done_valid_i,
    input  logic                       load_error_i,
    input  logic      [IndexWidth-1:0] load_error_index_i,
    input  logic                       write_done_valid_i,
    input  logic                       write_error_i,
    input  logic      [IndexWidth-1:0] write_error_index_i,
    input  logic                       write_fail_valid_i,
    input  logic                       read_fail_valid_i,
    input  logic      [IndexWidth-1:0] read_fail_index_i,
    input  logic      [IndexWidth-1:0] write_fail_index_i,

    // ENCODE loader, runner and pass generator
    output logic run_o,
    input logic engine_done_i,
    input logic engine_offering_i,
    input logic engine_fail_i,
    input logic engine_busy_i,
    input logic [7:0] solves_i,
    input logic mismatch_i,
    input logic unlocated_i,
    input logic passes_idle_i,

    // DMA state
    input logic rdma_idle_i,
    input logic wdma_idle_i,
    input logic wdma_data_written_i,

    // Status store
    output logic                                   record_valid_o,
    output logic                  [IndexWidth-1:0] record_index_o,
    output ev_pkg::shard_status_e                  record_code_o,
    output logic                                   status_send_o,
    output logic                                   rebuilt_o,

    output logic idle_o
);

  typedef enum logic [3:0] {
    StIdle,
    StDecode,
    StStart,
    StPointers,
    StCount,
    StRun,
    StStop,
    StDrain,
    StStatus,
    StEnd
  } state_e;

  state_e state_q;
  state_e state_d;
  logic ready_q;
  logic start_q;
  logic stop_q;
  logic pointers_valid_q;
  logic end_valid_q;
  logic status_send_q;
  logic failed_q;
  logic pointer_error_q;
  ev_pkg::cpl_status_e status_q;
  logic [IndexWidth-1:0] error_index_q;
  logic data_written_q;
  logic status_write_error_q;
  logic [1:0] count_wait_q;
  logic [IndexWidth-1:0] bad_count_q;
  logic [7:0] solves_q;
  logic unlocated_q;
  logic write_cut_q;

  // A failed check stops the loads and the later tiles, while the write commands of the
  // tiles that passed run to their end, so that FAILED always means every earlier tile was
  // written in full. An abort or an error in that drain stops the write-out as in a
  // running job and takes over the status, because the tile being written out can then be
  // left in part.
  logic check_failed;
  logic drain_done;
  logic failed_drain;

  // An abort in the last cycle of the drain finds every response collected, and it would
  // otherwise meet a status array already chosen for FAILED, so FAILED is kept
  assign check_failed = (status_q == ev_pkg::CplFailed);
  assign drain_done   = !stop_q && passes_idle_i && !engine_busy_i && rdma_idle_i && wdma_idle_i;
  assign failed_drain = check_failed && (state_q == StStop || (state_q == StDrain && !drain_done));

  // First error or abort of the running job
  logic load_error;
  logic [IndexWidth-1:0] load_error_index;
  logic write_error;
  logic abort;
  logic fail;
  ev_pkg::cpl_status_e fail_status;
  logic [IndexWidth-1:0] fail_index;
  logic fail_shard;
  logic pointer_error;

  always_comb begin
    // ev_rdma reports the first read error as soon as it fails the job's commands, and
    // again in the load_done of each failed command
    load_error = read_fail_valid_i || (load_done_valid_i && load_error_i);
    load_error_index = read_fail_valid_i ? read_fail_index_i : load_error_index_i;
    // ev_wdma reports a shard-write error as soon as it has the B, and the write_done
    // error stays for the status array and for any command that ends with one
    write_error = write_fail_valid_i || (write_done_valid_i && write_error_i);
    abort = job_abort_i;
    fail = 1'b0;
    fail_status = ev_pkg::CplAborted;
    fail_index = ev_pkg::NoShard;
    fail_shard = 1'b0;
    pointer_error = 1'b0;
    if (state_q == StPointers || state_q == StCount || state_q == StRun || failed_drain) begin
      if (load_error) begin
        // ev_rdma may report a pointer-list error on the first command after
        // LoadPointers, so the index code counts as well as the state
        pointer_error = (state_q == StPointers) || (load_error_index == ev_pkg::PtrListError);
        fail = 1'b1;
        fail_status = ev_pkg::CplReadError;
        fail_index = pointer_error ? ev_pkg::PtrListError : load_error_index;
        fail_shard = !pointer_error && (load_error_index != ev_pkg::DeltaDataError);
      end else if (write_error) begin
        fail = 1'b1;
        fail_status = ev_pkg::CplWriteError;
        fail_index = write_fail_valid_i ? write_fail_index_i : write_error_index_i;
        fail_shard = 1'b1;
      end else if (abort) begin
        fail = 1'b1;
      end else if (engine_fail_i && state_q == StRun) begin
        fail = 1'b1;
        fail_status = ev_pkg::CplFailed;
      end
    end
  end

  logic first_fail;

  assign first_fail = fail && (!failed_q || failed_drain);

  // The status array follows every outcome except INVALID, ABORTED and a pointer-list error
  logic status_wanted;

  assign status_wanted = status_en_i && !pointer_error_q &&
      (status_q == ev_pkg::CplOk || status_q == ev_pkg::CplReadError ||
       status_q == ev_pkg::CplWriteError || status_q == ev_pkg::CplFailed ||
       status_q == ev_pkg::CplMismatch);

  // More than T shards marked erased, counted once the pointer table is written
  localparam int unsigned CountWait = 3;
  logic too_many_erased;

  assign too_many_erased = decode_job_i && ({1'b0, bad_count_i} > ((IndexWidth + 1)'(1) << lg_t_i));

  // Next state
  always_comb begin
    state_d = state_q;
    case (state_q)
      StIdle: if (job_valid_i && ready_q) state_d = StDecode;
      StDecode: begin
        if (decode_done_i) state_d = decode_invalid_i ? StEnd : StStart;
      end
      StStart: state_d = StPointers;
      StPointers: begin
        if (fail) state_d = StStop;
        else if (load_done_valid_i) state_d = StCount;
      end
      StCount: begin
        if (fail) state_d = StStop;
        else if (count_wait_q == 2'(CountWait)) state_d = too_many_erased ? StDrain : StRun;
      end
      StRun: begin
        if (fail) state_d = StStop;
        else if (engine_done_i) state_d = StDrain;
      end
      StStop: if (!engine_offering_i && !pointers_valid_q) state_d = StDrain;
      StDrain: if (drain_done) state_d = status_wanted ? StStatus : StEnd;
      StStatus: if (write_done_valid_i) state_d = StEnd;
      StEnd: if (job_end_ready_i) state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      ready_q <= 1'b0;
      start_q <= 1'b0;
      stop_q <= 1'b0;
      pointers_valid_q <= 1'b0;
      end_valid_q <= 1'b0;
      status_send_q <= 1'b0;
      failed_q <= 1'b0;
      pointer_error_q <= 1'b0;
      status_q <= ev_pkg::CplOk;
      error_index_q <= ev_pkg::NoShard;
      data_written_q <= 1'b0;
      status_write_error_q <= 1'b0;
      count_wait_q <= '0;
      bad_count_q <= '0;
      solves_q <= '0;
      unlocated_q <= 1'b0;
      write_cut_q <= 1'b0;
    end else begin
      state_q <= state_d;
      ready_q <= (state_d == StIdle);
      start_q <= (state_q == StDecode) && (state_d == StStart);
      stop_q <= (state_q == StStop) && (state_d == StDrain);
      status_send_q <= (state_q == StDrain) && (state_d == StStatus);

      // New job
      if (state_q == StIdle && state_d == StDecode) begin
        failed_q <= 1'b0;
        pointer_error_q <= 1'b0;
        status_q <= ev_pkg::CplOk;
        error_index_q <= ev_pkg::NoShard;
        status_write_error_q <= 1'b0;
      end
      if (state_q == StStatus && write_done_valid_i) status_write_error_q <= write_error_i;
      if (state_q == StDecode && state_d == StEnd) status_q <= ev_pkg::CplInvalid;
      if (state_q == StCount && state_d == StDrain) status_q <= ev_pkg::CplInvalid;
      if (state_q == StRun && state_d == StDrain && mismatch_i) status_q <= ev_pkg::CplMismatch;
      count_wait_q <= (state_q == StCount) ? count_wait_q + 2'd1 : '0;
      write_cut_q <= (state_q == StStop || state_q == StDrain) &&
          (write_cut_q || (failed_drain && fail));

      // Pointer list command
      if (state_d == StPointers && state_q == StStart) pointers_valid_q <= 1'b1;
      else if (pointers_ready_i) pointers_valid_q <= 1'b0;

      // First error or abort
      if (first_fail) begin
        failed_q <= 1'b1;
        status_q <= fail_status;
        error_index_q <= fail_index;
        pointer_error_q <= pointer_error;
      end

      // Job end record
      if (state_d == StEnd && state_q != StEnd) begin
        end_valid_q <= 1'b1;
        data_written_q <= (state_q != StDecode) && wdma_data_written_i;
        solves_q <= (state_q != StDecode && status_q != ev_pkg::CplInvalid) ? solves_i : '0;
        bad_count_q <= (report_bad_i && status_q != ev_pkg::CplInvalid && state_q != StDecode) ?
            bad_count_i : '0;
        unlocated_q <= (state_q != StDecode && status_q != ev_pkg::CplInvalid) && unlocated_i;
      end else if (job_end_ready_i) begin
        end_valid_q <= 1'b0;
      end
    end
  end

  // Ports
  always_comb begin
    pointers_o = '0;
    pointers_o.kind = ev_pkg::LoadPointers;
    pointers_o.row_count = n_i;
  end

  always_comb begin
    job_end_o = '0;
    job_end_o.queue = job_queue_i;
    job_end_o.ring_index = ring_index_i;
    job_end_o.tag = tag_i;
    job_end_o.status = status_q;
    job_end_o.error_index = error_index_q;
    job_end_o.bad_count = bad_count_q;
    job_end_o.solves = solves_q;
    job_end_o.data_written = data_written_q;
    job_end_o.unlocated = unlocated_q;
    job_end_o.status_write_error = status_write_error_q;
  end

  assign job_ready_o = ready_q;
  assign job_end_valid_o = end_valid_q;
  assign decode_o = job_valid_i && ready_q;
  assign job_start_o = start_q;
  assign job_stop_o = stop_q;
  assign job_halt_o = (state_q == StStop);
  assign write_stop_o = stop_q && !check_failed;
  assign write_halt_o = (job_halt_o && !check_failed) || write_cut_q;
  assign pointers_valid_o = pointers_valid_q;
  assign run_o = (state_q == StRun);
  assign record_valid_o = first_fail && fail_shard;
  assign record_index_o = fail_index;
  assign record_code_o = (fail_status == ev_pkg::CplReadError) ?
      ev_pkg::ShardReadError : ev_pkg::ShardWriteError;
  assign status_send_o = status_send_q;
  assign rebuilt_o = (status_q == ev_pkg::CplOk) || (status_q == ev_pkg::CplMismatch);
  assign idle_o = (state_q == StIdle);

  // Assertions
`ifndef SYNTHESIS
  // The gated clock may stop for the whole of a reset, so an attempt that spans a reset
  // would end at the first edge after it, where nothing of the old state is left to check
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settled_q <= 1'b0;
    else settled_q <= 1'b1;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_end_valid_o && !job_end_ready_i |=> !settled_q || job_end_valid_o && $stable(
      job_end_o
  ))
  else $error("ev_seq_job: job end dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pointers_valid_o && !pointers_ready_i |=> !settled_q || pointers_valid_o && $stable(
      pointers_o
  ))
  else $error("ev_seq_job: pointer-list command dropped or changed before it was taken");
  // ev_rdma also counts descriptor fetches, and ev_wdma the previous job's completion
  // record, which may be in flight at any time, so only the drain itself can check them
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_end_valid_o |-> passes_idle_i)
  else $error("ev_seq_job: job end with a pass outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StDrain && state_d != StDrain |-> rdma_idle_i && wdma_idle_i && passes_idle_i)
  else $error("ev_seq_job: drain left with work outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StStatus |-> status_q != ev_pkg::CplAborted && status_q != ev_pkg::CplInvalid)
  else $error("ev_seq_job: status array of an outcome that has none");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_o |=> !settled_q || !job_start_o)
  else $error("ev_seq_job: job start longer than one cycle");
  // Once the job has failed, the runners offer a command only in STOP, and never raise one
  // after the stop. The halt cancels it in ev_rdma and ev_wdma, except the write-out of a
  // passed tile after a failed check.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      failed_q && engine_offering_i |-> job_halt_o)
  else $error("ev_seq_job: command offered after a stop without the halt");
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_stop_o |-> !engine_offering_i)
  else $error("ev_seq_job: stop while a command is offered");
  // ev_wdma gets the stop of every outcome but FAILED, and in a FAILED drain the first
  // abort or error reaches it in the next cycle and replaces FAILED
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !check_failed && !write_cut_q |-> write_halt_o == job_halt_o && write_stop_o == job_stop_o)
  else $error("ev_seq_job: ev_wdma stop differs from the job stop outside FAILED");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      failed_drain && fail |=> !settled_q || (write_halt_o || state_q inside {StStatus, StEnd}) &&
      status_q != ev_pkg::CplFailed)
  else $error("ev_seq_job: abort or error in a FAILED drain did not stop ev_wdma");

  // A write error in a running job stops it, and unless a read error came in the same
  // cycle it is the job's error, with the shard's mark in the status array
  logic write_fail_first;

  assign write_fail_first = write_fail_valid_i && !load_error &&
      (state_q inside {StPointers, StCount, StRun});

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_fail_valid_i && state_q inside {StPointers, StCount, StRun} |=>
      !settled_q || state_q == StStop)
  else $error("ev_seq_job: write error in a running job did not stop it");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_fail_first |-> record_valid_o && record_code_o == ev_pkg::ShardWriteError &&
      record_index_o == write_fail_index_i)
  else $error("ev_seq_job: write error not marked in the status array");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_fail_first |=> !settled_q ||
      status_q == ev_pkg::CplWriteError && error_index_q == $past(
      write_fail_index_i
  ))
  else $error("ev_seq_job: write error not recorded with its shard");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_done_valid_i |-> !(state_q inside {StIdle, StDecode, StStart, StCount, StEnd}))
  else $error("ev_seq_job: load done outside a started job");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_done_valid_i |-> !(state_q inside {StIdle, StDecode, StStart, StPointers, StCount,
                                               StEnd}))
  else $error("ev_seq_job: write done without a write command");
`endif

endmodule
