// Column 0 of a narrow tile from a source: the unit vector of LocDelta, or the error-locator
// coefficients streamed from ev_kes, eight rows per write, and zeros up to the tile's size

module ev_loc_fill #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type acc_t = logic,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned SymWidth = Cfg.sym_width
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                start_i,
    input logic                stream_i,    // coefficients from the stream, else the unit vector
    input logic [         3:0] lg_rows_i,
    input logic [RowWidth-1:0] unit_row_i,
    input acc_t                tile_i,

    input  logic                coef_valid_i,
    output logic                coef_ready_o,
    input  logic [SymWidth-1:0] coef_i,
    input  logic                coef_last_i,

    output logic [2:0] acc_valid_o,
    output acc_t [2:0] acc_o,
    output logic done_o
);

  localparam int unsigned SlotCols = Cfg.lanes / 4;
  localparam int unsigned Slots = ev_pkg::AccessSlots;
  localparam int unsigned GroupWidth = RowWidth - 3;

  typedef logic [SymWidth-1:0] sym_t;
  typedef logic [GroupWidth:0] group_t;

  group_t groups;
  assign groups = (lg_rows_i > 4'd3) ? group_t'(1) << (lg_rows_i - 4'd3) : group_t'(1);

  typedef enum logic [1:0] {
    Idle,
    Stream,
    Zero
  } state_e;

  state_e state_q;
  group_t group_q;
  logic [2:0] slot_q;
  sym_t [Slots-1:0] coefs_q;
  logic write_q;
  logic [GroupWidth-1:0] write_group_q;
  sym_t [Slots-1:0] write_coefs_q;
  logic take;
  logic zero_write;
  logic zero_last;

  assign coef_ready_o = (state_q == Stream);
  assign take = coef_valid_i && coef_ready_o;
  assign zero_write = (state_q == Zero) && !write_q && (group_q < groups);
  assign zero_last = (state_q == Zero) && !write_q && (group_q + group_t'(1) >= groups);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Idle;
      group_q <= '0;
      slot_q  <= '0;
      write_q <= 1'b0;
    end else begin
      write_q <= take && (slot_q == 3'd7 || coef_last_i);
      case (state_q)
        Idle: begin
          if (start_i) begin
            group_q <= '0;
            slot_q  <= '0;
            state_q <= stream_i ? Stream : Zero;
          end
        end
        Stream: begin
          if (take) begin
            slot_q <= slot_q + 3'd1;
            if (slot_q == 3'd7 || coef_last_i) begin
              group_q <= group_q + group_t'(1);
              if (coef_last_i) state_q <= Zero;
            end
          end
        end
        Zero: begin
          if (!write_q) group_q <= group_q + group_t'(1);
          if (zero_last) state_q <= Idle;
        end
        default: state_q <= Idle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) coefs_q <= '0;
    if (take) begin
      coefs_q[slot_q] <= coef_i;
      if (slot_q == 3'd7 || coef_last_i) begin
        write_group_q <= GroupWidth'(group_q);
        write_coefs_q <= coefs_q;
        write_coefs_q[slot_q] <= coef_i;
        coefs_q <= '0;
      end
    end
  end

  // Writes: a streamed group, else a zero group (with the unit row when it falls there)
  acc_t write;

  always_comb begin
    write = tile_i;
    write.write = 1'b1;
    write.block = '0;
    write.sym_en = '1;
    write.wdata = '0;
    if (write_q) begin
      write.group = write_group_q;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        write.wdata[slot*SlotCols] = write_coefs_q[slot];
      end
    end else begin
      write.group = GroupWidth'(group_q);
      if (!stream_i && group_q == group_t'(unit_row_i >> 3)) begin
        write.wdata[32'(unit_row_i[2:0])*SlotCols] = sym_t'(1);
      end
    end
  end

  always_comb begin
    acc_valid_o = {1'b0, write_q || zero_write, 1'b0};
    acc_o = '0;
    acc_o[1] = write;
  end

  assign done_o = zero_last;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == Idle)
  else $error("ev_loc_fill: start while active");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_q && zero_write))
  else $error("ev_loc_fill: streamed group and zero group in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> group_q < groups)
  else $error("ev_loc_fill: more coefficients than the tile holds");
`endif

endmodule
