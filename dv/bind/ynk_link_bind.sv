// Link checker binds
bind ynk_link_tx ynk_link_tx_chk #(
    .FLIT_WIDTH (FLIT_WIDTH),
    .RETRY_DEPTH(RETRY_DEPTH)
) u_link_tx_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .link_present(link_present),
    .s_valid     (s_valid),
    .s_flit      (s_flit),
    .tx_free     (tx_free),
    .m_link      (m_link),
    .credit_ret  (credit_ret),
    .head_reg    (head_reg),
    .tail_reg    (tail_reg),
    .send_reg    (send_reg),
    .failed_reg  (failed_reg),
    .sb_good     (sb_good),
    .ack_distance(ack_distance),
    .occupancy   (occupancy)
);

bind ynk_link_rx ynk_link_rx_chk #(
    .FLIT_WIDTH(FLIT_WIDTH)
) u_link_rx_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .link_present(link_present),
    .lt_valid    (lt_valid),
    .sa_flit     (sa_flit),
    .sa_accept   (sa_accept),
    .credit_valid(credit_valid),
    .credit_vc   (credit_vc),
    .rx_seq      (rx_seq),
    .expected_reg(expected_reg),
    .episode_reg (episode_reg),
    .nack_seq_reg(nack_seq_reg),
    .failed_reg  (failed_reg),
    .m_sb        (m_sb)
);
