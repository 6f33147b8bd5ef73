// Classes of the ev_rdma unit testbench
package ev_rdma_tb_env_pkg;
  timeunit 1ns; timeprecision 1ps;

  import ev_dma_tb_pkg::*;

  // Drive just after the rising edge, sample just before the next one
  localparam realtime ClockPeriod = 10ns;
  localparam realtime DriveDelay = 1ns;
  localparam realtime SampleDelay = 8ns;

  `include "ev_tb_log.svh"
  `include "ev_axi_mem.svh"
  `include "ev_dma_job.svh"
  `include "ev_rdma_env.svh"
  `include "ev_rdma_read_fail.svh"
  `include "ev_rdma_halt.svh"
  `include "ev_rdma_tests.svh"
endpackage
