// Formal twin checker binds
bind ynk_router ynk_formal_router_chk #(
    .FLIT_WIDTH(FLIT_WIDTH),
    .VC_DEPTH  (VC_DEPTH),
    .NUM_PORTS (NP)
) u_formal_router_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .st_valid     (st_valid),
    .xbar_flit    (xbar_flit),
    .s_l_valid    (s_l_valid),
    .s_l_flit     (s_l_flit),
    .m_l_credit   (m_l_credit),
    .m_l_valid    (m_l_valid),
    .m_l_flit     (m_l_flit),
    .l_ni_reset   (l_ni_reset),
    .l_ni_rx_empty(l_ni_rx_empty),
    .cfg_drain_exclude(cfg_drain_exclude)
);
