// Stops and stripes aimed at the worst outcomes: no corrupted or non-codeword write, no
// lost or repeated job, no hang and no write after an acknowledged abort

// Aborts copies of one template so that the stop pulse falls on every cycle of a window
// around one span of the dry run's trace. Each copy gets the stop-state checks (record
// before ABORT_DONE, no write after it or after the record, written lines the model's
// or the old ones, inputs kept, the next job and the job beside it right) and the
// scoreboard's. The stop-state tests aim at the middle of a state instead.
virtual class ev_edge_stop_sweep extends ev_stop_states_test;
  // Window of stop pulses, in cycles from the target span's first cycle
  int sweep_first = -8;
  int sweep_last = 8;
  string target_label;

  function new(ev_env env, string name, bit [7:0] opcode);
    super.new(env, name, opcode);
    budget = 12_000_000;
    void'($value$plusargs("sweep_first=%d", sweep_first));
    void'($value$plusargs("sweep_last=%d", sweep_last));
  endfunction

  pure virtual function int target_span(const ref ev_state_span_t trace[$]);

  // The first span in StRun with the given runner state whose previous span in StRun
  // holds another given state, or the last such span when last is set
  function int span_after(const ref ev_state_span_t trace[$], input int previous, input int state,
                          input bit last);
    int found = -1;
    for (int i = 1; i < trace.size(); i++) begin
      if (trace[i].job_state == JobRun && trace[i].program_state == state &&
          trace[i-1].job_state == JobRun && trace[i-1].program_state == previous) begin
        found = i;
        if (!last) break;
      end
    end
    return found;
  endfunction

  virtual task body();
    ev_state_span_t trace[$];
    ev_job dry;
    int index;
    int hits = 0;
    int in_target = 0;
    int unstopped = 0;
    longint fire_base;
    string missed = "";
    start_host();
    if (!built) begin
      ev_tb_log::error(name, $sformatf(
                       "%s is not built, so there is no stop to sweep", op_name(opcode)));
      return;
    end
    if (!probes_here()) return;
    take_image(make_template());
    if (!fits_build(template)) return;

    run_copy("dry", 0, 0, -1, dry);
    trace = spans;
    list_reached(trace, "dry run");
    index = target_span(trace);
    if (index < 0) begin
      ev_tb_log::error(name, $sformatf("the dry run never reached %s", target_label));
      return;
    end
    ev_tb_log::info(name, $sformatf(
                    "target %s: span %0d, offsets %0d..%0d",
                    target_label,
                    index,
                    trace[index].first,
                    trace[index].last
                    ));

    // Each stop pulse position of the window is aimed at by up to three copies, each
    // moved by the distance that the one before missed by
    fire_base = longint'(trace[index].first) - longint'(pulse_lead);
    for (int position = sweep_first; position <= sweep_last; position++) begin
      longint fire_at = fire_base + position;
      bit hit = 0;
      for (int attempt = 0; attempt < 3 && !hit; attempt++) begin
        ev_job victim;
        int first;
        int last;
        longint shift;
        string where;
        if (fire_at < 0) fire_at = 0;
        set_anchor(trace, fire_at);
        run_copy($sformatf("sweep_%0d", copies), 1, fire_at, -1, victim);
        shift  = drift(trace);
        anchor = -1;
        stop_spans(first, last);
        if (first < 1) begin
          unstopped++;
          where = $sformatf("no stop, %s", outcome(victim));
          fire_at -= 4;
        end else begin
          longint pulse = longint'(spans[last].last) - shift - longint'(trace[index].first);
          hit = pulse == position;
          if (!hit) fire_at += position - pulse;
          else fire_base = fire_at - position;
          if (spans[last].program_state == trace[index].program_state) in_target++;
          where = $sformatf(
              "pulse at %0d, runner in %s at the pulse and %s at StStop entry, %s",
              pulse,
              program_state_name(
                  spans[last].program_state
              ),
              program_state_name(
                  spans[first].program_state
              ),
              outcome(
                  victim
              )
          );
          if (victim.done && victim.seen_status != ev_pkg::CplAborted) begin
            ev_tb_log::error(
                name, $sformatf(
                "%s: stopped by the abort but completed %s", victim.name, victim.seen_status.name()
                ));
          end
        end
        summary.push_back($sformatf(
                          "  position %0d try %0d: ABORT at offset %0d, %s",
                          position,
                          attempt,
                          offset_of(
                              write_cycle
                          ),
                          where
                          ));
      end
      if (hit) hits++;
      else missed = {missed, $sformatf(" %0d", position)};
    end
    $display(
        "MEASURE %s: %0d of %0d pulse positions hit (missed:%s), %0d copies, %0d pulses with the runner in %s, %0d not stopped",
        name, hits, sweep_last - sweep_first + 1, (missed == "") ? " none" : missed, copies - 1,
        in_target, target_label, unstopped);
    if (2 * hits < sweep_last - sweep_first + 1) begin
      ev_tb_log::error(name, $sformatf("only %0d pulse positions of the window hit", hits));
    end
    foreach (summary[i]) ev_tb_log::info(name, summary[i]);
  endtask
