// Vertical link FIFO occupancy check

module bn_vlink_fill_chk
  import bn_pkg::*;
#(
    // Largest occupancy the sender can see, from the link pair proof
    parameter int unsigned FILL_MAX = 6
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   up,
    input logic [VLINK_PTR_W-1:0] wptr,
    input logic [VLINK_PTR_W-1:0] rptr_sync
);

  typedef logic [VLINK_PTR_W-1:0] ptr_t;

  function automatic ptr_t gray_to_bin(input ptr_t gray);
    ptr_t bin;
    bin[VLINK_PTR_W-1] = gray[VLINK_PTR_W-1];
    for (int i = VLINK_PTR_W - 2; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    return bin;
  endfunction

  ptr_t fill;

  assign fill = wptr - gray_to_bin(rptr_sync);

  // Hold the sender's view of the FIFO to the proved maximum
  a_fill_max :
  assert property (@(posedge clk) disable iff (!rst_n) up |-> fill <= ptr_t'(FILL_MAX))
  else $error("bn_vlink: crossing FIFO holds %0d entries, over the proved %0d", fill, FILL_MAX);

endmodule
