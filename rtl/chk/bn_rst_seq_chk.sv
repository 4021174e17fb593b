// Reset sequencer checks

module bn_rst_seq_chk #(
    parameter int unsigned RST_LEAD = 8
) (
    input logic clk,
    input logic por_n,
    input logic rst_link_n,
    input logic rst_n
);

  int unsigned lead_q;
  int unsigned hold_q;

  // Count link-only and core reset cycles
  always_ff @(posedge clk) begin
    lead_q <= (!rst_link_n && rst_n) ? lead_q + 1 : 0;
    hold_q <= !rst_n ? hold_q + 1 : 0;
  end

  a_core_inside_link :
  assert property (@(posedge clk) !rst_n |-> !rst_link_n)
  else $error("bn_rst_seq_chk %m: core reset without the link reset");

  a_lead :
  assert property (@(posedge clk) disable iff (!por_n) $fell(rst_n) |-> lead_q >= RST_LEAD)
  else $error("bn_rst_seq_chk %m: core reset after %0d link-only cycles", lead_q);

  a_hold :
  assert property (@(posedge clk) disable iff (!por_n) $rose(rst_n) |-> hold_q >= RST_LEAD)
  else $error("bn_rst_seq_chk %m: core reset released after %0d cycles", hold_q);

  a_release_together :
  assert property (@(posedge clk) $rose(rst_link_n) |-> $rose(rst_n))
  else $error("bn_rst_seq_chk %m: link reset released apart from the core reset");

endmodule