endclass

// RECOVER: the first chunk of the last decode tile, entered from CmpIdle
class ev_test_recover_last_look extends ev_edge_stop_sweep;
  function new(ev_env env);
    super.new(env, "recover_stop_last_chunk", ev_pkg::OpRecover);
    target_label = "CmpFwdLook of the last tile";
  endfunction

  virtual function int target_span(const ref ev_state_span_t trace[$]);
    return span_after(trace, 0, 1, 1);
  endfunction
endclass

// REPAIR: the end of the first solve, where the runner leaves CmpKes
class ev_test_repair_solve_end extends ev_edge_stop_sweep;
  function new(ev_env env);
    super.new(env, "repair_stop_solve_end", ev_pkg::OpRepair);
    target_label = "CmpRoots after the first solve";
    sweep_first  = -10;
  endfunction

  virtual function int target_span(const ref ev_state_span_t trace[$]);
    return span_after(trace, 13, 14, 0);
  endfunction
endclass

// VERIFY: the end of the first solve, where the runner leaves VerKes
class ev_test_verify_solve_end extends ev_edge_stop_sweep;
  function new(ev_env env);
    super.new(env, "verify_stop_solve_end", ev_pkg::OpVerify);
    target_label = "VerRoots after the first solve";
    sweep_first  = -10;
  endfunction

  virtual function int target_span(const ref ev_state_span_t trace[$]);
    return span_after(trace, 8, 9, 0);
  endfunction
endclass

