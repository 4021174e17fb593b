// Reset sequencer testbench

module tb_rst_seq;

  localparam int unsigned RST_LEAD = 8;
  localparam int unsigned PERIOD = 2500;
  localparam int unsigned FALL_OFFSET = PERIOD / 4;
  localparam int unsigned LONG_PULSE = 40;
  localparam int unsigned SWEEP_PULSES = 40;

  // Edges counted from a pin change, edge 1 being the first to take it
  localparam int unsigned CLOSE_EDGE = 3;
  localparam int unsigned CORE_EDGE = CLOSE_EDGE + RST_LEAD;
  localparam int unsigned OPEN_AFTER_FALL = 2 * RST_LEAD + 5;
  localparam int unsigned RST_OPEN_AFTER_RELEASE = 4;
  localparam int unsigned POR_OPEN_AFTER_RELEASE = 2 * RST_LEAD + 4;
  localparam int unsigned POR_HOLD_RELEASE = CORE_EDGE;

  logic clk = 1'b0;
  logic pin_por_n = 1'b1;
  logic pin_rst_n = 1'b1;
  logic por_n;
  logic rst_link_n;
  logic rst_link_next_n;
  logic rst_next_n;
  logic rst_n;
  logic port_open_q;

  string test_name;
  string scenario;
  int errors;
  int unsigned edge_count;
  int unsigned fall_base;
  int unsigned release_base;
  int unsigned link_edge;
  int unsigned core_edge;
  int unsigned close_edge;
  int unsigned open_edge;
  int unsigned last_transfer_edge;
  bit reopened;

  always #(PERIOD / 2) clk = !clk;

  bn_rst_seq #(
      .RST_LEAD(RST_LEAD)
  ) u_rst_seq (
      .clk            (clk),
      .por_in_n       (pin_por_n),
      .rst_in_n       (pin_rst_n),
      .por_n          (por_n),
      .rst_link_n     (rst_link_n),
      .rst_link_next_n(rst_link_next_n),
      .rst_next_n     (rst_next_n),
      .rst_n          (rst_n)
  );

  // Close the ports from both next values, as every tile and the registers do
  always_ff @(posedge clk) begin
    port_open_q <= rst_link_next_n && rst_next_n;
  end

  // Count edges and note the last edge that a handshake completes at
  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (port_open_q && close_edge == 0) begin
      last_transfer_edge <= edge_count + 1;
    end
  end

  // Note the first edge at which each output changes, between edges
  always @(negedge clk) begin
    if (!rst_link_n && link_edge == 0) link_edge = edge_count;
    if (!rst_n && core_edge == 0) core_edge = edge_count;
    if (!port_open_q && close_edge == 0) close_edge = edge_count;
    if (port_open_q && close_edge != 0 && open_edge == 0) open_edge = edge_count;
    if (!port_open_q && open_edge != 0) reopened = 1'b1;
  end

  task automatic fail(string text);
    $display("ERROR %s: %s", test_name, text);
    errors++;
  endtask

  task automatic expect_equal(string what, int unsigned seen, int unsigned expected);
    if (seen != expected) begin
      fail($sformatf("%s at edge %0d, expected %0d", what, seen, expected));
    end
  endtask

  // Wait until every reset has ended and the ports have been open a while
  task automatic settle();
    do @(negedge clk); while (!port_open_q || !por_n);
    repeat (4) @(negedge clk);
    link_edge  = 0;
    core_edge  = 0;
    close_edge = 0;
    open_edge  = 0;
    reopened   = 1'b0;
  endtask

  // Drop a pin FALL_OFFSET after an edge and release it after length picoseconds
  // Edges are counted from the one before the fall, so edge 1 is the first that can take it.
  task automatic pulse(bit por, int unsigned offset, int unsigned length);
    @(posedge clk);
    #(offset);
    fall_base = edge_count;
    if (por) pin_por_n = 1'b0;
    else pin_rst_n = 1'b0;
    #(length);
    release_base = edge_count;
    pin_por_n = 1'b1;
    pin_rst_n = 1'b1;
  endtask

  // Wait for the ports to open or for the time they could take at most
  task automatic wait_open();
    repeat (8 * RST_LEAD) @(negedge clk);
  endtask

  // Start the sequencer from power-on
  task automatic power_on();
    pin_por_n = 1'b0;
    pin_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #(FALL_OFFSET);
    pin_por_n = 1'b1;
    pin_rst_n = 1'b1;
    settle();
  endtask

  // Measure one long pulse on either pin
  task automatic long_pulse(bit por);
    string pin = por ? "por_n" : "rst_n";
    pulse(por, FALL_OFFSET, LONG_PULSE * PERIOD);
    wait_open();
    $display("%s: %s fall, link reset at edge %0d, core reset at edge %0d, ports close at %0d",
             test_name, pin, link_edge - fall_base, core_edge - fall_base, close_edge - fall_base);
    $display("%s: %s fall, last transfer at edge %0d, ports open at edge %0d after the release",
             test_name, pin, last_transfer_edge - fall_base, open_edge - release_base);
    expect_equal({pin, " link reset"}, link_edge - fall_base, CLOSE_EDGE);
    expect_equal({pin, " port close"}, close_edge - fall_base, CLOSE_EDGE);
    expect_equal({pin, " last transfer"}, last_transfer_edge - fall_base, CLOSE_EDGE);
    expect_equal({pin, " core reset"}, core_edge - fall_base, CORE_EDGE);
    expect_equal({pin, " core reset lead"}, core_edge - link_edge, RST_LEAD);
    expect_equal({pin, " open after the release"}, open_edge - release_base,
                 por ? POR_OPEN_AFTER_RELEASE : RST_OPEN_AFTER_RELEASE);
    settle();
  endtask

  // Sweep the pulse length on either pin and find the open bounds
  task automatic sweep(bit por);
    string pin = por ? "por_n" : "rst_n";
    int unsigned from_fall;
    int unsigned from_release;
    int unsigned worst_fall = 0;
    int unsigned worst_release = 0;
    for (int unsigned length = 1; length <= SWEEP_PULSES; length++) begin
      pulse(por, FALL_OFFSET, length * PERIOD);
      wait_open();
      from_fall = open_edge - fall_base;
      from_release = open_edge - release_base;
      $display("%s: %s pulse of %0d cycles, open at edge %0d from the fall, %0d from the release",
               test_name, pin, length, from_fall, from_release);
      if (close_edge == 0 || open_edge == 0) fail($sformatf("pulse of %0d cycles missed", length));
      expect_equal($sformatf("%s pulse of %0d cycles, open", pin, length), from_fall, open_expected(
                   por, fall_base, release_base) - fall_base);
      if (reopened) fail($sformatf("pulse of %0d cycles opened the ports twice", length));
      if (open_edge - close_edge < 2 * RST_LEAD) begin
        fail($sformatf(
             "pulse of %0d cycles closed the ports for %0d cycles", length, open_edge - close_edge
             ));
      end
      if (from_fall > worst_fall) worst_fall = from_fall;
      if (length > 2 * RST_LEAD + 4 && from_release > worst_release) worst_release = from_release;
      settle();
    end
    $display(
        "%s: %s short pulses open by edge %0d from the fall, long ones by %0d from the release",
        test_name, pin, worst_fall, worst_release);
  endtask

  // Give the edge at which the ports open after one pulse
  function automatic int unsigned open_expected(bit por, int unsigned fall, int unsigned rise);
    int unsigned after_fall = fall + OPEN_AFTER_FALL;
    int unsigned after_release = rise + (por ? POR_OPEN_AFTER_RELEASE : RST_OPEN_AFTER_RELEASE);
    if (por) return rise + 1 - fall >= POR_HOLD_RELEASE ? after_release : after_fall;
    return after_release > after_fall ? after_release : after_fall;
  endfunction

  // Drop a second pin while the reset of an rst_n pulse runs
  // The gap is counted in edges from the first fall to the second. Up to the last gap the second
  // fall closes before the ports would open and extends the reset. At the last gap it closes at
  // that very edge. An rst_n fall then starts a new reset behind the first, and a por_n fall
  // restarts the hold as in any reset.
  task automatic second_fall(bit por);
    string pin = por ? "por_n" : "rst_n";
    int unsigned first_fall;
    int unsigned first_release;
    int unsigned expected;
    int unsigned later;
    for (int unsigned gap = 4; gap <= OPEN_AFTER_FALL - CLOSE_EDGE; gap++) begin
      pulse(1'b0, FALL_OFFSET, 3 * PERIOD);
      first_fall = fall_base;
      first_release = release_base;
      repeat (gap - 4) @(posedge clk);
      pulse(por, FALL_OFFSET, 3 * PERIOD);
      wait_open();
      expected = open_expected(1'b0, first_fall, first_release);
      if (por) begin
        if (release_base + 1 - first_fall >= POR_HOLD_RELEASE) begin
          later = release_base + POR_OPEN_AFTER_RELEASE;
        end else begin
          later = first_fall + OPEN_AFTER_FALL;
        end
      end else begin
        later = open_expected(1'b0, first_fall, release_base);
      end
      if (later > expected) expected = later;
      if (!por && fall_base + CLOSE_EDGE == open_expected(1'b0, first_fall, first_release)) begin
        expected = fall_base + OPEN_AFTER_FALL;
      end
      $display("%s: %s %0d edges after an rst_n fall, ports closed at edge %0d, open at edge %0d",
               test_name, pin, fall_base - first_fall, close_edge - first_fall,
               open_edge - first_fall);
      if (reopened) fail($sformatf("%s second fall after %0d edges opened the ports", pin, gap));
      expect_equal($sformatf("%s second fall after %0d edges, open", pin, gap),
                   open_edge - first_fall, expected - first_fall);
      settle();
    end
  endtask

  // Sweep the phase of a pulse just over one period, which every phase must take, and place a
  // shorter one between two edges, where it is missed
  task automatic min_pulse();
    for (int unsigned offset = 0; offset < PERIOD; offset += PERIOD / 20) begin
      pulse(1'b0, offset, PERIOD + 1);
      wait_open();
      if (close_edge == 0) fail($sformatf("pulse of one period at offset %0d ps missed", offset));
      settle();
    end
    $display("%s: a pulse of one period was taken at every phase", test_name);
    pulse(1'b0, PERIOD / 8, PERIOD / 2);
    wait_open();
    $display("%s: a pulse of half a period between two edges was %s", test_name,
             close_edge == 0 ? "missed" : "taken");
    if (close_edge != 0) fail("pulse between two edges taken");
    settle();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rst_seq";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "edges";
    power_on();
    case (scenario)
      "edges": begin
        long_pulse(1'b0);
        long_pulse(1'b1);
      end
      "sweep": begin
        sweep(1'b0);
        sweep(1'b1);
      end
      "second_fall": begin
        second_fall(1'b0);
        second_fall(1'b1);
      end
      "min_pulse": min_pulse();
      default: fail({"unknown scenario ", scenario});
    endcase

    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
