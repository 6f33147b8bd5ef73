// One job for ev_seq with its shard data, faults to inject and expected outcome

class ev_seq_tb_job;
  // Descriptor
  int unsigned opcode;
  int unsigned lg_t;
  int unsigned n;
  int unsigned shard_bytes;
  bit status_en;
  bit [7:0] flags_reserved;
  bit reserved_nonzero;
  int unsigned delta_index;
  bit [63:0] ptr_list_addr;
  bit [63:0] status_addr;
  bit [63:0] delta_addr;
  bit [31:0] tag;
  int unsigned queue;
  int unsigned ring_index;
  string name;

  // Data shards by list index, then symbol
  ev_model_pkg::ev_sym_t data[][];

  // Expected parity by parity index (list index - k), then symbol
  ev_model_pkg::ev_sym_t parity[][];

  // Faults
  int read_error_index;
  int write_error_index;
  // The write error comes as ev_wdma's fail event, not on the command's write_done
  bit write_fail_event;
  int unsigned write_fail_delay;
  // The read error comes as ev_rdma's fail event ahead of the failing load's done
  bit read_fail_event;
  int unsigned read_fail_delay;
  bit pointer_error;
  bit pointer_error_late;
  bit status_write_error;
  int abort_cycle;
  // The abort comes in the cycle after the failing load's handshake, so the read fail
  // event meets a stopped job
  bit abort_on_read_fail;

  // The descriptor breaks a validation rule or names a job type that is not built
  bit expect_invalid;

  function new(string name);
    this.name = name;
    opcode = ev_pkg::OpEncode;
    status_en = 1'b1;
    flags_reserved = '0;
    reserved_nonzero = 1'b0;
    delta_index = 0;
    ptr_list_addr = 64'h0000_0001_0000_0000;
    status_addr = 64'h0000_0002_0000_0003;
    delta_addr = 64'h0000_0003_0000_0000;
    tag = $urandom;
    queue = $urandom_range(ev_pkg::NumQueues - 1);
    ring_index = $urandom_range(255);
    read_error_index = -1;
    write_error_index = -1;
    write_fail_event = 1'b0;
    write_fail_delay = 0;
    read_fail_event = 1'b0;
    read_fail_delay = 0;
    pointer_error = 1'b0;
    pointer_error_late = 1'b0;
    status_write_error = 1'b0;
    abort_cycle = -1;
    abort_on_read_fail = 1'b0;
    expect_invalid = 1'b0;
  endfunction

  function int unsigned t();
    return 1 << lg_t;
  endfunction

  function int unsigned k();
    return n - t();
  endfunction

  function int unsigned symbols();
    return shard_bytes / (Cfg.sym_width / 8);
  endfunction

  // Tile width of ENCODE, as the unit section gives it
  function int unsigned tile_cols();
    int unsigned width = Cfg.pbuf_symbols >> lg_t;
    return (width > (1 << 15)) ? (1 << 15) : width;
  endfunction

  function int unsigned tiles();
    return (symbols() + tile_cols() - 1) / tile_cols();
  endfunction

  function int unsigned list_index_of(int unsigned position);
    return (position < t()) ? position + k() : position - t();
  endfunction

  function bit runs_data();
    return !expect_invalid && !pointer_error;
  endfunction

  function ev_pkg::job_t descriptor();
    ev_pkg::job_t job;
    job = '0;
    job.desc.opcode = 8'(opcode);
    job.desc.lg_t = 8'(lg_t);
    job.desc.flags = flags_reserved | 8'(status_en << ev_pkg::DescFlagStatusEn);
    job.desc.solve_limit = 8'd3;
    job.desc.n = 16'(n);
    job.desc.delta_index = 16'(delta_index);
    job.desc.tag = tag;
    job.desc.shard_bytes = 32'(shard_bytes);
    job.desc.ptr_list_addr = ptr_list_addr;
    job.desc.status_addr = status_addr;
    job.desc.delta_addr = delta_addr;
    job.desc.reserved = 192'(reserved_nonzero);
    job.queue = ev_pkg::QueueWidth'(queue);
    job.ring_index = 16'(ring_index);
    return job;
  endfunction

  // Random data shards. Each (tile, data chunk) block is all zero with
  // probability zero_percent, and a whole stripe with zero_stripe.
  function void fill(int unsigned zero_percent, bit zero_stripe);
    int unsigned syms = symbols();
    int unsigned mask = (1 << Cfg.sym_width) - 1;
    data = new[k()];
    foreach (data[i]) begin
      data[i] = new[syms];
      foreach (data[i][p]) data[i][p] = zero_stripe ? '0 : ev_model_pkg::ev_sym_t'($urandom & mask);
    end
    for (int unsigned tile = 0; tile < tiles(); tile++) begin
      for (int unsigned chunk = 1; chunk * t() < n; chunk++) begin
        if ($urandom_range(99) < zero_percent) begin
          for (int unsigned row = 0; row < t(); row++) begin
            int unsigned position = chunk * t() + row;
            if (position >= n) break;
            for (int unsigned col = 0; col < tile_cols(); col++) begin
              int unsigned p = tile * tile_cols() + col;
              if (p >= syms) break;
              data[list_index_of(position)][p] = '0;
            end
          end
        end
      end
    end
  endfunction

  // Expected parity from the reference model's encoder, column by column
  function void compute_parity(ev_model_pkg::ev_fft fft);
    ev_model_pkg::ev_code  code;
    ev_model_pkg::ev_sym_t column[];
    code   = new(fft, int'(n), int'(k()));
    parity = new[t()];
    foreach (parity[i]) parity[i] = new[symbols()];
    column = new[n];
    for (int unsigned p = 0; p < symbols(); p++) begin
      for (int unsigned position = 0; position < n; position++) begin
        column[position] = (position < t()) ? '0 : data[list_index_of(position)][p];
      end
      code.encode_column(column);
      for (int unsigned i = 0; i < t(); i++) parity[i][p] = column[i];
    end
  endfunction

  function string describe();
    return $sformatf(
        "%s: op %0d n %0d T %0d bytes %0d tiles %0d",
        name,
        opcode,
        n,
        t(),
        shard_bytes,
        runs_data() ? tiles() : 0
    );
  endfunction
endclass
