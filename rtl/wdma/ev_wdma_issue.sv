// AW issue of ev_wdma: the burst FIFO, the AW register, the ID context table
// (ev_id_ctx) and the W FIFO. A burst is started when its AW is loaded, and its W
// beats enter the FIFO from that cycle on and are always sent, even if the command is
// cancelled meanwhile. A lone beat's burst has its FIFO room reserved when the AW
// loads. A run's burst takes its AW with the first line and its other lines one by
// one as they come; the line that opens a burst of a cancelled command is dropped with
// every line that follows it up to the next burst.
module ev_wdma_issue #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type slot_t = logic,
    parameter type burst_t = logic,
    parameter type ctx_t = logic,
    localparam int unsigned NumIds = Cfg.max_writes,
    localparam int unsigned IdWidth = ev_pkg::AxiIdWidth,
    localparam int unsigned IdIndexWidth = $clog2(NumIds),
    localparam int unsigned SlotWidth = ev_wdma_pkg::SlotWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    input slot_t [ev_wdma_pkg::CmdSlots-1:0] slots_i,

    input  logic   burst_valid_i,
    output logic   burst_ready_o,
    input  burst_t burst_i,

    // AW and W channels
    output logic            aw_valid_o,
    output ev_pkg::axi_ax_t aw_o,
    input  logic            aw_ready_i,
    output logic            w_valid_o,
    output ev_pkg::axi_w_t  w_o,
    input  logic            w_ready_i,

    // Context of a B response's ID, one cycle after the B, and the ID's release
    input  logic [IdWidth-1:0] ctx_rd_id_i,
    output ctx_t               ctx_rd_o,
    input  logic               free_valid_i,
    input  logic [IdWidth-1:0] free_id_i,

    // ID of the completion record's burst while it is outstanding
    output logic               record_out_o,
    output logic [IdWidth-1:0] record_id_o,

    // A burst was started, and an item that ends its command has gone through, both
    // one cycle late
    output logic                 aw_event_valid_o,
    output ctx_t                 aw_event_o,
    output logic                 item_done_valid_o,
    output logic [SlotWidth-1:0] item_done_slot_o,

    // Busy IDs, bursts queued or open, and any other work (busy_o leaves out the IDs)
    output logic [NumIds-1:0] ids_busy_o,
    output logic              pending_o,
    output logic              busy_o
);
  import ev_wdma_pkg::*;

  localparam int unsigned Bytes = ev_pkg::AxiBeatBytes;
  localparam int unsigned LineWidth = ev_pkg::HostAddrWidth - $clog2(Bytes);
  localparam int unsigned CreditWidth = $clog2(WDepth + 1);

  typedef enum logic [1:0] {
    IssueFirst,
    IssueSecondBeat,
    IssueSecondBurst
  } issue_state_e;

  issue_state_e state_q;
  logic [AxiLenWidth-1:0] open_left_q;
  logic skip_q;
  logic [NumIds-1:0] busy_q;
  logic aw_valid_q;
  ev_pkg::axi_ax_t aw_q;
  logic [CreditWidth-1:0] credit_q;

  logic burst_valid;
  burst_t burst;
  logic any_free;
  logic [IdWidth-1:0] alloc_id;
  logic dead;
  logic both_one_burst;
  logic aw_room;
  logic load;
  logic [LineWidth-1:0] load_line;
  logic [AxiLenWidth-1:0] load_len;
  logic [CreditWidth-1:0] load_beats;
  logic finish;
  ctx_t load_ctx;
  logic free;

  logic w_push;
  ev_pkg::axi_w_t w_in;
  logic w_in_ready;
  logic w_pop;

  // Burst FIFO. Its ready is a register, and the pop below depends on the burst and on
  // the AXI readys, so the FIFO stays in this part with the logic that pops it.
  ev_fifo #(
      .Depth (BurstDepth),
      .data_t(burst_t)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (burst_valid_i),
      .in_ready_o (burst_ready_o),
      .in_data_i  (burst_i),
      .out_valid_o(burst_valid),
      .out_ready_i(finish),
      .out_data_o (burst)
  );

  assign dead = (burst.kind == ItemShard) && slots_i[burst.slot].dead;
  assign both_one_burst = burst.first_used && burst.second_used && !burst.split;
  assign aw_room = active_i && (!aw_valid_q || aw_ready_i) && any_free;

  // Burst of this cycle
  always_comb begin
    load = 1'b0;
    finish = 1'b0;
    load_line = burst.line;
    load_len = '0;
    load_beats = CreditWidth'(1);
    w_push = 1'b0;
    w_in = '0;
    w_in.data = burst.data;
    w_in.strb = burst.first_strb;
    w_in.last = 1'b1;
    if (burst_valid && burst.run) begin
      // One line of a run
      w_in.strb = burst.first_strb;
      if (burst.aw) begin
        if (dead) begin
          finish = 1'b1;
        end else begin
          load_len = burst.len;
          w_in.last = (burst.len == '0);
          load = aw_room && (credit_q != '0);
          w_push = load;
          finish = load;
        end
      end else if (skip_q) begin
        finish = 1'b1;
      end else begin
        w_in.last = (open_left_q == AxiLenWidth'(1));
        w_push = (credit_q != '0);
        finish = w_push;
      end
    end else if (burst_valid) begin
      unique case (state_q)
        IssueFirst: begin
          if (dead || (!burst.first_used && !burst.second_used)) begin
            finish = 1'b1;
          end else begin
            if (both_one_burst) begin
              load_len   = 8'd1;
              load_beats = CreditWidth'(2);
              w_in.last  = 1'b0;
            end else if (!burst.first_used) begin
              load_line = burst.line + LineWidth'(1);
              w_in.strb = burst.second_strb;
            end
            load   = aw_room && (credit_q >= load_beats);
            w_push = load;
            finish = load && !both_one_burst && !(burst.first_used && burst.second_used);
          end
        end
        IssueSecondBeat: begin
          w_in.strb = burst.second_strb;
          w_push = 1'b1;
          finish = 1'b1;
        end
        IssueSecondBurst: begin
          if (dead) begin
            finish = 1'b1;
          end else begin
            load_line = burst.line + LineWidth'(1);
            w_in.strb = burst.second_strb;
            load = aw_room && (credit_q != '0);
            w_push = load;
            finish = load;
          end
        end
        default: finish = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IssueFirst;
    end else if (finish) begin
      state_q <= IssueFirst;
    end else if (load && state_q == IssueFirst && !burst.run) begin
      state_q <= both_one_burst ? IssueSecondBeat : IssueSecondBurst;
    end
  end

  // Lines still owed to the open burst of a run, and the lines of a dropped one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_left_q <= '0;
      skip_q <= 1'b0;
    end else if (burst_valid && burst.run && finish) begin
      if (burst.aw) begin
        open_left_q <= load ? burst.len : '0;
        skip_q <= !load;
      end else if (!skip_q) begin
        open_left_q <= open_left_q - AxiLenWidth'(1);
      end
    end
  end

  always_comb begin
    load_ctx = '0;
    load_ctx.slot = burst.slot;
    load_ctx.list_index = burst.list_index;
    load_ctx.kind = burst.kind;
  end

  // AW register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
    end else if (load) begin
      aw_valid_q <= 1'b1;
      aw_q.id <= alloc_id;
      aw_q.addr <= {load_line, $clog2(Bytes)'(0)};
      aw_q.len <= load_len;
      aw_q.size <= ev_pkg::AxiSize64B;
      aw_q.burst <= ev_pkg::AxiBurstIncr;
      aw_q.lock <= 1'b0;
      aw_q.cache <= AxiCache;
      aw_q.prot <= AxiProt;
      aw_q.qos <= '0;
      aw_q.region <= '0;
    end else if (aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;

  // Events towards the slot table. They are registered, as is the context read below,
  // because the layout cuts a part at this module's ports and a path from one port to
  // another with no flop has no share of the cycle there.
  logic aw_event_valid_q;
  ctx_t aw_event_q;
  logic item_done_valid_q;
  logic [SlotWidth-1:0] item_done_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_event_valid_q <= 1'b0;
      aw_event_q <= '0;
      item_done_valid_q <= 1'b0;
      item_done_slot_q <= '0;
    end else begin
      aw_event_valid_q <= load;
      aw_event_q <= load_ctx;
      item_done_valid_q <= finish && burst.last;
      item_done_slot_q <= burst.slot;
    end
  end

  assign aw_event_valid_o = aw_event_valid_q;
  assign aw_event_o = aw_event_q;
  assign item_done_valid_o = item_done_valid_q;
  assign item_done_slot_o = item_done_slot_q;

  // ID contexts
  ctx_t ctx_rd;

  assign free = free_valid_i && active_i;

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
      .free_valid_i(free),
      .free_id_i   (free_id_i),
      .rd_id_i     (ctx_rd_id_i),
      .rd_ctx_o    (ctx_rd),
      .busy_o      (busy_q)
  );

  // The context is read in the cycle of the B, before the ID can be given out again
  ctx_t ctx_rd_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ctx_rd_q <= '0;
    else ctx_rd_q <= ctx_rd;
  end

  assign ctx_rd_o   = ctx_rd_q;
  assign ids_busy_o = busy_q;

  // Completion record's ID
  logic record_out_q;
  logic [IdWidth-1:0] record_id_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_out_q <= 1'b0;
      record_id_q  <= '0;
    end else if (load && burst.kind == ItemRecord) begin
      record_out_q <= 1'b1;
      record_id_q  <= alloc_id;
    end else if (free && free_id_i == record_id_q) begin
      record_out_q <= 1'b0;
    end
  end

  assign record_out_o = record_out_q;
  assign record_id_o  = record_id_q;

  // W FIFO with room reserved per burst
  ev_fifo #(
      .Depth (WDepth),
      .data_t(ev_pkg::axi_w_t)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_push),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_in),
      .out_valid_o(w_valid_o),
      .out_ready_i(w_ready_i),
      .out_data_o (w_o)
  );

  assign w_pop = w_valid_o && w_ready_i;

  // A lone burst reserves all of its beats at the AW, a run takes one line at a time
  logic [CreditWidth-1:0] credit_take;
  always_comb begin
    credit_take = '0;
    if (load) credit_take = load_beats;
    else if (w_push && burst.run) credit_take = CreditWidth'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditWidth'(WDepth);
    end else begin
      credit_q <= credit_q - credit_take + CreditWidth'(w_pop);
    end
  end

  assign pending_o = burst_valid || (state_q != IssueFirst) || (open_left_q != '0);
  assign busy_o = pending_o || aw_valid_q || w_valid_o || aw_event_valid_q || item_done_valid_q;

  // W bursts whose AW has been loaded, for the ordering check
  logic [CreditWidth:0] w_bursts_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_bursts_q <= '0;
    end else begin
      w_bursts_q <= w_bursts_q + (CreditWidth + 1)'(load) - (CreditWidth + 1)'(w_pop && w_o.last);
    end
  end

  // Assertions
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ))
  else $error("ev_wdma_issue: AW changed before it was accepted");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ))
  else $error("ev_wdma_issue: W changed before it was accepted");

  a_aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o |-> aw_o.size == ev_pkg::AxiSize64B && aw_o.burst == ev_pkg::AxiBurstIncr &&
      aw_o.addr[5:0] == '0 && 32'(aw_o.len) < ev_pkg::AxiPageBytes / Bytes)
  else $error("ev_wdma_issue: AW is not an aligned full-width burst inside one page");

  a_aw_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o |-> (32'(aw_o.addr[11:0]) + (32'(aw_o.len) + 1) * Bytes) <=
      ev_pkg::AxiPageBytes)
  else $error("ev_wdma_issue: AW crosses a 4 KiB boundary");

  a_w_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_push |-> w_in_ready)
  else $error("ev_wdma_issue: W FIFO overflow");

  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o |-> w_bursts_q != '0)
  else $error("ev_wdma_issue: W beat with no burst started");

  a_alloc_free_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !busy_q[IdIndexWidth'(alloc_id)])
  else $error("ev_wdma_issue: busy ID allocated");

  a_free_busy_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free |-> busy_q[IdIndexWidth'(free_id_i)])
  else $error("ev_wdma_issue: B response for an ID that is not outstanding");

  a_one_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load && burst.kind == ItemRecord |-> !record_out_q)
  else $error("ev_wdma_issue: second completion record started while one is out");

  // Lines of a run may be empty: its tail past col_count, or the rest of a cancelled run
  a_strobe_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_push && !burst.run |-> w_in.strb != '0)
  else $error("ev_wdma_issue: W beat without a strobe");

  a_run_line_in_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid && burst.run && !burst.aw && !skip_q |-> open_left_q != '0)
  else $error("ev_wdma_issue: line of a run with no burst open");

  a_run_burst_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid && burst.run && burst.aw |-> open_left_q == '0)
  else $error("ev_wdma_issue: burst opened before the previous one got all its lines");

  a_lone_after_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid && !burst.run |-> open_left_q == '0)
  else $error("ev_wdma_issue: lone beat inside an open burst");
endmodule
