// Integrated clock gate: enable latched while the clock is low, test enable forces it on.
// The ASAP7 builds (EV_ASAP7_CELLS) place the library's ICG cell, whose latch and AND
// the flow then times as a clock gate. Simulation keeps the behavioural model.

module ev_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef EV_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic enable_latched;

  always_latch begin
    if (!clk_i) enable_latched = en_i || test_en_i;
  end

  assign clk_o = clk_i && enable_latched;
`endif

endmodule
