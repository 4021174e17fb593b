// Lowest free slot

module bn_ni_init_slot_pick #(
    parameter  int unsigned SLOTS  = 32,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input  logic [ SLOTS-1:0] busy_i,
    output logic              free_any_o,
    output logic [ SLOTS-1:0] onehot_o,
    output logic [SLOT_W-1:0] slot_o
);

  logic [SLOTS-1:0] free;
  logic [SLOTS-1:0] free_at_or_below;

  assign free = ~busy_i;
  assign free_any_o = !(&busy_i);

  // Keep the lowest free bit, using a log-depth prefix OR so no ripple chain forms
  always_comb begin
    free_at_or_below = free;
    for (int shift = 1; shift < SLOTS; shift = shift * 2) begin
      free_at_or_below = free_at_or_below | (free_at_or_below << shift);
    end
  end

  assign onehot_o = free & ~(free_at_or_below << 1);

  // Encode the pick with one OR tree per bit
  always_comb begin
    slot_o = '0;
    for (int i = 0; i < SLOTS; i++) begin
      slot_o = slot_o | ({SLOT_W{onehot_o[i]}} & SLOT_W'(i));
    end
  end

endmodule
