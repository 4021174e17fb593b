// Two-tile power tests across the bond

module tb_tile_stack;

  tb_tile_pair #(.VERTICAL(1'b1)) u_pair ();

endmodule
