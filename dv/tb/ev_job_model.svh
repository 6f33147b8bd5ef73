// Job-level reference model

// Inputs are read from host memory when a job is submitted, so a job that
// reads another job's output must be submitted after that job's record.
class ev_job_model;
  ev_gf gf;
  ev_fft fft;
  ev_axi_mem mem;

  // Build under test, set by configure(); BUILD must report the same
  int unsigned sym_bits = 16;
  int unsigned lanes = 16;
  int unsigned max_lg_n = 12;
  int unsigned half_symbols = 131072;
  int unsigned pbuf_symbols = 65536;

  // Opcodes that the build runs, bit i for opcode i, as JOBS reports them
  bit [31:0] jobs_built = JobsFullBuild;

  // REPAIR shows T above this as INVALID
  int unsigned repair_max_t = 256;

  // Butterflies of every job predicted so far
  longint unsigned butterflies;

  protected ev_code codes[longint unsigned];

  function new(ev_axi_mem mem);
    this.mem = mem;
    gf = new(16);
    fft = new(gf);
  endfunction

  // The field comes from the model's own table of default polynomials, not
  // from the configuration, so that a wrong field_poly shows as a mismatch
  function void configure(ev_pkg::ev_cfg_t cfg);
    sym_bits = cfg.sym_width;
    lanes = cfg.lanes;
    max_lg_n = cfg.lg_n_max;
    half_symbols = cfg.half_symbols;
    pbuf_symbols = cfg.pbuf_symbols;
    gf = new(int'(sym_bits));
    fft = new(gf);
    codes.delete();
  endfunction

  // Symbols are little-endian 16-bit words at m = 16 and bytes at m = 8
  function int unsigned symbol_bytes();
    return sym_bits / 8;
  endfunction

  function int unsigned shard_symbols(ev_job job);
    return job.shard_bytes / symbol_bytes();
  endfunction

  function void read_shard(longint unsigned addr, int unsigned count, ref ev_vec_t values);
    values = new[count];
    if (symbol_bytes() == 2) begin
      bit [15:0] words[];
      mem.read_symbols(addr, count, words);
      foreach (words[p]) values[p] = words[p];
    end else begin
      foreach (values[p]) values[p] = ev_sym_t'(mem.read_byte(addr + p));
    end
  endfunction

  function void write_shard(longint unsigned addr, const ref ev_vec_t values);
    foreach (values[p]) begin
      if (symbol_bytes() == 2) mem.write16(addr + 2 * p, values[p][15:0]);
      else mem.write_byte(addr + p, values[p][7:0]);
    end
  endfunction

  function ev_code code_for(int unsigned n, int unsigned k);
    longint unsigned key = (longint'(n) << 16) | k;
    if (!codes.exists(key)) codes[key] = new(fft, n, k);
    return codes[key];
  endfunction

  function bit built(bit [7:0] opcode);
    return opcode < 32 && jobs_built[opcode];
  endfunction

  static function int unsigned lg_ceil(int unsigned value);
    int unsigned result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  // Decode tile width: N rows of one half, at most 2^15 columns (the row pitch limit)
  function int unsigned decode_tile_width(ev_job job);
    int unsigned width = half_symbols >> lg_ceil(job.n);
    return (width > (1 << 15)) ? (1 << 15) : width;
  endfunction

  // Field checks of the Validation section, in no particular order
  function string invalid_reason(ev_job job);
    int unsigned t;
    if (job.opcode < ev_pkg::OpEncode || job.opcode > ev_pkg::OpRepair) return "opcode";
    if (!jobs_built[job.opcode]) return "opcode not built";
    if (job.flags[7:1] != 0) return "reserved flags";
    foreach (job.reserved[i]) if (job.reserved[i] != 0) return "reserved bytes";
    if (job.n < 2 || job.n > ev_pkg::MaxShards) return "n";
    if (job.lg_t > 11) return "lg_t";
    t = 1 << job.lg_t;
    if (2 * t > job.n) return "rate";
    if (lg_ceil(job.n) > sym_bits - 1 || lg_ceil(job.n) > max_lg_n) return "lg N";
    if (job.shard_bytes == 0 || job.shard_bytes[0] || job.shard_bytes > ev_pkg::MaxShardBytes) begin
      return "shard length";
    end
    if (job.ptr_list_addr % 8 != 0) return "pointer list alignment";
    if (job.opcode == ev_pkg::OpDelta && (job.delta_index >= job.n - t || job.delta_addr[0])) begin
      return "delta";
    end
    if (job.opcode == ev_pkg::OpRepair && t > repair_max_t) return "repair T";
    return "";
  endfunction

  // Pointer list as it stands in host memory
  protected function void read_pointer_list(ev_job job, ref bit [63:0] addr[], ref bit erased[]);
    addr   = new[job.n];
    erased = new[job.n];
    foreach (addr[i]) begin
      bit [63:0] entry = mem.read64(job.ptr_list_addr + 8 * i);
      erased[i] = entry[0];
      addr[i]   = {entry[63:1], 1'b0};
    end
  endfunction

  protected function void set_invalid(ev_job_expect prediction, bit read_list, ev_job job);
    prediction.status = ev_pkg::CplInvalid;
    prediction.bad_count = 0;
    prediction.error_index = ErrorIndexNone;
    prediction.solves = 0;
    prediction.data_written = 0;
    prediction.unlocated = 0;
    prediction.output_shard = new[job.n];
    prediction.first_column = new[job.n];
    prediction.last_column = new[job.n];
    if (read_list) prediction.may_read(job.ptr_list_addr, 8 * job.n);
  endfunction

  function void predict(ev_job job);
    ev_job_expect prediction = new();
    string reason = invalid_reason(job);
    bit [63:0] addr[];
    bit erased[];
    ev_code code;
    ev_stripe_t shards;
    int unsigned t;
    int unsigned k;

    job.prediction = prediction;
    prediction.status_bytes = new[job.n];
    foreach (prediction.status_bytes[i]) prediction.status_bytes[i] = ev_pkg::ShardOk;
    if (reason != "") begin
      ev_tb_log::debug("model", $sformatf("%s is invalid: %s", job.describe(), reason));
      set_invalid(prediction, 0, job);
      return;
    end

    t = 1 << job.lg_t;
    k = job.n - t;
    read_pointer_list(job, addr, erased);
    prediction.erased = erased;
    if ((job.opcode == ev_pkg::OpRecover || job.opcode == ev_pkg::OpRepair) && ev_repair::count_of(
            erased
        ) > int'(t)) begin
      set_invalid(prediction, 1, job);
      return;
    end

    code = code_for(job.n, k);
    prediction.status = ev_pkg::CplOk;
    prediction.bad_count = 0;
    prediction.error_index = ErrorIndexNone;
    prediction.solves = 0;
    prediction.data_written = 0;
    prediction.unlocated = 0;
    prediction.output_shard = new[job.n];
    prediction.first_column = new[job.n];
    prediction.last_column = new[job.n];
    prediction.may_read(job.ptr_list_addr, 8 * job.n);
    fft.reset_counts();

    case (job.opcode)
      ev_pkg::OpEncode: predict_encode(job, code, addr);
      ev_pkg::OpDelta: predict_delta(job, code, addr);
      ev_pkg::OpVerify: predict_verify(job, code, addr);
      ev_pkg::OpRecover: predict_recover(job, code, addr, erased);
      ev_pkg::OpRepair: predict_repair(job, code, addr, erased);
      default: ;
    endcase
    prediction.butterflies = fft.total_butterflies();
    butterflies += prediction.butterflies;
  endfunction

  // Shards in code position order, with the rows given by the read mask loaded
  protected function void load_stripe(ev_job job, ev_code code, const ref bit [63:0] addr[],
                                      input bit load[], ref ev_stripe_t shards);
    shards = code.new_stripe(shard_symbols(job));
    for (int unsigned list_index = 0; list_index < job.n; list_index++) begin
      int unsigned position = job.position_of(list_index);
      if (load[list_index]) begin
        ev_vec_t values;
        read_shard(addr[list_index], shard_symbols(job), values);
        shards[position] = values;
      end
    end
  endfunction

  // Columns first to columns - 1 of one output shard, to its end when columns is negative
  protected function void expect_shard(ev_job job, const ref bit [63:0] addr[],
                                       const ref ev_stripe_t shards, input int unsigned list_index,
                                       input int columns = -1, input int first = 0);
    int unsigned position = job.position_of(list_index);
    int unsigned last = (columns < 0) ? shard_symbols(job) : columns;
    job.prediction.first_column[list_index] = first;
    job.prediction.last_column[list_index]  = (int'(last) > first) ? last : first;
    if (int'(last) <= first) return;
    for (int unsigned p = first; p < last; p++) begin
      if (symbol_bytes() == 2) begin
        job.prediction.expect_symbol(addr[list_index] + 2 * p, shards[position][p][15:0]);
      end else begin
        job.prediction.expect_byte(addr[list_index] + p, shards[position][p][7:0]);
      end
    end
    job.prediction.output_shard[list_index] = 1;
    job.prediction.data_written = 1;
  endfunction

  protected function void mark_inputs(ev_job job, const ref bit [63:0] addr[], input bit load[]);
    foreach (load[i]) if (load[i]) job.prediction.may_read(addr[i], job.shard_bytes);
  endfunction

  protected function void mark_data_shards(ev_job job, const ref bit [63:0] addr[]);
    for (int unsigned i = 0; i < job.k(); i++) job.prediction.mark_data(addr[i], job.shard_bytes);
  endfunction

  protected function void predict_encode(ev_job job, ev_code code, const ref bit [63:0] addr[]);
    bit load[] = new[job.n];
    ev_stripe_t shards;
    foreach (load[i]) load[i] = !job.is_parity(i);
    load_stripe(job, code, addr, load, shards);
    code.encode_stripe(shards);
    for (int unsigned i = job.k(); i < job.n; i++) expect_shard(job, addr, shards, i);
    mark_inputs(job, addr, load);
    mark_data_shards(job, addr);
  endfunction

  protected function void predict_delta(ev_job job, ev_code code, const ref bit [63:0] addr[]);
    bit load[] = new[job.n];
    ev_stripe_t shards;
    ev_vec_t new_shard;
    int unsigned position = job.position_of(job.delta_index);
    ev_vec_t g;
    foreach (load[i]) load[i] = job.is_parity(i) || i == job.delta_index;
    load_stripe(job, code, addr, load, shards);
    read_shard(job.delta_addr, shard_symbols(job), new_shard);

    // Only the changed position and the parity enter the update
    g = code.delta_vector(position);
    for (int p = 0; p < new_shard.size(); p++) begin
      ev_vec_t column = code.column_of(shards, p);
      code.delta_column(column, position, new_shard[p], g);
      for (int unsigned i = 0; i < job.t(); i++) shards[i][p] = column[i];
    end
    for (int unsigned i = job.k(); i < job.n; i++) expect_shard(job, addr, shards, i);
    mark_inputs(job, addr, load);
    job.prediction.may_read(job.delta_addr, job.shard_bytes);
    mark_data_shards(job, addr);
  endfunction

  protected function void predict_verify(ev_job job, ev_code code, const ref bit [63:0] addr[]);
    bit load[] = new[job.n];
    ev_stripe_t shards;
    ev_repair repair = new(code, int'(decode_tile_width(job)));
    ev_verify_result result;
    foreach (load[i]) load[i] = 1;
    load_stripe(job, code, addr, load, shards);
    result = repair.verify(shards);
    if (result.failing_columns != 0) job.prediction.status = ev_pkg::CplMismatch;
    job.prediction.bad_count = 16'(result.suspects.size());
    job.prediction.solves = (result.solves > 255) ? 8'd255 : 8'(result.solves);
    job.prediction.unlocated = result.unlocated_columns != 0;
    foreach (result.suspects[i]) begin
      job.prediction.status_bytes[job.list_index_of(result.suspects[i])] = ev_pkg::ShardLocated;
    end
    mark_inputs(job, addr, load);
    mark_data_shards(job, addr);
    for (int unsigned i = job.k(); i < job.n; i++) begin
      job.prediction.mark_data(addr[i], job.shard_bytes);
    end
  endfunction

  // A column whose kept shards are no codeword fails its check. The job then
  // completes FAILED, and only the tiles before the failing one are written.
  protected function void predict_recover(ev_job job, ev_code code, const ref bit [63:0] addr[],
                                          input bit erased[]);
    bit load[] = new[job.n];
    bit erased_position[] = new[job.n];
    ev_stripe_t shards;
    int first_failed = -1;
    int columns = -1;
    int unsigned tile_width = decode_tile_width(job);
    foreach (load[i]) begin
      load[i] = !erased[i];
      erased_position[job.position_of(i)] = erased[i];
    end
    if (job.known_stripe.size() == job.n) begin
      shards = job.known_stripe;
      count_recover(code, erased_position, shards);
    end else begin
      load_stripe(job, code, addr, load, shards);
      first_failed = recover_columns(code, shards, erased_position);
    end
    job.prediction.tile_columns = tile_width;
    if (first_failed >= 0) begin
      columns = first_failed / int'(tile_width) * int'(tile_width);
      job.prediction.status = ev_pkg::CplFailed;
      job.prediction.codeword_columns = columns;
      job.prediction.failed_tile = first_failed / int'(tile_width);
    end
    foreach (erased[i]) begin
      if (erased[i]) begin
        expect_shard(job, addr, shards, i, columns);
        job.prediction.output_shard[i] = 1;
        job.prediction.status_bytes[i] = (first_failed >= 0) ? ev_pkg::ShardUnrecovered :
            ev_pkg::ShardErased;
      end else begin
        job.prediction.mark_data(addr[i], job.shard_bytes);
      end
    end
    job.prediction.bad_count = 16'(ev_repair::count_of(erased));
    mark_inputs(job, addr, load);
  endfunction

  // Rebuilds every column in place and returns the first that fails its
  // check, or -1
  protected function int recover_columns(ev_code code, ref ev_stripe_t shards,
                                         input bit erased_position[]);
    int first_failed = -1;
    code.set_erasures(erased_position);
    for (int p = 0; p < shards[0].size(); p++) begin
      ev_vec_t column = code.column_of(shards, p);
      if (!code.recover_column(column) && first_failed < 0) first_failed = p;
      foreach (erased_position[i]) if (erased_position[i]) shards[i][p] = column[i];
    end
    return first_failed;
  endfunction

  // Butterflies of a RECOVER without running it: the locator, then one column, since
  // every column costs the same whatever its data (the count proof checks this)
  protected function void count_recover(ev_code code, bit erased_position[],
                                        const ref ev_stripe_t shards);
    ev_vec_t column = code.column_of(shards, 0);
    longint unsigned columns = shards[0].size();
    longint unsigned butterflies;
    longint unsigned xor_butterflies;
    code.set_erasures(erased_position);
    butterflies = fft.butterflies;
    xor_butterflies = fft.xor_butterflies;
    void'(code.recover_column(column));
    fft.butterflies += (fft.butterflies - butterflies) * (columns - 1);
    fft.xor_butterflies += (fft.xor_butterflies - xor_butterflies) * (columns - 1);
  endfunction

  protected function void predict_repair(ev_job job, ev_code code, const ref bit [63:0] addr[],
                                         input bit erased[]);
    bit load[] = new[job.n];
    bit erased_position[] = new[job.n];
    ev_stripe_t shards;
    int unsigned tile_width = decode_tile_width(job);
    ev_repair repair = new(code, int'(tile_width));
    ev_repair_result result;
    bit failed;
    int columns = -1;
    foreach (load[i]) begin
      load[i] = !erased[i];
      erased_position[job.position_of(i)] = erased[i];
    end
    load_stripe(job, code, addr, load, shards);
    result = repair.repair(shards, erased_position, job.solve_limit);
    failed = result.status != EV_REPAIR_OK;
    job.prediction.tile_columns = tile_width;
    if (failed) begin
      job.prediction.status = ev_pkg::CplFailed;
      columns = result.tiles_written * tile_width;
      if (columns > int'(shard_symbols(job))) columns = shard_symbols(job);
      job.prediction.codeword_columns = columns;
      job.prediction.failed_tile = result.failed_tile;
    end
    job.prediction.bad_count = 16'(ev_repair::count_of(result.bad));
    job.prediction.solves = 8'(result.solves);

    // A shard is written from the tile in which it joined B, and a failed stripe
    // leaves its failing tile and every later one unwritten. In the tiles before
    // it joined, a located shard holds its own value and is not written.
    job.prediction.data_written = 0;
    for (int unsigned i = 0; i < job.n; i++) begin
      int unsigned position = job.position_of(i);
      if (result.bad[position]) begin
        int first = result.joined_tile[position] * int'(tile_width);
        int last = failed ? columns : int'(shard_symbols(job));
        if (first > last) first = last;
        expect_shard(job, addr, shards, i, last, first);
        if (first < last) job.prediction.data_written = 1;
        job.prediction.output_shard[i] = 1;
        if (failed) job.prediction.status_bytes[i] = ev_pkg::ShardUnrecovered;
        else if (erased[i]) job.prediction.status_bytes[i] = ev_pkg::ShardErased;
        else job.prediction.status_bytes[i] = ev_pkg::ShardLocated;
      end else begin
        job.prediction.mark_data(addr[i], job.shard_bytes);
      end
    end
    mark_inputs(job, addr, load);
  endfunction

  // Codeword check of a stripe as it stands in memory, independent of the
  // expected bytes: every column must have a zero syndrome
  function int unsigned count_bad_columns(ev_job job, output int first_bad, input int columns = -1);
    bit [63:0] addr[];
    bit erased[];
    bit load[] = new[job.n];
    ev_stripe_t shards;
    ev_code code = code_for(job.n, job.k());
    int unsigned bad = 0;
    first_bad = -1;
    read_pointer_list(job, addr, erased);
    foreach (load[i]) load[i] = 1;
    load_stripe(job, code, addr, load, shards);

    // After a DELTA, software writes the new data into shard j
    if (job.opcode == ev_pkg::OpDelta) begin
      ev_vec_t values;
      read_shard(job.delta_addr, shard_symbols(job), values);
      shards[job.position_of(job.delta_index)] = values;
    end
    if (columns < 0 || columns > int'(shard_symbols(job))) columns = shard_symbols(job);
    for (int p = 0; p < columns; p++) begin
      if (!code.is_codeword(code.column_of(shards, p))) begin
        if (first_bad < 0) first_bad = p;
        bad++;
      end
    end
    return bad;
  endfunction
endclass
