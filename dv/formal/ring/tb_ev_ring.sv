// Random simulation of the ring harness, so that its concurrent assertions run in Verilator

module tb_ev_ring
  import ev_ring_pkg::*;
#(
    parameter int unsigned NumActive = 3,
    parameter int unsigned LgRing = 2,
    parameter int unsigned LgCq = 2
);

  localparam int unsigned DefaultCycles = 200000;
  localparam int unsigned ResetEvery = 50000;

  logic    clk;
  logic    rst_n;
  choice_t choice;

  logic    dispatch;
  logic    record;
  logic    record_aborted;
  logic    record_fetch_error;
  logic    ack;
  logic    rerun_after_abort;
  logic    ring_wrap;
  logic    cq_full;
  logic    overlap;

  ev_ring_harness #(
      .NumActive(NumActive),
      .LgRing   (LgRing),
      .LgCq     (LgCq)
  ) u_harness (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .choice_i            (choice),
      .dispatch_o          (dispatch),
      .record_o            (record),
      .record_aborted_o    (record_aborted),
      .record_fetch_error_o(record_fetch_error),
      .ack_o               (ack),
      .rerun_after_abort_o (rerun_after_abort),
      .ring_wrap_o         (ring_wrap),
      .cq_full_o           (cq_full),
      .overlap_o           (overlap)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // True with the given chance in percent
  function automatic logic chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic menu_e pick_menu();
    int unsigned roll;
    roll = $urandom_range(0, 99);
    if (roll < 2) return MenuCtrl;
    if (roll < 16) return MenuEnable;
    if (roll < 19) return MenuPause;
    if (roll < 24) return MenuAbort;
    if (roll < 54) return MenuTail;
    if (roll < 79) return MenuConsume;
    if (roll < 89) return MenuIrq;
    return MenuIdle;
  endfunction

  // Fresh choices every cycle, away from the sampling edge
  always @(negedge clk) begin
    choice.host_menu <= pick_menu();
    choice.host_queue <= 2'($urandom_range(0, NumActive - 1));
    choice.host_weight <= 4'($urandom_range(0, 3));
    choice.host_flag <= chance(85);
    choice.host_aw_late <= chance(30);
    choice.host_w_late <= chance(30);
    choice.host_b_ready <= chance(70);
    choice.seq_ready <= chance(50);
    choice.seq_end <= chance(20);
    choice.seq_status <= 3'($urandom);
    choice.fetch_ready <= chance(70);
    choice.fetch_go <= chance(50);
    choice.fetch_pick <= chance(50);
    choice.fetch_error <= chance(8);
    choice.fetch_payload <= 16'($urandom);
    choice.cpl_ready <= chance(60);
    choice.cpl_go <= chance(50);
    choice.irq_flush <= chance(2);
  end

  // Event counts
  int unsigned cycles;
  int unsigned dispatches;
  int unsigned records;
  int unsigned aborted_records;
  int unsigned fetch_error_records;
  int unsigned acks;
  int unsigned reruns;
  int unsigned wraps;
  int unsigned full_cycles;
  int unsigned overlaps;

  always @(posedge clk) begin
    if (rst_n) begin
      dispatches += 32'(dispatch);
      records += 32'(record);
      aborted_records += 32'(record_aborted);
      fetch_error_records += 32'(record_fetch_error);
      acks += 32'(ack);
      reruns += 32'(rerun_after_abort);
      wraps += 32'(ring_wrap);
      full_cycles += 32'(cq_full);
      overlaps += 32'(overlap);
    end
  end

  // Reset at the start and then in mid-traffic
  initial begin
    int unsigned total;
    int unsigned reset_every;
    if (!$value$plusargs("cycles=%d", total)) total = DefaultCycles;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = ResetEvery;
    choice = '0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (cycles = 0; cycles < total; cycles++) begin
      @(posedge clk);
      // Resets alternate between two cycles and the shortest reset of one cycle
      if (cycles % reset_every == reset_every - 1) begin
        rst_n <= 1'b0;
        repeat (1 + (cycles / reset_every) % 2) @(posedge clk);
        rst_n <= 1'b1;
      end
    end

    $display("ring-sva: %0d cycles, %0d dispatches, %0d records, %0d aborted, %0d fetch errors",
             total, dispatches, records, aborted_records, fetch_error_records);
    $display("ring-sva: %0d abort acks, %0d reruns after abort, %0d ring wraps, %0d full cycles",
             acks, reruns, wraps, full_cycles);
    $display("ring-sva: %0d jobs dispatched beside a record being written", overlaps);
    // A completion ring of two slots holds one record, so no job can run beside it
    if (records < total / 100 || aborted_records == 0 || fetch_error_records == 0 ||
        acks == 0 || reruns == 0 || wraps == 0 || full_cycles == 0 ||
        (LgCq > 1 && overlaps == 0)) begin
      $error("FAIL ring-sva: a scenario was not reached");
    end else begin
      $display("PASS ring-sva q%0d r%0d c%0d", NumActive, 1 << LgRing, 1 << LgCq);
    end
    $finish;
  end

endmodule
