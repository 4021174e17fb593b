// Mesh reset pin timing

  // Reset inputs of the Interface Specification, in rising edges of the tier's own clock counted
  // from a pin change, where edge 1 is the first edge that takes the change. The figures are the
  // specification's for RST_LEAD = 8.
  localparam int unsigned PIN_RST_LEAD = 8;
  localparam int unsigned PIN_CLOSE_EDGE = 3;
  localparam int unsigned PIN_CORE_EDGE = PIN_CLOSE_EDGE + PIN_RST_LEAD;
  localparam int unsigned PIN_OPEN_AFTER_FALL = 21;
  localparam int unsigned PIN_OPEN_AFTER_RST = 4;
  localparam int unsigned PIN_OPEN_AFTER_POR = 20;

  localparam longint PIN_NEVER = 64'sh3fff_ffff_ffff_ffff;
  localparam int unsigned PIN_REPORT_LIMIT = 20;

  // The figures in use, which plusargs may move for a trial
  int unsigned pin_close_edge;
  int unsigned pin_open_after_fall;
  int unsigned pin_open_after_rst;
  int unsigned pin_open_after_por;

  initial begin
    pin_close_edge = plusarg_uint("pin_close_edge", PIN_CLOSE_EDGE);
    pin_open_after_fall = plusarg_uint("pin_open_after_fall", PIN_OPEN_AFTER_FALL);
    pin_open_after_rst = plusarg_uint("pin_open_after_rst", PIN_OPEN_AFTER_RST);
    pin_open_after_por = plusarg_uint("pin_open_after_por", PIN_OPEN_AFTER_POR);
  end

  // One reset of a tier as the specification runs it. Edges are numbered on the tier's clock.
  typedef struct {
    bit started;
    bit por_low;
    bit rst_low;
    bit active;
    bit announced;
    longint first;
    longint close;
    longint core;
    longint open;
    longint hold_until;
    longint opens[$];
    longint closes[$];
  } pin_model_t;

  // Opening edge of a reset, or never while a pin is still low
  function automatic longint pin_open_edge(pin_model_t m);
    if (m.por_low || m.rst_low) return PIN_NEVER;
    return m.open;
  endfunction

  // Start a reset from a fall taken at edge taken
  function automatic void pin_start(ref pin_model_t m, input longint taken);
    m.active = 1'b1;
    m.announced = 1'b0;
    m.first = taken;
    m.close = taken + longint'(pin_close_edge) - 1;
    m.core = taken + longint'(pin_close_edge + PIN_RST_LEAD) - 1;
    m.open = taken + longint'(pin_open_after_fall) - 1;
  endfunction

  // Take the pins as sampled at edge taken
  function automatic void pin_step(ref pin_model_t m, input longint taken, input bit por_low,
                                   input bit rst_low);
    bit fell;
    bit por_fell;
    longint opening;
    if (!m.started) begin
      m.started = !por_low && !rst_low;
      m.por_low = por_low;
      m.rst_low = rst_low;
      return;
    end

    // A fall extends a running reset, restarts it at its opening edge, or starts a new one
    por_fell = por_low && !m.por_low;
    fell = por_fell || (rst_low && !m.rst_low);
    if (fell) begin
      opening = m.active ? pin_open_edge(m) : -1;
      if (taken + longint'(pin_close_edge) - 1 > opening) begin
        if (m.active && !m.announced) begin
          m.opens.push_back(opening);
          m.closes.push_back(m.close);
        end
        if (m.active) m.hold_until = opening;
        pin_start(m, taken);
      end else if (taken + longint'(pin_close_edge) - 1 == opening) begin
        m.hold_until = opening;
        pin_start(m, taken);

        // A power-on reset finds the core still in reset, so any later release restarts the hold
        if (por_fell) m.core = 0;
      end
    end

    // A release holds the ports closed for a while longer
    if (m.active && m.por_low && !por_low) begin
      if (taken + longint'(pin_open_after_rst) - 1 > m.open)
        m.open = taken + longint'(pin_open_after_rst) - 1;
      if (taken >= m.core && taken + longint'(pin_open_after_por) - 1 > m.open)
        m.open = taken + longint'(pin_open_after_por) - 1;
    end
    if (m.active && m.rst_low && !rst_low && taken + longint'(pin_open_after_rst) - 1 > m.open)
      m.open = taken + longint'(pin_open_after_rst) - 1;
    m.por_low = por_low;
    m.rst_low = rst_low;

    // Note the opening edge once it is certain
    if (m.active && !m.announced && !por_low && !rst_low && m.open <= taken) begin
      m.opens.push_back(m.open);
      m.closes.push_back(m.close);
      m.announced = 1'b1;
    end
  endfunction

  // Ports closed in the cycle that ends at edge seen
  function automatic bit pin_closed(pin_model_t m, longint seen);
    if (seen <= m.hold_until) return 1'b1;
    return m.active && m.close < seen && seen <= pin_open_edge(m);
  endfunction

  // The cycle that ends at edge seen is the first after a reset, which closed at edge closed
  function automatic bit pin_first(ref pin_model_t m, input longint seen, output longint closed);
    while (m.opens.size() != 0 && m.opens[0] < seen - 1) begin
      void'(m.opens.pop_front());
      void'(m.closes.pop_front());
    end
    closed = m.closes.size() != 0 ? m.closes[0] : 0;
    return m.opens.size() != 0 && m.opens[0] == seen - 1;
  endfunction

  // Enabled by the reset scenarios; +pin_check=0 turns the judgment off
  bit pin_check;
  int unsigned pin_closed_edges;
  int unsigned pin_closed_errors;
  int unsigned pin_handshakes;
  int unsigned pin_opens[MESH_Z];
  int unsigned pin_opens_taken[MESH_Z];
  int unsigned pin_opens_judged;
  int unsigned pin_late_errors;
  int unsigned pin_uncertain;
  int unsigned pin_offered_close;
  int unsigned pin_taken_close;
  int unsigned pin_reported;
  bit pin_first_cycle[N][time];
  time pin_first_at[N];
  bit pin_started[MESH_Z];
  int unsigned pin_dev_resets[MESH_Z];
  bit pin_dev_running[MESH_Z];
  longint pin_last_first_edge[MESH_Z];
  int unsigned pin_reset_length_min;
  int unsigned pin_reset_length_max;

  initial begin
    pin_check = 1'b0;
    pin_reported = 0;
    pin_reset_length_min = '1;
    pin_reset_length_max = 0;
  end

  function automatic void pin_enable();
    pin_check = plusarg_uint("pin_check", 1) != 0;
  endfunction

  function automatic void pin_note(string what);
    if (pin_reported < PIN_REPORT_LIMIT) $display("%0t cycle %0d: RESET PIN: %s", $time, cycle, what);
    pin_reported++;
  endfunction

  // Pin changes of every tier, so that a change in the same time step as a clock edge can be
  // taken at that edge or at the next, as a change inside the setup window can
  time pin_change_at[$];
  logic [MESH_Z-1:0] pin_change_por[$];
  logic [MESH_Z-1:0] pin_change_rst[$];

  always @(por_n or rst_n) begin
    pin_change_at.push_back($time);
    pin_change_por.push_back(por_n);
    pin_change_rst.push_back(rst_n);
  end

  // Pins as they stood just before time at, or at the end of its time step
  function automatic void pin_value(time at, bit include_at, int unsigned z, output bit por_low,
                                    output bit rst_low);
    por_low = 1'b1;
    rst_low = 1'b1;
    foreach (pin_change_at[i]) begin
      if (pin_change_at[i] > at || (pin_change_at[i] == at && !include_at)) break;
      por_low = !pin_change_por[i][z];
      rst_low = !pin_change_rst[i][z];
    end
  endfunction

  // Drop the changes that no tier can still sample
  always @(posedge clk[0]) begin
    while (pin_change_at.size() > 1 && pin_change_at[1] + 3 * PERIOD < $time) begin
      void'(pin_change_at.pop_front());
      void'(pin_change_por.pop_front());
      void'(pin_change_rst.pop_front());
    end
  end

  for (genvar z = 0; z < MESH_Z; z++) begin : g_pin_model
    pin_model_t late;
    pin_model_t early;
    longint edge_count = 0;
    time edge_at = 0;
    logic dev_q = 1'b0;

    // Tell the scoreboard when the tier's initiators take the reset through their synchronizer
    always @(posedge clk[z]) begin
      logic dev_now;
      dev_now = g_node[z*T].u_node.rst_n;
      if (dev_q === 1'b1 && dev_now === 1'b0) begin
        pin_dev_resets[z]++;
        if (sb != null) sb.devices_reset(z * TIER_IDS, TIER_IDS);
      end
      pin_dev_running[z] = dev_now === 1'b1;
      dev_q <= dev_now;
    end

    // Model the edge before this one from the pins, then judge the cycle that ends here
    always @(posedge clk[z]) begin
      bit por_low;
      bit rst_low;
      bit closed;
      bit first_late;
      bit first_early;
      longint late_close;
      longint early_close;
      if (edge_count != 0) begin
        pin_value(edge_at, 1'b0, z, por_low, rst_low);
        pin_step(late, edge_count, por_low, rst_low);
        pin_value(edge_at, 1'b1, z, por_low, rst_low);
        pin_step(early, edge_count, por_low, rst_low);
      end
      edge_count++;
      edge_at = $time;

      pin_started[z] = late.started;
      closed = pin_closed(late, edge_count) && pin_closed(early, edge_count);
      first_late = pin_first(late, edge_count, late_close);
      first_early = pin_first(early, edge_count, early_close);

      if (pin_check && late.started) begin
        // Every valid and ready of the tier 0 while both models hold it closed
        if (closed) begin
          pin_closed_edges++;
          for (int n = z * T; n < (z + 1) * T; n++) begin
            if (rp_outputs(n) != '0) begin
              pin_closed_errors++;
              pin_note($sformatf("node %0d:%s high at edge %0d after the fall of tier %0d",
                                 node_id(n), rp_high(rp_outputs(n)), edge_count - late.first + 1,
                                 z));
            end
            if (rp_transfers(n) != 0) begin
              pin_handshakes += rp_transfers(n);
              pin_note($sformatf("node %0d: %0d AXI transfers at edge %0d after the fall of tier %0d",
                                 node_id(n), rp_transfers(n), edge_count - late.first + 1, z));
            end
          end
        end

        // Requests offered and taken at the closing edge, where the last transfers complete
        if (late.active && edge_count == late.close) begin
          for (int n = z * T; n < (z + 1) * T; n++) begin
            if (s_arvalid[n] || s_awvalid[n] || s_wvalid[n]) pin_offered_close++;
            pin_taken_close += 32'(s_arvalid[n] && s_arready[n]) +
                32'(s_awvalid[n] && s_awready[n]) + 32'(s_wvalid[n] && s_wready[n]);
          end
        end

        // In the first cycle after the reset every request offered is taken
        if (first_late) begin
          bit taken;
          int unsigned length;
          pin_opens[z]++;
          pin_last_first_edge[z] = edge_count;
          length = int'(edge_count - 1 - late_close);
          if (length < pin_reset_length_min) pin_reset_length_min = length;
          if (length > pin_reset_length_max) pin_reset_length_max = length;
          taken = 1'b0;
          for (int n = z * T; n < (z + 1) * T; n++) begin
            pin_first_cycle[n][$time] = 1'b1;
            pin_first_at[n] = $time;
            if ((s_arvalid[n] && s_arready[n]) || (s_awvalid[n] && s_awready[n])) taken = 1'b1;
          end
          if (taken) pin_opens_taken[z]++;
          $display("%0t cycle %0d: tier %0d out of reset after %0d closed cycles, %0s", $time,
                   cycle, z, length, taken ? "a request taken in its first cycle" :
                   "no request taken in its first cycle");
        end
        if (first_late && first_early) begin
          pin_opens_judged++;
          for (int n = z * T; n < (z + 1) * T; n++) begin
            if ((s_arvalid[n] && !s_arready[n]) || (s_awvalid[n] && !s_awready[n])) begin
              pin_late_errors++;
              pin_note($sformatf(
                       "node %0d: request not taken in the first cycle after the reset of tier %0d (edge %0d after the fall, arvalid %0d arready %0d awvalid %0d awready %0d)",
                       node_id(n), z, edge_count - late.first + 1, s_arvalid[n], s_arready[n],
                       s_awvalid[n], s_awready[n]));
            end
          end
        end else if (first_late || first_early) begin
          pin_uncertain++;
        end
      end
    end
  end

  // Judge the ports against the model at the end of the test
  function automatic void pin_report();
    int unsigned opens;
    int unsigned taken;
    if (!pin_check) return;
    opens = 0;
    taken = 0;
    for (int z = 0; z < MESH_Z; z++) begin
      opens += pin_opens[z];
      taken += pin_opens_taken[z];
    end
    $display(
        "reset pins: ports closed from edge %0d after a fall, open %0d edges after the fall, %0d after an rst_n release, %0d after a late por_n release",
        pin_close_edge, pin_open_after_fall, pin_open_after_rst, pin_open_after_por);
    $display(
        "reset pins: %0d closed tier edges checked, %0d resets ended (%0d to %0d closed cycles), %0d judged in their first cycle, %0d left unjudged because a pin moved at a clock edge",
        pin_closed_edges, opens, opens == 0 ? 0 : pin_reset_length_min, pin_reset_length_max,
        pin_opens_judged, pin_uncertain);
    $display(
        "reset pins: %0d requests offered at a closing edge, %0d taken there, %0d resets with a request taken in their first cycle",
        pin_offered_close, pin_taken_close, taken);
    check(pin_closed_errors == 0, $sformatf(
          "every AXI valid and ready 0 from the edge after the closing edge until the reset ends (%0d errors)",
          pin_closed_errors));
    check(pin_handshakes == 0, $sformatf("no AXI transfer while the ports are closed (%0d)",
                                         pin_handshakes));
    check(pin_late_errors == 0, $sformatf(
          "every request offered in the first cycle after a reset taken (%0d not)", pin_late_errors));
    check(opens != 0 && pin_opens_judged != 0, $sformatf(
          "resets ended and judged in their first cycle (%0d, %0d)", opens, pin_opens_judged));
  endfunction
