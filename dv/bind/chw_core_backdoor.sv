// Backdoor of a core's register arrays that have a window: the profiles, the fired bitmap and the
// inbox's valid bits, each as an image in window word order
`timescale 1ns / 1ps

module chw_core_backdoor
  import chw_pkg::*;
();

  import chw_backdoor_pkg::*;

  localparam int unsigned INBOX_WORD_BITS = 64;
  localparam int unsigned INBOX_WORDS = AXONS / INBOX_WORD_BITS;

  string profile_path;
  string fired_path;
  string valid_path;

  initial begin
    profile_path = $sformatf("%m.profile");
    fired_path = $sformatf("%m.fired");
    valid_path = $sformatf("%m.inbox_valid");
    add_memory(profile_path, WIN_PROFILE_WORDS, MGMT_DATA_W);
    add_memory(fired_path, WIN_FIRED_WORDS, MGMT_DATA_W);
    add_memory(valid_path, WIN_INBOX_WORDS, 1);
    add_server();
  end

  // Profile p is words 2p (low) and 2p + 1 (threshold, whose spare bits the window keeps at 0)
  always @(fetch_request) begin
    for (int p = 0; p < PROFILES; p++) begin
      images[profile_path][2*p] = '0;
      images[profile_path][2*p][MGMT_DATA_W-1:0] = MGMT_DATA_W'(u_lanes.profile_q[p].lo);
      images[profile_path][2*p+1] = '0;
      images[profile_path][2*p+1][MGMT_DATA_W-1:0] = MGMT_DATA_W'(u_lanes.profile_q[p].hi);
    end
    for (int w = 0; w < WIN_FIRED_WORDS; w++) begin
      images[fired_path][w] = '0;
      images[fired_path][w][MGMT_DATA_W-1:0] = u_lanes.fired_q[MGMT_DATA_W*w+:MGMT_DATA_W];
    end
    for (int a = 0; a < WIN_INBOX_WORDS; a++) begin
      images[valid_path][a] = '0;
      images[valid_path][a][0] = u_synapse.u_inbox.valid_q[a/AXONS][(a%AXONS)/INBOX_WORD_BITS][a%INBOX_WORD_BITS];
    end
    served_one();
  end

  always @(store_request) begin
    if (dirty[profile_path]) begin
      for (int p = 0; p < PROFILES; p++) begin
        u_lanes.profile_q[p].lo = chw_profile_lo_t'(images[profile_path][2*p][MGMT_DATA_W-1:0]);
        u_lanes.profile_q[p].hi = chw_profile_hi_t'(images[profile_path][2*p+1][MGMT_DATA_W-1:0]);
        u_lanes.profile_q[p].hi.spare = '0;
      end
    end
    if (dirty[fired_path]) begin
      for (int w = 0; w < WIN_FIRED_WORDS; w++) begin
        u_lanes.fired_q[MGMT_DATA_W*w+:MGMT_DATA_W] = images[fired_path][w][MGMT_DATA_W-1:0];
      end
    end
    if (dirty[valid_path]) begin
      for (int a = 0; a < WIN_INBOX_WORDS; a++) begin
        u_synapse.u_inbox.valid_q[a/AXONS][(a%AXONS)/INBOX_WORD_BITS][a%INBOX_WORD_BITS] = images[valid_path][a][0];
      end
    end
    served_one();
  end

endmodule

bind chw_core chw_core_backdoor u_backdoor ();
