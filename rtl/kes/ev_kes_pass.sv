// Transforms of the solver store through ev_seq's pass port: two or three passes of a forward
// or inverse transform at offset 0, in place, each waited for before the next. A transform
// covers the whole window or only column 0, which the pass widens to its column block. The
// layer split is the one ev_seq uses (three-layer passes, two-layer passes on top). After a stop
// a pass already requested runs to its done, and the transform ends there.

module ev_kes_pass #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type pass_t = logic,
    parameter type pass_done_t = logic,
    parameter int unsigned WindowCols = 4
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic       start_i,
    input logic       inverse_i,
    input logic [3:0] lg_size_i,
    input logic       window_i,
    input logic       stop_i,

    output logic busy_o,
    output logic done_o,
    output logic last_pass_o,

    output logic       pass_valid_o,
    input  logic       pass_ready_i,
    output pass_t      pass_o,
    input  logic       pass_done_valid_i,
    // The tag is not checked, passes never overlap
    /* verilator lint_off UNUSEDSIGNAL */
    input  pass_done_t pass_done_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned ColWidth = $clog2(Cfg.half_symbols);
  localparam int unsigned LgCols = $clog2(2 * Cfg.lanes);

  typedef struct packed {
    logic [3:0] first_layer;
    logic [1:0] num_layers;
  } layers_t;

  // Ascending split of 5 to 9 layers
  function automatic layers_t split_of(logic [3:0] lg_size, logic [1:0] index);
    layers_t layers;
    layers.first_layer = {index, 1'b0} + {2'b00, index};
    layers.num_layers  = 2'd3;
    case (lg_size)
      4'd5: if (index == 2'd1) layers.num_layers = 2'd2;
      4'd7: begin
        if (index != 2'd0) layers.num_layers = 2'd2;
        if (index == 2'd2) layers.first_layer = 4'd5;
      end
      4'd8: if (index == 2'd2) layers.num_layers = 2'd2;
      default: ;
    endcase
    return layers;
  endfunction

  function automatic logic [1:0] count_of(logic [3:0] lg_size);
    return (lg_size <= 4'd6) ? 2'd2 : 2'd3;
  endfunction

  // Pass sequence
  logic active_q;
  logic waiting_q;
  logic inverse_q;
  logic [3:0] lg_size_q;
  logic window_q;
  logic [1:0] index_q;
  logic [1:0] count_q;
  logic [7:0] tag_q;
  logic done_q;
  logic pending_q;
  logic handshake;
  logic last;
  logic [1:0] split_index;
  layers_t layers;

  assign last = (index_q == count_q - 2'd1);
  assign split_index = inverse_q ? index_q : count_q - 2'd1 - index_q;
  assign layers = split_of(lg_size_q, split_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      waiting_q <= 1'b0;
      done_q    <= 1'b0;
      pending_q <= 1'b0;
      tag_q     <= '0;
    end else begin
      done_q <= 1'b0;
      pending_q <= pass_valid_o && !pass_ready_i;
      if (start_i) begin
        active_q  <= 1'b1;
        waiting_q <= 1'b0;
      end else if (handshake) begin
        waiting_q <= 1'b1;
        tag_q <= tag_q + 8'd1;
      end else if (active_q && waiting_q && pass_done_valid_i) begin
        waiting_q <= 1'b0;
        if (last || stop_i) active_q <= 1'b0;
        if (last) done_q <= 1'b1;
      end else if (active_q && !waiting_q && !pending_q && stop_i) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      inverse_q <= inverse_i;
      lg_size_q <= lg_size_i;
      window_q  <= window_i;
      count_q   <= count_of(lg_size_i);
      index_q   <= '0;
    end else if (active_q && waiting_q && pass_done_valid_i) begin
      index_q <= index_q + 2'd1;
    end
  end

  always_comb begin
    pass_o = '0;
    pass_o.mode = inverse_q ? ev_pkg::XfInverse : ev_pkg::XfForward;
    pass_o.src = ev_pkg::XfSrcPbuf;
    pass_o.dst = ev_pkg::XfDstPbuf;
    pass_o.half = 1'b0;
    pass_o.lg_size = lg_size_q;
    pass_o.first_layer = layers.first_layer;
    pass_o.num_layers = layers.num_layers;
    pass_o.row_base = '0;
    pass_o.beta = '0;
    pass_o.lg_cols = 4'(LgCols);
    pass_o.col_count = window_q ? ColWidth'(WindowCols) : ColWidth'(1);
    pass_o.mask_bad_rows = 1'b0;
    pass_o.scale_accum = 1'b0;
    pass_o.buffer = ev_pkg::BufSolver;
    pass_o.last_of_transform = last;
    pass_o.tag = tag_q;
  end

  // A request already raised is held until taken, but no new one rises once stop_i is high
  assign pass_valid_o = active_q && !waiting_q && (pending_q || !stop_i);
  assign handshake = pass_valid_o && pass_ready_i;
  assign busy_o = active_q;
  assign done_o = done_q;
  assign last_pass_o = active_q && last;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i |-> !active_q && lg_size_i >= 4'd5 && lg_size_i <= 4'd9)
  else $error("ev_kes_pass: start while busy or a size outside 32 to 512 points");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pass_valid_o && !pass_ready_i |=> pass_valid_o && $stable(
      pass_o
  ))
  else $error("ev_kes_pass: pass request dropped or changed before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pass_done_valid_i |-> active_q && waiting_q)
  else $error("ev_kes_pass: pass done without a pass of the solver");
`endif

endmodule
