// Pass controller. It registers a pass, starts its groups in the first two cycles of each
// frame (6 cycles for three lane steps, 4 otherwise) and carries every group's context down
// a pipeline in which each stage is one cycle of the group's age. Every action on a group
// (read, twiddle request, lane steps, result, accumulate read, write) happens at a fixed age
// and is taken from a tap of that pipeline, which keeps reads and writes of a port in
// distinct frame cycles. When the two array ports have different read latencies, the faster
// port is read later, so that data from either port arrives at the same age. After the last
// group has left the pipeline the pass is done.

module ev_xform_ctrl #(
    parameter int unsigned SpadReadLatency = ev_pkg::SpadReadLatency,
    parameter int unsigned SpadWriteLatency = ev_pkg::SpadWriteLatency,
    parameter int unsigned BufReadLatency = ev_pkg::SpadReadLatency,
    parameter int unsigned BufWriteLatency = ev_pkg::SpadWriteLatency,
    parameter int unsigned TwidLatency = ev_pkg::TwidLatency,
    parameter int unsigned ScaleLatency = ev_pkg::TwidLatency,
    parameter type pass_t = logic,
    parameter type pass_done_t = logic,
    parameter type group_t = logic
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic  pass_valid_i,
    output logic  pass_ready_o,
    input  pass_t pass_i,

    output logic       pass_done_valid_o,
    output pass_done_t pass_done_o,
    output logic       busy_o,

    // Current pass
    output pass_t                                              pass_o,
    output ev_xform_pkg::shape_e                               shape_o,
    output logic                 [ev_xform_pkg::StepWidth-1:0] steps_o,
    output logic                                               setup_o,

    // Group address generator
    input  logic   group_valid_i,
    input  group_t group_i,
    input  logic   group_last_i,
    output logic   group_next_o,

    // Transposer
    input  logic credit_i,
    input  logic stream_idle_i,
    output logic reserve_o,

    // Taps: a request tap fires one cycle ahead, so the registered request leaves at its age
    output logic                                 spad_read_o,
    output group_t                               spad_read_group_o,
    output logic                                 buf_read_o,
    output group_t                               buf_read_group_o,
    output logic                                 twid_o,
    output group_t                               twid_group_o,
    output logic                                 scale_o,
    output group_t                               scale_group_o,
    output logic                                 factor_o,
    output logic                                 factor_phase_o,
    output logic                                 mask_o,
    output group_t                               mask_group_o,
    output logic                                 issue_o,
    output logic   [ev_xform_pkg::StepWidth-1:0] issue_step_o,
    output logic                                 issue_phase_o,
    output logic                                 result_o,
    output group_t                               result_group_o,
    output logic                                 accum_read_o,
    output group_t                               accum_read_group_o,
    output logic                                 accum_capture_o,
    output logic                                 accum_phase_o,
    output logic                                 spad_write_o,
    output group_t                               spad_write_group_o,
    output logic                                 buf_write_o,
    output group_t                               buf_write_group_o
);

  import ev_xform_pkg::*;

  function automatic int max_int(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Ages, counted from the cycle a group leaves the address generator. Read is the slower
  // port's latency, and each port's reads leave its shift later than the group's read age.
  localparam int Read = max_int(SpadReadLatency, BufReadLatency);
  localparam int SpadShift = Read - SpadReadLatency;
  localparam int BufShift = Read - BufReadLatency;
  localparam int WriteLatency = max_int(SpadWriteLatency, BufWriteLatency);

  function automatic int frame_of(int steps);
    return (steps == 3) ? 6 : 4;
  endfunction

  // Read to write distance on one port: at least the result plus one hold cycle, and 2 modulo
  // the frame
  function automatic int write_distance(int latency, int steps);
    int earliest;
    earliest = latency + 2 * steps + 2;
    return earliest + (frame_of(steps) - (latency + 2 * steps) % frame_of(steps)) % frame_of(steps);
  endfunction

  localparam int ReadAge = read_age(Read, TwidLatency, ScaleLatency);
  localparam int TwidAge = ReadAge + Read - 1 - TwidLatency;
  localparam int ScaleAge = ReadAge + Read - 1 - ScaleLatency;
  localparam int FactorAge = ReadAge + Read - 1;
  localparam int DataAge = ReadAge + Read;

  localparam int SpadReadAge = ReadAge + SpadShift;
  localparam int BufReadAge = ReadAge + BufShift;

  function automatic int spad_write_age(int steps);
    return SpadReadAge + write_distance(SpadReadLatency, steps);
  endfunction

  function automatic int buf_write_age(int steps);
    return BufReadAge + write_distance(BufReadLatency, steps);
  endfunction

  // The buffer port is read for accumulation whole frames after its own read age, so in the
  // same frame cycles as its reads
  function automatic int accum_read_age(int steps);
    return BufReadAge + ((write_distance(BufReadLatency, steps) - 2 - BufReadLatency) /
                         frame_of(steps)) * frame_of(steps);
  endfunction

  function automatic int write_age(int steps);
    return max_int(spad_write_age(steps), buf_write_age(steps));
  endfunction

  localparam int Depth = max_int(
      max_int(write_age(0), write_age(1)), max_int(write_age(2), write_age(3))
  );
  localparam int AgeWidth = $clog2(Depth + 1);
  localparam int SettleWidth = $clog2(WriteLatency + 2);

  typedef logic [AgeWidth-1:0] age_t;

  localparam age_t SpadWriteTap[4] = '{
      age_t'(spad_write_age(0) - 1),
      age_t'(spad_write_age(1) - 1),
      age_t'(spad_write_age(2) - 1),
      age_t'(spad_write_age(3) - 1)
  };
  localparam age_t BufWriteTap[4] = '{
      age_t'(buf_write_age(0) - 1),
      age_t'(buf_write_age(1) - 1),
      age_t'(buf_write_age(2) - 1),
      age_t'(buf_write_age(3) - 1)
  };
  localparam age_t AccumReadTap[4] = '{
      age_t'(accum_read_age(0) - 1),
      age_t'(accum_read_age(1) - 1),
      age_t'(accum_read_age(2) - 1),
      age_t'(accum_read_age(3) - 1)
  };
  localparam age_t AccumCaptureTap[4] = '{
      age_t'(accum_read_age(0) + BufReadLatency),
      age_t'(accum_read_age(1) + BufReadLatency),
      age_t'(accum_read_age(2) + BufReadLatency),
      age_t'(accum_read_age(3) + BufReadLatency)
  };

  typedef enum logic [2:0] {
    StIdle,
    StSetup,
    StRun,
    StDrain,
    StSettle,
    StDone
  } state_e;

  localparam logic [2:0] FrameLastThree = 3'd5;
  localparam logic [2:0] FrameLastTwo = 3'd3;

  state_e state_q;
  logic live_q;
  pass_t pass_q;
  shape_e shape_q;
  logic [StepWidth-1:0] steps_q;
  logic [2:0] frame_q;
  logic [2:0] frame_last_q;
  logic [SettleWidth-1:0] settle_q;

  logic accept;
  logic [StepWidth-1:0] steps_next;
  logic fire;
  logic needs_credit;
  logic pipe_empty;

  logic [Depth-1:0] valid_q;
  group_t group_q[Depth];

  assign pass_ready_o = (state_q == StIdle) && live_q;
  assign accept = pass_valid_i && pass_ready_o;
  assign steps_next = steps_of(pass_i.mode, pass_i.num_layers);
  assign needs_credit = (pass_q.dst == ev_pkg::XfDstWrite) && (group_i.k == '0);
  assign fire = (state_q == StRun) && group_valid_i && (frame_q < 3'd2) && (!needs_credit || credit_i);
  assign pipe_empty = (valid_q == '0);

  // Pass register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= '0;
      shape_q <= ShapeCopy;
      steps_q <= '0;
      frame_last_q <= FrameLastTwo;
    end else if (accept) begin
      pass_q <= pass_i;
      shape_q <= shape_of(pass_i.num_layers, pass_i.first_layer);
      steps_q <= steps_next;
      frame_last_q <= (steps_next == StepWidth'(MaxSteps)) ? FrameLastThree : FrameLastTwo;
    end
  end

  // Pass sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= StIdle;
      live_q   <= 1'b0;
      frame_q  <= '0;
      settle_q <= '0;
    end else begin
      live_q  <= 1'b1;
      frame_q <= (frame_q == frame_last_q || state_q == StSetup) ? 3'd0 : frame_q + 3'd1;
      case (state_q)
        StIdle:  if (accept) state_q <= StSetup;
        StSetup: state_q <= StRun;
        StRun:   if (fire && group_last_i) state_q <= StDrain;
        StDrain: begin
          if (pipe_empty && stream_idle_i) begin
            settle_q <= SettleWidth'(WriteLatency);
            state_q  <= (WriteLatency == 0) ? StDone : StSettle;
          end
        end
        StSettle: begin
          settle_q <= settle_q - SettleWidth'(1);
          if (settle_q == SettleWidth'(1)) state_q <= StDone;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // Group context pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[Depth-2:0], fire};
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      group_q[0] <= group_i;
      group_q[0].phase <= frame_q[0];
    end
    for (int age = 1; age < Depth; age++) begin
      if (valid_q[age-1]) group_q[age] <= group_q[age-1];
    end
  end

  // Taps
  always_comb begin
    spad_read_o = valid_q[SpadReadAge-1];
    spad_read_group_o = group_q[SpadReadAge-1];
    buf_read_o = valid_q[BufReadAge-1];
    buf_read_group_o = group_q[BufReadAge-1];
    twid_o = valid_q[TwidAge-1];
    twid_group_o = group_q[TwidAge-1];
    scale_o = valid_q[ScaleAge-1];
    scale_group_o = group_q[ScaleAge-1];
    factor_o = valid_q[FactorAge];
    factor_phase_o = group_q[FactorAge].phase;
    mask_o = valid_q[DataAge-1];
    mask_group_o = group_q[DataAge-1];

    result_o = 1'b0;
    result_group_o = group_q[DataAge];
    for (int steps = 0; steps <= MaxSteps; steps++) begin
      if (steps_q == StepWidth'(steps)) begin
        result_o = valid_q[DataAge+2*steps];
        result_group_o = group_q[DataAge+2*steps];
      end
    end

    accum_read_o = valid_q[AccumReadTap[steps_q]];
    accum_read_group_o = group_q[AccumReadTap[steps_q]];
    accum_capture_o = valid_q[AccumCaptureTap[steps_q]];
    accum_phase_o = group_q[AccumCaptureTap[steps_q]].phase;
    spad_write_o = valid_q[SpadWriteTap[steps_q]];
    spad_write_group_o = group_q[SpadWriteTap[steps_q]];
    buf_write_o = valid_q[BufWriteTap[steps_q]];
    buf_write_group_o = group_q[BufWriteTap[steps_q]];
  end

  // Lane steps, decided a cycle ahead so that the routing network selects from flops
  logic issue_next;
  logic [StepWidth-1:0] issue_step_next;
  logic issue_phase_next;
  logic issue_q;
  logic [StepWidth-1:0] issue_step_q;
  logic issue_phase_q;

  always_comb begin
    issue_next = 1'b0;
    issue_step_next = '0;
    issue_phase_next = 1'b0;
    for (int step = 0; step < MaxSteps; step++) begin
      if (StepWidth'(step) < steps_q && valid_q[DataAge+2*step-1]) begin
        issue_next = 1'b1;
        issue_step_next = StepWidth'(step);
        issue_phase_next = group_q[DataAge+2*step-1].phase;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
      issue_step_q <= '0;
      issue_phase_q <= 1'b0;
    end else begin
      issue_q <= issue_next;
      if (issue_next) begin
        issue_step_q  <= issue_step_next;
        issue_phase_q <= issue_phase_next;
      end
    end
  end

  assign issue_o = issue_q;
  assign issue_step_o = issue_step_q;
  assign issue_phase_o = issue_phase_q;

  // Outputs
  assign pass_o = pass_q;
  assign shape_o = shape_q;
  assign steps_o = steps_q;
  assign setup_o = (state_q == StSetup);
  assign group_next_o = fire;
  assign reserve_o = fire && needs_credit;
  assign pass_done_valid_o = (state_q == StDone);
  assign busy_o = (state_q != StIdle);

  always_comb begin
    pass_done_o = '0;
    pass_done_o.tag = pass_q.tag;
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid_i && !pass_ready_o |=> pass_valid_i && $stable(
      pass_i
  ))
  else $error("ev_xform_ctrl: pass withdrawn or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> frame_q < 3'd2)
  else $error("ev_xform_ctrl: group started outside the first two frame cycles");
  assert property (@(posedge clk_i) disable iff (!rst_ni) issuing_count() <= 1)
  else $error("ev_xform_ctrl: two lane steps in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o == (issuing_count() == 1))
  else $error("ev_xform_ctrl: registered lane step out of line with the pipeline");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_done_valid_o |-> pipe_empty)
  else $error("ev_xform_ctrl: pass done with groups in flight");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_done_valid_o |=> !pass_done_valid_o)
  else $error("ev_xform_ctrl: pass done longer than one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == StIdle) |-> pipe_empty)
  else $error("ev_xform_ctrl: idle with groups in flight");

  function automatic int issuing_count();
    int count;
    count = 0;
    for (int step = 0; step < MaxSteps; step++) begin
      if (StepWidth'(step) < steps_q && valid_q[DataAge+2*step]) count++;
    end
    return count;
  endfunction
`endif

  if (Depth < DataAge + 2 * MaxSteps + 1) begin : g_depth_check
    $error("ev_xform_ctrl: context pipeline shorter than the lane steps");
  end

endmodule
