// Read return path of ev_rdma.
// Beats wait in a two-entry FIFO. The FIFO head's ID goes to ev_rdma_issue, which
// returns the context a cycle later, when the beat sits in the lookup register. The
// lookup stage sends each beat on by destination: descriptor response, pointer writer
// or realigner. Beats of a cancelled or failed command, and beats with an error
// response, are dropped here. The last beat of a burst frees its ID. Every output
// comes from a register, so no path runs from an input of this unit to an output.
module ev_rdma_ret #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type slot_t = logic,
    parameter type ctx_t = logic,
    parameter type desc_fetch_req_t = logic,
    parameter type desc_fetch_rsp_t = logic,
    parameter type ptr_beat_t = logic,
    parameter type data_beat_t = logic,
    localparam int unsigned NumIds = Cfg.max_reads,
    localparam int unsigned IdWidth = ev_pkg::AxiIdWidth,
    localparam int unsigned SlotWidth = ev_rdma_pkg::SlotWidth,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned ColWidth = $clog2(Cfg.half_symbols),
    localparam int unsigned SymShift = $clog2(Cfg.sym_width / 8),
    localparam int unsigned LenWidth = ((ColWidth + SymShift) > (Cfg.lg_n_max + 3) ?
                                        (ColWidth + SymShift) : (Cfg.lg_n_max + 3)) + 1,
    localparam int unsigned BeatIdxWidth = LenWidth - ev_rdma_pkg::LineOffsetWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // R channel
    input  logic           r_valid_i,
    input  ev_pkg::axi_r_t r_i,
    output logic           r_ready_o,

    input slot_t [ev_rdma_pkg::CmdSlots-1:0] slots_i,

    // ID context lookup and release
    output logic [IdWidth-1:0] ctx_rd_id_o,
    input  ctx_t               ctx_rd_i,
    output logic               free_valid_o,
    output logic [IdWidth-1:0] free_id_o,

    // Descriptor response, which does not return the request address
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_fetch_req_t desc_info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            desc_rsp_valid_o,
    input  logic            desc_rsp_ready_i,
    output desc_fetch_rsp_t desc_rsp_o,
    output logic            desc_returned_o,
    output logic            desc_done_o,

    // Pointer-list beats
    output logic      ptr_valid_o,
    input  logic      ptr_ready_i,
    output ptr_beat_t ptr_o,

    // Data beats toward the realigner
    output logic       data_valid_o,
    input  logic       data_ready_i,
    output data_beat_t data_o,

    // A dropped last beat ends its burst here
    output logic                 dec_valid_o,
    output logic [SlotWidth-1:0] dec_slot_o,

    // Error response on a load
    output logic                 err_valid_o,
    output logic [SlotWidth-1:0] err_slot_o,
    output logic [ RowWidth-1:0] err_row_o,
    output logic                 err_pointers_o,

    output logic busy_o
);
  import ev_rdma_pkg::*;

  localparam int unsigned BeatCountWidth = $clog2(ev_pkg::AxiPageBytes / ev_pkg::AxiBeatBytes);

  logic active_q;
  logic fifo_in_ready;
  logic head_valid;
  ev_pkg::axi_r_t head;
  logic take;

  logic look_valid_q;
  logic look_fresh_q;
  ev_pkg::axi_r_t look_q;
  ctx_t look_ctx_q;
  logic [BeatCountWidth-1:0] count_q[NumIds];
  logic [BeatIdxWidth-1:0] beat;
  ctx_t ctx;
  logic beat_error;
  logic dead;
  logic to_desc;
  logic to_ptr;
  logic to_data;
  logic go;
  logic pop;

  logic desc_rsp_valid_q;
  desc_fetch_rsp_t desc_rsp_q;
  logic ptr_valid_q;
  ptr_beat_t ptr_q;
  logic data_valid_q;
  data_beat_t data_q;

  logic free_valid_q;
  logic [IdWidth-1:0] free_id_q;
  logic dec_valid_q;
  logic err_valid_q;
  logic [SlotWidth-1:0] event_slot_q;
  logic [RowWidth-1:0] err_row_q;
  logic err_pointers_q;
  logic desc_returned_q;
  logic desc_done_q;

  // Reset release, as in ev_rdma
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  assign r_ready_o = active_q && fifo_in_ready;

  ev_fifo #(
      .Depth (RetDepth),
      .data_t(ev_pkg::axi_r_t)
  ) u_r_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (r_valid_i && active_q),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (r_i),
      .out_valid_o(head_valid),
      .out_ready_i(take),
      .out_data_o (head)
  );

  // Context read: issued for the FIFO head, used in the next cycle
  assign ctx_rd_id_o = head.id;
  assign take = head_valid && (!look_valid_q || pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
      look_fresh_q <= 1'b0;
      look_q <= '0;
      look_ctx_q <= '0;
    end else begin
      look_fresh_q <= take;
      if (look_fresh_q) look_ctx_q <= ctx_rd_i;
      if (take) begin
        look_valid_q <= 1'b1;
        look_q <= head;
      end else if (pop) begin
        look_valid_q <= 1'b0;
      end
    end
  end

  // Lookup
  assign ctx = look_fresh_q ? ctx_rd_i : look_ctx_q;
  assign beat = ctx.first_beat + BeatIdxWidth'(count_q[look_q.id]);
  assign beat_error = look_q.resp[1];
  assign dead = slots_i[ctx.slot].dead || beat_error;
  assign to_desc = (ctx.dest == DestDesc);
  assign to_ptr = (ctx.dest == DestPtr) && !dead;
  assign to_data = (ctx.dest == DestData) && !dead;

  always_comb begin
    go = 1'b1;
    if (to_desc) go = !desc_rsp_valid_q;
    else if (to_ptr) go = !ptr_valid_q || ptr_ready_i;
    else if (to_data) go = !data_valid_q || data_ready_i;
  end
  assign pop = look_valid_q && go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned id = 0; id < NumIds; id++) count_q[id] <= '0;
    end else if (pop) begin
      count_q[look_q.id] <= look_q.last ? '0 : count_q[look_q.id] + BeatCountWidth'(1);
    end
  end

  // ID release, burst end and error, a cycle after the lookup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_id_q <= '0;
      dec_valid_q <= 1'b0;
      err_valid_q <= 1'b0;
      event_slot_q <= '0;
      err_row_q <= '0;
      err_pointers_q <= 1'b0;
      desc_returned_q <= 1'b0;
      desc_done_q <= 1'b0;
    end else begin
      free_valid_q <= pop && look_q.last;
      free_id_q <= look_q.id;
      dec_valid_q <= pop && look_q.last && !to_desc && dead;
      err_valid_q <= pop && beat_error && !to_desc;
      event_slot_q <= ctx.slot;
      err_row_q <= ctx.row;
      err_pointers_q <= (ctx.dest == DestPtr);
      desc_returned_q <= pop && to_desc;
      desc_done_q <= desc_rsp_valid_q && desc_rsp_ready_i;
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_id_o = free_id_q;
  assign dec_valid_o = dec_valid_q;
  assign dec_slot_o = event_slot_q;
  assign err_valid_o = err_valid_q;
  assign err_slot_o = event_slot_q;
  assign err_row_o = err_row_q;
  assign err_pointers_o = err_pointers_q;

  // Descriptor response register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_rsp_valid_q <= 1'b0;
      desc_rsp_q <= '0;
    end else if (pop && to_desc) begin
      desc_rsp_valid_q <= 1'b1;
      desc_rsp_q.queue <= desc_info_i.queue;
      desc_rsp_q.ring_index <= desc_info_i.ring_index;
      desc_rsp_q.desc <= look_q.data;
      desc_rsp_q.error <= beat_error;
    end else if (desc_rsp_ready_i) begin
      desc_rsp_valid_q <= 1'b0;
    end
  end

  assign desc_rsp_valid_o = desc_rsp_valid_q;
  assign desc_rsp_o = desc_rsp_q;
  assign desc_returned_o = desc_returned_q;
  assign desc_done_o = desc_done_q;

  // Pointer and data registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_valid_q <= 1'b0;
      ptr_q <= '0;
      data_valid_q <= 1'b0;
      data_q <= '0;
    end else begin
      if (pop && to_ptr) begin
        ptr_valid_q  <= 1'b1;
        ptr_q.data   <= look_q.data;
        ptr_q.beat   <= beat;
        ptr_q.offset <= PtrOffsetWidth'(ctx.offset);
        ptr_q.slot   <= ctx.slot;
        ptr_q.last   <= look_q.last;
      end else if (ptr_ready_i) begin
        ptr_valid_q <= 1'b0;
      end
      if (pop && to_data) begin
        data_valid_q <= 1'b1;
        data_q.data <= look_q.data;
        data_q.beat <= beat;
        data_q.offset <= ctx.offset;
        data_q.row <= ctx.row;
        data_q.slot <= ctx.slot;
        data_q.last <= look_q.last;
      end else if (data_ready_i) begin
        data_valid_q <= 1'b0;
      end
    end
  end

  assign ptr_valid_o = ptr_valid_q;
  assign ptr_o = ptr_q;
  assign data_valid_o = data_valid_q;
  assign data_o = data_q;

  // The events of the last lookup count as busy until they have been sent
  assign busy_o = head_valid || look_valid_q || ptr_valid_q || data_valid_q || free_valid_q ||
      dec_valid_q || err_valid_q || desc_returned_q;

  // Assertions
  a_desc_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_rsp_valid_o && !desc_rsp_ready_i |=> desc_rsp_valid_o && $stable(
      desc_rsp_o
  ))
  else $error("ev_rdma_ret: descriptor response changed before it was accepted");

  a_ptr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptr_valid_o && !ptr_ready_i |=> ptr_valid_o && $stable(
      ptr_o
  ))
  else $error("ev_rdma_ret: pointer beat changed before it was accepted");

  a_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_valid_o && !data_ready_i |=> data_valid_o && $stable(
      data_o
  ))
  else $error("ev_rdma_ret: data beat changed before it was accepted");

  a_r_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i && r_ready_o |-> fifo_in_ready)
  else $error("ev_rdma_ret: R FIFO overflow");

  a_desc_single_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop && to_desc |-> look_q.last)
  else $error("ev_rdma_ret: descriptor read returned more than one beat");

  a_beat_count_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && !look_q.last |-> count_q[look_q.id] != '1)
  else $error("ev_rdma_ret: burst longer than a 4 KiB page");

`ifndef SYNTHESIS
  // ID of the context in ctx_rd_i and in look_ctx_q
  // ev_rdma_issue answers a context read in the next cycle, so ctx_rd_i belongs to the ID
  // asked for one cycle earlier.
  logic [IdWidth-1:0] ctx_rd_id_q;
  logic [IdWidth-1:0] look_ctx_id_q;
  logic [IdWidth-1:0] ctx_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_rd_id_q   <= '0;
      look_ctx_id_q <= '0;
    end else begin
      ctx_rd_id_q <= ctx_rd_id_o;
      if (look_fresh_q) look_ctx_id_q <= ctx_rd_id_q;
    end
  end

  assign ctx_id = look_fresh_q ? ctx_rd_id_q : look_ctx_id_q;

  a_ctx_for_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) look_valid_q |-> ctx_id == look_q.id)
  else $error("ev_rdma_ret: beat in the lookup register with the context of another ID");
`endif
endmodule
