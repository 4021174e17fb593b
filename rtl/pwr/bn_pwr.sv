// Router power controller

module bn_pwr
  import bn_pkg::*;
#(
    // Copies of the isolation enable, one for each slice of up to 10 clamps of a horizontal link
    // and up to 20 of the other links in the tile (the defaults are the tile's, so the unit is
    // laid out alone as it is used)
    parameter int unsigned ISO_COPIES   = 196,
    // Copies of the link flag and of sleep for the vertical links
    parameter int unsigned VLINK_COPIES = 2,
    // Copies of the link flag and of sleep for the link ports and isolation cells of the tile
    parameter int unsigned LINK_COPIES  = 5,
    parameter int unsigned SLEEP_COPIES = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic       [            15:0] gate_threshold_i,
    input  logic       [            23:0] off_threshold_i,
    input  logic                          idle_i,
    input  logic                          arrive_i,
    input  logic                          wake_i,
    input  logic                          router_up_i,
    input  logic                          hold_all_i,
    input  logic                          hold_none_i,
    output logic                          router_en_o,
    output logic                          arrive_en_o,
    output logic                          router_rst_n_o,
    output logic                          router_rst_n_next_o,
    output logic                          iso_o,
    output logic       [  ISO_COPIES-1:0] iso_copy_o,
    output logic                          sleep_o,
    output logic       [SLEEP_COPIES-1:0] sleep_copy_o,
    output logic       [VLINK_COPIES-1:0] vlink_sleep_o,
    output logic                          links_on_o,
    output logic       [ LINK_COPIES-1:0] links_on_copy_o,
    output logic       [VLINK_COPIES-1:0] vlink_on_o,
    output pwr_state_e                    state_o,
    output logic                          pctl_off_req_o,
    input  logic                          pctl_off_ack_i
);

  localparam int unsigned IDLE_W = 24;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RESET_W = $clog2(RESET_CYCLES + 1);

  typedef enum logic [3:0] {
    SEQ_ACTIVE   = 4'd0,
    SEQ_GATED    = 4'd1,
    SEQ_DRAIN    = 4'd2,
    SEQ_ISOLATE  = 4'd3,
    SEQ_OFF_REQ  = 4'd4,
    SEQ_OFF      = 4'd5,
    SEQ_POWER_UP = 4'd6,
    SEQ_RESET    = 4'd7,
    SEQ_WAKE     = 4'd8
  } seq_e;

  seq_e                     seq_q;
  seq_e                     seq_next;
  logic       [ IDLE_W-1:0] idle_count_q;
  logic       [ IDLE_W-1:0] idle_count_next;
  logic       [RESET_W-1:0] reset_count_q;
  logic                     wake_pending_q;
  logic                     sleep_q;
  logic                     sleep_next;
  logic                     links_on_q;
  logic                     links_on_next;
  logic                     drain_ok;
  logic                     gate_due;
  logic                     off_due;
  logic                     stir;
  logic                     router_en_next;
  logic                     arrive_en_next;
  logic                     router_rst_n_next;
  logic                     iso_next;
  logic                     off_req_next;
  pwr_state_e               state_next;

  // Count consecutive idle cycles
  assign stir = wake_i || arrive_i || !idle_i;
  assign idle_count_next = (idle_count_q == '1) ? idle_count_q : idle_count_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_count_q <= '0;
    end else if (stir || ((seq_q != SEQ_ACTIVE) && (seq_q != SEQ_GATED))) begin
      idle_count_q <= '0;
    end else begin
      idle_count_q <= idle_count_next;
    end
  end

  // Compare against the thresholds, counting the current cycle
  assign gate_due = (gate_threshold_i != '0) && (idle_count_next >= IDLE_W'(gate_threshold_i));
  assign off_due  = (off_threshold_i != '0) && (idle_count_next >= off_threshold_i);

  // A new drain waits until the answers to the last one have gone
  assign drain_ok = off_due && !sleep_q && hold_none_i;

  // Choose the next step
  always_comb begin
    seq_next = seq_q;
    case (seq_q)
      SEQ_ACTIVE: begin
        if (!stir && drain_ok) seq_next = SEQ_DRAIN;
        else if (!stir && gate_due) seq_next = SEQ_GATED;
      end
      SEQ_GATED: begin
        if (stir) seq_next = SEQ_ACTIVE;
        else if (drain_ok) seq_next = SEQ_DRAIN;
      end
      SEQ_DRAIN: begin
        if (stir) seq_next = SEQ_ACTIVE;
        else if (hold_all_i) seq_next = SEQ_ISOLATE;
      end
      SEQ_ISOLATE: begin
        if (stir || !hold_all_i) seq_next = SEQ_ACTIVE;
        else seq_next = SEQ_OFF_REQ;
      end
      SEQ_OFF_REQ: begin
        if (pctl_off_ack_i) seq_next = SEQ_OFF;
      end
      SEQ_OFF: begin
        if (wake_pending_q || wake_i || arrive_i) seq_next = SEQ_POWER_UP;
      end
      SEQ_POWER_UP: begin
        if (!pctl_off_ack_i) seq_next = SEQ_RESET;
      end
      SEQ_RESET: begin
        if (reset_count_q == RESET_W'(RESET_CYCLES - 1)) seq_next = SEQ_WAKE;
      end
      SEQ_WAKE: begin
        if (router_up_i && !sleep_q) seq_next = SEQ_ACTIVE;
      end
      default: seq_next = SEQ_WAKE;
    endcase
  end

  // Advance the sequence
  // Every tile reset starts at the power-up step, which also covers a reset that finds the router
  // domain powered down.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_q <= SEQ_POWER_UP;
    end else begin
      seq_q <= seq_next;
    end
  end

  // Hold a wake that arrives while the off request is in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_pending_q <= 1'b0;
    end else if (seq_q == SEQ_OFF_REQ) begin
      wake_pending_q <= wake_pending_q || wake_i || arrive_i;
    end else if (seq_q != SEQ_OFF) begin
      wake_pending_q <= 1'b0;
    end
  end

  // Time the power-up reset
  always_ff @(posedge clk) begin
    if (!rst_n || (seq_q != SEQ_RESET)) begin
      reset_count_q <= '0;
    end else begin
      reset_count_q <= reset_count_q + 1'b1;
    end
  end

  // Ask the neighbors to hold
  // Sleep falls only once every answer reads 1, also after an abort, so an answer still on its
  // way from an earlier request is never taken for the next one.
  always_comb begin
    sleep_next = sleep_q;
    if (seq_next == SEQ_DRAIN) begin
      sleep_next = 1'b1;
    end else if (((seq_q == SEQ_ACTIVE) || (seq_q == SEQ_GATED) || (seq_q == SEQ_WAKE))
                 && hold_all_i) begin
      sleep_next = 1'b0;
    end
  end

  // Keep the flag apart from its copies, as iso_o below
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sleep_q <= 1'b1;
    end else begin
      sleep_q <= sleep_next;
    end
  end

  // Raise the links once the router domain is out of reset and drop them at the off request
  assign links_on_next = (seq_next != SEQ_OFF_REQ) && (seq_next != SEQ_OFF)
      && (seq_next != SEQ_POWER_UP) && (seq_next != SEQ_RESET);

  // Keep the flag apart from its copies, as iso_o below
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      links_on_q <= 1'b0;
    end else begin
      links_on_q <= links_on_next;
    end
  end

  // Decode the outputs of the next step
  // Every signal that leaves the unit but the reset decode below is a flop loaded from the next
  // step, so it changes at the same edge as the step itself and the cross-unit paths it heads
  // start at a register.
  always_comb begin
    router_en_next = 1'b1;
    arrive_en_next = 1'b0;
    iso_next       = 1'b0;
    off_req_next   = 1'b0;
    case (seq_next)
      SEQ_GATED, SEQ_DRAIN: begin
        router_en_next = 1'b0;
        arrive_en_next = 1'b1;
      end
      SEQ_ISOLATE: begin
        router_en_next = 1'b0;
        iso_next       = 1'b1;
      end
      SEQ_OFF_REQ: begin
        router_en_next = 1'b0;
        iso_next       = 1'b1;
        off_req_next   = 1'b1;
      end
      SEQ_OFF: begin
        router_en_next = 1'b0;
        iso_next       = 1'b1;
        off_req_next   = 1'b1;
      end
      SEQ_POWER_UP: begin
        router_en_next = 1'b0;
        iso_next       = 1'b1;
      end
      SEQ_RESET: begin
        iso_next = 1'b1;
      end
      default: ;
    endcase
  end

  // Decode the router domain reset of the next step from the step itself
  // Only the off acknowledge and the reset count move the sequence into or out of the reset
  // steps, so this decode is a few gates from flops and the acknowledge. The vertical links
  // register it as their own copy of the router domain reset.
  assign router_rst_n_next = !(((seq_q == SEQ_OFF_REQ) && pctl_off_ack_i) || (seq_q == SEQ_OFF)
      || (seq_q == SEQ_POWER_UP)
      || ((seq_q == SEQ_RESET) && (reset_count_q != RESET_W'(RESET_CYCLES - 1))));

  assign router_rst_n_next_o = router_rst_n_next;

  always_comb begin
    case (seq_next)
      SEQ_ACTIVE: state_next = PWR_ACTIVE;
      SEQ_GATED, SEQ_DRAIN: state_next = PWR_GATED;
      SEQ_ISOLATE, SEQ_OFF_REQ, SEQ_OFF: state_next = PWR_OFF;
      default: state_next = PWR_WAKING;
    endcase
  end

  // Drive the router domain and the power controller
  // The reset values are those of the power-up step. In a gated step the tile adds an arriving
  // flit or cost entry to the clock enable in its own cycle, so a gated router captures it at
  // the edge that ends the cycle.
  // The block is kept because iso_o matches every isolation copy below in next and reset value.
  // Synthesis would otherwise merge it into one copy and hand that copy all of iso_o's loads.
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      router_en_o    <= 1'b0;
      arrive_en_o    <= 1'b0;
      router_rst_n_o <= 1'b0;
      iso_o          <= 1'b1;
      pctl_off_req_o <= 1'b0;
      state_o        <= PWR_WAKING;
    end else begin
      router_en_o    <= router_en_next;
      arrive_en_o    <= arrive_en_next;
      router_rst_n_o <= router_rst_n_next;
      iso_o          <= iso_next;
      pctl_off_req_o <= off_req_next;
      state_o        <= state_next;
    end
  end

  // Copies for the loads that lie apart
  // Each isolation copy drives one slice of the clamps of a link output port, each vertical
  // link takes its own copy of the link flag, and the link flag and sleep have one copy for each
  // group of link ports, so no one flop drives more than about 20 loads. The copies are loaded
  // like the flops they copy and are kept apart in synthesis.
  // A horizontal link clamp must settle within 200 ps of the clock, and even the strongest flop
  // of the library takes about 150 ps at the slow corner to drive 20 clamps with their wire, so
  // those copies carry 10 clamps each.
  for (genvar c = 0; c < ISO_COPIES; c++) begin : g_iso_copy
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        iso_copy_o[c] <= 1'b1;
      end else begin
        iso_copy_o[c] <= iso_next;
      end
    end
  end

  for (genvar c = 0; c < VLINK_COPIES; c++) begin : g_vlink_copy
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        vlink_on_o[c] <= 1'b0;
      end else begin
        vlink_on_o[c] <= links_on_next;
      end
    end
  end

  for (genvar c = 0; c < LINK_COPIES; c++) begin : g_link_copy
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        links_on_copy_o[c] <= 1'b0;
      end else begin
        links_on_copy_o[c] <= links_on_next;
      end
    end
  end

  for (genvar c = 0; c < SLEEP_COPIES; c++) begin : g_sleep_copy
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sleep_copy_o[c] <= 1'b1;
      end else begin
        sleep_copy_o[c] <= sleep_next;
      end
    end
  end

  // Each vertical link drives the bond sleep straight from its own copy
  // The next value settles late in the cycle, after the tile's arrival and idle terms, so a
  // flop for it in the link would leave no setup room for the hold repair on that path.
  for (genvar c = 0; c < VLINK_COPIES; c++) begin : g_vlink_sleep
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        vlink_sleep_o[c] <= 1'b1;
      end else begin
        vlink_sleep_o[c] <= sleep_next;
      end
    end
  end

  assign sleep_o = sleep_q;
  assign links_on_o = links_on_q;

endmodule
