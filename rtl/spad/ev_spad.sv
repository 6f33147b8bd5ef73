// Ping-pong scratchpad: two ev_bank_array halves. The array port works on the half named by
// array_half_i, and the DMA write and read ports share the other half, one row beat at a time
// in steps of min(2 x lanes, beat) symbols. Every request is steered to its half in the cycle it
// is issued and each half is in order, so a flip between passes needs no drain.

module ev_spad #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type arr_req_t = logic,
    parameter type arr_rsp_t = logic,
    parameter type spad_wr_t = logic,
    parameter type spad_rd_req_t = logic,
    parameter type spad_rd_rsp_t = logic
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic array_half_i,

    input  logic     arr_req_valid_i,
    input  arr_req_t arr_req_i,
    output arr_rsp_t arr_rsp_o,

    input  logic     dma_wr_valid_i,
    output logic     dma_wr_ready_o,
    input  spad_wr_t dma_wr_i,

    input  logic         dma_rd_req_valid_i,
    output logic         dma_rd_req_ready_o,
    input  spad_rd_req_t dma_rd_req_i,

    output logic         dma_rd_rsp_valid_o,
    input  logic         dma_rd_rsp_ready_i,
    output spad_rd_rsp_t dma_rd_rsp_o,

    output logic [31:0] count_arr_reads_o,
    output logic [31:0] count_dma_reads_o
);

  localparam int unsigned SpadReadLatency = ev_pkg::SpadReadLatency;
  localparam int unsigned Halves = 2;
  localparam int unsigned Slots = ev_pkg::AccessSlots;
  localparam int unsigned SlotCols = Cfg.lanes / 4;
  localparam int unsigned Banks = 2 * Cfg.lanes;
  localparam int unsigned SymWidth = Cfg.sym_width;
  localparam int unsigned BeatSyms = Cfg.axi_data_width / Cfg.sym_width;
  localparam int unsigned LgBeat = $clog2(BeatSyms);
  localparam int unsigned StepSyms = (Banks < BeatSyms) ? Banks : BeatSyms;
  localparam int unsigned StepSlots = StepSyms / SlotCols;
  localparam int unsigned Steps = BeatSyms / StepSyms;
  localparam int unsigned StepWidth = (Steps > 1) ? $clog2(Steps) : 1;
  localparam int unsigned ColWidth = $clog2(Cfg.half_symbols);
  localparam int unsigned DmaReadDepth = SpadReadLatency + 2;
  localparam int unsigned CreditWidth = $clog2(DmaReadDepth + 1);
  localparam int unsigned IncWidth = $clog2(Banks + 1);
  localparam logic [StepWidth-1:0] LastStep = StepWidth'(Steps - 1);

  typedef logic [SymWidth-1:0] sym_t;
  typedef logic [ColWidth-1:0] col_t;

  // DMA beat sequencer
  // A beat owns the DMA side from its first step to its last. When both ports wait, the one
  // that was not served last goes first. A read beat also needs a free response FIFO place.
  logic active_q;
  logic beat_busy_q;
  logic beat_write_q;
  logic [StepWidth-1:0] step_q;
  logic last_write_q;
  logic [CreditWidth-1:0] read_reserved_q;

  logic read_can_start;
  logic dma_issue;
  logic dma_write;
  logic [StepWidth-1:0] dma_step;
  logic dma_last_step;
  logic read_start;
  logic dma_rsp_pop;

  assign read_can_start = dma_rd_req_valid_i && (read_reserved_q != CreditWidth'(DmaReadDepth));

  always_comb begin
    dma_issue = 1'b0;
    dma_write = 1'b0;
    dma_step  = '0;
    if (beat_busy_q) begin
      dma_issue = 1'b1;
      dma_write = beat_write_q;
      dma_step  = step_q;
    end else if (active_q && (dma_wr_valid_i || read_can_start)) begin
      dma_issue = 1'b1;
      dma_write = dma_wr_valid_i && !(read_can_start && last_write_q);
    end
  end

  assign dma_last_step = (dma_step == LastStep);

  // DMA readys
  // With more than one step, a beat's last step always comes from the beat registers, so the
  // readys are formed from them alone. This keeps the valids off the ready paths at a part cut.
  if (Steps > 1) begin : g_ready_steps
    logic beat_last_step;
    assign beat_last_step = beat_busy_q && (step_q == LastStep);
    assign dma_wr_ready_o = beat_last_step && beat_write_q;
    assign dma_rd_req_ready_o = beat_last_step && !beat_write_q;
  end else begin : g_ready_single_step
    assign dma_wr_ready_o = dma_issue && dma_write && dma_last_step;
    assign dma_rd_req_ready_o = dma_issue && !dma_write && dma_last_step;
  end

  assign read_start  = dma_issue && !dma_write && !beat_busy_q;
  assign dma_rsp_pop = dma_rd_rsp_valid_o && dma_rd_rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      beat_busy_q <= 1'b0;
      beat_write_q <= 1'b0;
      step_q <= '0;
      last_write_q <= 1'b0;
      read_reserved_q <= '0;
    end else begin
      // The DMA readys stay low until the first clock edge after reset
      active_q <= 1'b1;
      if (dma_issue) begin
        beat_busy_q <= !dma_last_step;
        beat_write_q <= dma_write;
        step_q <= dma_last_step ? '0 : dma_step + 1'b1;
        if (!beat_busy_q) last_write_q <= dma_write;
      end
      if (read_start && !dma_rsp_pop) read_reserved_q <= read_reserved_q + 1'b1;
      else if (dma_rsp_pop && !read_start) read_reserved_q <= read_reserved_q - 1'b1;
    end
  end

  // DMA step as an array access of one row
  arr_req_t dma_req;
  logic [Banks-1:0] dma_sym_en;

  always_comb begin
    logic [3:0] lg_cols;
    col_t beat_col;
    dma_req = '0;
    dma_sym_en = '0;
    lg_cols = dma_write ? dma_wr_i.lg_cols : dma_rd_req_i.lg_cols;
    beat_col = dma_write ? dma_wr_i.col : dma_rd_req_i.col;
    dma_req.write = dma_write;
    dma_req.half = !array_half_i;
    dma_req.lg_cols = lg_cols;
    for (int slot = 0; slot < Slots; slot++) begin
      col_t slot_col;
      slot_col = beat_col | col_t'(int'(dma_step) * StepSyms + slot * SlotCols);
      dma_req.row[slot] = dma_write ? dma_wr_i.row : dma_rd_req_i.row;
      dma_req.col[slot] = slot_col;
      dma_req.slot_en[slot] = (slot < StepSlots) && ((32'(slot_col) >> lg_cols) == 0);
    end
    for (int sym = 0; sym < StepSyms; sym++) begin
      dma_req.wdata[sym] = dma_wr_i.data[int'(dma_step)*StepSyms+sym];
      dma_sym_en[sym] = !dma_write || dma_wr_i.sym_en[int'(dma_step)*StepSyms+sym];
    end
  end

  // Halves
  arr_rsp_t [Halves-1:0] half_rsp;

  for (genvar half = 0; half < Halves; half++) begin : g_half
    logic half_is_array;
    logic req_valid;
    arr_req_t req;
    logic [Banks-1:0] sym_en;

    assign half_is_array = (array_half_i == 1'(half));
    assign req_valid = half_is_array ? arr_req_valid_i : dma_issue;
    assign req = half_is_array ? arr_req_i : dma_req;
    assign sym_en = half_is_array ? '1 : dma_sym_en;

    // ev_spad counts reads per client, so the bank array's own counter is left open
    /* verilator lint_off PINCONNECTEMPTY */
    ev_bank_array #(
        .Cfg(Cfg),
        .Symbols(Cfg.half_symbols),
        .arr_req_t(arr_req_t),
        .arr_rsp_t(arr_rsp_t)
    ) u_bank_array (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_valid_i(req_valid),
        .req_i(req),
        .sym_en_i(sym_en),
        .rsp_o(half_rsp[half]),
        .count_reads_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Array read return, steered by the half each read went to
  logic [SpadReadLatency-1:0] arr_read_q;
  logic [SpadReadLatency-1:0] arr_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arr_read_q <= '0;
      arr_half_q <= '0;
    end else begin
      arr_read_q[0] <= arr_req_valid_i && !arr_req_i.write;
      if (arr_req_valid_i && !arr_req_i.write) arr_half_q[0] <= array_half_i;
      for (int stage = 1; stage < SpadReadLatency; stage++) begin
        arr_read_q[stage] <= arr_read_q[stage-1];
        if (arr_read_q[stage-1]) arr_half_q[stage] <= arr_half_q[stage-1];
      end
    end
  end

  assign arr_rsp_o = half_rsp[arr_half_q[SpadReadLatency-1]];

  // DMA read return and beat assembly
  logic [SpadReadLatency-1:0] dma_read_q;
  logic [SpadReadLatency-1:0] dma_half_q;
  logic [SpadReadLatency-1:0][StepWidth-1:0] dma_step_q;
  sym_t [StepSyms-1:0] step_data;
  logic step_back;
  logic beat_back;
  spad_rd_rsp_t beat_data;
  logic fifo_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_read_q <= '0;
      dma_half_q <= '0;
      dma_step_q <= '0;
    end else begin
      dma_read_q[0] <= dma_issue && !dma_write;
      if (dma_issue && !dma_write) begin
        dma_half_q[0] <= !array_half_i;
        dma_step_q[0] <= dma_step;
      end
      for (int stage = 1; stage < SpadReadLatency; stage++) begin
        dma_read_q[stage] <= dma_read_q[stage-1];
        if (dma_read_q[stage-1]) begin
          dma_half_q[stage] <= dma_half_q[stage-1];
          dma_step_q[stage] <= dma_step_q[stage-1];
        end
      end
    end
  end

  assign step_back = dma_read_q[SpadReadLatency-1];
  assign beat_back = step_back && (dma_step_q[SpadReadLatency-1] == LastStep);
  assign step_data = half_rsp[dma_half_q[SpadReadLatency-1]].rdata[StepSyms-1:0];

  if (Steps > 1) begin : g_assembly
    sym_t [Steps-2:0][StepSyms-1:0] early_steps_q;

    always_ff @(posedge clk_i) begin
      if (step_back && !beat_back) early_steps_q[dma_step_q[SpadReadLatency-1]] <= step_data;
    end

    always_comb begin
      beat_data = '0;
      beat_data.data = {step_data, early_steps_q};
    end
  end else begin : g_single_step
    always_comb begin
      beat_data = '0;
      beat_data.data = step_data;
    end
  end

  ev_fifo #(
      .Depth (DmaReadDepth),
      .data_t(spad_rd_rsp_t)
  ) u_read_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(beat_back),
      .in_ready_o(fifo_in_ready),
      .in_data_i(beat_data),
      .out_valid_o(dma_rd_rsp_valid_o),
      .out_ready_i(dma_rd_rsp_ready_i),
      .out_data_o(dma_rd_rsp_o)
  );

  // Read counters, two cycles behind the reads
  logic [IncWidth-1:0] arr_inc;
  logic [IncWidth-1:0] dma_inc;
  logic [IncWidth-1:0] arr_inc_q;
  logic [IncWidth-1:0] dma_inc_q;
  logic [31:0] count_arr_q;
  logic [31:0] count_dma_q;

  always_comb begin
    arr_inc = '0;
    dma_inc = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (arr_req_valid_i && !arr_req_i.write && arr_req_i.slot_en[slot])
        arr_inc = arr_inc + IncWidth'(SlotCols);
      if (dma_issue && !dma_write && dma_req.slot_en[slot]) dma_inc = dma_inc + IncWidth'(SlotCols);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arr_inc_q   <= '0;
      dma_inc_q   <= '0;
      count_arr_q <= '0;
      count_dma_q <= '0;
    end else begin
      arr_inc_q   <= arr_inc;
      dma_inc_q   <= dma_inc;
      count_arr_q <= count_arr_q + 32'(arr_inc_q);
      count_dma_q <= count_dma_q + 32'(dma_inc_q);
    end
  end

  assign count_arr_reads_o = count_arr_q;
  assign count_dma_reads_o = count_dma_q;

  if (!ev_pkg::cfg_legal(Cfg)) begin : g_cfg_check
    $error("ev_spad: illegal configuration");
  end

  // Assertions
`ifndef SYNTHESIS
  logic dma_pending;
  assign dma_pending = beat_busy_q || (dma_wr_valid_i && !dma_wr_ready_o) ||
      (dma_rd_req_valid_i && !dma_rd_req_ready_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arr_req_valid_i |-> arr_req_i.half == array_half_i)
  else $error("ev_spad: array access to the half the array does not own");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_wr_valid_i |-> dma_wr_i.half != array_half_i)
  else $error("ev_spad: DMA write to the array's half");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_rd_req_valid_i |-> dma_rd_req_i.half != array_half_i)
  else $error("ev_spad: DMA read of the array's half");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_wr_valid_i |-> dma_wr_i.col[LgBeat-1:0] == '0)
  else $error("ev_spad: DMA write beat not aligned to a beat");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_rd_req_valid_i |-> dma_rd_req_i.col[LgBeat-1:0] == '0)
  else $error("ev_spad: DMA read beat not aligned to a beat");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_pending |=> $stable(array_half_i))
  else $error("ev_spad: halves flipped while a DMA beat was pending");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_wr_valid_i && !dma_wr_ready_o |=> dma_wr_valid_i && $stable(
      dma_wr_i
  ))
  else $error("ev_spad: DMA write withdrawn or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_rd_req_valid_i && !dma_rd_req_ready_o |=> dma_rd_req_valid_i && $stable(
      dma_rd_req_i
  ))
  else $error("ev_spad: DMA read request withdrawn or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_rd_rsp_valid_o && !dma_rd_rsp_ready_i |=> dma_rd_rsp_valid_o && $stable(
      dma_rd_rsp_o
  ))
  else $error("ev_spad: DMA read response changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_back |-> fifo_in_ready)
  else $error("ev_spad: DMA read response FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_reserved_q <= CreditWidth'(DmaReadDepth))
  else $error("ev_spad: more read beats reserved than FIFO places");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_rsp_pop |-> read_reserved_q != '0)
  else $error("ev_spad: DMA read response without a reservation");
`endif

endmodule
