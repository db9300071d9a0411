// Link invariants on a fault-free channel
`include "ynk_defs.vh"

module ynk_formal_link_inv #(
    parameter int FLIT_WIDTH  = 4,
    parameter int RETRY_DEPTH = 4,
    parameter int COUNT_W     = 4
) (
    input logic check,
    input logic after_reset,

    // Transmitter state
    input logic [                     `YNK_SEQ_W-1:0] head,
    input logic [                     `YNK_SEQ_W-1:0] tail,
    input logic [                     `YNK_SEQ_W-1:0] send,
    input logic [                     `YNK_SEQ_W-1:0] free,
    input logic [RETRY_DEPTH*(`YNK_LF_W(FLIT_WIDTH)-2)-1:0] entries,
    input logic [          `YNK_LF_W(FLIT_WIDTH)-3:0] link_data,
    input logic                                       link_valid,
    input logic                                       link_hb,
    input logic [`YNK_NUM_VC*`YNK_SB_CREDIT_CW-1:0]   credit_seen,
    input logic                                       tx_failed,
    input logic                                       nbr_dead,

    // Receiver state
    input logic [                     `YNK_SEQ_W-1:0] expected,
    input logic [          `YNK_LF_W(FLIT_WIDTH)-3:0] rx_data,
    input logic                                       rx_valid,
    input logic                                       rx_hb,
    input logic [                      `YNK_SB_W-1:0] sb,
    input logic [`YNK_NUM_VC*`YNK_SB_CREDIT_CW-1:0]   credit_count,
    input logic                                       episode_counted,
    input logic                                       rx_nack_tgl,
    input logic                                       rx_failed,

    // Flits written and not yet accepted, and credits on their way back
    output logic [COUNT_W-1:0] unsent   [`YNK_NUM_VC],
    output logic [COUNT_W-1:0] returning[`YNK_NUM_VC]
);

  localparam int SEQ_W = `YNK_SEQ_W;
  localparam int INDEX_W = $clog2(RETRY_DEPTH);
  localparam int ENTRY_W = `YNK_LF_W(FLIT_WIDTH) - 2;
  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int NUM_VC = `YNK_NUM_VC;
  localparam int CW = `YNK_SB_CREDIT_CW;
  localparam int CRC_LSB = SEQ_W;
  localparam int FLIT_LSB = SEQ_W + 16;

  wire [SEQ_W-1:0] occupancy = tail - head;
  wire [SEQ_W-1:0] sb_acked = sb[`YNK_SB_ACK_SEQ] + 1'b1;

  // Split the retry buffer into entries
  logic [ENTRY_W-1:0] entry[RETRY_DEPTH];
  logic [RETRY_DEPTH-1:0] live;
  logic [RETRY_DEPTH-1:0] entry_ok;
  logic [RETRY_DEPTH-1:0] waiting;
  logic [INDEX_W-1:0] slot_offset;
  integer slot;
  always @(*) begin
    for (slot = 0; slot < RETRY_DEPTH; slot = slot + 1) begin
      // Take the slot offset modulo the depth before widening it
      slot_offset = INDEX_W'(slot) - head[INDEX_W-1:0];
      entry[slot] = entries[slot*ENTRY_W+:ENTRY_W];
      live[slot] = {{(SEQ_W - INDEX_W) {1'b0}}, slot_offset} < occupancy;
      entry_ok[slot] = (entry[slot][INDEX_W-1:0] == INDEX_W'(slot)) &&
          (SEQ_W'(entry[slot][SEQ_W-1:0] - head) < occupancy) &&
          (entry[slot][CRC_LSB+:16] == `YNK_CRC16_INIT) &&
          (entry[slot][FLIT_LSB+:`YNK_CLS_WIDTH] < NUM_VC);
      waiting[slot] = live[slot] &&
          (SEQ_W'(entry[slot][SEQ_W-1:0] - expected) < SEQ_W'(tail - expected));
    end
  end

  // Check that a flit on the wire or in the receive register copies its live entry
  function automatic logic copy_ok(input logic [ENTRY_W-1:0] bits, input int slack);
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] behind;
    seq = bits[SEQ_W-1:0];
    behind = tail - seq;
    copy_ok = (behind != '0) && (behind <= SEQ_W'(RETRY_DEPTH + slack)) &&
        (bits[CRC_LSB+:16] == `YNK_CRC16_INIT) &&
        ((SEQ_W'(seq - head) >= occupancy) || (bits == entry[seq[INDEX_W-1:0]]));
  endfunction

  // Count waiting entries and returning credits per class
  integer vc;
  always @(*) begin
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      unsent[vc] = '0;
      for (slot = 0; slot < RETRY_DEPTH; slot = slot + 1) begin
        if (waiting[slot] && (entry[slot][FLIT_LSB+:`YNK_CLS_WIDTH] == vc)) begin
          unsent[vc] = unsent[vc] + 1'b1;
        end
      end
      returning[vc] = COUNT_W'(CW'(credit_count[CW*vc+:CW] - credit_seen[CW*vc+:CW]));
    end
  end

  always @(*) begin
    if (check) begin
      // Pointers
      assert (occupancy <= SEQ_W'(RETRY_DEPTH));
      assert (SEQ_W'(send - head) <= occupancy);
      assert (free == SEQ_W'(RETRY_DEPTH) - occupancy);
      assert (SEQ_W'(expected - head) <= occupancy);
      assert (!(link_valid && link_hb));
      assert (!(rx_valid && rx_hb));

      // Entries, the wire and the receive register
      for (slot = 0; slot < RETRY_DEPTH; slot = slot + 1) begin
        if (live[slot]) begin
          assert (entry_ok[slot]);
        end
      end
      if (link_valid || link_hb) begin
        assert (link_data[CRC_LSB+:16] == `YNK_CRC16_INIT);
      end
      if (link_valid) begin
        assert (copy_ok(link_data, 1));
      end
      if (rx_valid) begin
        assert (copy_ok(rx_data, 2));
      end
      if (rx_hb) begin
        assert (rx_data[CRC_LSB+:16] == `YNK_CRC16_INIT);
      end

      // Sideband word
      if (after_reset) begin
        assert (sb == '0);
        assert ((head == '0) && (tail == '0) && (expected == '0));
        assert ((credit_seen == '0) && (credit_count == '0));
      end else begin
        assert (SEQ_W'(expected - sb_acked) <= SEQ_W'(1));
        assert (sb[`YNK_SB_CREDIT] == credit_count);
        assert (sb[`YNK_SB_CRC] == `YNK_CRC8_INIT);
        assert (!sb[`YNK_SB_FAIL]);
        assert (episode_counted == (rx_nack_tgl != sb[`YNK_SB_NACK_TGL]));
      end

      // Both ends stay up
      assert (!tx_failed && !rx_failed && !nbr_dead);
    end
  end

endmodule
