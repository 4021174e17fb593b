// Power controller testbench

module tb_pwr;
  import bn_pkg::*;
  import bn_dv_pkg::*;

  localparam int unsigned MAX_ERROR_PRINTS = 20;

  typedef enum int {
    M_ACTIVE,
    M_GATED,
    M_DRAIN,
    M_ISOLATE,
    M_OFF_REQ,
    M_OFF,
    M_POWER_UP,
    M_RESET,
    M_BRING_UP,
    M_NUM
  } model_e;

  logic clk;
  logic rst_n;
  logic [15:0] gate_threshold;
  logic [23:0] off_threshold;
  logic idle;
  logic arrive;
  logic wake;
  logic router_up;
  logic quiet;
  logic hold_all;
  logic hold_none;
  bit stale_hold;
  logic router_en;
  logic clock_on;
  logic arrive_en;
  logic router_rst_n;
  logic iso;
  logic sleep;
  logic links_on;
  pwr_state_e state;
  logic pctl_off_req;
  logic pctl_off_ack;
  logic powered;
  int unsigned pctl_offs;
  int unsigned pctl_ons;
  int unsigned pctl_aborts;
  int unsigned pctl_errors;

  bn_pwr u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .gate_threshold_i(gate_threshold),
      .off_threshold_i(off_threshold),
      .idle_i(idle),
      .arrive_i(arrive),
      .wake_i(wake),
      .router_up_i(router_up),
      .hold_all_i(hold_all),
      .hold_none_i(hold_none),
      .router_en_o(clock_on),
      .arrive_en_o(arrive_en),
      .router_rst_n_o(router_rst_n),
      .iso_o(iso),
      .sleep_o(sleep),
      .links_on_o(links_on),
      .state_o(state),
      .pctl_off_req_o(pctl_off_req),
      .pctl_off_ack_i(pctl_off_ack)
  );

  // Form the router clock enable as the tile does
  assign router_en = clock_on || (arrive_en && arrive);

  bn_pctl_model u_pctl (
      .clk(clk),
      .rst_n(rst_n),
      .index_i(0),
      .seed_i(1),
      .off_req(pctl_off_req),
      .off_ack(pctl_off_ack),
      .powered(powered),
      .off_count(pctl_offs),
      .on_count(pctl_ons),
      .abort_count(pctl_aborts),
      .errors(pctl_errors)
  );

  string test_name;
  string scenario;
  bn_rand rng;
  longint unsigned cycle;
  longint unsigned max_cycles;
  int errors;
  string first_error;
  bit checking;

  // Reference model state
  model_e model;
  model_e model_q;
  int unsigned idle_count;
  int unsigned reset_count;
  bit after_off;
  bit sleep_m;
  int unsigned transitions[M_NUM][M_NUM];
  int unsigned resets_in[M_NUM];

  localparam int unsigned RESET_CYCLES = 8;

  // Environment knobs
  bit auto_quiet;
  int unsigned quiet_delay;
  int unsigned quiet_wait;
  int unsigned up_delay;
  int unsigned up_wait;

  // Covers of the colliding cycles
  int unsigned cover_gate_commit_wake;
  int unsigned cover_gate_commit_arrive;
  int unsigned cover_gate_first_wake;
  int unsigned cover_drain_commit_wake;
  int unsigned cover_drain_commit_arrive;
  int unsigned cover_isolate_wake;
  int unsigned cover_off_req_wake;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic string model_name(model_e m);
    case (m)
      M_ACTIVE: return "ACTIVE";
      M_GATED: return "GATED";
      M_DRAIN: return "DRAIN";
      M_ISOLATE: return "ISOLATE";
      M_OFF_REQ: return "OFF_REQ";
      M_OFF: return "OFF";
      M_POWER_UP: return "POWER_UP";
      M_RESET: return "RESET";
      M_BRING_UP: return "BRING_UP";
      default: return "?";
    endcase
  endfunction

  function automatic pwr_state_e reported(model_e m);
    case (m)
      M_ACTIVE: return PWR_ACTIVE;
      M_GATED, M_DRAIN: return PWR_GATED;
      M_ISOLATE, M_OFF_REQ, M_OFF: return PWR_OFF;
      default: return PWR_WAKING;
    endcase
  endfunction

  // Print the first few errors and the first of every other kind
  int unsigned error_kinds[string];

  function automatic void error(string what);
    if (errors == 0) first_error = what;
    if (errors < int'(MAX_ERROR_PRINTS) || !error_kinds.exists(what))
      $display("ERROR cycle %0d: %s", cycle, what);
    error_kinds[what]++;
    errors++;
  endfunction

  // Neighbors that answer at once
  // With the answer under manual control, a router that aborted is answered straight away, so
  // its sleep falls and it can drain again.
  assign hold_all = quiet || (!auto_quiet && sleep && model inside {M_ACTIVE, M_GATED, M_BRING_UP});

  // An answer to the last request that is still high reads as neither all nor none
  assign hold_none = !hold_all && !stale_hold;

  // Step the model on the inputs of the cycle that ends at this edge
  always @(posedge clk) begin
    model_e next;
    bit quiet_cycle;
    bit gate_commit;
    next = model;
    quiet_cycle = idle && !wake && !arrive;
    gate_commit = model == M_ACTIVE && gate_threshold != 0 && idle_count + 1 == 32'(gate_threshold);
    if (!rst_n) begin
      if (checking) resets_in[model]++;
      next = M_POWER_UP;
      idle_count = 0;
      after_off = 1'b0;
    end else begin
      case (model)
        M_ACTIVE: begin
          idle_count = quiet_cycle ? idle_count + 1 : 0;
          if (gate_threshold != 0 && idle_count >= 32'(gate_threshold)) next = M_GATED;
          else if (gate_threshold == 0 && off_threshold != 0 && idle_count >= 32'(off_threshold)
                   && !sleep_m && hold_none)
            next = M_DRAIN;
        end
        M_GATED: begin
          if (wake || arrive || !idle) begin
            next = M_ACTIVE;
            idle_count = 0;
          end else begin
            idle_count++;
            if (off_threshold != 0 && idle_count >= 32'(off_threshold) && !sleep_m && hold_none)
              next = M_DRAIN;
          end
        end
        M_DRAIN: begin
          if (wake || arrive || !idle) begin
            next = M_ACTIVE;
            idle_count = 0;
            if (wake && idle && hold_all) cover_drain_commit_wake++;
            if (arrive && idle && hold_all) cover_drain_commit_arrive++;
          end else if (hold_all) begin
            next = M_ISOLATE;
          end
        end
        M_ISOLATE: begin
          if (wake || arrive || !idle || !hold_all) begin
            next = M_ACTIVE;
            idle_count = 0;
            if (wake) cover_isolate_wake++;
          end else begin
            next = M_OFF_REQ;
          end
        end
        M_OFF_REQ: begin
          if (wake) cover_off_req_wake++;
          if (pctl_off_ack) next = M_OFF;
        end
        M_OFF: if (wake || arrive) next = M_POWER_UP;
        M_POWER_UP: begin
          if (!pctl_off_ack) begin
            next = M_RESET;
            reset_count = 0;
          end
        end
        M_RESET: begin
          reset_count++;
          if (reset_count >= RESET_CYCLES) next = M_BRING_UP;
        end
        default: begin
          if (router_up && !sleep_m) begin
            next = M_ACTIVE;
            idle_count = 0;
          end
        end
      endcase

      // Count the gating commit and its neighbors
      if (gate_commit && wake) cover_gate_commit_wake++;
      if (gate_commit && arrive) cover_gate_commit_arrive++;
      if (model == M_GATED && model_q != M_GATED && wake) cover_gate_first_wake++;
      if (model == M_OFF_REQ && next == M_OFF) after_off = 1'b1;
      if (next == M_ACTIVE) after_off = 1'b0;
    end
    // Sleep rises with the drain and falls once every hold reads 1 outside the off sequence
    if (!rst_n || next == M_DRAIN) sleep_m = 1'b1;
    else if (model inside {M_ACTIVE, M_GATED, M_BRING_UP} && hold_all) sleep_m = 1'b0;
    if (checking && next != model) begin
      transitions[model][next]++;
      $display("cycle %0d: model %s -> %s", cycle, model_name(model), model_name(next));
    end
    model_q <= model;
    model   <= next;
  end

  // Compare the outputs in the middle of each cycle
  bit trace;

  initial trace = $test$plusargs("trace");

  always @(negedge clk) begin
    if (trace)
      $display(
          "trace %0d: rst_n %b idle %b arrive %b wake %b hold %b up %b ack %b | model %s | state %0d en %b rst %b links %b iso %b sleep %b req %b",
          cycle,
          rst_n,
          idle,
          arrive,
          wake,
          hold_all,
          router_up,
          pctl_off_ack,
          model_name(
              model
          ),
          state,
          router_en,
          router_rst_n,
          links_on,
          iso,
          sleep,
          pctl_off_req
      );
    if (checking && rst_n) begin
      if (state !== reported(model))
        error($sformatf(
              "state_o %0d, model %s reports %0d", state, model_name(model), reported(model)));
      if (pctl_off_req !== (model == M_OFF_REQ || model == M_OFF))
        error($sformatf("pctl_off_req_o %b in %s", pctl_off_req, model_name(model)));
      if (iso !== (model inside {M_ISOLATE, M_OFF_REQ, M_OFF, M_POWER_UP, M_RESET}))
        error($sformatf("iso_o %b in %s", iso, model_name(model)));
      if (sleep !== sleep_m) error($sformatf("sleep_o %b in %s", sleep, model_name(model)));
      if (links_on !== !(model inside {M_OFF_REQ, M_OFF, M_POWER_UP, M_RESET}))
        error($sformatf("links_on_o %b in %s", links_on, model_name(model)));
      if (model inside {M_ACTIVE, M_GATED, M_DRAIN, M_ISOLATE, M_BRING_UP} && router_rst_n !== 1'b1)
        error($sformatf("router_rst_n_o %b in %s", router_rst_n, model_name(model)));
      if (model == M_RESET && router_rst_n !== 1'b0)
        error($sformatf("router_rst_n_o %b in RESET", router_rst_n));
      if (model inside {M_ACTIVE, M_RESET, M_BRING_UP} && router_en !== 1'b1)
        error($sformatf("router_en_o %b in %s", router_en, model_name(model)));
      if (model inside {M_GATED, M_DRAIN} && router_en !== arrive)
        error($sformatf(
              "router_en_o %b with arrive_i %b in %s", router_en, arrive, model_name(model)));
      if (model inside {M_ISOLATE, M_OFF_REQ} && router_en !== 1'b0)
        error($sformatf("router_en_o %b in %s", router_en, model_name(model)));
    end
  end

  // Neighbors answer sleep after a delay, and the router domain comes up after its reset
  always @(posedge clk) begin
    if (!rst_n || !router_rst_n || !powered) begin
      router_up <= 1'b0;
      up_wait   <= up_delay;
    end else if (!router_up) begin
      if (up_wait == 0) router_up <= 1'b1;
      else up_wait <= up_wait - 1;
    end
    if (auto_quiet) begin
      if (!sleep) begin
        quiet <= 1'b0;
        quiet_wait <= quiet_delay;
      end else if (!quiet) begin
        if (quiet_wait == 0) quiet <= 1'b1;
        else quiet_wait <= quiet_wait - 1;
      end
    end
  end

  // Inputs change just after an edge; the model state then names the current cycle
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic drive(bit idle_value, bit arrive_value, bit wake_value);
    idle   = idle_value;
    arrive = arrive_value;
    wake   = wake_value;
  endtask

  task automatic quiet_inputs();
    drive(1'b1, 1'b0, 1'b0);
  endtask

  task automatic wait_model(model_e target, int unsigned limit, string what);
    int unsigned waited;
    waited = 0;
    while (model != target && waited < limit) begin
      step();
      waited++;
    end
    if (model != target)
      error($sformatf(
            "%s: model in %s after %0d cycles, %s expected",
            what,
            model_name(
                model
            ),
            waited,
            model_name(
                target
            )
            ));
  endtask

  task automatic reset_dut(int unsigned length);
    rst_n = 1'b0;
    repeat (length) step();
    rst_n = 1'b1;
  endtask

  // Bring the router up from reset to Active
  task automatic start(logic [15:0] gate, logic [23:0] off);
    gate_threshold = gate;
    off_threshold  = off;
    quiet_inputs();
    reset_dut(2);
    wait_model(M_ACTIVE, 200, "bring-up after reset");
  endtask

  // Idle until a state, or for a number of cycles
  task automatic idle_for(int unsigned cycles);
    quiet_inputs();
    repeat (cycles) step();
  endtask

  task automatic go_gated();
    quiet_inputs();
    wait_model(M_GATED, 32'(gate_threshold) + 4, "idle to gated");
  endtask

  task automatic go_off();
    quiet_inputs();
    wait_model(M_OFF, 32'(off_threshold) + 400, "idle to off");
  endtask

  task automatic wake_once();
    drive(1'b1, 1'b0, 1'b1);
    step();
    quiet_inputs();
  endtask

  task automatic arrive_once();
    drive(1'b1, 1'b1, 1'b0);
    step();
    quiet_inputs();
  endtask

  // Reach the cycle that will end with gating: gate_threshold - 1 idle cycles done
  task automatic to_gate_commit();
    quiet_inputs();
    step();
    drive(1'b0, 1'b0, 1'b0);
    step();
    quiet_inputs();
    repeat (32'(gate_threshold) - 1) step();
  endtask

  // Every transition of the state diagram, then the wake sequence
  task automatic run_sleep_wake();
    start(16'd16, 24'd64);
    $display("idle one cycle short of the gate threshold, then busy");
    idle_for(15);
    drive(1'b0, 1'b0, 1'b0);
    step();
    quiet_inputs();
    if (model != M_ACTIVE) error("gated before GATE_THRESHOLD idle cycles");
    $display("idle to gated, then an arrival");
    go_gated();
    arrive_once();
    $display("idle to gated, then a wake");
    go_gated();
    wake_once();
    $display("idle to gated, then busy");
    go_gated();
    drive(1'b0, 1'b0, 1'b0);
    step();
    quiet_inputs();
    $display("idle to drain, then a wake");
    auto_quiet = 1'b0;
    quiet = 1'b0;
    wait_model(M_DRAIN, 100, "idle to drain");
    step();
    wake_once();
    $display("idle to drain, then an arrival");
    wait_model(M_DRAIN, 100, "idle to drain");
    step();
    arrive_once();
    $display("idle to isolate, then a wake");
    wait_model(M_DRAIN, 100, "idle to drain");
    quiet = 1'b1;
    wait_model(M_ISOLATE, 4, "drain to isolate");
    wake_once();
    quiet = 1'b0;
    $display("idle to off, power-off handshake, wake and bring-up");
    auto_quiet = 1'b1;
    go_off();
    idle_for(5);
    wake_once();
    wait_model(M_ACTIVE, 400, "wake from off");
    $display("a second power cycle with the wake held from the request");
    wait_model(M_OFF_REQ, 400, "idle to off request");
    drive(1'b1, 1'b0, 1'b1);
    wait_model(M_POWER_UP, 400, "wake held through the request");
    quiet_inputs();
    wait_model(M_ACTIVE, 400, "bring-up");
    idle_for(10);
    run_random(3000);
  endtask

  // GATE_THRESHOLD and OFF_THRESHOLD values, with 0 disabling each
  task automatic run_thresholds();
    $display("both thresholds 0: never leaves Active");
    start(16'd0, 24'd0);
    idle_for(3000);
    if (model != M_ACTIVE) error("left Active with both thresholds 0");
    $display("gate threshold 1");
    start(16'd1, 24'd0);
    for (int i = 0; i < 20; i++) begin
      arrive_once();
      idle_for(1 + i % 3);
    end
    $display("off threshold 0: gated for good");
    start(16'd16, 24'd0);
    idle_for(5000);
    if (model != M_GATED) error("left Gated with OFF_THRESHOLD 0");
    $display("gate threshold 200, off threshold 201");
    start(16'd200, 24'd201);
    go_off();
    wake_once();
    wait_model(M_ACTIVE, 400, "wake");
    $display("largest gate threshold");
    start(16'hFFFF, 24'd0);
    idle_for(65534);
    if (model != M_ACTIVE) error("gated before 65,535 idle cycles");
    idle_for(2);
    if (model != M_GATED) error("not gated after 65,535 idle cycles");
    $display("thresholds changed while counting");
    start(16'd100, 24'd0);
    idle_for(50);
    gate_threshold = 16'd30;
    idle_for(3);
    gate_threshold = 16'd16;
    go_gated();
    wake_once();
  endtask

  // Wake, arrival and busy in the cycle that ends with gating, and in the first gated cycle
  task automatic run_commit_gate();
    start(16'd16, 24'd0);
    for (int kind = 0; kind < 3; kind++) begin
      to_gate_commit();
      case (kind)
        0: drive(1'b1, 1'b0, 1'b1);
        1: drive(1'b1, 1'b1, 1'b0);
        default: drive(1'b0, 1'b0, 1'b0);
      endcase
      step();
      quiet_inputs();
      if (model != M_ACTIVE) error($sformatf("commit-cycle event %0d did not keep Active", kind));
      idle_for(3);
    end
    go_gated();
    wake_once();
    go_gated();
    arrive_once();
    for (int gap = 0; gap < 40; gap++) begin
      idle_for(gap);
      wake_once();
    end
    $display("cover gate commit: wake %0d, arrival %0d, wake in the first gated cycle %0d",
             cover_gate_commit_wake, cover_gate_commit_arrive, cover_gate_first_wake);
    if (cover_gate_commit_wake == 0 || cover_gate_commit_arrive == 0 || cover_gate_first_wake == 0)
      error("a gate commit cover point was not hit");
  endtask

  // Wake and arrival in the power-off commit cycle, in ISOLATE and in OFF_REQ
  task automatic run_commit_off();
    start(16'd8, 24'd32);
    auto_quiet = 1'b0;
    for (int kind = 0; kind < 4; kind++) begin
      quiet = 1'b0;
      wait_model(M_DRAIN, 100, "idle to drain");
      idle_for(2);
      quiet = 1'b1;
      case (kind)
        0: drive(1'b1, 1'b0, 1'b1);
        1: drive(1'b1, 1'b1, 1'b0);
        2: drive(1'b1, 1'b1, 1'b1);
        default: quiet_inputs();
      endcase
      step();
      quiet_inputs();
      if (kind < 3 && model != M_ACTIVE)
        error($sformatf("commit-cycle event %0d did not abort to Active", kind));
      if (kind == 3) begin
        if (model != M_ISOLATE) error("no commit with quiet_i and no wake");
        wake_once();
        if (model != M_ACTIVE) error("wake in ISOLATE did not abort to Active");
      end
      quiet = 1'b0;
      idle_for(4);
    end

    // Wake when the request has risen: no effect until the acknowledge
    auto_quiet = 1'b1;
    wait_model(M_OFF_REQ, 200, "idle to off request");
    drive(1'b1, 1'b0, 1'b1);
    step();
    if (model != M_OFF_REQ && model != M_OFF) error("wake in OFF_REQ changed the state");
    wait_model(M_POWER_UP, 200, "wake held until off");
    quiet_inputs();
    wait_model(M_ACTIVE, 400, "bring-up");
    $display("cover off commit: wake %0d, arrival %0d, wake in ISOLATE %0d, wake in OFF_REQ %0d",
             cover_drain_commit_wake, cover_drain_commit_arrive, cover_isolate_wake,
             cover_off_req_wake);
    if (cover_drain_commit_wake == 0 || cover_drain_commit_arrive == 0 || cover_isolate_wake == 0
        || cover_off_req_wake == 0)
      error("an off commit cover point was not hit");
  endtask

  // Repeated power cycles with the controller's latency
  task automatic run_off_handshake();
    int unsigned rounds;
    rounds = plusarg_uint("rounds", 12);
    start(16'd4, 24'd24);
    for (int round = 0; round < int'(rounds); round++) begin
      go_off();
      idle_for(rng.range(0, 30));
      wake_once();
      wait_model(M_ACTIVE, 600, "wake from off");
      idle_for(rng.range(0, 5));
    end
    $display("power cycles: %0d offs and %0d ons at the controller", pctl_offs, pctl_ons);
    if (pctl_offs != rounds || pctl_ons != rounds)
      error($sformatf("%0d rounds gave %0d offs and %0d ons", rounds, pctl_offs, pctl_ons));
  endtask

  // Reset in every model state, then a wake from the first cycle after it
  task automatic run_reset_states();
    for (int target = 0; target < int'(M_NUM); target++) begin
      $display("reset in %s", model_name(model_e'(target)));
      start(16'd6, 24'd20);
      case (model_e'(target))
        M_ACTIVE: idle_for(2);
        M_GATED: go_gated();
        M_DRAIN: begin
          auto_quiet = 1'b0;
          quiet = 1'b0;
          wait_model(M_DRAIN, 100, "idle to drain");
        end
        M_ISOLATE: begin
          auto_quiet = 1'b0;
          quiet = 1'b0;
          wait_model(M_DRAIN, 100, "idle to drain");
          quiet = 1'b1;
          wait_model(M_ISOLATE, 4, "drain to isolate");
        end
        M_OFF_REQ: wait_model(M_OFF_REQ, 200, "idle to off request");
        M_OFF: go_off();
        M_POWER_UP: begin
          go_off();
          wake_once();
          wait_model(M_POWER_UP, 4, "wake to power-up");
        end
        M_RESET: begin
          go_off();
          wake_once();
          wait_model(M_RESET, 400, "power-up to reset");
        end
        default: begin
          go_off();
          wake_once();
          up_delay = 20;
          wait_model(M_BRING_UP, 400, "reset to bring-up");
        end
      endcase
      if (model != model_e'(target))
        error($sformatf("could not reach %s", model_name(model_e'(target))));
      reset_dut(1 + target % 3);
      auto_quiet = 1'b1;
      quiet = 1'b0;
      up_delay = 3;
      wake_once();
      wait_model(M_ACTIVE, 400, "bring-up after reset");
      go_gated();
      arrive_once();
    end
    for (int s = 0; s < int'(M_NUM); s++)
      if (resets_in[s] == 0) error($sformatf("no reset seen in %s", model_name(model_e'(s))));
  endtask

  // A hold still high from the last power cycle when the next drain is due (PWR-10)
  task automatic run_stale_hold();
    int unsigned early;
    start(16'd0, 24'd1);
    early = 0;
    for (int round = 0; round < 4; round++) begin
      auto_quiet = 1'b1;
      go_off();
      idle_for(3);
      wake_once();
      while (sleep !== 1'b0) step();
      // Even rounds keep every hold at 1, odd rounds only some of them
      auto_quiet = 1'b0;
      quiet = !round[0];
      stale_hold = round[0];
      $display("sleep fell; the answer stays %s for %0d cycles", round[0] ? "mixed" : "all 1",
               10 + round);
      repeat (10 + round) begin
        step();
        if (sleep || model == M_DRAIN) early++;
      end
      quiet = 1'b0;
      stale_hold = 1'b0;
      wait_model(M_DRAIN, 20, "drain once every hold reads 0");
    end
    auto_quiet = 1'b1;
    go_off();
    if (early != 0) error($sformatf("sleep rose %0d times while a hold still read 1", early));
  endtask

  // Random inputs within the rules the router and its neighbors keep
  task automatic run_random(int unsigned cycles);
    int unsigned busy_pct;
    busy_pct = plusarg_uint("busy_pct", 3);
    for (int unsigned i = 0; i < cycles; i++) begin
      bit in_off;
      in_off = model inside {M_ISOLATE, M_OFF_REQ, M_OFF, M_POWER_UP, M_RESET};
      if (model == M_ACTIVE || model == M_BRING_UP) begin
        idle   = !rng.percent(busy_pct);
        arrive = rng.permille(10);
        wake   = rng.permille(10);
      end else if (in_off) begin
        idle   = 1'b1;
        arrive = 1'b0;
        if (!(wake && model inside {M_OFF_REQ, M_OFF}))
          wake = rng.permille(model == M_OFF ? 20 : 100);
      end else begin
        arrive = rng.permille(2);
        wake   = rng.permille(2);
        idle   = arrive || wake ? !rng.percent(50) : 1'b1;
      end
      if (rng.permille(2)) begin
        reset_dut(rng.range(1, 3));
        quiet_inputs();
      end
      step();
    end
  endtask

  // Choose a scenario
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "sleep_wake";
    max_cycles = 64'(plusarg_uint("max_cycles", 400000));
    rng = new(longint'(plusarg_uint("seed", 1)));
    errors = 0;
    cycle = 0;
    checking = 1'b0;
    auto_quiet = 1'b1;
    quiet_delay = plusarg_uint("quiet_delay", 3);
    up_delay = plusarg_uint("up_delay", 3);
    quiet = 1'b0;
    rst_n = 1'b0;
    gate_threshold = 16'd16;
    off_threshold = 24'd65536;
    model = M_POWER_UP;
    quiet_inputs();
    $display("test %s: scenario %s, seed %0d", test_name, scenario, plusarg_uint("seed", 1));
    repeat (2) step();
    checking = 1'b1;

    case (scenario)
      "sleep_wake": run_sleep_wake();
      "stale_hold": run_stale_hold();
      "thresholds": run_thresholds();
      "commit_gate": run_commit_gate();
      "commit_off": run_commit_off();
      "off_handshake": run_off_handshake();
      "reset_states": run_reset_states();
      "random": begin
        start(16'(plusarg_uint("gate", 8)), 24'(plusarg_uint("off", 40)));
        run_random(plusarg_uint("cycles", 50000));
      end
      default: error($sformatf("unknown scenario %s", scenario));
    endcase
    idle_for(10);

    // Every transition of the model that was taken
    $display("transitions taken:");
    for (int from = 0; from < int'(M_NUM); from ++)
    for (int to = 0; to < int'(M_NUM); to++)
    if (transitions[from][to] != 0)
      $display(
          "  %s -> %s: %0d",
          model_name(
              model_e'(from)
          ),
          model_name(
              model_e'(to)
          ),
          transitions[from][to]
      );
    if (scenario == "sleep_wake") check_all_transitions();
    if (pctl_errors != 0) error($sformatf("%0d power controller protocol errors", pctl_errors));

    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s: %0d errors, first: %s", test_name, errors, first_error);
    end
    $finish;
  end

  // The directed sequence must take every arc of the state diagram
  function automatic void check_all_transitions();
    model_e from[12];
    model_e to  [12];
    from = '{
        M_ACTIVE,
        M_GATED,
        M_GATED,
        M_DRAIN,
        M_DRAIN,
        M_ISOLATE,
        M_ISOLATE,
        M_OFF_REQ,
        M_OFF,
        M_POWER_UP,
        M_RESET,
        M_BRING_UP
    };
    to = '{
        M_GATED,
        M_ACTIVE,
        M_DRAIN,
        M_ACTIVE,
        M_ISOLATE,
        M_ACTIVE,
        M_OFF_REQ,
        M_OFF,
        M_POWER_UP,
        M_RESET,
        M_BRING_UP,
        M_ACTIVE
    };
    for (int i = 0; i < 12; i++)
    if (transitions[from[i]][to[i]] == 0)
      error($sformatf("transition %s -> %s never taken", model_name(from[i]), model_name(to[i])));
  endfunction

  // Watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("TEST FAILED %s: watchdog at cycle %0d", test_name, cycle);
      $finish;
    end
  end

endmodule
