// Aborts and resets in every state of ev_seq's job control and runners

// A run of cycles in which the job control and the runner hold one pair of
// states, as offsets from the dispatch
typedef struct {
  longint unsigned first;
  longint unsigned last;
  int job_state;
  int program_state;
} ev_state_span_t;

// Base of the stop tests. Every victim is a copy of one template stripe, so
// the engine runs the same program in the same cycles each time: a first copy
// runs to its end and gives the trace of states, and each later copy is
// aborted at the offset that puts the stop into one state of that trace. The
// memory keeps fixed latencies and no backpressure for the same reason.
virtual class ev_stop_states_test extends ev_decode_test;
  // Job control states of ev_seq
  localparam int JobIdle = 0;
  localparam int JobDecode = 1;
  localparam int JobStart = 2;
  localparam int JobPointers = 3;
  localparam int JobCount = 4;
  localparam int JobRun = 5;
  localparam int JobStop = 6;
  localparam int JobDrain = 7;
  localparam int JobStatus = 8;
  localparam int JobEnd = 9;

  ev_write_watch watch;

  // Template stripe and its memory image before any run
  ev_job template;
  byte unsigned shard_image[][$];
  byte unsigned delta_image[$];
  int copies;

  // Queues of the victims and of the jobs that run beside them
  int unsigned victim_queue = 0;
  int unsigned other_queue = 1;

  // Abort aiming: cycles from the ABORT write to the first cycle of StStop
  // (arrival) and to the last (the stop pulse), updated by every stop seen
  longint unsigned arrival_lead = 8;
  longint unsigned pulse_lead = 12;
  int unsigned attempts = 3;

  // Further spans of a runner state tried when its middle span is missed
  int unsigned span_retries = 2;
  bit last_stopped;

  // The job controller's states are aimed at as well
  bit job_targets = 0;

  // Runner states that this test aims at, all by default
  int first_state = 0;
  int last_state = -1;

  // State of the victim under way
  ev_state_span_t spans[$];
  longint unsigned dispatch_cycle;
  longint unsigned write_cycle;
  longint unsigned ack_cycle;
  bit fired;
  bit acked;
  ev_job side_job;
  ev_job aborted_job;
  ev_line_t lines_before[longint unsigned];

  // The copies drift by a few cycles against the dry run, so the ABORT is
  // timed from the start of one span of the copy's own trace (the anchor)
  int anchor = -1;
  longint unsigned anchor_delay;

  // Summary lines, printed at the end
  string summary[$];
  int unsigned targets_reached;
  int unsigned targets_stopped;

  // Fewest states that a run must stop in, set by each test
  int unsigned min_stopped;

  function new(ev_env env, string name, bit [7:0] opcode);
    super.new(env, name, opcode);
    budget = 6_000_000;
    watch  = new();
    mem.listeners.push_back(watch);
    void'($value$plusargs("attempts=%d", attempts));
    void'($value$plusargs("span_retries=%d", span_retries));
  endfunction

  // Fixed latencies and no backpressure, so that copies of one stripe run alike
  virtual function void configure();
    mem.read_latency_min  = 80;
    mem.read_latency_max  = 80;
    mem.write_latency_min = 50;
    mem.write_latency_max = 50;
    mem.set_backpressure(100);
    mem.reorder    = 0;
    mem.interleave = 0;
    env.lite.max_skew = 0;
    env.lite.ready_percent = 100;
  endfunction

  // State names

  static function string job_state_name(int state);
    string names[10] = '{
        "StIdle",
        "StDecode",
        "StStart",
        "StPointers",
        "StCount",
        "StRun",
        "StStop",
        "StDrain",
        "StStatus",
        "StEnd"
    };
    return (state >= 0 && state < 10) ? names[state] : $sformatf("job state %0d", state);
  endfunction

  function int program_count();
    case (opcode)
      ev_pkg::OpEncode: return 6;
      ev_pkg::OpDelta: return 7;
      ev_pkg::OpVerify: return 13;
      default: return 18;
    endcase
  endfunction

  function string program_state_name(int state);
    string encode_names[6] = '{
        "StChunk",
        "StTileWrite",
        "StTileFft",
        "StNextTile",
        "StFinish",
        "StDone"
    };
    string delta_names[7] = '{
        "RunIdle",
        "RunCopy",
        "RunAccum",
        "RunWrite",
        "RunScale",
        "RunFinish",
        "RunDone"
    };
    string verify_names[13] = '{
        "VerIdle",
        "VerChunk",
        "VerCoset",
        "VerScale",
        "VerCheck",
        "VerJudge",
        "VerSyndrome",
        "VerSolve",
        "VerKes",
        "VerRoots",
        "VerSettle",
        "VerRebuild",
        "VerNext"
    };
    string decode_names[18] = '{
        "CmpIdle",
        "CmpFwdLook",
        "CmpFwdAct",
        "CmpFwdWait",
        "CmpSyndrome",
        "CmpScale",
        "CmpCheck",
        "CmpJudge",
        "CmpBackLook",
        "CmpBackAct",
        "CmpBackWait",
        "CmpDrain",
        "CmpSolve",
        "CmpKes",
        "CmpRoots",
        "CmpSettle",
        "CmpRebuild",
        "CmpReload"
    };
    if (state < 0 || state >= program_count()) return $sformatf("state %0d", state);
    case (opcode)
      ev_pkg::OpEncode: return encode_names[state];
      ev_pkg::OpDelta: return delta_names[state];
      ev_pkg::OpVerify: return verify_names[state];
      default: return decode_names[state];
    endcase
  endfunction

  function int program_state();
    case (opcode)
      ev_pkg::OpEncode: return env.ctrl.encode_state;
      ev_pkg::OpDelta: return env.ctrl.delta_state;
      ev_pkg::OpVerify: return env.ctrl.verify_state;
      default: return env.ctrl.decode_state;
    endcase
  endfunction

  // The state probes are left out of the gate-level build
  function bit probes_here();
    if (env.ctrl.probes_present) return 1;
    ev_tb_log::error(
        name, "ev_seq's state probes are absent (EV_TB_NO_PROBES), so no state can be aimed at");
    return 0;
  endfunction

  // Stripes

  // Templates, (192, 128) throughout. RECOVER has 40 shards erased. REPAIR
  // has 10 erased, one bad symbol in column 100 and two in column 520. VERIFY
  // has shard 30 bad in column 10 and shards 5 and 90 in columns 520 and 525.
  // In the default build ENCODE and DELTA shards of 2,112 bytes make a tile of
  // 1,024 columns and one of 32, and decode shards of 1,088 bytes make tiles
  // of 512 columns and 32. Each REPAIR tile then solves once, and the second
  // solve of VERIFY's tile 1 runs with f = 1. A build with a smaller parity
  // buffer or smaller halves cuts the shards into more tiles.
  function ev_job make_template();
    ev_job job;
    int unsigned chosen[$];
    case (opcode)
      ev_pkg::OpEncode: job = encode_job("encode_template", 192, 6, 2112);
      ev_pkg::OpDelta: begin
        job = stripe_job("delta_template", ev_pkg::OpDelta, 192, 6, 2112);
        job.delta_index = 70;
        job.delta_addr = host.alloc(2112);
        mem.fill_random(job.delta_addr, 2112);
      end
      ev_pkg::OpRecover: begin
        job = stripe_job("recover_template", ev_pkg::OpRecover, 192, 6, 1088);
        erase_random(job, 40, PlaceMixed);
      end
      ev_pkg::OpRepair: begin
        job = stripe_job("repair_template", ev_pkg::OpRepair, 192, 6, 1088);
        chosen = '{3, 20, 41, 77, 100, 130, 150, 170, 180, 191};
        erase_shards(job, chosen);
        corrupt_symbol(job, 11, 100);
        corrupt_symbol(job, 60, 520);
        corrupt_symbol(job, 140, 520);
      end
      default: begin
        job = stripe_job("verify_template", ev_pkg::OpVerify, 192, 6, 1088);
        corrupt_symbol(job, 30, 10);
        corrupt_symbol(job, 5, 520);
        corrupt_symbol(job, 90, 525);
      end
    endcase
    return job;
  endfunction

  // A small job of the same type, for the queue after the stop and the other queue
  function ev_job small_job(string job_name);
    ev_job job;
    int unsigned chosen[$];
    case (opcode)
      ev_pkg::OpEncode: return encode_job(job_name, 16, 2, 256);
      ev_pkg::OpDelta: begin
        job = stripe_job(job_name, ev_pkg::OpDelta, 16, 2, 256);
        job.delta_index = 5;
        job.delta_addr = host.alloc(256);
        mem.fill_random(job.delta_addr, 256);
      end
      ev_pkg::OpVerify: begin
        job = stripe_job(job_name, ev_pkg::OpVerify, 16, 2, 256);
        corrupt_symbol(job, 4, 7);
      end
      ev_pkg::OpRecover: begin
        job = stripe_job(job_name, ev_pkg::OpRecover, 16, 2, 256);
        erase_random(job, 3, PlaceMixed);
      end
      default: begin
        job = stripe_job(job_name, ev_pkg::OpRepair, 16, 2, 256);
        chosen = '{2};
        erase_shards(job, chosen);
        corrupt_symbol(job, 9, 3);
      end
    endcase
    return job;
  endfunction

  // A template that the build takes as INVALID has no states to aim at. The
  // (192, 128) stripes need a largest N of 256 at least.
  function bit fits_build(ev_job job);
    string reason = model.invalid_reason(job);
    if (reason == "") return 1;
    ev_tb_log::error(name, $sformatf(
                     "%s (%0d, %0d) is INVALID on this build (%s), so it cannot be stopped in",
                     job.name,
                     job.n,
                     job.k(),
                     reason
                     ));
    return 0;
  endfunction

  function void take_image(ev_job job);
    template = job;
    shard_image = new[job.n];
    foreach (job.shard_addr[i]) mem.read_bytes(job.shard_addr[i], job.shard_bytes, shard_image[i]);
    if (job.opcode == ev_pkg::OpDelta) mem.read_bytes(job.delta_addr, job.shard_bytes, delta_image);
  endfunction

  // A copy of the template in new buffers, with a read error on one shard when asked
  function ev_job copy_template(string job_name, int error_shard = -1);
    ev_job job = host.new_job(
        job_name, template.opcode, template.n, template.lg_t, template.shard_bytes
    );
    copies++;
    job.flags = template.flags;
    job.solve_limit = template.solve_limit;
    job.delta_index = template.delta_index;
    foreach (job.erased[i]) job.erased[i] = template.erased[i];
    host.place_job(job, 0);
    foreach (job.shard_addr[i]) mem.write_bytes(job.shard_addr[i], shard_image[i]);
    if (template.opcode == ev_pkg::OpDelta) begin
      job.delta_addr = host.alloc(template.shard_bytes);
      mem.write_bytes(job.delta_addr, delta_image);
    end
    if (error_shard >= 0) begin
      mem.add_error_range(job.shard_addr[error_shard] + job.shard_bytes - 64, 64, 1, 0,
                          ev_pkg::AxiRespSlverr);
    end
    return job;
  endfunction

  // Following one victim

  // Samples the probes once a cycle from the victim's dispatch to the job
  // controller's return to StIdle. With fire set, the ABORT write goes out at
  // offset fire_at, and the job beside it is submitted on the other queue.
  task follow(ev_job victim, bit fire, longint unsigned fire_at);
    longint unsigned start = env.ctrl.cycle;
    longint unsigned offset;
    int job_now;
    int program_now;
    spans.delete();
    fired = 0;
    acked = 0;
    do begin
      @(posedge env.ctrl.clk_i);
      #(SampleDelay);
      if (victim.done || env.ctrl.cycle - start > 200_000) begin
        ev_tb_log::error(name, $sformatf("%s was never seen dispatched", victim.name));
        return;
      end
    end while (env.ctrl.job_state == JobIdle);
    dispatch_cycle = env.ctrl.cycle;
    forever begin
      offset = env.ctrl.cycle - dispatch_cycle;
      job_now = env.ctrl.job_state;
      program_now = program_state();
      if (job_now == JobIdle) break;
      if (spans.size() != 0 && spans[$].job_state == job_now &&
          spans[$].program_state == program_now) begin
        spans[$].last = offset;
      end else begin
        ev_state_span_t span;
        span.first = offset;
        span.last = offset;
        span.job_state = job_now;
        span.program_state = program_now;
        spans.push_back(span);
      end
      if (fire && !fired && (anchor < 0 ? offset >= fire_at :
          (spans.size() > anchor && offset >= spans[anchor].first + anchor_delay) ||
          offset >= fire_at + 2_000)) begin
        fired = 1;
        aborted_job = victim;
        fork
          abort_victim(aborted_job);
        join_none
      end
      @(posedge env.ctrl.clk_i);
      #(SampleDelay);
      if (offset > 3_000_000) begin
        ev_tb_log::error(name, $sformatf("%s still runs after %0d cycles", victim.name, offset));
        return;
      end
    end
  endtask

  // ABORT, then the job beside the victim on the other queue while the abort
  // is in progress, then the acknowledgement
  task abort_victim(ev_job victim);
    write_cycle = env.ctrl.cycle;
    victim.prediction.allow(ev_pkg::CplAborted);
    host.write_reg(queue_reg(victim.queue, RegQCtrl), host.q_ctrl_value(victim.queue, 0, 1));
    host.queue_enabled[victim.queue] = 0;
    host.submit(side_job, other_queue);
    host.wait_abort_ack(victim.queue, ack_cycle, 2_000_000);
    acked = 1;
  endtask

  function longint unsigned offset_of(longint unsigned cycle);
    return (cycle > dispatch_cycle) ? cycle - dispatch_cycle : 0;
  endfunction

  // Stripe checks after the victim's end

  // Shards that the job may not write hold what they held before it ran
  function void check_inputs_kept(ev_job victim);
    byte unsigned now[$];
    foreach (victim.shard_addr[i]) begin
      if (victim.prediction.output_shard[i]) continue;
      mem.read_bytes(victim.shard_addr[i], victim.shard_bytes, now);
      if (now != shard_image[i]) begin
        ev_tb_log::error(name, $sformatf(
                         "%s: shard %0d, which the job does not write, has changed", victim.name, i
                         ));
        return;
      end
    end
  endfunction

  // Every output line that a write burst of the victim touched holds the
  // model's bytes, or, in a burst that the stop cut short, the bytes it held
  // before. Anything else is an error. Lines left as they were are counted.
  function void check_written_lines(ev_job victim, longint unsigned from_cycle,
                                    longint unsigned to_cycle);
    int unsigned wrong = 0;
    int unsigned kept = 0;
    int unsigned lines = 0;
    longint unsigned first_wrong = 0;
    bit seen[longint unsigned];
    foreach (watch.bursts[b]) begin
      if (watch.bursts[b].cycle < from_cycle || watch.bursts[b].cycle > to_cycle) continue;
      for (
          longint unsigned line = watch.bursts[b].first_line;
          line <= watch.bursts[b].last_line;
          line++
      ) begin
        ev_line_t stored;
        bit line_kept = 0;
        if (seen.exists(line) || !victim.prediction.out_mask.exists(line)) continue;
        seen[line] = 1;
        lines++;
        stored = mem.get_line(line);
        for (int lane = 0; lane < 64; lane++) begin
          if (!victim.prediction.out_mask[line][lane] ||
              stored[lane*8+:8] == victim.prediction.out_data[line][lane*8+:8]) begin
            continue;
          end
          if (lines_before.exists(line) && stored[lane*8+:8] == lines_before[line][lane*8+:8]) begin
            line_kept = 1;
          end else begin
            if (wrong++ == 0) first_wrong = (line << 6) + lane;
          end
        end
        kept += line_kept;
      end
    end
    if (wrong != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %0d bytes of the %0d output lines it wrote are neither the model's nor the old ones, the first at 0x%0h",
                       victim.name,
                       wrong,
                       lines,
                       first_wrong
                       ));
    end
    if (kept != 0) begin
      summary.push_back($sformatf(
                        "NOTE %s: %0d of the %0d output lines under its write bursts still hold their old bytes",
                        victim.name,
                        kept,
                        lines
                        ));
    end
  endfunction

  // Output lines as they were before the victim ran
  function void keep_lines(ev_job victim);
    lines_before.delete();
    foreach (victim.prediction.out_mask[line]) lines_before[line] = mem.get_line(line);
  endfunction

  // One run

  // Runs a copy of the template with the job after it waiting in the ring,
  // aborts it at fire_at when fire is set, re-enables the queue and waits for
  // every job. Returns the copy.
  task run_copy(string job_name, bit fire, longint unsigned fire_at, int error_shard,
                output ev_job victim);
    ev_job after;
    int unsigned late;
    victim = copy_template(job_name, error_shard);
    after = small_job({job_name, "_next"});
    side_job = small_job({job_name, "_beside"});
    host.submit(victim, victim_queue);
    keep_lines(victim);
    if (error_shard >= 0) begin
      victim.prediction.status = ev_pkg::CplReadError;
    end
    host.submit(after, victim_queue, 0);
    follow(victim, fire, fire_at);
    if (fired) begin
      longint unsigned start = env.ctrl.cycle;
      while (!acked && env.ctrl.cycle - start < 2_000_000) @(posedge env.ctrl.clk_i);
      if (!acked) ev_tb_log::error(name, $sformatf("%s: the abort never finished", job_name));
      check_abort(victim);
      env.wait_cycles(500);
      late = watch.shard_bursts(victim, ack_cycle) +
          watch.bursts_into(victim.status_addr, victim.n, ack_cycle);
      if (late != 0) begin
        ev_tb_log::error(name, $sformatf(
                         "%s: %0d write bursts into its buffers after ABORT_DONE", job_name, late));
      end
      if (victim.done) begin
        late = watch.shard_bursts(victim, victim.record_cycle + 1);
        if (late != 0) begin
          ev_tb_log::error(name, $sformatf(
                           "%s: %0d shard write bursts after its record", job_name, late));
        end
      end
      host.doorbell(victim_queue);
      host.enable_queue(victim_queue);
    end else begin
      host.doorbell(victim_queue);
      host.submit(side_job, other_queue);
    end
    host.wait_done(budget);
    if (victim.done) begin
      check_inputs_kept(victim);
      check_written_lines(victim, dispatch_cycle, victim.record_cycle);
    end
    if (!after.done || after.seen_status != after.prediction.status) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: the next job on queue %0d ended %s",
                       job_name,
                       victim_queue,
                       after.done ? after.seen_status.name() : "without a record"
                       ));
    end
    if (!side_job.done || side_job.seen_status != side_job.prediction.status) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: the job on queue %0d beside it ended %s",
                       job_name,
                       other_queue,
                       side_job.done ? side_job.seen_status.name() : "without a record"
                       ));
    end
    other_queue = (other_queue % (ev_pkg::NumQueues - 1)) + 1;
  endtask

  // The record must land before ABORT_DONE is seen
  function void check_abort(ev_job victim);
    if (!victim.done) begin
      ev_tb_log::error(name, $sformatf("%s has no record at ABORT_DONE", victim.name));
    end else if (victim.record_cycle > ack_cycle) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: record at cycle %0d, after ABORT_DONE was seen at %0d",
                       victim.name,
                       victim.record_cycle,
                       ack_cycle
                       ));
    end
  endfunction

  // Aiming

  // The span of the dry trace to aim at: the middle one of those that match,
  // so that earlier tiles have been written
  function int pick_span(const ref ev_state_span_t trace[$], input bit is_job, input int state);
    int hits[$];
    foreach (trace[i]) begin
      if (is_job ? trace[i].job_state == state :
          (trace[i].job_state == JobRun && trace[i].program_state == state)) begin
        hits.push_back(i);
      end
    end
    if (hits.size() == 0) return -1;
    return hits[hits.size()/2];
  endfunction

  // Times the next copy's ABORT from the dry span that holds fire_at
  function void set_anchor(const ref ev_state_span_t trace[$], input longint unsigned fire_at);
    anchor = 0;
    foreach (trace[i]) if (trace[i].first <= fire_at) anchor = i;
    anchor_delay = fire_at - trace[anchor].first;
  endfunction

  // Cycles by which the copy runs late against the dry run, at the anchor
  function longint drift(const ref ev_state_span_t trace[$]);
    if (anchor < 0 || spans.size() <= anchor) return 0;
    return longint'(spans[anchor].first) - longint'(trace[anchor].first);
  endfunction

  // First and last span of the victim's StStop, -1 when it never stopped
  function void stop_spans(output int first, output int last);
    first = -1;
    last  = -1;
    foreach (spans[i]) begin
      if (spans[i].job_state == JobStop) begin
        if (first < 0) first = i;
        last = i;
      end else if (first >= 0) begin
        break;
      end
    end
  endfunction

  function string outcome(ev_job victim);
    if (!victim.done) return "no record";
    return $sformatf(
        "%s DATA_WRITTEN %0d", victim.seen_status.name(), victim.record.flags[RecordDataWrittenBit]
    );
  endfunction

  // Aborts copies until the stop falls into the target, at most attempts
  // times. A runner state counts as stopped in when the runner holds it in the
  // last cycle of StStop (the stop pulse), StPointers and StRun when StStop is
  // entered from them.
  task aim(const ref ev_state_span_t trace[$], input bit is_job, input int state,
           input string label, input int span = -1);
    int index = (span >= 0) ? span : pick_span(trace, is_job, state);
    longint target;
    longint fire_at;
    longint landed;
    longint shift;
    bit stopped = 0;
    string where = "";
    string state_name = is_job ? job_state_name(state) : program_state_name(state);
    last_stopped = 0;
    if (index < 0) return;
    if (span < 0) targets_reached++;
    target  = (trace[index].first + trace[index].last) / 2;
    fire_at = target - longint'(is_job ? arrival_lead : pulse_lead);
    for (int attempt = 0; attempt < attempts && !stopped; attempt++) begin
      ev_job victim;
      int first;
      int last;
      if (fire_at < 0) fire_at = 0;
      set_anchor(trace, fire_at);
      run_copy($sformatf("%s_%s_%0d", label, state_name, attempt), 1, fire_at, -1, victim);
      shift  = drift(trace);
      anchor = -1;
      stop_spans(first, last);
      if (first < 1) begin
        where = $sformatf("no stop by the abort, %s", outcome(victim));
        fire_at -= 64;
      end else begin
        longint unsigned written = offset_of(write_cycle);
        arrival_lead = (spans[first].first > written) ? spans[first].first - written : 0;
        pulse_lead   = (spans[last].last > written) ? spans[last].last - written : 0;
        if (is_job) begin
          landed = longint'(spans[first].first) - 1 - shift;
          stopped = spans[first-1].job_state == state;
          where = $sformatf(
              "taken in %s, runner in %s, %s",
              job_state_name(
                  spans[first-1].job_state
              ),
              program_state_name(
                  spans[first].program_state
              ),
              outcome(
                  victim
              )
          );
        end else begin
          landed = longint'(spans[last].last) - shift;
          stopped = spans[last].program_state == state;
          where = $sformatf(
              "runner in %s at the stop pulse, %s at StStop entry, StStop of %0d cycles, %s",
              program_state_name(
                  spans[last].program_state
              ),
              program_state_name(
                  spans[first].program_state
              ),
              spans[last].last - spans[first].first + 1,
              outcome(
                  victim
              )
          );
        end
        if (victim.done && victim.seen_status != ev_pkg::CplAborted) begin
          ev_tb_log::error(
              name, $sformatf(
              "%s: stopped by the abort but completed %s", victim.name, victim.seen_status.name()));
        end
        fire_at += target - landed;
      end
      summary.push_back($sformatf(
                        "  %s try %0d: ABORT at offset %0d for span %0d..%0d, %s",
                        state_name,
                        attempt,
                        offset_of(
                            write_cycle
                        ),
                        trace[index].first,
                        trace[index].last,
                        where
                        ));
    end
    if (stopped) targets_stopped++;
    last_stopped = stopped;
    summary.push_back($sformatf(
                      "%s %s%s (%s)",
                      stopped ? "STOPPED" : "NOT STOPPED, reached",
                      state_name,
                      (span >= 0) ? $sformatf(
                          " in its span %0d..%0d", trace[index].first, trace[index].last
                      ) : "",
                      where
                      ));
  endtask

  // A runner state missed in its middle span is aimed at in others, the
  // longest first and then those nearest the middle. The first CmpFwdLook of a
  // decode tile is an example: StStop entered there lasts two cycles and the
  // runner is in CmpFwdAct by the pulse, while the next chunk's CmpFwdLook
  // holds under a one-cycle StStop.
  task aim_other_spans(const ref ev_state_span_t trace[$], input int state, input string label);
    int tried = pick_span(trace, 0, state);
    int others[$];
    foreach (trace[i]) begin
      if (i != tried && trace[i].job_state == JobRun && trace[i].program_state == state) begin
        others.push_back(i);
      end
    end
    for (int i = 0; i < others.size(); i++) begin
      for (int j = i + 1; j < others.size(); j++) begin
        if (span_before(trace, others[j], others[i], tried)) begin
          int swap = others[i];
          others[i] = others[j];
          others[j] = swap;
        end
      end
    end
    for (int i = 0; i < others.size() && i < span_retries && !last_stopped; i++) begin
      aim(trace, 0, state, label, others[i]);
    end
  endtask

  function bit span_before(const ref ev_state_span_t trace[$], input int a, input int b,
                           input int middle);
    longint unsigned length_a = trace[a].last - trace[a].first;
    longint unsigned length_b = trace[b].last - trace[b].first;
    if (length_a != length_b) return length_a > length_b;
    return ((a > middle) ? a - middle : middle - a) < ((b > middle) ? b - middle : middle - b);
  endfunction

  // An abort timed to reach the job control in a state that does not look at
  // it: one copy, and where the stop was then taken
  task aim_deferred(const ref ev_state_span_t trace[$], input int state, input int error_shard,
                    input string label);
    int index = pick_span(trace, 1, state);
    longint fire_at;
    longint unsigned arrival;
    int first;
    int last;
    ev_job victim;
    string where;
    bit taken_here;
    if (index < 0) return;
    fire_at = longint'((trace[index].first + trace[index].last) / 2) - longint'(arrival_lead);
    if (fire_at < 0) fire_at = 0;
    targets_reached++;
    set_anchor(trace, fire_at);
    run_copy($sformatf("%s_%s", label, job_state_name(state)), 1, fire_at, error_shard, victim);
    arrival = offset_of(write_cycle) + arrival_lead - drift(trace);
    anchor  = -1;
    stop_spans(first, last);
    if (error_shard >= 0) where = $sformatf("the read error's own stop, %s", outcome(victim));
    else if (first < 1) where = $sformatf("not taken, %s", outcome(victim));
    else
      where = $sformatf(
          "taken in %s, %s", job_state_name(spans[first-1].job_state), outcome(victim)
      );
    taken_here = error_shard < 0 && first >= 1 && spans[first-1].job_state == state;
    if (taken_here) targets_stopped++;
    summary.push_back($sformatf(
                      "%s %s: abort due at offset %0d for span %0d..%0d (%s), %s",
                      taken_here ? "STOPPED" : "NOT TAKEN",
                      job_state_name(
                          state
                      ),
                      arrival,
                      trace[index].first,
                      trace[index].last,
                      (arrival >= trace[index].first && arrival <= trace[index].last) ? "inside" : "outside",
                      where
                      ));
    if (error_shard >= 0 && victim.done && !(victim.seen_status inside {ev_pkg::CplReadError, ev_pkg::CplAborted})) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s: completed %s after a read error and an abort", victim.name, victim.seen_status.name()
          ));
    end
  endtask

  // Prints the states of the trace and returns the runner states seen in RUN
  function void list_reached(const ref ev_state_span_t trace[$], input string label);
    int counts[int];
    int job_counts[int];
    string line = "";
    foreach (trace[i]) begin
      if (trace[i].job_state == JobRun) counts[trace[i].program_state]++;
      job_counts[trace[i].job_state]++;
    end
    for (int s = 0; s < program_count(); s++) begin
      line = {line, $sformatf(" %s:%0d", program_state_name(s), counts.exists(s) ? counts[s] : 0)};
    end
    ev_tb_log::info(name, $sformatf("%s runner spans in StRun:%s", label, line));
    line = "";
    for (int s = 0; s < 10; s++) begin
      line = {
        line, $sformatf(" %s:%0d", job_state_name(s), job_counts.exists(s) ? job_counts[s] : 0)
      };
    end
    ev_tb_log::info(name, $sformatf(
                    "%s job control spans:%s, %0d cycles", label, line, trace[$].last + 1));
  endfunction

  // Runner states never held while the job runs are named, with the reason
  // when it is known
  virtual function string unreached_reason(int state);
    if (state == 0) return "the runner's idle state, left at the start of RUN and entered after it";
    return "";
  endfunction

  virtual task body();
    ev_state_span_t trace[$];
    ev_state_span_t error_trace[$];
    ev_job dry;
    ev_job error_dry;
    int error_shard;
    int deferred_states[$] = '{JobDecode, JobStart, JobCount, JobStop, JobDrain, JobStatus, JobEnd};
    start_host();
    if (!built) begin
      ev_tb_log::error(name, $sformatf(
                       "%s is not built, so it has no states to stop in", op_name(opcode)));
      return;
    end
    if (!probes_here()) return;
    take_image(make_template());
    if (!fits_build(template)) return;

    // The dry run: a whole copy, whose trace the aborts aim at
    run_copy("dry", 0, 0, -1, dry);
    trace = spans;
    if (trace.size() == 0) begin
      ev_tb_log::error(name, "the dry run left no trace of states, so none can be aimed at");
      return;
    end
    list_reached(trace, "dry run");

    if (last_state < 0) last_state = program_count() - 1;
    for (int s = first_state; s <= last_state; s++) begin
      if (pick_span(trace, 0, s) < 0) begin
        string reason = unreached_reason(s);
        summary.push_back($sformatf(
                          "UNREACHED %s: never held in StRun by this stripe%s",
                          program_state_name(
                              s
                          ),
                          (reason == "") ? "" : {", ", reason}
                          ));
        continue;
      end
      aim(trace, 0, s, "abort");
      if (!last_stopped) aim_other_spans(trace, s, "abort");
    end

    if (job_targets) begin
      // A copy with a read error in its last tile gives StStop and StDrain
      error_shard = template.k() - 1;
      run_copy("read_error_dry", 0, 0, error_shard, error_dry);
      error_trace = spans;
      if (error_trace.size() != 0) list_reached(error_trace, "read-error run");
      summary.push_back(
          "BY DESIGN StIdle: no job runs, so an abort there only empties the descriptor buffer");
      aim(trace, 1, JobPointers, "abort_job");
      aim(trace, 1, JobRun, "abort_job");
      foreach (deferred_states[i]) begin
        int state = deferred_states[i];
        if (pick_span(trace, 1, state) >= 0) aim_deferred(trace, state, -1, "abort_job");
        else if (pick_span(error_trace, 1, state) >= 0)
          aim_deferred(error_trace, state, error_shard, "abort_error");
        else
          summary.push_back(
              $sformatf(
              "UNREACHED %s: in neither the whole run nor the read-error run", job_state_name(state)
              ));
      end
      summary.push_back($sformatf(
                        "The ABORT write is issued once the dispatch is seen and reaches the job control %0d cycles later, so StDecode and StStart (the first 3 cycles) are passed before it can arrive",
                        arrival_lead
                        ));
      summary.push_back(
          "BY DESIGN an abort that arrives once the data work is over (StDrain, StStatus, StEnd) leaves the job's own status, and a job stopped by a read error keeps READ_ERROR");
    end

    $display(
        "MEASURE %s: %0d states reached, %0d stopped in (minimum %0d), %0d copies of the stripe",
        name, targets_reached, targets_stopped, min_stopped, copies);
    foreach (summary[i]) ev_tb_log::info(name, summary[i]);
    check_minimum();
  endtask

  function void check_minimum();
    if (targets_stopped < min_stopped) begin
      ev_tb_log::error(
          name, $sformatf(
          "stopped in %0d states, fewer than the minimum of %0d", targets_stopped, min_stopped));
    end
  endfunction
