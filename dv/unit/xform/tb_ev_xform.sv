// ev_xform unit testbench: array port, twiddle and scale models, beat sink, test sequences

`include "ev_typedef.svh"

module tb_ev_xform #(
    parameter int unsigned SymWidth = 16,
    parameter int unsigned Lanes = 16,
    parameter int unsigned LgNMax = 12,
    parameter int unsigned ReadLatency = ev_pkg::SpadReadLatency,
    parameter int unsigned WriteLatency = ev_pkg::SpadWriteLatency,
    parameter int unsigned TwidLatency = ev_pkg::TwidLatency,
    parameter int unsigned ScaleLatency = ev_pkg::TwidLatency,
    parameter int unsigned FixLatency = 0,  // ev_pkg::FixLatency puts ev_fix on the scratchpad path
    parameter int unsigned RunBeats = 1  // XformRunBeats: beats of one row sent back to back
);

  import ev_model_pkg::*;

  localparam int unsigned HalfSymbols = ((2 * Lanes) << LgNMax) > 131072 ? ((2 * Lanes) << LgNMax) : 131072;
  localparam ev_pkg::ev_cfg_t Cfg = '{
      sym_width: SymWidth,
      field_poly: (SymWidth == 8) ? ev_pkg::GfPolyM8 : ev_pkg::GfPolyM16,
      lanes: Lanes,
      lg_n_max: LgNMax,
      half_symbols: HalfSymbols,
      pbuf_symbols: HalfSymbols / 2,
      axi_addr_width: 64,
      axi_data_width: 512,
      axi_id_width: 6,
      max_reads: 64,
      max_writes: 32,
      num_queues: 8,
      kes_max_t: 256
  };
  localparam int unsigned BeatSyms = Cfg.axi_data_width / SymWidth;
  localparam int unsigned ColBits = $clog2(Lanes / 4);
  localparam int unsigned LgHalf = $clog2(HalfSymbols);
  localparam int unsigned LgPbuf = LgHalf - 1;

  `EV_TYPEDEF_ALL(Cfg)

  typedef row_t [ev_pkg::AccessSlots-1:0] scale_req_t;
  typedef sym_t [ev_pkg::AccessSlots-1:0] scale_rsp_t;

  bit Verbose;

  // Clock, reset and DUT
  logic clk;
  logic rst_n;

  logic pass_valid;
  logic pass_ready;
  pass_t pass_in;
  logic pass_done_valid;
  pass_done_t pass_done;
  logic spad_req_valid;
  arr_req_t spad_req;
  arr_rsp_t spad_rsp;
  logic pbuf_req_valid;
  arr_req_t pbuf_req;
  arr_rsp_t pbuf_rsp;
  logic twid_req_valid;
  twid_req_t twid_req;
  twid_rsp_t twid_rsp;
  logic scale_req_valid;
  scale_req_t scale_req_row;
  scale_rsp_t scale_factor;
  logic beat_valid;
  logic beat_ready;
  row_beat_t beat;
  logic [(1 << LgNMax)-1:0] bad_rows;
  logic busy;
  int beat_ready_pct;

  initial clk = 1'b0;
  always #5 clk = !clk;

  ev_xform #(
      .Cfg(Cfg),
      .SpadReadLatency(ReadLatency + FixLatency),
      .SpadWriteLatency(WriteLatency + FixLatency),
      .BufReadLatency(ReadLatency),
      .BufWriteLatency(WriteLatency),
      .TwidLatency(TwidLatency),
      .ScaleLatency(ScaleLatency),
      .XformRunBeats(RunBeats),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .row_beat_t(row_beat_t),
      .twid_req_t(twid_req_t),
      .twid_rsp_t(twid_rsp_t),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .pass_valid_i(pass_valid),
      .pass_ready_o(pass_ready),
      .pass_i(pass_in),
      .pass_done_valid_o(pass_done_valid),
      .pass_done_o(pass_done),
      .spad_req_valid_o(spad_req_valid),
      .spad_req_o(spad_req),
      .spad_rsp_i(spad_rsp),
      .pbuf_req_valid_o(pbuf_req_valid),
      .pbuf_req_o(pbuf_req),
      .pbuf_rsp_i(pbuf_rsp),
      .twid_req_valid_o(twid_req_valid),
      .twid_req_o(twid_req),
      .twid_rsp_i(twid_rsp),
      .scale_req_valid_o(scale_req_valid),
      .scale_req_row_o(scale_req_row),
      .scale_factor_i(scale_factor),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_o(beat),
      .bad_rows_i(bad_rows),
      .busy_o(busy)
  );

  // Scratchpad requests as the arrays see them: straight from ev_xform, or through ev_fix in
  // FixForney mode with every row in B and every Forney factor 1. The data must come out
  // unchanged, and a factor used in the wrong cycle shows up as random data.
  logic spad_arr_valid;
  arr_req_t spad_arr_req;

  if (FixLatency != 0) begin : g_fix
    typedef row_t [ev_pkg::AccessSlots-1:0] forney_rows_t;
    typedef sym_t [ev_pkg::AccessSlots-1:0] forney_factors_t;

    fix_cfg_t fix_cfg;
    fix_result_t fix_result;
    logic fix_busy;
    logic forney_valid;
    forney_rows_t forney_rows;
    forney_factors_t forney_factor;
    logic [ev_pkg::TwidLatency-1:0] forney_due;

    always_comb begin
      fix_cfg = '0;
      fix_cfg.mode = ev_pkg::FixForney;
    end

    always @(posedge clk) begin
      forney_due <= {forney_due[ev_pkg::TwidLatency-2:0], forney_valid === 1'b1};
    end

    always @(negedge clk) begin
      for (int q = 0; q < ev_pkg::AccessSlots; q++) begin
        forney_factor[q] <= forney_due[ev_pkg::TwidLatency-1] ? sym_t'(1) : sym_t'($urandom);
      end
    end

    ev_fix #(
        .Cfg(Cfg),
        .arr_req_t(arr_req_t),
        .arr_rsp_t(arr_rsp_t),
        .fix_cfg_t(fix_cfg_t),
        .fix_result_t(fix_result_t)
    ) u_fix (
        .clk_i(clk),
        .rst_ni(rst_n),
        .cfg_i(fix_cfg),
        .clear_i(1'b0),
        .xf_req_valid_i(spad_req_valid),
        .xf_req_i(spad_req),
        .spad_req_valid_o(spad_arr_valid),
        .spad_req_o(spad_arr_req),
        .buf_req_valid_i(pbuf_req_valid),
        .buf_req_i(pbuf_req),
        .forney_req_valid_o(forney_valid),
        .forney_req_row_o(forney_rows),
        .forney_factor_i(forney_factor),
        .bad_rows_i('1),
        .result_o(fix_result),
        .busy_o(fix_busy)
    );
  end else begin : g_direct
    assign spad_arr_valid = spad_req_valid;
    assign spad_arr_req   = spad_req;
  end

  // Array ports
  tb_xf_array_if #(
      .Cfg(Cfg),
      .Halves(2),
      .Symbols(Cfg.half_symbols),
      .Latency(ReadLatency)
  ) spad_if (
      .clk_i(clk)
  );

  tb_xf_array_if #(
      .Cfg(Cfg),
      .Halves(1),
      .Symbols(Cfg.pbuf_symbols),
      .Latency(ReadLatency)
  ) pbuf_if (
      .clk_i(clk)
  );

  assign spad_if.req_valid = spad_arr_valid;
  assign spad_if.req = spad_arr_req;
  assign pbuf_if.req_valid = pbuf_req_valid;
  assign pbuf_if.req = pbuf_req;

  // With the package latencies the design's own bank arrays and ev_twid answer ev_xform, and
  // the models above check them. Other latencies use the models alone.
  localparam bit UseUnits = (ReadLatency == ev_pkg::SpadReadLatency) && (TwidLatency == ev_pkg::TwidLatency);

  logic arrays_rst_n;
  logic [2:0] preload_valid;  // half 0, half 1, parity buffer
  arr_req_t preload_req;
  twid_rsp_t twid_model_rsp;
  logic twid_model_valid;

  if (UseUnits) begin : g_units
    arr_rsp_t half_rsp[2];
    arr_rsp_t pbuf_unit_rsp;
    logic [ReadLatency-1:0] read_half;
    logic [31:0] half_reads[2];
    logic [31:0] pbuf_reads;

    for (genvar half = 0; half < 2; half++) begin : g_half
      ev_bank_array #(
          .Cfg(Cfg),
          .Symbols(Cfg.half_symbols),
          .arr_req_t(arr_req_t),
          .arr_rsp_t(arr_rsp_t)
      ) u_half (
          .clk_i(clk),
          .rst_ni(arrays_rst_n),
          .req_valid_i((spad_arr_valid && spad_arr_req.half == 1'(half)) || preload_valid[half]),
          .req_i(preload_valid[half] ? preload_req : spad_arr_req),
          .sym_en_i('1),
          .rsp_o(half_rsp[half]),
          .count_reads_o(half_reads[half])
      );
    end

    ev_bank_array #(
        .Cfg(Cfg),
        .Symbols(Cfg.pbuf_symbols),
        .arr_req_t(arr_req_t),
        .arr_rsp_t(arr_rsp_t)
    ) u_pbuf (
        .clk_i(clk),
        .rst_ni(arrays_rst_n),
        .req_valid_i(pbuf_req_valid || preload_valid[2]),
        .req_i(preload_valid[2] ? preload_req : pbuf_req),
        .sym_en_i('1),
        .rsp_o(pbuf_unit_rsp),
        .count_reads_o(pbuf_reads)
    );

    ev_twid #(
        .Cfg(Cfg),
        .twid_req_t(twid_req_t),
        .twid_rsp_t(twid_rsp_t)
    ) u_twid (
        .clk_i(clk),
        .rst_ni(arrays_rst_n),
        .twid_req_valid_i(twid_req_valid),
        .twid_req_i(twid_req),
        .twid_rsp_o(twid_rsp)
    );

    always_ff @(posedge clk) read_half <= {read_half[ReadLatency-2:0], spad_arr_req.half};

    assign spad_rsp = half_rsp[read_half[ReadLatency-1]];
    assign pbuf_rsp = pbuf_unit_rsp;

    // The models must agree with the units on every read and every factor set
    always @(negedge clk) begin
      if (env != null && spad_if.rsp_valid) begin
        env.unit_checks++;
        if (spad_if.rsp != spad_rsp) env.error("ev_bank_array and model differ (scratchpad)");
      end
      if (env != null && pbuf_if.rsp_valid) begin
        env.unit_checks++;
        if (pbuf_if.rsp != pbuf_rsp) env.error("ev_bank_array and model differ (parity buffer)");
      end
      if (env != null && twid_model_valid) begin
        env.unit_checks++;
        if (twid_model_rsp != twid_rsp) env.error("ev_twid and model differ");
      end
    end
  end else begin : g_models
    assign spad_rsp = spad_if.rsp;
    assign pbuf_rsp = pbuf_if.rsp;
    assign twid_rsp = twid_model_rsp;
  end

  `include "tb_xf_plan.svh"
  `include "tb_xf_env.svh"
  `include "tb_xf_tests.svh"

xf_env env;

  // Twiddle and scale models: exact latency, random data when idle
  twid_rsp_t twid_pipe[TwidLatency];
  logic twid_valid_pipe[TwidLatency];
  scale_rsp_t scale_pipe[ScaleLatency];

  always @(posedge clk) begin
    twid_rsp_t  twid_next;
    scale_rsp_t scale_next;
    if (env != null) env.cycle++;
    for (int stage = TwidLatency - 1; stage > 0; stage--) begin
      twid_pipe[stage] = twid_pipe[stage-1];
      twid_valid_pipe[stage] = twid_valid_pipe[stage-1];
    end
    for (int stage = ScaleLatency - 1; stage > 0; stage--) scale_pipe[stage] = scale_pipe[stage-1];
    for (int f = 0; f < ev_pkg::GroupFactors; f++) twid_next.factor[f] = sym_t'($urandom);
    for (int q = 0; q < ev_pkg::AccessSlots; q++) scale_next[q] = sym_t'($urandom);
    if (twid_req_valid === 1'b1 && env != null) twid_next = env.twid_factors(twid_req);
    if (scale_req_valid === 1'b1 && env != null) scale_next = env.scale_factors(scale_req_row);
    twid_pipe[0] = twid_next;
    twid_valid_pipe[0] = (twid_req_valid === 1'b1);
    scale_pipe[0] = scale_next;
    twid_model_rsp <= twid_pipe[TwidLatency-1];
    twid_model_valid <= twid_valid_pipe[TwidLatency-1];
    scale_factor <= scale_pipe[ScaleLatency-1];
  end

  // Beat sink: ready for the next positive edge is chosen at the negative edge, and what that
  // edge transfers is taken now
  always @(negedge clk) begin
    beat_ready = ($urandom_range(99) < beat_ready_pct);
    if (rst_n && beat_valid && beat_ready && env != null) begin
      if ($test$plusargs("trace_beats"))
        $display("beat row %0d col %0d cycle %0d", beat.row, beat.col, env.cycle);
      env.take_beat(beat);
    end
  end

  // Beats must hold while they wait
  row_beat_t held_beat;
  logic held_valid;

  always @(posedge clk) begin
    if (rst_n && held_valid && (!beat_valid || beat != held_beat) && env != null) begin
      env.error("beat withdrawn or changed while waiting");
    end
    held_valid <= rst_n && beat_valid && !beat_ready;
    held_beat  <= beat;
  end

  // Fill the bank arrays through their ports with the models' contents, one bank word of
  // every bank per access (rows of a tile narrow enough for row_t)
  task automatic preload_arrays();
    for (int target = 0; target < 3; target++) begin
      int unsigned symbols;
      int unsigned lg_symbols;
      int unsigned lg_cols;
      symbols = (target < 2) ? Cfg.half_symbols : Cfg.pbuf_symbols;
      lg_symbols = $clog2(symbols);
      lg_cols = (lg_symbols - LgNMax > ColBits + 3) ? lg_symbols - LgNMax : ColBits + 3;
      for (int unsigned access = 0; access < symbols / (2 * Lanes); access ++) begin
        int unsigned linear;
        arr_req_t request;
        linear = access * 2 * Lanes;
        request = '0;
        request.write = 1'b1;
        request.half = 1'(target);
        request.lg_cols = 4'(lg_cols);
        request.slot_en = '1;
        for (int q = 0; q < ev_pkg::AccessSlots; q++) begin
          request.row[q] = row_t'(linear >> lg_cols);
          request.col[q] = col_t'((linear & ((1 << lg_cols) - 1)) + q * (Lanes / 4));
          for (int e = 0; e < Lanes / 4; e++) begin
            int unsigned index;
            index = spad_if.phys_index(
                linear >> lg_cols, (linear & ((1 << lg_cols) - 1)) + q * (Lanes / 4) + e, lg_cols);
            request.wdata[q*(Lanes/4)+e] = (target < 2) ? spad_if.peek(target, index) :
                pbuf_if.peek(0, index);
          end
        end
        preload_req   = request;
        preload_valid = 3'(1 << target);
        @(negedge clk);
      end
    end
    preload_valid = '0;
    @(negedge clk);
  endtask

  initial begin
    xf_tests tests;
    string test_name;
    int seed;
    int count;

    Verbose = $test$plusargs("verbose");
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 40;
    void'($urandom(seed));

    rst_n = 1'b0;
    arrays_rst_n = 1'b0;
    twid_model_valid = 1'b0;
    foreach (twid_valid_pipe[stage]) twid_valid_pipe[stage] = 1'b0;
    preload_valid = '0;
    pass_valid = 1'b0;
    pass_in = '0;
    bad_rows = '0;
    beat_ready_pct = 100;
    spad_if.build();
    pbuf_if.build();
    spad_if.name = "scratchpad";
    pbuf_if.name = "parity buffer";
    spad_if.expect_half = 1'b0;
    spad_if.pass_active = 1'b0;
    pbuf_if.pass_active = 1'b0;

    env = new();
    env.spad_vif = spad_if;
    env.pbuf_vif = pbuf_if;
    tests = new(env);
    env.randomize_memories();

    repeat (4) @(negedge clk);
    arrays_rst_n = 1'b1;
    if (UseUnits) preload_arrays();
    rst_n = 1'b1;

    $display(
        "tb_ev_xform: m=%0d lanes=%0d lg_n_max=%0d read latency %0d, twiddle latency %0d, fix latency %0d, run beats %0d, test %s",
        SymWidth, Lanes, LgNMax, ReadLatency, TwidLatency, FixLatency, RunBeats, test_name);
    case (test_name)
      "smoke":  tests.smoke();
      "sizes":  tests.sizes();
      "modes":  tests.modes();
      "random": tests.random_jobs(count);
      "reset":  tests.reset_in_pass(4);
      "perf":   tests.perf();
      "accum":  tests.scale_accum();
      "runs":   tests.runs();
      default:  env.error($sformatf("unknown test %s", test_name));
    endcase

    repeat (20) @(negedge clk);
    if (busy) env.error("busy after the last pass");
    if (spad_if.errors != 0 || pbuf_if.errors != 0) env.error("array port errors");
    if (env.errors == 0 && env.checks > 0) begin
      $display(
          "PASS tb_ev_xform %s: %0d jobs, %0d passes, %0d checks, %0d reads and factor sets cross-checked",
          test_name, tests.jobs_run, env.passes_run, env.checks, env.unit_checks);
    end else begin
      $display("FAIL tb_ev_xform %s: %0d errors, %0d checks", test_name, env.errors, env.checks);
    end
    $finish;
  end

endmodule
