// Classes of the ev_wdma unit testbench
package ev_wdma_tb_env_pkg;
  timeunit 1ns; timeprecision 1ps;

  import ev_dma_tb_pkg::*;

  // Drive just after the rising edge, sample just before the next one
  localparam realtime ClockPeriod = 10ns;
  localparam realtime DriveDelay = 1ns;
  localparam realtime SampleDelay = 8ns;

  // Beats of one row that the ev_xform stand-in sends back to back
`ifdef EV_TB_XFORM_RUN_BEATS
  localparam int unsigned XformRunBeats = `EV_TB_XFORM_RUN_BEATS;
`else
  localparam int unsigned XformRunBeats = 1;
`endif

  `include "ev_tb_log.svh"
  `include "ev_axi_mem.svh"
  `include "ev_dma_job.svh"
  `include "ev_wdma_env.svh"
  `include "ev_wdma_long_rows.svh"
  `include "ev_wdma_tests.svh"
endpackage
