// ev_csr unit testbench: host memory, register driver and the three unit models

typedef bit [7:0] ev_byte_t;

// Host memory for descriptor rings and the completion ring
class ev_csr_mem;
  ev_byte_t bytes[longint unsigned];

  function void write8(longint unsigned addr, ev_byte_t value);
    bytes[addr] = value;
  endfunction

  function ev_byte_t read8(longint unsigned addr);
    return bytes.exists(addr) ? bytes[addr] : 8'h00;
  endfunction

  function void write_desc(longint unsigned addr, ev_pkg::desc_t desc);
    for (int i = 0; i < ev_pkg::DescBytes; i++) write8(addr + i, desc[8*i+:8]);
  endfunction

  function ev_pkg::desc_t read_desc(longint unsigned addr);
    ev_pkg::desc_t desc;
    for (int i = 0; i < ev_pkg::DescBytes; i++) desc[8*i+:8] = read8(addr + i);
    return desc;
  endfunction

  function void write_cpl(longint unsigned addr, ev_pkg::cpl_t record);
    for (int i = 0; i < ev_pkg::CplBytes; i++) write8(addr + i, record[8*i+:8]);
  endfunction

  function ev_pkg::cpl_t read_cpl(longint unsigned addr);
    ev_pkg::cpl_t record;
    for (int i = 0; i < ev_pkg::CplBytes; i++) record[8*i+:8] = read8(addr + i);
    return record;
  endfunction

  function void fill(longint unsigned addr, int unsigned count, ev_byte_t value);
    for (int unsigned i = 0; i < count; i++) write8(addr + i, value);
  endfunction
endclass

// What ev_seq returns for one job, chosen by the test per tag
class ev_csr_job_plan;
  ev_pkg::cpl_status_e status = ev_pkg::CplOk;
  bit [15:0] bad_count = 0;
  bit [15:0] error_index = ev_pkg::NoShard;
  bit [7:0] solves = 0;
  bit data_written = 0;
  bit unlocated = 0;
  bit status_write_error = 0;
  int unsigned duration = 0;  // 0 picks a random one

  function void randomize_result();
    int unsigned pick = $urandom_range(9);
    status = (pick < 6) ? ev_pkg::CplOk : ev_pkg::cpl_status_e'(pick - 5);
    if (status == ev_pkg::CplFetchError || status == ev_pkg::CplAborted)
      status = ev_pkg::CplMismatch;
    bad_count = 16'($urandom_range(4096));
    error_index = ($urandom_range(1) != 0) ? ev_pkg::NoShard : 16'($urandom_range(4095));
    solves = 8'($urandom_range(255));
    data_written = 1'($urandom_range(1));
    unlocated = 1'($urandom_range(1));
  endfunction
endclass

// One job as ev_seq saw it
class ev_csr_job_event;
  ev_pkg::job_t job;
  longint unsigned accept_cycle;
  longint unsigned end_cycle;
  bit aborted;
  ev_pkg::job_end_t result;
endclass

// One completion-record write as ev_wdma saw it
class ev_csr_cpl_event;
  ev_pkg::cpl_write_req_t req;
  bit error;
  longint unsigned accept_cycle;
  longint unsigned response_cycle;
endclass

// Cycle watchdog of every wait. It ends the test at once, so that a hung wait is named
// and not left to the test's cycle limit.
class ev_csr_watchdog;
  static string test_name = "regs";

  // A read takes three cycles and a B follows its write strobe by one, and the port holds
  // one access of each kind, so every handshake of the host's one access comes within a
  // few cycles of hold_i low. The stand-ins' responses are taken as soon as they are valid.
  static int unsigned port_limit = 16;

  static function void expire(string what, longint unsigned bound);
    ev_tb_log::error("watchdog", $sformatf("%s not seen within %0d cycles", what, bound));
    $display("FAIL ev_csr %s: %0d errors", test_name, ev_tb_log::errors);
    $finish;
  endfunction
endclass

