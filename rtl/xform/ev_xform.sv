// Butterfly array. A pass reads each access group once, runs its layers through the lanes in
// consecutive steps and writes the group back, to the scratchpad, the parity buffer or the
// write stream. Two groups are in flight at once (phase 0 and 1), so a step that needs the
// previous step's result two cycles later still keeps every lane busy. The pass controller
// times every action of a group from its age, and this module forms the requests, routes
// symbols between steps and holds factors and results per phase. An accumulating scale pass
// also reads row 0 of the buffer port at the group's columns and adds the scaled row to the
// source.

module ev_xform #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter int unsigned SpadReadLatency = ev_pkg::SpadReadLatency,
    parameter int unsigned SpadWriteLatency = ev_pkg::SpadWriteLatency,
    parameter int unsigned BufReadLatency = ev_pkg::SpadReadLatency,
    parameter int unsigned BufWriteLatency = ev_pkg::SpadWriteLatency,
    parameter int unsigned TwidLatency = ev_pkg::TwidLatency,
    parameter int unsigned ScaleLatency = ev_pkg::TwidLatency,
    parameter int unsigned XformRunBeats = 1,
    parameter type arr_req_t = logic,
    parameter type arr_rsp_t = logic,
    parameter type row_beat_t = logic,
    parameter type twid_req_t = logic,
    parameter type twid_rsp_t = logic,
    parameter type pass_t = logic,
    parameter type pass_done_t = logic,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned SymWidth = Cfg.sym_width,
    localparam int unsigned Slots = ev_pkg::AccessSlots
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic  pass_valid_i,
    output logic  pass_ready_o,
    input  pass_t pass_i,

    output logic       pass_done_valid_o,
    output pass_done_t pass_done_o,

    output logic     spad_req_valid_o,
    output arr_req_t spad_req_o,
    input  arr_rsp_t spad_rsp_i,

    output logic     pbuf_req_valid_o,
    output arr_req_t pbuf_req_o,
    input  arr_rsp_t pbuf_rsp_i,

    output logic      twid_req_valid_o,
    output twid_req_t twid_req_o,
    input  twid_rsp_t twid_rsp_i,

    // Per-row factors of a scale pass: the rows of the eight slots, and their factors exactly
    // ScaleLatency cycles later (from ev_loc)
    output logic                           scale_req_valid_o,
    output logic [Slots-1:0][RowWidth-1:0] scale_req_row_o,
    input  logic [Slots-1:0][SymWidth-1:0] scale_factor_i,

    output logic      beat_valid_o,
    input  logic      beat_ready_i,
    output row_beat_t beat_o,

    input logic [(1 << RowWidth)-1:0] bad_rows_i,

    output logic busy_o
);

  import ev_xform_pkg::*;

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned SlotCols = Lanes / 4;
  localparam int unsigned ColBits = $clog2(SlotCols);
  localparam int unsigned AccessSyms = 2 * Lanes;
  localparam int unsigned ColWidth = $clog2(Cfg.half_symbols);
  localparam int unsigned BlockWidth = ColWidth - ColBits;
  localparam int unsigned BeatSyms = Cfg.axi_data_width / Cfg.sym_width;
  localparam int unsigned WindowSyms = (BeatSyms > AccessSyms) ? BeatSyms : AccessSyms;
  localparam int unsigned BlockSyms =
      (XformRunBeats * BeatSyms > WindowSyms) ? XformRunBeats * BeatSyms : WindowSyms;
  localparam int unsigned MaxBlockAccesses = Slots * BlockSyms / AccessSyms;
  localparam int unsigned KWidth = (MaxBlockAccesses > 1) ? $clog2(MaxBlockAccesses) : 1;
  localparam int unsigned Phases = 2;

  // A three-layer group writes its result to the transposer this many cycles after it starts
  localparam int ReadLatency = (SpadReadLatency > BufReadLatency) ? SpadReadLatency : BufReadLatency;
  localparam int StreamResultAge = read_age(
      ReadLatency, TwidLatency, ScaleLatency
  ) + ReadLatency + 2 * MaxSteps + 1;
  localparam int unsigned Factors = Slots;
  localparam int unsigned MaskGroupRows = 8;

  typedef logic [SymWidth-1:0] sym_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [ColWidth-1:0] col_t;
  typedef logic [BlockWidth-1:0] block_t;
  typedef sym_t [AccessSyms-1:0] access_data_t;

  typedef struct packed {
    logic phase;
    logic block_last;
    logic [KWidth-1:0] k;
    block_t block;
    row_t row;  // row offset of the group's first row
  } group_t;

  // Controller, address generator and transposer
  pass_t pass;
  shape_e shape;
  logic [StepWidth-1:0] steps;
  logic setup;
  logic group_valid;
  group_t group;
  logic group_last;
  logic group_next;
  logic credit;
  logic stream_idle;
  logic reserve;

  logic spad_read_tap;
  logic buf_read_tap;
  logic factor_tap;
  logic factor_phase;
  logic twid_tap;
  logic scale_tap;
  logic mask_tap;
  // Requests use only the row offset and the column block of their group
  /* verilator lint_off UNUSEDSIGNAL */
  group_t spad_read_group;
  group_t buf_read_group;
  group_t accum_read_group;
  group_t spad_write_group;
  group_t buf_write_group;
  group_t twid_group;
  group_t scale_group;
  group_t mask_group;
  /* verilator lint_on UNUSEDSIGNAL */
  logic issue;
  logic [StepWidth-1:0] issue_step;
  logic issue_phase;
  logic result_tap;
  group_t result_group;
  logic accum_read_tap;
  logic accum_capture_tap;
  logic accum_phase;
  logic spad_write_tap;
  logic buf_write_tap;

  ev_xform_ctrl #(
      .SpadReadLatency(SpadReadLatency),
      .SpadWriteLatency(SpadWriteLatency),
      .BufReadLatency(BufReadLatency),
      .BufWriteLatency(BufWriteLatency),
      .TwidLatency(TwidLatency),
      .ScaleLatency(ScaleLatency),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t),
      .group_t(group_t)
  ) u_ctrl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pass_valid_i(pass_valid_i),
      .pass_ready_o(pass_ready_o),
      .pass_i(pass_i),
      .pass_done_valid_o(pass_done_valid_o),
      .pass_done_o(pass_done_o),
      .busy_o(busy_o),
      .pass_o(pass),
      .shape_o(shape),
      .steps_o(steps),
      .setup_o(setup),
      .group_valid_i(group_valid),
      .group_i(group),
      .group_last_i(group_last),
      .group_next_o(group_next),
      .credit_i(credit),
      .stream_idle_i(stream_idle),
      .reserve_o(reserve),
      .spad_read_o(spad_read_tap),
      .spad_read_group_o(spad_read_group),
      .buf_read_o(buf_read_tap),
      .buf_read_group_o(buf_read_group),
      .twid_o(twid_tap),
      .twid_group_o(twid_group),
      .scale_o(scale_tap),
      .scale_group_o(scale_group),
      .factor_o(factor_tap),
      .factor_phase_o(factor_phase),
      .mask_o(mask_tap),
      .mask_group_o(mask_group),
      .issue_o(issue),
      .issue_step_o(issue_step),
      .issue_phase_o(issue_phase),
      .result_o(result_tap),
      .result_group_o(result_group),
      .accum_read_o(accum_read_tap),
      .accum_read_group_o(accum_read_group),
      .accum_capture_o(accum_capture_tap),
      .accum_phase_o(accum_phase),
      .spad_write_o(spad_write_tap),
      .spad_write_group_o(spad_write_group),
      .buf_write_o(buf_write_tap),
      .buf_write_group_o(buf_write_group)
  );

  ev_xform_agen #(
      .Cfg(Cfg),
      .XformRunBeats(XformRunBeats),
      .pass_t(pass_t),
      .group_t(group_t)
  ) u_agen (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .pass_i (pass),
      .shape_i(shape),
      .setup_i(setup),
      .next_i (group_next),
      .valid_o(group_valid),
      .group_o(group),
      .last_o (group_last)
  );

  // Slot offsets of the shape, registered at setup
  row_t   [Slots-1:0] slot_row_next;
  block_t [Slots-1:0] slot_block_next;
  row_t   [Slots-1:0] slot_row_q;
  block_t [Slots-1:0] slot_block_q;

  always_comb begin
    logic [1:0] low_bit;
    logic [1:0] high_bit;
    low_bit  = one_layer_low(pass.first_layer);
    high_bit = one_layer_high(pass.first_layer);
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      slot_row_next[slot]   = '0;
      slot_block_next[slot] = '0;
      case (shape)
        ShapeThree: slot_row_next[slot] = row_t'(slot) << pass.first_layer;
        ShapeTwo: begin
          slot_row_next[slot] = (row_t'(slot & 3) << pass.first_layer) |
              (row_t'(slot >> 2) << (pass.first_layer - 4'd1));
        end
        ShapeTwoZero: begin
          slot_row_next[slot]   = row_t'(slot & 3);
          slot_block_next[slot] = block_t'(slot & 4);
        end
        ShapeOne: begin
          slot_row_next[slot] = row_t'(slot & 1) << pass.first_layer;
          slot_block_next[slot] = (block_t'((slot >> 1) & 1) << low_bit) |
              (block_t'(slot >> 2) << high_bit);
        end
        default: slot_block_next[slot] = block_t'(slot);
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup) begin
      slot_row_q   <= slot_row_next;
      slot_block_q <= slot_block_next;
    end
  end

  // Array requests
  function automatic arr_req_t access_of(row_t row, block_t block, logic to_spad, logic write,
                                         access_data_t data);
    arr_req_t request;
    request = '0;
    request.write = write;
    request.half = to_spad ? pass.half : 1'b0;
    request.lg_cols = pass.lg_cols;
    request.slot_en = '1;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      request.row[slot] = (to_spad ? pass.row_base : '0) | row | slot_row_q[slot];
      request.col[slot] = (col_t'(block) | col_t'(slot_block_q[slot])) << ColBits;
    end
    request.wdata = data;
    return request;
  endfunction

  // Row 0 of the buffer port over the aligned window of eight column blocks that holds every
  // slot of the group, one block per slot, so the read touches every bank once
  function automatic arr_req_t delta_access_of(block_t block, access_data_t data);
    arr_req_t request;
    request = '0;
    request.lg_cols = pass.lg_cols;
    request.slot_en = '1;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      request.col[slot] = ((col_t'(block) & ~col_t'(Slots - 1)) | col_t'(slot)) << ColBits;
    end
    request.wdata = data;
    return request;
  endfunction

  logic src_pbuf;
  logic dst_spad;
  logic dst_pbuf;
  logic dst_accum;
  logic dst_stream;
  logic scale_accum;
  logic spad_read;
  logic spad_write;
  logic pbuf_read;
  logic pbuf_accum_read;
  logic pbuf_delta_read;
  logic pbuf_write;
  access_data_t spad_write_data;
  access_data_t pbuf_write_data;

  assign src_pbuf = (pass.src == ev_pkg::XfSrcPbuf);
  assign dst_spad = (pass.dst == ev_pkg::XfDstSpad);
  assign dst_pbuf = (pass.dst == ev_pkg::XfDstPbuf);
  assign dst_accum = (pass.dst == ev_pkg::XfDstPbufAccum);
  assign dst_stream = (pass.dst == ev_pkg::XfDstWrite);

  assign scale_accum = (pass.mode == ev_pkg::XfScale) && pass.scale_accum;

  assign spad_read = spad_read_tap && !src_pbuf;
  assign spad_write = spad_write_tap && dst_spad;
  assign pbuf_read = buf_read_tap && src_pbuf;
  assign pbuf_accum_read = accum_read_tap && dst_accum;
  assign pbuf_delta_read = buf_read_tap && scale_accum;
  assign pbuf_write = buf_write_tap && (dst_pbuf || dst_accum);

  // Result and accumulate holds, one per phase. An accumulating scale pass keeps the row it
  // adds in the accumulate hold, which it has no other use for.
  access_data_t result_q[Phases];
  access_data_t accum_q [Phases];

  always_comb begin
    spad_write_data = result_q[spad_write_group.phase];
    for (int unsigned symbol = 0; symbol < AccessSyms; symbol++) begin
      pbuf_write_data[symbol] = result_q[buf_write_group.phase][symbol] ^
          (dst_accum ? accum_q[buf_write_group.phase][symbol] : '0);
    end
  end

  logic spad_valid_q;
  logic pbuf_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spad_valid_q <= 1'b0;
      pbuf_valid_q <= 1'b0;
    end else begin
      spad_valid_q <= spad_read || spad_write;
      pbuf_valid_q <= pbuf_read || pbuf_accum_read || pbuf_delta_read || pbuf_write;
    end
  end

  // Read requests keep the last write data, so the data lines only toggle on writes
  always_ff @(posedge clk_i) begin
    if (spad_read) begin
      spad_req_o <=
          access_of(spad_read_group.row, spad_read_group.block, 1'b1, 1'b0, spad_req_o.wdata);
    end else if (spad_write) begin
      spad_req_o <=
          access_of(spad_write_group.row, spad_write_group.block, 1'b1, 1'b1, spad_write_data);
    end
    if (pbuf_read) begin
      pbuf_req_o <=
          access_of(buf_read_group.row, buf_read_group.block, 1'b0, 1'b0, pbuf_req_o.wdata);
    end else if (pbuf_accum_read) begin
      pbuf_req_o <=
          access_of(accum_read_group.row, accum_read_group.block, 1'b0, 1'b0, pbuf_req_o.wdata);
    end else if (pbuf_delta_read) begin
      pbuf_req_o <= delta_access_of(buf_read_group.block, pbuf_req_o.wdata);
    end else if (pbuf_write) begin
      pbuf_req_o <=
          access_of(buf_write_group.row, buf_write_group.block, 1'b0, 1'b1, pbuf_write_data);
    end
  end

  assign spad_req_valid_o = spad_valid_q;
  assign pbuf_req_valid_o = pbuf_valid_q;

  // Twiddle and scale requests
  logic butterflies;
  logic scaling;
  logic twid_valid_q;
  logic scale_valid_q;

  assign butterflies = (pass.mode == ev_pkg::XfForward || pass.mode == ev_pkg::XfInverse) &&
      (pass.num_layers != 2'd0);
  assign scaling = (pass.mode == ev_pkg::XfScale);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      twid_valid_q  <= 1'b0;
      scale_valid_q <= 1'b0;
    end else begin
      twid_valid_q  <= twid_tap && butterflies;
      scale_valid_q <= scale_tap && scaling;
    end
  end

  always_ff @(posedge clk_i) begin
    if (twid_tap && butterflies) begin
      twid_req_o <= '0;
      twid_req_o.layer <= pass.first_layer;
      twid_req_o.num_layers <= pass.num_layers;
      twid_req_o.point <= pass.beta ^ sym_t'(twid_group.row);
    end
    if (scale_tap && scaling) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        scale_req_row_o[slot] <= pass.row_base | scale_group.row | slot_row_q[slot];
      end
    end
  end

  assign twid_req_valid_o  = twid_valid_q;
  assign scale_req_valid_o = scale_valid_q;

  // Factors of both phases
  sym_t [Factors-1:0] factor_q[Phases];

  always_ff @(posedge clk_i) begin
    if (factor_tap && scaling) begin
      factor_q[factor_phase] <= scale_factor_i;
    end else if (factor_tap && butterflies) begin
      for (int unsigned index = 0; index < ev_pkg::GroupFactors; index++) begin
        factor_q[factor_phase][index] <= twid_rsp_i.factor[index];
      end
    end
  end

  // Read data, with masked rows forced to zero. A masked pass has all its rows in one
  // aligned group of eight, so one byte of the bitmap serves the whole access.
  logic [Slots-1:0] mask_q;
  logic [Slots-1:0] mask_next;
  access_data_t read_data;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      mask_next[slot] = pass.mask_bad_rows &&
          mask_bit(pass.row_base | mask_group.row | slot_row_q[slot]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mask_q <= '0;
    else if (mask_tap) mask_q <= mask_next;
  end

  // Row 0 of the buffer port for an accumulating scale pass: slot q of the access takes the
  // window block of its own column block
  logic [Slots-1:0][2:0] delta_block_q;
  access_data_t delta_live;
  access_data_t delta_data;

  always_ff @(posedge clk_i) begin
    if (mask_tap && scale_accum) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        delta_block_q[slot] <= 3'(mask_group.block | slot_block_q[slot]);
      end
    end
  end

  always_comb begin
    for (int unsigned symbol = 0; symbol < AccessSyms; symbol++) begin
      delta_live[symbol] =
          pbuf_rsp_i.rdata[int'(delta_block_q[symbol/SlotCols])*SlotCols+symbol%SlotCols];
    end
    delta_data = (issue_step == '0) ? delta_live : accum_q[issue_phase];
  end

  function automatic logic mask_bit(row_t row);
    logic [MaskGroupRows-1:0] rows_of_group;
    if (RowWidth > 3) begin
      rows_of_group = bad_rows_i[{row[RowWidth-1:3], 3'b000}+:MaskGroupRows];
      return rows_of_group[row[2:0]];
    end
    return bad_rows_i[row];
  endfunction

  always_comb begin
    for (int unsigned symbol = 0; symbol < AccessSyms; symbol++) begin
      read_data[symbol] = (src_pbuf ? pbuf_rsp_i.rdata[symbol] : spad_rsp_i.rdata[symbol]) &
          {SymWidth{!mask_q[symbol/SlotCols]}};
    end
  end

  // Lanes
  sym_t [Lanes-1:0] lane_a_in;
  sym_t [Lanes-1:0] lane_b_in;
  sym_t [Lanes-1:0] lane_delta;
  sym_t [Lanes-1:0] lane_factor;
  sym_t [Lanes-1:0] lane_a_out;
  sym_t [Lanes-1:0] lane_b_out;
  lane_op_e lane_op;
  logic [StepWidth-1:0] pairing;
  logic [StepWidth-1:0] previous_pairing;
  logic [StepWidth-1:0] last_pairing;

  assign pairing = step_pairing(pass.mode, pass.num_layers, issue_step);
  assign previous_pairing = step_pairing(pass.mode, pass.num_layers, issue_step - StepWidth'(1));
  assign last_pairing = step_pairing(pass.mode, pass.num_layers, steps - StepWidth'(1));

  always_comb begin
    case (pass.mode)
      ev_pkg::XfForward: lane_op = LaneForward;
      ev_pkg::XfInverse: lane_op = LaneInverse;
      ev_pkg::XfScale: begin
        if (pass.scale_accum) lane_op = (issue_step == '0) ? LaneAccumA : LaneAccumB;
        else lane_op = (issue_step == '0) ? LaneScaleA : LaneScaleB;
      end
      default: lane_op = LaneXor;
    endcase
  end

  // Symbol q, column offset e of the stage-two registers after a step on pairing bit k
  function automatic sym_t stage_two(int unsigned slot, int unsigned offset,
                                     int unsigned bit_index);
    int unsigned lane;
    lane = pair_of(slot, bit_index) * SlotCols + offset;
    return ((slot >> bit_index) & 1) != 0 ? lane_b_out[lane] : lane_a_out[lane];
  endfunction

  // Pairing bits that follow each other: up or down by one, or bit 0 twice (scale)
  function automatic logic regroups(int unsigned previous, int unsigned bit_index);
    return (previous + 1 == bit_index) || (bit_index + 1 == previous) || (previous + bit_index == 0);
  endfunction

  // Routing network: the first step reads the access, later steps regroup the previous
  // step's outputs from one pairing bit to the next
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_a_in[lane] = '0;
      lane_b_in[lane] = '0;
      for (int unsigned bit_index = 0; bit_index < MaxSteps; bit_index++) begin
        if (pairing == StepWidth'(bit_index)) begin
          if (issue_step == '0) begin
            lane_a_in[lane] = read_data[slot_a(lane/SlotCols, bit_index)*SlotCols+lane%SlotCols];
            lane_b_in[lane] = read_data[slot_b(lane/SlotCols, bit_index)*SlotCols+lane%SlotCols];
          end else begin
            for (int unsigned previous = 0; previous < MaxSteps; previous++) begin
              if (previous_pairing == StepWidth'(previous) && regroups(previous, bit_index)) begin
                lane_a_in[lane] =
                    stage_two(slot_a(lane / SlotCols, bit_index), lane % SlotCols, previous);
                lane_b_in[lane] =
                    stage_two(slot_b(lane / SlotCols, bit_index), lane % SlotCols, previous);
              end
            end
          end
        end
      end
    end
  end

  // Added row of an accumulating scale step: the a side's slot first, then the b side's
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_delta[lane] = (issue_step == '0) ?
          delta_data[slot_a(lane/SlotCols, 0)*SlotCols+lane%SlotCols] :
          delta_data[slot_b(lane/SlotCols, 0)*SlotCols+lane%SlotCols];
    end
  end

  // Heap index of the factor of pair u at pairing bit k in a pass of n layers
  function automatic int unsigned factor_index(int unsigned layers, int unsigned bit_index,
                                               int unsigned pair);
    int unsigned blocks;
    blocks = 1 << (layers - 1 - bit_index);
    return blocks - 1 + ((pair >> bit_index) & (blocks - 1));
  endfunction

  // Factor of each lane: heap order for butterflies, the slot's row factor for scale
  always_comb begin
    sym_t [Factors-1:0] factors;
    factors = factor_q[issue_phase];
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_factor[lane] = '0;
      if (scaling) begin
        lane_factor[lane] = (issue_step == '0) ? factors[slot_a(lane/SlotCols, 0)] :
            factors[slot_b(lane/SlotCols, 0)];
      end else begin
        for (int unsigned layers = 1; layers <= MaxSteps; layers++) begin
          for (int unsigned bit_index = 0; bit_index < layers; bit_index++) begin
            if (pass.num_layers == 2'(layers) && pairing == StepWidth'(bit_index)) begin
              lane_factor[lane] = factors[factor_index(layers, bit_index, lane/SlotCols)];
            end
          end
        end
      end
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    ev_xform_lane #(
        .Width(SymWidth),
        .Poly (Cfg.field_poly)
    ) u_lane (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .issue_i(issue),
        .op_i(lane_op),
        .a_i(lane_a_in[lane]),
        .b_i(lane_b_in[lane]),
        .d_i(lane_delta[lane]),
        .factor_i(lane_factor[lane]),
        .a_o(lane_a_out[lane]),
        .b_o(lane_b_out[lane])
    );
  end

  // Result in slot order: the read data for a copy, else the last step's outputs
  access_data_t result_data;

  always_comb begin
    result_data = read_data;
    for (int unsigned bit_index = 0; bit_index < MaxSteps; bit_index++) begin
      if (steps != '0 && last_pairing == StepWidth'(bit_index)) begin
        for (int unsigned symbol = 0; symbol < AccessSyms; symbol++) begin
          result_data[symbol] = stage_two(symbol / SlotCols, symbol % SlotCols, bit_index);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_tap) result_q[result_group.phase] <= result_data;
    if (accum_capture_tap && dst_accum) accum_q[accum_phase] <= pbuf_rsp_i.rdata;
    else if (issue && issue_step == '0 && scale_accum) accum_q[issue_phase] <= delta_live;
  end

  // A write-stream result goes to the transposer from the result hold one cycle after it is
  // captured, which keeps the bank select off the lane output path
  logic   stream_write_q;
  group_t stream_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stream_write_q <= 1'b0;
    else stream_write_q <= result_tap && dst_stream;
  end

  always_ff @(posedge clk_i) begin
    if (result_tap && dst_stream) stream_group_q <= result_group;
  end

  ev_xform_transpose #(
      .Cfg(Cfg),
      .RunBeats(XformRunBeats),
      .ResultAge(StreamResultAge),
      .row_beat_t(row_beat_t),
      .group_t(group_t)
  ) u_transpose (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .shape_i(shape),
      .row_base_i(pass.row_base),
      .col_count_i(pass.col_count),
      .slot_row_i(slot_row_q),
      .slot_block_i(slot_block_q),
      .reserve_i(reserve),
      .credit_o(credit),
      .write_i(stream_write_q),
      .group_i(stream_group_q),
      .data_i(result_q[stream_group_q.phase]),
      .beat_valid_o(beat_valid_o),
      .beat_ready_i(beat_ready_i),
      .beat_o(beat_o),
      .idle_o(stream_idle)
  );

  // Assertions
`ifndef SYNTHESIS
  // Mode, tag and a few flags are not constrained
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic pass_legal(pass_t candidate);
    logic legal;
    int unsigned size;
    size = 1 << candidate.lg_size;
    legal = (int'(candidate.lg_size) <= RowWidth) &&
        ((int'(candidate.row_base) & (size - 1)) == 0) &&
        ((int'(candidate.beta) & (size - 1)) == 0) &&
        (candidate.col_count != '0) &&
        (int'(candidate.col_count) <= (1 << candidate.lg_cols)) &&
        (int'(candidate.lg_cols) >= ColBits + 3) &&
        !(candidate.src == ev_pkg::XfSrcPbuf && candidate.dst == ev_pkg::XfDstPbufAccum) &&
        (int'(candidate.first_layer) + int'(candidate.num_layers) <= int'(candidate.lg_size));
    if (candidate.mask_bad_rows) begin
      legal = legal && (int'(candidate.first_layer) + int'(candidate.num_layers) <= 3 ||
                        candidate.num_layers == 2'd0 ||
                        (candidate.num_layers == 2'd2 && candidate.first_layer == 4'd1));
    end
    if (candidate.dst == ev_pkg::XfDstWrite && candidate.num_layers == 2'd1) begin
      legal = legal && (candidate.first_layer == 4'd0);
    end
    if (candidate.scale_accum) begin
      legal = legal && (candidate.mode == ev_pkg::XfScale) &&
          (candidate.src == ev_pkg::XfSrcSpad) &&
          (candidate.dst == ev_pkg::XfDstSpad || candidate.dst == ev_pkg::XfDstWrite);
    end
    return legal;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid_i && pass_ready_o |-> pass_legal(
      pass_i
  ))
  else $error("ev_xform: illegal pass");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(spad_read && spad_write))
  else $error("ev_xform: scratchpad read and write in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {pbuf_read, pbuf_accum_read, pbuf_delta_read, pbuf_write}
  ))
  else $error("ev_xform: two parity-buffer accesses in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spad_req_valid_o |-> spad_req_o.half == pass.half)
  else $error("ev_xform: scratchpad access outside the pass's half");
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> !$isunknown(
      lane_a_in
  ) && !$isunknown(
      lane_b_in
  ))
  else $error("ev_xform: lane step on unknown data");
`endif

endmodule
