// Router buffer depths

package bn_router_pkg;
  import bn_pkg::*;

  // Receiver depth behind each output
  function automatic int unsigned out_depth(input port_e port);
    case (port)
      PORT_LOCAL:         return DEPTH_EJECT;
      PORT_UP, PORT_DOWN: return DEPTH_VERT;
      default:            return DEPTH_HORIZ;
    endcase
  endfunction

  // Buffer depth of each input
  function automatic int unsigned in_depth(input port_e port);
    case (port)
      PORT_LOCAL:         return DEPTH_LOCAL;
      PORT_UP, PORT_DOWN: return DEPTH_VERT;
      default:            return DEPTH_HORIZ;
    endcase
  endfunction

endpackage
