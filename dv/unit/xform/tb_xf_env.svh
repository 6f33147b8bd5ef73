// Jobs, shadow memories, scoreboard and drivers of the ev_xform testbench

class xf_job;
  ev_pkg::xf_mode_e mode;
  ev_pkg::xf_src_e src;
  ev_pkg::xf_dst_e dst;  // destination of the last pass
  bit half;
  int lg_size;
  int row_base;
  ev_sym_t beta;
  int lg_cols;
  int col_count;
  bit mask;
  bit scale_accum;
  xf_span_q_t spans;  // execution order
  int ready_pct;
  int gap_max;
  bit whole_transform;  // spans cover every layer, so the model's fft/ifft also applies
  string label;

  function new();
    mode = ev_pkg::XfInverse;
    src = ev_pkg::XfSrcSpad;
    dst = ev_pkg::XfDstSpad;
    half = 1'b0;
    lg_size = 1;
    row_base = 0;
    beta = '0;
    lg_cols = 8;
    col_count = 1;
    mask = 1'b0;
    scale_accum = 1'b0;
    ready_pct = 100;
    gap_max = 0;
    whole_transform = 1'b0;
    label = "job";
  endfunction

  function string describe();
    string spans_text;
    spans_text = "";
    foreach (spans[p])
    spans_text = {spans_text, $sformatf(" %0d+%0d", spans[p].first_layer, spans[p].num_layers)};
    return $sformatf(
        "%s: %s%s l=%0d src=%s dst=%s half=%0d rows=%0d.. beta=%h cols=%0d/2^%0d mask=%0d ready=%0d%% passes:%s",
        label,
        mode.name(),
        scale_accum ? " accumulating" : "",
        lg_size,
        src.name(),
        dst.name(),
        half,
        row_base,
        beta,
        col_count,
        lg_cols,
        mask,
        ready_pct,
        spans_text
    );
  endfunction
endclass

