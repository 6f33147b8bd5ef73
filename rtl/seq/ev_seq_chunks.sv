// Chunk flags of a decode tile: whether chunk c holds a row in the bad set, and whether it
// holds a live row (neither bad nor padding). Two OR trees in heap order give the flags of
// every chunk size at once; the chunk of T = 2^r rows at index c is node (Rows >> r) + c.

module ev_seq_chunks #(
    parameter ev_pkg::ev_cfg_t Cfg = ev_pkg::EvCfgDefault,
    localparam int unsigned Rows = 1 << Cfg.lg_n_max,
    localparam int unsigned RowWidth = Cfg.lg_n_max,
    localparam int unsigned IndexWidth = ev_pkg::ShardIndexWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Live rows are taken when the bad set is final for the tiles that follow
    input logic                  refresh_i,
    input logic [IndexWidth-1:0] n_i,
    input logic [      Rows-1:0] bad_rows_i,

    input  logic [         3:0] lg_t_i,
    input  logic [RowWidth-1:0] chunk_i,
    output logic                has_bad_o,
    output logic                has_live_o
);

  logic [  Rows-1:0] live_q;
  logic [  Rows-1:0] below_n;
  logic [2*Rows-1:0] bad_tree;
  logic [2*Rows-1:0] live_tree;
  logic [RowWidth:0] node;

  // Generate loops: the trees have thousands of nodes, more than a procedural loop may
  // unroll. Level 0 holds the rows, level q the chunks of 2^q rows.
  for (genvar row = 0; row < Rows; row++) begin : g_row
    assign below_n[row] = (IndexWidth'(row) < n_i);
  end

  for (genvar level = 0; level <= RowWidth; level++) begin : g_level
    localparam int unsigned Nodes = Rows >> level;
    logic [Nodes-1:0] bad;
    logic [Nodes-1:0] live;
    if (level == 0) begin : g_leaf
      assign bad  = bad_rows_i;
      assign live = live_q;
    end else begin : g_pair
      for (genvar index = 0; index < Nodes; index++) begin : g_node
        assign bad[index]  = g_level[level-1].bad[2*index] || g_level[level-1].bad[2*index+1];
        assign live[index] = g_level[level-1].live[2*index] || g_level[level-1].live[2*index+1];
      end
    end
    assign bad_tree[Nodes+:Nodes]  = bad;
    assign live_tree[Nodes+:Nodes] = live;
  end

  assign bad_tree[0]  = 1'b0;
  assign live_tree[0] = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (refresh_i) begin
      live_q <= ~bad_rows_i & below_n;
    end
  end

  assign node = ((RowWidth + 1)'(Rows) >> lg_t_i) + (RowWidth + 1)'(chunk_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      has_bad_o  <= 1'b0;
      has_live_o <= 1'b0;
    end else begin
      has_bad_o  <= bad_tree[node];
      has_live_o <= live_tree[node];
    end
  end

endmodule
