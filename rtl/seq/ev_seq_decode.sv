// Descriptor validation and job geometry. The first cycle registers the descriptor fields
// from the dispatch handshake, the second checks every validation rule of the host
// interface in parallel and derives the geometry of the job: lg N, the last chunk, the tile
// width, the last tile and its width. Results hold until the next job.

module ev_seq_decode #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter logic [5:1] JobsBuilt = 5'b00001,
    parameter type job_t = ev_pkg::job_t,
    parameter type job_ctx_t = ev_pkg::job_ctx_t,
    localparam int unsigned IndexWidth = ev_pkg::ShardIndexWidth,
    localparam int unsigned ColWidth = $clog2(Cfg.half_symbols),
    localparam int unsigned TileWidth = $clog2(ev_pkg::MaxShardBytes)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic job_valid_i,
    input job_t job_i,

    output logic done_o,
    output logic invalid_o,
    output job_ctx_t ctx_o,
    output logic status_en_o,
    output logic [ev_pkg::TagWidth-1:0] tag_o,
    output logic [ev_pkg::QueueWidth-1:0] job_queue_o,
    output logic [ev_pkg::RingIndexWidth-1:0] ring_index_o,
    output logic [IndexWidth-1:0] last_chunk_o,
    output logic [3:0] lg_tile_o,
    output logic [TileWidth-1:0] last_tile_o,
    output logic [ColWidth-1:0] last_width_o,
    output logic [7:0] solve_limit_o
);

  localparam int unsigned LgNLimit = (Cfg.lg_n_max < Cfg.sym_width - 1) ?
      Cfg.lg_n_max : Cfg.sym_width - 1;
  localparam int unsigned MaxN = ((1 << LgNLimit) < ev_pkg::MaxShards) ?
      (1 << LgNLimit) : ev_pkg::MaxShards;
  localparam int unsigned MaxLgT = 11;
  localparam int unsigned RepairMaxLgT = $clog2(Cfg.kes_max_t);
  localparam int unsigned SymLgBytes = (Cfg.sym_width == 16) ? 1 : 0;
  localparam int unsigned LgPbuf = $clog2(Cfg.pbuf_symbols);
  localparam int unsigned LgHalf = $clog2(Cfg.half_symbols);
  localparam int unsigned MaxLgTile = 15;
  localparam int unsigned CountWidth = IndexWidth + 1;
  localparam int unsigned PtrAlignBits = 3;

  typedef struct packed {
    logic [7:0] opcode;
    logic [7:0] lg_t;
    logic [7:0] flags;
    logic [7:0] solve_limit;
    logic reserved_nonzero;
    logic [IndexWidth-1:0] n;
    logic [IndexWidth-1:0] delta_index;
    logic [ev_pkg::ShardBytesWidth-1:0] shard_bytes;
    logic [ev_pkg::HostAddrWidth-1:0] ptr_list_addr;
    logic [ev_pkg::HostAddrWidth-1:0] status_addr;
    logic [ev_pkg::HostAddrWidth-1:0] delta_addr;
    logic [ev_pkg::TagWidth-1:0] tag;
    logic [ev_pkg::QueueWidth-1:0] job_queue;
    logic [ev_pkg::RingIndexWidth-1:0] ring_index;
  } fields_t;

  // Stage 1: descriptor fields
  fields_t fields_q;
  logic check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fields_q <= '0;
      check_q  <= 1'b0;
    end else begin
      check_q <= job_valid_i;
      if (job_valid_i) begin
        fields_q.opcode <= job_i.desc.opcode;
        fields_q.lg_t <= job_i.desc.lg_t;
        fields_q.flags <= job_i.desc.flags;
        fields_q.solve_limit <= job_i.desc.solve_limit;
        fields_q.reserved_nonzero <= |job_i.desc.reserved;
        fields_q.n <= job_i.desc.n;
        fields_q.delta_index <= job_i.desc.delta_index;
        fields_q.shard_bytes <= job_i.desc.shard_bytes;
        fields_q.ptr_list_addr <= job_i.desc.ptr_list_addr;
        fields_q.status_addr <= job_i.desc.status_addr;
        fields_q.delta_addr <= job_i.desc.delta_addr;
        fields_q.tag <= job_i.desc.tag;
        fields_q.job_queue <= job_i.queue;
        fields_q.ring_index <= job_i.ring_index;
      end
    end
  end

  // Stage 2: validation rules
  logic [3:0] lg_t;
  logic [CountWidth-1:0] twice_t;
  logic [IndexWidth-1:0] t;
  logic [IndexWidth-1:0] k;
  logic opcode_known;
  logic opcode_built;
  logic flags_ok;
  logic n_ok;
  logic t_ok;
  logic bytes_ok;
  logic ptr_ok;
  logic delta_ok;
  logic repair_ok;
  logic invalid;

  assign lg_t = fields_q.lg_t[3:0];
  assign t = IndexWidth'(1) << lg_t;
  assign twice_t = CountWidth'(t) << 1;
  assign k = fields_q.n - t;

  always_comb begin
    opcode_known = (fields_q.opcode >= 8'(ev_pkg::OpEncode)) &&
        (fields_q.opcode <= 8'(ev_pkg::OpRepair));
    opcode_built = opcode_known && JobsBuilt[fields_q.opcode[2:0]];
    flags_ok = (fields_q.flags[7:1] == '0) && !fields_q.reserved_nonzero;
    n_ok = (fields_q.n >= IndexWidth'(2)) && (fields_q.n <= IndexWidth'(MaxN));
    t_ok = (fields_q.lg_t <= 8'(MaxLgT)) && (twice_t <= CountWidth'(fields_q.n));
    bytes_ok = (fields_q.shard_bytes != '0) && !fields_q.shard_bytes[0] &&
        (fields_q.shard_bytes <= ev_pkg::ShardBytesWidth'(ev_pkg::MaxShardBytes));
    ptr_ok = (fields_q.ptr_list_addr[PtrAlignBits-1:0] == '0);
    delta_ok = (fields_q.opcode != 8'(ev_pkg::OpDelta)) ||
        ((fields_q.delta_index < k) && !fields_q.delta_addr[0]);
    repair_ok = (fields_q.opcode != 8'(ev_pkg::OpRepair)) || (fields_q.lg_t <= 8'(RepairMaxLgT));
    invalid = !(opcode_built && flags_ok && n_ok && t_ok && bytes_ok && ptr_ok && delta_ok &&
                repair_ok);
  end

  // Stage 2: geometry
  logic [IndexWidth-1:0] n_minus_one;
  logic [3:0] lg_n;
  logic [TileWidth-1:0] symbols_minus_one;
  logic [3:0] lg_tile;
  logic [TileWidth-1:0] tile_mask;

  assign n_minus_one = fields_q.n - IndexWidth'(1);
  assign symbols_minus_one = TileWidth'(fields_q.shard_bytes >> SymLgBytes) - TileWidth'(1);
  assign tile_mask = ~(TileWidth'('1) << lg_tile);

  always_comb begin
    lg_n = '0;
    for (int unsigned bit_index = 0; bit_index < IndexWidth; bit_index++) begin
      if (n_minus_one[bit_index]) lg_n = 4'(bit_index + 1);
    end
  end

  // A tile row pitch is at most 2^15 columns, because lg_cols has four bits. An ENCODE tile
  // of T rows fills the parity buffer, a decode or VERIFY tile of N rows fills a half, and
  // a DELTA tile leaves rows T and T + 1 of a half free for the new and the old data.
  logic [4:0] lg_encode;
  logic [4:0] lg_decode;
  logic [4:0] lg_delta;
  logic [4:0] delta_rows;

  always_comb begin
    lg_encode  = 5'(LgPbuf) - 5'(lg_t);
    lg_decode  = 5'(LgHalf) - 5'(lg_n);
    delta_rows = (lg_t == '0) ? 5'd2 : 5'(lg_t) + 5'd1;
    lg_delta   = 5'(LgHalf) - delta_rows;
    if (lg_delta > lg_encode) lg_delta = lg_encode;
    case (fields_q.opcode)
      8'(ev_pkg::OpRecover), 8'(ev_pkg::OpRepair), 8'(ev_pkg::OpVerify):
      lg_tile = (lg_decode > 5'(MaxLgTile)) ? 4'(MaxLgTile) : 4'(lg_decode);
      8'(ev_pkg::OpDelta): lg_tile = (lg_delta > 5'(MaxLgTile)) ? 4'(MaxLgTile) : 4'(lg_delta);
      default: lg_tile = (lg_encode > 5'(MaxLgTile)) ? 4'(MaxLgTile) : 4'(lg_encode);
    endcase
  end

  // Results
  logic done_q;
  logic invalid_q;
  job_ctx_t ctx_q;
  logic [IndexWidth-1:0] last_chunk_q;
  logic [3:0] lg_tile_q;
  logic [TileWidth-1:0] last_tile_q;
  logic [ColWidth-1:0] last_width_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      invalid_q <= 1'b0;
      ctx_q <= '0;
      last_chunk_q <= '0;
      lg_tile_q <= '0;
      last_tile_q <= '0;
      last_width_q <= '0;
    end else begin
      done_q <= check_q;
      if (check_q) begin
        invalid_q <= invalid;
        ctx_q.opcode <= ev_pkg::opcode_e'(fields_q.opcode);
        ctx_q.n <= fields_q.n;
        ctx_q.lg_t <= lg_t;
        ctx_q.lg_n <= lg_n;
        ctx_q.shard_bytes <= fields_q.shard_bytes;
        ctx_q.ptr_list_addr <= fields_q.ptr_list_addr;
        ctx_q.status_addr <= fields_q.status_addr;
        ctx_q.delta_addr <= fields_q.delta_addr;
        ctx_q.delta_index <= fields_q.delta_index;
        last_chunk_q <= n_minus_one >> lg_t;
        lg_tile_q <= lg_tile;
        last_tile_q <= symbols_minus_one >> lg_tile;
        last_width_q <= ColWidth'((symbols_minus_one & tile_mask) + TileWidth'(1));
      end
    end
  end

  assign done_o = done_q;
  assign invalid_o = invalid_q;
  assign ctx_o = ctx_q;
  assign status_en_o = fields_q.flags[ev_pkg::DescFlagStatusEn];
  assign tag_o = fields_q.tag;
  assign job_queue_o = fields_q.job_queue;
  assign ring_index_o = fields_q.ring_index;
  assign last_chunk_o = last_chunk_q;
  assign lg_tile_o = lg_tile_q;
  assign last_tile_o = last_tile_q;
  assign last_width_o = last_width_q;
  assign solve_limit_o = fields_q.solve_limit;

  // Assertions
`ifndef SYNTHESIS
  // The gated clock may stop for the whole of a reset, so an attempt that spans a reset
  // would end at the first edge after it, where nothing of the old state is left to check
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settled_q <= 1'b0;
    else settled_q <= 1'b1;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i |=> !settled_q || !job_valid_i)
  else $error("ev_seq_decode: two jobs in consecutive cycles");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_q && !invalid_q |-> last_width_q != '0)
  else $error("ev_seq_decode: empty last tile of a valid job");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_q && !invalid_q |-> (ctx_q.n >= (IndexWidth'(2) << ctx_q.lg_t)))
  else $error("ev_seq_decode: valid job with k below T");
`endif

endmodule
