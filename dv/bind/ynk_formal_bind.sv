// Formal twin checker binds
bind ynk_router ynk_formal_router_chk #(
    .FLIT_WIDTH(FLIT_WIDTH),
    .NUM_PORTS (NP)
) u_formal_router_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .st_valid (st_valid),
    .xbar_flit(xbar_flit)
);
