// AXI4 write manager of Eaves-RS.
// Write commands wait in four slots while the front end turns their rows into
// 64-byte row beats, each with its byte address. A run of consecutive beats of one
// row (a whole generated row, or a group of XformRunBeats beats from ev_xform) is
// realigned into consecutive lines and written as one burst per 4 KiB page. A lone
// beat becomes one burst of one or two lines. Every burst has its own ID, so up to 32
// writes are in flight. B responses count down their command, which ends in command
// order once its last row beat has been issued and every B has returned. A stop of the
// job (the halt level from ev_seq's first stopping cycle, or its stop pulse) and the
// job's first shard-write error cancel its data commands at once, and the error is
// reported on its own without waiting for its command to end.
module ev_wdma #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type axi_req_t = ev_pkg::axi_req_t,
    parameter type axi_rsp_t = ev_pkg::axi_rsp_t,
    parameter type job_ctx_t = ev_pkg::job_ctx_t,
    parameter type write_cmd_t = logic,
    parameter type write_done_t = logic,
    parameter type row_beat_t = logic,
    parameter type spad_rd_req_t = logic,
    parameter type spad_rd_rsp_t = logic,
    parameter type status_beat_t = logic,
    parameter type cpl_write_req_t = ev_pkg::cpl_write_req_t,
    parameter type cpl_write_rsp_t = ev_pkg::cpl_write_rsp_t,
    parameter type ptr_lookup_req_t = ev_pkg::ptr_lookup_req_t,
    parameter type ptr_lookup_rsp_t = ev_pkg::ptr_lookup_rsp_t,
    // Beats of one row that ev_xform sends back to back (see the unit section); 1 means
    // any order
    parameter int unsigned XformRunBeats = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager, write channels only
    output axi_req_t m_axi_req_o,
    // The read-channel half of the response belongs to ev_rdma
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_rsp_t m_axi_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write commands
    input  logic        write_valid_i,
    output logic        write_ready_o,
    input  write_cmd_t  write_i,
    output logic        write_done_valid_o,
    output write_done_t write_done_o,

    // First shard-write error of the job
    output logic                               write_fail_valid_o,
    output logic [ev_pkg::ShardIndexWidth-1:0] write_fail_index_o,

    // Row beats from ev_xform
    input  logic      beat_valid_i,
    output logic      beat_ready_o,
    input  row_beat_t beat_i,

    // Scratchpad reads
    output logic         spad_rd_req_valid_o,
    input  logic         spad_rd_req_ready_i,
    output spad_rd_req_t spad_rd_req_o,
    input  logic         spad_rd_rsp_valid_i,
    output logic         spad_rd_rsp_ready_o,
    input  spad_rd_rsp_t spad_rd_rsp_i,

    // Status array stream from ev_seq
    input  logic         status_valid_i,
    output logic         status_ready_o,
    input  status_beat_t status_i,

    // Completion record from ev_csr
    input  logic           cpl_req_valid_i,
    output logic           cpl_req_ready_o,
    input  cpl_write_req_t cpl_req_i,
    output logic           cpl_rsp_valid_o,
    input  logic           cpl_rsp_ready_i,
    output cpl_write_rsp_t cpl_rsp_o,

    // Pointer lookups into ev_rdma's table
    output logic            ptr_req_valid_o,
    input  logic            ptr_req_ready_i,
    output ptr_lookup_req_t ptr_req_o,
    input  logic            ptr_rsp_valid_i,
    input  ptr_lookup_rsp_t ptr_rsp_i,

    // Job from ev_seq
    input job_ctx_t job_ctx_i,
    input logic     job_start_i,
    input logic     job_stop_i,
    input logic     job_halt_i,

    output logic data_written_o,
    output logic idle_o
);
  import ev_wdma_pkg::*;

  localparam int unsigned IndexWidth = ev_pkg::ShardIndexWidth;
  localparam int unsigned RowWidth = Cfg.lg_n_max;
  localparam int unsigned ColWidth = $clog2(Cfg.half_symbols);
  localparam int unsigned SymShift = $clog2(Cfg.sym_width / 8);
  localparam int unsigned PosWidth = ev_pkg::ShardBytesWidth + 1;
  localparam int unsigned Bytes = ev_pkg::AxiBeatBytes;
  localparam int unsigned LineWidth = ev_pkg::HostAddrWidth - $clog2(Bytes);
  localparam int unsigned IdIndexWidth = $clog2(Cfg.max_writes);
  localparam int unsigned LgBeatSyms = $clog2(Cfg.axi_data_width / Cfg.sym_width);
  localparam int unsigned RunItemsWidth = ColWidth - LgBeatSyms + 2;
  localparam int unsigned RunBytesWidth = ColWidth + SymShift + 1;

  // Command slot as the submodules see it
  typedef struct packed {
    logic valid;
    logic queued;
    logic dead;
    ev_pkg::write_kind_e kind;
    ev_pkg::write_src_e src;
    logic half;
    logic [LgColsWidth-1:0] lg_cols;
    logic [IndexWidth-1:0] pos_base;
    logic [IndexWidth-1:0] row_count;
    logic [RowWidth-1:0] src_row;
    logic [ev_pkg::ShardBytesWidth-1:0] col_base;
    logic [ColWidth-1:0] col_count;
    logic only_bad;
  } slot_t;

  typedef struct packed {
    item_kind_e kind;
    logic [SlotWidth-1:0] slot;
    logic [IndexWidth-1:0] list_index;
    logic [ev_pkg::HostAddrWidth-1:0] base;
    logic [PosWidth:0] offset;
    logic [LimitWidth-1:0] limit;
    logic [Bytes-1:0] enable;
    logic [ev_pkg::AxiDataWidth-1:0] data;
    logic last;
    logic null_item;
    logic run_start;
    logic [RunItemsWidth-1:0] run_items;
    logic [RunBytesWidth-1:0] run_bytes;
  } item_t;

  typedef struct packed {
    item_kind_e kind;
    logic [SlotWidth-1:0] slot;
    logic [IndexWidth-1:0] list_index;
    logic [LineWidth-1:0] line;
    logic [ev_pkg::AxiDataWidth-1:0] data;
    logic [Bytes-1:0] first_strb;
    logic [Bytes-1:0] second_strb;
    logic first_used;
    logic second_used;
    logic split;
    logic last;
    logic run;
    logic aw;
    logic [AxiLenWidth-1:0] len;
  } burst_t;

  typedef struct packed {
    item_kind_e kind;
    logic [SlotWidth-1:0] slot;
    logic [IndexWidth-1:0] list_index;
  } ctx_t;

  // Reset release and job geometry
  logic active_q;
  // Opcode, lg N, pointer-list and DELTA addresses are not needed for writes
  /* verilator lint_off UNUSEDSIGNAL */
  job_ctx_t ctx_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexWidth-1:0] job_n;
  logic [IndexWidth-1:0] job_t;
  logic [IndexWidth-1:0] job_k;
  logic [ev_pkg::ShardBytesWidth-1:0] job_shard_cols;
  logic discard_q;
  logic data_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      ctx_q <= '0;
    end else begin
      active_q <= 1'b1;
      ctx_q <= job_ctx_i;
    end
  end

  assign job_n = ctx_q.n;
  assign job_t = IndexWidth'(1) << ctx_q.lg_t;
  assign job_k = job_n - job_t;
  assign job_shard_cols = ctx_q.shard_bytes >> SymShift;

  // Slots
  slot_t [CmdSlots-1:0] slots;
  logic [CmdSlots-1:0] valid_q;
  logic [CmdSlots-1:0] queued_q;
  logic [CmdSlots-1:0] cancelled_q;
  logic [CmdSlots-1:0] walk_done_q;
  logic [CmdSlots-1:0] error_q;
  logic [CmdSlots-1:0][IndexWidth-1:0] error_index_q;
  logic [CountWidth-1:0] count_q[CmdSlots];
  write_cmd_t [CmdSlots-1:0] cmd_q;
  logic [SlotWidth-1:0] alloc_ptr_q;
  logic [SlotWidth-1:0] retire_ptr_q;

  always_comb begin
    for (int unsigned slot = 0; slot < CmdSlots; slot++) begin
      slots[slot].valid = valid_q[slot];
      slots[slot].queued = queued_q[slot];
      slots[slot].dead = cancelled_q[slot];
      slots[slot].kind = cmd_q[slot].kind;
      slots[slot].src = cmd_q[slot].src;
      slots[slot].half = cmd_q[slot].half;
      slots[slot].lg_cols = cmd_q[slot].lg_cols;
      slots[slot].pos_base = cmd_q[slot].pos_base;
      slots[slot].row_count = cmd_q[slot].row_count;
      slots[slot].src_row = cmd_q[slot].src_row;
      slots[slot].col_base = cmd_q[slot].col_base;
      slots[slot].col_count = cmd_q[slot].col_count;
      slots[slot].only_bad = cmd_q[slot].only_bad;
    end
  end

  // Submodule wiring
  logic take_valid;
  logic [SlotWidth-1:0] take_slot;
  logic front_item_valid;
  logic front_item_ready;
  item_t front_item;
  logic front_busy;
  logic front_run_open;
  logic item_valid;
  logic item_ready;
  item_t item;
  logic addr_burst_valid;
  logic addr_burst_ready;
  burst_t addr_burst;
  logic addr_busy;
  logic addr_busy_q;
  logic aw_event_valid;
  // The event carries the whole context, of which only kind and slot count here
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t aw_event;
  /* verilator lint_on UNUSEDSIGNAL */
  logic item_done_valid;
  logic [SlotWidth-1:0] item_done_slot;
  logic [Cfg.max_writes-1:0] ids_busy;
  logic issue_pending;
  logic issue_pending_q;
  logic issue_busy;
  logic issue_busy_q;
  logic aw_valid;
  ev_pkg::axi_ax_t aw;
  logic w_valid;
  ev_pkg::axi_w_t w;
  ctx_t b_ctx;
  logic b_valid;
  logic b_error;
  logic b_valid_q;
  logic b_error_q;
  logic record_out;
  logic [ev_pkg::AxiIdWidth-1:0] record_id;
  logic record_b;

  ev_wdma_front #(
      .Cfg             (Cfg),
      .XformRunBeats   (XformRunBeats),
      .RunItemsWidth   (RunItemsWidth),
      .RunBytesWidth   (RunBytesWidth),
      .slot_t          (slot_t),
      .item_t          (item_t),
      .row_beat_t      (row_beat_t),
      .status_beat_t   (status_beat_t),
      .spad_rd_req_t   (spad_rd_req_t),
      .spad_rd_rsp_t   (spad_rd_rsp_t),
      .ptr_lookup_req_t(ptr_lookup_req_t),
      .ptr_lookup_rsp_t(ptr_lookup_rsp_t)
  ) u_front (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .active_i           (active_q),
      .slots_i            (slots),
      .take_valid_o       (take_valid),
      .take_slot_o        (take_slot),
      .n_i                (job_n),
      .t_i                (job_t),
      .k_i                (job_k),
      .shard_cols_i       (job_shard_cols),
      .status_addr_i      (ctx_q.status_addr),
      .discard_i          (discard_q),
      .beat_valid_i       (beat_valid_i),
      .beat_ready_o       (beat_ready_o),
      .beat_i             (beat_i),
      .status_valid_i     (status_valid_i),
      .status_ready_o     (status_ready_o),
      .status_i           (status_i),
      .ptr_req_valid_o    (ptr_req_valid_o),
      .ptr_req_ready_i    (ptr_req_ready_i),
      .ptr_req_o          (ptr_req_o),
      .ptr_rsp_valid_i    (ptr_rsp_valid_i),
      .ptr_rsp_i          (ptr_rsp_i),
      .spad_rd_req_valid_o(spad_rd_req_valid_o),
      .spad_rd_req_ready_i(spad_rd_req_ready_i),
      .spad_rd_req_o      (spad_rd_req_o),
      .spad_rd_rsp_valid_i(spad_rd_rsp_valid_i),
      .spad_rd_rsp_ready_o(spad_rd_rsp_ready_o),
      .spad_rd_rsp_i      (spad_rd_rsp_i),
      .item_valid_o       (front_item_valid),
      .item_ready_i       (front_item_ready),
      .item_o             (front_item),
      .run_open_o         (front_run_open),
      .busy_o             (front_busy)
  );

  // Completion record: one at a time, taken into a register and then sent ahead of the
  // front end, but never inside a run
  typedef enum logic [1:0] {
    RecordIdle,
    RecordHeld,
    RecordWait,
    RecordResponse
  } record_state_e;

  record_state_e record_state_q;
  cpl_write_req_t record_q;
  logic record_take;
  logic record_send;
  logic record_error_q;

  assign cpl_req_ready_o = active_q && (record_state_q == RecordIdle);
  assign record_take = cpl_req_valid_i && cpl_req_ready_o;
  assign record_send = (record_state_q == RecordHeld) && !front_run_open;

  always_ff @(posedge clk_i) begin
    if (record_take) record_q <= cpl_req_i;
  end

  always_comb begin
    item_valid = front_item_valid;
    item = front_item;
    front_item_ready = item_ready;
    if (record_send) begin
      item_valid = 1'b1;
      item = '0;
      item.kind = ItemRecord;
      item.list_index = ev_pkg::NoShard;
      item.base = record_q.addr;
      item.limit = LimitWidth'(RecordBytes);
      item.enable = '1;
      item.data = ev_pkg::AxiDataWidth'(record_q.record);
      item.last = 1'b0;
      front_item_ready = 1'b0;
    end
  end

  ev_wdma_addr #(
      .RunItemsWidth(RunItemsWidth),
      .RunBytesWidth(RunBytesWidth),
      .slot_t(slot_t),
      .item_t(item_t),
      .burst_t(burst_t)
  ) u_addr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slots_i      (slots),
      .item_valid_i (item_valid),
      .item_ready_o (item_ready),
      .item_i       (item),
      .burst_valid_o(addr_burst_valid),
      .burst_ready_i(addr_burst_ready),
      .burst_o      (addr_burst),
      .busy_o       (addr_busy)
  );

  // The address stages are busy from the cycle after an item enters them, seen a cycle
  // late through a register. The register is never low while they hold anything.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) addr_busy_q <= 1'b0;
    else addr_busy_q <= addr_busy || (item_valid && item_ready);
  end

  // The issue stage's flags are seen a cycle late as well, because the layout gives no
  // share of the cycle to a path from its part through this one to our outputs. A burst
  // offered to it sets them too, so they are never low while it holds anything. The ID
  // that this cycle's B frees is left out, so that idle_o rises in the cycle after the
  // completion record's B. A command whose last B comes at cycle B0 retires at B0 + 2,
  // and idle_o then rises at B0 + 3.
  logic [Cfg.max_writes-1:0] ids_freed;
  always_comb begin
    ids_freed = '0;
    if (b_valid) ids_freed[IdIndexWidth'(m_axi_rsp_i.b.id)] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_pending_q <= 1'b0;
      issue_busy_q <= 1'b0;
    end else begin
      issue_pending_q <= issue_pending || addr_burst_valid;
      issue_busy_q <= issue_busy || addr_burst_valid || ((ids_busy & ~ids_freed) != '0);
    end
  end

  ev_wdma_issue #(
      .Cfg    (Cfg),
      .slot_t (slot_t),
      .burst_t(burst_t),
      .ctx_t  (ctx_t)
  ) u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .active_i         (active_q),
      .slots_i          (slots),
      .burst_valid_i    (addr_burst_valid),
      .burst_ready_o    (addr_burst_ready),
      .burst_i          (addr_burst),
      .aw_valid_o       (aw_valid),
      .aw_o             (aw),
      .aw_ready_i       (m_axi_rsp_i.aw_ready),
      .w_valid_o        (w_valid),
      .w_o              (w),
      .w_ready_i        (m_axi_rsp_i.w_ready),
      .ctx_rd_id_i      (m_axi_rsp_i.b.id),
      .ctx_rd_o         (b_ctx),
      .free_valid_i     (m_axi_rsp_i.b_valid),
      .free_id_i        (m_axi_rsp_i.b.id),
      .record_out_o     (record_out),
      .record_id_o      (record_id),
      .aw_event_valid_o (aw_event_valid),
      .aw_event_o       (aw_event),
      .item_done_valid_o(item_done_valid),
      .item_done_slot_o (item_done_slot),
      .ids_busy_o       (ids_busy),
      .pending_o        (issue_pending),
      .busy_o           (issue_busy)
  );

  // AXI4 port: write channels only, and B is always taken
  always_comb begin
    m_axi_req_o = '0;
    m_axi_req_o.aw = aw;
    m_axi_req_o.aw_valid = aw_valid;
    m_axi_req_o.w = w;
    m_axi_req_o.w_valid = w_valid;
    m_axi_req_o.b_ready = active_q;
  end
  assign b_valid  = m_axi_rsp_i.b_valid && active_q;
  assign b_error  = m_axi_rsp_i.b.resp[1];
  assign record_b = b_valid && record_out && (m_axi_rsp_i.b.id == record_id);

  // A B is counted against its command in the next cycle, when the issue stage has
  // read its context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_error_q <= 1'b0;
    end else begin
      b_valid_q <= b_valid;
      b_error_q <= b_error;
    end
  end

  // Completion response after the record's B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_state_q <= RecordIdle;
      record_error_q <= 1'b0;
    end else begin
      unique case (record_state_q)
        RecordIdle: if (record_take) record_state_q <= RecordHeld;
        RecordHeld: if (record_send && item_ready) record_state_q <= RecordWait;
        RecordWait: begin
          if (record_b) begin
            record_state_q <= RecordResponse;
            record_error_q <= b_error;
          end
        end
        RecordResponse: if (cpl_rsp_ready_i) record_state_q <= RecordIdle;
        default: record_state_q <= RecordIdle;
      endcase
    end
  end

  assign cpl_rsp_valid_o = (record_state_q == RecordResponse);
  always_comb begin
    cpl_rsp_o = '0;
    cpl_rsp_o.error = record_error_q;
  end

  // First shard-write error of the job. It is taken when its B is counted, a cycle after
  // the port, and cancels the shard commands as job_stop_i does. A job start in that
  // cycle wins, because the B came before the start and belongs to the job before.
  logic fail_q;
  logic fail_take;
  logic fail_valid_q;
  logic [IndexWidth-1:0] fail_index_q;
  logic halt;

  assign fail_take = b_valid_q && b_error_q && (b_ctx.kind == ItemShard) && !fail_q && !job_start_i;
  assign halt = job_stop_i || job_halt_i || fail_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= 1'b0;
      fail_valid_q <= 1'b0;
      fail_index_q <= ev_pkg::NoShard;
    end else begin
      if (job_start_i) fail_q <= 1'b0;
      else if (fail_take) fail_q <= 1'b1;
      fail_valid_q <= fail_take;
      if (fail_take) fail_index_q <= b_ctx.list_index;
    end
  end

  assign write_fail_valid_o = fail_valid_q;
  assign write_fail_index_o = fail_index_q;

  // Stop and job start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= 1'b0;
      data_written_q <= 1'b0;
    end else begin
      if (job_start_i) discard_q <= 1'b0;
      else if (halt) discard_q <= 1'b1;
      if (job_start_i) data_written_q <= 1'b0;
      else if (aw_event_valid && aw_event.kind == ItemShard) data_written_q <= 1'b1;
    end
  end

  assign data_written_o = data_written_q;

  // Slot bookkeeping
  logic alloc;
  logic retire;
  logic [SlotWidth-1:0] head;
  logic pipeline_quiet;
  logic b_for_slot;

  assign head = retire_ptr_q;
  assign write_ready_o = active_q && !valid_q[alloc_ptr_q];
  assign alloc = write_valid_i && write_ready_o;
  assign pipeline_quiet = !front_busy && !addr_busy_q && !issue_pending_q;
  // A slot leaves only after the front end has passed it
  assign retire = valid_q[head] && !queued_q[head] && (count_q[head] == '0) &&
      (walk_done_q[head] || (cancelled_q[head] && pipeline_quiet));
  assign b_for_slot = b_valid_q && (b_ctx.kind != ItemRecord);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      queued_q <= '0;
      cancelled_q <= '0;
      walk_done_q <= '0;
      error_q <= '0;
      error_index_q <= '0;
      cmd_q <= '0;
      for (int unsigned slot = 0; slot < CmdSlots; slot++) count_q[slot] <= '0;
      alloc_ptr_q  <= '0;
      retire_ptr_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < CmdSlots; slot++) begin
        logic [SlotWidth-1:0] index;
        index = SlotWidth'(slot);
        count_q[slot] <= count_q[slot] +
            CountWidth'(aw_event_valid && aw_event.kind != ItemRecord && aw_event.slot == index) -
            CountWidth'(b_for_slot && b_ctx.slot == index);
        if (alloc && alloc_ptr_q == index) begin
          valid_q[slot] <= 1'b1;
          queued_q[slot] <= 1'b1;
          cancelled_q[slot] <= (halt || (fail_q && !job_start_i)) &&
              (write_i.kind != ev_pkg::WriteStatus);
          walk_done_q[slot] <= 1'b0;
          error_q[slot] <= 1'b0;
          error_index_q[slot] <= ev_pkg::NoShard;
          cmd_q[slot] <= write_i;
        end else if (retire && head == index) begin
          valid_q[slot]  <= 1'b0;
          queued_q[slot] <= 1'b0;
        end else begin
          if (take_valid && take_slot == index) queued_q[slot] <= 1'b0;
          if (item_done_valid && item_done_slot == index) walk_done_q[slot] <= 1'b1;
          if (halt && valid_q[slot] && cmd_q[slot].kind != ev_pkg::WriteStatus) begin
            cancelled_q[slot] <= 1'b1;
          end
          if (b_for_slot && b_ctx.slot == index && b_error_q && !error_q[slot]) begin
            error_q[slot] <= 1'b1;
            error_index_q[slot] <= b_ctx.list_index;
          end
        end
      end
      if (alloc) alloc_ptr_q <= alloc_ptr_q + SlotWidth'(1);
      if (retire) retire_ptr_q <= retire_ptr_q + SlotWidth'(1);
    end
  end

  always_comb begin
    write_done_o = '0;
    write_done_o.tag = cmd_q[head].tag;
    write_done_o.error = error_q[head];
    write_done_o.error_index = error_index_q[head];
  end
  // A command that retires in the cycle of a stop or of an error has had all of its B
  // responses, so its write_done still leaves
  assign write_done_valid_o = retire && !cancelled_q[head];

  assign idle_o = active_q && (valid_q == '0) && !front_busy && !addr_busy_q && !issue_busy_q &&
      (record_state_q != RecordHeld) && (record_state_q != RecordWait);

  // Assertions
  a_write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid_i && !write_ready_o |=> write_valid_i && $stable(
      write_i
  ))
  else $error("ev_wdma: write command dropped or changed before it was accepted");

  a_no_done_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_done_valid_o |-> !idle_o)
  else $error("ev_wdma: write_done while idle");

  a_cpl_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_rsp_valid_o && !cpl_rsp_ready_i |=> cpl_rsp_valid_o && $stable(
      cpl_rsp_o
  ))
  else $error("ev_wdma: completion response changed before it was accepted");

  a_cpl_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_req_valid_i && !cpl_req_ready_o |=> cpl_req_valid_i && $stable(
      cpl_req_i
  ))
  else $error("ev_wdma: completion request dropped or changed before it was accepted");

  a_b_for_busy_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid |-> ids_busy[IdIndexWidth'(m_axi_rsp_i.b.id)])
  else $error("ev_wdma: B response for an ID with no burst outstanding");

  a_record_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_b |-> record_state_q == RecordWait)
  else $error("ev_wdma: completion B with no record outstanding");

  a_record_b_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q |-> (b_ctx.kind == ItemRecord) == $past(
      record_b
  ))
  else $error("ev_wdma: record ID and ID context disagree on a B");

  a_writes_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(ids_busy) <= Cfg.max_writes)
  else $error("ev_wdma: more writes in flight than allowed");

  a_no_cancelled_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_event_valid && aw_event.kind == ItemShard |->
      ((CmdSlots'(1) << aw_event.slot) & $past(
      cancelled_q
  )) == '0)
  else $error("ev_wdma: burst of a cancelled command started");

  // The last shard burst of a failed job starts in the cycle of write_fail_valid_o, two
  // cycles after the error B at the port
  a_no_aw_after_fail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_event_valid && aw_event.kind == ItemShard |-> !$past(
      fail_q && !job_start_i
  ))
  else $error("ev_wdma: shard burst started after the job's write error");

  a_fail_not_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_fail_valid_o |-> !idle_o)
  else $error("ev_wdma: write_fail while idle");

  for (genvar slot = 0; slot < CmdSlots; slot++) begin : g_count_check
    a_count_no_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[slot] <= CountWidth'(Cfg.max_writes))
    else $error("ev_wdma: count of slot %0d out of range", slot);
  end
endmodule
