// Link pair end-to-end checker
`include "ynk_defs.vh"

module ynk_formal_link_chk #(
    parameter int FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter int VC_DEPTH   = `YNK_VC_DEPTH
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     tx_failed,
    input logic                                     rx_failed,
    input logic                                     s_valid,
    input logic [        `YNK_RF_W(FLIT_WIDTH)-1:0] s_flit,
    input logic [`YNK_NUM_VC*`YNK_SB_CREDIT_CW-1:0] credit_ret,
    input logic                                     sa_accept,
    input logic [        `YNK_RF_W(FLIT_WIDTH)-1:0] sa_flit,
    input logic                                     credit_valid,
    input logic [               `YNK_CLS_WIDTH-1:0] credit_vc
);

  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int NUM_VC = `YNK_NUM_VC;
  localparam int CW = `YNK_SB_CREDIT_CW;
  localparam int SHADOW = 16;

  // Flits written, in order, until accepted
  logic [RF_W-1:0] written[SHADOW];
  int sent;
  int received;
  int credit[NUM_VC];
  int held[NUM_VC];
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= 0;
      received <= 0;
      checking <= 1'b1;
      for (int v = 0; v < NUM_VC; v++) begin
        credit[v] <= VC_DEPTH;
        held[v]   <= 0;
      end
    end else begin
      if (tx_failed || rx_failed) checking <= 1'b0;
      if (s_valid && !tx_failed) begin
        written[sent%SHADOW] <= s_flit;
        sent <= sent + 1;
      end
      if (sa_accept) received <= received + 1;
      for (int v = 0; v < NUM_VC; v++) begin
        credit[v] <= credit[v] - int'(s_valid && !tx_failed && (int'(s_flit[`YNK_RF_CLS]) == v)) +
            int'(credit_ret[CW*v+:CW]);
        held[v] <= held[v] + int'(sa_accept && (int'(sa_flit[`YNK_RF_CLS]) == v)) -
            int'(credit_valid && (int'(credit_vc) == v));
      end
    end
  end

  // Exactly once and in order across replays
  a_accept_next :
  assert property (@(posedge clk) disable iff (!rst_n || !checking)
      sa_accept |-> (received < sent) && (sa_flit == written[received%SHADOW]))
  else $error("accepted flit %0d is not the next one written", received);

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) sent - received <= SHADOW)
  else $error("%0d flits written and not accepted", sent - received);

  // Credits never above buffer space, counted end to end
  for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
    a_credit_space :
    assert property (@(posedge clk) disable iff (!rst_n || !checking)
        (credit[v] >= 0) && (held[v] >= 0) && (credit[v] + held[v] <= VC_DEPTH))
    else $error("VC %0d credits %0d and held %0d exceed the buffer", v, credit[v], held[v]);
  end

endmodule
