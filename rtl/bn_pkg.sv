// Bastnasite-NoC package

package bn_pkg;

  // Mesh geometry
  localparam int unsigned COORD_W = 2;
  localparam int unsigned NODE_W = 3 * COORD_W;
  localparam int unsigned NUM_NODES = 1 << NODE_W;
  localparam int unsigned TILES_PER_TIER = 1 << (2 * COORD_W);
  localparam int unsigned MESH_X_DEFAULT = 4;
  localparam int unsigned MESH_Y_DEFAULT = 4;
  localparam int unsigned MESH_Z_DEFAULT = 4;

  typedef logic [COORD_W-1:0] coord_t;

  typedef struct packed {
    coord_t z;
    coord_t y;
    coord_t x;
  } node_t;

  // Router ports
  localparam int unsigned NUM_PORTS = 7;
  localparam int unsigned PORT_W = 3;

  typedef enum logic [PORT_W-1:0] {
    PORT_LOCAL = 3'd0,
    PORT_EAST  = 3'd1,
    PORT_WEST  = 3'd2,
    PORT_NORTH = 3'd3,
    PORT_SOUTH = 3'd4,
    PORT_UP    = 3'd5,
    PORT_DOWN  = 3'd6
  } port_e;

  typedef logic [NUM_PORTS-1:0] port_mask_t;

  // Virtual channels
  localparam int unsigned NUM_VCS = 4;
  localparam int unsigned VC_W = 2;

  typedef enum logic [VC_W-1:0] {
    VC_REQ0 = 2'd0,
    VC_REQ1 = 2'd1,
    VC_RSP0 = 2'd2,
    VC_RSP1 = 2'd3
  } vc_e;

  typedef enum logic {
    CLASS_REQ = 1'b0,
    CLASS_RSP = 1'b1
  } class_e;

  // Buffer depths in flits per VC
  localparam int unsigned DEPTH_HORIZ = 5;
  localparam int unsigned DEPTH_VERT = 8;
  localparam int unsigned DEPTH_LOCAL = 5;
  localparam int unsigned DEPTH_EJECT = 5;
  localparam int unsigned CREDIT_W = 4;

  // Routing and selection modes
  typedef enum logic [1:0] {
    MODE_BALANCED = 2'd0,
    MODE_CONV     = 2'd1,
    MODE_XYZ      = 2'd2
  } route_mode_e;

  typedef enum logic {
    SEL_COST   = 1'b0,
    SEL_BUFFER = 1'b1
  } sel_mode_e;

  // AXI4 widths
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned MAX_BEATS = 8;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10
  } axi_burst_e;

  // Address map
  localparam logic [AXI_ADDR_W-1:0] MAP_BASE_DEFAULT = 32'h8000_0000;
  localparam int unsigned SLICE_OFFSET_W = 20;
  localparam int unsigned MAP_WINDOW_W = SLICE_OFFSET_W + NODE_W;

  // Initiator bookkeeping
  localparam int unsigned READ_SLOTS = 32;
  localparam int unsigned WRITE_SLOTS = 32;
  localparam int unsigned TAG_W = 5;
  localparam int unsigned EPOCH_W = 4;

  // Flit. The formal file lists narrow the data and side fields to the header and a tag,
  // because a router and a vertical link never read the rest of a flit.
`ifdef BN_FLIT_DATA_W
  localparam int unsigned FLIT_DATA_W = `BN_FLIT_DATA_W;
`else
  localparam int unsigned FLIT_DATA_W = 256;
`endif
`ifdef BN_FLIT_SIDE_W
  localparam int unsigned FLIT_SIDE_W = `BN_FLIT_SIDE_W;
