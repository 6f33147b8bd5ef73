// Own sweeps over the polynomial store: point-by-point products, sums, copies, the shift of an
// upper half and column fills, eight rows (one access) per group. A sweep with reads runs on a
// frame of one read per column block that holds an operand, then a write, so the one-port banks
// never see a read and a write in one cycle. Operands in one block come with one read, which at
// 16 lanes and more is every window operand. Results wait in a two-entry queue for the write
// cycle of a later frame. A fill writes one group per cycle. An abort drops the sweep and
// everything in flight at once. An affine product or product and sum takes x as the values of a
// polynomial q1 X_1 + q0, which is q1 times the row plus q0 at the transform's points, instead of
// reading it.

module ev_kes_sweep #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type arr_req_t = logic,
    parameter type arr_rsp_t = logic,
    parameter int unsigned GroupWidth = 7,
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

    input logic                                      start_i,
    input ev_kes_pkg::sweep_op_e                     op_i,
    input logic                  [   GroupWidth-1:0] groups_i,
    input logic                  [   GroupWidth-1:0] shift_groups_i,
    input logic                  [ColIndexWidth-1:0] col_x_i,
    input logic                  [ColIndexWidth-1:0] col_y_i,
    input logic                  [ColIndexWidth-1:0] col_z_i,
    input logic                  [ColIndexWidth-1:0] col_w_i,
    input logic                                      all_cols_i,
    input logic                  [     RowWidth-1:0] fill_row_a_i,
    input logic                  [     SymWidth-1:0] fill_value_a_i,
    input logic                  [     RowWidth-1:0] fill_row_b_i,
    input logic                  [     SymWidth-1:0] fill_value_b_i,
    input logic                                      affine_i,
    input logic                  [     SymWidth-1:0] slope_i,
    input logic                  [     SymWidth-1:0] offset_i,
    input logic                                      abort_i,

    output logic busy_o,
    output logic done_o,

    output logic                 req_valid_o,
    output arr_req_t             req_o,
    output logic     [Banks-1:0] sym_en_o,
    input  arr_rsp_t             rsp_i,

    // Highest nonzero row written by the sweep's results so far, and its symbol
    output logic                written_valid_o,
    output logic [RowWidth-1:0] written_row_o,
    output logic [SymWidth-1:0] written_lead_o
);

  localparam int unsigned Slots = ev_pkg::AccessSlots;
  localparam int unsigned SlotCols = Cfg.lanes / 4;
  localparam int unsigned ColBits = $clog2(SlotCols);
  localparam int unsigned ColWidth = $clog2(Cfg.half_symbols);
  localparam int unsigned LgCols = $clog2(Banks);
  localparam int unsigned FrameWidth = GroupWidth + 1;

  typedef logic [SymWidth-1:0] sym_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [ColWidth-1:0] col_t;
  typedef logic [ColIndexWidth-1:0] col_index_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef sym_t [Slots-1:0] slot_syms_t;

  function automatic sym_t square(sym_t value);
    return sym_t'(ev_kes_pkg::gf_mul(ev_kes_pkg::const_sym_t'(value),
                                     ev_kes_pkg::const_sym_t'(value), SymWidth, Cfg.field_poly));
  endfunction

  function automatic int unsigned offset_of(col_index_t col);
    return int'(col) & (SlotCols - 1);
  endfunction

  function automatic col_t block_col_of(col_index_t col);
    return col_t'((int'(col) >> ColBits) << ColBits);
  endfunction

  // Access of one group of eight rows in the block of a column
  function automatic arr_req_t access_of(logic write, group_t group, col_index_t col,
                                         slot_syms_t data);
    arr_req_t request;
    request = '0;
    request.write = write;
    request.lg_cols = 4'(LgCols);
    request.slot_en = '1;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      request.row[slot] = (row_t'(group) << 3) | row_t'(slot);
      request.col[slot] = block_col_of(col);
      for (int unsigned offset = 0; offset < SlotCols; offset++) begin
        request.wdata[slot*SlotCols+offset] = (offset == offset_of(col)) ? data[slot] : '0;
      end
    end
    return request;
  endfunction

  function automatic logic [Banks-1:0] enables_of(col_index_t col, logic all);
    logic [Banks-1:0] enables;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned offset = 0; offset < SlotCols; offset++) begin
        enables[slot*SlotCols+offset] = all || (offset == offset_of(col));
      end
    end
    return enables;
  endfunction

  function automatic slot_syms_t column_of(arr_rsp_t response, col_index_t col);
    slot_syms_t syms;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      syms[slot] = response.rdata[slot*SlotCols+offset_of(col)];
    end
    return syms;
  endfunction

  // Frame actions
  typedef enum logic [2:0] {
    ActRead0,
    ActRead1,
    ActRead2,
    ActZero,
    ActWrite
  } action_e;

  typedef struct packed {
    logic x;
    logic y;
    logic z;
  } operands_t;

  localparam int unsigned MaxFrame = 4;
  localparam int unsigned Latency = ev_pkg::SpadReadLatency + 1;

  function automatic int unsigned block_of(col_index_t col);
    return int'(col) >> ColBits;
  endfunction

  // Sweep registers
  logic busy_q;
  ev_kes_pkg::sweep_op_e op_q;
  group_t groups_q;
  group_t shift_q;
  col_index_t col_x_q;
  col_index_t col_y_q;
  col_index_t col_z_q;
  col_index_t col_w_q;
  logic all_cols_q;
  row_t fill_row_a_q;
  sym_t fill_value_a_q;
  row_t fill_row_b_q;
  sym_t fill_value_b_q;
  logic affine_q;
  sym_t slope_q;
  sym_t offset_q;
  slot_syms_t slope_slot_q;
  logic [FrameWidth-1:0] frame_q;
  logic [1:0] phase_q;
  logic [1:0] frame_last_q;
  action_e [MaxFrame-1:0] actions_q;
  col_index_t [2:0] read_col_q;
  operands_t [2:0] read_operands_q;
  group_t written_q;

  logic fill;
  logic use_y;
  logic use_z;
  logic squared;

  assign fill = (op_q == ev_kes_pkg::SweepFill);
  assign use_y = (op_q == ev_kes_pkg::SweepNewton) || (op_q == ev_kes_pkg::SweepMul) ||
      (op_q == ev_kes_pkg::SweepMulAdd);
  assign use_z = (op_q == ev_kes_pkg::SweepMulAdd) || (op_q == ev_kes_pkg::SweepAdd);
  assign squared = (op_q == ev_kes_pkg::SweepNewton);

  // Reads of the operation: x's block, then y's and z's blocks when they differ
  logic start_use_y;
  logic start_use_z;
  logic start_shift;
  logic read_y_block;
  logic read_z_block;
  action_e [MaxFrame-1:0] start_actions;
  logic [1:0] start_frame_last;
  col_index_t [2:0] start_read_col;
  operands_t [2:0] start_read_operands;

  always_comb begin
    int unsigned count;
    start_use_y = (op_i == ev_kes_pkg::SweepNewton) || (op_i == ev_kes_pkg::SweepMul) ||
        (op_i == ev_kes_pkg::SweepMulAdd);
    start_use_z = (op_i == ev_kes_pkg::SweepMulAdd) || (op_i == ev_kes_pkg::SweepAdd);
    start_shift = (op_i == ev_kes_pkg::SweepShift);
    read_y_block = start_use_y && (block_of(col_y_i) != block_of(col_x_i));
    read_z_block = start_use_z && (block_of(col_z_i) != block_of(col_x_i)) &&
        !(read_y_block && block_of(col_z_i) == block_of(col_y_i));

    start_read_col[0] = col_x_i;
    start_read_col[1] = col_y_i;
    start_read_col[2] = col_z_i;
    start_read_operands[0] = '{
        x: 1'b1,
        y: start_use_y && !read_y_block,
        z: start_use_z && (block_of(col_z_i) == block_of(col_x_i))
    };
    start_read_operands[1] = '{
        x: 1'b0,
        y: 1'b1,
        z: start_use_z && read_y_block && (block_of(col_z_i) == block_of(col_y_i))
    };
    start_read_operands[2] = '{x: 1'b0, y: 1'b0, z: 1'b1};

    start_actions = {MaxFrame{ActWrite}};
    count = 0;
    start_actions[count] = ActRead0;
    count++;
    if (read_y_block) begin
      start_actions[count] = ActRead1;
      count++;
    end
    if (read_z_block) begin
      start_actions[count] = ActRead2;
      count++;
    end
    if (start_shift) begin
      start_actions[count] = ActZero;
      count++;
    end
    start_actions[count] = ActWrite;
    start_frame_last = 2'(count);
  end

  // A fill ends with its last group, a sweep with reads with the write of its last group
  logic action_write;
  logic fill_last;
  logic read_last;

  assign fill_last = (frame_q == FrameWidth'(groups_q) - FrameWidth'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      frame_q <= '0;
      phase_q <= '0;
    end else if (abort_i) begin
      busy_q <= 1'b0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      frame_q <= '0;
      phase_q <= '0;
    end else if (busy_q) begin
      if (fill ? fill_last : read_last) busy_q <= 1'b0;
      if (fill || phase_q == frame_last_q) begin
        frame_q <= frame_q + FrameWidth'(1);
        phase_q <= '0;
      end else begin
        phase_q <= phase_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      op_q            <= op_i;
      groups_q        <= groups_i;
      shift_q         <= (op_i == ev_kes_pkg::SweepShift) ? shift_groups_i : '0;
      col_x_q         <= col_x_i;
      col_y_q         <= col_y_i;
      col_z_q         <= col_z_i;
      col_w_q         <= col_w_i;
      all_cols_q      <= all_cols_i;
      fill_row_a_q    <= fill_row_a_i;
      fill_value_a_q  <= fill_value_a_i;
      fill_row_b_q    <= fill_row_b_i;
      fill_value_b_q  <= fill_value_b_i;
      actions_q       <= start_actions;
      frame_last_q    <= start_frame_last;
      read_col_q      <= start_read_col;
      read_operands_q <= start_read_operands;
      affine_q        <= affine_i;
      slope_q         <= slope_i;
      offset_q        <= offset_i;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        slope_slot_q[slot] <= sym_t'(ev_kes_pkg::gf_mul(
            ev_kes_pkg::const_sym_t'(slope_i),
            ev_kes_pkg::const_sym_t'(slot),
            SymWidth,
            Cfg.field_poly
        ));
      end
    end
  end

  // Frame action of this cycle
  action_e action;
  logic frame_reads;
  logic read_issue;
  logic [1:0] read_index;
  logic read_last_of_group;

  assign action = actions_q[phase_q];
  assign frame_reads = (frame_q < FrameWidth'(groups_q));
  assign read_issue = busy_q && !fill && frame_reads &&
      (action == ActRead0 || action == ActRead1 || action == ActRead2);
  assign read_index = (action == ActRead2) ? 2'd2 : (action == ActRead1) ? 2'd1 : 2'd0;
  assign read_last_of_group = (actions_q[phase_q+2'd1] == ActWrite) ||
      (actions_q[phase_q+2'd1] == ActZero);

  // Operand capture when each read's data arrives, tagged through the read latency
  typedef struct packed {
    logic valid;
    logic last;
    logic [1:0] index;
  } read_tag_t;

  read_tag_t [Latency-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (abort_i) begin
      tag_q <= '0;
    end else begin
      tag_q[0] <= '{valid: read_issue, last: read_last_of_group, index: read_index};
      for (int unsigned stage = 1; stage < Latency; stage++) tag_q[stage] <= tag_q[stage-1];
    end
  end

  read_tag_t arrival;
  operands_t arrival_operands;
  slot_syms_t x_q;
  slot_syms_t y_q;
  slot_syms_t z_q;
  logic stage1_q;
  logic stage2_q;
  logic stage3_q;
  slot_syms_t operand_q;
  slot_syms_t y1_q;
  slot_syms_t z1_q;
  slot_syms_t product;
  slot_syms_t product_q;
  slot_syms_t z2_q;
  slot_syms_t result;
  group_t arrive_group_q;
  row_t group_row;
  sym_t row_product;
  sym_t row_product_q;

  assign group_row = row_t'(arrive_group_q) << 3;

  assign arrival   = tag_q[Latency-1];

  // Affine operand: q1 times the group's first row here, the slot's part and q0 in stage one
  ev_gf_mul #(
      .Width(SymWidth),
      .Poly (Cfg.field_poly)
  ) u_row_mul (
      .a_i(slope_q),
      .b_i(sym_t'(group_row)),
      .p_o(row_product)
  );

  always_ff @(posedge clk_i) begin
    if (start_i) arrive_group_q <= '0;
    else if (arrival.valid && arrival.last) arrive_group_q <= arrive_group_q + group_t'(1);
    if (arrival.valid && arrival.last) row_product_q <= row_product;
  end
  assign arrival_operands = read_operands_q[arrival.index];

  for (genvar slot = 0; slot < Slots; slot++) begin : g_mul
    ev_gf_mul #(
        .Width(SymWidth),
        .Poly (Cfg.field_poly)
    ) u_mul (
        .a_i(operand_q[slot]),
        .b_i(y1_q[slot]),
        .p_o(product[slot])
    );
  end

  always_ff @(posedge clk_i) begin
    if (arrival.valid && arrival_operands.x) x_q <= column_of(rsp_i, col_x_q);
    if (arrival.valid && arrival_operands.y) y_q <= column_of(rsp_i, col_y_q);
    if (arrival.valid && arrival_operands.z) z_q <= column_of(rsp_i, col_z_q);
    if (stage1_q) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        operand_q[slot] <= affine_q ? (row_product_q ^ offset_q ^ slope_slot_q[slot]) :
            squared ? square(x_q[slot]) : x_q[slot];
      end
      y1_q <= y_q;
      z1_q <= z_q;
    end
    if (stage2_q) begin
      product_q <= use_y ? product : operand_q;
      z2_q <= z1_q;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      result[slot] = product_q[slot] ^ (use_z ? z2_q[slot] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= 1'b0;
      stage2_q <= 1'b0;
      stage3_q <= 1'b0;
    end else if (abort_i) begin
      stage1_q <= 1'b0;
      stage2_q <= 1'b0;
      stage3_q <= 1'b0;
    end else begin
      stage1_q <= arrival.valid && arrival.last;
      stage2_q <= stage1_q;
      stage3_q <= stage2_q;
    end
  end

  // Results wait for the write cycle of a frame, at most two at a time
  slot_syms_t [1:0] queue_q;
  logic [1:0] queue_count_q;
  logic queue_push;
  logic queue_pop;
  slot_syms_t queue_head;

  assign queue_push = stage3_q;
  assign action_write = busy_q && !fill && (action == ActWrite) && (queue_count_q != 2'd0);
  assign queue_pop = action_write;
  assign queue_head = queue_q[0];
  assign read_last = action_write && (written_q == groups_q - group_t'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      written_q <= '0;
    end else if (start_i || abort_i) begin
      queue_count_q <= '0;
      written_q <= '0;
    end else begin
      queue_count_q <= queue_count_q + 2'(queue_push) - 2'(queue_pop);
      if (queue_pop) written_q <= written_q + group_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    case ({
      queue_push, queue_pop
    })
      2'b10:   queue_q[queue_count_q[0]] <= result;
      2'b01:   queue_q[0] <= queue_q[1];
      2'b11: begin
        if (queue_count_q == 2'd2) begin
          queue_q[0] <= queue_q[1];
          queue_q[1] <= result;
        end else begin
          queue_q[0] <= result;
        end
      end
      default: ;
    endcase
  end

  // Requests
  group_t read_group;
  slot_syms_t fill_data;
  logic req_valid;
  arr_req_t req;
  logic [Banks-1:0] sym_en;

  assign read_group = group_t'(frame_q);

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      row_t row;
      row = (row_t'(read_group) << 3) | row_t'(slot);
      fill_data[slot] = (row == fill_row_a_q) ? fill_value_a_q :
          (row == fill_row_b_q) ? fill_value_b_q : '0;
    end
  end

  always_comb begin
    req_valid = 1'b0;
    req = '0;
    sym_en = enables_of(col_w_q, 1'b0);
    if (busy_q && fill) begin
      req_valid = 1'b1;
      req = access_of(1'b1, read_group, col_w_q, fill_data);
      sym_en = enables_of(col_w_q, all_cols_q);
    end else if (busy_q) begin
      case (action)
        ActRead0, ActRead1, ActRead2: begin
          req_valid = frame_reads;
          req = access_of(1'b0, read_group + shift_q, read_col_q[read_index], '0);
          sym_en = '1;
        end
        ActZero: begin
          req_valid = frame_reads;
          req = access_of(1'b1, read_group + shift_q, col_w_q, '0);
        end
        default: begin
          req_valid = action_write;
          req = access_of(1'b1, written_q, col_w_q, queue_head);
        end
      endcase
    end
  end

  logic req_valid_q;
  arr_req_t req_q;
  logic [Banks-1:0] sym_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) req_valid_q <= 1'b0;
    else req_valid_q <= req_valid && !abort_i;
  end

  always_ff @(posedge clk_i) begin
    if (req_valid) begin
      req_q    <= req;
      sym_en_q <= sym_en;
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;
  assign sym_en_o = sym_en_q;
  assign busy_o = busy_q;

  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) done_q <= 1'b0;
    else done_q <= busy_q && !abort_i && (fill ? fill_last : read_last);
  end

  assign done_o = done_q;

  // Highest nonzero result row: groups are written in ascending order, so the last hit wins
  logic hit;
  row_t hit_row;
  sym_t hit_lead;
  logic written_valid_q;
  row_t written_row_q;
  sym_t written_lead_q;

  always_comb begin
    hit = 1'b0;
    hit_row = '0;
    hit_lead = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (queue_head[slot] != '0) begin
        hit = 1'b1;
        hit_row = (row_t'(written_q) << 3) | row_t'(slot);
        hit_lead = queue_head[slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) written_valid_q <= 1'b0;
    else if (start_i) written_valid_q <= 1'b0;
    else if (action_write && hit) written_valid_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (action_write && hit) begin
      written_row_q  <= hit_row;
      written_lead_q <= hit_lead;
    end
  end

  assign written_valid_o = written_valid_q;
  assign written_row_o   = written_row_q;
  assign written_lead_o  = written_lead_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q)
  else $error("ev_kes_sweep: start while a sweep runs");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> groups_i != '0)
  else $error("ev_kes_sweep: empty sweep");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i && op_i == ev_kes_pkg::SweepShift |-> shift_groups_i == groups_i)
  else $error("ev_kes_sweep: a shift moves exactly the upper half");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> !busy_q)
  else $error("ev_kes_sweep: done while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   queue_push && !queue_pop |-> queue_count_q != 2'd2)
  else $error("ev_kes_sweep: result queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q |-> queue_count_q == '0)
  else $error("ev_kes_sweep: results left when the sweep ends");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   queue_push |-> busy_q && written_q < groups_q)
  else $error("ev_kes_sweep: result without a group to write");
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q && !fill |-> !$isunknown(op_q))
  else $error("ev_kes_sweep: unknown operation");
`endif

endmodule
