// Crossbar and output stage

module bn_xbar_out
  import bn_pkg::*;
  import bn_router_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic  [NUM_PORTS-1:0]                            grant_i,
    input  port_e [NUM_PORTS-1:0]                            grant_in_i,
    input  logic  [NUM_PORTS-1:0][   VC_W-1:0]               grant_vc_i,
    input  logic  [NUM_PORTS-1:0]                            grant_tail_i,
    input  logic  [NUM_PORTS-1:0][NUM_VCS-1:0]               alloc_i,
    input  flit_t [NUM_PORTS-1:0]                            in_flit_i,
    input  logic  [NUM_PORTS-1:0][NUM_VCS-1:0]               credit_i,
    input  logic  [NUM_PORTS-1:0]                            ready_i,
    input  logic  [NUM_PORTS-1:0]                            idle_ports_i,
    output logic  [NUM_PORTS-1:0]                            out_valid_o,
    output logic  [NUM_PORTS-1:0][   VC_W-1:0]               out_vc_o,
    output flit_t [NUM_PORTS-1:0]                            out_flit_o,
    output logic  [NUM_PORTS-1:0]                            ahead_valid_o,
    output logic  [NUM_PORTS-1:0][   VC_W-1:0]               ahead_vc_o,
    output logic  [NUM_PORTS-1:0][NUM_VCS-1:0]               free_o,
    output logic  [NUM_PORTS-1:0][NUM_VCS-1:0]               credit_nz_o,
    output logic  [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] count_o,
    output logic  [NUM_PORTS-1:0]                            drained_o,
    output logic                                             idle_o
);

  // Downstream VC state and credits
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]               busy_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] count_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]               nonzero_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]               closed;

  // Keep the grant decode apart from the VC state
  // The allocation and tail inputs settle late, so they must meet only the last gates of the busy
  // flag rather than a cone that synthesis balances without the input delays.
  (* keep *) logic [NUM_PORTS-1:0][NUM_VCS-1:0]    sent;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]               full_next;
  logic [NUM_PORTS-1:0]                            home_q;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        sent[o][v]   = grant_i[o] && (grant_vc_i[o] == VC_W'(v));
        closed[o][v] = sent[o][v] && grant_tail_i[o];
      end
    end
  end

  // Keep the VC state on the router clock
  // An idle output can be allocated, and a receiver that comes up can return its first credit, in
  // any cycle, and no flop of this unit tells those cycles apart. The state is 20 flops an output.
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_state
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic                busy;
      logic [CREDIT_W-1:0] count;
      logic                nonzero;
      logic                nonzero_next;

      assign busy_q[o][v]    = busy;
      assign count_q[o][v]   = count;
      assign nonzero_q[o][v] = nonzero;

      // Free again once the tail has left, so the next head may follow it
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          busy <= 1'b0;
        end else if (alloc_i[o][v] || closed[o][v]) begin
          busy <= !closed[o][v];
        end
      end

      // A receiver that goes down takes back every credit
      always_ff @(posedge clk) begin
        if (!rst_n || !ready_i[o]) begin
          count <= '0;
        end else if (credit_i[o][v] != sent[o][v]) begin
          count <= credit_i[o][v] ? count + 1'b1 : count - 1'b1;
        end
      end

      // Register the nonzero flag from the next count
      // The allocator reads the flag straight from this flop. The count tests are settled early
      // in the cycle, so the late grant and credit only steer the last mux.
      always_comb begin
        if (sent[o][v]) begin
          nonzero_next = credit_i[o][v] ? (count != '0) : (count > CREDIT_W'(1));
        end else begin
          nonzero_next = credit_i[o][v] || (count != '0);
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n || !ready_i[o]) begin
          nonzero <= 1'b0;
        end else begin
          nonzero <= nonzero_next;
        end
      end

      // Test the next count against the depth
      localparam logic [CREDIT_W-1:0] DEPTH = CREDIT_W'(out_depth(port_e'(o)));
      logic full;

      assign full_next[o][v] = full;

      always_comb begin
        if (credit_i[o][v] == sent[o][v]) begin
          full = (count == DEPTH);
        end else if (credit_i[o][v]) begin
          full = (count == DEPTH - 1'b1);
        end else begin
          full = (count == DEPTH + 1'b1);
        end
      end
    end

    // Register every credit of the output as home
    // The flag equals the compare of the counts in every cycle, so the late session and ready
    // inputs meet only flops on their way to idle_o.
    logic home;

    assign home_q[o] = home;

    always_ff @(posedge clk) begin
      if (!rst_n || !ready_i[o]) begin
        home <= 1'b0;
      end else begin
        home <= (full_next[o] == '1);
      end
    end
  end

  assign credit_nz_o = nonzero_q;

  assign free_o = ~busy_q;
  assign count_o = count_q;

  // S2: crossbar
  logic  [NUM_PORTS-1:0]           s2_valid_q;
  logic  [NUM_PORTS-1:0][VC_W-1:0] s2_vc_q;
  flit_t [NUM_PORTS-1:0]           s2_flit;

  // Output registers
  logic  [NUM_PORTS-1:0]           out_valid_q;
  logic  [NUM_PORTS-1:0]           out_valid_port_q;
  logic  [NUM_PORTS-1:0][VC_W-1:0] out_vc_q;
  flit_t [NUM_PORTS-1:0]           out_flit_q;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    logic s2_clk;
    logic out_clk;
    logic s2_valid;
    port_e s2_in;
    logic [VC_W-1:0] s2_vc;
    logic out_valid;
    logic out_valid_port;
    logic [VC_W-1:0] out_vc;
    flit_t out_flit;

    assign s2_valid_q[o]       = s2_valid;
    assign s2_vc_q[o]          = s2_vc;
    assign s2_flit[o]          = in_flit_i[s2_in];
    assign out_valid_q[o]      = out_valid;
    assign out_valid_port_q[o] = out_valid_port;
    assign out_vc_q[o]         = out_vc;
    assign out_flit_q[o]       = out_flit;

    // Clock the crossbar select while the output holds a credit, and the output register on a flit
    // A grant needs a credit of the output, except that a vertical output may spend one in the
    // cycle it arrives, so a vertical select stays clocked.
    localparam bit VERTICAL = (o == PORT_UP) || (o == PORT_DOWN);

    bn_clk_gate u_s2_cg (
        .clk    (clk),
        .en     (!rst_n || VERTICAL || (nonzero_q[o] != '0) || s2_valid),
        .test_en(1'b0),
        .gclk   (s2_clk)
    );

    bn_clk_gate u_out_cg (
        .clk    (clk),
        .en     (!rst_n || s2_valid || out_valid),
        .test_en(1'b0),
        .gclk   (out_clk)
    );

    always_ff @(posedge s2_clk) begin
      if (!rst_n) begin
        s2_valid <= 1'b0;
      end else begin
        s2_valid <= grant_i[o];
      end
    end

    always_ff @(posedge s2_clk) begin
      if (grant_i[o]) begin
        s2_in <= grant_in_i[o];
        s2_vc <= grant_vc_i[o];
      end
    end

    always_ff @(posedge out_clk) begin
      if (!rst_n) begin
        out_valid <= 1'b0;
      end else begin
        out_valid <= s2_valid;
      end
    end

    // A copy of the valid flop drives the output port alone, so the clock-gate enable and the
    // status terms do not load the port's flop
    (* keep *)
    always_ff @(posedge out_clk) begin
      if (!rst_n) begin
        out_valid_port <= 1'b0;
      end else begin
        out_valid_port <= s2_valid;
      end
    end

    always_ff @(posedge out_clk) begin
      if (s2_valid) begin
        out_vc   <= s2_vc;
        out_flit <= s2_flit[o];
      end
    end
  end

  assign out_valid_o = out_valid_port_q;
  assign out_vc_o    = out_vc_q;
  assign out_flit_o  = out_flit_q;

  // Announce the flit bound for each output register
  // A vertical link claims its FIFO slot from these flops a cycle before the flit arrives.
  assign ahead_valid_o = s2_valid_q;
  assign ahead_vc_o    = s2_vc_q;

  // Nothing allocated or on its way out, per output
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      drained_o[o] = (busy_q[o] == '0) && !s2_valid_q[o] && !out_valid_q[o];
    end
  end

  // Output side idle
  // An output whose receiver is not ready is a mesh edge and never gets its credits. A vertical
  // output with no bond session is left out as well, because after a tier reset its credits come
  // back only with the next session, and that waits for the far router to wake.
  // The terms that settle early are kept apart from the session input, because synthesis balances
  // the whole cone without the input delays and put idle_ports_i four gates from idle_o.
  (* keep *) logic [NUM_PORTS-1:0] owed;
  (* keep *) logic                 quiet;

  assign owed   = ready_i & ~home_q;
  assign quiet  = (s2_valid_q == '0) && (out_valid_q == '0);
  assign idle_o = quiet && ((idle_ports_i & owed) == '0);

endmodule
