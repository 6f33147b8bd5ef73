// Coefficient streams of the solver: r_0 into a store column, eight coefficients per write,
// with its degree taken from the nonzero coefficients as they are written; and the error
// locator out of a store column, one access per eight coefficients. A peek reads a single
// coefficient of a column through the same read path.

module ev_kes_io #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type arr_req_t = logic,
    parameter type arr_rsp_t = logic,
    localparam int unsigned SymWidth = Cfg.sym_width,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned Banks = 2 * Cfg.lanes,
    localparam int unsigned ColIndexWidth = $clog2(Banks)
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                     col_valid_i,
    input logic [ColIndexWidth-1:0] col_i,

    // Load of r_0
    input  logic                load_i,
    input  logic [  RowWidth:0] load_limit_i,
    input  logic                coef_valid_i,
    output logic                coef_ready_o,
    input  logic [SymWidth-1:0] coef_i,
    input  logic                coef_last_i,
    input  logic                drop_i,
    output logic                load_done_o,
    output logic                load_degree_valid_o,
    output logic [RowWidth-1:0] load_degree_o,
    output logic [SymWidth-1:0] load_lead_o,

    // Stream of the locator, rows 0 to stream_last_i
    input  logic                stream_i,
    input  logic [RowWidth-1:0] stream_last_i,
    output logic                loc_coef_valid_o,
    input  logic                loc_coef_ready_i,
    output logic [SymWidth-1:0] loc_coef_o,
    output logic                loc_coef_last_o,
    output logic                stream_done_o,

    // Single coefficient of the column
    input  logic                peek_i,
    input  logic [RowWidth-1:0] peek_row_i,
    output logic                peek_done_o,
    output logic [SymWidth-1:0] peek_value_o,
    output logic                busy_o,

    output logic                 req_valid_o,
    output arr_req_t             req_o,
    output logic     [Banks-1:0] sym_en_o,
    input  arr_rsp_t             rsp_i
);

  localparam int unsigned Slots = ev_pkg::AccessSlots;
  localparam int unsigned SlotCols = Cfg.lanes / 4;
  localparam int unsigned ColBits = $clog2(SlotCols);
  localparam int unsigned ColWidth = $clog2(Cfg.half_symbols);
  localparam int unsigned LgCols = $clog2(Banks);
  localparam int unsigned ReadWait = ev_pkg::SpadReadLatency + 1;

  typedef logic [SymWidth-1:0] sym_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [ColWidth-1:0] col_t;
  typedef sym_t [Slots-1:0] slot_syms_t;

  logic [ColIndexWidth-1:0] col_q;

  always_ff @(posedge clk_i) begin
    if (col_valid_i) col_q <= col_i;
  end

  function automatic int unsigned offset_of();
    return int'(col_q) & (SlotCols - 1);
  endfunction

  function automatic arr_req_t access_of(logic write, row_t group_row, slot_syms_t data);
    arr_req_t request;
    request = '0;
    request.write = write;
    request.lg_cols = 4'(LgCols);
    request.slot_en = '1;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      request.row[slot] = group_row | row_t'(slot);
      request.col[slot] = col_t'((int'(col_q) >> ColBits) << ColBits);
      for (int unsigned offset = 0; offset < SlotCols; offset++) begin
        request.wdata[slot*SlotCols+offset] = (offset == offset_of()) ? data[slot] : '0;
      end
    end
    return request;
  endfunction

  function automatic logic [Banks-1:0] enables_of();
    logic [Banks-1:0] enables;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned offset = 0; offset < SlotCols; offset++) begin
        enables[slot*SlotCols+offset] = (offset == offset_of());
      end
    end
    return enables;
  endfunction

  // Load: gather eight coefficients, write them as one group
  logic loading_q;
  logic [RowWidth:0] load_index_q;
  logic [RowWidth:0] load_limit_q;
  slot_syms_t gather_q;
  slot_syms_t gather_next;
  logic coef_take;
  logic flush;
  logic load_done_q;

  // After a stop the rest of the column is taken and dropped
  assign coef_ready_o = loading_q || drop_i;
  assign coef_take = coef_valid_i && loading_q;
  assign flush = coef_take && (load_index_q[2:0] == 3'd7 || coef_last_i);

  always_comb begin
    gather_next = gather_q;
    gather_next[load_index_q[2:0]] = coef_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loading_q <= 1'b0;
      load_done_q <= 1'b0;
      load_degree_valid_o <= 1'b0;
    end else begin
      load_done_q <= coef_take && coef_last_i;
      if (load_i) begin
        loading_q <= 1'b1;
        load_degree_valid_o <= 1'b0;
      end else if (coef_take && coef_last_i) begin
        loading_q <= 1'b0;
      end
      if (coef_take && coef_i != '0) load_degree_valid_o <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      load_index_q <= '0;
      load_limit_q <= load_limit_i;
      gather_q <= '0;
    end else if (coef_take) begin
      load_index_q <= load_index_q + 1'b1;
      gather_q <= flush ? '0 : gather_next;
    end
    if (coef_take && coef_i != '0) begin
      load_degree_o <= row_t'(load_index_q);
      load_lead_o   <= coef_i;
    end
  end

  assign load_done_o = load_done_q;

  // Stream: read a group, wait for its data, send its coefficients
  typedef enum logic [1:0] {
    StreamIdle,
    StreamRead,
    StreamWait,
    StreamSend
  } stream_state_e;

  stream_state_e stream_state_q;
  row_t stream_row_q;
  row_t stream_last_q;
  logic [2:0] wait_q;
  slot_syms_t out_q;
  logic send_last;
  logic stream_done_q;
  logic peek_q;
  logic peek_done_q;

  assign send_last = (stream_row_q == stream_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_state_q <= StreamIdle;
      stream_done_q  <= 1'b0;
      peek_done_q    <= 1'b0;
    end else begin
      stream_done_q <= 1'b0;
      peek_done_q   <= 1'b0;
      case (stream_state_q)
        StreamIdle: if (stream_i || peek_i) stream_state_q <= StreamRead;
        StreamRead: stream_state_q <= StreamWait;
        StreamWait: begin
          if (wait_q == 3'(ReadWait - 1)) begin
            stream_state_q <= peek_q ? StreamIdle : StreamSend;
            peek_done_q <= peek_q;
          end
        end
        default: begin
          if (loc_coef_ready_i) begin
            if (send_last) begin
              stream_state_q <= StreamIdle;
              stream_done_q  <= 1'b1;
            end else if (stream_row_q[2:0] == 3'd7) begin
              stream_state_q <= StreamRead;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (stream_state_q == StreamIdle && stream_i) begin
      stream_row_q <= '0;
      stream_last_q <= stream_last_i;
      peek_q <= 1'b0;
    end else if (stream_state_q == StreamIdle && peek_i) begin
      stream_row_q <= peek_row_i;
      peek_q <= 1'b1;
    end
    if (stream_state_q == StreamRead) wait_q <= '0;
    else if (stream_state_q == StreamWait) wait_q <= wait_q + 3'd1;
    if (stream_state_q == StreamWait && wait_q == 3'(ReadWait - 1)) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        out_q[slot] <= rsp_i.rdata[slot*SlotCols+offset_of()];
      end
    end
    if (stream_state_q == StreamSend && loc_coef_ready_i) stream_row_q <= stream_row_q + 1'b1;
  end

  assign loc_coef_valid_o = (stream_state_q == StreamSend);
  assign loc_coef_o = out_q[stream_row_q[2:0]];
  assign loc_coef_last_o = send_last;
  assign stream_done_o = stream_done_q;
  assign peek_done_o = peek_done_q;
  assign peek_value_o = out_q[stream_row_q[2:0]];
  assign busy_o = (stream_state_q != StreamIdle) || loading_q;

  // Requests, registered
  logic req_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) req_valid_q <= 1'b0;
    else req_valid_q <= flush || (stream_state_q == StreamRead);
  end

  always_ff @(posedge clk_i) begin
    if (flush) begin
      req_o <= access_of(1'b1, row_t'({load_index_q[RowWidth:3], 3'b000}), gather_next);
      sym_en_o <= enables_of();
    end else if (stream_state_q == StreamRead) begin
      req_o <= access_of(1'b0, {stream_row_q[RowWidth-1:3], 3'b000}, '0);
      sym_en_o <= enables_of();
    end
  end

  assign req_valid_o = req_valid_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coef_valid_i && !coef_ready_o |=> coef_valid_i && $stable(
      coef_i
  ) && $stable(
      coef_last_i
  ))
  else $error("ev_kes_io: coefficient input dropped or changed before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   loc_coef_valid_o && !loc_coef_ready_i |=> loc_coef_valid_o &&
                   $stable(
      loc_coef_o
  ) && $stable(
      loc_coef_last_o
  ))
  else $error("ev_kes_io: locator output dropped or changed before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) coef_take |-> load_index_q < load_limit_q)
  else $error("ev_kes_io: more coefficients than n - k");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(flush && stream_state_q == StreamRead))
  else $error("ev_kes_io: load and stream at once");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (stream_i || peek_i) |-> stream_state_q == StreamIdle && !(stream_i && peek_i))
  else $error("ev_kes_io: stream or peek while the read path is busy");
`endif

endmodule
