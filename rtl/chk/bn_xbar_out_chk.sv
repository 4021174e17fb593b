// Output stage checks

module bn_xbar_out_chk
  import bn_pkg::*;
  import bn_router_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic  [NUM_PORTS-1:0]                            grant_i,
    input logic  [NUM_PORTS-1:0]                            grant_tail_i,
    input logic  [NUM_PORTS-1:0][NUM_VCS-1:0]               alloc_i,
    input logic  [NUM_PORTS-1:0][NUM_VCS-1:0]               credit_i,
    input logic  [NUM_PORTS-1:0][NUM_VCS-1:0]               busy_q,
    input logic  [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] count_q,
    input logic  [NUM_PORTS-1:0][NUM_VCS-1:0]               credit_nz_o,
    input logic  [NUM_PORTS-1:0]                            home_q,
    input logic  [NUM_PORTS-1:0][NUM_VCS-1:0]               sent,
    input logic  [NUM_PORTS-1:0]                            s2_valid_q,
    input logic  [NUM_PORTS-1:0][   VC_W-1:0]               s2_vc_q,
    input flit_t [NUM_PORTS-1:0]                            s2_flit,
    input logic  [NUM_PORTS-1:0]                            out_valid_o,
    input logic  [NUM_PORTS-1:0]                            out_valid_q,
    input logic  [NUM_PORTS-1:0][   VC_W-1:0]               out_vc_o,
    input flit_t [NUM_PORTS-1:0]                            out_flit_o
);

  // The port's copy of the valid flop follows the one that the unit reads itself
  a_valid_copy :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o == out_valid_q)
  else $error("bn_xbar_out_chk %m: output valid copies differ");

  // Packet open on each output VC, as seen in S1, in S2 and on the link
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] open_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] s2_open_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] s2_sent;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] link_open_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] on_link;

  // Allocated and waiting for its head
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] fresh_q;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        s2_sent[o][v] = s2_valid_q[o] && (s2_vc_q[o] == VC_W'(v));
      end
    end
  end

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        on_link[o][v] = out_valid_o[o] && (out_vc_o[o] == VC_W'(v));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q      <= '0;
      s2_open_q   <= '0;
      link_open_q <= '0;
      fresh_q     <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (sent[o][v]) open_q[o][v] <= !grant_tail_i[o];
          if (s2_sent[o][v]) s2_open_q[o][v] <= !s2_flit[o].tail;
          if (on_link[o][v]) link_open_q[o][v] <= !out_flit_o[o].tail;
          if (sent[o][v]) fresh_q[o][v] <= 1'b0;
          else if (alloc_i[o][v]) fresh_q[o][v] <= 1'b1;
        end
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    localparam int unsigned DEPTH = out_depth(port_e'(o));
    localparam bit BYPASS = (o == PORT_UP) || (o == PORT_DOWN);

    // The S1 tail flag matches the flit read in S2
    a_tail_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_i[o] |=> (s2_valid_q[o] && (s2_flit[o].tail == $past(
        grant_tail_i[o]
    ))))
    else $error("bn_xbar_out_chk %m: output %0d tail flag differs between S1 and S2", o);

    // The registered home flag tells the idle term whether every count is at the depth
    a_home_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        home_q[o] == (count_q[o] == {NUM_VCS{CREDIT_W'(DEPTH)}}))
    else $error("bn_xbar_out_chk %m: output %0d home flag differs from its counts", o);

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      // Credits stay within the downstream depth
      a_no_send_without_credit :
      assert property (@(posedge clk) disable iff (!rst_n)
          sent[o][v] |-> ((count_q[o][v] != '0) || (BYPASS && credit_i[o][v])))
      else $error("bn_xbar_out_chk %m: output %0d VC %0d sent with no credit", o, v);

      a_no_credit_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
          (credit_i[o][v] && !sent[o][v]) |-> (32'(count_q[o][v]) < DEPTH))
      else $error("bn_xbar_out_chk %m: output %0d VC %0d credit beyond depth %0d", o, v, DEPTH);

      // VC state follows the packets
      a_alloc_only_free :
      assert property (@(posedge clk) disable iff (!rst_n) alloc_i[o][v] |-> !busy_q[o][v])
      else $error("bn_xbar_out_chk %m: output %0d VC %0d allocated twice", o, v);

      a_send_owned :
      assert property (@(posedge clk) disable iff (!rst_n)
          sent[o][v] |-> (busy_q[o][v] || alloc_i[o][v]))
      else $error("bn_xbar_out_chk %m: output %0d VC %0d sent while free", o, v);

      a_open_is_busy :
      assert property (@(posedge clk) disable iff (!rst_n) open_q[o][v] |-> busy_q[o][v])
      else $error("bn_xbar_out_chk %m: output %0d VC %0d freed inside a packet", o, v);

      // Busy exactly from the allocation to the tail's grant, and held by one packet
      a_busy_owned :
      assert property (@(posedge clk) disable iff (!rst_n)
          busy_q[o][v] == (fresh_q[o][v] || open_q[o][v]))
      else $error("bn_xbar_out_chk %m: output %0d VC %0d busy flag differs from its packets", o, v);

      a_owner_single :
      assert property (@(posedge clk) disable iff (!rst_n) !(fresh_q[o][v] && open_q[o][v]))
      else $error("bn_xbar_out_chk %m: output %0d VC %0d allocated inside a packet", o, v);

      // The registered flag tells the allocator whether the count is nonzero
      a_nonzero_flag :
      assert property (@(posedge clk) disable iff (!rst_n)
          credit_nz_o[o][v] == (count_q[o][v] != '0))
      else $error("bn_xbar_out_chk %m: output %0d VC %0d flag differs from its count", o, v);

      a_count_within_depth :
      assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q[o][v]) <= DEPTH)
      else $error("bn_xbar_out_chk %m: output %0d VC %0d holds more than %0d credits", o, v, DEPTH);

      // Packets contiguous on each output VC
      a_head_outside_packet :
      assert property (@(posedge clk) disable iff (!rst_n)
          (s2_sent[o][v] && s2_flit[o].head) |-> !s2_open_q[o][v])
      else $error("bn_xbar_out_chk %m: output %0d VC %0d head inside a packet", o, v);

      a_body_inside_packet :
      assert property (@(posedge clk) disable iff (!rst_n)
          (s2_sent[o][v] && !s2_flit[o].head) |-> s2_open_q[o][v])
      else $error("bn_xbar_out_chk %m: output %0d VC %0d body flit outside a packet", o, v);

      a_link_head_outside :
      assert property (@(posedge clk) disable iff (!rst_n)
          (on_link[o][v] && out_flit_o[o].head) |-> !link_open_q[o][v])
      else $error("bn_xbar_out_chk %m: output %0d VC %0d head inside a packet on the link", o, v);

      a_link_body_inside :
      assert property (@(posedge clk) disable iff (!rst_n)
          (on_link[o][v] && !out_flit_o[o].head) |-> link_open_q[o][v])
      else $error("bn_xbar_out_chk %m: output %0d VC %0d body outside a packet on the link", o, v);
    end
  end

endmodule

bind bn_xbar_out bn_xbar_out_chk u_bn_xbar_out_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .grant_i     (grant_i),
    .grant_tail_i(grant_tail_i),
    .alloc_i     (alloc_i),
    .credit_i    (credit_i),
    .busy_q      (busy_q),
    .count_q     (count_q),
    .credit_nz_o (credit_nz_o),
    .home_q      (home_q),
    .sent        (sent),
    .s2_valid_q  (s2_valid_q),
    .s2_vc_q     (s2_vc_q),
    .s2_flit     (s2_flit),
    .out_valid_o (out_valid_o),
    .out_valid_q (out_valid_q),
    .out_vc_o    (out_vc_o),
    .out_flit_o  (out_flit_o)
);