`else
  localparam int unsigned FLIT_SIDE_W = 32;
`endif

  typedef struct packed {
    logic                   head;
    logic                   tail;
    logic                   poison;
    logic [FLIT_SIDE_W-1:0] side;
    logic [FLIT_DATA_W-1:0] payload;
  } flit_t;

  localparam int unsigned FLIT_W = $bits(flit_t);

  // Packet types
  typedef enum logic [1:0] {
    PKT_RD_REQ = 2'd0,
    PKT_WR_REQ = 2'd1,
    PKT_RD_RSP = 2'd2,
    PKT_WR_RSP = 2'd3
  } pkt_e;

  // Head flit payload; the last field sits at bit 0
  localparam int unsigned HDR_USED_W = 2 + 2 * NODE_W + NUM_PORTS + PORT_W + 1 + TAG_W + EPOCH_W
      + AXI_ID_W + AXI_ADDR_W + AXI_LEN_W + 3 + 2 + 4 + 3 + 4 + 1 + 2;
  localparam int unsigned HDR_RSVD_W = FLIT_DATA_W - HDR_USED_W;

  typedef struct packed {
    logic [HDR_RSVD_W-1:0] rsvd;
    logic [1:0]            resp;
    logic                  lock;
    logic [3:0]            qos;
    logic [2:0]            prot;
    logic [3:0]            cache;
    logic [1:0]            burst;
    logic [2:0]            size;
    logic [AXI_LEN_W-1:0]  len;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_ID_W-1:0]   id;
    logic [EPOCH_W-1:0]    epoch;
    logic [TAG_W-1:0]      tag;
    logic                  ordered;
    port_e                 pick;
    port_mask_t            adm;
    node_t                 src;
    node_t                 dst;
    pkt_e                  ptype;
  } hdr_t;

  // Data flit side field: write strobes, or the read response code in the low bits
  localparam int unsigned SIDE_RESP_LSB = 0;

  // Cost network
  localparam int unsigned COST_W = 8;
  localparam logic [COST_W-1:0] COST_MAX = 8'd254;
  localparam logic [COST_W-1:0] COST_NONE = 8'd255;
  localparam int unsigned ROUTED_W = 3;

  // Selection rank of the three minimal axes toward one destination. Each field compares two
  // axes: 2'b01 the first is strictly cheaper, 2'b10 the second is, 2'b00 they are equal.
  typedef struct packed {
    logic [1:0] yz;
    logic [1:0] xz;
    logic [1:0] xy;
  } rank_t;

  localparam int unsigned RANK_W = $bits(rank_t);

  typedef struct packed {
    logic              valid;
    node_t             dst;
    logic [COST_W-1:0] value;
  } cost_msg_t;

  // Power states
  typedef enum logic [1:0] {
    PWR_ACTIVE = 2'd0,
    PWR_GATED  = 2'd1,
    PWR_OFF    = 2'd2,
    PWR_WAKING = 2'd3
  } pwr_state_e;

  // Run-time configuration driven by the register block
  typedef struct packed {
    route_mode_e route_mode;
    sel_mode_e   sel_mode;
    logic        inject_hold;
    logic [3:0]  cost_decay_shift;
    logic [7:0]  cost_clamp;
    logic [7:0]  cost_hyst;
    logic [15:0] gate_threshold;
    logic [23:0] off_threshold;
  } cfg_t;

  // Vertical link crossing entry
  typedef struct packed {
    logic            flit_valid;
    logic [VC_W-1:0] vc;
    flit_t           flit;
    cost_msg_t       cost;
  } vlink_entry_t;

  localparam int unsigned VLINK_FIFO_DEPTH = 8;
  localparam int unsigned VLINK_PTR_W = 4;

  // One direction of the bond between two tiers, per tile
  typedef struct packed {
    logic                   alive;
    logic                   wake;
    logic                   sleep;
    logic [VLINK_PTR_W-1:0] wptr_gray;
    vlink_entry_t           entry;
  } bond_fwd_t;

  typedef struct packed {
    logic                             alive;
    logic                             hold;
    logic [VLINK_PTR_W-1:0]           rptr_gray;
    logic [NUM_VCS-1:0][CREDIT_W-1:0] credit_gray;
  } bond_bwd_t;

  // Tier-wide status exchanged over the bond
  typedef struct packed {
    logic        in_reset;
    logic        busy;
    logic        held_busy;
    route_mode_e mode;
  } bond_tier_t;

  // Helpers
  function automatic class_e vc_class(input logic [VC_W-1:0] vc);
    return class_e'(vc[1]);
  endfunction

  function automatic port_e port_opposite(input port_e port);
    case (port)
      PORT_EAST:  return PORT_WEST;
      PORT_WEST:  return PORT_EAST;
      PORT_NORTH: return PORT_SOUTH;
      PORT_SOUTH: return PORT_NORTH;
      PORT_UP:    return PORT_DOWN;
      PORT_DOWN:  return PORT_UP;
      default:    return PORT_LOCAL;
    endcase
  endfunction

  function automatic node_t node_step(input node_t node, input port_e port);
    node_t next;
    next = node;
    case (port)
      PORT_EAST:  next.x = node.x + 1'b1;
      PORT_WEST:  next.x = node.x - 1'b1;
      PORT_NORTH: next.y = node.y + 1'b1;
      PORT_SOUTH: next.y = node.y - 1'b1;
      PORT_UP:    next.z = node.z + 1'b1;
      PORT_DOWN:  next.z = node.z - 1'b1;
      default:    next = node;
    endcase
    return next;
  endfunction

  // Axis a runs through ports 2a + 1 (increasing coordinate) and 2a + 2
  function automatic coord_t axis_coord(input node_t node, input int unsigned axis);
    case (axis)
      0:       return node.x;
      1:       return node.y;
      default: return node.z;
    endcase
  endfunction

endpackage
