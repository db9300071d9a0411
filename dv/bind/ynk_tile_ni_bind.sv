// Tile NI checker binding
bind ynk_tile_ni ynk_tile_ni_chk #(
    .FLIT_WIDTH(FLIT_WIDTH),
    .DATA_WIDTH(DATA_WIDTH),
    .VC_DEPTH  (VC_DEPTH)
) u_tile_ni_chk (
    .clk(clk),
    .ni_rst_n(ni_rst_n),
    .cfg_stop(cfg_stop),
    .s_tready({s_crsp_tready, s_csnp_tready, s_creq_tready}),
    .s_axi_ready({s_axi_arready, s_axi_wready, s_axi_awready}),
    .m_tvalid({m_crsp_tvalid, m_csnp_tvalid, m_creq_tvalid}),
    .m_tready({m_crsp_tready, m_csnp_tready, m_creq_tready}),
    .m_tlast({m_crsp_tlast, m_csnp_tlast, m_creq_tlast}),
    .s_axi_rlast(s_axi_rlast),
    .m_tbeat({
      m_crsp_tdata,
      m_crsp_tkeep,
      m_crsp_tlast,
      m_crsp_tid,
      m_crsp_tdest,
      m_crsp_tuser,
      m_csnp_tdata,
      m_csnp_tkeep,
      m_csnp_tlast,
      m_csnp_tid,
      m_csnp_tdest,
      m_csnp_tuser,
      m_creq_tdata,
      m_creq_tkeep,
      m_creq_tlast,
      m_creq_tid,
      m_creq_tdest,
      m_creq_tuser
    }),
    .m_rtr_valid(m_rtr_valid),
    .m_rtr_flit(m_rtr_flit),
    .s_rtr_credit(s_rtr_credit),
    .s_rtr_valid(s_rtr_valid),
    .s_rtr_flit(s_rtr_flit),
    .m_rtr_credit(m_rtr_credit),
    .rtr_rx_empty(rtr_rx_empty),
    .eject_pop(eject_valid & eject_ready)
);
