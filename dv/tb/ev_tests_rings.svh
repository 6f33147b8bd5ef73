// Tail rewinds and withdrawals around dispatch, and descriptor accounting over all eight rings

// Descriptor fetches seen on the bus, by queue and slot
class ev_ring_fetch_watch extends ev_mem_listener;
  longint unsigned ring_base[ev_pkg::NumQueues];
  int unsigned ring_entries[ev_pkg::NumQueues];
  longint unsigned last_cycle[ev_pkg::NumQueues][int unsigned];
  int unsigned count[ev_pkg::NumQueues][int unsigned];

  function void configure_ring(int unsigned queue, longint unsigned base, int unsigned lg_entries);
    ring_base[queue] = base;
    ring_entries[queue] = 1 << lg_entries;
  endfunction

  function int unsigned fetches(int unsigned queue, int unsigned slot);
    return count[queue].exists(slot) ? count[queue][slot] : 0;
  endfunction

  virtual function void address_accepted(bit is_write, ev_pkg::axi_ax_t ax, longint unsigned cycle);
    if (is_write) return;
    foreach (ring_base[q]) begin
      if (ring_entries[q] != 0 && ax.addr >= ring_base[q] &&
          ax.addr < ring_base[q] + ev_pkg::DescBytes * ring_entries[q]) begin
        int unsigned slot = int'((ax.addr - ring_base[q]) / ev_pkg::DescBytes);
        last_cycle[q][slot] = cycle;
        count[q][slot] = fetches(q, slot) + 1;
      end
    end
  endfunction

  virtual function void write_beat(longint unsigned line, ev_line_t data, ev_strb_t strb,
                                   logic [1:0] resp, longint unsigned beat_cycle);
  endfunction
endclass

// Helpers shared by the ring tests: small jobs, queue state and waits
virtual class ev_rings_test extends ev_test_base;
  int unsigned seed;
  ev_ring_fetch_watch fetch_watch;

  // Last value written to each Q_TAIL
  int unsigned written_tail[ev_pkg::NumQueues];

  function new(ev_env env, string name);
    super.new(env, name);
  endfunction

  function void take_seed();
    // The seed goes to this process before the testbench forks any
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
  endfunction

  function void watch_fetches();
    fetch_watch = new();
    foreach (host.ring_base[q]) fetch_watch.configure_ring(q, host.ring_base[q], host.ring_lg[q]);
    mem.listeners.push_back(fetch_watch);
  endfunction

  // ENCODE of a few hundred bytes, or a descriptor that fails validation
  function ev_job small_job(string job_name, bit invalid);
    int unsigned lg_t = $urandom_range(2, 0);
    int unsigned n = $urandom_range(16, 2 << lg_t);
    ev_job job = encode_job(job_name, n, lg_t, 2 * $urandom_range(64, 1));
    if (invalid) job.opcode = 8'd0;
    return job;
  endfunction

  function int unsigned ring_size(int unsigned queue);
    return 1 << host.ring_lg[queue];
  endfunction

  function int unsigned slot_after(int unsigned queue, int unsigned slot, int unsigned steps = 1);
    return (slot + steps) % ring_size(queue);
  endfunction

  task write_tail(int unsigned queue, int unsigned value);
    host.write_reg(queue_reg(queue, RegQTail), value);
    written_tail[queue] = value;
  endtask

  task ring(int unsigned queue);
    write_tail(queue, host.tail[queue]);
  endtask

  task submit_now(ev_job job, int unsigned queue);
    host.submit(job, queue, 0);
    ring(queue);
  endtask

  task read_pointers(int unsigned queue, output int unsigned head, output int unsigned tail);
    bit [31:0] value;
    host.read_reg(queue_reg(queue, RegQHead), value);
    head = value[15:0];
    host.read_reg(queue_reg(queue, RegQTail), value);
    tail = value[15:0];
  endtask

  // Polls Q_STATUS until no fetch is outstanding and no job of the queue runs
  task wait_queue_still(int unsigned queue, output bit [31:0] status,
                        input longint unsigned limit = 200_000);
    longint unsigned start = env.ctrl.cycle;
    forever begin
      host.read_reg(queue_reg(queue, RegQStatus), status);
      if (!status[QStatusFetchingBit] && !status[QStatusRunningBit]) return;
      if (env.ctrl.cycle - start > limit) begin
        ev_tb_log::error(name, $sformatf(
                         "queue %0d still fetching or running after %0d cycles (Q_STATUS 0x%0h)",
                         queue,
                         limit,
                         status
                         ));
        return;
      end
    end
  endtask

  task wait_status_bit(int unsigned queue, int unsigned bit_index, bit value,
                       longint unsigned limit = 50_000);
    bit [31:0] status;
    longint unsigned start = env.ctrl.cycle;
    forever begin
      host.read_reg(queue_reg(queue, RegQStatus), status);
      if (status[bit_index] == value) return;
      if (env.ctrl.cycle - start > limit) begin
        ev_tb_log::error(name, $sformatf(
                         "queue %0d Q_STATUS bit %0d not %0d after %0d cycles (0x%0h)",
                         queue,
                         bit_index,
                         value,
                         limit,
                         status
                         ));
        return;
      end
    end
  endtask

  task wait_job(ev_job job, longint unsigned limit = 100_000);
    longint unsigned start = env.ctrl.cycle;
    while (!job.done) begin
      @(posedge env.ctrl.clk_i);
      if (env.ctrl.cycle - start > limit) begin
        ev_tb_log::error(name, $sformatf("%s has no record after %0d cycles", job.describe(), limit
                         ));
        host.dump_state();
        return;
      end
    end
  endtask

  task wait_until(longint unsigned cycle);
    while (env.ctrl.cycle < cycle) @(posedge env.ctrl.clk_i);
  endtask

  // Software takes back a job that the engine never started
  function void withdraw(ev_job job);
    sb.lose(job);
    job.may_stay = 1;
    if (host.in_ring[job.queue] != 0) host.in_ring[job.queue]--;
  endfunction

  // Idle engine: nothing busy, every ring empty with head and tail where software put them
  task check_idle();
    bit [31:0] value;
    host.read_reg(RegStatus, value);
    if (value[StatusBusyBit] || value[StatusHaltedBit]) begin
      ev_tb_log::error(name, $sformatf("STATUS 0x%0h once every job completed", value));
    end
    if (!mem.idle())
      ev_tb_log::error(name, "memory transfers outstanding once every job completed");
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      int unsigned head;
      int unsigned tail;
      read_pointers(q, head, tail);
      host.read_reg(queue_reg(q, RegQStatus), value);
      if (head != host.tail[q] || tail != host.tail[q]) begin
        ev_tb_log::error(name, $sformatf(
                         "queue %0d idle with head %0d and tail %0d, software's tail is %0d",
                         q,
                         head,
                         tail,
                         host.tail[q]
                         ));
      end
      if (value[QStatusRunningBit] || value[QStatusFetchingBit] || value[QStatusPrefetchedBit] ||
          value[QStatusAbortingBit] || value[QStatusHaltedBit]) begin
        ev_tb_log::error(name, $sformatf("queue %0d idle with Q_STATUS 0x%0h", q, value));
      end
    end
  endtask
endclass

