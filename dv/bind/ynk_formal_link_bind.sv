// Link pair twin bind, for the link unit testbench
bind tb_link ynk_formal_link_chk #(
    .FLIT_WIDTH (FLIT_WIDTH),
    .RETRY_DEPTH(RETRY_DEPTH),
    .VC_DEPTH   (VC_DEPTH)
) u_formal_link_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_link    (cfg_link),
    .tx_fail_in  (tx_fail_in),
    .rx_fail_in  (rx_fail_in),
    .tx_failed   (tx_failed),
    .rx_failed   (rx_failed),
    .s_valid     (st_valid),
    .s_flit      (st_flit),
    .tx_free     (tx_free),
    .link_tx     (link_tx),
    .link_rx     (link_rx),
    .sb_rx       (sb_rx),
    .sb_tx       (sb_tx),
    .credit_ret  (credit_ret),
    .tx_idle     (tx_idle),
    .sa_accept   (sa_accept),
    .sa_flit     (sa_flit),
    .credit_valid(credit_valid),
    .credit_vc   (credit_vc)
);
