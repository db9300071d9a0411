// Noisy link channel model
`include "ynk_defs.vh"

// Totals over every channel instance
package ynk_channel_stats_pkg;
  longint unsigned flit_words = 0;
  longint unsigned flit_flips = 0;
  longint unsigned sb_words = 0;
  longint unsigned sb_flips = 0;
  longint unsigned replays = 0;
  longint unsigned replayed_flits = 0;
endpackage

module ynk_channel #(
    parameter WIDTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] s_data,
    output wire [WIDTH-1:0] m_data
);

  // A word of the sideband width is a sideband word, any other a link flit
  localparam bit SIDEBAND = (WIDTH == `YNK_SB_W);

  // One bit error per error_period words, zero for none
  int unsigned error_period;
  longint unsigned state;
  longint unsigned flips;
  longint unsigned words;
  logic [WIDTH-1:0] flip;

  // Seed from the plusarg and the instance name
  initial begin
    string name;
    longint unsigned seed;
    error_period = 0;
    seed = 1;
    if (SIDEBAND) void'($value$plusargs("ynk_sb_err=%d", error_period));
    else void'($value$plusargs("ynk_flit_err=%d", error_period));
    void'($value$plusargs("ynk_noise_seed=%d", seed));
    name  = $sformatf("%m");
    state = seed * 64'h9e3779b97f4a7c15;
    foreach (name[i]) state = (state ^ longint'(name[i])) * 64'h100000001b3;
    if (state == 0) state = 1;
    flips = 0;
    words = 0;
    flip  = '0;
  end

  function automatic longint unsigned next_random();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  // Flits are counted only when valid or heartbeat is set
  wire active = SIDEBAND ? 1'b1 : (s_data[`YNK_LF_VALID] || s_data[`YNK_LF_HB]);

  // Draw one flip per cycle
  always @(posedge clk) begin
    flip <= '0;
    if (error_period != 0 && (next_random() % error_period) == 0) begin
      flip[next_random()%WIDTH] <= 1'b1;
    end
  end

  // Count what was damaged
  always @(posedge clk) begin
    if (active) begin
      words <= words + 1;
      if (flip != '0) flips <= flips + 1;
      if (SIDEBAND) begin
        ynk_channel_stats_pkg::sb_words++;
        if (flip != '0) ynk_channel_stats_pkg::sb_flips++;
      end else begin
        ynk_channel_stats_pkg::flit_words++;
        if (flip != '0) ynk_channel_stats_pkg::flit_flips++;
      end
    end
  end

  // Count go-back-N replays from the sequence numbers sent, before any damage. A flit whose
  // number is not the next new one was sent before, and a jump back starts a replay.
  logic [`YNK_SEQ_W-1:0] fresh_seq;
  logic [`YNK_SEQ_W-1:0] last_seq;
  bit sent_any = 0;

  always @(posedge clk) begin
    if (!SIDEBAND && s_data[`YNK_LF_VALID]) begin
      if (!sent_any || s_data[`YNK_LF_SEQ] == fresh_seq) begin
        fresh_seq <= s_data[`YNK_LF_SEQ] + 1'b1;
      end else begin
        ynk_channel_stats_pkg::replayed_flits++;
        if (s_data[`YNK_LF_SEQ] != last_seq + 1'b1) ynk_channel_stats_pkg::replays++;
      end
      last_seq <= s_data[`YNK_LF_SEQ];
      sent_any <= 1;
    end
  end

  assign m_data = active ? (s_data ^ flip) : s_data;

endmodule