// Abort of a queue whose fetch error has been dispatched. A long job on queue 0 holds
// the scheduler while the fetch of the next descriptor of another queue fails, so the
// error is dispatched once the long job's record has its response. Slow write responses
// keep the FETCH_ERROR record in flight, and each round writes the abort at another
// cycle, from well before that dispatch to after the record's response. A dispatched
// error must give its record before ABORT_DONE, halt the queue and leave the head past
// the failed slot. An error dropped before its dispatch leaves the head on its slot,
// which then runs once the fetch works. Either way the descriptor behind runs exactly
// once when the queue is enabled again.
class ev_test_fetch_error_abort extends ev_test_base;
  // ABORT write delays after the long job's record. The failed fetch is dispatched
  // about 195 cycles after it, and its record is in flight for 200 more.
  int unsigned delays[$] = '{0, 100, 180};

  function new(ev_env env);
    super.new(env, "fetch_error_abort");
    budget = 3_000_000;
    for (int unsigned delay = 186; delay <= 206; delay++) delays.push_back(delay);
    delays.push_back(260);
    delays.push_back(320);
    delays.push_back(500);
  endfunction

  virtual function void configure();
    mem.write_latency_min = 200;
    mem.write_latency_max = 200;
  endfunction

  task read_queue(int unsigned queue, bit [31:0] offset, output bit [31:0] value);
    host.read_reg(queue_reg(queue, offset), value);
  endtask

  virtual task body();
    int unsigned dispatched = 0;
    host.setup();
    foreach (delays[round]) begin
      int unsigned queue = 1 + round % (ev_pkg::NumQueues - 1);
      int unsigned delay = delays[round];
      longint unsigned slot_addr = host.ring_base[queue] + ev_pkg::DescBytes * host.tail[queue];
      longint unsigned start;
      longint unsigned ack;
      longint unsigned abort_cycle;
      int unsigned records_before;
      bit [31:0] value;
      ev_job long_job = encode_job($sformatf("long%0d", round), 64, 4, 1024);
      ev_job broken = encode_job($sformatf("fetch_fails%0d", round), 16, 3, 128);
      ev_job behind = encode_job($sformatf("behind%0d", round), 16, 3, 128);

      // The failed fetch waits in the buffer entry while the long job runs
      host.submit(long_job, 0);
      start = env.ctrl.cycle;
      while (!long_job.started && env.ctrl.cycle - start < 100_000) @(posedge env.ctrl.clk_i);
      mem.add_error_range(slot_addr, ev_pkg::DescBytes, 1, 0, ev_pkg::AxiRespSlverr);
      host.submit(broken, queue, 0);
      host.submit(behind, queue);
      broken.prediction.status = ev_pkg::CplFetchError;
      behind.may_stay = 1;

      // Abort while the FETCH_ERROR record is in flight, or just before its dispatch
      while (!long_job.done && env.ctrl.cycle - start < 400_000) @(posedge env.ctrl.clk_i);
      if (!long_job.done) ev_tb_log::error(name, $sformatf("%s never completed", long_job.name));
      env.wait_cycles(delay);
      records_before = sb.records;
      abort_cycle = env.ctrl.cycle;
      host.abort_queue(queue, ack, 200_000);
      env.wait_cycles(2_000);

      if (broken.done) begin
        dispatched++;
        ev_tb_log::info(name, $sformatf(
                        "round %0d: ABORT written %0d cycles after the long record, FETCH_ERROR record %0d cycles after the write, ABORT_DONE seen %0d after it",
                        round,
                        delay,
                        longint'(broken.record_cycle) - longint'(abort_cycle),
                        ack - abort_cycle
                        ));
        if (broken.record_cycle > ack) begin
          ev_tb_log::error(name, $sformatf(
                           "round %0d: FETCH_ERROR record at cycle %0d, after ABORT_DONE at %0d",
                           round,
                           broken.record_cycle,
                           ack
                           ));
        end
        read_queue(queue, RegQStatus, value);
        if (!value[QStatusHaltedBit] || value[QStatusEnabledBit] || value[QStatusAbortingBit]) begin
          ev_tb_log::error(name, $sformatf(
                           "round %0d: Q_STATUS 0x%0h after FETCH_ERROR and the abort, expected HALTED",
                           round,
                           value
                           ));
        end
        read_queue(queue, RegQHead, value);
        if (value != behind.ring_index) begin
          ev_tb_log::error(name, $sformatf(
                           "round %0d: Q_HEAD %0d, the slot after the failed one is %0d",
                           round,
                           value,
                           behind.ring_index
                           ));
        end
      end else begin
        // The entry was dropped before its dispatch: the slot is fetched again
        ev_tb_log::info(name, $sformatf(
                        "round %0d: ABORT written %0d cycles after the long record, before the dispatch",
                        round,
                        delay
                        ));
        broken.prediction.status = ev_pkg::CplOk;
        read_queue(queue, RegQHead, value);
        if (value != broken.ring_index) begin
          ev_tb_log::error(name, $sformatf(
                           "round %0d: Q_HEAD %0d after a dropped fetch error, expected %0d",
                           round,
                           value,
                           broken.ring_index
                           ));
        end
      end
      if (behind.done) begin
        ev_tb_log::error(name, $sformatf("round %0d: %s ran on an aborted queue", round, behind.name
                         ));
      end
      if (sb.records - records_before > 1) begin
        ev_tb_log::error(name, $sformatf(
                         "round %0d: %0d records after the abort, at most one expected",
                         round,
                         sb.records - records_before
                         ));
      end

      // Enabled again, the rest of the ring runs once
      mem.clear_error_ranges();
      host.write_reg(queue_reg(queue, RegQIrqStatus), 1 << IrqHaltedBit);
      behind.may_stay = 0;
      host.enable_queue(queue);
      host.wait_done(400_000, $sformatf("round %0d after the abort", round));
      if (!behind.done || behind.seen_status != ev_pkg::CplOk) begin
        ev_tb_log::error(name, $sformatf(
                         "round %0d: %s %s",
                         round,
                         behind.name,
                         behind.done ? behind.seen_status.name() : "has no record"
                         ));
      end
    end

    // A change of timing that moved every round to one side would leave a case untried
    $display("MEASURE %s: %0d rounds with the error dispatched before the abort, %0d without",
             name, dispatched, delays.size() - dispatched);
    if (dispatched == 0 || dispatched == delays.size()) begin
      ev_tb_log::error(name, "the rounds did not fall on both sides of the dispatch");
    end
  endtask
