// Two-flop synchronizer for a level from another clock domain. The first flop may go
// metastable, so nothing but the second flop reads it.

module ev_sync #(
    parameter logic ResetValue = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync_q <= {2{ResetValue}};
    else sync_q <= {sync_q[0], d_i};
  end

  assign q_o = sync_q[1];

endmodule