endclass

class ev_test_stop_states_encode extends ev_stop_states_test;
  function new(ev_env env);
    super.new(env, "stop_states_encode", ev_pkg::OpEncode);
    job_targets = 1;
    min_stopped = 9;
  endfunction
endclass

class ev_test_stop_states_delta extends ev_stop_states_test;
  function new(ev_env env);
    super.new(env, "stop_states_delta", ev_pkg::OpDelta);
    min_stopped = 7;
  endfunction
endclass

class ev_test_stop_states_recover extends ev_stop_states_test;
  function new(ev_env env);
    super.new(env, "stop_states_recover", ev_pkg::OpRecover);
    min_stopped = 10;
  endfunction

  virtual function string unreached_reason(int state);
    if (state >= 12 && state <= 17) return "a solve state, which only REPAIR reaches";
    return super.unreached_reason(state);
  endfunction
endclass

// REPAIR takes two tests: the states of a decode tile, then those of a solve
class ev_test_stop_states_repair extends ev_stop_states_test;
  function new(ev_env env);
    super.new(env, "stop_states_repair", ev_pkg::OpRepair);
    last_state  = 11;
    min_stopped = 10;
  endfunction
endclass

class ev_test_stop_states_repair_solve extends ev_stop_states_test;
  function new(ev_env env);
    super.new(env, "stop_states_repair_solve", ev_pkg::OpRepair);
    first_state = 12;
    min_stopped = 5;
  endfunction
