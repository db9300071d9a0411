// Tile NI cover points
`include "ynk_defs.vh"

module ynk_cover_tile_ni (
    input logic clk,
    input logic rst_n,
    input logic tile_rst_n,
    input logic accept_en,
    input logic [4:0] handshake
);

  // Remember which reset came last. Inside the tile the NI reset follows rst_n by
  // one edge, so that edge does not count as a tile reset.
  logic tile_alone_reg;
  logic accept_seen_reg;
  logic rst_prev_reg;
  always_ff @(posedge clk) begin
    rst_prev_reg <= rst_n;
    if (!rst_n) begin
      tile_alone_reg <= 1'b0;
    end else if (!tile_rst_n && rst_prev_reg) begin
      tile_alone_reg <= 1'b1;
    end
    accept_seen_reg <= accept_en;
  end

  wire first_cycle = accept_en && !accept_seen_reg;

  // Transfer in the first cycle the ports accept, after either reset
  c_tni_first_after_rst :
  cover property (@(posedge clk) first_cycle && !tile_alone_reg && (handshake != '0));
  c_tni_first_after_tile_rst :
  cover property (@(posedge clk) first_cycle && tile_alone_reg && (handshake != '0));

endmodule

module ynk_cover_bcast (
    input logic clk,
    input logic rst_n,
    input logic m_cpl_valid,
    input logic m_cpl_ready,
    input logic m_cpl_timeout
);

  // Snoop completion flagged as timed out
  c_tni_snoop_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) m_cpl_valid && m_cpl_ready && m_cpl_timeout);

endmodule

bind ynk_tile_ni ynk_cover_tile_ni u_cover_tile_ni (
    .clk       (clk),
    .rst_n     (rst_n),
    .tile_rst_n(tile_rst_n),
    .accept_en (accept_en),
    .handshake ({
      s_axi_awvalid && s_axi_awready,
      s_axi_arvalid && s_axi_arready,
      s_creq_tvalid && s_creq_tready,
      s_csnp_tvalid && s_csnp_tready,
      s_crsp_tvalid && s_crsp_tready
    })
);

bind ynk_tni_bcast ynk_cover_bcast u_cover_bcast (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_cpl_valid  (m_cpl_valid),
    .m_cpl_ready  (m_cpl_ready),
    .m_cpl_timeout(m_cpl_timeout)
);
