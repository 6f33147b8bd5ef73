// Erasure locator, Forney factors and root search. LocBuild forms Lambda_B by a product tree:
// the bottom nodes are formed directly from the bad rows, and every level above runs two
// transforms per child on ev_xform (through ev_seq's pass port, on this unit's store) before
// the children are multiplied point by point. The root's coefficients give the derivative and
// the coset fold, whose transforms fill the coset (scale) table and, through a pipelined
// inverter, the Forney table. LocRoots and LocDelta reuse the store and the pass port.

module ev_loc #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type arr_req_t = logic,
    parameter type arr_rsp_t = logic,
    parameter type pass_t = logic,
    parameter type pass_done_t = logic,
    parameter type loc_cmd_t = logic,
    parameter type loc_done_t = logic,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned SymWidth = Cfg.sym_width,
    localparam int unsigned Slots = ev_pkg::AccessSlots
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  loc_cmd_t cmd_i,

    output logic      done_valid_o,
    output loc_done_t done_o,

    input logic [(1 << RowWidth)-1:0] bad_rows_i,
    input logic [15:0] bad_count_i,

    output logic       pass_valid_o,
    input  logic       pass_ready_i,
    output pass_t      pass_o,
    input  logic       pass_done_valid_i,
    input  pass_done_t pass_done_i,

    input  logic     buf_req_valid_i,
    input  arr_req_t buf_req_i,
    output arr_rsp_t buf_rsp_o,

    input  logic                           scale_req_valid_i,
    input  logic [Slots-1:0][RowWidth-1:0] scale_req_row_i,
    output logic [Slots-1:0][SymWidth-1:0] scale_factor_o,

    input  logic                           forney_req_valid_i,
    input  logic [Slots-1:0][RowWidth-1:0] forney_req_row_i,
    output logic [Slots-1:0][SymWidth-1:0] forney_factor_o,

    input  logic                kes_coef_valid_i,
    output logic                kes_coef_ready_o,
    input  logic [SymWidth-1:0] kes_coef_i,
    input  logic                kes_coef_last_i,

    output logic                mark_valid_o,
    input  logic                mark_ready_i,
    output logic [RowWidth-1:0] mark_row_o,

    output logic busy_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned SlotCols = Lanes / 4;
  localparam int unsigned ColBits = $clog2(SlotCols);
  localparam int unsigned Banks = 2 * Lanes;
  localparam int unsigned MaxRows = 1 << RowWidth;
  localparam int unsigned StoreSymbols = MaxRows * ((SlotCols > 4) ? SlotCols : 4);
  localparam int unsigned GroupWidth = RowWidth - 3;
  localparam int unsigned ColWidth = $clog2(Cfg.half_symbols);
  localparam int unsigned ScaleRows = (MaxRows / 2 > 16) ? MaxRows / 2 : 16;
  localparam int unsigned ScaleWords = ScaleRows / Slots;
  localparam int unsigned ScaleAddrWidth = $clog2(ScaleWords);
  localparam int unsigned ForneyAddrWidth = $clog2(MaxRows / Slots);
  localparam int unsigned Poly = Cfg.field_poly;
  localparam logic [3:0] NarrowCols = 4'(ColBits + 3);

  typedef logic [SymWidth-1:0] sym_t;
  typedef logic [RowWidth-1:0] row_t;

  // One own access of the store: eight rows of one column block of a tile
  typedef struct packed {
    logic write;
    logic [1:0] array;
    logic narrow;
    logic [3:0] lg_cols;
    logic [GroupWidth-1:0] group;
    logic [RowWidth-1:0] block;
    logic [Banks-1:0] sym_en;
    sym_t [Banks-1:0] wdata;
  } acc_t;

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

  localparam image_table_t Images = image_table();
  localparam factor_table_t DerivFactors = factor_table();

  function automatic logic [3:0] ceil_lg(logic [15:0] value);
    logic [3:0] lg;
    lg = '0;
    for (int bit_index = 15; bit_index >= 0; bit_index--) begin
      if ((17'(1) << bit_index) >= 17'(value)) lg = 4'(bit_index);
    end
    return lg;
  endfunction

  // Command
  typedef enum logic [4:0] {
    Idle,
    Ones,
    Form,
    TreeInv,
    TreeFwd,
    Prod,
    RootInv,
    Deriv,
    CosetFwd,
    DerivFwd,
    Copy,
    Forney,
    Kes,
    RootsFwd,
    Roots,
    Unit,
    DeltaInv,
    DeltaFwd,
    Finish
  } state_e;

  state_e state_q;
  state_e state_d;
  logic entry_q;
  ev_pkg::loc_op_e op_q;
  logic [3:0] lg_t_q;
  logic [3:0] lg_n_q;
  logic [15:0] n_q;
  row_t delta_row_q;
  logic [15:0] degree_q;
  logic [15:0] count_q;
  logic [3:0] lg_leaves_q;
  logic [3:0] level_q;
  sym_t fold_factor_q;
  sym_t top_factor_q;
  logic accept;

  assign cmd_ready_o = (state_q == Idle);
  assign accept = cmd_valid_i && cmd_ready_o;

  // Engines
  logic form_done;
  logic prod_done;
  logic deriv_done;
  logic copy_done;
  logic forney_done;
  logic fill_done;
  logic roots_done;
  logic xf_done;
  logic [2:0] form_valid;
  logic [2:0] prod_valid;
  logic [2:0] deriv_valid;
  logic [2:0] copy_valid;
  logic [2:0] forney_valid;
  logic [2:0] fill_valid;
  logic [2:0] roots_valid;
  acc_t [2:0] form_acc;
  acc_t [2:0] prod_acc;
  acc_t [2:0] deriv_acc;
  acc_t [2:0] copy_acc;
  acc_t [2:0] forney_acc;
  acc_t [2:0] fill_acc;
  acc_t [2:0] roots_acc;
  arr_rsp_t acc_rsp;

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
  logic [3:0] lg_parents;
  logic [1:0] work_array;
  logic [1:0] next_array;
  logic [1:0] root_array;
  logic [1:0] coset_array;
  logic [1:0] deriv_array;
  acc_t work_tile;
  acc_t next_tile;
  acc_t root_tile;
  acc_t coset_tile;
  acc_t deriv_tile;
  acc_t base_tile;

  assign lg_form = (lg_leaves_q > 4'd2) ? 4'd2 : lg_leaves_q;
  assign lg_nodes = lg_leaves_q - level_q;
  assign lg_parents = lg_nodes - 4'd1;
  assign work_array = {level_q[0], 1'b0};
  assign next_array = {!level_q[0], 1'b0};
  assign root_array = {lg_leaves_q[0], 1'b0};
  assign coset_array = {lg_leaves_q[0], 1'b1};
  assign deriv_array = {!lg_leaves_q[0], 1'b0};
  assign work_tile = tile_of(work_array, lg_nodes);
  assign next_tile = tile_of(next_array, lg_parents);
  assign root_tile = tile_of(root_array, 4'd0);
  assign coset_tile = tile_of(coset_array, 4'd0);
  assign deriv_tile = tile_of(deriv_array, 4'd0);
  assign base_tile = tile_of(2'd0, 4'd0);

  // Transform of the current state
  logic xf_forward;
  logic [3:0] xf_lg_size;
  // Only the tile's array, layout and width reach the passes
  /* verilator lint_off UNUSEDSIGNAL */
  acc_t xf_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ColWidth-1:0] xf_cols;
  sym_t xf_beta;
  logic xf_start;
  logic pass_active;

  always_comb begin
    xf_forward = 1'b1;
    xf_lg_size = lg_n_q;
    xf_tile = base_tile;
    xf_cols = ColWidth'(1);
    xf_beta = '0;
    case (state_q)
      TreeInv, TreeFwd: begin
        xf_forward = (state_q == TreeFwd);
        xf_lg_size = level_q + 4'd1;
        xf_tile = work_tile;
        xf_cols = ColWidth'(1) << lg_nodes;
        xf_beta = (state_q == TreeFwd) ? sym_t'(1) << (level_q + 4'd1) : '0;
      end
      RootInv: begin
        xf_forward = 1'b0;
        xf_lg_size = lg_leaves_q + 4'd1;
        xf_tile = root_tile;
      end
      CosetFwd: begin
        xf_lg_size = lg_t_q;
        xf_tile = coset_tile;
        xf_beta = sym_t'(1) << lg_n_q;
      end
      DerivFwd: xf_tile = deriv_tile;
      DeltaInv: begin
        xf_forward = 1'b0;
        xf_lg_size = lg_t_q;
        xf_beta = sym_t'(delta_row_q) & ~((sym_t'(1) << lg_t_q) - sym_t'(1));
      end
      DeltaFwd: xf_lg_size = lg_t_q;
      default:  ;
    endcase
  end

  assign xf_start = entry_q && (state_q == TreeInv || state_q == TreeFwd || state_q == RootInv ||
                                state_q == CosetFwd || state_q == DerivFwd ||
                                state_q == RootsFwd || state_q == DeltaInv ||
                                state_q == DeltaFwd);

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
      .pass_active_o(pass_active)
  );

  // Sequence
  always_comb begin
    state_d = state_q;
    case (state_q)
      Idle: begin
        if (accept) begin
          case (cmd_i.op)
            ev_pkg::LocRoots: state_d = Kes;
            ev_pkg::LocDelta: state_d = Unit;
            default: state_d = (bad_count_i == '0) ? Ones : Form;
          endcase
        end
      end
      Ones: if (copy_done) state_d = Finish;
      Form: if (form_done) state_d = (lg_leaves_q <= 4'd2) ? RootInv : TreeInv;
      TreeInv: if (xf_done) state_d = TreeFwd;
      TreeFwd: if (xf_done) state_d = Prod;
      Prod: if (prod_done) state_d = (level_q + 4'd1 == lg_leaves_q) ? RootInv : TreeInv;
      RootInv: if (xf_done) state_d = Deriv;
      Deriv: if (deriv_done) state_d = CosetFwd;
      CosetFwd: if (xf_done) state_d = DerivFwd;
      DerivFwd: if (xf_done) state_d = Copy;
      Copy: if (copy_done) state_d = (op_q == ev_pkg::LocDelta) ? Finish : Forney;
      Forney: if (forney_done) state_d = Finish;
      Kes: if (fill_done) state_d = RootsFwd;
      RootsFwd: if (xf_done) state_d = Roots;
      Roots: if (roots_done) state_d = Finish;
      Unit: if (fill_done) state_d = DeltaInv;
      DeltaInv: if (xf_done) state_d = DeltaFwd;
      DeltaFwd: if (xf_done) state_d = Copy;
      Finish: state_d = Idle;
      default: state_d = Idle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Idle;
      entry_q <= 1'b0;
      op_q <= ev_pkg::LocBuild;
      lg_t_q <= '0;
      lg_n_q <= '0;
      n_q <= '0;
      delta_row_q <= '0;
      degree_q <= '0;
      count_q <= '0;
      lg_leaves_q <= '0;
      level_q <= '0;
      fold_factor_q <= '0;
      top_factor_q <= '0;
    end else begin
      state_q <= state_d;
      entry_q <= (state_d != state_q);
      if (accept) begin
        op_q <= cmd_i.op;
        lg_t_q <= cmd_i.lg_t;
        lg_n_q <= cmd_i.lg_n;
        n_q <= cmd_i.n;
        delta_row_q <= cmd_i.delta_row;
        degree_q <= cmd_i.degree;
        count_q <= bad_count_i;
        lg_leaves_q <= ceil_lg(bad_count_i);
        fold_factor_q <= Images[cmd_i.lg_t][cmd_i.lg_n];
        top_factor_q <= DerivFactors[cmd_i.lg_t];
      end
      if (state_q == Form && form_done) level_q <= lg_form;
      if (state_q == Prod && prod_done) level_q <= level_q + 4'd1;
    end
  end

  ev_loc_form #(
      .Cfg  (Cfg),
      .acc_t(acc_t)
  ) u_form (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(entry_q && state_q == Form),
      .lg_leaves_i(lg_leaves_q),
      .lg_node_i(lg_form[1:0]),
      .count_i(count_q),
      .bad_rows_i(bad_rows_i),
      .tile_i(tile_of({lg_form[0], 1'b0}, lg_leaves_q - lg_form)),
      .copy_array_i({lg_form[0], 1'b1}),
      .copy_i(lg_leaves_q != lg_form),
      .acc_valid_o(form_valid),
      .acc_o(form_acc),
      .done_o(form_done)
  );

  ev_loc_prod #(
      .Cfg(Cfg),
      .acc_t(acc_t),
      .arr_rsp_t(arr_rsp_t)
  ) u_prod (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(entry_q && state_q == Prod),
      .lg_rows_i(level_q + 4'd1),
      .lg_children_i(lg_nodes),
      .work_i(work_tile),
      .saved_array_i({level_q[0], 1'b1}),
      .out_i(next_tile),
      .out_copy_array_i({!level_q[0], 1'b1}),
      .out_copy_i(level_q + 4'd1 != lg_leaves_q),
      .acc_valid_o(prod_valid),
      .acc_o(prod_acc),
      .rsp_i(acc_rsp),
      .done_o(prod_done)
  );

  ev_loc_deriv #(
      .Cfg(Cfg),
      .acc_t(acc_t),
      .arr_rsp_t(arr_rsp_t)
  ) u_deriv (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(entry_q && state_q == Deriv),
      .lg_coefs_i(lg_leaves_q + 4'd1),
      .lg_t_i(lg_t_q),
      .lg_n_i(lg_n_q),
      .root_i(root_tile),
      .coset_array_i(coset_array),
      .deriv_array_i(deriv_array),
      .fold_factor_i(fold_factor_q),
      .top_factor_i(top_factor_q),
      .acc_valid_o(deriv_valid),
      .acc_o(deriv_acc),
      .rsp_i(acc_rsp),
      .done_o(deriv_done)
  );

  // Coset and g_j values go to the scale table
  logic [Slots-1:0] scale_wr_en;
  logic [ScaleAddrWidth-1:0] scale_wr_addr;
  sym_t [Slots-1:0] scale_wr_data;

  ev_loc_copy #(
      .Cfg(Cfg),
      .acc_t(acc_t),
      .arr_rsp_t(arr_rsp_t),
      .TableRows(ScaleRows)
  ) u_copy (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(entry_q && (state_q == Copy || state_q == Ones)),
      .ones_i(state_q == Ones),
      .lg_rows_i(lg_t_q),
      .tile_i(op_q == ev_pkg::LocDelta ? base_tile : coset_tile),
      .acc_valid_o(copy_valid),
      .acc_o(copy_acc),
      .rsp_i(acc_rsp),
      .table_en_o(scale_wr_en),
      .table_addr_o(scale_wr_addr),
      .table_data_o(scale_wr_data),
      .done_o(copy_done)
  );

  logic [Slots-1:0] forney_wr_en;
  logic [ForneyAddrWidth-1:0] forney_wr_addr;
  sym_t [Slots-1:0] forney_wr_data;

  ev_loc_forney #(
      .Cfg(Cfg),
      .acc_t(acc_t),
      .arr_rsp_t(arr_rsp_t)
  ) u_forney (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(entry_q && state_q == Forney),
      .lg_t_i(lg_t_q),
      .lg_n_i(lg_n_q),
      .bad_rows_i(bad_rows_i),
      .tile_i(deriv_tile),
      .top_factor_i(top_factor_q),
      .acc_valid_o(forney_valid),
      .acc_o(forney_acc),
      .rsp_i(acc_rsp),
      .table_en_o(forney_wr_en),
      .table_addr_o(forney_wr_addr),
      .table_data_o(forney_wr_data),
      .done_o(forney_done)
  );

  ev_loc_fill #(
      .Cfg  (Cfg),
      .acc_t(acc_t)
  ) u_fill (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(entry_q && (state_q == Kes || state_q == Unit)),
      .stream_i(state_q == Kes),
      .lg_rows_i(state_q == Kes ? lg_n_q : lg_t_q),
      .unit_row_i(delta_row_q & row_t'((1 << lg_t_q) - 1)),
      .tile_i(base_tile),
      .coef_valid_i(kes_coef_valid_i),
      .coef_ready_o(kes_coef_ready_o),
      .coef_i(kes_coef_i),
      .coef_last_i(kes_coef_last_i),
      .acc_valid_o(fill_valid),
      .acc_o(fill_acc),
      .done_o(fill_done)
  );

  logic roots_fail;
  logic [15:0] roots_count;
  logic [15:0] roots_new;

  ev_loc_roots #(
      .Cfg(Cfg),
      .acc_t(acc_t),
      .arr_rsp_t(arr_rsp_t)
  ) u_roots (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(entry_q && state_q == Roots),
      .lg_n_i(lg_n_q),
      .lg_t_i(lg_t_q),
      .n_i(n_q),
      .degree_i(degree_q),
      .bad_count_i(count_q),
      .bad_rows_i(bad_rows_i),
      .tile_i(base_tile),
      .acc_valid_o(roots_valid),
      .acc_o(roots_acc),
      .rsp_i(acc_rsp),
      .mark_valid_o(mark_valid_o),
      .mark_ready_i(mark_ready_i),
      .mark_row_o(mark_row_o),
      .done_o(roots_done),
      .fail_o(roots_fail),
      .roots_o(roots_count),
      .new_roots_o(roots_new)
  );

  // Own accesses of the running step
  logic [2:0] acc_valid;
  acc_t [2:0] acc;

  always_comb begin
    acc_valid = '0;
    acc = '0;
    case (state_q)
      Form: begin
        acc_valid = form_valid;
        acc = form_acc;
      end
      Prod: begin
        acc_valid = prod_valid;
        acc = prod_acc;
      end
      Deriv: begin
        acc_valid = deriv_valid;
        acc = deriv_acc;
      end
      Ones, Copy: begin
        acc_valid = copy_valid;
        acc = copy_acc;
      end
      Forney: begin
        acc_valid = forney_valid;
        acc = forney_acc;
      end
      Kes, Unit: begin
        acc_valid = fill_valid;
        acc = fill_acc;
      end
      Roots: begin
        acc_valid = roots_valid;
        acc = roots_acc;
      end
      default: ;
    endcase
  end

  ev_loc_store #(
      .Cfg(Cfg),
      .Symbols(StoreSymbols),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .acc_t(acc_t)
  ) u_store (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pass_active_i(pass_active),
      .pass_array_i(xf_tile.array),
      .pass_narrow_i(xf_tile.narrow),
      .buf_req_valid_i(buf_req_valid_i),
      .buf_req_i(buf_req_i),
      .buf_rsp_o(buf_rsp_o),
      .acc_valid_i(acc_valid),
      .acc_i(acc),
      .acc_rsp_o(acc_rsp)
  );

  // Factor tables
  ev_loc_table #(
      .Rows(ScaleRows),
      .SymWidth(SymWidth),
      .RowWidth(RowWidth)
  ) u_scale_table (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rd_valid_i(scale_req_valid_i),
      .rd_row_i(scale_req_row_i),
      .rd_data_o(scale_factor_o),
      .wr_en_i(scale_wr_en),
      .wr_addr_i(scale_wr_addr),
      .wr_data_i(scale_wr_data)
  );

  ev_loc_table #(
      .Rows(MaxRows),
      .SymWidth(SymWidth),
      .RowWidth(RowWidth)
  ) u_forney_table (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rd_valid_i(forney_req_valid_i),
      .rd_row_i(forney_req_row_i),
      .rd_data_o(forney_factor_o),
      .wr_en_i(forney_wr_en),
      .wr_addr_i(forney_wr_addr),
      .wr_data_i(forney_wr_data)
  );

  // Done
  always_comb begin
    done_valid_o = (state_q == Finish);
    done_o = '0;
    if (op_q == ev_pkg::LocRoots) begin
      done_o.fail = roots_fail;
      done_o.roots = roots_count;
      done_o.new_roots = roots_new;
    end
  end

  assign busy_o = (state_q != Idle);

  // Assertions
`ifndef SYNTHESIS
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) open_q <= 1'b0;
    else if (accept) open_q <= 1'b1;
    else if (done_valid_o) open_q <= 1'b0;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> open_q)
  else $error("ev_loc: done without a command");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |=> !done_valid_o)
  else $error("ev_loc: done longer than one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (form_done -> state_q == Form) && (prod_done -> state_q == Prod) &&
      (deriv_done -> state_q == Deriv) && (forney_done -> state_q == Forney) &&
      (copy_done -> state_q inside {Copy, Ones}) && (fill_done -> state_q inside {Kes, Unit}) &&
      (roots_done -> state_q == Roots))
  else $error("ev_loc: step done outside its step");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xf_done |-> state_q inside {TreeInv, TreeFwd, RootInv, CosetFwd, DerivFwd, RootsFwd,
                                  DeltaInv, DeltaFwd})
  else $error("ev_loc: transform done outside a transform step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_valid_o |-> busy_o)
  else $error("ev_loc: pass outside a command");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kes_coef_valid_i && kes_coef_ready_o |-> state_q == Kes)
  else $error("ev_loc: coefficient taken outside LocRoots");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_valid_o |-> state_q == Roots)
  else $error("ev_loc: mark outside LocRoots");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && cmd_i.op == ev_pkg::LocBuild |-> 32'(bad_count_i) <= (1 << cmd_i.lg_t))
  else $error("ev_loc: more bad rows than n - k");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> cmd_i.lg_t < cmd_i.lg_n && 32'(cmd_i.lg_n) <= RowWidth)
  else $error("ev_loc: sizes outside the build");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      bad_rows_i
  ) |-> state_q inside {Idle, Roots, Finish})
  else $error("ev_loc: bad-row bitmap changed during a command that reads it");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (scale_req_valid_i || forney_req_valid_i) |-> !(|scale_wr_en) && !(|forney_wr_en))
  else $error("ev_loc: table read while the table is written");
`endif

endmodule
