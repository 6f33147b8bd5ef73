// Tests written for the coverage figures

// Read and write errors of VERIFY and REPAIR: a data shard, a parity shard and the
// pointer list refused on read, and a corrected REPAIR shard refused on write, then a
// REPAIR that must still correct its shard
class ev_test_decode_errors extends ev_decode_test;
  function new(ev_env env);
    super.new(env, "decode_errors", ev_pkg::OpVerify);
  endfunction

  virtual function void configure();
    mem.set_backpressure(50);
  endfunction

  // VERIFY or REPAIR of (64, 48) with 1 KiB shards, with one bad symbol in shard 9 or none
  function ev_job code_job(string job_name, bit [7:0] op, bit faulty = 0);
    ev_job job = stripe_job(job_name, op, 64, 4, 1024);
    if (faulty) corrupt_symbol(job, 9, 5);
    return job;
  endfunction

  virtual task body();
    ev_job verify_data;
    ev_job verify_parity;
    ev_job verify_list;
    ev_job repair_read;
    ev_job repair_list;
    ev_job repair_write;
    ev_job after;
    start_host();
    if (!announce_built(ev_pkg::OpRepair, "REPAIR")) return;

    verify_data = code_job("verify_data_slverr", ev_pkg::OpVerify);
    mem.add_error_range(verify_data.shard_addr[20] + 512, 64, 1, 0, ev_pkg::AxiRespSlverr);
    host.submit(verify_data, 0);
    expect_status(verify_data, ev_pkg::CplReadError);

    verify_parity = code_job("verify_parity_decerr", ev_pkg::OpVerify);
    mem.add_error_range(verify_parity.shard_addr[60], 64, 1, 0, ev_pkg::AxiRespDecerr);
    host.submit(verify_parity, 1);
    expect_status(verify_parity, ev_pkg::CplReadError);

    verify_list = code_job("verify_list_slverr", ev_pkg::OpVerify);
    mem.add_error_range(verify_list.ptr_list_addr + 64, 64, 1, 0, ev_pkg::AxiRespSlverr);
    host.submit(verify_list, 2);
    expect_status(verify_list, ev_pkg::CplReadError);

    repair_read = code_job("repair_data_decerr", ev_pkg::OpRepair);
    mem.add_error_range(repair_read.shard_addr[33] + 960, 64, 1, 0, ev_pkg::AxiRespDecerr);
    host.submit(repair_read, 3);
    expect_status(repair_read, ev_pkg::CplReadError);

    repair_list = code_job("repair_list_slverr", ev_pkg::OpRepair);
    mem.add_error_range(repair_list.ptr_list_addr, 64, 1, 0, ev_pkg::AxiRespSlverr);
    host.submit(repair_list, 4);
    expect_status(repair_list, ev_pkg::CplReadError);

    // The corrected shard 9 is the only shard written back
    repair_write = code_job("repair_write_slverr", ev_pkg::OpRepair, 1);
    mem.add_error_range(repair_write.shard_addr[9], 64, 0, 1, ev_pkg::AxiRespSlverr);
    host.submit(repair_write, 5);
    expect_status(repair_write, ev_pkg::CplWriteError);

    after = code_job("repair_after_errors", ev_pkg::OpRepair, 1);
    host.submit(after, 5);
    host.wait_done(budget);

    check_error_index(verify_data, 20);
    check_error_index(verify_parity, 60);
    check_error_index(verify_list, ev_pkg::PtrListError);
    check_error_index(repair_read, 33);
    check_error_index(repair_list, ev_pkg::PtrListError);
    check_error_index(repair_write, 9);
    expect_repaired(after, '{9});
  endtask
endclass
