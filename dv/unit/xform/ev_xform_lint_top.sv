// ev_xform with the struct types of one build, for lint of the unit alone

`include "ev_typedef.svh"

module ev_xform_lint_top #(
    parameter int unsigned SymWidth = 16,
    parameter int unsigned Lanes = 16,
    parameter int unsigned LgNMax = 12,
    parameter int unsigned RunBeats = 1,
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
    input logic pass_valid_i,
    output logic pass_ready_o,
    // The bit vectors are wider than the structs of any build
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [255:0] pass_bits_i,
    output logic pass_done_valid_o,
    output logic [7:0] pass_done_bits_o,
    output logic spad_req_valid_o,
    output logic [4095:0] spad_req_bits_o,
    input logic [1023:0] spad_rsp_bits_i,
    output logic pbuf_req_valid_o,
    output logic [4095:0] pbuf_req_bits_o,
    input logic [1023:0] pbuf_rsp_bits_i,
    output logic twid_req_valid_o,
    output logic [31:0] twid_req_bits_o,
    input logic [127:0] twid_rsp_bits_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic scale_req_valid_o,
    output logic [ev_pkg::AccessSlots-1:0][LgNMax-1:0] scale_req_row_o,
    input logic [ev_pkg::AccessSlots-1:0][SymWidth-1:0] scale_factor_i,
    output logic beat_valid_o,
    input logic beat_ready_i,
    output logic [1023:0] beat_bits_o,
    input logic [(1 << LgNMax)-1:0] bad_rows_i,
    output logic busy_o
);

  `EV_TYPEDEF_ALL(Cfg)

  pass_t pass;
  pass_done_t pass_done;
  arr_req_t spad_req;
  arr_req_t pbuf_req;
  twid_req_t twid_req;
  row_beat_t beat;

  assign pass = pass_t'(pass_bits_i[$bits(pass_t)-1:0]);
  assign pass_done_bits_o = 8'(pass_done);
  assign spad_req_bits_o = 4096'(spad_req);
  assign pbuf_req_bits_o = 4096'(pbuf_req);
  assign twid_req_bits_o = 32'(twid_req);
  assign beat_bits_o = 1024'(beat);

  ev_xform #(
      .Cfg(Cfg),
      .XformRunBeats(RunBeats),
      .arr_req_t(arr_req_t),
      .arr_rsp_t(arr_rsp_t),
      .row_beat_t(row_beat_t),
      .twid_req_t(twid_req_t),
      .twid_rsp_t(twid_rsp_t),
      .pass_t(pass_t),
      .pass_done_t(pass_done_t)
  ) u_xform (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pass_valid_i(pass_valid_i),
      .pass_ready_o(pass_ready_o),
      .pass_i(pass),
      .pass_done_valid_o(pass_done_valid_o),
      .pass_done_o(pass_done),
      .spad_req_valid_o(spad_req_valid_o),
      .spad_req_o(spad_req),
      .spad_rsp_i(arr_rsp_t'(spad_rsp_bits_i[$bits(arr_rsp_t)-1:0])),
      .pbuf_req_valid_o(pbuf_req_valid_o),
      .pbuf_req_o(pbuf_req),
      .pbuf_rsp_i(arr_rsp_t'(pbuf_rsp_bits_i[$bits(arr_rsp_t)-1:0])),
      .twid_req_valid_o(twid_req_valid_o),
      .twid_req_o(twid_req),
      .twid_rsp_i(twid_rsp_t'(twid_rsp_bits_i[$bits(twid_rsp_t)-1:0])),
      .scale_req_valid_o(scale_req_valid_o),
      .scale_req_row_o(scale_req_row_o),
      .scale_factor_i(scale_factor_i),
      .beat_valid_o(beat_valid_o),
      .beat_ready_i(beat_ready_i),
      .beat_o(beat),
      .bad_rows_i(bad_rows_i),
      .busy_o(busy_o)
  );

endmodule
