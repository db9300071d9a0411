// Configuration checker binds
bind ynk_part_ctrl ynk_cfg_chk u_cfg_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (s_apb_psel),
    .penable      (s_apb_penable),
    .pwrite       (s_apb_pwrite),
    .paddr        (s_apb_paddr),
    .pwdata       (s_apb_pwdata),
    .pready       (s_apb_pready),
    .pslverr      (s_apb_pslverr),
    .init_done    (init_done),
    .init_count   (init_count_reg),
    .init_step    (init_step_reg),
    .grant_init   (grant_init),
    .commit_grant (commit_grant),
    .grant_apb    (grant_apb),
    .grant_evt    (grant_evt),
    .grant_isolate(grant_isolate),
    .tree_busy    (tree_busy_reg),
    .rd_valid     (s_rd_valid),
    .seq_busy     (seq_busy),
    .stop         (stop),
    .log_count    (log_count)
);

// Router, tile NI and target NI nodes
bind ynk_cfg_node ynk_cfg_node_chk u_node_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .rd_event (rd_event),
    .evt_take (evt_take_rt || evt_take_tni),
    .evt_valid(evt_valid_reg),
    .evt_code (evt_code_reg),
    .evt_data (evt_data_reg),
    .epoch    (epoch_reg)
);

// Target NI nodes hold no reset epoch
bind ynk_xni_node ynk_cfg_node_chk u_node_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .rd_event (rd_event),
    .evt_take (evt_take),
    .evt_valid(evt_valid_reg),
    .evt_code (evt_code_reg),
    .evt_data (evt_data_reg),
    .epoch    (4'd0)
);
