// Formal harness around a vertical link pair

module bn_fv_vlink
  import bn_pkg::*;
  import bn_fv_pkg::*;
#(
    parameter bit EAGER_ALL = 1'b0,
    parameter int unsigned BOUND = 8
);

  localparam int unsigned RST_LEAD = 8;
  localparam int unsigned SIDES = 2;

  // Generate the clock; both tiers run on it at a fixed phase
  logic clk;

  bn_fv_clock u_clock (.clk(clk));

  // Stage the resets: link reset first, core reset RST_LEAD cycles later, both released together
  logic [4:0] reset_count;
  logic rst_link_n;
  logic rst_n;

  initial reset_count = '0;

  always_ff @(posedge clk) begin
    if (reset_count != 5'd20) reset_count <= reset_count + 1;
  end

  assign rst_link_n = (reset_count >= 5'd2 + 5'(RST_LEAD) + 5'd2);
  assign rst_n = rst_link_n;

  // Pick the side and packet to follow, once
  logic chosen_side;
  logic chosen_done_q;
  logic [SIDES-1:0] mark_start;

  logic [63:0] chosen_free;

  bn_fv_anyconst u_chosen (.value(chosen_free));

  assign chosen_side = chosen_free[0];

  always_ff @(posedge clk) begin
    if (!rst_n) chosen_done_q <= 1'b0;
    else if (mark_start != '0) chosen_done_q <= 1'b1;
  end

  bn_link_if from_router[SIDES] ();
  bn_link_if to_router[SIDES] ();
  bond_fwd_t fwd[SIDES];
  bond_bwd_t bwd[SIDES];
  logic [SIDES-1:0] enter;
  logic [SIDES-1:0][SEQ_W-1:0] enter_seq;
  logic [SIDES-1:0] leave;
  logic [SIDES-1:0][SEQ_W-1:0] leave_seq;
  logic [SIDES-1:0] start_rsp;

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    bn_fv_src #(
        .NODE   (node_t'(0)),
        .PORT   (PORT_LOCAL),
        .VC_MASK(4'b1111)
    ) u_src (
        .clk          (clk),
        .rst_n        (rst_n),
        .mode_i       (MODE_XYZ),
        .eager_rsp_i  (1'b1),
        .eager_all_i  (EAGER_ALL),
        .mark_enable_i(chosen_side == s && !chosen_done_q),
        .mark_start_o (mark_start[s]),
        .valid_o      (from_router[s].valid),
        .vc_o         (from_router[s].vc),
        .flit_o       (from_router[s].flit),
        .credit_i     (from_router[s].credit)
    );

    bn_fv_sink #(
        .DEPTH  (DEPTH_VERT),
        .VC_MASK(4'b1111)
    ) u_sink (
        .clk        (clk),
        .rst_n      (rst_n),
        .eager_rsp_i(1'b1),
        .eager_all_i(EAGER_ALL),
        .alive_i    (1'b1),
        .valid_i    (to_router[s].valid),
        .vc_i       (to_router[s].vc),
        .credit_o   (to_router[s].credit)
    );

    bn_fv_link_mon #(
        .DEPTH(DEPTH_VERT)
    ) u_in_mon (
        .clk         (clk),
        .rst_n       (rst_n),
        .valid_i     (from_router[s].valid),
        .vc_i        (from_router[s].vc),
        .flit_i      (from_router[s].flit),
        .credit_i    (from_router[s].credit),
        .chosen_o    (enter[s]),
        .chosen_seq_o(enter_seq[s])
    );

    bn_fv_link_mon #(
        .DEPTH(DEPTH_VERT)
    ) u_out_mon (
        .clk         (clk),
        .rst_n       (rst_n),
        .valid_i     (to_router[s].valid),
        .vc_i        (to_router[s].vc),
        .flit_i      (to_router[s].flit),
        .credit_i    (to_router[s].credit),
        .chosen_o    (leave[s]),
        .chosen_seq_o(leave_seq[s])
    );

    assign start_rsp[s] = mark_start[s] && from_router[s].vc[1];
    assign from_router[s].cost = '0;
    assign from_router[s].wake = 1'b0;
    assign from_router[s].alive = rst_n;
    assign from_router[s].sleep = 1'b0;
    assign to_router[s].ready = rst_n;
    assign to_router[s].hold = 1'b0;

    bn_vlink u_vlink (
        .clk             (clk),
        .rst_n           (rst_n),
        .rst_link_n      (rst_link_n),
        .router_en_i     (1'b1),
        .router_on_i     (1'b1),
        .router_rst_n_i  (1'b1),
        .router_drained_i(1'b1),
        .sleep_i         (1'b0),
        .from_router     (from_router[s]),
        .to_router       (to_router[s]),
        .fwd_o           (fwd[s]),
        .bwd_i           (bwd[1-s]),
        .fwd_i           (fwd[1-s]),
        .bwd_o           (bwd[s]),
        .far_sleep_o     (),
        .far_hold_o      (),
        .link_up_o       (),
        .edge_o          (),
        .idle_o          ()
    );
  end

  // Bound the chosen packet's crossing
  logic chosen_rsp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) chosen_rsp_q <= 1'b0;
    else if (start_rsp != '0) chosen_rsp_q <= 1'b1;
  end

  bn_fv_progress #(
      .BOUND(BOUND)
  ) u_progress (
      .clk        (clk),
      .rst_n      (rst_n),
      .check_i    (EAGER_ALL || chosen_rsp_q),
      .enter_i    (enter != '0),
      .enter_seq_i(enter[1] ? enter_seq[1] : enter_seq[0]),
      .leave_i    (leave != '0),
      .leave_seq_i(leave[1] ? leave_seq[1] : leave_seq[0])
  );

endmodule
