// Power controller models

  // Per-node controller state and each tile's reported power state
  int unsigned pctl_offs[N];
  int unsigned pctl_ons[N];
  int unsigned pctl_aborts[N];
  int unsigned pctl_errors[N];
  logic [N-1:0] pctl_powered;
  pwr_state_e tile_pwr[N];

  for (genvar z = 0; z < MESH_Z; z++) begin : g_pctl
    for (genvar t = 0; t < T; t++) begin : g_node
      localparam int unsigned Node = z * T + t;

      assign tile_pwr[Node] = g_tier[z].u_tier.tile_pwr_state[t];

      bn_pctl_model u_pctl (
          .clk(clk[z]),
          .rst_n(dev_rst_n[z]),
          .index_i(Node),
          .seed_i(Node + 301),
          .off_req(pctl_off_req[z][t]),
          .off_ack(pctl_off_ack[z][t]),
          .powered(pctl_powered[Node]),
          .off_count(pctl_offs[Node]),
          .on_count(pctl_ons[Node]),
          .abort_count(pctl_aborts[Node]),
          .errors(pctl_errors[Node])
      );

      // Report a known state once out of reset
      a_state_known :
      assert property (@(posedge clk[z]) disable iff (!dev_rst_n[z]) !$isunknown(tile_pwr[Node]))
      else fail($sformatf("node %0d: pwr_state_o unknown", Node));

      // Never claim Active or Gated while power is going, gone or coming back
      a_off_state :
      assert property (@(posedge clk[z]) disable iff (!dev_rst_n[z])
          pctl_off_req[z][t] || pctl_off_ack[z][t] |->
          tile_pwr[Node] == PWR_OFF || tile_pwr[Node] == PWR_WAKING)
      else
        fail($sformatf("node %0d: pwr_state_o %0d with off_req %0d off_ack %0d", Node,
                       tile_pwr[Node], pctl_off_req[z][t], pctl_off_ack[z][t]));
    end
  end
