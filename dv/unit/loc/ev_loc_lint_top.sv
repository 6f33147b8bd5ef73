// ev_loc with the struct types of one build, for lint and elaboration of the unit alone

`include "ev_typedef.svh"

module ev_loc_lint_top #(
    parameter int unsigned SymWidth = 16,
    parameter int unsigned Lanes = 16,
    parameter int unsigned LgNMax = 12,
    localparam int unsigned HalfSymbols =
        ((2 * Lanes) << LgNMax) > 131072 ? ((2 * Lanes) << LgNMax) : 131072,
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
    // The bit vectors are wider than the structs of any build
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [63:0] cmd_bits_i,
    output logic done_valid_o,
    output logic [63:0] done_bits_o,
    input logic [(1 << LgNMax)-1:0] bad_rows_i,
    input logic [15:0] bad_count_i,
    output logic pass_valid_o,
    input logic pass_ready_i,
    output logic [255:0] pass_bits_o,
    input logic pass_done_valid_i,
    input logic [7:0] pass_done_bits_i,
    input logic buf_req_valid_i,
    input logic [4095:0] buf_req_bits_i,
    output logic [1023:0] buf_rsp_bits_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic scale_req_valid_i,
    input logic [ev_pkg::AccessSlots-1:0][LgNMax-1:0] scale_req_row_i,
    output logic [ev_pkg::AccessSlots-1:0][SymWidth-1:0] scale_factor_o,
    input logic forney_req_valid_i,
    input logic [ev_pkg::AccessSlots-1:0][LgNMax-1:0] forney_req_row_i,
    output logic [ev_pkg::AccessSlots-1:0][SymWidth-1:0] forney_factor_o,
    input logic kes_coef_valid_i,
    output logic kes_coef_ready_o,
    input logic [SymWidth-1:0] kes_coef_i,
    input logic kes_coef_last_i,
    output logic mark_valid_o,
    input logic mark_ready_i,
    output logic [LgNMax-1:0] mark_row_o,
    output logic busy_o
);

  `EV_TYPEDEF_ALL(Cfg)

  loc_cmd_t cmd;
  loc_done_t done;
  pass_t pass;
  pass_done_t pass_done;
  arr_req_t buf_req;
  arr_rsp_t buf_rsp;

  assign cmd = loc_cmd_t'(cmd_bits_i[$bits(loc_cmd_t)-1:0]);
  assign done_bits_o = 64'(done);
  assign pass_bits_o = 256'(pass);
  assign pass_done = pass_done_t'(pass_done_bits_i);
  assign buf_req = arr_req_t'(buf_req_bits_i[$bits(arr_req_t)-1:0]);
  assign buf_rsp_bits_o = 1024'(buf_rsp);

  ev_loc #(
      .Cfg(Cfg),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t),
      .loc_cmd_t(loc_cmd_t),
      .loc_done_t(loc_done_t)
  ) u_loc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cmd_valid_i(cmd_valid_i),
      .cmd_ready_o(cmd_ready_o),
      .cmd_i(cmd),
      .done_valid_o(done_valid_o),
      .done_o(done),
      .bad_rows_i(bad_rows_i),
      .bad_count_i(bad_count_i),
      .pass_valid_o(pass_valid_o),
      .pass_ready_i(pass_ready_i),
      .pass_o(pass),
      .pass_done_valid_i(pass_done_valid_i),
      .pass_done_i(pass_done),
      .buf_req_valid_i(buf_req_valid_i),
      .buf_req_i(buf_req),
      .buf_rsp_o(buf_rsp),
      .scale_req_valid_i(scale_req_valid_i),
      .scale_req_row_i(scale_req_row_i),
      .scale_factor_o(scale_factor_o),
      .forney_req_valid_i(forney_req_valid_i),
      .forney_req_row_i(forney_req_row_i),
      .forney_factor_o(forney_factor_o),
      .kes_coef_valid_i(kes_coef_valid_i),
      .kes_coef_ready_o(kes_coef_ready_o),
      .kes_coef_i(kes_coef_i),
      .kes_coef_last_i(kes_coef_last_i),
      .mark_valid_o(mark_valid_o),
      .mark_ready_i(mark_ready_i),
      .mark_row_o(mark_row_o),
      .busy_o(busy_o)
  );

endmodule
