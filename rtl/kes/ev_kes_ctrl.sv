// Solver sequence. Euclid runs on r_(-1) = s_r(x) - gamma and r_0, with mu, both remainders and
// t_i in a window of four store columns that a transform covers at once, and t_(i-1) in a column
// of its own. A step reads the divisor's second coefficient, works out the leading terms, and
// then forms r_(i+1) = r_(i-1) + q r_i and q t_i in the value domain. A quotient of degree 1
// comes straight from the leading terms. A longer one takes Newton steps on mu, started with
// two correct coefficients, and the quotient floor(a mu / X_h). t_(i+1) = t_(i-1) + q t_i is
// summed in coefficients, and the two remainders swap columns. Every action (own sweep,
// transform, inversion, stream) runs to completion before the next, because each one consumes
// the previous one's result. A stop cuts the solve short: a sweep is dropped, a pass already
// requested and an inversion run out, the rest of r_0 is taken and dropped, and the solve ends
// with a fail.

module ev_kes_ctrl #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type kes_cmd_t = logic,
    parameter type kes_done_t = logic,
    parameter int unsigned GroupWidth = 7,
    parameter int unsigned DegreeWidth = 10,
    parameter int unsigned TpCol = 4,
    parameter int unsigned WindowBlocks = 1,
    parameter int unsigned StoreRows = 512,
    localparam int unsigned SymWidth = Cfg.sym_width,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned ColIndexWidth = $clog2(2 * Cfg.lanes)
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  kes_cmd_t cmd_i,
    input  logic     stop_i,

    output logic      done_valid_o,
    output kes_done_t done_o,
    output logic      busy_o,

    // Own sweeps
    output logic                                      sweep_start_o,
    output ev_kes_pkg::sweep_op_e                     sweep_op_o,
    output logic                  [   GroupWidth-1:0] sweep_groups_o,
    output logic                  [   GroupWidth-1:0] sweep_shift_o,
    output logic                  [ColIndexWidth-1:0] sweep_col_x_o,
    output logic                  [ColIndexWidth-1:0] sweep_col_y_o,
    output logic                  [ColIndexWidth-1:0] sweep_col_z_o,
    output logic                  [ColIndexWidth-1:0] sweep_col_w_o,
    output logic                                      sweep_all_cols_o,
    output logic                  [     RowWidth-1:0] sweep_row_a_o,
    output logic                  [     SymWidth-1:0] sweep_value_a_o,
    output logic                  [     RowWidth-1:0] sweep_row_b_o,
    output logic                  [     SymWidth-1:0] sweep_value_b_o,
    output logic                                      sweep_affine_o,
    output logic                  [     SymWidth-1:0] sweep_slope_o,
    output logic                  [     SymWidth-1:0] sweep_offset_o,
    output logic                                      sweep_abort_o,
    input  logic                                      sweep_done_i,
    input  logic                                      sweep_written_valid_i,
    input  logic                  [     RowWidth-1:0] sweep_written_row_i,

    // Coefficient streams
    input  logic                     coef_valid_i,
    input  logic                     coef_ready_i,
    input  logic                     coef_last_i,
    output logic                     coef_drop_o,
    output logic                     io_col_valid_o,
    output logic [ColIndexWidth-1:0] io_col_o,
    output logic                     load_o,
    output logic [       RowWidth:0] load_limit_o,
    input  logic                     load_done_i,
    input  logic                     load_degree_valid_i,
    input  logic [     RowWidth-1:0] load_degree_i,
    input  logic [     SymWidth-1:0] load_lead_i,
    output logic                     stream_o,
    output logic [     RowWidth-1:0] stream_last_o,
    input  logic                     stream_done_i,
    output logic                     peek_o,
    output logic [     RowWidth-1:0] peek_row_o,
    input  logic                     peek_done_i,
    input  logic [     SymWidth-1:0] peek_value_i,
    input  logic                     io_busy_i,

    // Transforms
    output logic       xform_start_o,
    output logic       xform_inverse_o,
    output logic [3:0] xform_lg_size_o,
    output logic       xform_window_o,
    output logic       xform_stop_o,
    input  logic       xform_busy_i,
    input  logic       xform_done_i,
    input  logic       xform_last_pass_i,

    // Degree of the new remainder from the last inverse pass
    output logic                     track_clear_o,
    output logic                     track_arm_o,
    output logic [ColIndexWidth-1:0] track_col_o,
    input  logic                     track_busy_i,
    input  logic                     track_valid_i,
    input  logic [     RowWidth-1:0] track_row_i,
    input  logic [     SymWidth-1:0] track_lead_i,

    // Leading term of the reciprocal
    output logic                   lambda_start_o,
    output logic [   SymWidth-1:0] lambda_lead_o,
    output logic [   SymWidth-1:0] lambda_next_o,
    output logic [   SymWidth-1:0] lambda_dividend_lead_o,
    output logic [   SymWidth-1:0] lambda_dividend_next_o,
    output logic [DegreeWidth-1:0] lambda_degree_o,
    output logic [            3:0] lambda_lg_half_o,
    input  logic                   lambda_valid_i,
    input  logic [   SymWidth-1:0] lambda_i,
    input  logic [   SymWidth-1:0] second_i,
    input  logic [   SymWidth-1:0] slope_i,
    input  logic [   SymWidth-1:0] offset_i
);

  localparam ev_kes_pkg::image_table_t Images = ev_kes_pkg::image_table(SymWidth, Cfg.field_poly);
  localparam int unsigned SlotCols = Cfg.lanes / 4;
  localparam int unsigned MinLgHalf = 4;

  typedef logic [SymWidth-1:0] sym_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [DegreeWidth-1:0] degree_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [ColIndexWidth-1:0] col_index_t;
  typedef logic [1:0] role_t;

  // Window columns: mu always in column 0, so a pass over one column block reaches it alone
  // at 4 and 8 lanes; the two remainders swap between columns 1 and 2; t_i stays in column 3
  localparam role_t MuRole = 2'd0;
  localparam role_t FirstRole = 2'd1;
  localparam role_t SecondRole = 2'd2;
  localparam role_t LocatorRole = 2'd3;

  typedef enum logic [4:0] {
    PhIdle,
    PhClear,
    PhInitA,
    PhInitT,
    PhLoad,
    PhCheck,
    PhLambda,
    PhMu,
    PhFirstFwd,
    PhNewtonMul,
    PhNewtonInv,
    PhNewtonShift,
    PhNewtonFwd,
    PhQuotMul,
    PhQuotInv,
    PhQuotShift,
    PhQuotFwd,
    PhUpdateR,
    PhUpdateT,
    PhFinalInv,
    PhAddT,
    PhCopyT,
    PhMoveT,
    PhRotate,
    PhDone,
    PhStream,
    PhStop,
    PhPeek
  } phase_e;

  // Bit length: the number of Newton steps for a quotient of degree q is that of q
  function automatic logic [3:0] bit_length(degree_t value);
    logic [3:0] length;
    length = '0;
    for (int unsigned index = 0; index < DegreeWidth; index++) begin
      if (value[index]) length = 4'(index + 1);
    end
    return length;
  endfunction

  function automatic sym_t image_of(logic [3:0] r, logic [3:0] t);
    return sym_t'(Images[r][t]);
  endfunction

  // Command and solver state
  phase_e phase_q;
  logic started_q;
  logic [3:0] lg_t_q;
  logic [3:0] lg_n_q;
  degree_t t_q;
  degree_t erasures_q;
  logic [3:0] clear_block_q;

  role_t ra_q;
  role_t rb_q;
  degree_t deg_a_q;
  degree_t deg_b_q;
  logic b_zero_q;
  sym_t lead_b_q;
  degree_t deg_tc_q;

  logic [3:0] lg_half_q;
  logic [3:0] newton_left_q;
  degree_t quotient_degree_q;
  sym_t next_b_q;
  sym_t lead_a_q;
  sym_t next_a_q;
  logic direct_q;
  sym_t lambda_q;
  sym_t second_q;
  sym_t slope_q;
  sym_t offset_q;
  logic fail_q;
  logic t_next_valid_q;
  degree_t t_next_q;

  // Stop
  logic stop_q;
  logic stopping;
  logic column_done_q;
  logic lambda_busy_q;
  logic stoppable;
  logic drained;

  // Step sizes
  logic [DegreeWidth+1:0] stop_lhs;
  logic [DegreeWidth+1:0] stop_rhs;
  logic solved;
  logic [3:0] dividend_bits;
  logic [3:0] lg_half_next;
  degree_t half;
  row_t mu_row;
  degree_t t_next_degree;
  group_t groups_full;
  group_t groups_half;
  group_t groups_init;
  group_t groups_t;
  degree_t mu_top;
  group_t groups_mu;

  assign stop_lhs = {1'b0, deg_b_q, 1'b0};
  assign stop_rhs = (DegreeWidth + 2)'(t_q) + (DegreeWidth + 2)'(erasures_q);
  assign solved = b_zero_q || (stop_lhs < stop_rhs);
  assign dividend_bits = bit_length(deg_a_q - degree_t'(1));
  assign lg_half_next = (dividend_bits > 4'(MinLgHalf)) ? dividend_bits : 4'(MinLgHalf);
  assign half = degree_t'(1) << lg_half_q;
  assign mu_row = row_t'(half - deg_b_q);
  assign t_next_degree = quotient_degree_q + deg_tc_q;
  assign groups_full = group_t'(1) << (lg_half_q - 4'd2);
  assign groups_half = group_t'(1) << (lg_half_q - 4'd3);
  assign groups_init = (lg_t_q > 4'(MinLgHalf)) ? group_t'(1) << (lg_t_q - 4'd2) :
      group_t'(1) << (MinLgHalf - 2);
  assign groups_t = group_t'(t_next_degree >> 3) + group_t'(1);
  // The mu column holds t_i up to its degree from the last step and zeros above, so its fill
  // only needs to reach the higher of deg t_i and the leading term
  assign mu_top = (deg_tc_q > degree_t'(mu_row)) ? deg_tc_q : degree_t'(mu_row);
  assign groups_mu = group_t'(mu_top >> 3) + group_t'(1);

  // Phase actions
  logic sweep_phase;
  logic xform_phase;
  logic action_done;
  logic launch;
  logic last_clear_block;

  always_comb begin
    sweep_phase = 1'b0;
    xform_phase = 1'b0;
    case (phase_q)
      PhClear, PhInitA, PhInitT, PhMu, PhNewtonMul, PhNewtonShift, PhQuotMul, PhQuotShift,
      PhUpdateR, PhUpdateT, PhAddT, PhCopyT, PhMoveT:
      sweep_phase = 1'b1;
      PhFirstFwd, PhNewtonInv, PhNewtonFwd, PhQuotInv, PhQuotFwd, PhFinalInv: xform_phase = 1'b1;
      default: ;
    endcase
  end

  assign launch = !started_q;
  assign last_clear_block = (clear_block_q == 4'(WindowBlocks));

  always_comb begin
    action_done = 1'b0;
    if (sweep_phase) action_done = sweep_done_i;
    else if (xform_phase) action_done = xform_done_i;
    else if (phase_q == PhLambda) action_done = lambda_valid_i;
    else if (phase_q == PhLoad) action_done = load_done_i;
    else if (phase_q == PhStream) action_done = stream_done_i;
    else if (phase_q == PhPeek) action_done = peek_done_i;
  end

  // Sweep parameters of each phase
  function automatic col_index_t window_col(role_t role);
    return col_index_t'(role);
  endfunction

  always_comb begin
    sweep_start_o = sweep_phase && launch && !stopping;
    sweep_op_o = ev_kes_pkg::SweepFill;
    sweep_groups_o = groups_full;
    sweep_shift_o = groups_half;
    sweep_col_x_o = window_col(MuRole);
    sweep_col_y_o = window_col(rb_q);
    sweep_col_z_o = window_col(ra_q);
    sweep_col_w_o = window_col(MuRole);
    sweep_all_cols_o = 1'b0;
    sweep_affine_o = 1'b0;
    sweep_row_a_o = '0;
    sweep_value_a_o = '0;
    sweep_row_b_o = '0;
    sweep_value_b_o = '0;
    case (phase_q)
      PhClear: begin
        sweep_groups_o = groups_init;
        sweep_col_w_o = col_index_t'(32'(clear_block_q) * SlotCols);
        sweep_all_cols_o = 1'b1;
      end
      PhInitA: begin
        sweep_groups_o  = groups_init;
        sweep_col_w_o   = window_col(FirstRole);
        sweep_value_a_o = image_of(lg_t_q, lg_n_q);
        sweep_row_b_o   = row_t'(t_q);
        sweep_value_b_o = image_of(lg_t_q, lg_t_q);
      end
      PhInitT: begin
        sweep_groups_o  = group_t'(1);
        sweep_col_w_o   = window_col(LocatorRole);
        sweep_value_a_o = sym_t'(1);
      end
      PhMu: begin
        sweep_groups_o  = groups_mu;
        sweep_row_a_o   = mu_row;
        sweep_value_a_o = lambda_q;
        sweep_row_b_o   = mu_row - row_t'(1);
        sweep_value_b_o = second_q;
      end
      PhNewtonMul: sweep_op_o = ev_kes_pkg::SweepNewton;
      PhNewtonShift, PhQuotShift: begin
        sweep_op_o = ev_kes_pkg::SweepShift;
        sweep_groups_o = groups_half;
      end
      PhQuotMul: begin
        sweep_op_o = ev_kes_pkg::SweepMul;
        sweep_col_x_o = window_col(ra_q);
        sweep_col_y_o = window_col(MuRole);
      end
      PhUpdateR: begin
        sweep_op_o = ev_kes_pkg::SweepMulAdd;
        sweep_col_w_o = window_col(ra_q);
        sweep_affine_o = direct_q;
      end
      PhUpdateT: begin
        sweep_op_o = ev_kes_pkg::SweepMul;
        sweep_col_y_o = window_col(LocatorRole);
        sweep_affine_o = direct_q;
      end
      PhAddT: begin
        sweep_op_o = ev_kes_pkg::SweepAdd;
        sweep_groups_o = groups_t;
        sweep_col_z_o = col_index_t'(TpCol);
      end
      PhCopyT: begin
        sweep_op_o = ev_kes_pkg::SweepCopy;
        sweep_groups_o = groups_t;
        sweep_col_x_o = window_col(LocatorRole);
        sweep_col_w_o = col_index_t'(TpCol);
      end
      PhMoveT: begin
        sweep_op_o = ev_kes_pkg::SweepCopy;
        sweep_groups_o = groups_t;
        sweep_col_w_o = window_col(LocatorRole);
      end
      default: ;
    endcase
  end

  // Transforms, streams, tracker and inverter
  assign xform_start_o = xform_phase && launch && !stopping;
  assign xform_inverse_o = (phase_q == PhNewtonInv) || (phase_q == PhQuotInv) ||
      (phase_q == PhFinalInv);
  assign xform_lg_size_o = lg_half_q + 4'd1;
  assign xform_window_o = (phase_q == PhFirstFwd) || (phase_q == PhFinalInv);

  assign io_col_valid_o = (((phase_q == PhLoad || phase_q == PhPeek) && !stopping) ||
                           phase_q == PhStream) && launch;
  always_comb begin
    case (phase_q)
      PhLoad:  io_col_o = window_col(SecondRole);
      PhPeek:  io_col_o = window_col(rb_q);
      default: io_col_o = window_col(LocatorRole);
    endcase
  end
  assign load_o = (phase_q == PhLoad) && launch && !stopping;
  assign load_limit_o = (RowWidth + 1)'(t_q);
  assign stream_o = (phase_q == PhStream) && launch;
  assign stream_last_o = row_t'(deg_tc_q);
  assign peek_o = (phase_q == PhPeek) && launch && !stopping;
  assign peek_row_o = row_t'(deg_b_q - degree_t'(1));

  assign track_clear_o = (phase_q == PhFinalInv) && launch && !stopping;
  assign track_arm_o = (phase_q == PhFinalInv) && xform_last_pass_i;
  assign track_col_o = window_col(ra_q);

  // ev_kes_lambda is a layout part of its own, so its start sees the stop through stop_q
  // only. An inversion that starts in the first cycle of a stop runs out before PhStop ends.
  assign lambda_start_o = (phase_q == PhLambda) && launch && !stop_q;
  assign lambda_lead_o = lead_b_q;
  assign lambda_next_o = next_b_q;
  assign lambda_dividend_lead_o = lead_a_q;
  assign lambda_dividend_next_o = next_a_q;
  assign sweep_slope_o = slope_q;
  assign sweep_offset_o = offset_q;
  assign lambda_degree_o = deg_b_q;
  assign lambda_lg_half_o = lg_half_q;

  // Sequence
  phase_e phase_d;
  logic   started_d;

  always_comb begin
    phase_d   = phase_q;
    started_d = started_q;
    case (phase_q)
      PhIdle: begin
        started_d = 1'b0;
        if (cmd_valid_i && cmd_ready_o) phase_d = PhClear;
      end
      PhCheck: begin
        started_d = 1'b0;
        phase_d   = solved ? PhDone : PhPeek;
      end
      PhRotate: begin
        started_d = 1'b0;
        if (!track_busy_i) phase_d = PhCheck;
      end
      PhDone: begin
        started_d = 1'b0;
        phase_d   = (fail_q || stop_q) ? PhIdle : PhStream;
      end
      PhStop: begin
        started_d = 1'b0;
        if (drained) phase_d = PhDone;
      end
      default: begin
        if (launch) started_d = 1'b1;
        else if (action_done) begin
          started_d = 1'b0;
          case (phase_q)
            PhClear: if (last_clear_block) phase_d = PhInitA;
            PhInitA: phase_d = PhInitT;
            PhInitT: phase_d = PhLoad;
            PhLoad: phase_d = PhCheck;
            PhPeek: phase_d = PhLambda;
            PhLambda: phase_d = direct_q ? PhFirstFwd : PhMu;
            PhMu: phase_d = PhFirstFwd;
            PhFirstFwd: begin
              if (direct_q) phase_d = PhUpdateR;
              else phase_d = (newton_left_q != '0) ? PhNewtonMul : PhQuotMul;
            end
            PhNewtonMul: phase_d = PhNewtonInv;
            PhNewtonInv: phase_d = PhNewtonShift;
            PhNewtonShift: phase_d = PhNewtonFwd;
            PhNewtonFwd: phase_d = (newton_left_q == 4'd1) ? PhQuotMul : PhNewtonMul;
            PhQuotMul: phase_d = PhQuotInv;
            PhQuotInv: phase_d = PhQuotShift;
            PhQuotShift: phase_d = PhQuotFwd;
            PhQuotFwd: phase_d = PhUpdateR;
            PhUpdateR: phase_d = PhUpdateT;
            PhUpdateT: phase_d = PhFinalInv;
            PhFinalInv: phase_d = PhAddT;
            PhAddT: phase_d = PhCopyT;
            PhCopyT: phase_d = PhMoveT;
            PhMoveT: phase_d = PhRotate;
            default: phase_d = PhIdle;
          endcase
        end
      end
    endcase
    if (stopping && stoppable) begin
      phase_d   = PhStop;
      started_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= PhIdle;
      started_q <= 1'b0;
    end else begin
      phase_q   <= phase_d;
      started_q <= started_d;
    end
  end

  // Stop: taken in any phase of the solve before its done. The solve waits for a pass already
  // requested, an inversion in flight, the tracker and the end of the r_0 column, which ev_seq
  // always sends in full after the command. The ready is a register, so a command can still be
  // taken in the first cycle of a stop. stop_q follows stop_i while idle to stop that solve too.
  // The pass port and the done see only stop_q, to keep stop_i off the unit's outputs, so a
  // pass request can still rise in the first cycle of a stop, and a stop that rises in the
  // done cycle leaves that done as it is.
  assign stopping = stop_i || stop_q;
  assign stoppable = !(phase_q inside {PhIdle, PhDone, PhStream, PhStop});
  assign drained = !xform_busy_i && !lambda_busy_q && !track_busy_i && !io_busy_i && column_done_q;
  assign sweep_abort_o = (phase_q == PhStop);
  assign xform_stop_o = stop_q;
  assign coef_drop_o = (phase_q == PhStop) && !column_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= 1'b0;
      column_done_q <= 1'b0;
      lambda_busy_q <= 1'b0;
    end else begin
      if (phase_q == PhIdle) stop_q <= stop_i;
      else if (stop_i) stop_q <= 1'b1;
      if (cmd_valid_i && cmd_ready_o) column_done_q <= 1'b0;
      else if (coef_valid_i && coef_ready_i && coef_last_i) column_done_q <= 1'b1;
      if (lambda_start_o) lambda_busy_q <= 1'b1;
      else if (lambda_valid_i) lambda_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    case (phase_q)
      PhIdle: begin
        if (cmd_valid_i && cmd_ready_o) begin
          lg_t_q <= cmd_i.lg_t;
          lg_n_q <= cmd_i.lg_n;
          t_q <= degree_t'(1) << cmd_i.lg_t;
          erasures_q <= degree_t'(cmd_i.erasures);
          clear_block_q <= '0;
        end
      end
      PhClear: if (!launch && action_done) clear_block_q <= clear_block_q + 4'd1;
      PhLoad: begin
        if (!launch && action_done) begin
          ra_q <= FirstRole;
          rb_q <= SecondRole;
          deg_a_q <= t_q;
          lead_a_q <= image_of(lg_t_q, lg_t_q);
          next_a_q <= '0;
          deg_tc_q <= '0;
          b_zero_q <= !load_degree_valid_i;
          deg_b_q <= degree_t'(load_degree_i);
          lead_b_q <= load_lead_i;
        end
      end
      PhCheck: begin
        lg_half_q <= lg_half_next;
        quotient_degree_q <= deg_a_q - deg_b_q;
        // Two correct coefficients to start with, so one Newton step fewer than the model, and
        // none at all for a quotient of degree 1, which comes out of the leading terms
        newton_left_q <= bit_length(deg_a_q - deg_b_q) - 4'd1;
        direct_q <= (deg_a_q - deg_b_q == degree_t'(1));
        fail_q <= !b_zero_q && ({1'b0, deg_b_q} >= {1'b0, erasures_q} + {1'b0, deg_tc_q});
      end
      PhPeek: if (!launch && action_done) next_b_q <= peek_value_i;
      PhLambda: begin
        if (!launch && action_done) begin
          lambda_q <= lambda_i;
          second_q <= second_i;
          slope_q  <= slope_i;
          offset_q <= offset_i;
        end
      end
      PhNewtonFwd: if (!launch && action_done) newton_left_q <= newton_left_q - 4'd1;
      PhAddT: begin
        if (!launch && action_done) begin
          t_next_valid_q <= sweep_written_valid_i;
          t_next_q <= degree_t'(sweep_written_row_i);
        end
      end
      PhRotate: begin
        if (!track_busy_i) begin
          ra_q <= rb_q;
          rb_q <= ra_q;
          deg_a_q <= deg_b_q;
          lead_a_q <= lead_b_q;
          next_a_q <= next_b_q;
          b_zero_q <= !track_valid_i;
          deg_b_q <= degree_t'(track_row_i);
          lead_b_q <= track_lead_i;
          deg_tc_q <= t_next_q;
        end
      end
      default: ;
    endcase
  end

  // Completion. The command is refused during reset and in the first cycle after it, and from
  // the second cycle of a stop.
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else ready_q <= (phase_d == PhIdle) && !stop_i;
  end

  assign cmd_ready_o = ready_q;
  assign busy_o = (phase_q != PhIdle);
  assign done_valid_o = (phase_q == PhDone);

  always_comb begin
    done_o = '0;
    done_o.fail = fail_q || stop_q;
    done_o.degree = 16'(deg_tc_q);
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_i && cmd_ready_o |-> cmd_i.lg_t >= 4'd1 && cmd_i.lg_t <= 4'd8 &&
                   32'(cmd_i.erasures) <= (32'd1 << cmd_i.lg_t) &&
                   cmd_i.lg_n > cmd_i.lg_t && 32'(cmd_i.lg_n) < SymWidth &&
                   (32'd2 << cmd_i.lg_t) <= 32'(StoreRows))
  else $error("ev_kes_ctrl: command outside lg T 1..8, f <= T, lg T < lg N < m, 2T store rows");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ))
  else $error("ev_kes_ctrl: command dropped or changed before ready");
  // The remainder degree drops with every step, and t_(i+1) has the degree Euclid predicts
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   phase_q == PhRotate && !track_busy_i |->
                   (!track_valid_i || degree_t'(track_row_i) < deg_b_q) &&
                   t_next_valid_q && t_next_q == t_next_degree)
  else $error("ev_kes_ctrl: remainder did not drop or locator degree is not as predicted");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   phase_q == PhMu |-> lambda_q != '0 && deg_b_q < half)
  else $error("ev_kes_ctrl: reciprocal leading term is zero or misplaced");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   phase_q == PhCheck && !solved |-> deg_b_q < deg_a_q)
  else $error("ev_kes_ctrl: divisor degree not below the dividend's");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |=> !done_valid_o)
  else $error("ev_kes_ctrl: done longer than one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_ready_o |-> phase_q == PhIdle)
  else $error("ev_kes_ctrl: command ready outside idle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_i |=> !cmd_ready_o)
  else $error("ev_kes_ctrl: command ready after a cycle of stop_i");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_i && cmd_ready_o && stop_i |=> stop_q && phase_q == PhClear)
  else $error("ev_kes_ctrl: command taken under a stop without stopping its solve");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   phase_q == PhStop |-> !sweep_start_o && !xform_start_o && !load_o &&
                   !lambda_start_o && !stream_o)
  else $error("ev_kes_ctrl: new action after a stop");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coef_valid_i && coef_ready_i |-> phase_q inside {PhLoad, PhStop})
  else $error("ev_kes_ctrl: r_0 coefficient taken outside the load");
`endif

endmodule
