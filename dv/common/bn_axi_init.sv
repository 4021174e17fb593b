// AXI4 traffic generator

// Models keep their queues in blocking order within the clock event.
/* verilator lint_off BLKSEQ */
module bn_axi_init
  import bn_pkg::*;
  import bn_dv_pkg::*;
#(
    parameter int unsigned NODE = 0,
    parameter int unsigned SEED = 1,
    parameter bit ID_FROM_PORT = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input int unsigned quota,
    input logic [NUM_NODES-1:0] target_mask,
    output int unsigned issued,
    output int unsigned open_count,
    input int unsigned node_i,
    input int unsigned seed_i,
    bn_axi_if.manager axi
);

  localparam int unsigned LOAD_UNIFORM = 0;
  localparam int unsigned LOAD_TRANSPOSE = 1;
  localparam int unsigned LOAD_HOTSPOT = 2;

  typedef struct {
    data_t       data;
    strb_t       strb;
    logic        last;
    int unsigned burst_number;
  } w_beat_t;

  // Take the identity from ports when asked, so that every node shares one module copy
  int unsigned node;
  int unsigned seed;

  assign node = ID_FROM_PORT ? node_i : NODE;
  assign seed = ID_FROM_PORT ? seed_i : SEED;

  // Knobs; the testbench may change them at run time
  int unsigned read_pct;
  int unsigned gap_pct;
  int unsigned ready_stall_pct;
  int unsigned max_reads;
  int unsigned max_writes;
  int unsigned num_ids;
  int unsigned max_len;
  int unsigned narrow_pct;
  int unsigned fixed_pct;
  int unsigned wrap_pct;
  int unsigned unmapped_permille;
  int unsigned overlong_permille;
  int unsigned lock_permille;
  int unsigned hot_pct;
  bit          w_early;
  addr_t       map_base;

  bn_rand      rng;
  bn_axi_txn   aw_q              [$];
  bn_axi_txn   ar_q              [$];
  w_beat_t     w_q               [$];
  int unsigned reads_open;
  int unsigned writes_open;
  int unsigned aw_accepted;
  int unsigned bursts_made;
  int unsigned reads_done;
  int unsigned writes_done;
  bit          first_cycle;

  // Open-loop load, driven by the testbench through hierarchical references
  typedef struct {
    longint unsigned created;
    int unsigned     flits;
    bit              measured;
  } load_rec_t;

  localparam int unsigned LOAD_IDS = 1 << AXI_ID_W;

  bit                              load_on;
  int unsigned                     load_threshold;
  int unsigned                     load_shots;
  bit                              load_window;
  int unsigned                     load_pattern;
  int unsigned                     load_partner;
  int unsigned                     load_hot_pct;
  logic            [NUM_NODES-1:0] load_hot_mask;
  int unsigned                     load_lines;
  int unsigned                     load_ids;

  bn_rand                          load_rng;
  load_rec_t                       load_rd_wait        [LOAD_IDS][$];
  load_rec_t                       load_wr_wait        [LOAD_IDS][$];
  longint unsigned                 load_now;
  int unsigned                     load_shots_done;
  longint unsigned                 load_created;
  longint unsigned                 load_window_txns;
  longint unsigned                 load_window_flits;
  longint unsigned                 load_accepted_flits;
  longint unsigned                 load_meas_created;
  longint unsigned                 load_meas_done;
  longint unsigned                 load_meas_lat_sum;

  // Load knobs
  initial begin
    read_pct = plusarg_uint("read_pct", 75);
    gap_pct = plusarg_uint("gap_pct", 30);
    ready_stall_pct = plusarg_uint("ready_stall_pct", 20);
    max_reads = plusarg_uint("max_reads", 8);
    max_writes = plusarg_uint("max_writes", 8);
    num_ids = plusarg_uint("num_ids", 4);
    max_len = plusarg_uint("max_len", 7);
    narrow_pct = plusarg_uint("narrow_pct", 15);
    fixed_pct = plusarg_uint("fixed_pct", 10);
    wrap_pct = plusarg_uint("wrap_pct", 10);
    unmapped_permille = plusarg_uint("unmapped_permille", 10);
    overlong_permille = plusarg_uint("overlong_permille", 10);
    lock_permille = plusarg_uint("lock_permille", 20);
    hot_pct = plusarg_uint("hot_pct", 30);
    w_early = plusarg_uint("w_early", 1) != 0;
    map_base = MAP_BASE_DEFAULT;
    load_lines = plusarg_uint("load_lines", 4);
    load_ids = plusarg_uint("load_ids", LOAD_IDS);

    // Let the identity ports settle before seeding
    if (ID_FROM_PORT) #1;
    rng = new(
        longint'(seed) * 64'd2_654_435_761 + longint'(node) * 64'd40_503 + longint'(plusarg_uint(
            "seed", 1
        ))
    );
    load_rng = new(
        longint'(seed) * 64'd6_364_136_223 + longint'(node) * 64'd1_442_695 + longint'(plusarg_uint(
            "seed", 1
        ))
    );
  end

  function automatic int unsigned pick_target();
    int unsigned n;
    if (target_mask == '0) return node;
    do n = rng.range(0, NUM_NODES - 1); while (!target_mask[n]);
    return n;
  endfunction

  // Build one random transaction
  function automatic bn_axi_txn make_txn(bit write);
    bn_axi_txn t;
    addr_t offset;
    addr_t bytes;
    int unsigned kind;
    t = new();
    t.write = write;
    t.node  = node;
    t.id    = id_t'(rng.range(0, num_ids - 1));
    t.lock  = rng.permille(lock_permille);
    t.cache = 4'(rng.next());
    t.prot  = 3'(rng.next());
    t.qos   = 4'(rng.next());
    t.size  = rng.percent(narrow_pct) ? 3'(rng.range(0, 4)) : 3'd5;
    bytes   = addr_t'(1) << t.size;
    kind    = rng.range(0, 99);
    if (kind < fixed_pct) begin
      t.burst = BURST_FIXED;
      t.len   = 8'(rng.range(0, max_len));
    end else if (kind < fixed_pct + wrap_pct) begin
      t.burst = BURST_WRAP;
      case (rng.range(
          0, 2
      ))
        0: t.len = 8'd1;
        1: t.len = 8'd3;
        default: t.len = 8'd7;
      endcase
      if (32'(t.len) > max_len) t.len = 8'd1;
    end else begin
      t.burst = BURST_INCR;
      t.len   = 8'(rng.range(0, max_len));
    end
    if (t.burst == BURST_INCR && rng.permille(overlong_permille)) t.len = 8'(rng.range(8, 15));

    // Hot lines collide across initiators; the rest spread over the slice
    if (rng.percent(hot_pct)) offset = addr_t'(rng.range(0, 7)) * 64 + addr_t'(rng.range(0, 63));
    else offset = addr_t'(rng.next()) & addr_t'((1 << SLICE_OFFSET_W) - 1);
    offset = offset & ~(bytes - 1);
    if (t.burst == BURST_INCR && t.size == 3'd5 && rng.percent(20))
      offset = offset | addr_t'(rng.range(0, 31));
    if (t.burst == BURST_INCR) begin
      addr_t span;
      span = (addr_t'(t.len) + 1) << t.size;
      if ((offset & 32'hfff) + span > 4096) offset = offset - span;
    end
    t.addr = map_base + (addr_t'(pick_target()) << SLICE_OFFSET_W) + offset;
    if (rng.permille(unmapped_permille)) begin
      case (rng.range(
          0, 2
      ))
        0: t.addr = map_base - 32'h0100_0000 + offset;
        1: t.addr = map_base + 32'h0400_0000 + offset;
        default: t.addr = offset;
      endcase
    end

    // Fill the write data and strobes
    if (write) begin
      for (int b = 0; b < t.beats(); b++) begin
        strb_t lanes;
        strb_t strb;
        lanes = beat_lanes(t.addr, t.size, t.len, t.burst, b);
        strb  = rng.percent(70) ? lanes : (lanes & strb_t'({rng.next(), rng.next()}));
        t.data.push_back(rng.data());
        t.strb.push_back(strb);
      end
    end
    return t;
  endfunction

  // Pick a destination by the load pattern, avoiding this node
  function automatic int unsigned load_target();
    int unsigned n;
    if (load_pattern == LOAD_TRANSPOSE) return load_partner;
    if (load_pattern == LOAD_HOTSPOT && (load_hot_mask & ~(NUM_NODES'(1) << node)) != '0 &&
        load_rng.percent(
            load_hot_pct
        )) begin
      do n = load_rng.range(0, NUM_NODES - 1); while (!load_hot_mask[n] || n == node);
      return n;
    end
    if ((target_mask & ~(NUM_NODES'(1) << node)) == '0) return node;
    do n = load_rng.range(0, NUM_NODES - 1); while (!target_mask[n] || n == node);
    return n;
  endfunction

  // Build one open-loop transaction of whole 64-byte lines and queue it at the port
  function automatic void load_create();
    bn_axi_txn   t;
    int unsigned lines;
    load_rec_t   rec;
    t = new();
    t.write = load_rng.range(0, 3) == 0;
    t.node = node;
    t.id = id_t'(load_rng.range(0, load_ids - 1));
    t.lock = 1'b0;
    t.cache = 4'd0;
    t.prot = 3'd0;
    t.qos = 4'd0;
    t.size = 3'd5;
    t.burst = BURST_INCR;
    lines = load_rng.range(1, load_lines);
    t.len = 8'(2 * lines - 1);
    t.addr = map_base + (addr_t'(load_target()) << SLICE_OFFSET_W) +
        addr_t'(load_rng.range(0, 15)) * 256;

    // Count the request and response packets of the transaction
    rec.created = load_now;
    rec.flits = 2 + t.beats();
    rec.measured = load_window;
    load_created++;
    if (load_window) begin
      load_window_txns++;
      load_window_flits += 64'(rec.flits);
      load_meas_created++;
    end

    if (t.write) begin
      for (int b = 0; b < t.beats(); b++) begin
        t.data.push_back(load_rng.data());
        t.strb.push_back('1);
        w_q.push_back('{data: t.data[b], strb: t.strb[b], last: (b == t.beats() - 1),
                      burst_number: bursts_made});
      end
      bursts_made++;
      writes_open++;
      aw_q.push_back(t);
      load_wr_wait[t.id].push_back(rec);
    end else begin
      reads_open++;
      ar_q.push_back(t);
      load_rd_wait[t.id].push_back(rec);
    end
  endfunction

  // Account one completed open-loop transaction
  function automatic void load_finish(load_rec_t rec);
    longint unsigned latency;
    latency = load_now - rec.created;
    if (load_window) load_accepted_flits += 64'(rec.flits);
    if (rec.measured) begin
      load_meas_done++;
      load_meas_lat_sum += latency;
    end
  endfunction

  function automatic bit idle();
    return reads_open == 0 && writes_open == 0 && aw_q.size() == 0 && ar_q.size() == 0;
  endfunction

  function automatic bit done();
    return issued >= quota && idle();
  endfunction

  // Main cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_q.delete();
      ar_q.delete();
      w_q.delete();
      reads_open  = 0;
      writes_open = 0;
      aw_accepted = 0;
      bursts_made = 0;
      first_cycle = 1'b1;
      for (int i = 0; i < int'(LOAD_IDS); i++) begin
        load_rd_wait[i].delete();
        load_wr_wait[i].delete();
      end
      axi.awvalid <= 1'b0;
      axi.wvalid  <= 1'b0;
      axi.arvalid <= 1'b0;
      axi.bready  <= 1'b0;
      axi.rready  <= 1'b0;
    end else begin
      // Request handshakes
      if (axi.awvalid && axi.awready) begin
        bn_axi_txn t;
        t = aw_q.pop_front();
        t.t_start = $time;
        aw_accepted++;
        if (observer != null) observer.init_request(t);
      end
      if (axi.wvalid && axi.wready) begin
        w_beat_t w;
        w = w_q.pop_front();
      end
      if (axi.arvalid && axi.arready) begin
        bn_axi_txn t;
        t = ar_q.pop_front();
        t.t_start = $time;
        if (observer != null) observer.init_request(t);
      end

      // Response handshakes
      if (axi.bvalid && axi.bready) begin
        if (writes_open != 0) writes_open--;
        writes_done++;
        if (load_wr_wait[axi.bid].size() != 0) load_finish(load_wr_wait[axi.bid].pop_front());
        if (observer != null) observer.init_b(node, axi.bid, axi.bresp);
      end
      if (axi.rvalid && axi.rready) begin
        if (axi.rlast && reads_open != 0) reads_open--;
        if (axi.rlast) reads_done++;
        if (axi.rlast && load_rd_wait[axi.rid].size() != 0)
          load_finish(load_rd_wait[axi.rid].pop_front());
        if (observer != null) observer.init_r(node, axi.rid, axi.rdata, axi.rresp, axi.rlast);
      end

      // Take directed requests first
      if (directed_q[node].size() != 0) begin
        bn_axi_txn t;
        t = directed_q[node][0];
        t.node = node;
        if (t.write && writes_open < max_writes) begin
          void'(directed_q[node].pop_front());
          aw_q.push_back(t);
          for (int b = 0; b < t.beats(); b++) begin
            w_q.push_back('{data: t.data[b], strb: t.strb[b], last: (b == t.beats() - 1),
                          burst_number: bursts_made});
          end
          bursts_made++;
          writes_open++;
        end else if (!t.write && reads_open < max_reads) begin
          void'(directed_q[node].pop_front());
          ar_q.push_back(t);
          reads_open++;
        end

        // Make new work; the first cycle after reset always offers a request
      end else if (enable && issued < quota && (first_cycle || !rng.percent(gap_pct))) begin
        bit write;
        write = !rng.percent(read_pct);
        if (write && writes_open < max_writes) begin
          bn_axi_txn t;
          t = make_txn(1'b1);
          aw_q.push_back(t);
          for (int b = 0; b < t.beats(); b++) begin
            w_q.push_back('{data: t.data[b], strb: t.strb[b], last: (b == t.beats() - 1),
                          burst_number: bursts_made});
          end
          bursts_made++;
          writes_open++;
          issued++;
        end else if (!write && reads_open < max_reads) begin
          ar_q.push_back(make_txn(1'b0));
          reads_open++;
          issued++;
        end
      end
      first_cycle = 1'b0;

      // Make open-loop work; the source queue has no bound, so creation never waits
      if (load_on && load_shots != load_shots_done) begin
        load_shots_done++;
        load_create();
      end else if (load_on && load_threshold != 0 && load_rng.next() < load_threshold) begin
        load_create();
      end

      // Drive the request channels; a shown request stays until taken
      if (!(axi.awvalid && !axi.awready)) begin
        if (aw_q.size() != 0) begin
          axi.awvalid <= 1'b1;
          axi.awid    <= aw_q[0].id;
          axi.awaddr  <= aw_q[0].addr;
          axi.awlen   <= aw_q[0].len;
          axi.awsize  <= aw_q[0].size;
          axi.awburst <= aw_q[0].burst;
          axi.awlock  <= aw_q[0].lock;
          axi.awcache <= aw_q[0].cache;
          axi.awprot  <= aw_q[0].prot;
          axi.awqos   <= aw_q[0].qos;
        end else begin
          axi.awvalid <= 1'b0;
        end
      end
      if (!(axi.wvalid && !axi.wready)) begin
        if (w_q.size() != 0 && (w_early || w_q[0].burst_number < aw_accepted)) begin
          axi.wvalid <= 1'b1;
          axi.wdata  <= w_q[0].data;
          axi.wstrb  <= w_q[0].strb;
          axi.wlast  <= w_q[0].last;
        end else begin
          axi.wvalid <= 1'b0;
        end
      end
      if (!(axi.arvalid && !axi.arready)) begin
        if (ar_q.size() != 0) begin
          axi.arvalid <= 1'b1;
          axi.arid    <= ar_q[0].id;
          axi.araddr  <= ar_q[0].addr;
          axi.arlen   <= ar_q[0].len;
          axi.arsize  <= ar_q[0].size;
          axi.arburst <= ar_q[0].burst;
          axi.arlock  <= ar_q[0].lock;
          axi.arcache <= ar_q[0].cache;
          axi.arprot  <= ar_q[0].prot;
          axi.arqos   <= ar_q[0].qos;
        end else begin
          axi.arvalid <= 1'b0;
        end
      end
      axi.bready <= !rng.percent(ready_stall_pct) && !init_hold_b[node];
      axi.rready <= !rng.percent(ready_stall_pct) && !init_hold_r[node];
    end
  end

  assign open_count = reads_open + writes_open;

  always @(posedge clk) load_now <= load_now + 1;

  initial begin
    issued = 0;
    reads_done = 0;
    writes_done = 0;
    reads_open = 0;
    writes_open = 0;
    load_on = 1'b0;
    load_threshold = 0;
    load_shots = 0;
    load_shots_done = 0;
    load_window = 1'b0;
    load_pattern = LOAD_UNIFORM;
    load_partner = 0;
    load_hot_pct = 0;
    load_hot_mask = '0;
    load_now = 0;
    load_created = 0;
    load_window_txns = 0;
    load_window_flits = 0;
    load_accepted_flits = 0;
    load_meas_created = 0;
    load_meas_done = 0;
    load_meas_lat_sum = 0;
  end

endmodule
/* verilator lint_on BLKSEQ */
