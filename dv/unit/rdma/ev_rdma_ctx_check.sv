// Context of each beat in ev_rdma_ret's lookup register against the AR that carried its ID
module ev_rdma_ctx_check #(
    parameter int unsigned NumIds = 64,
    parameter int unsigned IdWidth = 6,
    parameter type ctx_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic load_i,
    input ctx_t load_ctx_i,

    input logic               ar_valid_i,
    input logic               ar_ready_i,
    input logic [IdWidth-1:0] ar_id_i,

    input logic               look_valid_i,
    input logic [IdWidth-1:0] look_id_i,
    input ctx_t               look_ctx_i
);
  ctx_t queued[$];
  ctx_t issued_ctx[NumIds];
  logic [NumIds-1:0] issued;
  int unsigned checked;

  // Contexts in AR queue order, filed by ID when the bus takes the AR
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued.delete();
      issued <= '0;
    end else begin
      // The AR queue is never fall-through, so an AR accepted now was loaded earlier
      if (ar_valid_i && ar_ready_i) begin
        if (queued.size() == 0) begin
          $error("ev_rdma_ctx_check: AR %0d accepted with no context queued", ar_id_i);
        end else if (32'(ar_id_i) >= NumIds) begin
          $error("ev_rdma_ctx_check: AR ID %0d outside the %0d IDs", ar_id_i, NumIds);
        end else begin
          issued_ctx[ar_id_i] <= queued.pop_front();
          issued[ar_id_i] <= 1'b1;
        end
      end
      if (load_i) queued.push_back(load_ctx_i);
      if (look_valid_i) checked++;
    end
  end

  a_lookup_ctx_of_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      look_valid_i |-> 32'(look_id_i) < NumIds && issued[look_id_i] &&
      look_ctx_i == issued_ctx[look_id_i])
  else
    $error(
        "ev_rdma_ctx_check: beat of ID %0d looked up with context %h, its AR carried %h",
        look_id_i,
        look_ctx_i,
        issued_ctx[look_id_i]
    );
endmodule
