// Memory models, the cycle loop and the scoreboard of the ev_seq unit testbench

class ev_seq_tb_env;
  longint unsigned cycle;
  int errors;
  bit quiet;

  ev_model_pkg::ev_gf gf;
  ev_model_pkg::ev_fft fft;

  ev_seq_tb_csr csr;
  ev_seq_tb_rdma rdma;
  ev_seq_tb_xform xform;
  ev_seq_tb_wdma wdma;
  ev_seq_tb_plan plan;
  ev_seq_tb_job job;

  // Scratchpad halves, parity buffer and the shards as ev_wdma writes them
  ev_model_pkg::ev_sym_t spad[][];
  ev_model_pkg::ev_sym_t pbuf[];
  ev_model_pkg::ev_sym_t shards[][];
  bit written[][];
  byte unsigned status_bytes[];
  bit status_seen;

  // Progress through the reference plan
  int unsigned load_index;
  int unsigned pass_index;
  int unsigned write_index;
  int unsigned starts;
  int unsigned stops;
  longint unsigned stop_cycle;
  bit in_job;

  // Results of the last job
  longint unsigned last_cycles;

  function new();
    gf = new(Cfg.sym_width);
    fft = new(gf);
    csr = new(this);
    rdma = new(this);
    xform = new(this);
    wdma = new(this);
    plan = new();
    spad = new[2];
    spad[0] = new[Cfg.half_symbols];
    spad[1] = new[Cfg.half_symbols];
    pbuf = new[Cfg.pbuf_symbols];
    cycle = 0;
    errors = 0;
    quiet = 0;
    in_job = 0;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 20) $display("ev_seq_tb: ERROR at cycle %0d: %s", cycle, what);
  endfunction

  function void note(string what);
    if (!quiet) $display("ev_seq_tb: %s", what);
  endfunction

  // Memory models
  function void spad_write(bit half, int unsigned lg_cols, int unsigned row, int unsigned col,
                           ev_model_pkg::ev_sym_t value);
    longint unsigned index = (longint'(row) << lg_cols) + col;
    if (col >= (1 << lg_cols) || index >= Cfg.half_symbols) begin
      fail($sformatf(
           "scratchpad write outside the half: row %0d col %0d lg_cols %0d", row, col, lg_cols));
      return;
    end
    spad[half][index] = value;
  endfunction

  function ev_model_pkg::ev_sym_t spad_read(bit half, int unsigned lg_cols, int unsigned row,
                                            int unsigned col);
    longint unsigned index = (longint'(row) << lg_cols) + col;
    if (col >= (1 << lg_cols) || index >= Cfg.half_symbols) begin
      fail($sformatf(
           "scratchpad read outside the half: row %0d col %0d lg_cols %0d", row, col, lg_cols));
      return '0;
    end
    return spad[half][index];
  endfunction

  function void pbuf_write(int unsigned lg_cols, int unsigned row, int unsigned col,
                           ev_model_pkg::ev_sym_t value);
    longint unsigned index = (longint'(row) << lg_cols) + col;
    if (col >= (1 << lg_cols) || index >= Cfg.pbuf_symbols) begin
      fail($sformatf("parity buffer write outside: row %0d col %0d lg_cols %0d", row, col, lg_cols
           ));
      return;
    end
    pbuf[index] = value;
  endfunction

  function ev_model_pkg::ev_sym_t pbuf_read(int unsigned lg_cols, int unsigned row,
                                            int unsigned col);
    longint unsigned index = (longint'(row) << lg_cols) + col;
    if (col >= (1 << lg_cols) || index >= Cfg.pbuf_symbols) begin
      fail($sformatf("parity buffer read outside: row %0d col %0d lg_cols %0d", row, col, lg_cols));
      return '0;
    end
    return pbuf[index];
  endfunction

  function void shard_write(int unsigned position, longint unsigned symbol,
                            ev_model_pkg::ev_sym_t value);
    int unsigned list_index;
    if (position >= job.t()) begin
      fail($sformatf("write to position %0d, which is not a parity position", position));
      return;
    end
    if (symbol >= job.symbols()) begin
      fail($sformatf("write to symbol %0d of a %0d-symbol shard", symbol, job.symbols()));
      return;
    end
    list_index = job.list_index_of(position);
    shards[list_index][symbol] = value;
    written[list_index][symbol] = 1;
  endfunction

  // Scratchpad and parity buffer start with leftovers, as after an earlier job
  function void scramble();
    foreach (spad[half]) foreach (spad[half][i]) spad[half][i] = ev_model_pkg::ev_sym_t'($urandom);
    foreach (pbuf[i]) pbuf[i] = ev_model_pkg::ev_sym_t'($urandom);
  endfunction

  // Plan checks, called by the agents at each command
  function void check_load(load_cmd_t cmd);
    load_cmd_t expected;
    if (!in_job || stops != 0) begin
      fail("load command outside a running job");
      return;
    end
    if (load_index >= plan.loads.size() || (job.pointer_error_late && load_index > 1)) begin
      fail("load command beyond the plan");
      return;
    end
    expected = plan.loads[load_index];
    load_index++;
    if (cmd.kind != expected.kind || cmd.row_count != expected.row_count ||
        (cmd.kind == ev_pkg::LoadRows &&
         (cmd.pos_base != expected.pos_base || cmd.dst_row != expected.dst_row ||
          cmd.lg_cols != expected.lg_cols || cmd.col_base != expected.col_base ||
          cmd.col_count != expected.col_count || cmd.skip_bad != expected.skip_bad ||
          cmd.zero_detect != expected.zero_detect))) begin
      fail($sformatf(
           "load %0d: kind %0d pos %0d rows %0d col %0d+%0d lg_cols %0d, expected kind %0d pos %0d rows %0d col %0d+%0d lg_cols %0d",
           load_index - 1,
           cmd.kind,
           cmd.pos_base,
           cmd.row_count,
           cmd.col_base,
           cmd.col_count,
           cmd.lg_cols,
           expected.kind,
           expected.pos_base,
           expected.row_count,
           expected.col_base,
           expected.col_count,
           expected.lg_cols
           ));
    end
  endfunction

  function void check_pass(pass_t pass);
    pass_t expected;
    if (!in_job || stops != 0) begin
      fail("pass outside a running job");
      return;
    end
    if (pass_index >= plan.passes.size()) begin
      fail("pass beyond the plan");
      return;
    end
    expected = plan.passes[pass_index];
    pass_index++;
    if (pass.mode != expected.mode || pass.src != expected.src || pass.dst != expected.dst ||
        pass.lg_size != expected.lg_size || pass.first_layer != expected.first_layer ||
        pass.num_layers != expected.num_layers || pass.row_base != expected.row_base ||
        pass.beta != expected.beta || pass.lg_cols != expected.lg_cols ||
        pass.col_count != expected.col_count || pass.mask_bad_rows != expected.mask_bad_rows ||
        pass.last_of_transform != expected.last_of_transform) begin
      fail($sformatf(
           "pass %0d: mode %0d src %0d dst %0d size %0d layers %0d:%0d beta %0h cols %0d/%0d last %0d, expected mode %0d src %0d dst %0d size %0d layers %0d:%0d beta %0h cols %0d/%0d last %0d",
           pass_index - 1,
           pass.mode,
           pass.src,
           pass.dst,
           pass.lg_size,
           pass.first_layer,
           pass.num_layers,
           pass.beta,
           pass.col_count,
           pass.lg_cols,
           pass.last_of_transform,
           expected.mode,
           expected.src,
           expected.dst,
           expected.lg_size,
           expected.first_layer,
           expected.num_layers,
           expected.beta,
           expected.col_count,
           expected.lg_cols,
           expected.last_of_transform
           ));
    end
  endfunction

  function void check_write(write_cmd_t cmd);
    write_cmd_t expected;
    if (!in_job) begin
      fail("write command outside a running job");
      return;
    end
    if (cmd.kind == ev_pkg::WriteStatus) begin
      foreach (wdma.pending[i]) begin
        if (wdma.pending[i].cmd.kind != ev_pkg::WriteStatus)
          fail("status array before the data writes completed");
      end
      if (cmd.row_count != job.n) fail("WriteStatus row count is not n");
      status_seen = 1;
      return;
    end
    if (stops != 0) begin
      fail("data write command after the stop");
      return;
    end
    if (write_index >= plan.writes.size()) begin
      fail("write command beyond the plan");
      return;
    end
    expected = plan.writes[write_index];
    write_index++;
    if (cmd.kind != expected.kind || cmd.pos_base != expected.pos_base ||
        cmd.row_count != expected.row_count || cmd.col_base != expected.col_base ||
        cmd.col_count != expected.col_count || cmd.only_bad != expected.only_bad ||
        (cmd.kind == ev_pkg::WriteRows && (cmd.src != expected.src || cmd.lg_cols != expected.lg_cols))) begin
      fail($sformatf(
           "write %0d: kind %0d col %0d+%0d, expected kind %0d col %0d+%0d",
           write_index - 1,
           cmd.kind,
           cmd.col_base,
           cmd.col_count,
           expected.kind,
           expected.col_base,
           expected.col_count
           ));
    end
  endfunction

  // Job start and end, from the ev_csr agent
  function void job_accepted();
    job = csr.job;
    plan.build(job);
    load_index = 0;
    pass_index = 0;
    write_index = 0;
    starts = 0;
    stops = 0;
    status_seen = 0;
    in_job = 1;
    shards = new[job.n];
    written = new[job.n];
    if (job.runs_data()) begin
      foreach (shards[i]) begin
        shards[i]  = new[job.symbols()];
        written[i] = new[job.symbols()];
      end
    end
    status_bytes = new[job.n];
    foreach (status_bytes[i]) status_bytes[i] = 8'hEE;
  endfunction

  function bit idle_models();
    return rdma.pending.size() == 0 && wdma.pending.size() == 0 && xform.inflight.size() == 0;
  endfunction

  function void job_ended(ev_pkg::job_end_t record);
    ev_pkg::cpl_status_e expected_status;
    logic [15:0] expected_index;
    byte unsigned shard_code;
    bit expect_status_array;
    int unsigned mismatches = 0;
    in_job = 0;
    last_cycles = csr.end_cycle - csr.start_cycle;

    if (record.tag != job.tag || record.queue != job.queue || record.ring_index != job.ring_index) begin
      fail($sformatf(
           "%s: job end names tag %0h queue %0d ring %0d",
           job.name,
           record.tag,
           record.queue,
           record.ring_index
           ));
    end
    if (record.bad_count != 0 || record.solves != 0 || record.unlocated != 0) begin
      fail($sformatf(
           "%s: bad count %0d solves %0d unlocated %0d, expected zero",
           job.name,
           record.bad_count,
           record.solves,
           record.unlocated
           ));
    end

    // Outcome
    expected_index = ev_pkg::NoShard;
    shard_code = ev_pkg::ShardOk;
    if (job.expect_invalid) expected_status = ev_pkg::CplInvalid;
    else if (job.abort_on_read_fail) expected_status = ev_pkg::CplAborted;
    else if (job.pointer_error) begin
      expected_status = ev_pkg::CplReadError;
      expected_index  = 16'hFFFE;
    end else if (job.read_error_index >= 0) begin
      expected_status = ev_pkg::CplReadError;
      expected_index = 16'(job.read_error_index);
      shard_code = ev_pkg::ShardReadError;
    end else if (job.write_error_index >= 0) begin
      expected_status = ev_pkg::CplWriteError;
      expected_index = 16'(job.write_error_index);
      shard_code = ev_pkg::ShardWriteError;
    end else if (job.abort_cycle >= 0 && record.status == ev_pkg::CplAborted) begin
      expected_status = ev_pkg::CplAborted;
    end else expected_status = ev_pkg::CplOk;

    if (record.status != expected_status || record.error_index != expected_index) begin
      fail($sformatf(
           "%s: status %0d index %0h, expected %0d index %0h",
           job.name,
           record.status,
           record.error_index,
           expected_status,
           expected_index
           ));
    end

    // Traffic
    if (job.expect_invalid && (starts != 0 || load_index != 0 || pass_index != 0 || write_index != 0)) begin
      fail($sformatf("%s: INVALID job started (%0d starts, %0d loads)", job.name, starts, load_index
           ));
    end
    if (!job.expect_invalid && starts != 1) fail($sformatf("%s: %0d job starts", job.name, starts));
    if (expected_status == ev_pkg::CplOk && stops != 0)
      fail($sformatf("%s: stop in a job that ended OK", job.name));
    if (expected_status != ev_pkg::CplOk && !job.expect_invalid && stops != 1) begin
      fail($sformatf("%s: %0d stops in a stopped job", job.name, stops));
    end
    if (record.status_write_error != (job.status_write_error && status_seen)) begin
      fail($sformatf(
           "%s: status_write_error %0d, expected %0d",
           job.name,
           record.status_write_error,
           job.status_write_error && status_seen
           ));
    end
    if (record.data_written != (wdma.data_written && !job.expect_invalid)) begin
      fail(
          $sformatf(
          "%s: DATA_WRITTEN %0d, ev_wdma says %0d", job.name, record.data_written, wdma.data_written
          ));
    end

    // Status array
    expect_status_array = job.status_en && (expected_status == ev_pkg::CplOk ||
        expected_status == ev_pkg::CplWriteError ||
        (expected_status == ev_pkg::CplReadError && !job.pointer_error));
    if (status_seen != expect_status_array) begin
      fail($sformatf(
           "%s: status array written %0d, expected %0d", job.name, status_seen, expect_status_array
           ));
    end else if (status_seen) begin
      foreach (status_bytes[i]) begin
        byte unsigned expected_byte = (i == int'(expected_index)) ? shard_code : ev_pkg::ShardOk;
        if (status_bytes[i] != expected_byte) begin
          fail($sformatf(
               "%s: status byte %0d is %0d, expected %0d",
               job.name,
               i,
               status_bytes[i],
               expected_byte
               ));
          break;
        end
      end
    end

    // Plan and parity of a job that ran to its end
    if (expected_status == ev_pkg::CplOk) begin
      if (load_index != plan.loads.size() || pass_index != plan.passes.size() ||
          write_index != plan.writes.size()) begin
        fail($sformatf(
             "%s: %0d/%0d loads, %0d/%0d passes, %0d/%0d writes",
             job.name,
             load_index,
             plan.loads.size(),
             pass_index,
             plan.passes.size(),
             write_index,
             plan.writes.size()
             ));
      end
      for (int unsigned i = 0; i < job.t(); i++) begin
        for (int unsigned p = 0; p < job.symbols(); p++) begin
          int unsigned list_index = job.k() + i;
          if (!written[list_index][p] || shards[list_index][p] != job.parity[i][p]) begin
            mismatches++;
            if (mismatches <= 4) begin
              fail($sformatf(
                   "%s: parity %0d symbol %0d is %0h (written %0d), expected %0h",
                   job.name,
                   i,
                   p,
                   shards[list_index][p],
                   written[list_index][p],
                   job.parity[i][p]
                   ));
            end
          end
        end
      end
    end
    note($sformatf(
         "%s: status %0d in %0d cycles, %0d loads, %0d passes, %0d writes",
         job.describe(),
         record.status,
         last_cycles,
         load_index,
         pass_index,
         write_index
         ));
  endfunction

  // Checks on the DUT outputs in every cycle
  function void monitor();
    if (job_start) begin
      starts++;
      if (!in_job) fail("job start outside a job");
      if (job_ctx.opcode != ev_pkg::opcode_e'(job.opcode) || job_ctx.n != job.n ||
          job_ctx.lg_t != job.lg_t || job_ctx.shard_bytes != job.shard_bytes ||
          job_ctx.ptr_list_addr != job.ptr_list_addr || job_ctx.status_addr != job.status_addr ||
          job_ctx.delta_addr != job.delta_addr || job_ctx.delta_index != job.delta_index ||
          job_ctx.lg_n != 4'(ev_seq_tb_plan::lg2(
              job.n
          ))) begin
        fail("job context does not match the descriptor");
      end
    end
    if (job_stop) begin
      stops++;
      stop_cycle = cycle;
      if (starts == 0) fail("job stop before the job start");
    end

    // No job of this testbench fails a check, so ev_wdma gets exactly the job's stop and halt,
    // also when a read fail event comes after the stop
    if (write_stop != job_stop || write_halt != job_halt) begin
      fail($sformatf(
           "write_stop_o %0d write_halt_o %0d against job_stop_o %0d job_halt_o %0d",
           write_stop,
           write_halt,
           job_stop,
           job_halt
           ));
    end
    if (job_end_valid && !idle_models()) fail("job end while commands or passes are outstanding");
    if (!in_job && (load_valid || write_valid || pass_valid || status_valid)) begin
      fail("command offered outside a job");
    end
    if (in_job && idle && csr.start_cycle != cycle) fail("ev_seq idle during a job");
  endfunction

  task automatic run_cycle();
    @(posedge clk_i);
    csr.sample();
    rdma.sample();
    xform.sample();
    wdma.sample();
    monitor();
    #1;
    cycle++;
    csr.drive();
    rdma.drive();
    xform.drive();
    wdma.drive();
  endtask

  task automatic run_job(ev_seq_tb_job next, longint unsigned timeout);
    if (next.runs_data()) scramble();
    csr.offer(next);
    wait_job(next, timeout);
  endtask

  // A job that offers no command for StallCycles has hung, far sooner than its timeout
  localparam int unsigned StallCycles = 100_000;

  task automatic wait_job(ev_seq_tb_job next, longint unsigned timeout);
    longint unsigned limit = cycle + timeout;
    int unsigned quiet = 0;
    while (!csr.ended && cycle < limit && quiet < StallCycles) begin
      run_cycle();
      quiet = (load_valid || write_valid || pass_valid || status_valid) ? 0 : quiet + 1;
    end
    if (!csr.ended && quiet >= StallCycles) begin
      fail($sformatf("%s: watchdog: no command offered for %0d cycles", next.name, StallCycles));
    end else if (!csr.ended) begin
      fail($sformatf("%s: no job end within %0d cycles", next.name, timeout));
    end
    csr.clear();
  endtask

  task automatic idle_cycles(int unsigned count);
    repeat (count) run_cycle();
  endtask

  // Models back to their reset state, for a reset of the DUT
  function void reset_models();
    csr.clear();
    rdma.clear();
    xform.clear();
    wdma.clear();
    in_job = 0;
  endfunction
endclass
