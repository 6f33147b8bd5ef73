// Top-level testbench classes
package ev_tb_pkg;
  timeunit 1ns; timeprecision 1ps;

  import ev_model_pkg::*;

  // Clock and the points in each cycle where the testbench drives and samples
  localparam realtime ClockPeriod = 10ns;
  localparam realtime DriveDelay = 1ns;
  localparam realtime SampleDelay = 8ns;

  `include "ev_tb_log.svh"
  `include "ev_tb_regs.svh"
  `include "ev_axi_mem.svh"
  `include "ev_axil_driver.svh"
  `include "ev_job_expect.svh"
  `include "ev_job.svh"
  `include "ev_job_model.svh"
  `include "ev_scoreboard.svh"
  `include "ev_stop_watch.svh"
  `include "ev_host_driver.svh"
  `include "ev_env.svh"
  `include "ev_test_base.svh"
  `include "ev_tests_encode.svh"
  `include "ev_tests_host.svh"
  `include "ev_tests_decode.svh"
  `include "ev_test_list.svh"
endpackage
