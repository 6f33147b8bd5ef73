// Root check of the error locator. After its N-point transform the tile holds the locator at
// every position. A first sweep counts the zeros, those on padding rows and those outside B,
// and applies the failure rules. When the solve is accepted, a second sweep reads the groups
// again and marks every new root, one per handshake.

module ev_loc_roots #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type acc_t = logic,
    parameter type arr_rsp_t = logic,
    localparam int unsigned RowWidth = Cfg.lg_n_max
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic start_i,
    input logic [3:0] lg_n_i,
    input logic [3:0] lg_t_i,
    input logic [15:0] n_i,
    input logic [15:0] degree_i,
    input logic [15:0] bad_count_i,
    input logic [(1 << RowWidth)-1:0] bad_rows_i,
    input acc_t tile_i,

    output logic [2:0] acc_valid_o,
    output acc_t [2:0] acc_o,
    input arr_rsp_t rsp_i,

    output logic mark_valid_o,
    input logic mark_ready_i,
    output logic [RowWidth-1:0] mark_row_o,

    output logic done_o,
    output logic fail_o,
    output logic [15:0] roots_o,
    output logic [15:0] new_roots_o
);

  localparam int unsigned SlotCols = Cfg.lanes / 4;
  localparam int unsigned Slots = ev_pkg::AccessSlots;
  localparam int unsigned Latency = ev_pkg::SpadReadLatency;
  localparam int unsigned GroupWidth = RowWidth - 3;

  typedef logic [GroupWidth:0] group_t;
  typedef logic [RowWidth-1:0] row_t;

  group_t groups;
  assign groups = (lg_n_i > 4'd3) ? group_t'(1) << (lg_n_i - 4'd3) : group_t'(1);

  typedef enum logic [2:0] {
    Idle,
    Count,
    Check,
    Scan,
    Wait,
    Mark,
    Finish
  } state_e;

  state_e state_q;
  group_t group_q;
  group_t arrived_q;
  logic [2:0] wait_q;
  logic [7:0] mask_q;
  logic [2:0] low_bit;

  // Masks of one group read
  logic [Latency-1:0] tag_valid_q;
  group_t [Latency-1:0] tag_group_q;
  logic [7:0] zero_mask;
  logic [7:0] pad_mask;
  logic [7:0] new_mask;
  group_t data_group;
  logic [Latency-1:0][7:0] tag_byte_q;
  logic [7:0] data_byte;

  assign data_group = (state_q == Count) ? tag_group_q[Latency-1] : group_q;
  assign data_byte  = tag_byte_q[Latency-1];

  logic [RowWidth:0] rows_limit;
  assign rows_limit = (RowWidth + 1)'(1) << lg_n_i;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      logic [RowWidth:0] row;
      row = {data_group, 3'(slot)};
      zero_mask[slot] = (rsp_i.rdata[slot*SlotCols] == '0) && (row < rows_limit);
      pad_mask[slot] = zero_mask[slot] && (16'(row) >= n_i);
      new_mask[slot] = zero_mask[slot] && (16'(row) < n_i) && !data_byte[slot];
    end
  end

  function automatic logic [15:0] ones_of(logic [7:0] mask);
    logic [15:0] count;
    count = '0;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) count += 16'(mask[bit_index]);
    return count;
  endfunction

  always_comb begin
    low_bit = '0;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      if (mask_q[bit_index]) low_bit = 3'(bit_index);
    end
  end

  logic [15:0] roots_q;
  logic [15:0] pads_q;
  logic [15:0] new_q;
  logic fail_q;
  logic count_issue;
  logic arrive;
  logic mark_take;

  assign count_issue = (state_q == Count) && (group_q < groups);
  assign arrive = tag_valid_q[Latency-1];
  assign mark_take = mark_valid_o && mark_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Idle;
      group_q <= '0;
      arrived_q <= '0;
      wait_q <= '0;
      mask_q <= '0;
      roots_q <= '0;
      pads_q <= '0;
      new_q <= '0;
      fail_q <= 1'b0;
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[Latency-2:0], count_issue};
      case (state_q)
        Idle: begin
          if (start_i) begin
            group_q <= '0;
            arrived_q <= '0;
            roots_q <= '0;
            pads_q <= '0;
            new_q <= '0;
            fail_q <= 1'b0;
            state_q <= Count;
          end
        end
        Count: begin
          if (count_issue) group_q <= group_q + group_t'(1);
          if (arrive) begin
            arrived_q <= arrived_q + group_t'(1);
            roots_q <= roots_q + ones_of(zero_mask);
            pads_q <= pads_q + ones_of(pad_mask);
            new_q <= new_q + ones_of(new_mask);
            if (arrived_q + group_t'(1) == groups) state_q <= Check;
          end
        end
        Check: begin
          fail_q <= (roots_q != degree_i) || (pads_q != '0) || (new_q == '0) ||
              (17'(bad_count_i) + 17'(new_q) > (17'(1) << lg_t_i));
          group_q <= '0;
          state_q <= ((roots_q != degree_i) || (pads_q != '0) || (new_q == '0) ||
                      (17'(bad_count_i) + 17'(new_q) > (17'(1) << lg_t_i))) ? Finish : Scan;
        end
        Scan: begin
          wait_q  <= '0;
          state_q <= Wait;
        end
        Wait: begin
          wait_q <= wait_q + 3'd1;
          if (wait_q == 3'(Latency - 1)) begin
            mask_q  <= new_mask;
            state_q <= Mark;
          end
        end
        Mark: begin
          if (mask_q == '0 || (mark_take && (mask_q & (mask_q - 8'd1)) == '0)) begin
            mask_q  <= '0;
            group_q <= group_q + group_t'(1);
            state_q <= (group_q + group_t'(1) == groups) ? Finish : Scan;
          end else if (mark_take) begin
            mask_q <= mask_q & (mask_q - 8'd1);
          end
        end
        Finish:  state_q <= Idle;
        default: state_q <= Idle;
      endcase
    end
  end

  // The bitmap byte of each read travels with it, so the byte select ends in a register
  always_ff @(posedge clk_i) begin
    tag_group_q <= {tag_group_q[Latency-2:0], group_q};
    tag_byte_q  <= {tag_byte_q[Latency-2:0], bad_rows_i[{GroupWidth'(group_q), 3'b000}+:8]};
  end

  always_comb begin
    acc_valid_o = {2'b00, count_issue || state_q == Scan};
    acc_o = '0;
    acc_o[0] = tile_i;
    acc_o[0].write = 1'b0;
    acc_o[0].block = '0;
    acc_o[0].group = GroupWidth'(group_q);
    acc_o[0].sym_en = '0;
  end

  assign mark_valid_o = (state_q == Mark) && (mask_q != '0);
  assign mark_row_o = row_t'({GroupWidth'(group_q), low_bit});

  assign done_o = (state_q == Finish);
  assign fail_o = fail_q;
  assign roots_o = roots_q;
  assign new_roots_o = new_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == Idle)
  else $error("ev_loc_roots: start while active");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_valid_o && !mark_ready_i |=> mark_valid_o && $stable(
      mark_row_o
  ))
  else $error("ev_loc_roots: mark dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_valid_o |-> !fail_q)
  else $error("ev_loc_roots: mark after a failed check");
`endif

endmodule
