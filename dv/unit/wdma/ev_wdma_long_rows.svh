// Whole rows of the widest tiles as single runs, from every row source

class ev_wdma_long_rows;

  ev_wdma_env env;
  string name = "long_rows";
  int unsigned tag = 128;

  // Rows of the widest column count a command can carry, the widest one with whole beats,
  // and the tile row of a decode at N = 8, which is exactly 2^(ColWidth - 3) columns
  int unsigned widest_cols = (1 << EvColWidth) - 1;
  int unsigned widest_beat_cols = (1 << EvColWidth) - EvBeatSyms;
  int unsigned tile_cols = Cfg.half_symbols / 8;

  function new(ev_wdma_env env);
    this.env = env;
  endfunction

  function int unsigned next_tag();
    tag = (tag + 1) % 256;
    return tag;
  endfunction

  // Four shards per job: on a page, one symbol past a line, 34 bytes below a page and
  // 62 bytes into a line. Positions 1 and 3 are marked erased.
  function ev_dma_job place_job(int unsigned shard_bytes);
    ev_dma_job job = env.make_job(4, 1, shard_bytes, 1);
    longint unsigned stride = (longint'(shard_bytes) + 64'h2FFF) & ~64'hFFF;
    longint unsigned skew[4] = '{64'h0, 64'h2, 64'hFDE, 64'h3E};
    for (int unsigned index = 0; index < job.n; index++) begin
      longint unsigned base = 64'h0000_0007_0000_0000 + stride * index + skew[index];
      job.entries[index] = base;
      env.mem.fill_random(base - 64, shard_bytes + 128);
    end
    for (int unsigned position = 1; position < job.n; position += 2) begin
      job.entries[job.list_index(position)][0] = 1'b1;
    end
    return job;
  endfunction

  // One command at a time. The expectations of a finished command are dropped, so a
  // later command that writes outside its own rows shows up as an unexpected byte.
  task write_one(ev_pkg::write_kind_e kind, ev_pkg::write_src_e src, bit half,
                 int unsigned col_base, int unsigned col_count, bit only_bad);
    env.send_write(env.rows_cmd(
                   kind, src, half, 0, 0, 4, 0, col_base, col_count, only_bad, next_tag()));
    env.wait_writes();
    env.bytes_seen.clear();
  endtask

  task run();
    ev_dma_job job;
    env.mem.set_fast();
    env.beat_gap_percent = 10;
    $display("long_rows: rows of %0d, %0d and %0d columns, %0d-beat runs from ev_xform",
             widest_cols, widest_beat_cols, tile_cols, XformRunBeats);

    // Shards that hold the widest row
    job = place_job(SymBytes * widest_cols);
    env.start_job(job);
    env.bytes_seen.aw_max_len = 0;
    write_one(ev_pkg::WriteRows, ev_pkg::WriteSrcSpad, 0, 0, widest_beat_cols, 0);

    // The row of the shard on a page fills that page, so it must leave as a 64-line burst
    if (env.bytes_seen.aw_max_len != 63) begin
      ev_tb_log::error(
          name, $sformatf(
          "longest burst of the widest rows %0d lines, expected 64", env.bytes_seen.aw_max_len + 1
          ));
    end
    write_one(ev_pkg::WriteRows, ev_pkg::WriteSrcXform, 0, 0, widest_cols, 0);
    write_one(ev_pkg::WriteZeroRows, ev_pkg::WriteSrcXform, 0, 0, tile_cols, 0);
    write_one(ev_pkg::WriteRows, ev_pkg::WriteSrcSpad, 1, 0, tile_cols, 1);
    write_one(ev_pkg::WriteRows, ev_pkg::WriteSrcXform, 0, tile_cols, tile_cols, 0);
    env.wait_idle();

    // Shards that end inside the widest row, so each run is cut at the end of its shard
    job = place_job(SymBytes * (widest_cols / 2 + 7));
    env.start_job(job);
    write_one(ev_pkg::WriteRows, ev_pkg::WriteSrcSpad, 1, 3, widest_cols, 0);
    write_one(ev_pkg::WriteRows, ev_pkg::WriteSrcXform, 0, 0, widest_cols, 0);
    env.wait_idle();
  endtask
endclass
