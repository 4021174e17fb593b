// Tier register block

module bn_csr
  import bn_pkg::*;
#(
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    parameter int unsigned MESH_Z = MESH_Z_DEFAULT,
    localparam int unsigned T = MESH_X * MESH_Y
) (
    input logic   clk,
    input logic   por_n,
    input logic   rst_n,
    input logic   port_open_next_i,
    input coord_t tier_id,

    bn_apb_if.subordinate apb,

    // Configuration for every tile of the tier
    output cfg_t cfg_o,

    // Mode agreement with the neighbor tiers
    output logic        mode_known_o,
    output logic        mode_known_next_o,
    output route_mode_e mode_next_o,
    input  logic        mode_adopt_i,
    input  route_mode_e mode_adopt_value_i,
    input  logic        mode_default_i,
    input  logic        mode_match_i,

    // Tier status
    input logic held_i,
    input logic idle_i,
    input logic all_held_idle_i,
    input logic recover_i,

    // Per-tile events
    input logic       [T-1:0][ROUTED_W-1:0] routed_i,
    input pwr_state_e [T-1:0]               pwr_state_i,
    input logic       [T-1:0]               decerr_i,
    input logic       [T-1:0]               poison_i,
    input logic       [T-1:0]               stale_i
);

  localparam int unsigned DATA_W = 32;
  localparam int unsigned WORD_W = 10;
  localparam int unsigned ROUTER_W = 4;
  localparam int unsigned EVENT_W = $clog2(T + 1);

  // Register offsets in words
  localparam logic [WORD_W-1:0] WORD_ID = 10'h000;
  localparam logic [WORD_W-1:0] WORD_VERSION = 10'h001;
  localparam logic [WORD_W-1:0] WORD_GEOMETRY = 10'h002;
  localparam logic [WORD_W-1:0] WORD_MODE = 10'h004;
  localparam logic [WORD_W-1:0] WORD_HOLD = 10'h005;
  localparam logic [WORD_W-1:0] WORD_COST_CFG = 10'h008;
  localparam logic [WORD_W-1:0] WORD_GATE_THRESHOLD = 10'h009;
  localparam logic [WORD_W-1:0] WORD_OFF_THRESHOLD = 10'h00A;
  localparam logic [WORD_W-1:0] WORD_STATUS = 10'h00C;
  localparam logic [WORD_W-1:0] WORD_PWR_STATE = 10'h00D;
  localparam logic [WORD_W-1:0] WORD_DECERR_COUNT = 10'h010;
  localparam logic [WORD_W-1:0] WORD_POISON_COUNT = 10'h011;
  localparam logic [WORD_W-1:0] WORD_STALE_COUNT = 10'h012;

  // Per-router counter banks, selected by the word address above the router index
  localparam logic [WORD_W-ROUTER_W-1:0] BANK_ROUTED_FLITS = 6'h04;
  localparam logic [WORD_W-ROUTER_W-1:0] BANK_SLEEP_CYCLES = 6'h06;

  // Identification and reset values
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h424E_4F43;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam route_mode_e ROUTE_RESET = MODE_BALANCED;
  localparam sel_mode_e SEL_RESET = SEL_COST;
  localparam logic [3:0] DECAY_SHIFT_RESET = 4'd4;
  localparam logic [7:0] CLAMP_RESET = 8'd16;
  localparam logic [7:0] HYST_RESET = 8'd1;
  localparam logic [15:0] GATE_THRESHOLD_RESET = 16'd16;
  localparam logic [23:0] OFF_THRESHOLD_RESET = 24'd65536;

  // Register state
  route_mode_e route_mode_q;
  sel_mode_e sel_mode_q;
  logic mode_known_q;
  logic [3:0] decay_shift_q;
  logic [7:0] clamp_q;
  logic [7:0] hyst_q;
  logic [15:0] gate_threshold_q;
  logic [23:0] off_threshold_q;
  logic hold_q;
  logic [4:0] status_q;
  pwr_state_e [T-1:0] pwr_state_q;
  route_mode_e route_mode_next;
  sel_mode_e sel_mode_next;
  logic mode_known_next;

  // Close the port from the first cycle of the tier reset
  // The flop is loaded from the next value of the port-open condition, so it falls at the same
  // edge as the reset and keeps the reset net off PSLVERR, PRDATA and the next mode.
  logic open_q;

  always_ff @(posedge clk) begin
    if (!port_open_next_i) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // Decode the access
  logic access;
  logic [WORD_W-1:0] word;
  logic [ROUTER_W-1:0] router;
  logic router_present;
  logic hit_routed;
  logic hit_sleep;
  logic defined;
  logic writable;
  logic value_error;
  logic error;
  logic write_ok;
  logic read_ok;

  assign access = apb.psel && apb.penable;
  assign word   = apb.paddr[11:2];
  assign router = word[ROUTER_W-1:0];

  if (T < (1 << ROUTER_W)) begin : g_partial
    assign router_present = router < ROUTER_W'(T);
  end else begin : g_full
    assign router_present = 1'b1;
  end

  assign hit_routed = (word[WORD_W-1:ROUTER_W] == BANK_ROUTED_FLITS) && router_present;
  assign hit_sleep  = (word[WORD_W-1:ROUTER_W] == BANK_SLEEP_CYCLES) && router_present;

  always_comb begin
    defined  = 1'b1;
    writable = 1'b1;
    case (word)
      WORD_ID, WORD_VERSION, WORD_GEOMETRY, WORD_STATUS, WORD_PWR_STATE: writable = 1'b0;
      WORD_MODE, WORD_HOLD, WORD_COST_CFG, WORD_GATE_THRESHOLD, WORD_OFF_THRESHOLD: ;
      WORD_DECERR_COUNT, WORD_POISON_COUNT, WORD_STALE_COUNT: ;
      default: defined = hit_routed || hit_sleep;
    endcase
  end

  // A mode write needs a defined route and a held and idle network
  assign value_error = (word == WORD_MODE) && ((apb.pwdata[1:0] == 2'd3) || !all_held_idle_i);

  assign error = !open_q || (apb.paddr[1:0] != 2'b00) || !defined ||
      (apb.pwrite && ((apb.pstrb != 4'hF) || !writable || value_error));

  assign write_ok = access && apb.pwrite && !error;
  assign read_ok = access && !apb.pwrite && !error;

  // Choose the next mode
  // The mode agreement in bn_recover is a flop loaded from these, so it changes at the same edge
  // as the mode. The power-on reset is left to the flops' own reset. It differs from these only
  // in a power-on reset, and bn_recover is then held in its link reset.
  always_comb begin
    route_mode_next = route_mode_q;
    sel_mode_next   = sel_mode_q;
    mode_known_next = mode_known_q;
    if (write_ok && word == WORD_MODE) begin
      route_mode_next = route_mode_e'(apb.pwdata[1:0]);
      sel_mode_next   = sel_mode_e'(apb.pwdata[4]);
      mode_known_next = 1'b1;
    end else if (open_q && !mode_known_q && mode_adopt_i) begin
      route_mode_next = mode_adopt_value_i;
      mode_known_next = 1'b1;
    end else if (open_q && !mode_known_q && mode_default_i) begin
      mode_known_next = 1'b1;
    end
  end

  // Sticky settings, reset by power-on only
  always_ff @(posedge clk) begin
    if (!por_n) begin
      route_mode_q     <= ROUTE_RESET;
      sel_mode_q       <= SEL_RESET;
      mode_known_q     <= 1'b0;
      decay_shift_q    <= DECAY_SHIFT_RESET;
      clamp_q          <= CLAMP_RESET;
      hyst_q           <= HYST_RESET;
      gate_threshold_q <= GATE_THRESHOLD_RESET;
      off_threshold_q  <= OFF_THRESHOLD_RESET;
    end else begin
      route_mode_q <= route_mode_next;
      sel_mode_q   <= sel_mode_next;
      mode_known_q <= mode_known_next;

      if (write_ok && word == WORD_COST_CFG) begin
        decay_shift_q <= apb.pwdata[3:0];
        clamp_q       <= apb.pwdata[15:8];
        hyst_q        <= apb.pwdata[23:16];
      end

      if (write_ok && word == WORD_GATE_THRESHOLD) begin
        gate_threshold_q <= apb.pwdata[15:0];
      end

      if (write_ok && word == WORD_OFF_THRESHOLD) begin
        off_threshold_q <= apb.pwdata[23:0];
      end
    end
  end

  // Injection hold and status, reset with the tier
  // Register the tile status before the read multiplexer, because the far end of each of these
  // pins keeps the tile's own port budget
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q      <= 1'b0;
      status_q    <= '0;
      pwr_state_q <= '{default: PWR_ACTIVE};
    end else begin
      if (write_ok && word == WORD_HOLD) begin
        hold_q <= apb.pwdata[0];
      end
      status_q    <= {!mode_match_i, recover_i, all_held_idle_i, idle_i, held_i};
      pwr_state_q <= pwr_state_i;
    end
  end

  // Count events of the whole tier
  logic [EVENT_W-1:0] decerr_sum;
  logic [EVENT_W-1:0] poison_sum;
  logic [EVENT_W-1:0] stale_sum;
  logic [ DATA_W-1:0] decerr_count;
  logic [ DATA_W-1:0] poison_count;
  logic [ DATA_W-1:0] stale_count;

  always_comb begin
    decerr_sum = '0;
    poison_sum = '0;
    stale_sum  = '0;
    for (int t = 0; t < T; t++) begin
      decerr_sum = decerr_sum + EVENT_W'(decerr_i[t]);
      poison_sum = poison_sum + EVENT_W'(poison_i[t]);
      stale_sum  = stale_sum + EVENT_W'(stale_i[t]);
    end
  end

  bn_csr_counter #(
      .INC_W(EVENT_W)
  ) u_decerr_count (
      .clk    (clk),
      .rst_n  (rst_n),
      .inc_i  (decerr_sum),
      .clear_i(write_ok && word == WORD_DECERR_COUNT),
      .count_o(decerr_count)
  );

  bn_csr_counter #(
      .INC_W(EVENT_W)
  ) u_poison_count (
      .clk    (clk),
      .rst_n  (rst_n),
      .inc_i  (poison_sum),
      .clear_i(write_ok && word == WORD_POISON_COUNT),
      .count_o(poison_count)
  );

  bn_csr_counter #(
      .INC_W(EVENT_W)
  ) u_stale_count (
      .clk    (clk),
      .rst_n  (rst_n),
      .inc_i  (stale_sum),
      .clear_i(write_ok && word == WORD_STALE_COUNT),
      .count_o(stale_count)
  );

  // Count per router
  logic [T-1:0][DATA_W-1:0] routed_count;
  logic [T-1:0][DATA_W-1:0] sleep_count;
  logic [2*T-1:0] pwr_state_bits;

  for (genvar t = 0; t < T; t++) begin : g_router
    logic asleep;

    assign asleep = (pwr_state_i[t] == PWR_GATED) || (pwr_state_i[t] == PWR_OFF);
    assign pwr_state_bits[2*t+:2] = pwr_state_q[t];

    bn_csr_counter #(
        .INC_W(ROUTED_W)
    ) u_routed_count (
        .clk    (clk),
        .rst_n  (rst_n),
        .inc_i  (routed_i[t]),
        .clear_i(write_ok && hit_routed && router == ROUTER_W'(t)),
        .count_o(routed_count[t])
    );

    bn_csr_counter #(
        .INC_W(1)
    ) u_sleep_count (
        .clk    (clk),
        .rst_n  (rst_n),
        .inc_i  (asleep),
        .clear_i(write_ok && hit_sleep && router == ROUTER_W'(t)),
        .count_o(sleep_count[t])
    );
  end

  // Select the read data
  logic [DATA_W-1:0] read_data;
  logic [DATA_W-1:0] geometry;

  assign geometry = DATA_W'({tier_id, 5'd0, 3'(MESH_Z), 1'b0, 3'(MESH_Y), 1'b0, 3'(MESH_X)});

  always_comb begin
    case (word)
      WORD_ID: read_data = ID_VALUE;
      WORD_VERSION: read_data = VERSION_VALUE;
      WORD_GEOMETRY: read_data = geometry;
      WORD_MODE: read_data = DATA_W'({sel_mode_q, 2'b00, route_mode_q});
      WORD_HOLD: read_data = DATA_W'(hold_q);
      WORD_COST_CFG: read_data = DATA_W'({hyst_q, clamp_q, 4'd0, decay_shift_q});
      WORD_GATE_THRESHOLD: read_data = DATA_W'(gate_threshold_q);
      WORD_OFF_THRESHOLD: read_data = DATA_W'(off_threshold_q);
      WORD_STATUS: read_data = DATA_W'(status_q);
      WORD_PWR_STATE: read_data = DATA_W'(pwr_state_bits);
      WORD_DECERR_COUNT: read_data = decerr_count;
      WORD_POISON_COUNT: read_data = poison_count;
      WORD_STALE_COUNT: read_data = stale_count;
      default: begin
        if (hit_routed) begin
          read_data = routed_count[router];
        end else if (hit_sleep) begin
          read_data = sleep_count[router];
        end else begin
          read_data = '0;
        end
      end
    endcase
  end

  // Complete every transfer in its access phase
  assign apb.pready = 1'b1;
  assign apb.pslverr = access && error;
  assign apb.prdata = read_ok ? read_data : '0;

  // Drive the configuration
  assign cfg_o = '{
          route_mode: route_mode_q,
          sel_mode: sel_mode_q,
          inject_hold: hold_q || !mode_match_i,
          cost_decay_shift: decay_shift_q,
          cost_clamp: clamp_q,
          cost_hyst: hyst_q,
          gate_threshold: gate_threshold_q,
          off_threshold: off_threshold_q
      };

  assign mode_known_o = mode_known_q;
  assign mode_known_next_o = mode_known_next;
  assign mode_next_o = route_mode_next;

  // The protection type and the top write data byte have no effect on this block
  logic unused_apb;
  assign unused_apb = ^{apb.pprot, apb.pwdata[31:24]};

endmodule
