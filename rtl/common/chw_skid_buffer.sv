// Two-entry register buffer for a valid-ready handshake. The ready it returns comes from its own
// flop, and so do the valid and data it offers, unless the bypass is on, so no path runs through
// it from one side to the other. It passes one transfer a cycle while the far side takes every
// cycle. With the bypass an entry offered to an empty buffer goes out in the same cycle, which
// adds no latency to the handshake, and only the ready is registered.

module chw_skid_buffer #(
    parameter int unsigned WIDTH  = 8,
    parameter bit          BYPASS = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Empties both entries and closes the input for that cycle. An entry taken in the first cycle
    // of a flush, while the ready still shows the state before it, is dropped too.
    input logic flush,

    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             in_ready,

    output logic             out_valid,
    output logic [WIDTH-1:0] out_data,
    input  logic             out_ready
);

  logic             head_valid_q;
  logic [WIDTH-1:0] head_q;
  logic             spare_valid_q;
  logic [WIDTH-1:0] spare_q;
  logic             ready_q;

  logic             in_take;
  logic             out_take;
  logic             head_load;
  logic             spare_load;
  logic             head_valid_next;
  logic             spare_valid_next;

  logic             pass_take;

  assign in_take   = in_valid && ready_q;
  assign out_take  = head_valid_q && out_ready;
  assign pass_take = BYPASS && !head_valid_q && in_take && out_ready;

  // The head takes the spare, or the new entry when the spare is empty and the entry does not
  // pass straight through. The spare fills only when the head stays.
  always_comb begin
    head_valid_next = head_valid_q;
    spare_valid_next = spare_valid_q;
    head_load = 1'b0;
    spare_load = 1'b0;

    if (!head_valid_q || out_take) begin
      if (spare_valid_q) begin
        head_valid_next = 1'b1;
        spare_valid_next = in_take;
        spare_load = in_take;
      end else begin
        head_valid_next = in_take && !pass_take;
        head_load = in_take && !pass_take;
      end
    end else if (in_take) begin
      spare_valid_next = 1'b1;
      spare_load = 1'b1;
    end
  end

  // Entry flags and the ready, which is low in reset and in the cycle after it or after a flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q       <= 1'b0;
    end else if (flush) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q       <= 1'b0;
    end else begin
      head_valid_q  <= head_valid_next;
      spare_valid_q <= spare_valid_next;
      ready_q       <= !spare_valid_next;
    end
  end

  // Entries, not reset
  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= in_data;
    end else if ((!head_valid_q || out_take) && spare_valid_q) begin
      head_q <= spare_q;
    end
    if (spare_load) begin
      spare_q <= in_data;
    end
  end

  assign in_ready = ready_q;

  if (BYPASS) begin : g_bypass
    assign out_valid = head_valid_q || in_take;
    assign out_data  = head_valid_q ? head_q : in_data;
  end else begin : g_registered
    assign out_valid = head_valid_q;
    assign out_data  = head_q;
  end

endmodule
