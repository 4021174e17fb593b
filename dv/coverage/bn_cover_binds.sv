// Cover point binds

bind bn_ni_init bn_cover_ni_init u_bn_cover_ni_init (
    .clk          (clk),
    .rst_n        (rst_n),
    .awvalid      (axi.awvalid),
    .awready      (axi.awready),
    .awid         (axi.awid),
    .awlock       (axi.awlock),
    .arvalid      (axi.arvalid),
    .arready      (axi.arready),
    .arid         (axi.arid),
    .arlock       (axi.arlock),
    .bvalid       (axi.bvalid),
    .bready       (axi.bready),
    .bid          (axi.bid),
    .bresp        (axi.bresp),
    .rvalid       (axi.rvalid),
    .rready       (axi.rready),
    .rid          (axi.rid),
    .rresp        (axi.rresp),
    .rlast        (axi.rlast),
    .wvalid       (axi.wvalid),
    .rx_valid     (from_router.valid),
    .rx_vc        (from_router.vc),
    .rx_head      (from_router.flit.head),
    .rx_tail      (from_router.flit.tail),
    .rx_poison    (from_router.flit.poison),
    .read_busy    (u_rd.busy_q),
    .read_first   (u_rd.first),
    .read_cut     (u_rd.cut_q),
    .read_cut_resp(u_rd.cut_resp_q),
    .data_valid   (u_eject.data_valid_o),
    .data_slot    (u_eject.data_slot_o),
    .write_busy   (u_wr.busy_q),
    .write_no_aw  (u_wr.queue_stage_q == u_wr.queue_wr_q),
    .write_waiting(u_wr.wq_valid_o),
    .write_len    (u_wr.queue_len_q[u_wr.inject_entry]),
    .write_pop    (u_wr.wq_pop_i),
    .stale        (stale_o),
    .poison_answer(u_eject.cut_valid_o || (u_eject.done_valid_o && u_eject.flit_i.poison))
);

bind bn_ni_tgt bn_cover_ni_tgt u_bn_cover_ni_tgt (
    .clk      (clk),
    .rst_n    (rst_n),
    .awvalid  (axi.awvalid),
    .awready  (axi.awready),
    .wvalid   (axi.wvalid),
    .rx_valid (from_router.valid),
    .rx_vc    (from_router.vc),
    .rx_tail  (from_router.flit.tail),
    .rx_poison(from_router.flit.poison)
);

bind bn_inport bn_cover_inport u_bn_cover_inport (
    .clk            (clk),
    .rst_n          (rst_n),
    .write          (link_write[0]),
    .write_vc       (link_vc_i[0]),
    .write_head     (link_flit_i[0].head),
    .count          (count_q),
    .select         (lt_head[0]),
    .ordered        (lt_hdr[0].ordered),
    .mode           (mode_i),
    .pick           (lt_hdr[0].pick),
    .choice         (lt_choice[0]),
    .candidate      (g_lt[0].cand_valid),
    .candidate_port (g_lt[0].cand_port),
    .candidate_score(g_lt[0].cand_score),
    .pick_score     (g_lt[0].pick_score)
);

bind bn_xbar_out bn_cover_xbar_out u_bn_cover_xbar_out (
    .clk   (clk),
    .rst_n (rst_n),
    .sent  (sent),
    .credit(credit_i),
    .count (count_q)
);

bind bn_vlink_chk bn_cover_vlink #(
    .FILL_W($bits(tx_fill))
) u_bn_cover_vlink (
    .clk    (clk),
    .rst_n  (rst_n),
    .link_up(link_up),
    .fill   (tx_fill)
);

bind bn_recover bn_cover_recover u_bn_cover_recover (
    .clk       (clk),
    .rst_n     (rst_n),
    .recover   (recover_o),
    .reset_seen(reset_seen)
);

bind bn_vlink_rx bn_cover_vlink_rx u_bn_cover_vlink_rx (
    .clk    (clk),
    .rst_n  (rst_n),
    .up     (up_i),
    .primed (primed_o),
    .all_own(all_own)
);
