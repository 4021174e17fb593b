// Formal harness around the allocator

module bn_fv_alloc
  import bn_pkg::*;
();

  localparam int unsigned RSP_REQS = 2 * NUM_PORTS;
  localparam int unsigned WAIT_W = 4;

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

  logic  [NUM_PORTS-1:0]              in_grant;
  logic  [NUM_PORTS-1:0][   VC_W-1:0] in_grant_vc;
  logic  [NUM_PORTS-1:0]              out_grant;
  port_e [NUM_PORTS-1:0]              out_grant_in;
  logic  [NUM_PORTS-1:0][   VC_W-1:0] out_grant_vc;
  logic  [NUM_PORTS-1:0]              out_grant_tail;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] out_alloc;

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

  function automatic logic onehot0(input logic [31:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  // Choose one response VC of one input, and one output it may ask, to follow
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

  // Rank of the chosen VC in the chosen output's response VC arbiter: the requesters that beat it
  logic [NUM_PORTS-1:0][RSP_REQS-1:0] masks;
  logic [RSP_REQS-1:0] mask;
  logic [WAIT_W-1:0] rank;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_mask
    assign masks[o] = u_alloc.g_va[o].u_rsp.mask_q;
  end

  assign mask = masks[chosen_out];

  always_comb begin
    rank = '0;
    for (int a = 0; a < RSP_REQS; a++) begin
      if ((a != chosen_index) && ((mask[a] && !mask[chosen_index])
          || ((mask[a] == mask[chosen_index]) && (a < chosen_index)))) begin
        rank = rank + 1'b1;
      end
    end
  end

  // Count the cycles in a row that the chosen VC asks the chosen output for a VC and loses
  logic asks;
  logic wins;
  logic [WAIT_W-1:0] wait_q;

  assign asks = u_alloc.va_req_rsp[chosen_out][chosen_index];
  assign wins = u_alloc.va_grant_rsp[chosen_out][chosen_index];

  always_ff @(posedge clk) begin
    if (!rst_n || !asks || wins) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // Per-input and per-output checks
  logic [NUM_PORTS-1:0] one_grant_per_input;
  logic [NUM_PORTS-1:0] grant_has_flit;
  logic [NUM_PORTS-1:0] input_pick_onehot;
  logic [NUM_PORTS-1:0] output_pick_onehot;
  logic [NUM_PORTS-1:0] vc_grant_onehot;
  logic [NUM_PORTS-1:0] vc_column_onehot;
  logic [NUM_PORTS-1:0] grant_credit;
  logic [NUM_PORTS-1:0] grant_class;
  logic [NUM_PORTS-1:0] alloc_class;
  logic [NUM_PORTS-1:0] owned_class;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [3:0] count;
      logic [NUM_PORTS-1:0] write_column;
      logic [NUM_PORTS-1:0] read_column;
      logic [NUM_PORTS-1:0] rsp0_column;
      logic [NUM_PORTS-1:0] rsp1_column;
      count = '0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (out_grant[o] && (out_grant_in[o] == port_e'(i))) count = count + 1'b1;
        write_column[o] = u_alloc.va_grant_write[o][i];
        read_column[o]  = u_alloc.va_grant_read[o][i];
        rsp0_column[o]  = u_alloc.va_grant_rsp[o][2*i];
        rsp1_column[o]  = u_alloc.va_grant_rsp[o][2*i+1];
      end
      one_grant_per_input[i] = count == (in_grant[i] ? 4'd1 : 4'd0);
      grant_has_flit[i] = !in_grant[i] || req_valid[i][in_grant_vc[i]];
      input_pick_onehot[i] = onehot0(u_alloc.sa_pick[i]);
      vc_column_onehot[i] = onehot0(write_column) && onehot0(read_column) && onehot0(rsp0_column) &&
          onehot0(rsp1_column);

      // An owned output VC is of the input VC's own kind, and a request VC keeps its number
      owned_class[i] = 1'b1;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (u_alloc.active_q[i][v]) begin
          owned_class[i] = owned_class[i] && ((v >= VC_RSP0) ? u_alloc.out_vc_q[i][v][1]
              : (u_alloc.out_vc_q[i][v] == VC_W'(v)));
        end
      end
    end

    for (int o = 0; o < NUM_PORTS; o++) begin
      logic [VC_W-1:0] in_vc;
      in_vc = in_grant_vc[out_grant_in[o]];
      output_pick_onehot[o] = onehot0(u_alloc.sa_out_pick[o]);
      vc_grant_onehot[o] = onehot0(u_alloc.va_grant_write[o]) &&
          onehot0(u_alloc.va_grant_read[o]) && onehot0(u_alloc.va_grant_rsp[o]);
      grant_credit[o] = !out_grant[o] || out_credit[o][out_grant_vc[o]];
      grant_class[o] = !out_grant[o] || ((in_vc[1] == out_grant_vc[o][1])
          && (in_vc[1] || (in_vc == out_grant_vc[o])));

      // A request VC is allocated only to its own input VC number, a response VC to a response
      alloc_class[o] = (!out_alloc[o][VC_REQ0] || (u_alloc.va_grant_write[o] != '0))
          && (!out_alloc[o][VC_REQ1] || (u_alloc.va_grant_read[o] != '0))
          && (!(out_alloc[o][VC_RSP0] || out_alloc[o][VC_RSP1])
              || (u_alloc.va_grant_rsp[o] != '0))
          && onehot0(out_alloc[o][VC_RSP1:VC_RSP0]) &&
          ((out_alloc[o] & ~(out_free[o] & out_credit[o])) == '0);
    end
  end

  logic wait_ranked;

  assign wait_ranked = (wait_q == '0) || (32'(wait_q) + 32'(rank) <= RSP_REQS - 1);

  always_comb begin
    assume (chosen_in < NUM_PORTS);
    assume (chosen_out < NUM_PORTS);

    if (rst_n) begin
      alloc_one_grant_per_input : assert (&one_grant_per_input);
      alloc_grant_has_flit : assert (&grant_has_flit);
      alloc_input_onehot : assert (&input_pick_onehot);
      alloc_output_onehot : assert (&output_pick_onehot);
      alloc_vc_onehot : assert (&vc_grant_onehot);
      alloc_vc_column_onehot : assert (&vc_column_onehot);
      alloc_grant_credit : assert (&grant_credit);
      alloc_class_isolation : assert (&grant_class);
      alloc_vc_class : assert (&alloc_class);
      alloc_owned_class : assert (&owned_class);
      alloc_rsp_wait_ranked : assert (wait_ranked);
      alloc_rsp_wait_bound : assert (wait_q <= RSP_REQS - 1);

      alloc_cover_rsp_won_late : cover (wins && (wait_q >= 3));
      alloc_cover_rsp_moved :
      cover (in_grant[chosen_in] && (in_grant_vc[chosen_in] == chosen_vc)
          && u_alloc.active_q[chosen_in][chosen_vc]);
    end
  end

endmodule
