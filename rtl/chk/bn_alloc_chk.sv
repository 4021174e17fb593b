// Allocator checks

module bn_alloc_chk
  import bn_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           req_valid_i,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           req_head_i,
    input port_e [NUM_PORTS-1:0][    NUM_VCS-1:0]           req_out_i,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           out_free_i,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           out_credit_i,
    input logic  [NUM_PORTS-1:0]                            in_grant_o,
    input logic  [NUM_PORTS-1:0][       VC_W-1:0]           in_grant_vc_o,
    input logic  [NUM_PORTS-1:0]                            out_grant_o,
    input port_e [NUM_PORTS-1:0]                            out_grant_in_o,
    input logic  [NUM_PORTS-1:0][       VC_W-1:0]           out_grant_vc_o,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           out_alloc_o,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           active_q,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0][VC_W-1:0] out_vc_q,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           sa_pick,
    input logic  [NUM_PORTS-1:0][  NUM_PORTS-1:0]           sa_out_pick,
    input logic  [NUM_PORTS-1:0][  NUM_PORTS-1:0]           va_grant_write,
    input logic  [NUM_PORTS-1:0][  NUM_PORTS-1:0]           va_grant_read,
    input logic  [NUM_PORTS-1:0][2*NUM_PORTS-1:0]           va_grant_rsp,
    input logic  [NUM_PORTS-1:0][2*NUM_PORTS-1:0]           va_req_rsp,
    input logic  [NUM_PORTS-1:0][2*NUM_PORTS-1:0]           rsp_mask_q
);

  localparam int unsigned RSP_REQS = 2 * NUM_PORTS;
  localparam int unsigned WAIT_W = 4;

  // Outputs granted to each input
  logic [NUM_PORTS-1:0][3:0] grants_per_input;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      grants_per_input[i] = '0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (out_grant_o[o] && (out_grant_in_o[o] == port_e'(i))) begin
          grants_per_input[i] = grants_per_input[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
    // One grant per input, matching the output side
    a_one_per_input :
    assert property (@(posedge clk) disable iff (!rst_n)
        grants_per_input[i] == (in_grant_o[i] ? 4'd1 : 4'd0))
    else $error("bn_alloc_chk %m: input %0d has %0d output grants", i, grants_per_input[i]);

    a_grant_has_flit :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_grant_o[i] |-> req_valid_i[i][in_grant_vc_o[i]])
    else $error("bn_alloc_chk %m: input %0d granted an empty VC", i);

    // Only a head may start a packet
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      a_body_owns_vc :
      assert property (@(posedge clk) disable iff (!rst_n)
          (req_valid_i[i][v] && !req_head_i[i][v]) |-> active_q[i][v])
      else $error("bn_alloc_chk %m: input %0d VC %0d body flit without an output VC", i, v);

      // An owned output VC is of the input VC's own kind, and a request VC keeps its number
      a_owned_class :
      assert property (@(posedge clk) disable iff (!rst_n)
          active_q[i][v] |-> ((v >= VC_RSP0) ? out_vc_q[i][v][1] : (out_vc_q[i][v] == VC_W'(v))))
      else $error("bn_alloc_chk %m: input %0d VC %0d owns output VC %0d", i, v, out_vc_q[i][v]);
    end
  end

  // Arbiter grants are one-hot or zero, which the AND-OR selects rely on
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_pick
    logic [NUM_PORTS-1:0] write_column;
    logic [NUM_PORTS-1:0] read_column;
    logic [NUM_PORTS-1:0] rsp0_column;
    logic [NUM_PORTS-1:0] rsp1_column;

    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_column
      assign write_column[o] = va_grant_write[o][i];
      assign read_column[o]  = va_grant_read[o][i];
      assign rsp0_column[o]  = va_grant_rsp[o][2*i];
      assign rsp1_column[o]  = va_grant_rsp[o][2*i+1];
    end

    logic       switch_ok;
    logic [2:0] vc_ok;
    logic [3:0] column_ok;

    assign switch_ok    = $onehot0(sa_pick[i]) && $onehot0(sa_out_pick[i]);
    assign vc_ok[0]     = $onehot0(va_grant_write[i]);
    assign vc_ok[1]     = $onehot0(va_grant_read[i]);
    assign vc_ok[2]     = $onehot0(va_grant_rsp[i]);
    assign column_ok[0] = $onehot0(write_column);
    assign column_ok[1] = $onehot0(read_column);
    assign column_ok[2] = $onehot0(rsp0_column);
    assign column_ok[3] = $onehot0(rsp1_column);

    a_switch_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) switch_ok)
    else $error("bn_alloc_chk %m: switch arbiter %0d grants more than one", i);

    a_vc_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) &vc_ok)
    else $error("bn_alloc_chk %m: VC arbiter of output %0d grants more than one", i);

    // One output at most grants each input VC
    a_vc_column_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) &column_ok)
    else $error("bn_alloc_chk %m: input %0d VC granted by more than one output", i);
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    logic [VC_W-1:0] in_vc;
    logic            in_active;

    assign in_vc     = in_grant_vc_o[out_grant_in_o[o]];
    assign in_active = active_q[out_grant_in_o[o]][in_vc];

    // Grant only with credit
    a_grant_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_grant_o[o] |-> out_credit_i[o][out_grant_vc_o[o]])
    else $error("bn_alloc_chk %m: output %0d VC %0d granted without credit", o, out_grant_vc_o[o]);

    // A packet only takes a VC of its own kind
    a_vc_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_grant_o[o] |-> ((in_vc[1] == out_grant_vc_o[o][1])
        && (in_vc[1] || (in_vc == out_grant_vc_o[o]))))
    else $error("bn_alloc_chk %m: input VC %0d sent on output VC %0d", in_vc, out_grant_vc_o[o]);

    // A new packet gets its VC in the same cycle
    a_head_allocated :
    assert property (@(posedge clk) disable iff (!rst_n)
        (out_grant_o[o] && !in_active) |-> out_alloc_o[o][out_grant_vc_o[o]])
    else $error("bn_alloc_chk %m: output %0d VC %0d used without allocation", o, out_grant_vc_o[o]);

    a_grant_route :
    assert property (@(posedge clk) disable iff (!rst_n)
        (out_grant_o[o] && !in_active)
        |-> (req_out_i[out_grant_in_o[o]][in_vc] == port_e'(o)))
    else $error("bn_alloc_chk %m: head sent to output %0d it did not choose", o);

    // Allocate only free VCs with a credit
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      a_alloc_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_alloc_o[o][v] |-> (out_free_i[o][v] && out_credit_i[o][v]))
      else
        $error("bn_alloc_chk %m: output %0d VC %0d allocated while busy or without credit", o, v);
    end
  end

  // Response VC allocation wait
  // Each response VC arbiter advances past its winner in every cycle with a request, so a
  // response VC that keeps asking one output loses at most once to each requester ranked ahead
  // of it. Its run of lost cycles plus its rank therefore stays below the 14 requesters.
  for (genvar r = 0; r < RSP_REQS; r++) begin : g_rsp_wait
    logic [NUM_PORTS-1:0] asks;
    logic [NUM_PORTS-1:0] wins;
    logic [NUM_PORTS-1:0][WAIT_W-1:0] rank;
    logic [WAIT_W-1:0] wait_q;
    logic [PORT_W-1:0] wait_out_q;

    always_comb begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        asks[o] = va_req_rsp[o][r];
        wins[o] = va_grant_rsp[o][r];
        rank[o] = '0;
        for (int a = 0; a < RSP_REQS; a++) begin
          if ((a != r) && ((rsp_mask_q[o][a] && !rsp_mask_q[o][r])
              || ((rsp_mask_q[o][a] == rsp_mask_q[o][r]) && (a < r)))) begin
            rank[o] = rank[o] + 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_q <= '0;
        wait_out_q <= '0;
      end else if ((asks != '0) && (wins == '0)) begin
        if (!asks[wait_out_q] || (wait_q == '0)) begin
          wait_q <= WAIT_W'(1);
        end else if (wait_q != '1) begin
          wait_q <= wait_q + 1'b1;
        end
        wait_out_q <= req_out_i[r/2][2+r%2];
      end else begin
        wait_q <= '0;
      end
    end

    a_rsp_wait_ranked :
    assert property (@(posedge clk) disable iff (!rst_n)
        (wait_q != '0) |-> ((32'(wait_q) + 32'(rank[wait_out_q])) <= RSP_REQS - 1))
    else $error("bn_alloc_chk %m: response requester %0d waited %0d cycles", r, wait_q);

    a_rsp_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q) <= RSP_REQS - 1)
    else $error("bn_alloc_chk %m: response requester %0d waited %0d cycles", r, wait_q);
  end

endmodule

bind bn_alloc bn_alloc_chk u_bn_alloc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid_i(req_valid_i),
    .req_head_i(req_head_i),
    .req_out_i(req_out_i),
    .out_free_i(out_free_i),
    .out_credit_i(out_credit_i | out_credit_new_i),
    .in_grant_o(in_grant_o),
    .in_grant_vc_o(in_grant_vc_o),
    .out_grant_o(out_grant_o),
    .out_grant_in_o(out_grant_in_o),
    .out_grant_vc_o(out_grant_vc_o),
    .out_alloc_o(out_alloc_o),
    .active_q(active_q),
    .out_vc_q(out_vc_q),
    .sa_pick(sa_pick),
    .sa_out_pick(sa_out_pick),
    .va_grant_write(va_grant_write),
    .va_grant_read(va_grant_read),
    .va_grant_rsp(va_grant_rsp),
    .va_req_rsp(va_req_rsp),
    .rsp_mask_q({
      g_va[6].u_rsp.mask_q,
      g_va[5].u_rsp.mask_q,
      g_va[4].u_rsp.mask_q,
      g_va[3].u_rsp.mask_q,
      g_va[2].u_rsp.mask_q,
      g_va[1].u_rsp.mask_q,
      g_va[0].u_rsp.mask_q
    })
);
