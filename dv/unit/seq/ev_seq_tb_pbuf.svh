// Parity buffer through its array port: random three-layer accesses, read back after writes.
// The bank map depends on the tile width, so each phase keeps one lg_cols.

class ev_seq_tb_pbuf;
  localparam int unsigned SlotCols = Cfg.lanes / 4;
  localparam int unsigned LgSlotCols = $clog2(SlotCols);
  localparam int unsigned LgSymbols = $clog2(Cfg.pbuf_symbols);
  localparam int unsigned ReadLatency =
      ev_pkg::SpadReadLatency + ev_pkg::BufReqLatency + ev_pkg::BufRspLatency;

  ev_seq_tb_env env;
  ev_model_pkg::ev_sym_t memory[longint unsigned];

  // Expected symbols are taken when the read is issued, as later writes may follow it
  typedef struct {
    longint unsigned due;
    longint unsigned index[EvBanks];
    bit known[EvBanks];
    ev_model_pkg::ev_sym_t value[EvBanks];
  } read_t;

  read_t reads[$];
  arr_req_t replay[$];
  longint unsigned symbols_read;
  int unsigned lg_cols;

  function new(ev_seq_tb_env env);
    this.env = env;
  endfunction

  // A random three-layer access, as ev_xform forms them
  function arr_req_t random_access(bit write, ref longint unsigned index[EvBanks]);
    arr_req_t req;
    int unsigned lg_rows = LgSymbols - lg_cols;
    int unsigned layer = $urandom_range(lg_rows - 3);
    int unsigned row_base = $urandom_range((1 << lg_rows) - 1) & ~(7 << layer);
    int unsigned col_base = $urandom_range((1 << lg_cols) - 1) & ~(SlotCols - 1);
    req = '0;
    req.write = write;
    req.lg_cols = 4'(lg_cols);
    req.slot_en = '1;
    for (int unsigned q = 0; q < ev_pkg::AccessSlots; q++) begin
      req.row[q] = row_t'(row_base | (q << layer));
      req.col[q] = col_t'(col_base);
    end
    for (int unsigned s = 0; s < EvBanks; s++) begin
      int unsigned q = s / SlotCols;
      index[s] = (longint'(req.row[q]) << lg_cols) | longint'(col_base + s % SlotCols);
      req.wdata[s] = sym_t'($urandom);
    end
    return req;
  endfunction

  task automatic run(int unsigned accesses);
    longint unsigned index[EvBanks];
    logic [31:0] count_start;
    symbols_read = 0;
    pbuf_req_valid = 1'b0;
    pbuf_req = '0;
    @(posedge clk_i);
    #1;
    count_start = count_pbuf_reads;
    for (int unsigned i = 0; i < accesses + ReadLatency + 1; i++) begin
      if (i % (accesses / 4) == 0 && i < accesses) begin
        lg_cols = $urandom_range(LgSymbols - 3, LgSlotCols + 3);
        memory.delete();
        replay.delete();
      end
      @(posedge clk_i);

      // Response of a read issued ReadLatency cycles ago
      if (reads.size() != 0 && reads[0].due == env.cycle) begin
        for (int unsigned s = 0; s < EvBanks; s++) begin
          if (!reads[0].known[s]) continue;
          if (pbuf_rsp.rdata[s] != sym_t'(reads[0].value[s])) begin
            env.fail($sformatf(
                     "parity buffer symbol %0d at %0d reads %0h, expected %0h",
                     s,
                     reads[0].index[s],
                     pbuf_rsp.rdata[s],
                     reads[0].value[s]
                     ));
          end
        end
        void'(reads.pop_front());
      end
      #1;
      env.cycle++;

      pbuf_req_valid = 1'b0;
      if (i < accesses) begin
        bit write = (replay.size() == 0) || ($urandom_range(99) < 40);
        pbuf_req_valid = ($urandom_range(99) < 90);
        pbuf_req = random_access(write, index);
        if (!write) begin
          // Read back a region that was written, so most symbols are known
          int unsigned pick = $urandom_range(replay.size() - 1);
          pbuf_req = replay[pick];
          pbuf_req.write = 1'b0;
          for (int unsigned s = 0; s < EvBanks; s++) begin
            index[s] = (longint'(pbuf_req.row[s/SlotCols]) << pbuf_req.lg_cols) |
                longint'(pbuf_req.col[s/SlotCols] + s % SlotCols);
          end
        end
        if (pbuf_req_valid && write) begin
          for (int unsigned s = 0; s < EvBanks; s++) memory[index[s]] = pbuf_req.wdata[s];
          replay.push_back(pbuf_req);
        end
        if (pbuf_req_valid && !write) begin
          read_t entry;
          entry.due   = env.cycle + ReadLatency;
          entry.index = index;
          for (int unsigned s = 0; s < EvBanks; s++) begin
            entry.known[s] = memory.exists(index[s]);
            entry.value[s] = entry.known[s] ? memory[index[s]] : '0;
          end
          reads.push_back(entry);
          symbols_read += EvBanks;
        end
      end
    end
    pbuf_req_valid = 1'b0;
    @(posedge clk_i);
    #1;
    if (count_pbuf_reads - count_start != 32'(symbols_read)) begin
      env.fail($sformatf(
               "parity buffer read counter moved by %0d, expected %0d",
               count_pbuf_reads - count_start,
               symbols_read
               ));
    end
    env.note($sformatf("parity buffer: %0d accesses, %0d symbols read", accesses, symbols_read));
  endtask
endclass
