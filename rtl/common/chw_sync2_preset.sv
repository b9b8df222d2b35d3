// Two-flop synchronizer whose first flop is held at the sender's reset value while the sender is in reset.

module chw_sync2_preset #(
    parameter int unsigned             WIDTH        = 1,
    parameter logic        [WIDTH-1:0] SENDER_RESET = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             sender_rst_n,
    input  logic [WIDTH-1:0] in_async,
    output logic [WIDTH-1:0] out_sync
);

  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] sync_q;

  // The first flop takes the sender's reset and not our own, so that no sample taken before a sender
  // reset stays in it afterwards. The release is safe because the sender's word still equals
  // SENDER_RESET then. Only the second flop samples the preset, so it alone resolves that event.
  always_ff @(posedge clk or negedge sender_rst_n) begin
    if (!sender_rst_n) begin
      meta_q <= SENDER_RESET;
    end else begin
      meta_q <= in_async;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= meta_q;
    end
  end

  assign out_sync = sync_q;

endmodule
