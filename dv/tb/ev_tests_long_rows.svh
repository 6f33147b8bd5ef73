// Output rows of hundreds of beats, checked byte by byte on the bus and in memory

// Byte enables of every write beat that the memory took with OKAY, by line
class ev_row_strobes extends ev_mem_listener;
  ev_strb_t written[longint unsigned];

  virtual function void address_accepted(bit is_write, ev_pkg::axi_ax_t ax, longint unsigned cycle);
  endfunction

  virtual function void write_beat(longint unsigned line, ev_line_t data, ev_strb_t strb,
                                   logic [1:0] resp, longint unsigned beat_cycle);
    if (resp != ev_pkg::AxiRespOkay || strb == '0) return;
    written[line] = written.exists(line) ? (written[line] | strb) : strb;
  endfunction

  function bit has_byte(longint unsigned addr);
    return written.exists(addr >> 6) && written[addr>>6][addr%64];
  endfunction
endclass

// One stripe of each writing job type with rows of about row_beats beats, even
// list indices 64-byte aligned and odd ones at an odd multiple of two bytes, then
// RECOVER (8, 6) with shards of exactly one tile
virtual class ev_long_rows_base extends ev_decode_test;
  ev_row_strobes strobes;
  ev_job jobs[$];

  // Every output shard must have a row at least this long
  int unsigned min_row_beats = 512;

  // Bytes on either side of every output shard, as placed
  localparam int unsigned GuardBytes = 64;
  protected byte unsigned guard[longint unsigned];

  function new(ev_env env, string name);
    super.new(env, name, ev_pkg::OpRecover);
    strobes = new();
    mem.listeners.push_back(strobes);
  endfunction

  // A row of this many beats, aligned or at an offset up to 54, with a ragged end
  static function int unsigned row_bytes(int unsigned beats);
    return 64 * (beats - 1) + 10;
  endfunction

  function int unsigned shard_offset(int unsigned list_index);
    return (list_index % 2 == 0) ? 0 : 2 * (2 * $urandom_range(13, 0) + 1);
  endfunction

  // Tile width of the job type, as the sequencer plans it
  function int unsigned tile_columns(ev_job job);
    int unsigned width = model.pbuf_symbols >> job.lg_t;
    int unsigned delta_width = model.half_symbols >> ((job.lg_t + 1 > 2) ? job.lg_t + 1 : 2);
    if (job.opcode == ev_pkg::OpDelta && delta_width < width) width = delta_width;
    if (job.opcode inside {ev_pkg::OpRecover, ev_pkg::OpRepair})
      width = model.half_symbols >> ev_job_model::lg_ceil(job.n);
    return (width > (1 << 15)) ? (1 << 15) : width;
  endfunction

  // Beats of the first row run of a shard, which is its longest
  function int unsigned first_row_beats(ev_job job, int unsigned list_index);
    int unsigned columns = tile_columns(job);
    if (columns > model.shard_symbols(job)) columns = model.shard_symbols(job);
    return (job.shard_addr[list_index] % 64 + columns * model.symbol_bytes() + 63) / 64;
  endfunction

  function ev_job row_job(string job_name, bit [7:0] op, int unsigned n, int unsigned lg_t,
                          int unsigned bytes, bit aligned = 0, bit zero_data = 0);
    ev_job job = host.new_job(job_name, op, n, lg_t, bytes);
    foreach (job.shard_addr[i]) begin
      job.shard_addr[i] = host.alloc(bytes, 64, aligned ? 0 : shard_offset(i));
    end
    host.place_job(job);
    if (zero_data) begin
      for (int unsigned i = 0; i < job.k(); i++) mem.fill_zero(job.shard_addr[i], bytes);
    end
    if (op != ev_pkg::OpEncode) make_codeword(job);
    jobs.push_back(job);
    return job;
  endfunction

  // Every job of the run, placed in memory in the order they are submitted
  function void build_jobs(int unsigned bytes);
    ev_job job;
    int unsigned chosen[$];
    int unsigned full_tile;

    job = row_job("recover", ev_pkg::OpRecover, 4, 1, bytes);
    chosen = '{0, 3};
    erase_shards(job, chosen);

    // The bad shard is wrong in every column, so that no written column hides a missing one
    job = row_job("repair_located", ev_pkg::OpRepair, 4, 1, bytes);
    for (int unsigned c = 0; c < model.shard_symbols(job); c++) corrupt_symbol(job, 1, c);
    job.solve_limit = 1;

    job = row_job("repair_erased", ev_pkg::OpRepair, 4, 1, bytes);
    erase_shards(job, chosen);

    job = row_job("delta", ev_pkg::OpDelta, 4, 1, bytes);
    job.delta_index = 16'($urandom_range(1, 0));
    job.delta_addr = host.alloc(bytes, 64, shard_offset(1));
    mem.fill_random(job.delta_addr, bytes);

    void'(row_job("encode", ev_pkg::OpEncode, 4, 1, bytes));
    void'(row_job("encode_zero", ev_pkg::OpEncode, 4, 1, bytes, 0, 1));

    // Rows of exactly a tile, a power of two of beats
    full_tile = model.half_symbols >> 3;
    if (full_tile > (1 << 15)) full_tile = 1 << 15;
    job =
        row_job("recover_full_rows", ev_pkg::OpRecover, 8, 1, full_tile * model.symbol_bytes(), 1);
    chosen = '{0, 7};
    erase_shards(job, chosen);
  endfunction

  function void keep_guards(ev_job job);
    foreach (job.prediction.output_shard[i]) begin
      if (!job.prediction.output_shard[i]) continue;
      for (int unsigned b = 1; b <= GuardBytes; b++) begin
        longint unsigned below = job.shard_addr[i] - b;
        longint unsigned above = job.shard_addr[i] + job.shard_bytes + b - 1;
        guard[below] = mem.read_byte(below);
        guard[above] = mem.read_byte(above);
      end
    end
  endfunction

  // Runs of flagged columns, the first few as text
  static function string runs_text(const ref bit flags[], output int unsigned count);
    string text = "";
    int unsigned runs = 0;
    int first = -1;
    count = 0;
    for (int p = 0; p <= flags.size(); p++) begin
      bit flagged = (p < flags.size()) && flags[p];
      if (flagged) count++;
      if (flagged && first < 0) first = p;
      if (!flagged && first >= 0) begin
        if (runs < 4) text = {text, (runs == 0) ? "" : ", ", $sformatf("%0d-%0d", first, p - 1)};
        runs++;
        first = -1;
      end
    end
    if (runs > 4) text = {text, $sformatf(" and %0d more runs", runs - 4)};
    return text;
  endfunction

  // The record, then every byte of every output shard: written on the bus, equal to
  // the model in memory, and nothing written in the bytes around the shard
  function void check_rows(ev_job job);
    ev_job_expect prediction = job.prediction;
    int unsigned  symbol_bytes = model.symbol_bytes();
    int unsigned  symbols = model.shard_symbols(job);

    if (job.seen_status != ev_pkg::CplOk || !job.record.flags[RecordDataWrittenBit]) begin
      ev_tb_log::error(name, $sformatf(
                       "%s completed %s with DATA_WRITTEN %0d, expected OK with it set",
                       job.describe(),
                       job.seen_status.name(),
                       job.record.flags[RecordDataWrittenBit]
                       ));
    end

    foreach (prediction.output_shard[i]) begin
      bit unwritten[] = new[symbols];
      bit wrong[] = new[symbols];
      bit unpredicted = 0;
      int unsigned count;
      string runs;
      string shard = $sformatf(
          "%s shard %0d (offset %0d)", job.describe(), i, job.shard_addr[i] % 64
      );
      if (!prediction.output_shard[i]) continue;

      for (int unsigned p = 0; p < symbols; p++) begin
        for (int unsigned b = 0; b < symbol_bytes; b++) begin
          longint unsigned addr = job.shard_addr[i] + symbol_bytes * p + b;
          longint unsigned line = addr >> 6;
          if (!prediction.out_mask.exists(line) || !prediction.out_mask[line][addr%64]) begin
            unpredicted = 1;
            continue;
          end
          if (!strobes.has_byte(addr)) unwritten[p] = 1;
          if (mem.read_byte(addr) != prediction.out_data[line][(addr%64)*8+:8]) wrong[p] = 1;
        end
      end
      if (unpredicted) ev_tb_log::error(name, $sformatf("the model left out bytes of %s", shard));
      runs = runs_text(unwritten, count);
      if (count != 0) begin
        ev_tb_log::error(
            name, $sformatf(
            "%s: columns %s of %0d never written, %0d in all", shard, runs, symbols, count));
      end
      runs = runs_text(wrong, count);
      if (count != 0) begin
        ev_tb_log::error(
            name, $sformatf(
            "%s: columns %s of %0d differ from the model, %0d in all", shard, runs, symbols, count
            ));
      end

      for (int unsigned b = 1; b <= GuardBytes; b++) begin
        longint unsigned around[2] = '{
            job.shard_addr[i] - b,
            job.shard_addr[i] + job.shard_bytes + b - 1
        };
        foreach (around[a]) begin
          if (strobes.has_byte(around[a]) || mem.read_byte(around[a]) != guard[around[a]]) begin
            ev_tb_log::error(name, $sformatf(
                             "%s: byte 0x%0h outside the shard was written", shard, around[a]));
          end
        end
      end
    end
  endfunction

  task wait_record(ev_job job);
    longint unsigned start = env.ctrl.cycle;
    while (!job.done) begin
      @(posedge env.ctrl.clk_i);
      if (env.ctrl.cycle - start > budget) begin
        ev_tb_log::error(name, $sformatf("%s has no record", job.describe()));
        return;
      end
    end
  endtask

  // Jobs go to one queue, so that they run in order and each is checked as its
  // record lands
  task run_jobs(int unsigned bytes);
    host.setup();
    build_jobs(bytes);
    foreach (jobs[j]) begin
      string rows = "";
      host.submit(jobs[j], 0, 0);
      keep_guards(jobs[j]);
      if (jobs[j].prediction.status != ev_pkg::CplOk) begin
        ev_tb_log::error(
            name, $sformatf(
            "%s: the model predicts %s", jobs[j].describe(), jobs[j].prediction.status.name()));
      end
      foreach (jobs[j].prediction.output_shard[i]) begin
        int unsigned beats;
        if (!jobs[j].prediction.output_shard[i]) continue;
        beats = first_row_beats(jobs[j], i);
        rows  = {rows, $sformatf(" %0d (shard %0d)", beats, i)};
        if (beats < min_row_beats) begin
          ev_tb_log::error(name, $sformatf(
                           "%s shard %0d: first row of %0d beats, the test needs %0d",
                           jobs[j].describe(),
                           i,
                           beats,
                           min_row_beats
                           ));
        end
      end
      ev_tb_log::info(name, $sformatf("%s, first rows of%s beats", jobs[j].describe(), rows));
    end
    host.doorbell(0);

    foreach (jobs[j]) begin
      wait_record(jobs[j]);
      check_rows(jobs[j]);
    end
    host.wait_done(budget);
  endtask
endclass

// Default build: rows of 539 beats, above the 512 of a full RECOVER (8, 6) tile
class ev_test_long_rows extends ev_long_rows_base;
  function new(ev_env env);
    super.new(env, "long_rows");
  endfunction

  virtual task body();
    run_jobs(row_bytes(539));
  endtask
endclass

function automatic ev_test_base create_long_rows_test(string test_name, ev_env env);
  ev_test_long_rows long_rows;
  case (test_name)
    "long_rows": begin
      long_rows = new(env);
      return long_rows;
    end
    default: return null;
  endcase
endfunction
