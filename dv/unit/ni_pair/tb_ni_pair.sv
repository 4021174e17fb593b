// Initiator and target network interfaces back to back

// The scoreboard keeps its queues in blocking order within the clock event.
/* verilator lint_off BLKSEQ */
module tb_ni_pair;
  import bn_pkg::*;
  import bn_dv_pkg::*;
  import bn_route_model_pkg::*;

  localparam int unsigned MAX_ERRORS_SHOWN = 20;
  localparam node_t INIT_NODE = node_t'(6'd21);
  localparam node_t TGT_NODE = node_t'(6'd42);
  localparam int unsigned NUM_IDS_MAX = 1 << AXI_ID_W;

  // One initiator transaction and what it must see
  class pair_txn;
    bn_axi_txn       t;
    logic      [1:0] local_resp;
    bit              known;
    data_t           exp_data   [$];
    logic      [1:0] exp_resp   [$];
    int              beat;
  endclass

  // Scoreboard fed by the traffic source and the slice
  class pair_scoreboard extends bn_axi_observer;
    pair_txn     wr_q           [NUM_IDS_MAX] [$];
    pair_txn     rd_q           [NUM_IDS_MAX] [$];
    pair_txn     slice_wr       [          $];
    pair_txn     slice_rd       [          $];
    data_t       shadow         [     addr_t];
    int unsigned errors;
    int unsigned writes_checked;
    int unsigned reads_checked;
    int unsigned local_errors;
    int unsigned slice_writes;
    int unsigned slice_reads;

    function new();
      errors = 0;
      writes_checked = 0;
      reads_checked = 0;
      local_errors = 0;
      slice_writes = 0;
      slice_reads = 0;
    endfunction

    function void fail(string msg);
      errors++;
      if (errors <= MAX_ERRORS_SHOWN) $display("[%0t] ERROR %s", $time, msg);
    endfunction

    function void flush();
      for (int i = 0; i < NUM_IDS_MAX; i++) begin
        wr_q[i].delete();
        rd_q[i].delete();
      end
      slice_wr.delete();
      slice_rd.delete();
    endfunction

    function bit empty();
      for (int i = 0; i < NUM_IDS_MAX; i++) begin
        if (wr_q[i].size() != 0 || rd_q[i].size() != 0) return 0;
      end
      return slice_wr.size() == 0 && slice_rd.size() == 0;
    endfunction

    function data_t shadow_word(addr_t word);
      if (shadow.exists(word)) return shadow[word];
      return init_word(word);
    endfunction

    // Decide what the initiator NI answers by itself; unmapped wins over too long
    function logic [1:0] classify(bn_axi_txn t);
      if (t.addr[AXI_ADDR_W-1:MAP_WINDOW_W] != MAP_BASE_DEFAULT[AXI_ADDR_W-1:MAP_WINDOW_W])
        return RESP_DECERR;
      if (t.len > 8'(MAX_BEATS - 1)) return RESP_SLVERR;
      return RESP_OKAY;
    endfunction

    virtual function void init_request(bn_axi_txn t);
      pair_txn p;
      p = new();
      p.t = t;
      p.beat = 0;
      p.local_resp = classify(t);
      p.known = (p.local_resp != RESP_OKAY);
      if (p.known) begin
        local_errors++;
        for (int b = 0; b < t.beats(); b++) begin
          p.exp_data.push_back('0);
          p.exp_resp.push_back(p.local_resp);
        end
      end else if (t.write) begin
        slice_wr.push_back(p);
      end else begin
        slice_rd.push_back(p);
      end
      if (t.write) wr_q[t.id].push_back(p);
      else rd_q[t.id].push_back(p);
    endfunction

    function void same_request(pair_txn p, bn_axi_txn s);
      if (s.addr != p.t.addr || s.len != p.t.len || s.size != p.t.size || s.burst != p.t.burst
          || s.cache != p.t.cache || s.prot != p.t.prot || s.qos != p.t.qos)
        fail($sformatf("slice saw %s for %s", s.describe(), p.t.describe()));
      if (s.id != '0 || s.lock) fail($sformatf("slice saw id %0d lock %0d", s.id, s.lock));
    endfunction

    // The slice performed one access
    virtual function void slice_access(bn_axi_txn t);
      pair_txn p;
      if (t.write) begin
        slice_writes++;
        if (slice_wr.size() == 0) begin
          fail($sformatf("slice write %s without a request", t.describe()));
          return;
        end
        p = slice_wr.pop_front();
        same_request(p, t);
        for (int b = 0; b < t.beats() && b < p.t.beats(); b++) begin
          if (t.strb[b] != p.t.strb[b])
            fail($sformatf(
                 "%s beat %0d: strobes %h, sent %h", p.t.describe(), b, t.strb[b], p.t.strb[b]));
          for (int i = 0; i < BUS_BYTES; i++) begin
            if (p.t.strb[b][i] && t.data[b][i*8+:8] != p.t.data[b][i*8+:8]) begin
              fail($sformatf("%s beat %0d: data byte %0d", p.t.describe(), b, i));
              break;
            end
          end
        end
        if (t.resp[0] == RESP_OKAY) begin
          for (int b = 0; b < p.t.beats(); b++) begin
            addr_t word;
            word = word_of(beat_addr(p.t.addr, p.t.size, p.t.len, p.t.burst, b));
            shadow[word] = merge_strb(shadow_word(word), p.t.data[b], p.t.strb[b]);
          end
        end
        p.exp_resp.push_back(t.resp[0]);
        p.known = 1'b1;
      end else begin
        slice_reads++;
        if (slice_rd.size() == 0) begin
          fail($sformatf("slice read %s without a request", t.describe()));
          return;
        end
        p = slice_rd.pop_front();
        same_request(p, t);
        for (int b = 0; b < p.t.beats(); b++) begin
          data_t d;
          d = (t.resp[b] == RESP_OKAY) ?
              shadow_word(word_of(beat_addr(p.t.addr, p.t.size, p.t.len, p.t.burst, b))) : '0;
          if (t.resp[b] == RESP_OKAY && t.data[b] != d)
            fail($sformatf("%s beat %0d: slice memory differs from the shadow", p.t.describe(), b));
          p.exp_data.push_back(d);
          p.exp_resp.push_back(t.resp[b]);
        end
        p.known = 1'b1;
      end
    endfunction

    virtual function void init_b(int unsigned node, id_t id, logic [1:0] resp);
      pair_txn p;
      if (wr_q[id].size() == 0) begin
        fail($sformatf("B id %0d without a write", id));
        return;
      end
      p = wr_q[id].pop_front();
      writes_checked++;
      if (!p.known) fail($sformatf("B for %s before the slice performed it", p.t.describe()));
      else if (resp != p.exp_resp[0])
        fail($sformatf("%s: BRESP %0d, expected %0d", p.t.describe(), resp, p.exp_resp[0]));
    endfunction

    virtual function void init_r(int unsigned node, id_t id, data_t data, logic [1:0] resp,
                                 logic last);
      pair_txn p;
      if (rd_q[id].size() == 0) begin
        fail($sformatf("R id %0d without a read", id));
        return;
      end
      p = rd_q[id][0];
      if (!p.known) begin
        fail($sformatf("R for %s before the slice performed it", p.t.describe()));
      end else if (p.beat >= p.t.beats()) begin
        fail($sformatf("%s: too many R beats", p.t.describe()));
      end else begin
        if (resp != p.exp_resp[p.beat])
          fail($sformatf(
               "%s beat %0d: RRESP %0d, expected %0d",
               p.t.describe(),
               p.beat,
               resp,
               p.exp_resp[p.beat]
               ));
        if (p.exp_resp[p.beat] == RESP_OKAY && data != p.exp_data[p.beat])
          fail($sformatf("%s beat %0d: RDATA differs from the shadow", p.t.describe(), p.beat));
        if (last != (p.beat == p.t.beats() - 1))
          fail($sformatf("%s beat %0d: RLAST %0d", p.t.describe(), p.beat, last));
      end
      p.beat++;
      if (last) begin
        void'(rd_q[id].pop_front());
        reads_checked++;
      end
    endfunction
  endclass

  // The testbench drives the core reset's next value, as the tier's reset sequencer does, and
  // rst_n follows it by one cycle.
  logic clk;
  logic rst_next_n = 1'b0;
  logic rst_n = 1'b0;
  logic por_n;
  cfg_t cfg;
  logic init_idle;
  logic init_held;
  logic init_stale;
  logic init_decerr;
  logic init_poison;
  logic tgt_idle;
  logic source_enable;
  int unsigned source_quota;
  logic [NUM_NODES-1:0] source_targets;
  int unsigned source_issued;
  int unsigned source_open;

  bn_axi_if init_axi ();
  bn_axi_if tgt_axi ();
  bn_link_if req_in ();
  bn_link_if req_out ();
  bn_link_if rsp_in ();
  bn_link_if rsp_out ();

  // Traffic source and initiator NI
  bn_axi_init #(
      .NODE(int'(INIT_NODE)),
      .SEED(3)
  ) u_source (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (source_enable),
      .quota      (source_quota),
      .target_mask(source_targets),
      .issued     (source_issued),
      .open_count (source_open),
      .axi        (init_axi)
  );

  bn_ni_init u_init (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_next_n (rst_next_n),
      .por_n      (por_n),
      .node_i     (INIT_NODE),
      .cfg_i      (cfg),
      .axi        (init_axi),
      .to_router  (req_in),
      .from_router(rsp_out),
      .recover_i  (1'b0),
      .idle_o     (init_idle),
      .held_o     (init_held),
      .stale_o    (init_stale),
      .decerr_o   (init_decerr),
      .poison_o   (init_poison)
  );

  // Router models in both directions
  tb_ni_pair_link #(
      .NAME     ("request link"),
      .IN_DEPTH (DEPTH_LOCAL),
      .OUT_DEPTH(DEPTH_EJECT),
      .VC_USED  (4'b0011),
      .SEED     (101)
  ) u_req_link (
      .clk  (clk),
      .rst_n(rst_n),
      .up   (req_in),
      .down (req_out)
  );

  tb_ni_pair_link #(
      .NAME     ("response link"),
      .IN_DEPTH (DEPTH_LOCAL),
      .OUT_DEPTH(DEPTH_EJECT),
      .VC_USED  (4'b1100),
      .SEED     (202)
  ) u_rsp_link (
      .clk  (clk),
      .rst_n(rst_n),
      .up   (rsp_in),
      .down (rsp_out)
  );

  // Target NI and slice
  bn_ni_tgt u_tgt (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_next_n (rst_next_n),
      .node_i     (TGT_NODE),
      .cfg_i      (cfg),
      .axi        (tgt_axi),
      .from_router(req_out),
      .to_router  (rsp_in),
      .idle_o     (tgt_idle)
  );

  bn_axi_slice #(
      .SLICE_ID(int'(TGT_NODE)),
      .SEED    (5)
  ) u_slice (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (tgt_axi)
  );

  // AXI protocol on both ports
  bn_axi_if_chk #(
      .NAME("initiator port"),
      .RESET_IDLE_LAG(0)
  ) u_init_axi_chk (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(init_axi.awvalid),
      .awready(init_axi.awready),
      .awid(init_axi.awid),
      .awaddr(init_axi.awaddr),
      .awlen(init_axi.awlen),
      .awsize(init_axi.awsize),
      .awburst(init_axi.awburst),
      .awlock(init_axi.awlock),
      .awcache(init_axi.awcache),
      .awprot(init_axi.awprot),
      .awqos(init_axi.awqos),
      .wvalid(init_axi.wvalid),
      .wready(init_axi.wready),
      .wdata(init_axi.wdata),
      .wstrb(init_axi.wstrb),
      .wlast(init_axi.wlast),
      .bvalid(init_axi.bvalid),
      .bready(init_axi.bready),
      .bid(init_axi.bid),
      .bresp(init_axi.bresp),
      .arvalid(init_axi.arvalid),
      .arready(init_axi.arready),
      .arid(init_axi.arid),
      .araddr(init_axi.araddr),
      .arlen(init_axi.arlen),
      .arsize(init_axi.arsize),
      .arburst(init_axi.arburst),
      .arlock(init_axi.arlock),
      .arcache(init_axi.arcache),
      .arprot(init_axi.arprot),
      .arqos(init_axi.arqos),
      .rvalid(init_axi.rvalid),
      .rready(init_axi.rready),
      .rid(init_axi.rid),
      .rdata(init_axi.rdata),
      .rresp(init_axi.rresp),
      .rlast(init_axi.rlast)
  );

  bn_axi_if_chk #(
      .NAME("slice port"),
      .RESET_IDLE_LAG(2)
  ) u_tgt_axi_chk (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(tgt_axi.awvalid),
      .awready(tgt_axi.awready),
      .awid(tgt_axi.awid),
      .awaddr(tgt_axi.awaddr),
      .awlen(tgt_axi.awlen),
      .awsize(tgt_axi.awsize),
      .awburst(tgt_axi.awburst),
      .awlock(tgt_axi.awlock),
      .awcache(tgt_axi.awcache),
      .awprot(tgt_axi.awprot),
      .awqos(tgt_axi.awqos),
      .wvalid(tgt_axi.wvalid),
      .wready(tgt_axi.wready),
      .wdata(tgt_axi.wdata),
      .wstrb(tgt_axi.wstrb),
      .wlast(tgt_axi.wlast),
      .bvalid(tgt_axi.bvalid),
      .bready(tgt_axi.bready),
      .bid(tgt_axi.bid),
      .bresp(tgt_axi.bresp),
      .arvalid(tgt_axi.arvalid),
      .arready(tgt_axi.arready),
      .arid(tgt_axi.arid),
      .araddr(tgt_axi.araddr),
      .arlen(tgt_axi.arlen),
      .arsize(tgt_axi.arsize),
      .arburst(tgt_axi.arburst),
      .arlock(tgt_axi.arlock),
      .arcache(tgt_axi.arcache),
      .arprot(tgt_axi.arprot),
      .arqos(tgt_axi.arqos),
      .rvalid(tgt_axi.rvalid),
      .rready(tgt_axi.rready),
      .rid(tgt_axi.rid),
      .rdata(tgt_axi.rdata),
      .rresp(tgt_axi.rresp),
      .rlast(tgt_axi.rlast)
  );

  // Link protocol on all four hops
  bn_link_chk #(
      .DEPTH  (DEPTH_LOCAL),
      .VC_USED(4'b0011)
  ) u_req_in_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (req_in.valid),
      .vc       (req_in.vc),
      .flit     (req_in.flit),
      .credit   (req_in.credit),
      .occupancy('0)
  );

  bn_link_chk #(
      .DEPTH  (DEPTH_EJECT),
      .VC_USED(4'b0011)
  ) u_req_out_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (req_out.valid),
      .vc       (req_out.vc),
      .flit     (req_out.flit),
      .credit   (req_out.credit),
      .occupancy('0)
  );

  bn_link_chk #(
      .DEPTH  (DEPTH_LOCAL),
      .VC_USED(4'b1100)
  ) u_rsp_in_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (rsp_in.valid),
      .vc       (rsp_in.vc),
      .flit     (rsp_in.flit),
      .credit   (rsp_in.credit),
      .occupancy('0)
  );

  bn_link_chk #(
      .DEPTH  (DEPTH_EJECT),
      .VC_USED(4'b1100)
  ) u_rsp_out_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (rsp_out.valid),
      .vc       (rsp_out.vc),
      .flit     (rsp_out.flit),
      .credit   (rsp_out.credit),
      .occupancy('0)
  );

  // Knobs and state
  int unsigned quota;
  int unsigned reset_at;
  int unsigned max_cycles;
  longint unsigned cycle;
  int unsigned route_errors;
  pair_scoreboard sb;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Route fields of every head flit against the model
  function automatic void check_head(string where, node_t from, flit_t f, bit ordered);
    hdr_t h;
    port_mask_t adm;
    h   = hdr_t'(f.payload);
    adm = model_adm(from, h.dst, PORT_LOCAL, cfg.route_mode);
    if (h.src != from || h.adm != adm || h.pick != model_pick(adm) || h.ordered != ordered) begin
      route_errors++;
      if (route_errors <= MAX_ERRORS_SHOWN)
        $display(
            "[%0d] ERROR %s: src %0d dst %0d adm %b pick %0d ordered %0d, model adm %b pick %0d",
            cycle,
            where,
            h.src,
            h.dst,
            h.adm,
            h.pick,
            h.ordered,
            adm,
            model_pick(
                adm
            )
        );
    end
  endfunction

  // Follow the next value of the core reset
  always @(posedge clk) begin
    rst_n <= rst_next_n;
  end

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (req_in.valid && req_in.flit.head)
        check_head("request", INIT_NODE, req_in.flit, req_in.vc == VC_REQ0);
      if (rsp_in.valid && rsp_in.flit.head) check_head("response", TGT_NODE, rsp_in.flit, 1'b0);
    end
  end

  function automatic bit all_done();
    return u_source.done() && sb.empty() && init_idle && tgt_idle && u_req_link.empty()
        && u_rsp_link.empty();
  endfunction

  function automatic int unsigned total_errors();
    return sb.errors + route_errors + u_req_link.errors + u_rsp_link.errors;
  endfunction

  // Sequence
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "ni_pair";
    quota = plusarg_uint("quota", 400);
    reset_at = plusarg_uint("reset_at", 0);
    max_cycles = plusarg_uint("max_cycles", 200000);
    cfg = '0;
    cfg.route_mode = route_mode_e'(plusarg_uint("mode", 2));
    cfg.sel_mode = SEL_BUFFER;
    cycle = 0;
    route_errors = 0;
    sb = new();
    observer = sb;
    source_enable = 1'b0;
    source_quota = quota;
    source_targets = '0;
    source_targets[TGT_NODE] = 1'b1;
    $display("[0] %s: initiator node %0d, target node %0d, mode %0d, %0d transactions", test_name,
             INIT_NODE, TGT_NODE, cfg.route_mode, quota);

    // Power-on reset
    // The NIs' handshake registers are cleared by the first edge with the reset's next value low,
    // so the checks wait for that edge when the run starts from random state.
    $assertoff;
    por_n = 1'b0;
    rst_next_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    $asserton;
    repeat (4) @(posedge clk);
    por_n <= 1'b1;
    rst_next_n <= 1'b1;
    @(posedge clk);
    source_enable <= 1'b1;

    // Optional reset of the whole pair in mid-traffic
    if (reset_at != 0) begin
      wait (cycle >= 64'(reset_at));
      $display("[%0d] reset with %0d writes and %0d reads checked", cycle, sb.writes_checked,
               sb.reads_checked);
      rst_next_n <= 1'b0;
      repeat (10) @(posedge clk);
      sb.flush();
      source_quota <= source_issued + quota;
      rst_next_n <= 1'b1;
    end

    // Run until the source has finished and everything drained
    while (!all_done() && cycle < 64'(max_cycles)) begin
      @(posedge clk);
      if (cycle % 2000 == 0)
        $display(
            "[%0d] %0d issued, %0d writes and %0d reads checked",
            cycle,
            source_issued,
            sb.writes_checked,
            sb.reads_checked
        );
    end
    repeat (10) @(posedge clk);

    $display(
        "[%0d] %0d writes and %0d reads checked, %0d answered by the initiator NI, slice did %0d writes and %0d reads",
        cycle, sb.writes_checked, sb.reads_checked, sb.local_errors, sb.slice_writes,
        sb.slice_reads);
    if (cycle >= 64'(max_cycles)) begin
      $display("TEST FAILED %s: watchdog expired at cycle %0d", test_name, cycle);
      $fatal(1);
    end else if (total_errors() != 0) begin
      $display("TEST FAILED %s: %0d errors", test_name, total_errors());
      $fatal(1);
    end else if (!init_idle || !tgt_idle) begin
      $display("TEST FAILED %s: network interfaces not idle at the end", test_name);
      $fatal(1);
    end else begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end
  end

endmodule
/* verilator lint_on BLKSEQ */
