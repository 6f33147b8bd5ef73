// AXI ID allocation and context table of a DMA unit.
// A burst takes the lowest free ID when it enters its unit's address stage (the AW
// register of ev_wdma, the AR queue of ev_rdma), and its context is written in the same
// cycle. The ID stays busy until the response path frees it, and the context of any ID
// can be read at any time.

module ev_id_ctx #(
    parameter int unsigned NumIds = 64,
    parameter int unsigned IdWidth = 6,
    parameter type ctx_t = logic,
    localparam int unsigned IdIndexWidth = (NumIds > 1) ? $clog2(NumIds) : 1
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Allocation: alloc_id_o is valid while any_free_o is high
    output logic               any_free_o,
    output logic [IdWidth-1:0] alloc_id_o,
    input  logic               alloc_i,
    input  ctx_t               alloc_ctx_i,

    // Release
    input logic               free_valid_i,
    input logic [IdWidth-1:0] free_id_i,

    // Context lookup. IDs at and above NumIds are never issued, so their upper
    // bits go unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [IdWidth-1:0] rd_id_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ctx_t               rd_ctx_o,

    output logic [NumIds-1:0] busy_o
);

  logic [ NumIds-1:0] busy_q;
  ctx_t [ NumIds-1:0] ctx_q;
  logic [IdWidth-1:0] lowest_free;

  // Lowest free ID
  always_comb begin
    lowest_free = '0;
    for (int id = NumIds - 1; id >= 0; id--) begin
      if (!busy_q[id]) lowest_free = IdWidth'(id);
    end
  end

  assign any_free_o = (busy_q != '1);
  assign alloc_id_o = lowest_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      ctx_q  <= '0;
    end else begin
      for (int unsigned id = 0; id < NumIds; id++) begin
        if (alloc_i && alloc_id_o == IdWidth'(id)) begin
          busy_q[id] <= 1'b1;
          ctx_q[id]  <= alloc_ctx_i;
        end else if (free_valid_i && free_id_i == IdWidth'(id)) begin
          busy_q[id] <= 1'b0;
        end
      end
    end
  end

  assign rd_ctx_o = ctx_q[IdIndexWidth'(rd_id_i)];
  assign busy_o   = busy_q;

  // Assertions
`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (NumIds > (1 << IdWidth)) begin : g_id_count_check
    $error("ev_id_ctx: more IDs than the ID width can name");
  end

  alloc_free_a : assert property (alloc_i |-> any_free_o && !busy_q[IdIndexWidth'(alloc_id_o)]);
  free_busy_a : assert property (free_valid_i
      |-> 32'(free_id_i) < NumIds && busy_q[IdIndexWidth'(free_id_i)]);
  // verilog_format: on
`endif

endmodule
