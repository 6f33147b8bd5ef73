// Status store and the status-array stream, 64 status bytes per beat in list order. ENCODE
// and DELTA have at most one shard event, their first error, and every beat is formed from
// that record in one cycle. The decode jobs also report the bad set, so their beats are
// filled one byte per cycle, walking the list index and its code position together.

module ev_seq_status #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    parameter type write_cmd_t = logic,
    parameter type status_beat_t = logic,
    localparam int unsigned Rows = 1 << Cfg.lg_n_max,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned IndexWidth = ev_pkg::ShardIndexWidth
) (
    input logic clk_i,
    // The assertions read rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                  start_i,
    input logic [IndexWidth-1:0] n_i,
    input logic [           3:0] lg_t_i,

    // Bad set of a decode job, and whether its rows count as rebuilt
    input logic            decode_i,
    input logic            verify_i,
    input logic            rebuilt_i,
    input logic [Rows-1:0] bad_rows_i,
    input logic [Rows-1:0] located_rows_i,

    // First shard event of the job
    input logic                                   record_valid_i,
    input logic                  [IndexWidth-1:0] record_index_i,
    input ev_pkg::shard_status_e                  record_code_i,

    // Status array toward ev_wdma
    input  logic         send_i,
    output logic         write_valid_o,
    input  logic         write_ready_i,
    output write_cmd_t   write_o,
    output logic         status_valid_o,
    input  logic         status_ready_i,
    output status_beat_t status_o
);

  localparam int unsigned BeatBytes = ev_pkg::AxiBeatBytes;
  localparam int unsigned LaneBits = $clog2(BeatBytes);
  localparam int unsigned BeatIndexWidth = IndexWidth - LaneBits;

  logic recorded_q;
  logic [IndexWidth-1:0] index_q;
  ev_pkg::shard_status_e code_q;
  logic write_valid_q;
  logic status_valid_q;
  logic [BeatIndexWidth-1:0] beat_q;
  logic [BeatIndexWidth-1:0] last_beat;

  // Byte walk of the decode jobs
  logic filling_q;
  logic [IndexWidth-1:0] list_q;
  logic [IndexWidth-1:0] position_q;
  logic [BeatBytes-1:0][7:0] bytes_q;
  logic [IndexWidth-1:0] k;
  ev_pkg::shard_status_e byte_code;
  logic byte_last;
  logic beat_taken;

  assign last_beat = BeatIndexWidth'((n_i - IndexWidth'(1)) >> LaneBits);
  assign k = n_i - (IndexWidth'(1) << lg_t_i);
  assign byte_last = (list_q == n_i - IndexWidth'(1));
  assign beat_taken = status_valid_q && status_ready_i;

  always_comb begin
    if (recorded_q && list_q == index_q) byte_code = code_q;
    else if (verify_i)
      byte_code = located_rows_i[RowWidth'(position_q)] ? ev_pkg::ShardLocated : ev_pkg::ShardOk;
    else if (!bad_rows_i[RowWidth'(position_q)]) byte_code = ev_pkg::ShardOk;
    else if (!rebuilt_i) byte_code = ev_pkg::ShardUnrecovered;
    else if (located_rows_i[RowWidth'(position_q)]) byte_code = ev_pkg::ShardLocated;
    else byte_code = ev_pkg::ShardErased;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recorded_q <= 1'b0;
      index_q <= '0;
      code_q <= ev_pkg::ShardOk;
      write_valid_q <= 1'b0;
      status_valid_q <= 1'b0;
      beat_q <= '0;
      filling_q <= 1'b0;
      list_q <= '0;
      position_q <= '0;
      bytes_q <= '0;
    end else if (start_i) begin
      recorded_q <= 1'b0;
      write_valid_q <= 1'b0;
      status_valid_q <= 1'b0;
      beat_q <= '0;
      filling_q <= 1'b0;
    end else begin
      if (record_valid_i && !recorded_q) begin
        recorded_q <= 1'b1;
        index_q <= record_index_i;
        code_q <= record_code_i;
      end

      // Command first, then the beats
      if (send_i) write_valid_q <= 1'b1;
      else if (write_ready_i) write_valid_q <= 1'b0;

      if (!decode_i) begin
        if (write_valid_q && write_ready_i) begin
          status_valid_q <= 1'b1;
          beat_q <= '0;
        end else if (beat_taken) begin
          if (beat_q == last_beat) status_valid_q <= 1'b0;
          else beat_q <= beat_q + BeatIndexWidth'(1);
        end
      end else begin
        if (write_valid_q && write_ready_i) begin
          filling_q <= 1'b1;
          list_q <= '0;
          position_q <= IndexWidth'(1) << lg_t_i;
          bytes_q <= '0;
          beat_q <= '0;
        end else if (filling_q) begin
          bytes_q[list_q[LaneBits-1:0]] <= 8'(byte_code);
          list_q <= list_q + IndexWidth'(1);
          position_q <= (list_q + IndexWidth'(1) == k) ? '0 : position_q + IndexWidth'(1);
          if (list_q[LaneBits-1:0] == LaneBits'(BeatBytes - 1) || byte_last) begin
            filling_q <= 1'b0;
            status_valid_q <= 1'b1;
          end
        end else if (beat_taken) begin
          status_valid_q <= 1'b0;
          bytes_q <= '0;
          if (beat_q != last_beat) begin
            beat_q <= beat_q + BeatIndexWidth'(1);
            filling_q <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    write_o = '0;
    write_o.kind = ev_pkg::WriteStatus;
    write_o.row_count = n_i;
  end

  // Beat: the recorded code in its byte lane and OK elsewhere, or the filled bytes
  always_comb begin
    status_o = '0;
    status_o.last = (beat_q == last_beat);
    if (decode_i) begin
      status_o.bytes = bytes_q;
    end else if (recorded_q && (index_q[IndexWidth-1:LaneBits] == beat_q)) begin
      status_o.bytes[8*index_q[LaneBits-1:0]+:8] = code_q;
    end
  end

  assign write_valid_o  = write_valid_q;
  assign status_valid_o = status_valid_q;

  // Assertions
`ifndef SYNTHESIS
  // The gated clock may stop for the whole of a reset, so an attempt that spans a reset
  // would end at the first edge after it, where nothing of the old state is left to check
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settled_q <= 1'b0;
    else settled_q <= 1'b1;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid_o && !write_ready_i |=> !settled_q || write_valid_o && $stable(
      write_o
  ))
  else $error("ev_seq_status: status command dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_valid_o && !status_ready_i |=> !settled_q || status_valid_o && $stable(
      status_o
  ))
  else $error("ev_seq_status: status beat dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_i |-> !write_valid_q && !status_valid_q)
  else $error("ev_seq_status: status array sent twice");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_i && !recorded_q |-> record_index_i < n_i)
  else $error("ev_seq_status: recorded shard outside the stripe");
  assert property (@(posedge clk_i) disable iff (!rst_ni) filling_q |-> position_q < n_i)
  else $error("ev_seq_status: status walk outside the stripe");
`endif

endmodule
