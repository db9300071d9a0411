// Target NI checker bind
bind ynk_target_ni ynk_xni_chk #(
    .FLIT_WIDTH (FLIT_WIDTH),
    .ADDR_WIDTH (ADDR_WIDTH),
    .XNI_ENTRIES(XNI_ENTRIES),
    .VC_DEPTH   (VC_DEPTH)
) u_xni_chk (
    .clk            (clk),
    .rst_int_n      (rst_int_n),
    .init_done      (init_done),
    .rx_mreq        (rx_mreq),
    .ej_space       (ej_space),
    .drain_exclude  (drain_exclude),
    .m_rtr_valid    (m_rtr_valid),
    .m_rtr_flit     (m_rtr_flit),
    .flit_sent      (flit_sent),
    .m_rtr_credit   (m_rtr_credit),
    .credit_live_reg(credit_live_reg),
    .credit_count   (8'(credit_count_reg)),
    .awvalid        (m_axi_awvalid),
    .awready        (m_axi_awready),
    .awid           (m_axi_awid),
    .awaddr         (m_axi_awaddr),
    .awlen          (m_axi_awlen),
    .awsize         (m_axi_awsize),
    .arvalid        (m_axi_arvalid),
    .arready        (m_axi_arready),
    .arid           (m_axi_arid),
    .araddr         (m_axi_araddr),
    .arlen          (m_axi_arlen),
    .arsize         (m_axi_arsize),
    .wvalid         (m_axi_wvalid),
    .wready         (m_axi_wready),
    .wlast          (m_axi_wlast),
    .busy_mask      (busy_mask),
    .count_sum      (count_reg[0] + count_reg[1] + count_reg[2] + count_reg[3] + count_reg[4] +
                     count_reg[5] + count_reg[6] + count_reg[7] + count_reg[8] + count_reg[9] +
                     count_reg[10] + count_reg[11] + count_reg[12] + count_reg[13] +
                     count_reg[14] + count_reg[15]),
    .grants_live    (7'(u_grant.used_count)),
    .reclaim_valid  (reclaim_valid),
    .accept         (accept),
    .refuse         (refuse),
    .cooldown_reg   (cooldown_reg),
    .pack_rd_en     (u_pack.rd_en),
    .pack_rd_index  (u_pack.rd_index),
    .merge_valid    (u_pack.mg_valid_reg),
    .merge_index    (u_pack.mg_index_reg)
);
