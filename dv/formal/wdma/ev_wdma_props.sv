// No write of a job after ev_wdma has acknowledged its stop, and one answer per
// completion record, only after the record's own write, with the record's bytes, has
// had its response

module ev_wdma_props #(
    parameter int unsigned IdWidth = ev_pkg::AxiIdWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input logic job_start_i,
    input logic job_stop_i,
    input logic idle_o,
    input logic write_valid_i,
    input logic write_ready_o,
    input logic write_status_i,

    input logic                                     cpl_req_valid_i,
    input logic                                     cpl_req_ready_o,
    input logic         [ev_pkg::HostAddrWidth-1:0] cpl_addr_i,
    input ev_pkg::cpl_t                             cpl_record_i,
    input logic                                     cpl_rsp_valid_o,
    input logic                                     cpl_rsp_ready_i,

    input logic                             aw_valid_o,
    input logic                             aw_ready_i,
    input logic [              IdWidth-1:0] aw_id_o,
    input logic [ev_pkg::HostAddrWidth-1:0] aw_addr_o,
    input logic                             w_valid_o,
    input logic                             w_ready_i,
    input logic [ ev_pkg::AxiDataWidth-1:0] w_data_o,
    input logic [ ev_pkg::AxiStrbWidth-1:0] w_strb_o,
    input logic                             w_last_o,
    input logic                             b_valid_i,
    input logic                             b_ready_o,
    input logic [              IdWidth-1:0] b_id_i
);

  localparam int unsigned Ids = 1 << IdWidth;
  localparam int unsigned LineShift = $clog2(ev_pkg::AxiBeatBytes);

  // The stop is acknowledged by the first idle cycle after it, which is when ev_seq
  // leaves its drain and ends the job. A status-array command after the stop ends the
  // stopped job's watch, since its writes are allowed.
  logic           stopped_q;
  logic           acked_q;
  logic           ack;
  logic [    2:0] aw_budget_q;
  logic [    2:0] w_budget_q;
  logic [Ids-1:0] ids_out_q;
  logic           record_take;
  logic           aw_fire;
  logic           w_fire;
  logic           b_fire;

  logic           status_take;

  assign status_take = stopped_q && write_valid_i && write_ready_o && write_status_i;
  assign ack = stopped_q && !acked_q && !job_stop_i && !job_start_i && !status_take && idle_o;
  assign record_take = cpl_req_valid_i && cpl_req_ready_o;
  assign aw_fire = aw_valid_o && aw_ready_i;
  assign w_fire = w_valid_o && w_ready_i;
  assign b_fire = b_valid_i && b_ready_o;

  // Completion records written after the acknowledgement, one line and one beat each
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
      acked_q <= 1'b0;
      aw_budget_q <= '0;
      w_budget_q <= '0;
      ids_out_q <= '0;
    end else begin
      if (job_start_i || status_take) begin
        stopped_q <= 1'b0;
        acked_q   <= 1'b0;
      end else begin
        if (job_stop_i) stopped_q <= 1'b1;
        if (ack) acked_q <= 1'b1;
      end
      if (!(acked_q || ack)) begin
        aw_budget_q <= '0;
        w_budget_q  <= '0;
      end else begin
        aw_budget_q <= aw_budget_q + 3'(record_take) - 3'(aw_fire && aw_budget_q != '0);
        w_budget_q  <= w_budget_q + 3'(record_take) - 3'(w_fire && w_budget_q != '0);
      end
      for (int unsigned id = 0; id < Ids; id++) begin
        if (aw_fire && 32'(aw_id_o) == id) ids_out_q[id] <= 1'b1;
        else if (b_fire && 32'(b_id_i) == id) ids_out_q[id] <= 1'b0;
      end
    end
  end

  // Completion record from its handshake until its answer: the first AW to its line,
  // its one W beat and the B of that AW
  localparam int unsigned RecordBits = $bits(ev_pkg::cpl_t);
  localparam int unsigned RecordBytes = RecordBits / 8;
  localparam int unsigned BurstCountWidth = IdWidth + 2;

  logic                                             record_open_q;
  logic                                             record_after_ack_q;
  logic         [ev_pkg::HostAddrWidth-1:LineShift] record_line_q;
  logic         [                    LineShift-1:0] record_offset_q;
  ev_pkg::cpl_t                                     record_data_q;
  logic                                             record_aw_q;
  logic         [                      IdWidth-1:0] record_id_q;
  logic         [              BurstCountWidth-1:0] record_first_q;
  logic                                             record_w_q;
  logic                                             record_b_q;
  logic                                             record_aw;
  logic                                             record_aw_presented;

  assign record_aw_presented = record_open_q && !record_aw_q && aw_valid_o &&
      aw_addr_o[ev_pkg::HostAddrWidth-1:LineShift] == record_line_q;
  assign record_aw = record_aw_presented && aw_ready_i;

  // Bursts send their W beats in AW order, and a burst may send them while its AW waits
  // on the port. A beat is the first of the record's burst when every burst of an
  // earlier AW has sent its last beat.
  logic [BurstCountWidth-1:0] aw_bursts_q;
  logic [BurstCountWidth-1:0] w_bursts_q;
  logic                       record_w;

  assign record_w = w_fire && record_open_q && !record_w_q &&
      (record_aw_q ? w_bursts_q == record_first_q :
                     record_aw_presented && w_bursts_q == aw_bursts_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_bursts_q <= '0;
      w_bursts_q  <= '0;
    end else begin
      if (aw_fire) aw_bursts_q <= aw_bursts_q + 1'b1;
      if (w_fire && w_last_o) w_bursts_q <= w_bursts_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_open_q <= 1'b0;
      record_after_ack_q <= 1'b0;
      record_line_q <= '0;
      record_offset_q <= '0;
      record_data_q <= '0;
      record_aw_q <= 1'b0;
      record_id_q <= '0;
      record_first_q <= '0;
      record_w_q <= 1'b0;
      record_b_q <= 1'b0;
    end else if (record_take) begin
      record_open_q <= 1'b1;
      record_after_ack_q <= acked_q || ack;
      record_line_q <= cpl_addr_i[ev_pkg::HostAddrWidth-1:LineShift];
      record_offset_q <= cpl_addr_i[LineShift-1:0];
      record_data_q <= cpl_record_i;
      record_aw_q <= 1'b0;
      record_w_q <= 1'b0;
      record_b_q <= 1'b0;
    end else begin
      if (cpl_rsp_valid_o && cpl_rsp_ready_i) record_open_q <= 1'b0;
      if (record_aw) begin
        record_aw_q <= 1'b1;
        record_id_q <= aw_id_o;
        record_first_q <= aw_bursts_q;
      end
      if (record_w) record_w_q <= 1'b1;
      if (record_aw_q && b_fire && b_id_i == record_id_q) record_b_q <= 1'b1;
    end
  end

  // Neighbours: after its stop ev_seq sends only a status-array command until the next
  // job, ev_csr places records on 16-byte boundaries, and the memory answers each write
  // once and, for the record's write, only after its W beat
  logic commands_before_stop;
  logic record_aligned;
  logic b_expected;
  logic record_b_after_w;

  assign commands_before_stop = !(write_valid_i && stopped_q && !write_status_i);
  assign record_aligned = !cpl_req_valid_i || cpl_addr_i[3:0] == '0;
  assign b_expected = !b_valid_i || ids_out_q[b_id_i];
  assign record_b_after_w = !(b_valid_i && record_aw_q && !record_b_q && !record_w_q &&
                              b_id_i == record_id_q);

  // After the acknowledgement every AW and W belongs to a completion record
  logic no_aw_after_ack;
  logic no_w_after_ack;

  assign no_aw_after_ack = !(acked_q && aw_valid_o && aw_budget_q == '0);
  assign no_w_after_ack  = !(acked_q && w_valid_o && w_budget_q == '0);

  // A completion answer belongs to a record that is open and whose write has been answered
  logic record_answered;

  assign record_answered = !cpl_rsp_valid_o || (record_open_q && record_w_q && record_b_q);

  // The record's beat carries its 16 bytes at its offset in the line, and nothing else.
  // Records are aligned (record_aligned), so the offset is picked from four places.
  localparam int unsigned RecordPlaces = ev_pkg::AxiBeatBytes / RecordBytes;
  localparam int unsigned PlaceWidth = $clog2(RecordPlaces);

  logic [PlaceWidth-1:0] record_place;
  logic [RecordPlaces-1:0][RecordBits-1:0] w_places;
  logic [RecordPlaces-1:0][RecordBytes-1:0] strb_places;
  logic record_data;

  assign record_place = record_offset_q[LineShift-1-:PlaceWidth];
  assign w_places = w_data_o;
  assign strb_places = w_strb_o;
  always_comb begin
    record_data = !record_w || (w_places[record_place] == record_data_q &&
                                strb_places[record_place] == '1 && w_last_o);
    for (int unsigned place = 0; place < RecordPlaces; place++) begin
      if (record_w && place != 32'(record_place) && strb_places[place] != '0) record_data = 1'b0;
    end
  end

  // Every record taken is answered: none is taken while one is open, the unit is not idle
  // while a record waits for its B, and the answer follows the B
  logic record_single;
  logic record_held;
  logic record_answer;

  assign record_single = !(record_take && record_open_q);
  assign record_held   = !(record_open_q && !record_b_q && idle_o);
  assign record_answer = !(record_open_q && record_b_q) || cpl_rsp_valid_o;

  // verilog_format: off
`ifdef FORMAL
  logic [1:0] formal_cycle = '0;
  always_ff @(posedge clk_i) if (formal_cycle != '1) formal_cycle <= formal_cycle + 1'b1;
  always_comb begin
    if (formal_cycle < 2'd2) assume (!rst_ni);
    else assume (rst_ni);
  end

  // Writes in flight at the stop, for the cover
  logic formal_busy_stop_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) formal_busy_stop_q <= 1'b0;
    else if (job_start_i) formal_busy_stop_q <= 1'b0;
    else if (job_stop_i && |ids_out_q) formal_busy_stop_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      commands_before_stop_m : assume (commands_before_stop);
      record_aligned_m : assume (record_aligned);
      b_expected_m : assume (b_expected);
      record_b_after_w_m : assume (record_b_after_w);

      no_aw_after_ack_a : assert (no_aw_after_ack);
      no_w_after_ack_a : assert (no_w_after_ack);
      record_answered_a : assert (record_answered);
      record_data_a : assert (record_data);
      record_single_a : assert (record_single);
      record_held_a : assert (record_held);
      record_answer_a : assert (record_answer);

      ack_after_writes_c : cover (ack && formal_busy_stop_q);
      record_after_ack_c : cover (acked_q && aw_fire);
      record_answer_c : cover (cpl_rsp_valid_o && cpl_rsp_ready_i && acked_q && record_after_ack_q);
    end
  end
`else
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  commands_before_stop_a : assert property (commands_before_stop);
  record_aligned_a : assert property (record_aligned);
  b_expected_a : assert property (b_expected);
  record_b_after_w_a : assert property (record_b_after_w);

  no_aw_after_ack_a : assert property (no_aw_after_ack);
  no_w_after_ack_a : assert property (no_w_after_ack);
  record_answered_a : assert property (record_answered);
  record_data_a : assert property (record_data);
  record_single_a : assert property (record_single);
  record_held_a : assert property (record_held);
  record_answer_a : assert property (record_answer);
`endif
  // verilog_format: on

endmodule
