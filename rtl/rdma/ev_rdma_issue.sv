// AR issue of ev_rdma: a two-entry AR queue and the ID context table (ev_id_ctx).
// A burst takes the lowest free ID when it enters the queue, and its context is
// written in the same cycle. The ID stays busy until the return path has seen its
// last beat. Descriptor fetches go ahead of the splitter. The queue accepts on its own
// fill level, so nothing that goes back to ev_csr or the splitter waits on AR ready,
// and the context of a returning beat is read into a register.
module ev_rdma_issue #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type desc_fetch_req_t = logic,
    parameter type ar_item_t = logic,
    parameter type ctx_t = logic,
    localparam int unsigned NumIds = Cfg.max_reads,
    localparam int unsigned IdWidth = ev_pkg::AxiIdWidth,
    localparam int unsigned IdIndexWidth = $clog2(NumIds),
    localparam int unsigned SlotWidth = ev_rdma_pkg::SlotWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    // Descriptor fetch
    input  logic            desc_req_valid_i,
    output logic            desc_req_ready_o,
    input  desc_fetch_req_t desc_req_i,
    output desc_fetch_req_t desc_info_o,
    input  logic            desc_returned_i,
    input  logic            desc_done_i,
    output logic            desc_outstanding_o,

    // Bursts from the splitter
    input  logic     ar_valid_i,
    output logic     ar_ready_o,
    input  ar_item_t ar_i,

    // AR channel
    output logic            ar_valid_o,
    output ev_pkg::axi_ax_t ar_o,
    input  logic            ar_ready_i,

    // Context of a returning beat's ID, and the ID's release
    input  logic [IdWidth-1:0] ctx_rd_id_i,
    output ctx_t               ctx_rd_o,
    input  logic               free_valid_i,
    input  logic [IdWidth-1:0] free_id_i,

    // One more burst outstanding for a command slot
    output logic                 inc_valid_o,
    output logic [SlotWidth-1:0] inc_slot_o,

    output logic [NumIds-1:0] ids_busy_o,
    output logic              busy_o
);
  import ev_rdma_pkg::*;

  typedef enum logic [1:0] {
    DescIdle,
    DescWait,
    DescResponse
  } desc_state_e;

  desc_state_e desc_state_q;
  desc_fetch_req_t desc_info_q;

  logic [NumIds-1:0] busy_q;
  logic ar_in_ready;
  ev_pkg::axi_ax_t ar_d;
  ctx_t ctx_rd;
  ctx_t ctx_rd_q;

  logic any_free;
  logic [IdWidth-1:0] alloc_id;
  logic slot_free;
  logic desc_go;
  logic load;
  ctx_t load_ctx;

  assign slot_free = active_i && ar_in_ready && any_free;

  assign desc_go = desc_req_valid_i && (desc_state_q == DescIdle);
  assign desc_req_ready_o = slot_free && (desc_state_q == DescIdle);
  assign ar_ready_o = slot_free && !desc_go;
  assign load = slot_free && (desc_go || ar_valid_i);

  always_comb begin
    load_ctx = ar_i.ctx;
    if (desc_go) begin
      load_ctx = '0;
      load_ctx.dest = DestDesc;
    end
  end

  // AR queue
  always_comb begin
    ar_d = '0;
    ar_d.id = alloc_id;
    ar_d.addr = desc_go ? desc_req_i.addr : ar_i.addr;
    ar_d.len = desc_go ? '0 : ar_i.len;
    ar_d.size = ev_pkg::AxiSize64B;
    ar_d.burst = ev_pkg::AxiBurstIncr;
    ar_d.cache = AxiCache;
    ar_d.prot = AxiProt;
  end

  ev_fifo #(
      .Depth (2),
      .data_t(ev_pkg::axi_ax_t)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (load),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_d),
      .out_valid_o(ar_valid_o),
      .out_ready_i(ar_ready_i),
      .out_data_o (ar_o)
  );

  // ID contexts
  ev_id_ctx #(
      .NumIds (NumIds),
      .IdWidth(IdWidth),
      .ctx_t  (ctx_t)
  ) u_id_ctx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .any_free_o  (any_free),
      .alloc_id_o  (alloc_id),
      .alloc_i     (load),
      .alloc_ctx_i (load_ctx),
      .free_valid_i(free_valid_i),
      .free_id_i   (free_id_i),
      .rd_id_i     (ctx_rd_id_i),
      .rd_ctx_o    (ctx_rd),
      .busy_o      (busy_q)
  );

  // Context of the ID asked for in the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ctx_rd_q <= '0;
    else ctx_rd_q <= ctx_rd;
  end

  assign ctx_rd_o = ctx_rd_q;

  assign inc_valid_o = load && !desc_go;
  assign inc_slot_o = ar_i.ctx.slot;

  // Descriptor fetch state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_state_q <= DescIdle;
      desc_info_q  <= '0;
    end else begin
      unique case (desc_state_q)
        DescIdle: begin
          if (desc_go && load) begin
            desc_state_q <= DescWait;
            desc_info_q  <= desc_req_i;
          end
        end
        DescWait: if (desc_returned_i) desc_state_q <= DescResponse;
        DescResponse: if (desc_done_i) desc_state_q <= DescIdle;
        default: desc_state_q <= DescIdle;
      endcase
    end
  end

  assign desc_info_o = desc_info_q;
  assign desc_outstanding_o = (desc_state_q == DescWait);
  assign ids_busy_o = busy_q;
  assign busy_o = ar_valid_o || (busy_q != '0);

  // Assertions
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ))
  else $error("ev_rdma_issue: AR changed before it was accepted");

  a_ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o |-> ar_o.size == ev_pkg::AxiSize64B && ar_o.burst == ev_pkg::AxiBurstIncr &&
      ar_o.addr[5:0] == '0)
  else $error("ev_rdma_issue: AR is not an aligned full-width INCR burst");

  a_ar_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o |-> (32'(ar_o.addr[11:0]) + (32'(ar_o.len) + 1) * ev_pkg::AxiBeatBytes) <=
      ev_pkg::AxiPageBytes)
  else $error("ev_rdma_issue: AR crosses a 4 KiB boundary");

  a_alloc_free_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !busy_q[IdIndexWidth'(alloc_id)])
  else $error("ev_rdma_issue: busy ID allocated");

  a_desc_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_req_valid_i && desc_req_ready_o |-> desc_req_i.addr[5:0] == '0)
  else $error("ev_rdma_issue: descriptor address not 64-byte aligned");

  a_desc_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_req_valid_i && !desc_req_ready_o |=> desc_req_valid_i)
  else $error("ev_rdma_issue: descriptor request dropped before it was accepted");

  a_ids_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) NumIds <= (1 << IdWidth))
  else $error("ev_rdma_issue: more reads in flight than IDs");

`ifndef SYNTHESIS
  // IDs whose AR is still in the queue, head or not
  logic [NumIds-1:0] queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      if (ar_valid_o && ar_ready_i) queued_q[IdIndexWidth'(ar_o.id)] <= 1'b0;
      if (load) queued_q[IdIndexWidth'(alloc_id)] <= 1'b1;
    end
  end

  a_free_busy_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i |-> busy_q[IdIndexWidth'(free_id_i)] && !queued_q[IdIndexWidth'(free_id_i)])
  else $error("ev_rdma_issue: last beat for an ID that is not outstanding");
`endif
endmodule
