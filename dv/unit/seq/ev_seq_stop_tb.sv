// ev_seq stops among behavioural neighbours: the stop around the end of a solve, and the
// write-out drain of a RECOVER or REPAIR that fails its check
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
  localparam int CancelLeave = 3;
  localparam int StatusLatency = 4;
  localparam int NoCycle = -1;

  // RECOVER or REPAIR (16, 12) of 1,400-byte shards: three tiles of 256, 256 and 188
  // columns. Positions 0 up to erased - 1, list indices 12 on, are marked erased.
  localparam int RecoverN = 16;
  localparam int RecoverBytes = 1400;
  localparam int TileCols = Cfg.half_symbols / RecoverN;
  localparam int ErasedIndex = 12;
  localparam int ReadFailIndex = 5;
  localparam int WriteFailIndex = ErasedIndex;

  localparam logic [3:0] StStop = 4'd6;
  localparam logic [3:0] StDrain = 4'd7;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  logic job_valid = 1'b0;
  logic job_ready;
  logic job_end_valid;
  logic job_abort = 1'b0;
  logic abort_inject;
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
  logic write_ready;
  logic write_done_valid;
  write_done_t write_done;
  logic write_fail_valid;
  logic read_fail_valid;
  logic wdma_idle;
  logic wdma_data_written;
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
  logic [(1 << Cfg.lg_n_max)-1:0] bad_rows = '0;
  logic [ev_pkg::ShardIndexWidth-1:0] bad_count = '0;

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
      .job_abort_i(job_abort || abort_inject),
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
      .write_ready_i(write_ready),
      .write_o(write_cmd),
      .write_done_valid_i(write_done_valid),
      .write_done_i(write_done),
      .write_fail_valid_i(write_fail_valid),
      .read_fail_valid_i(read_fail_valid),
      .read_fail_index_i(ev_pkg::ShardIndexWidth'(ReadFailIndex)),
      .write_fail_index_i(ev_pkg::ShardIndexWidth'(WriteFailIndex)),
      .status_valid_o(status_valid),
      .status_ready_i(1'b1),
      .status_o(status_beat),
      .wdma_idle_i(wdma_idle),
      .wdma_data_written_i(wdma_data_written),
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
      .bad_rows_i(bad_rows),
      .bad_count_i(bad_count),
      .located_rows_i('0)
  );

  int cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  // ev_fix: every check fails from column 0 in the stop sweeps. In the RECOVER tests the
  // checks fail from check fail_check of the job on, counted by the clear before each one.
  bit fix_always_fail = 1'b1;
  int fail_check = -1;
  int checks;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) checks <= 0;
    else if (fix_clear) checks <= checks + 1;
  end
  assign fix_result = '{
          fail: fix_always_fail || (fail_check >= 0 && checks > fail_check),
          first_col: '0
      };

  // ev_rdma: every load held LoadHold cycles before its handshake, and done load_latency
  // cycles after it, in order. The halt and the stop pulse cancel what is still queued, a
  // load taken in that cycle included, but a done given in the first cycle of the halt
  // counts. A cancelled load gives no done and leaves read_tail cycles after its cancel,
  // once its reads in flight would have returned, so ev_rdma stays busy meanwhile.
  typedef struct {
    logic [7:0] tag;
    int due;
    bit cancelled;
  } load_entry_t;

  int load_latency = LoadLatency;
  int read_tail = 0;
  logic load_ready;
  logic rdma_idle;
  int load_wait;
  load_entry_t loads[$];
  assign load_ready = rst_ni && load_valid && (load_wait >= LoadHold);
  assign rdma_idle  = (loads.size() == 0);
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_wait <= 0;
      load_done_valid <= 1'b0;
      load_done <= '0;
      loads.delete();
    end else begin
      load_wait <= (load_valid && !load_ready) ? load_wait + 1 : 0;
      load_done_valid <= 1'b0;
      if (load_valid && load_ready) begin
        loads.push_back('{tag: load_cmd.tag, due: cycle + load_latency, cancelled: 1'b0});
      end
      if (job_halt || job_stop) begin
        foreach (loads[i]) begin
          if (!loads[i].cancelled) begin
            loads[i].cancelled = 1'b1;
            loads[i].due = cycle + read_tail;
          end
        end
      end
      while (loads.size() != 0 && loads[0].cancelled && loads[0].due <= cycle) begin
        void'(loads.pop_front());
      end
      if (loads.size() != 0 && !loads[0].cancelled && loads[0].due <= cycle) begin
        load_done_valid <= 1'b1;
        load_done <= '{tag: loads[0].tag, all_zero: 1'b0, error: 1'b0, error_index: '0};
        void'(loads.pop_front());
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

  // ev_wdma: a write command is taken whenever write_hold is low. A data command gives its
  // done write_latency cycles after it is taken, the status array StatusLatency cycles
  // after its last beat, in order, and idle follows the last done by one cycle. The halt
  // and the stop toward ev_wdma cancel every data command held, one taken in that cycle
  // included, and so does a shard-write error from its event to the next job start. A
  // cancelled command leaves without a done CancelLeave cycles later.
  typedef struct {
    write_cmd_t cmd;
    int taken;
    bit in_halt;
    int due;
    bit cancelled;
    bit error;
    int done;
  } write_entry_t;

  int write_latency = 8;
  int hold_after_halt = -1;
  int hold_write = 0;
  int data_taken;
  logic write_hold;
  write_entry_t writes[$];
  int write_head;
  bit write_failed;
  int status_beats;
  logic [7:0] status_bytes[RecoverN];
  int halt_cycles;

  assign write_ready = rst_ni && !write_hold;

  // With hold_after_halt at H, ready stays low from the data write hold_write on to the
  // H-th cycle after the halt rose, so a write command offered before the stop is taken in
  // STOP
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_cycles <= 0;
      data_taken  <= 0;
      write_hold  <= 1'b0;
    end else begin
      bit taken;
      taken = write_valid && write_ready && write_cmd.kind != ev_pkg::WriteStatus;
      if (job_halt) halt_cycles <= halt_cycles + 1;
      if (taken) data_taken <= data_taken + 1;
      write_hold <= hold_after_halt >= 0 && data_taken + int'(taken) >= hold_write &&
          halt_cycles + int'(job_halt) < hold_after_halt;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes.delete();
      write_head   = 0;
      write_failed = 0;
      status_beats = 0;
      foreach (status_bytes[i]) status_bytes[i] = 8'hEE;
      write_done_valid <= 1'b0;
      write_done <= '0;
      wdma_idle <= 1'b1;
      wdma_data_written <= 1'b0;
    end else begin
      bit done_now;
      done_now = 0;
      write_done_valid <= 1'b0;
      if (job_start) begin
        write_failed = 0;
        wdma_data_written <= 1'b0;
      end
      if (write_fail_valid) write_failed = 1;

      if (write_valid && write_ready) begin
        write_entry_t entry;
        entry.cmd = write_cmd;
        entry.taken = cycle;
        entry.in_halt = job_halt;
        entry.due = (write_cmd.kind == ev_pkg::WriteStatus) ? NoCycle : cycle + write_latency;
        entry.cancelled = 0;
        entry.error = 0;
        entry.done = NoCycle;
        writes.push_back(entry);
      end

      // Cancel
      if (write_halt || write_stop || write_failed) begin
        for (int i = write_head; i < writes.size(); i++) begin
          if (writes[i].cmd.kind != ev_pkg::WriteStatus && !writes[i].cancelled) begin
            writes[i].cancelled = 1;
            writes[i].due = cycle + CancelLeave;
          end
        end
      end
      if (write_valid && write_ready && write_cmd.kind != ev_pkg::WriteStatus &&
          !writes[writes.size()-1].cancelled) begin
        wdma_data_written <= 1'b1;
      end

      // Status beats, byte j of beat i for list index 64 i + j
      if (status_valid) begin
        for (int j = 0; j < 64; j++) begin
          if (status_beats * 64 + j < RecoverN)
            status_bytes[status_beats*64+j] = status_beat.bytes[8*j+:8];
        end
        status_beats++;
        if (status_beat.last) begin
          for (int i = write_head; i < writes.size(); i++) begin
            if (writes[i].cmd.kind == ev_pkg::WriteStatus && writes[i].due == NoCycle) begin
              writes[i].due = cycle + StatusLatency;
              break;
            end
          end
        end
      end

      // Error response on the oldest data command
      if (write_head < writes.size() && writes[write_head].cmd.kind != ev_pkg::WriteStatus &&
          !writes[write_head].cancelled) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (inject_kind[slot] == InjWriteDone && inject_due(slot)) begin
            writes[write_head].due = cycle;
            writes[write_head].error = 1'b1;
            injected_at[slot] = cycle + 1;
          end
        end
      end

      // Done or leave of the oldest command
      if (write_head < writes.size() && writes[write_head].due != NoCycle &&
          writes[write_head].due <= cycle) begin
        if (!writes[write_head].cancelled) begin
          write_done_valid <= 1'b1;
          write_done <= '{
              tag: writes[write_head].cmd.tag,
              error: writes[write_head].error,
              error_index: writes[write_head].error ? ev_pkg::ShardIndexWidth'(WriteFailIndex) : '0
          };
          writes[write_head].done = cycle + 1;
          done_now = 1;
        end
        write_head++;
      end
      wdma_idle <= (write_head == writes.size()) && !done_now;
    end
  end

  // Injected events, up to two per run, each first seen in cycle inject_at. ev_rdma and
  // ev_wdma report an error only on a response, so a read fail event waits for a load in
  // ev_rdma, cancelled or not, and a shard-write error for a data command in ev_wdma. A
  // job gives at most one read fail event. A write done with error ends the oldest data
  // command early.
  typedef enum int {
    InjNone,
    InjAbort,
    InjReadFail,
    InjWriteFail,
    InjWriteDone
  } inject_e;

  inject_e inject_kind[2] = '{InjNone, InjNone};
  int inject_at[2] = '{NoCycle, NoCycle};
  int injected_at[2];
  bit read_failed;

  function automatic bit inject_due(int slot);
    return inject_at[slot] != NoCycle && cycle + 1 >= inject_at[slot] &&
        injected_at[slot] == NoCycle;
  endfunction

  function automatic bit data_write_held();
    for (int i = write_head; i < writes.size(); i++) begin
      if (writes[i].cmd.kind != ev_pkg::WriteStatus) return 1;
    end
    return 0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_inject <= 1'b0;
      read_fail_valid <= 1'b0;
      write_fail_valid <= 1'b0;
      read_failed = 1'b0;
      injected_at = '{NoCycle, NoCycle};
    end else begin
      read_fail_valid  <= 1'b0;
      write_fail_valid <= 1'b0;
      if (job_start) read_failed = 1'b0;
      for (int slot = 0; slot < 2; slot++) begin
        case (inject_kind[slot])
          InjAbort:
          if (inject_due(slot)) begin
            abort_inject <= 1'b1;
            injected_at[slot] = cycle + 1;
          end
          InjReadFail:
          if (inject_due(slot) && loads.size() != 0 && !read_failed) begin
            read_fail_valid <= 1'b1;
            read_failed = 1'b1;
            injected_at[slot] = cycle + 1;
          end
          InjWriteFail:
          if (inject_due(slot) && data_write_held()) begin
            write_fail_valid <= 1'b1;
            injected_at[slot] = cycle + 1;
          end
          default: ;
        endcase
      end
    end
  end

  // Trace of the job from its dispatch, sampled at every edge
  typedef struct {
    int halt_first;
    int halt_last;
    int halt_rises;
    int stops;
    int stop_at;
    bit stop_after_halt;
    int write_halt_first;
    int write_halt_last;
    int write_halt_rises;
    int write_stops;
    int write_stop_at;
    int drain_last;
    int rdma_last;
    int mismatches;
    int mismatch_first;
    int new_offers;
    int new_offer_first;
    int status_offer_at;
    int pointers_done_at;
    int end_at;
    ev_pkg::job_end_t record;
  } trace_t;

  trace_t trace;
  bit tracing = 1'b0;
  bit prev_halt;
  bit prev_write_halt;
  bit prev_load_valid;
  bit prev_load_taken;
  bit prev_write_valid;
  bit prev_write_taken;

  function automatic void trace_clear();
    trace = '{
        halt_first: NoCycle,
        halt_last: NoCycle,
        stop_at: NoCycle,
        write_halt_first: NoCycle,
        write_halt_last: NoCycle,
        write_stop_at: NoCycle,
        drain_last: NoCycle,
        rdma_last: NoCycle,
        mismatch_first: NoCycle,
        new_offer_first: NoCycle,
        status_offer_at: NoCycle,
        pointers_done_at: NoCycle,
        end_at: NoCycle,
        record: '0,
        default: 0
    };
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && tracing) begin
      bit load_new;
      bit write_new;
      load_new = load_valid && (!prev_load_valid || prev_load_taken);
      write_new = write_valid && write_cmd.kind != ev_pkg::WriteStatus &&
          (!prev_write_valid || prev_write_taken);
      if (job_halt && !prev_halt) begin
        trace.halt_rises++;
        if (trace.halt_first == NoCycle) trace.halt_first = cycle;
      end
      if (job_halt) trace.halt_last = cycle;
      if (job_stop) begin
        trace.stops++;
        trace.stop_at = cycle;
        trace.stop_after_halt = prev_halt && !job_halt;
      end
      if (write_halt && !prev_write_halt) begin
        trace.write_halt_rises++;
        if (trace.write_halt_first == NoCycle) trace.write_halt_first = cycle;
      end
      if (write_halt) trace.write_halt_last = cycle;
      if (write_stop) begin
        trace.write_stops++;
        trace.write_stop_at = cycle;
      end
      if (dut.u_job.state_q == StDrain) trace.drain_last = cycle;
      if (!rdma_idle) trace.rdma_last = cycle;
      if (write_halt != job_halt || write_stop != job_stop) begin
        if (trace.mismatches == 0) trace.mismatch_first = cycle;
        trace.mismatches++;
      end
      // A command that the runner committed to in the last cycle before STOP shows in its
      // first cycle
      if (trace.halt_first != NoCycle && cycle > trace.halt_first && trace.end_at == NoCycle &&
          (load_new || write_new)) begin
        if (trace.new_offers == 0) trace.new_offer_first = cycle;
        trace.new_offers++;
      end
      if (write_valid && write_cmd.kind == ev_pkg::WriteStatus &&
          trace.status_offer_at == NoCycle) begin
        trace.status_offer_at = cycle;
      end
      if (load_done_valid && trace.pointers_done_at == NoCycle) trace.pointers_done_at = cycle;
      if (job_end_valid && trace.end_at == NoCycle) begin
        trace.end_at = cycle;
        trace.record = job_end;
      end
    end
    prev_halt = job_halt;
    prev_write_halt = write_halt;
    prev_load_valid = load_valid;
    prev_load_taken = load_valid && load_ready;
    prev_write_valid = write_valid;
    prev_write_taken = write_valid && write_ready;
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
      $display("ev_seq_stop_tb: ERROR: cycle %0d: job_stop_o with a command offered (%b%b%b%b%b)",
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
    trace_clear();
    tracing = 1'b1;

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
        $display("ev_seq_stop_tb: ERROR: %s: no KES command", opcode.name());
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
      $display("ev_seq_stop_tb: ERROR: %s at %0d: no job end within %0d cycles", opcode.name(),
               abort_at, JobWatchdog);
      errors++;
      return;
    end
    if (job_end.status != ev_pkg::CplAborted) begin
      $display("ev_seq_stop_tb: ERROR: %s at %0d: job ended with status %0d, not ABORTED",
               opcode.name(), abort_at, job_end.status);
      errors++;
    end
    if (trace.mismatches != 0) begin
      $display(
          "ev_seq_stop_tb: ERROR: %s at %0d: ev_wdma stop differs from the job stop in %0d cycles from cycle %0d",
          opcode.name(), abort_at, trace.mismatches, trace.mismatch_first);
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
      $display("ev_seq_stop_tb: ERROR: %s: no run stopped in the cycle of a successful done",
               opcode.name());
      errors++;
    end
  endtask

  // Decode tests. Each run starts from reset with the same models, so a run without an
  // injection gives the cycles that a later run aims at. REPAIR runs with a solve limit of
  // 0 and three shards erased, which raises the limit to floor((4 - 3) / 2) = 0, so its
  // first failing check fails the stripe.
  int test_errors;
  int dispatch_at;
  ev_pkg::opcode_e decode_op = ev_pkg::OpRecover;
  int erased = 1;

  function automatic void fail_run(string label, string what);
    test_errors++;
    if (test_errors <= 40) $display("ev_seq_stop_tb: ERROR: %s: %s", label, what);
  endfunction

  // One decode job with STATUS_EN, and the injections first seen offset cycles after the
  // dispatch
  task automatic run_decode(input string label, input inject_e kind, input int offset,
                            input inject_e second_kind = InjNone, input int second_offset = 0);
    int start;
    rst_ni = 1'b0;
    job_abort = 1'b0;
    inject_kind = '{InjNone, InjNone};
    inject_at = '{NoCycle, NoCycle};
    fix_always_fail = 1'b0;
    bad_rows = '0;
    for (int i = 0; i < erased; i++) bad_rows[i] = 1'b1;
    bad_count = ev_pkg::ShardIndexWidth'(erased);
    repeat (3) @(posedge clk_i);
    #1 rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);
    trace_clear();
    tracing = 1'b1;

    job_in = '0;
    job_in.desc.opcode = 8'(decode_op);
    job_in.desc.lg_t = 8'd2;
    job_in.desc.n = 16'(RecoverN);
    job_in.desc.flags = 8'(1 << ev_pkg::DescFlagStatusEn);
    job_in.desc.shard_bytes = 32'(RecoverBytes);
    job_in.desc.ptr_list_addr = 64'h1000;
    job_in.desc.status_addr = 64'h2000;
    #1 job_valid = 1'b1;
    do @(posedge clk_i); while (!job_ready);
    dispatch_at = cycle;
    #1 job_valid = 1'b0;
    inject_at[0] = (kind == InjNone) ? NoCycle : dispatch_at + offset;
    inject_kind[0] = kind;
    inject_at[1] = (second_kind == InjNone) ? NoCycle : dispatch_at + second_offset;
    inject_kind[1] = second_kind;

    start = cycle;
    while (trace.end_at == NoCycle && cycle - start < JobWatchdog) @(posedge clk_i);
    repeat (4) @(posedge clk_i);
    tracing = 1'b0;
    inject_kind = '{InjNone, InjNone};
    if (trace.end_at == NoCycle) begin
      fail_run(label, $sformatf("no job end within %0d cycles", JobWatchdog));
    end
  endtask

  function automatic bit is_data(write_entry_t entry);
    return entry.cmd.kind != ev_pkg::WriteStatus;
  endfunction

  // Cycle in which a command left ev_wdma: its done, or the cycle after its leave
  function automatic int left_at(write_entry_t entry);
    return entry.cancelled ? entry.due + 1 : entry.done;
  endfunction

  // A data write taken before the halt, or in it, still in ev_wdma after the halt rose
  function automatic bit write_out_at_halt();
    foreach (writes[i]) begin
      if (is_data(
              writes[i]
          ) && trace.halt_first != NoCycle && writes[i].taken <= trace.halt_last && left_at(
              writes[i]
          ) > trace.halt_first) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int last_data_left();
    int last = NoCycle;
    foreach (writes[i])
    if (is_data(writes[i]) && left_at(writes[i]) > last) last = left_at(writes[i]);
    return last;
  endfunction

  // Every run: one halt and its stop in the next cycle, nothing new offered after the first
  // cycle of the halt, the write-outs of the tiles in order, ev_wdma empty at the end, and
  // the record. With own_stop, ev_wdma gets the job's stop and halt in every cycle.
  function automatic void check_run(string label, ev_pkg::cpl_status_e status, logic [15:0] index,
                                    bit own_stop);
    ev_pkg::job_end_t record = trace.record;
    int tile = 0;
    if (trace.end_at == NoCycle) return;
    if (record.status != status || record.error_index != index) begin
      fail_run(label, $sformatf(
               "status %0d index %0h, expected %0d index %0h",
               record.status,
               record.error_index,
               status,
               index
               ));
    end
    if (record.bad_count != erased || record.solves != 0 || record.unlocated) begin
      fail_run(label, $sformatf(
               "bad count %0d solves %0d unlocated %0d, expected %0d, 0, 0",
               record.bad_count,
               record.solves,
               record.unlocated,
               erased
               ));
    end
    if (status == ev_pkg::CplOk) begin
      if (trace.halt_rises != 0 || trace.stops != 0) begin
        fail_run(label, $sformatf(
                 "%0d halts and %0d stops in a job that ended OK", trace.halt_rises, trace.stops));
      end
    end else if (trace.halt_rises != 1 || trace.stops != 1 || !trace.stop_after_halt) begin
      fail_run(label, $sformatf(
               "%0d halts and %0d stops, stop right after the halt %0d",
               trace.halt_rises,
               trace.stops,
               trace.stop_after_halt
               ));
    end
    if (trace.new_offers != 0) begin
      fail_run(label, $sformatf(
               "a load or data write first offered in cycle %0d, in the halt", trace.new_offer_first
               ));
    end
    if (own_stop && trace.mismatches != 0) begin
      fail_run(label, $sformatf(
               "write_stop_o and write_halt_o differ from job_stop_o and job_halt_o in %0d cycles from cycle %0d",
               trace.mismatches,
               trace.mismatch_first
               ));
    end
    foreach (writes[i]) begin
      int width;
      if (!is_data(writes[i])) continue;
      width = (RecoverBytes / 2 - tile * TileCols < TileCols) ? RecoverBytes / 2 - tile * TileCols :
          TileCols;
      if (writes[i].cmd.col_base != tile * TileCols || writes[i].cmd.col_count != width ||
          writes[i].cmd.pos_base != 0 || writes[i].cmd.row_count != RecoverN ||
          !writes[i].cmd.only_bad) begin
        fail_run(label, $sformatf(
                 "write-out %0d of columns %0d+%0d, expected tile %0d",
                 i,
                 writes[i].cmd.col_base,
                 writes[i].cmd.col_count,
                 tile
                 ));
      end
      tile++;
      if (left_at(writes[i]) == NoCycle || left_at(writes[i]) >= trace.end_at) begin
        fail_run(label, $sformatf("write-out %0d still in ev_wdma at the job end", i));
      end
    end
    if (write_head != writes.size()) fail_run(label, "ev_wdma holds a command after the job end");
    if (record.data_written != wdma_data_written) begin
      fail_run(label, $sformatf(
               "DATA_WRITTEN %0d, ev_wdma says %0d", record.data_written, wdma_data_written));
    end
  endfunction

  // Status array after every data write: the error's mark, the shards of B ERASED after OK
  // and UNRECOVERED otherwise, OK elsewhere
  function automatic void check_status(string label, bit expected, int index, logic [7:0] code);
    int status_writes = 0;
    foreach (writes[i]) begin
      if (is_data(writes[i])) continue;
      status_writes++;
      if (writes[i].taken <= last_data_left())
        fail_run(label, "status array before the write-out ended");
      if (writes[i].done == NoCycle || writes[i].done >= trace.end_at) begin
        fail_run(label, "job end before the status array's done");
      end
    end
    if (status_writes != (expected ? 1 : 0)) begin
      fail_run(label, $sformatf(
               "%0d status arrays with the record's status %0d, expected %0d",
               status_writes,
               trace.record.status,
               expected
               ));
      return;
    end
    if (!expected) return;
    for (int i = 0; i < RecoverN; i++) begin
      bit marked = i >= ErasedIndex && i < ErasedIndex + erased;
      logic [7:0] want = marked ? ev_pkg::ShardUnrecovered : ev_pkg::ShardOk;
      if (marked && trace.record.status == ev_pkg::CplOk) want = ev_pkg::ShardErased;
      if (i == index) want = code;
      if (status_bytes[i] != want) begin
        fail_run(label, $sformatf("status byte %0d is %0d, expected %0d", i, status_bytes[i], want
                 ));
      end
    end
  endfunction

  function automatic int count_data_writes();
    int count = 0;
    foreach (writes[i]) if (is_data(writes[i])) count++;
    return count;
  endfunction

  // A decode job that fails the check of tile `tile` with no event in its drain: FAILED,
  // the write-outs of the tiles before it run to their done, and ev_wdma sees no stop
  function automatic void check_failed(string label, int tile);
    check_run(label, ev_pkg::CplFailed, ev_pkg::NoShard, 0);
    check_status(label, 1, NoCycle, 8'h00);
    if (count_data_writes() != tile) begin
      fail_run(label, $sformatf(
               "%0d write-outs before the failing tile %0d", count_data_writes(), tile));
    end
    if (trace.write_stops != 0) fail_run(label, "write_stop_o pulsed in a FAILED job");
    if (trace.write_halt_rises != 0) begin
      fail_run(label, $sformatf(
               "write_halt_o high from cycle %0d in a FAILED job", trace.write_halt_first));
    end
    foreach (writes[i]) begin
      if (is_data(writes[i]) && (writes[i].cancelled || writes[i].done == NoCycle)) begin
        fail_run(label, $sformatf("write-out %0d of a passed tile cancelled", i));
      end
    end
    if (tile != 0 && !trace.record.data_written) fail_run(label, "DATA_WRITTEN clear");
  endfunction

  // The first abort or error of a FAILED job's drain, seen in cycle cut_at, takes over the
  // record and the status array as in a running job. write_halt_o rises in the next cycle
  // and stays up to the end of DRAIN, and the stop pulse reaches ev_wdma when the cut came
  // in STOP.
  function automatic void check_cut(string label, int tile, int cut_at, ev_pkg::cpl_status_e status,
                                    int index, logic [7:0] code);
    int stops_wanted = (cut_at < trace.stop_at) ? 1 : 0;
    check_run(label, status, 16'(index), 0);
    check_status(label, status != ev_pkg::CplAborted, index, code);
    if (count_data_writes() != tile) begin
      fail_run(label, $sformatf(
               "%0d write-outs before the failing tile %0d", count_data_writes(), tile));
    end
    if (trace.write_halt_rises != 1 || trace.write_halt_first != cut_at + 1) begin
      fail_run(label, $sformatf(
               "write_halt_o rose %0d times, first in cycle %0d, expected once in %0d",
               trace.write_halt_rises,
               trace.write_halt_first,
               cut_at + 1
               ));
    end
    // The halt register clears on the edge that leaves DRAIN, so it shows one cycle past it
    if (trace.write_halt_last < trace.drain_last || trace.write_halt_last > trace.drain_last + 1) begin
      fail_run(label, $sformatf(
               "write_halt_o last high in cycle %0d, DRAIN ends in %0d",
               trace.write_halt_last,
               trace.drain_last
               ));
    end
    if (trace.write_stops != stops_wanted ||
        stops_wanted != 0 && trace.write_stop_at != trace.stop_at) begin
      fail_run(label, $sformatf(
               "%0d write_stop_o pulses, last in cycle %0d, expected %0d with the stop in %0d",
               trace.write_stops,
               trace.write_stop_at,
               stops_wanted,
               trace.stop_at
               ));
    end
  endfunction

  // An abort or error before the failing check stops the job as any other
  function automatic void check_stopped(string label, ev_pkg::cpl_status_e status, int index,
                                        logic [7:0] code);
    check_run(label, status, 16'(index), 1);
    check_status(label, status != ev_pkg::CplAborted, index, code);
  endfunction

  function automatic int first_data_done();
    foreach (writes[i]) if (is_data(writes[i]) && writes[i].done != NoCycle) return writes[i].done;
    return NoCycle;
  endfunction

  function automatic void set_job(int job);
    decode_op = (job == 0) ? ev_pkg::OpRecover : ev_pkg::OpRepair;
    erased = (job == 0) ? 1 : 3;
  endfunction

  // RECOVER and REPAIR fail in tile 0, 1 or 2. The write-out done sweeps from before the
  // failing check into the drain, and the write-out is then held until 1 to 12 cycles into
  // STOP.
  task automatic failed_drain();
    int outstanding = 0;
    int held = 0;
    hold_after_halt = -1;
    for (int job = 0; job < 2; job++) begin
      set_job(job);
      for (int tile = 0; tile < 3; tile++) begin
        int taken;
        int halt;
        string label = $sformatf("failed_drain %s tile %0d reference", decode_op.name(), tile);
        fail_check = tile;
        write_latency = 1;
        run_decode(label, InjNone, 0);
        check_failed(label, tile);
        if (tile == 0) continue;
        taken = writes[tile-1].taken;
        halt  = trace.halt_first;
        for (
            int latency = (halt - taken > 4) ? halt - taken - 4 : 1;
            latency <= halt - taken + 400;
            latency++
        ) begin
          label =
              $sformatf("failed_drain %s tile %0d latency %0d", decode_op.name(), tile, latency);
          write_latency = latency;
          run_decode(label, InjNone, 0);
          check_failed(label, tile);
          if (write_out_at_halt()) outstanding++;
        end
        for (int hold = 1; hold <= 12; hold++) begin
          label = $sformatf("failed_drain %s tile %0d hold %0d", decode_op.name(), tile, hold);
          write_latency = 40;
          hold_after_halt = hold;
          hold_write = tile - 1;
          run_decode(label, InjNone, 0);
          check_failed(label, tile);
          if (writes.size() < tile || !writes[tile-1].in_halt ||
              writes[tile-1].taken != trace.halt_first + hold) begin
            fail_run(label, "the write-out was not taken in STOP when ready rose");
          end else begin
            held++;
          end
        end
        hold_after_halt = -1;
      end
    end
    set_job(0);
    if (outstanding == 0)
      fail_run("failed_drain", "no run had a write-out outstanding at the halt");
    $display(
        "ev_seq_stop_tb: failed_drain: %0d runs with a write-out outstanding at the halt, %0d taken in STOP",
        outstanding, held);
  endtask

  function automatic ev_pkg::cpl_status_e inject_status(inject_e kind);
    case (kind)
      InjAbort: return ev_pkg::CplAborted;
      InjReadFail: return ev_pkg::CplReadError;
      default: return ev_pkg::CplWriteError;
    endcase
  endfunction

  function automatic int inject_index(inject_e kind);
    case (kind)
      InjAbort: return int'(ev_pkg::NoShard);
      InjReadFail: return ReadFailIndex;
      default: return WriteFailIndex;
    endcase
  endfunction

  function automatic logic [7:0] inject_code(inject_e kind);
    case (kind)
      InjAbort: return 8'h00;
      InjReadFail: return ev_pkg::ShardReadError;
      default: return ev_pkg::ShardWriteError;
    endcase
  endfunction

  // Cycles of the reference run that the failed_cut sweeps aim at, from the dispatch
  typedef struct {
    int halt;
    int stop;
    int drain_last;
    int taken;
    int done;
    int rdma_last;
  } failed_ref_t;

  // Outcome of a run whose first event came in cycle injected_at[0], against the
  // reference: before the failing check a running job's stop, in its cycle either order,
  // from STOP to the cycle before the last of DRAIN a cut, and from the last cycle of
  // DRAIN on, when every response has been collected, nothing. Returns 1 for a cut.
  function automatic bit check_event(string label, inject_e kind, failed_ref_t ref_cycles);
    int at = injected_at[0] - dispatch_at;
    ev_pkg::cpl_status_e status = inject_status(kind);
    int index = inject_index(kind);
    logic [7:0] code = inject_code(kind);
    if (injected_at[0] == NoCycle || at >= ref_cycles.drain_last) begin
      check_failed(label, 1);
      return 0;
    end
    if (at < ref_cycles.halt - 1) begin
      check_stopped(label, status, index, code);
      return 0;
    end
    // The abort is a level, so if the failed check is taken first it cuts in STOP's first
    // cycle. A pulse in that cycle must be taken at once.
    if (at == ref_cycles.halt - 1) begin
      if (trace.mismatches == 0 || kind != InjAbort) check_stopped(label, status, index, code);
      else check_cut(label, 1, trace.halt_first, status, index, code);
      return 0;
    end
    check_cut(label, 1, injected_at[0], status, index, code);
    return 1;
  endfunction

  task automatic reference(input string label, output failed_ref_t ref_cycles);
    run_decode(label, InjNone, 0);
    check_failed(label, 1);
    ref_cycles.halt = trace.halt_first - dispatch_at;
    ref_cycles.stop = trace.stop_at - dispatch_at;
    ref_cycles.drain_last = trace.drain_last - dispatch_at;
    ref_cycles.taken = (writes.size() != 0) ? writes[0].taken - dispatch_at : NoCycle;
    ref_cycles.done = first_data_done() - dispatch_at;
    ref_cycles.rdma_last = trace.rdma_last - dispatch_at;
  endtask

  // One event kind swept over every cycle from first to last after the dispatch
  task automatic cut_sweep(input string name, input inject_e kind, input failed_ref_t ref_cycles,
                           input int first, input int last, inout int in_stop, inout int in_drain);
    for (int at = first; at <= last; at++) begin
      string label = $sformatf("%s %s at %0d", name, kind.name(), at);
      run_decode(label, kind, at);
      if (check_event(label, kind, ref_cycles)) begin
        if (injected_at[0] - dispatch_at < ref_cycles.stop) in_stop++;
        else in_drain++;
      end
    end
  endtask

  // Tile 1 of a RECOVER or REPAIR fails its check with tile 0's write-out outstanding,
  // taken before STOP or held 8 cycles into it. With the read tail the loads take SlowLoad
  // cycles, so that tile 2's loads are in flight at the failing check, and ev_rdma keeps
  // them ReadTail cycles after their cancel, past the write-out's done.
  localparam int ReadTail = 480;
  localparam int SlowLoad = 100;

  task automatic failed_case(input string test, input int job, input int hold, input bit tail,
                             output string name, output failed_ref_t ref_cycles);
    set_job(job);
    fail_check = 1;
    write_latency = 400;
    hold_after_halt = hold;
    hold_write = 0;
    read_tail = tail ? ReadTail : 0;
    load_latency = tail ? SlowLoad : LoadLatency;
    name = $sformatf("%s %s hold %0d", test, decode_op.name(), hold);
    if (tail) name = {name, " read tail"};
    reference({name, " reference"}, ref_cycles);
    if (tail && ref_cycles.rdma_last < ref_cycles.done) begin
      fail_run(name, $sformatf(
               "ev_rdma idle from cycle %0d, before the write-out's done in %0d",
               ref_cycles.rdma_last + 1,
               ref_cycles.done
               ));
    end
  endtask

  task automatic failed_restore();
    set_job(0);
    fail_check = -1;
    hold_after_halt = -1;
    read_tail = 0;
    load_latency = LoadLatency;
  endtask

  // An abort, a read fail event, a write fail event and a write done with error, each swept
  // over every cycle from just before the failing check to the one before the last of DRAIN.
  // Then pairs of events, where the second, one or two cycles after the first, changes
  // nothing.
  task automatic failed_cut();
    inject_e kinds[4] = '{InjAbort, InjReadFail, InjWriteFail, InjWriteDone};
    int in_stop[4] = '{0, 0, 0, 0};
    int in_drain[4] = '{0, 0, 0, 0};
    int pairs = 0;
    for (int job = 0; job < 2; job++) begin
      for (int hold = -1; hold <= 8; hold += 9) begin
        failed_ref_t ref_cycles;
        string name;
        failed_case("failed_cut", job, hold, 0, name, ref_cycles);
        cut_sweep(name, InjAbort, ref_cycles, ref_cycles.halt - 3, ref_cycles.drain_last - 1,
                  in_stop[0], in_drain[0]);
        cut_sweep(name, InjWriteFail, ref_cycles, ref_cycles.halt - 1, ref_cycles.drain_last - 1,
                  in_stop[2], in_drain[2]);
        cut_sweep(name, InjWriteDone, ref_cycles, ref_cycles.halt - 1, ref_cycles.drain_last - 1,
                  in_stop[3], in_drain[3]);

        failed_case("failed_cut", job, hold, 1, name, ref_cycles);
        cut_sweep(name, InjReadFail, ref_cycles, ref_cycles.halt - 1, ref_cycles.drain_last - 1,
                  in_stop[1], in_drain[1]);
        foreach (kinds[first]) begin
          foreach (kinds[second]) begin
            int points[3] = '{
                ref_cycles.halt,
                ref_cycles.stop,
                (ref_cycles.stop + ref_cycles.done) / 2
            };
            // A write error needs the write-out in ev_wdma, which a write done with error ends
            if (first == second || kinds[second] == InjWriteDone) continue;
            if (kinds[first] == InjWriteDone && kinds[second] == InjWriteFail) continue;
            foreach (points[p]) begin
              if (kinds[first] inside {InjWriteFail, InjWriteDone} && points[p] < ref_cycles.taken)
                continue;
              for (int gap = 1; gap <= 2; gap++) begin
                string label = $sformatf(
                    "%s %s at %0d then %s %0d later",
                    name,
                    kinds[first].name(),
                    points[p],
                    kinds[second].name(),
                    gap
                );
                run_decode(label, kinds[first], points[p], kinds[second], points[p] + gap);
                if (injected_at[0] - dispatch_at != points[p]) begin
                  fail_run(label, "first event not sent in its cycle");
                end else if (injected_at[1] == NoCycle) begin
                  fail_run(label, "second event not sent");
                end else begin
                  void'(check_event(label, kinds[first], ref_cycles));
                  pairs++;
                end
              end
            end
          end
        end
      end
    end
    failed_restore();
    foreach (kinds[i]) begin
      if (in_stop[i] == 0 || in_drain[i] == 0) begin
        fail_run("failed_cut", $sformatf("%s: no cut in STOP or none in DRAIN", kinds[i].name()));
      end
      $display("ev_seq_stop_tb: failed_cut: %s: %0d runs cut in STOP, %0d in DRAIN",
               kinds[i].name(), in_stop[i], in_drain[i]);
    end
    $display("ev_seq_stop_tb: failed_cut: %0d runs with a second event", pairs);
  endtask

  // Every event kind in the last two cycles of DRAIN and the first two after it, with and
  // without the read tail. An event in the cycle before the last still cuts, and from
  // the last on the job stays FAILED.
  task automatic failed_cut_end();
    inject_e kinds[4] = '{InjAbort, InjReadFail, InjWriteFail, InjWriteDone};
    int cuts = 0;
    for (int job = 0; job < 2; job++) begin
      for (int hold = -1; hold <= 8; hold += 9) begin
        for (int tail = 0; tail < 2; tail++) begin
          failed_ref_t ref_cycles;
          string name;
          int in_stop = 0;
          int in_drain = 0;
          failed_case("failed_cut_end", job, hold, tail[0], name, ref_cycles);
          foreach (kinds[i]) begin
            cut_sweep(name, kinds[i], ref_cycles, ref_cycles.drain_last - 1,
                      ref_cycles.drain_last + 2, in_stop, in_drain);
          end
          cuts += in_stop + in_drain;
        end
      end
    end
    failed_restore();
    $display("ev_seq_stop_tb: failed_cut_end: %0d runs cut at the end of DRAIN", cuts);
  endtask

  // No check fails. An abort, a read error while a load is in ev_rdma and a shard-write
  // error while a write-out is in ev_wdma, swept over the job: write_stop_o and write_halt_o
  // equal job_stop_o and job_halt_o in every cycle.
  task automatic other_stops();
    int job_cycles;
    int last_done;
    int pointers_done;
    string label = "other_stops reference";
    fail_check = -1;
    write_latency = 300;
    hold_after_halt = -1;
    run_decode(label, InjNone, 0);
    check_run(label, ev_pkg::CplOk, ev_pkg::NoShard, 1);
    check_status(label, 1, NoCycle, 8'h00);
    job_cycles = trace.end_at - dispatch_at;
    last_done = last_data_left() - dispatch_at;
    pointers_done = trace.pointers_done_at - dispatch_at;
    for (inject_e kind = InjAbort; kind <= InjWriteFail; kind = inject_e'(kind + 1)) begin
      int outstanding = 0;
      for (int at = 1; at < job_cycles; at += 3) begin
        ev_pkg::cpl_status_e status;
        logic [15:0] index = ev_pkg::NoShard;
        logic [7:0] code = 8'h00;
        label = $sformatf("other_stops %s at %0d", kind.name(), at);
        run_decode(label, kind, at);
        case (kind)
          InjAbort: status = ev_pkg::CplAborted;
          InjReadFail: begin
            status = ev_pkg::CplReadError;
            index  = 16'(ReadFailIndex);
            code   = ev_pkg::ShardReadError;
          end
          default: begin
            status = ev_pkg::CplWriteError;
            index  = 16'(WriteFailIndex);
            code   = ev_pkg::ShardWriteError;
          end
        endcase
        // A read error up to the pointer list's done is the pointer list's, and an abort
        // after the last write-out's done meets a job that has finished its data
        if (kind == InjReadFail && injected_at[0] != NoCycle &&
            injected_at[0] - dispatch_at <= pointers_done) begin
          index = 16'hFFFE;
          code  = 8'h00;
        end
        if (injected_at[0] == NoCycle || kind == InjAbort && at >= last_done &&
            trace.record.status == ev_pkg::CplOk) begin
          status = ev_pkg::CplOk;
          index  = ev_pkg::NoShard;
          code   = 8'h00;
        end
        check_run(label, status, index, 1);
        check_status(label, status != ev_pkg::CplAborted && index != 16'hFFFE, int'(index), code);
        if (status != ev_pkg::CplOk && write_out_at_halt()) outstanding++;
      end
      if (outstanding == 0) fail_run(label, "no run stopped with a write-out outstanding");
      $display("ev_seq_stop_tb: other_stops: %s: %0d runs stopped with a write-out outstanding",
               kind.name(), outstanding);
    end
  endtask

  initial begin
    string name;
    int errors;
    int sweep_errors;
    if (!$value$plusargs("test=%s", name)) name = "stop";
    errors = 0;
    overlaps = 0;
    window_hits = 0;
    test_errors = 0;
    if (name != "stop") begin
      case (name)
        "failed_drain": failed_drain();
        "failed_cut": failed_cut();
        "failed_cut_end": failed_cut_end();
        "other_stops": other_stops();
        default: fail_run(name, "unknown test");
      endcase
      errors = test_errors + overlaps;
      if (errors != 0) $display("ev_seq_stop_tb: %s: FAIL (%0d errors)", name, errors);
      else $display("ev_seq_stop_tb: %s: PASS", name);
      $finish;
    end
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