// Knobs shared by the models
class ev_csr_knobs;
  int unsigned fetch_ready_pct = 70;
  int unsigned fetch_latency_min = 2;
  int unsigned fetch_latency_max = 24;
  int unsigned job_ready_pct = 70;
  int unsigned job_length_min = 4;
  int unsigned job_length_max = 60;
  int unsigned abort_drain_max = 12;
  int unsigned cpl_ready_pct = 70;
  int unsigned cpl_latency_min = 1;
  int unsigned cpl_latency_max = 16;

  // Longest legal time from a doorbell to the response of the job's record with the
  // stand-ins: the fetch, the job with an abort drain and the record at their longest
  // latencies, and each of their handshakes waiting at its random ready. Twice that is
  // allowed.
  function longint unsigned job_limit();
    int unsigned ready = fetch_ready_pct;
    longint unsigned cycles;
    if (job_ready_pct < ready) ready = job_ready_pct;
    if (cpl_ready_pct < ready) ready = cpl_ready_pct;
    if (ready == 0) ready = 1;
    cycles = fetch_latency_max + job_length_max + abort_drain_max + cpl_latency_max +
        4 * 16 * 100 / ready + 64;
    return 2 * cycles;
  endfunction
endclass

// Checks shared by the models, plus the reference state that they need
class ev_csr_scoreboard;
  ev_csr_job_event jobs[$];
  ev_csr_cpl_event records[$];
  ev_csr_job_plan plans[bit [31:0]];
  longint unsigned queue_base[ev_pkg::NumQueues];
  int unsigned queue_lg[ev_pkg::NumQueues];
  int unsigned fetch_errors_seen[ev_pkg::NumQueues];
  bit record_outstanding = 0;
  bit record_halts = 0;
  bit end_halts = 0;
  bit job_outstanding = 0;
  int unsigned jobs_ended = 0;
  int unsigned overlaps = 0;
  longint unsigned cq_base = 0;
  int unsigned cq_lg = 1;
  int unsigned cq_prod = 0;
  bit cq_phase = 1;
  int unsigned jobs_matched = 0;

  function ev_csr_job_plan plan_of(bit [31:0] tag);
    if (!plans.exists(tag)) plans[tag] = new();
    return plans[tag];
  endfunction

  // Jobs cut off by a reset never get a record
  function void reset_state();
    record_outstanding = 0;
    record_halts = 0;
    end_halts = 0;
    job_outstanding = 0;
    cq_prod = 0;
    cq_phase = 1;
    jobs_matched = jobs.size();
    jobs_ended = jobs.size();
  endfunction

  function void set_cq(longint unsigned base, int unsigned lg);
    cq_base = base;
    cq_lg = lg;
    cq_prod = 0;
    cq_phase = 1;
  endfunction

  // Expected reserved field of a dispatched descriptor
  static function ev_pkg::desc_t compress(ev_pkg::desc_t desc);
    ev_pkg::desc_t result = desc;
    result.reserved = '0;
    result.reserved[0] = |desc.reserved;
    return result;
  endfunction

  function void on_fetch(ev_pkg::desc_fetch_req_t req);
    longint unsigned expected;
    expected = queue_base[req.queue] + 64 * longint'(req.ring_index);
    if (req.addr != expected)
      ev_tb_log::error("sb", $sformatf(
                       "fetch q%0d slot %0d at 0x%0h, expected 0x%0h",
                       req.queue,
                       req.ring_index,
                       req.addr,
                       expected
                       ));
    if (req.ring_index >= (1 << queue_lg[req.queue]))
      ev_tb_log::error("sb", $sformatf(
                       "fetch q%0d slot %0d outside the ring", req.queue, req.ring_index));
  endfunction

  // A job may run beside the previous job's record, but never beside a record that
  // halts a queue or the engine, and never beside a second job
  function void on_job(ev_csr_job_event event_item);
    if (job_outstanding) ev_tb_log::error("sb", "job offered while another runs");
    if (record_halts || end_halts)
      ev_tb_log::error("sb", "job offered beside a record that halts the queue or the engine");
    if (record_outstanding || jobs_ended > jobs_matched) overlaps++;
    job_outstanding = 1;
    jobs.push_back(event_item);
    if (jobs.size() - jobs_matched > 2)
      ev_tb_log::error("sb", "job offered while two earlier jobs wait for their records");
  endfunction

  function void on_job_end(ev_csr_job_event event_item);
    job_outstanding = 0;
    jobs_ended++;
    if (event_item.result.status_write_error) end_halts = 1;
  endfunction

  function void on_record_request(ev_csr_cpl_event event_item);
    longint unsigned expected_addr;
    ev_pkg::cpl_t record = event_item.req.record;
    if (record_outstanding) ev_tb_log::error("sb", "second record before the first response");
    record_outstanding = 1;
    record_halts = (record.status == ev_pkg::CplFetchError) || end_halts;
    end_halts = 0;
    expected_addr = cq_base + 16 * longint'(cq_prod);
    if (event_item.req.addr != expected_addr)
      ev_tb_log::error("sb", $sformatf(
                       "record at 0x%0h, expected 0x%0h", event_item.req.addr, expected_addr));
    if (record.flags[ev_pkg::CplFlagPhase] != cq_phase)
      ev_tb_log::error(
          "sb", $sformatf(
          "record phase %0d, expected %0d", record.flags[ev_pkg::CplFlagPhase], cq_phase));
    if (record.reserved != 0 || record.flags[6:2] != 0)
      ev_tb_log::error("sb", "record reserved bits set");
    if (record.status == ev_pkg::CplFetchError) begin
      if (record.tag != 0 || record.bad_count != 0 || record.error_index != ev_pkg::NoShard ||
          record.solves != 0 || record.flags[1:0] != 0)
        ev_tb_log::error("sb", $sformatf("fetch-error record fields %p", record));
    end else begin
      ev_csr_job_event job_event;
      if (jobs_matched >= jobs_ended) begin
        ev_tb_log::error("sb", $sformatf("record with no ended job: %p", record));
        return;
      end
      job_event = jobs[jobs_matched];
      jobs_matched++;
      if (record.tag != job_event.job.desc.tag || record.queue != 8'(job_event.job.queue) ||
          record.ring_index != job_event.job.ring_index)
        ev_tb_log::error("sb", $sformatf(
                         "record %p does not match job q%0d slot %0d tag %0h",
                         record,
                         job_event.job.queue,
                         job_event.job.ring_index,
                         job_event.job.desc.tag
                         ));
      if (record.status != job_event.result.status ||
          record.bad_count != job_event.result.bad_count ||
          record.error_index != job_event.result.error_index ||
          record.solves != job_event.result.solves ||
          record.flags[ev_pkg::CplFlagDataWritten] != job_event.result.data_written ||
          record.flags[ev_pkg::CplFlagUnlocated] != job_event.result.unlocated)
        ev_tb_log::error("sb", $sformatf(
                         "record %p does not carry the job end %p", record, job_event.result));
    end
    records.push_back(event_item);
  endfunction

  function void on_record_response(ev_csr_cpl_event event_item);
    record_outstanding = 0;
    record_halts = 0;
    if (!event_item.error) begin
      cq_prod++;
      if (cq_prod == (1 << cq_lg)) begin
        cq_prod  = 0;
        cq_phase = !cq_phase;
      end
    end
  endfunction
