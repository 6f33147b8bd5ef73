// Working store of ev_loc: four bank arrays, so that a step can read one tile and write two
// others in the same cycle. A tile is either wide, addressed by the bank array's own map with
// its tile width, or narrow, one column block of rows packed eight to a bank-array row. The
// pass port is translated for the tile that the running pass names: for a narrow tile only the
// slots in column block 0 reach the banks, and the others read as zero.

module ev_loc_store #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter int unsigned Symbols = 4096,
    parameter type arr_req_t = logic,
    parameter type arr_rsp_t = logic,
    parameter type acc_t = logic,
    localparam int unsigned Ports = 3,
    localparam int unsigned Arrays = 4
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Pass port, routed to one array while a pass runs
    input  logic           pass_active_i,
    input  logic     [1:0] pass_array_i,
    input  logic           pass_narrow_i,
    input  logic           buf_req_valid_i,
    input  arr_req_t       buf_req_i,
    output arr_rsp_t       buf_rsp_o,

    // Own accesses: port 0 reads or writes, ports 1 and 2 write, each to its own array
    input  logic     [Ports-1:0] acc_valid_i,
    input  acc_t     [Ports-1:0] acc_i,
    output arr_rsp_t             acc_rsp_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned SlotCols = Lanes / 4;
  localparam int unsigned ColBits = $clog2(SlotCols);
  localparam int unsigned Banks = 2 * Lanes;
  localparam int unsigned Slots = ev_pkg::AccessSlots;
  localparam int unsigned Latency = ev_pkg::SpadReadLatency;
  localparam int unsigned RowWidth = Cfg.lg_n_max;
  localparam int unsigned ColWidth = $clog2(Cfg.half_symbols);

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [ColWidth-1:0] col_t;

  // Pass requests on a narrow tile: row i, column block 0 goes to bank-array row i / 8,
  // slot position i mod 8, which keeps the bank key of every slot
  function automatic arr_req_t narrow_of(arr_req_t request);
    arr_req_t narrow;
    narrow = request;
    narrow.lg_cols = 4'(ColBits + 3);
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      narrow.slot_en[slot] = request.slot_en[slot] && ((request.col[slot] >> ColBits) == '0);
      narrow.row[slot] = row_t'(request.row[slot] >> 3);
      narrow.col[slot] = col_t'(request.row[slot][2:0]) << ColBits;
    end
    return narrow;
  endfunction

  // Own accesses: eight rows of one column block. The array and write enables are used by
  // the caller, and the block index is narrower than the field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic arr_req_t own_of(acc_t access);
    arr_req_t request;
    request = '0;
    request.write = access.write;
    request.slot_en = '1;
    request.wdata = access.wdata;
    if (access.narrow) begin
      request.lg_cols = 4'(ColBits + 3);
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        request.row[slot] = row_t'(access.group);
        request.col[slot] = col_t'(slot) << ColBits;
      end
    end else begin
      request.lg_cols = access.lg_cols;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        request.row[slot] = row_t'({access.group, 3'(slot)});
        request.col[slot] = col_t'(access.block) << ColBits;
      end
    end
    return request;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Request of each array
  arr_req_t pass_request;
  logic [Arrays-1:0] array_valid;
  arr_req_t [Arrays-1:0] array_req;
  logic [Arrays-1:0][Banks-1:0] array_sym_en;
  arr_rsp_t [Arrays-1:0] array_rsp;

  assign pass_request = pass_narrow_i ? narrow_of(buf_req_i) : buf_req_i;

  arr_req_t [Ports-1:0] own_req;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) own_req[port] = own_of(acc_i[port]);
  end

  always_comb begin
    for (int unsigned array = 0; array < Arrays; array++) begin
      array_valid[array] = 1'b0;
      array_req[array] = own_req[0];
      array_sym_en[array] = '1;
      if (pass_active_i && pass_array_i == 2'(array)) begin
        array_valid[array] = buf_req_valid_i;
        array_req[array]   = pass_request;
      end else begin
        for (int port = Ports - 1; port >= 0; port--) begin
          if (acc_valid_i[port] && acc_i[port].array == 2'(array)) begin
            array_valid[array] = 1'b1;
            array_req[array]   = own_req[port];
            if (acc_i[port].write) array_sym_en[array] = acc_i[port].sym_en;
          end
        end
      end
    end
  end

  for (genvar array = 0; array < Arrays; array++) begin : g_array
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] count_reads;
    /* verilator lint_on UNUSEDSIGNAL */
    ev_bank_array #(
        .Cfg(Cfg),
        .Symbols(Symbols),
        .arr_req_t(arr_req_t),
        .arr_rsp_t(arr_rsp_t)
    ) u_array (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_valid_i(array_valid[array]),
        .req_i(array_req[array]),
        .sym_en_i(array_sym_en[array]),
        .rsp_o(array_rsp[array]),
        .count_reads_o(count_reads)
    );
  end

  // Read data: the array and the slots that were read, Latency cycles back
  logic [Latency-1:0][1:0] pass_array_q;
  logic [Latency-1:0][Slots-1:0] pass_slots_q;
  logic [Latency-1:0][1:0] own_array_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_array_q <= '0;
      pass_slots_q <= '0;
      own_array_q  <= '0;
    end else begin
      pass_array_q[0] <= pass_array_i;
      pass_slots_q[0] <= pass_request.slot_en;
      own_array_q[0]  <= acc_i[0].array;
      for (int unsigned stage = 1; stage < Latency; stage++) begin
        pass_array_q[stage] <= pass_array_q[stage-1];
        pass_slots_q[stage] <= pass_slots_q[stage-1];
        own_array_q[stage]  <= own_array_q[stage-1];
      end
    end
  end

  always_comb begin
    buf_rsp_o = array_rsp[pass_array_q[Latency-1]];
    for (int unsigned symbol = 0; symbol < Banks; symbol++) begin
      if (!pass_slots_q[Latency-1][symbol/SlotCols]) buf_rsp_o.rdata[symbol] = '0;
    end
    acc_rsp_o = array_rsp[own_array_q[Latency-1]];
  end

  // Assertions
`ifndef SYNTHESIS
  logic own_distinct;

  always_comb begin
    own_distinct = 1'b1;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned other = port + 1; other < Ports; other++) begin
        if (acc_valid_i[port] && acc_valid_i[other] && acc_i[port].array == acc_i[other].array)
          own_distinct = 1'b0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) own_distinct)
  else $error("ev_loc_store: two own accesses to one array in a cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pass_active_i && |acc_valid_i))
  else $error("ev_loc_store: own access while a pass runs");
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_req_valid_i |-> pass_active_i)
  else $error("ev_loc_store: buffer-port access without a pass of ev_loc");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |acc_valid_i[Ports-1:1] |-> (acc_i[1].write || !acc_valid_i[1]) &&
      (acc_i[2].write || !acc_valid_i[2]))
  else $error("ev_loc_store: read on a write-only port");
`endif

endmodule
