// Unit-to-unit request and response structs whose widths follow the configuration
`ifndef EV_TYPEDEF_SVH
`define EV_TYPEDEF_SVH

// Declares the localparams and typedefs of one build inside a module, from an
// ev_pkg::ev_cfg_t parameter. ev_top and every unit testbench expand it once
// and pass the types to the units as type parameters.
`define EV_TYPEDEF_ALL(CFG) \
  localparam int unsigned EvSymWidth = CFG.sym_width; \
  localparam int unsigned EvBanks = 2 * CFG.lanes; \
  localparam int unsigned EvBeatSyms = CFG.axi_data_width / CFG.sym_width; \
  localparam int unsigned EvRowWidth = CFG.lg_n_max; \
  localparam int unsigned EvColWidth = $clog2(CFG.half_symbols); \
  typedef logic [EvSymWidth-1:0] sym_t; \
  typedef logic [EvRowWidth-1:0] row_t; \
  typedef logic [EvColWidth-1:0] col_t; \
  typedef struct packed { \
    logic write; \
    logic half; \
    logic [3:0] lg_cols; \
    logic [ev_pkg::AccessSlots-1:0] slot_en; \
    row_t [ev_pkg::AccessSlots-1:0] row; \
    col_t [ev_pkg::AccessSlots-1:0] col; \
    sym_t [EvBanks-1:0] wdata; \
  } arr_req_t; \
  typedef struct packed { \
    sym_t [EvBanks-1:0] rdata; \
  } arr_rsp_t; \
  typedef struct packed { \
    logic half; \
    logic [3:0] lg_cols; \
    row_t row; \
    col_t col; \
    logic [EvBeatSyms-1:0] sym_en; \
    sym_t [EvBeatSyms-1:0] data; \
  } spad_wr_t; \
  typedef struct packed { \
    logic half; \
    logic [3:0] lg_cols; \
    row_t row; \
    col_t col; \
  } spad_rd_req_t; \
  typedef struct packed { \
    sym_t [EvBeatSyms-1:0] data; \
  } spad_rd_rsp_t; \
  typedef struct packed { \
    row_t row; \
    col_t col; \
    logic [EvBeatSyms-1:0] sym_en; \
    sym_t [EvBeatSyms-1:0] data; \
  } row_beat_t; \
  typedef struct packed { \
    logic [3:0] layer; \
    logic [1:0] num_layers; \
    sym_t point; \
  } twid_req_t; \
  typedef struct packed { \
    sym_t [ev_pkg::GroupFactors-1:0] factor; \
  } twid_rsp_t; \
  typedef struct packed { \
    ev_pkg::xf_mode_e mode; \
    ev_pkg::xf_src_e src; \
    ev_pkg::xf_dst_e dst; \
    logic half; \
    logic [3:0] lg_size; \
    logic [3:0] first_layer; \
    logic [1:0] num_layers; \
    row_t row_base; \
    sym_t beta; \
    logic [3:0] lg_cols; \
    col_t col_count; \
    logic mask_bad_rows; \
    logic scale_accum; \
    ev_pkg::xf_buffer_e buffer; \
    logic last_of_transform; \
    logic [7:0] tag; \
  } pass_t; \
  typedef struct packed { \
    logic [7:0] tag; \
  } pass_done_t; \
  typedef struct packed { \
    ev_pkg::load_kind_e kind; \
    logic half; \
    logic [3:0] lg_cols; \
    logic [ev_pkg::ShardIndexWidth-1:0] pos_base; \
    logic [ev_pkg::ShardIndexWidth-1:0] row_count; \
    row_t dst_row; \
    logic [ev_pkg::ShardBytesWidth-1:0] col_base; \
    col_t col_count; \
    logic skip_bad; \
    logic zero_detect; \
    logic [7:0] tag; \
  } load_cmd_t; \
  typedef struct packed { \
    logic [7:0] tag; \
    logic all_zero; \
    logic error; \
    logic [ev_pkg::ShardIndexWidth-1:0] error_index; \
  } load_done_t; \
  typedef struct packed { \
    ev_pkg::write_kind_e kind; \
    ev_pkg::write_src_e src; \
    logic half; \
    logic [3:0] lg_cols; \
    logic [ev_pkg::ShardIndexWidth-1:0] pos_base; \
    logic [ev_pkg::ShardIndexWidth-1:0] row_count; \
    row_t src_row; \
    logic [ev_pkg::ShardBytesWidth-1:0] col_base; \
    col_t col_count; \
    logic only_bad; \
    logic [7:0] tag; \
  } write_cmd_t; \
  typedef struct packed { \
    logic [7:0] tag; \
    logic error; \
    logic [ev_pkg::ShardIndexWidth-1:0] error_index; \
  } write_done_t; \
  typedef struct packed { \
    logic [ev_pkg::AxiDataWidth-1:0] bytes; \
    logic last; \
  } status_beat_t; \
  typedef struct packed { \
    ev_pkg::loc_op_e op; \
    logic [3:0] lg_t; \
    logic [3:0] lg_n; \
    logic [ev_pkg::ShardIndexWidth-1:0] n; \
    row_t delta_row; \
    logic [ev_pkg::ShardIndexWidth-1:0] degree; \
  } loc_cmd_t; \
  typedef struct packed { \
    logic fail; \
    logic [ev_pkg::ShardIndexWidth-1:0] roots; \
    logic [ev_pkg::ShardIndexWidth-1:0] new_roots; \
  } loc_done_t; \
  typedef struct packed { \
    logic [3:0] lg_t; \
    logic [3:0] lg_n; \
    logic [ev_pkg::ShardIndexWidth-1:0] erasures; \
  } kes_cmd_t; \
  typedef struct packed { \
    logic fail; \
    logic [ev_pkg::ShardIndexWidth-1:0] degree; \
  } kes_done_t; \
  typedef struct packed { \
    ev_pkg::fix_mode_e mode; \
    logic [ev_pkg::ShardIndexWidth-1:0] erasures; \
    logic [ev_pkg::ShardIndexWidth-1:0] rows; \
    col_t col_from; \
    col_t col_count; \
  } fix_cfg_t; \
  typedef struct packed { \
    logic fail; \
    col_t first_col; \
  } fix_result_t;

`endif
