// Shard-write error checks of ev_wdma at its ports, for the formal harness

module ev_wdma_fail_props #(
    parameter int unsigned IdWidth  = ev_pkg::AxiIdWidth,
    // Last cycle after the error B in which a new shard AW may still be presented
    parameter int unsigned AwCycles = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic job_start_i,
    input logic write_fail_valid_o,

    input logic               aw_valid_o,
    input logic               aw_ready_i,
    input logic [IdWidth-1:0] aw_id_o,
    // The harness tells shard writes from status-array and record writes by address
    input logic               aw_shard_i,
    input logic               b_valid_i,
    input logic               b_ready_o,
    input logic [IdWidth-1:0] b_id_i,
    input logic               b_error_i
);

  localparam int unsigned Ids = 1 << IdWidth;
  localparam int unsigned AgeWidth = $clog2(AwCycles + 2);

  // Kind of each outstanding burst
  logic [Ids-1:0] ids_shard_q;
  logic           aw_fire;
  logic           b_fire;

  assign aw_fire = aw_valid_o && aw_ready_i;
  assign b_fire  = b_valid_i && b_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ids_shard_q <= '0;
    end else begin
      for (int unsigned id = 0; id < Ids; id++) begin
        if (aw_fire && 32'(aw_id_o) == id) ids_shard_q[id] <= aw_shard_i;
      end
    end
  end

  // First shard-write error B since the job start. A B in the cycle of a job start
  // counts for the new job, as it does in the unit.
  logic                error_b;
  logic                error_seen_q;
  logic [AgeWidth-1:0] age_q;

  assign error_b = b_fire && b_error_i && ids_shard_q[b_id_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_seen_q <= 1'b0;
      age_q <= '0;
    end else begin
      if (error_b && (job_start_i || !error_seen_q)) begin
        error_seen_q <= 1'b1;
        age_q <= '0;
      end else if (job_start_i) begin
        error_seen_q <= 1'b0;
      end else if (error_seen_q && age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // A new AW is one not held over from the cycle before
  logic aw_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aw_held_q <= 1'b0;
    else aw_held_q <= aw_valid_o && !aw_ready_i;
  end

  // No new shard AW after AwCycles, and the event two cycles after the B and only then
  logic no_late_aw;
  logic fail_in_time;
  logic fail_expected;

  assign no_late_aw = !(error_seen_q && 32'(age_q) >= AwCycles && aw_valid_o && !aw_held_q &&
                        aw_shard_i);
  assign fail_expected = error_seen_q && age_q == AgeWidth'(1);
  assign fail_in_time = write_fail_valid_o == fail_expected;

  // verilog_format: off
`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      fail_no_late_aw_a : assert (no_late_aw);
      fail_in_time_a : assert (fail_in_time);

      fail_event_c : cover (write_fail_valid_o);
    end
  end
`endif
  // verilog_format: on

endmodule
