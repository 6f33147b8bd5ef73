// Tests of the ev_wdma unit testbench

class ev_wdma_tests;

  ev_wdma_env env;
  string name = "wdma_test";
  int unsigned tag;

  function new(ev_wdma_env env);
    this.env = env;
  endfunction

  function int unsigned next_tag();
    tag = (tag + 1) % 256;
    return tag;
  endfunction

  function int unsigned random_lg_cols();
    int unsigned low = $clog2(2 * Cfg.lanes);
    int unsigned high = LgBeatSyms + 3;
    return $urandom_range(high, low);
  endfunction

  // Most lines that the run of one row covers inside one 4 KiB page, which is the longest
  // burst the row can make. Columns past the end of the shard are not written.
  function int unsigned run_lines(ev_dma_job job, int unsigned position, int unsigned col_base,
                                  int unsigned col_count);
    longint unsigned shard = job.shard_addr(job.list_index(position));
    int unsigned shard_cols = job.shard_bytes / SymBytes;
    int unsigned end_col = col_base + col_count < shard_cols ? col_base + col_count : shard_cols;
    longint unsigned first = shard + SymBytes * col_base;
    longint unsigned last = shard + SymBytes * end_col - 1;
    longint unsigned page_last;
    longint unsigned run_last;
    int unsigned lines;
    int unsigned most = 0;
    if (col_base >= shard_cols) return 0;
    while (first <= last) begin
      page_last = first | 64'hFFF;
      run_last = last < page_last ? last : page_last;
      lines = int'(run_last / ev_pkg::AxiBeatBytes - first / ev_pkg::AxiBeatBytes) + 1;
      if (lines > most) most = lines;
      first = page_last + 1;
    end
    return most;
  endfunction

  // Parity write-out of every tile of a job, the order of beats shuffled
  task parity_tiles(ev_dma_job job, int unsigned lg_cols, bit wait_each);
    int unsigned width = 1 << lg_cols;
    int unsigned shard_cols = job.shard_bytes / SymBytes;
    for (int unsigned col_base = 0; col_base < shard_cols; col_base += width) begin
      int unsigned count = shard_cols - col_base < width ? shard_cols - col_base : width;
      if ($urandom_range(3, 0) == 0) count = width;
      env.send_write(env.rows_cmd(
                     ev_pkg::WriteRows,
                     ev_pkg::WriteSrcXform,
                     0,
                     lg_cols,
                     0,
                     job.t,
                     0,
                     col_base,
                     count,
                     0,
                     next_tag()
                     ));
      if (wait_each || env.pending.size() >= 4) env.wait_writes();
    end
    env.wait_writes();
  endtask

  task test_rows();
    for (int unsigned round = 0; round < 8; round++) begin
      ev_dma_job job = env.make_job(
          32, $urandom_range(4, 1), 2 * $urandom_range(1500, 1), round % 2 == 0
      );
      env.mem.set_backpressure(round % 3 == 0 ? 60 : 100);
      env.beat_gap_percent = round % 2 == 0 ? 50 : 0;
      env.start_job(job);
      parity_tiles(job, random_lg_cols(), round % 4 == 0);
      env.wait_idle();
      if (!env.vif.data_written) ev_tb_log::error(name, "data_written low after shard writes");
    end
  endtask

  // Scratchpad rows (all and only the erased ones), zero rows and status arrays
  task test_sources();
    for (int unsigned round = 0; round < 6; round++) begin
      ev_dma_job   job = env.make_job(64, 3, 2 * $urandom_range(700, 1), round % 2 == 0, 25);
      int unsigned lg_cols = random_lg_cols();
      int unsigned width = 1 << lg_cols;
      int unsigned longest = 0;
      env.spad_ready_percent = round % 2 == 0 ? 40 : 100;
      env.start_job(job);
      env.bytes_seen.aw_max_len = 0;
      if (env.vif.data_written) ev_tb_log::error(name, "data_written high at job start");
      env.send_write(env.rows_cmd(
                     ev_pkg::WriteRows,
                     ev_pkg::WriteSrcSpad,
                     round % 2,
                     lg_cols,
                     0,
                     64,
                     0,
                     0,
                     width,
                     1,
                     next_tag()
                     ));
      env.send_write(env.rows_cmd(
                     ev_pkg::WriteRows,
                     ev_pkg::WriteSrcSpad,
                     round % 2,
                     lg_cols,
                     8,
                     16,
                     8,
                     width,
                     width,
                     0,
                     next_tag()
                     ));
      env.send_write(env.rows_cmd(
                     ev_pkg::WriteZeroRows,
                     ev_pkg::WriteSrcXform,
                     0,
                     lg_cols,
                     0,
                     job.t,
                     0,
                     2 * width,
                     width,
                     0,
                     next_tag()
                     ));
      env.send_write(
          env.rows_cmd(
          ev_pkg::WriteStatus, ev_pkg::WriteSrcXform, 0, 0, 0, job.n, 0, 0, 0, 0, next_tag()));
      env.wait_writes();
      env.wait_idle();

      // A generated row is one burst per page, so a row with three lines in a page must
      // leave as a long burst. A short shard has no such row.
      for (int unsigned position = 0; position < job.n; position++) begin
        int unsigned lines[3];
        lines[0] = job.erased(job.list_index(position)) ? run_lines(job, position, 0, width) : 0;
        lines[1] = position >= 8 && position < 24 ? run_lines(job, position, width, width) : 0;
        lines[2] = position < job.t ? run_lines(job, position, 2 * width, width) : 0;
        foreach (lines[i]) if (lines[i] > longest) longest = lines[i];
      end
      if (longest >= 3 && env.bytes_seen.aw_max_len < 2) begin
        ev_tb_log::error(
            name, $sformatf(
            "rows of %0d columns, %0d lines in a page, never left as a long burst", width, longest
            ));
      end
    end
  endtask

  // Decode write-out: only_bad reads and writes exactly the rows in B, one burst each
  task test_decode();
    for (int unsigned round = 0; round < 4; round++) begin
      ev_dma_job job = env.make_job(48, 3, 2 * $urandom_range(900, 40), round % 2 == 0, 20);
      int unsigned lg_cols = random_lg_cols();
      int unsigned width = 1 << lg_cols;
      int unsigned beats_per_row = (width + EvBeatSyms - 1) / EvBeatSyms;
      int unsigned bad_rows = 0;
      bit half = round % 2;
      env.spad_ready_percent = round % 2 == 0 ? 50 : 100;
      env.start_job(job);
      env.spad_rows_read.delete();
      env.send_write(env.rows_cmd(
                     ev_pkg::WriteRows,
                     ev_pkg::WriteSrcSpad,
                     half,
                     lg_cols,
                     0,
                     job.n,
                     0,
                     0,
                     width,
                     1,
                     next_tag()
                     ));
      env.wait_writes();
      env.wait_idle();
      for (int unsigned position = 0; position < job.n; position++) begin
        longint unsigned key = (longint'(half) << 32) | longint'(position);
        int unsigned reads = env.spad_rows_read.exists(key) ? env.spad_rows_read[key] : 0;
        bit bad = job.erased(job.list_index(position));
        if (bad) bad_rows++;
        if (reads != (bad ? beats_per_row : 0)) begin
          ev_tb_log::error(name, $sformatf(
                           "row %0d (bad %0d) read %0d times, expected %0d",
                           position,
                           bad,
                           reads,
                           bad ? beats_per_row : 0
                           ));
        end
      end
      if (env.spad_rows_read.size() != bad_rows) begin
        ev_tb_log::error(name, $sformatf(
                         "%0d rows read, %0d rows in B", env.spad_rows_read.size(), bad_rows));
      end
    end
  endtask

  // Shards that end near and across 4 KiB boundaries at every even offset
  task test_pages();
    ev_dma_job job = env.make_job(32, 3, 8192, 0);
    for (int unsigned index = 0; index < job.n; index++) begin
      // Bases just below a page, one line below it, and on the page itself
      longint unsigned page = 64'h0000_0003_0000_0000 + 64'h4000 * index + 64'h1000;
      longint unsigned base;
      case (index % 4)
        0: base = page - 64'(2 * index + 2) - 64'h40;
        1: base = page;
        2: base = page - 64'h40 * index;
        default: base = page - 64'(2 * index + 2);
      endcase
      job.entries[index] = base;
      env.mem.fill_random(base - 64, job.shard_bytes + 128);
    end
    env.start_job(job);
    for (int unsigned lg_cols = LgBeatSyms; lg_cols <= 10; lg_cols++) begin
      parity_tiles(job, lg_cols, 0);
    end
    env.wait_idle();
  endtask

  // Write errors on a shard, on the status array and on completion records. The shard
  // error cancels both data commands, and the status array is still written.
  task test_errors();
    ev_dma_job   job = env.make_job(32, 3, 1024, 0);
    int unsigned bad_position = 6;
    int unsigned bad_index = job.list_index(bad_position);
    env.start_job(job);
    env.fail_expected_index = bad_index;
    env.mem.add_error_range(job.shard_addr(bad_index) + 130, 2, 0, 1, ev_pkg::AxiRespSlverr);
    env.mem.add_error_range(job.shard_addr(bad_index) + SymBytes * 350, 2, 0, 1,
                            ev_pkg::AxiRespSlverr);
    env.send_write(
        env.rows_cmd(
        ev_pkg::WriteRows, ev_pkg::WriteSrcXform, 0, 8, 0, job.t, 0, 0, 256, 0, next_tag()), 1,
        bad_index);
    env.send_write(
        env.rows_cmd(
        ev_pkg::WriteZeroRows, ev_pkg::WriteSrcXform, 0, 8, 0, job.t, 0, 256, 256, 0, next_tag()),
        1, bad_index);
    env.wait_writes();
    if (!env.fail_seen) ev_tb_log::error(name, "no write_fail for the shard error");
    env.mem.clear_error_ranges();
    env.mem.add_error_range(job.status_addr + 3, 1, 0, 1, ev_pkg::AxiRespDecerr);
    env.send_write(
        env.rows_cmd(
        ev_pkg::WriteStatus, ev_pkg::WriteSrcXform, 0, 0, 0, job.n, 0, 0, 0, 0, next_tag()), 1,
        16'hFFFF);
    env.wait_writes();
    env.wait_beats();
    env.wait_idle();
    env.mem.clear_error_ranges();
    env.mem.add_error_range(env.cpl_base + 64, 64, 0, 1, ev_pkg::AxiRespSlverr);
    env.cpl_enable = 1;
    env.start_job(job);
    for (int unsigned i = 0; i < 6; i++) parity_tiles(job, 6, 0);
    for (int unsigned round = 0; round < 100 && env.cpl_checked < 4; round++) env.wait_cycles(100);
    env.cpl_enable = 0;
    env.wait_idle();
    env.mem.clear_error_ranges();
    if (env.cpl_checked < 4) ev_tb_log::error(name, "too few completion writes were checked");
  endtask

  // A shard-write error stops the write-out. Rounds 0 to 3 write every parity shard of a
  // job as single-beat bursts, 2-byte shards each in a block of its own, and either every
  // parity shard or one of them answers with an error. Rounds 4 to 7 write three long
  // tiles with an error on one shard in the second, and send a fourth tile after the
  // fail event, which must be cancelled at once. Every round checks that no shard AW is
  // presented more than 16 cycles after the first error B, that the event names the
  // shard of that B, that every started burst sends all of its beats and that every B is
  // collected before idle_o.
  task test_write_fail();
    int unsigned max_n = 1 << Cfg.lg_n_max;
    int unsigned n = max_n < 2048 ? max_n : 2048;
    longint unsigned worst = 0;
    for (int unsigned round = 0; round < 8; round++) begin
      bit long_run = (round >= 4);
      ev_dma_job job;
      int unsigned shard_cols;
      int unsigned bad_position;
      longint unsigned aw_beats = env.bytes_seen.aw_beats;
      longint unsigned w_beats = env.mem.write_beats;
      longint unsigned aw_count = env.bytes_seen.aw_count;
      longint unsigned since;
      if (long_run) job = env.make_job(64, 4, 4096, round % 2);
      else job = env.make_job(n, $clog2(n) - 1, 2, 1);
      shard_cols   = job.shard_bytes / SymBytes;
      bad_position = $urandom_range(job.t - 1, 0);
      if (round % 2 == 0) env.mem.set_far();
      else env.mem.set_fast();
      env.mem.set_backpressure(round % 3 == 0 ? 60 : 100);
      env.start_job(job);
      if (long_run) begin
        env.mem.add_error_range(job.shard_addr(job.list_index(bad_position)) + 700, 2, 0, 1,
                                ev_pkg::AxiRespSlverr);
        env.fail_expected_index = job.list_index(bad_position);
      end else if (round % 2 == 0) begin
        for (int unsigned position = 0; position < job.t; position++) begin
          env.mem.add_error_range(job.shard_addr(job.list_index(position)), job.shard_bytes, 0, 1,
                                  position % 2 ? ev_pkg::AxiRespDecerr : ev_pkg::AxiRespSlverr);
        end
      end else begin
        env.mem.add_error_range(job.shard_addr(job.list_index(bad_position)), job.shard_bytes, 0, 1,
                                ev_pkg::AxiRespDecerr);
        env.fail_expected_index = job.list_index(bad_position);
      end

      if (long_run) begin
        for (int unsigned i = 0; i < 3; i++) begin
          env.send_write(env.rows_cmd(
                         ev_pkg::WriteRows,
                         ev_pkg::WriteSrcXform,
                         0,
                         8,
                         0,
                         job.t,
                         0,
                         256 * i,
                         256,
                         0,
                         next_tag()
                         ));
        end
      end else begin
        env.send_write(env.rows_cmd(
                       ev_pkg::WriteRows,
                       ev_pkg::WriteSrcXform,
                       0,
                       random_lg_cols(),
                       0,
                       job.t,
                       0,
                       0,
                       shard_cols,
                       0,
                       next_tag()
                       ));
      end

      // The event, then what ev_seq sends after it
      since = env.ctrl.cycle;
      while (!env.fail_seen) begin
        env.wait_cycles(1);
        env.watchdog("write_fail", since, env.queue_limit());
      end
      if (long_run) begin
        env.send_write(
            env.rows_cmd(
            ev_pkg::WriteRows, ev_pkg::WriteSrcXform, 0, 8, 0, job.t, 0, 768, 256, 0, next_tag()));
      end
      env.send_write(
          env.rows_cmd(
          ev_pkg::WriteStatus, ev_pkg::WriteSrcXform, 0, 0, 0, job.n, 0, 0, 0, 0, next_tag()));
      env.wait_writes();
      env.wait_beats();
      env.wait_idle();
      if (env.bytes_seen.aw_beats - aw_beats != env.mem.write_beats - w_beats) begin
        ev_tb_log::error(name, $sformatf(
                         "round %0d: %0d beats in AWs, %0d W beats sent",
                         round,
                         env.bytes_seen.aw_beats - aw_beats,
                         env.mem.write_beats - w_beats
                         ));
      end
      $display(
          "write_fail: round %0d: %0d bursts, error B on shard %0d, event +%0d, %0d shard AWs after the B, the last +%0d",
          round, env.bytes_seen.aw_count - aw_count, env.fail_b_index,
          env.fail_cycle - env.fail_b_cycle, env.fail_aws, env.fail_last_aw);
      if (env.fail_aws != 0 && env.fail_last_aw > worst) worst = env.fail_last_aw;
      env.mem.clear_error_ranges();
    end
    $display("write_fail: last shard AW at most %0d cycles after the error B", worst);

    // A clean job after the errors
    begin
      ev_dma_job job = env.make_job(32, 3, 1024, 0);
      env.mem.set_fast();
      env.start_job(job);
      parity_tiles(job, 7, 0);
      env.wait_idle();
    end
  endtask

  // Stop in mid-write: started bursts finish, ev_xform beats keep flowing, status still runs
  task test_stop();
    for (int unsigned round = 0; round < 6; round++) begin
      ev_dma_job   job = env.make_job(64, 4, 4096, round % 2);
      int unsigned lg_cols = 8;
      env.mem.set_far();
      env.mem.set_backpressure(round % 3 == 0 ? 60 : 100);
      env.start_job(job);
      for (int unsigned i = 0; i < 3; i++) begin
        env.send_write(env.rows_cmd(
                       ev_pkg::WriteRows,
                       ev_pkg::WriteSrcXform,
                       0,
                       lg_cols,
                       0,
                       job.t,
                       0,
                       256 * i,
                       256,
                       0,
                       next_tag()
                       ));
      end
      env.wait_cycles($urandom_range(800, 20));
      env.stop_job();
      env.send_write(
          env.rows_cmd(
          ev_pkg::WriteStatus, ev_pkg::WriteSrcXform, 0, 0, 0, job.n, 0, 0, 0, 0, next_tag()));
      env.wait_writes();
      env.wait_idle();
      env.wait_beats();
      env.wait_cycles(20);
      if (!env.vif.idle) ev_tb_log::error(name, "not idle after the stopped job drained");
      env.stop_armed = 0;
      env.mem.set_fast();
      job = env.make_job(64, 4, 1024, 0);
      env.start_job(job);
      parity_tiles(job, 7, 0);
      env.wait_idle();
    end
    stop_quiet();
  endtask

  // Stop with data writes still queued and no status command after it. The stop is
  // acknowledged by the first idle cycle, and from then on the unit's stop checker
  // allows only completion records on the bus, which keep coming during the watch.
  task stop_quiet();
    for (int unsigned round = 0; round < 4; round++) begin
      ev_dma_job   job = env.make_job(64, 4, 4096, round % 2);
      int unsigned queued;
      int unsigned records;
      env.mem.set_far();
      env.mem.set_backpressure(round % 2 == 0 ? 60 : 100);
      env.cpl_enable = 1;
      env.start_job(job);
      for (int unsigned i = 0; i < 3; i++) begin
        env.send_write(
            env.rows_cmd(
            ev_pkg::WriteRows, ev_pkg::WriteSrcXform, 0, 8, 0, job.t, 0, 256 * i, 256, 0, next_tag()
            ));
      end
      env.wait_cycles($urandom_range(200, 20));
      queued = env.pending.size();
      if (queued == 0) ev_tb_log::error(name, "no data write queued at the stop");
      env.stop_job();

      // Watch for 3000 cycles after the acknowledgement
      env.wait_stop_acked();
      records = env.cpl_checked;
      env.wait_cycles(3000);
      if (!env.vif.stop_acked) ev_tb_log::error(name, "stop watch ended without a job start");
      if (env.cpl_checked == records) begin
        ev_tb_log::error(name, "no record answered after the acknowledgement");
      end

      env.cpl_enable = 0;
      env.wait_writes();
      env.wait_idle();
      env.wait_beats();
      env.wait_cycles(20);
      env.stop_armed = 0;
      env.mem.set_fast();
      job = env.make_job(64, 4, 1024, 0);
      env.start_job(job);
      parity_tiles(job, 7, 0);
      env.wait_idle();
    end
  endtask

  // Stops swept over the cycles of one row of four beats on a shard that starts 34 bytes
  // below a page, with nothing else in the unit. The first beat makes two one-line bursts
  // and the others two-line bursts, so some stops find a burst whose AW is loaded and
  // whose lines are still to come. Such a burst must send every beat and hold idle_o low
  // until its B, and nothing may be written after the acknowledgement.
  task test_stop_burst();
    int unsigned lg_cols = LgBeatSyms + 2;
    int unsigned caught = 0;
    env.mem.set_fast();
    env.beat_gap_percent   = 0;
    env.ptr_ready_percent  = 100;
    env.spad_ready_percent = 100;
    for (int unsigned offset = 0; offset < 48; offset++) begin
      ev_dma_job job = env.make_job(16, 2, 1024, 0);
      int unsigned index = job.list_index(0);
      longint unsigned base = 64'h0000_0006_0000_0000 + 64'h4000 * offset + 64'h1000 - 34;
      longint unsigned aw_beats = env.bytes_seen.aw_beats;
      longint unsigned w_beats = env.mem.write_beats;
      job.entries[index] = base;
      env.mem.fill_random(base - 64, job.shard_bytes + 128);
      env.start_job(job);
      env.send_write(env.rows_cmd(
                     ev_pkg::WriteRows,
                     ev_pkg::WriteSrcXform,
                     0,
                     lg_cols,
                     0,
                     1,
                     0,
                     0,
                     4 * EvBeatSyms,
                     0,
                     next_tag()
                     ));
      env.wait_cycles(offset);
      env.stop_job();

      // Seen one cycle after the stop, the AW loaded in its cycle is on the bus
      if (env.axi.req.aw_valid || env.bytes_seen.aw_beats - aw_beats > env.mem.write_beats - w_beats)
        caught++;
      env.wait_stop_acked();
      env.wait_idle();
      env.wait_beats();
      if (env.bytes_seen.aw_beats - aw_beats != env.mem.write_beats - w_beats) begin
        ev_tb_log::error(name, $sformatf(
                         "stop after %0d cycles: %0d beats in AWs, %0d W beats sent",
                         offset,
                         env.bytes_seen.aw_beats - aw_beats,
                         env.mem.write_beats - w_beats
                         ));
      end
      env.wait_writes();
      env.wait_cycles(4);
      env.stop_armed = 0;
    end
    $display("stop_burst: %0d of 48 stops found a started burst with beats to send", caught);
    if (caught == 0) ev_tb_log::error(name, "no stop found a started burst with beats to send");

    // A clean job after the stops
    begin
      ev_dma_job job = env.make_job(32, 3, 1024, 0);
      env.start_job(job);
      parity_tiles(job, 7, 0);
      env.wait_idle();
    end
  endtask

  // ev_seq stops a job while four data commands hold the slots and a fifth is offered.
  // The halt rises 1 to 300 cycles after the offer and cancels the four at once, the
  // fifth is taken when a slot frees and is cancelled as it is taken, and the stop pulse
  // follows. Rounds take turns between rows from ev_xform, rows from the scratchpad and
  // zero rows. No data AW may be presented later than the cycle after the halt rises,
  // every started burst must send all of its beats, and every B must be in before idle_o.
  task test_halt();
    int unsigned rounds_in_flight = 0;
    longint unsigned worst = 0;
    for (int unsigned round = 0; round < 9; round++) begin
      ev_dma_job job = env.make_job(64, 4, 4096, round % 2);
      ev_pkg::write_kind_e kind = (round % 3 == 2) ? ev_pkg::WriteZeroRows : ev_pkg::WriteRows;
      ev_pkg::write_src_e src = (round % 3 == 1) ? ev_pkg::WriteSrcSpad : ev_pkg::WriteSrcXform;
      longint unsigned aw_beats = env.bytes_seen.aw_beats;
      longint unsigned w_beats = env.mem.write_beats;
      int unsigned halt_cycles;
      env.mem.set_far();
      env.mem.set_backpressure(round % 2 == 0 ? 60 : 100);
      env.start_job(job);
      for (int unsigned i = 0; i < 4; i++) begin
        env.send_write(env.rows_cmd(kind, src, 0, 8, 0, job.t, 16 * i, 256 * i, 256, 0, next_tag()
                       ));
      end
      if (env.vif.write_ready) ev_tb_log::error(name, "a command slot is free after four commands");
      env.send_write_halted(env.rows_cmd(kind, src, 0, 8, 0, job.t, 64, 1024, 256, 0, next_tag()),
                            $urandom_range(300, 1), halt_cycles);
      if (halt_cycles < 2) begin
        ev_tb_log::error(name, $sformatf(
                         "round %0d: the fifth command was taken %s",
                         round,
                         halt_cycles == 0 ? "before the halt" : "in the halt's first cycle"
                         ));
      end
      if (env.halt_outstanding != 0) rounds_in_flight++;

      // What ev_seq sends after the stop
      env.send_write(
          env.rows_cmd(
          ev_pkg::WriteStatus, ev_pkg::WriteSrcXform, 0, 0, 0, job.n, 0, 0, 0, 0, next_tag()));
      env.wait_writes();
      env.wait_beats();
      env.wait_idle();
      if (env.bytes_seen.aw_beats - aw_beats != env.mem.write_beats - w_beats) begin
        ev_tb_log::error(name, $sformatf(
                         "round %0d: %0d beats in AWs, %0d W beats sent",
                         round,
                         env.bytes_seen.aw_beats - aw_beats,
                         env.mem.write_beats - w_beats
                         ));
      end
      $display(
          "halt: round %0d: halt high %0d cycles, %0d writes outstanding at the halt, %0d new data AWs from its first cycle, the last at +%0d",
          round, halt_cycles, env.halt_outstanding, env.stop_aws, env.stop_last_aw);
      if (env.stop_aws != 0 && env.stop_last_aw > worst) worst = env.stop_last_aw;
      env.stop_armed = 0;
    end
    $display("halt: last data AW at most %0d cycles after the halt", worst);
    if (rounds_in_flight == 0) ev_tb_log::error(name, "no halt found writes outstanding");

    // A clean job after the stops
    begin
      ev_dma_job job = env.make_job(32, 3, 1024, 0);
      env.mem.set_fast();
      env.start_job(job);
      parity_tiles(job, 7, 0);
      env.wait_idle();
    end
  endtask

  // Reset in mid-traffic, then a command in the first cycle after reset
  task test_reset();
    ev_dma_job job = env.make_job(64, 4, 4096, 0);
    env.mem.set_far();
    env.start_job(job);
    for (int unsigned i = 0; i < 3; i++) begin
      env.send_write(
          env.rows_cmd(
          ev_pkg::WriteRows, ev_pkg::WriteSrcXform, 0, 8, 0, job.t, 0, 256 * i, 256, 0, next_tag()
          ));
    end
    env.wait_cycles(500);
    env.drive_edge();
    env.vif.rst_ni = 0;
    env.pending.delete();
    env.xform_beats.delete();
    env.status_beats.delete();
    env.wait_cycles(5);
    env.drive_edge();
    env.vif.rst_ni = 1;
    env.mem.set_fast();
    job = env.make_job(64, 4, 1024, 1);
    env.bytes_seen.clear();
    env.vif.job_ctx = job.ctx();
    env.job = job;
    env.send_write(
        env.rows_cmd(
        ev_pkg::WriteRows, ev_pkg::WriteSrcXform, 0, 7, 0, job.t, 0, 0, 128, 0, next_tag()));
    env.wait_writes();
    env.wait_idle();
  endtask

  // Write-out rate at 300 to 400 cycles with 32 bursts in flight
  task test_rate();
    ev_dma_job job = env.make_job(128, 6, 4096, 0);
    longint unsigned first_cycle;
    longint unsigned beats_before;
    longint unsigned lookups_before;
    int unsigned group_beats;
    real rate;
    env.mem.set_far();
    env.mem.set_backpressure(100);
    env.beat_gap_percent = 0;
    env.start_job(job);
    env.mem.peak_writes = 0;
    beats_before = env.beats_sent;
    lookups_before = env.lookups;
    first_cycle = env.ctrl.cycle;
    env.send_write(
        env.rows_cmd(
        ev_pkg::WriteRows, ev_pkg::WriteSrcXform, 0, 10, 0, job.t, 0, 0, 1024, 0, next_tag()));
    env.wait_writes();
    rate = real'(env.beats_sent - beats_before) / real'(env.ctrl.cycle - first_cycle);
    $display("RATE parity write-out: %f row beats per cycle, peak %0d writes, %f beats per burst",
             rate, env.mem.peak_writes,
             real'(env.bytes_seen.aw_beats) / real'(env.bytes_seen.aw_count));
    if (XformRunBeats > 1 && env.bytes_seen.aw_beats < 2 * env.bytes_seen.aw_count) begin
      ev_tb_log::error(name, "groups of beats did not become longer bursts");
    end
    // One pointer lookup per group of beats of a row
    group_beats = (1024 + EvBeatSyms - 1) / EvBeatSyms;
    if (XformRunBeats < group_beats) group_beats = XformRunBeats;
    $display("RATE pointer lookups: %0d for %0d row beats", env.lookups - lookups_before,
             env.beats_sent - beats_before);
    if ((env.lookups - lookups_before) * group_beats != env.beats_sent - beats_before) begin
      ev_tb_log::error(name, $sformatf(
                       "%0d pointer lookups for %0d row beats in groups of %0d",
                       env.lookups - lookups_before,
                       env.beats_sent - beats_before,
                       group_beats
                       ));
    end
    // Lone beats are bounded by the IDs, so every ID must be in use. Groups of beats
    // are bounded by the one lookup per beat instead, which leaves IDs free.
    if (XformRunBeats == 1 && env.mem.peak_writes != Cfg.max_writes) begin
      ev_tb_log::error(
          name, $sformatf(
          "peak writes in flight %0d, expected %0d", env.mem.peak_writes, Cfg.max_writes));
    end
    env.wait_idle();
  endtask

  task run(string test_name);
    case (test_name)
      "rows": test_rows();
      "sources": test_sources();
      "pages": test_pages();
      "errors": test_errors();
      "stop": test_stop();
      "reset": test_reset();
      "rate": test_rate();
      "decode": test_decode();
      "stop_burst": test_stop_burst();
      "write_fail": test_write_fail();
      "halt": test_halt();
      "long_rows": begin
        ev_wdma_long_rows long_rows = new(env);
        long_rows.run();
      end
      default: ev_tb_log::error(name, $sformatf("unknown test %s", test_name));
    endcase
  endtask
endclass
