// AXI4-Lite subordinate of the register file.
// It holds one write and one read. AW and W are captured separately, and once both
// are in, a one-cycle write strobe goes to the registers and the B response follows
// in the next cycle, after the write has landed. A read sends a strobe and waits for
// the register file's data, which comes back a fixed number of cycles later.

module ev_csr_axil #(
    parameter int unsigned NumQueues = 8,
    parameter type axil_req_t = ev_pkg::axil_req_t,
    parameter type axil_rsp_t = ev_pkg::axil_rsp_t
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  axil_req_t axil_req_i,
    output axil_rsp_t axil_rsp_o,

    // Quiesce hold: readys low
    input  logic hold_i,
    output logic pending_o,

    // Register write strobe
    output logic                       write_valid_o,
    output ev_csr_regs_pkg::reg_addr_t write_addr_o,
    output ev_csr_regs_pkg::reg_data_t write_data_o,

    // Register read strobe and its data
    output logic                       read_valid_o,
    output ev_csr_regs_pkg::reg_addr_t read_addr_o,
    input  logic                       read_data_valid_i,
    input  ev_csr_regs_pkg::reg_data_t read_data_i
);

  import ev_csr_regs_pkg::*;

  localparam logic [3:0] FullStrobe = 4'hF;

  // Address, data and response registers
  logic aw_full_q;
  reg_addr_t aw_addr_q;
  logic w_full_q;
  reg_data_t w_data_q;
  logic [3:0] w_strb_q;
  logic write_busy_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic ar_full_q;
  reg_addr_t ar_addr_q;
  logic read_busy_q;
  logic read_wait_q;
  logic r_valid_q;
  reg_data_t r_data_q;
  logic [1:0] r_resp_q;
  logic aw_ready_q;
  logic w_ready_q;
  logic ar_ready_q;
  logic write_valid_q;
  reg_addr_t write_addr_q;
  reg_data_t write_data_q;
  logic write_ok_q;
  logic write_landing_q;
  logic read_valid_q;
  reg_addr_t read_addr_q;

  logic aw_take;
  logic w_take;
  logic ar_take;
  logic b_done;
  logic r_done;
  logic write_start;
  logic read_start;
  logic write_ok;
  logic read_mapped;
  logic aw_full_d;
  logic w_full_d;
  logic ar_full_d;

  assign aw_take = axil_req_i.aw_valid && aw_ready_q;
  assign w_take = axil_req_i.w_valid && w_ready_q;
  assign ar_take = axil_req_i.ar_valid && ar_ready_q;
  assign b_done = b_valid_q && axil_req_i.b_ready;
  assign r_done = r_valid_q && axil_req_i.r_ready;

  assign write_start = aw_full_q && w_full_q && !write_busy_q;
  assign read_start = ar_full_q && !read_busy_q;
  assign write_ok = reg_mapped(aw_addr_q, NumQueues) && (w_strb_q == FullStrobe);
  assign read_mapped = reg_mapped(ar_addr_q, NumQueues);

  assign aw_full_d = (aw_full_q && !write_start) || aw_take;
  assign w_full_d = (w_full_q && !write_start) || w_take;
  assign ar_full_d = (ar_full_q && !read_start) || ar_take;

  // Address and data capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q  <= 1'b0;
      aw_addr_q  <= '0;
      w_full_q   <= 1'b0;
      w_data_q   <= '0;
      w_strb_q   <= '0;
      ar_full_q  <= 1'b0;
      ar_addr_q  <= '0;
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      ar_ready_q <= 1'b0;
    end else begin
      aw_full_q <= aw_full_d;
      w_full_q  <= w_full_d;
      ar_full_q <= ar_full_d;
      if (aw_take) aw_addr_q <= {axil_req_i.aw.addr[RegAddrWidth-1:WordShift], {WordShift{1'b0}}};
      if (w_take) begin
        w_data_q <= axil_req_i.w.data;
        w_strb_q <= axil_req_i.w.strb;
      end
      if (ar_take) ar_addr_q <= {axil_req_i.ar.addr[RegAddrWidth-1:WordShift], {WordShift{1'b0}}};
      aw_ready_q <= !aw_full_d && !hold_i;
      w_ready_q  <= !w_full_d && !hold_i;
      ar_ready_q <= !ar_full_d && !hold_i;
    end
  end

  // Write: strobe, then B once the registers hold the value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_busy_q <= 1'b0;
      write_valid_q <= 1'b0;
      write_addr_q <= '0;
      write_data_q <= '0;
      write_ok_q <= 1'b0;
      write_landing_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q <= ev_pkg::AxiRespOkay;
    end else begin
      write_valid_q   <= write_start && write_ok;
      write_landing_q <= write_start;
      if (write_start) begin
        write_busy_q <= 1'b1;
        write_addr_q <= aw_addr_q;
        write_data_q <= w_data_q;
        write_ok_q   <= write_ok;
      end
      if (write_landing_q) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= write_ok_q ? ev_pkg::AxiRespOkay : ev_pkg::AxiRespSlverr;
      end
      if (b_done) begin
        b_valid_q <= 1'b0;
        write_busy_q <= 1'b0;
      end
    end
  end

  // Read: strobe, wait for the register file, then R
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= 1'b0;
      read_wait_q <= 1'b0;
      read_valid_q <= 1'b0;
      read_addr_q <= '0;
      r_valid_q <= 1'b0;
      r_data_q <= '0;
      r_resp_q <= ev_pkg::AxiRespOkay;
    end else begin
      read_valid_q <= read_start && read_mapped;
      if (read_start) begin
        read_busy_q <= 1'b1;
        read_addr_q <= ar_addr_q;
        if (read_mapped) begin
          read_wait_q <= 1'b1;
        end else begin
          r_valid_q <= 1'b1;
          r_data_q  <= '0;
          r_resp_q  <= ev_pkg::AxiRespSlverr;
        end
      end
      if (read_wait_q && read_data_valid_i) begin
        read_wait_q <= 1'b0;
        r_valid_q <= 1'b1;
        r_data_q <= read_data_i;
        r_resp_q <= ev_pkg::AxiRespOkay;
      end
      if (r_done) begin
        r_valid_q   <= 1'b0;
        read_busy_q <= 1'b0;
      end
    end
  end

  assign write_valid_o = write_valid_q;
  assign write_addr_o  = write_addr_q;
  assign write_data_o  = write_data_q;
  assign read_valid_o  = read_valid_q;
  assign read_addr_o   = read_addr_q;

  always_comb begin
    axil_rsp_o = '0;
    axil_rsp_o.aw_ready = aw_ready_q;
    axil_rsp_o.w_ready = w_ready_q;
    axil_rsp_o.ar_ready = ar_ready_q;
    axil_rsp_o.b_valid = b_valid_q;
    axil_rsp_o.b_resp = b_resp_q;
    axil_rsp_o.r_valid = r_valid_q;
    axil_rsp_o.r.data = r_data_q;
    axil_rsp_o.r.resp = r_resp_q;
  end

  // The raw VALIDs are ORed in at the top level, to keep the register port's inputs off
  // this output
  assign pending_o = aw_full_q || w_full_q || ar_full_q || write_busy_q || read_busy_q;

  // Assertions
`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  b_stable_a : assert property (b_valid_q && !axil_req_i.b_ready
      |=> b_valid_q && $stable(b_resp_q));
  r_stable_a : assert property (r_valid_q && !axil_req_i.r_ready
      |=> r_valid_q && $stable(r_data_q) && $stable(r_resp_q));
  hold_readys_a : assert property (hold_i |=> !aw_ready_q && !w_ready_q && !ar_ready_q);
  no_overrun_a : assert property (!(aw_take && aw_full_q && !write_start)
      && !(w_take && w_full_q && !write_start) && !(ar_take && ar_full_q && !read_start));
  read_data_expected_a : assert property (read_data_valid_i |-> read_wait_q);
  one_write_a : assert property (write_valid_q |-> write_busy_q && !b_valid_q);
  // verilog_format: on
`endif

endmodule
