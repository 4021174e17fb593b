// Register port drivers

  // Hold every register port idle
  for (genvar z = 0; z < MESH_Z; z++) begin : g_apb
    assign psel[z] = 1'b0;
    assign penable[z] = 1'b0;
    assign pwrite[z] = 1'b0;
    assign paddr[z] = '0;
    assign pwdata[z] = '0;
    assign pstrb[z] = '0;
    assign pprot[z] = '0;
  end
