// Route legality at LT

module bn_route_legal_chk
  import bn_pkg::*;
  import bn_route_model_pkg::*;
#(
    parameter int unsigned HALVES = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input node_t                    node_i,
    input route_mode_e              mode_i,
    input logic        [HALVES-1:0] lt_head,
    input hdr_t        [HALVES-1:0] lt_hdr,
    input port_e       [HALVES-1:0] lt_choice
);

  // Find the input port from the router's generate block name
  // bn_inport has no port number of its own, and the router places each one in g_in[p].
  port_e in_port;
  bit    port_known;
  int    checked;

  initial begin
    string path;
    string key;
    path       = $sformatf("%m");
    key        = "g_in[";
    port_known = 1'b0;
    in_port    = PORT_LOCAL;
    for (int i = 0; i + key.len() < path.len(); i++) begin
      if (!port_known && (path.substr(i, i + key.len() - 1) == key)) begin
        in_port    = port_e'(path[i+key.len()] - "0");
        port_known = 1'b1;
      end
    end
    if (!port_known) $error("bn_route_legal_chk %m: no input port in the instance path");
  end

  // Describe an illegal choice
  function automatic string choice_text(port_mask_t adm, node_t dst, port_e choice);
    return $sformatf("node %s in %s dst %s mode %s chose %s outside %s", node_name(node_i),
                     port_name(in_port), node_name(dst), mode_name(mode_i), port_name(choice),
                     mask_name(adm));
  endfunction

  // Check every head written at LT against the model's admissible set
  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < HALVES; h++) begin
        if (lt_head[h]) begin
          port_mask_t adm;
          adm = model_adm(node_i, lt_hdr[h].dst, in_port, mode_i);
          checked++;
          // Report through an assertion, so that $assertoff holds it while the reset is still random
          assert (adm[lt_choice[h]])
          else $error("bn_route_legal_chk %m: %s", choice_text(adm, lt_hdr[h].dst, lt_choice[h]));
        end
      end
    end
  end

endmodule
