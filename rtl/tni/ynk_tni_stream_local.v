// Local response merge
`include "ynk_defs.vh"

module ynk_tni_stream_local #(
    parameter NUM_SRC = 4
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [             NUM_SRC-1:0] s_valid,
    output wire [             NUM_SRC-1:0] s_ready,
    input  wire [  NUM_SRC*`YNK_TID_W-1:0] s_tid,
    input  wire [ NUM_SRC*`YNK_TILE_W-1:0] s_tdest,
    input  wire [NUM_SRC*`YNK_TUSER_W-1:0] s_tuser,
    output wire                            m_valid,
    input  wire                            m_ready,
    output reg  [          `YNK_TID_W-1:0] m_tid,
    output reg  [         `YNK_TILE_W-1:0] m_tdest,
    output reg  [        `YNK_TUSER_W-1:0] m_tuser
);

  wire [NUM_SRC-1:0] grant;

  // Pick one source per message
  ynk_rr_arb #(
      .NUM_REQ(NUM_SRC)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (s_valid),
      .advance(m_ready),
      .gnt    (grant)
  );

  assign m_valid = |s_valid;
  assign s_ready = grant & {NUM_SRC{m_ready}};

  integer i;
  always @(*) begin
    m_tid   = {`YNK_TID_W{1'b0}};
    m_tdest = {`YNK_TILE_W{1'b0}};
    m_tuser = {`YNK_TUSER_W{1'b0}};
    for (i = 0; i < NUM_SRC; i = i + 1) begin
      m_tid   = m_tid | ({`YNK_TID_W{grant[i]}} & s_tid[i*`YNK_TID_W+:`YNK_TID_W]);
      m_tdest = m_tdest | ({`YNK_TILE_W{grant[i]}} & s_tdest[i*`YNK_TILE_W+:`YNK_TILE_W]);
      m_tuser = m_tuser | ({`YNK_TUSER_W{grant[i]}} & s_tuser[i*`YNK_TUSER_W+:`YNK_TUSER_W]);
    end
  end

endmodule
