// AXI4 read manager of Eaves-RS.
// Load commands wait in four slots. The walker turns their rows into byte ranges,
// the splitter into bursts of up to 64 beats inside one 4 KiB page, and every
// burst takes its own ID, so up to 64 reads are in flight and beats may return in
// any order between IDs. Returning beats go by ID straight to the scratchpad, the
// pointer table or the descriptor response, and each slot counts its bursts until
// the last one has landed, which gives load_done in command order.
module ev_rdma #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type axi_req_t = ev_pkg::axi_req_t,
    parameter type axi_rsp_t = ev_pkg::axi_rsp_t,
    parameter type desc_fetch_req_t = ev_pkg::desc_fetch_req_t,
    parameter type desc_fetch_rsp_t = ev_pkg::desc_fetch_rsp_t,
    parameter type job_ctx_t = ev_pkg::job_ctx_t,
    parameter type load_cmd_t = logic,
    parameter type load_done_t = logic,
    parameter type spad_wr_t = logic,
    parameter type ptr_lookup_req_t = ev_pkg::ptr_lookup_req_t,
    parameter type ptr_lookup_rsp_t = ev_pkg::ptr_lookup_rsp_t,
    localparam int unsigned Rows = 1 << Cfg.lg_n_max,
    localparam int unsigned IndexWidth = ev_pkg::ShardIndexWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager, read channels only
    output axi_req_t m_axi_req_o,
    // The write-channel half of the response belongs to ev_wdma
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_rsp_t m_axi_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Descriptor fetch from ev_csr
    input  logic            desc_req_valid_i,
    output logic            desc_req_ready_o,
    input  desc_fetch_req_t desc_req_i,
    output logic            desc_rsp_valid_o,
    input  logic            desc_rsp_ready_i,
    output desc_fetch_rsp_t desc_rsp_o,

    // Job from ev_seq
    input job_ctx_t job_ctx_i,
    input logic     job_start_i,
    input logic     job_stop_i,
    input logic     job_halt_i,

    // Load commands
    input  logic       load_valid_i,
    output logic       load_ready_o,
    input  load_cmd_t  load_i,
    output logic       load_done_valid_o,
    output load_done_t load_done_o,

    // First read error of the job
    output logic                               read_fail_valid_o,
    output logic [ev_pkg::ShardIndexWidth-1:0] read_fail_index_o,

    // Scratchpad write port
    output logic     spad_wr_valid_o,
    input  logic     spad_wr_ready_i,
    output spad_wr_t spad_wr_o,

    // Pointer lookups from ev_wdma
    input  logic            ptr_req_valid_i,
    output logic            ptr_req_ready_o,
    input  ptr_lookup_req_t ptr_req_i,
    output logic            ptr_rsp_valid_o,
    output ptr_lookup_rsp_t ptr_rsp_o,

    // Located rows from ev_loc, added to the bad set
    input  logic                    mark_valid_i,
    output logic                    mark_ready_o,
    input  logic [Cfg.lg_n_max-1:0] mark_row_i,

    // Bad set of the job: erased rows of the pointer list plus located rows
    output logic [      Rows-1:0] bad_rows_o,
    output logic [IndexWidth-1:0] bad_count_o,
    output logic [      Rows-1:0] located_rows_o,

    output logic idle_o
);
  import ev_rdma_pkg::*;

  localparam int unsigned RowWidth = Cfg.lg_n_max;
  localparam int unsigned ColWidth = $clog2(Cfg.half_symbols);
  localparam int unsigned SymShift = $clog2(Cfg.sym_width / 8);
  localparam int unsigned LenWidth = ((ColWidth + SymShift) > (Cfg.lg_n_max + 3) ?
                                      (ColWidth + SymShift) : (Cfg.lg_n_max + 3)) + 1;
  localparam int unsigned BeatIdxWidth = LenWidth - LineOffsetWidth + 1;
  localparam int unsigned IdWidth = ev_pkg::AxiIdWidth;
  localparam int unsigned IdIndexWidth = $clog2(Cfg.max_reads);

  // Command slot as the submodules see it
  typedef struct packed {
    logic valid;
    logic queued;
    logic dead;
    ev_pkg::load_kind_e kind;
    logic half;
    logic [LgColsWidth-1:0] lg_cols;
    logic [IndexWidth-1:0] pos_base;
    logic [IndexWidth-1:0] row_count;
    logic [RowWidth-1:0] dst_row;
    logic [ev_pkg::ShardBytesWidth-1:0] col_base;
    logic [ColWidth-1:0] col_count;
    logic skip_bad;
    logic zero_detect;
    logic [CmdTagWidth-1:0] tag;
    logic [LenWidth-1:0] rowlen;
    logic [ColWidth-1:0] zero_start;
    logic [BeatIdxWidth-1:0] q_last;
    logic [LineOffsetWidth-1:0] end_byte;
  } slot_t;

  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic [RowWidth-1:0] row;
    plan_kind_e kind;
    logic [ev_pkg::HostAddrWidth-1:0] base;
    logic last;
  } plan_t;

  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    dest_e dest;
    logic [RowWidth-1:0] row;
    logic [BeatIdxWidth-1:0] first_beat;
    logic [UnitOffsetWidth-1:0] offset;
  } ctx_t;

  typedef struct packed {
    logic [ev_pkg::HostAddrWidth-1:0] addr;
    logic [AxiLenWidth-1:0] len;
    ctx_t ctx;
  } ar_item_t;

  typedef struct packed {
    spad_wr_t wr;
    logic [SlotWidth-1:0] slot;
    logic dec;
    logic nonzero;
  } wr_item_t;

  typedef struct packed {
    logic [ev_pkg::AxiDataWidth-1:0] data;
    logic [BeatIdxWidth-1:0] beat;
    logic [PtrOffsetWidth-1:0] offset;
    logic [SlotWidth-1:0] slot;
    logic last;
  } ptr_beat_t;

  typedef struct packed {
    logic [ev_pkg::AxiDataWidth-1:0] data;
    logic [BeatIdxWidth-1:0] beat;
    logic [UnitOffsetWidth-1:0] offset;
    logic [RowWidth-1:0] row;
    logic [SlotWidth-1:0] slot;
    logic last;
  } data_beat_t;

  // Reset release and job geometry
  logic active_q;
  // Opcode, status address and DELTA index are not needed for reads
  /* verilator lint_off UNUSEDSIGNAL */
  job_ctx_t ctx_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexWidth-1:0] job_n;
  logic [IndexWidth-1:0] job_t;
  logic [IndexWidth-1:0] job_k;
  logic [ev_pkg::ShardBytesWidth-1:0] job_shard_cols;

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
  logic [CmdSlots-1:0] failed_q;
  logic [CmdSlots-1:0] walk_done_q;
  logic [CmdSlots-1:0] nonzero_q;
  logic [CmdSlots-1:0] slot_dead;
  logic [CountWidth-1:0] count_q[CmdSlots];
  load_cmd_t [CmdSlots-1:0] cmd_q;
  logic [CmdSlots-1:0][LenWidth-1:0] rowlen_q;
  logic [CmdSlots-1:0][ColWidth-1:0] zero_start_q;
  logic [CmdSlots-1:0][BeatIdxWidth-1:0] q_last_q;
  logic [CmdSlots-1:0][LineOffsetWidth-1:0] end_byte_q;
  logic [SlotWidth-1:0] alloc_ptr_q;
  logic [SlotWidth-1:0] retire_ptr_q;

  always_comb begin
    for (int unsigned slot = 0; slot < CmdSlots; slot++) begin
      slots[slot].valid = valid_q[slot];
      slots[slot].queued = queued_q[slot];
      slots[slot].dead = slot_dead[slot];
      slots[slot].kind = cmd_q[slot].kind;
      slots[slot].half = cmd_q[slot].half;
      slots[slot].lg_cols = cmd_q[slot].lg_cols;
      slots[slot].pos_base = cmd_q[slot].pos_base;
      slots[slot].row_count = cmd_q[slot].row_count;
      slots[slot].dst_row = cmd_q[slot].dst_row;
      slots[slot].col_base = cmd_q[slot].col_base;
      slots[slot].col_count = cmd_q[slot].col_count;
      slots[slot].skip_bad = cmd_q[slot].skip_bad;
      slots[slot].zero_detect = cmd_q[slot].zero_detect;
      slots[slot].tag = cmd_q[slot].tag;
      slots[slot].rowlen = rowlen_q[slot];
      slots[slot].zero_start = zero_start_q[slot];
      slots[slot].q_last = q_last_q[slot];
      slots[slot].end_byte = end_byte_q[slot];
    end
  end

  assign slot_dead = cancelled_q | failed_q;

  // Submodule wiring
  logic take_valid;
  logic [SlotWidth-1:0] take_slot;
  logic setup_valid;
  logic [SlotWidth-1:0] setup_slot;
  logic [LenWidth-1:0] setup_rowlen;
  logic [ColWidth-1:0] setup_zero_start;
  logic [BeatIdxWidth-1:0] setup_q_last;
  logic [LineOffsetWidth-1:0] setup_end_byte;
  logic clear_erased;
  logic table_req;
  logic [RowWidth-1:0] table_addr;
  logic table_gnt;
  logic [PtrBits-1:0] table_data;
  logic plan_valid;
  logic plan_ready;
  plan_t plan;
  logic walk_busy;

  logic split_ar_valid;
  logic split_ar_ready;
  ar_item_t split_ar;
  logic zero_valid;
  logic zero_ready;
  wr_item_t zero_item;
  logic walk_done_valid;
  logic [SlotWidth-1:0] walk_done_slot;
  logic split_busy;

  logic [IdWidth-1:0] ctx_rd_id;
  ctx_t ctx_rd;
  logic free_valid;
  logic [IdWidth-1:0] free_id;
  desc_fetch_req_t desc_info;
  logic desc_returned;
  logic desc_done;
  logic desc_outstanding;
  logic inc_ar_valid;
  logic [SlotWidth-1:0] inc_ar_slot;
  logic issue_busy;
  logic ar_valid;
  ev_pkg::axi_ax_t ar;
  logic [Cfg.max_reads-1:0] ids_busy;
  logic r_ready;

  logic ptr_valid;
  logic ptr_ready;
  ptr_beat_t ptr_beat;
  logic data_valid;
  logic data_ready;
  data_beat_t data_beat;
  logic dec_ret_valid;
  logic [SlotWidth-1:0] dec_ret_slot;
  logic err_valid;
  logic [SlotWidth-1:0] err_slot;
  logic [RowWidth-1:0] err_row;
  logic err_pointers;
  logic ret_busy;

  logic wr_valid;
  logic wr_ready;
  wr_item_t wr_item;
  logic dec_align_valid;
  logic [SlotWidth-1:0] dec_align_slot;
  logic align_busy;

  logic inc_zero_valid;
  logic [SlotWidth-1:0] inc_zero_slot;
  logic dec_spad_valid;
  logic [SlotWidth-1:0] dec_spad_slot;
  logic nonzero_valid;
  logic [SlotWidth-1:0] nonzero_slot;
  logic wrmux_busy;

  logic dec_ptr_valid;
  logic [SlotWidth-1:0] dec_ptr_slot;
  logic ptab_busy;

  ev_rdma_walk #(
      .Cfg   (Cfg),
      .slot_t(slot_t),
      .plan_t(plan_t)
  ) u_walk (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slots_i           (slots),
      .take_valid_o      (take_valid),
      .take_slot_o       (take_slot),
      .setup_valid_o     (setup_valid),
      .setup_slot_o      (setup_slot),
      .setup_rowlen_o    (setup_rowlen),
      .setup_zero_start_o(setup_zero_start),
      .setup_q_last_o    (setup_q_last),
      .setup_end_byte_o  (setup_end_byte),
      .clear_erased_o    (clear_erased),
      .n_i               (job_n),
      .t_i               (job_t),
      .k_i               (job_k),
      .shard_cols_i      (job_shard_cols),
      .ptr_list_addr_i   (ctx_q.ptr_list_addr),
      .delta_addr_i      (ctx_q.delta_addr),
      .table_req_o       (table_req),
      .table_addr_o      (table_addr),
      .table_gnt_i       (table_gnt),
      .table_data_i      (table_data),
      .plan_valid_o      (plan_valid),
      .plan_ready_i      (plan_ready),
      .plan_o            (plan),
      .busy_o            (walk_busy)
  );

  ev_rdma_split #(
      .Cfg      (Cfg),
      .slot_t   (slot_t),
      .plan_t   (plan_t),
      .ar_item_t(ar_item_t),
      .wr_item_t(wr_item_t)
  ) u_split (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slots_i          (slots),
      .plan_valid_i     (plan_valid),
      .plan_ready_o     (plan_ready),
      .plan_i           (plan),
      .ar_valid_o       (split_ar_valid),
      .ar_ready_i       (split_ar_ready),
      .ar_o             (split_ar),
      .zero_valid_o     (zero_valid),
      .zero_ready_i     (zero_ready),
      .zero_o           (zero_item),
      .walk_done_valid_o(walk_done_valid),
      .walk_done_slot_o (walk_done_slot),
      .busy_o           (split_busy)
  );

  ev_rdma_issue #(
      .Cfg             (Cfg),
      .desc_fetch_req_t(desc_fetch_req_t),
      .ar_item_t       (ar_item_t),
      .ctx_t           (ctx_t)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .active_i          (active_q),
      .desc_req_valid_i  (desc_req_valid_i),
      .desc_req_ready_o  (desc_req_ready_o),
      .desc_req_i        (desc_req_i),
      .desc_info_o       (desc_info),
      .desc_returned_i   (desc_returned),
      .desc_done_i       (desc_done),
      .desc_outstanding_o(desc_outstanding),
      .ar_valid_i        (split_ar_valid),
      .ar_ready_o        (split_ar_ready),
      .ar_i              (split_ar),
      .ar_valid_o        (ar_valid),
      .ar_o              (ar),
      .ar_ready_i        (m_axi_rsp_i.ar_ready),
      .ctx_rd_id_i       (ctx_rd_id),
      .ctx_rd_o          (ctx_rd),
      .free_valid_i      (free_valid),
      .free_id_i         (free_id),
      .inc_valid_o       (inc_ar_valid),
      .inc_slot_o        (inc_ar_slot),
      .ids_busy_o        (ids_busy),
      .busy_o            (issue_busy)
  );

  ev_rdma_ret #(
      .Cfg             (Cfg),
      .slot_t          (slot_t),
      .ctx_t           (ctx_t),
      .desc_fetch_req_t(desc_fetch_req_t),
      .desc_fetch_rsp_t(desc_fetch_rsp_t),
      .ptr_beat_t      (ptr_beat_t),
      .data_beat_t     (data_beat_t)
  ) u_ret (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .r_valid_i       (m_axi_rsp_i.r_valid),
      .r_i             (m_axi_rsp_i.r),
      .r_ready_o       (r_ready),
      .slots_i         (slots),
      .ctx_rd_id_o     (ctx_rd_id),
      .ctx_rd_i        (ctx_rd),
      .free_valid_o    (free_valid),
      .free_id_o       (free_id),
      .desc_info_i     (desc_info),
      .desc_rsp_valid_o(desc_rsp_valid_o),
      .desc_rsp_ready_i(desc_rsp_ready_i),
      .desc_rsp_o      (desc_rsp_o),
      .desc_returned_o (desc_returned),
      .desc_done_o     (desc_done),
      .ptr_valid_o     (ptr_valid),
      .ptr_ready_i     (ptr_ready),
      .ptr_o           (ptr_beat),
      .data_valid_o    (data_valid),
      .data_ready_i    (data_ready),
      .data_o          (data_beat),
      .dec_valid_o     (dec_ret_valid),
      .dec_slot_o      (dec_ret_slot),
      .err_valid_o     (err_valid),
      .err_slot_o      (err_slot),
      .err_row_o       (err_row),
      .err_pointers_o  (err_pointers),
      .busy_o          (ret_busy)
  );

  ev_rdma_align #(
      .Cfg        (Cfg),
      .slot_t     (slot_t),
      .data_beat_t(data_beat_t),
      .wr_item_t  (wr_item_t)
  ) u_align (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slots_i     (slots),
      .data_valid_i(data_valid),
      .data_ready_o(data_ready),
      .data_i      (data_beat),
      .wr_valid_o  (wr_valid),
      .wr_ready_i  (wr_ready),
      .wr_o        (wr_item),
      .dec_valid_o (dec_align_valid),
      .dec_slot_o  (dec_align_slot),
      .busy_o      (align_busy)
  );

  ev_rdma_wrmux #(
      .wr_item_t(wr_item_t),
      .spad_wr_t(spad_wr_t)
  ) u_wrmux (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dead_i         (slot_dead),
      .data_valid_i   (wr_valid),
      .data_ready_o   (wr_ready),
      .data_i         (wr_item),
      .zero_valid_i   (zero_valid),
      .zero_ready_o   (zero_ready),
      .zero_i         (zero_item),
      .spad_wr_valid_o(spad_wr_valid_o),
      .spad_wr_ready_i(spad_wr_ready_i),
      .spad_wr_o      (spad_wr_o),
      .inc_valid_o    (inc_zero_valid),
      .inc_slot_o     (inc_zero_slot),
      .dec_valid_o    (dec_spad_valid),
      .dec_slot_o     (dec_spad_slot),
      .nonzero_valid_o(nonzero_valid),
      .nonzero_slot_o (nonzero_slot),
      .busy_o         (wrmux_busy)
  );

  ev_rdma_ptab #(
      .Cfg             (Cfg),
      .slot_t          (slot_t),
      .ptr_beat_t      (ptr_beat_t),
      .ptr_lookup_req_t(ptr_lookup_req_t),
      .ptr_lookup_rsp_t(ptr_lookup_rsp_t)
  ) u_ptab (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active_q),
      .n_i            (job_n),
      .t_i            (job_t),
      .k_i            (job_k),
      .count_erased_i (ctx_q.opcode != ev_pkg::OpVerify),
      .slots_i        (slots),
      .ptr_valid_i    (ptr_valid),
      .ptr_ready_o    (ptr_ready),
      .ptr_i          (ptr_beat),
      .dec_valid_o    (dec_ptr_valid),
      .dec_slot_o     (dec_ptr_slot),
      .table_req_i    (table_req),
      .table_addr_i   (table_addr),
      .table_gnt_o    (table_gnt),
      .table_data_o   (table_data),
      .ptr_req_valid_i(ptr_req_valid_i),
      .ptr_req_ready_o(ptr_req_ready_o),
      .ptr_req_i      (ptr_req_i),
      .ptr_rsp_valid_o(ptr_rsp_valid_o),
      .ptr_rsp_o      (ptr_rsp_o),
      .mark_valid_i   (mark_valid_i),
      .mark_ready_o   (mark_ready_o),
      .mark_row_i     (mark_row_i),
      .clear_i        (clear_erased || job_start_i),
      .bad_rows_o     (bad_rows_o),
      .bad_count_o    (bad_count_o),
      .located_rows_o (located_rows_o),
      .busy_o         (ptab_busy)
  );

  // AXI4 port: read channels only
  always_comb begin
    m_axi_req_o = '0;
    m_axi_req_o.ar = ar;
    m_axi_req_o.ar_valid = ar_valid;
    m_axi_req_o.r_ready = r_ready;
  end

  // First read error of the job
  logic err_q;
  logic [IndexWidth-1:0] err_index_q;
  logic err_event_q;
  logic [SlotWidth-1:0] err_slot_q;
  logic [RowWidth-1:0] err_row_q;
  logic err_pointers_q;
  logic fail_now;
  logic job_failed;
  logic [IndexWidth-1:0] err_position;
  logic [IndexWidth-1:0] err_index;

  assign err_position = cmd_q[err_slot_q].pos_base + IndexWidth'(err_row_q);
  always_comb begin
    if (err_pointers_q) err_index = ev_pkg::PtrListError;
    else if (cmd_q[err_slot_q].kind == ev_pkg::LoadDelta) err_index = ev_pkg::DeltaDataError;
    else if (err_position < job_t) err_index = job_k + err_position;
    else err_index = err_position - job_t;
  end
  assign fail_now   = err_event_q && !err_q && !job_start_i;
  assign job_failed = err_q && !job_stop_i && !job_start_i;

  // ev_seq's halt cancels the job's commands from its first cycle, as the stop pulse
  // that ends it does, so that no read of the job starts while ev_seq waits there
  logic halt;

  assign halt = job_stop_i || job_halt_i;

  // The first error also leaves at once, a cycle after it fails the slots, because its
  // load_done waits for every read of the head command and the job must stop its
  // write-out long before that
  logic fail_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fail_valid_q <= 1'b0;
    else fail_valid_q <= fail_now;
  end

  assign read_fail_valid_o = fail_valid_q;
  assign read_fail_index_o = err_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_event_q <= 1'b0;
      err_slot_q <= '0;
      err_row_q <= '0;
      err_pointers_q <= 1'b0;
      err_q <= 1'b0;
      err_index_q <= '0;
    end else begin
      // An error of a cancelled load is reported too, because a job stopped by a failed
      // check still writes out its passed tiles, and any read error must stop that
      err_event_q <= err_valid;
      err_slot_q <= err_slot;
      err_row_q <= err_row;
      err_pointers_q <= err_pointers;
      if (job_start_i) begin
        err_q <= 1'b0;
      end else if (fail_now) begin
        err_q <= 1'b1;
        err_index_q <= err_index;
      end
    end
  end

  // Slot bookkeeping
  logic alloc;
  logic retire;
  logic issue_quiet;
  logic [SlotWidth-1:0] head;

  assign head = retire_ptr_q;
  assign load_ready_o = active_q && !valid_q[alloc_ptr_q];
  assign alloc = load_valid_i && load_ready_o;
  assign issue_quiet = !walk_busy && !split_busy;
  // A slot leaves only after the walker has passed it, so the walker never waits
  // on a freed slot. A read error seen last cycle may still fail the head.
  assign retire = valid_q[head] && !queued_q[head] && !err_event_q && (count_q[head] == '0) &&
      (walk_done_q[head] || ((cancelled_q[head] || failed_q[head]) && issue_quiet));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      queued_q <= '0;
      cancelled_q <= '0;
      failed_q <= '0;
      walk_done_q <= '0;
      nonzero_q <= '0;
      cmd_q <= '0;
      rowlen_q <= '0;
      zero_start_q <= '0;
      q_last_q <= '0;
      end_byte_q <= '0;
      for (int unsigned slot = 0; slot < CmdSlots; slot++) count_q[slot] <= '0;
      alloc_ptr_q  <= '0;
      retire_ptr_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < CmdSlots; slot++) begin
        logic [SlotWidth-1:0] index;
        index = SlotWidth'(slot);
        count_q[slot] <= count_q[slot] +
            CountWidth'(inc_ar_valid && inc_ar_slot == index) +
            CountWidth'(inc_zero_valid && inc_zero_slot == index) -
            CountWidth'(dec_ret_valid && dec_ret_slot == index) -
            CountWidth'(dec_align_valid && dec_align_slot == index) -
            CountWidth'(dec_spad_valid && dec_spad_slot == index) -
            CountWidth'(dec_ptr_valid && dec_ptr_slot == index);
        if (alloc && alloc_ptr_q == index) begin
          valid_q[slot] <= 1'b1;
          queued_q[slot] <= 1'b1;
          cancelled_q[slot] <= halt;
          failed_q[slot] <= job_failed || fail_now;
          walk_done_q[slot] <= job_failed || fail_now;
          nonzero_q[slot] <= 1'b0;
          cmd_q[slot] <= load_i;
        end else if (retire && head == index) begin
          valid_q[slot]  <= 1'b0;
          queued_q[slot] <= 1'b0;
        end else begin
          if (take_valid && take_slot == index) queued_q[slot] <= 1'b0;
          if (walk_done_valid && walk_done_slot == index) walk_done_q[slot] <= 1'b1;
          if (nonzero_valid && nonzero_slot == index) nonzero_q[slot] <= 1'b1;
          if (halt && valid_q[slot]) cancelled_q[slot] <= 1'b1;
          if (fail_now && valid_q[slot]) failed_q[slot] <= 1'b1;
        end
        if (setup_valid && setup_slot == index) begin
          rowlen_q[slot] <= setup_rowlen;
          zero_start_q[slot] <= setup_zero_start;
          q_last_q[slot] <= setup_q_last;
          end_byte_q[slot] <= setup_end_byte;
        end
      end
      if (alloc) alloc_ptr_q <= alloc_ptr_q + SlotWidth'(1);
      if (retire) retire_ptr_q <= retire_ptr_q + SlotWidth'(1);
    end
  end

  // In-order done
  always_comb begin
    load_done_o = '0;
    load_done_o.tag = cmd_q[head].tag;
    load_done_o.all_zero = cmd_q[head].zero_detect && !nonzero_q[head];
    load_done_o.error = failed_q[head];
    load_done_o.error_index = failed_q[head] ? err_index_q : ev_pkg::NoShard;
  end
  // A command that retires in the first cycle of a halt or stop is still reported. Only
  // the slots cancelled by it, from the next cycle on, are not.
  assign load_done_valid_o = retire && !cancelled_q[head];

  // The busy flags of the return path and the realigner are taken a cycle late. Each
  // can only turn busy while an ID of a read, or the return path before it, is busy.
  logic ret_busy_q;
  logic align_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_busy_q   <= 1'b0;
      align_busy_q <= 1'b0;
    end else begin
      ret_busy_q   <= ret_busy;
      align_busy_q <= align_busy;
    end
  end

  assign idle_o = active_q && (valid_q == '0) && !walk_busy && !split_busy && !issue_busy &&
      !ret_busy_q && !align_busy_q && !wrmux_busy && !ptab_busy && !desc_outstanding &&
      !err_event_q;

  // Assertions
  a_load_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_valid_i && !load_ready_o |=> load_valid_i && $stable(
      load_i
  ))
  else $error("ev_rdma: load command dropped or changed before it was accepted");

  a_no_done_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_done_valid_o |-> !idle_o)
  else $error("ev_rdma: load_done while idle");

  // A slot counts its reads on their IDs, and the beats that its freed IDs left in the
  // realigner's skid and output registers and the write queue. A beat in the lookup
  // register still holds its ID, which is freed a cycle after the last beat leaves it.
  for (genvar slot = 0; slot < CmdSlots; slot++) begin : g_count_check
    a_count_no_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[slot] <= CountWidth'(Cfg.max_reads + 8))
    else $error("ev_rdma: count of slot %0d out of range", slot);
  end

  // A descriptor fetch belongs to no job and can return in the cycle of a job start, so
  // the one ID it holds until its beat has passed the lookup stage is allowed
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_i |-> (valid_q == '0) && ($countones(
      ids_busy
  ) <= 32'(desc_outstanding)) && !ptr_valid && !data_valid && !align_busy && !wrmux_busy)
  else $error("ev_rdma: job started with loads in progress");

  // Only a write already offered and not taken in a halt or stop cycle may stay. A write
  // taken in that cycle leaves the queue, and the entry behind it must be dropped.
  a_no_write_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halt |=> !spad_wr_valid_o || $past(
      spad_wr_valid_o && !spad_wr_ready_i
  ))
  else $error("ev_rdma: scratchpad write presented after a stop");

  a_r_beat_for_busy_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_rsp_i.r_valid && m_axi_req_o.r_ready |-> ids_busy[IdIndexWidth'(m_axi_rsp_i.r.id)])
  else $error("ev_rdma: read beat for an ID with no burst outstanding");

  a_reads_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(ids_busy) <= Cfg.max_reads)
  else $error("ev_rdma: more reads in flight than allowed");

  a_cfg_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_pkg::cfg_legal(Cfg))
  else $error("ev_rdma: illegal build configuration");
endmodule
