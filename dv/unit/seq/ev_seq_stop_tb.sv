// ev_seq stop around the end of a solve, with behavioural neighbours
`timescale 1ns / 1ps

`include "ev_typedef.svh"

module ev_seq_stop_tb;

  localparam ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgLayout;
  `EV_TYPEDEF_ALL(Cfg)

  // The solve model gives its done a fixed time after the command. Each job is aborted
  // once in every cycle from its dispatch to a few cycles past the end of its first
  // solve, so that some run stops in the cycle of a successful done.
  localparam int KesLatency = 24;
  localparam int PastSolve = 6;
  localparam int KesStopLatency = 4;
  localparam int LoadHold = 3;
  localparam int LoadLatency = 6;
  localparam int PassLatency = 8;
  localparam int LocLatency = 8;
  localparam int JobWatchdog = 20000;

  localparam logic [3:0] StStop = 4'd6;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  logic job_valid = 1'b0;
  logic job_ready;
  logic job_end_valid;
  logic job_abort = 1'b0;
  ev_pkg::job_t job_in;
  ev_pkg::job_end_t job_end;
  ev_pkg::job_ctx_t job_ctx;
  logic job_start;
  logic job_stop;
  logic job_halt;
  logic write_stop;
  logic write_halt;
  logic load_valid;
  logic load_done_valid;
  load_cmd_t load_cmd;
  load_done_t load_done;
  logic write_valid;
  logic status_valid;
  write_cmd_t write_cmd;
  status_beat_t status_beat;
  logic pass_valid;
  logic pass_ready;
  logic pass_done_valid;
  logic array_half;
  pass_t pass_cmd;
  pass_done_t pass_done;
  arr_rsp_t pbuf_rsp;
  logic [31:0] count_pbuf_reads;
  logic [5:1] jobs_built;
  logic idle;
  logic loc_pass_ready;
  logic loc_pass_done_valid;
  logic kes_pass_ready;
  logic kes_pass_done_valid;
  pass_done_t loc_pass_done;
  pass_done_t kes_pass_done;
  logic loc_buf_req_valid;
  logic kes_buf_req_valid;
  arr_req_t loc_buf_req;
  arr_req_t kes_buf_req;
  logic loc_cmd_valid;
  logic loc_ready;
  logic loc_done_valid;
  loc_cmd_t loc_cmd;
  loc_done_t loc_done;
  logic kes_cmd_valid;
  logic kes_ready;
  logic kes_done_valid;
  logic kes_stop;
  kes_cmd_t kes_cmd;
  kes_done_t kes_done;
  logic kes_coef_valid;
  logic kes_coef_last;
  sym_t kes_coef;
  fix_cfg_t fix_cfg;
  logic fix_clear;
  fix_result_t fix_result;

  ev_seq #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t),
      .load_cmd_t(load_cmd_t),
      .load_done_t(load_done_t),
      .write_cmd_t(write_cmd_t),
      .write_done_t(write_done_t),
      .status_beat_t(status_beat_t),
      .loc_cmd_t(loc_cmd_t),
      .loc_done_t(loc_done_t),
      .kes_cmd_t(kes_cmd_t),
      .kes_done_t(kes_done_t),
      .fix_cfg_t(fix_cfg_t),
      .fix_result_t(fix_result_t)
  ) dut (
      .clk_i,
      .rst_ni,
      .job_valid_i(job_valid),
      .job_ready_o(job_ready),
      .job_i(job_in),
      .job_end_valid_o(job_end_valid),
      .job_end_ready_i(1'b1),
      .job_end_o(job_end),
      .job_abort_i(job_abort),
      .job_ctx_o(job_ctx),
      .job_start_o(job_start),
      .job_stop_o(job_stop),
      .job_halt_o(job_halt),
      .write_stop_o(write_stop),
      .write_halt_o(write_halt),
      .load_valid_o(load_valid),
      .load_ready_i(load_ready),
      .load_o(load_cmd),
      .load_done_valid_i(load_done_valid),
      .load_done_i(load_done),
      .rdma_idle_i(rdma_idle),
      .write_valid_o(write_valid),
      .write_ready_i(1'b1),
      .write_o(write_cmd),
      .write_done_valid_i(1'b0),
      .write_done_i('0),
      .write_fail_valid_i(1'b0),
      .read_fail_valid_i(1'b0),
      .read_fail_index_i('0),
      .write_fail_index_i('0),
      .status_valid_o(status_valid),
      .status_ready_i(1'b1),
      .status_o(status_beat),
      .wdma_idle_i(1'b1),
      .wdma_data_written_i(1'b0),
      .pass_valid_o(pass_valid),
      .pass_ready_i(pass_ready),
      .pass_o(pass_cmd),
      .pass_done_valid_i(pass_done_valid),
      .pass_done_i(pass_done),
      .array_half_o(array_half),
      .pbuf_req_valid_i(1'b0),
      .pbuf_req_i('0),
      .pbuf_rsp_o(pbuf_rsp),
      .count_pbuf_reads_o(count_pbuf_reads),
      .jobs_built_o(jobs_built),
      .idle_o(idle),
      .loc_pass_valid_i(1'b0),
      .loc_pass_ready_o(loc_pass_ready),
      .loc_pass_i('0),
      .loc_pass_done_valid_o(loc_pass_done_valid),
      .loc_pass_done_o(loc_pass_done),
      .kes_pass_valid_i(1'b0),
      .kes_pass_ready_o(kes_pass_ready),
      .kes_pass_i('0),
      .kes_pass_done_valid_o(kes_pass_done_valid),
      .kes_pass_done_o(kes_pass_done),
      .loc_buf_req_valid_o(loc_buf_req_valid),
      .loc_buf_req_o(loc_buf_req),
      .loc_buf_rsp_i('0),
      .kes_buf_req_valid_o(kes_buf_req_valid),
      .kes_buf_req_o(kes_buf_req),
      .kes_buf_rsp_i('0),
      .loc_cmd_valid_o(loc_cmd_valid),
      .loc_cmd_ready_i(loc_ready),
      .loc_cmd_o(loc_cmd),
      .loc_done_valid_i(loc_done_valid),
      .loc_done_i(loc_done),
      .kes_cmd_valid_o(kes_cmd_valid),
      .kes_cmd_ready_i(kes_ready),
      .kes_cmd_o(kes_cmd),
      .kes_done_valid_i(kes_done_valid),
      .kes_done_i(kes_done),
      .kes_stop_o(kes_stop),
      .kes_coef_valid_o(kes_coef_valid),
      .kes_coef_ready_i(1'b1),
      .kes_coef_o(kes_coef),
      .kes_coef_last_o(kes_coef_last),
      .fix_cfg_o(fix_cfg),
      .fix_clear_o(fix_clear),
      .fix_result_i(fix_result),
      .fix_busy_i(1'b0),
      .bad_rows_i('0),
      .bad_count_i('0),
      .located_rows_i('0)
  );

  int cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  // ev_fix: every check fails from column 0
  assign fix_result = '{fail: 1'b1, first_col: '0};

  // ev_rdma: every load held LoadHold cycles before its handshake, and done a fixed time
  // after it, in order. The stop pulse cancels what is still queued.
  logic load_ready;
  logic rdma_idle;
  int load_wait;
  logic [7:0] load_tags[$];
  int load_due[$];
  assign load_ready = rst_ni && load_valid && (load_wait >= LoadHold);
  assign rdma_idle  = (load_due.size() == 0);
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_wait <= 0;
      load_done_valid <= 1'b0;
      load_done <= '0;
      load_tags.delete();
      load_due.delete();
    end else begin
      load_wait <= (load_valid && !load_ready) ? load_wait + 1 : 0;
      load_done_valid <= 1'b0;
      if (load_valid && load_ready) begin
        load_tags.push_back(load_cmd.tag);
        load_due.push_back(cycle + LoadLatency);
      end
      if (job_stop) begin
        load_due.delete();
        load_tags.delete();
      end else if (load_due.size() != 0 && load_due[0] <= cycle) begin
        load_done_valid <= 1'b1;
        load_done <= '{tag: load_tags[0], all_zero: 1'b0, error: 1'b0, error_index: '0};
        void'(load_due.pop_front());
        void'(load_tags.pop_front());
      end
    end
  end

  // ev_xform: one pass at a time, ready low until its done
  int pass_left;
  assign pass_ready = rst_ni && (pass_left == 0) && !pass_done_valid;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_left <= 0;
      pass_done_valid <= 1'b0;
      pass_done <= '0;
    end else begin
      pass_done_valid <= 1'b0;
      if (pass_valid && pass_ready) begin
        pass_left <= PassLatency;
        pass_done.tag <= pass_cmd.tag;
      end else if (pass_left == 1) begin
        pass_left <= 0;
        pass_done_valid <= 1'b1;
      end else if (pass_left > 1) begin
        pass_left <= pass_left - 1;
      end
    end
  end

  // ev_loc: every command done after a fixed time, with one new root
  int loc_left;
  assign loc_ready = rst_ni && (loc_left == 0) && !loc_done_valid;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loc_left <= 0;
      loc_done_valid <= 1'b0;
      loc_done <= '0;
    end else begin
      loc_done_valid <= 1'b0;
      if (loc_cmd_valid && loc_ready) begin
        loc_left <= LocLatency;
      end else if (loc_left == 1) begin
        loc_left <= 0;
        loc_done_valid <= 1'b1;
        loc_done <= '{fail: 1'b0, roots: 16'd1, new_roots: 16'd1};
      end else if (loc_left > 1) begin
        loc_left <= loc_left - 1;
      end
    end
  end

  // ev_kes: the done comes from registers, so a stop seen before the done cycle fails the
  // solve a few cycles later, and a stop that first rises in the done cycle leaves it
  // successful
  logic solving;
  logic stopped;
  int   kes_due;
  int   kes_stop_due;
  int   kes_handshake_cycle;
  assign kes_ready = rst_ni && !solving;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solving <= 1'b0;
      stopped <= 1'b0;
      kes_due <= 0;
      kes_stop_due <= 0;
      kes_done_valid <= 1'b0;
      kes_done <= '0;
      kes_handshake_cycle <= -1;
    end else begin
      kes_done_valid <= 1'b0;
      if (kes_cmd_valid && kes_ready) begin
        solving <= 1'b1;
        stopped <= 1'b0;
        kes_due <= cycle + KesLatency;
        if (kes_handshake_cycle < 0) kes_handshake_cycle <= cycle;
      end else if (solving && !kes_done_valid) begin
        if (!stopped && kes_stop) begin
          stopped <= 1'b1;
          kes_stop_due <= cycle + KesStopLatency;
        end
        if (stopped && cycle + 1 >= kes_stop_due || !stopped && !kes_stop &&
            cycle + 1 == kes_due) begin
          kes_done_valid <= 1'b1;
          kes_done <= '{fail: stopped, degree: 16'd1};
        end
      end else if (kes_done_valid) begin
        solving <= 1'b0;
      end
    end
  end

  // Stop pulse with a command offered (load, write, ev_loc, ev_kes, status), and the
  // cycle a stop rises with a successful done
  int overlaps;
  int window_hits;
  logic [3:0] job_state_q;
  always @(posedge clk_i) begin
    job_state_q <= dut.u_job.state_q;
    if (rst_ni && job_stop && (load_valid || write_valid || loc_cmd_valid || kes_cmd_valid ||
                               status_valid)) begin
      overlaps++;
      $display("ev_seq_stop_tb: cycle %0d: ERROR: job_stop_o with a command offered (%b%b%b%b%b)",
               cycle, load_valid, write_valid, loc_cmd_valid, kes_cmd_valid, status_valid);
    end
    if (rst_ni && kes_done_valid && !kes_done.fail && dut.u_job.state_q == StStop &&
        job_state_q != StStop) begin
      window_hits++;
    end
  end

  // One job from reset, aborted abort_at cycles after its dispatch, or with abort_at
  // negative PastSolve cycles after the end of its first solve. Returns the cycle of the
  // first KES command relative to the dispatch.
  task automatic run_job(input ev_pkg::opcode_e opcode, input int abort_at, output int kes_at,
                         output int errors);
    int dispatch;
    int start;
    int hits_before;
    errors = 0;
    kes_at = -1;
    hits_before = window_hits;

    rst_ni = 1'b0;
    job_abort = 1'b0;
    repeat (3) @(posedge clk_i);
    #1 rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);

    // (16, 12), 64-byte shards
    job_in = '0;
    job_in.desc.opcode = 8'(opcode);
    job_in.desc.lg_t = 8'd2;
    job_in.desc.n = 16'd16;
    job_in.desc.solve_limit = 8'd4;
    job_in.desc.shard_bytes = 32'd64;
    job_in.desc.ptr_list_addr = 64'h1000;
    #1 job_valid = 1'b1;
    do @(posedge clk_i); while (!job_ready);
    dispatch = cycle;
    #1 job_valid = 1'b0;

    if (abort_at < 0) begin
      start = cycle;
      while (kes_handshake_cycle < 0 && cycle - start < JobWatchdog) @(posedge clk_i);
      if (kes_handshake_cycle < 0) begin
        $display("ev_seq_stop_tb: %s: ERROR: no KES command", opcode.name());
        errors++;
        return;
      end
      abort_at = kes_handshake_cycle - dispatch + KesLatency + PastSolve;
    end
    while (cycle < dispatch + abort_at && !job_end_valid) @(posedge clk_i);
    #1 job_abort = 1'b1;

    start = cycle;
    while (!job_end_valid && cycle - start < JobWatchdog) @(posedge clk_i);
    if (!job_end_valid) begin
      $display("ev_seq_stop_tb: %s at %0d: ERROR: no job end within %0d cycles", opcode.name(),
               abort_at, JobWatchdog);
      errors++;
      return;
    end
    if (job_end.status != ev_pkg::CplAborted) begin
      $display("ev_seq_stop_tb: %s at %0d: ERROR: job ended with status %0d, not ABORTED",
               opcode.name(), abort_at, job_end.status);
      errors++;
    end
    if (kes_handshake_cycle >= 0) kes_at = kes_handshake_cycle - dispatch;
    if (window_hits != hits_before) begin
      $display("ev_seq_stop_tb: %s at %0d: STOP began in the cycle of a successful done",
               opcode.name(), abort_at);
    end
    @(posedge clk_i);
    #1 job_abort = 1'b0;
    repeat (4) @(posedge clk_i);
  endtask

  // Every cycle up to the end of the first solve and a few past it
  task automatic sweep(input ev_pkg::opcode_e opcode, output int errors);
    int kes_at;
    int last;
    int job_errors;
    int hits_before;
    hits_before = window_hits;
    run_job(opcode, -1, kes_at, errors);
    if (errors != 0) return;
    last = kes_at + KesLatency + PastSolve;
    for (int abort_at = 1; abort_at <= last; abort_at++) begin
      int unused;
      run_job(opcode, abort_at, unused, job_errors);
      errors += job_errors;
    end
    $display("ev_seq_stop_tb: %s: %0d runs, first KES command %0d cycles after dispatch",
             opcode.name(), last, kes_at);
    if (window_hits == hits_before) begin
      $display("ev_seq_stop_tb: %s: ERROR: no run stopped in the cycle of a successful done",
               opcode.name());
      errors++;
    end
  endtask

  initial begin
    int errors;
    int sweep_errors;
    errors = 0;
    overlaps = 0;
    window_hits = 0;
    sweep(ev_pkg::OpRepair, sweep_errors);
    errors += sweep_errors;
    sweep(ev_pkg::OpVerify, sweep_errors);
    errors += sweep_errors;
    errors += overlaps;
    if (errors != 0) begin
      $display("ev_seq_stop_tb: FAIL (%0d errors)", errors);
    end else begin
      $display("ev_seq_stop_tb: PASS (%0d runs in the done cycle)", window_hits);
    end
    $finish;
  end

endmodule
