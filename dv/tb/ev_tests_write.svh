// Write-out burst lengths and rate of a parity write-out and a RECOVER write-out

// ENCODE (1024, 960) with 4 KiB shards, parity shards on page boundaries, then
// RECOVER (256, 192) with 4 KiB shards at 64-byte alignment and 64 shards
// erased. A row of a tile should leave as one burst, cut only at 4 KiB pages,
// so the mean burst of each write-out must reach the mean that this gives.
class ev_test_host_write_bursts extends ev_test_base;
  int unsigned symbol_bytes;

  function new(ev_env env);
    super.new(env, "host_write_bursts");
    budget = 4_000_000;
  endfunction

  virtual function void configure();
    mem.set_far();
    mem.set_backpressure(100);
  endfunction

  // Bursts and beats if every row segment of every tile left as one burst per page
  function void ideal_bursts(ev_job job, int unsigned tile_columns, output longint unsigned bursts,
                             output longint unsigned beats);
    int unsigned symbols = job.shard_bytes / symbol_bytes;
    bursts = 0;
    beats  = 0;
    foreach (job.prediction.output_shard[i]) begin
      if (!job.prediction.output_shard[i]) continue;
      for (int unsigned first = 0; first < symbols; first += tile_columns) begin
        int unsigned last = (first + tile_columns < symbols) ? first + tile_columns : symbols;
        longint unsigned start = job.shard_addr[i] + symbol_bytes * first;
        longint unsigned stop = job.shard_addr[i] + symbol_bytes * last;
        while (start < stop) begin
          longint unsigned page_end = (start / 4096 + 1) * 4096;
          longint unsigned piece_end = (stop < page_end) ? stop : page_end;
          bursts++;
          beats += ((piece_end - 1) >> 6) - (start >> 6) + 1;
          start = piece_end;
        end
      end
    end
  endfunction

  // Prints the figures of one job's write-out and checks its mean burst
  function void report_job(ev_job job, string label, int unsigned tile_columns);
    longint unsigned ideal_count;
    longint unsigned ideal_beats;
    longint unsigned bursts = 0;
    longint unsigned beats = 0;
    longint unsigned lengths[int unsigned];
    longint unsigned tile_first[int unsigned];
    longint unsigned tile_last[int unsigned];
    longint unsigned span_cycles = 0;
    longint unsigned job_first = 0;
    longint unsigned job_last = 0;
    string histogram = "";
    real mean;
    real ideal_mean;

    ideal_bursts(job, tile_columns, ideal_count, ideal_beats);
    foreach (sb.writes.shard_bursts[b]) begin
      ev_shard_burst burst = sb.writes.shard_bursts[b];
      int unsigned   tile;
      if (burst.job != job) continue;
      tile = burst.first_byte / symbol_bytes / tile_columns;
      bursts++;
      beats += burst.beats;
      if (!lengths.exists(burst.beats)) lengths[burst.beats] = 0;
      lengths[burst.beats]++;
      if (!tile_first.exists(tile) || burst.first_beat_cycle < tile_first[tile]) begin
        tile_first[tile] = burst.first_beat_cycle;
      end
      if (!tile_last.exists(tile) || burst.last_beat_cycle > tile_last[tile]) begin
        tile_last[tile] = burst.last_beat_cycle;
      end
    end
    foreach (tile_first[tile]) begin
      span_cycles += tile_last[tile] - tile_first[tile] + 1;
      if (job_first == 0 || tile_first[tile] < job_first) job_first = tile_first[tile];
      if (tile_last[tile] > job_last) job_last = tile_last[tile];
    end
    foreach (lengths[length]) begin
      histogram = {histogram, $sformatf(" %0d:%0d", length, lengths[length])};
    end

    if (bursts == 0) begin
      ev_tb_log::error(name, $sformatf("%s: no shard write burst was seen", label));
      return;
    end
    mean = real'(beats) / real'(bursts);
    ideal_mean = real'(ideal_beats) / real'(ideal_count);
    $display(
        "MEASURE %s_write_burst_mean = %0.2f beats (%0d bursts, %0d beats; one burst per row and page gives %0.2f: %0d bursts, %0d beats)",
        label, mean, bursts, beats, ideal_mean, ideal_count, ideal_beats);
    $display(
        "MEASURE %s_write_beats_per_cycle = %0.3f (%0d beats in the write-out of %0d tiles, %0d cycles)",
        label, real'(beats) / real'(span_cycles), beats, tile_first.size(), span_cycles);
    $display("MEASURE %s_write_beats_per_cycle_whole_job = %0.3f (cycles %0d to %0d)", label,
             real'(beats) / real'(job_last - job_first + 1), job_first, job_last);
    $display("MEASURE %s_write_burst_lengths (beats:bursts)%s", label, histogram);
    if (mean < ideal_mean) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: mean write burst %0.2f beats, a row per burst and page gives %0.2f",
                       label,
                       mean,
                       ideal_mean
                       ));
    end
  endfunction

  virtual task body();
    ev_job encode;
    ev_job recover;
    int unsigned chosen[$];
    int unsigned pbuf_symbols = ev_pkg::EvCfgDefault.pbuf_symbols;

    symbol_bytes = model.symbol_bytes();
    if (model.half_symbols != ev_pkg::EvCfgDefault.half_symbols) begin
      ev_tb_log::error(name, "runs on the default build only, whose parity buffer size it uses");
      return;
    end
    if (ev_write_check::self_check() != 0) begin
      ev_tb_log::error(name, "the write-burst check misses a planted fault on made-up bursts");
    end
    host.setup();
    sb.writes.keep_bursts = 1;

    encode = host.new_job("encode_1024", ev_pkg::OpEncode, 1024, 6, 4096);
    for (int unsigned i = encode.k(); i < encode.n; i++)
      encode.shard_addr[i] = host.alloc(4096, 4096);
    host.place_job(encode);
    host.submit(encode, 0);
    host.wait_done(budget, "ENCODE");
    report_job(encode, "encode", pbuf_symbols / encode.t());

    if (!model.built(ev_pkg::OpRecover)) begin
      ev_tb_log::error(name, "RECOVER is not built, so its write-out is not measured");
      return;
    end
    recover = host.new_job("recover_256", ev_pkg::OpRecover, 256, 6, 4096);
    host.place_job(recover);
    make_codeword(recover);
    for (int unsigned i = 0; i < 32; i++) chosen.push_back(6 * i + 1);
    for (int unsigned i = 0; i < 32; i++) chosen.push_back(recover.k() + 2 * i);
    foreach (chosen[i]) erase(recover, chosen[i]);
    host.write_pointer_list(recover);
    host.submit(recover, 1);
    host.wait_done(budget, "RECOVER");
    report_job(recover, "recover", model.half_symbols / 256);
  endtask
endclass
