// Synchronizer stand-in for the crossing proof: a change of a bit shows 2 or 3 edges after sampling

module chw_sync2 #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_async,
    output logic [WIDTH-1:0] out_sync
);

  // Left undriven on purpose, the proof script makes it a free input
  logic [WIDTH-1:0] late;

  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] sync_q;
  logic [WIDTH-1:0] held_q;
  logic [WIDTH-1:0] held_value_q;
  logic [WIDTH-1:0] current;
  logic [WIDTH-1:0] changed;
  logic [WIDTH-1:0] extra;
  logic [WIDTH-1:0] passed;

  // A held change goes out first, and a change behind it waits too, so changes keep their order
  assign current = (held_q & held_value_q) | (~held_q & sync_q);
  assign changed = meta_q ^ current;
  assign extra   = (late | held_q) & changed;
  assign passed  = (current & ~(changed & ~extra)) | (meta_q & changed & ~extra);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q       <= '0;
      sync_q       <= '0;
      held_q       <= '0;
      held_value_q <= '0;
    end else begin
      meta_q       <= in_async;
      sync_q       <= passed;
      held_q       <= extra;
      held_value_q <= meta_q;
    end
  end

  assign out_sync = sync_q;

endmodule
