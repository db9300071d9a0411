// Link pair twin bind, for the link unit testbench
bind tb_link ynk_formal_link_chk #(
    .FLIT_WIDTH(FLIT_WIDTH),
    .VC_DEPTH  (VC_DEPTH)
) u_formal_link_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tx_failed   (tx_failed),
    .rx_failed   (rx_failed),
    .s_valid     (st_valid),
    .s_flit      (st_flit),
    .credit_ret  (credit_ret),
    .sa_accept   (sa_accept),
    .sa_flit     (sa_flit),
    .credit_valid(credit_valid),
    .credit_vc   (credit_vc)
);
