// Target NI checker
`include "ynk_defs.vh"

module ynk_xni_chk #(
    parameter int FLIT_WIDTH  = `YNK_FLIT_WIDTH,
    parameter int DATA_WIDTH  = `YNK_DATA_WIDTH,
    parameter int ADDR_WIDTH  = `YNK_ADDR_WIDTH,
    parameter int XNI_ENTRIES = `YNK_XNI_ENTRIES,
    parameter int VC_DEPTH    = `YNK_VC_DEPTH
) (
    input logic clk,
    input logic rst_int_n,
    input logic init_done,

    // Router port
    input logic                             rx_mreq,
    input logic                             ej_space,
    input logic                             drain_exclude,
    input logic                             m_rtr_valid,
    input logic [`YNK_RF_W(FLIT_WIDTH)-1:0] m_rtr_flit,
    input logic                             flit_sent,
    input logic [          `YNK_NUM_VC-1:0] m_rtr_credit,
    input logic                             credit_live_reg,
    input logic [                      7:0] credit_count,

    // AXI address and data channels
    input logic                           awvalid,
    input logic                           awready,
    input logic [$clog2(XNI_ENTRIES)-1:0] awid,
    input logic [         ADDR_WIDTH-1:0] awaddr,
    input logic [                    7:0] awlen,
    input logic [                    2:0] awsize,
    input logic                           arvalid,
    input logic                           arready,
    input logic [$clog2(XNI_ENTRIES)-1:0] arid,
    input logic [         ADDR_WIDTH-1:0] araddr,
    input logic [                    7:0] arlen,
    input logic [                    2:0] arsize,
    input logic                           wvalid,
    input logic                           wready,
    input logic                           wlast,

    // Accounting
    input logic [XNI_ENTRIES-1:0] busy_mask,
    input logic [            6:0] count_sum,
    input logic [            6:0] grants_live,
    input logic                   reclaim_valid,
    input logic                   accept,
    input logic                   refuse,
    input logic                   cooldown_reg,

    // Grant pick
    input logic                   grant_fire,
    input logic [`YNK_TILE_W-1:0] grant_tile,
    input logic [            3:0] grant_part,
    input logic                   others_waiting,

    // Read data store
    input logic                           pack_rd_en,
    input logic [$clog2(XNI_ENTRIES)-1:0] pack_rd_index,
    input logic                           merge_valid,
    input logic [$clog2(XNI_ENTRIES)-1:0] merge_index
);

  int busy_count;
  always_comb begin
    busy_count = 0;
    for (int i = 0; i < XNI_ENTRIES; i++) busy_count += int'(busy_mask[i]);
  end

  // Eject buffer never overflows
  a_eject_space :
  assert property (@(posedge clk) disable iff (!rst_int_n) rx_mreq |-> ej_space);

  // The router stops its M output one cycle into drain exclude
  logic exclude_late;
  always_ff @(posedge clk) exclude_late <= rst_int_n && drain_exclude;
  a_exclude_silent :
  assert property (@(posedge clk) disable iff (!rst_int_n) exclude_late |-> !rx_mreq);

  // No credit for a flit taken in an exclusion, because the router reloads its count there
  a_exclude_no_credit :
  assert property (@(posedge clk) disable iff (!rst_int_n) exclude_late |-> m_rtr_credit == 0);

  // Injection only on a credit, never above the buffer depth
  a_send_credit :
  assert property (@(posedge clk) disable iff (!rst_int_n)
      flit_sent |-> credit_live_reg && credit_count != 0 && init_done);
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_int_n) int'(credit_count) <= VC_DEPTH);

  // Packets reach the router whole and in order. The router ignores the port and closes
  // an open packet while drain exclude is set, so after it the next flit is a head.
  logic in_packet_reg;
  always_ff @(posedge clk) begin
    if (!rst_int_n || drain_exclude) in_packet_reg <= 1'b0;
    else if (m_rtr_valid) in_packet_reg <= !m_rtr_flit[`YNK_RF_TAIL];
  end
  a_head_framing :
  assert property (@(posedge clk) disable iff (!rst_int_n)
      m_rtr_valid && !drain_exclude |-> (m_rtr_flit[`YNK_RF_HEAD] == !in_packet_reg));

  // Only the flit already in the output register leaves in the first cycle of an exclusion
  a_exclude_no_send :
  assert property (@(posedge clk) disable iff (!rst_int_n) drain_exclude |-> !flit_sent);
  a_rsp_class :
  assert property (@(posedge clk) disable iff (!rst_int_n)
      m_rtr_valid |-> m_rtr_flit[`YNK_RF_CLS] == `YNK_CLS_M_RSP);

  // AXI valid held with stable payload until ready
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_int_n)
      awvalid && !awready |=> awvalid && $stable(awid) && $stable(awaddr) && $stable(awlen));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_int_n)
      arvalid && !arready |=> arvalid && $stable(arid) && $stable(araddr) && $stable(arlen));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_int_n)
      wvalid && !wready |=> wvalid && $stable(wlast));

  // WLAST is low from the first reset edge on, like WVALID, whose flops clear there
  logic reset_held_reg = 1'b0;
  always @(posedge clk) reset_held_reg <= !rst_int_n;
  a_no_last_in_reset :
  assert property (@(posedge clk) !rst_int_n && reset_held_reg |-> !wlast)
  else $error("WLAST high during reset");

  // Bursts stay inside one line of two data flits
  localparam int LINE_BYTES = DATA_WIDTH / 4;
  function automatic int burst_end(int offset, logic [7:0] len, logic [2:0] size);
    int bytes = 1 << size;
    return (offset & ~(bytes - 1)) + (int'(len) + 1) * bytes;
  endfunction
  a_aw_line :
  assert property (@(posedge clk) disable iff (!rst_int_n)
      awvalid |-> burst_end(int'(awaddr[5:0]) % LINE_BYTES, awlen, awsize) <= LINE_BYTES);
  a_ar_line :
  assert property (@(posedge clk) disable iff (!rst_int_n)
      arvalid |-> burst_end(int'(araddr[5:0]) % LINE_BYTES, arlen, arsize) <= LINE_BYTES);

  // Partition counts cover every held entry and live grant
  a_count_sum :
  assert property (@(posedge clk) disable iff (!rst_int_n)
      int'(count_sum) == busy_count + int'(grants_live) + int'(reclaim_valid));

  // One decision per header, none in the cycle after an admission
  a_decide_once :
  assert property (@(posedge clk) disable iff (!rst_int_n) !(accept && refuse));
  a_cooldown :
  assert property (@(posedge clk) disable iff (!rst_int_n) cooldown_reg |-> !accept);

  // Track the tile and partition of the last GRANT
  logic granted_any_reg;
  logic [`YNK_TILE_W-1:0] granted_tile_reg;
  logic [3:0] granted_part_reg;
  always_ff @(posedge clk) begin
    if (!rst_int_n) begin
      granted_any_reg  <= 1'b0;
      granted_tile_reg <= '0;
      granted_part_reg <= '0;
    end else if (grant_fire) begin
      granted_any_reg  <= 1'b1;
      granted_tile_reg <= grant_tile;
      granted_part_reg <= grant_part;
    end
  end

  // Two GRANTs in a row to one tile only when the pick found no other waiting tile
  a_grant_turns :
  assert property (@(posedge clk) disable iff (!rst_int_n)
      grant_fire && granted_any_reg && grant_tile == granted_tile_reg &&
      grant_part == granted_part_reg && $past(rst_int_n) |-> !$past(others_waiting));

  // The packer reads an entry only after its last beat is merged
  a_read_after_merge :
  assert property (@(posedge clk) disable iff (!rst_int_n)
      !(pack_rd_en && merge_valid && pack_rd_index == merge_index));

endmodule
