// Hop latency and streaming rate at the tile ports

module tb_tile_rate;
  import bn_pkg::*;
  import bn_top_pkg::*;
  import bn_dv_pkg::*;
  import bn_rate_pkg::*;

  localparam int unsigned LINE_BEATS = 8;
  localparam int unsigned PACKET_FLITS = LINE_BEATS + 1;

  logic [3:0] clk;
  logic [3:0] reset_n = '0;
  cfg_t cfg;
  string scenario;
  bn_rand rng;
  int unsigned phase[4];
  int unsigned lines[PORTS];
  int unsigned tile_errors[PORTS];
  pwr_state_e pwr_state[PORTS];

  bn_clk_gen #(
      .NUM(4),
      .PERIOD(PERIOD)
  ) u_clk (
      .clk(clk)
  );

  // Row: four tiles East to West in one tier, a 4x1x1 mesh on tier 0's clock
  link_fwd_t row_east_fwd_o[LENGTH];
  link_bwd_t row_east_bwd_o[LENGTH];
  link_fwd_t row_west_fwd_o[LENGTH];
  link_bwd_t row_west_bwd_o[LENGTH];
  link_fwd_t row_north_fwd_o[LENGTH];
  link_fwd_t row_south_fwd_o[LENGTH];
  logic row_up[LENGTH];

  for (genvar i = 0; i < LENGTH; i++) begin : g_row
    link_fwd_t east_fwd_i;
    link_bwd_t east_bwd_i;
    link_fwd_t west_fwd_i;
    link_bwd_t west_bwd_i;

    if (i < LENGTH - 1) begin : g_east
      assign east_fwd_i = row_west_fwd_o[i+1];
      assign east_bwd_i = row_west_bwd_o[i+1];
    end else begin : g_east_edge
      assign east_fwd_i = '0;
      assign east_bwd_i = '0;
    end
    if (i > 0) begin : g_west
      assign west_fwd_i = row_east_fwd_o[i-1];
      assign west_bwd_i = row_east_bwd_o[i-1];
    end else begin : g_west_edge
      assign west_fwd_i = '0;
      assign west_bwd_i = '0;
    end

    bn_rate_tile #(
        .MESH_X(LENGTH),
        .MESH_Y(1),
        .MESH_Z(1),
        .GROUP(GROUP_ROW),
        .INDEX(i)
    ) u_tile (
        .clk(clk[0]),
        .por_n(reset_n[0]),
        .rst_link_n(reset_n[0]),
        .rst_n(reset_n[0]),
        .node_i(node_of(GROUP_ROW, i)),
        .cfg_i(cfg),
        .up_absent_i(1'b1),
        .down_absent_i(1'b1),
        .east_fwd_i(east_fwd_i),
        .east_bwd_o(row_east_bwd_o[i]),
        .east_fwd_o(row_east_fwd_o[i]),
        .east_bwd_i(east_bwd_i),
        .west_fwd_i(west_fwd_i),
        .west_bwd_o(row_west_bwd_o[i]),
        .west_fwd_o(row_west_fwd_o[i]),
        .west_bwd_i(west_bwd_i),
        .north_fwd_i('0),
        .north_bwd_o(),
        .north_fwd_o(row_north_fwd_o[i]),
        .north_bwd_i('0),
        .south_fwd_i('0),
        .south_bwd_o(),
        .south_fwd_o(row_south_fwd_o[i]),
        .south_bwd_i('0),
        .up_fwd_o(),
        .up_bwd_i('0),
        .up_fwd_i('0),
        .up_bwd_o(),
        .down_fwd_o(),
        .down_bwd_i('0),
        .down_fwd_i('0),
        .down_bwd_o(),
        .pwr_state_o(pwr_state[GROUP_ROW*LENGTH+i]),
        .idle_o(),
        .up_link_up_o(),
        .down_link_up_o(),
        .pctl_errors_o(tile_errors[GROUP_ROW*LENGTH+i])
    );

    bn_rate_link_mon #(
        .GROUP(GROUP_ROW),
        .TILE (i),
        .PORT (PORT_EAST),
        .EDGE (i == LENGTH - 1)
    ) u_east_mon (
        .clk(clk[0]),
        .rst_n(reset_n[0]),
        .fwd(row_east_fwd_o[i]),
        .bwd(east_bwd_i)
    );

    bn_rate_link_mon #(
        .GROUP(GROUP_ROW),
        .TILE (i),
        .PORT (PORT_WEST),
        .EDGE (i == 0)
    ) u_west_mon (
        .clk(clk[0]),
        .rst_n(reset_n[0]),
        .fwd(row_west_fwd_o[i]),
        .bwd(west_bwd_i)
    );

    bn_rate_link_mon #(
        .GROUP(GROUP_ROW),
        .TILE (i),
        .PORT (PORT_NORTH),
        .EDGE (1'b1)
    ) u_north_mon (
        .clk(clk[0]),
        .rst_n(reset_n[0]),
        .fwd(row_north_fwd_o[i]),
        .bwd('0)
    );

    bn_rate_link_mon #(
        .GROUP(GROUP_ROW),
        .TILE (i),
        .PORT (PORT_SOUTH),
        .EDGE (1'b1)
    ) u_south_mon (
        .clk(clk[0]),
        .rst_n(reset_n[0]),
        .fwd(row_south_fwd_o[i]),
        .bwd('0)
    );

    // The link is up when the sender is alive and the receiver ready, both ways
    if (i < LENGTH - 1) begin : g_up
      assign row_up[i] = row_east_fwd_o[i].alive && row_west_bwd_o[i+1].ready &&
          row_west_fwd_o[i+1].alive && row_east_bwd_o[i].ready;
    end else begin : g_edge
      assign row_up[i] = 1'b1;
    end
  end

  // Column: four tiles stacked through the bond, a 1x1x4 mesh, tier k on clock k
  bond_fwd_t col_up_fwd_o[LENGTH];
  bond_bwd_t col_up_bwd_o[LENGTH];
  bond_fwd_t col_down_fwd_o[LENGTH];
  bond_bwd_t col_down_bwd_o[LENGTH];
  link_fwd_t col_plane_fwd_o[LENGTH][4];
  logic col_up_link[LENGTH];
  logic col_down_link[LENGTH];

  for (genvar k = 0; k < LENGTH; k++) begin : g_col
    bond_fwd_t up_fwd_i;
    bond_bwd_t up_bwd_i;
    bond_fwd_t down_fwd_i;
    bond_bwd_t down_bwd_i;

    if (k < LENGTH - 1) begin : g_above
      assign up_fwd_i = col_down_fwd_o[k+1];
      assign up_bwd_i = col_down_bwd_o[k+1];
    end else begin : g_top
      assign up_fwd_i = '0;
      assign up_bwd_i = '0;
    end
    if (k > 0) begin : g_below
      assign down_fwd_i = col_up_fwd_o[k-1];
      assign down_bwd_i = col_up_bwd_o[k-1];
    end else begin : g_bottom
      assign down_fwd_i = '0;
      assign down_bwd_i = '0;
    end

    bn_rate_tile #(
        .MESH_X(1),
        .MESH_Y(1),
        .MESH_Z(LENGTH),
        .GROUP(GROUP_COLUMN),
        .INDEX(k)
    ) u_tile (
        .clk(clk[k]),
        .por_n(reset_n[k]),
        .rst_link_n(reset_n[k]),
        .rst_n(reset_n[k]),
        .node_i(node_of(GROUP_COLUMN, k)),
        .cfg_i(cfg),
        .up_absent_i(k == LENGTH - 1),
        .down_absent_i(k == 0),
        .east_fwd_i('0),
        .east_bwd_o(),
        .east_fwd_o(col_plane_fwd_o[k][0]),
        .east_bwd_i('0),
        .west_fwd_i('0),
        .west_bwd_o(),
        .west_fwd_o(col_plane_fwd_o[k][1]),
        .west_bwd_i('0),
        .north_fwd_i('0),
        .north_bwd_o(),
        .north_fwd_o(col_plane_fwd_o[k][2]),
        .north_bwd_i('0),
        .south_fwd_i('0),
        .south_bwd_o(),
        .south_fwd_o(col_plane_fwd_o[k][3]),
        .south_bwd_i('0),
        .up_fwd_o(col_up_fwd_o[k]),
        .up_bwd_i(up_bwd_i),
        .up_fwd_i(up_fwd_i),
        .up_bwd_o(col_up_bwd_o[k]),
        .down_fwd_o(col_down_fwd_o[k]),
        .down_bwd_i(down_bwd_i),
        .down_fwd_i(down_fwd_i),
        .down_bwd_o(col_down_bwd_o[k]),
        .pwr_state_o(pwr_state[GROUP_COLUMN*LENGTH+k]),
        .idle_o(),
        .up_link_up_o(col_up_link[k]),
        .down_link_up_o(col_down_link[k]),
        .pctl_errors_o(tile_errors[GROUP_COLUMN*LENGTH+k])
    );

    for (genvar p = 0; p < 4; p++) begin : g_plane
      bn_rate_link_mon #(
          .GROUP(GROUP_COLUMN),
          .TILE (k),
          .PORT (port_e'(p + 1)),
          .EDGE (1'b1)
      ) u_mon (
          .clk(clk[k]),
          .rst_n(reset_n[k]),
          .fwd(col_plane_fwd_o[k][p]),
          .bwd('0)
      );
    end

    if (k < LENGTH - 1) begin : g_up_mon
      bn_rate_bond_mon #(
          .GROUP(GROUP_COLUMN),
          .TILE (k),
          .PORT (PORT_UP)
      ) u_mon (
          .send_clk(clk[k]),
          .receive_clk(clk[k+1]),
          .fwd(col_up_fwd_o[k]),
          .bwd(col_down_bwd_o[k+1])
      );
    end
    if (k > 0) begin : g_down_mon
      bn_rate_bond_mon #(
          .GROUP(GROUP_COLUMN),
          .TILE (k),
          .PORT (PORT_DOWN)
      ) u_mon (
          .send_clk(clk[k]),
          .receive_clk(clk[k-1]),
          .fwd(col_down_fwd_o[k]),
          .bwd(col_up_bwd_o[k-1])
      );
    end
  end

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk[0]);
  endtask

  function automatic addr_t next_line(int unsigned group, int unsigned src, int unsigned dst);
    int unsigned source;
    source = port_index(group, src);
    if (lines[source] >= 4096 / LINE_BYTES * 16) $fatal(1, "port %0d ran out of lines", source);
    lines[source]++;
    return node_base(group, dst) | (addr_t'(src) << 16) | addr_t'((lines[source] - 1) * LINE_BYTES);
  endfunction

  // Wait until every transaction of a list has its answer
  task automatic wait_done(bn_rate_txn list[$], int unsigned limit, string what);
    int unsigned waited;
    bit all_done;
    waited = 0;
    do begin
      wait_cycles(1);
      waited++;
      all_done = 1'b1;
      foreach (list[i]) all_done &= list[i].done;
    end while (!all_done && waited < limit);
    if (!all_done) fail($sformatf("%s: not every transaction answered within %0d cycles", what, limit));
  endtask

  // Reset every tier, release each on its own falling edge, and wait for the links
  task automatic reset_all();
    int unsigned waited;
    bit all_up;
    reset_n = '0;
    wait_cycles(20);
    fork
      begin
        @(negedge clk[0]);
        reset_n[0] = 1'b1;
      end
      begin
        @(negedge clk[1]);
        reset_n[1] = 1'b1;
      end
      begin
        @(negedge clk[2]);
        reset_n[2] = 1'b1;
      end
      begin
        @(negedge clk[3]);
        reset_n[3] = 1'b1;
      end
    join
    waited = 0;
    do begin
      wait_cycles(1);
      waited++;
      all_up = 1'b1;
      for (int i = 0; i < LENGTH; i++) begin
        all_up &= row_up[i];
        if (i < LENGTH - 1) all_up &= col_up_link[i];
        if (i > 0) all_up &= col_down_link[i];
      end
    end while (!all_up && waited < 3000);
    if (!all_up) fail("links not up 3,000 cycles after reset");
    else $display("%0t links up %0d cycles after reset", $time, waited);

    // Let the cost tables settle before anything is timed
    wait_cycles(plusarg_uint("settle", 800));
  endtask

  // Hop and end-to-end latency of one packet in flight
  int unsigned max_horizontal = 0;
  int unsigned max_vertical = 0;
  int unsigned hops_timed = 0;

  task automatic time_path(bn_rate_txn t, bit response, time start, time stop);
    sighting_t path[$];
    pkt_e ptype;
    node_t from;
    node_t to;
    int unsigned horizontal;
    int unsigned vertical;
    int unsigned limit;
    int unsigned total;
    string line;
    string label;

    // Collect the packet's head at every output in time order
    ptype = response ? (t.write ? PKT_WR_RSP : PKT_RD_RSP) : (t.write ? PKT_WR_REQ : PKT_RD_REQ);
    from = node_of(t.group, response ? t.dst : t.src);
    to = node_of(t.group, response ? t.src : t.dst);
    foreach (sightings[i]) begin
      if (sightings[i].group == t.group && sightings[i].hdr.ptype == ptype &&
          sightings[i].hdr.addr == t.addr && sightings[i].hdr.src == from &&
          sightings[i].hdr.dst == to)
        path.push_back(sightings[i]);
    end
    path.sort() with (item.t);
    label = $sformatf("%s %s", t.describe(), response ? "response" : "request");

    // The destination router's pass into the NI counts as one horizontal hop
    horizontal = t.group == GROUP_ROW ? (t.src > t.dst ? t.src - t.dst : t.dst - t.src) : 0;
    vertical = t.group == GROUP_COLUMN ? (t.src > t.dst ? t.src - t.dst : t.dst - t.src) : 0;
    if (path.size() != horizontal + vertical)
      fail($sformatf("%s: seen at %0d tile outputs, expected %0d", label, path.size(),
                     horizontal + vertical));
    limit = 2 * 4 + 3 * (horizontal + 1) + 6 * vertical + (response && !t.write ? 1 : 0);
    total = cycles_between(start, stop);
    line  = $sformatf("%s: %0d cycles end to end (limit %0d)", label, total, limit);
    if (total > limit || stop == 0) fail($sformatf("%s over its limit", line));

    // Output to output across each router
    for (int i = 1; i < path.size(); i++) begin
      int unsigned hop;
      hop = cycles_between(path[i-1].t, path[i].t);
      line = {line, $sformatf(", %0d %s %0d", path[i-1].tile, port_name(path[i-1].port), hop)};
      if (is_vertical(path[i-1].port))
        line = {line, $sformatf(" (%0d ps)", path[i].t - path[i-1].t)};
      if (!is_vertical(path[i-1].port) && !is_vertical(path[i].port)) begin
        hops_timed++;
        if (hop > max_horizontal) max_horizontal = hop;
        if (hop > 3)
          fail($sformatf("%s: horizontal hop from tile %0d took %0d cycles (limit 3)", label,
                         path[i-1].tile, hop));
      end else if (path[i-1].port == path[i].port) begin
        hops_timed++;
        if (hop > max_vertical) max_vertical = hop;
        if (hop > 6)
          fail($sformatf("%s: vertical hop from tile %0d took %0d cycles (limit 6)", label,
                         path[i-1].tile, hop));
      end
    end

    // NI and the router beside it, where that router's output is horizontal
    if (path.size() != 0 && !is_vertical(path[0].port)) begin
      int unsigned first;
      first = cycles_between(start, path[0].t);
      line  = {line, $sformatf(", source %0d (limit 7)", first)};
      if (first > 7) fail($sformatf("%s: %0d cycles to the first tile output (limit 7)", label, first));
    end
    if (path.size() != 0 && !is_vertical(path[$].port)) begin
      int unsigned last;
      int unsigned last_limit;
      last_limit = 7 + (response && !t.write ? 1 : 0);
      last = cycles_between(path[$].t, stop);
      line = {line, $sformatf(", target %0d (limit %0d)", last, last_limit)};
      if (last > last_limit)
        fail($sformatf("%s: %0d cycles from the last tile output (limit %0d)", label, last,
                       last_limit));
    end
    $display("%0t %s", $time, line);
  endtask

  task automatic hop_one(int unsigned group, int unsigned src, int unsigned dst);
    for (int k = 0; k < 2; k++) begin
      bn_rate_txn list[$];
      int unsigned beats;
      addr_t addr;
      beats = k == 0 ? 1 : LINE_BEATS;
      addr  = next_line(group, src, dst);

      // Make the read after the write, so it expects the written data
      list.push_back(make_write(group, src, dst, addr, beats, rng));
      list.push_back(make_read(group, src, dst, addr, beats));
      foreach (list[i]) begin
        bn_rate_txn one[$];
        sightings.delete();
        one.push_back(list[i]);
        issue(list[i]);
        wait_done(one, 2000, list[i].describe());
        wait_cycles(plusarg_uint("gap", 40));
        time_path(list[i], 1'b0, list[i].t_accept, list[i].t_slice);
        time_path(list[i], 1'b1, list[i].t_slice_done, list[i].t_answer);
      end
    end
  endtask

  task automatic run_hop();
    int unsigned ends[$];
    log_heads = 1'b1;
    $display("%0t hop latency, one packet in flight, gate threshold %0d", $time,
             cfg.gate_threshold);
    ends = '{0, 3, 3, 0, 0, 1, 1, 0, 1, 2, 2, 1, 0, 0};
    for (int g = 0; g < int'(GROUPS); g++) begin
      for (int i = 0; i < ends.size(); i += 2) hop_one(g, ends[i], ends[i+1]);
    end
    $display("hop figures: %0d hops timed at the tile outputs, horizontal at most %0d (limit 3), vertical at most %0d (limit 6)",
             hops_timed, max_horizontal, max_vertical);
  endtask

  // Count the flits of one VC at each link of a stream over a window of its own. Each window
  // opens a fixed number of cycles after the link's first flit.
  task automatic measure_links(int unsigned group, int unsigned tiles[$], port_e port,
                               int unsigned total_flits, int unsigned base[LENGTH]);
    int unsigned links[$];
    int unsigned started[$];
    int unsigned warmup;
    int unsigned window;
    int unsigned waited;
    int unsigned closed;
    warmup = plusarg_uint("warmup", 100);
    window = plusarg_uint("window", 600);
    foreach (tiles[i]) begin
      links.push_back(link_index(group, tiles[i], port));
      started.push_back(0);
    end

    // Step every link's window once a cycle
    waited = 0;
    closed = 0;
    while (closed < links.size() && waited < 20 * total_flits) begin
      wait_cycles(1);
      waited++;
      foreach (links[i]) begin
        int unsigned link;
        link = links[i];
        if (started[i] == 0) begin
          if (link_flits[link] != base[tiles[i]]) started[i] = waited;
        end else if (!window_open[link] && window_cycles[link] == 0 &&
                     waited - started[i] >= warmup) begin
          window_flits[link] = 0;
          window_open[link]  = 1'b1;
        end else if (window_open[link] && window_cycles[link] >= window) begin
          string what;
          window_open[link] = 1'b0;
          closed++;
          what = $sformatf("%s tile %0d %s", group == GROUP_ROW ? "row" : "column", tiles[i],
                           port_name(port));
          $display("%0t stream %s: %0d flits of REQ0 in %0d cycles, %0.3f flits per cycle (full rate 1)",
                   $time, what, window_flits[link], window_cycles[link],
                   real'(window_flits[link]) / real'(window_cycles[link]));
          if (link_flits[link] - base[tiles[i]] >= total_flits)
            fail($sformatf("stream %s ended inside the window", what));
          if (window_flits[link] != window_cycles[link])
            fail($sformatf("stream %s ran below full rate: %0d flits in %0d cycles", what,
                           window_flits[link], window_cycles[link]));
        end
      end
    end
    if (closed < links.size()) fail("a stream window never closed");
    foreach (links[i]) window_cycles[links[i]] = 0;
  endtask

  task automatic stream(int unsigned group, int unsigned src, int unsigned dst);
    bn_rate_txn writes[$];
    bn_rate_txn reads[$];
    int unsigned packets;
    int unsigned base[LENGTH];
    int unsigned tiles[$];
    port_e port;
    int step;
    string what;
    packets = plusarg_uint("packets", 120);
    port = group == GROUP_ROW ? (dst > src ? PORT_EAST : PORT_WEST) : (dst > src ? PORT_UP : PORT_DOWN);
    step = dst > src ? 1 : -1;
    what = $sformatf("%s %0d to %0d", group == GROUP_ROW ? "row" : "column", src, dst);
    for (int i = 0; i < int'(LENGTH); i++) base[i] = link_flits[link_index(group, i, port)];

    // Queue every write at once, so the initiator keeps its channels busy
    for (int n = 0; n < int'(packets); n++) begin
      writes.push_back(make_write(group, src, dst, next_line(group, src, dst), LINE_BEATS, rng));
      issue(writes[$]);
    end
    $display("%0t stream %s: %0d writes of %0d beats queued", $time, what, packets, LINE_BEATS);

    for (int i = int'(src); i != int'(dst); i += step) tiles.push_back(i);
    measure_links(group, tiles, port, packets * PACKET_FLITS, base);
    wait_done(writes, 20 * packets * PACKET_FLITS, {"stream ", what});

    // Every flit crossed every link of the path once
    for (int i = int'(src); i != int'(dst); i += step) begin
      int unsigned seen;
      seen = link_flits[link_index(group, i, port)] - base[i];
      if (seen != packets * PACKET_FLITS)
        fail($sformatf("stream %s: tile %0d %s carried %0d flits, expected %0d", what, i,
                       port_name(port), seen, packets * PACKET_FLITS));
    end

    // Read every line back across the network
    foreach (writes[n]) begin
      reads.push_back(make_read(group, src, dst, writes[n].addr, LINE_BEATS));
      issue(reads[$]);
    end
    wait_done(reads, 20 * packets * PACKET_FLITS, {"read-back ", what});
    $display("%0t stream %s: %0d writes and %0d read-backs checked beat by beat", $time, what,
             writes.size(), reads.size());
  endtask

  task automatic run_stream();
    log_heads = 1'b0;
    fork
      stream(GROUP_ROW, 0, LENGTH - 1);
      stream(GROUP_COLUMN, 0, LENGTH - 1);
    join
    fork
      stream(GROUP_ROW, LENGTH - 1, 0);
      stream(GROUP_COLUMN, LENGTH - 1, 0);
    join
  endtask

  initial begin
    int unsigned pctl_total;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tile_rate";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "hop";
    rng = new(64'(plusarg_uint("seed", 1)));
    for (int k = 0; k < 4; k++) phase[k] = plusarg_uint($sformatf("phase%0d", k), 0) % PERIOD;
    cfg = '{
        route_mode: MODE_BALANCED,
        sel_mode: SEL_COST,
        inject_hold: 1'b0,
        cost_decay_shift: 4'd4,
        cost_clamp: 8'd16,
        cost_hyst: 8'd1,
        gate_threshold: 16'(plusarg_uint("gate", 16)),
        off_threshold: 24'(plusarg_uint("off", 65536))
    };
    $display("test %s, scenario %s, tier phases %0d %0d %0d %0d ps of %0d", test_name, scenario,
             phase[0], phase[1], phase[2], phase[3], PERIOD);
    for (int k = 0; k + 1 < 4; k++)
      $display("bond %0d to %0d: upper tier %0d ps after the lower", k, k + 1,
               (phase[k+1] + PERIOD - phase[k]) % PERIOD);

    reset_all();
    monitors_on = 1'b1;
    wait_cycles(2);
    case (scenario)
      "stream": run_stream();
      default:  run_hop();
    endcase
    wait_cycles(50);

    // Nothing may be left in flight
    for (int p = 0; p < int'(PORTS); p++) begin
      if (wr_issue[p].size() != 0 || rd_issue[p].size() != 0 || wr_pending[p].size() != 0 ||
          rd_pending[p].size() != 0)
        fail($sformatf("port %0d: requests left unissued or unseen at the slice", p));
    end
    pctl_total = 0;
    foreach (tile_errors[p]) pctl_total += tile_errors[p];
    if (pctl_total != 0) fail($sformatf("%0d power controller errors", pctl_total));
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #(longint'(PERIOD) * plusarg_uint("max_cycles", 60000));
    $display("TEST FAILED %s watchdog", test_name);
    $finish;
  end

endmodule
