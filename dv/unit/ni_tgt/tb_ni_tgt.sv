// Target NI testbench

// The models keep their queues in blocking order within the clock event.
/* verilator lint_off BLKSEQ */
module tb_ni_tgt;
  import bn_pkg::*;
  import bn_dv_pkg::*;
  import bn_route_model_pkg::*;

  localparam int unsigned MAX_ERRORS_SHOWN = 20;
  localparam int unsigned LATENCY_LIMIT = 4;

  // One request as sent by the router model
  typedef struct {
    int unsigned     key;
    bit              write;
    hdr_t            hdr;
    data_t           data[$];
    strb_t           strb[$];
    int unsigned     cut;
    bit              poisoned;
    longint unsigned head_cycle;
    bit              issued;
  } req_t;

  // Slice outcome of one request, waiting for its response packet
  typedef struct {
    int unsigned     key;
    bit              write;
    hdr_t            hdr;
    data_t           data[$];
    logic [1:0]      resp[$];
    longint unsigned done_cycle;
  } done_t;

  // Response packet being reassembled on one VC
  typedef struct {
    bit              open;
    hdr_t            hdr;
    data_t           data[$];
    logic [1:0]      resp[$];
    longint unsigned head_cycle;
  } rx_pkt_t;

  // The testbench drives the core reset's next value, as the tier's reset sequencer does, and
  // rst_n follows it by one cycle.
  logic  clk;
  logic  rst_next_n = 1'b0;
  logic  rst_n = 1'b0;
  node_t node;
  cfg_t  cfg;
  logic  idle;

  bn_axi_if axi ();
  bn_link_if from_router ();
  bn_link_if to_router ();

  bn_ni_tgt u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_next_n (rst_next_n),
      .node_i     (node),
      .cfg_i      (cfg),
      .axi        (axi),
      .from_router(from_router),
      .to_router  (to_router),
      .idle_o     (idle)
  );

  bn_axi_slice #(
      .SLICE_ID(0),
      .SEED    (11)
  ) u_slice (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi)
  );

  bn_axi_if_chk #(
      .NAME("slice"),
      .RESET_IDLE_LAG(2)
  ) u_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(axi.awvalid),
      .awready(axi.awready),
      .awid   (axi.awid),
      .awaddr (axi.awaddr),
      .awlen  (axi.awlen),
      .awsize (axi.awsize),
      .awburst(axi.awburst),
      .awlock (axi.awlock),
      .awcache(axi.awcache),
      .awprot (axi.awprot),
      .awqos  (axi.awqos),
      .wvalid (axi.wvalid),
      .wready (axi.wready),
      .wdata  (axi.wdata),
      .wstrb  (axi.wstrb),
      .wlast  (axi.wlast),
      .bvalid (axi.bvalid),
      .bready (axi.bready),
      .bid    (axi.bid),
      .bresp  (axi.bresp),
      .arvalid(axi.arvalid),
      .arready(axi.arready),
      .arid   (axi.arid),
      .araddr (axi.araddr),
      .arlen  (axi.arlen),
      .arsize (axi.arsize),
      .arburst(axi.arburst),
      .arlock (axi.arlock),
      .arcache(axi.arcache),
      .arprot (axi.arprot),
      .arqos  (axi.arqos),
      .rvalid (axi.rvalid),
      .rready (axi.rready),
      .rid    (axi.rid),
      .rdata  (axi.rdata),
      .rresp  (axi.rresp),
      .rlast  (axi.rlast)
  );

  // Knobs
  int unsigned seed;
  int unsigned num_requests;
  int unsigned write_pct;
  int unsigned poison_pct;
  int unsigned inject_gap_pct;
  int unsigned drain_pct;
  int unsigned reset_at;
  int unsigned max_cycles;
  bit serial;
  bit latency_check;
  bn_rand rng;

  // Scoreboard state
  int unsigned errors;
  longint unsigned cycle;
  req_t tx_q[2][$];
  flit_t tx_flits[2][$];
  req_t aw_expect[$];
  req_t w_expect[$];
  int unsigned w_beat;
  req_t ar_expect[$];
  req_t b_wait[$];
  req_t r_wait[$];
  done_t r_partial;
  bit r_partial_open;
  done_t done_map[int unsigned];
  rx_pkt_t rx[2];
  int unsigned req_credits[2];
  int unsigned rsp_fill[2];
  int unsigned rsp_unsent[2];
  int unsigned generated;
  int unsigned responses;
  int unsigned phase;
  bit aw_valid_seen;
  int unsigned reset_edges;
  bit ar_valid_seen;

  // Throughput statistics
  longint unsigned busy_cycles;
  longint unsigned in_flits;
  longint unsigned out_flits;
  longint unsigned w_beats;
  longint unsigned r_beats;
  int unsigned packets_on_vc[2];

  // Latency statistics
  longint unsigned req_lat_max;
  longint unsigned req_lat_sum;
  int unsigned req_lat_count;
  longint unsigned rsp_lat_max;
  longint unsigned rsp_lat_sum;
  int unsigned rsp_lat_count;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  // Build one random request packet
  function automatic req_t make_request(int unsigned key, bit write);
    req_t r;
    addr_t bytes;
    addr_t offset;
    int unsigned kind;
    r.key = key;
    r.write = write;
    r.hdr = '0;
    r.hdr.ptype = write ? PKT_WR_REQ : PKT_RD_REQ;
    r.hdr.dst = node;
    r.hdr.src = node_t'(rng.range(0, NUM_NODES - 1));
    r.hdr.ordered = write;
    r.hdr.tag = TAG_W'(key);
    r.hdr.epoch = EPOCH_W'(key >> TAG_W);
    r.hdr.id = AXI_ID_W'(key >> (TAG_W + EPOCH_W));
    r.hdr.size = rng.percent(70) ? 3'd5 : 3'(rng.range(0, 4));
    r.hdr.cache = 4'(rng.next());
    r.hdr.prot = 3'(rng.next());
    r.hdr.qos = 4'(rng.next());
    r.hdr.lock = rng.percent(5);
    bytes = addr_t'(1) << r.hdr.size;
    kind = rng.range(0, 99);
    if (kind < 10) begin
      r.hdr.burst = BURST_FIXED;
      r.hdr.len   = 8'(rng.range(0, MAX_BEATS - 1));
    end else if (kind < 20) begin
      r.hdr.burst = BURST_WRAP;
      r.hdr.len   = 8'((2 << rng.range(0, 2)) - 1);
    end else begin
      r.hdr.burst = BURST_INCR;
      r.hdr.len   = 8'(rng.range(0, MAX_BEATS - 1));
    end
    offset = (addr_t'(rng.next()) & addr_t'((1 << SLICE_OFFSET_W) - 1)) & ~(bytes - 1);
    if (r.hdr.burst == BURST_INCR) begin
      addr_t span;
      span = (addr_t'(r.hdr.len) + 1) << r.hdr.size;
      if ((offset & 32'hfff) + span > 4096) offset = offset - span;
    end
    r.hdr.addr = MAP_BASE_DEFAULT + (addr_t'(node) << SLICE_OFFSET_W) + offset;
    r.poisoned = write && rng.percent(poison_pct);
    r.cut = r.poisoned ? rng.range(0, int'(r.hdr.len)) : int'(r.hdr.len) + 1;
    if (write) begin
      for (int b = 0; b <= int'(r.hdr.len); b++) begin
        strb_t lanes;
        lanes = beat_lanes(r.hdr.addr, r.hdr.size, r.hdr.len, r.hdr.burst, b);
        r.data.push_back(rng.data());
        r.strb.push_back(rng.percent(70) ? lanes : (lanes & strb_t'({rng.next(), rng.next()})));
      end
    end
    r.head_cycle = 0;
    r.issued = 1'b0;
    return r;
  endfunction

  // Queue the flits of a request on its VC
  function automatic void enqueue(req_t r);
    int unsigned v;
    flit_t f;
    v = r.write ? 0 : 1;
    f = '0;
    f.head = 1'b1;
    f.tail = !r.write;
    f.payload = FLIT_DATA_W'(r.hdr);
    tx_flits[v].push_back(f);
    if (r.write) begin
      for (int b = 0; b < int'(r.cut); b++) begin
        f = '0;
        f.tail = (b == int'(r.hdr.len));
        f.side = FLIT_SIDE_W'(r.strb[b]);
        f.payload = r.data[b];
        tx_flits[v].push_back(f);
      end
      if (r.poisoned) begin
        f = '0;
        f.tail = 1'b1;
        f.poison = 1'b1;
        f.payload = rng.data();
        tx_flits[v].push_back(f);
      end
    end
    tx_q[v].push_back(r);
  endfunction

  function automatic bit outstanding();
    return tx_flits[0].size() != 0 || tx_flits[1].size() != 0 || aw_expect.size() != 0
        || w_expect.size() != 0 || ar_expect.size() != 0 || b_wait.size() != 0
        || r_wait.size() != 0 || done_map.size() != 0 || rx[0].open || rx[1].open;
  endfunction

  // Forget everything in flight; used across a reset
  function automatic void flush();
    for (int v = 0; v < 2; v++) begin
      tx_q[v].delete();
      tx_flits[v].delete();
      rx[v].open = 1'b0;
      rx[v].data.delete();
      rx[v].resp.delete();
      req_credits[v] = 0;
      rsp_fill[v] = 0;
      rsp_unsent[v] = DEPTH_LOCAL;
    end
    aw_expect.delete();
    w_expect.delete();
    ar_expect.delete();
    b_wait.delete();
    r_wait.delete();
    done_map.delete();
    r_partial_open = 1'b0;
    w_beat = 0;
    aw_valid_seen = 1'b0;
    ar_valid_seen = 1'b0;
  endfunction

  // Compare a finished response packet with the slice outcome
  function automatic void check_response(int unsigned v, rx_pkt_t p);
    done_t d;
    int unsigned key;
    port_mask_t adm;
    key = int'(p.hdr.tag) | (int'(p.hdr.epoch) << TAG_W) | (int'(p.hdr.id) << (TAG_W + EPOCH_W));
    if (!done_map.exists(key)) begin
      fail($sformatf("VC %0d: response key %0d without a completed request", v + 2, key));
      return;
    end
    d = done_map[key];
    done_map.delete(key);
    responses++;
    adm = model_adm(node, d.hdr.src, PORT_LOCAL, cfg.route_mode);
    if (p.hdr.ptype != (d.write ? PKT_WR_RSP : PKT_RD_RSP))
      fail($sformatf("key %0d: ptype %0d", key, p.hdr.ptype));
    if (p.hdr.dst != d.hdr.src || p.hdr.src != node)
      fail($sformatf(
           "key %0d: dst %0d src %0d, expected %0d %0d", key, p.hdr.dst, p.hdr.src, d.hdr.src, node
           ));
    if (p.hdr.addr != d.hdr.addr || p.hdr.len != d.hdr.len || p.hdr.size != d.hdr.size
        || p.hdr.burst != d.hdr.burst)
      fail($sformatf("key %0d: burst fields changed", key));
    if (p.hdr.adm != adm || p.hdr.pick != model_pick(adm) || p.hdr.ordered)
      fail($sformatf(
           "key %0d: route adm %b pick %0d, model %b %0d",
           key,
           p.hdr.adm,
           p.hdr.pick,
           adm,
           model_pick(
               adm
           )
           ));
    if (p.hdr.rsvd != '0) fail($sformatf("key %0d: reserved bits set", key));
    if (d.write) begin
      if (p.hdr.resp != d.resp[0])
        fail($sformatf("key %0d: BRESP %0d, slice gave %0d", key, p.hdr.resp, d.resp[0]));
      if (p.data.size() != 0) fail($sformatf("key %0d: write response with data", key));
    end else begin
      if (p.data.size() != d.data.size()) begin
        fail($sformatf(
             "key %0d: %0d data flits, slice gave %0d beats", key, p.data.size(), d.data.size()));
      end else begin
        foreach (d.data[b]) begin
          if (p.data[b] != d.data[b]) fail($sformatf("key %0d beat %0d: data differs", key, b));
          if (p.resp[b] != d.resp[b])
            fail($sformatf(
                 "key %0d beat %0d: RRESP %0d, slice gave %0d", key, b, p.resp[b], d.resp[b]));
        end
      end
    end
    if (p.head_cycle >= d.done_cycle) begin
      longint unsigned lat;
      lat = p.head_cycle - d.done_cycle;
      rsp_lat_sum += lat;
      rsp_lat_count++;
      if (lat > rsp_lat_max) rsp_lat_max = lat;
      if (latency_check && lat > 64'(LATENCY_LIMIT))
        fail($sformatf("key %0d: response latency %0d cycles", key, lat));
    end
  endfunction

  function automatic void note_request_latency(req_t r);
    longint unsigned lat;
    lat = cycle - r.head_cycle;
    req_lat_sum += lat;
    req_lat_count++;
    if (lat > req_lat_max) req_lat_max = lat;
    if (latency_check && lat > 64'(LATENCY_LIMIT))
      fail($sformatf("key %0d: request latency %0d cycles", r.key, lat));
  endfunction

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Follow the next value of the core reset
  always @(posedge clk) begin
    rst_n <= rst_next_n;
  end

  // Router model and monitors, all sampled at the clock edge
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      from_router.valid <= 1'b0;
      to_router.credit  <= '0;

      // Ports stay closed through reset
      reset_edges++;
      if (reset_edges > 1 && (axi.awvalid || axi.wvalid || axi.arvalid || axi.bready || axi.rready
          || to_router.valid || from_router.credit != '0 || from_router.ready))
        fail("port open during reset");
    end else begin
      reset_edges = 0;

      // Request handshakes at the slice
      if (axi.awvalid && !aw_valid_seen) begin
        if (aw_expect.size() == 0) fail("AW without a write request");
        else note_request_latency(aw_expect[0]);
        aw_valid_seen = 1'b1;
      end
      if (axi.awvalid && axi.awready) begin
        aw_valid_seen = 1'b0;
        if (aw_expect.size() != 0) begin
          req_t r;
          r = aw_expect.pop_front();
          if (axi.awaddr != r.hdr.addr || axi.awlen != r.hdr.len || axi.awsize != r.hdr.size
              || axi.awburst != r.hdr.burst || axi.awcache != r.hdr.cache
              || axi.awprot != r.hdr.prot || axi.awqos != r.hdr.qos)
            fail($sformatf("key %0d: AW fields differ from the request", r.key));
          if (axi.awid != '0 || axi.awlock) fail($sformatf("key %0d: AW id or lock set", r.key));
          b_wait.push_back(r);
        end
      end
      if (axi.wvalid && axi.wready) begin
        if (w_expect.size() == 0) begin
          fail("W beat without a write request");
        end else begin
          req_t r;
          r = w_expect[0];
          if (w_beat < r.cut) begin
            if (axi.wstrb != r.strb[w_beat])
              fail($sformatf("key %0d beat %0d: WSTRB", r.key, w_beat));
            for (int i = 0; i < BUS_BYTES; i++) begin
              if (r.strb[w_beat][i] && axi.wdata[i*8+:8] != r.data[w_beat][i*8+:8]) begin
                fail($sformatf("key %0d beat %0d: WDATA byte %0d", r.key, w_beat, i));
                break;
              end
            end
          end else if (axi.wstrb != '0) begin
            fail($sformatf("key %0d beat %0d: strobes on a cut beat", r.key, w_beat));
          end
          if (axi.wlast != (w_beat == int'(r.hdr.len)))
            fail($sformatf("key %0d beat %0d: WLAST %0d", r.key, w_beat, axi.wlast));
          if (w_beat == int'(r.hdr.len)) begin
            void'(w_expect.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
      if (axi.arvalid && !ar_valid_seen) begin
        if (ar_expect.size() == 0) fail("AR without a read request");
        else note_request_latency(ar_expect[0]);
        ar_valid_seen = 1'b1;
      end
      if (axi.arvalid && axi.arready) begin
        ar_valid_seen = 1'b0;
        if (ar_expect.size() != 0) begin
          req_t r;
          r = ar_expect.pop_front();
          if (axi.araddr != r.hdr.addr || axi.arlen != r.hdr.len || axi.arsize != r.hdr.size
              || axi.arburst != r.hdr.burst || axi.arcache != r.hdr.cache
              || axi.arprot != r.hdr.prot || axi.arqos != r.hdr.qos)
            fail($sformatf("key %0d: AR fields differ from the request", r.key));
          if (axi.arid != '0 || axi.arlock) fail($sformatf("key %0d: AR id or lock set", r.key));
          r_wait.push_back(r);
        end
      end

      // Slice completions
      if (axi.bvalid && axi.bready) begin
        if (b_wait.size() == 0) begin
          fail("B without an issued write");
        end else begin
          req_t  r;
          done_t d;
          r = b_wait.pop_front();
          d.key = r.key;
          d.write = 1'b1;
          d.hdr = r.hdr;
          d.data.delete();
          d.resp.delete();
          d.resp.push_back(axi.bresp);
          d.done_cycle = cycle;
          done_map[r.key] = d;
        end
      end
      if (axi.rvalid && axi.rready) begin
        if (r_wait.size() == 0) begin
          fail("R without an issued read");
        end else begin
          if (!r_partial_open) begin
            r_partial.key   = r_wait[0].key;
            r_partial.write = 1'b0;
            r_partial.hdr   = r_wait[0].hdr;
            r_partial.data.delete();
            r_partial.resp.delete();
            r_partial_open = 1'b1;
          end
          r_partial.data.push_back(axi.rdata);
          r_partial.resp.push_back(axi.rresp);
          if (axi.rlast) begin
            void'(r_wait.pop_front());
            r_partial.done_cycle = cycle;
            done_map[r_partial.key] = r_partial;
            r_partial_open = 1'b0;
          end
        end
      end

      // Response flits into the router model
      if (to_router.valid) begin
        int unsigned v;
        v = int'(to_router.vc) - 2;
        if (to_router.vc < VC_RSP0) begin
          fail($sformatf("response on VC %0d", to_router.vc));
        end else begin
          rsp_fill[v]++;
          if (rsp_fill[v] > DEPTH_LOCAL) fail($sformatf("VC %0d overflow", to_router.vc));
          if (to_router.flit.poison) fail("poisoned response flit");
          if (to_router.flit.head) begin
            if (rx[v].open) fail($sformatf("VC %0d: head inside a packet", v + 2));
            rx[v].open = 1'b1;
            rx[v].hdr  = hdr_t'(to_router.flit.payload);
            rx[v].data.delete();
            rx[v].resp.delete();
            rx[v].head_cycle = cycle;
            packets_on_vc[v]++;
          end else if (!rx[v].open) begin
            fail($sformatf("VC %0d: data flit outside a packet", v + 2));
          end else begin
            rx[v].data.push_back(to_router.flit.payload);
            rx[v].resp.push_back(to_router.flit.side[1:0]);
            if (to_router.flit.side[FLIT_SIDE_W-1:2] != '0) fail("side bits above RRESP set");
          end
          if (to_router.flit.tail && rx[v].open) begin
            rx[v].open = 1'b0;
            check_response(v, rx[v]);
          end
        end
      end

      // Response credits: the whole depth after reset, then drained slots
      for (int v = 0; v < 2; v++) begin
        logic give;
        give = 1'b0;
        if (rsp_unsent[v] != 0) begin
          rsp_unsent[v]--;
          give = 1'b1;
        end else if (rsp_fill[v] != 0 && rng.percent(drain_pct)) begin
          rsp_fill[v]--;
          give = 1'b1;
        end
        to_router.credit[2+v] <= give;
      end
      to_router.credit[1:0] <= '0;

      // Request credits back from the NI
      for (int v = 0; v < 2; v++) begin
        if (from_router.credit[v]) req_credits[v]++;
        if (req_credits[v] > DEPTH_EJECT) fail($sformatf("VC %0d: credit beyond the depth", v));
      end
      if (from_router.credit[3:2] != '0) fail("credit on a response VC from the NI");

      // Count link and channel use while work is in flight
      if (outstanding()) busy_cycles++;
      if (from_router.valid) in_flits++;
      if (to_router.valid) out_flits++;
      if (axi.wvalid && axi.wready) w_beats++;
      if (axi.rvalid && axi.rready) r_beats++;

      // Idle only with nothing at the slice
      if (idle && (b_wait.size() != 0 || r_wait.size() != 0))
        fail("idle while the slice holds a request");

      // Send one request flit
      begin
        int unsigned choice[$];
        from_router.valid <= 1'b0;
        choice.delete();
        for (int v = 0; v < 2; v++) begin
          if (tx_flits[v].size() != 0 && req_credits[v] != 0) choice.push_back(v);
        end
        if (choice.size() != 0 && !rng.percent(inject_gap_pct)) begin
          int unsigned v;
          flit_t f;
          v = choice[rng.range(0, choice.size()-1)];
          f = tx_flits[v].pop_front();
          req_credits[v]--;
          from_router.valid <= 1'b1;
          from_router.vc <= VC_W'(v);
          from_router.flit <= f;
          if (f.head) begin
            req_t r;
            r = tx_q[v].pop_front();
            r.head_cycle = cycle + 1;
            if (r.write) begin
              aw_expect.push_back(r);
              w_expect.push_back(r);
            end else begin
              ar_expect.push_back(r);
            end
          end
        end
      end

      // Generate work; serial mode waits for the previous request to finish
      if (generated < num_requests && (!serial || !outstanding())) begin
        if (!serial || rng.percent(50)) begin
          enqueue(make_request(generated + phase * 4096, rng.percent(write_pct)));
          generated++;
        end
      end
    end
  end

  // Sequence
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "ni_tgt";
    seed = plusarg_uint("seed", 1);
    num_requests = plusarg_uint("num", 400);
    write_pct = plusarg_uint("write_pct", 50);
    poison_pct = plusarg_uint("poison_pct", 0);
    inject_gap_pct = plusarg_uint("gap_pct", 20);
    drain_pct = plusarg_uint("drain_pct", 70);
    reset_at = plusarg_uint("reset_at", 0);
    max_cycles = plusarg_uint("max_cycles", 200000);
    serial = plusarg_uint("serial", 0) != 0;
    latency_check = plusarg_uint("latency_check", 0) != 0;
    rng = new(longint'(seed) * 64'd977 + 64'd5);
    node = node_t'(plusarg_uint("node", rng.range(0, NUM_NODES - 1)));
    cfg = '0;
    cfg.route_mode = route_mode_e'(plusarg_uint("mode", rng.range(0, 2)));
    cfg.sel_mode = SEL_BUFFER;
    errors = 0;
    cycle = 0;
    reset_edges = 0;
    generated = 0;
    responses = 0;
    phase = 0;
    req_lat_max = 0;
    req_lat_sum = 0;
    req_lat_count = 0;
    rsp_lat_max = 0;
    rsp_lat_sum = 0;
    rsp_lat_count = 0;
    busy_cycles = 0;
    in_flits = 0;
    out_flits = 0;
    w_beats = 0;
    r_beats = 0;
    packets_on_vc[0] = 0;
    packets_on_vc[1] = 0;
    from_router.cost = '0;
    from_router.wake = 1'b0;
    from_router.alive = 1'b1;
    from_router.sleep = 1'b0;
    to_router.ready = 1'b1;
    to_router.hold = 1'b0;
    flush();
    $display("[0] %s: node %0d mode %0d seed %0d, %0d requests", test_name, node, cfg.route_mode,
             seed, num_requests);

    // Reset
    rst_next_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_next_n <= 1'b1;

    // Optional reset in mid-traffic, then a fresh phase
    if (reset_at != 0) begin
      wait (cycle >= 64'(reset_at));
      $display("[%0d] reset with %0d requests queued, %0d responses checked", cycle, generated,
               responses);
      rst_next_n <= 1'b0;
      repeat (8) @(posedge clk);
      flush();
      phase = 1;
      generated = 0;
      responses = 0;
      rst_next_n <= 1'b1;
    end

    // Run to completion
    while ((generated < num_requests || outstanding()) && cycle < 64'(max_cycles)) begin
      @(posedge clk);
      if (cycle % 2000 == 0)
        $display(
            "[%0d] %0d of %0d requests queued, %0d responses checked",
            cycle,
            generated,
            num_requests,
            responses
        );
    end
    // Let the router model hand back its response slots
    while ((rsp_fill[0] != 0 || rsp_fill[1] != 0) && cycle < 64'(max_cycles)) @(posedge clk);
    repeat (10) @(posedge clk);

    if (cycle >= 64'(max_cycles)) begin
      $display("TEST FAILED %s: watchdog expired at cycle %0d with %0d responses", test_name,
               cycle, responses);
      $fatal(1);
    end else begin
      $display("[%0d] traffic done", cycle);
    end
    if (!idle) fail("not idle after the last response");
    for (int v = 0; v < 2; v++) begin
      if (req_credits[v] != DEPTH_EJECT) fail($sformatf("VC %0d: credits not home", v));
    end
    $display("[%0d] request latency max %0d mean %0.2f, response latency max %0d mean %0.2f",
             cycle, req_lat_max, real'(req_lat_sum) / real'(req_lat_count > 0 ? req_lat_count : 1),
             rsp_lat_max, real'(rsp_lat_sum) / real'(rsp_lat_count > 0 ? rsp_lat_count : 1));
    $display("[%0d] per busy cycle: %0.2f flits in, %0.2f flits out, %0.2f W beats, %0.2f R beats",
             cycle, real'(in_flits) / real'(busy_cycles), real'(out_flits) / real'(busy_cycles),
             real'(w_beats) / real'(busy_cycles), real'(r_beats) / real'(busy_cycles));
    $display("[%0d] response packets on RSP0 %0d, on RSP1 %0d", cycle, packets_on_vc[0],
             packets_on_vc[1]);
    if (responses >= 20 && (packets_on_vc[0] == 0 || packets_on_vc[1] == 0))
      fail("responses use only one VC");
    if (errors == 0 && responses == num_requests) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors, %0d of %0d responses", test_name, errors, responses,
               num_requests);
      $fatal(1);
    end
  end

endmodule
/* verilator lint_on BLKSEQ */
