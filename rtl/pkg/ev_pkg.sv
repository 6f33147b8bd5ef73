// Shared definitions of the Eaves-RS engine
package ev_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned sym_width;       // m, bits per symbol
    int unsigned field_poly;      // field polynomial, x^m term included
    int unsigned lanes;           // butterfly lanes
    int unsigned lg_n_max;        // largest lg N
    int unsigned half_symbols;    // symbols per scratchpad half
    int unsigned pbuf_symbols;    // symbols in the parity buffer
    int unsigned axi_addr_width;
    int unsigned axi_data_width;
    int unsigned axi_id_width;
    int unsigned max_reads;       // AXI reads in flight
    int unsigned max_writes;      // AXI writes in flight
    int unsigned num_queues;
    int unsigned kes_max_t;       // largest n - k that REPAIR solves
  } ev_cfg_t;

  localparam ev_cfg_t EvCfgDefault = '{
      sym_width: 16,
      field_poly: 32'h1002D,
      lanes: 16,
      lg_n_max: 12,
      half_symbols: 131072,
      pbuf_symbols: 65536,
      axi_addr_width: 64,
      axi_data_width: 512,
      axi_id_width: 6,
      max_reads: 64,
      max_writes: 32,
      num_queues: 8,
      kes_max_t: 256
  };

  // Reduced layout build: 4 lanes, n up to 256, small halves
  localparam ev_cfg_t EvCfgLayout = '{
      sym_width: 16,
      field_poly: 32'h1002D,
      lanes: 4,
      lg_n_max: 8,
      half_symbols: 4096,
      pbuf_symbols: 2048,
      axi_addr_width: 64,
      axi_data_width: 512,
      axi_id_width: 6,
      max_reads: 64,
      max_writes: 32,
      num_queues: 8,
      kes_max_t: 256
  };

  localparam int unsigned GfPolyM8 = 32'h11D;
  localparam int unsigned GfPolyM16 = 32'h1002D;

  // Pipeline latencies of the scratchpad and factor generator
  localparam int unsigned SpadReadLatency = 3;  // array or parity-buffer read to data
  localparam int unsigned SpadWriteLatency = 1;  // write to the first read that sees it
  localparam int unsigned TwidLatency = 2;  // group point to factors
  localparam int unsigned FixLatency = 4;  // ev_fix on the scratchpad request path
  localparam int unsigned BufReqLatency = 1;  // request register in front of a buffer-port store
  localparam int unsigned BufRspLatency = 1;  // answer register of the buffer port in ev_seq

  // Fixed geometry
  localparam int unsigned AccessSlots = 8;  // rows (or row, column-block pairs) per array access
  localparam int unsigned GroupFactors = 7;  // butterfly factors of a three-layer group
  localparam int unsigned MaxPassLayers = 3;
  localparam int unsigned NumQueues = 8;
  localparam int unsigned DescBytes = 64;
  localparam int unsigned CplBytes = 16;
  localparam int unsigned MaxShards = 4096;
  localparam int unsigned MaxShardBytes = 1 << 20;
  localparam int unsigned ShardIndexWidth = 16;
  localparam int unsigned RingIndexWidth = 16;
  localparam int unsigned ShardBytesWidth = 32;
  localparam int unsigned TagWidth = 32;
  localparam int unsigned HostAddrWidth = 64;

  // Derived sizes
  function automatic int unsigned cfg_lg_lanes(ev_cfg_t cfg);
    return $clog2(cfg.lanes);
  endfunction

  // Columns in one slot of an array access (c = lg(lanes / 4) column bits)
  function automatic int unsigned cfg_slot_cols(ev_cfg_t cfg);
    return cfg.lanes / 4;
  endfunction

  function automatic int unsigned cfg_banks(ev_cfg_t cfg);
    return 2 * cfg.lanes;
  endfunction

  function automatic int unsigned cfg_beat_syms(ev_cfg_t cfg);
    return cfg.axi_data_width / cfg.sym_width;
  endfunction

  function automatic int unsigned cfg_row_width(ev_cfg_t cfg);
    return cfg.lg_n_max;
  endfunction

  // Column index within a half: the narrowest tile has half_symbols / 2^lg_n_max
  // columns, an ENCODE chunk with n - k = 1 has pbuf_symbols columns
  function automatic int unsigned cfg_col_width(ev_cfg_t cfg);
    return $clog2(cfg.half_symbols);
  endfunction

  function automatic int unsigned cfg_bank_words(ev_cfg_t cfg);
    return cfg.half_symbols / (2 * cfg.lanes);
  endfunction

  // A tile is at least one bank row wide, or the bank word address aliases. A decode
  // tile keeps S (up to N / 2 rows of the tile's width) in the parity buffer, so the
  // buffer holds at least half of a half.
  function automatic bit cfg_legal(ev_cfg_t cfg);
    return (cfg.sym_width == 8 || cfg.sym_width == 16) &&
        (cfg.lanes == 4 || cfg.lanes == 8 || cfg.lanes == 16 || cfg.lanes == 32) &&
        (cfg.lg_n_max >= 2) && (cfg.lg_n_max <= cfg.sym_width - 1) &&
        (cfg.half_symbols >= (2 * cfg.lanes) << cfg.lg_n_max) &&
        (cfg.pbuf_symbols <= cfg.half_symbols) &&
        (cfg.pbuf_symbols >= cfg.half_symbols / 2) &&
        (cfg.pbuf_symbols >= (2 * cfg.lanes) << (cfg.lg_n_max - 1)) &&
        (cfg.kes_max_t >= 1) && (cfg.kes_max_t <= 256) &&
        ((cfg.kes_max_t & (cfg.kes_max_t - 1)) == 0) &&
        (cfg.axi_data_width == 512) && (cfg.num_queues == NumQueues) &&
        (cfg.max_reads >= 2) && (cfg.max_reads <= (1 << cfg.axi_id_width)) &&
        (cfg.max_writes >= 2) && (cfg.max_writes <= (1 << cfg.axi_id_width));
  endfunction

  // Bank map
  // Bit q of fold3 is the XOR of the row bits whose index is q modulo 3.
  function automatic logic [2:0] fold3(logic [15:0] row);
    logic [2:0] folded;
    folded = '0;
    for (int unsigned bit_index = 0; bit_index < 16; bit_index++) begin
      folded[bit_index%3] ^= row[bit_index];
    end
    return folded;
  endfunction

  // Bank of (row, column) with c = lg(lanes / 4): the low c bits are column
  // bits c-1:0, the top three are column bits c+2:c XORed with fold3(row).
  function automatic logic [5:0] bank_of(int unsigned lanes, logic [15:0] row, logic [23:0] col);
    int unsigned col_bits;
    logic [5:0] bank;
    col_bits = $clog2(lanes / 4);
    bank = '0;
    for (int unsigned bit_index = 0; bit_index < col_bits; bit_index++) begin
      bank[bit_index] = col[bit_index];
    end
    for (int unsigned bit_index = 0; bit_index < 3; bit_index++) begin
      bank[col_bits+bit_index] = col[col_bits+bit_index] ^ fold3(row)[bit_index];
    end
    return bank;
  endfunction

  // Word within the bank: the linear symbol index without its low lg(2 * lanes) bits
  function automatic logic [23:0] bank_word_of(int unsigned lanes, int unsigned lg_cols,
                                               logic [15:0] row, logic [23:0] col);
    logic [39:0] linear;
    linear = (40'(row) << lg_cols) | 40'(col);
    return 24'(linear >> $clog2(2 * lanes));
  endfunction

  // Host-visible layouts
  typedef enum logic [7:0] {
    OpEncode  = 8'd1,
    OpDelta   = 8'd2,
    OpVerify  = 8'd3,
    OpRecover = 8'd4,
    OpRepair  = 8'd5
  } opcode_e;

  typedef enum logic [7:0] {
    CplOk         = 8'd0,
    CplInvalid    = 8'd1,
    CplReadError  = 8'd2,
    CplWriteError = 8'd3,
    CplAborted    = 8'd4,
    CplFailed     = 8'd5,
    CplFetchError = 8'd6,
    CplMismatch   = 8'd7
  } cpl_status_e;

  typedef enum logic [7:0] {
    ShardOk          = 8'd0,
    ShardErased      = 8'd1,
    ShardLocated     = 8'd2,
    ShardReadError   = 8'd3,
    ShardWriteError  = 8'd4,
    ShardUnrecovered = 8'd5
  } shard_status_e;

  localparam int unsigned DescFlagStatusEn = 0;
  localparam int unsigned CplFlagDataWritten = 0;
  localparam int unsigned CplFlagUnlocated = 1;
  localparam int unsigned CplFlagPhase = 7;
  localparam logic [ShardIndexWidth-1:0] NoShard = 16'hFFFF;
  localparam logic [ShardIndexWidth-1:0] PtrListError = 16'hFFFE;  // read error on the pointer list
  localparam logic [ShardIndexWidth-1:0] DeltaDataError = 16'hFFFD;  // read error on DELTA new data

  // Descriptor, 64 bytes, byte 0 in bits 7:0
  typedef struct packed {
    logic [191:0]                reserved;       // 0x28
    logic [HostAddrWidth-1:0]    delta_addr;     // 0x20
    logic [HostAddrWidth-1:0]    status_addr;    // 0x18
    logic [HostAddrWidth-1:0]    ptr_list_addr;  // 0x10
    logic [ShardBytesWidth-1:0]  shard_bytes;    // 0x0C
    logic [TagWidth-1:0]         tag;            // 0x08
    logic [ShardIndexWidth-1:0]  delta_index;    // 0x06
    logic [ShardIndexWidth-1:0]  n;              // 0x04
    logic [7:0]                  solve_limit;    // 0x03
    logic [7:0]                  flags;          // 0x02
    logic [7:0]                  lg_t;           // 0x01
    logic [7:0]                  opcode;         // 0x00
  } desc_t;

  // Completion record, 16 bytes
  typedef struct packed {
    logic [15:0]                reserved;      // 0x0E
    logic [7:0]                 flags;         // 0x0D
    logic [7:0]                 solves;        // 0x0C
    logic [ShardIndexWidth-1:0] error_index;   // 0x0A
    logic [ShardIndexWidth-1:0] bad_count;     // 0x08
    logic [7:0]                 status;        // 0x07
    logic [7:0]                 queue;         // 0x06
    logic [RingIndexWidth-1:0]  ring_index;    // 0x04
    logic [TagWidth-1:0]        tag;           // 0x00
  } cpl_t;

  // AXI4 manager port: 64-bit address, 512-bit data, 6-bit ID
  localparam int unsigned AxiAddrWidth = 64;
  localparam int unsigned AxiDataWidth = 512;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 6;
  localparam int unsigned AxiBeatBytes = AxiDataWidth / 8;
  localparam int unsigned AxiMaxBurst = 256;
  localparam int unsigned AxiPageBytes = 4096;

  typedef enum logic [1:0] {
    AxiRespOkay   = 2'b00,
    AxiRespExokay = 2'b01,
    AxiRespSlverr = 2'b10,
    AxiRespDecerr = 2'b11
  } axi_resp_e;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize64B = 3'd6;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic                    lock;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
    logic [3:0]              region;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   ar_ready;
    logic   w_ready;
    logic   b_valid;
    axi_b_t b;
    logic   r_valid;
    axi_r_t r;
  } axi_rsp_t;

  // AXI4-Lite subordinate port: 32-bit address and data
  localparam int unsigned AxilAddrWidth = 32;
  localparam int unsigned AxilDataWidth = 32;

  typedef struct packed {
    logic [AxilAddrWidth-1:0] addr;
    logic [2:0]               prot;
  } axil_ax_t;

  typedef struct packed {
    logic [AxilDataWidth-1:0]   data;
    logic [AxilDataWidth/8-1:0] strb;
  } axil_w_t;

  typedef struct packed {
    logic [AxilDataWidth-1:0] data;
    logic [1:0]               resp;
  } axil_r_t;

  typedef struct packed {
    axil_ax_t aw;
    logic     aw_valid;
    axil_w_t  w;
    logic     w_valid;
    logic     b_ready;
    axil_ax_t ar;
    logic     ar_valid;
    logic     r_ready;
  } axil_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    logic [1:0] b_resp;
    logic       b_valid;
    logic       ar_ready;
    axil_r_t    r;
    logic       r_valid;
  } axil_rsp_t;

  // Job dispatch and end (ev_csr and ev_seq)
  localparam int unsigned QueueWidth = $clog2(NumQueues);

  typedef struct packed {
    desc_t                     desc;
    logic [QueueWidth-1:0]     queue;
    logic [RingIndexWidth-1:0] ring_index;
  } job_t;

  typedef struct packed {
    logic [QueueWidth-1:0]      queue;
    logic [RingIndexWidth-1:0]  ring_index;
    logic [TagWidth-1:0]        tag;
    cpl_status_e                status;
    logic [ShardIndexWidth-1:0] bad_count;
    logic [ShardIndexWidth-1:0] error_index;
    logic [7:0]                 solves;
    logic                       data_written;
    logic                       unlocated;
    logic                       status_write_error;  // status array write got SLVERR or DECERR
  } job_end_t;

  // Descriptor fetch (ev_csr and ev_rdma), one 64-byte read
  typedef struct packed {
    logic [QueueWidth-1:0]     queue;
    logic [RingIndexWidth-1:0] ring_index;
    logic [HostAddrWidth-1:0]  addr;
  } desc_fetch_req_t;

  typedef struct packed {
    logic [QueueWidth-1:0]     queue;
    logic [RingIndexWidth-1:0] ring_index;
    desc_t                     desc;
    logic                      error;
  } desc_fetch_rsp_t;

  // Completion record write (ev_csr and ev_wdma)
  typedef struct packed {
    logic [HostAddrWidth-1:0] addr;
    cpl_t                     record;
  } cpl_write_req_t;

  typedef struct packed {logic error;} cpl_write_rsp_t;

  // Job context, broadcast by ev_seq at job start
  typedef struct packed {
    opcode_e                    opcode;
    logic [ShardIndexWidth-1:0] n;
    logic [3:0]                 lg_t;
    logic [3:0]                 lg_n;   // lg N, N the smallest power of two >= n
    logic [ShardBytesWidth-1:0] shard_bytes;
    logic [HostAddrWidth-1:0]   ptr_list_addr;
    logic [HostAddrWidth-1:0]   status_addr;
    logic [HostAddrWidth-1:0]   delta_addr;
    logic [ShardIndexWidth-1:0] delta_index;
  } job_ctx_t;

  // Pointer table lookup (ev_wdma and ev_rdma)
  typedef struct packed {logic [ShardIndexWidth-1:0] list_index;} ptr_lookup_req_t;

  typedef struct packed {
    logic [HostAddrWidth-1:0] addr;    // bit 0 cleared
    logic                     erased;
  } ptr_lookup_rsp_t;

  // Transform pass (ev_seq to ev_xform)
  typedef enum logic [1:0] {
    XfForward = 2'd0,
    XfInverse = 2'd1,
    XfXor     = 2'd2,
    XfScale   = 2'd3
  } xf_mode_e;

  typedef enum logic [0:0] {
    XfSrcSpad = 1'b0,
    XfSrcPbuf = 1'b1
  } xf_src_e;

  typedef enum logic [1:0] {
    XfDstSpad       = 2'd0,  // in place in the source half
    XfDstPbuf       = 2'd1,
    XfDstPbufAccum  = 2'd2,  // parity buffer plus result
    XfDstWrite      = 2'd3   // row beats toward ev_wdma
  } xf_dst_e;

  // Load command (ev_seq to ev_rdma)
  typedef enum logic [1:0] {
    LoadRows     = 2'd0,  // shard rows into a scratchpad half
    LoadPointers = 2'd1,  // shard-pointer list into the pointer table
    LoadDelta    = 2'd2   // DELTA new-data row into a scratchpad half
  } load_kind_e;

  // Write command (ev_seq to ev_wdma)
  typedef enum logic [1:0] {
    WriteRows     = 2'd0,  // row beats from ev_xform or a scratchpad half
    WriteZeroRows = 2'd1,  // zero rows (ENCODE tile with every chunk skipped)
    WriteStatus   = 2'd2   // status array
  } write_kind_e;

  typedef enum logic [0:0] {
    WriteSrcXform = 1'b0,
    WriteSrcSpad  = 1'b1
  } write_src_e;

  // Store behind ev_xform's buffer port during a pass
  typedef enum logic [1:0] {
    BufParity  = 2'd0,  // parity buffer in ev_seq
    BufLocator = 2'd1,  // ev_loc's working store
    BufSolver  = 2'd2   // ev_kes's polynomial store
  } xf_buffer_e;

  // Owner of the pass port while a decode job runs
  typedef enum logic [1:0] {
    PassOwnerSeq = 2'd0,
    PassOwnerLoc = 2'd1,
    PassOwnerKes = 2'd2
  } pass_owner_e;

  // ev_loc operations
  typedef enum logic [1:0] {
    LocBuild = 2'd0,  // erasure locator of B, coset values and Forney factors
    LocRoots = 2'd1,  // roots of the error locator streamed from ev_kes
    LocDelta = 2'd2   // g_j of the DELTA position into the scale table
  } loc_op_e;

  // ev_fix modes, held by ev_seq for the whole of a pass
  typedef enum logic [1:0] {
    FixOff    = 2'd0,  // array requests pass unchanged
    FixCheck  = 2'd1,  // Omega check on the buffer-port writes of the pass
    FixForney = 2'd2   // scratchpad writes of rows in B scaled by their Forney factors
  } fix_mode_e;

  // Clock enables driven by ev_pwr, one per datapath unit
  typedef enum int unsigned {
    GateRdma  = 0,
    GateWdma  = 1,
    GateSpad  = 2,
    GateTwid  = 3,
    GateXform = 4,
    GateSeq   = 5,
    GateLoc   = 6,
    GateKes   = 7,
    GateFix   = 8
  } gate_e;

  localparam int unsigned NumGates = 9;

endpackage
