// Corner cases of the cover points: zero stripes, unaligned shards, lost credit,
// aborts and reset with every queue loaded

// ENCODE with every message shard zero must write all-zero parity and complete OK
class ev_test_zero_stripe extends ev_test_base;
  function new(ev_env env);
    super.new(env, "zero_stripe");
  endfunction

  virtual function void configure();
    mem.set_backpressure(60);
  endfunction

  function ev_job zero_job(string job_name, int unsigned n, int unsigned lg_t,
                           int unsigned shard_bytes);
    ev_job job = encode_job(job_name, n, lg_t, shard_bytes);
    for (int unsigned i = 0; i < job.k(); i++) mem.fill_zero(job.shard_addr[i], shard_bytes);
    return job;
  endfunction

  virtual task body();
    ev_job jobs[$];
    host.setup();

    // One tile, several tiles, T = 1 with an odd tail, and a shortened code
    jobs.push_back(zero_job("zero_one_tile", 32, 4, 256));
    jobs.push_back(zero_job("zero_tiles", 128, 6, 4096));
    jobs.push_back(zero_job("zero_t1", 9, 0, 130));
    jobs.push_back(zero_job("zero_shortened", 200, 5, 66));
    foreach (jobs[i]) host.submit(jobs[i], i % ev_pkg::NumQueues);
    host.wait_done(budget);

    // Every parity byte must read back as zero
    foreach (jobs[j]) begin
      ev_job job = jobs[j];
      int unsigned nonzero = 0;
      if (job.seen_status != ev_pkg::CplOk) begin
        ev_tb_log::error(name, $sformatf("%s completed %s", job.describe(), job.seen_status.name()
                         ));
      end
      for (int unsigned i = job.k(); i < job.n; i++) begin
        for (int unsigned b = 0; b < job.shard_bytes; b++) begin
          if (mem.read_byte(job.shard_addr[i] + b) != 0) nonzero++;
        end
      end
      if (nonzero != 0) begin
        ev_tb_log::error(name, $sformatf("%s left %0d nonzero parity bytes", job.describe(), nonzero
                         ));
      end
    end
  endtask
endclass

