// Tests of the ev_seq unit testbench, chosen with +test=<name>

class ev_seq_tb_tests;
  ev_seq_tb_env env;
  int unsigned  serial;

  function new();
    env = new();
    serial = 0;
  endfunction

  // Reset with every input at rest. A job given here is offered from the first reset
  // cycle on, so it meets the first cycle after reset.
  task automatic reset_dut(int unsigned cycles, ev_seq_tb_job offered = null);
    rst_ni = 1'b0;
    env.reset_models();
    job_valid = 1'b0;
    job_in = '0;
    job_end_ready = 1'b0;
    job_abort = 1'b0;
    load_ready = 1'b0;
    load_done_valid = 1'b0;
    load_done = '0;
    rdma_idle = 1'b1;
    write_ready = 1'b0;
    write_done_valid = 1'b0;
    write_done = '0;
    write_fail_valid = 1'b0;
    write_fail_index = '0;
    read_fail_valid = 1'b0;
    read_fail_index = '0;
    status_ready = 1'b0;
    wdma_idle = 1'b1;
    wdma_data_written = 1'b0;
    pass_ready = 1'b0;
    pass_done_valid = 1'b0;
    pass_done = '0;
    pbuf_req_valid = 1'b0;
    pbuf_req = '0;
    if (offered != null) begin
      if (offered.runs_data()) env.scramble();
      env.csr.offer(offered);
      env.csr.drive();
    end
    repeat (cycles) begin
      @(posedge clk_i);
      if (job_ready || job_end_valid || load_valid || write_valid || status_valid || pass_valid ||
          job_start || job_stop || write_stop) begin
        env.fail("ev_seq offers or accepts a transfer in reset");
      end
      #1;
      env.cycle++;
    end
    rst_ni = 1'b1;
  endtask

  function ev_seq_tb_job encode(int unsigned n, int unsigned lg_t, int unsigned shard_bytes,
                                int unsigned zero_percent = 0, bit zero_stripe = 0);
    ev_seq_tb_job job = new($sformatf("job%0d", serial++));
    job.n = n;
    job.lg_t = lg_t;
    job.shard_bytes = shard_bytes;
    job.fill(zero_percent, zero_stripe);
    job.compute_parity(env.fft);
    return job;
  endfunction

  // An ENCODE shape fits the build when lg N is at most lg_n_max
  function bit fits(int unsigned n);
    return n <= MaxN;
  endfunction

  task automatic run_encode(int unsigned n, int unsigned lg_t, int unsigned shard_bytes,
                            int unsigned zero_percent = 0, bit zero_stripe = 0);
    if (!fits(n)) return;
    env.run_job(encode(n, lg_t, shard_bytes, zero_percent, zero_stripe), 4_000_000);
  endtask

  // Every lg T, partial last chunks, several tiles and narrow last tiles
  task automatic directed();
    int unsigned shapes[22][3] = '{
        '{2, 0, 2},
        '{3, 0, 34},
        '{5, 0, 70000},
        '{4, 1, 64},
        '{6, 1, 100},
        '{8, 2, 66},
        '{10, 2, 130},
        '{16, 3, 256},
        '{24, 3, 64},
        '{40, 4, 72},
        '{48, 4, 4100},
        '{64, 5, 96},
        '{96, 5, 200},
        '{128, 6, 4100},
        '{200, 6, 66},
        '{256, 7, 1100},
        '{250, 6, 40},
        '{600, 8, 30},
        '{1100, 9, 64},
        '{1030, 9, 40},
        '{2100, 10, 20},
        '{4096, 11, 130}
    };
    foreach (shapes[i]) run_encode(shapes[i][0], shapes[i][1], shapes[i][2]);
  endtask

  // Skipped chunks, tiles with every chunk skipped, and all-zero stripes
  task automatic zero();
    run_encode(40, 3, 4100, 50);
    run_encode(64, 4, 3000, 70);
    run_encode(24, 2, 66000, 50);
    run_encode(12, 2, 200, 100);
    run_encode(64, 5, 500, 0, 1);
    run_encode(7, 0, 70000, 60);
    run_encode(200, 6, 300, 80);
  endtask

  task automatic random_jobs(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned  lg_t = $urandom_range(Cfg.lg_n_max - 1);
      int unsigned  n = $urandom_range(MaxN, 2 << lg_t);
      int unsigned  budget = 400_000 / n;
      int unsigned  bytes = 2 * $urandom_range((budget < 4 ? 4 : budget), 1);
      ev_seq_tb_job job;
      if (n > 4096) n = 4096;
      job = encode(n, lg_t, bytes, $urandom_range(60));
      job.status_en = $urandom_range(1);
      env.run_job(job, 4_000_000);
    end
  endtask

  // Every validation rule of the host interface, and the job types not built
  task automatic invalid();
    ev_seq_tb_job job;
    for (int unsigned rule = 0; rule < 16; rule++) begin
      job = new($sformatf("invalid%0d", rule));
      job.n = 16;
      job.lg_t = 2;
      job.shard_bytes = 64;
      job.expect_invalid = 1;
      case (rule)
        0:  job.opcode = 0;
        1:  job.opcode = 6 + $urandom_range(249);
        2:  job.flags_reserved = 8'(2 << $urandom_range(6));
        3:  job.reserved_nonzero = 1;
        4:  job.n = $urandom_range(1);
        5:  job.n = MaxN + 1 + $urandom_range(100);
        6:  job.lg_t = 12 + $urandom_range(243);
        7: begin
          job.lg_t = 3;
          job.n = 15;
        end
        8:  job.shard_bytes = 0;
        9:  job.shard_bytes = 65;
        10: job.shard_bytes = (1 << 20) + 2;
        11: job.ptr_list_addr = 64'h1004;
        12: begin
          job.opcode = ev_pkg::OpDelta;
          job.delta_index = 12;
        end
        13: begin
          job.opcode = ev_pkg::OpDelta;
          job.delta_addr = 64'h2001;
        end
        14: begin
          job.opcode = ev_pkg::OpRepair;
          job.n = 1024;
          job.lg_t = 9;
        end
        default: begin
          job.n = 4097;
          job.lg_t = 0;
        end
      endcase
      // A build with n below 1,024 cannot form T above 256, and a legal REPAIR needs
      // ev_loc and ev_kes, which this testbench does not model
      if (rule == 14 && MaxN < 1024) continue;
      env.run_job(job, 1000);
    end

    // Legal descriptors of the job types that are not built
    for (int unsigned opcode = ev_pkg::OpDelta; opcode <= ev_pkg::OpRepair; opcode++) begin
      job = new($sformatf("unbuilt%0d", opcode));
      job.opcode = opcode;
      job.n = 16;
      job.lg_t = 2;
      job.shard_bytes = 64;
      job.delta_index = 3;
      job.expect_invalid = (jobs_built[opcode] == 1'b0);
      if (!job.expect_invalid) continue;
      env.run_job(job, 1000);
    end

    // The largest legal shape is still accepted
    run_encode(MaxN > 4096 ? 4096 : MaxN, Cfg.lg_n_max - 1, 2);
    run_encode(4, 1, 1 << 20);
  endtask

  task automatic errors();
    ev_seq_tb_job job;

    // Pointer list, the error on its own done or on the next command's
    job = encode(24, 2, 100);
    job.pointer_error = 1;
    env.run_job(job, 100_000);
    job = encode(24, 2, 100);
    job.pointer_error = 1;
    job.pointer_error_late = 1;
    env.run_job(job, 100_000);

    // A data shard read fails, early and late in the stripe
    for (int unsigned i = 0; i < 6; i++) begin
      job = encode(40, 3, 2 * Cfg.pbuf_symbols / 4 + 34);
      job.read_error_index = $urandom_range(job.k() - 1);
      job.status_en = (i != 5);
      env.run_job(job, 1_000_000);
    end

    // A parity write fails
    for (int unsigned i = 0; i < 4; i++) begin
      job = encode(40, 3, 2 * Cfg.pbuf_symbols / 4 + 34, (i == 3) ? 100 : 0);
      job.write_error_index = job.k() + $urandom_range(job.t() - 1);
      env.run_job(job, 1_000_000);
    end

    // The status array write fails, the job keeps its own status
    job = encode(40, 3, 200);
    job.status_write_error = 1;
    env.run_job(job, 1_000_000);
    job = encode(40, 3, 200);
    job.read_error_index = 3;
    job.status_write_error = 1;
    env.run_job(job, 1_000_000);

    // Back to normal
    run_encode(40, 3, 200);
  endtask

  // ev_wdma's fail event is the job's write error: WRITE_ERROR with the shard's index, its
  // mark in the status array, the stop, and no write_done for the failing command. The
  // last job writes many small parity shards, as a long write-out would.
  task automatic write_fail();
    ev_seq_tb_job job;
    longint unsigned worst = 0;
    for (int unsigned i = 0; i < 9; i++) begin
      if (i == 8) begin
        int unsigned n = MaxN < 1024 ? MaxN : 1024;
        job = encode(n, ev_seq_tb_plan::lg2(n) - 1, 4);
      end else begin
        job = encode(40, 3, 2 * Cfg.pbuf_symbols / 4 + 34, (i == 3) ? 100 : 0);
      end
      job.write_error_index = job.k() + $urandom_range(job.t() - 1);
      job.write_fail_event  = 1;
      if (i % 2 == 1) job.write_fail_delay = $urandom_range(6000, 100);
      job.status_en = (i != 5);
      env.run_job(job, 1_000_000);
      if (!env.wdma.failed) begin
        env.fail($sformatf("%s: no fail event sent", job.name));
      end else if (env.stops != 1 || env.stop_cycle < env.wdma.fail_cycle) begin
        env.fail($sformatf("%s: no stop after the fail event", job.name));
      end else if (env.stop_cycle - env.wdma.fail_cycle > worst) begin
        worst = env.stop_cycle - env.wdma.fail_cycle;
      end
    end
    $display("ev_seq_tb: write_fail: job_stop_o at most %0d cycles after the fail event", worst);
    run_encode(40, 3, 200);
  endtask

  // ev_rdma's fail event is the job's read error: READ_ERROR with the event's index, the
  // shard's mark in the status array and the stop, with job_halt_o high from the cycle
  // after the event. The failing load's done comes 50 to 400 cycles after the event, so
  // a job that waited for it would stop late. The first two jobs fail their pointer list,
  // on the LoadPointers command and on the command after it.
  task automatic read_fail();
    ev_seq_tb_job job;
    longint unsigned worst = 0;
    int unsigned late = 0;
    for (int unsigned i = 0; i < 10; i++) begin
      job = encode(40, 3, 2 * Cfg.pbuf_symbols / 4 + 34, (i == 3) ? 50 : 0);
      if (i < 2) begin
        job.pointer_error = 1;
        job.pointer_error_late = (i == 1);
      end else begin
        job.read_error_index = $urandom_range(job.k() - 1);
      end
      job.read_fail_event = 1;
      if (i % 2 == 1 && i > 1) job.read_fail_delay = $urandom_range(6000, 100);
      job.status_en = (i != 5);
      env.run_job(job, 1_000_000);
      if (!env.rdma.failed) begin
        env.fail($sformatf("%s: no fail event sent", job.name));
      end else if (env.stops != 1 || env.stop_cycle < env.rdma.fail_cycle) begin
        env.fail($sformatf("%s: no stop after the fail event", job.name));
      end else if (env.stop_cycle - env.rdma.fail_cycle > worst) begin
        worst = env.stop_cycle - env.rdma.fail_cycle;
      end
    end
    $display("ev_seq_tb: read_fail: job_stop_o at most %0d cycles after the fail event", worst);

    // An abort in the cycle after the failing load's handshake stops the job first. ev_rdma
    // still sends the event of the cancelled load, 20 to 600 cycles later, and the job stays
    // ABORTED with the job's own stop toward ev_wdma.
    for (int unsigned i = 0; i < 4; i++) begin
      job = encode(40, 3, 2 * Cfg.pbuf_symbols / 4 + 34);
      job.read_error_index = $urandom_range(job.k() - 1);
      job.read_fail_event = 1;
      job.read_fail_delay = $urandom_range(600, 20);
      job.abort_on_read_fail = 1;
      env.run_job(job, 1_000_000);
      if (!env.rdma.failed) begin
        env.fail($sformatf("%s: no fail event sent", job.name));
      end else if (env.stops != 1) begin
        env.fail($sformatf("%s: %0d stops", job.name, env.stops));
      end else if (env.rdma.fail_cycle > env.stop_cycle) begin
        late++;
      end
    end
    if (late == 0) env.fail("no read fail event came after the stop of an aborted job");
    $display("ev_seq_tb: read_fail: %0d of 4 fail events after the stop of an aborted job", late);
    run_encode(40, 3, 200);
  endtask

  task automatic abort();
    ev_seq_tb_job job;
    for (int unsigned i = 0; i < 12; i++) begin
      job = encode(64, 3, 2 * Cfg.pbuf_symbols / 8 + 66, (i % 3 == 2) ? 50 : 0);
      job.abort_cycle = (i == 0) ? 0 : (i == 1) ? 2 : $urandom_range(i * 400, 1);
      env.run_job(job, 1_000_000);
    end
    run_encode(40, 3, 200);
  endtask

  // Reset in the middle of a job, then a job offered in the first cycle after reset
  task automatic reset_mid();
    ev_seq_tb_job job;
    ev_seq_tb_job next;
    for (int unsigned i = 0; i < 4; i++) begin
      job = encode(64, 3, 600);
      env.scramble();
      env.csr.offer(job);
      repeat ($urandom_range(3000, 5)) env.run_cycle();
      next = encode(40, 3, 130);
      reset_dut($urandom_range(4, 1), next);
      env.wait_job(next, 1_000_000);
    end
  endtask

  // ENCODE (1024, 960), 4 KiB shards, 300 to 400 cycles of memory latency, array time
  // modelled. The first run drains the write-out at the pass rate, the second at the rate
  // of 32 single-beat writes in flight. The target applies to the second.
  task automatic perf();
    ev_seq_tb_job job;
    real rate;
    env.rdma.latency_min = 300;
    env.rdma.latency_max = 400;
    env.rdma.ready_percent = 100;
    env.wdma.ready_percent = 100;
    env.wdma.status_ready_percent = 100;
    env.wdma.latency_min = 300;
    env.wdma.latency_max = 400;
    env.xform.ready_percent = 100;
    env.xform.timed = 1;
    env.csr.end_ready_percent = 100;
    if (!fits(1024)) begin
      env.note("perf: the build holds no (1024, 960) stripe");
      return;
    end
    job = encode(1024, 6, 4096);
    for (int unsigned run = 0; run < 2; run++) begin
      string drain = (run == 0) ? "at the pass rate" : "one burst per beat";
      env.xform.write_latency = (run == 0) ? 0 : 350;
      env.run_job(job, 4_000_000);
      rate = real'(job.k()) * real'(job.symbols()) / real'(env.last_cycles);
      $display(
          "ev_seq_tb: perf: ENCODE (1024, 960) 4 KiB, write-out %s: %0d cycles, %0.2f data symbols per cycle",
          drain, env.last_cycles, rate);
      if (run == 1 && rate < 4.0) env.fail($sformatf("ENCODE rate %0.2f is below 4.0", rate));
    end
  endtask

  task automatic run(string name);
    reset_dut(3);
    env.idle_cycles(2);
    case (name)
      "directed": directed();
      "zero": zero();
      "random": random_jobs(16);
      "invalid": invalid();
      "errors": errors();
      "write_fail": write_fail();
      "read_fail": read_fail();
      "abort": abort();
      "reset": reset_mid();
      "perf": perf();
      "pbuf": begin
        ev_seq_tb_pbuf pbuf = new(env);
        pbuf.run(4000);
      end
      default: env.fail($sformatf("unknown test %s", name));
    endcase
    env.idle_cycles(4);
    if (!idle) env.fail("ev_seq not idle at the end of the test");
  endtask
endclass
