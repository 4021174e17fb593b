// AXI4 memory slice model

// Models keep their queues in blocking order within the clock event.
/* verilator lint_off BLKSEQ */
module bn_axi_slice
  import bn_pkg::*;
  import bn_dv_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0,
    parameter int unsigned SEED = 1,
    parameter int unsigned RD_LAT_MIN = 1,
    parameter int unsigned RD_LAT_MAX = 8,
    parameter int unsigned WR_LAT_MIN = 1,
    parameter int unsigned WR_LAT_MAX = 8,
    parameter int unsigned STALL_PCT = 20,
    parameter bit AW_AFTER_W = 1'b0,
    parameter int unsigned SLVERR_PERMILLE = 0,
    parameter int unsigned DECERR_PERMILLE = 0,
    parameter bit ID_FROM_PORT = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input int unsigned slice_id_i,
    input int unsigned seed_i,
    bn_axi_if.subordinate axi
);

  typedef struct {
    bn_axi_txn txn;
    longint unsigned due;
  } pending_t;

  // Take the identity from ports when asked, so that every node shares one module copy
  int unsigned slice_id;
  int unsigned seed;

  assign slice_id = ID_FROM_PORT ? slice_id_i : SLICE_ID;
  assign seed = ID_FROM_PORT ? seed_i : SEED;

  typedef struct {
    id_t id;
    data_t data;
    logic [1:0] resp;
    logic last;
  } r_beat_t;

  typedef struct {
    id_t id;
    logic [1:0] resp;
  } b_resp_t;

  typedef struct {
    data_t data;
    strb_t strb;
    logic  last;
  } w_beat_t;

  slice_cfg_t      cfg;
  bn_rand          rng;
  data_t           mem               [addr_t];
  bn_axi_txn       log_q             [     $];

  bn_axi_txn       aw_q              [     $];
  w_beat_t         w_q               [     $];
  pending_t        wr_pending_q      [     $];
  pending_t        rd_pending_q      [     $];
  r_beat_t         r_q               [     $];
  b_resp_t         b_q               [     $];
  longint unsigned cycle;
  longint unsigned last_wr_due;
  longint unsigned last_rd_due;
  int unsigned     w_beats_unclaimed;
  int unsigned     writes_done;
  int unsigned     reads_done;

  // Load knobs and seed
  initial begin
    cfg.rd_lat_min = RD_LAT_MIN;
    cfg.rd_lat_max = RD_LAT_MAX;
    cfg.wr_lat_min = WR_LAT_MIN;
    cfg.wr_lat_max = WR_LAT_MAX;
    cfg.aw_stall_pct = STALL_PCT;
    cfg.w_stall_pct = STALL_PCT;
    cfg.ar_stall_pct = STALL_PCT;
    cfg.r_gap_pct = STALL_PCT;
    cfg.b_gap_pct = STALL_PCT;
    cfg.aw_after_w = AW_AFTER_W;
    cfg.slverr_permille = SLVERR_PERMILLE;
    cfg.decerr_permille = DECERR_PERMILLE;
    cfg.err_addr_enable = 1'b0;
    cfg.err_addr_mask = '0;
    cfg.err_addr_match = '0;
    cfg.err_addr_resp = RESP_SLVERR;
    cfg.aw_depth = 4;
    cfg.ar_depth = 8;
    cfg.w_depth = 16;
    cfg.log_keep = 64;
    cfg = slice_cfg_plusargs(cfg);

    // Let the identity ports settle before seeding
    if (ID_FROM_PORT) #1;
    rng = new(
        longint'(seed) * 64'd1_000_003 + longint'(slice_id) * 64'd7919 + longint'(plusarg_uint(
            "seed", 1
        ))
    );
  end

  function automatic data_t read_word(addr_t word);
    if (mem.exists(word)) return mem[word];
    return init_word(word);
  endfunction

  // Pick the response for one beat
  function automatic logic [1:0] pick_resp(addr_t addr);
    if (cfg.err_addr_enable && ((addr & cfg.err_addr_mask) == cfg.err_addr_match))
      return cfg.err_addr_resp;
    if (rng.permille(cfg.slverr_permille)) return RESP_SLVERR;
    if (rng.permille(cfg.decerr_permille)) return RESP_DECERR;
    return RESP_OKAY;
  endfunction

  // Record an access and tell the observer
  function automatic void record(bn_axi_txn t);
    t.seq = access_seq;
    access_seq++;
    t.t_start = $time;
    t.t_end   = $time;
    t.node    = slice_id;
    log_q.push_back(t);
    while (cfg.log_keep != 0 && log_q.size() > cfg.log_keep) void'(log_q.pop_front());
    if (observer != null) observer.slice_access(t);
  endfunction

  // Perform a write burst; an error beat leaves memory untouched
  function automatic void perform_write(bn_axi_txn t);
    logic [1:0] burst_resp;
    burst_resp = RESP_OKAY;
    for (int b = 0; b < t.beats(); b++) begin
      logic [1:0] r;
      r = pick_resp(beat_addr(t.addr, t.size, t.len, t.burst, b));
      if (r != RESP_OKAY && burst_resp == RESP_OKAY) burst_resp = r;
    end
    if (burst_resp == RESP_OKAY) begin
      for (int b = 0; b < t.beats(); b++) begin
        addr_t word;
        word = word_of(beat_addr(t.addr, t.size, t.len, t.burst, b));
        mem[word] = merge_strb(read_word(word), t.data[b], t.strb[b]);
      end
    end
    t.resp.push_back(burst_resp);
    b_q.push_back('{id: t.id, resp: burst_resp});
    writes_done++;
    record(t);
  endfunction

  // Perform a read burst; the data of every beat is taken at this instant
  function automatic void perform_read(bn_axi_txn t);
    for (int b = 0; b < t.beats(); b++) begin
      addr_t a;
      logic [1:0] r;
      data_t d;
      a = beat_addr(t.addr, t.size, t.len, t.burst, b);
      r = pick_resp(a);
      d = (r == RESP_OKAY) ? read_word(word_of(a)) : '0;
      t.data.push_back(d);
      t.resp.push_back(r);
      r_q.push_back('{id: t.id, data: d, resp: r, last: (b == t.beats() - 1)});
    end
    reads_done++;
    record(t);
  endfunction

  // Holds set by a directed test through the package
  function automatic bit hold_req();
    return slice_id < NUM_NODES && slice_hold_req[slice_id];
  endfunction

  function automatic bit hold_rsp();
    return slice_id < NUM_NODES && slice_hold_rsp[slice_id];
  endfunction

  // Main cycle: take handshakes, perform due work, drive the next outputs
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_q.delete();
      w_q.delete();
      wr_pending_q.delete();
      rd_pending_q.delete();
      r_q.delete();
      b_q.delete();
      w_beats_unclaimed = 0;
      last_wr_due = 0;
      last_rd_due = 0;
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.arready <= 1'b0;
      axi.bvalid  <= 1'b0;
      axi.bid     <= '0;
      axi.bresp   <= '0;
      axi.rvalid  <= 1'b0;
      axi.rid     <= '0;
      axi.rdata   <= '0;
      axi.rresp   <= '0;
      axi.rlast   <= 1'b0;
      cycle++;
    end else begin
      logic    r_busy;
      logic    b_busy;
      r_beat_t r_next;
      b_resp_t b_next;

      // Write address handshake
      if (axi.awvalid && axi.awready) begin
        bn_axi_txn t;
        t = new();
        t.write = 1'b1;
        t.id    = axi.awid;
        t.addr  = axi.awaddr;
        t.len   = axi.awlen;
        t.size  = axi.awsize;
        t.burst = axi.awburst;
        t.lock  = axi.awlock;
        t.cache = axi.awcache;
        t.prot  = axi.awprot;
        t.qos   = axi.awqos;
        aw_q.push_back(t);
      end

      // Write data handshake
      if (axi.wvalid && axi.wready) begin
        w_q.push_back('{data: axi.wdata, strb: axi.wstrb, last: axi.wlast});
      end

      // Read address handshake
      if (axi.arvalid && axi.arready) begin
        bn_axi_txn t;
        longint unsigned due;
        t       = new();
        t.write = 1'b0;
        t.id    = axi.arid;
        t.addr  = axi.araddr;
        t.len   = axi.arlen;
        t.size  = axi.arsize;
        t.burst = axi.arburst;
        t.lock  = axi.arlock;
        t.cache = axi.arcache;
        t.prot  = axi.arprot;
        t.qos   = axi.arqos;
        due     = cycle + 64'(rng.range(cfg.rd_lat_min, cfg.rd_lat_max));
        if (due < last_rd_due) due = last_rd_due;
        last_rd_due = due;
        rd_pending_q.push_back('{txn: t, due: due});
      end

      // Response handshakes
      if (axi.bvalid && axi.bready) void'(b_q.pop_front());
      if (axi.rvalid && axi.rready) void'(r_q.pop_front());

      // Pair an address with its complete burst of data
      if (aw_q.size() != 0 && w_q.size() >= aw_q[0].beats()) begin
        bn_axi_txn t;
        longint unsigned due;
        t = aw_q.pop_front();
        for (int b = 0; b < t.beats(); b++) begin
          w_beat_t w;
          w = w_q.pop_front();
          t.data.push_back(w.data);
          t.strb.push_back(w.strb);
        end
        due = cycle + 64'(rng.range(cfg.wr_lat_min, cfg.wr_lat_max));
        if (due < last_wr_due) due = last_wr_due;
        last_wr_due = due;
        wr_pending_q.push_back('{txn: t, due: due});
      end

      // Perform what is due, writes before reads within a cycle
      while (wr_pending_q.size() != 0 && wr_pending_q[0].due <= cycle) begin
        pending_t p;
        p = wr_pending_q.pop_front();
        perform_write(p.txn);
      end
      while (rd_pending_q.size() != 0 && rd_pending_q[0].due <= cycle && r_q.size() < 64) begin
        pending_t p;
        p = rd_pending_q.pop_front();
        perform_read(p.txn);
      end

      // Drive the response channels; a shown beat stays until taken
      r_busy = axi.rvalid && !axi.rready;
      if (!r_busy) begin
        if (r_q.size() != 0 && !hold_rsp() && !rng.percent(cfg.r_gap_pct)) begin
          r_next = r_q[0];
          axi.rvalid <= 1'b1;
          axi.rid    <= r_next.id;
          axi.rdata  <= r_next.data;
          axi.rresp  <= r_next.resp;
          axi.rlast  <= r_next.last;
        end else begin
          axi.rvalid <= 1'b0;
        end
      end
      b_busy = axi.bvalid && !axi.bready;
      if (!b_busy) begin
        if (b_q.size() != 0 && !hold_rsp() && !rng.percent(cfg.b_gap_pct)) begin
          b_next = b_q[0];
          axi.bvalid <= 1'b1;
          axi.bid    <= b_next.id;
          axi.bresp  <= b_next.resp;
        end else begin
          axi.bvalid <= 1'b0;
        end
      end

      // Drive the request readies
      w_beats_unclaimed = w_q.size();
      foreach (aw_q[i]) begin
        if (w_beats_unclaimed >= aw_q[i].beats()) w_beats_unclaimed -= aw_q[i].beats();
        else w_beats_unclaimed = 0;
      end
      axi.awready <= !hold_req() && (aw_q.size() < cfg.aw_depth) && !rng.percent(
          cfg.aw_stall_pct
      ) && (!cfg.aw_after_w || axi.wvalid || w_beats_unclaimed != 0);
      axi.wready <= !hold_req() && (w_q.size() < cfg.w_depth) && !rng.percent(cfg.w_stall_pct);
      axi.arready <= !hold_req() && (rd_pending_q.size() < cfg.ar_depth) && !rng.percent(
          cfg.ar_stall_pct
      );
      cycle++;
    end
  end

endmodule
/* verilator lint_on BLKSEQ */
