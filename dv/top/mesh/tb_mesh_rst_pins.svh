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

  // Model state at the last edge of each tier, for stimulus timed from the model. Read it one
  // step after the edge, because the model updates in a process of the same edge.
  longint pin_edge_now[MESH_Z];
  longint pin_fall_edge[MESH_Z];
  longint pin_open_due[MESH_Z];
  int unsigned pin_first_offered[MESH_Z];

  // Register values that a read of an open port must return, per tier. A value is known once a
  // judged transfer has written or read it, and a reset of the tier sets it to its reset value.
  typedef enum int unsigned {
    PIN_APB_CLOSED,
    PIN_APB_OPEN,
    PIN_APB_FIRST,
    PIN_APB_UNJUDGED
  } pin_apb_verdict_e;

  localparam logic [31:0] PIN_COST_CFG_MASK = bn_csr_map_pkg::COST_CFG_DECAY_SHIFT_MASK |
      bn_csr_map_pkg::COST_CFG_CLAMP_MASK | bn_csr_map_pkg::COST_CFG_HYST_MASK;

  logic [31:0] pin_apb_hold[MESH_Z];
  logic [31:0] pin_apb_cost[MESH_Z];
  bit pin_apb_hold_known[MESH_Z];
  bit pin_apb_cost_known[MESH_Z];
  bit pin_apb_reset_due[MESH_Z];
  bit pin_apb_por_due[MESH_Z];
  longint pin_apb_last_edge[MESH_Z];
  longint pin_apb_last_after_fall[MESH_Z];
  pin_apb_verdict_e pin_apb_last_verdict[MESH_Z];
  bit pin_apb_last_good[MESH_Z];
  int unsigned pin_apb_closed_count;
  int unsigned pin_apb_open_count;
  int unsigned pin_apb_first_count;
  int unsigned pin_apb_unjudged;
  int unsigned pin_apb_learned;
  int unsigned pin_apb_errors;

  initial begin
    pin_apb_closed_count = 0;
    pin_apb_open_count = 0;
    pin_apb_first_count = 0;
    pin_apb_unjudged = 0;
    pin_apb_learned = 0;
    pin_apb_errors = 0;
    for (int z = 0; z < MESH_Z; z++) begin
      pin_apb_hold_known[z] = 1'b0;
      pin_apb_cost_known[z] = 1'b0;
      pin_apb_reset_due[z] = 1'b0;
      pin_apb_por_due[z] = 1'b0;
      pin_apb_last_edge[z] = 0;
      pin_first_offered[z] = 0;
      pin_open_due[z] = PIN_NEVER;
    end
  end

  function automatic string pin_apb_text(int unsigned z);
    return $sformatf("%s %03h pwdata %08h pstrb %h: pready %b pslverr %b prdata %08h",
                     pwrite[z] ? "write" : "read", paddr[z], pwdata[z], pstrb[z], pready[z],
                     pslverr[z], prdata[z]);
  endfunction

  function automatic void pin_apb_fail(int unsigned z, longint after_fall, string what);
    pin_apb_errors++;
    pin_apb_last_good[z] = 1'b0;
    pin_note($sformatf("tier %0d APB at edge %0d after the fall: %s (%s)", z, after_fall, what,
                       pin_apb_text(z)));
  endfunction

  // Value that a read of an open port must return, if the model knows it
  function automatic bit pin_apb_expect(int unsigned z, logic [11:0] addr,
                                        output logic [31:0] value);
    value = '0;
    case (addr)
      bn_csr_map_pkg::REG_ID: value = bn_csr_map_pkg::ID_VALUE;
      bn_csr_map_pkg::REG_VERSION: value = bn_csr_map_pkg::VERSION_RESET;
      bn_csr_map_pkg::REG_GEOMETRY: value = csr_geometry(z);
      bn_csr_map_pkg::REG_HOLD: begin
        value = pin_apb_hold[z];
        return pin_apb_hold_known[z];
      end
      bn_csr_map_pkg::REG_COST_CFG: begin
        value = pin_apb_cost[z];
        return pin_apb_cost_known[z];
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Registers whose reset value is 0 and which change on their own while the tier runs
  function automatic bit pin_apb_reset_counter(logic [11:0] addr);
    if (addr == bn_csr_map_pkg::REG_PWR_STATE || addr == bn_csr_map_pkg::REG_DECERR_COUNT ||
        addr == bn_csr_map_pkg::REG_POISON_COUNT || addr == bn_csr_map_pkg::REG_STALE_COUNT)
      return 1'b1;
    for (int t = 0; t < T; t++)
      if (addr == bn_csr_map_pkg::REG_ROUTED_FLITS + 12'(4 * t) ||
          addr == bn_csr_map_pkg::REG_SLEEP_CYCLES + 12'(4 * t))
        return 1'b1;
    return 1'b0;
  endfunction

  // Judge the register port in the cycle that ends at edge seen. A transfer while the ports are
  // closed answers PSLVERR, reads 0 and changes nothing. An open port answers from the register
  // values, and a reset gives the non-sticky ones, and after por_n the sticky ones too, their
  // reset values by the first open cycle.
  function automatic void pin_apb_edge(int unsigned z, longint seen, longint after_fall, bit closed,
                                       bit open, bit first, bit por_low);
    bit legal_write;
    bit known;
    logic [31:0] value;

    // Note a reset, then apply it at the first open edge
    if (por_low) pin_apb_por_due[z] = 1'b1;
    if (closed) pin_apb_reset_due[z] = 1'b1;
    if (open && pin_apb_reset_due[z]) begin
      pin_apb_hold[z] = '0;
      pin_apb_hold_known[z] = 1'b1;
      if (pin_apb_por_due[z]) begin
        pin_apb_cost[z] = bn_csr_map_pkg::COST_CFG_RESET;
        pin_apb_cost_known[z] = 1'b1;
      end
      pin_apb_reset_due[z] = 1'b0;
      pin_apb_por_due[z] = 1'b0;
    end
    if (!(psel[z] && penable[z])) return;

    // Forget what a transfer that is not judged may have written
    legal_write = pwrite[z] && paddr[z][1:0] == 2'b00 && pstrb[z] == 4'hF;
    if (!pin_check || !(closed || open)) begin
      if (pwrite[z] && paddr[z] == bn_csr_map_pkg::REG_HOLD) pin_apb_hold_known[z] = 1'b0;
      if (pwrite[z] && paddr[z] == bn_csr_map_pkg::REG_COST_CFG) pin_apb_cost_known[z] = 1'b0;
      if (pin_check) begin
        pin_apb_unjudged++;
        pin_apb_last_edge[z] = seen;
        pin_apb_last_after_fall[z] = after_fall;
        pin_apb_last_verdict[z] = PIN_APB_UNJUDGED;
        pin_apb_last_good[z] = 1'b1;
      end
      return;
    end

    pin_apb_last_edge[z] = seen;
    pin_apb_last_after_fall[z] = after_fall;
    pin_apb_last_good[z] = 1'b1;
    if (pready[z] !== 1'b1) pin_apb_fail(z, after_fall, "pready low in an access phase");

    // Closed: error, zero data, no effect
    if (closed) begin
      pin_apb_closed_count++;
      pin_apb_last_verdict[z] = PIN_APB_CLOSED;
      if (pslverr[z] !== 1'b1)
        pin_apb_fail(z, after_fall, "transfer to a closed port not answered PSLVERR");
      if (!pwrite[z] && prdata[z] !== '0)
        pin_apb_fail(z, after_fall, "read of a closed port not 0");
      return;
    end

    // Open: the register rules
    pin_apb_open_count++;
    pin_apb_last_verdict[z] = first ? PIN_APB_FIRST : PIN_APB_OPEN;
    if (first) pin_apb_first_count++;
    if (pwrite[z]) begin
      case (paddr[z])
        bn_csr_map_pkg::REG_ID, bn_csr_map_pkg::REG_VERSION, bn_csr_map_pkg::REG_GEOMETRY:
        if (pslverr[z] !== 1'b1)
          pin_apb_fail(z, after_fall, "write to a read-only register not answered PSLVERR");
        bn_csr_map_pkg::REG_HOLD: begin
          if (legal_write) begin
            if (pslverr[z] !== 1'b0)
              pin_apb_fail(z, after_fall, "write to HOLD of an open port answered PSLVERR");
            pin_apb_hold[z] = pwdata[z] & bn_csr_map_pkg::HOLD_INJECT_MASK;
            pin_apb_hold_known[z] = 1'b1;
          end
        end
        bn_csr_map_pkg::REG_COST_CFG: begin
          if (legal_write) begin
            if (pslverr[z] !== 1'b0)
              pin_apb_fail(z, after_fall, "write to COST_CFG of an open port answered PSLVERR");
            pin_apb_cost[z] = pwdata[z] & PIN_COST_CFG_MASK;
            pin_apb_cost_known[z] = 1'b1;
          end
        end
        default: ;
      endcase
      return;
    end
    known = pin_apb_expect(z, paddr[z], value);

    // Counters and PWR_STATE are reset by rst_n too, so the first open cycle reads 0
    if (first && pin_apb_reset_counter(paddr[z])) begin
      known = 1'b1;
      value = '0;
    end
    if (known) begin
      if (pslverr[z] !== 1'b0)
        pin_apb_fail(z, after_fall, "read of a defined register of an open port answered PSLVERR");
      else if (prdata[z] !== value)
        pin_apb_fail(z, after_fall, $sformatf("read returned %08h, expected %08h", prdata[z],
                                              value));
    end else if (paddr[z] == bn_csr_map_pkg::REG_HOLD && pslverr[z] === 1'b0) begin
      pin_apb_hold[z] = prdata[z];
      pin_apb_hold_known[z] = 1'b1;
      pin_apb_learned++;
    end else if (paddr[z] == bn_csr_map_pkg::REG_COST_CFG && pslverr[z] === 1'b0) begin
      pin_apb_cost[z] = prdata[z];
      pin_apb_cost_known[z] = 1'b1;
      pin_apb_learned++;
    end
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
      bit open;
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
      open = !pin_closed(late, edge_count) && !pin_closed(early, edge_count);
      first_late = pin_first(late, edge_count, late_close);
      first_early = pin_first(early, edge_count, early_close);

      // Publish the edge for stimulus that is timed from the model
      pin_edge_now[z] = edge_count;
      pin_fall_edge[z] = late.first;
      pin_open_due[z] = late.active ? pin_open_edge(late) : PIN_NEVER;

      // Register port and bond against the same edges
      if (late.started) begin
        pin_apb_edge(z, edge_count, edge_count - late.first + 1, closed, open,
                     first_late && first_early, late.por_low);
        rp_tier_edge(z, closed, open, first_late && first_early);
      end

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
        if (first_late && first_early) begin
          for (int n = z * T; n < (z + 1) * T; n++)
            if (s_arvalid[n] || s_awvalid[n]) pin_first_offered[z]++;
        end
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
    $display(
        "reset pins: APB transfers judged %0d closed, %0d open, %0d of them in a first open cycle, %0d left unjudged at an uncertain edge, %0d register values learned",
        pin_apb_closed_count, pin_apb_open_count, pin_apb_first_count, pin_apb_unjudged,
        pin_apb_learned);
    check(pin_apb_errors == 0, $sformatf(
          "every APB transfer answered as the reset pin model and the register rules give (%0d errors)",
          pin_apb_errors));
    check(opens != 0 && pin_opens_judged != 0, $sformatf(
          "resets ended and judged in their first cycle (%0d, %0d)", opens, pin_opens_judged));
  endfunction
