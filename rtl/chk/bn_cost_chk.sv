// Cost unit checks

module bn_cost_chk
  import bn_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic      [NUM_NODES-1:0] in_mesh,
    input logic      [   COST_W-1:0] v_self,
    input logic      [   COST_W-1:0] count_q,
    input logic      [          7:0] clamp_i,
    input logic                      s3_valid_q,
    input logic      [   COST_W-1:0] s3_value,
    input cost_msg_t                 cost_o,
    input logic      [NUM_NODES-1:0] dirty_q,
    input logic      [NUM_NODES-1:0] dirty_take,
    input logic      [NUM_NODES-1:0] send_q,
    input logic      [NUM_NODES-1:0] held_q,
    input logic      [NUM_NODES-1:0] resend_q,
    input logic      [NUM_NODES-1:0] tx_take,
    input logic                      idle_o
);

  // Own entry stays at zero
  a_self_zero :
  assert property (@(posedge clk) disable iff (!rst_n) v_self == '0)
  else $error("bn_cost: V[self] is %0d", v_self);

  // Computed values saturate below the edge marker
  a_value_sat :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid_q |-> s3_value <= COST_MAX)
  else $error("bn_cost: computed value %0d above the maximum", s3_value);

  a_sent_sat :
  assert property (@(posedge clk) disable iff (!rst_n) cost_o.valid |-> cost_o.value <= COST_MAX)
  else $error("bn_cost: sent value %0d above the maximum", cost_o.value);

  // Count stays within the clamp once the clamp is steady
  a_count_clamp :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(clamp_i) |-> count_q <= clamp_i)
  else $error("bn_cost: count %0d above the clamp %0d", count_q, clamp_i);

  // One entry recomputed and one sent per cycle
  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dirty_take))
  else $error("bn_cost: more than one entry taken for recomputation");

  a_one_send :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tx_take))
  else $error("bn_cost: more than one entry taken for sending");

  // Only entries of the mesh are ever marked
  a_masks_in_mesh :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((dirty_q | send_q | held_q | resend_q) & ~in_mesh) == '0)
  else $error("bn_cost: an entry outside the mesh is marked");

  // An entry is never both due and held back
  a_send_held :
  assert property (@(posedge clk) disable iff (!rst_n) (send_q & held_q) == '0)
  else $error("bn_cost: an entry is both due and held back");

  // A pick comes from its mask
  a_take_dirty :
  assert property (@(posedge clk) disable iff (!rst_n) (dirty_take & ~dirty_q) == '0)
  else $error("bn_cost: picked an entry that is not dirty");

  a_take_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_take & ~(send_q | held_q | resend_q)) == '0)
  else $error("bn_cost: sent an entry that was not due");

  // An idle unit sends nothing in the next cycle
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle_o |=> !cost_o.valid)
  else $error("bn_cost: entry sent after idle");

endmodule

bind bn_cost bn_cost_chk u_bn_cost_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_mesh   (IN_MESH),
    .v_self    (v_q[node_i]),
    .count_q   (count_q),
    .clamp_i   (clamp_i),
    .s3_valid_q(s3_valid_q),
    .s3_value  (s3_value),
    .cost_o    (cost_o),
    .dirty_q   (dirty_q),
    .dirty_take(dirty_take),
    .send_q    (send_q),
    .held_q    (held_q),
    .resend_q  (resend_q),
    .tx_take   (tx_take),
    .idle_o    (idle_o)
);
