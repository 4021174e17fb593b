// APB4 protocol checker

module bn_apb_chk #(
    parameter int unsigned MAX_WAIT = 0,
    parameter int unsigned RESET_SETTLE = 4
) (
    input int unsigned        index_i,
    input logic               clk,
    input logic               pin_rst_n,
    input logic               psel,
    input logic               penable,
    input logic               pwrite,
    input logic        [11:0] paddr,
    input logic        [31:0] pwdata,
    input logic        [ 3:0] pstrb,
    input logic        [ 2:0] pprot,
    input logic        [31:0] prdata,
    input logic               pready,
    input logic               pslverr
);

  int unsigned flag_count;
  int unsigned waited;
  int unsigned reset_age;
  bit          started;

  // Name the test in the failure line before stopping
  function automatic void flag(string msg);
    flag_count++;
    if (bn_dv_pkg::test_name != "") $display("TEST FAILED %s: %s", bn_dv_pkg::test_name, msg);
    $error("%s", msg);
  endfunction

  // Count wait states and how long the reset pin has been low
  initial begin
    flag_count = 0;
    waited = 0;
    reset_age = 0;
    started = 1'b0;
  end

  always @(posedge clk) begin
    started <= 1'b1;
    if (psel && penable && !pready) waited <= waited + 1;
    else waited <= 0;
    if (!pin_rst_n) reset_age <= reset_age + 1;
    else reset_age <= 0;
  end

  // Manager side: setup then access, control stable through the transfer
  a_penable_with_psel :
  assert property (@(posedge clk) disable iff (!started) penable |-> psel)
  else flag($sformatf("tier %0d APB: PENABLE without PSEL", index_i));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!started) psel && !penable |=> psel && penable)
  else flag($sformatf("tier %0d APB: setup phase not followed by access phase", index_i));

  a_stable_into_access :
  assert property (@(posedge clk) disable iff (!started) psel && !penable |=> $stable(
      {pwrite, paddr, pwdata, pstrb, pprot}
  ))
  else flag($sformatf("tier %0d APB: control changed between setup and access", index_i));

  a_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!started) psel && penable && !pready |=>
      psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb, pprot}
  ))
  else flag($sformatf("tier %0d APB: transfer changed or dropped before PREADY", index_i));

  a_access_ends :
  assert property (@(posedge clk) disable iff (!started) psel && penable && pready |=> !penable)
  else flag($sformatf("tier %0d APB: PENABLE held after the transfer ended", index_i));

  a_read_strobe_zero :
  assert property (@(posedge clk) disable iff (!started) psel && !pwrite |-> pstrb == 4'h0)
  else flag($sformatf("tier %0d APB: PSTRB not zero on a read", index_i));

  // Subordinate side: no more than MAX_WAIT wait states, known responses
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!started) psel && penable |-> waited <= MAX_WAIT)
  else flag($sformatf("tier %0d APB: more than %0d wait states", index_i, MAX_WAIT));

  a_ready_known :
  assert property (@(posedge clk) disable iff (!started) psel && penable |-> !$isunknown(
      {pready, pslverr}
  ))
  else flag($sformatf("tier %0d APB: PREADY or PSLVERR unknown in the access phase", index_i));

  a_rdata_known :
  assert property (@(posedge clk) disable iff (!started) psel && penable && pready && !pwrite
      |-> !$isunknown(
      prdata
  ))
  else flag($sformatf("tier %0d APB: PRDATA unknown at the end of a read", index_i));

  a_quiet_outside_access :
  assert property (@(posedge clk) disable iff (!started) !(psel && penable) |->
      prdata == 32'h0 && !pslverr)
  else flag($sformatf("tier %0d APB: PRDATA or PSLVERR not 0 outside an access phase", index_i));

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!started) psel && penable && pready && pslverr &&
      !pwrite |-> prdata == 32'h0)
  else
    flag($sformatf(
         "tier %0d APB: read at %03h answered PSLVERR with data %08h", index_i, paddr, prdata));

  // A transfer well inside a reset answers PSLVERR and reads 0
  a_reset_error :
  assert property (@(posedge clk) disable iff (!started) psel && penable && pready &&
      reset_age >= RESET_SETTLE |-> pslverr && (pwrite || prdata == 32'h0))
  else
    flag($sformatf(
         "tier %0d APB: transfer in reset at %03h not answered PSLVERR with 0", index_i, paddr));

endmodule
