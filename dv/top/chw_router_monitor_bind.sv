// Spike flits leaving every router of the array, for the per-router delivery check

bind chw_router chw_router_monitor u_router_monitor (
    .clk      (clk),
    .rst_n    (rst_n),
    .tile_x   (my_x),
    .tile_y   (my_y),
    .out_valid(out_valid),
    .out_vc   (out_vc),
    .out_flit (out_flit)
);
