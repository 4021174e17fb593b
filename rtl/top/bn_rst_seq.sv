// Tier reset sequencer

module bn_rst_seq #(
    parameter int unsigned RST_LEAD = 8
) (
    input  logic clk,
    input  logic por_in_n,
    input  logic rst_in_n,
    output logic por_n,
    output logic rst_link_n,
    output logic rst_link_next_n,
    output logic rst_next_n,
    output logic rst_n
);

  localparam int unsigned COUNT_W = $clog2(2 * RST_LEAD + 1);

  typedef enum logic [1:0] {
    SEQ_RUN,
    SEQ_LEAD,
    SEQ_HOLD
  } seq_state_e;

  logic                     por_sync_n;
  logic                     rst_sync_n;
  logic                     rst_req_n;
  logic                     por_req;
  logic                     por_hold;
  logic                     por_wait_q;
  seq_state_e               state_q;
  logic       [COUNT_W-1:0] count_q;

  // Synchronize each reset input on its own
  bn_rst_sync u_por_sync (
      .clk      (clk),
      .rst_in_n (por_in_n),
      .rst_out_n(por_sync_n)
  );

  bn_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_in_n),
      .rst_out_n(rst_sync_n)
  );

  // Combine them behind the synchronizers, as power-on reset implies the functional reset
  // Joining the pins ahead of one synchronizer would put a gate on the pin, and the two
  // synchronizers could then take one fall at different edges.
  assign rst_req_n = rst_sync_n & por_sync_n;

  // Step the link reset ahead of the core reset, for either input
  // A power-on reset that finds the core reset asserted, the hold, or no defined state restarts
  // the hold at 0, so a cold start keeps its core in reset and the link reset still lasts
  // 2 x RST_LEAD cycles after the pin. A lead count past its end, which only random flops hold,
  // ends the lead at once.
  assign por_hold  = !por_sync_n && (!rst_n || (state_q != SEQ_RUN && state_q != SEQ_LEAD));

  always_ff @(posedge clk) begin
    if (por_hold) begin
      state_q <= SEQ_HOLD;
      count_q <= '0;
    end else begin
      case (state_q)
        SEQ_RUN: begin
          count_q <= '0;
          if (!rst_req_n) begin
            state_q <= SEQ_LEAD;
          end
        end
        SEQ_LEAD: begin
          if (count_q >= COUNT_W'(RST_LEAD - 1)) begin
            state_q <= SEQ_HOLD;
            count_q <= COUNT_W'(RST_LEAD);
          end else begin
            count_q <= count_q + 1'b1;
          end
        end
        SEQ_HOLD: begin
          if (count_q != COUNT_W'(2 * RST_LEAD)) begin
            count_q <= count_q + 1'b1;
          end else if (rst_req_n) begin
            state_q <= SEQ_RUN;
          end
        end
        default: state_q <= SEQ_HOLD;
      endcase
    end
  end

  // Drive every reset from a flop
  // The next values of the link and core resets also leave the unit, so the few flops that close
  // the AXI and APB ports can change at the same edge as the resets without their nets on the
  // port outputs. The core reset falls at the last lead edge, RST_LEAD edges after the link reset.
  assign rst_link_next_n = state_q == SEQ_RUN && rst_req_n;
  assign rst_next_n = !por_hold && (state_q == SEQ_RUN
      || (state_q == SEQ_LEAD && count_q < COUNT_W'(RST_LEAD - 1)));

  // Assert the sticky reset with the core reset
  // The routing mode is a sticky register and the routers still run in the lead, so a power-on
  // reset waits there for the core reset, however short its pulse.
  assign por_req = !por_sync_n || por_wait_q;

  always_ff @(posedge clk) begin
    por_wait_q <= por_req && rst_next_n;
    por_n      <= !por_req || rst_next_n;
    rst_link_n <= rst_link_next_n;
    rst_n      <= rst_next_n;
  end

endmodule
