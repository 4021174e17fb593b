// Formal harness around the output stage

module bn_fv_xbar_out
  import bn_pkg::*;
  import bn_router_pkg::*;
#(
    // Let a credit on Up or Down be spent in the cycle it arrives, as the router's allocator does
    parameter bit VERT_CREDIT_UNREG = 1'b1
);

  localparam int unsigned LEDGER_W = 6;

  // Generate the clock and a reset of two cycles
  logic clk;
  logic [1:0] reset_count;
  logic rst_n;

  initial reset_count = '0;

  bn_fv_clock u_clock (.clk(clk));

  always_ff @(posedge clk) begin
    if (reset_count != 2'd2) reset_count <= reset_count + 1;
  end

  assign rst_n = (reset_count == 2'd2);

  // Draw the allocator's and receivers' outputs, held for a whole cycle
  logic [63:0] free_grant;
  logic [63:0] free_alloc;
  logic [63:0] free_flit;
  logic [63:0] free_live;

  bn_fv_anyseq u_free_grant (.value(free_grant));
  bn_fv_anyseq u_free_alloc (.value(free_alloc));
  bn_fv_anyseq u_free_flit (.value(free_flit));
  bn_fv_anyconst u_free_live (.value(free_live));

  logic  [NUM_PORTS-1:0]              grant;
  port_e [NUM_PORTS-1:0]              grant_in;
  logic  [NUM_PORTS-1:0][   VC_W-1:0] grant_vc;
  logic  [NUM_PORTS-1:0]              grant_head;
  logic  [NUM_PORTS-1:0]              grant_tail;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] alloc;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] credit;
  logic  [NUM_PORTS-1:0][        1:0] in_mark;
  flit_t [NUM_PORTS-1:0]              in_flit;
  logic  [NUM_PORTS-1:0]              live;
  logic  [NUM_PORTS-1:0]              ready;

  always_ff @(posedge clk) begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      grant[o]      <= free_grant[9*o];
      grant_in[o]   <= port_e'(free_grant[9*o+1+:PORT_W]);
      grant_vc[o]   <= free_grant[9*o+4+:VC_W];
      grant_head[o] <= free_grant[9*o+6];
      grant_tail[o] <= free_grant[9*o+7];
      alloc[o]      <= free_alloc[8*o+:NUM_VCS];
      credit[o]     <= free_alloc[8*o+4+:NUM_VCS];
      in_mark[o]    <= free_flit[2*o+:2];
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_flit[i]      = '0;
      in_flit[i].head = in_mark[i][1];
      in_flit[i].tail = in_mark[i][0];
    end
  end

  // Give some outputs a receiver and leave the rest as mesh edges
  assign live  = free_live[NUM_PORTS-1:0];
  assign ready = {NUM_PORTS{rst_n}} & live;

  // Output stage under proof
  logic  [NUM_PORTS-1:0]                            out_valid;
  logic  [NUM_PORTS-1:0][   VC_W-1:0]               out_vc;
  flit_t [NUM_PORTS-1:0]                            out_flit;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0]               free;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0]               credit_nz;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] count;

  bn_xbar_out u_xbar_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .grant_i     (grant),
      .grant_in_i  (grant_in),
      .grant_vc_i  (grant_vc),
      .grant_tail_i(grant_tail),
      .alloc_i     (alloc),
      .in_flit_i   (in_flit),
      .credit_i    (credit),
      .ready_i     (ready),
      .idle_ports_i('1),
      .out_valid_o (out_valid),
      .out_vc_o    (out_vc),
      .out_flit_o  (out_flit),
      .free_o      (free),
      .credit_nz_o (credit_nz),
      .count_o     (count),
      .drained_o   (),
      .idle_o      ()
  );

  // Follow each output VC as the allocator sees it
  // A VC is fresh from its allocation until its head is granted, and open from the head until
  // the tail is granted.
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] sent;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] fresh_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] open_q;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        sent[o][v] = grant[o] && grant_vc[o] == VC_W'(v);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q <= '0;
      open_q  <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (sent[o][v]) begin
            fresh_q[o][v] <= 1'b0;
            open_q[o][v]  <= !grant_tail[o];
          end else if (alloc[o][v]) begin
            fresh_q[o][v] <= 1'b1;
          end
        end
      end
    end
  end

  // Follow the flit granted in S1 into S2
  logic  [NUM_PORTS-1:0]           s2_valid_q;
  port_e [NUM_PORTS-1:0]           s2_in_q;
  logic  [NUM_PORTS-1:0][VC_W-1:0] s2_vc_q;
  logic  [NUM_PORTS-1:0]           s2_head_q;
  logic  [NUM_PORTS-1:0]           s2_tail_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= '0;
    end else begin
      s2_valid_q <= grant;
    end
    s2_in_q   <= grant_in;
    s2_vc_q   <= grant_vc;
    s2_head_q <= grant_head;
    s2_tail_q <= grant_tail;
  end

  // Keep each link's credits and open packets as the receiver sees them
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][LEDGER_W-1:0] ledger_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]               link_open_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]               on_link;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        on_link[o][v] = out_valid[o] && out_vc[o] == VC_W'(v);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ledger_q    <= '0;
      link_open_q <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          ledger_q[o][v] <= ledger_q[o][v] + LEDGER_W'(credit[o][v]) - LEDGER_W'(on_link[o][v]);
          if (on_link[o][v]) link_open_q[o][v] <= !out_flit[o].tail;
        end
      end
    end
  end

  // Assume the allocator's contract, the input stage's read and the receivers' credits
  always_comb begin
    if (!rst_n) begin
      reset_quiet : assume (grant == '0 && alloc == '0 && credit == '0);
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_contract
    localparam int unsigned DEPTH = out_depth(port_e'(o));
    localparam bit BYPASS = VERT_CREDIT_UNREG && (o == PORT_UP || o == PORT_DOWN);

    logic [NUM_VCS-1:0] usable_credit;

    assign usable_credit = credit_nz[o] | (BYPASS ? credit[o] : '0);

    always_comb begin
      if (rst_n) begin
        alloc_free : assume ((alloc[o] & ~(free[o] & usable_credit)) == '0);
        grant_input : assume (!grant[o] || grant_in[o] < NUM_PORTS);
        grant_credit : assume (!grant[o] || usable_credit[grant_vc[o]]);
        grant_owned :
        assume (!grant[o] || fresh_q[o][grant_vc[o]] || open_q[o][grant_vc[o]]
                              || alloc[o][grant_vc[o]]);
        grant_whole : assume (!grant[o] || grant_head[o] == !open_q[o][grant_vc[o]]);
        read_matches :
        assume (!s2_valid_q[o] || (in_flit[s2_in_q[o]].head == s2_head_q[o]
                               && in_flit[s2_in_q[o]].tail == s2_tail_q[o]));
      end
    end

    for (genvar p = o + 1; p < NUM_PORTS; p++) begin : g_pair
      always_comb begin
        if (rst_n) begin
          grant_one_input : assume (!grant[o] || !grant[p] || grant_in[o] != grant_in[p]);
        end
      end
    end

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      always_comb begin
        if (rst_n) begin
          credit_held :
          assume (!credit[o][v] || (live[o] && $signed(
              ledger_q[o][v]
          ) < $signed(
              LEDGER_W'(DEPTH)
          )));
        end
      end
    end
  end

  // Prove the credit, ownership and packet rules, with the invariants that carry them
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_check
    localparam int unsigned DEPTH = out_depth(port_e'(o));

    logic s2_dut_valid;
    logic [VC_W-1:0] s2_dut_vc;
    port_e s2_dut_in;
    logic reg_valid;
    logic [VC_W-1:0] reg_vc;
    flit_t reg_flit;

    assign s2_dut_valid = u_xbar_out.s2_valid_q[o];
    assign s2_dut_vc = u_xbar_out.s2_vc_q[o];
    assign s2_dut_in = u_xbar_out.g_out[o].s2_in;
    assign reg_valid = u_xbar_out.out_valid_q[o];
    assign reg_vc = u_xbar_out.out_vc_q[o];
    assign reg_flit = u_xbar_out.out_flit_q[o];

    always_comb begin
      if (rst_n) begin
        s2_tracks : assert (s2_dut_valid == s2_valid_q[o]);
        s2_select : assert (!s2_valid_q[o] || (s2_dut_in == s2_in_q[o] && s2_dut_vc == s2_vc_q[o]));
      end
    end

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic in_s2;
      logic in_reg;
      logic open_after_reg;
      logic open_after_s2;
      int unsigned held;

      assign in_s2 = s2_valid_q[o] && s2_vc_q[o] == VC_W'(v);
      assign in_reg = reg_valid && reg_vc == VC_W'(v);
      assign open_after_reg = in_reg ? !reg_flit.tail : link_open_q[o][v];
      assign open_after_s2 = in_s2 ? !s2_tail_q[o] : open_after_reg;
      assign held = count[o][v] + in_s2 + in_reg;

      always_comb begin
        if (rst_n) begin
          credit_bound : assert (count[o][v] <= DEPTH);
          nonzero_flag : assert (credit_nz[o][v] == (count[o][v] != '0));
          credit_spend :
          assert (!on_link[o][v] || $signed(ledger_q[o][v]) + $signed({5'b0, credit[o][v]}) > 0);
          packet_head : assert (!on_link[o][v] || link_open_q[o][v] || out_flit[o].head);
          packet_body : assert (!on_link[o][v] || !link_open_q[o][v] || !out_flit[o].head);
          vc_owned : assert (free[o][v] == !(fresh_q[o][v] || open_q[o][v]));
          owner_single : assert (!(fresh_q[o][v] && open_q[o][v]));
          credit_held_out : assert (held == ledger_q[o][v]);
          edge_quiet : assert (live[o] || (held == 0 && !link_open_q[o][v]));
          open_follows : assert (open_q[o][v] == open_after_s2);
          reg_whole : assert (!in_reg || reg_flit.head == !link_open_q[o][v]);
          s2_whole : assert (!in_s2 || s2_head_q[o] == !open_after_reg);
        end
      end
    end
  end

  // Show a packet crossing an output
  always_comb begin
    if (rst_n) begin
      tail_leaves :
      cover (out_valid[PORT_EAST] && out_flit[PORT_EAST].tail && !out_flit[PORT_EAST].head);
      vertical_tail_leaves :
      cover (out_valid[PORT_UP] && out_flit[PORT_UP].tail && !out_flit[PORT_UP].head);
    end
  end

endmodule
