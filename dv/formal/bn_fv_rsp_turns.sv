// Formal count of response VC hand-overs

module bn_fv_rsp_turns
  import bn_pkg::*;
();

  localparam int unsigned RSP_REQS = 2 * NUM_PORTS;
  localparam int unsigned COUNT_W = 5;

  // Generate the clock and a reset of two cycles
  logic clk;
  logic [1:0] reset_count;
  logic rst_n;

  initial reset_count = '0;

  bn_fv_clock u_clock (.clk(clk));

  always_ff @(posedge clk) begin
    if (reset_count != 2'd2) reset_count <= reset_count + 1'b1;
  end

  assign rst_n = reset_count == 2'd2;

  // Draw every request and every output state freely in every step
  logic [3:0][63:0] free;

  for (genvar k = 0; k < 4; k++) begin : g_free
    bn_fv_anyseq u_free (.value(free[k]));
  end

  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] req_valid;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] req_head;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] req_tail;
  port_e [NUM_PORTS-1:0][NUM_VCS-1:0] req_out;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] out_free;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] out_credit;

  assign req_valid  = free[0][27:0];
  assign req_head   = free[0][55:28];
  assign req_tail   = free[1][27:0];
  assign out_free   = free[1][55:28];
  assign out_credit = free[2][27:0];
  assign req_out    = {free[3][41:0], free[2][63:22]};

  bn_alloc u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid_i     (req_valid),
      .req_head_i      (req_head),
      .req_tail_i      (req_tail),
      .req_out_i       (req_out),
      .out_free_i      (out_free),
      .out_credit_i    (out_credit),
      .out_credit_new_i('0),
      .in_grant_o      (),
      .in_grant_vc_o   (),
      .out_grant_o     (),
      .out_grant_in_o  (),
      .out_grant_vc_o  (),
      .out_grant_tail_o(),
      .out_alloc_o     (),
      .in_owed_i       ('0),
      .in_credit_o     ()
  );

  // Choose one response VC of one input, and the output its head asks for
  logic [63:0] chosen_free;
  logic [PORT_W-1:0] chosen_in;
  logic [VC_W-1:0] chosen_vc;
  logic [$clog2(RSP_REQS)-1:0] chosen_index;
  logic [PORT_W-1:0] chosen_out;

  bn_fv_anyconst u_chosen (.value(chosen_free));

  assign chosen_in    = chosen_free[2:0];
  assign chosen_vc    = {1'b1, chosen_free[3]};
  assign chosen_index = {chosen_in, chosen_free[3]};
  assign chosen_out   = chosen_free[6:4];

  // Routes are minimal, so only Local turns back to its own port
  always_comb begin
    assume (chosen_in < NUM_PORTS);
    assume (chosen_out < NUM_PORTS);
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        assume (req_out[i][v] < NUM_PORTS);
        if (i != PORT_LOCAL) assume (req_out[i][v] != port_e'(i));
      end
    end
  end

  // Requesters of the chosen output that may ever ask it, and the number besides the chosen
  function automatic logic may_ask(input int unsigned index, input logic [PORT_W-1:0] out);
    return (out == PORT_LOCAL) || ((index / 2) != out);
  endfunction

  logic [COUNT_W-1:0] others;

  always_comb begin
    others = '0;
    for (int a = 0; a < RSP_REQS; a++) begin
      if ((a != chosen_index) && may_ask(a, chosen_out)) others = others + 1'b1;
    end
  end

  // Rank of the chosen VC among those requesters in the output's response VC arbiter
  logic [NUM_PORTS-1:0][RSP_REQS-1:0] masks;
  logic [RSP_REQS-1:0] mask;
  logic [COUNT_W-1:0] rank;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_mask
    assign masks[o] = u_alloc.g_va[o].u_rsp.mask_q;
  end

  assign mask = masks[chosen_out];

  always_comb begin
    rank = '0;
    for (int a = 0; a < RSP_REQS; a++) begin
      logic ahead;
      ahead = (mask[a] && !mask[chosen_index])
          || ((mask[a] == mask[chosen_index]) && (a < chosen_index));
      if ((a != chosen_index) && may_ask(a, chosen_out) && ahead) rank = rank + 1'b1;
    end
  end

  // Follow the chosen head from its first request to its VC grant
  // Its input port keeps the head at the front until it is read, and a head that owns no VC is
  // not read, so the head and its route hold for the whole wait.
  logic asks;
  logic wins;
  logic lost;
  logic waiting_q;
  logic [COUNT_W-1:0] losses_q;

  assign asks = u_alloc.va_req_rsp[chosen_out][chosen_index];
  assign wins = u_alloc.va_grant_rsp[chosen_out][chosen_index];
  assign lost = asks && !wins && (u_alloc.va_grant_rsp[chosen_out] != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || wins) begin
      waiting_q <= 1'b0;
      losses_q  <= '0;
    end else if (asks) begin
      waiting_q <= 1'b1;
      if (lost && losses_q != '1) losses_q <= losses_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && waiting_q) begin
      assume (req_valid[chosen_in][chosen_vc]);
      assume (req_head[chosen_in][chosen_vc]);
      assume (req_out[chosen_in][chosen_vc] == port_e'(chosen_out));
    end
  end

  // Check the mask shape, and that each other requester wins ahead of the chosen VC at most once
  function automatic logic upper_closed(input logic [RSP_REQS-1:0] bits);
    return (((bits << 1) & ~bits) & RSP_REQS'('1)) == '0;
  endfunction

  always_comb begin
    if (rst_n) begin
      rsp_turns_mask_closed : assert (upper_closed(mask));
      rsp_turns_idle : assert (waiting_q || losses_q == '0);
      rsp_turns_unowned : assert (!waiting_q || !u_alloc.active_q[chosen_in][chosen_vc]);
      rsp_turns_ranked : assert (!waiting_q || (losses_q + rank <= others));
      rsp_turns_bound : assert (losses_q <= others);
      rsp_turns_lost_late : cover (wins && (losses_q >= 3));
    end
  end

endmodule
