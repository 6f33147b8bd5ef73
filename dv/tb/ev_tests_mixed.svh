// Every job type on every ring at once, with aborts, pauses and changing memory
// and interrupt settings

class ev_test_mixed_random extends ev_decode_test;
  int unsigned jobs = 48;
  int unsigned seed;

  // Smallest lg T of VERIFY and REPAIR codes, raised only to look past a known failure
  int unsigned solve_min_lg_t = 0;

  // Relative weights of INVALID, ENCODE, DELTA, VERIFY, RECOVER and REPAIR, by opcode
  int unsigned op_weight[6];

  // The first job of each type runs before any stop, so that every type is seen to finish
  localparam int unsigned Guarded = 5;
  ev_job guarded[$];
  bit legal_only;

  bit generating;
  semaphore ctrl_lock[ev_pkg::NumQueues];
  bit held_doorbell[ev_pkg::NumQueues];

  // Queues whose coalescing stayed as set up, for the exact Q_PENDING check
  bit coal_changed[ev_pkg::NumQueues];

  // Tallies for the report
  ev_job submitted_jobs[$];
  int unsigned aborts;
  int unsigned aborts_running;
  int unsigned pauses;
  int unsigned replaced;
  int unsigned profile_changes;
  string kinds[ev_job];

  function new(ev_env env);
    super.new(env, "mixed_random", ev_pkg::OpRepair);
    foreach (ctrl_lock[q]) ctrl_lock[q] = new(1);
  endfunction

  virtual function void configure();
    // Each process draws from its own generator, seeded from its parent's when it
    // is forked, so the seed goes to this process before the testbench forks any
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("solve_min_lg_t=%d", solve_min_lg_t));
    budget = 2_000_000 + 200_000 * longint'(jobs);

    foreach (op_weight[i]) op_weight[i] = $urandom_range(4, 1);
    op_weight[0] = $urandom_range(2, 1);
    host.cq_lg = $urandom_range(6, 2);
    host.poll_interval = $urandom_range(256, 16);
    foreach (host.ring_lg[q]) begin
      host.ring_lg[q] = $urandom_range(5, 2);
      host.weight[q]  = $urandom_range(7, 0);
      random_coalescing(q);
      host.irq_enable[q] = 4'($urandom_range(15, 0));
      if ($urandom_range(3, 0) != 0) host.irq_enable[q][IrqCompletionBit] = 1;
    end
    memory_profile();
    ev_tb_log::info(name, $sformatf(
                    "%0d jobs, weights invalid %0d encode %0d delta %0d verify %0d recover %0d repair %0d, completion ring of %0d",
                    jobs,
                    op_weight[0],
                    op_weight[1],
                    op_weight[2],
                    op_weight[3],
                    op_weight[4],
                    op_weight[5],
                    1 << host.cq_lg
                    ));
  endfunction

  // Settings

  function void random_coalescing(int unsigned queue);
    host.coal_count[queue]   = 8'($urandom_range(6, 0));
    host.coal_timeout[queue] = $urandom_range(1, 0) ? 16'($urandom_range(40, 1)) : 16'd0;
  endfunction

  // Near, middling, far or choked memory, each with its own reordering
  function void memory_profile();
    int unsigned draw;
    draw = $urandom_range(9, 0);
    case (draw)
      0, 1, 2: begin
        mem.set_fast();
      end
      3, 4, 5: begin
        mem.read_latency_min  = $urandom_range(20, 2);
        mem.read_latency_max  = mem.read_latency_min + $urandom_range(100, 0);
        mem.write_latency_min = $urandom_range(20, 1);
        mem.write_latency_max = mem.write_latency_min + $urandom_range(60, 0);
        mem.set_backpressure($urandom_range(100, 60));
      end
      6, 7: begin
        mem.read_latency_min  = $urandom_range(300, 100);
        mem.read_latency_max  = mem.read_latency_min + $urandom_range(100, 0);
        mem.write_latency_min = $urandom_range(200, 10);
        mem.write_latency_max = mem.write_latency_min + $urandom_range(200, 0);
        mem.set_backpressure($urandom_range(100, 80));
      end
      default: begin
        mem.read_latency_min  = $urandom_range(10, 2);
        mem.read_latency_max  = mem.read_latency_min + $urandom_range(40, 0);
        mem.write_latency_min = $urandom_range(10, 1);
        mem.write_latency_max = mem.write_latency_min + $urandom_range(40, 0);
        mem.ar_ready_percent  = $urandom_range(60, 20);
        mem.aw_ready_percent  = $urandom_range(60, 20);
        mem.w_ready_percent   = $urandom_range(60, 20);
        mem.r_valid_percent   = $urandom_range(60, 20);
        mem.b_valid_percent   = $urandom_range(60, 20);
      end
    endcase
    mem.reorder = $urandom_range(3, 0) != 0;
    mem.interleave = $urandom_range(3, 0) != 0;
    ev_tb_log::debug(name, $sformatf(
                     "memory: reads %0d to %0d, writes %0d to %0d, ready %0d %0d %0d %0d %0d, reorder %0d interleave %0d",
                     mem.read_latency_min,
                     mem.read_latency_max,
                     mem.write_latency_min,
                     mem.write_latency_max,
                     mem.ar_ready_percent,
                     mem.aw_ready_percent,
                     mem.w_ready_percent,
                     mem.r_valid_percent,
                     mem.b_valid_percent,
                     mem.reorder,
                     mem.interleave
                     ));
  endfunction

  // Stripe shapes

  // Mostly short codes, a few of medium length, and now and then one up to 4,096 shards
  function void random_code(bit [7:0] op, output int unsigned n, output int unsigned lg_t);
    int unsigned size_class = $urandom_range(99, 0);
    int unsigned top;
    if (size_class < 82) n = $urandom_range(64, 2);
    else if (size_class < 97) n = $urandom_range(512, 65);
    else n = $urandom_range(4096, 513);
    top = ev_job_model::lg_ceil(n + 1) - 2;
    if ((2 << top) > n) top--;
    if (op == ev_pkg::OpRepair) begin
      int unsigned cap = ($urandom_range(7, 0) == 0) ? 8 : 6;
      if (top > cap) top = cap;
    end
    if (top > 11) top = 11;
    lg_t = $urandom_range(top, 0);
    if ((op == ev_pkg::OpVerify || op == ev_pkg::OpRepair) && lg_t < solve_min_lg_t) begin
      if (n < (4 << solve_min_lg_t)) n = 4 << solve_min_lg_t;
      lg_t = solve_min_lg_t;
    end
  endfunction

  // Columns: short stripes, some longer, and long ones only on short codes
  function int unsigned random_symbols(int unsigned n);
    int unsigned size_class = $urandom_range(99, 0);
    if (n > 512) return $urandom_range(12, 1);
    if (n > 128) return (size_class < 85) ? $urandom_range(64, 1) : $urandom_range(600, 65);
    if (size_class < 75) return $urandom_range(128, 1);
    if (size_class < 95) return $urandom_range(1024, 129);
    return $urandom_range(4100, 1025);
  endfunction

  // A buffer on the 64-byte grid, at an even offset into a line, or across a page
  function longint unsigned random_buffer(int unsigned bytes);
    int unsigned draw;
    draw = $urandom_range(9, 0);
    case (draw)
      0, 1, 2, 3: return host.alloc(bytes, 64);
      4, 5, 6, 7: return host.alloc(bytes, 64, 2 * $urandom_range(31, 1));
      8: return host.alloc_page_offset(bytes, 4096 - 2 * $urandom_range(40, 1));
      default: return host.alloc_page_end(bytes);
    endcase
  endfunction

  function ev_job shaped_job(string job_name, bit [7:0] op, int unsigned n, int unsigned lg_t,
                             int unsigned bytes);
    ev_job job = host.new_job(job_name, op, n, lg_t, bytes);
    foreach (job.shard_addr[i]) job.shard_addr[i] = random_buffer(bytes);
    job.ptr_list_addr = host.alloc(8 * n, 64, 8 * $urandom_range(7, 0));
    job.status_addr   = host.alloc(n, 1);
    if ($urandom_range(4, 0) == 0) job.flags = 0;
    host.place_job(job);
    return job;
  endfunction

  // Random columns of the first tile, or anywhere in a stripe of several
  function void pick_columns(ev_job job, int unsigned count, ref int unsigned columns[$]);
    int unsigned symbols = model.shard_symbols(job);
    int unsigned tile = model.half_symbols >> ev_job_model::lg_ceil(job.n);
    int unsigned last = ($urandom_range(1, 0) && tile < symbols) ? tile - 1 : symbols - 1;
    pick(0, last, count, columns);
  endfunction

  // Corrupts each listed shard in one to all of the chosen columns
  function void plant_errors(ev_job job, const ref int unsigned shards[$],
                             input int unsigned column_count);
    int unsigned columns[$];
    pick_columns(job, column_count, columns);
    foreach (shards[s]) begin
      foreach (columns[c]) begin
        if (c == s % columns.size() || $urandom_range(2, 0) == 0) begin
          corrupt_symbol(job, shards[s], columns[c]);
        end
      end
    end
  endfunction

  // Jobs of each kind

  function ev_job encode_kind(string job_name);
    int unsigned n;
    int unsigned lg_t;
    random_code(ev_pkg::OpEncode, n, lg_t);
    return shaped_job(job_name, ev_pkg::OpEncode, n, lg_t, 2 * random_symbols(n));
  endfunction

  function ev_job delta_kind(string job_name);
    int unsigned n;
    int unsigned lg_t;
    ev_job job;
    random_code(ev_pkg::OpDelta, n, lg_t);
    job = shaped_job(job_name, ev_pkg::OpDelta, n, lg_t, 2 * random_symbols(n));
    make_codeword(job);
    job.delta_index = 16'($urandom_range(job.k() - 1, 0));
    job.delta_addr  = random_buffer(job.shard_bytes);
    mem.fill_random(job.delta_addr, job.shard_bytes);
    return job;
  endfunction

  // Clean, within min(T, 256) / 2 bad shards, or a few past it
  function ev_job verify_kind(string job_name, output string detail);
    int unsigned n;
    int unsigned lg_t;
    int unsigned bound;
    int unsigned bad;
    int unsigned shards[$];
    int unsigned marks[$];
    int unsigned draw;
    ev_job job;
    random_code(ev_pkg::OpVerify, n, lg_t);
    job = shaped_job(job_name, ev_pkg::OpVerify, n, lg_t, 2 * random_symbols(n));
    make_codeword(job);
    bound = ((job.t() < 256) ? job.t() : 256) / 2;
    draw  = $urandom_range(9, 0);
    case (draw)
      0, 1, 2: bad = 0;
      3, 4, 5, 6, 7: bad = (bound == 0) ? 0 : $urandom_range((bound < 12) ? bound : 12, 1);
      default: bad = bound + $urandom_range(3, 1);
    endcase
    if (bad > n) bad = n;
    pick(0, n - 1, bad, shards);
    plant_errors(job, shards, $urandom_range(3, 1));

    // Erased marks, which VERIFY ignores
    if ($urandom_range(3, 0) == 0) begin
      pick(0, n - 1, $urandom_range(3, 1), marks);
      foreach (marks[i]) job.erased[marks[i]] = 1;
      host.write_pointer_list(job);
    end
    detail = $sformatf("%0d bad, bound %0d", bad, bound);
    return job;
  endfunction

  // Up to T erased, or past T, which is INVALID once the list is read
  function ev_job recover_kind(string job_name, output string detail);
    int unsigned n;
    int unsigned lg_t;
    int unsigned erased;
    ev_place_e place;
    int unsigned draw;
    ev_job job;
    random_code(ev_pkg::OpRecover, n, lg_t);
    job = shaped_job(job_name, ev_pkg::OpRecover, n, lg_t, 2 * random_symbols(n));
    make_codeword(job);
    draw = legal_only ? 19 : $urandom_range(19, 0);
    case (draw)
      0: erased = 0;
      1, 2: erased = job.t() + $urandom_range(2, 1);
      default: erased = $urandom_range(job.t(), 1);
    endcase
    if (erased > n) erased = n;
    place = ev_place_e'($urandom_range(2, 0));
    if (place == PlaceMixed && erased < 2) place = PlaceParity;
    if (place == PlaceData && erased > job.k()) place = PlaceMixed;
    if (place == PlaceParity && erased > job.t()) place = PlaceMixed;
    if (erased != 0) erase_random(job, erased, place);
    detail = $sformatf("%0d erased (%s)", erased, place.name());
    return job;
  endfunction

  // e errors and f erasures with 2e + f <= T, or 2e + f one to three past it
  function ev_job repair_kind(string job_name, output string detail);
    int unsigned n;
    int unsigned lg_t;
    int unsigned errors;
    int unsigned erased;
    int unsigned chosen[$];
    int unsigned shards[$];
    bit beyond = !legal_only && $urandom_range(3, 0) == 0;
    ev_job job;
    random_code(ev_pkg::OpRepair, n, lg_t);
    job = shaped_job(job_name, ev_pkg::OpRepair, n, lg_t, 2 * random_symbols(n));
    make_codeword(job);
    if (!beyond) begin
      errors = $urandom_range((job.t() / 2 < 12) ? job.t() / 2 : 12, 0);
      erased = $urandom_range(job.t() - 2 * errors, 0);
    end else begin
      int unsigned over = job.t() + $urandom_range(3, 1);
      errors = $urandom_range((over / 2 < 12) ? over / 2 : 12, 0);
      erased = (over > 2 * errors) ? over - 2 * errors : 0;
    end
    if (erased + errors > n) erased = n - errors;
    if (erased != 0) begin
      pick(0, n - 1, erased, chosen);
      erase_shards(job, chosen);
    end
    if (errors != 0) begin
      int unsigned pool[$];
      for (int unsigned i = 0; i < n; i++) if (!job.erased[i]) pool.push_back(i);
      pool.shuffle();
      for (int unsigned i = 0; i < errors; i++) shards.push_back(pool[i]);
      plant_errors(job, shards, $urandom_range(3, 1));
    end
    job.solve_limit = 8'($urandom_range(3, 0));
    detail = $sformatf("%0d errors, %0d erased%s", errors, erased, beyond ? ", beyond" : "");
    return job;
  endfunction

  // One illegal field of the Validation list on an otherwise good job
  function ev_job invalid_kind(string job_name, output string detail);
    ev_job job;
    int unsigned which = $urandom_range(12, 0);
    int unsigned draw;
    bit [7:0] op = 8'($urandom_range(5, 1));
    int unsigned n = $urandom_range(40, 4);
    int unsigned lg_t = $urandom_range(ev_job_model::lg_ceil(n + 1) - 2, 0);
    if ((2 << lg_t) > n) lg_t--;
    case (which)
      0: begin
        job = shaped_job(job_name, op, n, lg_t, 64);
        job.opcode = $urandom_range(1, 0) ? 8'd0 : 8'($urandom_range(255, 6));
      end
      1: begin
        job = shaped_job(job_name, op, n, lg_t, 64);
        job.flags[$urandom_range(7, 1)] = 1'b1;
      end
      2: begin
        job = shaped_job(job_name, op, n, lg_t, 64);
        job.reserved[$urandom_range($size(job.reserved)-1, 0)] = 8'($urandom_range(255, 1));
      end
      3: job = shaped_job(job_name, op, 1, 0, 64);
      4: begin
        job = host.new_job(job_name, op, 4097 + $urandom_range(3, 0), 6, 2);
        host.place_job(job, 0);
      end
      5: begin
        job = shaped_job(job_name, op, n, lg_t, 64);
        job.lg_t = 8'($urandom_range(255, 12));
      end
      6: job = shaped_job(job_name, op, n, ev_job_model::lg_ceil(n + 1) - 1, 64);
      7: begin
        job  = shaped_job(job_name, op, n, lg_t, 64);
        draw = $urandom_range(2, 0);
        case (draw)
          0: job.shard_bytes = 0;
          1: job.shard_bytes = 2 * $urandom_range(100, 0) + 1;
          default: job.shard_bytes = ev_pkg::MaxShardBytes + 2 * $urandom_range(100, 1);
        endcase
      end
      8: begin
        job = shaped_job(job_name, op, n, lg_t, 64);
        job.ptr_list_addr = job.ptr_list_addr + $urandom_range(7, 1);
      end
      9: begin
        job = shaped_job(job_name, ev_pkg::OpDelta, n, lg_t, 64);
        job.delta_index = 16'($urandom_range(n + 3, job.k()));
        job.delta_addr = host.alloc(64);
      end
      10: begin
        job = shaped_job(job_name, ev_pkg::OpDelta, n, lg_t, 64);
        job.delta_index = 16'($urandom_range(job.k() - 1, 0));
        job.delta_addr = host.alloc(64, 64, 2 * $urandom_range(31, 0) + 1);
      end
      11: begin
        int unsigned wide = $urandom_range(4096, 1024);
        job = host.new_job(
            job_name,
            ev_pkg::OpRepair,
            wide,
            $urandom_range(
                ev_job_model::lg_ceil(wide + 1) - 2, 9
            ),
            2
        );
        host.place_job(job, 0);
      end
      default: begin
        job = shaped_job(job_name, op, n, lg_t, 64);
        job.shard_bytes = 2 * $urandom_range(2_000_000, ev_pkg::MaxShardBytes / 2 + 1);
      end
    endcase
    detail = $sformatf("case %0d", which);
    return job;
  endfunction

  function ev_job make_job(bit [7:0] op, string job_name);
    ev_job job;
    string detail = "";
    case (op)
      ev_pkg::OpEncode: job = encode_kind(job_name);
      ev_pkg::OpDelta: job = delta_kind(job_name);
      ev_pkg::OpVerify: job = verify_kind(job_name, detail);
      ev_pkg::OpRecover: job = recover_kind(job_name, detail);
      ev_pkg::OpRepair: job = repair_kind(job_name, detail);
      default: job = invalid_kind(job_name, detail);
    endcase
    kinds[job] = (op == 0) ? "INVALID" : op_name(op);
    ev_tb_log::debug(name, $sformatf("%s %s", job.describe(), detail));
    return job;
  endfunction

  function bit [7:0] random_op();
    int unsigned total = 0;
    int unsigned draw;
    foreach (op_weight[i]) total += op_weight[i];
    draw = $urandom_range(total - 1, 0);
    foreach (op_weight[i]) begin
      if (draw < op_weight[i]) return 8'(i);
      draw -= op_weight[i];
    end
    return ev_pkg::OpEncode;
  endfunction

  // Submission

  task submit_job(ev_job job, int unsigned queue);
    bit ring_now = $urandom_range(3, 0) != 0;

    // A full ring of descriptors that the engine was never told of would wait for ever
    if (held_doorbell[queue] && host.in_ring[queue] >= host.ring_capacity(queue)) begin
      host.doorbell(queue);
      held_doorbell[queue] = 0;
    end
    host.submit(job, queue, ring_now);
    held_doorbell[queue] = !ring_now;
    submitted_jobs.push_back(job);
    ev_tb_log::debug(name, $sformatf("submitted %s%s", job.describe(), ring_now ? "" : ", held"));
  endtask

  task ring_held(bit all);
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      if (held_doorbell[q] && (all || $urandom_range(1, 0))) begin
        host.doorbell(q);
        held_doorbell[q] = 0;
      end
    end
  endtask

  task generate_jobs();
    int unsigned draw;
    bit [7:0] order[$] = '{
        ev_pkg::OpEncode,
        ev_pkg::OpDelta,
        ev_pkg::OpVerify,
        ev_pkg::OpRecover,
        ev_pkg::OpRepair
    };
    order.shuffle();
    for (int unsigned i = 0; i < jobs; i++) begin
      bit [7:0] op = (i < Guarded) ? order[i] : random_op();
      ev_job job;
      legal_only = i < Guarded;
      job = make_job(op, $sformatf("mixed%0d", i));
      submit_job(job, $urandom_range(ev_pkg::NumQueues - 1, 0));
      if (i < Guarded) guarded.push_back(job);
      if ((op == 0 || legal_only) && (op == 0) != (job.prediction.status == ev_pkg::CplInvalid)) begin
        ev_tb_log::error(name, $sformatf(
                         "the model gives %s for %s, built as %s",
                         job.prediction.status.name(),
                         job.describe(),
                         kinds[job]
                         ));
      end
      ring_held(0);
      draw = $urandom_range(9, 0);
      case (draw)
        0, 1, 2, 3: ;
        4, 5, 6, 7: env.wait_cycles($urandom_range(500, 1));
        default: env.wait_cycles($urandom_range(8000, 500));
      endcase
    end
    ring_held(1);
    generating = 0;
  endtask

  // Aborts and pauses

  function ev_job running_job();
    foreach (sb.pending[q]) begin
      foreach (sb.pending[q][i]) begin
        if (sb.pending[q][i].started && !sb.pending[q][i].done) return sb.pending[q][i];
      end
    end
    return null;
  endfunction

  // Jobs of the queue that may be dispatched when the abort arrives: those with
  // traffic or no traffic to show (INVALID), and the first one after them
  function void allow_abort(int unsigned queue);
    foreach (sb.pending[queue][i]) begin
      ev_job job = sb.pending[queue][i];
      if (i > 2) break;
      job.prediction.allow(ev_pkg::CplAborted);
      if (!job.started && job.prediction.status != ev_pkg::CplInvalid) break;
    end
  endfunction

  function bit guarded_done();
    foreach (guarded[i]) if (!guarded[i].done) return 0;
    return guarded.size() == ((jobs < Guarded) ? jobs : Guarded);
  endfunction

  task abort_queue(int unsigned queue);
    longint unsigned ack;
    ev_job front[$];
    foreach (sb.pending[queue][i]) if (i < 3) front.push_back(sb.pending[queue][i]);
    aborts++;
    allow_abort(queue);
    ev_tb_log::debug(name, $sformatf("abort of queue %0d at cycle %0d", queue, env.ctrl.cycle));
    host.abort_queue(queue, ack, 2_000_000);
    ev_tb_log::debug(name, $sformatf("abort of queue %0d acknowledged at cycle %0d", queue, ack));
    foreach (front[i])
      if (front[i].done && front[i].seen_status == ev_pkg::CplAborted) aborts_running++;

    // Jobs still in the ring did not run, and must not end ABORTED later
    foreach (sb.pending[queue][i]) sb.pending[queue][i].prediction.alternatives.delete();

    // Software takes back the first descriptor left in the ring now and then
    if (sb.pending[queue].size() != 0 && $urandom_range(2, 0) == 0) begin
      ev_job old_job = sb.pending[queue][0];
      ev_job new_job = make_job(random_op(), {old_job.name, "_new"});
      host.rewrite_slot(old_job, new_job);
      foreach (submitted_jobs[i]) if (submitted_jobs[i] == old_job) submitted_jobs[i] = new_job;
      replaced++;
      ev_tb_log::debug(name, $sformatf("%s replaced by %s", old_job.describe(), new_job.describe()
                       ));
    end
    env.wait_cycles($urandom_range(3000, 0));
    host.enable_queue(queue);
  endtask

  task pause_queue(int unsigned queue);
    pauses++;
    ev_tb_log::debug(name, $sformatf("pause of queue %0d at cycle %0d", queue, env.ctrl.cycle));
    host.enable_queue(queue, 0);
    env.wait_cycles($urandom_range(6000, 1));
    host.enable_queue(queue);
    ev_tb_log::debug(name, $sformatf("queue %0d enabled again at cycle %0d", queue, env.ctrl.cycle
                     ));
  endtask

  task stop_queues();
    while (!guarded_done()) env.wait_cycles(200);
    while (generating || sb.pending_count() != 0) begin
      ev_job running;
      int unsigned queue;
      env.wait_cycles($urandom_range(20_000, 1_000));
      if (!generating && sb.pending_count() == 0) break;
      running = running_job();
      queue = (running != null && $urandom_range(3, 0) != 0) ? running.queue :
          $urandom_range(ev_pkg::NumQueues - 1, 0);
      ctrl_lock[queue].get();
      if ($urandom_range(3, 0) != 0) abort_queue(queue);
      else pause_queue(queue);
      ctrl_lock[queue].put();
    end
  endtask

  // Memory, coalescing, weights and polling changed while jobs run

  task change_settings();
    while (generating || sb.pending_count() != 0) begin
      int unsigned queue = $urandom_range(ev_pkg::NumQueues - 1, 0);
      int unsigned draw;
      env.wait_cycles($urandom_range(12_000, 2_000));
      draw = $urandom_range(3, 0);
      case (draw)
        0: begin
          memory_profile();
          profile_changes++;
          ev_tb_log::debug(name, $sformatf("memory profile changed at cycle %0d", env.ctrl.cycle));
        end
        1: begin
          random_coalescing(queue);
          coal_changed[queue] = 1;
          host.write_reg(
              queue_reg(queue, RegQCoal),
              (32'(host.coal_timeout[queue]) << QCoalTimeoutLsb) | host.coal_count[queue]);
        end
        2: begin
          if (ctrl_lock[queue].try_get()) begin
            host.weight[queue] = $urandom_range(15, 0);
            host.write_reg(queue_reg(queue, RegQCtrl), host.q_ctrl_value(
                           queue, host.queue_enabled[queue]));
            ctrl_lock[queue].put();
          end
        end
        default: host.poll_interval = $urandom_range(256, 16);
      endcase
    end
  endtask

  // End checks

  // Once idle, with every timer run out: Q_PENDING against the queue's record
  // count where coalescing never changed, and every line against its causes
  task check_interrupts();
    int unsigned longest = 0;
    int unsigned completions [ev_pkg::NumQueues];
    foreach (completions[q]) completions[q] = 0;
    foreach (sb.record_queues[i]) completions[sb.record_queues[i]]++;
    foreach (host.coal_timeout[q]) begin
      if (host.coal_timeout[q] > longest) longest = host.coal_timeout[q];
    end
    host.service_enabled = 0;
    env.wait_cycles(CoalTimerTick * (longest + 1) + 64);
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      bit [31:0] pending;
      bit [31:0] status;
      bit [31:0] enable;
      bit [31:0] lines;
      int unsigned count = (host.coal_count[q] == 0) ? 1 : host.coal_count[q];
      host.read_reg(queue_reg(q, RegQPending), pending);
      host.read_reg(queue_reg(q, RegQIrqStatus), status);
      host.read_reg(queue_reg(q, RegQIrqEnable), enable);
      env.wait_cycles(4);
      host.read_reg(RegIrqLines, lines);
      if (enable[3:0] != host.irq_enable[q]) begin
        ev_tb_log::error(name, $sformatf(
                         "Q_IRQ_ENABLE of queue %0d reads 0x%0h, written 0x%0h",
                         q,
                         enable[3:0],
                         host.irq_enable[q]
                         ));
      end
      if (lines[q] != ((status[3:0] & enable[3:0]) != 0) || env.ctrl.irq[q] != lines[q]) begin
        ev_tb_log::error(name, $sformatf(
                         "queue %0d: IRQ_LINES bit %0d, irq_o %0d, Q_IRQ_STATUS 0x%0h, Q_IRQ_ENABLE 0x%0h",
                         q,
                         lines[q],
                         env.ctrl.irq[q],
                         status[3:0],
                         enable[3:0]
                         ));
      end
      if (host.coal_timeout[q] != 0 && pending[7:0] != 0) begin
        ev_tb_log::error(name, $sformatf(
                         "queue %0d: Q_PENDING %0d after its timeout of %0d ticks ran out",
                         q,
                         pending[7:0],
                         host.coal_timeout[q]
                         ));
      end else if (!coal_changed[q] && host.coal_timeout[q] == 0 &&
                   pending[7:0] != completions[q] % count) begin
        ev_tb_log::error(name, $sformatf(
                         "queue %0d: Q_PENDING %0d after %0d completions at COUNT %0d",
                         q,
                         pending[7:0],
                         completions[q],
                         host.coal_count[q]
                         ));
      end else if (pending[7:0] >= count) begin
        ev_tb_log::error(name, $sformatf(
                         "queue %0d: Q_PENDING %0d is not below COUNT %0d", q, pending[7:0], count
                         ));
      end
    end
    host.service_enabled = 1;
  endtask

  // Every type ran to its predicted end at least once, and the tallies
  function void report();
    int unsigned finished[string];
    int unsigned by_status[string];
    string line = "";
    foreach (submitted_jobs[i]) begin
      ev_job job = submitted_jobs[i];
      string key;
      if (!job.done) continue;
      key = $sformatf("%s %s", kinds[job], job.seen_status.name());
      if (!by_status.exists(key)) by_status[key] = 0;
      by_status[key]++;
      if (job.seen_status == job.prediction.status && job.seen_status != ev_pkg::CplInvalid) begin
        if (!finished.exists(kinds[job])) finished[kinds[job]] = 0;
        finished[kinds[job]]++;
      end
    end
    foreach (by_status[key]) line = {line, $sformatf(", %s %0d", key, by_status[key])};
    ev_tb_log::info(name, $sformatf("records%s", line));
    ev_tb_log::info(name, $sformatf(
                    "%0d aborts (%0d of a running job), %0d pauses, %0d descriptors replaced, %0d memory profiles",
                    aborts,
                    aborts_running,
                    pauses,
                    replaced,
                    profile_changes
                    ));
    for (int op = ev_pkg::OpEncode; op <= ev_pkg::OpRepair && jobs >= Guarded; op++) begin
      if (!finished.exists(op_name(8'(op)))) begin
        ev_tb_log::error(name, $sformatf("no %s job ran to its predicted end", op_name(8'(op))));
      end
    end
    env.pass_note =
        $sformatf("(%0d jobs, %0d aborts, %0d pauses)", submitted_jobs.size(), aborts, pauses);
  endfunction

  virtual task body();
    host.setup();
    for (int op = ev_pkg::OpEncode; op <= ev_pkg::OpRepair; op++) begin
      if (!model.built(8'(op))) begin
        ev_tb_log::error(name, $sformatf(
                         "%s is not built (JOBS 0x%02h)", op_name(8'(op)), model.jobs_built));
      end
    end
    generating = 1;
    fork
      generate_jobs();
      stop_queues();
      change_settings();
    join
    host.wait_done(budget);
    if (submitted_jobs.size() != jobs) begin
      ev_tb_log::error(name, $sformatf("%0d of %0d jobs submitted", submitted_jobs.size(), jobs));
    end
    check_interrupts();
    report();
  endtask
endclass
