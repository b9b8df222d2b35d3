// Spike output stream: the registered end-of-step due flag follows the queue head and spike count.

module chw_host_stream_out_checker
  import chw_pkg::*;
(
    input logic               clk_host,
    input logic               rst_host_n,
    input logic               eos_due_q,
    input logic               eos_pending,
    input logic [COUNT_W-1:0] spikes_q,
    input logic [COUNT_W-1:0] eos_head_count
);

  due_matches_count :
  assert property (@(posedge clk_host) disable iff (!rst_host_n)
      eos_due_q == (eos_pending && (spikes_q >= eos_head_count)))
  else $error("stream out: end-of-step due flag disagrees with the queue head and spike count");

endmodule

bind chw_host_stream_out chw_host_stream_out_checker u_stream_out_checker (
    .clk_host      (clk_host),
    .rst_host_n    (rst_host_n),
    .eos_due_q     (eos_due_q),
    .eos_pending   (eos_pending),
    .spikes_q      (spikes_q),
    .eos_head_count(eos_head.count)
);
