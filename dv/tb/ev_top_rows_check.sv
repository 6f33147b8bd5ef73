// Refill and write-out rows of the decode jobs, at ev_top where the DMA ports and B meet

module ev_top_rows_check #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    localparam int unsigned Rows = 1 << Cfg.lg_n_max,
    localparam int unsigned RowWidth = Cfg.lg_n_max
) (
    input logic clk_i,
    input logic rst_ni,

    input ev_pkg::opcode_e            opcode_i,
    input logic            [Rows-1:0] bad_rows_i,
    input logic                       array_half_i,

    // ev_rdma's scratchpad writes
    input logic                wr_valid_i,
    input logic                wr_ready_i,
    input logic                wr_half_i,
    input logic [RowWidth-1:0] wr_row_i,

    // ev_wdma's scratchpad reads
    input logic                rd_valid_i,
    input logic                rd_ready_i,
    input logic                rd_half_i,
    input logic [RowWidth-1:0] rd_row_i,

    // Marks of ev_loc into the bad set
    input logic                mark_valid_i,
    input logic                mark_ready_i,
    input logic [RowWidth-1:0] mark_row_i,

    // Write-out commands from ev_seq
    input logic write_valid_i,
    input logic write_ready_i,
    input logic write_from_spad_i,
    input logic write_only_bad_i
);

  logic decode;
  logic wr_fire;
  logic rd_fire;

  assign decode  = (opcode_i == ev_pkg::OpRecover) || (opcode_i == ev_pkg::OpRepair);
  assign wr_fire = wr_valid_i && wr_ready_i;
  assign rd_fire = rd_valid_i && rd_ready_i;

  // Rows written by the refill since the half last left the array. The write-out of a half
  // starts after it leaves the array, so a read of a row in this set reads refill data.
  logic [1:0][Rows-1:0] refilled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refilled_q <= '0;
    end else begin
      refilled_q[array_half_i] <= '0;
      if (wr_fire && wr_half_i != array_half_i) refilled_q[wr_half_i][wr_row_i] <= 1'b1;
    end
  end

  // B can grow under a REPAIR refill, because a solve waits for the write-out but not for
  // the load, and a beat walked before its row was marked is still written. The reload
  // after the solve discards it, so a row that ev_loc marks while a half is away from the
  // array is let through for that half. The erasures of the list are not marks of ev_loc
  // and stay checked.
  logic mark_fire;
  logic [1:0][Rows-1:0] marked_q;
  logic [1:0][Rows-1:0] marked;

  assign mark_fire = mark_valid_i && mark_ready_i;

  always_comb begin
    marked = marked_q;
    if (mark_fire) begin
      marked[0][mark_row_i] = 1'b1;
      marked[1][mark_row_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= '0;
    end else begin
      marked_q <= marked;
      marked_q[array_half_i] <= '0;
    end
  end

  // verilog_format: off
  a_refill_skips_bad : assert property (@(posedge clk_i) disable iff (!rst_ni)
      decode && wr_fire |-> !bad_rows_i[wr_row_i] || marked[wr_half_i][wr_row_i])
  else $error("ev_top_rows_check: refill writes row %0d of half %0d, which is in B",
              wr_row_i, wr_half_i);

  a_write_out_reads_bad : assert property (@(posedge clk_i) disable iff (!rst_ni)
      decode && rd_fire |-> bad_rows_i[rd_row_i])
  else $error("ev_top_rows_check: write-out reads row %0d of half %0d, which is not in B",
              rd_row_i, rd_half_i);

  a_write_out_after_refill : assert property (@(posedge clk_i) disable iff (!rst_ni)
      decode && rd_fire |-> !refilled_q[rd_half_i][rd_row_i])
  else $error("ev_top_rows_check: write-out reads row %0d of half %0d after the refill wrote it",
              rd_row_i, rd_half_i);

  // Every scratchpad write-out of a decode job takes only the rows in B, so the reads above
  // are all corrected rows
  a_write_out_only_bad : assert property (@(posedge clk_i) disable iff (!rst_ni)
      decode && write_valid_i && write_ready_i && write_from_spad_i |-> write_only_bad_i)
  else $error("ev_top_rows_check: scratchpad write-out of a decode job without only_bad");
  // verilog_format: on

endmodule

bind ev_top ev_top_rows_check #(
    .Cfg(Cfg)
) u_rows_check (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .opcode_i         (job_ctx.opcode),
    .bad_rows_i       (bad_rows),
    .array_half_i     (array_half),
    .wr_valid_i       (spad_wr_valid),
    .wr_ready_i       (spad_wr_ready),
    .wr_half_i        (spad_wr.half),
    .wr_row_i         (spad_wr.row),
    .rd_valid_i       (spad_rd_req_valid),
    .rd_ready_i       (spad_rd_req_ready),
    .rd_half_i        (spad_rd_req.half),
    .rd_row_i         (spad_rd_req.row),
    .mark_valid_i     (mark_valid),
    .mark_ready_i     (mark_ready),
    .mark_row_i       (mark_row),
    .write_valid_i    (write_valid),
    .write_ready_i    (write_ready),
    .write_from_spad_i(write.kind == ev_pkg::WriteRows && write.src == ev_pkg::WriteSrcSpad),
    .write_only_bad_i (write.only_bad)
);
