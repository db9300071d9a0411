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
    input logic                      tx_fail_in,
    input logic                      rx_fail_in,
    input logic                      hbeat,
    input logic                      credit_valid,
    input logic [`YNK_CLS_WIDTH-1:0] credit_vc,
    input logic                      watch,
    input logic [               7:0] ack_timeout_in,
    input logic [               1:0] threshold_in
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
  localparam int AGE_W = 2;
  localparam int CRC16_LSB = 6;
  localparam int CRC8_LSB = 26;

  // Reset in the first cycle
  logic started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @(*) if (!started_reg) assume (!rst_n);

  // Clean channel for the progress run, with no ack timeout inside the ack loop
`ifdef PROGRESS
  always @(*) begin
    assume (!corrupt_flit && !lose_flit && !corrupt_sb && !tx_fail_in && !rx_fail_in);
    if (!rst_n) begin
      assume ((ack_timeout_in == 8'd0) || (ack_timeout_in > 8'd5));
    end
  end
`endif

  // Take the ack timeout and error threshold during reset
  // Leak and heartbeat timeout stay zero because their periods are hundreds of cycles.
  logic [7:0] ack_timeout;
  logic [1:0] threshold;
  always @(posedge clk) begin
    if (!rst_n) begin
      ack_timeout <= ack_timeout_in;
      threshold   <= threshold_in;
    end
  end

  logic [`YNK_LC_W-1:0] cfg_link;
  always @(*) begin
    cfg_link = '0;
    cfg_link[`YNK_LC_ERR_THRESH] = {6'd0, threshold};
    cfg_link[`YNK_LC_ACK_TIMEOUT] = ack_timeout;
  end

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
      .fail_in     (tx_fail_in),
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
      .fail_in     (rx_fail_in),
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

  wire [`YNK_CLS_WIDTH-1:0] s_cls = s_ctrl[`YNK_RF_CLS];
  wire [`YNK_CLS_WIDTH-1:0] sa_cls = sa_flit[`YNK_RF_CLS];
  wire [TAG_W-1:0] sa_tag = sa_flit[CTRL_W+:TAG_W];
  wire written = s_valid && !tx_failed;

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

  // Watched flit, any one of the stream
  logic watching_reg;
  logic watch_done_reg;
  logic [TAG_W-1:0] watch_tag_reg;
  logic [CTRL_W-1:0] watch_ctrl_reg;
  logic [AGE_W-1:0] watch_age_reg;

  // Failure history
  logic tx_fail_in_seen_reg;
  logic rx_fail_in_seen_reg;
  logic [2:0] episodes_reg;
  logic nack_tgl_reg;
  logic tx_failed_d1_reg;
  logic rx_failed_d1_reg;
  logic rx_failed_d2_reg;
  logic sb_clean_d1_reg;

  wire nack_toggle = sb_rx[`YNK_SB_NACK_TGL] != nack_tgl_reg;
  wire [2:0] episodes = episodes_reg + 3'(nack_toggle && (episodes_reg != 3'd7));
  wire any_failed = tx_failed || rx_failed;

  integer vc;
  always @(posedge clk) begin
    if (!rst_n) begin
      sent_reg <= '0;
      received_reg <= '0;
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        credit_reg[vc] <= COUNT_W'(VC_DEPTH);
        held_reg[vc]   <= '0;
      end
      watching_reg <= 1'b0;
      watch_done_reg <= 1'b0;
      tx_fail_in_seen_reg <= 1'b0;
      rx_fail_in_seen_reg <= 1'b0;
      episodes_reg <= '0;
      nack_tgl_reg <= 1'b0;
      tx_failed_d1_reg <= 1'b0;
      rx_failed_d1_reg <= 1'b0;
      rx_failed_d2_reg <= 1'b0;
      sb_clean_d1_reg <= 1'b0;
    end else begin
      if (written) begin
        sent_reg <= sent_reg + 1'b1;
      end
      if (sa_accept) begin
        received_reg <= received_reg + 1'b1;
      end
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        credit_reg[vc] <= credit_reg[vc] - COUNT_W'(written && (s_cls == vc)) +
            COUNT_W'(credit_ret[CW*vc+:CW]);
        held_reg[vc] <= held_reg[vc] + COUNT_W'(sa_accept && (sa_cls == vc)) -
            COUNT_W'(credit_valid && (credit_vc == vc));
      end

      // Start watching a flit as it is written, stop when it is accepted
      if (written && watch && !watching_reg && !watch_done_reg) begin
        watching_reg   <= 1'b1;
        watch_tag_reg  <= sent_reg;
        watch_ctrl_reg <= s_flit[CTRL_W-1:0];
        watch_age_reg  <= '0;
      end else if (watching_reg) begin
        if (sa_accept && (received_reg == watch_tag_reg)) begin
          watching_reg   <= 1'b0;
          watch_done_reg <= 1'b1;
        end
        if (watch_age_reg != '1) begin
          watch_age_reg <= watch_age_reg + 1'b1;
        end
      end

      tx_fail_in_seen_reg <= tx_fail_in_seen_reg || tx_fail_in;
      rx_fail_in_seen_reg <= rx_fail_in_seen_reg || rx_fail_in;
      episodes_reg <= episodes;
      nack_tgl_reg <= sb_rx[`YNK_SB_NACK_TGL];
      tx_failed_d1_reg <= tx_failed;
      rx_failed_d1_reg <= rx_failed;
      rx_failed_d2_reg <= rx_failed_d1_reg;
      sb_clean_d1_reg <= !corrupt_sb;
    end
  end

  // Properties
  wire [TAG_W-1:0] in_flight = sent_reg - received_reg;

  // Reset seen in the last cycle, when the sideband register still holds zero
  logic after_reset_reg;
  always @(posedge clk) after_reset_reg <= !rst_n;

  // Link state read for the invariants
  localparam int SEQ_W = `YNK_SEQ_W;
  localparam int INDEX_W = $clog2(RETRY_DEPTH);
  localparam int LINK_CTRL_W = `YNK_LF_HB + 1;
  localparam int ENTRY_W = LF_W - LINK_CTRL_W;
  localparam int MSG_W = LF_W - 16;
  localparam int SB_BODY_W = SB_W - 8;

  wire [SEQ_W-1:0] head = u_tx.head_reg;
  wire [SEQ_W-1:0] tail = u_tx.tail_reg;
  wire [SEQ_W-1:0] send = u_tx.send_reg;
  wire [SEQ_W-1:0] expected = u_rx.expected_reg;
  wire [SEQ_W-1:0] occupancy = tail - head;
  wire [SEQ_W-1:0] expected_offset = expected - head;

  // Split a retry entry, the link register and the receive register into fields
  wire [ENTRY_W-1:0] entry[RETRY_DEPTH];
  wire [RETRY_DEPTH-1:0] entry_live;
  wire [RETRY_DEPTH-1:0] entry_ok;
  wire [RETRY_DEPTH-1:0] entry_unsent;

  genvar slot;
  generate
    for (slot = 0; slot < RETRY_DEPTH; slot = slot + 1) begin : g_entry
      wire [ENTRY_W-1:0] bits = u_tx.entry_reg[slot];
      wire [SEQ_W-1:0] seq = bits[SEQ_W-1:0];
      wire [15:0] crc_field = bits[SEQ_W+:16];
      wire [RF_W-1:0] flit = bits[SEQ_W+16+:RF_W];
      wire [15:0] crc;
      wire [SEQ_W-1:0] offset = seq - head;
      wire [INDEX_W-1:0] slot_offset = INDEX_W'(slot) - head[INDEX_W-1:0];

      ynk_link_crc #(
          .CRC_WIDTH(16),
          .MSG_WIDTH(MSG_W),
          .INIT     (`YNK_CRC16_INIT)
      ) u_crc (
          .msg({flit, seq, 1'b0, 1'b1}),
          .crc(crc)
      );

      // An entry in the window holds its own sequence number, a good CRC and its index as tag
      assign entry[slot] = bits;
      assign entry_live[slot] = {{(SEQ_W - INDEX_W) {1'b0}}, slot_offset} < occupancy;
      assign entry_ok[slot] = (seq[INDEX_W-1:0] == INDEX_W'(slot)) && (offset < occupancy) &&
          (crc == crc_field) && (flit[CTRL_W+:TAG_W] == seq) &&
          (!watching_reg || (seq != watch_tag_reg) || (flit[CTRL_W-1:0] == watch_ctrl_reg));
      assign entry_unsent[slot] = entry_live[slot] && (SEQ_W'(seq - expected) < SEQ_W'(tail - expected));
    end
  endgenerate

  wire [ENTRY_W-1:0] link_entry = u_tx.link_data_reg;
  wire [SEQ_W-1:0] link_seq = link_entry[SEQ_W-1:0];
  wire [15:0] link_crc;

  ynk_link_crc #(
      .CRC_WIDTH(16),
      .MSG_WIDTH(MSG_W),
      .INIT     (`YNK_CRC16_INIT)
  ) u_link_crc (
      .msg({link_entry[SEQ_W+16+:RF_W], link_seq, u_tx.link_hb_reg, u_tx.link_valid_reg}),
      .crc(link_crc)
  );

  wire [ENTRY_W-1:0] rx_entry = u_rx.rx_flit_reg;
  wire [SEQ_W-1:0] rx_seq = rx_entry[SEQ_W-1:0];
  wire rx_data_good = u_rx.rx_valid_reg && !u_rx.rx_hb_reg && u_rx.crc_good;

  // A flit on the wire or in the receive register is a copy of its live entry
  function automatic logic copy_ok(input logic [ENTRY_W-1:0] bits, input int slack);
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] behind;
    seq = bits[SEQ_W-1:0];
    behind = tail - seq;
    copy_ok = (behind != '0) && (behind <= SEQ_W'(RETRY_DEPTH + slack)) &&
        ((SEQ_W'(seq - head) >= occupancy) || (bits == entry[seq[INDEX_W-1:0]]));
  endfunction

  // Sideband word as the receiver built it
  wire [7:0] sb_crc;

  ynk_link_crc #(
      .CRC_WIDTH(8),
      .MSG_WIDTH(SB_BODY_W),
      .INIT     (`YNK_CRC8_INIT)
  ) u_sb_crc (
      .msg(sb_rx[SB_BODY_W-1:0]),
      .crc(sb_crc)
  );

  wire [SEQ_W-1:0] sb_acked = sb_rx[`YNK_SB_ACK_SEQ] + 1'b1;

  // Credits in flight per class, written and not yet accepted or returned
  logic [COUNT_W:0] unsent[CLS_SLOTS];
  logic [COUNT_W:0] returning[CLS_SLOTS];
  integer index;
  always @(*) begin
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      unsent[vc] = '0;
      for (index = 0; index < RETRY_DEPTH; index = index + 1) begin
        if (entry_unsent[index] && (entry[index][SEQ_W+16+:`YNK_CLS_WIDTH] == vc)) begin
          unsent[vc] = unsent[vc] + 1'b1;
        end
      end
      returning[vc] = (COUNT_W + 1)'(3'(u_rx.credit_count_reg[CW*vc+:CW] -
          u_tx.credit_seen_reg[CW*vc+:CW]));
    end
  end

  // Rx errors counted, and the toggles still on their way to the harness
  wire [8:0] rx_episodes = 9'(u_rx.err_count_reg) + 9'(u_rx.episode_counted_reg);
  wire [8:0] seen_episodes = 9'(episodes_reg) + 9'(sb_rx[`YNK_SB_NACK_TGL] != nack_tgl_reg) +
      9'(u_rx.nack_tgl_reg != sb_rx[`YNK_SB_NACK_TGL]);

`ifdef INVARIANTS
  // Invariants of pointers, sideband and failure, which abc pdr proves
  always @(posedge clk) begin
    if (started_reg) begin
      assert (occupancy <= SEQ_W'(RETRY_DEPTH));
      assert (SEQ_W'(send - head) <= occupancy);
      assert (u_tx.free_reg == SEQ_W'(RETRY_DEPTH) - occupancy);
      assert (sent_reg == tail);
      assert (received_reg == expected);
      if (tx_failed_d1_reg) begin
        assert ((head == tail) && (send == tail));
      end
      assert (!tx_failed_d1_reg || (tx_failed && !u_tx.link_valid_reg && !u_tx.link_hb_reg));
      assert (!(u_tx.link_valid_reg && u_tx.link_hb_reg));
      assert (!(u_rx.rx_valid_reg && u_rx.rx_hb_reg));

      // Sideband word
      if (!after_reset_reg) begin
        assert (SEQ_W'(expected - sb_acked) <= SEQ_W'(1));
        assert (sb_rx[`YNK_SB_CREDIT] == u_rx.credit_count_reg);
        assert (sb_rx[`YNK_SB_FAIL] == rx_failed_d1_reg);
      end else begin
        assert (sb_rx == '0);
        assert ((head == '0) && (tail == '0) && (expected == '0) && !rx_failed_d1_reg);
        assert (u_tx.credit_seen_reg == '0 && u_rx.credit_count_reg == '0);
      end

      // Episodes and failure
      if (rx_episodes < 9'd7) begin
        assert (seen_episodes == rx_episodes);
      end else begin
        assert (seen_episodes >= 9'd7);
      end
      assert (!u_rx.episode_counted_reg || u_rx.episode_reg || rx_failed);
      if (!rx_failed_d1_reg) begin
        assert (u_rx.episode_counted_reg == (u_rx.nack_tgl_reg != sb_rx[`YNK_SB_NACK_TGL]));
      end
      if ((threshold != 2'd0) && (u_rx.err_count_reg >= 8'(threshold))) begin
        assert (rx_failed);
      end
      if (rx_failed) begin
        assert (rx_fail_in_seen_reg || ((threshold != 2'd0) && (u_rx.err_count_reg >= 8'(threshold))));
      end
      if (tx_failed) begin
        assert (tx_fail_in_seen_reg || rx_failed_d1_reg);
      end
      assert (!rx_failed_d1_reg || rx_failed);
      assert (!rx_failed_d2_reg || rx_failed_d1_reg);
      assert (!u_tx.nbr_dead_reg);
      assert (!u_rx.leak_reg);
    end
  end
