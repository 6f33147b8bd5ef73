// Column streamer: sends one column of the parity buffer, rows base to base + count - 1, to
// ev_kes one coefficient per handshake. Eight rows of one column sit in eight different bank
// groups, so each read access fetches eight coefficients, and the next access is issued
// only when the eight have been taken.

module ev_seq_coef #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type arr_req_t = logic,
    parameter type arr_rsp_t = logic,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned ColWidth = $clog2(Cfg.half_symbols),
    localparam int unsigned SymWidth = Cfg.sym_width
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Column request
    input  logic                start_i,
    input  logic [RowWidth-1:0] base_i,
    input  logic [  RowWidth:0] count_i,
    input  logic [ColWidth-1:0] col_i,
    input  logic [         3:0] lg_cols_i,
    output logic                busy_o,

    // Parity buffer reads
    output logic     req_valid_o,
    output arr_req_t req_o,
    input  arr_rsp_t rsp_i,

    // Coefficients toward ev_kes
    output logic                coef_valid_o,
    input  logic                coef_ready_i,
    output logic [SymWidth-1:0] coef_o,
    output logic                coef_last_o
);

  localparam int unsigned Slots = ev_pkg::AccessSlots;
  localparam int unsigned SlotCols = Cfg.lanes / 4;
  localparam int unsigned ColBits = $clog2(SlotCols);
  localparam int unsigned ReadLatency = ev_pkg::SpadReadLatency;
  localparam int unsigned SlotIndexWidth = $clog2(Slots);

  typedef enum logic [1:0] {
    StIdle,
    StRead,
    StWait,
    StSend
  } state_e;

  state_e state_q;
  logic [RowWidth-1:0] row_q;
  logic [RowWidth:0] left_q;
  logic [ColWidth-1:0] col_q;
  logic [3:0] lg_cols_q;
  logic [ReadLatency-1:0] wait_q;
  logic [Slots-1:0][SymWidth-1:0] coefs_q;
  logic [SlotIndexWidth-1:0] slot_q;
  logic [SlotIndexWidth:0] slots_q;

  logic handshake;
  logic [SlotIndexWidth:0] slots_now;

  assign handshake = coef_valid_o && coef_ready_i;
  assign slots_now = (left_q >= (RowWidth + 1)'(Slots)) ? (SlotIndexWidth + 1)'(Slots) :
      (SlotIndexWidth + 1)'(left_q);

  // Read access: slot s reads row row_q + s at the slot column that holds col_q
  always_comb begin
    req_o = '0;
    req_o.write = 1'b0;
    req_o.lg_cols = lg_cols_q;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      req_o.slot_en[slot] = (slot < slots_now);
      req_o.row[slot] = row_q | RowWidth'(slot);
      req_o.col[slot] = (col_q >> ColBits) << ColBits;
    end
  end

  assign req_valid_o = (state_q == StRead);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      row_q <= '0;
      left_q <= '0;
      col_q <= '0;
      lg_cols_q <= '0;
      wait_q <= '0;
      slot_q <= '0;
      slots_q <= '0;
    end else begin
      wait_q <= {wait_q[ReadLatency-2:0], req_valid_o};
      case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q <= StRead;
            row_q <= base_i;
            left_q <= count_i;
            col_q <= col_i;
            lg_cols_q <= lg_cols_i;
          end
        end
        StRead: begin
          state_q <= StWait;
          slots_q <= slots_now;
          slot_q  <= '0;
        end
        StWait:  if (wait_q[ReadLatency-1]) state_q <= StSend;
        StSend: begin
          if (handshake) begin
            left_q <= left_q - (RowWidth + 1)'(1);
            if ((SlotIndexWidth + 1)'(slot_q) + (SlotIndexWidth + 1)'(1) == slots_q) begin
              row_q   <= row_q + RowWidth'(Slots);
              state_q <= (left_q == (RowWidth + 1)'(1)) ? StIdle : StRead;
            end else begin
              slot_q <= slot_q + SlotIndexWidth'(1);
            end
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // Read data of the column, captured when it arrives
  always_ff @(posedge clk_i) begin
    if (wait_q[ReadLatency-1]) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        coefs_q[slot] <= rsp_i.rdata[slot*SlotCols+(int'(col_q)&(SlotCols-1))];
      end
    end
  end

  assign coef_valid_o = (state_q == StSend);
  assign coef_o = coefs_q[slot_q];
  assign coef_last_o = (left_q == (RowWidth + 1)'(1));
  assign busy_o = (state_q != StIdle);

  // Assertions
`ifndef SYNTHESIS
  // The gated clock may stop for the whole of a reset, so an attempt that spans a reset
  // would end at the first edge after it, where nothing of the old state is left to check
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settled_q <= 1'b0;
    else settled_q <= 1'b1;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle)
  else $error("ev_seq_coef: column request while a column is streamed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> count_i != '0)
  else $error("ev_seq_coef: empty column request");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> base_i[SlotIndexWidth-1:0] == '0)
  else $error("ev_seq_coef: column base not a multiple of eight rows");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coef_valid_o && !coef_ready_i |=> !settled_q || coef_valid_o && $stable(
      {coef_o, coef_last_o}
  ))
  else $error("ev_seq_coef: coefficient dropped or changed before it was taken");
`endif

endmodule
