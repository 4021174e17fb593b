// Vertical link testbench

module tb_vlink;
  import bn_pkg::*;
  import bn_dv_pkg::*;

  localparam int unsigned PERIOD = 2500;
  localparam int unsigned RST_LEAD = 8;
  localparam int unsigned HOP_LIMIT = 5;
  localparam int unsigned LOOP_LIMIT = 8;
  localparam int unsigned EDGE_HISTORY = 64;
  localparam int unsigned CLOSE_LIMIT = 64;
  localparam int unsigned ID_LSB = 0;
  localparam int unsigned PKT_LSB = 32;
  localparam int unsigned IDX_LSB = 64;

  // Expected flit or cost message, logged when the sender presents it
  typedef struct {
    flit_t       flit;
    int unsigned id;
    int unsigned packet;
    int unsigned index;
    int unsigned gen;
    bit          link_ok;
    longint      sent_at;
  } sent_flit_t;

  typedef struct {
    logic [13:0] seq;
    int unsigned gen;
    bit          link_ok;
  } sent_cost_t;

  // Run settings
  string test_name;
  int unsigned seed;
  int unsigned phase;
  int unsigned drift_every;
  int signed drift_step;
  int unsigned traffic_cycles;
  int unsigned load_pct;
  int unsigned drain_pct;
  int unsigned cost_pct;
  int unsigned reset_count[2];
  int unsigned reset_together;
  int unsigned loop_mode;
  int unsigned credit_early;
  int unsigned credit_bypass;
  int unsigned advert_delay;
  int unsigned slow_vc0;
  int unsigned max_cycles;
  int unsigned skew_alive;
  int unsigned skew_ptr;
  int unsigned skew_data;
  int unsigned forward_poison;
  int unsigned reset_hold;
  int unsigned reset_again;
  int unsigned long_vc0;
  int unsigned send_every;
  int unsigned need_down_heads;
  bit settings_ready;

  initial begin
    settings_ready = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "vlink";
    seed = plusarg_uint("seed", 1);
    phase = plusarg_uint("phase", 0) % PERIOD;
    drift_every = plusarg_uint("drift_every", 0);
    drift_step = (plusarg_uint("drift_back", 0) != 0) ? -1 : 1;
    traffic_cycles = plusarg_uint("cycles", 6000);
    load_pct = plusarg_uint("load", 30);
    drain_pct = plusarg_uint("drain", 70);
    cost_pct = plusarg_uint("cost", 10);
    reset_count[0] = plusarg_uint("resets0", 0);
    reset_count[1] = plusarg_uint("resets1", 0);
    reset_together = plusarg_uint("together", 0);
    loop_mode = plusarg_uint("loop", 0);
    credit_early = plusarg_uint("credit_early", 1);
    credit_bypass = plusarg_uint("credit_bypass", 1);
    advert_delay = plusarg_uint("advert_delay", 0);
    slow_vc0 = plusarg_uint("slow_vc0", 0);
    max_cycles = plusarg_uint("max_cycles", 200000);
    skew_alive = plusarg_uint("skew_alive", 0);
    skew_ptr = plusarg_uint("skew_ptr", 0);
    skew_data = plusarg_uint("skew_data", 0);
    forward_poison = plusarg_uint("forward_poison", 0);
    reset_hold = plusarg_uint("reset_hold", 0);
    reset_again = plusarg_uint("reset_again", 0);
    long_vc0 = plusarg_uint("long_vc0", 0);
    send_every = plusarg_uint("send_every", 1);
    need_down_heads = plusarg_uint("need_down_heads", 0);
    settings_ready = 1'b1;
  end

  // Stop on the first failure
  bit failed;

  function automatic void fail(string reason);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED %s: %s", test_name, reason);
      $fatal(1, "%s", reason);
    end
  endfunction

  // Clocks: side 0 fixed, side 1 offset by the phase and optionally drifting
  logic [1:0] clk;
  longint edge_time[2][$];
  longint cycle_count[2];

  initial begin
    clk[0] = 1'b0;
    wait (settings_ready);
    #(PERIOD);
    forever begin
      clk[0] = 1'b1;
      #(PERIOD / 2);
      clk[0] = 1'b0;
      #(PERIOD - PERIOD / 2);
    end
  end

  initial begin
    int unsigned low;
    longint edges;
    clk[1] = 1'b0;
    edges  = 0;
    wait (settings_ready);
    #(PERIOD);
    if (phase != 0) #(phase);
    forever begin
      clk[1] = 1'b1;
      edges++;
      #(PERIOD / 2);
      clk[1] = 1'b0;
      low = PERIOD - PERIOD / 2;
      if (drift_every != 0 && edges % drift_every == 0) low = 32'(int'(low) + drift_step);
      #(low);
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_edges
    // Record edge times for latency in far-clock cycles
    always @(posedge clk[s]) begin
      edge_time[s].push_back($time);
      if (edge_time[s].size() > EDGE_HISTORY) void'(edge_time[s].pop_front());
      cycle_count[s]++;
    end
  end

  // Count far-clock edges in (from, to]
  // The edge at `to` is counted whether or not its record is in yet
  function automatic int unsigned edges_between(int side, longint from, longint to);
    int unsigned count = 1;
    foreach (edge_time[side][i]) begin
      if (edge_time[side][i] > from && edge_time[side][i] < to) count++;
    end
    return count;
  endfunction

  // Resets: rst_link_n first, the core reset RST_LEAD cycles later, both released together
  logic [1:0] rst_link_n;
  logic [1:0] rst_n;
  bit [1:0] reset_request;
  bit [1:0] reset_busy;
  int unsigned reset_gen;
  int unsigned resets_done[2];

  for (genvar s = 0; s < 2; s++) begin : g_reset
    initial begin
      bn_rand rng;
      rst_link_n[s] = 1'b0;
      rst_n[s] = 1'b0;
      reset_busy[s] = 1'b1;
      wait (settings_ready);
      rng = new(seed * 7 + s);
      repeat (12 + s * 3) @(posedge clk[s]);
      rst_link_n[s] <= 1'b1;
      rst_n[s]      <= 1'b1;
      reset_busy[s] = 1'b0;
      forever begin
        @(posedge clk[s]);
        if (reset_request[s]) begin
          int unsigned hold;
          reset_busy[s] = 1'b1;
          reset_gen <= reset_gen + 1;
          resets_done[s]++;
          $display("[%0t] side %0d reset %0d starts", $time, s, resets_done[s]);
          rst_link_n[s] <= 1'b0;
          repeat (RST_LEAD) @(posedge clk[s]);
          rst_n[s] <= 1'b0;
          hold = RST_LEAD + rng.range(0, 12);
          if (reset_hold != 0) hold = reset_hold;
          repeat (hold) @(posedge clk[s]);
          rst_link_n[s] <= 1'b1;
          rst_n[s] <= 1'b1;

          // Start a second reset a fixed time after the first began
          if (reset_again > RST_LEAD + hold) begin
            repeat (reset_again - RST_LEAD - hold) @(posedge clk[s]);
            reset_gen <= reset_gen + 1;
            $display("[%0t] side %0d reset %0d repeats", $time, s, resets_done[s]);
            rst_link_n[s] <= 1'b0;
            repeat (RST_LEAD) @(posedge clk[s]);
            rst_n[s] <= 1'b0;
            repeat (hold) @(posedge clk[s]);
            rst_link_n[s] <= 1'b1;
            rst_n[s] <= 1'b1;
          end
          reset_request[s] = 1'b0;
          reset_busy[s] = 1'b0;
          $display("[%0t] side %0d reset %0d ends", $time, s, resets_done[s]);
        end
      end
    end
  end

  // Links: from_router[s] is side s's router output, to_router[s] its input
  bn_link_if from_router[2] ();
  bn_link_if to_router[2] ();
  bond_fwd_t fwd[2];
  bond_bwd_t bwd[2];
  bond_fwd_t fwd_far[2];
  bond_bwd_t bwd_far[2];

  // Bond channel: alive, the odd write pointer and credit bits and the entry can each arrive
  // late, which stands in for a synchronizer that resolves a cycle late and for wire skew. The
  // read pointer is not delayed, because it also selects the entry and the path from the read
  // pointer through the far FIFO and back is a single-cycle path of the reading clock.
  for (genvar s = 0; s < 2; s++) begin : g_bond
    initial begin
      #1;
      fwd_far[s] = fwd[s];
      bwd_far[s] = bwd[s];
    end
    always @(bwd[s].rptr_gray) bwd_far[s].rptr_gray = bwd[s].rptr_gray;
    always @(fwd[s].alive) fwd_far[s].alive <= #(skew_alive) fwd[s].alive;
    always @(bwd[s].alive) bwd_far[s].alive <= #(skew_alive) bwd[s].alive;
    always @(fwd[s].wake) fwd_far[s].wake <= fwd[s].wake;
    always @(fwd[s].sleep) fwd_far[s].sleep <= fwd[s].sleep;
    always @(bwd[s].hold) bwd_far[s].hold <= bwd[s].hold;
    always @(fwd[s].entry) fwd_far[s].entry <= #(skew_data) fwd[s].entry;
    for (genvar b = 0; b < VLINK_PTR_W; b++) begin : g_ptr
      always @(fwd[s].wptr_gray[b]) begin
        fwd_far[s].wptr_gray[b] <= #((b % 2 == 1) ? skew_ptr : 0) fwd[s].wptr_gray[b];
      end
    end
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_credit
      for (genvar b = 0; b < CREDIT_W; b++) begin : g_bit
        always @(bwd[s].credit_gray[v][b]) begin
          bwd_far[s].credit_gray[v][b] <= #((b % 2 == 1) ? skew_ptr : 0) bwd[s].credit_gray[v][b];
        end
      end
    end
  end
  logic [1:0] ahead_valid;
  logic [VC_W-1:0] ahead_vc[2];
  logic [1:0] link_up;
  logic [1:0] link_edge;
  logic [1:0] link_idle;

  bn_vlink u_vlink_low (
      .clk           (clk[0]),
      .rst_n         (rst_n[0]),
      .rst_link_n    (rst_link_n[0]),
      .router_run_i  (1'b1),
      .router_on_i   (1'b1),
      .router_rst_n_next_i(1'b1),
      .router_drained_i(1'b1),
      .sleep_i       (1'b0),
      .far_sleep_o   (),
      .far_hold_o    (),
      .from_router   (from_router[0]),
      .ahead_valid_i (ahead_valid[0]),
      .ahead_vc_i    (ahead_vc[0]),
      .to_router     (to_router[0]),
      .fwd_o         (fwd[0]),
      .bwd_i         (bwd_far[1]),
      .fwd_i         (fwd_far[1]),
      .bwd_o         (bwd[0]),
      .link_up_o     (link_up[0]),
      .edge_o        (link_edge[0]),
      .idle_o        (link_idle[0])
  );

  bn_vlink u_vlink_high (
      .clk           (clk[1]),
      .rst_n         (rst_n[1]),
      .rst_link_n    (rst_link_n[1]),
      .router_run_i  (1'b1),
      .router_on_i   (1'b1),
      .router_rst_n_next_i(1'b1),
      .router_drained_i(1'b1),
      .sleep_i       (1'b0),
      .far_sleep_o   (),
      .far_hold_o    (),
      .from_router   (from_router[1]),
      .ahead_valid_i (ahead_valid[1]),
      .ahead_vc_i    (ahead_vc[1]),
      .to_router     (to_router[1]),
      .fwd_o         (fwd[1]),
      .bwd_i         (bwd_far[0]),
      .fwd_i         (fwd_far[0]),
      .bwd_o         (bwd[1]),
      .link_up_o     (link_up[1]),
      .edge_o        (link_edge[1]),
      .idle_o        (link_idle[1])
  );

  // A third link faces the stack end with its bond tied to zero
  bn_link_if edge_from_router ();
  bn_link_if edge_to_router ();
  logic edge_up;
  logic edge_seen;
  logic edge_idle;
  int unsigned edge_credits[NUM_VCS];

  bn_vlink u_vlink_edge (
      .clk           (clk[0]),
      .rst_n         (rst_n[0]),
      .rst_link_n    (rst_link_n[0]),
      .router_run_i  (1'b1),
      .router_on_i   (1'b1),
      .router_rst_n_next_i(1'b1),
      .router_drained_i(1'b1),
      .sleep_i       (1'b0),
      .far_sleep_o   (),
      .far_hold_o    (),
      .from_router   (edge_from_router),
      .ahead_valid_i (1'b0),
      .ahead_vc_i    ('0),
      .to_router     (edge_to_router),
      .fwd_o         (),
      .bwd_i         ('0),
      .fwd_i         ('0),
      .bwd_o         (),
      .link_up_o     (edge_up),
      .edge_o        (edge_seen),
      .idle_o        (edge_idle)
  );

  assign edge_from_router.valid = 1'b0;
  assign edge_from_router.vc = '0;
  assign edge_from_router.flit = '0;
  assign edge_from_router.cost = '0;
  assign edge_from_router.wake = 1'b0;
  assign edge_from_router.alive = 1'b1;
  assign edge_from_router.sleep = 1'b0;
  assign edge_to_router.credit = '0;
  assign edge_to_router.ready = 1'b1;
  assign edge_to_router.hold = 1'b0;

  // Check the edge link never comes up and counts its virtual credits
  always @(posedge clk[0]) begin
    if (!rst_n[0]) begin
      foreach (edge_credits[v]) edge_credits[v] = 0;
    end else begin
      if (edge_up) fail("link with a tied-off bond came up");
      if (edge_to_router.valid) fail("link with a tied-off bond wrote the router input");
      foreach (edge_credits[v]) edge_credits[v] += edge_from_router.credit[v];
    end
  end

  // Scoreboard, indexed by the sending side
  sent_flit_t expect_flit[2][NUM_VCS][$];
  sent_cost_t expect_cost[2][$];
  int unsigned max_hop;
  int unsigned max_loop;
  int unsigned loop_cycles;
  int unsigned loop_flits;
  longint far_window[2];
  int unsigned flits_checked;
  int unsigned costs_checked;
  int unsigned poisoned;
  int unsigned flits_lost;
  int unsigned late_closures;
  int unsigned down_heads;
  int unsigned forwarded_poison;
  bit traffic_on;
  bit measure_on;

  function automatic bit may_lose(bit link_ok, int unsigned gen);
    return !link_ok || (gen != reset_gen);
  endfunction

  // Model routers
  int unsigned tx_credit[2][NUM_VCS];
  int unsigned tx_open[2];
  int unsigned rx_buffered[2];
  bit [NUM_VCS-1:0] rx_open[2];

  for (genvar s = 0; s < 2; s++) begin : g_router
    localparam int unsigned FAR = 1 - s;

    bn_rand rng;
    int unsigned packet_left[NUM_VCS];
    int unsigned packet_len[NUM_VCS];
    int unsigned packet_num[NUM_VCS];
    int unsigned packet_index[NUM_VCS];
    int unsigned packet_gen[NUM_VCS];
    bit packet_ok[NUM_VCS];
    int unsigned next_id;
    int unsigned cost_seq;
    int unsigned credits_skipped[NUM_VCS];
    longint loop_sent[NUM_VCS][$];

    // Sender stage 2, and the output register that a router puts in front of the link
    logic sel_valid;
    logic [VC_W-1:0] sel_vc;
    flit_t sel_flit;
    logic s2_valid;
    logic [VC_W-1:0] s2_vc;
    flit_t s2_flit;
    cost_msg_t s2_cost;

    assign ahead_valid[s] = sel_valid;
    assign ahead_vc[s] = sel_vc;
    assign from_router[s].valid = s2_valid;
    assign from_router[s].vc = s2_vc;
    assign from_router[s].flit = s2_flit;
    assign from_router[s].cost = s2_cost;
    assign from_router[s].wake = 1'b0;
    assign from_router[s].alive = rst_n[s];
    assign from_router[s].sleep = 1'b0;

    // Receiver buffers and credit return
    flit_t rx_buffer[NUM_VCS][$];
    longint rx_arrival[NUM_VCS][$];
    int unsigned unadvertised[NUM_VCS];
    logic [NUM_VCS-1:0] credit_q;
    int unsigned open_packet[NUM_VCS];
    int unsigned open_index[NUM_VCS];
    bit was_up;
    bit [NUM_VCS-1:0] late_open;
    int unsigned late_wait[NUM_VCS];
    int unsigned advert_wait;

    assign to_router[s].credit = credit_q;
    assign to_router[s].ready  = rst_n[s];
    assign to_router[s].hold   = 1'b0;

    initial begin
      wait (settings_ready);
      rng = new(seed * 1000 + s);
    end

    // Pick a packet length the way the network would for this VC
    function automatic int unsigned pick_length(int unsigned vc);
      if (loop_mode != 0 || long_vc0 != 0) return 9;
      case (vc)
        VC_REQ0: return rng.range(2, 9);
        VC_REQ1: return 1;
        default: return rng.percent(50) ? 1 : rng.range(2, 9);
      endcase
    endfunction

    // Build a flit that carries its own identity
    function automatic flit_t make_flit(int unsigned vc);
      flit_t flit;
      for (int i = 0; i < FLIT_DATA_W / 32; i++) flit.payload[i*32+:32] = rng.next();
      flit.side = rng.next();
      flit.payload[ID_LSB+:32] = next_id;
      flit.payload[PKT_LSB+:32] = packet_num[vc];
      flit.payload[IDX_LSB+:32] = packet_index[vc];
      flit.head = (packet_index[vc] == 0);
      flit.tail = (packet_left[vc] == 1);
      flit.poison = 1'b0;

      // Now and then end a packet with a poisoned tail forwarded from an earlier hop
      if (forward_poison != 0 && flit.tail && !flit.head && rng.percent(forward_poison)) begin
        flit.payload = '0;
        flit.side = '0;
        flit.payload[ID_LSB+:32] = next_id;
        flit.payload[PKT_LSB+:32] = packet_num[vc];
        flit.payload[IDX_LSB+:32] = packet_index[vc];
        flit.poison = 1'b1;
      end
      return flit;
    endfunction

    // Count the credits on the link and measure how long each took to come back
    function automatic void take_credits(int unsigned reuse_delay);
      foreach (tx_credit[s][v]) begin
        if (from_router[s].credit[v]) begin
          tx_credit[s][v]++;
          if (tx_credit[s][v] > DEPTH_VERT) fail($sformatf("side %0d holds too many credits", s));
          if (loop_mode != 0) begin
            if (credits_skipped[v] < DEPTH_VERT) begin
              credits_skipped[v]++;
            end else if (loop_sent[v].size() != 0) begin
              int unsigned loop;
              loop = int'(cycle_count[s] - loop_sent[v].pop_front()) + reuse_delay;
              if (measure_on && loop > max_loop) max_loop = loop;
            end
          end
        end
      end
    endfunction

    // Sender: log what was presented, then allocate with the credits of the last cycle
    always @(posedge clk[s]) begin
      if (!rst_n[s]) begin
        sel_valid <= 1'b0;
        s2_valid  <= 1'b0;
        s2_cost   <= '0;
        foreach (packet_left[v]) begin
          packet_left[v] = 0;
          packet_index[v] = 0;
          tx_credit[s][v] = 0;
          credits_skipped[v] = 0;
          loop_sent[v].delete();
        end
        tx_open[s] = 0;
      end else begin
        int candidates[$];
        int unsigned chosen;
        bit link_ok;
        bit next_valid;
        logic [VC_W-1:0] next_vc;
        flit_t next_flit;

        candidates.delete();

        // Take the session as ended from the first cycle of either link reset
        // The link's flags fall only at the next edge, and a flit presented in that cycle may
        // still be lost with the session.
        link_ok = link_up[0] && link_up[1] && rst_link_n[0] && rst_link_n[1];

        // An output that bypasses its credit counter spends a credit in the cycle it arrives
        if (credit_bypass != 0) take_credits(2);

        // Count the streaming rate over the second half of a loop run
        if (loop_mode != 0 && s == 0 && traffic_on && measure_on) begin
          loop_cycles++;
          loop_flits += s2_valid;
        end

        // Log the presented flit and cost
        // The rest of a packet cut by a link reset may be dropped after the link is back, so
        // a flit carries the reset generation of its head and whether its packet so far saw
        // the link up throughout
        if (s2_valid) begin
          sent_flit_t entry;
          if (s2_flit.head && !link_up[s] && traffic_on) begin
            down_heads++;
            $display("[%0t] side %0d VC %0d head of packet %0d sent while the link is down", $time,
                     s, s2_vc, s2_flit.payload[PKT_LSB+:32]);
          end
          if (s2_flit.head) begin
            packet_gen[s2_vc] = reset_gen;
            packet_ok[s2_vc]  = 1'b1;
          end
          packet_ok[s2_vc] &= link_ok;
          entry.flit = s2_flit;
          entry.id = s2_flit.payload[ID_LSB+:32];
          entry.packet = s2_flit.payload[PKT_LSB+:32];
          entry.index = s2_flit.payload[IDX_LSB+:32];
          entry.gen = packet_gen[s2_vc];
          entry.link_ok = packet_ok[s2_vc];
          entry.sent_at = $time;
          expect_flit[s][s2_vc].push_back(entry);
          if (loop_mode != 0) loop_sent[s2_vc].push_back(cycle_count[s]);
        end
        if (s2_cost.valid) begin
          sent_cost_t entry;
          entry.seq = {s2_cost.dst, s2_cost.value};
          entry.gen = reset_gen;
          entry.link_ok = link_ok;
          expect_cost[s].push_back(entry);
        end

        // Start packets and collect VCs that can send
        foreach (packet_left[v]) begin
          if (packet_left[v] == 0 && traffic_on && ((loop_mode == 0 && long_vc0 == 0) || v == 0))
          begin
            if (loop_mode != 0 || rng.percent(load_pct)) begin
              packet_len[v]   = pick_length(v);
              packet_left[v]  = packet_len[v];
              packet_index[v] = 0;
              packet_num[v]++;
            end
          end
          if (packet_left[v] != 0 && tx_credit[s][v] != 0) candidates.push_back(v);
        end

        // Send one flit, optionally only every few cycles
        next_valid = 1'b0;
        next_vc = '0;
        next_flit = '0;
        if (candidates.size() != 0 && cycle_count[s] % send_every == 0) begin
          chosen = candidates[rng.range(0, candidates.size()-1)];
          next_id++;
          next_valid = 1'b1;
          next_vc = VC_W'(chosen);
          next_flit = make_flit(chosen);
          tx_credit[s][chosen]--;
          packet_left[chosen]--;
          packet_index[chosen]++;
        end

        // Present it on the link through the output register
        s2_valid  <= sel_valid;
        s2_vc     <= sel_vc;
        s2_flit   <= sel_flit;
        sel_valid <= next_valid;
        sel_vc    <= next_vc;
        sel_flit  <= next_flit;

        // Attach a cost message now and then
        if (traffic_on && loop_mode == 0 && rng.percent(cost_pct)) begin
          cost_seq++;
          s2_cost.valid <= 1'b1;
          s2_cost.dst   <= node_t'(cost_seq[13:8]);
          s2_cost.value <= cost_seq[7:0];
        end else begin
          s2_cost.valid <= 1'b0;
        end

        // Add the credits returned in the last cycle
        if (credit_bypass == 0) take_credits(3);

        tx_open[s] = 0;
        foreach (packet_left[v]) if (packet_left[v] != 0) tx_open[s]++;
      end
    end

    // Receiver: drain, return credits, then capture and check
    always @(posedge clk[s]) begin
      if (!rst_n[s]) begin
        foreach (rx_buffer[v]) begin
          rx_buffer[v].delete();
          rx_arrival[v].delete();
          unadvertised[v] = DEPTH_VERT;
        end
        credit_q <= '0;
        rx_open[s] = '0;
        was_up = 1'b0;
        late_open = '0;
        advert_wait = advert_delay;
      end else begin
        int ready_vcs[$];
        bit [NUM_VCS-1:0] freed;

        freed = '0;
        ready_vcs.delete();

        // An input that returns credits straight from its allocation stage may drain a flit in
        // the cycle after capture and credit it in that same cycle
        if (credit_early != 0) begin
          if (to_router[s].valid) capture(to_router[s].vc, to_router[s].flit);
          if (to_router[s].cost.valid)
            capture_cost({to_router[s].cost.dst, to_router[s].cost.value});
        end

        // Drain one flit that arrived in an earlier cycle
        foreach (rx_buffer[v]) begin
          if (rx_buffer[v].size() != 0 && (credit_early != 0 || rx_arrival[v][0] < cycle_count[s])) begin
            if (v != 0 || slow_vc0 == 0 || rng.percent(slow_vc0)) ready_vcs.push_back(v);
          end
        end
        if (ready_vcs.size() != 0 && (loop_mode != 0 || rng.percent(drain_pct))) begin
          int unsigned vc;
          vc = ready_vcs[rng.range(0, ready_vcs.size()-1)];
          void'(rx_buffer[vc].pop_front());
          void'(rx_arrival[vc].pop_front());
          freed[vc] = 1'b1;
        end

        // Return one registered credit per VC a cycle, optionally starting late after reset
        foreach (unadvertised[v]) begin
          unadvertised[v] += freed[v];
          credit_q[v] <= (unadvertised[v] != 0) && (advert_wait == 0);
          if (unadvertised[v] != 0 && advert_wait == 0) unadvertised[v]--;
        end
        if (advert_wait != 0) advert_wait--;

        // Count packets still open when the link comes back; their poisoned tails may follow,
        // but only while the VC has no free slot or for a short wait for the router input
        if (link_up[s] && !was_up && rx_open[s] != '0) begin
          late_closures++;
          late_open = rx_open[s];
          $display("[%0t] side %0d link up with VCs %b still to be closed", $time, s, rx_open[s]);
        end
        was_up = link_up[s];
        late_open &= rx_open[s];
        foreach (late_wait[v]) begin
          if (late_open[v] && rx_buffer[v].size() < DEPTH_VERT - 1) begin
            late_wait[v]++;
            if (late_wait[v] > CLOSE_LIMIT) begin
              fail($sformatf(
                   "side %0d VC %0d poisoned tail waited %0d cycles with free slots",
                   s,
                   v,
                   late_wait[v]
                   ));
            end
          end else begin
            late_wait[v] = 0;
          end
        end

        // Capture
        if (credit_early == 0) begin
          if (to_router[s].valid) capture(to_router[s].vc, to_router[s].flit);
          if (to_router[s].cost.valid)
            capture_cost({to_router[s].cost.dst, to_router[s].cost.value});
        end

        rx_buffered[s] = 0;
        foreach (rx_buffer[v]) rx_buffered[s] += rx_buffer[v].size();
      end
    end

    // Check one flit against what the far side sent
    function automatic void capture(logic [VC_W-1:0] vc, flit_t flit);
      sent_flit_t entry;
      bit found;

      if (rx_buffer[vc].size() >= DEPTH_VERT)
        fail($sformatf("side %0d input VC %0d overflow", s, vc));
      rx_buffer[vc].push_back(flit);
      rx_arrival[vc].push_back(cycle_count[s]);

      // Close a packet cut by a link reset
      // A poisoned tail from the far router carries its identity and is checked like any flit.
      if (flit.poison && (!flit.tail || flit.head)) fail("poisoned flit is not a plain tail");
      if (flit.poison && flit.payload[ID_LSB+:32] != 0) forwarded_poison++;
      if (flit.poison && flit.payload[ID_LSB+:32] == 0) begin
        if (!rx_open[s][vc])
          fail($sformatf("side %0d poisoned tail on VC %0d with no packet", s, vc));
        while (expect_flit[FAR][vc].size() != 0 &&
               expect_flit[FAR][vc][0].packet == open_packet[vc]) begin
          entry = expect_flit[FAR][vc].pop_front();
          if (!may_lose(entry.link_ok, entry.gen)) begin
            fail($sformatf("side %0d packet %0d cut on VC %0d with no reset", s, entry.packet, vc));
          end
        end
        rx_open[s][vc] = 1'b0;
        poisoned++;
        $display("[%0t] side %0d VC %0d packet %0d closed with a poisoned tail", $time, s, vc,
                 open_packet[vc]);
        return;
      end

      // Find the flit, allowing only losses a reset explains
      found = 1'b0;
      while (expect_flit[FAR][vc].size() != 0) begin
        entry = expect_flit[FAR][vc].pop_front();
        if (entry.id == flit.payload[ID_LSB+:32]) begin
          found = 1'b1;
          break;
        end
        if (!may_lose(entry.link_ok, entry.gen)) begin
          fail($sformatf(
               "side %0d VC %0d lost flit %0d of packet %0d", s, vc, entry.index, entry.packet));
        end
        flits_lost++;
      end
      if (!found) begin
        fail($sformatf(
             "side %0d VC %0d unexpected flit id %0d (duplicate or corrupt)",
             s,
             vc,
             flit.payload[ID_LSB+:32]
             ));
      end
      if (flit != entry.flit)
        fail($sformatf("side %0d VC %0d flit %0d corrupted", s, vc, entry.id));

      // Keep packets contiguous
      if (flit.head) begin
        if (rx_open[s][vc]) fail($sformatf("side %0d VC %0d head inside an open packet", s, vc));
      end else if (!rx_open[s][vc] || entry.packet != open_packet[vc] ||
                   entry.index != open_index[vc] + 1) begin
        fail($sformatf(
             "side %0d VC %0d flit %0d of packet %0d out of place", s, vc, entry.index, entry.packet
             ));
      end
      rx_open[s][vc]  = !flit.tail;
      open_packet[vc] = entry.packet;
      open_index[vc]  = entry.index;

      // Measure the hop in far-clock cycles when no reset interfered
      if (entry.link_ok && entry.gen == reset_gen) begin
        int unsigned hop;
        hop = edges_between(s, entry.sent_at, $time);
        if (hop > max_hop) max_hop = hop;
        if (hop > HOP_LIMIT) begin
          fail($sformatf("side %0d hop of %0d cycles exceeds %0d", s, hop, HOP_LIMIT));
        end
      end
      flits_checked++;
    endfunction

    // Check one cost message
    function automatic void capture_cost(logic [13:0] seq);
      sent_cost_t entry;
      bit found;
      found = 1'b0;
      while (expect_cost[FAR].size() != 0) begin
        entry = expect_cost[FAR].pop_front();
        if (entry.seq == seq) begin
          found = 1'b1;
          break;
        end
        if (!may_lose(entry.link_ok, entry.gen)) fail($sformatf("side %0d lost a cost message", s));
      end
      if (!found) fail($sformatf("side %0d unexpected cost message %0d", s, seq));
      costs_checked++;
    endfunction
  end

  // Place reset k of a side in its share of the first three quarters of the run
  int unsigned next_reset[2];

  function automatic int unsigned reset_slot(bn_rand rng, int side, int unsigned k);
    int unsigned span;
    if (reset_count[side] == 0) return '1;
    span = (traffic_cycles * 3 / 4 - 200) / reset_count[side];
    return 200 + k * span + rng.range(0, span / 2);
  endfunction

  // Main sequence
  initial begin
    bn_rand rng;
    longint start;
    int unsigned quiet;
    wait (settings_ready);
    rng = new(seed);
    traffic_on = 1'b0;
    $display("%s: phase %0d ps, drift every %0d cycles by %0d ps, %0d cycles, load %0d%%",
             test_name, phase, drift_every, drift_step, traffic_cycles, load_pct);
    $display("%s: bond skew %0d ps on alive, %0d ps on odd pointer bits, %0d ps on data",
             test_name, skew_alive, skew_ptr, skew_data);

    // Bring the link up
    wait (!reset_busy[0] && !reset_busy[1]);
    start = cycle_count[0];
    while (!(link_up[0] && link_up[1])) begin
      @(posedge clk[0]);
      if (cycle_count[0] - start > 200) fail("link did not come up after reset");
    end
    $display("[%0t] link up after %0d cycles", $time, cycle_count[0] - start);

    // Run traffic, with resets spread over the first three quarters
    traffic_on = 1'b1;
    for (int side = 0; side < 2; side++) next_reset[side] = reset_slot(rng, side, 0);
    for (int unsigned cycle = 0; cycle < traffic_cycles; cycle++) begin
      @(posedge clk[0]);
      measure_on = (cycle >= traffic_cycles / 2);
      if (cycle == traffic_cycles / 2) far_window[0] = cycle_count[1];
      if (cycle == traffic_cycles - 1) far_window[1] = cycle_count[1];
      for (int side = 0; side < 2; side++) begin
        if (resets_done[side] < reset_count[side] && cycle >= next_reset[side] &&
            !reset_busy[0] && !reset_busy[1] && !reset_request[0] && !reset_request[1]) begin
          reset_request[side] = 1'b1;
          if (reset_together != 0) reset_request[1-side] = 1'b1;
          next_reset[side] = reset_slot(rng, side, resets_done[side] + 1);
        end
      end
      if (cycle % 2000 == 0) begin
        $display("[%0t] cycle %0d: %0d flits and %0d cost messages checked, %0d poisoned", $time,
                 cycle, flits_checked, costs_checked, poisoned);
      end
    end

    // Drain and wait for everything to come home
    traffic_on = 1'b0;
    $display("[%0t] traffic stopped, draining", $time);
    quiet = 0;
    start = cycle_count[0];
    while (quiet < 32) begin
      bit home;
      @(posedge clk[0]);
      home = link_up[0] && link_up[1] && link_idle[0] && link_idle[1] && !reset_busy[0] &&
          !reset_busy[1] && tx_open[0] == 0 && tx_open[1] == 0 && rx_buffered[0] == 0 &&
          rx_buffered[1] == 0;
      for (int s = 0; s < 2; s++) begin
        for (int v = 0; v < NUM_VCS; v++) if (tx_credit[s][v] != DEPTH_VERT) home = 1'b0;
      end
      quiet = home ? quiet + 1 : 0;
      if (cycle_count[0] - start > 4000) begin
        fail($sformatf(
             "no quiet state after traffic (up %b idle %b credits %0d/%0d)",
             link_up,
             link_idle,
             tx_credit[0][0],
             tx_credit[1][0]
             ));
      end
    end

    // Everything still expected must be explained by a reset
    for (int s = 0; s < 2; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        foreach (expect_flit[s][v][i]) begin
          if (!may_lose(expect_flit[s][v][i].link_ok, expect_flit[s][v][i].gen)) begin
            fail($sformatf("side %0d VC %0d flit %0d never arrived", s, v, expect_flit[s][v][i].id
                 ));
          end
          flits_lost++;
        end
      end
      foreach (expect_cost[s][i]) begin
        if (!may_lose(expect_cost[s][i].link_ok, expect_cost[s][i].gen)) begin
          fail($sformatf("side %0d cost message never arrived", s));
        end
      end
      if (rx_open[s] != '0) fail($sformatf("side %0d has a packet left open", s));
      if (resets_done[s] != (reset_together != 0 ? reset_count[0] : reset_count[s])) begin
        fail($sformatf("side %0d had %0d resets", s, resets_done[s]));
      end
    end

    // The edge link holds every credit and reports idle
    if (!edge_seen || !edge_idle) fail("tied-off link not reported as an idle edge");
    foreach (edge_credits[v]) begin
      if (edge_credits[v] != DEPTH_VERT) fail("tied-off link did not give the router its credits");
    end

    $display(
        "flits %0d, cost messages %0d, poisoned tails %0d (%0d after bring-up), %0d flits lost",
        flits_checked, costs_checked, poisoned, late_closures, flits_lost);
    $display("max hop %0d cycles (limit %0d)", max_hop, HOP_LIMIT);
    $display("%0d heads sent while the link was down, %0d forwarded poisoned tails", down_heads,
             forwarded_poison);
    if (forward_poison != 0 && forwarded_poison == 0) fail("no forwarded poisoned tail arrived");
    if (need_down_heads != 0 && down_heads == 0) fail("no head was sent while the link was down");
    if (loop_mode != 0) begin
      $display("max credit loop %0d cycles (limit %0d), one VC streams %0d flits in %0d cycles",
               max_loop, LOOP_LIMIT, loop_flits, loop_cycles);
      if (max_loop > LOOP_LIMIT)
        fail($sformatf("credit loop %0d cycles exceeds %0d", max_loop, LOOP_LIMIT));

      // The stream must also keep up with the slower clock over the window, one flit of slack
      // for where the window starts
      begin
        longint far_cycles;
        longint expected;
        far_cycles = far_window[1] - far_window[0];
        expected   = (far_cycles < loop_cycles) ? far_cycles : loop_cycles;
        $display("far side ran %0d cycles in the window", far_cycles);
        if (loop_flits + 1 < expected)
          fail($sformatf(
               "one VC streamed %0d flits where %0d cycles allow %0d",
               loop_flits,
               loop_cycles,
               expected
               ));
      end
    end
    if (flits_checked == 0) fail("no traffic checked");
    $display("TEST PASSED %s", test_name);
    $finish;
  end

  // Watchdog
  initial begin
    wait (settings_ready);
    forever begin
      @(posedge clk[0]);
      if (cycle_count[0] > max_cycles) fail("watchdog expired");
    end
  end

endmodule
