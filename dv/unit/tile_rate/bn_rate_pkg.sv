// Tile rate testbench package

package bn_rate_pkg;
  import bn_pkg::*;
  import bn_dv_pkg::*;

  localparam int unsigned PERIOD = 2500;
  localparam int unsigned GROUPS = 2;
  localparam int unsigned LENGTH = 4;
  localparam int unsigned PORTS = GROUPS * LENGTH;
  localparam int unsigned LINKS = PORTS * NUM_PORTS;
  localparam int unsigned GROUP_ROW = 0;
  localparam int unsigned GROUP_COLUMN = 1;
  localparam int unsigned LINE_BYTES = 256;

  // One AXI transaction from an initiator port to a slice
  class bn_rate_txn;
    bit               write;
    int unsigned      group;
    int unsigned      src;
    int unsigned      dst;
    id_t              id;
    addr_t            addr;
    logic       [7:0] len;
    data_t            data     [$];
    strb_t            strb     [$];
    data_t            expected   [$];
    int unsigned      beats_seen;
    bit               done;

    // Port events, each timed at the clock edge that samples it
    time              t_accept;
    time              t_slice;
    time              t_slice_done;
    time              t_answer;

    function string describe();
      return $sformatf("%s %0d beat%s %s %0d to %0d, addr %08h", write ? "write" : "read",
                       int'(len) + 1, len == 0 ? "" : "s", group == GROUP_ROW ? "row" : "column",
                       src, dst, addr);
    endfunction
  endclass

  // One head flit seen at a tile output
  typedef struct {
    time         t;
    int unsigned group;
    int unsigned tile;
    port_e       port;
    logic [1:0]  vc;
    hdr_t        hdr;
  } sighting_t;

  int unsigned errors = 0;
  bit monitors_on = 1'b0;
  bit log_heads = 1'b0;
  sighting_t sightings[$];

  // Work for the port models, per group and tile
  bn_rate_txn wr_issue[PORTS][$];
  bn_rate_txn rd_issue[PORTS][$];

  // Requests on their way to each slice, in issue order
  bn_rate_txn wr_pending[PORTS][$];
  bn_rate_txn rd_pending[PORTS][$];

  // Contents every slice must hold, by beat address
  data_t shadow[PORTS][addr_t];

  // Flit counts over a measuring window, per output link
  bit window_open[LINKS];
  int unsigned window_cycles[LINKS];
  int unsigned window_flits[LINKS];
  int unsigned link_flits[LINKS];
  time link_last[LINKS];

  function automatic void fail(string message);
    errors++;
    $display("%0t ERROR %s", $time, message);
  endfunction

  function automatic int unsigned port_index(int unsigned group, int unsigned tile);
    return group * LENGTH + tile;
  endfunction

  function automatic int unsigned link_index(int unsigned group, int unsigned tile, port_e port);
    return port_index(group, tile) * NUM_PORTS + int'(port);
  endfunction

  function automatic node_t node_of(int unsigned group, int unsigned tile);
    node_t node;
    node = '0;
    if (group == GROUP_ROW) node.x = coord_t'(tile);
    else node.z = coord_t'(tile);
    return node;
  endfunction

  function automatic addr_t node_base(int unsigned group, int unsigned tile);
    return MAP_BASE_DEFAULT | (addr_t'(node_of(group, tile)) << SLICE_OFFSET_W);
  endfunction

  function automatic string port_name(port_e port);
    case (port)
      PORT_EAST: return "East";
      PORT_WEST: return "West";
      PORT_NORTH: return "North";
      PORT_SOUTH: return "South";
      PORT_UP: return "Up";
      PORT_DOWN: return "Down";
      default: return "Local";
    endcase
  endfunction

  function automatic bit is_vertical(port_e port);
    return port == PORT_UP || port == PORT_DOWN;
  endfunction

  // Whole cycles of the later clock between two edges
  function automatic int unsigned cycles_between(time from, time to);
    if (to <= from) return 0;
    return int'((to - from + time'(PERIOD) - 1) / time'(PERIOD));
  endfunction

  function automatic data_t shadow_word(int unsigned target, addr_t addr);
    if (shadow[target].exists(addr)) return shadow[target][addr];
    return init_word(addr);
  endfunction

  // Build a write and record what the slice must then hold
  function automatic bn_rate_txn make_write(int unsigned group, int unsigned src,
                                            int unsigned dst, addr_t addr, int unsigned beats,
                                            bn_rand rng);
    bn_rate_txn t;
    int unsigned target;
    t = new();
    t.write = 1'b1;
    t.group = group;
    t.src = src;
    t.dst = dst;
    t.id = id_t'(1);
    t.addr = addr;
    t.len = 8'(beats - 1);
    target = port_index(group, dst);
    for (int b = 0; b < int'(beats); b++) begin
      addr_t word;
      data_t data;
      strb_t strb;
      word = addr + addr_t'(b * BUS_BYTES);
      data = rng.data();
      strb = rng.percent(80) ? '1 : strb_t'({rng.next(), 1'b1});
      t.data.push_back(data);
      t.strb.push_back(strb);
      shadow[target][word] = merge_strb(shadow_word(target, word), data, strb);
    end
    return t;
  endfunction

  // Build a read with its expected data from the shadow memory
  function automatic bn_rate_txn make_read(int unsigned group, int unsigned src, int unsigned dst,
                                           addr_t addr, int unsigned beats);
    bn_rate_txn t;
    int unsigned target;
    t = new();
    t.write = 1'b0;
    t.group = group;
    t.src = src;
    t.dst = dst;
    t.id = id_t'(2);
    t.addr = addr;
    t.len = 8'(beats - 1);
    target = port_index(group, dst);
    for (int b = 0; b < int'(beats); b++) begin
      t.expected.push_back(shadow_word(target, addr + addr_t'(b * BUS_BYTES)));
    end
    return t;
  endfunction

  function automatic void issue(bn_rate_txn t);
    int unsigned source;
    int unsigned target;
    source = port_index(t.group, t.src);
    target = port_index(t.group, t.dst);
    if (t.write) begin
      wr_issue[source].push_back(t);
      wr_pending[target].push_back(t);
    end else begin
      rd_issue[source].push_back(t);
      rd_pending[target].push_back(t);
    end
  endfunction

  // Find the write that an AW at a slice belongs to. Writes of one ID from one initiator to
  // one target must arrive in issue order, so only the oldest of that source may match.
  function automatic bn_rate_txn slice_write(int unsigned target, addr_t addr);
    int unsigned source_tile;
    source_tile = int'(addr[19:16]);
    foreach (wr_pending[target][i]) begin
      bn_rate_txn t;
      t = wr_pending[target][i];
      if (t.src != source_tile) continue;
      if (t.addr != addr) begin
        fail($sformatf("slice %0d: AW %08h arrived ahead of %s", target, addr, t.describe()));
        return null;
      end
      wr_pending[target].delete(i);
      return t;
    end
    fail($sformatf("slice %0d: AW %08h matches no write in flight", target, addr));
    return null;
  endfunction

  // Find the read that an AR at a slice belongs to; reads may arrive in any order
  function automatic bn_rate_txn slice_read(int unsigned target, addr_t addr);
    foreach (rd_pending[target][i]) begin
      bn_rate_txn t;
      t = rd_pending[target][i];
      if (t.addr == addr) begin
        rd_pending[target].delete(i);
        return t;
      end
    end
    fail($sformatf("slice %0d: AR %08h matches no read in flight", target, addr));
    return null;
  endfunction

endpackage
