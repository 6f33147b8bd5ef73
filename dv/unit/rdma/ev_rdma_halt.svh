// Halt: ev_seq's stop level ends a job's reads long before its stop pulse, and an error
// response for a load it cancelled still gives the job's read fail event

class ev_rdma_halt;

  ev_rdma_env env;
  string name = "halt";
  int unsigned tag = 96;

  // A burst of a cancelled command never enters the two-entry AR queue after the first
  // cycle of the halt, so at most two ARs of the job go out for the first time after it,
  // and with ARREADY always high the last of them at most two cycles later
  localparam int unsigned LateArLimit = 2;
  localparam int unsigned LateCycleLimit = 2;

  // Event after the error beat, as in the read_fail test
  localparam int unsigned FailLimit = 8;

  bit watching;
  longint unsigned halt_cycle;
  int unsigned late_ars;
  longint unsigned last_ar_cycle;
  int unsigned halt_desc_ars;

  function new(ev_rdma_env env);
    this.env = env;
  endfunction

  function int unsigned next_tag();
    tag = (tag + 1) % 256;
    return tag;
  endfunction

  function bit is_descriptor(longint unsigned addr);
    return addr >= env.desc_base && addr < env.desc_base + 64 * env.desc_slots;
  endfunction

  // Every AR presented for the first time after the halt's first cycle
  task watch_ar();
    bit held = 0;
    forever begin
      @(posedge env.vif.clk_i);
      #(SampleDelay);
      if (!env.vif.rst_ni) begin
        held = 0;
        continue;
      end
      if (env.mem.vif.req.ar_valid && !held && watching && env.ctrl.cycle > halt_cycle) begin
        longint unsigned addr = env.mem.vif.req.ar.addr;
        if (is_descriptor(addr)) begin
          halt_desc_ars++;
        end else begin
          late_ars++;
          last_ar_cycle = env.ctrl.cycle;
          if (late_ars > LateArLimit && late_ars <= LateArLimit + 4) begin
            ev_tb_log::error(name, $sformatf(
                             "AR %0d of the job to %0h, %0d cycles after the halt rose",
                             late_ars,
                             addr,
                             env.ctrl.cycle - halt_cycle
                             ));
          end
        end
      end
      held = env.mem.vif.req.ar_valid && !env.mem.vif.rsp.ar_ready;
    end
  endtask

  // Rows 0 .. rows - 1 of the job, one or two bursts a row, so that a far memory's
  // 64 reads in flight hold the rest of the load back
  function load_cmd_t long_rows(bit half, int unsigned rows, int unsigned lg_cols);
    return env.rows_cmd(half, lg_cols, 0, rows, 0, 0, 1 << lg_cols, 0, 0, next_tag());
  endfunction

  task raise_halt();
    env.drive_edge();
    env.vif.job_halt = 1;
    halt_cycle = env.ctrl.cycle;
    late_ars = 0;
    halt_desc_ars = 0;
    watching = 1;
    env.spad.arm_stop(halt_cycle);
    foreach (env.pending[i]) begin
      env.pending[i].cancelled = 1;
      env.pending[i].cancel_cycle = halt_cycle;
    end
  endtask

  // The stop pulse follows in the cycle after the halt's last
  task end_halt();
    env.drive_edge();
    env.vif.job_halt = 0;
    env.vif.job_stop = 1;
    env.drive_edge();
    env.vif.job_stop = 0;
  endtask

  // A long load in flight, the halt held for many cycles with a command accepted during
  // it, then the stop. Kind 0 has two long loads, kind 1 a pointer list ahead of one and
  // kind 2 the DELTA new data ahead of one. With far memory a read of the first load in
  // flight at the halt returns an error (a row of shard position 1, or the pointer list).
  task halted_job(int unsigned round);
    int unsigned kind = round % 3;
    bit far = (round / 2) % 2 == 0;
    int unsigned ready = (round % 2 == 1) ? 60 : 100;
    int unsigned rows = MaxRows < 256 ? MaxRows : 256;
    int unsigned lg_cols = max_lg_cols(rows) > 6 ? 6 : max_lg_cols(rows);
    int unsigned shard_bytes = 4 * SymBytes << lg_cols;
    int unsigned halt_cycles = $urandom_range(2000, 1200);
    int unsigned desc_before;
    ev_dma_job job = env.make_job(MaxRows, 4, shard_bytes, round >= 4, 0, 0);
    int unsigned fails = env.fails;
    int unsigned bad_index = kind == 1 ? 16'hFFFE : job.list_index(1);
    ev_rdma_load late;
    load_cmd_t cmd;
    if (far) env.mem.set_far();
    else env.mem.set_fast();
    env.mem.set_backpressure(ready);
    env.spad.ready_percent = ready;
    env.start_job(job);
    if (far && kind == 1) begin
      env.mem.add_error_range(job.ptr_list_addr + 8 * (3 * round % job.n), 8, 1, 0,
                              ev_pkg::AxiRespDecerr);
    end else if (far) begin
      env.mem.add_error_range(job.shard_addr(bad_index), SymBytes, 1, 0, ev_pkg::AxiRespSlverr);
    end

    case (kind)
      0: begin
        env.table_loaded = 0;
        env.send_load(env.pointers_cmd(next_tag()));
        env.wait_loads();
        env.table_loaded = 1;
        env.send_load(long_rows(0, rows, lg_cols));
      end
      1: begin
        env.table_loaded = 0;
        env.send_load(env.pointers_cmd(next_tag()));
      end
      default: begin
        env.table_loaded = 0;
        env.send_load(env.pointers_cmd(next_tag()));
        env.wait_loads();
        env.table_loaded = 1;
        cmd = env.rows_cmd(0, lg_cols, 0, 1, rows - 1, 0, 1 << lg_cols, 0, 0, next_tag());
        cmd.kind = ev_pkg::LoadDelta;
        env.send_load(cmd);
      end
    endcase
    env.send_load(long_rows(1, rows, lg_cols));
    env.wait_cycles($urandom_range(60, 20));
    if (env.mem.outstanding_reads() == 0) ev_tb_log::error(name, "no read out at the halt");
    ev_tb_log::info(name, $sformatf(
                    "round %0d: halt with %0d reads in flight, held %0d cycles",
                    round,
                    env.mem.outstanding_reads(),
                    halt_cycles
                    ));
    raise_halt();

    // A command accepted during the halt is cancelled as it is taken
    env.wait_cycles($urandom_range(100, 10));
    env.desc_enable = 1;
    desc_before = env.desc_checked;
    cmd = env.rows_cmd(round % 2, lg_cols, 8, 8, 0, 0, 1 << lg_cols, 0, 1, next_tag());
    if (kind == 2) begin
      cmd.kind = ev_pkg::LoadDelta;
      cmd.row_count = 1;
    end
    env.send_load(cmd);
    late = env.pending[$];
    late.cancelled = 1;
    late.cancel_cycle = late.accepted_cycle;
    while (env.ctrl.cycle < halt_cycle + halt_cycles) env.wait_cycles(1);
    env.desc_enable = 0;
    if (env.desc_checked == desc_before) begin
      ev_tb_log::error(name, "no descriptor fetch answered during the halt");
    end
    end_halt();

    // Every beat still returns and is taken, and nothing of the job is issued after it
    env.wait_idle();
    env.wait_loads();
    env.mem.clear_error_ranges();
    watching = 0;
    if (far) check_event(round, fails, bad_index);
    else if (env.fails != fails) begin
      ev_tb_log::error(
          name, $sformatf(
          "round %0d: %0d read fail events with no error response", round, env.fails - fails));
    end
    if (late_ars > LateArLimit) begin
      ev_tb_log::error(name, $sformatf(
                       "round %0d: %0d ARs of the job after the halt rose, limit %0d",
                       round,
                       late_ars,
                       LateArLimit
                       ));
    end else if (ready == 100 && late_ars != 0 && last_ar_cycle > halt_cycle + LateCycleLimit) begin
      ev_tb_log::error(name, $sformatf(
                       "round %0d: AR of the job %0d cycles after the halt rose, limit %0d",
                       round,
                       last_ar_cycle - halt_cycle,
                       LateCycleLimit
                       ));
    end
    $display("halt: round %0d: %0d job ARs after the halt rose, last at +%0d, %0d descriptor ARs",
             round, late_ars, late_ars == 0 ? 0 : last_ar_cycle - halt_cycle, halt_desc_ars);

    // The same halves afterwards, loaded and checked in full
    env.mem.set_fast();
    env.start_job(job);
    load_pointers();
    env.send_load(env.rows_cmd(0, lg_cols, 0, rows, 0, 0, 1 << lg_cols, 0, 1, next_tag()));
    env.send_load(env.rows_cmd(1, lg_cols, 0, rows, 0, 0, 1 << lg_cols, 0, 0, next_tag()));
    env.wait_loads();
    env.wait_idle();
  endtask

  // The error beat came after the halt rose, and gave exactly one event in time
  function void check_event(int unsigned round, int unsigned fails, int unsigned index);
    longint unsigned delay = env.fail_cycle - env.error_cycle;
    if (env.error_beats == 0 || env.error_cycle <= halt_cycle) begin
      ev_tb_log::error(
          name, $sformatf(
          "round %0d: no error beat after the halt rose (%0d error beats)", round, env.error_beats
          ));
    end else if (env.fails != fails + 1) begin
      ev_tb_log::error(name, $sformatf(
                       "round %0d: %0d read fail events for a load cancelled by the halt, expected one",
                       round,
                       env.fails - fails
                       ));
    end else if (env.fail_index != index) begin
      ev_tb_log::error(name, $sformatf(
                       "round %0d: event names %0h, expected %0h", round, env.fail_index, index));
    end else begin
      $display("halt: round %0d: error beat %0d cycles after the halt rose, event %0d cycles later",
               round, env.error_cycle - halt_cycle, delay);
      if (env.fail_cycle < env.error_cycle || delay > FailLimit + env.error_wait) begin
        ev_tb_log::error(name, $sformatf(
                         "round %0d: event %0d cycles after the error beat, limit %0d",
                         round,
                         delay,
                         FailLimit + env.error_wait
                         ));
      end
    end
  endfunction

  task load_pointers();
    env.table_loaded = 0;
    env.send_load(env.pointers_cmd(next_tag()));
    env.wait_loads();
    env.table_loaded = 1;
  endtask

  // Largest tile width (log2) for rows rows in one half
  function int unsigned max_lg_cols(int unsigned rows);
    int unsigned lg_rows = $clog2(rows);
    int unsigned lg_half = $clog2(Cfg.half_symbols);
    int unsigned limit = lg_half - lg_rows;
    return limit > 15 ? 15 : limit;
  endfunction

  task run();
    fork
      watch_ar();
    join_none
    for (int unsigned round = 0; round < 8; round++) halted_job(round);
  endtask
endclass