// Q_TAIL written back to the head, and to other backward values, in a window of
// cycles around the dispatch of the head descriptor
class ev_test_tail_rewind extends ev_rings_test;
  typedef enum int {
    Withdrawn,
    RanEmpty,
    PastTail
  } outcome_e;
  typedef enum int {
    AfterFetch,
    AfterJob,
    AfterSlot
  } trigger_e;

  // Outcome of a write of the head that lands in the dispatch cycle. "run" is the host
  // interface's: the descriptor runs and the tail moves to the next slot. "past", where
  // the head steps past the tail, is the older rule and shows what the sweep sees of it.
  string dispatch_rule = "run";

  // Descriptor fetch latency, long enough that a queue paused right after a rewind
  // drops any fetch that the rewind started
  int unsigned fetch_latency = 64;

  // Release of the held event, in cycles before the write is started
  int sweep_first = -12;
  int sweep_last = 40;
  int unsigned rounds = 40;

  int unsigned outcome_count[3][3];

  // Shape and queue of the job whose end releases the descriptor, fixed for a sweep so
  // that its write-out takes the same cycles in every run
  int unsigned blocker_n;
  int unsigned blocker_lg_t;
  int unsigned blocker_bytes;
  int unsigned blocker_queue;
  int unsigned random_rewinds;
  int unsigned random_overfull;

  function new(ev_env env);
    super.new(env, "tail_rewind");
  endfunction

  virtual function void configure();
    take_seed();
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("dispatch_rule=%s", dispatch_rule));
    if (!(dispatch_rule inside {"past", "run"})) begin
      ev_tb_log::error(name, $sformatf("unknown dispatch rule %s", dispatch_rule));
    end
    exact_memory();
    host.cq_lg = 3;
    foreach (host.ring_lg[q]) begin
      host.ring_lg[q] = $urandom_range(4, 2);
      host.weight[q] = $urandom_range(3, 0);
      host.irq_enable[q] = 0;
    end
    env.lite.max_skew = 0;
    env.lite.ready_percent = 100;
    watch_fetches();
  endfunction

  // Fixed latencies, no backpressure and no reordering, so that each step of the sweep
  // moves the write by exactly one cycle against the dispatch
  function void exact_memory();
    mem.set_backpressure(100);
    mem.read_latency_min = fetch_latency;
    mem.read_latency_max = fetch_latency;
    mem.write_latency_min = 4;
    mem.write_latency_max = 4;
    mem.reorder = 0;
    mem.interleave = 0;
  endfunction

  function int unsigned other_queue(int unsigned queue);
    return (queue + $urandom_range(ev_pkg::NumQueues - 1, 1)) % ev_pkg::NumQueues;
  endfunction

  // Records until the completion ring is full, from INVALID descriptors of the other
  // queues, spread so that no ring overflows before software consumes
  task fill_cq(int unsigned queue);
    int unsigned free_slots = (1 << host.cq_lg) - 1;
    longint unsigned first;
    int unsigned filler = other_queue(queue);
    host.consume();
    first = sb.records;
    for (int unsigned i = 0; i < free_slots; i++) begin
      while (filler == queue || host.in_ring[filler] >= host.ring_capacity(
          filler
      )) begin
        filler = (filler + 1) % ev_pkg::NumQueues;
      end
      submit_now(small_job($sformatf("filler_q%0d_%0d", filler, i), 1), filler);
    end
    wait_records(first + free_slots, 50_000);
  endtask

  // Held event released: the fetch's read data, the blocker's write responses, or a
  // completion slot
  task release_hold(trigger_e trigger);
    case (trigger)
      AfterFetch: mem.r_valid_percent = 100;
      AfterJob: mem.b_valid_percent = 100;
      default: host.consume();
    endcase
  endtask

  // One rewind of Q_TAIL to the head while the head descriptor is due to be dispatched.
  // The held event is released offset cycles before the write is started.
  task trial(int unsigned queue, trigger_e trigger, int offset, output outcome_e outcome,
             output longint release_lag);
    int unsigned head = host.tail[queue];
    int unsigned next = slot_after(queue, head);
    int unsigned head_seen;
    int unsigned tail_seen;
    longint unsigned launch;
    longint unsigned released;
    longint unsigned write_cycles;
    bit [31:0] status;
    ev_job job = small_job(
        $sformatf("rewind_%s_%0d", trigger.name(), offset), $urandom_range(3, 0) == 0
    );
    ev_job blocker;

    // Every run starts from an idle bus, so that a write response left over from the
    // run before cannot move the release
    while (!mem.idle()) @(posedge env.ctrl.clk_i);
    env.wait_cycles(16);

    // Hold the event that lets the descriptor go
    case (trigger)
      AfterFetch: mem.r_valid_percent = 0;
      AfterJob: begin
        mem.b_valid_percent = 0;
        blocker = host.new_job("blocker", ev_pkg::OpEncode, blocker_n, blocker_lg_t, blocker_bytes);
        blocker.status_addr = host.alloc(blocker_n);
        host.place_job(blocker);
        submit_now(blocker, blocker_queue);
      end
      default: fill_cq(queue);
    endcase
    submit_now(job, queue);
    if (trigger == AfterFetch) begin
      longint unsigned start = env.ctrl.cycle;
      while (fetch_watch.fetches(
          queue, head
      ) == 0 || fetch_watch.last_cycle[queue][head] < job.submit_cycle) begin
        @(posedge env.ctrl.clk_i);
        if (env.ctrl.cycle - start > 10_000) begin
          ev_tb_log::error(name, $sformatf("no fetch of queue %0d slot %0d", queue, head));
          break;
        end
      end
    end else begin
      wait_status_bit(queue, QStatusPrefetchedBit, 1);
    end
    if (trigger == AfterJob) begin
      longint unsigned start = env.ctrl.cycle;
      while (mem.outstanding_writes() == 0 || blocker.written_bytes < expected_bytes(
          blocker
      )) begin
        @(posedge env.ctrl.clk_i);
        if (env.ctrl.cycle - start > 20_000) begin
          ev_tb_log::error(name, $sformatf("%s never wrote its parity", blocker.describe()));
          break;
        end
      end
    end

    // Release and rewind, in the order that the offset gives
    // The fetch's data is due fetch_latency cycles after its address
    launch = env.ctrl.cycle + 48;
    if (trigger == AfterFetch) launch = fetch_watch.last_cycle[queue][head] + fetch_latency + 48;
    released = launch - longint'(offset);
    if (trigger == AfterSlot) begin
      // Both go through the one write channel of the register port
      if (offset > 0) begin
        wait_until(released);
        release_hold(trigger);
        wait_until(launch);
        write_tail(queue, head);
      end else begin
        wait_until(launch);
        write_tail(queue, head);
        wait_until(released);
        release_hold(trigger);
      end
    end else begin
      fork
        begin
          wait_until(released);
          release_hold(trigger);
        end
        begin
          wait_until(launch);
          write_tail(queue, head);
          write_cycles = env.ctrl.cycle - launch;
        end
      join
    end

    // Freeze the queue at once if the head passed the tail, so that no descriptor
    // fetched after the rewind can be dispatched before it is seen
    read_pointers(queue, head_seen, tail_seen);
    if (head_seen != head && tail_seen == head) host.enable_queue(queue, 0);

    if (head_seen == head && tail_seen == head) outcome = Withdrawn;
    else if (head_seen == next && tail_seen == next) outcome = RanEmpty;
    else if (head_seen == next && tail_seen == head) outcome = PastTail;
    else begin
      ev_tb_log::error(name, $sformatf(
                       "%s: Q_TAIL written %0d over head %0d, reads head %0d tail %0d",
                       job.describe(),
                       head,
                       head,
                       head_seen,
                       tail_seen
                       ));
      outcome = PastTail;
    end
    mem.r_valid_percent = 100;
    mem.b_valid_percent = 100;
    ev_tb_log::debug(name, $sformatf(
                     "%s queue %0d offset %0d: %s, rewind answered after %0d cycles",
                     trigger.name(),
                     queue,
                     offset,
                     outcome.name(),
                     write_cycles
                     ));

    case (outcome)
      Withdrawn: check_withdrawn(job, head, next);
      RanEmpty: begin
        wait_job(job);
        read_pointers(queue, head_seen, tail_seen);
        if (head_seen != next || tail_seen != next) begin
          ev_tb_log::error(name, $sformatf(
                           "%s ran with the ring left empty, then head %0d tail %0d",
                           job.describe(),
                           head_seen,
                           tail_seen
                           ));
        end
        wait_queue_still(queue, status);
        if (status[QStatusPrefetchedBit]) begin
          ev_tb_log::error(
              name, $sformatf(
              "%s ran with the ring left empty, but an entry is buffered", job.describe()));
        end
        written_tail[queue] = next;
      end
      default: begin
        // The ring looks full: the descriptor ran, and nothing after it may
        wait_job(job);
        wait_queue_still(queue, status);
        read_pointers(queue, head_seen, tail_seen);
        if (head_seen != next) begin
          ev_tb_log::error(
              name, $sformatf(
              "queue %0d head %0d after the rewind, %0d expected", queue, head_seen, next));
        end
        ring(queue);
        host.enable_queue(queue);
      end
    endcase
    // The blocker's record, formed as the descriptor can go, lands a fixed time after
    // its end, which one cycle of release does not always move
    release_lag = longint'(released) - longint'(launch);
    if (blocker != null) begin
      wait_job(blocker);
      release_lag = longint'(blocker.record_cycle) - longint'(launch);
    end
    ev_tb_log::debug(name, $sformatf(
                     "offset %0d: release %0d cycles after the rewind started", offset, release_lag
                     ));
    host.consume();
  endtask

  function longint unsigned expected_bytes(ev_job job);
    longint unsigned bytes = 0;
    foreach (job.prediction.out_mask[line]) bytes += $countones(job.prediction.out_mask[line]);
    return bytes;
  endfunction

  // The ring is empty and the buffered descriptor stays. It must not run, and once the
  // tail moves on it runs as fetched even though the slot has been rewritten.
  task check_withdrawn(ev_job job, int unsigned head, int unsigned next);
    bit [31:0] status;
    int unsigned head_seen;
    int unsigned tail_seen;
    int unsigned reads;
    ev_job other;
    byte unsigned image[$];

    wait_status_bit(job.queue, QStatusFetchingBit, 0);
    host.read_reg(queue_reg(job.queue, RegQStatus), status);
    if (!status[QStatusPrefetchedBit] || status[QStatusRunningBit]) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: after the rewind Q_STATUS is 0x%0h, the entry must stay buffered",
                       job.describe(),
                       status
                       ));
    end
    env.wait_cycles(2 * fetch_latency + 100);
    read_pointers(job.queue, head_seen, tail_seen);
    if (job.done || job.started || head_seen != head || tail_seen != head) begin
      ev_tb_log::error(
          name, $sformatf(
          "%s ran from an empty ring (head %0d, tail %0d)", job.describe(), head_seen, tail_seen));
    end

    // Same descriptor under another tag
    other = new({job.name, "_rewritten"});
    other.opcode = job.opcode;
    other.lg_t = job.lg_t;
    other.flags = job.flags;
    other.n = job.n;
    other.shard_bytes = job.shard_bytes;
    other.ptr_list_addr = job.ptr_list_addr;
    other.status_addr = job.status_addr;
    other.tag = host.new_tag();
    other.to_bytes(image);
    mem.write_bytes(host.ring_base[job.queue] + ev_pkg::DescBytes * head, image);
    reads = fetch_watch.fetches(job.queue, head);
    write_tail(job.queue, next);
    wait_job(job);
    if (fetch_watch.fetches(job.queue, head) != reads) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: slot %0d read again after the tail moved on", job.describe(), head));
    end
  endtask

  // Sweep of one trigger on one queue, offset by offset. The outcomes must change once,
  // from Withdrawn to PastTail, with at most one RanEmpty between them.
  task sweep(trigger_e trigger, int unsigned queue);
    outcome_e seen[$];
    int first_past = sweep_last + 1;
    int runs = 0;
    longint lags[$];
    longint run_lag = 0;
    int unsigned withdrawn = 0;
    string trace = "";
    blocker_lg_t  = $urandom_range(2, 0);
    blocker_n     = $urandom_range(16, 2 << blocker_lg_t);
    blocker_bytes = 2 * $urandom_range(64, 1);
    blocker_queue = other_queue(queue);
    for (int offset = sweep_first; offset <= sweep_last; offset++) begin
      outcome_e outcome;
      string mark;
      longint lag;
      trial(queue, trigger, offset, outcome, lag);
      lags.push_back(lag);
      seen.push_back(outcome);
      mark = (outcome == Withdrawn) ? "W" : (outcome == RanEmpty) ? "R" : "P";
      outcome_count[trigger][outcome]++;
      trace = {trace, mark};
    end
    foreach (seen[i]) begin
      if (seen[i] == Withdrawn) begin
        withdrawn++;
        if (i > 0 && seen[i-1] != Withdrawn) begin
          ev_tb_log::error(name, $sformatf(
                           "%s sweep on queue %0d withdraws after a later release ran (%s)",
                           trigger.name(),
                           queue,
                           trace
                           ));
        end
      end else begin
        if (first_past > sweep_last) first_past = sweep_first + i;
        if (seen[i] == RanEmpty) runs++;
      end
    end
    ev_tb_log::info(name, $sformatf(
                    "%s on queue %0d, offsets %0d to %0d: %s",
                    trigger.name(),
                    queue,
                    sweep_first,
                    sweep_last,
                    trace
                    ));
    if (trigger != AfterSlot && (withdrawn == 0 || first_past > sweep_last)) begin
      ev_tb_log::error(name, $sformatf(
                       "%s sweep does not cross the dispatch (%s)", trigger.name(), trace));
    end
    // Runs that emptied the ring must all have met the release in the same cycle, and
    // no other run in that cycle
    foreach (seen[i]) if (seen[i] == RanEmpty) run_lag = lags[i];
    foreach (seen[i]) begin
      if (runs != 0 && (seen[i] == RanEmpty) != (lags[i] == run_lag)) begin
        ev_tb_log::error(name, $sformatf(
                         "%s sweep: offset %0d is %s with the release at %0d, runs that emptied the ring at %0d (%s)",
                         trigger.name(),
                         sweep_first + i,
                         seen[i].name(),
                         lags[i],
                         run_lag,
                         trace
                         ));
      end
    end
    if (dispatch_rule != "run" && runs != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s sweep: a write in the dispatch cycle left the ring empty, the rule is %s (%s)",
                       trigger.name(),
                       dispatch_rule,
                       trace
                       ));
    end
    // The completion-slot sweep cannot put the rewind in the dispatch cycle, because the
    // CQ_CONS write and the rewind take turns on the one write channel
    if (dispatch_rule == "run" && trigger != AfterSlot && withdrawn != 0 && first_past <= sweep_last &&
        runs == 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s sweep: no write ran the head descriptor and left the ring empty (%s)",
                       trigger.name(),
                       trace
                       ));
    end
  endtask

  // Several rings loaded at once, with rewinds to the head and to other backward values
  // at random cycles around their fetches and dispatches. Each queue is paused straight
  // after its rewind and its head read back, so that the records can be matched to the
  // slots that ran.
  task random_round(int unsigned round);
    int unsigned queues[$];
    int unsigned loaded;
    longint unsigned rung;
    bit [31:0] status;

    for (int q = 0; q < ev_pkg::NumQueues; q++) queues.push_back(q);
    queues.shuffle();
    loaded = $urandom_range(ev_pkg::NumQueues, 2);
    while (queues.size() > loaded) void'(queues.pop_back());

    foreach (queues[i]) begin
      int unsigned q = queues[i];
      int unsigned count = $urandom_range(host.ring_capacity(q) < 4 ? host.ring_capacity(q) : 4, 1);
      for (int unsigned j = 0; j < count; j++) begin
        host.submit(small_job($sformatf("round%0d_q%0d_%0d", round, q, j), $urandom_range(4, 0) == 0
                    ), q, 0);
      end
    end
    foreach (queues[i]) ring(queues[i]);
    rung = env.ctrl.cycle;
    wait_until(rung + $urandom_range(fetch_latency + 120, fetch_latency - 20));

    queues.shuffle();
    foreach (queues[i]) begin
      int unsigned q = queues[i];
      int unsigned first = (sb.pending[q].size() != 0) ? sb.pending[q][0].ring_index : host.tail[q];
      int unsigned live = (host.tail[q] + ring_size(q) - first) % ring_size(q);
      int unsigned value;
      int unsigned draw = $urandom_range(9, 0);
      case (draw)
        0, 1, 2, 3, 4: value = first;
        5, 6, 7: value = slot_after(q, first, $urandom_range(live, 0));
        default: value = (first + ring_size(q) - 1) % ring_size(q);
      endcase
      write_tail(q, value);
      host.enable_queue(q, 0);
      random_rewinds++;
    end

    foreach (queues[i]) reconcile(queues[i]);
    foreach (queues[i]) begin
      wait_queue_still(queues[i], status);
      host.enable_queue(queues[i]);
    end
    host.wait_done(200_000, $sformatf("round %0d", round));
    host.consume();
  endtask

  // The paused queue's head must be the first slot that has no record. Software keeps
  // the slots up to its rewound tail if that lies ahead of the head, withdraws the
  // rest, and now and then submits new descriptors in their place.
  task reconcile(int unsigned queue);
    bit [31:0] status;
    int unsigned head;
    int unsigned tail;
    int unsigned expected_head;
    int unsigned keep;
    int unsigned resubmit;
    int unsigned size = ring_size(queue);

    wait_queue_still(queue, status);
    read_pointers(queue, head, tail);
    expected_head = (sb.pending[queue].size() != 0) ? sb.pending[queue][0].ring_index : host.tail[queue];
    if (head != expected_head) begin
      ev_tb_log::error(name, $sformatf(
                       "queue %0d paused with head %0d, the first slot without a record is %0d",
                       queue,
                       head,
                       expected_head
                       ));
    end
    if (tail != written_tail[queue]) begin
      if (tail == head && dispatch_rule == "run") begin
        ev_tb_log::debug(name, $sformatf("queue %0d tail moved to the head", queue));
      end else begin
        ev_tb_log::error(name, $sformatf(
                         "queue %0d Q_TAIL reads %0d, written %0d", queue, tail, written_tail[queue]
                         ));
      end
    end

    keep = (tail + size - head) % size;
    if (keep > sb.pending[queue].size()) begin
      keep = 0;
      random_overfull++;
    end
    while (sb.pending[queue].size() > keep) withdraw(sb.pending[queue][$]);
    host.tail[queue] = (head + keep) % size;
    resubmit = $urandom_range(2, 0);
    if (host.in_ring[queue] + resubmit > host.ring_capacity(queue)) resubmit = 0;
    for (int unsigned j = 0; j < resubmit; j++) begin
      host.submit(small_job($sformatf("resubmit_q%0d_%0d", queue, j), 0), queue, 0);
    end
    ring(queue);
  endtask

  virtual task body();
    trigger_e triggers[$] = '{AfterFetch, AfterJob, AfterSlot};
    int unsigned queues[$];
    host.setup();
    host.service_enabled = 0;
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      written_tail[q] = 0;
      queues.push_back(q);
    end
    queues.shuffle();
    foreach (triggers[i]) sweep(triggers[i], queues[i]);

    // Several rings at once, with the service running and random memory timing
    // above the fetch latency
    host.service_enabled = 1;
    host.poll_interval = 32;
    mem.read_latency_min = fetch_latency;
    mem.read_latency_max = fetch_latency + 40;
    mem.write_latency_min = 2;
    mem.write_latency_max = 30;
    mem.reorder = 1;
    mem.interleave = 1;
    for (int unsigned round = 0; round < rounds; round++) random_round(round);

    host.wait_done(200_000);
    host.service_enabled = 0;
    env.wait_cycles(200);
    check_idle();
    foreach (triggers[i]) begin
      ev_tb_log::info(name, $sformatf(
                      "%s: %0d withdrawn, %0d ran with the ring emptied, %0d past the tail",
                      triggers[i].name(),
                      outcome_count[triggers[i]][Withdrawn],
                      outcome_count[triggers[i]][RanEmpty],
                      outcome_count[triggers[i]][PastTail]
                      ));
    end
    ev_tb_log::info(name, $sformatf(
                    "%0d random rewinds in %0d rounds, %0d left the ring holding more than software had put in it",
                    random_rewinds,
                    rounds,
                    random_overfull
                    ));
    env.pass_note = $sformatf("(rule %s, %0d random rewinds)", dispatch_rule, random_rewinds);
  endtask
