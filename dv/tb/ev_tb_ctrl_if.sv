// Clock, reset, sideband pins and probes of the engine
interface ev_tb_ctrl_if (
    input logic clk_i
);
  logic rst_ni;
  logic test_en;
  logic [ev_pkg::NumQueues-1:0] irq;
  logic qreqn;
  logic qacceptn;
  logic qdeny;
  logic qactive;

  // Clock controller: the engine's clock stops while clock_stop is set
  logic clock_stop;
  logic engine_clk;

  // Scratchpad and parity-buffer read counters, valid when probes_present
  logic [31:0] spad_array_reads;
  logic [31:0] spad_dma_reads;
  logic [31:0] pbuf_reads;
  logic probes_present;

  // State registers of ev_seq's job control and runners, valid when probes_present
  int job_state;
  int encode_state;
  int decode_state;
  int verify_state;
  int delta_state;

  // Datapath clock enables and unit activity, indexed by ev_pkg::gate_e
  logic [ev_pkg::NumGates-1:0] gate_en;
  logic gate_probes_present;
  logic [ev_pkg::NumGates-1:0] unit_active;
  logic activity_probes_present;

  // Clock of each gated unit and its rising edges, valid when unit_clock_probes_present
  logic [ev_pkg::NumGates-1:0] unit_clk;
  logic unit_clock_probes_present;
  longint unsigned unit_edges[ev_pkg::NumGates];

  longint unsigned cycle = 0;
  longint unsigned engine_cycle = 0;

  always @(posedge clk_i) cycle++;
  always @(posedge engine_clk) engine_cycle++;

  for (genvar gate = 0; gate < ev_pkg::NumGates; gate++) begin : g_unit_edges
    initial unit_edges[gate] = 0;
    always @(posedge unit_clk[gate]) unit_edges[gate]++;
  end
endinterface
