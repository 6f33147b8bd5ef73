// Reference planner: the load, pass and write sequence that an ENCODE job must issue

class ev_seq_tb_plan;
  load_cmd_t loads[$];
  pass_t passes[$];
  write_cmd_t writes[$];

  // Passes of a transform of lg size r, bottom up, as first layer and layer count
  static function void split(int unsigned r, ref int unsigned first[$], ref int unsigned count[$]);
    int unsigned threes;
    first.delete();
    count.delete();
    case (r % 3)
      0: threes = r / 3;
      2: threes = r / 3;
      default: threes = (r == 1) ? 0 : r / 3 - 1;
    endcase
    for (int unsigned i = 0; i < threes; i++) begin
      first.push_back(3 * i);
      count.push_back(3);
    end
    if (r == 1) begin
      first.push_back(0);
      count.push_back(1);
    end else if (r % 3 == 2) begin
      first.push_back(r - 2);
      count.push_back(2);
    end else if (r % 3 == 1) begin
      first.push_back(r - 4);
      count.push_back(2);
      first.push_back(r - 2);
      count.push_back(2);
    end
  endfunction

  static function int unsigned lg2(int unsigned value);
    int unsigned result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  // A chunk is skipped when every symbol that the load brings in is zero
  static function bit chunk_is_zero(ev_seq_tb_job job, int unsigned tile, int unsigned chunk);
    for (int unsigned row = 0; row < job.t(); row++) begin
      int unsigned position = chunk * job.t() + row;
      if (position >= job.n) break;
      for (int unsigned col = 0; col < job.tile_cols(); col++) begin
        int unsigned p = tile * job.tile_cols() + col;
        if (p >= job.symbols()) break;
        if (job.data[job.list_index_of(position)][p] != 0) return 0;
      end
    end
    return 1;
  endfunction

  function void add_transform(ev_seq_tb_job job, bit forward, ev_pkg::xf_src_e src,
                              ev_pkg::xf_dst_e last_dst, int unsigned beta, int unsigned width);
    int unsigned first[$];
    int unsigned count[$];
    int unsigned r = job.lg_t;
    split(r, first, count);
    if (r == 0) begin
      first.push_back(0);
      count.push_back(0);
    end
    for (int unsigned i = 0; i < first.size(); i++) begin
      int unsigned group = forward ? first.size() - 1 - i : i;
      pass_t pass;
      pass = '0;
      pass.mode = (r == 0) ? ev_pkg::XfXor : (forward ? ev_pkg::XfForward : ev_pkg::XfInverse);
      pass.src = src;
      if (i == first.size() - 1) pass.dst = last_dst;
      else pass.dst = (src == ev_pkg::XfSrcSpad) ? ev_pkg::XfDstSpad : ev_pkg::XfDstPbuf;
      pass.lg_size = 4'(r);
      pass.first_layer = 4'(first[group]);
      pass.num_layers = 2'(count[group]);
      pass.row_base = '0;
      pass.beta = sym_t'(beta);
      pass.lg_cols = 4'(lg2(job.tile_cols()));
      pass.col_count = col_t'(width);
      pass.mask_bad_rows = 1'b0;
      pass.scale_accum = 1'b0;
      pass.buffer = ev_pkg::BufParity;
      pass.last_of_transform = (i == first.size() - 1);
      passes.push_back(pass);
    end
  endfunction

  function void build(ev_seq_tb_job job);
    load_cmd_t  load;
    write_cmd_t write;
    loads.delete();
    passes.delete();
    writes.delete();
    if (job.expect_invalid) return;

    load = '0;
    load.kind = ev_pkg::LoadPointers;
    load.row_count = 16'(job.n);
    loads.push_back(load);
    if (job.pointer_error && !job.pointer_error_late) return;

    for (int unsigned tile = 0; tile < job.tiles(); tile++) begin
      int unsigned col_base = tile * job.tile_cols();
      int unsigned width = job.symbols() - col_base;
      bit written = 0;
      if (width > job.tile_cols()) width = job.tile_cols();
      for (int unsigned chunk = 1; chunk * job.t() < job.n; chunk++) begin
        load = '0;
        load.kind = ev_pkg::LoadRows;
        load.lg_cols = 4'(lg2(job.tile_cols()));
        load.pos_base = 16'(chunk * job.t());
        load.row_count = 16'(job.t());
        load.dst_row = '0;
        load.col_base = 32'(col_base);
        load.col_count = col_t'(width);
        load.skip_bad = 1'b0;
        load.zero_detect = 1'b1;
        loads.push_back(load);
        if (!chunk_is_zero(job, tile, chunk)) begin
          add_transform(job, 0, ev_pkg::XfSrcSpad,
                        written ? ev_pkg::XfDstPbufAccum : ev_pkg::XfDstPbuf, chunk * job.t(),
                        width);
          written = 1;
        end
      end
      write = '0;
      write.kind = written ? ev_pkg::WriteRows : ev_pkg::WriteZeroRows;
      write.src = ev_pkg::WriteSrcXform;
      write.lg_cols = 4'(lg2(job.tile_cols()));
      write.pos_base = '0;
      write.row_count = 16'(job.t());
      write.col_base = 32'(col_base);
      write.col_count = col_t'(width);
      write.only_bad = 1'b0;
      writes.push_back(write);
      if (written) add_transform(job, 1, ev_pkg::XfSrcPbuf, ev_pkg::XfDstWrite, 0, width);
    end
  endfunction
endclass
