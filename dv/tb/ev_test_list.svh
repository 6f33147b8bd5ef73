// Test selection by name

`include "ev_tests_cov.svh"
`include "ev_tests_corner.svh"
`include "ev_tests_stop_states.svh"
`include "ev_tests_mixed.svh"
`include "ev_tests_late_errors.svh"
`include "ev_tests_rules.svh"
`include "ev_tests_edges.svh"
`include "ev_tests_rings.svh"
`include "ev_tests_host_rules.svh"
`include "ev_tests_long_rows.svh"
`include "ev_tests_write_stop.svh"
`include "ev_tests_write_errors.svh"
`include "ev_tests_fail_drain.svh"

function automatic ev_test_base create_test(string test_name, ev_env env);
  ev_test_encode_perf encode_perf;
  ev_test_encode_4096 encode_4096;
  ev_test_encode_shapes encode_shapes;
  ev_test_encode_random encode_random;
  ev_test_unaligned_page unaligned_page;
  ev_test_half_rate half_rate;
  ev_test_zero_chunks zero_chunks;
  ev_test_all_queues all_queues;
  ev_test_cq_full cq_full;
  ev_test_irq_coalesce irq_coalesce;
  ev_test_abort_busy abort_busy;
  ev_test_abort_prefetched abort_prefetched;
  ev_test_read_error read_error;
  ev_test_write_error write_error;
  ev_test_fetch_error fetch_error;
  ev_test_reset_traffic reset_traffic;
  ev_test_invalid_desc invalid_desc;
  ev_test_global_halt global_halt;
  ev_test_register_rules register_rules;
  ev_test_delta delta;
  ev_test_verify verify;
  ev_test_recover recover;
  ev_test_repair repair;
  ev_test_recover_perf recover_perf;
  ev_test_recover_random recover_random;
  ev_test_recover_sizes recover_sizes;
  ev_test_recover_half_rate recover_half_rate;
  ev_test_recover_invalid recover_invalid;
  ev_test_recover_errors recover_errors;
  ev_test_recover_abort recover_abort;
  ev_test_recover_failed recover_failed;
  ev_test_recover_reset recover_reset;
  ev_test_recover_masked recover_masked;
  ev_test_recover_refill recover_refill;
  ev_test_delta_errors delta_errors;
  ev_test_delta_stopped delta_stopped;
  ev_test_verify_bound verify_bound;
  ev_test_repair_random repair_random;
  ev_test_repair_beyond repair_beyond;
  ev_test_repair_limit repair_limit;
  ev_test_repair_prefetch repair_prefetch;
  ev_test_repair_stop repair_stop;
  ev_test_verify_random verify_random;
  ev_test_verify_stop verify_stop;
  ev_test_decode_errors decode_errors;
  ev_test_verify_past_t verify_past_t;
  ev_test_stop_states_encode stop_states_encode;
  ev_test_stop_states_delta stop_states_delta;
  ev_test_stop_states_verify stop_states_verify;
  ev_test_stop_states_recover stop_states_recover;
  ev_test_stop_states_repair stop_states_repair;
  ev_test_stop_states_reset stop_states_reset;
  ev_test_stop_states_repair_solve stop_states_repair_solve;
  ev_test_mixed_random mixed_random;
  ev_test_one_parity one_parity;
  case (test_name)
    "encode_perf": begin
      encode_perf = new(env);
      return encode_perf;
    end
    "encode_4096": begin
      encode_4096 = new(env);
      return encode_4096;
    end
    "encode_shapes": begin
      encode_shapes = new(env);
      return encode_shapes;
    end
    "encode_random": begin
      encode_random = new(env);
      return encode_random;
    end
    "unaligned_page": begin
      unaligned_page = new(env);
      return unaligned_page;
    end
    "half_rate": begin
      half_rate = new(env);
      return half_rate;
    end
    "zero_chunks": begin
      zero_chunks = new(env);
      return zero_chunks;
    end
    "all_queues": begin
      all_queues = new(env);
      return all_queues;
    end
    "cq_full": begin
      cq_full = new(env);
      return cq_full;
    end
    "irq_coalesce": begin
      irq_coalesce = new(env);
      return irq_coalesce;
    end
    "abort_busy": begin
      abort_busy = new(env);
      return abort_busy;
    end
    "abort_prefetched": begin
      abort_prefetched = new(env);
      return abort_prefetched;
    end
    "read_error": begin
      read_error = new(env);
      return read_error;
    end
    "write_error": begin
      write_error = new(env);
      return write_error;
    end
    "fetch_error": begin
      fetch_error = new(env);
      return fetch_error;
    end
    "reset_traffic": begin
      reset_traffic = new(env);
      return reset_traffic;
    end
    "invalid_desc": begin
      invalid_desc = new(env);
      return invalid_desc;
    end
    "global_halt": begin
      global_halt = new(env);
      return global_halt;
    end
    "register_rules": begin
      register_rules = new(env);
      return register_rules;
    end
    "delta": begin
      delta = new(env);
      return delta;
    end
    "verify": begin
      verify = new(env);
      return verify;
    end
    "recover": begin
      recover = new(env);
      return recover;
    end
    "repair": begin
      repair = new(env);
      return repair;
    end
    "recover_perf": begin
      recover_perf = new(env);
      return recover_perf;
    end
    "recover_random": begin
      recover_random = new(env);
      return recover_random;
    end
    "recover_sizes": begin
      recover_sizes = new(env);
      return recover_sizes;
    end
    "recover_half_rate": begin
      recover_half_rate = new(env);
      return recover_half_rate;
    end
    "recover_invalid": begin
      recover_invalid = new(env);
      return recover_invalid;
    end
    "recover_errors": begin
      recover_errors = new(env);
      return recover_errors;
    end
    "recover_abort": begin
      recover_abort = new(env);
      return recover_abort;
    end
    "recover_failed": begin
      recover_failed = new(env);
      return recover_failed;
    end
    "recover_reset": begin
      recover_reset = new(env);
      return recover_reset;
    end
    "recover_masked": begin
      recover_masked = new(env);
      return recover_masked;
    end
    "recover_refill": begin
      recover_refill = new(env);
      return recover_refill;
    end
    "delta_errors": begin
      delta_errors = new(env);
      return delta_errors;
    end
    "delta_stopped": begin
      delta_stopped = new(env);
      return delta_stopped;
    end
    "verify_bound": begin
      verify_bound = new(env);
      return verify_bound;
    end
    "repair_random": begin
      repair_random = new(env);
      return repair_random;
    end
    "repair_beyond": begin
      repair_beyond = new(env);
      return repair_beyond;
    end
    "repair_limit": begin
      repair_limit = new(env);
      return repair_limit;
    end
    "repair_prefetch": begin
      repair_prefetch = new(env);
      return repair_prefetch;
    end
    "repair_stop": begin
      repair_stop = new(env);
      return repair_stop;
    end
    "verify_random": begin
      verify_random = new(env);
      return verify_random;
    end
    "verify_stop": begin
      verify_stop = new(env);
      return verify_stop;
    end
    "decode_errors": begin
      decode_errors = new(env);
      return decode_errors;
    end
    "verify_past_t": begin
      verify_past_t = new(env);
      return verify_past_t;
    end
    "one_parity": begin
      one_parity = new(env);
      return one_parity;
    end
    "stop_states_encode": begin
      stop_states_encode = new(env);
      return stop_states_encode;
    end
    "stop_states_delta": begin
      stop_states_delta = new(env);
      return stop_states_delta;
    end
    "stop_states_verify": begin
      stop_states_verify = new(env);
      return stop_states_verify;
    end
    "stop_states_recover": begin
      stop_states_recover = new(env);
      return stop_states_recover;
    end
    "stop_states_repair": begin
      stop_states_repair = new(env);
      return stop_states_repair;
    end
    "stop_states_repair_solve": begin
      stop_states_repair_solve = new(env);
      return stop_states_repair_solve;
    end
    "stop_states_reset": begin
      stop_states_reset = new(env);
      return stop_states_reset;
    end
    "mixed_random": begin
      mixed_random = new(env);
      return mixed_random;
    end
    default: begin
      ev_test_base test = create_corner_test(test_name, env);
      if (test == null) test = create_rules_test(test_name, env);
      if (test == null) test = create_edge_test(test_name, env);
      if (test == null) test = create_rings_test(test_name, env);
      if (test == null) test = create_long_rows_test(test_name, env);
      if (test == null) test = create_write_stop_test(test_name, env);
      if (test == null) test = create_write_errors_test(test_name, env);
      if (test == null) test = create_fail_drain_test(test_name, env);
      return (test != null) ? test : create_host_rules_test(test_name, env);
    end
  endcase
endfunction

// Power, quiesce and host-throughput tests
function automatic ev_test_base create_power_host_test(string test_name, ev_env env);
  ev_test_host_small_jobs small_jobs;
  ev_test_host_write_out write_out;
  ev_test_host_write_bursts write_bursts;
  case (test_name)
    "host_small_jobs": begin
      small_jobs = new(env);
      return small_jobs;
    end
    "host_write_out": begin
      write_out = new(env);
      return write_out;
    end
    "host_write_bursts": begin
      write_bursts = new(env);
      return write_bursts;
    end
    default: return create_power_test(test_name, env);
  endcase
endfunction
