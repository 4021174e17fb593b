// Allocator testbench

module tb_alloc;
  import bn_pkg::*;
  import bn_dv_pkg::*;

  localparam int MAX_ERRORS_SHOWN = 20;
  localparam int OUT_DEPTH = 5;
  localparam int RSP_REQS = 2 * NUM_PORTS;

  typedef struct packed {
    logic  head;
    logic  tail;
    port_e out;
  } front_t;

  // Run settings
  string                                    test_name;
  string                                    scenario;
  int unsigned                              cycles;
  int unsigned                              max_cycles;
  bn_rand                                   rng;

  // Design under test
  logic                                     clk;
  logic                                     rst_n;
  logic        [NUM_PORTS-1:0][NUM_VCS-1:0] req_valid;
  logic        [NUM_PORTS-1:0][NUM_VCS-1:0] req_head;
  logic        [NUM_PORTS-1:0][NUM_VCS-1:0] req_tail;
  port_e       [NUM_PORTS-1:0][NUM_VCS-1:0] req_out;
  logic        [NUM_PORTS-1:0][NUM_VCS-1:0] out_free;
  logic        [NUM_PORTS-1:0][NUM_VCS-1:0] out_credit;
  logic        [NUM_PORTS-1:0]              in_grant;
  logic        [NUM_PORTS-1:0][   VC_W-1:0] in_grant_vc;
  logic        [NUM_PORTS-1:0]              out_grant;
  port_e       [NUM_PORTS-1:0]              out_grant_in;
  logic        [NUM_PORTS-1:0][   VC_W-1:0] out_grant_vc;
  logic        [NUM_PORTS-1:0]              out_grant_tail;
  logic        [NUM_PORTS-1:0][NUM_VCS-1:0] out_alloc;

  bn_alloc dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid_i     (req_valid),
      .req_head_i      (req_head),
      .req_tail_i      (req_tail),
      .req_out_i       (req_out),
      .out_free_i      (out_free),
      .out_credit_i    (out_credit),
      .out_credit_new_i('0),
      .in_grant_o      (in_grant),
      .in_grant_vc_o   (in_grant_vc),
      .out_grant_o     (out_grant),
      .out_grant_in_o  (out_grant_in),
      .out_grant_vc_o  (out_grant_vc),
      .out_grant_tail_o(out_grant_tail),
      .out_alloc_o     (out_alloc),
      .in_owed_i       ('0),
      .in_credit_o     ()
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Environment: input VC queues, output VC ownership and credits
  front_t      queue            [NUM_PORTS] [NUM_VCS] [$];
  bit          busy             [NUM_PORTS] [NUM_VCS];
  int          credit           [NUM_PORTS] [NUM_VCS];
  longint      credit_due       [NUM_PORTS] [NUM_VCS] [$];
  bit          owner_valid      [NUM_PORTS] [NUM_VCS];
  int          owner_port       [NUM_PORTS] [NUM_VCS];
  int          owner_vc         [NUM_PORTS] [NUM_VCS];
  bit          stuck            [NUM_PORTS] [NUM_VCS];
  int unsigned return_max;
  bit          link_down        [NUM_PORTS];
  int unsigned link_timer       [NUM_PORTS];
  int unsigned clears;

  // Reference model state
  bit          m_active         [NUM_PORTS] [NUM_VCS];
  int          m_out_port       [NUM_PORTS] [NUM_VCS];
  int          m_out_vc         [NUM_PORTS] [NUM_VCS];
  int          m_ptr_write      [NUM_PORTS];
  int          m_ptr_read       [NUM_PORTS];
  int          m_ptr_rsp        [NUM_PORTS];
  int          m_ptr_in         [NUM_PORTS];
  int          m_ptr_out        [NUM_PORTS];

  // Statistics
  int unsigned errors;
  longint      cycle;
  int unsigned grants;
  int unsigned spec_fails;
  int unsigned va_grants;
  int unsigned class_grants     [        2];
  int          bid_wait         [NUM_PORTS] [NUM_VCS];
  int          max_bid_wait;
  int unsigned port_grants      [NUM_PORTS];
  int unsigned rsp_grants_local;
  int unsigned stuck_grants;

  function automatic void report_error(input string text);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) $display("[%0d] ERROR %s", cycle, text);
  endfunction

  // Round robin over n requesters starting at ptr; -1 if none
  function automatic int rr_pick(input bit requests[], input int ptr);
    int n;
    n = requests.size();
    for (int k = 0; k < n; k++) begin
      if (requests[(ptr+k)%n]) return (ptr + k) % n;
    end
    return -1;
  endfunction

  function automatic bit usable(input int o, input int v);
    return !busy[o][v] && credit[o][v] > 0;
  endfunction

  // Predicted results of one cycle
  typedef struct {
    bit in_valid[NUM_PORTS];
    int in_vc[NUM_PORTS];
    bit out_valid[NUM_PORTS];
    int out_in[NUM_PORTS];
    int out_vc[NUM_PORTS];
    bit alloc[NUM_PORTS][NUM_VCS];
    bit va_win[NUM_PORTS][NUM_VCS];
    int va_vc[NUM_PORTS][NUM_VCS];
    bit spec_fail[NUM_PORTS];
    int in_choice[NUM_PORTS];
    bit in_nonspec[NUM_PORTS];
    bit in_won[NUM_PORTS];
    bit va_any_write[NUM_PORTS];
    int va_pick_write[NUM_PORTS];
    int va_pick_read[NUM_PORTS];
    int va_pick_rsp[NUM_PORTS];
    int out_pick[NUM_PORTS];
    bit bid[NUM_PORTS][NUM_VCS];
  } predict_t;

  function automatic void predict(output predict_t r);
    bit nonspec[NUM_PORTS][NUM_VCS];
    bit spec[NUM_PORTS][NUM_VCS];
    int port_of[NUM_PORTS][NUM_VCS];
    bit req_n[];
    bit req_r[];

    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        bit has;
        bit kind;
        front_t f;
        has = queue[i][v].size() > 0;
        f   = has ? queue[i][v][0] : '0;
        if (v >= VC_RSP0) kind = usable(f.out, VC_RSP0) || usable(f.out, VC_RSP1);
        else kind = usable(f.out, v);
        nonspec[i][v] = has && m_active[i][v] && credit[m_out_port[i][v]][m_out_vc[i][v]] > 0;
        spec[i][v] = has && !m_active[i][v] && f.head && kind;
        port_of[i][v] = m_active[i][v] ? m_out_port[i][v] : int'(f.out);
        r.bid[i][v] = nonspec[i][v] || spec[i][v];
        r.va_win[i][v] = 1'b0;
        r.va_vc[i][v] = 0;
      end
    end

    // VC allocation per output and kind
    req_n = new[NUM_PORTS];
    req_r = new[RSP_REQS];
    for (int o = 0; o < NUM_PORTS; o++) begin
      int w;
      for (int i = 0; i < NUM_PORTS; i++) begin
        req_n[i] = spec[i][VC_REQ0] && port_of[i][VC_REQ0] == o;
      end
      w = rr_pick(req_n, m_ptr_write[o]);
      r.va_pick_write[o] = w;
      if (w >= 0) begin
        r.va_win[w][VC_REQ0] = 1'b1;
        r.va_vc[w][VC_REQ0]  = VC_REQ0;
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        req_n[i] = spec[i][VC_REQ1] && port_of[i][VC_REQ1] == o;
      end
      w = rr_pick(req_n, m_ptr_read[o]);
      r.va_pick_read[o] = w;
      if (w >= 0) begin
        r.va_win[w][VC_REQ1] = 1'b1;
        r.va_vc[w][VC_REQ1]  = VC_REQ1;
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        req_r[2*i]   = spec[i][VC_RSP0] && port_of[i][VC_RSP0] == o;
        req_r[2*i+1] = spec[i][VC_RSP1] && port_of[i][VC_RSP1] == o;
      end
      w = rr_pick(req_r, m_ptr_rsp[o]);
      r.va_pick_rsp[o] = w;
      if (w >= 0) begin
        r.va_win[w/2][VC_RSP0+w%2] = 1'b1;
        r.va_vc[w/2][VC_RSP0+w%2]  = usable(o, VC_RSP0) ? VC_RSP0 : VC_RSP1;
      end
      for (int v = 0; v < NUM_VCS; v++) r.alloc[o][v] = 1'b0;
      if (r.va_pick_write[o] >= 0) r.alloc[o][VC_REQ0] = 1'b1;
      if (r.va_pick_read[o] >= 0) r.alloc[o][VC_REQ1] = 1'b1;
      if (r.va_pick_rsp[o] >= 0) r.alloc[o][usable(o, VC_RSP0)?VC_RSP0 : VC_RSP1] = 1'b1;
    end

    // Switch allocation, inputs then outputs, non-speculative first
    for (int i = 0; i < NUM_PORTS; i++) begin
      bit any_n;
      bit req_v [];
      req_v = new[NUM_VCS];
      any_n = 1'b0;
      for (int v = 0; v < NUM_VCS; v++) any_n |= nonspec[i][v];
      for (int v = 0; v < NUM_VCS; v++) req_v[v] = any_n ? nonspec[i][v] : spec[i][v];
      r.in_choice[i]  = rr_pick(req_v, m_ptr_in[i]);
      r.in_nonspec[i] = any_n;
      r.in_won[i]     = 1'b0;
      r.in_valid[i]   = 1'b0;
      r.in_vc[i]      = 0;
    end
    for (int o = 0; o < NUM_PORTS; o++) begin
      bit any_n;
      int w;
      any_n = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (r.in_choice[i] >= 0 && r.in_nonspec[i] && port_of[i][r.in_choice[i]] == o) any_n = 1;
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        req_n[i] = r.in_choice[i] >= 0 && port_of[i][r.in_choice[i]] == o
            && (r.in_nonspec[i] == any_n);
      end
      w = rr_pick(req_n, m_ptr_out[o]);
      r.out_pick[o] = w;
      r.out_valid[o] = 1'b0;
      r.out_in[o] = 0;
      r.out_vc[o] = 0;
      r.spec_fail[o] = 1'b0;
      if (w >= 0) begin
        int v;
        v = r.in_choice[w];
        r.in_won[w] = 1'b1;
        if (any_n || r.va_win[w][v]) begin
          r.out_valid[o] = 1'b1;
          r.out_in[o] = w;
          r.out_vc[o] = any_n ? m_out_vc[w][v] : r.va_vc[w][v];
          r.in_valid[w] = 1'b1;
          r.in_vc[w] = v;
        end else begin
          r.spec_fail[o] = 1'b1;
        end
      end
    end
  endfunction

  // Advance model pointers and ownership
  function automatic void model_update(input predict_t r);
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (r.va_pick_write[o] >= 0) m_ptr_write[o] = (r.va_pick_write[o] + 1) % NUM_PORTS;
      if (r.va_pick_read[o] >= 0) m_ptr_read[o] = (r.va_pick_read[o] + 1) % NUM_PORTS;
      if (r.va_pick_rsp[o] >= 0) m_ptr_rsp[o] = (r.va_pick_rsp[o] + 1) % RSP_REQS;
      if (r.out_pick[o] >= 0) m_ptr_out[o] = (r.out_pick[o] + 1) % NUM_PORTS;
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (r.in_won[i]) m_ptr_in[i] = (r.in_choice[i] + 1) % NUM_VCS;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (r.va_win[i][v]) begin
          m_active[i][v]   = 1'b1;
          m_out_port[i][v] = queue[i][v][0].out;
          m_out_vc[i][v]   = r.va_vc[i][v];
        end
      end
      if (r.in_valid[i] && queue[i][r.in_vc[i]][0].tail) m_active[i][r.in_vc[i]] = 1'b0;
    end
  endfunction

  // Compare the design with the model
  function automatic void compare(input predict_t r);
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (in_grant[i] !== r.in_valid[i]
          || (r.in_valid[i] && int'(in_grant_vc[i]) != r.in_vc[i])) begin
        report_error($sformatf(
                     "input %0d grant %0b VC %0d, model %0b VC %0d",
                     i,
                     in_grant[i],
                     in_grant_vc[i],
                     r.in_valid[i],
                     r.in_vc[i]
                     ));
      end
    end
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (out_grant[o] !== r.out_valid[o] || (r.out_valid[o]
          && (int'(out_grant_in[o]) != r.out_in[o] || int'(out_grant_vc[o]) != r.out_vc[o])))
      begin
        report_error($sformatf(
                     "output %0d grant %0b from %0d VC %0d, model %0b from %0d VC %0d",
                     o,
                     out_grant[o],
                     out_grant_in[o],
                     out_grant_vc[o],
                     r.out_valid[o],
                     r.out_in[o],
                     r.out_vc[o]
                     ));
      end
      if (r.out_valid[o] && out_grant_tail[o] !== queue[r.out_in[o]][r.in_vc[r.out_in[o]]][0].tail)
      begin
        report_error($sformatf(
                     "output %0d tail flag %0b disagrees with the flit", o, out_grant_tail[o]));
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        if (out_alloc[o][v] !== r.alloc[o][v]) begin
          report_error(
              $sformatf(
              "output %0d VC %0d allocation %0b, model %0b", o, v, out_alloc[o][v], r.alloc[o][v]));
        end
      end
    end
  endfunction

  // Rules that hold whatever the arbitration order
  function automatic void check_rules(input predict_t r);
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (r.out_valid[o]) begin
        int i;
        int v;
        int ov;
        i  = r.out_in[o];
        v  = r.in_vc[i];
        ov = r.out_vc[o];
        if (credit[o][ov] <= 0) report_error($sformatf("output %0d VC %0d without credit", o, ov));
        if ((v >= VC_RSP0) != (ov >= VC_RSP0) || (v < VC_RSP0 && v != ov)) begin
          report_error($sformatf("input VC %0d sent on output VC %0d", v, ov));
        end
        if (stuck[i][v]) stuck_grants++;
      end
    end
  endfunction

  // Apply grants to the environment
  function automatic void env_update(input predict_t r);
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (r.alloc[o][v]) begin
          if (busy[o][v]) report_error($sformatf("output %0d VC %0d allocated twice", o, v));
          busy[o][v] = 1'b1;
          va_grants++;
        end
      end
    end
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (r.spec_fail[o]) spec_fails++;
      if (r.out_valid[o]) begin
        int     i;
        int     v;
        int     ov;
        front_t f;
        i  = r.out_in[o];
        v  = r.in_vc[i];
        ov = r.out_vc[o];
        f  = queue[i][v].pop_front();
        credit[o][ov]--;
        credit_due[o][ov].push_back(cycle + 1 + rng.range(0, return_max));
        if (f.tail) busy[o][ov] = 1'b0;
        grants++;
        port_grants[i]++;
        class_grants[v/2]++;
        if (i == PORT_LOCAL && v >= VC_RSP0) rsp_grants_local++;
      end
    end
    if (scenario == "credit_clear") link_resets();
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int k = credit_due[o][v].size() - 1; k >= 0; k--) begin
          if (credit_due[o][v][k] <= cycle) begin
            credit_due[o][v].delete(k);
            credit[o][v]++;
          end
        end
      end
    end

    // Longest run of bidding cycles without a move
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (r.bid[i][v] && !(r.in_valid[i] && r.in_vc[i] == v)) begin
          bid_wait[i][v]++;
          if (bid_wait[i][v] > max_bid_wait) max_bid_wait = bid_wait[i][v];
        end else begin
          bid_wait[i][v] = 0;
        end
      end
    end
  endfunction

  // Take back the credits of a vertical output as its receiver goes down at a link reset, and
  // lend the whole depth again when it comes back up. Packets keep their output VCs meanwhile.
  function automatic void link_resets();
    for (int o = PORT_UP; o <= PORT_DOWN; o++) begin
      if (link_timer[o] != 0) begin
        link_timer[o]--;
      end else if (link_down[o]) begin
        link_down[o]  = 1'b0;
        link_timer[o] = rng.range(5, 40);
        for (int v = 0; v < NUM_VCS; v++) credit[o][v] = OUT_DEPTH;
      end else begin
        link_down[o]  = 1'b1;
        link_timer[o] = rng.range(1, 8);
        clears++;
      end
      if (link_down[o]) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          credit[o][v] = 0;
          credit_due[o][v].delete();
        end
      end
    end
  endfunction

  // Add one packet to an input VC
  function automatic void push_packet(input int i, input int v, input int out, input int flits);
    front_t f;
    for (int k = 0; k < flits; k++) begin
      f.head = k == 0;
      f.tail = k == flits - 1;
      f.out  = port_e'(out);
      queue[i][v].push_back(f);
    end
  endfunction

  // Keep the input queues fed for the scenario
  function automatic void refill();
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (queue[i][v].size() < 4 && !stuck[i][v]) begin
          case (scenario)
            "fairness": push_packet(i, v, PORT_EAST, (v == VC_REQ1) ? 1 : 3);
            "starve": begin
              if (i == PORT_LOCAL) push_packet(i, v, PORT_NORTH, (v == VC_REQ1) ? 1 : 2);
            end
            "credit_clear": begin
              if (rng.percent(40)) begin
                int out;
                out = rng.percent(50) ? int'(rng.range(PORT_UP, PORT_DOWN)) :
                    int'(rng.range(0, NUM_PORTS - 1));
                push_packet(i, v, out, (v == VC_REQ1) ? 1 : int'(rng.range(1, 5)));
              end
            end
            default: begin
              if (rng.percent(30)) begin
                int out;
                out = rng.percent(60) ? int'(rng.range(1, 3)) : int'(rng.range(0, NUM_PORTS - 1));
                push_packet(i, v, out, (v == VC_REQ1) ? 1 : int'(rng.range(1, 5)));
              end
            end
          endcase
        end
      end
    end
  endfunction

  // Drive the allocator inputs for the next cycle
  task automatic drive();
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (queue[i][v].size() > 0) begin
          req_valid[i][v] <= 1'b1;
          req_head[i][v]  <= queue[i][v][0].head;
          req_tail[i][v]  <= queue[i][v][0].tail;
          req_out[i][v]   <= queue[i][v][0].out;
        end else begin
          req_valid[i][v] <= 1'b0;
          req_head[i][v]  <= rng.percent(50);
          req_tail[i][v]  <= rng.percent(50);
          req_out[i][v]   <= port_e'(rng.range(0, NUM_PORTS - 1));
        end
      end
    end
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        out_free[o][v]   <= !busy[o][v];
        out_credit[o][v] <= credit[o][v] > 0;
      end
    end
  endtask

  task automatic reset_env();
    for (int i = 0; i < NUM_PORTS; i++) begin
      m_ptr_write[i] = 0;
      m_ptr_read[i] = 0;
      m_ptr_rsp[i] = 0;
      m_ptr_in[i] = 0;
      m_ptr_out[i] = 0;
      port_grants[i] = 0;
      link_down[i] = 1'b0;
      link_timer[i] = 20;
      for (int v = 0; v < NUM_VCS; v++) begin
        queue[i][v].delete();
        credit_due[i][v].delete();
        busy[i][v] = 1'b0;
        credit[i][v] = OUT_DEPTH;
        m_active[i][v] = 1'b0;
        bid_wait[i][v] = 0;
        stuck[i][v] = 1'b0;
      end
    end
  endtask

  // Per-cycle work
  always @(posedge clk) begin
    if (rst_n) begin
      predict_t r;
      predict(r);
      compare(r);
      check_rules(r);
      model_update(r);
      env_update(r);
      refill();
    end
    drive();
    cycle++;
    if (cycle > longint'(max_cycles)) finish(1'b0, "watchdog expired");
  end

  task automatic finish(input bit pass, input string reason);
    if (pass && errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s", test_name, (errors > 0 && pass) ? "errors reported" : reason);
      $fatal(1);
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "alloc";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    seed = plusarg_uint("seed", 1);
    cycles = plusarg_uint("cycles", 20000);
    max_cycles = cycles + 1000;
    return_max = plusarg_uint("return_max", 6);
    rng = new(seed);
    cycle = 0;
    errors = 0;
    clears = 0;
    $display("[0] %s: scenario %s seed %0d", test_name, scenario, seed);
    rst_n = 1'b0;
    reset_env();
    repeat (3) @(posedge clk);
    if (scenario == "starve") begin
      // The request VCs of the Local port wait on an output that never returns a credit
      for (int v = VC_REQ0; v <= VC_REQ1; v++) begin
        credit[PORT_NORTH][v] = 0;
        push_packet(PORT_LOCAL, v, PORT_NORTH, 1);
        stuck[PORT_LOCAL][v] = 1'b1;
      end
      return_max = 0;
    end
    if (scenario == "fairness") return_max = 0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int k = 0; k < 10; k++) begin
      repeat (cycles / 10) @(posedge clk);
      $display("[%0d] %0d grants, %0d speculation failures, %0d VC allocations", cycle, grants,
               spec_fails, va_grants);
    end
    $display("[%0d] grants by class: request %0d, response %0d; longest bid wait %0d cycles",
             cycle, class_grants[0], class_grants[1], max_bid_wait);
    case (scenario)
      "fairness": begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          $display("[%0d] input %0d: %0d grants", cycle, i, port_grants[i]);
        end
        if (max_bid_wait > NUM_PORTS * NUM_VCS) begin
          report_error($sformatf("a bidding VC waited %0d cycles", max_bid_wait));
        end
      end
      "starve": begin
        $display("[%0d] Local response grants %0d, stuck grants %0d", cycle, rsp_grants_local,
                 stuck_grants);
        if (stuck_grants != 0) report_error("a VC without credit was granted");
        if (rsp_grants_local < cycles / 4) begin
          report_error($sformatf("Local responses starved: %0d grants", rsp_grants_local));
        end
      end
      "credit_clear": begin
        $display("[%0d] %0d link resets took back the credits of a vertical output", cycle, clears);
        if (clears < cycles / 50) report_error($sformatf("only %0d link resets", clears));
        if (class_grants[0] == 0 || class_grants[1] == 0) report_error("a class never moved");
      end
      default: begin
        if (spec_fails == 0) report_error("no speculation failure seen");
        if (class_grants[0] == 0 || class_grants[1] == 0) report_error("a class never moved");
      end
    endcase
    finish(1'b1, "");
  end

endmodule
