// Base of the DELTA, VERIFY, RECOVER and REPAIR tests

typedef enum int {
  PlaceData,
  PlaceParity,
  PlaceMixed
} ev_place_e;

// Random decode shape: a code, a shard length, a number of bad shards and where they sit
class ev_decode_shape;
  rand bit [7:0] lg_t;
  rand bit [15:0] n;
  rand int unsigned symbols;
  rand int unsigned bad;
  rand ev_place_e place;
  rand bit scatter;

  int unsigned max_lg_t = 5;
  int unsigned max_n = 130;
  int unsigned max_symbols = 300;

  constraint shape_c {
    lg_t <= max_lg_t;
    n >= (16'd2 << lg_t);
    n <= max_n;
    symbols inside {[1 : max_symbols]};
    bad inside {[1 : (1 << lg_t)]};
    place == PlaceData -> bad <= n - (1 << lg_t);
    place == PlaceMixed -> bad >= 2;
  }

  function string describe();
    return $sformatf("(%0d, %0d), %0d symbols, %0d bad, %s", n, n - (1 << lg_t), symbols, bad,
                     place.name());
  endfunction
endclass

virtual class ev_decode_test extends ev_test_base;
  bit [7:0] opcode;
  bit built;

  function new(ev_env env, string name, bit [7:0] opcode);
    super.new(env, name);
    this.opcode = opcode;
  endfunction

  static function string op_name(bit [7:0] opcode);
    case (opcode)
      ev_pkg::OpEncode: return "ENCODE";
      ev_pkg::OpDelta: return "DELTA";
      ev_pkg::OpVerify: return "VERIFY";
      ev_pkg::OpRecover: return "RECOVER";
      ev_pkg::OpRepair: return "REPAIR";
      default: return "opcode";
    endcase
  endfunction

  // Programs the engine, reads JOBS and names the branch on the PASS line
  task start_host();
    host.setup();
    built = announce_built(opcode, op_name(opcode));
    if (built)
      env.pass_note = $sformatf("(%s built: model, codeword and status checks)", op_name(opcode));
    else
      env.pass_note = $sformatf(
          "(%s not built, JOBS 0x%02h: INVALID with no traffic checked)",
          op_name(
              opcode
          ),
          model.jobs_built
      );
  endtask

  // A stripe that is a codeword, its shards 64-byte aligned or at random 2-byte offsets
  function ev_job stripe_job(string job_name, bit [7:0] op, int unsigned n, int unsigned lg_t,
                             int unsigned bytes, bit scatter = 0);
    ev_job job = host.new_job(job_name, op, n, lg_t, bytes);
    if (scatter) begin
      foreach (job.shard_addr[i])
      job.shard_addr[i] = host.alloc(bytes, 64, 2 * $urandom_range(31, 0));
    end
    host.place_job(job);
    make_codeword(job);
    return job;
  endfunction

  // Moves one shard to a new buffer at the given offset from a 64-byte line
  function void move_shard(ev_job job, int unsigned list_index, int unsigned offset);
    job.shard_addr[list_index] = host.alloc(job.shard_bytes, 64, offset);
  endfunction

  // Count distinct values of first to last, in random order
  function void pick(int unsigned first, int unsigned last, int unsigned count,
                     ref int unsigned picked[$]);
    int unsigned pool[$];
    for (int unsigned i = first; i <= last; i++) pool.push_back(i);
    pool.shuffle();
    picked.delete();
    for (int unsigned i = 0; i < count && i < pool.size(); i++) picked.push_back(pool[i]);
  endfunction

  // Random list indices of data shards, parity shards or both (at least one of each)
  function void pick_shards(ev_job job, int unsigned count, ev_place_e place,
                            ref int unsigned picked[$]);
    int unsigned more[$];
    int unsigned data_count;
    case (place)
      PlaceData:   pick(0, job.k() - 1, count, picked);
      PlaceParity: pick(job.k(), job.n - 1, count, picked);
      default: begin
        if (count < 2) begin
          pick(0, job.n - 1, count, picked);
        end else begin
          data_count = $urandom_range(count - 1, (count > job.t()) ? count - job.t() : 1);
          pick(0, job.k() - 1, data_count, picked);
          pick(job.k(), job.n - 1, count - data_count, more);
          foreach (more[i]) picked.push_back(more[i]);
        end
      end
    endcase
  endfunction

  // Marks shards erased, fills them with garbage and rewrites the pointer list
  function void erase_shards(ev_job job, const ref int unsigned indices[$]);
    foreach (indices[i]) erase(job, indices[i]);
    host.write_pointer_list(job);
  endfunction

  function void erase_random(ev_job job, int unsigned count, ev_place_e place);
    int unsigned chosen[$];
    pick_shards(job, count, place, chosen);
    erase_shards(job, chosen);
  endfunction

  // Outcome that a test provokes, once the job type is built
  function void expect_status(ev_job job, ev_pkg::cpl_status_e status);
    if (built) job.prediction.status = status;
  endfunction

  function void check_error_index(ev_job job, bit [15:0] index);
    if (!built || job == null) return;
    if (job.record.error_index != index) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s error index 0x%0h, expected 0x%0h", job.name, job.record.error_index, index));
    end
  endfunction

  function void check_outcome(ev_job job, ev_pkg::cpl_status_e status, int data_written = -1);
    if (!job.done) begin
      ev_tb_log::error(name, $sformatf("%s has no record", job.name));
      return;
    end
    if (job.seen_status != status) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s completed %s, the test needs %s", job.name, job.seen_status.name(), status.name()));
    end
    if (data_written >= 0 && job.record.flags[RecordDataWrittenBit] != data_written[0]) begin
      ev_tb_log::error(name, $sformatf(
                       "%s DATA_WRITTEN %0d, the test needs %0d",
                       job.name,
                       job.record.flags[RecordDataWrittenBit],
                       data_written
                       ));
    end
  endfunction

  // Read beats that load every shard not marked erased, and the pointer list
  function longint unsigned input_beats(ev_job job);
    longint unsigned beats = (job.ptr_list_addr % 64 + 8 * job.n + 63) / 64;
    foreach (job.shard_addr[i]) begin
      if (!job.erased[i]) beats += (job.shard_addr[i] % 64 + job.shard_bytes + 63) / 64;
    end
    return beats;
  endfunction

  // Waits until the job has loaded all of its shards, has no read in flight and
  // has written nothing yet; counted from the memory's beats since start_beats
  task wait_computing(ev_job job, longint unsigned start_beats, longint unsigned timeout_cycles);
    longint unsigned start = env.ctrl.cycle;
    longint unsigned needed = input_beats(job);
    while (!(mem.read_beats - start_beats >= needed && mem.outstanding_reads() == 0)) begin
      @(posedge env.ctrl.clk_i);
      if (job.done || job.shard_write_issued || env.ctrl.cycle - start > timeout_cycles) begin
        ev_tb_log::error(name, $sformatf(
                         "%s never computed with its %0d input beats read", job.name, needed));
        return;
      end
    end
  endtask

  task wait_started(ev_job job, longint unsigned timeout_cycles);
    longint unsigned start = env.ctrl.cycle;
    while (!job.started) begin
      @(posedge env.ctrl.clk_i);
      if (job.done || env.ctrl.cycle - start > timeout_cycles) begin
        ev_tb_log::error(name, $sformatf("%s never started", job.name));
        return;
      end
    end
  endtask

  task wait_writing(ev_job job, longint unsigned timeout_cycles);
    longint unsigned start = env.ctrl.cycle;
    while (!job.shard_write_issued) begin
      @(posedge env.ctrl.clk_i);
      if (job.done || env.ctrl.cycle - start > timeout_cycles) begin
        ev_tb_log::error(name, $sformatf("%s never wrote a shard", job.name));
        return;
      end
    end
  endtask

  // Abort of the job's queue; the job may end ABORTED, the queue is enabled again.
  // The host interface sets no time for the job to stop, and a REPAIR solve on
  // n - k = 256 alone is about 185,000 cycles, so the wait is long.
  task abort_job(ev_job job);
    longint unsigned ack;
    job.prediction.allow(ev_pkg::CplAborted);
    host.abort_queue(job.queue, ack, 2_000_000);
    host.enable_queue(job.queue);
  endtask

  // Engine, fabric and memory reset together, then the rings are programmed again
  task reset_engine();
    host.service_enabled = 0;
    env.reset();
    host.service_enabled = 1;
    host.setup();
  endtask

  // Bad shards as REPAIR must report them, whatever the model says
  function void expect_repaired(ev_job job, int unsigned planted[$]);
    bit is_planted[int unsigned];
    int unsigned wrong = 0;
    if (!built) return;
    foreach (planted[i]) is_planted[planted[i]] = 1;
    if (job.seen_status != ev_pkg::CplOk ||
        job.record.bad_count != job.erased_count() + planted.size()) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: %s with %0d bad, %0d erased and %0d planted",
                       job.name,
                       job.seen_status.name(),
                       job.record.bad_count,
                       job.erased_count(),
                       planted.size()
                       ));
    end
    if (!job.status_enabled()) return;
    for (int unsigned i = 0; i < job.n; i++) begin
      byte unsigned code = mem.read_byte(job.status_addr + i);
      byte unsigned wanted = job.erased[i] ? ev_pkg::ShardErased : is_planted.exists(
          i
      ) ? ev_pkg::ShardLocated : ev_pkg::ShardOk;
      if (code != wanted && wrong++ < 4) begin
        ev_tb_log::error(
            name, $sformatf(
            "%s status byte %0d is %0d, the test planted %0d", job.name, i, code, wanted));
      end
    end
  endfunction
endclass
