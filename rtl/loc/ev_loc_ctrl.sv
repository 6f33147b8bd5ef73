// Command sequencer of ev_loc. It takes a command, steps through its work one step at a time,
// starts the engine or the transform of each step and hands out the tiles and constants the
// engines need. LocBuild runs the product tree up to the level below the root, multiplies the
// top pair only on the rows the root IFFT reads, and transforms Lambda_B' on the one chunk that
// holds B when there is exactly one, else on all N positions.

module ev_loc_ctrl #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type loc_cmd_t = logic,
    parameter type acc_t = logic,
    parameter type pass_t = logic,
    parameter type pass_done_t = logic,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned SymWidth = Cfg.sym_width
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic            cmd_valid_i,
    output logic            cmd_ready_o,
    input  loc_cmd_t        cmd_i,
    input  logic     [15:0] bad_count_i,

    // Step and its constants
    output ev_loc_pkg::step_e step_o,
    output logic entry_o,
    output loc_cmd_t cmd_o,
    output logic [15:0] count_o,
    output logic [3:0] lg_leaves_o,
    output logic [3:0] lg_form_o,
    output logic [3:0] level_o,
    output logic [SymWidth-1:0] fold_factor_o,
    output logic [SymWidth-1:0] top_factor_o,
    output logic [SymWidth-1:0] lead_o,
    output logic [3:0] lg_deriv_rows_o,
    output logic [RowWidth-4:0] deriv_mask_o,

    // Tiles
    output acc_t form_tile_o,
    output acc_t work_tile_o,
    output acc_t next_tile_o,
    output acc_t root_tile_o,
    output acc_t coset_tile_o,
    output acc_t deriv_tile_o,
    output acc_t base_tile_o,

    // Ends of the engines
    input logic form_done_i,
    input logic prod_done_i,
    input logic deriv_done_i,
    input logic copy_done_i,
    input logic forney_done_i,
    input logic fill_done_i,
    input logic roots_done_i,
    input logic table_busy_i,
    input logic [RowWidth-1:0] first_row_i,
    input logic [RowWidth-1:0] last_row_i,

    // Passes of the transforms
    output logic       pass_valid_o,
    input  logic       pass_ready_i,
    output pass_t      pass_o,
    input  logic       pass_done_valid_i,
    input  pass_done_t pass_done_i,
    output logic       pass_active_o,
    output acc_t       pass_tile_o,

    output logic done_valid_o,
    output logic busy_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned SlotCols = Lanes / 4;
  localparam int unsigned ColBits = $clog2(SlotCols);
  localparam int unsigned GroupWidth = RowWidth - 3;
  localparam int unsigned ColWidth = $clog2(Cfg.half_symbols);
  localparam int unsigned Poly = Cfg.field_poly;
  localparam logic [3:0] NarrowCols = 4'(ColBits + 3);

  typedef logic [SymWidth-1:0] sym_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef sym_t [15:0][15:0] image_table_t;
  typedef sym_t [15:0] factor_table_t;

  function automatic image_table_t image_table();
    image_table_t images;
    for (int unsigned j = 0; j < 16; j++) begin
      for (int unsigned t = 0; t < 16; t++)
      images[j][t] = sym_t'(ev_loc_pkg::image(j, t, SymWidth));
    end
    return images;
  endfunction

  function automatic factor_table_t factor_table();
    factor_table_t factors;
    for (int unsigned j = 0; j < 16; j++) begin
      factors[j] = sym_t'(ev_loc_pkg::derivative_factor(j, SymWidth, Poly));
    end
    return factors;
  endfunction

  // s_j(v_j), the novel-basis coefficient of X_(2^j) in a monic polynomial of degree 2^j
  function automatic factor_table_t lead_table();
    factor_table_t leads;
    for (int unsigned j = 0; j < 16; j++) begin
      leads[j] = sym_t'(ev_loc_pkg::subspace_at_basis(j, SymWidth, Poly));
    end
    return leads;
  endfunction

  localparam image_table_t Images = image_table();
  localparam factor_table_t DerivFactors = factor_table();
  localparam factor_table_t Leads = lead_table();

  function automatic logic [3:0] ceil_lg(logic [15:0] value);
    logic [3:0] lg;
    lg = '0;
    for (int bit_index = 15; bit_index >= 0; bit_index--) begin
      if ((17'(1) << bit_index) >= 17'(value)) lg = 4'(bit_index);
    end
    return lg;
  endfunction

  // Command
  ev_loc_pkg::step_e state_q;
  ev_loc_pkg::step_e state_d;
  logic entry_q;
  loc_cmd_t cmd_q;
  logic [15:0] count_q;
  logic [3:0] lg_leaves_q;
  logic [3:0] level_q;
  sym_t fold_factor_q;
  sym_t top_factor_q;
  sym_t lead_q;
  logic one_chunk_q;
  row_t chunk_base_q;
  logic accept;
  logic xf_done;

  assign cmd_ready_o = (state_q == ev_loc_pkg::Idle);
  assign accept = cmd_valid_i && cmd_ready_o;

  // Tiles of a tree level: node count K = 2^(L - q), 2^(q+1) rows, in column block 0 while
  // K fits in one block, else wide with at least 2 x LANES columns
  function automatic acc_t tile_of(logic [1:0] array, logic [3:0] lg_nodes);
    acc_t tile;
    tile = '0;
    tile.array = array;
    tile.narrow = (32'(lg_nodes) <= ColBits);
    tile.lg_cols = (tile.narrow || lg_nodes < NarrowCols) ? NarrowCols : lg_nodes;
    return tile;
  endfunction

  logic [3:0] lg_form;
  logic [3:0] lg_nodes;
  logic [3:0] lg_root;
  logic [1:0] root_array;
  logic [1:0] coset_array;
  logic [1:0] deriv_array;

  assign lg_form = (lg_leaves_q > 4'd2) ? 4'd2 : lg_leaves_q;
  assign lg_nodes = lg_leaves_q - level_q;
  assign lg_root = (lg_leaves_q > 4'd2) ? lg_leaves_q : lg_leaves_q + 4'd1;
  assign root_array = {lg_leaves_q[0], 1'b0};
  assign coset_array = {lg_leaves_q[0], 1'b1};
  assign deriv_array = {!lg_leaves_q[0], 1'b0};

  assign form_tile_o = tile_of({lg_form[0], 1'b0}, lg_leaves_q - lg_form);
  assign work_tile_o = tile_of({level_q[0], 1'b0}, lg_nodes);
  assign next_tile_o = tile_of({!level_q[0], 1'b0}, lg_nodes - 4'd1);
  assign root_tile_o = tile_of(root_array, 4'd0);
  assign coset_tile_o = tile_of(coset_array, 4'd0);
  assign deriv_tile_o = tile_of(deriv_array, 4'd0);
  assign base_tile_o = tile_of(2'd0, 4'd0);

  // Transform of the current step
  logic xf_forward;
  logic [3:0] xf_lg_size;
  acc_t xf_tile;
  logic [ColWidth-1:0] xf_cols;
  sym_t xf_beta;
  logic xf_start;

  always_comb begin
    xf_forward = 1'b1;
    xf_lg_size = cmd_q.lg_n;
    xf_tile = base_tile_o;
    xf_cols = ColWidth'(1);
    xf_beta = '0;
    case (state_q)
      ev_loc_pkg::TreeInv, ev_loc_pkg::TreeFwd: begin
        xf_forward = (state_q == ev_loc_pkg::TreeFwd);
        xf_lg_size = level_q + 4'd1;
        xf_tile = work_tile_o;
        xf_cols = ColWidth'(1) << lg_nodes;
        xf_beta = (state_q == ev_loc_pkg::TreeFwd) ? sym_t'(1) << (level_q + 4'd1) : '0;
      end
      ev_loc_pkg::RootInv: begin
        xf_forward = 1'b0;
        xf_lg_size = lg_root;
        xf_tile = root_tile_o;
      end
      ev_loc_pkg::CosetFwd: begin
        xf_lg_size = cmd_q.lg_t;
        xf_tile = coset_tile_o;
        xf_beta = sym_t'(1) << cmd_q.lg_n;
      end
      ev_loc_pkg::DerivFwd: begin
        xf_tile = deriv_tile_o;
        if (one_chunk_q) begin
          xf_lg_size = cmd_q.lg_t;
          xf_beta = sym_t'(chunk_base_q);
        end
      end
      ev_loc_pkg::DeltaInv: begin
        xf_forward = 1'b0;
        xf_lg_size = cmd_q.lg_t;
        xf_beta = sym_t'(cmd_q.delta_row) & ~((sym_t'(1) << cmd_q.lg_t) - sym_t'(1));
      end
      ev_loc_pkg::DeltaFwd: xf_lg_size = cmd_q.lg_t;
      default: ;
    endcase
  end

  assign xf_start = entry_q && (state_q inside {ev_loc_pkg::TreeInv, ev_loc_pkg::TreeFwd,
                                                ev_loc_pkg::RootInv, ev_loc_pkg::CosetFwd,
                                                ev_loc_pkg::DerivFwd, ev_loc_pkg::RootsFwd,
                                                ev_loc_pkg::DeltaInv, ev_loc_pkg::DeltaFwd});

  ev_loc_xf #(
      .Cfg(Cfg),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t)
  ) u_xf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(xf_start),
      .forward_i(xf_forward),
      .lg_size_i(xf_lg_size),
      .lg_cols_i(xf_tile.lg_cols),
      .col_count_i(xf_cols),
      .beta_i(xf_beta),
      .done_o(xf_done),
      .pass_valid_o(pass_valid_o),
      .pass_ready_i(pass_ready_i),
      .pass_o(pass_o),
      .pass_done_valid_i(pass_done_valid_i),
      .pass_done_i(pass_done_i),
      .pass_active_o(pass_active_o)
  );

  assign pass_tile_o = xf_tile;

  // Sequence
  always_comb begin
    state_d = state_q;
    case (state_q)
      ev_loc_pkg::Idle: begin
        if (accept) begin
          case (cmd_i.op)
            ev_pkg::LocRoots: state_d = ev_loc_pkg::Kes;
            ev_pkg::LocDelta: state_d = ev_loc_pkg::Unit;
            default: state_d = (bad_count_i == '0) ? ev_loc_pkg::Ones : ev_loc_pkg::Form;
          endcase
        end
      end
      ev_loc_pkg::Ones: if (copy_done_i) state_d = ev_loc_pkg::Table;
      ev_loc_pkg::Form: begin
        if (form_done_i) begin
          if (lg_leaves_q <= 4'd2) state_d = ev_loc_pkg::RootInv;
          else if (lg_form + 4'd1 == lg_leaves_q) state_d = ev_loc_pkg::RootProd;
          else state_d = ev_loc_pkg::TreeInv;
        end
      end
      ev_loc_pkg::TreeInv: if (xf_done) state_d = ev_loc_pkg::TreeFwd;
      ev_loc_pkg::TreeFwd: if (xf_done) state_d = ev_loc_pkg::Prod;
      ev_loc_pkg::Prod: begin
        if (prod_done_i) begin
          state_d = (level_q + 4'd2 == lg_leaves_q) ? ev_loc_pkg::RootProd : ev_loc_pkg::TreeInv;
        end
      end
      ev_loc_pkg::RootProd: if (prod_done_i) state_d = ev_loc_pkg::RootInv;
      ev_loc_pkg::RootInv: if (xf_done) state_d = ev_loc_pkg::Deriv;
      ev_loc_pkg::Deriv: if (deriv_done_i) state_d = ev_loc_pkg::CosetFwd;
      ev_loc_pkg::CosetFwd: if (xf_done) state_d = ev_loc_pkg::DerivFwd;
      ev_loc_pkg::DerivFwd: if (xf_done) state_d = ev_loc_pkg::Copy;
      ev_loc_pkg::Copy: begin
        if (copy_done_i) begin
          state_d = (cmd_q.op == ev_pkg::LocDelta) ? ev_loc_pkg::Finish : ev_loc_pkg::Table;
        end
      end
      ev_loc_pkg::Table: begin
        if (!table_busy_i) state_d = (count_q == '0) ? ev_loc_pkg::Finish : ev_loc_pkg::Forney;
      end
      ev_loc_pkg::Forney: if (forney_done_i) state_d = ev_loc_pkg::Finish;
      ev_loc_pkg::Kes: if (fill_done_i) state_d = ev_loc_pkg::RootsFwd;
      ev_loc_pkg::RootsFwd: if (xf_done) state_d = ev_loc_pkg::Roots;
      ev_loc_pkg::Roots: if (roots_done_i) state_d = ev_loc_pkg::Finish;
      ev_loc_pkg::Unit: if (fill_done_i) state_d = ev_loc_pkg::DeltaInv;
      ev_loc_pkg::DeltaInv: if (xf_done) state_d = ev_loc_pkg::DeltaFwd;
      ev_loc_pkg::DeltaFwd: if (xf_done) state_d = ev_loc_pkg::Copy;
      ev_loc_pkg::Finish: state_d = ev_loc_pkg::Idle;
      default: state_d = ev_loc_pkg::Idle;
    endcase
  end

  // One chunk holds B when its lowest and highest rows share a chunk. Chunks of fewer than
  // eight rows keep the N-point transform, whose values the Forney walk reads by row.
  logic one_chunk;

  assign one_chunk = (cmd_q.lg_t >= 4'd3) &&
      ((first_row_i >> cmd_q.lg_t) == (last_row_i >> cmd_q.lg_t));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ev_loc_pkg::Idle;
      entry_q <= 1'b0;
      cmd_q <= '0;
      count_q <= '0;
      lg_leaves_q <= '0;
      level_q <= '0;
      fold_factor_q <= '0;
      top_factor_q <= '0;
      lead_q <= '0;
      one_chunk_q <= 1'b0;
      chunk_base_q <= '0;
    end else begin
      state_q <= state_d;
      entry_q <= (state_d != state_q);
      if (accept) begin
        cmd_q <= cmd_i;
        count_q <= bad_count_i;
        lg_leaves_q <= ceil_lg(bad_count_i);
        fold_factor_q <= Images[cmd_i.lg_t][cmd_i.lg_n];
        top_factor_q <= DerivFactors[cmd_i.lg_t];
        lead_q <= ((bad_count_i & (bad_count_i - 16'd1)) == '0) ? Leads[ceil_lg(bad_count_i)] : '0;
        one_chunk_q <= 1'b0;
      end
      if (state_q == ev_loc_pkg::Form && form_done_i) begin
        level_q <= lg_form;
        one_chunk_q <= one_chunk;
        chunk_base_q <= first_row_i & ~((row_t'(1) << cmd_q.lg_t) - row_t'(1));
      end
      if ((state_q == ev_loc_pkg::Prod || state_q == ev_loc_pkg::RootProd) && prod_done_i) begin
        level_q <= level_q + 4'd1;
      end
    end
  end

  assign step_o = state_q;
  assign entry_o = entry_q;
  assign cmd_o = cmd_q;
  assign count_o = count_q;
  assign lg_leaves_o = lg_leaves_q;
  assign lg_form_o = lg_form;
  assign level_o = level_q;
  assign fold_factor_o = fold_factor_q;
  assign top_factor_o = top_factor_q;
  assign lead_o = lead_q;
  assign lg_deriv_rows_o = one_chunk_q ? cmd_q.lg_t : cmd_q.lg_n;
  assign deriv_mask_o = one_chunk_q ? GroupWidth'(((1 << cmd_q.lg_t) - 1) >> 3) : '1;

  assign done_valid_o = (state_q == ev_loc_pkg::Finish);
  assign busy_o = (state_q != ev_loc_pkg::Idle);

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xf_done |-> state_q inside {ev_loc_pkg::TreeInv, ev_loc_pkg::TreeFwd, ev_loc_pkg::RootInv,
                                  ev_loc_pkg::CosetFwd, ev_loc_pkg::DerivFwd,
                                  ev_loc_pkg::RootsFwd, ev_loc_pkg::DeltaInv,
                                  ev_loc_pkg::DeltaFwd})
  else $error("ev_loc_ctrl: transform done outside a transform step");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == ev_loc_pkg::Forney |-> !table_busy_i)
  else $error("ev_loc_ctrl: Forney walk while the table is filled");
`endif

endmodule
