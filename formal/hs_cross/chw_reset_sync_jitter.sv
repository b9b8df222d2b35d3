// Reset synchronizer stand-in for the crossing proof: released on the second or third edge

module chw_reset_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  // Left undriven on purpose, the proof script makes it a free input
  logic late;

  logic meta_q;
  logic sync_q;
  logic waited_q;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      meta_q   <= 1'b0;
      sync_q   <= 1'b0;
      waited_q <= 1'b0;
    end else begin
      meta_q   <= meta_q || !late || waited_q;
      sync_q   <= meta_q;
      waited_q <= 1'b1;
    end
  end

  assign rst_n_sync = sync_q;

endmodule
