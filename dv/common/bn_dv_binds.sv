// Testbench checker binds

bind bn_inport bn_route_legal_chk #(
    .HALVES(HALVES)
) u_route_legal_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .node_i   (node_i),
    .mode_i   (mode_i),
    .lt_head  (lt_head),
    .lt_hdr   (lt_hdr),
    .lt_choice(lt_choice)
);