// Shards that start off a 64-byte line, read and written, and the half-rate codes
// with one such shard among aligned ones
class ev_test_unaligned_shards extends ev_test_base;
  function new(ev_env env);
    super.new(env, "unaligned_shards");
  endfunction

  virtual function void configure();
    mem.set_backpressure(70);
  endfunction

  // Every shard at an even offset from 2 to 62 into a line
  function ev_job scattered_job(string job_name, int unsigned n, int unsigned lg_t,
                                int unsigned shard_bytes);
    ev_job job = host.new_job(job_name, ev_pkg::OpEncode, n, lg_t, shard_bytes);
    foreach (job.shard_addr[i])
    job.shard_addr[i] = host.alloc(shard_bytes, 64, 2 + 2 * ((5 * i) % 31));
    return job;
  endfunction

  virtual task body();
    ev_job scattered;
    ev_job crossing;
    ev_job lone_parity;
    ev_job lone_data;
    ev_job pair_data;
    ev_job pair_parity;
    host.setup();

    scattered = scattered_job("scattered", 24, 3, 1000);
    host.place_job(scattered);
    host.submit(scattered, 0);

    // Parity starting 62 bytes before a page end
    crossing = scattered_job("crossing", 12, 2, 700);
    crossing.shard_addr[9] = host.alloc_page_offset(700, 'hFC2);
    crossing.shard_addr[3] = host.alloc_page_offset(700, 'hFE);
    host.place_job(crossing);
    host.submit(crossing, 1);

    lone_parity = host.new_job("half_lone_parity", ev_pkg::OpEncode, 64, 5, 1024);
    lone_parity.shard_addr[40] = host.alloc(1024, 64, 30);
    host.place_job(lone_parity);
    host.submit(lone_parity, 2);

    lone_data = host.new_job("half_lone_data", ev_pkg::OpEncode, 16, 3, 512);
    lone_data.shard_addr[7] = host.alloc(512, 64, 46);
    host.place_job(lone_data);
    host.submit(lone_data, 3);

    pair_data = host.new_job("pair_data", ev_pkg::OpEncode, 2, 0, 320);
    pair_data.shard_addr[0] = host.alloc(320, 64, 6);
    host.place_job(pair_data);
    host.submit(pair_data, 4);

    pair_parity = host.new_job("pair_parity", ev_pkg::OpEncode, 2, 0, 130);
    pair_parity.shard_addr[1] = host.alloc(130, 64, 58);
    host.place_job(pair_parity);
    host.submit(pair_parity, 5);
    host.wait_done(budget);

    foreach (sb.completed[i]) begin
      if (sb.completed[i].seen_status != ev_pkg::CplOk) begin
        ev_tb_log::error(
            name, $sformatf(
            "%s completed %s", sb.completed[i].describe(), sb.completed[i].seen_status.name()));
      end
    end
  endtask
endclass

// A queue with credit left and nothing buffered loses its credit, and the next
// candidate in queue order is picked
class ev_test_wrr_credit extends ev_test_base;
  function new(ev_env env);
    super.new(env, "wrr_credit");
  endfunction

  virtual function void configure();
    mem.set_fast();
    host.cq_lg = 3;
    host.weight[0] = 3;
    host.weight[1] = 2;
  endfunction

  // The scheduling rule of the host interface, from state (g, c), for queues that hold
  // the given numbers of jobs and are candidates while they hold any
  static function int unsigned wrr_order(int unsigned counts[ev_pkg::NumQueues],
                                         int unsigned weights[ev_pkg::NumQueues],
                                         ref int unsigned g, ref int unsigned c, ref int order[$]);
    int unsigned losses = 0;
    forever begin
      int pick = -1;
      if (counts[g] > 0 && c > 0) begin
        pick = g;
        c--;
      end else begin
        if (c > 0) losses++;
        for (int step = 1; step <= ev_pkg::NumQueues; step++) begin
          int unsigned q = (g + step) % ev_pkg::NumQueues;
          if (counts[q] > 0) begin
            pick = q;
            g = q;
            c = weights[q];
            break;
          end
        end
      end
      if (pick < 0) return losses;
      counts[pick]--;
      order.push_back(pick);
    end
  endfunction

  virtual task body();
    int unsigned filler = (1 << host.cq_lg) - 1;
    int unsigned counts[ev_pkg::NumQueues];
    int unsigned g = ev_pkg::NumQueues - 1;
    int unsigned c = 0;
    int unsigned losses;
    int expected[$];
    int unsigned first_record;
    bit [31:0] status;

    host.setup();
    host.service_enabled = 0;

    // Fill the completion ring from queue 7, at weight 0, so that (g, c) stays (7, 0)
    foreach (counts[q]) counts[q] = 0;
    counts[7] = filler;
    for (int i = 0; i < filler; i++)
      host.submit(encode_job($sformatf("filler%0d", i), 8, 2, 64), 7);
    wait_records(filler, 100_000);
    void'(wrr_order(counts, host.weight, g, c, expected));
    expected.delete();

    // Queue 0 runs out with credit left twice over, queue 1 once
    first_record = sb.records;
    foreach (counts[q]) counts[q] = 0;
    counts[0] = 2;
    counts[1] = 4;
    counts[2] = 2;
    for (int q = 0; q < 3; q++) begin
      for (int i = 0; i < counts[q]; i++) begin
        host.submit(encode_job($sformatf("q%0d_%0d", q, i), 16, 3, 512), q, i == counts[q] - 1);
      end
    end
    for (int q = 0; q < 3; q++) begin
      longint unsigned start = env.ctrl.cycle;
      do begin
        host.read_reg(queue_reg(q, RegQStatus), status);
      end while (!status[QStatusPrefetchedBit] && env.ctrl.cycle - start < 20_000);
      if (!status[QStatusPrefetchedBit]) begin
        ev_tb_log::error(name, $sformatf("queue %0d never prefetched behind the full ring", q));
      end
    end
    losses = wrr_order(counts, host.weight, g, c, expected);
    if (losses == 0) ev_tb_log::error(name, "the stimulus loses no credit");

    host.service_enabled = 1;
    host.wait_done(budget);

    if (sb.record_queues.size() != first_record + expected.size()) begin
      ev_tb_log::error(
          name, $sformatf(
          "%0d records for %0d jobs", sb.record_queues.size() - first_record, expected.size()));
    end else begin
      foreach (expected[i]) begin
        if (sb.record_queues[first_record+i] != expected[i]) begin
          ev_tb_log::error(name, $sformatf(
                           "dispatch %0d went to queue %0d, weighted round-robin gives %0d",
                           i,
                           sb.record_queues[first_record+i],
                           expected[i]
                           ));
          break;
        end
      end
    end
    ev_tb_log::info(name, $sformatf("%0d dispatches, %0d with credit lost", expected.size(), losses
                    ));
  endtask
endclass

// Jobs of two per queue, long enough that every queue has one running or buffered
// when the test acts
virtual class ev_loaded_queues_test extends ev_test_base;
  int unsigned jobs_per_queue = 2;

  function new(ev_env env, string name);
    super.new(env, name);
    budget = 3_000_000;
  endfunction

  virtual function void configure();
    mem.set_far();
    mem.write_latency_min = 20;
    mem.write_latency_max = 60;
    mem.set_backpressure(90);
  endfunction

  task load_queues(string prefix);
    for (int i = 0; i < jobs_per_queue; i++) begin
      for (int q = 0; q < ev_pkg::NumQueues; q++) begin
        host.submit(encode_job($sformatf("%s_q%0d_%0d", prefix, q, i), 12, 2, 32768 + 64), q);
      end
    end
  endtask

  // Waits until every queue shows PREFETCHED or RUNNING, then reads all eight again
  // back to back so that the last pass shows them loaded together
  task wait_loaded(output bit loaded);
    bit [31:0] status;
    longint unsigned start = env.ctrl.cycle;
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      do begin
        host.read_reg(queue_reg(q, RegQStatus), status);
      end while (!(status[QStatusPrefetchedBit] || status[QStatusRunningBit]) &&
                 env.ctrl.cycle - start < 50_000);
    end
    loaded = 1;
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      host.read_reg(queue_reg(q, RegQStatus), status);
      if (!(status[QStatusPrefetchedBit] || status[QStatusRunningBit])) begin
        ev_tb_log::error(name, $sformatf("queue %0d holds no job (Q_STATUS 0x%0h)", q, status));
        loaded = 0;
      end
    end
  endtask

  function ev_job running_job();
    foreach (sb.pending[q]) begin
      if (sb.pending[q].size() != 0 && sb.pending[q][0].started) return sb.pending[q][0];
    end
    return null;
  endfunction
endclass

// All eight queues aborted back to back while each holds a job
class ev_test_abort_all extends ev_loaded_queues_test;
  function new(ev_env env);
    super.new(env, "abort_all");
  endfunction

  virtual task body();
    ev_job victim;
    ev_job first_run;
    bit loaded;
    bit [31:0] value;
    longint unsigned ack;
    int unsigned records_before;
    host.setup();
    load_queues("abort");

    wait_traffic(200_000);
    wait_loaded(loaded);
    victim = running_job();
    if (victim == null) begin
      ev_tb_log::error(name, "no job is running at the abort");
    end else begin
      victim.prediction.allow(ev_pkg::CplAborted);
      ev_tb_log::info(name, $sformatf("aborting during %s", victim.describe()));
    end
    foreach (sb.pending[q])
      foreach (sb.pending[q][i]) sb.pending[q][i].prediction.allow(ev_pkg::CplAborted);
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      host.write_reg(queue_reg(q, RegQCtrl), host.q_ctrl_value(q, 0, 1));
      host.queue_enabled[q] = 0;
    end
    for (int q = 0; q < ev_pkg::NumQueues; q++) host.wait_abort_ack(q, ack);

    // Nothing buffered or running, and nothing dispatched after the acknowledgements
    records_before = sb.records;
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      host.read_reg(queue_reg(q, RegQStatus), value);
      if (value[QStatusPrefetchedBit] || value[QStatusRunningBit] || value[QStatusEnabledBit] ||
          value[QStatusAbortingBit]) begin
        ev_tb_log::error(name, $sformatf("queue %0d Q_STATUS 0x%0h after its abort", q, value));
      end
    end
    env.wait_cycles(2000);
    if (sb.records != records_before) begin
      ev_tb_log::error(name, $sformatf(
                       "%0d records after every queue was aborted", sb.records - records_before));
    end
    if (victim != null && !(victim.done && victim.seen_status == ev_pkg::CplAborted)) begin
      ev_tb_log::error(name, $sformatf("%s was not ABORTED", victim.describe()));
    end

    // The jobs that did not start run in ring order once the queues are enabled again
    foreach (sb.pending[q]) begin
      foreach (sb.pending[q][i]) sb.pending[q][i].prediction.alternatives.delete();
    end
    for (int q = 0; q < ev_pkg::NumQueues; q++) host.enable_queue(q);
    host.wait_done(budget);
    foreach (sb.completed[i]) begin
      ev_job job = sb.completed[i];
      if (job != victim && job.seen_status != ev_pkg::CplOk) begin
        ev_tb_log::error(name, $sformatf("%s completed %s", job.describe(), job.seen_status.name()
                         ));
      end
    end
  endtask
endclass

// Reset while every queue holds a job, then a full round of jobs on every queue
class ev_test_reset_loaded extends ev_loaded_queues_test;
  function new(ev_env env);
    super.new(env, "reset_loaded");
  endfunction

  virtual task body();
    bit loaded;
    bit [31:0] value;
    longint unsigned records_before;
    host.setup();
    load_queues("cut");
    wait_traffic(200_000);
    wait_loaded(loaded);
    host.service_enabled = 0;
    env.reset();

    // qacceptn_o rises at the fifth edge after the release, one after env.reset returns
    env.wait_cycles(2);
    if (env.ctrl.qacceptn !== 1'b1) ev_tb_log::error(name, "qacceptn_o is low after reset");
    host.read_reg(RegCqProd, value);
    if (value != (1 << CqPhaseBit))
      ev_tb_log::error(name, $sformatf("CQ_PROD 0x%0h after reset", value));
    host.read_reg(RegStatus, value);
    if (value != 0) ev_tb_log::error(name, $sformatf("STATUS 0x%0h after reset", value));
    for (int q = 0; q < ev_pkg::NumQueues; q++) begin
      host.read_reg(queue_reg(q, RegQHead), value);
      if (value != 0)
        ev_tb_log::error(name, $sformatf("queue %0d Q_HEAD %0d after reset", q, value));
      host.read_reg(queue_reg(q, RegQTail), value);
      if (value != 0)
        ev_tb_log::error(name, $sformatf("queue %0d Q_TAIL %0d after reset", q, value));
      host.read_reg(queue_reg(q, RegQStatus), value);
      if (value != 0)
        ev_tb_log::error(name, $sformatf("queue %0d Q_STATUS 0x%0h after reset", q, value));
    end
    if (env.ctrl.irq != 0) ev_tb_log::error(name, "irq_o is not zero after reset");

    // Every queue again, two jobs each, and the completion ring from slot 0
    host.service_enabled = 1;
    host.setup();
    records_before = sb.records;
    load_queues("after");
    host.wait_done(budget);
    if (sb.records - records_before != ev_pkg::NumQueues * jobs_per_queue) begin
      ev_tb_log::error(name, $sformatf(
                       "%0d records after reset for %0d jobs",
                       sb.records - records_before,
                       ev_pkg::NumQueues * jobs_per_queue
                       ));
    end
  endtask
endclass

function automatic ev_test_base create_corner_test(string test_name, ev_env env);
  ev_test_zero_stripe zero_stripe;
  ev_test_unaligned_shards unaligned_shards;
  ev_test_wrr_credit wrr_credit;
  ev_test_abort_all abort_all;
  ev_test_reset_loaded reset_loaded;
  case (test_name)
    "zero_stripe": begin
      zero_stripe = new(env);
      return zero_stripe;
    end
    "unaligned_shards": begin
      unaligned_shards = new(env);
      return unaligned_shards;
    end
    "wrr_credit": begin
      wrr_credit = new(env);
      return wrr_credit;
    end
    "abort_all": begin
      abort_all = new(env);
      return abort_all;
    end
    "reset_loaded": begin
      reset_loaded = new(env);
      return reset_loaded;
    end
    default: return null;
  endcase
endfunction
