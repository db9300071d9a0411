// Link transmitter checker
`include "ynk_defs.vh"

module ynk_link_tx_chk #(
    parameter int FLIT_WIDTH  = `YNK_FLIT_WIDTH,
    parameter int RETRY_DEPTH = `YNK_RETRY_DEPTH,
    parameter int VC_DEPTH    = `YNK_VC_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic link_present,
    input logic s_valid,
    input logic [`YNK_RF_W(FLIT_WIDTH)-1:0] s_flit,
    input logic [`YNK_SEQ_W-1:0] tx_free,
    input logic [`YNK_LF_W(FLIT_WIDTH)-1:0] m_link,
    input logic [`YNK_NUM_VC*`YNK_SB_CREDIT_CW-1:0] credit_ret,
    input logic [`YNK_SEQ_W-1:0] head_reg,
    input logic [`YNK_SEQ_W-1:0] tail_reg,
    input logic [`YNK_SEQ_W-1:0] send_reg,
    input logic failed_reg,
    input logic sb_good,
    input logic [`YNK_SEQ_W-1:0] ack_distance,
    input logic [`YNK_SEQ_W-1:0] occupancy
);

  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int CW = `YNK_SB_CREDIT_CW;
  localparam int SEQ_SPACE = 1 << `YNK_SEQ_W;

  wire active = rst_n && link_present;
  wire link_data = m_link[`YNK_LF_VALID];
  wire link_heartbeat = m_link[`YNK_LF_HB];
  wire [`YNK_SEQ_W-1:0] link_seq = m_link[`YNK_LF_SEQ];

  // Window size
  initial begin
    assert (RETRY_DEPTH == 2 || RETRY_DEPTH == 4 || RETRY_DEPTH == 8)
    else $error("RETRY_DEPTH must be 2, 4 or 8");
  end

  // Retry buffer bounds
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!active) s_valid && !failed_reg |-> occupancy < RETRY_DEPTH);
  a_occupancy :
  assert property (@(posedge clk) disable iff (!active) occupancy <= RETRY_DEPTH);
  a_send_in_window :
  assert property (@(posedge clk) disable iff (!active) (send_reg - head_reg) <= occupancy);
  a_free_count :
  assert property (@(posedge clk) disable iff (!active) !failed_reg |-> tx_free == RETRY_DEPTH - occupancy);

  // Acks name only flits that were written
  a_ack_in_window :
  assert property (@(posedge clk) disable iff (!active) sb_good |-> ack_distance <= occupancy);

  // Link flits
  a_heartbeat_alone :
  assert property (@(posedge clk) disable iff (!active) !(link_data && link_heartbeat));
  a_sent_from_pointer :
  assert property (@(posedge clk) disable iff (!active)
      link_data && $past(active) |-> link_seq == $past(send_reg));

  // Failure is final and silences the link
  a_fail_sticky :
  assert property (@(posedge clk) disable iff (!active) failed_reg |=> failed_reg);
  a_fail_silent :
  assert property (@(posedge clk) disable iff (!active)
      $past(active) && $past(failed_reg) |-> !link_data && !link_heartbeat);

  // Credit returns fit the downstream VC
  genvar vc;
  for (vc = 0; vc < `YNK_NUM_VC; vc++) begin : g_credit
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!active) credit_ret[CW*vc+:CW] <= VC_DEPTH);
  end

  // Each sequence number carries the flit written with it until acknowledged
  logic [RF_W-1:0] written[SEQ_SPACE];
  always @(posedge clk) begin
    if (active && s_valid && !failed_reg) written[tail_reg] <= s_flit;
  end

  a_replay_in_order :
  assert property (@(posedge clk) disable iff (!active)
      link_data |-> m_link[`YNK_LF_RF_LSB+:RF_W] == written[link_seq]);

endmodule
