// Per-ID release order

module bn_ni_init_order #(
    parameter  int unsigned SLOTS  = 32,
    parameter  int unsigned IDS    = 16,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned ID_W   = $clog2(IDS)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              alloc_valid,
    input  logic [  ID_W-1:0] alloc_id,
    input  logic [SLOT_W-1:0] alloc_slot,
    input  logic              release_valid,
    input  logic [ SLOTS-1:0] release_slot,
    output logic [ SLOTS-1:0] first_o
);

  // Every slot in a list points back at the slot ahead of it, so a release (one-hot) wakes its
  // successor through one small mux per slot and no lookup in series with the arbiter.
  logic [IDS-1:0][SLOT_W-1:0] tail_q;
  logic [SLOTS-1:0] listed_q;
  logic [SLOTS-1:0][ID_W-1:0] list_id_q;
  logic [SLOTS-1:0][SLOT_W-1:0] prev_q;
  logic [SLOTS-1:0] waiting_q;
  logic [SLOTS-1:0] first_q;

  // Find whether the new slot has a live predecessor
  logic [SLOT_W-1:0] alloc_tail;
  logic alloc_behind;

  assign alloc_tail = tail_q[alloc_id];
  assign alloc_behind = listed_q[alloc_tail] && (list_id_q[alloc_tail] == alloc_id) &&
      !(release_valid && release_slot[alloc_tail]);

  // Update the lists
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q    <= '0;
      listed_q  <= '0;
      list_id_q <= '0;
      prev_q    <= '0;
      waiting_q <= '0;
      first_q   <= '0;
    end else begin
      if (release_valid) begin
        listed_q <= listed_q & ~release_slot;
        first_q  <= first_q & ~release_slot;
        for (int s = 0; s < SLOTS; s++) begin
          if (waiting_q[s] && release_slot[prev_q[s]]) begin
            waiting_q[s] <= 1'b0;
            first_q[s]   <= 1'b1;
          end
        end
      end

      if (alloc_valid) begin
        tail_q[alloc_id]      <= alloc_slot;
        listed_q[alloc_slot]  <= 1'b1;
        list_id_q[alloc_slot] <= alloc_id;
        prev_q[alloc_slot]    <= alloc_tail;
        waiting_q[alloc_slot] <= alloc_behind;
        first_q[alloc_slot]   <= !alloc_behind;
      end
    end
  end

  assign first_o = first_q;

endmodule
