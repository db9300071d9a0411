// Link pair end-to-end checker
`include "ynk_defs.vh"

module ynk_formal_link_chk #(
    parameter int FLIT_WIDTH  = `YNK_FLIT_WIDTH,
    parameter int RETRY_DEPTH = `YNK_RETRY_DEPTH,
    parameter int VC_DEPTH    = `YNK_VC_DEPTH,
    parameter int SLACK       = 16
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [                    `YNK_LC_W-1:0] cfg_link,
    input logic                                     tx_fail_in,
    input logic                                     rx_fail_in,
    input logic                                     tx_failed,
    input logic                                     rx_failed,
    input logic                                     s_valid,
    input logic [        `YNK_RF_W(FLIT_WIDTH)-1:0] s_flit,
    input logic [                   `YNK_SEQ_W-1:0] tx_free,
    input logic [        `YNK_LF_W(FLIT_WIDTH)-1:0] link_tx,
    input logic [        `YNK_LF_W(FLIT_WIDTH)-1:0] link_rx,
    input logic [                    `YNK_SB_W-1:0] sb_rx,
    input logic [                    `YNK_SB_W-1:0] sb_tx,
    input logic [`YNK_NUM_VC*`YNK_SB_CREDIT_CW-1:0] credit_ret,
    input logic [                  `YNK_NUM_VC-1:0] tx_idle,
    input logic                                     sa_accept,
    input logic [        `YNK_RF_W(FLIT_WIDTH)-1:0] sa_flit,
    input logic                                     credit_valid,
    input logic [               `YNK_CLS_WIDTH-1:0] credit_vc
);

  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int NUM_VC = `YNK_NUM_VC;
  localparam int CW = `YNK_SB_CREDIT_CW;
  localparam int SHADOW = 16;

  wire [7:0] ack_timeout = cfg_link[`YNK_LC_ACK_TIMEOUT];
  wire [7:0] threshold = cfg_link[`YNK_LC_ERR_THRESH];
  wire quiet_timers = (cfg_link[`YNK_LC_LEAK_PERIOD] == 8'd0) && (cfg_link[`YNK_LC_HB_TIMEOUT] == 8'd0);

  // Flits written, in order, until accepted
  logic [RF_W-1:0] written[SHADOW];
  longint written_at[SHADOW];
  longint cycle;
  longint damaged_at;
  int sent;
  int received;
  int credit[NUM_VC];
  int held[NUM_VC];
  int episodes;
  logic checking;
  logic clean;
  logic tx_fail_in_seen;
  logic rx_fail_in_seen;

  wire damage = (link_rx != link_tx) || (sb_tx != sb_rx) || tx_fail_in || rx_fail_in;
  logic nack_tgl_seen;
  wire nack_toggle = sb_rx[`YNK_SB_NACK_TGL] != nack_tgl_seen;
  wire [31:0] episodes_now = episodes + int'(nack_toggle);

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      sent <= 0;
      received <= 0;
      checking <= 1'b1;
      clean <= 1'b1;
      damaged_at <= cycle;
      episodes <= 0;
      nack_tgl_seen <= 1'b0;
      tx_fail_in_seen <= 1'b0;
      rx_fail_in_seen <= 1'b0;
      for (int v = 0; v < NUM_VC; v++) begin
        credit[v] <= VC_DEPTH;
        held[v]   <= 0;
      end
    end else begin
      if (tx_failed || rx_failed) checking <= 1'b0;
      if (damage) begin
        damaged_at <= cycle;
        clean <= 1'b0;
      end
      episodes <= episodes_now;
      nack_tgl_seen <= sb_rx[`YNK_SB_NACK_TGL];
      if (tx_fail_in) tx_fail_in_seen <= 1'b1;
      if (rx_fail_in) rx_fail_in_seen <= 1'b1;
      if (s_valid && !tx_failed) begin
        written[sent%SHADOW] <= s_flit;
        written_at[sent%SHADOW] <= cycle;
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
  assert property (@(posedge clk) disable iff (!rst_n)
      sa_accept |-> (received < sent) && (sa_flit == written[received%SHADOW]))
  else $error("accepted flit %0d is not the next one written", received);

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) sent - received <= RETRY_DEPTH)
  else $error("%0d flits written and not accepted", sent - received);

  // Credits never above buffer space, counted end to end
  for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
    a_credit_space :
    assert property (@(posedge clk) disable iff (!rst_n || !checking || tx_failed || rx_failed)
        (credit[v] >= 0) && (held[v] >= 0) && (credit[v] + held[v] <= VC_DEPTH))
    else $error("VC %0d credits %0d and held %0d exceed the buffer", v, credit[v], held[v]);
  end

  // Oldest flit accepted two cycles after it is written on a channel clean since reset
  wire [63:0] oldest_age = cycle - written_at[received%SHADOW];
  wire ack_timeout_ok = (ack_timeout == 8'd0) || (ack_timeout > 8'd5);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      clean && ack_timeout_ok && (received < sent) |-> oldest_age <= 2)
  else $error("flit %0d undelivered after %0d cycles on a clean link", received, oldest_age);

  // Recovery within the ack timeout plus slack once the channel turns clean
  // The bound is claimed only for ack timeouts above the five-cycle ack loop.
  wire oldest_clean = (received < sent) && (damaged_at <= written_at[received%SHADOW]);

  a_recovery :
  assert property (@(posedge clk) disable iff (!rst_n || tx_failed || rx_failed)
      oldest_clean && (ack_timeout > 8'd5) |-> oldest_age <= ack_timeout + SLACK)
  else $error("flit %0d undelivered after %0d cycles on a clean channel", received, oldest_age);

  // Failure causes, with the leak and heartbeat timers off
  a_rx_fail_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet_timers && rx_failed |-> rx_fail_in_seen || ((threshold != 0) && (episodes_now >= threshold)))
  else $error("receiver failed after %0d episodes", episodes_now);

  a_rx_fail_threshold :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet_timers && (threshold != 0) && (episodes_now >= threshold) |-> rx_failed)
  else $error("receiver up after %0d episodes", episodes_now);

  a_tx_fail_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet_timers && tx_failed |-> tx_fail_in_seen || ($past(rst_n) && $past(rx_failed)))
  else $error("transmitter failed on its own");

  a_fail_propagates :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n, 2) && $past(rst_n) && $past(rx_failed, 2) && $past(sb_tx == sb_rx) |-> tx_failed)
  else $error("receiver failure did not reach the transmitter");

  // Failure is final and silences both ends
  a_tx_fail_final :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      tx_failed
  ) |-> tx_failed && (tx_free == RETRY_DEPTH) && !link_tx[`YNK_LF_VALID] && !link_tx[`YNK_LF_HB])
  else $error("failed transmitter still active");

  a_tx_fail_idle :
  assert property (@(posedge clk) disable iff (!rst_n) tx_failed |-> (credit_ret == '0) && (&tx_idle))
  else $error("failed transmitter returns credits or holds flits");

  a_rx_fail_final :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rx_failed
  ) |-> rx_failed && sb_rx[`YNK_SB_FAIL])
  else $error("failed receiver recovered or hides FAIL");

  a_rx_fail_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) rx_failed |-> !sa_accept)
  else $error("failed receiver accepted a flit");

endmodule
