// Link receiver
`include "ynk_defs.vh"

module ynk_link_rx #(
    parameter FLIT_WIDTH = `YNK_FLIT_WIDTH
) (
    input wire clk,
    input wire rst_n,
    input wire link_present,
    /* verilator lint_off UNUSEDSIGNAL */  // ack timeout and arbitration fields are used elsewhere
    input wire [`YNK_LC_W-1:0] cfg_link,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire fail_in,
    input wire hbeat,

    // Link wires
    input  wire [`YNK_LF_W(FLIT_WIDTH)-1:0] s_link,
    output wire [            `YNK_SB_W-1:0] m_sb,

    // LT stage, the flit on the wire
    output wire                             lt_valid,
    output wire [`YNK_RF_W(FLIT_WIDTH)-1:0] lt_flit,

    // SA stage, the receive register
    output wire [`YNK_RF_W(FLIT_WIDTH)-1:0] sa_flit,
    output wire                             sa_accept,

    // Credit return at the grant edge
    input wire                      credit_valid,
    input wire [`YNK_CLS_WIDTH-1:0] credit_vc,

    output wire [`YNK_NUM_VC-1:0] idle,
    output wire                   link_failed
);

  localparam RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam LF_W = `YNK_LF_W(FLIT_WIDTH);
  localparam SEQ_W = `YNK_SEQ_W;
  localparam CRC16_W = 16;
  localparam CRC8_W = 8;
  localparam MSG_W = LF_W - CRC16_W;
  localparam SB_BODY_W = `YNK_SB_W - CRC8_W;
  localparam NUM_VC = `YNK_NUM_VC;
  localparam NUM_WORDS = NUM_VC + 1;
  localparam CREDIT_W = `YNK_SB_CREDIT_CW;
  localparam ERR_W = 8;
  localparam LEAK_COUNT_W = 12;
  localparam LIVE_TIMER_W = 10;
  localparam LINK_CTRL_W = `YNK_LF_HB + 1;

  // Receive register
  reg rx_valid_reg;
  reg rx_hb_reg;
  reg [LF_W-1:LINK_CTRL_W] rx_flit_reg;

  // Episode and error state
  reg [SEQ_W-1:0] expected_reg;
  reg [SEQ_W-1:0] expected_next;
  reg episode_reg;
  reg episode_next;
  reg nack_tgl_reg;
  reg [SEQ_W-1:0] nack_seq_reg;
  reg [ERR_W-1:0] err_count_reg;
  reg [ERR_W-1:0] err_count_next;
  reg [LEAK_COUNT_W-1:0] good_count_reg;
  reg [LEAK_COUNT_W-1:0] good_count_next;
  reg [LIVE_TIMER_W-1:0] live_timer_reg;
  reg episode_counted_reg;
  reg leak_reg;
  reg failed_reg;

  // Sideband state
  reg [NUM_VC*CREDIT_W-1:0] credit_count_reg;
  reg [`YNK_SB_W-1:0] sb_reg;
  reg [`YNK_SB_W-1:0] sb_next;

  wire active = rst_n && link_present;

  wire [7:0] err_threshold = cfg_link[`YNK_LC_ERR_THRESH];
  wire [7:0] leak_period = cfg_link[`YNK_LC_LEAK_PERIOD];
  wire [7:0] hb_timeout = cfg_link[`YNK_LC_HB_TIMEOUT];
  wire [LEAK_COUNT_W-1:0] leak_limit = {leak_period, 4'b0000};
  wire [LIVE_TIMER_W-1:0] live_limit = {hb_timeout, 2'b00};

  // LT sequence check
  // The expected number is advanced early when the SA flit is the expected
  // one, which holds unless its CRC fails, and then sa_accept stays low.
  wire [SEQ_W-1:0] rx_seq = rx_flit_reg[`YNK_LF_SEQ];
  wire [SEQ_W-1:0] expected_plus_one = expected_reg + 1'b1;
  wire sa_in_order = rx_valid_reg && !rx_hb_reg && (rx_seq == expected_reg);
  wire lt_is_expected = s_link[`YNK_LF_SEQ] == expected_reg;
  wire lt_is_next = s_link[`YNK_LF_SEQ] == expected_plus_one;

  assign lt_valid = active && !failed_reg && s_link[`YNK_LF_VALID] && !s_link[`YNK_LF_HB] &&
      (sa_in_order ? lt_is_next : lt_is_expected);
  assign lt_flit = s_link[`YNK_LF_RF_LSB+:RF_W];

  // SA CRC check
  wire [  MSG_W-1:0] rx_msg = {rx_flit_reg[LF_W-1:`YNK_LF_RF_LSB], rx_seq, rx_hb_reg, rx_valid_reg};
  wire [CRC16_W-1:0] rx_crc;

  ynk_link_crc #(
      .CRC_WIDTH(CRC16_W),
      .MSG_WIDTH(MSG_W),
      .INIT     (`YNK_CRC16_INIT)
  ) u_flit_crc (
      .msg(rx_msg),
      .crc(rx_crc)
  );

  // Classify the received flit
  wire checked = (rx_valid_reg || rx_hb_reg) && !failed_reg;
  wire crc_good = rx_crc == rx_flit_reg[`YNK_LF_CRC];
  wire good = checked && crc_good;
  wire data = good && rx_valid_reg && !rx_hb_reg;
  wire [SEQ_W-1:0] seq_offset = rx_seq - expected_reg;
  wire accept = data && (seq_offset == {SEQ_W{1'b0}});

  // A good flit behind the expected number is a duplicate from a replay and
  // is dropped without an episode, else a lost heartbeat replays forever.
  wire ahead = data && (seq_offset != {SEQ_W{1'b0}}) && !seq_offset[SEQ_W-1];
  wire error = (checked && !crc_good) || ahead;
  wire episode_start = error && !episode_reg;

  // Episodes, error count and leak
  // The error count follows the episode and leak events a cycle late, which
  // keeps the count and its threshold off the CRC-16 path. An accept and a
  // new episode never coincide.
  wire [ERR_W:0] err_count_plus_one = {1'b0, err_count_reg} + 1'b1;
  wire err_at_threshold = (err_threshold != 8'd0) && (err_count_plus_one >= {1'b0, err_threshold});
  wire [LEAK_COUNT_W-1:0] good_count_plus_one = good_count_reg + 1'b1;
  wire [LEAK_COUNT_W-1:0] leak_last = leak_limit - 1'b1;
  wire leak_due = (leak_period != 8'd0) && (good_count_reg >= leak_last);
  wire leak = accept && leak_due;

  always @(*) begin
    expected_next = accept ? expected_plus_one : expected_reg;
    episode_next  = episode_reg;
    if (accept) begin
      episode_next = 1'b0;
    end else if (episode_start) begin
      episode_next = 1'b1;
    end

    good_count_next = good_count_reg;
    if (leak) begin
      good_count_next = {LEAK_COUNT_W{1'b0}};
    end else if (accept) begin
      good_count_next = good_count_plus_one;
    end

    err_count_next = err_count_reg;
    if (episode_counted_reg && !err_count_plus_one[ERR_W]) begin
      err_count_next = err_count_plus_one[ERR_W-1:0];
    end else if (leak_reg && (err_count_reg != {ERR_W{1'b0}})) begin
      err_count_next = err_count_reg - 1'b1;
    end
  end

  // Failure conditions
  wire err_fail = episode_counted_reg && err_at_threshold;
  wire live_timeout = (hb_timeout != 8'd0) && (live_timer_reg == live_limit);
  wire fail_now = fail_in || err_fail || live_timeout;

  // Precompute the six sideband words
  // The credit event arrives late in SA, so it only selects among words whose
  // CRC-8 was built from registers.
  reg [SB_BODY_W-1:0] base_body;
  always @(*) begin
    base_body = {SB_BODY_W{1'b0}};
    base_body[`YNK_SB_ACK_SEQ] = expected_reg - 1'b1;
    base_body[`YNK_SB_NACK_TGL] = nack_tgl_reg;
    base_body[`YNK_SB_NACK_SEQ] = nack_seq_reg;
    base_body[`YNK_SB_CREDIT] = credit_count_reg;
    base_body[`YNK_SB_HBEAT] = hbeat;
    base_body[`YNK_SB_FAIL] = failed_reg;
  end

  wire [`YNK_SB_W*NUM_WORDS-1:0] words;

  genvar word;
  generate
    for (word = 0; word < NUM_WORDS; word = word + 1) begin : g_word
      wire [SB_BODY_W-1:0] body;
      wire [CRC8_W-1:0] crc;
      if (word == 0) begin : g_base
        assign body = base_body;
      end else begin : g_credit
        localparam CREDIT_LSB = `YNK_SB_CREDIT_LSB + CREDIT_W * (word - 1);
        wire [CREDIT_W-1:0] count = base_body[CREDIT_LSB+:CREDIT_W] + 1'b1;
        if (CREDIT_LSB + CREDIT_W < SB_BODY_W) begin : g_upper
          assign body = {
            base_body[SB_BODY_W-1:CREDIT_LSB+CREDIT_W], count, base_body[CREDIT_LSB-1:0]
          };
        end else begin : g_top
          assign body = {count, base_body[CREDIT_LSB-1:0]};
        end
      end

      // Keep each CRC-8 as its own block, else synthesis shares one XOR tree
      // behind the word select and puts the CRC-8 back on the grant path.
      (* keep_hierarchy *)
      ynk_link_crc #(
          .CRC_WIDTH(CRC8_W),
          .MSG_WIDTH(SB_BODY_W),
          .INIT     (`YNK_CRC8_INIT)
      ) u_crc (
          .msg(body),
          .crc(crc)
      );

      assign words[`YNK_SB_W*word+:`YNK_SB_W] = {crc, body};
    end
  endgenerate

  // Select at the grant edge
  // The credit class comes from the registered pick and chooses the change
  // to the base word early. The late credit_valid meets it in one AND and
  // one XOR level.
  reg [`YNK_SB_W-1:0] credit_word;
  reg [NUM_VC-1:0] credit_hot;
  always @(*) begin : select_credit_word
    integer vc;
    credit_word = {`YNK_SB_W{1'b0}};
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      credit_hot[vc] = credit_vc == vc[`YNK_CLS_WIDTH-1:0];
      credit_word = credit_word | ({`YNK_SB_W{credit_hot[vc]}} & words[`YNK_SB_W*(vc+1)+:`YNK_SB_W]);
    end
  end

  wire [`YNK_SB_W-1:0] credit_change = credit_word ^ words[`YNK_SB_W-1:0];

  always @(*) begin
    sb_next = words[`YNK_SB_W-1:0] ^ (credit_change & {`YNK_SB_W{credit_valid}});
  end

  // Count credits per VC
  reg [NUM_VC*CREDIT_W-1:0] credit_count_next;
  always @(*) begin : count_credits
    integer vc;
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      credit_count_next[CREDIT_W*vc+:CREDIT_W] = (credit_valid && credit_hot[vc]) ?
          credit_count_reg[CREDIT_W*vc+:CREDIT_W] + 1'b1 : credit_count_reg[CREDIT_W*vc+:CREDIT_W];
    end
  end

  // Control state
  always @(posedge clk) begin
    if (!active) begin
      rx_valid_reg <= 1'b0;
      rx_hb_reg <= 1'b0;
      expected_reg <= {SEQ_W{1'b0}};
      episode_reg <= 1'b0;
      nack_tgl_reg <= 1'b0;
      nack_seq_reg <= {SEQ_W{1'b0}};
      err_count_reg <= {ERR_W{1'b0}};
      good_count_reg <= {LEAK_COUNT_W{1'b0}};
      live_timer_reg <= {LIVE_TIMER_W{1'b0}};
      episode_counted_reg <= 1'b0;
      leak_reg <= 1'b0;
      failed_reg <= 1'b0;
      credit_count_reg <= {NUM_VC * CREDIT_W{1'b0}};
      sb_reg <= {`YNK_SB_W{1'b0}};
    end else begin
      rx_valid_reg <= s_link[`YNK_LF_VALID];
      rx_hb_reg <= s_link[`YNK_LF_HB];
      credit_count_reg <= credit_count_next;
      sb_reg <= sb_next;
      if (!failed_reg) begin
        expected_reg <= expected_next;
        episode_reg <= episode_next;
        err_count_reg <= err_count_next;
        good_count_reg <= good_count_next;
        episode_counted_reg <= episode_start;
        leak_reg <= leak;
        if (episode_start) begin
          nack_tgl_reg <= !nack_tgl_reg;
          nack_seq_reg <= expected_reg;
        end
        if (good) begin
          live_timer_reg <= {LIVE_TIMER_W{1'b0}};
        end else if (!live_timeout) begin
          live_timer_reg <= live_timer_reg + 1'b1;
        end
        if (fail_now) begin
          failed_reg <= 1'b1;
        end
      end
    end
  end

  // Flit data
  always @(posedge clk) begin
    rx_flit_reg <= s_link[LF_W-1:LINK_CTRL_W];
  end

  // Class of the flit in the receive register
  genvar class_index;
  generate
    for (class_index = 0; class_index < NUM_VC; class_index = class_index + 1) begin : g_idle
      assign idle[class_index] = !(rx_valid_reg && !rx_hb_reg &&
          (sa_flit[`YNK_RF_CLS] == class_index));
    end
  endgenerate

  assign sa_flit = rx_flit_reg[`YNK_LF_RF_LSB+:RF_W];
  assign sa_accept = accept;
  assign m_sb = sb_reg;
  assign link_failed = failed_reg;

endmodule
