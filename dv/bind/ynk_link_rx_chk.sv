// Link receiver checker
`include "ynk_defs.vh"

module ynk_link_rx_chk #(
    parameter int FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter int VC_DEPTH   = `YNK_VC_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic link_present,
    input logic lt_valid,
    input logic [`YNK_RF_W(FLIT_WIDTH)-1:0] sa_flit,
    input logic sa_accept,
    input logic credit_valid,
    input logic [`YNK_CLS_WIDTH-1:0] credit_vc,
    input logic [`YNK_SEQ_W-1:0] rx_seq,
    input logic [`YNK_SEQ_W-1:0] expected_reg,
    input logic episode_reg,
    input logic [`YNK_SEQ_W-1:0] nack_seq_reg,
    input logic failed_reg,
    input logic [`YNK_SB_W-1:0] m_sb
);

  localparam int NUM_VC = `YNK_NUM_VC;

  wire active = rst_n && link_present;

  // Acceptance in sequence
  a_accept_expected :
  assert property (@(posedge clk) disable iff (!active) sa_accept |-> rx_seq == expected_reg);
  a_accept_advances :
  assert property (@(posedge clk) disable iff (!active) sa_accept |=> expected_reg == $past(
      expected_reg
  ) + 1'b1);
  a_expected_holds :
  assert property (@(posedge clk) disable iff (!active) !sa_accept |=> expected_reg == $past(
      expected_reg
  ));
  a_nothing_after_fail :
  assert property (@(posedge clk) disable iff (!active) failed_reg |-> !sa_accept && !lt_valid);

  // An open episode names the expected flit
  a_episode_names_expected :
  assert property (@(posedge clk) disable iff (!active) episode_reg |-> nack_seq_reg == expected_reg);

  // The sideband acknowledges the last accepted flit
  a_ack_field :
  assert property (@(posedge clk) disable iff (!active) $past(
      active
  ) |-> m_sb[`YNK_SB_ACK_SEQ] == $past(
      expected_reg
  ) - 1'b1);
  a_fail_field :
  assert property (@(posedge clk) disable iff (!active)
      $past(active) && $past(failed_reg) |-> m_sb[`YNK_SB_FAIL]);

  // Credit returns
  a_credit_vc :
  assert property (@(posedge clk) disable iff (!active) credit_valid |-> credit_vc < NUM_VC);

  // Credits never above buffer space
  int held[NUM_VC];
  always @(posedge clk) begin
    if (!active) begin
      for (int v = 0; v < NUM_VC; v++) held[v] <= 0;
    end else begin
      for (int v = 0; v < NUM_VC; v++) begin
        held[v] <= held[v] + int'(sa_accept && sa_flit[`YNK_RF_CLS] == v) -
            int'(credit_valid && credit_vc == v);
      end
    end
  end

  genvar vc;
  for (vc = 0; vc < NUM_VC; vc++) begin : g_held
    a_held_range :
    assert property (@(posedge clk) disable iff (!active || failed_reg)
        held[vc] >= 0 && held[vc] <= VC_DEPTH);
  end

endmodule
