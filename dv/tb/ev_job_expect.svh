// What a job must leave behind, as the job model predicts it

class ev_job_expect;
  // Completion record, when the job runs to its end
  ev_pkg::cpl_status_e status;
  bit [15:0] bad_count;
  bit [15:0] error_index;
  bit [7:0] solves;
  bit data_written;
  bit unlocated;

  // Erased marks of the pointer list as it stood at submission, by list index
  bit erased[];

  // Statuses that timing may produce instead (abort, injected errors)
  ev_pkg::cpl_status_e alternatives[$];

  // Fields that the model does not pin down
  bit check_bad_count = 1;
  bit check_solves = 1;
  bit check_unlocated = 1;
  bit check_status_array = 1;
  bit check_data_written = 1;

  // Leading columns whose codewords the stripe check reads back, all when negative
  int codeword_columns = -1;

  // Decode tile width, and the tile whose check failed (-1 when none did)
  int tile_columns;
  int failed_tile = -1;

  // Columns first to last - 1 of each output shard carry expected bytes, by list index
  int first_column[];
  int last_column[];

  // Status array bytes in list order, written only when the job has STATUS_EN
  byte unsigned status_bytes[];

  // Bytes the job may write, by line: the expected value and which bytes
  ev_line_t out_data[longint unsigned];
  ev_strb_t out_mask[longint unsigned];

  // Lines the job may read (pointer list and shard inputs)
  bit read_lines[longint unsigned];
  bit read_any;

  // Lines of systematic shards that the job must never write
  bit data_lines[longint unsigned];

  // Shards, by list index, that the job writes
  bit output_shard[];

  // Butterflies of the model's own run of the job
  longint unsigned butterflies;

  function bit allows(ev_pkg::cpl_status_e seen);
    if (seen == status) return 1;
    foreach (alternatives[i]) if (alternatives[i] == seen) return 1;
    return 0;
  endfunction

  function void allow(ev_pkg::cpl_status_e alternative);
    if (!allows(alternative)) alternatives.push_back(alternative);
  endfunction

  // Records the expected value of one output byte
  function void expect_byte(longint unsigned addr, byte unsigned value);
    longint unsigned line = addr >> 6;
    ev_line_t data;
    ev_strb_t mask;
    if (out_data.exists(line)) begin
      data = out_data[line];
      mask = out_mask[line];
    end else begin
      data = '0;
      mask = '0;
    end
    data[(addr%64)*8+:8] = value;
    mask[addr%64] = 1'b1;
    out_data[line] = data;
    out_mask[line] = mask;
  endfunction

  function void expect_symbol(longint unsigned addr, bit [15:0] value);
    expect_byte(addr, value[7:0]);
    expect_byte(addr + 1, value[15:8]);
  endfunction

  function void may_read(longint unsigned addr, longint unsigned bytes);
    if (bytes == 0) return;
    for (longint unsigned line = addr >> 6; line <= (addr + bytes - 1) >> 6; line++) begin
      read_lines[line] = 1;
    end
  endfunction

  function void mark_data(longint unsigned addr, longint unsigned bytes);
    if (bytes == 0) return;
    for (longint unsigned line = addr >> 6; line <= (addr + bytes - 1) >> 6; line++) begin
      data_lines[line] = 1;
    end
  endfunction
endclass
