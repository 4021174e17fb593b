// Tier register block with flat ports for layout

module bn_csr_flat
  import bn_pkg::*;
#(
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    parameter int unsigned MESH_Z = MESH_Z_DEFAULT,
    localparam int unsigned T = MESH_X * MESH_Y
) (
    input logic clk,
    input logic por_n,
    input logic rst_n,
    input logic port_open_next_i,
    input coord_t tier_id,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    output cfg_t cfg_o,
    output logic mode_known_o,
    output logic mode_known_next_o,
    output route_mode_e mode_next_o,
    input logic mode_adopt_i,
    input route_mode_e mode_adopt_value_i,
    input logic mode_default_i,
    input logic mode_match_i,
    input logic held_i,
    input logic idle_i,
    input logic all_held_idle_i,
    input logic recover_i,
    input logic [T-1:0][ROUTED_W-1:0] routed_i,
    input pwr_state_e [T-1:0] pwr_state_i,
    input logic [T-1:0] decerr_i,
    input logic [T-1:0] poison_i,
    input logic [T-1:0] stale_i
);

  bn_apb_if apb ();

  // Register port
  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.paddr = paddr;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign prdata = apb.prdata;
  assign pready = apb.pready;
  assign pslverr = apb.pslverr;

  bn_csr #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) u_csr (
      .clk(clk),
      .por_n(por_n),
      .rst_n(rst_n),
      .port_open_next_i(port_open_next_i),
      .tier_id(tier_id),
      .apb(apb),
      .cfg_o(cfg_o),
      .mode_known_o(mode_known_o),
      .mode_known_next_o(mode_known_next_o),
      .mode_next_o(mode_next_o),
      .mode_adopt_i(mode_adopt_i),
      .mode_adopt_value_i(mode_adopt_value_i),
      .mode_default_i(mode_default_i),
      .mode_match_i(mode_match_i),
      .held_i(held_i),
      .idle_i(idle_i),
      .all_held_idle_i(all_held_idle_i),
      .recover_i(recover_i),
      .routed_i(routed_i),
      .pwr_state_i(pwr_state_i),
      .decerr_i(decerr_i),
      .poison_i(poison_i),
      .stale_i(stale_i)
  );

endmodule
