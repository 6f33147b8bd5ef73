// Erasure locator, Forney factors and root search. LocBuild forms Lambda_B by a product tree:
// the bottom nodes are formed directly from the bad rows, and every level above runs two
// transforms per child on ev_xform (through ev_seq's pass port, on this unit's store) before
// the children are multiplied point by point. The root's coefficients give the derivative and
// the coset fold, whose transforms fill the coset (scale) table and, through a pipelined
// inverter, the Forney table. LocRoots and LocDelta reuse the store and the pass port. The
// sequence lives in ev_loc_ctrl, and this module joins the engines, the store and the tables.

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
  localparam int unsigned Banks = 2 * Lanes;
  localparam int unsigned SlotCols = Lanes / 4;
  localparam int unsigned MaxRows = 1 << RowWidth;
  localparam int unsigned StoreSymbols = MaxRows * ((SlotCols > 4) ? SlotCols : 4);
  localparam int unsigned GroupWidth = RowWidth - 3;
  localparam int unsigned ScaleRows = (MaxRows / 2 > 16) ? MaxRows / 2 : 16;
  localparam int unsigned ScaleWords = ScaleRows / Slots;
  localparam int unsigned ScaleAddrWidth = $clog2(ScaleWords);
  localparam int unsigned ForneyAddrWidth = $clog2(MaxRows / Slots);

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

  // Sequence
  ev_loc_pkg::step_e step;
  logic entry;
  loc_cmd_t cmd;
  logic [15:0] count;
  logic [3:0] lg_leaves;
  logic [3:0] lg_form;
  logic [3:0] level;
  sym_t fold_factor;
  sym_t top_factor;
  sym_t lead;
  logic [3:0] lg_deriv_rows;
  logic [GroupWidth-1:0] deriv_mask;
  acc_t form_tile;
  acc_t work_tile;
  acc_t next_tile;
  acc_t root_tile;
  acc_t coset_tile;
  acc_t deriv_tile;
  acc_t base_tile;
  logic pass_active;
  // Only the array and the layout of the pass tile reach the store
  /* verilator lint_off UNUSEDSIGNAL */
  acc_t pass_tile;
  /* verilator lint_on UNUSEDSIGNAL */

  logic form_done;
  logic prod_done;
  logic deriv_done;
  logic copy_done;
  logic forney_done;
  logic fill_done;
  logic roots_done;
  logic table_busy;
  row_t first_row;
  row_t last_row;

  ev_loc_ctrl #(
      .Cfg(Cfg),
      .loc_cmd_t(loc_cmd_t),
      .acc_t(acc_t),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t)
  ) u_ctrl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cmd_valid_i(cmd_valid_i),
      .cmd_ready_o(cmd_ready_o),
      .cmd_i(cmd_i),
      .bad_count_i(bad_count_i),
      .step_o(step),
      .entry_o(entry),
      .cmd_o(cmd),
      .count_o(count),
      .lg_leaves_o(lg_leaves),
      .lg_form_o(lg_form),
      .level_o(level),
      .fold_factor_o(fold_factor),
      .top_factor_o(top_factor),
      .lead_o(lead),
      .lg_deriv_rows_o(lg_deriv_rows),
      .deriv_mask_o(deriv_mask),
      .form_tile_o(form_tile),
      .work_tile_o(work_tile),
      .next_tile_o(next_tile),
      .root_tile_o(root_tile),
      .coset_tile_o(coset_tile),
      .deriv_tile_o(deriv_tile),
      .base_tile_o(base_tile),
      .form_done_i(form_done),
      .prod_done_i(prod_done),
      .deriv_done_i(deriv_done),
      .copy_done_i(copy_done),
      .forney_done_i(forney_done),
      .fill_done_i(fill_done),
      .roots_done_i(roots_done),
      .table_busy_i(table_busy),
      .first_row_i(first_row),
      .last_row_i(last_row),
      .pass_valid_o(pass_valid_o),
      .pass_ready_i(pass_ready_i),
      .pass_o(pass_o),
      .pass_done_valid_i(pass_done_valid_i),
      .pass_done_i(pass_done_i),
      .pass_active_o(pass_active),
      .pass_tile_o(pass_tile),
      .done_valid_o(done_valid_o),
      .busy_o(busy_o)
  );

  // Engines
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

  ev_loc_form #(
      .Cfg  (Cfg),
      .acc_t(acc_t)
  ) u_form (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(entry && step == ev_loc_pkg::Form),
      .lg_leaves_i(lg_leaves),
      .lg_node_i(lg_form[1:0]),
      .count_i(count),
      .bad_rows_i(bad_rows_i),
      .tile_i(form_tile),
      .copy_array_i({lg_form[0], 1'b1}),
      .copy_i(lg_leaves != lg_form),
      .acc_valid_o(form_valid),
      .acc_o(form_acc),
      .done_o(form_done),
      .first_row_o(first_row),
      .last_row_o(last_row)
  );

  ev_loc_prod #(
      .Cfg(Cfg),
      .acc_t(acc_t),
      .arr_rsp_t(arr_rsp_t)
  ) u_prod (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(entry && (step == ev_loc_pkg::Prod || step == ev_loc_pkg::RootProd)),
      .lg_rows_i(level + 4'd1),
      .lg_children_i(lg_leaves - level),
      .work_i(work_tile),
      .saved_array_i({level[0], 1'b1}),
      .out_i(next_tile),
      .out_copy_array_i({!level[0], 1'b1}),
      .out_copy_i(level + 4'd1 != lg_leaves),
      .top_i(step == ev_loc_pkg::RootProd),
      .lead_i(lead),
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
      .start_i(entry && step == ev_loc_pkg::Deriv),
      .lg_coefs_i(lg_leaves + 4'd1),
      .lg_t_i(cmd.lg_t),
      .lg_deriv_rows_i(lg_deriv_rows),
      .root_i(root_tile),
      .coset_array_i(coset_tile.array),
      .deriv_array_i(deriv_tile.array),
      .fold_factor_i(fold_factor),
      .top_factor_i(top_factor),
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
      .start_i(entry && (step == ev_loc_pkg::Copy || step == ev_loc_pkg::Ones)),
      .ones_i(step == ev_loc_pkg::Ones),
      .lg_rows_i(cmd.lg_t),
      .tile_i(cmd.op == ev_pkg::LocDelta ? base_tile : coset_tile),
      .acc_valid_o(copy_valid),
      .acc_o(copy_acc),
      .rsp_i(acc_rsp),
      .table_en_o(scale_wr_en),
      .table_addr_o(scale_wr_addr),
      .table_data_o(scale_wr_data),
      .done_o(copy_done)
  );

  // Forney factors, after the table is set to ones at the start of LocBuild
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
      .start_i(entry && step == ev_loc_pkg::Forney),
      .fill_i(entry && (step == ev_loc_pkg::Form || step == ev_loc_pkg::Ones)),
      .read_mask_i(deriv_mask),
      .lg_t_i(cmd.lg_t),
      .lg_n_i(cmd.lg_n),
      .bad_rows_i(bad_rows_i),
      .tile_i(deriv_tile),
      .top_factor_i(top_factor),
      .acc_valid_o(forney_valid),
      .acc_o(forney_acc),
      .rsp_i(acc_rsp),
      .table_en_o(forney_wr_en),
      .table_addr_o(forney_wr_addr),
      .table_data_o(forney_wr_data),
      .done_o(forney_done),
      .fill_busy_o(table_busy)
  );

  ev_loc_fill #(
      .Cfg  (Cfg),
      .acc_t(acc_t)
  ) u_fill (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(entry && (step == ev_loc_pkg::Kes || step == ev_loc_pkg::Unit)),
      .stream_i(step == ev_loc_pkg::Kes),
      .lg_rows_i(step == ev_loc_pkg::Kes ? cmd.lg_n : cmd.lg_t),
      .unit_row_i(cmd.delta_row & row_t'((1 << cmd.lg_t) - 1)),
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
      .start_i(entry && step == ev_loc_pkg::Roots),
      .lg_n_i(cmd.lg_n),
      .lg_t_i(cmd.lg_t),
      .n_i(cmd.n),
      .degree_i(cmd.degree),
      .bad_count_i(count),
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
    case (step)
      ev_loc_pkg::Form: begin
        acc_valid = form_valid;
        acc = form_acc;
      end
      ev_loc_pkg::Prod, ev_loc_pkg::RootProd: begin
        acc_valid = prod_valid;
        acc = prod_acc;
      end
      ev_loc_pkg::Deriv: begin
        acc_valid = deriv_valid;
        acc = deriv_acc;
      end
      ev_loc_pkg::Ones, ev_loc_pkg::Copy: begin
        acc_valid = copy_valid;
        acc = copy_acc;
      end
      ev_loc_pkg::Forney: begin
        acc_valid = forney_valid;
        acc = forney_acc;
      end
      ev_loc_pkg::Kes, ev_loc_pkg::Unit: begin
        acc_valid = fill_valid;
        acc = fill_acc;
      end
      ev_loc_pkg::Roots: begin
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
      .pass_array_i(pass_tile.array),
      .pass_narrow_i(pass_tile.narrow),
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
    done_o = '0;
    if (cmd.op == ev_pkg::LocRoots) begin
      done_o.fail = roots_fail;
      done_o.roots = roots_count;
      done_o.new_roots = roots_new;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic open_q;
  logic accept;

  assign accept = cmd_valid_i && cmd_ready_o;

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
      (form_done -> step == ev_loc_pkg::Form) &&
      (prod_done -> step inside {ev_loc_pkg::Prod, ev_loc_pkg::RootProd}) &&
      (deriv_done -> step == ev_loc_pkg::Deriv) && (forney_done -> step == ev_loc_pkg::Forney) &&
      (copy_done -> step inside {ev_loc_pkg::Copy, ev_loc_pkg::Ones}) &&
      (fill_done -> step inside {ev_loc_pkg::Kes, ev_loc_pkg::Unit}) &&
      (roots_done -> step == ev_loc_pkg::Roots))
  else $error("ev_loc: step done outside its step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_valid_o |-> busy_o)
  else $error("ev_loc: pass outside a command");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kes_coef_valid_i && kes_coef_ready_o |-> step == ev_loc_pkg::Kes)
  else $error("ev_loc: coefficient taken outside LocRoots");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_valid_o |-> step == ev_loc_pkg::Roots)
  else $error("ev_loc: mark outside LocRoots");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && cmd_i.op == ev_pkg::LocBuild |-> 32'(bad_count_i) <= (1 << cmd_i.lg_t))
  else $error("ev_loc: more bad rows than n - k");
  // LocRoots uses lg T only for its bound on |B|, so lg T may equal lg N there
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> (cmd_i.lg_t < cmd_i.lg_n ||
                  cmd_i.op == ev_pkg::LocRoots && cmd_i.lg_t == cmd_i.lg_n) &&
      32'(cmd_i.lg_n) <= RowWidth)
  else $error("ev_loc: sizes outside the build");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      bad_rows_i
  ) |-> step inside {ev_loc_pkg::Idle, ev_loc_pkg::Roots, ev_loc_pkg::Finish})
  else $error("ev_loc: bad-row bitmap changed during a command that reads it");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (scale_req_valid_i || forney_req_valid_i) |-> !(|scale_wr_en) && !(|forney_wr_en))
  else $error("ev_loc: table read while the table is written");
`endif

endmodule
