// Read fail event: soon after the error beat, once per job, and none for a descriptor
// fetch, a cancelled load or a clean job

class ev_rdma_read_fail;

  ev_rdma_env env;
  string name = "read_fail";
  int unsigned tag = 160;

  // Cycles from the error beat's R handshake to the event while the scratchpad is always
  // ready. The host interface gives a stop 16 cycles from the error response, and ev_seq
  // and ev_wdma take three of them after the event.
  localparam int unsigned FailLimit = 8;

  bit error_r_seen;
  longint unsigned error_r_cycle;

  function new(ev_rdma_env env);
    this.env = env;
  endfunction

  function int unsigned next_tag();
    tag = (tag + 1) % 256;
    return tag;
  endfunction

  // First error beat taken on R since the last clear
  task watch_r();
    forever begin
      @(posedge env.vif.clk_i);
      #(SampleDelay);
      if (env.mem.vif.rsp.r_valid && env.mem.vif.req.r_ready && env.mem.vif.rsp.r.resp[1] &&
          !error_r_seen) begin
        error_r_seen  = 1;
        error_r_cycle = env.ctrl.cycle;
      end
    end
  endtask

  task load_pointers(bit expect_error = 0);
    env.table_loaded = 0;
    env.send_load(env.pointers_cmd(next_tag()), expect_error, 16'hFFFE);
    env.wait_loads();
    env.table_loaded = !expect_error;
  endtask

  // One failing job: exactly one event, in time, after the error beat
  task failing_job(int unsigned round);
    ev_dma_job   job = env.make_job(64, 4, 4096, round % 2, 0, 0);
    int unsigned bad_position = 5 + round / 3;
    int unsigned bad_index = job.list_index(bad_position);
    int unsigned fails = env.fails;
    int unsigned index;
    load_cmd_t   cmd;
    if (round % 2 == 0) env.mem.set_far();
    else env.mem.set_fast();
    env.mem.set_backpressure(round % 3 == 0 ? 60 : 100);
    env.start_job(job);
    error_r_seen = 0;
    case (round % 3)
      0: begin
        // A shard late in the first of three loads, so that many reads are in flight
        index = bad_index;
        load_pointers();
        env.mem.add_error_range(job.shard_addr(bad_index) + SymBytes * 150, 4, 1, 0,
                                round % 2 ? ev_pkg::AxiRespDecerr : ev_pkg::AxiRespSlverr);
        for (int unsigned i = 0; i < 3; i++) begin
          env.send_load(env.rows_cmd(i % 2, 8, 8 * i, 8, 0, 0, 256, 0, 0, next_tag()), 1, index);
        end
      end
      1: begin
        index = 16'hFFFE;
        env.mem.add_error_range(job.ptr_list_addr + 8 * (3 * round % job.n), 8, 1, 0,
                                ev_pkg::AxiRespDecerr);
        load_pointers(1);
        env.send_load(env.rows_cmd(0, 8, 0, 4, 0, 0, 256, 0, 0, next_tag()), 1, index);
      end
      default: begin
        index = 16'hFFFD;
        load_pointers();
        env.mem.add_error_range(job.delta_addr + 64 * (round % 5), 2, 1, 0, ev_pkg::AxiRespSlverr);
        cmd = env.rows_cmd(0, 8, 0, 1, 3, 0, 256, 0, 0, next_tag());
        cmd.kind = ev_pkg::LoadDelta;
        env.send_load(cmd, 1, index);
      end
    endcase
    env.wait_loads();
    env.wait_idle();
    env.mem.clear_error_ranges();
    if (env.fails != fails + 1) begin
      ev_tb_log::error(name, $sformatf(
                       "round %0d: %0d read fail events, expected one", round, env.fails - fails));
    end else if (!error_r_seen) begin
      ev_tb_log::error(name, $sformatf("round %0d: event with no error beat on R", round));
    end else begin
      longint unsigned delay = env.fail_cycle - error_r_cycle;
      $display("read_fail: round %0d: index %0h, event %0d cycles after the error beat", round,
               env.fail_index, delay);
      if (env.fail_cycle < error_r_cycle || delay > FailLimit) begin
        ev_tb_log::error(
            name, $sformatf(
            "round %0d: event %0d cycles after the error beat, limit %0d", round, delay, FailLimit
            ));
      end
    end
    env.stop_job();
    env.wait_idle();
  endtask

  task run();
    ev_dma_job   job;
    int unsigned fails;
    env.spad.ready_percent = 100;
    fork
      watch_r();
    join_none
    for (int unsigned round = 0; round < 9; round++) failing_job(round);

    // Errors on loads cancelled by a stop before their beats return give no event
    fails = env.fails;
    job   = env.make_job(64, 4, 4096, 0, 0, 0);
    env.mem.set_far();
    env.mem.set_backpressure(100);
    env.start_job(job);
    load_pointers();
    env.mem.add_error_range(job.shard_addr(job.list_index(2)), 512, 1, 0, ev_pkg::AxiRespSlverr);
    env.send_load(env.rows_cmd(0, 8, 0, 8, 0, 0, 256, 0, 0, next_tag()));
    env.wait_cycles(40);
    if (env.mem.outstanding_reads() == 0) ev_tb_log::error(name, "no read out at the stop");
    env.stop_job();
    env.wait_idle();
    env.mem.clear_error_ranges();

    // Descriptor fetch errors beside a clean job give no event either
    env.mem.set_fast();
    env.start_job(job);
    load_pointers();
    env.mem.add_error_range(env.desc_base + 64 * 3, 64 * 9, 1, 0, ev_pkg::AxiRespSlverr);
    env.desc_slots  = 16;
    env.desc_enable = 1;
    for (int unsigned i = 0; i < 6; i++) begin
      env.send_load(env.rows_cmd(i % 2, 8, 4 * i, 4, 0, 0, 256, 0, 0, next_tag()));
      env.wait_loads();
    end
    for (int unsigned round = 0; round < 100 && env.desc_checked < 4; round++) env.wait_cycles(100);
    env.desc_enable = 0;
    env.wait_idle();
    env.mem.clear_error_ranges();
    if (env.desc_checked < 4) ev_tb_log::error(name, "too few descriptor fetches were checked");
    if (env.fails != fails) begin
      ev_tb_log::error(name, $sformatf(
                       "%0d read fail events for a cancelled load or a fetch", env.fails - fails));
    end
  endtask
endclass
