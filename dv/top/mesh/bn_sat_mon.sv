// Selection and cost monitor

module bn_sat_mon
  import bn_pkg::*;
#(
    parameter int unsigned LOOKUPS = NUM_PORTS + 1,
    parameter int unsigned LINKS = NUM_PORTS - 1,
    // Tier clock period of the mesh testbenches in ps, to count cycles through clock gating
    parameter longint unsigned PERIOD = 2500
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input node_t                                 node_i,
    input cfg_t                                  cfg_i,
    input logic        [ LOOKUPS-1:0]            lt_head,
    input hdr_t        [ LOOKUPS-1:0]            lt_hdr,
    input port_e       [ LOOKUPS-1:0]            lt_choice,
    input port_mask_t                            tx_valid,
    input logic        [   LINKS-1:0]            rx_valid_q,
    input node_t       [   LINKS-1:0]            rx_dst_q,
    input logic        [   LINKS-1:0][COST_W-1:0] rx_value_q,
    input logic        [   LINKS-1:0]            rx_moves,
    input logic        [  COST_W-1:0]            copy_q    [LINKS][NUM_NODES],
    input logic                                  s2_valid_q,
    input node_t                                 s2_dst_q,
    input logic        [  COST_W-1:0]            count_q,
    input cost_msg_t                             cost_o
);

  import "DPI-C" function void bn_sat_mon_select(
    input int node,
    input int multi,
    input int stale,
    input int lag,
    input int differs
  );
  import "DPI-C" function void bn_sat_mon_cycle(
    input int node,
    input int sent,
    input int count,
    input int clamp,
    input int cost_valid,
    input int cost_value
  );

  localparam int unsigned AXES = 3;

  // Copy changes on a minimal axis that the rank of each destination does not show yet
  longint unsigned pending[NUM_NODES][$];

  // Choose as cost selection would from the copies held now
  function automatic port_e fresh_choice(hdr_t hdr);
    int unsigned cost[AXES];
    logic valid[AXES];
    logic unbeaten[AXES];
    port_e port[AXES];
    for (int a = 0; a < AXES; a++) begin
      valid[a] = hdr.adm[2*a+1] || hdr.adm[2*a+2];
      port[a] = hdr.adm[2*a+1] ? port_e'(2 * a + 1) : port_e'(2 * a + 2);
      cost[a] = int'(hdr.adm[2*a+1] ? copy_q[2*a][hdr.dst] : copy_q[2*a+1][hdr.dst]);
    end
    for (int a = 0; a < AXES; a++) begin
      unbeaten[a] = valid[a];
      for (int b = 0; b < AXES; b++) if (valid[b] && cost[b] < cost[a]) unbeaten[a] = 1'b0;
    end
    for (int a = 0; a < AXES; a++) if (unbeaten[a] && port[a] == hdr.pick) return hdr.pick;
    for (int a = 0; a < AXES; a++) if (unbeaten[a]) return port[a];
    return hdr.pick;
  endfunction

  always @(posedge clk) begin
    longint unsigned now;
    now = longint'($time) / PERIOD;
    if (!rst_n) begin
      for (int d = 0; d < NUM_NODES; d++) pending[d].delete();
    end else begin
      // Judge each adaptive head against the rank it read in the cycle just ended
      for (int i = 0; i < LOOKUPS; i++) begin
        if (lt_head[i] && !lt_hdr[i].ordered && cfg_i.route_mode != MODE_XYZ) begin
          int unsigned dst;
          bit multi;
          bit stale;
          bit differs;
          int lag;
          dst = int'(lt_hdr[i].dst);
          multi = $countones(lt_hdr[i].adm) > 1;
          stale = pending[dst].size() != 0;
          lag = stale ? int'(now - 64'd1 - pending[dst][0]) : 0;
          differs = multi && cfg_i.sel_mode == SEL_COST && fresh_choice(lt_hdr[i]) != lt_choice[i];
          bn_sat_mon_select(int'(node_i), int'(multi), int'(stale), lag, int'(differs));
        end
      end

      // A rank written now was computed from the copies held two cycles ago
      if (s2_valid_q) begin
        while (pending[s2_dst_q].size() != 0 && pending[s2_dst_q][0] + 64'd2 <= now)
          void'(pending[s2_dst_q].pop_front());
      end

      // Note each copy that changes on a minimal axis toward its destination
      for (int l = 0; l < LINKS; l++) begin
        if (rx_valid_q[l] && rx_moves[l] && rx_value_q[l] != copy_q[l][rx_dst_q[l]])
          pending[rx_dst_q[l]].push_back(now);
      end

      bn_sat_mon_cycle(int'(node_i), int'(tx_valid), int'(count_q), int'(cfg_i.cost_clamp),
                       int'(cost_o.valid), int'(cost_o.value));
    end
  end

endmodule

bind bn_router bn_sat_mon u_sat_mon (
    .clk       (clk),
    .rst_n     (rst_n),
    .node_i    (node_i),
    .cfg_i     (cfg_i),
    .lt_head   ({
      g_in[6].g_link.u_inport.lt_head,
      g_in[5].g_link.u_inport.lt_head,
      g_in[4].g_link.u_inport.lt_head,
      g_in[3].g_link.u_inport.lt_head,
      g_in[2].g_link.u_inport.lt_head,
      g_in[1].g_link.u_inport.lt_head,
      g_in[0].g_local.u_inport.lt_head
    }),
    .lt_hdr    ({
      g_in[6].g_link.u_inport.lt_hdr,
      g_in[5].g_link.u_inport.lt_hdr,
      g_in[4].g_link.u_inport.lt_hdr,
      g_in[3].g_link.u_inport.lt_hdr,
      g_in[2].g_link.u_inport.lt_hdr,
      g_in[1].g_link.u_inport.lt_hdr,
      g_in[0].g_local.u_inport.lt_hdr
    }),
    .lt_choice ({
      g_in[6].g_link.u_inport.lt_choice,
      g_in[5].g_link.u_inport.lt_choice,
      g_in[4].g_link.u_inport.lt_choice,
      g_in[3].g_link.u_inport.lt_choice,
      g_in[2].g_link.u_inport.lt_choice,
      g_in[1].g_link.u_inport.lt_choice,
      g_in[0].g_local.u_inport.lt_choice
    }),
    .tx_valid  (tx_valid),
    .rx_valid_q(u_cost.rx_valid_q),
    .rx_dst_q  (u_cost.rx_dst_q),
    .rx_value_q(u_cost.rx_value_q),
    .rx_moves  (u_cost.rx_moves),
    .copy_q    (u_cost.copy_q),
    .s2_valid_q(u_cost.s2_valid_q),
    .s2_dst_q  (u_cost.s2_dst_q),
    .count_q   (u_cost.count_q),
    .cost_o    (u_cost.cost_o)
);
