// Completion interrupt coalescing of one queue.
// Completions are counted until the count reaches its threshold, the timer started by
// the first of them expires, or a flush arrives. Each of these raises the interrupt
// once and starts the count again.

module ev_csr_coal (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [  ev_csr_regs_pkg::QCoalCountWidth-1:0] count_i,
    input logic [ev_csr_regs_pkg::QCoalTimeoutWidth-1:0] timeout_i,
    input logic                                          completion_i,
    input logic                                          tick_i,
    input logic                                          flush_i,

    output logic                                     raise_o,
    output logic [ev_csr_regs_pkg::PendingWidth-1:0] pending_o
);

  import ev_csr_regs_pkg::*;

  typedef logic [PendingWidth-1:0] pending_t;
  typedef logic [QCoalTimeoutWidth-1:0] ticks_t;

  pending_t pending_q;
  ticks_t elapsed_q;
  pending_t threshold;
  logic expired;
  logic raise;

  // A count of 0 behaves as 1
  assign threshold = (count_i == '0) ? pending_t'(1) : pending_t'(count_i);
  assign expired = (timeout_i != '0) && (elapsed_q >= timeout_i);
  assign raise = (pending_q != '0) && ((pending_q >= threshold) || expired || flush_i);

  // A completion in the cycle of a raise counts toward the next interrupt. The timer also
  // runs while TIMEOUT is 0 and stops at its ceiling, so a TIMEOUT written later is
  // compared with the time since the first completion and never with a wrapped count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      elapsed_q <= '0;
    end else begin
      if (raise) begin
        pending_q <= pending_t'(completion_i);
        elapsed_q <= '0;
      end else begin
        if (completion_i) pending_q <= pending_q + 1'b1;
        if (pending_q == '0) elapsed_q <= '0;
        else if (tick_i && !expired && elapsed_q != '1) elapsed_q <= elapsed_q + 1'b1;
      end
    end
  end

  assign raise_o   = raise;
  assign pending_o = pending_q;

  // Assertions
`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  pending_no_wrap_a : assert property (completion_i && !raise |-> pending_q != '1);
  timer_idle_a : assert property (pending_q == '0 |=> elapsed_q == '0);
  // verilog_format: on
`endif

endmodule
