// Network smoke and first-cycle tests at 2x2x4

module tb_noc_elab_z4;

  tb_noc_elab #(.MESH_Z(4)) u_tb ();

endmodule
