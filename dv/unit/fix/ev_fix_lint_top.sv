// ev_fix with the struct types of one build, for lint and elaboration of the unit alone

`include "ev_typedef.svh"

module ev_fix_lint_top #(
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
    // The bit vectors are wider than the structs of any build
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [127:0] cfg_bits_i,
    input logic clear_i,
    input logic xf_req_valid_i,
    input logic [4095:0] xf_req_bits_i,
    output logic spad_req_valid_o,
    output logic [4095:0] spad_req_bits_o,
    input logic buf_req_valid_i,
    input logic [4095:0] buf_req_bits_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic forney_req_valid_o,
    output logic [ev_pkg::AccessSlots-1:0][LgNMax-1:0] forney_req_row_o,
    input logic [ev_pkg::AccessSlots-1:0][SymWidth-1:0] forney_factor_i,
    input logic [(1 << LgNMax)-1:0] bad_rows_i,
    output logic [31:0] result_bits_o,
    output logic busy_o
);

  `EV_TYPEDEF_ALL(Cfg)

  arr_req_t spad_req;
  fix_result_t result;

  assign spad_req_bits_o = 4096'(spad_req);
  assign result_bits_o   = 32'(result);

  ev_fix #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .fix_cfg_t(fix_cfg_t),
      .fix_result_t(fix_result_t)
  ) u_fix (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(fix_cfg_t'(cfg_bits_i[$bits(fix_cfg_t)-1:0])),
      .clear_i(clear_i),
      .xf_req_valid_i(xf_req_valid_i),
      .xf_req_i(arr_req_t'(xf_req_bits_i[$bits(arr_req_t)-1:0])),
      .spad_req_valid_o(spad_req_valid_o),
      .spad_req_o(spad_req),
      .buf_req_valid_i(buf_req_valid_i),
      .buf_req_i(arr_req_t'(buf_req_bits_i[$bits(arr_req_t)-1:0])),
      .forney_req_valid_o(forney_req_valid_o),
      .forney_req_row_o(forney_req_row_o),
      .forney_factor_i(forney_factor_i),
      .bad_rows_i(bad_rows_i),
      .result_o(result),
      .busy_o(busy_o)
  );

endmodule
