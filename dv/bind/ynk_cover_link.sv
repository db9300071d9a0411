// Link cover points
`include "ynk_defs.vh"

module ynk_cover_link_tx #(
    parameter int RETRY_DEPTH = `YNK_RETRY_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic link_present,
    input logic [`YNK_SEQ_W-1:0] tail_reg,
    input logic [`YNK_SEQ_W-1:0] send_reg,
    input logic [`YNK_SEQ_W-1:0] send_next,
    input logic pending,
    input logic [`YNK_SEQ_W-1:0] sb_nack,
    input logic sb_good,
    input logic nack_new,
    input logic nack_rewind,
    input logic timeout_rewind
);

  localparam int INDEX_W = $clog2(RETRY_DEPTH);

  wire active = rst_n && link_present;
  wire [INDEX_W-1:0] first_index = sb_nack[INDEX_W-1:0];
  wire [INDEX_W-1:0] last_index = tail_reg[INDEX_W-1:0] - 1'b1;

  // Track a replay and remember its last flit
  logic replaying_reg;
  logic [`YNK_SEQ_W-1:0] replay_start_reg;
  logic last_valid_reg;
  logic last_wrapped_reg;
  logic [`YNK_SEQ_W-1:0] last_seq_reg;
  wire rewind = nack_rewind || timeout_rewind;
  wire replay_ends = replaying_reg && pending && !rewind && (send_reg + 1'b1 == tail_reg);
  always_ff @(posedge clk) begin
    if (!active) begin
      replaying_reg <= 1'b0;
      replay_start_reg <= '0;
      last_valid_reg <= 1'b0;
      last_wrapped_reg <= 1'b0;
      last_seq_reg <= '0;
    end else if (rewind) begin
      replaying_reg <= 1'b1;
      replay_start_reg <= send_next;
    end else if (replay_ends) begin
      replaying_reg <= 1'b0;
      last_valid_reg <= 1'b1;
      last_seq_reg <= send_reg;
      last_wrapped_reg <= send_reg[INDEX_W-1:0] < replay_start_reg[INDEX_W-1:0];
    end
  end

  // Replay across the end of the retry buffer
  c_link_replay_wraps :
  cover property (@(posedge clk) disable iff (!active) nack_rewind && (last_index < first_index));

  // Nack for the last flit of a replay that wrapped the buffer
  c_link_nack_last_of_replay :
  cover property (@(posedge clk) disable iff (!active)
      nack_rewind && last_valid_reg && last_wrapped_reg && (sb_nack == last_seq_reg));

  // Nack for a flit already acknowledged, ignored
  c_link_stale_nack :
  cover property (@(posedge clk) disable iff (!active) sb_good && nack_new && !nack_rewind);

  // Replay started by the ack timeout
  c_link_ack_timeout_replay :
  cover property (@(posedge clk) disable iff (!active) timeout_rewind);

endmodule

module ynk_cover_link_rx (
    input logic clk,
    input logic rst_n,
    input logic link_present,
    input logic data,
    input logic checked,
    input logic crc_good,
    input logic [`YNK_SEQ_W-1:0] seq_offset
);

  wire active = rst_n && link_present;

  // Good flit behind the expected number, dropped silently
  c_link_dup_behind :
  cover property (@(posedge clk) disable iff (!active) data && seq_offset[`YNK_SEQ_W-1]);

  // Flit with a bad CRC
  c_link_crc_error :
  cover property (@(posedge clk) disable iff (!active) checked && !crc_good);

endmodule

bind ynk_link_tx ynk_cover_link_tx #(
    .RETRY_DEPTH(RETRY_DEPTH)
) u_cover_link_tx (
    .clk           (clk),
    .rst_n         (rst_n),
    .link_present  (link_present),
    .tail_reg      (tail_reg),
    .send_reg      (send_reg),
    .send_next     (send_next),
    .pending       (pending),
    .sb_nack       (sb_nack),
    .sb_good       (sb_good),
    .nack_new      (s_sb[`YNK_SB_NACK_TGL] != nack_tgl_reg),
    .nack_rewind   (nack_rewind),
    .timeout_rewind(timeout_rewind)
);

bind ynk_link_rx ynk_cover_link_rx u_cover_link_rx (
    .clk         (clk),
    .rst_n       (rst_n),
    .link_present(link_present),
    .data        (data),
    .checked     (checked),
    .crc_good    (crc_good),
    .seq_offset  (seq_offset)
);
