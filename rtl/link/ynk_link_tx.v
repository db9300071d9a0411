// Link transmitter
`include "ynk_defs.vh"

module ynk_link_tx #(
    parameter FLIT_WIDTH  = `YNK_FLIT_WIDTH,
    parameter RETRY_DEPTH = `YNK_RETRY_DEPTH
) (
    input wire clk,
    input wire rst_n,
    input wire link_present,
    /* verilator lint_off UNUSEDSIGNAL */  // error and arbitration fields are used elsewhere
    input wire [`YNK_LC_W-1:0] cfg_link,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire fail_in,

    // ST-stage flit
    input  wire                             s_valid,
    input  wire [`YNK_RF_W(FLIT_WIDTH)-1:0] s_flit,
    output wire [           `YNK_SEQ_W-1:0] tx_free,

    // Link wires
    output wire [`YNK_LF_W(FLIT_WIDTH)-1:0] m_link,
    input  wire [            `YNK_SB_W-1:0] s_sb,

    // Output unit and drain
    output wire [`YNK_NUM_VC*`YNK_SB_CREDIT_CW-1:0] credit_ret,
    output wire [                  `YNK_NUM_VC-1:0] idle,
    output wire                                     link_failed,
    output wire                                     nbr_dead
);

  localparam RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam LF_W = `YNK_LF_W(FLIT_WIDTH);
  localparam SEQ_W = `YNK_SEQ_W;
  localparam CRC16_W = 16;
  localparam CRC8_W = 8;
  localparam MSG_W = LF_W - CRC16_W;
  localparam SB_BODY_W = `YNK_SB_W - CRC8_W;
  localparam NUM_VC = `YNK_NUM_VC;
  localparam CREDIT_W = `YNK_SB_CREDIT_CW;
  localparam INDEX_W = $clog2(RETRY_DEPTH);
  localparam HB_COUNT_W = $clog2(`YNK_HB_PERIOD);
  localparam integer HB_LAST_COUNT = `YNK_HB_PERIOD - 1;
  localparam [HB_COUNT_W-1:0] HB_LAST = HB_LAST_COUNT[HB_COUNT_W-1:0];
  localparam ACK_TIMER_W = 8;
  localparam LIVE_TIMER_W = 10;
  localparam [SEQ_W-1:0] DEPTH = RETRY_DEPTH;
  localparam LINK_CTRL_W = `YNK_LF_HB + 1;
  localparam ENTRY_W = LF_W - LINK_CTRL_W;
  localparam ENTRY_CLS_LSB = `YNK_LF_RF_LSB - LINK_CTRL_W;

  // Retry buffer and pointers
  reg [ENTRY_W-1:0] entry_reg[0:RETRY_DEPTH-1];
  reg [SEQ_W-1:0] head_reg;
  reg [SEQ_W-1:0] head_next;
  reg [SEQ_W-1:0] tail_reg;
  reg [SEQ_W-1:0] tail_next;
  reg [SEQ_W-1:0] send_reg;
  reg [SEQ_W-1:0] send_next;
  reg [SEQ_W-1:0] free_reg;
  reg [SEQ_W-1:0] free_next;

  // Link output register
  reg link_valid_reg;
  reg link_valid_next;
  reg link_hb_reg;
  reg link_hb_next;
  reg [ENTRY_W-1:0] link_data_reg;
  reg [ENTRY_W-1:0] link_data_next;

  // Sideband state
  reg nack_tgl_reg;
  reg [NUM_VC*CREDIT_W-1:0] credit_seen_reg;
  reg nbr_hbeat_reg;

  // Timers and failure
  reg [ACK_TIMER_W-1:0] ack_timer_reg;
  reg [ACK_TIMER_W-1:0] ack_timer_next;
  reg [HB_COUNT_W-1:0] hb_timer_reg;
  reg [HB_COUNT_W-1:0] hb_timer_next;
  reg [LIVE_TIMER_W-1:0] live_timer_reg;
  reg [LIVE_TIMER_W-1:0] nbr_timer_reg;
  reg failed_reg;
  reg nbr_dead_reg;

  wire active = rst_n && link_present;

  wire [7:0] ack_timeout = cfg_link[`YNK_LC_ACK_TIMEOUT];
  wire [7:0] hb_timeout = cfg_link[`YNK_LC_HB_TIMEOUT];
  wire [LIVE_TIMER_W-1:0] live_limit = {hb_timeout, 2'b00};

  // Check the sideband word
  wire [CRC8_W-1:0] sb_crc;

  ynk_link_crc #(
      .CRC_WIDTH(CRC8_W),
      .MSG_WIDTH(SB_BODY_W),
      .INIT     (`YNK_CRC8_INIT)
  ) u_sb_crc (
      .msg(s_sb[SB_BODY_W-1:0]),
      .crc(sb_crc)
  );

  wire sb_crc_ok = sb_crc == s_sb[`YNK_SB_CRC];
  wire sb_good = !failed_reg && sb_crc_ok;
  wire [SEQ_W-1:0] sb_ack = s_sb[`YNK_SB_ACK_SEQ];
  wire [SEQ_W-1:0] sb_nack = s_sb[`YNK_SB_NACK_SEQ];

  // Sideband fields measured from the oldest entry
  // Every compare works on the raw word in parallel with the CRC-8 check,
  // which gates the results last, to keep the sideband path short.
  wire [SEQ_W-1:0] occupancy = tail_reg - head_reg;
  wire [SEQ_W-1:0] ack_next_seq = sb_ack + 1'b1;
  wire [SEQ_W-1:0] ack_distance = ack_next_seq - head_reg;
  wire [SEQ_W-1:0] nack_distance = sb_nack - head_reg;
  wire ack_fits = ack_distance <= occupancy;
  wire ack_ok = sb_good && ack_fits;
  wire ack_advance = ack_ok && (ack_distance != {SEQ_W{1'b0}});
  wire [SEQ_W-1:0] head_acked = ack_ok ? ack_next_seq : head_reg;

  // Nack of a new episode
  // A nack is measured from the oldest entry after the ack. An offset equal to
  // the entry count names the tail, which a damaged duplicate can cause, and a
  // larger offset is a stale nack for a flit already acknowledged.
  wire nack_fits = (nack_distance <= occupancy) && (!ack_fits || (nack_distance >= ack_distance));
  wire nack_rewind = sb_good && (s_sb[`YNK_SB_NACK_TGL] != nack_tgl_reg) && nack_fits;

  // Ack timeout
  wire timeout_enabled = ack_timeout != 8'd0;
  wire timeout_rewind = timeout_enabled && !ack_advance && (occupancy != {SEQ_W{1'b0}}) &&
      (ack_timer_reg == ack_timeout);

  // Credit returns as count differences
  genvar vc;
  generate
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin : g_credit
      wire [CREDIT_W-1:0] count = s_sb[`YNK_SB_CREDIT_LSB+CREDIT_W*vc+:CREDIT_W];
      wire [CREDIT_W-1:0] seen = credit_seen_reg[CREDIT_W*vc+:CREDIT_W];
      assign credit_ret[CREDIT_W*vc+:CREDIT_W] = sb_good ? count - seen : {CREDIT_W{1'b0}};
    end
  endgenerate

  // Build the new link flit
  wire [  MSG_W-1:0] new_msg = {s_flit, tail_reg, 1'b0, 1'b1};
  wire [CRC16_W-1:0] new_crc;

  ynk_link_crc #(
      .CRC_WIDTH(CRC16_W),
      .MSG_WIDTH(MSG_W),
      .INIT     (`YNK_CRC16_INIT)
  ) u_flit_crc (
      .msg(new_msg),
      .crc(new_crc)
  );

  wire [ENTRY_W-1:0] new_entry = {s_flit, new_crc, tail_reg};

  // Heartbeat flit, a constant
  wire [  MSG_W-1:0] heartbeat_msg = {{RF_W{1'b0}}, {SEQ_W{1'b0}}, 1'b1, 1'b0};
  wire [CRC16_W-1:0] heartbeat_crc;

  ynk_link_crc #(
      .CRC_WIDTH(CRC16_W),
      .MSG_WIDTH(MSG_W),
      .INIT     (`YNK_CRC16_INIT)
  ) u_heartbeat_crc (
      .msg(heartbeat_msg),
      .crc(heartbeat_crc)
  );

  wire [ENTRY_W-1:0] heartbeat_entry = {{RF_W{1'b0}}, heartbeat_crc, {SEQ_W{1'b0}}};

  // Pick what goes on the link
  wire pending = send_reg != tail_reg;
  wire write = s_valid && !failed_reg;
  wire [INDEX_W-1:0] send_index = send_reg[INDEX_W-1:0];
  wire sending = pending || s_valid;
  wire [SEQ_W-1:0] send_distance = send_reg - head_reg;
  wire [SEQ_W-1:0] send_distance_next = send_distance + 1'b1;
  wire send_behind = sending ? (send_distance_next < ack_distance) : (send_distance < ack_distance);
  wire [SEQ_W-1:0] free_written = free_reg - {{SEQ_W - 1{1'b0}}, write};

  always @(*) begin
    link_valid_next = 1'b0;
    link_hb_next = 1'b0;
    link_data_next = link_data_reg;
    send_next = send_reg;
    hb_timer_next = hb_timer_reg + 1'b1;
    if (failed_reg) begin
      hb_timer_next = {HB_COUNT_W{1'b0}};
    end else if (pending) begin
      link_valid_next = 1'b1;
      link_data_next = entry_reg[send_index];
      send_next = send_reg + 1'b1;
      hb_timer_next = {HB_COUNT_W{1'b0}};
    end else if (s_valid) begin
      link_valid_next = 1'b1;
      link_data_next = new_entry;
      send_next = send_reg + 1'b1;
      hb_timer_next = {HB_COUNT_W{1'b0}};
    end else if (hb_timer_reg == HB_LAST) begin
      link_hb_next   = 1'b1;
      link_data_next = heartbeat_entry;
      hb_timer_next  = {HB_COUNT_W{1'b0}};
    end

    // Rewind, the timeout winning over a nack, or pull the send pointer up
    // to the oldest entry when acks overtook it
    head_next = head_acked;
    tail_next = tail_reg + {{SEQ_W - 1{1'b0}}, write};
    free_next = ack_ok ? free_written + ack_distance : free_written;
    if (failed_reg) begin
      head_next = tail_reg;
      tail_next = tail_reg;
      send_next = tail_reg;
      free_next = DEPTH;
    end else if (timeout_rewind) begin
      send_next = head_acked;
    end else if (nack_rewind) begin
      send_next = sb_nack;
    end else if (ack_ok && send_behind) begin
      send_next = head_acked;
    end

    if (ack_advance || timeout_rewind || (occupancy == {SEQ_W{1'b0}})) begin
      ack_timer_next = {ACK_TIMER_W{1'b0}};
    end else begin
      ack_timer_next = ack_timer_reg + 1'b1;
    end
  end

  // Failure conditions
  wire live_timeout = (hb_timeout != 8'd0) && (live_timer_reg == live_limit);
  wire nbr_timeout = (hb_timeout != 8'd0) && (nbr_timer_reg == live_limit);
  wire fail_now = fail_in || (sb_good && s_sb[`YNK_SB_FAIL]) || live_timeout || nbr_timeout;
  // Watch the neighbour heartbeat past a failure, so a dead router that also
  // silenced the forward link is still reported as dead.
  wire hbeat_toggle = sb_crc_ok && (s_sb[`YNK_SB_HBEAT] != nbr_hbeat_reg);

  // Control state
  always @(posedge clk) begin
    if (!active) begin
      head_reg <= {SEQ_W{1'b0}};
      tail_reg <= {SEQ_W{1'b0}};
      send_reg <= {SEQ_W{1'b0}};
      free_reg <= DEPTH;
      link_valid_reg <= 1'b0;
      link_hb_reg <= 1'b0;
      nack_tgl_reg <= 1'b0;
      credit_seen_reg <= {NUM_VC * CREDIT_W{1'b0}};
      nbr_hbeat_reg <= 1'b0;
      ack_timer_reg <= {ACK_TIMER_W{1'b0}};
      hb_timer_reg <= {HB_COUNT_W{1'b0}};
      live_timer_reg <= {LIVE_TIMER_W{1'b0}};
      nbr_timer_reg <= {LIVE_TIMER_W{1'b0}};
      failed_reg <= 1'b0;
      nbr_dead_reg <= 1'b0;
    end else begin
      head_reg <= head_next;
      tail_reg <= tail_next;
      send_reg <= send_next;
      free_reg <= free_next;
      link_valid_reg <= link_valid_next;
      link_hb_reg <= link_hb_next;
      ack_timer_reg <= ack_timer_next;
      hb_timer_reg <= hb_timer_next;
      if (sb_good) begin
        nack_tgl_reg <= s_sb[`YNK_SB_NACK_TGL];
        credit_seen_reg <= s_sb[`YNK_SB_CREDIT];
      end
      if (sb_crc_ok) nbr_hbeat_reg <= s_sb[`YNK_SB_HBEAT];

      // Liveness timers saturate at their limit
      if (sb_good) begin
        live_timer_reg <= {LIVE_TIMER_W{1'b0}};
      end else if (!live_timeout) begin
        live_timer_reg <= live_timer_reg + 1'b1;
      end
      // Only good words age the neighbour heartbeat, so a cut sideband shows
      // as a link timeout and not as a dead router.
      if (hbeat_toggle) begin
        nbr_timer_reg <= {LIVE_TIMER_W{1'b0}};
      end else if (sb_crc_ok && !nbr_timeout) begin
        nbr_timer_reg <= nbr_timer_reg + 1'b1;
      end

      if (fail_now) begin
        failed_reg <= 1'b1;
      end
      if (nbr_timeout) begin
        nbr_dead_reg <= 1'b1;
      end
    end
  end

  // Flit data
  always @(posedge clk) begin
    link_data_reg <= link_data_next;
    if (write) begin
      entry_reg[tail_reg[INDEX_W-1:0]] <= new_entry;
    end
  end

  // Classes still held
  reg [NUM_VC-1:0] busy;
  reg [INDEX_W-1:0] offset;
  integer entry;
  integer class_index;
  always @(*) begin
    busy = {NUM_VC{1'b0}};
    for (entry = 0; entry < RETRY_DEPTH; entry = entry + 1) begin
      offset = entry[INDEX_W-1:0] - head_reg[INDEX_W-1:0];
      for (class_index = 0; class_index < NUM_VC; class_index = class_index + 1) begin
        if (({{(SEQ_W - INDEX_W) {1'b0}}, offset} < occupancy) &&
            (entry_reg[entry][ENTRY_CLS_LSB+:`YNK_CLS_WIDTH] == class_index[`YNK_CLS_WIDTH-1:0])) begin
          busy[class_index] = 1'b1;
        end
      end
    end
  end

  assign idle = failed_reg ? {NUM_VC{1'b1}} : ~busy;

  assign m_link = {link_data_reg, link_hb_reg, link_valid_reg};
  assign tx_free = free_reg;
  assign link_failed = failed_reg;
  assign nbr_dead = nbr_dead_reg;

endmodule