endclass

// Long random traffic over all eight rings: every descriptor gets exactly one record, in
// ring order per queue, through pauses, aborts, withdrawals, ring resizes, descriptor
// fetch errors, scheduler stops and a completion ring that software leaves full for a
// while. Between phases the completion ring and some descriptor rings are moved or resized.
class ev_test_ring_accounting extends ev_rings_test;
  int unsigned jobs = 400;
  int unsigned phases = 3;
  int unsigned fault_percent = 6;
  bit generating;
  bit last_phase;
  bit finished;
  semaphore queue_lock[ev_pkg::NumQueues];
  bit held_doorbell[ev_pkg::NumQueues];

  // Descriptor whose fetch the memory fails, at most one per queue
  ev_job fault_job[ev_pkg::NumQueues];
  // Cycle by which software's last enable of each queue had taken effect
  longint unsigned enabled_cycle[ev_pkg::NumQueues];

  // Tallies
  int unsigned submitted;
  int unsigned withdrawn_jobs;
  int unsigned aborted_records;
  int unsigned action_count[7];
  longint unsigned cq_full_cycles;
  int unsigned fetch_errors;
  int unsigned halts_checked;
  int unsigned halts_lifted;
  int unsigned cq_changes;
  int unsigned ring_moves;
  int unsigned loaded_resizes;

  function new(ev_env env);
    super.new(env, "ring_accounting");
    foreach (queue_lock[q]) queue_lock[q] = new(1);
  endfunction

  virtual function void configure();
    take_seed();
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("phases=%d", phases));
    void'($value$plusargs("fault_percent=%d", fault_percent));
    if (phases == 0) phases = 1;
    budget = 1_500_000 + 10_000 * longint'(jobs);
    host.cq_lg = $urandom_range(4, 1);
    host.poll_interval = $urandom_range(128, 8);
    foreach (host.ring_lg[q]) begin
      host.ring_lg[q] = $urandom_range(4, 1);
      host.weight[q] = $urandom_range(4, 0);
      host.coal_count[q] = 8'($urandom_range(3, 0));
      host.coal_timeout[q] = 16'($urandom_range(8, 1));
    end
    memory_profile();
    watch_fetches();
    ev_tb_log::info(name, $sformatf(
                    "%0d jobs in %0d phases, fetch errors on %0d %% of descriptors, completion ring of %0d, rings of %0d %0d %0d %0d %0d %0d %0d %0d",
                    jobs,
                    phases,
                    fault_percent,
                    1 << host.cq_lg,
                    1 << host.ring_lg[0],
                    1 << host.ring_lg[1],
                    1 << host.ring_lg[2],
                    1 << host.ring_lg[3],
                    1 << host.ring_lg[4],
                    1 << host.ring_lg[5],
                    1 << host.ring_lg[6],
                    1 << host.ring_lg[7]
                    ));
  endfunction

  function void memory_profile();
    if ($urandom_range(1, 0)) begin
      mem.set_fast();
    end else begin
      mem.read_latency_min  = $urandom_range(30, 2);
      mem.read_latency_max  = mem.read_latency_min + $urandom_range(120, 0);
      mem.write_latency_min = $urandom_range(20, 1);
      mem.write_latency_max = mem.write_latency_min + $urandom_range(80, 0);
      mem.set_backpressure($urandom_range(100, 50));
    end
  endfunction

  // Mostly short jobs, now and then one long enough for an abort to catch it running
  function ev_job traffic_job(string job_name);
    int unsigned draw = $urandom_range(9, 0);
    if (draw < 2) return small_job(job_name, 1);
    if (draw < 8) return small_job(job_name, 0);
    return encode_job(job_name, $urandom_range(24, 8), 2, 2 * $urandom_range(2048, 256));
  endfunction

  task enable(int unsigned queue);
    host.enable_queue(queue);
    enabled_cycle[queue] = env.ctrl.cycle;
  endtask

  // Fetch errors

  function longint unsigned slot_addr(int unsigned queue, int unsigned slot);
    return host.ring_base[queue] + ev_pkg::DescBytes * slot;
  endfunction

  function void arm_fault(ev_job job, longint unsigned addr);
    logic [1:0] resp = $urandom_range(1, 0) ? ev_pkg::AxiRespSlverr : ev_pkg::AxiRespDecerr;
    job.prediction.status = ev_pkg::CplFetchError;
    job.prediction.alternatives.delete();
    mem.add_error_range(addr, ev_pkg::DescBytes, 1, 0, resp);
    fault_job[job.queue] = job;
  endfunction

  function void disarm_fault(longint unsigned addr);
    for (int i = mem.error_ranges.size() - 1; i >= 0; i--) begin
      if (mem.error_ranges[i].base == addr) mem.error_ranges.delete(i);
    end
  endfunction

  // Writes the descriptor into the next slot, and now and then makes its fetch fail.
  // The caller holds the queue's lock.
  task place_job(ev_job job, int unsigned queue);
    if (fault_job[queue] != null && fault_job[queue].ring_index == int'(host.tail[queue])) begin
      settle_fault(queue);
    end
    host.submit(job, queue, 0);
    submitted++;
    if (fault_job[queue] == null && $urandom_range(99, 0) < fault_percent) begin
      arm_fault(job, slot_addr(queue, job.ring_index));
    end
  endtask

  // Once the failed descriptor has its record: the record's fields, the halt, the head
  // past the slot and nothing after it run, then software clears the cause and enables
  // the queue again. An enable written since the failed fetch may already have lifted
  // the halt, so the halt is checked only without one.
  task settle_fault(int unsigned queue);
    ev_job job = fault_job[queue];
    bit [31:0] value;
    longint unsigned start;
    longint unsigned fetched;
    if (job == null || !job.done) return;
    fault_job[queue] = null;
    disarm_fault(slot_addr(queue, job.ring_index));
    fetch_errors++;
    check_fault_record(job);

    fetched = fetch_watch.last_cycle[queue].exists(job.ring_index) ?
        fetch_watch.last_cycle[queue][job.ring_index] : 0;
    if (enabled_cycle[queue] < fetched) begin
      wait_status_bit(queue, QStatusHaltedBit, 1, 5_000);
      host.read_reg(queue_reg(queue, RegQStatus), value);
      if (!value[QStatusHaltedBit] || value[QStatusEnabledBit]) begin
        ev_tb_log::error(name, $sformatf(
                         "%s: Q_STATUS 0x%0h after its FETCH_ERROR record", job.describe(), value));
      end
      host.read_reg(queue_reg(queue, RegQHead), value);
      if (value[15:0] != slot_after(queue, job.ring_index)) begin
        ev_tb_log::error(name, $sformatf(
                         "%s: halted with Q_HEAD %0d, the slot after it is %0d",
                         job.describe(),
                         value[15:0],
                         slot_after(
                             queue, job.ring_index
                         )
                         ));
      end
      if (sb.pending[queue].size() != 0 && sb.pending[queue][0].started) begin
        ev_tb_log::error(name, $sformatf(
                         "%s moved data while its queue was halted by %s",
                         sb.pending[queue][0].describe(),
                         job.describe()
                         ));
      end
      halts_checked++;
    end else begin
      halts_lifted++;
    end

    start = env.ctrl.cycle;
    do begin
      host.read_reg(queue_reg(queue, RegQIrqStatus), value);
    end while (!value[IrqHaltedBit] && env.ctrl.cycle - start < 5_000);
    if (!value[IrqHaltedBit]) begin
      ev_tb_log::error(name, $sformatf(
                       "%s: Q_IRQ_STATUS 0x%0h, HALTED not raised", job.describe(), value));
    end
    host.write_reg(queue_reg(queue, RegQIrqStatus), 1 << IrqHaltedBit);
    if (host.queue_enabled[queue]) enable(queue);
  endtask

  function void check_fault_record(ev_job job);
    ev_pkg::cpl_t record = job.record;
    if (job.seen_status != ev_pkg::CplFetchError || record.tag != 0 ||
        record.ring_index != 16'(job.ring_index) || record.queue != 8'(job.queue) ||
        record.bad_count != 0 || record.error_index != ErrorIndexNone || record.solves != 0 ||
        record.flags[6:0] != 0 || record.reserved != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%s fetch failed, record: status %0d tag 0x%0h slot %0d queue %0d bad %0d error 0x%0h solves %0d flags 0x%0h reserved 0x%0h",
                       job.describe(),
                       record.status,
                       record.tag,
                       record.ring_index,
                       record.queue,
                       record.bad_count,
                       record.error_index,
                       record.solves,
                       record.flags,
                       record.reserved
                       ));
    end
    if (job.started || job.written_bytes != 0 || job.status_written) begin
      ev_tb_log::error(name, $sformatf("%s moved data though its fetch failed", job.describe()));
    end
  endfunction

  task watch_faults();
    while (!finished) begin
      env.wait_cycles(40);
      for (int q = 0; q < ev_pkg::NumQueues; q++) begin
        if (fault_job[q] != null && fault_job[q].done && queue_lock[q].try_get()) begin
          settle_fault(q);
          queue_lock[q].put();
        end
      end
    end
  endtask

  // Submission. The lock is not held while the ring is full, because a halted queue
  // needs it to be enabled again.

  task submit_job(int unsigned queue, string job_name);
    bit ring_now = $urandom_range(3, 0) != 0;
    ev_job job = traffic_job(job_name);
    forever begin
      queue_lock[queue].get();
      if (host.in_ring[queue] < host.ring_capacity(queue)) break;
      if (held_doorbell[queue]) begin
        ring(queue);
        held_doorbell[queue] = 0;
      end
      queue_lock[queue].put();
      env.wait_cycles(20);
    end
    place_job(job, queue);
    if (ring_now) begin
      ring(queue);
      held_doorbell[queue] = 0;
    end else begin
      held_doorbell[queue] = 1;
    end
    queue_lock[queue].put();
  endtask

  task generate_jobs(int unsigned first, int unsigned count);
    for (int unsigned i = first; i < first + count; i++) begin
      int unsigned draw = $urandom_range(9, 0);
      submit_job($urandom_range(ev_pkg::NumQueues - 1, 0), $sformatf("acct%0d", i));
      case (draw)
        0, 1, 2, 3: ;
        4, 5, 6, 7, 8: env.wait_cycles($urandom_range(300, 1));
        default: env.wait_cycles($urandom_range(4000, 300));
      endcase
      if ($urandom_range(3, 0) == 0) ring_held();
    end
    ring_held();
    generating = 0;
  endtask

  task ring_held();
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      if (held_doorbell[q] && queue_lock[q].try_get()) begin
        ring(q);
        held_doorbell[q] = 0;
        queue_lock[q].put();
      end
    end
  endtask

  // Disturbances, one queue at a time under its lock

  task pause_queue(int unsigned queue);
    int unsigned head;
    host.enable_queue(queue, 0);
    check_paused_head(queue, head);
    env.wait_cycles($urandom_range(3000, 1));
    enable(queue);
  endtask

  // Jobs that may be dispatched when the abort lands: those with traffic or none to
  // show, and the first one after them. A failed fetch completes as FETCH_ERROR whatever
  // the abort meets, and the queue halts behind it.
  task abort_queue(int unsigned queue);
    longint unsigned ack;
    int unsigned head;
    foreach (sb.pending[queue][i]) begin
      ev_job job = sb.pending[queue][i];
      if (i > 2 || job.prediction.status == ev_pkg::CplFetchError) break;
      job.prediction.allow(ev_pkg::CplAborted);
      if (!job.started && job.prediction.status != ev_pkg::CplInvalid) break;
    end
    host.abort_queue(queue, ack, 1_000_000);
    foreach (sb.pending[queue][i]) sb.pending[queue][i].prediction.alternatives.delete();
    check_paused_head(queue, head);
    env.wait_cycles($urandom_range(1000, 0));
    enable(queue);
  endtask

  function void withdraw_job(ev_job job);
    if (fault_job[job.queue] == job) begin
      disarm_fault(slot_addr(job.queue, job.ring_index));
      fault_job[job.queue] = null;
    end
    withdraw(job);
    withdrawn_jobs++;
  endfunction

  // The documented withdrawal: disable, read Q_HEAD, then rewrite the slots and the tail
  task withdraw_tail(int unsigned queue);
    int unsigned head;
    int unsigned keep;
    int unsigned fresh;
    host.enable_queue(queue, 0);
    check_paused_head(queue, head);
    keep = $urandom_range(sb.pending[queue].size(), 0);
    while (sb.pending[queue].size() > keep) withdraw_job(sb.pending[queue][$]);
    host.tail[queue] = slot_after(queue, head, keep);
    fresh = $urandom_range(2, 0);
    if (host.in_ring[queue] + fresh > host.ring_capacity(queue)) fresh = 0;
    for (int unsigned j = 0; j < fresh; j++) begin
      place_job(traffic_job($sformatf("refill_q%0d_%0d", queue, j)), queue);
    end
    ring(queue);
    held_doorbell[queue] = 0;
    enable(queue);
  endtask

  // A new ring size once the queue has nothing left in its ring or its completions
  task resize_ring(int unsigned queue);
    longint unsigned start = env.ctrl.cycle;
    bit [31:0] status;
    int unsigned head;
    int unsigned tail;
    if (held_doorbell[queue]) ring(queue);
    held_doorbell[queue] = 0;
    while (host.in_ring[queue] != 0 && env.ctrl.cycle - start < 400_000) begin
      env.wait_cycles(50);
      settle_fault(queue);
    end
    host.enable_queue(queue, 0);
    wait_queue_still(queue, status);
    settle_fault(queue);
    if (host.in_ring[queue] != 0) begin
      enable(queue);
      return;
    end
    host.ring_lg[queue] = $urandom_range(4, 1);
    host.write_reg(queue_reg(queue, RegQSize), host.ring_lg[queue]);
    sb.configure_ring(queue, host.ring_base[queue], host.ring_lg[queue]);
    fetch_watch.configure_ring(queue, host.ring_base[queue], host.ring_lg[queue]);
    host.tail[queue] = 0;
    host.slot_job[queue].delete();
    written_tail[queue] = 0;
    read_pointers(queue, head, tail);
    if (head != 0 || tail != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "queue %0d Q_SIZE written, then head %0d tail %0d", queue, head, tail));
    end
    enable(queue);
  endtask

  // With the queue stopped and still, the head is the first slot without a record
  task check_paused_head(int unsigned queue, output int unsigned head);
    bit [31:0] status;
    int unsigned tail;
    int unsigned expected;
    wait_queue_still(queue, status);
    read_pointers(queue, head, tail);
    expected = (sb.pending[queue].size() != 0) ? sb.pending[queue][0].ring_index : host.tail[queue];
    if (head != expected) begin
      ev_tb_log::error(name, $sformatf(
                       "queue %0d stopped with head %0d, the first slot without a record is %0d",
                       queue,
                       head,
                       expected
                       ));
    end
    if (tail != written_tail[queue]) begin
      ev_tb_log::error(name, $sformatf(
                       "queue %0d Q_TAIL reads %0d, written %0d", queue, tail, written_tail[queue]
                       ));
    end
    if (status[QStatusPrefetchedBit]) begin
      ev_tb_log::error(
          name, $sformatf(
          "queue %0d stopped with its entry still buffered (Q_STATUS 0x%0h)", queue, status));
    end
  endtask

  // Software leaves the completion ring alone for a while
  task hold_completions();
    longint unsigned start = env.ctrl.cycle;
    host.service_enabled = 0;
    env.wait_cycles($urandom_range(8000, 500));
    cq_full_cycles += env.ctrl.cycle - start;
    host.service_enabled = 1;
  endtask

  task stop_scheduler();
    host.set_scheduler(0);
    env.wait_cycles($urandom_range(2000, 1));
    host.set_scheduler(1);
  endtask

  task disturb();
    while (generating || (last_phase && sb.pending_count() != 0)) begin
      int unsigned queue = $urandom_range(ev_pkg::NumQueues - 1, 0);
      int unsigned action = $urandom_range(6, 0);
      env.wait_cycles($urandom_range(3000, 200));
      if (!generating && !(last_phase && sb.pending_count() != 0)) break;
      action_count[action]++;
      if (action == 1 && $urandom_range(3, 0) != 0) begin
        foreach (sb.pending[q]) begin
          if (sb.pending[q].size() != 0 && sb.pending[q][0].started && !sb.pending[q][0].done) begin
            queue = q;
          end
        end
      end
      case (action)
        0, 1, 2, 3: begin
          queue_lock[queue].get();
          settle_fault(queue);
          case (action)
            0: pause_queue(queue);
            1: abort_queue(queue);
            2: withdraw_tail(queue);
            default: resize_ring(queue);
          endcase
          queue_lock[queue].put();
        end
        4: hold_completions();
        5: stop_scheduler();
        default: memory_profile();
      endcase
    end
  endtask

  // Reconfiguration between phases

  // A size register takes 0 as 1
  function bit [31:0] size_value(int unsigned lg_entries);
    return (lg_entries == 1 && $urandom_range(1, 0)) ? 0 : lg_entries;
  endfunction

  task check_reg(bit [31:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    host.read_reg(addr, value);
    if (value != expected) begin
      ev_tb_log::error(name, $sformatf("%s reads 0x%0h, expected 0x%0h", what, value, expected));
    end
  endtask

  // The scheduler stops, software takes every record, and with the block idle the
  // completion ring gets a new size and often a new base
  task change_cq();
    int unsigned lg_entries = $urandom_range(4, 1);
    longint unsigned base = host.cq_base;
    bit [31:0] value;
    longint unsigned start = env.ctrl.cycle;
    host.set_scheduler(0);
    do begin
      host.read_reg(RegStatus, value);
    end while (value[StatusBusyBit] && env.ctrl.cycle - start < 400_000);
    if (value[StatusBusyBit] || value[StatusHaltedBit]) begin
      ev_tb_log::error(name, $sformatf("STATUS 0x%0h with the scheduler off", value));
    end
    host.service_enabled = 0;
    while (host.consuming) @(posedge env.ctrl.clk_i);
    host.consume();
    if (host.cq_cons != sb.cq_prod) begin
      ev_tb_log::error(
          name, $sformatf(
          "software consumed up to slot %0d, records reach slot %0d", host.cq_cons, sb.cq_prod));
    end
    foreach (fault_job[q]) settle_fault(q);

    if ($urandom_range(2, 0) != 0) base = host.alloc(ev_pkg::CplBytes << 4);
    mem.fill_zero(base, ev_pkg::CplBytes << lg_entries);
    host.write_reg(RegCqBaseLo, base[31:0]);
    host.write_reg(RegCqBaseHi, base[63:32]);
    host.write_reg(RegCqSize, size_value(lg_entries));
    check_reg(RegCqBaseLo, {base[31:6], 6'b0}, "CQ_BASE_LO");
    check_reg(RegCqBaseHi, base[63:32], "CQ_BASE_HI");
    check_reg(RegCqSize, lg_entries, "CQ_SIZE");
    check_reg(RegCqProd, 1 << CqPhaseBit, "CQ_PROD after a CQ_SIZE write");
    check_reg(RegCqCons, 0, "CQ_CONS after a CQ_SIZE write");
    host.cq_base = base;
    host.cq_lg = lg_entries;
    host.cq_cons = 0;
    host.cq_phase = 1;
    sb.configure_cq(base, lg_entries);
    cq_changes++;
  endtask

  // A disabled, still queue keeps its descriptors when its ring is copied to a new
  // base, and loses them to a new size, which sets head and tail to 0. The old copy
  // is overwritten, so a fetch from it would run garbage.
  task change_ring(int unsigned queue);
    int unsigned draw = $urandom_range(9, 0);
    bit move = draw inside {[3 : 5], 9};
    bit resize = draw >= 6;
    int unsigned head;
    int unsigned tail;
    int unsigned old_size = ring_size(queue);
    longint unsigned old_base = host.ring_base[queue];
    if (!move && !resize) return;
    host.enable_queue(queue, 0);
    check_paused_head(queue, head);

    if (resize) begin
      while (sb.pending[queue].size() != 0) withdraw_job(sb.pending[queue][$]);
    end
    if (move) begin
      longint unsigned base = host.alloc(ev_pkg::DescBytes << 4);
      for (int unsigned slot = 0; slot < old_size; slot++) begin
        mem.set_line((base >> 6) + slot, mem.get_line((old_base >> 6) + slot));
      end
      mem.fill_random(old_base, ev_pkg::DescBytes * old_size);
      host.write_reg(queue_reg(queue, RegQBaseLo), base[31:0]);
      host.write_reg(queue_reg(queue, RegQBaseHi), base[63:32]);
      check_reg(queue_reg(queue, RegQBaseLo), {base[31:6], 6'b0}, "Q_BASE_LO");
      check_reg(queue_reg(queue, RegQBaseHi), base[63:32], "Q_BASE_HI");
      host.ring_base[queue] = base;
      if (fault_job[queue] != null) begin
        disarm_fault(old_base + ev_pkg::DescBytes * fault_job[queue].ring_index);
        arm_fault(fault_job[queue], slot_addr(queue, fault_job[queue].ring_index));
      end
      read_pointers(queue, head, tail);
      if (tail != written_tail[queue] || (!resize && head != (sb.pending[queue].size() != 0 ?
          sb.pending[queue][0].ring_index : host.tail[queue]))) begin
        ev_tb_log::error(name, $sformatf(
                         "queue %0d moved, then head %0d tail %0d", queue, head, tail));
      end
      ring_moves++;
    end
    if (resize) begin
      int unsigned fresh;
      host.ring_lg[queue] = $urandom_range(4, 1);
      host.write_reg(queue_reg(queue, RegQSize), size_value(host.ring_lg[queue]));
      check_reg(queue_reg(queue, RegQSize), host.ring_lg[queue], "Q_SIZE");
      read_pointers(queue, head, tail);
      if (head != 0 || tail != 0) begin
        ev_tb_log::error(name, $sformatf(
                         "queue %0d Q_SIZE written, then head %0d tail %0d", queue, head, tail));
      end
      if (host.in_ring[queue] != 0) begin
        ev_tb_log::error(
            name, $sformatf(
            "queue %0d resized with %0d descriptors unaccounted", queue, host.in_ring[queue]));
        host.in_ring[queue] = 0;
      end
      host.tail[queue] = 0;
      host.slot_job[queue].delete();
      written_tail[queue]  = 0;
      held_doorbell[queue] = 0;
      fetch_watch.count[queue].delete();
      fetch_watch.last_cycle[queue].delete();
      sb.configure_ring(queue, host.ring_base[queue], host.ring_lg[queue]);
      fetch_watch.configure_ring(queue, host.ring_base[queue], host.ring_lg[queue]);
      fresh = $urandom_range(3, 0);
      if (fresh > host.ring_capacity(queue)) fresh = host.ring_capacity(queue);
      for (int unsigned j = 0; j < fresh; j++) begin
        place_job(traffic_job($sformatf("reload_q%0d_%0d", queue, j)), queue);
      end
      ring(queue);
      loaded_resizes++;
    end else begin
      sb.configure_ring(queue, host.ring_base[queue], host.ring_lg[queue]);
      fetch_watch.configure_ring(queue, host.ring_base[queue], host.ring_lg[queue]);
    end
    enable(queue);
  endtask

  task reconfigure();
    foreach (queue_lock[q]) queue_lock[q].get();
    change_cq();
    for (int q = 0; q < ev_pkg::NumQueues; q++) change_ring(q);
    host.service_enabled = 1;
    host.set_scheduler(1);
    foreach (queue_lock[q]) queue_lock[q].put();
  endtask

  virtual task body();
    longint unsigned expected_records = 0;
    longint unsigned seen_records = 0;
    int unsigned first = 0;
    host.setup();
    foreach (written_tail[q]) written_tail[q] = 0;
    fork
      watch_faults();
    join_none
    for (int unsigned phase = 0; phase < phases; phase++) begin
      int unsigned count = jobs / phases + ((phase < jobs % phases) ? 1 : 0);
      generating = 1;
      last_phase = phase + 1 == phases;
      fork
        generate_jobs(first, count);
        disturb();
      join
      first += count;
      if (!last_phase) reconfigure();
    end
    host.wait_done(budget);
    finished = 1;
    foreach (queue_lock[q]) begin
      queue_lock[q].get();
      settle_fault(q);
      queue_lock[q].put();
    end
    host.service_enabled = 0;
    env.wait_cycles(200);
    host.consume();
    check_idle();

    // One record per descriptor that software left submitted, and none more
    foreach (host.records_by_queue[q]) seen_records += host.records_by_queue[q];
    expected_records = submitted - withdrawn_jobs;
    if (seen_records != expected_records || sb.records != expected_records) begin
      ev_tb_log::error(name, $sformatf(
                       "%0d records consumed and %0d landed for %0d descriptors (%0d submitted, %0d withdrawn)",
                       seen_records,
                       sb.records,
                       expected_records,
                       submitted,
                       withdrawn_jobs
                       ));
    end
    foreach (fault_job[q]) begin
      if (fault_job[q] != null) begin
        ev_tb_log::error(name, $sformatf(
                         "%s never got its FETCH_ERROR record", fault_job[q].describe()));
      end
    end
    if (fault_percent != 0 && jobs >= 100 && (fetch_errors == 0 || halts_checked == 0)) begin
      ev_tb_log::error(
          name, $sformatf(
          "%0d fetch errors, %0d halts checked: too few to count", fetch_errors, halts_checked));
    end
    if (phases > 1 && ring_moves + loaded_resizes == 0) begin
      ev_tb_log::error(name, "no ring was moved or resized between phases");
    end
    foreach (sb.completed[i]) begin
      if (sb.completed[i].done && sb.completed[i].seen_status == ev_pkg::CplAborted)
        aborted_records++;
    end
    ev_tb_log::info(name, $sformatf(
                    "%0d submitted, %0d withdrawn, %0d records (%0d ABORTED, %0d FETCH_ERROR); %0d pauses, %0d aborts, %0d withdrawals, %0d resizes, %0d completion holds (%0d cycles), %0d scheduler stops, %0d memory profiles",
                    submitted,
                    withdrawn_jobs,
                    sb.records,
                    aborted_records,
                    fetch_errors,
                    action_count[0],
                    action_count[1],
                    action_count[2],
                    action_count[3],
                    action_count[4],
                    cq_full_cycles,
                    action_count[5],
                    action_count[6]
                    ));
    ev_tb_log::info(name, $sformatf(
                    "fetch errors: %0d halts checked, %0d lifted by an enable first; between phases: %0d completion rings, %0d rings moved, %0d resized with descriptors in them",
                    halts_checked,
                    halts_lifted,
                    cq_changes,
                    ring_moves,
                    loaded_resizes
                    ));
    env.pass_note = $sformatf("(%0d descriptors, %0d records, %0d fetch errors)", submitted,
                              sb.records, fetch_errors);
  endtask
endclass

// Descriptors withdrawn the way the host interface gives: clear ENABLE, read Q_HEAD,
// rewrite the slots from the head on and the tail, enable. First one ring with the
// disable moved cycle by cycle across a fetch, a dispatch and the next fetch, then
// several rings at once with random timing.
class ev_test_tail_withdraw extends ev_rings_test;
  typedef enum int {
    BeforeFetch,
    FetchInFlight,
    Buffered,
    AfterDispatch
  } moment_e;

  int unsigned fetch_latency = 64;
  int unsigned sweep_last = 600;
  int unsigned sweep_step = 2;
  int unsigned rounds = 40;

  // Tallies
  int unsigned moment_count[4];
  int unsigned early_enables;
  int unsigned withdrawn_jobs;
  int unsigned rewritten_jobs;
  int unsigned kept_jobs;
  int unsigned ran_before;
  int unsigned trials;

  function new(ev_env env);
    super.new(env, "tail_withdraw");
    budget = 6_000_000;
  endfunction

  virtual function void configure();
    take_seed();
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("sweep_step=%d", sweep_step));
    if (sweep_step == 0) sweep_step = 1;
    host.cq_lg = 4;
    foreach (host.ring_lg[q]) begin
      host.ring_lg[q] = $urandom_range(4, 2);
      host.weight[q] = $urandom_range(3, 0);
      host.irq_enable[q] = 0;
    end
    env.lite.max_skew = 0;
    env.lite.ready_percent = 100;
    mem.set_backpressure(100);
    mem.read_latency_min = fetch_latency;
    mem.read_latency_max = fetch_latency;
    mem.write_latency_min = 4;
    mem.write_latency_max = 4;
    mem.reorder = 0;
    mem.interleave = 0;
    watch_fetches();
  endfunction

  // Takes records until every job left submitted has one
  task drain(string what, longint unsigned limit = 200_000);
    longint unsigned start = env.ctrl.cycle;
    while (sb.pending_count() != host.stay_count() || host.cq_cons != sb.cq_prod) begin
      host.consume();
      env.wait_cycles(40);
      if (env.ctrl.cycle - start > limit) begin
        ev_tb_log::error(name, $sformatf(
                         "%s: %0d jobs pending after %0d cycles", what, sb.pending_count(), limit));
        host.dump_state();
        return;
      end
    end
    host.consume();
  endtask

  // The withdrawal itself. Jobs before the head were dispatched and keep their records.
  // Of those from the head on, software keeps a random number, rewrites the first kept
  // slot now and then, adds up to fresh new ones and enables the queue, straight away or
  // once the discarded fetch is back.
  task withdraw_at_head(int unsigned queue, int unsigned fresh, output int unsigned ran,
                        output int unsigned head, output bit [31:0] status_after);
    int unsigned tail;
    int unsigned first;
    int unsigned live;
    int unsigned keep;
    int unsigned reads;
    bit [31:0] status;
    ev_job kept_head;

    host.enable_queue(queue, 0);
    host.read_reg(queue_reg(queue, RegQStatus), status_after);
    read_pointers(queue, head, tail);
    if (status_after[QStatusEnabledBit] || status_after[QStatusPrefetchedBit]) begin
      ev_tb_log::error(name, $sformatf(
                       "queue %0d Q_STATUS 0x%0h after ENABLE was cleared", queue, status_after));
    end
    if (tail != written_tail[queue]) begin
      ev_tb_log::error(name, $sformatf(
                       "queue %0d Q_TAIL reads %0d, written %0d", queue, tail, written_tail[queue]
                       ));
    end
    first = (sb.pending[queue].size() != 0) ? sb.pending[queue][0].ring_index : host.tail[queue];
    ran   = (head + ring_size(queue) - first) % ring_size(queue);
    if (ran > sb.pending[queue].size()) begin
      ev_tb_log::error(name, $sformatf(
                       "queue %0d disabled with head %0d, %0d past the first slot without a record (%0d), %0d were submitted",
                       queue,
                       head,
                       ran,
                       first,
                       sb.pending[queue].size()
                       ));
      ran = sb.pending[queue].size();
    end
    ran_before += ran;

    live = sb.pending[queue].size() - ran;
    keep = $urandom_range(live, 0);
    while (sb.pending[queue].size() > ran + keep) begin
      withdraw(sb.pending[queue][$]);
      withdrawn_jobs++;
    end
    kept_jobs += keep;
    if (keep != 0 && $urandom_range(1, 0)) begin
      ev_job old_job = sb.pending[queue][ran];
      ev_job new_job = small_job({old_job.name, "_rewritten"}, $urandom_range(3, 0) == 0);
      host.rewrite_slot(old_job, new_job);
      old_job.may_stay = 1;
      kept_head = new_job;
      rewritten_jobs++;
    end else if (keep != 0) begin
      kept_head = sb.pending[queue][ran];
    end
    host.tail[queue] = slot_after(queue, head, keep);
    if (host.in_ring[queue] + fresh > host.ring_capacity(queue)) fresh = 0;
    for (int unsigned j = 0; j < fresh; j++) begin
      host.submit(small_job($sformatf("fresh_q%0d_%0d", queue, trials), 0), queue, 0);
    end
    if (kept_head == null && fresh != 0) kept_head = host.slot_job[queue][head];
    reads = fetch_watch.fetches(queue, head);
    ring(queue);

    if ($urandom_range(1, 0)) wait_status_bit(queue, QStatusFetchingBit, 0);
    host.read_reg(queue_reg(queue, RegQStatus), status);
    if (status[QStatusFetchingBit]) early_enables++;
    if (status[QStatusPrefetchedBit]) begin
      ev_tb_log::error(name, $sformatf(
                       "queue %0d disabled, Q_STATUS 0x%0h before it is enabled", queue, status));
    end
    host.enable_queue(queue);

    // The slot at the head is read again, whatever was fetched from it before
    if (kept_head != null) begin
      longint unsigned start = env.ctrl.cycle;
      while (fetch_watch.fetches(
          queue, head
      ) == reads && !kept_head.done && env.ctrl.cycle - start < 100_000) begin
        @(posedge env.ctrl.clk_i);
      end
      if (fetch_watch.fetches(queue, head) == reads) begin
        ev_tb_log::error(
            name, $sformatf(
            "%s ran without slot %0d being read after the enable", kept_head.describe(), head));
      end
    end
  endtask

  // Records of INVALID descriptors on the other queues until the completion ring is full,
  // spread so that no ring overflows before software consumes
  task fill_completion_ring(int unsigned queue);
    int unsigned free_slots = (1 << host.cq_lg) - 1;
    int unsigned filler = (queue + 1) % ev_pkg::NumQueues;
    longint unsigned first;

    host.consume();
    first = sb.records;
    for (int unsigned i = 0; i < free_slots; i++) begin
      while (filler == queue || host.in_ring[filler] >= host.ring_capacity(
          filler
      )) begin
        filler = (filler + 1) % ev_pkg::NumQueues;
      end
      host.submit(small_job($sformatf("filler_q%0d_%0d", filler, trials), 1), filler, 0);
      ring(filler);
    end
    wait_records(first + free_slots, 50_000);
  endtask

  // One trial of the sweep: three descriptors rung on an idle ring, the disable started
  // offset cycles after the doorbell's response. With cq_full the completion ring has no
  // free slot, which holds every dispatch, so the fetched entry stays in the buffer until
  // software consumes.
  task sweep_trial(int unsigned queue, int unsigned offset, ref int unsigned by_ran[4],
                   input bit cq_full = 0);
    int unsigned first = host.tail[queue];
    longint unsigned rung;
    longint unsigned disabled;
    longint unsigned records = sb.records;
    longint unsigned fetched;
    int unsigned ran;
    int unsigned count = 3;
    int unsigned head;
    int unsigned tail;
    bit [31:0] status;
    moment_e moment;
    ev_job batch[$];

    if (cq_full) begin
      while (!mem.idle()) @(posedge env.ctrl.clk_i);
      fill_completion_ring(queue);
      records = sb.records;
    end
    while (!mem.idle()) @(posedge env.ctrl.clk_i);
    env.wait_cycles(16);
    if (host.in_ring[queue] + count > host.ring_capacity(queue)) count = host.ring_capacity(queue);
    for (int unsigned j = 0; j < count; j++) begin
      ev_job job = small_job($sformatf("sweep%0d_%0d", offset, j), $urandom_range(4, 0) == 0);
      host.submit(job, queue, 0);
      batch.push_back(job);
    end
    ring(queue);
    rung = env.ctrl.cycle;
    wait_until(rung + offset);
    disabled = env.ctrl.cycle;
    fetched = fetch_watch.last_cycle[queue].exists(first) ? fetch_watch.last_cycle[queue][first] :
        0;
    withdraw_at_head(queue, $urandom_range(1, 0), ran, head, status);
    trials++;

    // Counted from the batch, since the first jobs may have their records already
    ran = (head + ring_size(queue) - first) % ring_size(queue);
    if (cq_full && ran != 0) begin
      ev_tb_log::error(name, $sformatf(
                       "queue %0d: %0d dispatched with no free completion slot", queue, ran));
    end

    // What the disable met, from the fetch of the first slot and the head. The disable
    // takes effect a few cycles after it is started.
    if (ran != 0) moment = AfterDispatch;
    else if (fetched < rung) moment = BeforeFetch;
    else if (disabled < fetched + fetch_latency) moment = FetchInFlight;
    else moment = Buffered;
    moment_count[moment]++;
    by_ran[ran>3?3 : ran]++;

    drain($sformatf("sweep offset %0d", offset));
    foreach (batch[j]) begin
      if (j < ran && !batch[j].done) begin
        ev_tb_log::error(name, $sformatf("%s was dispatched but has no record", batch[j].describe()
                         ));
      end
      if (batch[j].may_stay && (batch[j].done || batch[j].started)) begin
        ev_tb_log::error(name, $sformatf("%s ran after it was withdrawn", batch[j].describe()));
      end
    end
    read_pointers(queue, head, tail);
    if (head != host.tail[queue] || tail != host.tail[queue]) begin
      ev_tb_log::error(name, $sformatf(
                       "queue %0d after the withdrawal: head %0d tail %0d, software's tail %0d",
                       queue,
                       head,
                       tail,
                       host.tail[queue]
                       ));
    end
    ev_tb_log::debug(name, $sformatf(
                     "offset %0d%s: %s, %0d ran before the disable, %0d records",
                     offset,
                     cq_full ? " with the completion ring full" : "",
                     moment.name(),
                     ran,
                     sb.records - records
                     ));
  endtask

  task sweep(int unsigned queue);
    int unsigned by_ran[4] = '{0, 0, 0, 0};
    int unsigned earlier[4] = moment_count;
    int unsigned idle_count[4];
    int unsigned last_offset = 0;
    // Coarser steps once the first dispatch is well behind, and on past sweep_last until
    // the second descriptor has been dispatched before a disable
    for (
        int unsigned offset = 0;
        offset <= sweep_last || (by_ran[2] + by_ran[3] == 0 && offset <= 4000);
        offset += (offset < 400) ? sweep_step : 3 * sweep_step
    ) begin
      sweep_trial(queue, offset, by_ran);
      last_offset = offset;
    end
    ev_tb_log::info(name, $sformatf(
                    "sweep on queue %0d, offsets 0 to %0d, step %0d below 400: disable before the fetch %0d, fetch in flight %0d, entry buffered %0d, after a dispatch %0d; 0, 1, 2 and 3 dispatched before it: %0d %0d %0d %0d",
                    queue,
                    last_offset,
                    sweep_step,
                    moment_count[BeforeFetch] - earlier[BeforeFetch],
                    moment_count[FetchInFlight] - earlier[FetchInFlight],
                    moment_count[Buffered] - earlier[Buffered],
                    moment_count[AfterDispatch] - earlier[AfterDispatch],
                    by_ran[0],
                    by_ran[1],
                    by_ran[2],
                    by_ran[3]
                    ));

    // Full completion ring
    idle_count = moment_count;
    for (int unsigned offset = 0; offset <= 2 * fetch_latency; offset += 4 * sweep_step) begin
      sweep_trial(queue, offset, by_ran, 1);
      last_offset = offset;
    end
    ev_tb_log::info(name, $sformatf(
                    "sweep on queue %0d with the completion ring full, offsets 0 to %0d, step %0d: disable before the fetch %0d, fetch in flight %0d, entry buffered %0d, after a dispatch %0d",
                    queue,
                    last_offset,
                    4 * sweep_step,
                    moment_count[BeforeFetch] - idle_count[BeforeFetch],
                    moment_count[FetchInFlight] - idle_count[FetchInFlight],
                    moment_count[Buffered] - idle_count[Buffered],
                    moment_count[AfterDispatch] - idle_count[AfterDispatch]
                    ));

    if (moment_count[FetchInFlight] == earlier[FetchInFlight] ||
        moment_count[Buffered] == earlier[Buffered] || by_ran[0] == 0 || by_ran[1] == 0 ||
        by_ran[2] + by_ran[3] == 0) begin
      ev_tb_log::error(name, $sformatf(
                       "sweep on queue %0d does not cross the fetch and two dispatches", queue));
    end
  endtask

  // Several rings loaded at once with random memory timing, and each disabled at a
  // random time around its fetches and dispatches
  task random_round(int unsigned round);
    int unsigned queues[$];
    int unsigned loaded;
    longint unsigned rung;

    for (int q = 0; q < ev_pkg::NumQueues; q++) queues.push_back(q);
    queues.shuffle();
    loaded = $urandom_range(ev_pkg::NumQueues, 2);
    while (queues.size() > loaded) void'(queues.pop_back());

    foreach (queues[i]) begin
      int unsigned q = queues[i];
      int unsigned limit = host.ring_capacity(q) - host.in_ring[q];
      int unsigned count = $urandom_range(limit < 4 ? limit : 4, 1);
      for (int unsigned j = 0; j < count; j++) begin
        ev_job job;
        if ($urandom_range(5, 0) == 0) begin
          job = encode_job(
              $sformatf(
                  "round%0d_q%0d_%0d", round, q, j
              ),
              $urandom_range(
                  24, 8
              ),
              2,
              2 * $urandom_range(
                  1024, 128)
          );
        end else begin
          job = small_job($sformatf("round%0d_q%0d_%0d", round, q, j), $urandom_range(4, 0) == 0);
        end
        host.submit(job, q, 0);
      end
    end
    foreach (queues[i]) ring(queues[i]);
    rung = env.ctrl.cycle;

    queues.shuffle();
    foreach (queues[i]) begin
      int unsigned ran;
      int unsigned head;
      bit [31:0] status;
      env.wait_cycles($urandom_range(fetch_latency + 200, 0));
      withdraw_at_head(queues[i], $urandom_range(2, 0), ran, head, status);
      trials++;
    end
    host.wait_done(400_000, $sformatf("round %0d", round));
  endtask

  virtual task body();
    int unsigned queue = $urandom_range(ev_pkg::NumQueues - 1, 0);
    host.setup();
    host.service_enabled = 0;
    for (int q = 0; q < ev_pkg::NumQueues; q++) written_tail[q] = 0;
    sweep(queue);

    host.service_enabled = 1;
    host.poll_interval = 32;
    mem.read_latency_min = fetch_latency / 2;
    mem.read_latency_max = fetch_latency + 60;
    mem.write_latency_min = 2;
    mem.write_latency_max = 40;
    mem.set_backpressure(80);
    mem.reorder = 1;
    mem.interleave = 1;
    env.lite.max_skew = 2;
    env.lite.ready_percent = 70;
    for (int unsigned round = 0; round < rounds; round++) random_round(round);

    host.wait_done(400_000);
    host.service_enabled = 0;
    env.wait_cycles(200);
    host.consume();
    check_idle();
    if (early_enables == 0 || rewritten_jobs == 0 || withdrawn_jobs == 0) begin
      ev_tb_log::error(name, $sformatf(
                       "%0d enables with the discarded fetch outstanding, %0d slots rewritten, %0d withdrawn: a case was not reached",
                       early_enables,
                       rewritten_jobs,
                       withdrawn_jobs
                       ));
    end
    ev_tb_log::info(name, $sformatf(
                    "%0d withdrawals in %0d rounds after the sweep: %0d jobs dispatched before the disable, %0d kept, %0d withdrawn, %0d slots rewritten, %0d enables with the discarded fetch outstanding",
                    trials,
                    rounds,
                    ran_before,
                    kept_jobs,
                    withdrawn_jobs,
                    rewritten_jobs,
                    early_enables
                    ));
    env.pass_note = $sformatf("(%0d withdrawals, %0d withdrawn)", trials, withdrawn_jobs);
  endtask
endclass

function automatic ev_test_base create_rings_test(string test_name, ev_env env);
  ev_test_tail_rewind tail_rewind;
  ev_test_ring_accounting ring_accounting;
  ev_test_tail_withdraw tail_withdraw;
  case (test_name)
    "tail_rewind": begin
      tail_rewind = new(env);
      return tail_rewind;
    end
    "ring_accounting": begin
      ring_accounting = new(env);
      return ring_accounting;
    end
    "tail_withdraw": begin
      tail_withdraw = new(env);
      return tail_withdraw;
    end
    default: return null;
  endcase
endfunction
