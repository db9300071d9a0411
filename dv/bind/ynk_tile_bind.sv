// NI port framing checker binds
bind ynk_tile ynk_tile_chk #(
    .FLIT_WIDTH(FLIT_WIDTH)
) u_l_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .ni_reset(ni_reset_reg),
    .valid   (l_out_valid),
    .flit    (l_out_flit)
);

bind ynk_tile ynk_tile_chk #(
    .FLIT_WIDTH(FLIT_WIDTH)
) u_m_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .ni_reset(mp_ni_reset),
    .valid   (m_mp_valid),
    .flit    (m_mp_flit)
);
