// Round-robin arbiter with two priority levels

module bn_alloc_rr #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req_high,
    input  logic [N-1:0] req_low,
    input  logic         advance,
    input  logic         clock_en,
    output logic [N-1:0] grant,
    output logic         grant_high
);

  // Requesters above the last winner
  logic [N-1:0] mask_q;

  // Order every pair from the registered mask alone
  // A requester beats another when only it lies above the last winner, or when both lie on the
  // same side and its index is lower. The order settles from the register, so a late request
  // passes one AND plane rather than a priority search.
  logic [N-1:0][N-1:0] beats;

  always_comb begin
    for (int a = 0; a < N; a++) begin
      for (int b = 0; b < N; b++) begin
        beats[a][b] = (mask_q[a] && !mask_q[b]) || ((mask_q[a] == mask_q[b]) && (a < b));
      end
    end
  end

  // Grant each level to the requester that nothing of its level beats
  logic [N-1:0] high_grant;
  logic [N-1:0] low_grant;

  always_comb begin
    for (int b = 0; b < N; b++) begin
      high_grant[b] = req_high[b];
      low_grant[b]  = req_low[b];
      for (int a = 0; a < N; a++) begin
        if (a != b) begin
          high_grant[b] = high_grant[b] && !(req_high[a] && beats[a][b]);
          low_grant[b]  = low_grant[b] && !(req_low[a] && beats[a][b]);
        end
      end
    end
  end

  assign grant_high = |req_high;
  assign grant      = grant_high ? high_grant : low_grant;

  // Move priority past the winner
  // The clock runs while clock_en, an early superset of the requests, is set, and the late
  // advance only holds the mask, so no arbiter result reaches the clock-gate enable.
  logic any_request;
  logic [N-1:0] mask_next;
  logic mask_clk;

  assign any_request = (|req_high) || (|req_low);

  always_comb begin
    for (int k = 0; k < N; k++) begin
      mask_next[k] = |(grant & ((N'(1) << k) - N'(1)));
    end
  end

  bn_clk_gate u_cg (
      .clk    (clk),
      .en     (!rst_n || clock_en),
      .test_en(1'b0),
      .gclk   (mask_clk)
  );

  always_ff @(posedge mask_clk) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && any_request) begin
      mask_q <= mask_next;
    end
  end

endmodule
