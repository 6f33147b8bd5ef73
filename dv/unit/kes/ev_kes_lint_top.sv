// ev_kes with the struct types of one build, for lint of the unit alone

`include "ev_typedef.svh"

module ev_kes_lint_top #(
    parameter int unsigned SymWidth = 16,
    parameter int unsigned Lanes = 16,
    parameter int unsigned LgNMax = 12,
    localparam int unsigned HalfSymbols = ((2 * Lanes) << LgNMax) > 131072 ? ((2 * Lanes) << LgNMax) : 131072,
    localparam ev_pkg::ev_cfg_t Cfg = '{
        sym_width: SymWidth,
        field_poly: (SymWidth == 8) ? ev_pkg::GfPolyM8 : ev_pkg::GfPolyM16,
        lanes: Lanes,
        lg_n_max: LgNMax,
        half_symbols: HalfSymbols,
        pbuf_symbols: HalfSymbols / 2,
        axi_addr_width: 64,
        axi_data_width: 512,
        axi_id_width: 6,
        max_reads: 64,
        max_writes: 32,
        num_queues: 8,
        kes_max_t: 256
    }
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    input logic stop_i,
    // The bit vectors are wider than the structs of any build
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [63:0] cmd_bits_i,
    output logic [31:0] done_bits_o,
    output logic [255:0] pass_bits_o,
    input logic [7:0] pass_done_bits_i,
    input logic [4095:0] buf_req_bits_i,
    output logic [1023:0] buf_rsp_bits_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic coef_valid_i,
    output logic coef_ready_o,
    input logic [SymWidth-1:0] coef_i,
    input logic coef_last_i,
    output logic done_valid_o,
    output logic pass_valid_o,
    input logic pass_ready_i,
    input logic pass_done_valid_i,
    input logic buf_req_valid_i,
    output logic loc_coef_valid_o,
    input logic loc_coef_ready_i,
    output logic [SymWidth-1:0] loc_coef_o,
    output logic loc_coef_last_o,
    output logic busy_o
);

  `EV_TYPEDEF_ALL(Cfg)

  kes_done_t done;
  pass_t pass;
  arr_rsp_t buf_rsp;

  assign done_bits_o = 32'(done);
  assign pass_bits_o = 256'(pass);
  assign buf_rsp_bits_o = 1024'(buf_rsp);

  ev_kes #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t),
      .kes_cmd_t(kes_cmd_t),
      .kes_done_t(kes_done_t)
  ) u_kes (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cmd_valid_i(cmd_valid_i),
      .cmd_ready_o(cmd_ready_o),
      .cmd_i(kes_cmd_t'(cmd_bits_i[$bits(kes_cmd_t)-1:0])),
      .stop_i(stop_i),
      .coef_valid_i(coef_valid_i),
      .coef_ready_o(coef_ready_o),
      .coef_i(coef_i),
      .coef_last_i(coef_last_i),
      .done_valid_o(done_valid_o),
      .done_o(done),
      .pass_valid_o(pass_valid_o),
      .pass_ready_i(pass_ready_i),
      .pass_o(pass),
      .pass_done_valid_i(pass_done_valid_i),
      .pass_done_i(pass_done_t'(pass_done_bits_i[$bits(pass_done_t)-1:0])),
      .buf_req_valid_i(buf_req_valid_i),
      .buf_req_i(arr_req_t'(buf_req_bits_i[$bits(arr_req_t)-1:0])),
      .buf_rsp_o(buf_rsp),
      .loc_coef_valid_o(loc_coef_valid_o),
      .loc_coef_ready_i(loc_coef_ready_i),
      .loc_coef_o(loc_coef_o),
      .loc_coef_last_o(loc_coef_last_o),
      .busy_o(busy_o)
  );

endmodule