class xf_env;
  ev_gf gf;
  ev_fft fft;

  virtual tb_xf_array_if #(
      .Cfg(Cfg),
      .Halves(2),
      .Symbols(Cfg.half_symbols),
      .Latency(ReadLatency)
  ) spad_vif;
  virtual tb_xf_array_if #(
      .Cfg(Cfg),
      .Halves(1),
      .Symbols(Cfg.pbuf_symbols),
      .Latency(ReadLatency)
  ) pbuf_vif;

  // Shadow memories by physical index (bank word x banks + bank)
  ev_sym_t spad_shadow[2][];
  ev_sym_t pbuf_shadow[];

  bit bad_row[];
  ev_sym_t scale_table[];

  // Write-stream scoreboard, keyed by row x 2^24 + column
  ev_sym_t beat_expect[longint];
  bit beat_seen[longint];
  int beats_expected;
  int beats_received;
  ev_sym_t last_beats[longint];  // data of the last write-stream pass
  bit ignore_beats;  // beats of a pass that a reset interrupts are not checked
  bit present_now;  // next pass goes out in the current cycle, with no gap
  // Run order: the beats of one group of RunBeats beats of a row come back to back
  bit run_open;
  int run_row;
  int run_next_col;
  int runs_seen;  // groups of more than one beat
  int longest_run;
  pass_t current_pass;

  int errors;
  int checks;
  longint unsigned unit_checks;  // responses of ev_bank_array and ev_twid compared with the models
  int passes_run;
  logic [7:0] next_tag;
  longint unsigned cycle;
  longint unsigned pass_accept_cycle;
  longint unsigned pass_done_cycle;

  function new();
    gf = new(SymWidth);
    fft = new(gf);
    spad_shadow[0] = new[Cfg.half_symbols];
    spad_shadow[1] = new[Cfg.half_symbols];
    pbuf_shadow = new[Cfg.pbuf_symbols];
    bad_row = new[1 << LgNMax];
    scale_table = new[1 << LgNMax];
    errors = 0;
    checks = 0;
    unit_checks = 0;
    passes_run = 0;
    next_tag = 8'h10;
    beats_expected = 0;
    beats_received = 0;
    ignore_beats = 1'b0;
    run_open = 1'b0;
    runs_seen = 0;
    longest_run = 0;
  endfunction

  function void error(string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function int phys(int row, int col, int lg_cols);
    logic [ 5:0] bank;
    logic [23:0] word;
    bank = ev_pkg::bank_of(Lanes, 16'(row), 24'(col));
    word = ev_pkg::bank_word_of(Lanes, lg_cols, 16'(row), 24'(col));
    return int'(word) * 2 * Lanes + int'(bank);
  endfunction

  function ev_sym_t random_sym();
    return ev_sym_t'($urandom & ((1 << SymWidth) - 1));
  endfunction

  // Memories
  function void randomize_memories();
    for (int h = 0; h < 2; h++) begin
      foreach (spad_shadow[h][i]) begin
        spad_shadow[h][i] = random_sym();
        spad_vif.poke(h, i, sym_t'(spad_shadow[h][i]));
      end
    end
    foreach (pbuf_shadow[i]) begin
      pbuf_shadow[i] = random_sym();
      pbuf_vif.poke(0, i, sym_t'(pbuf_shadow[i]));
    end
  endfunction

  // After a reset in mid-pass the memories hold a partial pass, so the shadow follows them
  function void resync_shadow();
    for (int h = 0; h < 2; h++)
    foreach (spad_shadow[h][i]) spad_shadow[h][i] = ev_sym_t'(spad_vif.peek(h, i));
    foreach (pbuf_shadow[i]) pbuf_shadow[i] = ev_sym_t'(pbuf_vif.peek(0, i));
  endfunction

  function void check_memories(string label);
    int mismatches;
    mismatches = 0;
    for (int h = 0; h < 2; h++) begin
      foreach (spad_shadow[h][i]) begin
        if (ev_sym_t'(spad_vif.peek(h, i)) != spad_shadow[h][i]) begin
          mismatches++;
          if (mismatches <= 8)
            error($sformatf(
                  "%s: half %0d index %0d holds %h, expected %h",
                  label,
                  h,
                  i,
                  spad_vif.peek(
                      h, i
                  ),
                  spad_shadow[h][i]
                  ));
        end
      end
    end
    foreach (pbuf_shadow[i]) begin
      if (ev_sym_t'(pbuf_vif.peek(0, i)) != pbuf_shadow[i]) begin
        mismatches++;
        if (mismatches <= 8)
          error($sformatf(
                "%s: parity buffer index %0d holds %h, expected %h",
                label,
                i,
                pbuf_vif.peek(
                    0, i
                ),
                pbuf_shadow[i]
                ));
      end
    end
    if (mismatches > 0) error($sformatf("%s: %0d memory mismatches", label, mismatches));

    checks++;
  endfunction

  function ev_sym_t scale_of(int row);
    return scale_table[row];
  endfunction

  function bit is_bad(int row);
    return bad_row[row];
  endfunction

  function ev_sym_t read_mem(ev_pkg::xf_src_e src, bit half, int row, int col, int lg_cols);
    if (src == ev_pkg::XfSrcSpad) return spad_shadow[half][phys(row, col, lg_cols)];
    return pbuf_shadow[phys(row, col, lg_cols)];
  endfunction

  // Columns a pass works on: whole accesses, eight blocks for the multi-block shapes
  function int processed_cols(pass_t p);
    int unit;
    bit single_block;
    single_block = (p.num_layers == 3) || (p.num_layers == 2 && p.first_layer >= 1);
    unit = single_block ? Lanes / 4 : 2 * Lanes;
    return ((int'(p.col_count) + unit - 1) / unit) * unit;
  endfunction

  // XOR butterflies of layer j: b += a
  function void xor_layer(ref ev_sym_t data[], input int j);
    int unsigned half_span;
    half_span = 1 << j;
    for (int unsigned base = 0; base < data.size(); base += 2 * half_span) begin
      for (int unsigned i = base; i < base + half_span; i++) data[i+half_span] ^= data[i];
    end
  endfunction

  // Expected effect of one pass, applied to the shadow memories and the beat scoreboard
  function void apply_pass(pass_t p);
    int size;
    int cols;
    int top;
    int row_base;
    int first;
    int col_count;
    ev_sym_t data[];
    row_base = int'(p.row_base);
    first = int'(p.first_layer);
    col_count = int'(p.col_count);
    size = 1 << p.lg_size;
    cols = processed_cols(p);
    top = first + int'(p.num_layers) - 1;
    data = new[size];
    for (int col = 0; col < cols; col++) begin
      for (int i = 0; i < size; i++) begin
        int row;
        int code_row;
        row = (p.src == ev_pkg::XfSrcSpad) ? row_base + i : i;
        code_row = row_base + i;
        data[i] = read_mem(p.src, p.half, row, col, p.lg_cols);
        if (p.mask_bad_rows && is_bad(code_row)) data[i] = '0;
      end
      case (p.mode)
        ev_pkg::XfForward: for (int j = top; j >= first; j--) fft.fft_layer(data, j, p.beta);
        ev_pkg::XfInverse: for (int j = first; j <= top; j++) fft.ifft_layer(data, j, p.beta);
        ev_pkg::XfXor: for (int j = first; j <= top; j++) xor_layer(data, j);
        default: begin
          // An accumulating scale adds the factor times row 0 of the parity buffer instead
          ev_sym_t delta;
          delta = pbuf_shadow[phys(0, col, p.lg_cols)];
          for (int i = 0; i < size; i++) begin
            if (p.scale_accum) data[i] = data[i] ^ gf.mul(scale_of(row_base + i), delta);
            else data[i] = gf.mul(scale_of(row_base + i), data[i]);
          end
        end
      endcase
      for (int i = 0; i < size; i++) begin
        case (p.dst)
          ev_pkg::XfDstSpad: spad_shadow[p.half][phys(row_base+i, col, p.lg_cols)] = data[i];
          ev_pkg::XfDstPbuf: pbuf_shadow[phys(i, col, p.lg_cols)] = data[i];
          ev_pkg::XfDstPbufAccum: pbuf_shadow[phys(i, col, p.lg_cols)] ^= data[i];
          default: begin
            if (col < col_count) begin
              beat_expect[(longint'(row_base+i)<<24)|longint'(col)] = data[i];
            end
          end
        endcase
      end
    end
    if (p.dst == ev_pkg::XfDstWrite) begin
      beats_expected = size * ((col_count + BeatSyms - 1) / BeatSyms);
    end
  endfunction

  // One beat from the write stream
  function void take_beat(row_beat_t beat);
    int row;
    int col;
    if (ignore_beats) return;
    beats_received++;
    row = int'(beat.row);
    col = int'(beat.col);
    if (current_pass.dst != ev_pkg::XfDstWrite)
      error($sformatf("beat row %0d col %0d without a write-stream pass", row, col));
    if (col % BeatSyms != 0) error($sformatf("beat column %0d not beat aligned", col));
    check_run(row, col);
    for (int s = 0; s < BeatSyms; s++) begin
      longint key;
      bit want;
      key  = (longint'(row) << 24) | longint'(col + s);
      want = (col + s) < int'(current_pass.col_count);
      if (beat.sym_en[s] !== want) begin
        error($sformatf("beat row %0d col %0d: sym_en[%0d] = %b", row, col, s, beat.sym_en[s]));
        continue;
      end
      if (!want) continue;
      if (!beat_expect.exists(key)) begin
        error($sformatf("unexpected beat symbol row %0d col %0d", row, col + s));
      end else begin
        if (beat_seen.exists(key))
          error($sformatf("beat symbol row %0d col %0d sent twice", row, col + s));
        beat_seen[key]  = 1'b1;
        last_beats[key] = ev_sym_t'(beat.data[s]);
        if (ev_sym_t'(beat.data[s]) != beat_expect[key]) begin
          error(
              $sformatf(
              "beat row %0d col %0d: %h, expected %h", row, col + s, beat.data[s], beat_expect[key]
              ));
        end
      end
    end
  endfunction

  // Beat b of a row belongs to group b / RunBeats. A group starts with its first beat and its
  // other beats follow one after another in column order.
  function void check_run(int row, int col);
    int beat_index;
    int row_beats;
    int group_beats;
    beat_index = col / BeatSyms;
    row_beats  = (int'(current_pass.col_count) + BeatSyms - 1) / BeatSyms;
    if (run_open) begin
      if (row != run_row || col != run_next_col) begin
        error($sformatf(
              "beat row %0d col %0d breaks the run of row %0d, expected col %0d",
              row,
              col,
              run_row,
              run_next_col
              ));
      end
    end else if (beat_index % RunBeats != 0) begin
      error($sformatf("beat row %0d col %0d starts a run in the middle of its group", row, col));
    end
    run_open = (beat_index % RunBeats != RunBeats - 1) && (beat_index + 1 < row_beats);
    run_row = row;
    run_next_col = col + BeatSyms;
    group_beats = min_beats(RunBeats, row_beats - (beat_index / RunBeats) * RunBeats);
    if (beat_index % RunBeats == 0 && group_beats > 1) begin
      runs_seen++;
      if (group_beats > longest_run) longest_run = group_beats;
    end
  endfunction

  static function int min_beats(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function void check_beats(string label);
    int missing;
    if (run_open) error($sformatf("%s: run of row %0d left open", label, run_row));
    run_open = 1'b0;
    missing  = 0;
    foreach (beat_expect[key]) if (!beat_seen.exists(key)) missing++;
    if (missing > 0) error($sformatf("%s: %0d beat symbols never sent", label, missing));
    if (beats_received != beats_expected) begin
      error($sformatf("%s: %0d beats, expected %0d", label, beats_received, beats_expected));
    end
    beat_expect.delete();
    beat_seen.delete();
    beats_expected = 0;
    beats_received = 0;
    checks++;
  endfunction

  // Twiddle factors in heap order, from the reference model
  function twid_rsp_t twid_factors(twid_req_t request);
    twid_rsp_t response;
    int top;
    ev_sym_t point;
    response = '0;
    top = int'(request.layer) + int'(request.num_layers) - 1;
    point = ev_sym_t'(request.point);
    for (int j = int'(request.layer); j <= top; j++) begin
      if (point[j]) error($sformatf("twiddle point %h has pass bit %0d set", point, j));
    end
    if (current_pass.mode != ev_pkg::XfForward && current_pass.mode != ev_pkg::XfInverse) begin
      error("twiddle request outside a butterfly pass");
    end
    if (request.layer != current_pass.first_layer || request.num_layers != current_pass.num_layers) begin
      error($sformatf(
            "twiddle request for layer %0d x %0d in a pass at %0d x %0d",
            request.layer,
            request.num_layers,
            current_pass.first_layer,
            current_pass.num_layers
            ));
    end
    if (request.num_layers >= 1) response.factor[0] = sym_t'(fft.factor(top, point));
    if (request.num_layers >= 2) begin
      for (int block = 0; block < 2; block++) begin
        response.factor[1+block] = sym_t'(fft.factor(top - 1, point ^ ev_sym_t'(block << top)));
      end
    end
    if (request.num_layers == 3) begin
      for (int block = 0; block < 4; block++) begin
        response.factor[3+block] =
            sym_t'(fft.factor(top - 2, point ^ ev_sym_t'(block << (top - 1))));
      end
    end
    return response;
  endfunction

  function scale_rsp_t scale_factors(scale_req_t rows);
    scale_rsp_t factors;
    if (current_pass.mode != ev_pkg::XfScale) error("scale request outside a scale pass");
    for (int q = 0; q < ev_pkg::AccessSlots; q++) factors[q] = sym_t'(scale_of(int'(rows[q])));
    return factors;
  endfunction

  // Payload of an idle pass input, so that ev_xform must take the pass only at the handshake
  function pass_t random_pass();
    logic [$bits(pass_t)-1:0] bits;
    for (int b = 0; b < $bits(pass_t); b++) bits[b] = 1'($urandom);
    return pass_t'(bits);
  endfunction

  // Pass handshake, then wait for its pass_done
  task automatic run_pass(pass_t p, int gap_max, int ready_pct);
    int waited;
    longint unsigned spad_writes;
    longint unsigned pbuf_writes;
    if (!present_now) begin
      repeat ($urandom_range(gap_max)) @(negedge clk);
      @(negedge clk);
    end
    present_now = 1'b0;
    p.tag = next_tag;
    next_tag++;
    current_pass = p;
    if (p.dst == ev_pkg::XfDstWrite) last_beats.delete();
    apply_pass(p);
    spad_vif.expect_half = p.half;
    spad_vif.pass_active = 1'b1;
    pbuf_vif.pass_active = 1'b1;
    beat_ready_pct = ready_pct;
    void'($value$plusargs("ready=%d", beat_ready_pct));
    pass_valid = 1'b1;
    pass_in = p;
    waited = 0;
    while (!pass_ready) begin
      @(negedge clk);
      waited++;
      if (waited > 400_000) begin
        error($sformatf("watchdog: pass %0d never taken", p.tag));
        $finish;
      end
    end
    pass_accept_cycle = cycle;
    @(negedge clk);
    pass_valid = 1'b0;
    pass_in = random_pass();
    waited = 0;
    while (!pass_done_valid) begin
      @(negedge clk);
      waited++;
      if (waited > 400_000) begin
        error($sformatf("pass %0d never finished", p.tag));
        $finish;
      end
    end
    pass_done_cycle = cycle;
    if (pass_done.tag != p.tag)
      error($sformatf("pass_done tag %h, expected %h", pass_done.tag, p.tag));
    spad_writes = spad_vif.writes;
    pbuf_writes = pbuf_vif.writes;
    spad_vif.pass_active = 1'b0;
    pbuf_vif.pass_active = 1'b0;
    @(negedge clk);
    if (pass_done_valid) error("pass_done longer than one cycle");
    if (spad_vif.writes != spad_writes || pbuf_vif.writes != pbuf_writes)
      error("write after pass_done");
    passes_run++;
  endtask

  // Transform of a job: every pass, then the memory, beat and whole-transform checks
  task automatic run_job(xf_job job);
    int size;
    ev_sym_t original[][];
    ev_sym_t before_accum[][];
    size = 1 << job.lg_size;

    // Snapshot for the whole-transform check, columns below col_count
    if (job.whole_transform) begin
      original = new[job.col_count];
      before_accum = new[job.col_count];
      for (int col = 0; col < job.col_count; col++) begin
        original[col] = new[size];
        before_accum[col] = new[size];
        for (int i = 0; i < size; i++) begin
          int row;
          row = (job.src == ev_pkg::XfSrcSpad) ? job.row_base + i : i;
          original[col][i] = read_mem(job.src, job.half, row, col, job.lg_cols);
          if (job.mask && bad_row[job.row_base+i]) original[col][i] = '0;
          before_accum[col][i] = pbuf_shadow[phys(i, col, job.lg_cols)];
        end
      end
    end

    foreach (job.spans[p]) begin
      pass_t pass;
      pass = '0;
      pass.mode = job.mode;
      pass.src = job.src;
      if (p == job.spans.size() - 1) pass.dst = job.dst;
      else pass.dst = (job.src == ev_pkg::XfSrcSpad) ? ev_pkg::XfDstSpad : ev_pkg::XfDstPbuf;
      pass.half = job.half;
      pass.lg_size = 4'(job.lg_size);
      pass.first_layer = 4'(job.spans[p].first_layer);
      pass.num_layers = 2'(job.spans[p].num_layers);
      pass.row_base = row_t'(job.row_base);
      pass.beta = sym_t'(job.beta);
      pass.lg_cols = 4'(job.lg_cols);
      pass.col_count = col_t'(job.col_count);
      pass.mask_bad_rows = job.mask && (p == 0);
      pass.scale_accum = job.scale_accum;
      pass.buffer = ev_pkg::BufParity;
      pass.last_of_transform = (p == job.spans.size() - 1);
      run_pass(pass, job.gap_max, job.ready_pct);
      if (pass.dst == ev_pkg::XfDstWrite) check_beats(job.label);
    end
    check_memories(job.label);

    if (job.whole_transform) begin
      for (int col = 0; col < job.col_count; col++) begin
        ev_sym_t model_values[];
        if (job.mode == ev_pkg::XfForward) model_values = fft.fft(original[col], job.beta);
        else model_values = fft.ifft(original[col], job.beta);
        for (int i = 0; i < size; i++) begin
          ev_sym_t got;
          case (job.dst)
            ev_pkg::XfDstSpad: got = spad_shadow[job.half][phys(job.row_base+i, col, job.lg_cols)];
            ev_pkg::XfDstPbuf: got = pbuf_shadow[phys(i, col, job.lg_cols)];
            ev_pkg::XfDstPbufAccum:
            got = pbuf_shadow[phys(i, col, job.lg_cols)] ^ before_accum[col][i];
            default:
            got = last_beats.exists((longint'(job.row_base + i) << 24) | longint'(col)) ?
                last_beats[(longint'(job.row_base+i)<<24)|longint'(col)] : ~model_values[i];
          endcase
          if (got != model_values[i]) begin
            error($sformatf(
                  "%s: whole transform row %0d col %0d: %h, model %h",
                  job.label,
                  i,
                  col,
                  got,
                  model_values[i]
                  ));
            break;
          end
        end
      end
      checks++;
    end
  endtask

endclass
