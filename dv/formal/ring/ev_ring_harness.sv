// ev_csr in a model of its surroundings, with the ring ordering and job accounting checks

module ev_ring_harness
  import ev_ring_pkg::*;
#(
    parameter int unsigned NumActive = 2,
    parameter int unsigned LgRing = 1,
    parameter int unsigned LgCq = 1,
    parameter bit FetchErrors = 1'b1,
    // Cycles of reset at the start of a proof: two is what the reset synchronizer in
    // front of ev_csr gives, one is the shortest reset that the block must survive
    parameter int unsigned ResetCycles = 2,
    // Let the host also write Q_TAIL back to the head (the dispatch_queued proof)
    parameter bit TailRewind = 1'b0
) (
    input logic    clk_i,
    input logic    rst_ni,
    input choice_t choice_i,

    // Events counted by the simulation testbench
    output logic dispatch_o,
    output logic record_o,
    output logic record_aborted_o,
    output logic record_fetch_error_o,
    output logic ack_o,
    output logic rerun_after_abort_o,
    output logic ring_wrap_o,
    output logic cq_full_o,
    output logic overlap_o
);

  localparam int unsigned RingIndexWidth = ev_pkg::RingIndexWidth;
  localparam int unsigned QueueWidth = ev_pkg::QueueWidth;
  localparam int unsigned RegAddrWidth = ev_csr_regs_pkg::RegAddrWidth;
  localparam int unsigned RegDataWidth = ev_csr_regs_pkg::RegDataWidth;
  localparam int unsigned DescShift = $clog2(ev_pkg::DescBytes);
  localparam int unsigned CplShift = $clog2(ev_pkg::CplBytes);

  typedef logic [RingIndexWidth-1:0] ring_index_t;
  typedef logic [RegAddrWidth-1:0] reg_addr_t;
  typedef logic [RegDataWidth-1:0] reg_data_t;
  typedef logic [ev_pkg::TagWidth-1:0] tag_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [NumActive-1:0] queue_set_t;
  typedef logic [ev_pkg::HostAddrWidth-1:0] host_addr_t;

  localparam ring_index_t RingMask = ring_index_t'((1 << LgRing) - 1);
  localparam ring_index_t CqMask = ring_index_t'((1 << LgCq) - 1);
  localparam int unsigned QueueSizeSteps = (LgRing != 1) ? NumActive : 0;
  localparam int unsigned InitSteps = QueueSizeSteps + ((LgCq != 1) ? 1 : 0);

  function automatic reg_addr_t queue_reg(logic [ActiveWidth-1:0] queue, int unsigned offset);
    return reg_addr_t'(ev_csr_regs_pkg::QueueFirst + 32'(queue) * ev_csr_regs_pkg::QueueStride +
                       offset);
  endfunction

  // Device under test
  ev_pkg::axil_req_t                               axil_req;
  ev_pkg::axil_rsp_t                               axil_rsp;
  ev_pkg::desc_fetch_req_t                         fetch_req;
  logic                                            fetch_req_valid;
  logic                                            fetch_req_ready;
  ev_pkg::desc_fetch_rsp_t                         fetch_rsp;
  logic                                            fetch_rsp_valid;
  logic                                            fetch_rsp_ready;
  ev_pkg::job_t                                    job;
  logic                                            job_valid;
  logic                                            job_ready;
  logic                                            job_abort;
  ev_pkg::job_end_t                                job_end;
  logic                                            job_end_valid;
  logic                                            job_end_ready;
  ev_pkg::cpl_write_req_t                          cpl_req;
  logic                                            cpl_req_valid;
  logic                                            cpl_req_ready;
  ev_pkg::cpl_write_rsp_t                          cpl_rsp;
  logic                                            cpl_rsp_valid;
  logic                                            cpl_rsp_ready;
  logic                                            runnable;
  logic                                            busy;
  logic                                            axil_pending;
  logic                    [ev_pkg::NumQueues-1:0] irq;

  ev_csr #(
      .Cfg(ev_pkg::EvCfgDefault)
  ) u_csr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .jobs_built_i     ('1),
      .axil_req_i       (axil_req),
      .axil_rsp_o       (axil_rsp),
      .fetch_req_o      (fetch_req),
      .fetch_req_valid_o(fetch_req_valid),
      .fetch_req_ready_i(fetch_req_ready),
      .fetch_rsp_i      (fetch_rsp),
      .fetch_rsp_valid_i(fetch_rsp_valid),
      .fetch_rsp_ready_o(fetch_rsp_ready),
      .job_o            (job),
      .job_valid_o      (job_valid),
      .job_ready_i      (job_ready),
      .job_abort_o      (job_abort),
      .job_end_i        (job_end),
      .job_end_valid_i  (job_end_valid),
      .job_end_ready_o  (job_end_ready),
      .cpl_req_o        (cpl_req),
      .cpl_req_valid_o  (cpl_req_valid),
      .cpl_req_ready_i  (cpl_req_ready),
      .cpl_rsp_i        (cpl_rsp),
      .cpl_rsp_valid_i  (cpl_rsp_valid),
      .cpl_rsp_ready_o  (cpl_rsp_ready),
      .hold_i           (1'b0),
      .irq_flush_i      (choice_i.irq_flush),
      .runnable_o       (runnable),
      .busy_o           (busy),
      .axil_pending_o   (axil_pending),
      .irq_o            (irq)
  );

  // Environment models
  logic      host_ready;
  logic      host_start;
  logic      host_effect;
  reg_addr_t pick_addr;
  reg_data_t pick_data;

  ev_ring_host u_host (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (host_start),
      .addr_i          (pick_addr),
      .data_i          (pick_data),
      .aw_late_i       (choice_i.host_aw_late),
      .w_late_i        (choice_i.host_w_late),
      .b_ready_i       (choice_i.host_b_ready),
      .ready_o         (host_ready),
      .response_first_o(host_effect),
      .axil_req_o      (axil_req),
      .axil_rsp_i      (axil_rsp)
  );

  ev_ring_seq_model u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ready_choice_i (choice_i.seq_ready),
      .end_choice_i   (choice_i.seq_end),
      .status_choice_i(choice_i.seq_status),
      .job_i          (job),
      .job_valid_i    (job_valid),
      .job_ready_o    (job_ready),
      .job_abort_i    (job_abort),
      .job_end_o      (job_end),
      .job_end_valid_o(job_end_valid),
      .job_end_ready_i(job_end_ready)
  );

  ev_ring_fetch_model #(
      .FetchErrors(FetchErrors)
  ) u_fetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_choice_i  (choice_i.fetch_ready),
      .go_choice_i     (choice_i.fetch_go),
      .pick_choice_i   (choice_i.fetch_pick),
      .error_choice_i  (choice_i.fetch_error),
      .payload_choice_i(choice_i.fetch_payload),
      .req_i           (fetch_req),
      .req_valid_i     (fetch_req_valid),
      .req_ready_o     (fetch_req_ready),
      .rsp_o           (fetch_rsp),
      .rsp_valid_o     (fetch_rsp_valid),
      .rsp_ready_i     (fetch_rsp_ready)
  );

  ev_ring_cpl_model u_cpl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ready_choice_i(choice_i.cpl_ready),
      .go_choice_i   (choice_i.cpl_go),
      .req_i         (cpl_req),
      .req_valid_i   (cpl_req_valid),
      .req_ready_o   (cpl_req_ready),
      .rsp_o         (cpl_rsp),
      .rsp_valid_o   (cpl_rsp_valid),
      .rsp_ready_i   (cpl_rsp_ready)
  );

  // Tracked state
  logic                    [            2:0] init_step_q;
  write_kind_e                               cur_kind_q;
  logic                    [ActiveWidth-1:0] cur_queue_q;
  logic                                      cur_flag_q;
  logic                                      cur_rewind_q;

  logic                                      ctrl_on_q;
  logic                                      ctrl_sure_q;
  ring_index_t                               cq_prod_q;
  logic                                      cq_phase_q;
  ring_index_t                               cq_cons_q;
  ring_index_t                               cq_cons_new_q;
  logic                                      cq_cons_inflight_q;

  queue_set_t                                surely_on_q;
  queue_set_t                                surely_off_q;
  queue_set_t                                disable_inflight_q;
  queue_set_t                                aborting_q;
  queue_set_t                                abort_effect_q;
  queue_set_t                                irq_enabled_q;
  queue_set_t                                irq_prev_q;
  queue_set_t                                tail_inflight_q;
  queue_set_t                                fetch_busy_q;
  queue_set_t                                fetch_stale_q;
  queue_set_t                                buf_error_q;
  queue_set_t                                aborted_record_q;
  queue_set_t                                wrapped_q;
  ring_index_t             [  NumActive-1:0] tail_q;
  ring_index_t             [  NumActive-1:0] tail_new_q;
  ring_index_t             [  NumActive-1:0] head_q;
  ring_index_t             [  NumActive-1:0] record_next_q;
  ring_index_t             [  NumActive-1:0] buf_ring_q;
  tag_t                    [  NumActive-1:0] buf_tag_q;
  buf_state_e              [  NumActive-1:0] buf_state_q;
  count_t                  [  NumActive-1:0] error_grace_q;
  count_t                  [  NumActive-1:0] halt_grace_q;
  count_t                  [  NumActive-1:0] fetch_stall_q;
  count_t                  [  NumActive-1:0] ack_stall_q;

  logic                                      out_valid_q;
  logic                    [ QueueWidth-1:0] out_queue_q;
  ring_index_t                               out_ring_q;
  tag_t                                      out_tag_q;
  out_phase_e                                out_phase_q;
  ev_pkg::cpl_status_e                       out_end_status_q;
  logic                                      out_abort_seen_q;
  logic                                      out_abort_effect_q;
  logic                                      rec_valid_q;
  logic                                      rec_fetch_error_q;
  logic                    [ QueueWidth-1:0] rec_queue_q;

  count_t                                    end_stall_q;
  count_t                                    record_stall_q;
  count_t                                    dispatch_stall_q;
  count_t                                    forward_stall_q;

  logic                                      fetch_valid_prev_q;
  logic                                      fetch_fire_prev_q;
  ev_pkg::desc_fetch_req_t                   fetch_req_prev_q;
  logic                                      job_valid_prev_q;
  logic                                      job_fire_prev_q;
  ev_pkg::job_t                              job_prev_q;
  logic                                      cpl_valid_prev_q;
  logic                                      cpl_fire_prev_q;
  ev_pkg::cpl_write_req_t                    cpl_req_prev_q;
  logic                                      abort_prev_q;
  logic                                      end_fire_prev_q;

  // Handshakes and transfer starts
  logic                                      fetch_fire;
  logic                                      fetch_start;
  logic                                      fetch_rsp_fire;
  logic                                      job_fire;
  logic                                      job_start;
  logic                                      end_fire;
  logic                                      cpl_fire;
  logic                                      cpl_start;
  logic                                      cpl_rsp_fire;

  assign fetch_fire = fetch_req_valid && fetch_req_ready;
  assign fetch_start = fetch_req_valid && (!fetch_valid_prev_q || fetch_fire_prev_q);
  assign fetch_rsp_fire = fetch_rsp_valid && fetch_rsp_ready;
  assign job_fire = job_valid && job_ready;
  assign job_start = job_valid && (!job_valid_prev_q || job_fire_prev_q);
  assign end_fire = job_end_valid && job_end_ready;
  assign cpl_fire = cpl_req_valid && cpl_req_ready;
  assign cpl_start = cpl_req_valid && (!cpl_valid_prev_q || cpl_fire_prev_q);
  assign cpl_rsp_fire = cpl_rsp_valid && cpl_rsp_ready;

  logic                [QueueWidth-1:0] fetch_queue;
  logic                [QueueWidth-1:0] job_queue;
  logic                [QueueWidth-1:0] rsp_queue;
  logic                [           7:0] record_queue;
  ring_index_t                          record_ring;
  ev_pkg::cpl_status_e                  record_status;

  assign fetch_queue = fetch_req.queue;
  assign job_queue = job.queue;
  assign rsp_queue = fetch_rsp.queue;
  assign record_queue = cpl_req.record.queue;
  assign record_ring = cpl_req.record.ring_index;
  assign record_status = ev_pkg::cpl_status_e'(cpl_req.record.status);

  // Host menu
  logic                          init_done;
  write_kind_e                   pick_kind;
  logic        [ActiveWidth-1:0] pick_queue;
  logic                          pick_queue_ok;
  ring_index_t                   pick_tail;
  ring_index_t                   pick_cons;
  queue_set_t                    enable_allowed;
  queue_set_t                    abort_allowed;
  queue_set_t                    tail_allowed;
  queue_set_t                    fetch_error_pending;
  ring_index_t                   tail_step;
  ring_index_t                   cq_cons_step;
  ring_index_t                   cq_cons_written;
  ring_index_t [  NumActive-1:0] tail_written;
  logic                          pick_rewind;
  logic                          tail_pick_allowed;
  ring_index_t [  NumActive-1:0] head_now;

  assign init_done = (32'(init_step_q) >= InitSteps);
  assign pick_queue = init_done ? ActiveWidth'(choice_i.host_queue) : ActiveWidth'(init_step_q);
  assign pick_queue_ok = (32'(pick_queue) < NumActive);
  assign tail_step = (choice_i.host_flag && LgRing > 1) ? ring_index_t'(2) : ring_index_t'(1);
  assign pick_rewind = TailRewind && choice_i.host_weight[0];
  assign tail_pick_allowed = pick_queue_ok && (pick_rewind || tail_allowed[pick_queue]);
  assign pick_tail = pick_rewind ? head_now[pick_queue] :
      (tail_written[pick_queue] + tail_step) & RingMask;
  assign cq_cons_written = cq_cons_inflight_q ? cq_cons_new_q : cq_cons_q;
  assign cq_cons_step = (cq_cons_written == cq_prod_q) ? '0 : ring_index_t'(1);
  assign pick_cons = choice_i.host_flag ? cq_prod_q : ((cq_cons_written + cq_cons_step) & CqMask);

  always_comb begin
    for (int unsigned queue = 0; queue < NumActive; queue++) begin
      tail_written[queue] = tail_inflight_q[queue] ? tail_new_q[queue] : tail_q[queue];
      fetch_error_pending[queue] = (buf_state_q[queue] != BufEmpty && buf_error_q[queue]) ||
          (rec_valid_q && rec_fetch_error_q && 32'(rec_queue_q) == queue);
      enable_allowed[queue] = !aborting_q[queue] && (surely_on_q[queue] || surely_off_q[queue]) &&
          !fetch_error_pending[queue] && (halt_grace_q[queue] == '0);
      abort_allowed[queue] = irq_enabled_q[queue] && !irq[queue] && !aborting_q[queue];
      // Submit only into slots that records show software owns
      tail_allowed[queue] =
          (32'((tail_written[queue] - record_next_q[queue]) & RingMask) + 32'(tail_step) <
           (1 << LgRing));
    end
  end

  always_comb begin
    pick_kind = WrNone;
    if (!init_done) begin
      pick_kind = (32'(init_step_q) < QueueSizeSteps) ? WrQueueSize : WrCqSize;
    end else begin
      case (choice_i.host_menu)
        MenuCtrl: pick_kind = WrCtrl;
        MenuEnable: if (pick_queue_ok && enable_allowed[pick_queue]) pick_kind = WrEnable;
        MenuPause: if (pick_queue_ok) pick_kind = WrPause;
        MenuAbort: if (pick_queue_ok && abort_allowed[pick_queue]) pick_kind = WrAbort;
        MenuTail: if (tail_pick_allowed) pick_kind = WrTail;
        MenuConsume: pick_kind = WrConsume;
        MenuIrq: begin
          if (pick_queue_ok && !irq_enabled_q[pick_queue]) pick_kind = WrIrqEnable;
          else if (pick_queue_ok && irq[pick_queue] && !aborting_q[pick_queue])
            pick_kind = WrIrqClear;
        end
        default: pick_kind = WrNone;
      endcase
    end
  end

  assign host_start = host_ready && (pick_kind != WrNone);

  always_comb begin
    pick_addr = '0;
    pick_data = '0;
    case (pick_kind)
      WrCtrl: begin
        pick_addr = reg_addr_t'(ev_csr_regs_pkg::RegCtrl);
        pick_data[ev_csr_regs_pkg::CtrlEnableBit] = choice_i.host_flag;
      end
      WrEnable, WrPause, WrAbort: begin
        pick_addr = queue_reg(pick_queue, ev_csr_regs_pkg::QRegCtrl);
        pick_data[ev_csr_regs_pkg::QCtrlWeightShift+:ev_csr_regs_pkg::QCtrlWeightWidth] =
            choice_i.host_weight;
        pick_data[ev_csr_regs_pkg::QCtrlEnableBit] = (pick_kind == WrEnable) ||
            (pick_kind == WrAbort && choice_i.host_flag);
        pick_data[ev_csr_regs_pkg::QCtrlAbortBit] = (pick_kind == WrAbort);
      end
      WrTail: begin
        pick_addr = queue_reg(pick_queue, ev_csr_regs_pkg::QRegTail);
        pick_data = reg_data_t'(pick_tail);
      end
      WrConsume: begin
        pick_addr = reg_addr_t'(ev_csr_regs_pkg::RegCqCons);
        pick_data = reg_data_t'(pick_cons);
      end
      WrIrqEnable: begin
        pick_addr = queue_reg(pick_queue, ev_csr_regs_pkg::QRegIrqEnable);
        pick_data[ev_csr_regs_pkg::IrqAbortDoneBit] = 1'b1;
      end
      WrIrqClear: begin
        pick_addr = queue_reg(pick_queue, ev_csr_regs_pkg::QRegIrqStatus);
        pick_data[ev_csr_regs_pkg::IrqAbortDoneBit] = 1'b1;
      end
      WrQueueSize: begin
        pick_addr = queue_reg(pick_queue, ev_csr_regs_pkg::QRegSize);
        pick_data = reg_data_t'(LgRing);
      end
      WrCqSize: begin
        pick_addr = reg_addr_t'(ev_csr_regs_pkg::RegCqSize);
        pick_data = reg_data_t'(LgCq);
      end
      default: ;
    endcase
  end

  // Write events per queue: a write may take effect from its start until its first BVALID
  queue_set_t disable_start;
  queue_set_t disable_effect;
  queue_set_t enable_start;
  queue_set_t enable_effect;
  queue_set_t abort_start;
  queue_set_t abort_effect;
  queue_set_t tail_start;
  queue_set_t tail_effect;
  queue_set_t irq_enable_effect;
  queue_set_t irq_rise;
  queue_set_t ack;
  queue_set_t halt_now;
  logic       ctrl_start;
  logic       ctrl_effect;
  logic       consume_start;
  logic       consume_effect;

  always_comb begin
    for (int unsigned queue = 0; queue < NumActive; queue++) begin
      disable_start[queue] = host_start && (pick_kind == WrPause || pick_kind == WrAbort) &&
          32'(pick_queue) == queue;
      disable_effect[queue] = host_effect && (cur_kind_q == WrPause || cur_kind_q == WrAbort) &&
          32'(cur_queue_q) == queue;
      enable_start[queue] = host_start && pick_kind == WrEnable && 32'(pick_queue) == queue;
      enable_effect[queue] = host_effect && cur_kind_q == WrEnable && 32'(cur_queue_q) == queue;
      abort_start[queue] = host_start && pick_kind == WrAbort && 32'(pick_queue) == queue;
      abort_effect[queue] = host_effect && cur_kind_q == WrAbort && 32'(cur_queue_q) == queue;
      tail_start[queue] = host_start && pick_kind == WrTail && 32'(pick_queue) == queue;
      tail_effect[queue] = host_effect && cur_kind_q == WrTail && 32'(cur_queue_q) == queue;
      irq_enable_effect[queue] = host_effect && cur_kind_q == WrIrqEnable &&
          32'(cur_queue_q) == queue;
      irq_rise[queue] = irq[queue] && !irq_prev_q[queue];
      ack[queue] = irq_rise[queue] && aborting_q[queue];
      halt_now[queue] = cpl_rsp_fire && rec_valid_q && rec_fetch_error_q &&
          32'(rec_queue_q) == queue;
    end
  end

  assign ctrl_start = host_start && pick_kind == WrCtrl;
  assign ctrl_effect = host_effect && cur_kind_q == WrCtrl;
  assign consume_start = host_start && pick_kind == WrConsume;
  assign consume_effect = host_effect && cur_kind_q == WrConsume;

  // Completion ring occupancy. A record that has been offered and not yet answered
  // holds the slot at CQ_PROD, so a job dispatched beside it needs a second free slot.
  ring_index_t cq_next;
  ring_index_t cq_need;
  logic        cq_free_old;
  logic        cq_free_any;

  function automatic logic cq_has_room(ring_index_t cons, ring_index_t need);
    return 32'((cq_prod_q - cons) & CqMask) + 32'(need) < (1 << LgCq);
  endfunction

  assign cq_next = (cq_prod_q + 1'b1) & CqMask;
  assign cq_need = rec_valid_q ? ring_index_t'(2) : ring_index_t'(1);
  assign cq_free_old = (cq_next != cq_cons_q);
  assign cq_free_any = cq_has_room(
      cq_cons_q, cq_need
  ) || (cq_cons_inflight_q && cq_has_room(
      cq_cons_new_q, cq_need
  ));

  // Record owner: the ended job, or a fetch error that the harness saw arrive
  logic record_for_job;
  logic record_job_match;
  logic record_error_match;
  logic record_queue_ok;

  assign record_queue_ok = (32'(record_queue) < NumActive);
  assign record_for_job = out_valid_q && out_phase_q == OutEnded;
  assign record_job_match = 32'(record_queue) == 32'(out_queue_q) && record_ring == out_ring_q &&
      cpl_req.record.tag == out_tag_q && (record_status == out_end_status_q ||
      (record_status == ev_pkg::CplAborted && out_abort_seen_q));
  assign record_error_match = !out_valid_q && record_queue_ok &&
      record_status == ev_pkg::CplFetchError && cpl_req.record.tag == '0 &&
      buf_state_q[record_queue[ActiveWidth-1:0]] != BufEmpty &&
      buf_error_q[record_queue[ActiveWidth-1:0]] &&
      record_ring == buf_ring_q[record_queue[ActiveWidth-1:0]];

  logic record_error_start;
  assign record_error_start = cpl_start && !record_for_job && record_error_match;

  // Ring not empty and tail write-back in flight, as the rewind mode counts them
  queue_set_t                    count_filled;
  queue_set_t                    rewind_inflight;

  // Fetch slot the queue may ask for
  logic                          fetch_queue_ok;
  logic        [ActiveWidth-1:0] fq;
  logic                          fetch_head_step;
  ring_index_t                   fetch_expected;
  logic                          fetch_buffer_busy;
  logic                          fetch_ring_nonempty;

  logic                          job_queue_ok;
  logic        [ActiveWidth-1:0] jq;

  assign job_queue_ok = (32'(job_queue) < NumActive);
  assign jq = job_queue[ActiveWidth-1:0];
  assign fetch_queue_ok = (32'(fetch_queue) < NumActive);
  assign fq = fetch_queue[ActiveWidth-1:0];
  assign fetch_head_step = (job_start && job_queue == fetch_queue) ||
      (buf_state_q[fq] != BufEmpty && buf_error_q[fq]);
  assign fetch_expected = (head_q[fq] + ring_index_t'(fetch_head_step)) & RingMask;
  assign fetch_buffer_busy = buf_state_q[fq] != BufEmpty && !buf_error_q[fq] &&
      !(job_start && job_queue == fetch_queue);
  assign fetch_ring_nonempty = TailRewind ? count_filled[fq] :
      ((fetch_expected != tail_q[fq]) || (tail_inflight_q[fq] && fetch_expected != tail_new_q[fq]));

  // Ring bases keep their reset value of zero, so an address gives the slot
  logic fetch_address_ok;
  logic record_address_ok;

  assign fetch_address_ok  = fetch_req.addr == host_addr_t'(fetch_req.ring_index) << DescShift;
  assign record_address_ok = cpl_req.addr == host_addr_t'(cq_prod_q) << CplShift;

  // Progress conditions
  queue_set_t dispatch_candidate;
  logic       dispatch_stall;
  logic       record_stall;
  logic       end_stall;
  logic       forward_stall;
  queue_set_t fetch_stall;
  queue_set_t ack_stall;

  always_comb begin
    for (int unsigned queue = 0; queue < NumActive; queue++) begin
      dispatch_candidate[queue] = buf_state_q[queue] == BufFresh && surely_on_q[queue] &&
          (!TailRewind || (count_filled[queue] && !rewind_inflight[queue]));
      fetch_stall[queue] = ctrl_sure_q && ctrl_on_q &&
          surely_on_q[queue] && buf_state_q[queue] == BufEmpty && !fetch_busy_q[queue] &&
          !tail_inflight_q[queue] &&
          (TailRewind ? count_filled[queue] : tail_q[queue] != head_q[queue]) &&
          halt_grace_q[queue] == '0 && error_grace_q[queue] == '0 &&
          !(rec_valid_q && rec_fetch_error_q && 32'(rec_queue_q) == queue) && !fetch_req_valid;
      ack_stall[queue] = aborting_q[queue] && abort_effect_q[queue] &&
          !(out_valid_q && 32'(out_queue_q) == queue) &&
          !(rec_valid_q && 32'(rec_queue_q) == queue) && !fetch_busy_q[queue] &&
          !(buf_state_q[queue] != BufEmpty && buf_error_q[queue]) && !irq_rise[queue];
    end
  end

  assign dispatch_stall = !out_valid_q && !rec_valid_q && ctrl_sure_q && ctrl_on_q && cq_free_old &&
      (|dispatch_candidate) && !job_start && !cpl_start;
  assign record_stall = out_valid_q && out_phase_q == OutEnded && !rec_valid_q && !cpl_start;
  assign end_stall = job_end_valid && !job_end_ready;
  assign forward_stall = out_valid_q && out_phase_q == OutRun &&
      out_abort_effect_q && !job_abort && !job_end_valid;

  // Harness state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_step_q <= '0;
      cur_kind_q <= WrNone;
      cur_queue_q <= '0;
      cur_flag_q <= 1'b0;
      cur_rewind_q <= 1'b0;
      ctrl_on_q <= 1'b0;
      ctrl_sure_q <= 1'b1;
      cq_prod_q <= '0;
      cq_phase_q <= 1'b1;
      cq_cons_q <= '0;
      cq_cons_new_q <= '0;
      cq_cons_inflight_q <= 1'b0;
      surely_on_q <= '0;
      surely_off_q <= '1;
      disable_inflight_q <= '0;
      aborting_q <= '0;
      abort_effect_q <= '0;
      irq_enabled_q <= '0;
      irq_prev_q <= '0;
      tail_inflight_q <= '0;
      fetch_busy_q <= '0;
      fetch_stale_q <= '0;
      buf_error_q <= '0;
      aborted_record_q <= '0;
      wrapped_q <= '0;
      tail_q <= '0;
      tail_new_q <= '0;
      head_q <= '0;
      record_next_q <= '0;
      buf_ring_q <= '0;
      buf_tag_q <= '0;
      buf_state_q <= {NumActive{BufEmpty}};
      error_grace_q <= '0;
      halt_grace_q <= '0;
      fetch_stall_q <= '0;
      ack_stall_q <= '0;
      out_valid_q <= 1'b0;
      out_queue_q <= '0;
      out_ring_q <= '0;
      out_tag_q <= '0;
      out_phase_q <= OutOffer;
      out_end_status_q <= ev_pkg::CplOk;
      out_abort_seen_q <= 1'b0;
      out_abort_effect_q <= 1'b0;
      rec_valid_q <= 1'b0;
      rec_fetch_error_q <= 1'b0;
      rec_queue_q <= '0;
      end_stall_q <= '0;
      record_stall_q <= '0;
      dispatch_stall_q <= '0;
      forward_stall_q <= '0;
      fetch_valid_prev_q <= 1'b0;
      fetch_fire_prev_q <= 1'b0;
      fetch_req_prev_q <= '0;
      job_valid_prev_q <= 1'b0;
      job_fire_prev_q <= 1'b0;
      job_prev_q <= '0;
      cpl_valid_prev_q <= 1'b0;
      cpl_fire_prev_q <= 1'b0;
      cpl_req_prev_q <= '0;
      abort_prev_q <= 1'b0;
      end_fire_prev_q <= 1'b0;
    end else begin
      // Handshake history
      fetch_valid_prev_q <= fetch_req_valid;
      fetch_fire_prev_q <= fetch_fire;
      fetch_req_prev_q <= fetch_req;
      job_valid_prev_q <= job_valid;
      job_fire_prev_q <= job_fire;
      job_prev_q <= job;
      cpl_valid_prev_q <= cpl_req_valid;
      cpl_fire_prev_q <= cpl_fire;
      cpl_req_prev_q <= cpl_req;
      abort_prev_q <= job_abort;
      end_fire_prev_q <= end_fire;
      irq_prev_q <= irq[NumActive-1:0];

      // Host writes
      if (host_start) begin
        cur_kind_q   <= pick_kind;
        cur_queue_q  <= pick_queue;
        cur_flag_q   <= choice_i.host_flag;
        cur_rewind_q <= pick_rewind;
        if (!init_done) init_step_q <= init_step_q + 1'b1;
      end

      // The previous write may take effect in the cycle that the next one starts, so
      // effects are applied before starts
      if (ctrl_effect) begin
        ctrl_on_q   <= cur_flag_q;
        ctrl_sure_q <= 1'b1;
      end
      if (ctrl_start) ctrl_sure_q <= 1'b0;
      if (consume_effect) begin
        cq_cons_q <= cq_cons_new_q;
        cq_cons_inflight_q <= 1'b0;
      end
      if (consume_start) begin
        cq_cons_new_q <= pick_cons;
        cq_cons_inflight_q <= 1'b1;
      end

      // Completion ring producer
      if (cpl_rsp_fire) begin
        cq_prod_q <= cq_next;
        if (cq_next == '0) cq_phase_q <= !cq_phase_q;
      end

      // Outstanding record: the ended job's once it starts, or a fetch error's
      if (cpl_rsp_fire) rec_valid_q <= 1'b0;
      if (cpl_start) begin
        rec_valid_q <= 1'b1;
        rec_fetch_error_q <= !record_for_job;
        rec_queue_q <= record_for_job ? out_queue_q : QueueWidth'(record_queue);
      end

      // Outstanding job, from its dispatch until its record starts
      if (job_start) begin
        out_valid_q <= 1'b1;
        out_queue_q <= job_queue;
        out_ring_q <= job.ring_index;
        out_tag_q <= job.desc.tag;
        out_phase_q <= job_fire ? OutRun : OutOffer;
        out_abort_seen_q <= job_queue_ok && (aborting_q[jq] || abort_start[jq]);
        out_abort_effect_q <= 1'b0;
      end else begin
        if (out_valid_q) begin
          if (|(abort_start & queue_set_t'(1 << out_queue_q))) out_abort_seen_q <= 1'b1;
          if (|(abort_effect & queue_set_t'(1 << out_queue_q))) out_abort_effect_q <= 1'b1;
        end
        if (job_fire && out_phase_q == OutOffer) out_phase_q <= OutRun;
        if (end_fire) begin
          out_phase_q <= OutEnded;
          out_end_status_q <= job_end.status;
        end
        if (cpl_start && record_for_job) out_valid_q <= 1'b0;
      end

      // Stall counters
      end_stall_q <= end_stall ? end_stall_q + 1'b1 : '0;
      record_stall_q <= record_stall ? record_stall_q + 1'b1 : '0;
      dispatch_stall_q <= dispatch_stall ? dispatch_stall_q + 1'b1 : '0;
      forward_stall_q <= forward_stall ? forward_stall_q + 1'b1 : '0;

      // Per queue
      for (int unsigned queue = 0; queue < NumActive; queue++) begin
        fetch_stall_q[queue] <= fetch_stall[queue] ? fetch_stall_q[queue] + 1'b1 : '0;
        ack_stall_q[queue]   <= ack_stall[queue] ? ack_stall_q[queue] + 1'b1 : '0;

        // Enable as the host knows it
        if (disable_effect[queue]) begin
          surely_off_q[queue] <= 1'b1;
          disable_inflight_q[queue] <= 1'b0;
        end
        if (enable_effect[queue]) surely_on_q[queue] <= 1'b1;
        if (abort_effect[queue]) abort_effect_q[queue] <= 1'b1;
        if (ack[queue]) begin
          aborting_q[queue] <= 1'b0;
          abort_effect_q[queue] <= 1'b0;
        end
        if (irq_enable_effect[queue]) irq_enabled_q[queue] <= 1'b1;
        if (disable_start[queue]) begin
          surely_on_q[queue] <= 1'b0;
          disable_inflight_q[queue] <= 1'b1;
        end
        if (enable_start[queue]) surely_off_q[queue] <= 1'b0;
        if (abort_start[queue]) aborting_q[queue] <= 1'b1;

        // Doorbell
        if (tail_effect[queue]) begin
          tail_q[queue] <= tail_new_q[queue];
          tail_inflight_q[queue] <= 1'b0;
        end
        if (tail_start[queue]) begin
          tail_new_q[queue] <= pick_tail;
          tail_inflight_q[queue] <= 1'b1;
        end

        // Head and record order
        if (job_start && 32'(job_queue) == queue)
          head_q[queue] <= (head_q[queue] + 1'b1) & RingMask;
        if (record_error_start && 32'(record_queue) == queue) begin
          head_q[queue] <= (head_q[queue] + 1'b1) & RingMask;
        end
        if (cpl_start && 32'(record_queue) == queue) begin
          record_next_q[queue] <= (record_next_q[queue] + 1'b1) & RingMask;
          if (record_status == ev_pkg::CplAborted) aborted_record_q[queue] <= 1'b1;
          if (record_ring == RingMask) wrapped_q[queue] <= 1'b1;
        end
        if (job_start && 32'(job_queue) == queue) aborted_record_q[queue] <= 1'b0;

        // Fetches in flight
        if (fetch_rsp_fire && 32'(rsp_queue) == queue) fetch_busy_q[queue] <= 1'b0;
        if (fetch_start && 32'(fetch_queue) == queue) begin
          fetch_busy_q[queue] <= 1'b1;
          fetch_stale_q[queue] <= disable_effect[queue] || halt_now[queue] ||
              halt_grace_q[queue] != '0;
        end else if (disable_effect[queue] || halt_now[queue]) begin
          fetch_stale_q[queue] <= 1'b1;
        end

        // Halt after a fetch-error record
        if (halt_now[queue]) begin
          surely_on_q[queue]  <= 1'b0;
          halt_grace_q[queue] <= count_t'(HaltGrace);
        end else if (halt_grace_q[queue] != '0) begin
          halt_grace_q[queue] <= halt_grace_q[queue] - 1'b1;
          if (halt_grace_q[queue] == count_t'(1)) surely_off_q[queue] <= 1'b1;
        end
      end

      // Descriptor buffer entries, events applied in order
      for (int unsigned queue = 0; queue < NumActive; queue++) begin
        buf_state_e state;
        count_t     grace;
        state = buf_state_q[queue];
        grace = error_grace_q[queue];

        if (fetch_rsp_fire && 32'(rsp_queue) == queue && !fetch_stale_q[queue] &&
            !disable_effect[queue] && !halt_now[queue]) begin
          state = (disable_inflight_q[queue] || disable_start[queue]) ? BufMaybe : BufFresh;
          buf_error_q[queue] <= fetch_rsp.error;
          buf_tag_q[queue]   <= fetch_rsp.desc.tag;
          buf_ring_q[queue]  <= fetch_rsp.ring_index;
        end
        if (job_start && 32'(job_queue) == queue) state = BufEmpty;
        if (record_error_start && 32'(record_queue) == queue) state = BufEmpty;
        if (disable_start[queue] && state == BufFresh) state = BufMaybe;
        if (grace != '0) begin
          grace = grace - 1'b1;
          if (grace == '0) state = BufEmpty;
        end
        if (disable_effect[queue] && state == BufMaybe) begin
          if (buf_error_q[queue]) grace = count_t'(FetchErrorGrace);
          else state = BufEmpty;
        end
        if (ack[queue] && buf_error_q[queue]) state = BufEmpty;
        if (halt_now[queue]) state = BufEmpty;
        if (state == BufEmpty) grace = '0;

        buf_state_q[queue]   <= state;
        error_grace_q[queue] <= grace;
      end
    end
  end

  // Descriptors queued as the host sees them, for dispatch_queued. The ports show a
  // register write one cycle after it lands (its first BVALID), a job dispatch one cycle
  // after it (job_valid_o) and a fetch-error dispatch two cycles after it (its record), so
  // we date each event back to its own cycle before counting.
  ring_index_t [NumActive-1:0] queued_q;
  ring_index_t [NumActive-1:0] queued_before_q;
  ring_index_t [NumActive-1:0] seen_head_q;
  queue_set_t                  landed_prev_q;
  queue_set_t                  landed_head_prev_q;

  queue_set_t                  job_dispatch;
  queue_set_t                  error_dispatch;
  queue_set_t                  landing;
  queue_set_t                  landing_head;
  queue_set_t                  job_queued_ok;
  queue_set_t                  error_queued_ok;
  ring_index_t [NumActive-1:0] head_landing;
  ring_index_t [NumActive-1:0] queued_mid;
  ring_index_t [NumActive-1:0] queued_next;

  always_comb begin
    for (int unsigned queue = 0; queue < NumActive; queue++) begin
      job_dispatch[queue] = job_start && 32'(job_queue) == queue;
      error_dispatch[queue] = cpl_start && record_status == ev_pkg::CplFetchError &&
          32'(record_queue) == queue;
      head_now[queue] = (seen_head_q[queue] + ring_index_t'(job_dispatch[queue]) +
                         ring_index_t'(error_dispatch[queue])) & RingMask;

      // A fetch-error dispatch happened before a write that is seen in this cycle, or in
      // the cycle of the write seen in the last one. Only a write back to the head then
      // keeps the ring empty.
      error_queued_ok[queue] = !error_dispatch[queue] ||
          (landed_prev_q[queue] ? queued_before_q[queue] : queued_q[queue]) != '0;
      queued_mid[queue] = queued_q[queue];
      if (error_dispatch[queue] && !(landed_prev_q[queue] && landed_head_prev_q[queue])) begin
        queued_mid[queue] = (queued_q[queue] - 1'b1) & RingMask;
      end

      // A job dispatched in the cycle that a tail write lands was decided before it. A
      // tail equal to the head being dispatched leaves the ring empty, whether the
      // dispatch goes ahead or is withdrawn.
      head_landing[queue] = (seen_head_q[queue] + ring_index_t'(error_dispatch[queue])) & RingMask;
      landing[queue] = tail_effect[queue];
      landing_head[queue] = tail_effect[queue] && tail_new_q[queue] == head_landing[queue];
      job_queued_ok[queue] = !job_dispatch[queue] || queued_mid[queue] != '0;
      if (landing_head[queue]) queued_next[queue] = '0;
      else if (landing[queue]) begin
        queued_next[queue] = (tail_new_q[queue] - head_landing[queue] -
                              ring_index_t'(job_dispatch[queue])) & RingMask;
      end else begin
        queued_next[queue] = (queued_mid[queue] - ring_index_t'(job_dispatch[queue])) & RingMask;
      end
    end
  end

  // queued_mid is the count that ev_csr's head and tail held in the cycle before, the
  // cycle in which the fetch request now on the port was granted
  always_comb begin
    for (int unsigned queue = 0; queue < NumActive; queue++) begin
      count_filled[queue] = queued_mid[queue] != '0;
      rewind_inflight[queue] = tail_inflight_q[queue] && cur_rewind_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      queued_before_q <= '0;
      seen_head_q <= '0;
      landed_prev_q <= '0;
      landed_head_prev_q <= '0;
    end else begin
      queued_q <= queued_next;
      queued_before_q <= queued_mid;
      seen_head_q <= head_now;
      landed_prev_q <= landing;
      landed_head_prev_q <= landing_head;
    end
  end

  // Checks, each read at its own event
  logic       record_order_holds;
  logic       record_single_holds;
  logic       dispatch_order_holds;
  logic       fetch_slot_holds;
  logic       dispatch_single_holds;
  logic       dispatch_entry_holds;
  logic       record_owner_holds;
  logic       fetch_single_holds;
  logic       dispatch_slot_holds;
  logic       record_slot_holds;
  logic       dispatch_enabled_holds;
  logic       fetch_enabled_holds;
  logic       abort_owner_holds;
  queue_set_t ack_clean_holds;
  queue_set_t ack_expected_holds;

  // Per-queue order
  assign record_order_holds = record_queue_ok &&
      record_ring == record_next_q[record_queue[ActiveWidth-1:0]];
  assign dispatch_order_holds = job_queue_ok && job.ring_index == head_q[jq];
  assign fetch_slot_holds = fetch_queue_ok && fetch_req.ring_index == fetch_expected &&
      fetch_address_ok && !fetch_buffer_busy && fetch_ring_nonempty;

  // Nothing lost or duplicated. A job may be dispatched beside the previous job's
  // record, but not beside a fetch-error record, and records go out one at a time.
  assign dispatch_single_holds = !out_valid_q && !(rec_valid_q && rec_fetch_error_q);
  assign record_single_holds = !rec_valid_q;
  assign dispatch_entry_holds = job_queue_ok && buf_state_q[jq] != BufEmpty && !buf_error_q[jq] &&
      job.desc.tag == buf_tag_q[jq] && job.ring_index == buf_ring_q[jq];
  assign record_owner_holds = record_for_job ? record_job_match : record_error_match;
  assign fetch_single_holds = !fetch_queue_ok || !fetch_busy_q[fq];

  // Completion slots
  assign dispatch_slot_holds = cq_free_any && !(ctrl_sure_q && !ctrl_on_q);
  assign record_slot_holds = cq_free_any && record_address_ok &&
      cpl_req.record.flags[ev_pkg::CplFlagPhase] == cq_phase_q;

  // Abort
  assign dispatch_enabled_holds = !job_queue_ok || !surely_off_q[jq];
  assign fetch_enabled_holds = !fetch_queue_ok || !surely_off_q[fq];
  assign abort_owner_holds = out_valid_q && out_abort_seen_q;
  always_comb begin
    for (int unsigned queue = 0; queue < NumActive; queue++) begin
      ack_clean_holds[queue] = !(out_valid_q && 32'(out_queue_q) == queue) &&
          !(rec_valid_q && 32'(rec_queue_q) == queue) && !fetch_busy_q[queue];
      ack_expected_holds[queue] = aborting_q[queue];
    end
  end


  // Event outputs
  assign dispatch_o = job_start;
  assign record_o = cpl_start;
  assign record_aborted_o = cpl_start && record_status == ev_pkg::CplAborted;
  assign record_fetch_error_o = cpl_start && record_status == ev_pkg::CplFetchError;
  assign ack_o = |ack;
  assign rerun_after_abort_o = job_start && job_queue_ok && aborted_record_q[jq];
  assign ring_wrap_o = cpl_start && record_queue_ok && record_ring == '0 &&
      wrapped_q[record_queue[ActiveWidth-1:0]];
  assign cq_full_o = !out_valid_q && !rec_valid_q && (|dispatch_candidate) && !cq_free_old &&
      !cq_cons_inflight_q;
  assign overlap_o = job_start && rec_valid_q;

  // Lemmas on ev_csr's own state, which the unbounded proofs keep beside their property.
  // They read ev_csr's internal nets, so they follow its names.
  logic [1:0] formal_job_state;
  logic [QueueWidth-1:0] formal_active;
  queue_set_t formal_aborting;
  logic formal_run_owner;
  logic formal_offer_owner;
  logic formal_run_abort;
  assign formal_job_state = u_csr.u_sched.job_state_q;
  assign formal_active = u_csr.u_sched.active_q;
  queue_set_t formal_entry_known;
  queue_set_t formal_enable_known;
  for (genvar queue = 0; queue < NumActive; queue++) begin : g_formal_queue
    logic entry_valid;
    assign formal_aborting[queue] = u_csr.g_queue[queue].u_queue.aborting_q;
    assign entry_valid = u_csr.g_queue[queue].u_queue.entry_valid_q;
    assign formal_enable_known[queue] = !u_csr.g_queue[queue].u_queue.enable_q ||
        !surely_off_q[queue];
    assign formal_entry_known[queue] = !entry_valid || u_csr.entry_error[queue] ||
        (buf_state_q[queue] != BufEmpty && !buf_error_q[queue] &&
         buf_tag_q[queue] == u_csr.entry[queue].tag &&
         buf_ring_q[queue] == ring_index_t'(u_csr.head[queue]));
  end
  assign formal_run_owner = formal_job_state != 2'd2 ||
      (out_valid_q && out_queue_q == formal_active && out_phase_q == OutRun);
  assign formal_offer_owner = formal_job_state != 2'd1 || !job_valid_prev_q ||
      (out_valid_q && out_queue_q == formal_active && out_phase_q == OutOffer);
  assign formal_run_abort = !(formal_job_state == 2'd2 ||
                               (formal_job_state == 2'd1 && job_valid_prev_q)) ||
      32'(formal_active) >= NumActive || !formal_aborting[formal_active[ActiveWidth-1:0]] ||
      out_abort_seen_q;

  // Assertions stay out of the formatter's reach so that one check reads as one line
  // verilog_format: off
`ifdef FORMAL
  // Reset for ResetCycles cycles, then the host runs
  logic [1:0] formal_cycle = '0;
  always_ff @(posedge clk_i) begin
    if (formal_cycle != '1) formal_cycle <= formal_cycle + 1'b1;
  end
  always_comb begin
    if (32'(formal_cycle) < ResetCycles) assume (!rst_ni);
    else assume (rst_ni);
  end

  // Scenario history for the covers
  queue_set_t formal_recorded_q;
  queue_set_t formal_error_recorded_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      formal_recorded_q <= '0;
      formal_error_recorded_q <= '0;
    end else begin
      for (int unsigned queue = 0; queue < NumActive; queue++) begin
        if (cpl_start && 32'(record_queue) == queue) formal_recorded_q[queue] <= 1'b1;
        if (record_error_start && 32'(record_queue) == queue) begin
          formal_error_recorded_q[queue] <= 1'b1;
        end
      end
    end
  end

  logic formal_two_queues;
  logic formal_resume_after_error;
  logic formal_stale_discard;
  logic formal_buffer_dropped;
  assign formal_two_queues = $countones(formal_recorded_q) >= 2;
  assign formal_resume_after_error = job_start && job_queue_ok && formal_error_recorded_q[jq];
  assign formal_stale_discard = fetch_rsp_fire && (32'(rsp_queue) < NumActive) &&
      fetch_stale_q[rsp_queue[ActiveWidth-1:0]];
  always_comb begin
    formal_buffer_dropped = 1'b0;
    for (int unsigned queue = 0; queue < NumActive; queue++) begin
      if (disable_effect[queue] && buf_state_q[queue] == BufMaybe && !buf_error_q[queue]) begin
        formal_buffer_dropped = 1'b1;
      end
    end
  end

  // Yosys takes immediate assertions, so the bounded ones count stall cycles
  queue_set_t fetch_on_time;
  queue_set_t ack_on_time;
  always_comb begin
    for (int unsigned queue = 0; queue < NumActive; queue++) begin
      fetch_on_time[queue] = !(fetch_stall[queue] &&
                               fetch_stall_q[queue] == count_t'(FetchDue - 1));
      ack_on_time[queue] = !(ack_stall[queue] && ack_stall_q[queue] == count_t'(AbortAckDue - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      record_order : assert (!cpl_start || record_order_holds);
      record_single : assert (!cpl_start || record_single_holds);
      dispatch_order : assert (!job_start || dispatch_order_holds);
      fetch_slot : assert (!fetch_start || fetch_slot_holds);

      dispatch_single : assert (!job_start || dispatch_single_holds);
      dispatch_entry : assert (!job_start || dispatch_entry_holds);
      record_owner : assert (!cpl_start || record_owner_holds);
      fetch_single : assert (!fetch_start || fetch_single_holds);
      end_taken : assert (!(end_stall && end_stall_q == count_t'(JobEndTaken - 1)));
      record_due : assert (!(record_stall && record_stall_q == count_t'(RecordDue - 1)));
      dispatch_due : assert (!(dispatch_stall && dispatch_stall_q == count_t'(DispatchDue - 1)));
      fetch_due : assert (&fetch_on_time);

      dispatch_slot : assert (!job_start || dispatch_slot_holds);
      record_slot : assert (!cpl_start || record_slot_holds);

      dispatch_enabled : assert (!job_start || dispatch_enabled_holds);
      fetch_enabled : assert (!fetch_start || fetch_enabled_holds);
      ack_clean : assert (&(~ack | ack_clean_holds));
      ack_expected : assert (&(~irq_rise | ack_expected_holds));
      ack_due : assert (&ack_on_time);
      abort_forward : assert (!(forward_stall &&
                                forward_stall_q == count_t'(AbortForwardDue - 1)));
      abort_owner : assert (!job_abort || abort_owner_holds);
      abort_held : assert (!(abort_prev_q && !end_fire_prev_q) || job_abort);

      fetch_stable : assert (!(fetch_valid_prev_q && !fetch_fire_prev_q) ||
                             (fetch_req_valid && fetch_req == fetch_req_prev_q));
      job_stable : assert (!(job_valid_prev_q && !job_fire_prev_q) ||
                           (job_valid && job == job_prev_q));
      cpl_stable : assert (!(cpl_valid_prev_q && !cpl_fire_prev_q) ||
                           (cpl_req_valid && cpl_req == cpl_req_prev_q));

      lemma_abort_known : assert (&(~formal_aborting | aborting_q));
      lemma_abort_run_owner : assert (formal_run_owner);
      lemma_abort_offer_owner : assert (formal_offer_owner);
      lemma_abort_run : assert (formal_run_abort);
      lemma_entry_known : assert (&formal_entry_known);
      lemma_enable_known : assert (&formal_enable_known);

      cover_first_record : cover (cpl_start);
      cover_aborted_record : cover (record_aborted_o);
      cover_fetch_error_record : cover (record_fetch_error_o);
      cover_ack : cover (ack_o);
      cover_rerun_after_abort : cover (rerun_after_abort_o);
      cover_ring_wrap : cover (ring_wrap_o);
      cover_cq_full : cover (cq_full_o);
      cover_cq_phase : cover (cpl_start && !cq_phase_q);
      cover_two_queues : cover (formal_two_queues);
      cover_resume_after_error : cover (formal_resume_after_error);
      cover_stale_discard : cover (formal_stale_discard);
      cover_buffer_dropped : cover (formal_buffer_dropped);
    end
  end

  // The host writes back the head that it would read, so a dispatch meets the write
  // only in the cycle that the write lands. A write that a dispatch has already
  // overtaken is a backward tail like any other and is left out.
  if (TailRewind) begin : g_rewind
    queue_set_t rewind_landing;
    assign rewind_landing = landing & {NumActive{cur_rewind_q}};

    always_comb begin
      if (rst_ni) assume (&(~rewind_landing | landing_head));
    end

    // Lemmas for the unbounded proof: the event dates above, ev_csr's head and tail
    // against the count, the doorbell data and the port timing of the dates. They read
    // ev_csr_queue's ports and its tail register, and ev_csr_sched's states.
    queue_set_t job_dispatch_q;
    queue_set_t error_dispatch_q;
    queue_set_t error_dispatch_qq;
    queue_set_t tail_write_q;
    queue_set_t lemma_dates;
    queue_set_t lemma_head;
    queue_set_t lemma_tail;
    queue_set_t lemma_write;

    for (genvar queue = 0; queue < NumActive; queue++) begin : g_queue
      logic                                  dispatch;
      logic                                  entry_error;
      logic                                  tail_write;
      logic [ev_csr_regs_pkg::SlotWidth-1:0] head;
      logic [ev_csr_regs_pkg::SlotWidth-1:0] tail;
      ring_index_t                           held;

      assign dispatch = u_csr.g_queue[queue].u_queue.dispatch_i;
      assign entry_error = u_csr.g_queue[queue].u_queue.entry_error_o;
      assign tail_write = u_csr.g_queue[queue].u_queue.write_valid_i &&
          u_csr.g_queue[queue].u_queue.write_addr_i == queue_reg(queue, ev_csr_regs_pkg::QRegTail);
      assign head = u_csr.g_queue[queue].u_queue.head_o;
      assign tail = u_csr.g_queue[queue].u_queue.tail_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          job_dispatch_q[queue] <= 1'b0;
          error_dispatch_q[queue] <= 1'b0;
          error_dispatch_qq[queue] <= 1'b0;
          tail_write_q[queue] <= 1'b0;
        end else begin
          job_dispatch_q[queue] <= dispatch && !entry_error;
          error_dispatch_q[queue] <= dispatch && entry_error;
          error_dispatch_qq[queue] <= error_dispatch_q[queue];
          tail_write_q[queue] <= tail_write;
        end
      end

      // A fetch-error dispatch of the last cycle is not counted yet
      assign held = (queued_next[queue] -
                     ring_index_t'(error_dispatch_q[queue] && !landing_head[queue])) & RingMask;
      assign lemma_dates[queue] = job_dispatch[queue] == job_dispatch_q[queue] &&
          error_dispatch[queue] == error_dispatch_qq[queue] &&
          landing[queue] == tail_write_q[queue];
      assign lemma_head[queue] = ring_index_t'(head) ==
          ((head_now[queue] + ring_index_t'(error_dispatch_q[queue])) & RingMask);
      assign lemma_tail[queue] = ((ring_index_t'(tail) - ring_index_t'(head)) & RingMask) == held &&
          (ring_index_t'(tail) & ~RingMask) == '0 && (ring_index_t'(head) & ~RingMask) == '0;
      assign lemma_write[queue] = (tail_new_q[queue] & ~RingMask) == '0 && (!tail_write ||
          (tail_inflight_q[queue] &&
           u_csr.g_queue[queue].u_queue.write_data_i == reg_data_t'(tail_new_q[queue])));
    end

    // The port timing that the dates rest on, against ev_csr_sched's job and record
    // states. Only a fetch-error record carries FETCH_ERROR.
    logic [1:0] sched_job_state;
    logic [1:0] sched_record_state;
    logic       sched_fetch_error;
    logic       record_addr_q;
    logic       lemma_sched;

    assign sched_job_state = u_csr.u_sched.job_state_q;
    assign sched_record_state = u_csr.u_sched.record_state_q;
    assign sched_fetch_error = u_csr.u_sched.active_fetch_error_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) record_addr_q <= 1'b0;
      else record_addr_q <= sched_record_state == 2'd1;
    end

    assign lemma_sched = !(job_fire_prev_q && sched_job_state == 2'd1) &&
        (sched_job_state != 2'd1 || job_valid_prev_q || |job_dispatch_q) &&
        !(cpl_fire_prev_q && sched_record_state == 2'd2) &&
        (sched_record_state != 2'd2 || cpl_valid_prev_q || record_addr_q) &&
        (!(sched_job_state == 2'd1 || sched_job_state == 2'd2) || !sched_fetch_error) &&
        (sched_job_state != 2'd3 || !sched_fetch_error || sched_record_state == 2'd1) &&
        (sched_record_state != 2'd1 || sched_fetch_error == |error_dispatch_q) &&
        u_csr.u_sched.end_q.status != ev_pkg::CplFetchError &&
        u_seq.end_q.status != ev_pkg::CplFetchError &&
        (sched_record_state < 2'd2 || u_csr.u_sched.record_fetch_error_q ==
         (u_csr.u_sched.cpl_q.record.status == ev_pkg::CplFetchError));

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        dispatch_queued : assert (&(job_queued_ok & error_queued_ok));
        lemma_rewind_sched : assert (lemma_sched);
        lemma_rewind_dates : assert (&lemma_dates);
        lemma_rewind_head : assert (&lemma_head);
        lemma_rewind_tail : assert (&lemma_tail);
        lemma_rewind_write : assert (&lemma_write);

        // abc pdr proves each assertion on its own, so the unbounded task proves the
        // property and its lemmas as one
        dispatch_queued_lemmas : assert (&(job_queued_ok & error_queued_ok) && &lemma_dates &&
                                         &lemma_head && &lemma_tail && &lemma_write &&
                                         lemma_sched);

        cover_rewind_job : cover (|(rewind_landing & job_dispatch));
        cover_rewind_error : cover (|(landed_prev_q & landed_head_prev_q & error_dispatch));
      end
    end
  end

  // A completion ring of two slots holds one record, so no job can run beside it
  if (LgCq > 1) begin : g_overlap_cover
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        cover_overlap : cover (overlap_o);
      end
    end
  end
`else
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Per-queue order
  record_order : assert property (cpl_start |-> record_order_holds);
  record_single : assert property (cpl_start |-> record_single_holds);
  dispatch_order : assert property (job_start |-> dispatch_order_holds);
  fetch_slot : assert property (fetch_start |-> fetch_slot_holds);

  // Nothing lost or duplicated
  dispatch_single : assert property (job_start |-> dispatch_single_holds);
  dispatch_entry : assert property (job_start |-> dispatch_entry_holds);
  record_owner : assert property (cpl_start |-> record_owner_holds);
  fetch_single : assert property (fetch_start |-> fetch_single_holds);
  dispatch_queued : assert property (&(job_queued_ok & error_queued_ok));
  end_taken : assert property (job_end_valid |-> ##[0:JobEndTaken-1] job_end_ready);
  record_due : assert property (not (record_stall [* RecordDue]));
  dispatch_due : assert property (not (dispatch_stall [* DispatchDue]));

  // Completion slots
  dispatch_slot : assert property (job_start |-> dispatch_slot_holds);
  record_slot : assert property (cpl_start |-> record_slot_holds);

  // Abort
  dispatch_enabled : assert property (job_start |-> dispatch_enabled_holds);
  fetch_enabled : assert property (fetch_start |-> fetch_enabled_holds);
  abort_forward : assert property (not (forward_stall [* AbortForwardDue]));
  abort_owner : assert property (job_abort |-> abort_owner_holds);
  abort_held : assert property (job_abort && !end_fire |=> job_abort);

  for (genvar queue = 0; queue < NumActive; queue++) begin : gen_queue_sva
    fetch_due : assert property (not (fetch_stall[queue] [* FetchDue]));
    ack_due : assert property (not (ack_stall[queue] [* AbortAckDue]));
    ack_clean : assert property (ack[queue] |-> ack_clean_holds[queue]);
    ack_expected : assert property (irq_rise[queue] |-> ack_expected_holds[queue]);
  end

  // Handshakes
  fetch_stable : assert property (fetch_req_valid && !fetch_req_ready |=>
      fetch_req_valid && $stable(fetch_req));
  job_stable : assert property (job_valid && !job_ready |=> job_valid && $stable(job));
  cpl_stable : assert property (cpl_req_valid && !cpl_req_ready |=>
      cpl_req_valid && $stable(cpl_req));

  // Lemmas
  lemma_abort_known : assert property (&(~formal_aborting | aborting_q));
  lemma_abort_run_owner : assert property (formal_run_owner);
  lemma_abort_offer_owner : assert property (formal_offer_owner);
  lemma_abort_run : assert property (formal_run_abort);
  lemma_entry_known : assert property (&formal_entry_known);
  lemma_enable_known : assert property (&formal_enable_known);
`endif
  // verilog_format: on

endmodule