endclass

class ev_test_stop_states_verify extends ev_stop_states_test;
  function new(ev_env env);
    super.new(env, "stop_states_verify", ev_pkg::OpVerify);
    min_stopped = 12;
  endfunction
endclass

// Lines that the memory has committed, with the lanes written. The memory
// commits a write burst whole once its last beat is in, and a reset drops a
// burst still arriving.
class ev_commit_watch extends ev_mem_listener;
  ev_strb_t lanes[longint unsigned];
  int unsigned commits;

  virtual function void address_accepted(bit is_write, ev_pkg::axi_ax_t ax, longint unsigned cycle);
  endfunction

  virtual function void write_beat(longint unsigned line, ev_line_t data, ev_strb_t strb,
                                   logic [1:0] resp, longint unsigned beat_cycle);
    if (resp != ev_pkg::AxiRespOkay) return;
    lanes[line] = lanes.exists(line) ? (lanes[line] | strb) : strb;
    commits++;
  endfunction

  function void clear();
    lanes.delete();
    commits = 0;
  endfunction
endclass

// Reset, with the memory, while a sample of the runner states is held, then
// the same queue and another one take jobs again. Some samples wait until the
// job's first tile is in memory, or half of it, so that a reset also cuts a
// job that has written.
class ev_test_stop_states_reset extends ev_stop_states_test;
  // When a sample resets
  typedef enum {
    BeforeWrite,
    AfterFirstTile,
    DuringFirstTile
  } reset_point_e;

  // A tile row pitch is at most 2^15 columns
  localparam int unsigned MaxTileColumns = 1 << 15;

  ev_commit_watch commits;

  function new(ev_env env);
    super.new(env, "stop_states_reset", ev_pkg::OpRepair);
    min_stopped = 15;
    commits = new();
    mem.listeners.push_back(commits);
  endfunction

  // Tile width in symbols of each job type, from the parity buffer and the
  // halves of the build under test
  function int unsigned tile_columns(ev_job job);
    int unsigned lg_n = ev_job_model::lg_ceil(job.n);
    int unsigned encode_width = model.pbuf_symbols >> job.lg_t;
    int unsigned lg_delta = (job.lg_t + 1 > 2) ? job.lg_t + 1 : 2;
    int unsigned width;
    case (job.opcode)
      ev_pkg::OpEncode: width = encode_width;
      ev_pkg::OpDelta:
      width = (encode_width < (model.half_symbols >> lg_delta)) ? encode_width :
          (model.half_symbols >> lg_delta);
      default: width = model.half_symbols >> lg_n;
    endcase
    return (width > MaxTileColumns) ? MaxTileColumns : width;
  endfunction

  // Shards that every tile writes: the parity of ENCODE and DELTA, the
  // erased shards of RECOVER and REPAIR. A shard that REPAIR locates is
  // written only from its tile on.
  function bit tile_shard(ev_job job, int unsigned index);
    if (job.opcode inside {ev_pkg::OpEncode, ev_pkg::OpDelta})
      return job.prediction.output_shard[index];
    return job.erased[index];
  endfunction

  // Lines of those shards in tile t, and how many of them are committed.
  // A tile row narrower than a line shares its lines with the next tile, so a
  // line counts only when the tile's own lanes of it are committed.
  function void tile_lines(ev_job job, int unsigned tile, output int unsigned lines,
                           output int unsigned committed);
    longint unsigned tile_bytes = longint'(tile_columns(job)) * model.symbol_bytes();
    longint unsigned first_byte = tile * tile_bytes;
    longint unsigned last_byte = first_byte + tile_bytes - 1;
    lines = 0;
    committed = 0;
    if (first_byte >= job.shard_bytes) return;
    if (last_byte >= job.shard_bytes) last_byte = job.shard_bytes - 1;
    foreach (job.shard_addr[i]) begin
      longint unsigned first_addr = job.shard_addr[i] + first_byte;
      longint unsigned last_addr = job.shard_addr[i] + last_byte;
      if (!tile_shard(job, i)) continue;
      for (longint unsigned line = first_addr >> 6; line <= last_addr >> 6; line++) begin
        ev_strb_t wanted = '1;
        if (line == first_addr >> 6) wanted &= wanted << (first_addr % 64);
        if (line == last_addr >> 6) wanted &= ev_strb_t'('1) >> (63 - last_addr % 64);
        lines++;
        committed += commits.lanes.exists(line) && (commits.lanes[line] & wanted) == wanted;
      end
    end
  endfunction

  function int unsigned tile_count(ev_job job);
    longint unsigned tile_bytes = longint'(tile_columns(job)) * model.symbol_bytes();
    return int'((job.shard_bytes + tile_bytes - 1) / tile_bytes);
  endfunction

  // Leading tiles whose every line is committed
  function int unsigned tiles_written(ev_job job);
    int unsigned lines;
    int unsigned committed;
    for (int unsigned tile = 0; tile < tile_count(job); tile++) begin
      tile_lines(job, tile, lines, committed);
      if (lines == 0 || committed != lines) return tile;
    end
    return tile_count(job);
  endfunction

  function bit at_point(ev_job job, reset_point_e point);
    int unsigned lines;
    int unsigned committed;
    case (point)
      AfterFirstTile: return tiles_written(job) >= 1;
      DuringFirstTile: begin
        tile_lines(job, 0, lines, committed);
        return committed != lines && 2 * committed >= lines;
      end
      default: return 1;
    endcase
  endfunction

  // Every output byte holds the model's value when the memory committed it
  // before the reset, and its old value otherwise
  function void check_reset_lines(ev_job victim, string label);
    int unsigned wrong = 0;
    int unsigned written = 0;
    longint unsigned first_wrong = 0;
    foreach (victim.prediction.out_mask[line]) begin
      ev_line_t stored = mem.get_line(line);
      for (int lane = 0; lane < 64; lane++) begin
        bit committed = commits.lanes.exists(line) && commits.lanes[line][lane];
        byte unsigned expected;
        if (!victim.prediction.out_mask[line][lane]) continue;
        if (committed) begin
          expected = victim.prediction.out_data[line][lane*8+:8];
          written++;
        end else begin
          expected = lines_before.exists(line) ? lines_before[line][lane*8+:8] : 8'h00;
        end
        if (stored[lane*8+:8] != expected && wrong++ == 0) first_wrong = (line << 6) + lane;
      end
    end
    if (wrong != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %0d output bytes differ from the model's (committed before the reset) or from their old value (not committed), the first at 0x%0h",
                       label,
                       wrong,
                       first_wrong
                       ));
    end
  endfunction

  // What the host reads once the block is out of reset: every register at its
  // reset value (host interface, Reset)
  task check_registers(string label);
    bit [31:0] value;
    bit [31:0] global_regs[$] = '{
        RegCtrl,
        RegStatus,
        RegError,
        RegIrqLines,
        RegCqBaseLo,
        RegCqBaseHi,
        RegCqSize,
        RegCqProd,
        RegCqCons
    };
    bit [31:0] global_values[$] = '{0, 0, 0, 0, 0, 0, 1, 1 << CqPhaseBit, 0};
    bit [31:0] queue_regs[$] = '{
        RegQBaseLo,
        RegQBaseHi,
        RegQSize,
        RegQTail,
        RegQHead,
        RegQCtrl,
        RegQStatus,
        RegQCoal,
        RegQIrqStatus,
        RegQIrqEnable,
        RegQPending
    };
    bit [31:0] queue_values[$] = '{0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0};
    int unsigned wrong = 0;
    if (env.ctrl.qacceptn !== 1'b1)
      ev_tb_log::error(name, {label, ": qacceptn_o is low after reset"});
    if (env.ctrl.irq != 0) ev_tb_log::error(name, {label, ": irq_o is not zero after reset"});
    foreach (global_regs[i]) begin
      host.read_reg(global_regs[i], value);
      if (value != global_values[i] && wrong++ < 4) begin
        ev_tb_log::error(name, $sformatf(
                         "%s: register 0x%03h reads 0x%0h after reset, not 0x%0h",
                         label,
                         global_regs[i],
                         value,
                         global_values[i]
                         ));
      end
    end
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      foreach (queue_regs[i]) begin
        host.read_reg(queue_reg(q, queue_regs[i]), value);
        if (value != queue_values[i] && wrong++ < 4) begin
          ev_tb_log::error(name, $sformatf(
                           "%s: queue %0d register 0x%02h reads 0x%0h after reset, not 0x%0h",
                           label,
                           q,
                           queue_regs[i],
                           value,
                           queue_values[i]
                           ));
        end
      end
    end
    if (wrong > 4)
      ev_tb_log::error(name, $sformatf("%s: %0d registers wrong after reset", label, wrong));
  endtask

  // Waits for the runner state inside StRun (any state when negative) at the
  // given point of the job and resets in that cycle
  task reset_in(bit [7:0] op, int state, reset_point_e point = BeforeWrite);
    ev_job victim;
    ev_job after;
    ev_job beside;
    longint unsigned start;
    longint unsigned reset_cycle;
    longint unsigned first;
    int unsigned late;
    int unsigned seen_commits;
    int unsigned written_tiles;
    int unsigned lines;
    int unsigned committed;
    bit ready;
    string label;
    string when;
    string suffix;
    string state_label;
    opcode = op;
    take_image(make_template());
    if (!fits_build(template)) return;
    case (point)
      AfterFirstTile: begin
        when   = " after tile 0 is written";
        suffix = "_after";
      end
      DuringFirstTile: begin
        when   = " with half of tile 0 written";
        suffix = "_during";
      end
      default: begin
        when   = "";
        suffix = "";
      end
    endcase
    state_label = (state < 0) ? "any" : program_state_name(state);
    label = $sformatf("%s in %s%s", op_name(op), (state < 0) ? "any state" : state_label, when);
    victim = copy_template($sformatf("reset_%s_%s%s", op_name(op), state_label, suffix));
    commits.clear();
    host.submit(victim, victim_queue);
    keep_lines(victim);
    start = env.ctrl.cycle;
    seen_commits = 0;
    ready = (point == BeforeWrite);
    do begin
      @(posedge env.ctrl.clk_i);
      #(SampleDelay);
      if (victim.done || env.ctrl.cycle - start > 3_000_000) begin
        summary.push_back($sformatf("UNREACHED %s: the job ended first", label));
        host.wait_done(budget);
        return;
      end
      if (commits.commits != seen_commits) begin
        seen_commits = commits.commits;
        ready = at_point(victim, point);
      end
    end while (!(ready && env.ctrl.job_state == JobRun && (state < 0 || program_state() == state)));
    targets_reached++;

    // Reset asserted before the next edge, so the runner is reset in that
    // state, and after the sideband monitor has sampled the cycle
    host.service_enabled = 0;
    reset_cycle = env.ctrl.cycle;
    written_tiles = tiles_written(victim);
    tile_lines(victim, written_tiles, lines, committed);
    #(ClockPeriod - SampleDelay - DriveDelay);
    env.ctrl.rst_ni = 0;
    env.lite.drive_idle();
    env.wait_cycles(8);
    sb.on_reset();
    host.on_reset();
    @(posedge env.ctrl.clk_i);
    #(DriveDelay);
    env.ctrl.rst_ni = 1;
    env.wait_cycles(6);
    check_registers(label);
    host.service_enabled = 1;
    host.setup();
    env.wait_cycles(2_000);
    targets_stopped++;

    if (victim.done)
      ev_tb_log::error(name, $sformatf("%s: a record landed for the reset job", label));
    late = watch.bursts_since(reset_cycle, 0, 0, first);
    if (late != 0) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s: %0d write bursts after the reset, the first at 0x%0h", label, late, first));
    end
    if (point == AfterFirstTile && written_tiles == 0) begin
      ev_tb_log::error(name, {label, ": tile 0 was not in memory at the reset"});
    end
    check_inputs_kept(victim);
    check_reset_lines(victim, label);
    summary.push_back($sformatf(
                      "RESET %s: %0d write bursts of the job before the reset, %0d of %0d tiles written and %0d of %0d lines of the next, reset at cycle %0d",
                      label,
                      watch.shard_bursts(
                          victim
                      ),
                      written_tiles,
                      tile_count(
                          victim
                      ),
                      committed,
                      lines,
                      reset_cycle
                      ));

    after  = small_job({victim.name, "_next"});
    beside = small_job({victim.name, "_beside"});
    host.submit(after, victim_queue);
    host.submit(beside, other_queue);
    host.wait_done(budget);
    if (!after.done || after.seen_status != after.prediction.status)
      ev_tb_log::error(name, $sformatf("%s: the next job on queue %0d failed", label, victim_queue
                       ));
    if (!beside.done || beside.seen_status != beside.prediction.status)
      ev_tb_log::error(name, $sformatf("%s: the job on queue %0d failed", label, other_queue));
    other_queue = (other_queue % (ev_pkg::NumQueues - 1)) + 1;
  endtask

  virtual task body();
    start_host();
    if (!probes_here()) return;
    ev_tb_log::info(name, $sformatf(
                    "tiles from a parity buffer of %0d symbols and halves of %0d",
                    model.pbuf_symbols,
                    model.half_symbols
                    ));

    // Before the job's first write
    reset_in(ev_pkg::OpEncode, 2);
    reset_in(ev_pkg::OpEncode, 1);
    reset_in(ev_pkg::OpDelta, 4);
    reset_in(ev_pkg::OpRecover, 10);
    reset_in(ev_pkg::OpRecover, 3);
    reset_in(ev_pkg::OpRepair, 13);
    reset_in(ev_pkg::OpRepair, 17);
    reset_in(ev_pkg::OpVerify, 8);
    reset_in(ev_pkg::OpVerify, 6);

    // Once the job has written
    reset_in(ev_pkg::OpEncode, 2, AfterFirstTile);
    reset_in(ev_pkg::OpEncode, -1, DuringFirstTile);
    reset_in(ev_pkg::OpDelta, 4, AfterFirstTile);
    reset_in(ev_pkg::OpRecover, 11, AfterFirstTile);
    reset_in(ev_pkg::OpRecover, -1, DuringFirstTile);
    reset_in(ev_pkg::OpRepair, 13, AfterFirstTile);

    $display("MEASURE %s: %0d states reached, %0d reset in (minimum %0d)", name, targets_reached,
             targets_stopped, min_stopped);
    foreach (summary[i]) ev_tb_log::info(name, summary[i]);
    check_minimum();
  endtask
endclass
