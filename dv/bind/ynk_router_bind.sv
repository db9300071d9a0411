// Router checker bindings
bind ynk_router ynk_router_chk #(
    .FLIT_WIDTH(FLIT_WIDTH),
    .VC_DEPTH  (VC_DEPTH),
    .NUM_PORTS (NP)
) u_router_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .coord_x   (coord_x),
    .coord_y   (coord_y),
    .own_export(own_export),
    .st_valid  (st_valid),
    .st_sink   (st_sink),
    .xbar_flit (xbar_flit),
    .out_gnt   (out_gnt),
    .req_head  (req_head),
    .s_l_valid (s_l_valid),
    .s_l_flit  (s_l_flit),
    .s_l_req   (s_l_req),
    .s_mp_valid(s_mp_valid),
    .s_mp_flit (s_mp_flit),
    .s_mp_req  (s_mp_req),
    .mp_ni_reset(mp_ni_reset),
    .m_l_credit(m_l_credit),
    .m_l_valid (m_l_valid),
    .m_l_flit  (m_l_flit),
    .s_l_credit(s_l_credit),
    .l_ni_reset(l_ni_reset),
    .evt_valid (evt_valid),
    .evt_code  (evt_code)
);

bind ynk_input_unit ynk_router_input_chk #(
    .FLIT_WIDTH(FLIT_WIDTH),
    .VC_DEPTH  (VC_DEPTH),
    .NUM_PORTS (NUM_PORTS)
) u_input_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .write           (write),
    .s_flit          (s_flit),
    .pop             (pop),
    .pick            (pick),
    .sel_synth       (sel_synth),
    .sel_from_arrival(sel_from_arrival),
    .has_fifo        (has_fifo),
    .open_reg        (open_reg),
    .close           (close),
    .gnt_out         (gnt_out),
    .req_out         (req_out),
    .cancel          (cancel),
    .credit_valid    (credit_valid),
    .counts          (vc_count_reg),
    .evt_valid       (evt_valid),
    .evt_code        (evt_code),
    .evt_data        (evt_data)
);

bind ynk_output_unit ynk_router_output_chk #(
    .VC_DEPTH (VC_DEPTH),
    .NUM_PORTS(NUM_PORTS)
) u_output_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .gnt        (gnt),
    .acq_here   (acq_here),
    .granted    (granted),
    .gnt_head   (gnt_head),
    .gnt_tail   (gnt_tail),
    .gnt_cls    (gnt_cls),
    .gnt_port   (gnt_port),
    .owner_valid(owner_valid_reg),
    .owners     ({owner_reg[4], owner_reg[3], owner_reg[2], owner_reg[1], owner_reg[0]}),
    .credits    ({credit_reg[4], credit_reg[3], credit_reg[2], credit_reg[1], credit_reg[0]}),
    .sink       (sink),
    .tx_free    (tx_free),
    .st_valid   (st_valid),
    .st_sel     (st_sel)
);