`endif

`ifdef FLIT_INVARIANTS
  // Invariants of the flit path, which no engine has closed yet
  always @(posedge clk) begin
    if (started_reg) begin
      assert (SEQ_W'(tail - expected) <= SEQ_W'(RETRY_DEPTH));
      if (!tx_failed_d1_reg) begin
        assert (expected_offset <= occupancy);
      end

      // Entries, the wire and the receive register
      for (index = 0; index < RETRY_DEPTH; index = index + 1) begin
        if (entry_live[index]) begin
          assert (entry_ok[index]);
        end
      end
      if (u_tx.link_valid_reg || u_tx.link_hb_reg) begin
        assert (link_crc == link_entry[SEQ_W+:16]);
      end
      if (u_tx.link_valid_reg) begin
        assert (copy_ok(link_entry, 1));
      end
      if (rx_data_good) begin
        assert (copy_ok(rx_entry, 2));
      end
      if (!after_reset_reg) begin
        assert (sb_crc == sb_rx[`YNK_SB_CRC]);
      end

      // Watched flit not yet accepted
      if (watching_reg) begin
        assert (SEQ_W'(watch_tag_reg - expected) < SEQ_W'(tail - expected));
      end

      // Credits conserved per class while both ends are up
      if (!any_failed) begin
        for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
          assert ((COUNT_W + 1)'(credit_reg[vc]) + (COUNT_W + 1)'(held_reg[vc]) + unsent[vc] +
              returning[vc] == (COUNT_W + 1)'(VC_DEPTH));
        end
      end
    end
  end
`endif

`ifdef PROGRESS
  always @(posedge clk) begin
    if (rst_n && started_reg) begin
      // Accepted two cycles after it is written
      if (watching_reg) begin
        assert (watch_age_reg <= AGE_W'(1));
      end
    end
  end
`else
  always @(posedge clk) begin
    if (rst_n && started_reg) begin
`ifndef FAILURE
      // Exactly once and in order, failure or not
      if (sa_accept) begin
        assert (sa_tag == received_reg);
        if (watching_reg && (received_reg == watch_tag_reg)) begin
          assert (sa_flit[CTRL_W-1:0] == watch_ctrl_reg);
        end
      end
      assert (in_flight <= TAG_W'(RETRY_DEPTH));

      // Credits never above buffer space while the link is up
      if (!tx_failed_d1_reg && !any_failed) begin
        for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
          assert (credit_reg[vc] + held_reg[vc] <= COUNT_W'(VC_DEPTH));
        end
      end

`endif

      // Failure only from fail_in, the error threshold or the far end
      if (rx_failed) begin
        assert (rx_fail_in_seen_reg || ((threshold != 2'd0) && (episodes >= 3'(threshold))));
      end
      if ((threshold != 2'd0) && (episodes >= 3'(threshold))) begin
        assert (rx_failed);
      end
      if (tx_failed) begin
        assert (tx_fail_in_seen_reg || rx_failed_d1_reg);
      end
`ifndef FAILURE
      if (rx_failed_d2_reg && sb_clean_d1_reg) begin
        assert (tx_failed);
      end
`endif

      // Failure is final and silences both ends
      if (tx_failed_d1_reg) begin
        assert (tx_failed);
        assert (tx_free == `YNK_SEQ_W'(RETRY_DEPTH));
        assert (!link_tx[`YNK_LF_VALID] && !link_tx[`YNK_LF_HB]);
      end
      if (tx_failed) begin
        assert (credit_ret == '0);
        assert (tx_idle == '1);
      end
      if (rx_failed_d1_reg) begin
        assert (rx_failed);
        assert (sb_rx[`YNK_SB_FAIL]);
      end
      if (rx_failed) begin
        assert (!sa_accept);
      end
      assert (!nbr_dead);
    end
  end
`endif

endmodule
