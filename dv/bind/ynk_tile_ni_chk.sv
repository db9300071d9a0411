// Tile NI checker
`include "ynk_defs.vh"

module ynk_tile_ni_chk #(
    parameter FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter DATA_WIDTH = `YNK_DATA_WIDTH,
    parameter VC_DEPTH   = `YNK_VC_DEPTH
) (
    input logic clk,
    input logic ni_rst_n,
    input logic [`YNK_NUM_VC-1:0] cfg_stop,
    // Tile slave stream readies, C_REQ, C_SNP, C_RSP
    input logic [2:0] s_tready,
    // AXI address and write data readies
    input logic [2:0] s_axi_ready,
    // Tile master streams, whole beat packed per stream
    input logic [2:0] m_tvalid,
    input logic [2:0] m_tready,
    // Last bits of the tile master streams and of the AXI R channel
    input logic [2:0] m_tlast,
    input logic s_axi_rlast,
    input logic [3*(DATA_WIDTH+DATA_WIDTH/8+1+`YNK_TID_W+`YNK_TILE_W+`YNK_TUSER_W)-1:0] m_tbeat,
    // Router port
    input logic m_rtr_valid,
    input logic [`YNK_RF_W(FLIT_WIDTH)-1:0] m_rtr_flit,
    input logic [`YNK_NUM_VC-1:0] s_rtr_credit,
    input logic s_rtr_valid,
    input logic [`YNK_RF_W(FLIT_WIDTH)-1:0] s_rtr_flit,
    input logic [`YNK_NUM_VC-1:0] m_rtr_credit,
    input logic rtr_rx_empty,
    // Eject buffer reads by the sides
    input logic [`YNK_NUM_VC-1:0] eject_pop
);

  localparam int NUM_VC = `YNK_NUM_VC;
  localparam int BEAT_W = DATA_WIDTH + DATA_WIDTH / 8 + 1 + `YNK_TID_W + `YNK_TILE_W + `YNK_TUSER_W;
  localparam int COUNT_W = $clog2(VC_DEPTH + 1) + 2;

  // Nothing is accepted while the NI is in reset
  genvar st;
  generate
    for (st = 0; st < 3; st++) begin : g_stream
      a_no_ready_in_reset :
      assert property (@(posedge clk) !ni_rst_n |-> !s_tready[st])
      else $error("stream %0d ready during reset", st);

      // Master beats hold until taken
      a_master_hold :
      assert property (@(posedge clk) disable iff (!ni_rst_n)
          m_tvalid[st] && !m_tready[st] |=> m_tvalid[st] &&
          $stable(
          m_tbeat[st*BEAT_W+:BEAT_W]
      ))
      else $error("stream %0d master beat changed while stalled", st);
    end
  endgenerate

  a_no_axi_ready_in_reset :
  assert property (@(posedge clk) !ni_rst_n |-> (s_axi_ready == 3'b000))
  else $error("AXI ready during reset");

  // Nothing leaves while the NI is in reset. The router port valid comes
  // straight from its flop, which clears at the first reset edge, and the
  // router masks that first cycle with its own copy of the reset.
  a_no_flit_in_reset :
  assert property (@(posedge clk) !ni_rst_n |-> (m_tvalid == 3'b000))
  else $error("transfer offered during reset");

  // Every last output is low in reset, in the same cycle as the valids
  a_no_last_in_reset :
  assert property (@(posedge clk) !ni_rst_n |-> (m_tlast == 3'b000) && !s_axi_rlast)
  else $error("TLAST or RLAST high during reset");

  a_no_router_flit_in_reset :
  assert property (@(posedge clk) !ni_rst_n && $past(!ni_rst_n) |-> !m_rtr_valid)
  else $error("router flit offered after the first cycle of reset");

  // Injection credits, mirrored from the router side
  logic reload_wait;
  always_ff @(posedge clk) begin
    if (!ni_rst_n) begin
      reload_wait <= 1'b1;
    end else if (rtr_rx_empty) begin
      reload_wait <= 1'b0;
    end
  end

  genvar vc;
  generate
    for (vc = 0; vc < NUM_VC; vc++) begin : g_vc
      logic [COUNT_W-1:0] credit;
      logic [COUNT_W-1:0] eject_fill;
      logic [COUNT_W-1:0] eject_held;
      logic [COUNT_W-1:0] credit_owed;
      logic               open;
      logic               inj_this;
      logic               ej_this;

      assign inj_this = m_rtr_valid && (m_rtr_flit[`YNK_RF_CLS] == vc);
      assign ej_this  = s_rtr_valid && (s_rtr_flit[`YNK_RF_CLS] == vc);

      always_ff @(posedge clk) begin
        if (!ni_rst_n) begin
          credit <= '0;
        end else if (reload_wait) begin
          credit <= rtr_rx_empty ? COUNT_W'(VC_DEPTH) : '0;
        end else begin
          credit <= credit + COUNT_W'(s_rtr_credit[vc]) - COUNT_W'(inj_this);
        end
      end

      a_credit_bound :
      assert property (@(posedge clk) disable iff (!ni_rst_n) credit <= VC_DEPTH)
      else $error("class %0d credits above VC_DEPTH", vc);

      a_credit_used :
      assert property (@(posedge clk) disable iff (!ni_rst_n)
          inj_this |-> !reload_wait && (credit != 0))
      else $error("class %0d flit injected without credit", vc);

      // Eject buffer fill, flits in minus credits out
      always_ff @(posedge clk) begin
        if (!ni_rst_n) begin
          eject_fill <= '0;
        end else begin
          eject_fill <= eject_fill + COUNT_W'(ej_this) - COUNT_W'(m_rtr_credit[vc]);
        end
      end

      a_eject_bound :
      assert property (@(posedge clk) disable iff (!ni_rst_n) eject_fill <= VC_DEPTH)
      else $error("class %0d eject buffer overflow", vc);

      // Flits held and credits owed, counted from the reads
      always_ff @(posedge clk) begin
        if (!ni_rst_n) begin
          eject_held  <= '0;
          credit_owed <= '0;
        end else begin
          eject_held  <= eject_held + COUNT_W'(ej_this) - COUNT_W'(eject_pop[vc]);
          credit_owed <= credit_owed + COUNT_W'(eject_pop[vc]) - COUNT_W'(m_rtr_credit[vc]);
        end
      end

      if (vc != `YNK_CLS_M_REQ) begin : g_read
        a_eject_held :
        assert property (@(posedge clk) disable iff (!ni_rst_n)
          eject_held <= VC_DEPTH && !(eject_pop[vc] && eject_held == 0 && !ej_this))
        else $error("class %0d eject buffer lost or invented a flit", vc);

        a_credit_after_read :
        assert property (@(posedge clk) disable iff (!ni_rst_n)
          credit_owed <= 2 && !(m_rtr_credit[vc] && credit_owed == 0))
        else $error("class %0d credit returned before its flit was read", vc);
      end

      // Packets of one class are contiguous
      always_ff @(posedge clk) begin
        if (!ni_rst_n) begin
          open <= 1'b0;
        end else if (inj_this) begin
          open <= !m_rtr_flit[`YNK_RF_TAIL];
        end
      end

      a_head_when_closed :
      assert property (@(posedge clk) disable iff (!ni_rst_n)
          inj_this |-> (m_rtr_flit[`YNK_RF_HEAD] == !open))
      else $error("class %0d packet interleaved", vc);

      // A stopped class starts no packet
      a_stop_boundary :
      assert property (@(posedge clk) disable iff (!ni_rst_n)
          inj_this && m_rtr_flit[`YNK_RF_HEAD] && $past(ni_rst_n) |-> !$past(cfg_stop[vc]))
      else $error("class %0d packet started while stopped", vc);
    end
  endgenerate

endmodule