endclass

// REPAIR past 2e + f <= n - k. Small codes of one tile get one or two errors past the
// bound or up to n - k of them, some with erasures, over one column, a few columns or
// the whole tile. Stripes of four tiles get two errors in tile 0 and a tile 2 past the
// bound, so that they fail after writing. Whatever each stripe ends as, the scoreboard
// holds every column that it wrote to be a codeword.
class ev_test_repair_far extends ev_repair_test;
  int unsigned stripes = 36;
  int unsigned long_stripes = 4;

  function new(ev_env env);
    super.new(env, "repair_far_beyond");
    // About twice a passing run, so that a hang ends well inside the wall-clock limit
    budget = 2_000_000;
    void'($value$plusargs("stripes=%d", stripes));
  endfunction

  virtual task body();
    ev_job jobs[$];
    int unsigned counts[ev_pkg::cpl_status_e];
    int unsigned written = 0;
    start_host();
    for (int unsigned i = 0; i < stripes; i++) begin
      int unsigned shape = i % 3;
      int unsigned n = (shape == 0) ? 16 : (shape == 1) ? 32 : 64;
      int unsigned lg_t = (shape == 2) ? 4 : $clog2(n) - 1;
      int unsigned t = 1 << lg_t;
      int unsigned f = (i % 4 == 0) ? $urandom_range(t / 2, 1) : 0;
      int unsigned least = (t - f) / 2 + 1;
      int unsigned e = (i % 2 == 0) ? least : $urandom_range(t, least);
      int unsigned chosen[$];
      int unsigned shards[$];
      ev_job job = stripe_job($sformatf("far%0d_%0d", i, n), ev_pkg::OpRepair, n, lg_t, 64);
      if (f != 0) begin
        pick(0, n - 1, f, chosen);
        erase_shards(job, chosen);
      end
      pick_errors(job, e, shards);
      plant(job, shards, spread_e'(i % 3));
      if (i % 5 == 4) job.solve_limit = 1;
      host.submit(job, i % ev_pkg::NumQueues);
      jobs.push_back(job);
    end

    // Four tiles: tile 0 within the bound, tile 2 past it
    for (int unsigned i = 0; i < long_stripes; i++) begin
      int unsigned columns = model.half_symbols >> ev_job_model::lg_ceil(64);
      int unsigned shards[$];
      ev_job job = stripe_job(
          $sformatf("far_tiles%0d", i), ev_pkg::OpRepair, 64, 4, 4 * columns * model.symbol_bytes()
      );
      pick_errors(job, 2, shards);
      plant(job, shards, SpreadOneColumn);
      pick_errors(job, $urandom_range(16, 9), shards);
      plant(job, shards, spread_e'(i % 3), 2 * columns);
      host.submit(job, i % ev_pkg::NumQueues);
      jobs.push_back(job);
    end
    host.wait_done(budget);

    foreach (jobs[i]) begin
      if (!jobs[i].done) continue;
      counts[jobs[i].seen_status]++;
      written += jobs[i].shard_write_issued;
    end
    foreach (counts[status]) begin
      ev_tb_log::info(name, $sformatf("%0d stripes %s", counts[status], status.name()));
    end
    $display("MEASURE %s: %0d of %0d stripes wrote shards, %0d stripes codeword-checked", name,
             written, jobs.size(), sb.stripes_checked);
  endtask
endclass

// REPAIR over three tiles whose bad shards are located in tile 0 and are bad again in
// tiles 1 and 2, so that the rows that ev_loc marks in tile 0 come back in the tiles
// loaded into the other half meanwhile, with one more bad shard found in tile 2. Every
// output byte, the status array and the codeword check of the scoreboard apply.
class ev_test_repair_located_rows extends ev_repair_test;
  int unsigned stripes = 4;

  function new(ev_env env);
    super.new(env, "repair_located_rows");
    budget = 8_000_000;
  endfunction

  virtual task body();
    ev_job jobs[$];
    int unsigned planted[$][$];
    start_host();
    for (int unsigned i = 0; i < stripes; i++) begin
      int unsigned columns = model.half_symbols >> ev_job_model::lg_ceil(64);
      int unsigned chosen[$];
      int unsigned early[$];
      int unsigned late[$];
      ev_job job = stripe_job(
          $sformatf(
              "located_rows%0d", i
          ),
          ev_pkg::OpRepair,
          64,
          4,
          3 * columns * model.symbol_bytes()
      );
      pick(0, 63, 4, chosen);
      erase_shards(job, chosen);
      pick_errors(job, 4, early);
      late.push_back(early.pop_back());
      plant(job, early, SpreadOneColumn);
      plant(job, early, spread_e'(i % 3), columns);
      plant(job, early, SpreadSomeColumns, 2 * columns);
      plant(job, late, SpreadSomeColumns, 2 * columns);
      early.push_back(late[0]);
      host.submit(job, i % ev_pkg::NumQueues);
      jobs.push_back(job);
      planted.push_back(early);
    end
    host.wait_done(budget);
    foreach (jobs[i]) expect_repaired(jobs[i], planted[i]);
  endtask
endclass

function automatic ev_test_base create_edge_test(string test_name, ev_env env);
  ev_test_recover_last_look recover_last_look;
  ev_test_repair_solve_end repair_solve_end;
  ev_test_verify_solve_end verify_solve_end;
  ev_test_fetch_error_abort fetch_error_abort;
  ev_test_repair_far repair_far;
  ev_test_repair_located_rows repair_located_rows;
  case (test_name)
    "recover_stop_last_chunk": begin
      recover_last_look = new(env);
      return recover_last_look;
    end
    "repair_stop_solve_end": begin
      repair_solve_end = new(env);
      return repair_solve_end;
    end
    "verify_stop_solve_end": begin
      verify_solve_end = new(env);
      return verify_solve_end;
    end
    "fetch_error_abort": begin
      fetch_error_abort = new(env);
      return fetch_error_abort;
    end
    "repair_far_beyond": begin
      repair_far = new(env);
      return repair_far;
    end
    "repair_located_rows": begin
      repair_located_rows = new(env);
      return repair_located_rows;
    end
    default: return null;
  endcase
endfunction
