// ev_fix unit testbench: random request streams against a behavioural reference

`include "ev_typedef.svh"

module tb_ev_fix #(
    parameter int unsigned SymWidth = 16,
    parameter int unsigned Lanes = 16,
    parameter int unsigned LgNMax = 12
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
  localparam int unsigned Slots = ev_pkg::AccessSlots;
  localparam int unsigned SlotCols = Lanes / 4;
  localparam int unsigned ColBits = $clog2(SlotCols);
  localparam int unsigned AccessSyms = 2 * Lanes;
  localparam int unsigned Rows = 1 << LgNMax;
  localparam int unsigned LgHalf = $clog2(HalfSymbols);
  localparam int unsigned Latency = ev_pkg::FixLatency;
  localparam int unsigned ForneyLatency = ev_pkg::TwidLatency;
  localparam int unsigned CheckDepth = 4;

  `EV_TYPEDEF_ALL(Cfg)

  typedef row_t [Slots-1:0] forney_rows_t;
  typedef sym_t [Slots-1:0] forney_factors_t;

  // Clock, reset and DUT
  logic clk;
  logic rst_n;
  fix_cfg_t cfg;
  logic clear;
  logic xf_req_valid;
  arr_req_t xf_req;
  logic spad_req_valid;
  arr_req_t spad_req;
  logic buf_req_valid;
  arr_req_t buf_req;
  logic forney_req_valid;
  forney_rows_t forney_req_row;
  forney_factors_t forney_factor;
  logic [Rows-1:0] bad_rows;
  fix_result_t result;
  logic busy;

  initial clk = 1'b0;
  always #5 clk = !clk;

  ev_fix #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .fix_cfg_t(fix_cfg_t),
      .fix_result_t(fix_result_t)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .clear_i(clear),
      .xf_req_valid_i(xf_req_valid),
      .xf_req_i(xf_req),
      .spad_req_valid_o(spad_req_valid),
      .spad_req_o(spad_req),
      .buf_req_valid_i(buf_req_valid),
      .buf_req_i(buf_req),
      .forney_req_valid_o(forney_req_valid),
      .forney_req_row_o(forney_req_row),
      .forney_factor_i(forney_factor),
      .bad_rows_i(bad_rows),
      .result_o(result),
      .busy_o(busy)
  );

  // Reference state
  ev_gf gf;
  ev_sym_t forney_table[Rows];
  int errors;
  int checks;
  int result_checks;
  int requests;
  int passes;
  longint unsigned cycle;

  // Expected scratchpad requests and Forney requests by the cycle they must appear in, Forney
  // factor rows by the cycle their factors are due
  arr_req_t expect_req[longint unsigned];
  forney_rows_t forney_due[longint unsigned];
  forney_rows_t factor_due[longint unsigned];
  arr_req_t last_write;
  bit have_write;
  longint unsigned last_xf_cycle;
  longint unsigned last_observe_cycle;
  bit any_xf;
  bit any_observe;

  // Omega check model
  bit model_fail;
  longint model_first;  // -1 for none

  // Sequences and reference, in a class so that the simulator does not inline every call
  class fix_tb;

    function void error(string what);
      errors++;
      if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, what);
    endfunction

    function ev_sym_t random_sym();
      return ev_sym_t'($urandom & ((1 << SymWidth) - 1));
    endfunction

    function void model_clear();
      model_fail  = 1'b0;
      model_first = -1;
    endfunction

    // Behaviour of one presented request, from the unit's definition
    function arr_req_t forney_of(arr_req_t request);
      arr_req_t fixed;
      fixed = request;
      if (cfg.mode != ev_pkg::FixForney || !request.write) return fixed;
      for (int s = 0; s < AccessSyms; s++) begin
        int slot;
        int row;
        slot = s / SlotCols;
        row  = int'(request.row[slot]);
        if (request.slot_en[slot] && bad_rows[row]) begin
          fixed.wdata[s] = sym_t'(gf.mul(forney_table[row], ev_sym_t'(request.wdata[s])));
        end
      end
      return fixed;
    endfunction

    function void observe_write(arr_req_t request);
      if (cfg.mode != ev_pkg::FixCheck || !request.write) return;
      for (int s = 0; s < AccessSyms; s++) begin
        int slot;
        int row;
        longint col;
        slot = s / SlotCols;
        row  = int'(request.row[slot]);
        col  = longint'(request.col[slot]) + longint'(s % SlotCols);
        if (!request.slot_en[slot] || request.wdata[s] == '0) continue;
        if (col >= longint'(cfg.col_count)) continue;
        if (row < int'(cfg.erasures) || row >= int'(cfg.rows)) continue;
        model_fail = 1'b1;
        if (col >= longint'(cfg.col_from) && (model_first < 0 || col < model_first))
          model_first = col;
      end
    endfunction

    // Access shapes of ev_xform over rows row_base to row_base + 2^lg_size - 1
    typedef enum int {
      KindThree,
      KindTwo,
      KindTwoZero,
      KindOne,
      KindCopy,
      KindScattered
    } kind_e;

    function arr_req_t shaped_request(int row_base, int lg_size, int lg_cols, bit write,
                                      kind_e kind_hint);
      arr_req_t request;
      kind_e kind;
      int first;
      int row;
      int block;
      int blocks;
      int low_bit;
      int high_bit;
      request = '0;
      request.write = write;
      request.half = 1'($urandom);
      request.lg_cols = 4'(lg_cols);
      request.slot_en = '1;
      if ($urandom_range(9) == 0) request.slot_en = 8'($urandom);
      blocks = 1 << (lg_cols - ColBits);
      kind   = kind_hint;
      if (kind == KindThree && lg_size < 3) kind = KindCopy;
      if (kind == KindTwo && lg_size < 3) kind = KindCopy;
      if (kind == KindTwoZero && lg_size < 2) kind = KindCopy;
      if (kind == KindOne && lg_size < 1) kind = KindCopy;
      row   = row_base + int'($urandom_range((1 << lg_size) - 1));
      block = int'($urandom_range(blocks - 1));
      case (kind)
        KindThree: first = $urandom_range(lg_size - 3);
        KindTwo:   first = 1 + $urandom_range(lg_size - 3);
        KindOne:   first = $urandom_range(lg_size - 1);
        default:   first = 0;
      endcase
      low_bit  = (first % 3 == 0) ? 1 : (first % 3 == 1) ? 2 : 0;
      high_bit = (first % 3 == 0) ? 2 : (first % 3 == 1) ? 0 : 1;
      for (int q = 0; q < Slots; q++) begin
        int slot_row;
        int slot_block;
        slot_row   = row;
        slot_block = block;
        case (kind)
          KindThree: slot_row = (row & ~(7 << first)) | (q << first);
          KindTwo:
          slot_row = (row & ~(7 << (first - 1))) | ((q & 3) << first) | ((q >> 2) << (first - 1));
          KindTwoZero: begin
            slot_row   = (row & ~3) | (q & 3);
            slot_block = (block & ~4) | (q & 4);
          end
          KindOne: begin
            slot_row = (row & ~(1 << first)) | ((q & 1) << first);
            slot_block = (block & ~((1 << low_bit) | (1 << high_bit))) | (((q >> 1) & 1) << low_bit) |
                ((q >> 2) << high_bit);
          end
          KindCopy: slot_block = (block & ~7) | q;
          default: begin
            slot_row   = row_base + int'($urandom_range((1 << lg_size) - 1));
            slot_block = int'($urandom_range(blocks - 1));
          end
        endcase
        request.row[q] = row_t'(slot_row);
        request.col[q] = col_t'(slot_block << ColBits);
      end
      for (int s = 0; s < AccessSyms; s++) request.wdata[s] = sym_t'(random_sym());
      return request;
    endfunction

    // Buffer-port data: zero, or nonzero at a few places
    function void sparsen(ref arr_req_t request, input int odds);
      for (int s = 0; s < AccessSyms; s++) begin
        if ($urandom_range(odds) != 0) request.wdata[s] = '0;
        else if (request.wdata[s] == '0) request.wdata[s] = sym_t'(1);
      end
    endfunction

    // Per-cycle check of the outputs, then the reference takes what the DUT samples next
    task step(bit xf_valid, arr_req_t xf_next, bit buf_valid, arr_req_t buf_next, bit clear_next);
      @(negedge clk);

      // Scratchpad requests
      if (rst_n) begin
        checks++;
        if (expect_req.exists(cycle)) begin
          arr_req_t want;
          want = expect_req[cycle];
          expect_req.delete(cycle);
          if (spad_req_valid !== 1'b1) error("scratchpad request missing");
          else if (want.write && spad_req !== want) begin
            error("scratchpad write differs");
            for (int s = 0; s < AccessSyms; s++) begin
              if (spad_req.wdata[s] !== want.wdata[s]) begin
                error($sformatf(
                      "  symbol %0d row %0d: %h, expected %h",
                      s,
                      want.row[s/SlotCols],
                      spad_req.wdata[s],
                      want.wdata[s]
                      ));
                break;
              end
            end
          end else if (!want.write) begin
            arr_req_t got;
            got = spad_req;
            if (have_write && got.wdata !== last_write.wdata) error("read changed the data lines");
            got.wdata = want.wdata;
            if (got !== want) error("scratchpad read differs");
          end
          if (want.write) begin
            last_write = want;
            have_write = 1'b1;
          end
        end else if (spad_req_valid !== 1'b0) begin
          error("unexpected scratchpad request");
        end

        // Busy covers every request in flight and is low once the pipelines are empty
        if (any_xf && cycle - last_xf_cycle <= Latency && busy !== 1'b1)
          error("busy low with a request in flight");
        if ((!any_xf || cycle - last_xf_cycle > Latency) &&
            (!any_observe || cycle - last_observe_cycle >= CheckDepth) && busy !== 1'b0)
          error("busy high with empty pipelines");

        // With busy low the result covers every write presented so far
        if (busy === 1'b0) begin
          result_checks++;
          if (result.fail !== model_fail)
            error($sformatf("fail %b, expected %b", result.fail, model_fail));
          if (model_first < 0 && result.first_col !== '1)
            error($sformatf("first column %0d, expected none", result.first_col));
          if (model_first >= 0 && result.first_col !== col_t'(model_first))
            error($sformatf("first column %0d, expected %0d", result.first_col, model_first));
        end
      end

      // Forney requests, registered, so a cycle after the array request
      if (rst_n) begin
        if (forney_due.exists(cycle)) begin
          if (forney_req_valid !== 1'b1) error("Forney request missing");
          else if (forney_req_row !== forney_due[cycle]) error("Forney request rows wrong");
          factor_due[cycle+ForneyLatency] = forney_due[cycle];
          forney_due.delete(cycle);
        end else if (forney_req_valid !== 1'b0) begin
          error("unexpected Forney request");
        end
      end

      // Forney factors due in this cycle
      for (int q = 0; q < Slots; q++) forney_factor[q] = sym_t'(random_sym());
      if (factor_due.exists(cycle)) begin
        for (int q = 0; q < Slots; q++)
        forney_factor[q] = sym_t'(forney_table[int'(factor_due[cycle][q])]);
        factor_due.delete(cycle);
      end

      // Next inputs
      xf_req_valid = xf_valid;
      xf_req = xf_valid ? xf_next : arr_req_t'({$bits(arr_req_t) {1'bx}});
      buf_req_valid = buf_valid;
      buf_req = buf_valid ? buf_next : arr_req_t'({$bits(arr_req_t) {1'bx}});
      clear = clear_next;
      #1;
      if (rst_n) begin
        if (xf_valid && xf_next.write && cfg.mode == ev_pkg::FixForney)
          forney_due[cycle+1] = xf_next.row;
        if (clear_next) model_clear();
        if (xf_valid) begin
          expect_req[cycle+Latency] = forney_of(xf_next);
          last_xf_cycle = cycle;
          any_xf = 1'b1;
          requests++;
        end
        if (buf_valid && buf_next.write && cfg.mode == ev_pkg::FixCheck) begin
          last_observe_cycle = cycle;
          any_observe = 1'b1;
        end
        if (buf_valid) observe_write(buf_next);
      end
    endtask

    task idle(int cycles);
      arr_req_t none;
      none = '0;
      repeat (cycles) step(1'b0, none, 1'b0, none, 1'b0);
    endtask

    task drain();
      int waited;
      waited = 0;
      idle(1);
      while (busy !== 1'b0) begin
        idle(1);
        waited++;
        if (waited > 20) begin
          error("busy never fell");
          break;
        end
      end
    endtask

    // One pass: a mode, a check configuration and a stream of requests of the given shape
    task run_pass(ev_pkg::fix_mode_e mode, int count, kind_e kind, int density);
      int lg_t;
      int lg_cols;
      int odds;
      int clear_odds;
      bit clear_first;
      drain();

      // Configuration, B and the Forney table change only while the unit is idle
      lg_t = $urandom_range(LgNMax - 1);
      lg_cols = ColBits + 3 + $urandom_range(LgHalf - LgNMax - ColBits - 3 + 2);
      if (lg_cols > LgHalf - lg_t - 1) lg_cols = LgHalf - lg_t - 1;
      if (lg_cols < ColBits + 3) lg_cols = ColBits + 3;
      cfg = '0;
      cfg.mode = mode;
      cfg.rows = 16'(1 << lg_t);
      cfg.erasures = 16'($urandom_range(1 << lg_t));
      case ($urandom_range(
          3
      ))
        0: cfg.col_from = '0;
        1: cfg.col_from = col_t'($urandom_range((1 << lg_cols) - 1));
        2: cfg.col_from = col_t'($urandom_range(SlotCols * 3));
        default: cfg.col_from = col_t'((1 << lg_cols) - $urandom_range(SlotCols * 2));
      endcase
      cfg.col_count = col_t'(1 << lg_cols);
      if ($urandom_range(2) == 0) cfg.col_count = col_t'(1 + $urandom_range((1 << lg_cols) - 1));
      foreach (forney_table[r]) forney_table[r] = random_sym();
      case ($urandom_range(
          3
      ))
        0: bad_rows = '0;
        1: bad_rows = '1;
        default: for (int r = 0; r < Rows; r++) bad_rows[r] = ($urandom_range(3) == 0);
      endcase
      // ev_loc's table holds the factor one for every row outside B
      foreach (forney_table[r]) if (!bad_rows[r]) forney_table[r] = 1;
      odds = 4 + $urandom_range(200);
      clear_first = ($urandom_range(4) != 0);
      clear_odds = ($urandom_range(2) == 0) ? 8 : 200;
      passes++;

      for (int n = 0; n < count || clear_first; n++) begin
        bit xf_valid;
        bit buf_valid;
        bit clear_now;
        arr_req_t xf_next;
        arr_req_t buf_next;
        kind_e shape;
        xf_valid = ($urandom_range(99) < density);
        buf_valid = ($urandom_range(99) < density);
        shape = (kind == KindScattered) ? kind_e'($urandom_range(5)) : kind;

        // Scratchpad rows anywhere in the tile, buffer rows up to twice the checked range
        xf_next = shaped_request(0, LgNMax, lg_cols, $urandom_range(1), shape);
        buf_next = shaped_request(0, (lg_t + 1 > LgNMax) ? LgNMax : lg_t + 1, lg_cols,
                                  $urandom_range(3) != 0, shape);
        if (mode == ev_pkg::FixForney && $urandom_range(3) == 0) xf_next.wdata = '0;
        sparsen(buf_next, odds);
        clear_now   = clear_first || ($urandom_range(clear_odds - 1) == 0);
        clear_first = 1'b0;
        step(xf_valid, xf_next, buf_valid, buf_next, clear_now);
      end
      drain();
    endtask

    // A failing write and a clear at every distance from -2 to 5 cycles, each followed by a
    // drain, so that the result shows exactly which writes the clear dropped
    task clear_timing();
      arr_req_t none;
      none = '0;
      for (int distance = -2; distance <= 5; distance++) begin
        drain();
        cfg = '0;
        cfg.mode = ev_pkg::FixCheck;
        cfg.rows = 16'(8);
        cfg.col_from = '0;
        cfg.col_count = '1;
        passes++;
        for (int t = -2; t <= 6; t++) begin
          arr_req_t request;
          request = shaped_request(0, 3, ColBits + 3, 1'b1, KindThree);
          request.slot_en = '1;
          sparsen(request, 0);
          step(1'b0, none, t == 0, request, t == distance);
        end
        drain();
      end
    endtask

    task smoke();
      clear_timing();
      run_pass(ev_pkg::FixOff, 40, KindScattered, 60);
      run_pass(ev_pkg::FixForney, 40, KindThree, 100);
      run_pass(ev_pkg::FixCheck, 40, KindThree, 100);
      run_pass(ev_pkg::FixForney, 40, KindCopy, 50);
      run_pass(ev_pkg::FixCheck, 40, KindCopy, 50);
    endtask

    // Every shape in every mode, dense and sparse
    task shapes();
      for (int kind = 0; kind <= int'(KindScattered); kind++) begin
        for (int mode = 0; mode < 3; mode++) begin
          run_pass(ev_pkg::fix_mode_e'(mode), 120, kind_e'(kind), 100);
          run_pass(ev_pkg::fix_mode_e'(mode), 80, kind_e'(kind), 30);
        end
      end
    endtask

    task random_passes(int count);
      for (int n = 0; n < count; n++) begin
        run_pass(ev_pkg::fix_mode_e'($urandom_range(2)), 10 + $urandom_range(300),
                 kind_e'($urandom_range(5)), 10 + $urandom_range(90));
      end
    endtask

    // Reset in mid-stream: quiet outputs during reset, empty pipelines and a clear result after
    task reset_in_stream(int rounds);
      for (int n = 0; n < rounds; n++) begin
        arr_req_t none;
        none = '0;
        run_pass(ev_pkg::fix_mode_e'(n % 3), 30, KindScattered, 100);
        cfg.mode = ev_pkg::fix_mode_e'(n % 3);
        for (int k = 0; k < 3; k++) begin
          arr_req_t request;
          request = shaped_request(0, 3, ColBits + 3, 1'b1, KindThree);
          request.row = '0;
          request.wdata = '1;
          cfg.rows = 16'(8);
          step(1'b1, request, 1'b1, request, 1'b0);
        end
        @(negedge clk);
        rst_n = 1'b0;
        xf_req_valid = 1'b0;
        buf_req_valid = 1'b0;
        clear = 1'b0;
        repeat (3) begin
          @(negedge clk);
          if (spad_req_valid !== 1'b0 || busy !== 1'b0 || forney_req_valid !== 1'b0)
            error("output active during reset");
          if (result.fail !== 1'b0 || result.first_col !== '1) error("result not cleared by reset");
        end
        expect_req.delete();
        forney_due.delete();
        factor_due.delete();
        have_write = 1'b0;
        any_xf = 1'b0;
        any_observe = 1'b0;
        model_clear();
        rst_n = 1'b1;
        idle(2);
      end
    endtask

  endclass

  always @(posedge clk) cycle++;

  initial begin
    string test_name;
    int seed;
    int count;
    arr_req_t none;
    fix_tb tb;

    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 60;
    void'($urandom(seed));

    gf = new(SymWidth);
    errors = 0;
    checks = 0;
    result_checks = 0;
    requests = 0;
    passes = 0;
    cycle = 0;
    have_write = 1'b0;
    any_xf = 1'b0;
    any_observe = 1'b0;
    tb = new();
    tb.model_clear();
    none = '0;
    rst_n = 1'b0;
    cfg = '0;
    clear = 1'b0;
    xf_req_valid = 1'b0;
    buf_req_valid = 1'b0;
    xf_req = none;
    buf_req = none;
    bad_rows = '0;
    forney_factor = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    $display("tb_ev_fix: m=%0d lanes=%0d lg_n_max=%0d, test %s", SymWidth, Lanes, LgNMax,
             test_name);
    case (test_name)
      "smoke":  tb.smoke();
      "shapes": tb.shapes();
      "random": tb.random_passes(count);
      "reset":  tb.reset_in_stream(6);
      default:  tb.error($sformatf("unknown test %s", test_name));
    endcase
    tb.drain();
    tb.idle(4);
    if (expect_req.size() != 0)
      tb.error($sformatf("%0d requests never came out", expect_req.size()));

    if (errors == 0 && requests > 0 && result_checks > 0) begin
      $display("PASS tb_ev_fix %s: %0d passes, %0d requests, %0d cycle checks, %0d result checks",
               test_name, passes, requests, checks, result_checks);
    end else begin
      $display("FAIL tb_ev_fix %s: %0d errors, %0d requests", test_name, errors, requests);
    end
    $finish;
  end

endmodule
