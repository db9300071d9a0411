// Link pair proof harness
`include "ynk_defs.vh"

module ynk_formal_link #(
    parameter int FLIT_WIDTH  = 4,
    parameter int RETRY_DEPTH = 4,
    parameter int VC_DEPTH    = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_valid,
    input logic [`YNK_RF_CTRL_W-1:0] s_ctrl,
    input logic                      corrupt_flit,
    input logic                      lose_flit,
    input logic                      corrupt_sb,
    input logic                      hbeat,
    input logic                      credit_valid,
    input logic [`YNK_CLS_WIDTH-1:0] credit_vc,
    input logic [               7:0] ack_timeout_in
);

  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int LF_W = `YNK_LF_W(FLIT_WIDTH);
  localparam int SB_W = `YNK_SB_W;
  localparam int NUM_VC = `YNK_NUM_VC;
  localparam int CW = `YNK_SB_CREDIT_CW;
  localparam int CTRL_W = `YNK_RF_CTRL_W;
  localparam int COUNT_W = 4;
  localparam int CLS_SLOTS = 1 << `YNK_CLS_WIDTH;
  localparam int TAG_W = FLIT_WIDTH;
  localparam int SHADOW = 8;
  localparam int SHADOW_W = $clog2(SHADOW);
  localparam int CRC16_LSB = 6;
  localparam int CRC8_LSB = 26;

  // Reset in the first cycle
  logic started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @(*) if (!started_reg) assume (!rst_n);

  // Take any ack timeout during reset, every failure function off
  logic [7:0] ack_timeout;
  always @(posedge clk) begin
    if (!rst_n) begin
      ack_timeout <= ack_timeout_in;
    end
  end

  wire [`YNK_LC_W-1:0] cfg_link = {{(`YNK_LC_W - 32) {1'b0}}, ack_timeout, 24'h000000};

  // Sender tags each flit with its index in the payload
  logic [TAG_W-1:0] sent_reg;
  logic [TAG_W-1:0] received_reg;
  wire [RF_W-1:0] s_flit = {sent_reg, s_ctrl};

  wire [`YNK_SEQ_W-1:0] tx_free;
  wire [LF_W-1:0] link_tx;
  wire [SB_W-1:0] sb_rx;
  wire [NUM_VC*CW-1:0] credit_ret;
  wire [NUM_VC-1:0] tx_idle;
  wire tx_failed;
  wire nbr_dead;
  wire lt_valid;
  wire [RF_W-1:0] lt_flit;
  wire [RF_W-1:0] sa_flit;
  wire sa_accept;
  wire [NUM_VC-1:0] rx_idle;
  wire rx_failed;

  // Channel that may damage a flit or a sideband word
  // Flipping a CRC bit always fails the check, so one input stands for every damage.
  wire [LF_W-1:0] link_rx = (link_tx ^ (LF_W'(corrupt_flit) << CRC16_LSB)) & ~LF_W'(lose_flit);
  wire [SB_W-1:0] sb_tx = sb_rx ^ (SB_W'(corrupt_sb) << CRC8_LSB);

  ynk_link_tx #(
      .FLIT_WIDTH (FLIT_WIDTH),
      .RETRY_DEPTH(RETRY_DEPTH)
  ) u_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_present(1'b1),
      .cfg_link    (cfg_link),
      .fail_in     (1'b0),
      .s_valid     (s_valid),
      .s_flit      (s_flit),
      .tx_free     (tx_free),
      .m_link      (link_tx),
      .s_sb        (sb_tx),
      .credit_ret  (credit_ret),
      .idle        (tx_idle),
      .link_failed (tx_failed),
      .nbr_dead    (nbr_dead)
  );

  ynk_link_rx #(
      .FLIT_WIDTH(FLIT_WIDTH)
  ) u_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_present(1'b1),
      .cfg_link    (cfg_link),
      .fail_in     (1'b0),
      .hbeat       (hbeat),
      .s_link      (link_rx),
      .m_sb        (sb_rx),
      .lt_valid    (lt_valid),
      .lt_flit     (lt_flit),
      .sa_flit     (sa_flit),
      .sa_accept   (sa_accept),
      .credit_valid(credit_valid),
      .credit_vc   (credit_vc),
      .idle        (rx_idle),
      .link_failed (rx_failed)
  );

  // Sender credits and receiver VC occupancy per class
  logic [COUNT_W-1:0] credit_reg[CLS_SLOTS];
  logic [COUNT_W-1:0] held_reg[CLS_SLOTS];
  logic [CTRL_W-1:0] shadow_reg[SHADOW];

  wire [`YNK_CLS_WIDTH-1:0] s_cls = s_ctrl[`YNK_RF_CLS];
  wire [`YNK_CLS_WIDTH-1:0] sa_cls = sa_flit[`YNK_RF_CLS];
  wire [TAG_W-1:0] sa_tag = sa_flit[CTRL_W+:TAG_W];

  // Sender and router follow the credit and retry-entry rules
  always @(*) begin
    if (s_valid) begin
      assume (s_cls < NUM_VC);
      assume (credit_reg[s_cls] != '0);
      assume (tx_free != '0);
    end
    if (credit_valid) begin
      assume (credit_vc < NUM_VC);
      assume ((held_reg[credit_vc] != '0) || (sa_accept && (sa_cls == credit_vc)));
    end
  end

  integer vc;
  always @(posedge clk) begin
    if (!rst_n) begin
      sent_reg <= '0;
      received_reg <= '0;
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        credit_reg[vc] <= COUNT_W'(VC_DEPTH);
        held_reg[vc]   <= '0;
      end
    end else begin
      if (s_valid) begin
        sent_reg <= sent_reg + 1'b1;
        shadow_reg[sent_reg[SHADOW_W-1:0]] <= s_ctrl;
      end
      if (sa_accept) begin
        received_reg <= received_reg + 1'b1;
      end
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        credit_reg[vc] <= credit_reg[vc] - COUNT_W'(s_valid && (s_cls == vc)) +
            COUNT_W'(credit_ret[CW*vc+:CW]);
        held_reg[vc] <= held_reg[vc] + COUNT_W'(sa_accept && (sa_cls == vc)) -
            COUNT_W'(credit_valid && (credit_vc == vc));
      end
    end
  end

  // Properties
  wire [TAG_W-1:0] in_flight = sent_reg - received_reg;

  always @(posedge clk) begin
    if (rst_n && started_reg) begin
      // Exactly once and in order
      if (sa_accept) begin
        assert (sa_tag == received_reg);
        assert (sa_flit[CTRL_W-1:0] == shadow_reg[received_reg[SHADOW_W-1:0]]);
      end
      assert (in_flight <= TAG_W'(RETRY_DEPTH));

      // Credits never above buffer space
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        assert (credit_reg[vc] + held_reg[vc] <= COUNT_W'(VC_DEPTH));
      end

      // No failure on a link whose failure functions are off
      assert (!tx_failed && !rx_failed);
    end
  end

endmodule
