// Initiator address decode

module bn_ni_init_decode
  import bn_pkg::*;
#(
    parameter logic [AXI_ADDR_W-1:0] MAP_BASE = MAP_BASE_DEFAULT,
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    parameter int unsigned MESH_Z = MESH_Z_DEFAULT
) (
    input  logic      [AXI_ADDR_W-1:0] addr,
    input  logic      [ AXI_LEN_W-1:0] len,
    output node_t                      node,
    output axi_resp_e                  resp
);

  localparam logic [COORD_W:0] LIMIT_X = (COORD_W + 1)'(MESH_X);
  localparam logic [COORD_W:0] LIMIT_Y = (COORD_W + 1)'(MESH_Y);
  localparam logic [COORD_W:0] LIMIT_Z = (COORD_W + 1)'(MESH_Z);

  logic in_window;
  logic in_mesh;

  // Split the address
  assign in_window = addr[AXI_ADDR_W-1:MAP_WINDOW_W] == MAP_BASE[AXI_ADDR_W-1:MAP_WINDOW_W];
  assign node = node_t'(addr[MAP_WINDOW_W-1:SLICE_OFFSET_W]);
  assign in_mesh = ({1'b0, node.x} < LIMIT_X) && ({1'b0, node.y} < LIMIT_Y) &&
      ({1'b0, node.z} < LIMIT_Z);

  // Unmapped wins over an oversized burst
  always_comb begin
    if (!in_window || !in_mesh) begin
      resp = RESP_DECERR;
    end else if (len >= AXI_LEN_W'(MAX_BEATS)) begin
      resp = RESP_SLVERR;
    end else begin
      resp = RESP_OKAY;
    end
  end

  // The slice offset is not decoded
  logic unused;
  assign unused = ^addr[SLICE_OFFSET_W-1:0];

endmodule
