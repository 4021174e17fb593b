// Register block checks

module bn_csr_chk
  import bn_pkg::*;
(
    input logic        clk,
    input logic        por_n,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        all_held_idle,
    input logic        mode_write,
    input logic        mode_adopt,
    input logic        mode_default,
    input logic        mode_known,
    input logic        mode_match,
    input cfg_t        cfg
);

  logic access;
  logic por_q;

  assign access = psel && penable;

  // Track the power-on reset so the first cycle after it is not compared with reset values
  always_ff @(posedge clk) begin
    por_q <= por_n;
  end

  // APB handshake
  a_no_wait :
  assert property (@(posedge clk) access |-> pready)
  else $error("bn_csr_chk %m: wait state inserted");

  a_quiet_outside_access :
  assert property (@(posedge clk) !access |-> !pslverr && prdata == '0)
  else $error("bn_csr_chk %m: error or data outside an access phase");

  a_error_reads_zero :
  assert property (@(posedge clk) access && pslverr |-> prdata == '0)
  else $error("bn_csr_chk %m: data returned with an error");

  a_reset_error :
  assert property (@(posedge clk) access && !rst_n |-> pslverr)
  else $error("bn_csr_chk %m: access accepted in reset");

  a_misaligned :
  assert property (@(posedge clk) access && paddr[1:0] != 2'b00 |-> pslverr)
  else $error("bn_csr_chk %m: misaligned access accepted");

  a_partial_strobe :
  assert property (@(posedge clk) access && pwrite && pstrb != 4'hF |-> pslverr)
  else $error("bn_csr_chk %m: partial write accepted");

  a_known :
  assert property (@(posedge clk) disable iff (!por_n) !$isunknown({pready, pslverr, prdata, cfg}))
  else $error("bn_csr_chk %m: output unknown");

  // Sticky settings live through the tier reset
  a_sticky :
  assert property (@(posedge clk) disable iff (!por_n) !rst_n |=> $stable(
      {
        cfg.route_mode,
        cfg.sel_mode,
        mode_known,
        cfg.cost_decay_shift,
        cfg.cost_clamp,
        cfg.cost_hyst,
        cfg.gate_threshold,
        cfg.off_threshold
      }
  ))
  else $error("bn_csr_chk %m: sticky register changed in reset");

  // The mode changes only by an accepted write on a quiet network or by adoption
  a_mode_write_quiet :
  assert property (@(posedge clk) mode_write |-> all_held_idle && rst_n)
  else $error("bn_csr_chk %m: mode written without a held and idle network");

  a_mode_change :
  assert property (@(posedge clk) disable iff (!por_n || !por_q) $changed(
      {cfg.route_mode, cfg.sel_mode}
  ) |-> $past(
      mode_write || (mode_adopt && !mode_known)
  ))
  else $error("bn_csr_chk %m: mode changed without a write or an adoption");

  a_mode_known :
  assert property (@(posedge clk) disable iff (!por_n || !por_q) $rose(
      mode_known
  ) |-> $past(
      mode_write || mode_adopt || mode_default
  ))
  else $error("bn_csr_chk %m: mode became known without a source");

  a_mode_hold :
  assert property (@(posedge clk) !mode_match |-> cfg.inject_hold)
  else $error("bn_csr_chk %m: injection open with a mode disagreement");

  a_route_defined :
  assert property (@(posedge clk) disable iff (!por_n) cfg.route_mode != route_mode_e'(2'd3))
  else $error("bn_csr_chk %m: undefined routing mode");

endmodule
