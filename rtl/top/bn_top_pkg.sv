// Tile and tier link bundles

package bn_top_pkg;
  import bn_pkg::*;

  // Sender to receiver half of a horizontal link
  typedef struct packed {
    logic            valid;
    logic [VC_W-1:0] vc;
    flit_t           flit;
    cost_msg_t       cost;
    logic            wake;
    logic            alive;
    logic            sleep;
  } link_fwd_t;

  // Receiver to sender half of a horizontal link
  typedef struct packed {
    logic [NUM_VCS-1:0] credit;
    logic               ready;
    logic               hold;
  } link_bwd_t;

  // Horizontal directions as indexed in the tile
  localparam int unsigned NUM_HORIZ = 4;
  localparam int unsigned DIR_EAST = 0;
  localparam int unsigned DIR_WEST = 1;
  localparam int unsigned DIR_NORTH = 2;
  localparam int unsigned DIR_SOUTH = 3;

endpackage
