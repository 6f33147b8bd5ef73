// Formal derivative and coset fold of Lambda_B. The root coefficients are read eight rows at a
// time. For the output group a (rows 8a to 8a + 7), coefficient k of the derivative is the sum
// of Dh_j lambda_(k + 2^j) over the clear bits j of k: the terms with j < 3 come from group a
// itself, the others from group a + 2^(j-3), one read per clear bit of a, each scaled by one
// constant. The read of group a also gives the fold for the coset transform, and lambda_T
// enters coefficient 0 of both. The rest of both tiles is zeroed afterwards.

module ev_loc_deriv #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type acc_t = logic,
    parameter type arr_rsp_t = logic,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned SymWidth = Cfg.sym_width
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic start_i,
    input logic [3:0] lg_coefs_i,  // lg U, coefficients in the root tile
    input logic [3:0] lg_t_i,
    input logic [3:0] lg_deriv_rows_i,  // rows of the derivative tile that its transform reads
    // Only the array and the layout of the root tile are used
    /* verilator lint_off UNUSEDSIGNAL */
    input acc_t root_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] coset_array_i,
    input logic [1:0] deriv_array_i,
    input logic [SymWidth-1:0] fold_factor_i,  // s_r-hat(beta*)
    input logic [SymWidth-1:0] top_factor_i,  // Dh_r

    output logic [2:0] acc_valid_o,
    output acc_t [2:0] acc_o,
    input arr_rsp_t rsp_i,
    output logic done_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned SlotCols = Lanes / 4;
  localparam int unsigned Slots = ev_pkg::AccessSlots;
  localparam int unsigned Latency = ev_pkg::SpadReadLatency;
  localparam int unsigned GroupWidth = RowWidth - 3;
  localparam int unsigned Poly = Cfg.field_poly;

  typedef logic [SymWidth-1:0] sym_t;
  typedef logic [GroupWidth:0] group_t;
  typedef logic [RowWidth:0] count_t;
  typedef sym_t [15:0] factor_table_t;

  function automatic factor_table_t factor_table();
    factor_table_t factors;
    for (int unsigned j = 0; j < 16; j++) begin
      factors[j] = sym_t'(ev_loc_pkg::derivative_factor(j, SymWidth, Poly));
    end
    return factors;
  endfunction

  localparam factor_table_t DerivFactors = factor_table();

  // Sizes and tiles, taken at the start, so that the accesses and the done follow registers
  // only. Only the choice of the first state reads the inputs directly.
  logic [3:0] lg_coefs_q;
  logic [3:0] lg_t_q;
  logic [3:0] lg_deriv_rows_q;
  logic [1:0] root_array_q;
  logic root_narrow_q;
  logic [3:0] root_lg_cols_q;
  logic [1:0] coset_array_q;
  logic [1:0] deriv_array_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      lg_coefs_q <= lg_coefs_i;
      lg_t_q <= lg_t_i;
      lg_deriv_rows_q <= lg_deriv_rows_i;
      root_array_q <= root_i.array;
      root_narrow_q <= root_i.narrow;
      root_lg_cols_q <= root_i.lg_cols;
      coset_array_q <= coset_array_i;
      deriv_array_q <= deriv_array_i;
    end
  end

  // Sizes: h = min(U, T) coefficients take part, in G = max(1, h / 8) groups
  logic [3:0] lg_used;
  logic [3:0] lg_groups;
  group_t groups;
  group_t coset_groups;
  group_t deriv_groups;
  count_t used;
  logic top_present;
  logic [RowWidth-1:0] top_row;

  assign lg_used = (lg_coefs_q < lg_t_q) ? lg_coefs_q : lg_t_q;
  assign lg_groups = (lg_used > 4'd3) ? lg_used - 4'd3 : 4'd0;
  assign groups = group_t'(1) << lg_groups;
  assign coset_groups = (lg_t_q > 4'd3) ? group_t'(1) << (lg_t_q - 4'd3) : group_t'(1);
  assign deriv_groups = (lg_deriv_rows_q > 4'd3) ? group_t'(1) << (lg_deriv_rows_q - 4'd3) :
      group_t'(1);
  assign used = count_t'(1) << lg_used;
  assign top_present = lg_t_i < lg_coefs_i;
  assign top_row = RowWidth'(1) << lg_t_q;

  typedef enum logic [2:0] {
    Idle,
    TopRead,
    TopWait,
    Sum,
    Drain,
    Fill
  } state_e;

  state_e state_q;
  group_t group_q;
  logic [3:0] step_q;
  logic [2:0] wait_q;
  group_t fill_q;
  logic sum_last;
  logic step_last;
  logic step_read;

  assign step_last = (step_q == lg_groups);
  assign sum_last  = step_last && (group_q == groups - group_t'(1));
  assign step_read = (step_q == '0) || ((group_q >> (step_q - 4'd1)) & group_t'(1)) == '0;

  // Lambda_T and its two products
  sym_t top_q;
  sym_t top_fold;
  sym_t top_deriv;
  sym_t top_fold_q;
  sym_t top_deriv_q;

  ev_gf_mul #(
      .Width(SymWidth),
      .Poly (Poly)
  ) u_fold_mul (
      .a_i(top_q),
      .b_i(fold_factor_i),
      .p_o(top_fold)
  );

  ev_gf_mul #(
      .Width(SymWidth),
      .Poly (Poly)
  ) u_top_mul (
      .a_i(top_q),
      .b_i(top_factor_i),
      .p_o(top_deriv)
  );

  // Read tags
  typedef struct packed {
    logic has_read;
    logic own;
    logic last;
    logic final_group;
    logic [3:0] step;
    group_t group;
  } tag_t;

  logic issue;
  logic [Latency-1:0] tag_valid_q;
  tag_t [Latency-1:0] tag_q;
  logic write_valid_q;
  logic write_final_q;
  logic fill_end;

  assign issue = (state_q == Sum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Idle;
      group_q <= '0;
      step_q <= '0;
      wait_q <= '0;
      fill_q <= '0;
      top_q <= '0;
      top_fold_q <= '0;
      top_deriv_q <= '0;
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[Latency-2:0], issue};
      top_fold_q  <= top_fold;
      top_deriv_q <= top_deriv;
      case (state_q)
        Idle: begin
          if (start_i) begin
            group_q <= '0;
            step_q  <= '0;
            top_q   <= '0;
            state_q <= top_present ? TopRead : Sum;
          end
        end
        TopRead: begin
          wait_q  <= '0;
          state_q <= TopWait;
        end
        TopWait: begin
          wait_q <= wait_q + 3'd1;
          if (wait_q == 3'(Latency - 1)) top_q <= rsp_i.rdata[32'(top_row[2:0])*SlotCols];
          if (wait_q == 3'(Latency + 1)) state_q <= Sum;
        end
        Sum: begin
          if (step_last) begin
            step_q  <= '0;
            group_q <= group_q + group_t'(1);
            if (sum_last) state_q <= Drain;
          end else begin
            step_q <= step_q + 4'd1;
          end
        end
        Drain: begin
          if (write_valid_q && write_final_q) begin
            fill_q  <= groups;
            state_q <= Fill;
          end
        end
        Fill: begin
          fill_q <= fill_q + group_t'(1);
          if (fill_end) state_q <= Idle;
        end
        default: state_q <= Idle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= '{
        has_read: step_read,
        own: step_q == '0,
        last: step_last,
        final_group: sum_last,
        step: step_q,
        group: group_q
    };
    for (int unsigned stage = 1; stage < Latency; stage++) tag_q[stage] <= tag_q[stage-1];
  end

  // Reads: the row holding lambda_T, then the groups of each output group
  acc_t read;

  always_comb begin
    read = '0;
    read.array = root_array_q;
    read.narrow = root_narrow_q;
    read.lg_cols = root_lg_cols_q;
    read.group = GroupWidth'(top_row >> 3);
    if (state_q == Sum) begin
      read.group = GroupWidth'(step_q == '0 ? group_q : group_q + (group_t'(1) << (step_q - 4'd1)));
    end
  end

  // Contributions of one read, column 0 of each slot
  tag_t arrive_tag;
  logic arrive;
  sym_t [Slots-1:0] column;
  sym_t [Slots-1:0] scaled;
  sym_t [Slots-1:0] own_sum;
  sym_t [Slots-1:0] fold;
  sym_t step_factor;

  assign arrive = tag_valid_q[Latency-1];
  assign arrive_tag = tag_q[Latency-1];
  assign step_factor = DerivFactors[arrive_tag.step+4'd2];

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      column[slot] = rsp_i.rdata[slot*SlotCols];
    end
  end

  // Products Dh_1 x and Dh_2 x of each slot, used by the slots two and four below. Both
  // factors are constants, so each product is a fixed XOR map.
  typedef sym_t [SymWidth-1:0] map_t;

  function automatic map_t times(sym_t factor);
    map_t map;
    for (int unsigned bit_index = 0; bit_index < SymWidth; bit_index++) begin
      map[bit_index] = sym_t'(ev_loc_pkg::gf_mul(ev_loc_pkg::wide_sym_t'(1) << bit_index,
                                                 ev_loc_pkg::wide_sym_t'(factor), SymWidth, Poly));
    end
    return map;
  endfunction

  function automatic sym_t apply(map_t map, sym_t value);
    sym_t result;
    result = '0;
    for (int unsigned bit_index = 0; bit_index < SymWidth; bit_index++) begin
      if (value[bit_index]) result ^= map[bit_index];
    end
    return result;
  endfunction

  localparam map_t TimesOne = times(DerivFactors[1]);
  localparam map_t TimesTwo = times(DerivFactors[2]);

  sym_t [Slots-1:0] by_one;
  sym_t [Slots-1:0] by_two;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    ev_gf_mul #(
        .Width(SymWidth),
        .Poly (Poly)
    ) u_step_mul (
        .a_i(column[slot]),
        .b_i(step_factor),
        .p_o(scaled[slot])
    );
    assign by_one[slot] = apply(TimesOne, column[slot]);
    assign by_two[slot] = apply(TimesTwo, column[slot]);
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      count_t row;
      row = count_t'({arrive_tag.group, 3'(slot)});
      own_sum[slot] = '0;
      if ((slot & 1) == 0 && row + count_t'(1) < used) own_sum[slot] ^= column[slot+1];
      if ((slot & 2) == 0 && row + count_t'(2) < used) own_sum[slot] ^= by_one[(slot+2)%Slots];
      if ((slot & 4) == 0 && row + count_t'(4) < used) own_sum[slot] ^= by_two[(slot+4)%Slots];
      fold[slot] = (row < used) ? column[slot] : '0;
      if (row == '0) begin
        own_sum[slot] ^= top_deriv_q;
        fold[slot] ^= top_fold_q;
      end
    end
  end

  // Accumulate, then write the derivative group and the folded group
  logic contrib_valid_q;
  // The accumulator needs the group and the flags, not the step
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t contrib_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  sym_t [Slots-1:0] contrib_q;
  sym_t [Slots-1:0] acc_q;
  sym_t [Slots-1:0] fold_q;
  sym_t [Slots-1:0] total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) contrib_valid_q <= 1'b0;
    else contrib_valid_q <= arrive;
  end

  always_ff @(posedge clk_i) begin
    if (arrive) begin
      contrib_tag_q <= arrive_tag;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (arrive_tag.own) contrib_q[slot] <= own_sum[slot];
        else contrib_q[slot] <= arrive_tag.has_read ? scaled[slot] : '0;
      end
      if (arrive_tag.own) fold_q <= fold;
    end
    if (contrib_valid_q) acc_q <= total;
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      total[slot] = contrib_tag_q.own ? contrib_q[slot] : acc_q[slot] ^ contrib_q[slot];
    end
  end

  group_t write_group_q;
  sym_t [Slots-1:0] write_deriv_q;
  sym_t [Slots-1:0] write_fold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_final_q <= 1'b0;
    end else begin
      write_valid_q <= contrib_valid_q && contrib_tag_q.last;
      write_final_q <= contrib_valid_q && contrib_tag_q.last && contrib_tag_q.final_group;
    end
  end

  always_ff @(posedge clk_i) begin
    if (contrib_valid_q && contrib_tag_q.last) begin
      write_group_q <= contrib_tag_q.group;
      write_deriv_q <= total;
      write_fold_q  <= fold_q;
    end
  end

  // Writes: derivative tile on port 1, coset tile on port 2
  acc_t deriv_write;
  acc_t fold_write;
  logic fill;

  assign fill = (state_q == Fill);

  always_comb begin
    deriv_write = '0;
    deriv_write.array = deriv_array_q;
    deriv_write.narrow = root_narrow_q;
    deriv_write.lg_cols = root_lg_cols_q;
    deriv_write.write = 1'b1;
    deriv_write.sym_en = '1;
    deriv_write.group = GroupWidth'(fill ? fill_q : write_group_q);
    fold_write = deriv_write;
    fold_write.array = coset_array_q;
    if (!fill) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        deriv_write.wdata[slot*SlotCols] = write_deriv_q[slot];
        fold_write.wdata[slot*SlotCols]  = write_fold_q[slot];
      end
    end
  end

  always_comb begin
    acc_valid_o = '0;
    acc_o = '0;
    acc_o[0] = read;
    acc_o[1] = deriv_write;
    acc_o[2] = fold_write;
    acc_valid_o[0] = (state_q == TopRead) || (issue && step_read);
    acc_valid_o[1] = write_valid_q || (fill && fill_q < deriv_groups);
    acc_valid_o[2] = write_valid_q || (fill && fill_q < coset_groups);
  end

  assign fill_end = fill && (fill_q + group_t'(1) >= deriv_groups) &&
      (fill_q + group_t'(1) >= coset_groups);
  assign done_o = fill_end;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == Idle)
  else $error("ev_loc_deriv: start while active");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q != Idle |-> lg_coefs_i == lg_coefs_q && lg_t_i == lg_t_q &&
                   lg_deriv_rows_i == lg_deriv_rows_q && root_i.array == root_array_q &&
                   coset_array_i == coset_array_q && deriv_array_i == deriv_array_q)
  else $error("ev_loc_deriv: sizes or tiles changed during the step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> state_q == Idle)
  else $error("ev_loc_deriv: done without returning to idle");
`endif

endmodule
