// VC and switch allocator

module bn_alloc
  import bn_pkg::*;
#(
    // Inputs whose slot freed by a grant is returned as a credit in the same cycle (the vertical
    // inputs of the tile, also when the unit is laid out alone)
    parameter logic [NUM_PORTS-1:0] FREE_RETURN = NUM_PORTS'((1 << PORT_UP) | (1 << PORT_DOWN))
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] req_valid_i,
    input  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] req_head_i,
    input  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] req_tail_i,
    input  port_e [NUM_PORTS-1:0][NUM_VCS-1:0] req_out_i,
    input  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] out_free_i,
    input  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] out_credit_i,
    input  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] out_credit_new_i,
    output logic  [NUM_PORTS-1:0]              in_grant_o,
    output logic  [NUM_PORTS-1:0][   VC_W-1:0] in_grant_vc_o,
    output logic  [NUM_PORTS-1:0]              out_grant_o,
    output port_e [NUM_PORTS-1:0]              out_grant_in_o,
    output logic  [NUM_PORTS-1:0][   VC_W-1:0] out_grant_vc_o,
    output logic  [NUM_PORTS-1:0]              out_grant_tail_o,
    output logic  [NUM_PORTS-1:0][NUM_VCS-1:0] out_alloc_o,
    input  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] in_owed_i,
    output logic  [NUM_PORTS-1:0][NUM_VCS-1:0] in_credit_o
);

  localparam int unsigned RSP_REQS = 2 * NUM_PORTS;

  // Input VC allocation state
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0]           active_q;
  port_e [NUM_PORTS-1:0][NUM_VCS-1:0]           out_port_q;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0][VC_W-1:0] out_vc_q;

  // Output VCs that are free and hold a credit
  // A credit is either counted by the output stage or arrives in this cycle from flops of the
  // unit that returns it (the vertical links), so both come from flops and meet only here.
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0]           credit;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0]           usable;
  logic  [NUM_PORTS-1:0]                        usable_rsp;

  assign credit = out_credit_i | out_credit_new_i;
  assign usable = out_free_i & credit;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      usable_rsp[o] = usable[o][VC_RSP0] | usable[o][VC_RSP1];
    end
  end

  // Decode the requested and the owned output of every input VC
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] route_onehot;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] bid_onehot;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int o = 0; o < NUM_PORTS; o++) begin
          route_onehot[i][v][o] = req_out_i[i][v] == port_e'(o);
          bid_onehot[i][v][o] = active_q[i][v] ? (out_port_q[i][v] == port_e'(o))
              : route_onehot[i][v][o];
        end
      end
    end
  end

  // Find the outputs that any waiting flit may bid for
  // The requests, routes and ownership all leave flops, so this settles early and enables the
  // arbiter clocks.
  logic [NUM_PORTS-1:0] out_wanted;
  logic [NUM_PORTS-1:0] in_waiting;

  always_comb begin
    out_wanted = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_waiting[i] = req_valid_i[i] != '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        out_wanted = out_wanted | ({NUM_PORTS{req_valid_i[i][v]}} & bid_onehot[i][v]);
      end
    end
  end

  // Bids that can move now
  // A head bids only when its output has a VC of its own kind free with a credit, so a blocked
  // VC never holds the input arbiter away from the other class. The output state arrives late
  // (the vertical outputs last), so it enters through an AND-OR on the decoded route.
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] nonspec;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] spec;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic kind_usable;
        kind_usable = 1'b0;
        for (int o = 0; o < NUM_PORTS; o++) begin
          if (v >= VC_RSP0) begin
            kind_usable = kind_usable || (route_onehot[i][v][o] && usable_rsp[o]);
          end else begin
            kind_usable = kind_usable || (route_onehot[i][v][o] && usable[o][v]);
          end
        end
        nonspec[i][v] = req_valid_i[i][v] && active_q[i][v]
            && credit[out_port_q[i][v]][out_vc_q[i][v]];
        spec[i][v] = req_valid_i[i][v] && !active_q[i][v] && req_head_i[i][v] && kind_usable;
      end
    end
  end

  // Sort VC requests by output and kind
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] va_req_write;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] va_req_read;
  logic [NUM_PORTS-1:0][ RSP_REQS-1:0] va_req_rsp;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        va_req_write[o][i] = spec[i][VC_REQ0] && route_onehot[i][VC_REQ0][o];
        va_req_read[o][i] = spec[i][VC_REQ1] && route_onehot[i][VC_REQ1][o];
        va_req_rsp[o][2*i] = spec[i][VC_RSP0] && route_onehot[i][VC_RSP0][o];
        va_req_rsp[o][2*i+1] = spec[i][VC_RSP1] && route_onehot[i][VC_RSP1][o];
      end
    end
  end

  // VC allocators, one per output and kind
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] va_grant_write;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] va_grant_read;
  logic [NUM_PORTS-1:0][ RSP_REQS-1:0] va_grant_rsp;
  logic [NUM_PORTS-1:0][     VC_W-1:0] va_rsp_vc;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_va
    logic unused_high_write;
    logic unused_high_read;
    logic unused_high_rsp;

    bn_alloc_rr #(
        .N(NUM_PORTS)
    ) u_write (
        .clk       (clk),
        .rst_n     (rst_n),
        .req_high  (va_req_write[o]),
        .req_low   ('0),
        .advance   (1'b1),
        .clock_en  (out_wanted[o]),
        .grant     (va_grant_write[o]),
        .grant_high(unused_high_write)
    );

    bn_alloc_rr #(
        .N(NUM_PORTS)
    ) u_read (
        .clk       (clk),
        .rst_n     (rst_n),
        .req_high  (va_req_read[o]),
        .req_low   ('0),
        .advance   (1'b1),
        .clock_en  (out_wanted[o]),
        .grant     (va_grant_read[o]),
        .grant_high(unused_high_read)
    );

    bn_alloc_rr #(
        .N(RSP_REQS)
    ) u_rsp (
        .clk       (clk),
        .rst_n     (rst_n),
        .req_high  (va_req_rsp[o]),
        .req_low   ('0),
        .advance   (1'b1),
        .clock_en  (out_wanted[o]),
        .grant     (va_grant_rsp[o]),
        .grant_high(unused_high_rsp)
    );

    // Hand out RSP0 first when both are usable
    assign va_rsp_vc[o] = usable[o][VC_RSP0] ? VC_W'(VC_RSP0) : VC_W'(VC_RSP1);

    assign out_alloc_o[o][VC_REQ0] = |va_grant_write[o];
    assign out_alloc_o[o][VC_REQ1] = |va_grant_read[o];
    assign out_alloc_o[o][VC_RSP0] = (|va_grant_rsp[o]) && usable[o][VC_RSP0];
    assign out_alloc_o[o][VC_RSP1] = (|va_grant_rsp[o]) && !usable[o][VC_RSP0];
  end

  // Fold VC grants back onto input VCs
  // Each input VC bids for one output only, so at most one grant of each column is set and the
  // grants combine with AND-OR.
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]           va_win;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][VC_W-1:0] va_vc;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      va_win[i] = '0;
      va_vc[i]  = '0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        va_win[i][VC_REQ0] = va_win[i][VC_REQ0] || va_grant_write[o][i];
        va_win[i][VC_REQ1] = va_win[i][VC_REQ1] || va_grant_read[o][i];
        va_win[i][VC_RSP0] = va_win[i][VC_RSP0] || va_grant_rsp[o][2*i];
        va_win[i][VC_RSP1] = va_win[i][VC_RSP1] || va_grant_rsp[o][2*i+1];
        va_vc[i][VC_REQ1]  = va_vc[i][VC_REQ1] | ({VC_W{va_grant_read[o][i]}} & VC_REQ1);
        va_vc[i][VC_RSP0]  = va_vc[i][VC_RSP0] | ({VC_W{va_grant_rsp[o][2*i]}} & va_rsp_vc[o]);
        va_vc[i][VC_RSP1]  = va_vc[i][VC_RSP1] | ({VC_W{va_grant_rsp[o][2*i+1]}} & va_rsp_vc[o]);
      end
    end
  end

  // Switch allocation, input stage
  // Every arbiter grant is one-hot or zero, so the winner's fields are picked with AND-OR
  // rather than a priority chain, and no index is decoded after the arbiters.
  logic [NUM_PORTS-1:0][  NUM_VCS-1:0] sa_pick;
  logic [NUM_PORTS-1:0]                sa_nonspec;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] sa_port;
  logic [NUM_PORTS-1:0]                sa_in_won;
  logic [NUM_PORTS-1:0]                sa_va_ok;
  logic [NUM_PORTS-1:0][     VC_W-1:0] sa_vc;
  logic [NUM_PORTS-1:0][     VC_W-1:0] sa_out_vc;
  logic [NUM_PORTS-1:0]                sa_tail;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_sa_in
    bn_alloc_rr #(
        .N(NUM_VCS)
    ) u_rr (
        .clk       (clk),
        .rst_n     (rst_n),
        .req_high  (nonspec[i]),
        .req_low   (spec[i]),
        .advance   (sa_in_won[i]),
        .clock_en  (in_waiting[i]),
        .grant     (sa_pick[i]),
        .grant_high(sa_nonspec[i])
    );
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      sa_port[i]   = '0;
      sa_va_ok[i]  = 1'b0;
      sa_vc[i]     = '0;
      sa_out_vc[i] = '0;
      sa_tail[i]   = 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        sa_port[i] = sa_port[i] | ({NUM_PORTS{sa_pick[i][v]}} & bid_onehot[i][v]);
        sa_va_ok[i] = sa_va_ok[i] || (sa_pick[i][v] && va_win[i][v]);
        sa_vc[i] = sa_vc[i] | ({VC_W{sa_pick[i][v]}} & VC_W'(v));
        sa_out_vc[i] = sa_out_vc[i]
            | ({VC_W{sa_pick[i][v]}} & (active_q[i][v] ? out_vc_q[i][v] : va_vc[i][v]));
        sa_tail[i] = sa_tail[i] || (sa_pick[i][v] && req_tail_i[i][v]);
      end
    end
  end

  // Switch allocation, output stage
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] sa_req_high;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] sa_req_low;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] sa_out_pick;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        sa_req_high[o][i] = sa_nonspec[i] && sa_port[i][o];
        sa_req_low[o][i]  = !sa_nonspec[i] && sa_port[i][o];
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_sa_out
    logic unused_high;

    bn_alloc_rr #(
        .N(NUM_PORTS)
    ) u_rr (
        .clk       (clk),
        .rst_n     (rst_n),
        .req_high  (sa_req_high[o]),
        .req_low   (sa_req_low[o]),
        .advance   (1'b1),
        .clock_en  (out_wanted[o]),
        .grant     (sa_out_pick[o]),
        .grant_high(unused_high)
    );
  end

  // Combine switch and VC results
  // A speculative switch grant whose VC request lost leaves the output idle for the cycle.
  logic [NUM_PORTS-1:0] moved_in;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      sa_in_won[i] = 1'b0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        sa_in_won[i] = sa_in_won[i] | sa_out_pick[o][i];
      end
      moved_in[i] = sa_in_won[i] && (sa_nonspec[i] || sa_va_ok[i]);
      in_grant_o[i] = moved_in[i];
      in_grant_vc_o[i] = sa_vc[i];
    end
  end

  // Return the credits of the inputs that free their slot at once
  // Such an input (a vertical one) drives only its registered owed flags, and the slot that this
  // cycle's grant frees is added here, so the credit leaves this unit toward the vertical link's
  // gray count and no logic of another unit lies between. The owed flags read set in reset, and
  // the credit is left ungated then, because the isolation clamp holds it and the link's count of
  // these slots is held in reset with the router domain.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (FREE_RETURN[i]) begin
          in_credit_o[i][v] = in_owed_i[i][v] || (moved_in[i] && (sa_vc[i] == VC_W'(v)));
        end else begin
          in_credit_o[i][v] = in_owed_i[i][v];
        end
      end
    end
  end

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      logic [PORT_W-1:0] in_index;
      in_index = PORT_LOCAL;
      out_grant_o[o] = 1'b0;
      out_grant_vc_o[o] = '0;
      out_grant_tail_o[o] = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        out_grant_o[o] = out_grant_o[o] || (sa_out_pick[o][i] && (sa_nonspec[i] || sa_va_ok[i]));
        in_index = in_index | ({PORT_W{sa_out_pick[o][i]}} & PORT_W'(i));
        out_grant_vc_o[o] = out_grant_vc_o[o] | ({VC_W{sa_out_pick[o][i]}} & sa_out_vc[i]);
        out_grant_tail_o[o] = out_grant_tail_o[o] || (sa_out_pick[o][i] && sa_tail[i]);
      end
      out_grant_in_o[o] = port_e'(in_index);
    end
  end

  // Track input VC ownership
  // A VC grant holds even when its switch bid failed, so the head bids without speculation next.
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_own
    logic                          own_clk;
    logic  [NUM_VCS-1:0]           active;
    port_e [NUM_VCS-1:0]           out_port;
    logic  [NUM_VCS-1:0][VC_W-1:0] out_vc;

    assign active_q[i]   = active;
    assign out_port_q[i] = out_port;
    assign out_vc_q[i]   = out_vc;

    // Clock an input's ownership while it holds a request
    // A VC win or a moved flit needs a request, and the requests leave flops of the input
    // buffer, so the enable settles early rather than after both arbiter stages.
    bn_clk_gate u_cg (
        .clk    (clk),
        .en     (!rst_n || in_waiting[i]),
        .test_en(1'b0),
        .gclk   (own_clk)
    );

    always_ff @(posedge own_clk) begin
      if (!rst_n) begin
        active <= '0;
      end else begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (moved_in[i] && (sa_vc[i] == VC_W'(v)) && req_tail_i[i][v]) begin
            active[v] <= 1'b0;
          end else if (va_win[i][v]) begin
            active[v] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge own_clk) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (va_win[i][v]) begin
          out_port[v] <= req_out_i[i][v];
          out_vc[v]   <= va_vc[i][v];
        end
      end
    end
  end

endmodule
