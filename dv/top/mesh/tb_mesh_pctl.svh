// Power controller models

  // Answer no power-off request; the tiers never raise one yet
  for (genvar z = 0; z < MESH_Z; z++) begin : g_pctl
    assign pctl_off_ack[z] = '0;

    a_no_power_off :
    assert property (@(posedge clk[z]) disable iff (!dev_rst_n[z]) pctl_off_req[z] == '0)
    else fail($sformatf("tier %0d: pctl_off_req %h", z, pctl_off_req[z]));
  end
