// Testbench environment around one engine

class ev_env;
  virtual ev_tb_ctrl_if ctrl;
  virtual ev_axi_if axi;
  virtual ev_axil_if lite_if;

  ev_axi_mem mem;
  ev_axil_driver lite;
  ev_job_model model;
  ev_scoreboard sb;
  ev_host_driver host;
  ev_stop_watch stop_watch;

  // Appended to the PASS line, to say which branch a test ran
  string pass_note = "";

  function new(virtual ev_tb_ctrl_if ctrl, virtual ev_axi_if axi, virtual ev_axil_if lite_if);
    this.ctrl = ctrl;
    this.axi = axi;
    this.lite_if = lite_if;
    mem = new(axi, ctrl);
    lite = new(lite_if);
    model = new(mem);
    sb = new(mem, model, ctrl);
    host = new(lite, mem, sb, model, ctrl);
    stop_watch = new(axi, lite_if, ctrl, sb);
  endfunction

  task start();
    lite.drive_idle();
    ctrl.qreqn   = 1;
    ctrl.test_en = 0;
    fork
      mem.run();
      lite.monitor();
      host.irq_monitor();
      host.service();
      sideband_monitor();
      stop_watch.run();
    join_none
  endtask

  // Engine, fabric and memory share the reset
  task reset(int unsigned cycles = 8);
    @(posedge ctrl.clk_i);
    #(DriveDelay);
    ctrl.rst_ni = 0;
    lite.drive_idle();
    repeat (cycles) @(posedge ctrl.clk_i);
    sb.on_reset();
    host.on_reset();
    #(DriveDelay);
    ctrl.rst_ni = 1;
    repeat (4) @(posedge ctrl.clk_i);
  endtask

  // Every sideband output is low during reset
  protected task sideband_monitor();
    forever begin
      @(posedge ctrl.clk_i);
      #(SampleDelay);
      if (!ctrl.rst_ni) begin
        if (ctrl.qacceptn !== 1'b0 || ctrl.qdeny !== 1'b0 || ctrl.qactive !== 1'b0) begin
          ev_tb_log::error("sideband", $sformatf(
                           "during reset qacceptn %b qdeny %b qactive %b",
                           ctrl.qacceptn,
                           ctrl.qdeny,
                           ctrl.qactive
                           ));
        end
      end else if ($isunknown(
              ctrl.irq
          ) || $isunknown(
              ctrl.qacceptn
          ) || $isunknown(
              ctrl.qdeny
          ) || $isunknown(
              ctrl.qactive
          )) begin
        ev_tb_log::error("sideband", "an interrupt or Q-channel output is unknown");
      end
    end
  endtask

  task wait_cycles(longint unsigned cycles);
    repeat (cycles) @(posedge ctrl.clk_i);
  endtask

  function void report();
    ev_tb_log::info("env", $sformatf(
                    "cycles %0d, records %0d, stripes checked %0d, bytes checked %0d",
                    ctrl.cycle,
                    sb.records,
                    sb.stripes_checked,
                    sb.checked_bytes
                    ));
    ev_tb_log::info("env", $sformatf(
                    "memory: %0d read bursts (%0d beats), %0d write bursts (%0d beats), peak %0d reads and %0d writes in flight",
                    mem.read_bursts,
                    mem.read_beats,
                    mem.write_bursts,
                    mem.write_beats,
                    mem.peak_reads,
                    mem.peak_writes
                    ));
  endfunction
endclass