endclass

// AXI4-Lite manager
class ev_csr_host;
  virtual ev_csr_unit_if vif;
  int unsigned stall_pct = 30;
  int unsigned accesses = 0;

  function new(virtual ev_csr_unit_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.axil_req <= '0;
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge vif.clk_i);
  endtask

  task automatic random_stall();
    while ($urandom_range(99) < stall_pct) @(negedge vif.clk_i);
  endtask

  // Cycles of a handshake wait, leaving out those under the quiesce hold
  task automatic port_wait(string what, inout int unsigned waited);
    if (!vif.hold) waited++;
    if (waited > ev_csr_watchdog::port_limit)
      ev_csr_watchdog::expire(what, ev_csr_watchdog::port_limit);
  endtask

  task automatic send_aw(bit [31:0] addr);
    int unsigned waited = 0;
    random_stall();
    vif.axil_req.aw.addr  = addr;
    vif.axil_req.aw.prot  = 3'($urandom_range(7));
    vif.axil_req.aw_valid = 1;
    forever begin
      #1;
      if (vif.axil_rsp.aw_ready) break;
      port_wait("AWREADY", waited);
      @(negedge vif.clk_i);
    end
    @(negedge vif.clk_i);
    vif.axil_req.aw_valid = 0;
    vif.axil_req.aw.addr  = 32'($urandom);
  endtask

  task automatic send_w(bit [31:0] data, bit [3:0] strb);
    int unsigned waited = 0;
    random_stall();
    vif.axil_req.w.data  = data;
    vif.axil_req.w.strb  = strb;
    vif.axil_req.w_valid = 1;
    forever begin
      #1;
      if (vif.axil_rsp.w_ready) break;
      port_wait("WREADY", waited);
      @(negedge vif.clk_i);
    end
    @(negedge vif.clk_i);
    vif.axil_req.w_valid = 0;
    vif.axil_req.w.data  = 32'($urandom);
  endtask

  task automatic write(bit [31:0] addr, bit [31:0] data, output bit [1:0] resp,
                       input bit [3:0] strb = 4'hF);
    int unsigned waited = 0;
    @(negedge vif.clk_i);
    fork
      send_aw(addr);
      send_w(data, strb);
    join
    random_stall();
    vif.axil_req.b_ready = 1;
    forever begin
      #1;
      if (vif.axil_rsp.b_valid) break;
      port_wait($sformatf("BVALID of the write to 0x%03h", addr), waited);
      @(negedge vif.clk_i);
    end
    resp = vif.axil_rsp.b_resp;
    @(negedge vif.clk_i);
    vif.axil_req.b_ready = 0;
    accesses++;
  endtask

  task automatic read(bit [31:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int unsigned waited = 0;
    @(negedge vif.clk_i);
    random_stall();
    vif.axil_req.ar.addr  = addr;
    vif.axil_req.ar.prot  = 3'($urandom_range(7));
    vif.axil_req.ar_valid = 1;
    forever begin
      #1;
      if (vif.axil_rsp.ar_ready) break;
      port_wait("ARREADY", waited);
      @(negedge vif.clk_i);
    end
    @(negedge vif.clk_i);
    vif.axil_req.ar_valid = 0;
    waited = 0;
    random_stall();
    vif.axil_req.r_ready = 1;
    forever begin
      #1;
      if (vif.axil_rsp.r_valid) break;
      port_wait($sformatf("RVALID of the read of 0x%03h", addr), waited);
      @(negedge vif.clk_i);
    end
    data = vif.axil_rsp.r.data;
    resp = vif.axil_rsp.r.resp;
    @(negedge vif.clk_i);
    vif.axil_req.r_ready = 0;
    accesses++;
  endtask

  task automatic write_ok(bit [31:0] addr, bit [31:0] data);
    bit [1:0] resp;
    write(addr, data, resp);
    if (resp != ev_pkg::AxiRespOkay)
      ev_tb_log::error("host", $sformatf("write 0x%03h got resp %0d", addr, resp));
  endtask

  task automatic read_ok(bit [31:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    read(addr, data, resp);
    if (resp != ev_pkg::AxiRespOkay)
      ev_tb_log::error("host", $sformatf("read 0x%03h got resp %0d", addr, resp));
  endtask
endclass

// ev_rdma stand-in: serves descriptor fetches from host memory
class ev_csr_rdma;
  typedef struct {
    ev_pkg::desc_fetch_rsp_t rsp;
    longint unsigned due;
  } pending_t;

  virtual ev_csr_unit_if vif;
  ev_csr_mem mem;
  ev_csr_scoreboard sb;
  ev_csr_knobs knobs;
  bit error_at[longint unsigned];
  pending_t pending[$];
  int unsigned outstanding[ev_pkg::NumQueues];
  int unsigned fetches = 0;
  bit hold_responses = 0;

  function new(virtual ev_csr_unit_if vif, ev_csr_mem mem, ev_csr_scoreboard sb,
               ev_csr_knobs knobs);
    this.vif = vif;
    this.mem = mem;
    this.sb = sb;
    this.knobs = knobs;
  endfunction

  function void reset_state();
    pending.delete();
    foreach (outstanding[q]) outstanding[q] = 0;
  endfunction

  task automatic run();
    bit response_taken = 0;
    int response_index = -1;
    int unsigned offered = 0;
    forever begin
      @(negedge vif.clk_i);
      if (!vif.rst_ni) begin
        vif.fetch_req_ready = 0;
        vif.fetch_rsp_valid = 0;
        response_taken = 0;
        response_index = -1;
        reset_state();
        continue;
      end

      // response finished at the last edge
      if (response_taken) begin
        outstanding[pending[response_index].rsp.queue]--;
        pending.delete(response_index);
        response_index = -1;
        response_taken = 0;
      end

      // pick a due response, out of order
      if (response_index < 0 && !hold_responses) begin
        int due_items[$];
        foreach (pending[i]) if (pending[i].due <= vif.cycle) due_items.push_back(i);
        if (due_items.size() > 0) response_index = due_items[$urandom_range(due_items.size()-1)];
      end
      vif.fetch_rsp_valid = response_index >= 0;
      vif.fetch_rsp = (response_index >= 0) ? pending[response_index].rsp : '0;
      offered = vif.fetch_rsp_valid ? offered + 1 : 0;
      if (offered > ev_csr_watchdog::port_limit)
        ev_csr_watchdog::expire("fetch_rsp_ready", ev_csr_watchdog::port_limit);

      vif.fetch_req_ready = $urandom_range(99) < knobs.fetch_ready_pct;
      #1;
      response_taken = vif.fetch_rsp_valid && vif.fetch_rsp_ready;

      if (vif.fetch_req_valid && vif.fetch_req_ready) begin
        pending_t item;
        ev_pkg::desc_fetch_req_t req = vif.fetch_req;
        sb.on_fetch(req);
        if (outstanding[req.queue] != 0)
          ev_tb_log::error("rdma", $sformatf("second fetch of q%0d", req.queue));
        outstanding[req.queue]++;
        fetches++;
        item.rsp.queue = req.queue;
        item.rsp.ring_index = req.ring_index;
        item.rsp.error = error_at.exists(req.addr);
        item.rsp.desc = item.rsp.error ? ev_pkg::desc_t'({$urandom, $urandom}) :
            mem.read_desc(req.addr);
        item.due = vif.cycle + 1 +
            longint'($urandom_range(knobs.fetch_latency_max, knobs.fetch_latency_min));
        pending.push_back(item);
      end
    end
  endtask
endclass

// ev_seq stand-in: takes jobs, runs them for a while, honours the abort
class ev_csr_seq;
  virtual ev_csr_unit_if vif;
  ev_csr_scoreboard sb;
  ev_csr_knobs knobs;
  bit stall = 0;

  function new(virtual ev_csr_unit_if vif, ev_csr_scoreboard sb, ev_csr_knobs knobs);
    this.vif = vif;
    this.sb = sb;
    this.knobs = knobs;
  endfunction

  task automatic run();
    ev_csr_job_event current;
    ev_csr_job_plan plan;
    longint unsigned finish;
    bit end_offered;
    bit end_taken;
    longint unsigned offered_cycle;
    current = null;
    end_offered = 0;
    end_taken = 0;
    forever begin
      @(negedge vif.clk_i);
      if (!vif.rst_ni) begin
        vif.job_ready = 0;
        vif.job_end_valid = 0;
        vif.job_end = '0;
        current = null;
        end_offered = 0;
        end_taken = 0;
        continue;
      end

      if (end_taken) begin
        vif.job_end_valid = 0;
        current.end_cycle = vif.cycle;
        sb.on_job_end(current);
        current = null;
        end_offered = 0;
        end_taken = 0;
      end

      if (current == null) begin
        if (vif.job_abort) ev_tb_log::error("seq", "abort with no job");
        vif.job_ready = !stall && ($urandom_range(99) < knobs.job_ready_pct);
        #1;
        if (vif.job_valid && vif.job_ready) begin
          current = new();
          current.job = vif.job;
          current.accept_cycle = vif.cycle;
          plan = sb.plan_of(current.job.desc.tag);
          finish = vif.cycle + 1 + ((plan.duration != 0) ? plan.duration : longint
                                    '($urandom_range(knobs.job_length_max, knobs.job_length_min)));
          sb.on_job(current);
        end
        continue;
      end

      vif.job_ready = 0;

      // abort shortens the job; an ended job keeps its own status
      if (vif.job_abort && !current.aborted && !end_offered) begin
        longint unsigned drained;
        current.aborted = 1;
        drained = vif.cycle + 1 + longint'($urandom_range(knobs.abort_drain_max));
        if (drained < finish) finish = drained;
      end

      if (!end_offered && vif.cycle >= finish) begin
        ev_pkg::job_end_t result;
        result = '0;
        result.queue = current.job.queue;
        result.ring_index = current.job.ring_index;
        result.tag = current.job.desc.tag;
        result.status = plan.status;
        result.bad_count = plan.bad_count;
        result.error_index = plan.error_index;
        result.solves = plan.solves;
        result.data_written = plan.data_written;
        result.unlocated = plan.unlocated;
        result.status_write_error = plan.status_write_error;
        if (current.aborted && plan.status != ev_pkg::CplReadError &&
            plan.status != ev_pkg::CplWriteError) begin
          result.status = ev_pkg::CplAborted;
          result.error_index = ev_pkg::NoShard;
        end
        current.result = result;
        vif.job_end = result;
        vif.job_end_valid = 1;
        end_offered = 1;
        offered_cycle = vif.cycle;
      end
      // The end waits at most for the record before it, which is then being written
      if (end_offered && vif.cycle - offered_cycle > knobs.job_limit())
        ev_csr_watchdog::expire("job_end_ready", knobs.job_limit());
      #1;
      end_taken = vif.job_end_valid && vif.job_end_ready;
    end
  endtask
endclass

// ev_wdma stand-in: writes completion records into host memory
class ev_csr_wdma;
  virtual ev_csr_unit_if vif;
  ev_csr_mem mem;
  ev_csr_scoreboard sb;
  ev_csr_knobs knobs;
  bit error_at[longint unsigned];
  bit fail_next = 0;

  function new(virtual ev_csr_unit_if vif, ev_csr_mem mem, ev_csr_scoreboard sb,
               ev_csr_knobs knobs);
    this.vif = vif;
    this.mem = mem;
    this.sb = sb;
    this.knobs = knobs;
  endfunction

  task automatic run();
    ev_csr_cpl_event current;
    longint unsigned due;
    bit response_taken;
    current = null;
    response_taken = 0;
    forever begin
      @(negedge vif.clk_i);
      if (!vif.rst_ni) begin
        vif.cpl_req_ready = 0;
        vif.cpl_rsp_valid = 0;
        vif.cpl_rsp = '0;
        current = null;
        response_taken = 0;
        continue;
      end

      if (response_taken) begin
        vif.cpl_rsp_valid = 0;
        current.response_cycle = vif.cycle;
        sb.on_record_response(current);
        current = null;
        response_taken = 0;
      end

      if (current == null) begin
        vif.cpl_req_ready = $urandom_range(99) < knobs.cpl_ready_pct;
        #1;
        if (vif.cpl_req_valid && vif.cpl_req_ready) begin
          current = new();
          current.req = vif.cpl_req;
          current.accept_cycle = vif.cycle;
          current.error = fail_next || error_at.exists(current.req.addr);
          fail_next = 0;
          sb.on_record_request(current);
          if (!current.error) mem.write_cpl(current.req.addr, current.req.record);
          due = vif.cycle + 1 +
              longint'($urandom_range(knobs.cpl_latency_max, knobs.cpl_latency_min));
        end
        continue;
      end

      vif.cpl_req_ready = 0;
      if (vif.cycle >= due) begin
        vif.cpl_rsp.error = current.error;
        vif.cpl_rsp_valid = 1;
      end
      if (vif.cycle > due + ev_csr_watchdog::port_limit)
        ev_csr_watchdog::expire("cpl_rsp_ready", ev_csr_watchdog::port_limit);
      #1;
      response_taken = vif.cpl_rsp_valid && vif.cpl_rsp_ready;
    end
  endtask
endclass
