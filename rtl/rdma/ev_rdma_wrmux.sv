// Scratchpad write port of ev_rdma: round-robin between realigned data and zero
// fill into a two-entry queue whose head is offered to ev_spad.
// The queue takes on its fill level alone, so its ready depends on neither the
// scratchpad's ready nor a stop. A write whose command has turned dead is dropped
// at the head instead, unless it was already offered. After a stop the command
// slots are dead from the next cycle on, so no new write is offered after it.
module ev_rdma_wrmux #(
    parameter type wr_item_t = logic,
    parameter type spad_wr_t = logic,
    localparam int unsigned SlotWidth = ev_rdma_pkg::SlotWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Cancelled or failed command slots
    input logic [ev_rdma_pkg::CmdSlots-1:0] dead_i,

    input  logic     data_valid_i,
    output logic     data_ready_o,
    input  wr_item_t data_i,

    input  logic     zero_valid_i,
    output logic     zero_ready_o,
    input  wr_item_t zero_i,

    output logic     spad_wr_valid_o,
    input  logic     spad_wr_ready_i,
    output spad_wr_t spad_wr_o,

    // Slot bookkeeping: a zero beat counts from its load to its write
    output logic                 inc_valid_o,
    output logic [SlotWidth-1:0] inc_slot_o,
    output logic                 dec_valid_o,
    output logic [SlotWidth-1:0] dec_slot_o,
    output logic                 nonzero_valid_o,
    output logic [SlotWidth-1:0] nonzero_slot_o,

    output logic busy_o
);
  logic free;
  logic take_data;
  logic take_zero;
  logic zero_first_q;
  logic head_valid;
  wr_item_t head;
  logic offered_q;
  logic drop;
  logic handshake;

  // Arbitration. The data side is ready unless zero fill has its turn, which
  // gives the same choice as looking at its valid.
  assign data_ready_o = free && !(zero_valid_i && zero_first_q);
  assign take_data = data_ready_o && data_valid_i;
  assign take_zero = free && zero_valid_i && (zero_first_q || !data_valid_i);
  assign zero_ready_o = take_zero;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) zero_first_q <= 1'b0;
    else if (zero_valid_i && data_valid_i && free) zero_first_q <= !zero_first_q;
  end

  ev_fifo #(
      .Depth (2),
      .data_t(wr_item_t)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take_data || take_zero),
      .in_ready_o (free),
      .in_data_i  (take_zero ? zero_i : data_i),
      .out_valid_o(head_valid),
      .out_ready_i(handshake || drop),
      .out_data_o (head)
  );

  // Head: offered until taken, or dropped before it is offered
  assign spad_wr_valid_o = head_valid && (offered_q || !dead_i[head.slot]);
  assign spad_wr_o = head.wr;
  assign handshake = spad_wr_valid_o && spad_wr_ready_i;
  assign drop = head_valid && !offered_q && dead_i[head.slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) offered_q <= 1'b0;
    else offered_q <= spad_wr_valid_o && !spad_wr_ready_i;
  end

  assign inc_valid_o = take_zero;
  assign inc_slot_o = zero_i.slot;
  assign dec_valid_o = (handshake || drop) && head.dec;
  assign dec_slot_o = head.slot;
  assign nonzero_valid_o = handshake && head.nonzero;
  assign nonzero_slot_o = head.slot;

  assign busy_o = head_valid;

  // Assertions
  a_spad_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spad_wr_valid_o && !spad_wr_ready_i |=> spad_wr_valid_o && $stable(
      spad_wr_o
  ))
  else $error("ev_rdma_wrmux: scratchpad write changed before it was accepted");

  a_nonempty_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spad_wr_valid_o |-> spad_wr_o.sym_en != '0)
  else $error("ev_rdma_wrmux: write without an enabled symbol");
endmodule
