// Small mesh testbench

module tb_mesh_small;

  tb_mesh #(
      .MESH_X(2),
      .MESH_Y(2),
      .MESH_Z(4)
  ) u_mesh ();

endmodule
