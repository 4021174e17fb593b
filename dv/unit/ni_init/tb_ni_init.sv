// Initiator NI testbench

module tb_ni_init;
  import bn_pkg::*;
  import bn_route_model_pkg::*;

  localparam logic [AXI_ADDR_W-1:0] MAP_BASE = MAP_BASE_DEFAULT;
  localparam int MAX_SHOWN_PER_KIND = 3;
  localparam int LATENCY_BOUND = 4;
  localparam int RECOVER_SLACK = 2;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;

  typedef enum int {
    ANSWER_NETWORK,
    ANSWER_DECERR,
    ANSWER_SLVERR
  } answer_e;

  typedef enum int {
    CTRL_RUN,
    CTRL_PAUSE_RISE,
    CTRL_RECOVER,
    CTRL_PAUSE_RESET,
    CTRL_RESET
  } ctrl_e;

  // One AXI transaction and what the network model did with it
  class txn_c;
    int                       serial;
    bit                       is_write;
    logic    [  AXI_ID_W-1:0] id;
    logic    [AXI_ADDR_W-1:0] addr;
    logic    [ AXI_LEN_W-1:0] len;
    logic    [           2:0] size;
    logic    [           1:0] burst;
    logic                     lock;
    logic    [           3:0] cache;
    logic    [           2:0] prot;
    logic    [           3:0] qos;
    logic    [AXI_DATA_W-1:0] wdata             [$];
    logic    [AXI_STRB_W-1:0] wstrb             [$];
    answer_e                  answer;
    node_t                    target;

    bit                       aw_done;
    longint                   accept_cycle;
    longint                   last_w_cycle;
    int                       w_beats;
    bit                       injected;
    logic    [     TAG_W-1:0] tag;
    logic    [   EPOCH_W-1:0] epoch;
    bit                       dropped;
    bit                       aborted;
    bit                       real_before_abort;
    logic    [AXI_DATA_W-1:0] rdata             [$];
    logic    [           1:0] rresp             [$];
    logic    [           1:0] bresp;
    int                       cut_after;
    int                       beats_sent;
    bit                       rsp_done;
    longint                   rsp_first_cycle;

    int                       beats_seen;
    bit                       synth_phase;
    bit                       first_seen;
    longint                   first_cycle;
    bit                       completed;

    function int beats();
      return int'(len) + 1;
    endfunction
  endclass

  // Request waiting in the network model for its answer
  class job_c;
    txn_c                 txn;
    logic   [  TAG_W-1:0] tag;
    logic   [EPOCH_W-1:0] epoch;
    node_t                src;
    longint               ready_cycle;
  endclass

  // Flit queued by the network model toward the NI
  class out_flit_c;
    flit_t flit;
    txn_c  txn;
    int    beat;
    bit    is_head;
    bit    is_tail;
    bit    stale;
    bit    counted_poison;
  endclass

  // Clock and reset
  // The testbench drives the core reset's next value, as the tier's reset sequencer does, and
  // rst_n follows it by one cycle.
  logic  clk;
  logic  rst_next_n = 1'b0;
  logic  rst_n = 1'b0;
  logic  por_n;
  logic  recover_i;
  node_t node;
  cfg_t  cfg;
  logic  idle;
  logic  held;
  logic  stale;
  logic  decerr;
  logic  poison;

  bn_axi_if axi ();
  bn_link_if to_router ();
  bn_link_if from_router ();

  bn_ni_init #(
      .MAP_BASE(MAP_BASE)
  ) u_ni_init (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_next_n (rst_next_n),
      .por_n      (por_n),
      .node_i     (node),
      .cfg_i      (cfg),
      .axi        (axi),
      .to_router  (to_router),
      .from_router(from_router),
      .recover_i  (recover_i),
      .idle_o     (idle),
      .held_o     (held),
      .stale_o    (stale),
      .decerr_o   (decerr),
      .poison_o   (poison)
  );

  bind bn_ni_init bn_ni_init_port_chk u_port_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .awvalid  (axi.awvalid),
      .awready  (axi.awready),
      .wvalid   (axi.wvalid),
      .wready   (axi.wready),
      .arvalid  (axi.arvalid),
      .arready  (axi.arready),
      .bvalid   (axi.bvalid),
      .bready   (axi.bready),
      .bid      (axi.bid),
      .bresp    (axi.bresp),
      .rvalid   (axi.rvalid),
      .rready   (axi.rready),
      .rid      (axi.rid),
      .rdata    (axi.rdata),
      .rresp    (axi.rresp),
      .rlast    (axi.rlast),
      .tx_valid (to_router.valid),
      .tx_vc    (to_router.vc),
      .tx_flit  (to_router.flit),
      .rx_credit(from_router.credit)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Run settings
  string                      test_name;
  int                         seed;
  int                         num_txns;
  int                         id_range;
  int                         num_targets;
  int                         err_pct;
  int                         poison_pct;
  int                         slice_err_pct;
  int                         valid_gap_pct;
  int                         ready_gap_pct;
  int                         credit_gap_pct;
  int                         send_gap_pct;
  int                         rsp_delay_max;
  int                         recover_events;
  int                         reset_events;
  bit                         full_mode;
  bit                         latency_mode;
  int                         burst_beats;
  bit                         collide_mode;
  bit                         need_alloc_release;
  bit                         need_release_pick;
  int                         watchdog_cycles;

  // Scoreboard state
  logic      [          31:0] rand_state;
  longint                     cycle;
  int                         error_kinds          [string];
  string                      first_error;
  int                         errors;
  int                         generated;
  int                         completed_count;
  int                         network_count;
  int                         decerr_expected;
  int                         poison_expected;
  int                         poison_stale;
  int                         stale_expected;
  int                         decerr_seen;
  int                         poison_seen;
  int                         stale_seen;
  int                         max_rd_outstanding;
  int                         max_wr_outstanding;
  int                         rd_outstanding;
  int                         wr_outstanding;
  int                         req_latency_max;
  int                         rsp_latency_max;
  int                         latency_samples;
  int                         aborted_count;
  int                         aborted_real_beats;
  int                         aborted_slverr_beats;
  int                         w_early_cycles;
  int                         fills_done;
  bit                         withhold;
  bit                         hold_mode;
  bit                         mode_change;
  bit                         small_mode;
  int                         recover_offered;
  int                         recover_accepted;
  longint                     hold_cycle;
  longint                     release_cycle;

  // Release collision cover
  int                         alloc_release_hits;
  int                         release_pick_hits;
  int                         release_stall_hits;
  longint                     rd_release_cycle     [1<<AXI_ID_W];
  longint                     wr_release_cycle     [1<<AXI_ID_W];
  bit                         b_ready_last;
  bit                         r_ready_last;

  txn_c                       ar_queue             [          $];
  txn_c                       aw_queue             [          $];
  txn_c                       w_queue              [          $];
  txn_c                       rd_order             [1<<AXI_ID_W]                    [$];
  txn_c                       wr_order             [1<<AXI_ID_W]                    [$];
  txn_c                       rd_pending           [          $];
  txn_c                       wr_pending           [          $];
  txn_c                       all_txns             [          $];
  txn_c                       rd_tag_owner         [ READ_SLOTS];
  txn_c                       wr_tag_owner         [WRITE_SLOTS];
  job_c                       jobs                 [          $];
  out_flit_c                  send_queue           [          2]                    [$];
  bit                         send_open            [          2];
  bit                         send_stale           [          2];
  int                         send_credit          [          2];
  flit_t                      recv_buffer          [          2]                    [$];
  int                         recv_unadvertised    [          2];
  bit                         recv_open            [          2];
  txn_c                       recv_txn             [          2];
  int                         recv_beat            [          2];
  logic      [AXI_DATA_W-1:0] shadow               [logic         [AXI_ADDR_W-1:0]];

  // Epoch and recovery model
  logic      [   EPOCH_W-1:0] epoch_model;
  bit                         epoch_known;
  bit                         recover_q;
  longint                     rise_cycle;
  ctrl_e                      ctrl;
  int                         ctrl_count;
  int                         want_recover;
  int                         want_reset;
  int                         want_por;
  int                         por_events;
  bit                         reset_is_por;
  logic      [   EPOCH_W-1:0] por_epoch;
  bit                         held_seen;

  // AXI output history for stability checks
  logic                       b_stall;
  logic      [  AXI_ID_W-1:0] b_stall_id;
  logic      [           1:0] b_stall_resp;
  logic                       r_stall;
  logic      [  AXI_ID_W-1:0] r_stall_id;
  logic      [AXI_DATA_W-1:0] r_stall_data;
  logic      [           1:0] r_stall_resp;
  logic                       r_stall_last;

  // Random numbers from a fixed seed
  function automatic int unsigned rand32();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic int unsigned rand_below(input int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
  endfunction

  function automatic bit chance(input int percent);
    return rand_below(100) < percent;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] rand_data();
    logic [AXI_DATA_W-1:0] value;
    for (int i = 0; i < AXI_DATA_W / 32; i++) value[i*32+:32] = rand32();
    return value;
  endfunction

  function automatic void fail(input string text);
    string kind;
    int    start;

    errors++;
    if (errors == 1) first_error = text;

    // Count the error by its text after the transaction name, digits removed
    start = 0;
    for (int i = 0; i + 1 < text.len(); i++) begin
      if (text[i] == ":" && text[i+1] == " ") begin
        start = i + 2;
        break;
      end
    end
    kind = "";
    for (int i = start; i < text.len(); i++) begin
      if (!(text[i] inside {["0" : "9"]})) kind = {kind, string'(text[i])};
    end
    if (start == 0 || kind.len() == 0) kind = text;
    if (error_kinds.exists(kind)) error_kinds[kind]++;
    else error_kinds[kind] = 1;

    // Show the first few of each kind
    if (error_kinds[kind] <= MAX_SHOWN_PER_KIND) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic string txn_name(input txn_c t);
    return $sformatf(
        "%s #%0d id %0d addr %h len %0d",
        t.is_write ? "write" : "read",
        t.serial,
        t.id,
        t.addr,
        t.len
    );
  endfunction

  // Decode the address map
  function automatic answer_e classify(input logic [AXI_ADDR_W-1:0] addr,
                                       input logic [AXI_LEN_W-1:0] len);
    if (addr[AXI_ADDR_W-1:MAP_WINDOW_W] != MAP_BASE[AXI_ADDR_W-1:MAP_WINDOW_W]) begin
      return ANSWER_DECERR;
    end
    if (len > AXI_LEN_W'(MAX_BEATS - 1)) return ANSWER_SLVERR;
    return ANSWER_NETWORK;
  endfunction

  // Generate one random transaction
  function automatic txn_c make_txn(input bit is_write, input bit allow_error);
    txn_c  t;
    int    kind;
    int    offset;
    node_t target;

    t          = new();
    t.serial   = generated++;
    t.is_write = is_write;
    t.id       = AXI_ID_W'(rand_below(id_range));
    t.size     = 3'(rand_below(6));
    t.burst    = 2'(rand_below(3));
    t.lock     = chance(5);
    t.cache    = 4'(rand32());
    t.prot     = 3'(rand32());
    t.qos      = 4'(rand32());
    t.len      = AXI_LEN_W'(rand_below(burst_beats));
    target     = node_t'(rand_below(num_targets));
    offset     = int'(rand32() & 32'h000f_f000) | int'(rand_below(128 - MAX_BEATS) * BEAT_BYTES);
    t.addr     = MAP_BASE | (AXI_ADDR_W'(target) << SLICE_OFFSET_W) | AXI_ADDR_W'(offset);

    // Pick a local error now and then
    kind       = allow_error ? int'(rand_below(100)) : 100;
    if (kind < err_pct / 2) begin
      t.addr[AXI_ADDR_W-1:MAP_WINDOW_W] = MAP_BASE[AXI_ADDR_W-1:MAP_WINDOW_W] ^ (
          (AXI_ADDR_W - MAP_WINDOW_W)'(rand_below(63) + 1));
    end else if (kind < err_pct) begin
      t.len = AXI_LEN_W'(MAX_BEATS + rand_below(8));
      if (chance(3)) t.len = '1;
    end
    t.answer = classify(t.addr, t.len);
    t.target = node_t'(t.addr[SLICE_OFFSET_W+:NODE_W]);

    if (is_write) begin
      for (int b = 0; b < t.beats(); b++) begin
        t.wdata.push_back(rand_data());
        t.wstrb.push_back(chance(70) ? '1 : AXI_STRB_W'({rand32()}));
      end
    end
    all_txns.push_back(t);
    return t;
  endfunction

  // Shadow memory of every slice, one entry per beat address
  function automatic logic [AXI_DATA_W-1:0] mem_read(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_ADDR_W-1:0] key;
    key = addr & ~AXI_ADDR_W'(BEAT_BYTES - 1);
    if (!shadow.exists(key)) shadow[key] = {8{key ^ 32'h5a5a_0000}};
    return shadow[key];
  endfunction

  function automatic void mem_write(input logic [AXI_ADDR_W-1:0] addr,
                                    input logic [AXI_DATA_W-1:0] data,
                                    input logic [AXI_STRB_W-1:0] strb);
    logic [AXI_DATA_W-1:0] word;
    word = mem_read(addr);
    for (int i = 0; i < AXI_STRB_W; i++) if (strb[i]) word[i*8+:8] = data[i*8+:8];
    shadow[addr&~AXI_ADDR_W'(BEAT_BYTES-1)] = word;
  endfunction

  // Remove a transaction from a list
  function automatic void remove_txn(ref txn_c list[$], input txn_c t);
    foreach (list[i]) begin
      if (list[i] == t) begin
        list.delete(i);
        return;
      end
    end
  endfunction

  // Oldest accepted transaction with the AXI fields of a header
  function automatic txn_c find_match(ref txn_c list[$], input hdr_t hdr);
    foreach (list[i]) begin
      txn_c t;
      t = list[i];
      if (t.id == hdr.id && t.addr == hdr.addr && t.len == hdr.len && t.size == hdr.size &&
          t.burst == hdr.burst && t.lock == hdr.lock && t.cache == hdr.cache &&
          t.prot == hdr.prot && t.qos == hdr.qos) begin
        return t;
      end
    end
    return null;
  endfunction

  // Check a request head against the oldest matching transaction
  function automatic void receive_head(input int vc, input flit_t flit);
    hdr_t       hdr;
    txn_c       match;
    port_mask_t exp_adm;
    port_e      exp_pick;
    bit         is_write;
    bit         old_epoch;

    hdr      = hdr_t'(flit.payload);
    is_write = (vc == VC_REQ0);
    if (flit.side != '0) fail($sformatf("head side %h is not zero", flit.side));
    if (flit.poison) fail("request head carries poison");
    if (hdr.ptype != (is_write ? PKT_WR_REQ : PKT_RD_REQ)) begin
      fail($sformatf("ptype %0d on VC %0d", hdr.ptype, vc));
    end

    // Find the oldest accepted transaction with these AXI fields
    if (is_write) match = find_match(wr_pending, hdr);
    else match = find_match(rd_pending, hdr);
    if (match == null) begin
      fail($sformatf(
           "request packet matches no accepted transaction: %s id %0d addr %h len %0d",
           is_write ? "write" : "read",
           hdr.id,
           hdr.addr,
           hdr.len
           ));
      recv_txn[vc] = null;
      return;
    end
    if (is_write) remove_txn(wr_pending, match);
    else remove_txn(rd_pending, match);
    recv_txn[vc] = match;

    // Same-ID writes to one target leave in AW order
    if (is_write) begin
      foreach (wr_pending[i]) begin
        if (wr_pending[i].serial < match.serial && wr_pending[i].id == match.id &&
            wr_pending[i].target == match.target) begin
          fail($sformatf(
               "%s injected ahead of older same-ID write #%0d to the same target",
               txn_name(
                   match
               ),
               wr_pending[i].serial
               ));
        end
      end
    end

    // Check the header fields
    model_first_hop(node, match.target, cfg.route_mode, exp_adm, exp_pick);
    if (hdr.dst != match.target) fail($sformatf("%s: dst %0d", txn_name(match), hdr.dst));
    if (hdr.src != node) fail($sformatf("%s: src %0d", txn_name(match), hdr.src));
    if (hdr.adm != exp_adm || hdr.pick != exp_pick) begin
      fail($sformatf(
           "%s: route adm %s pick %s, model %s %s",
           txn_name(
               match
           ),
           mask_name(
               hdr.adm
           ),
           port_name(
               hdr.pick
           ),
           mask_name(
               exp_adm
           ),
           port_name(
               exp_pick
           )
           ));
    end
    if (hdr.ordered != is_write) fail($sformatf("%s: ordered %0d", txn_name(match), hdr.ordered));
    if (hdr.resp != 2'b00 || hdr.rsvd != '0) begin
      fail($sformatf("%s: resp or rsvd not zero", txn_name(match)));
    end
    if (match.answer != ANSWER_NETWORK) begin
      fail($sformatf("%s: locally answered transaction sent to the network", txn_name(match)));
    end
    if (is_write && match.w_beats != match.beats()) begin
      fail($sformatf("%s: injected before its burst was complete", txn_name(match)));
    end

    // Check the tag is free in its direction
    if (is_write ? (wr_tag_owner[hdr.tag] != null) : (rd_tag_owner[hdr.tag] != null)) begin
      fail($sformatf("%s: tag %0d still in use", txn_name(match), hdr.tag));
    end
    if (is_write) wr_tag_owner[hdr.tag] = match;
    else rd_tag_owner[hdr.tag] = match;

    // Check the epoch and the injection hold
    old_epoch = epoch_known && (hdr.epoch == epoch_model - 1'b1);
    if (!epoch_known) begin
      epoch_model = hdr.epoch;
      por_epoch   = hdr.epoch;
      epoch_known = 1'b1;
      $display("First request carries epoch %0d", hdr.epoch);
    end
    if (recover_i && cycle > rise_cycle + RECOVER_SLACK) begin
      fail($sformatf("%s: injected %0d cycles into recovery", txn_name(match), cycle - rise_cycle));
    end
    if (hdr.epoch != epoch_model && !(old_epoch && recover_i && cycle <= rise_cycle + RECOVER_SLACK))
        begin
      fail($sformatf("%s: epoch %0d, model %0d", txn_name(match), hdr.epoch, epoch_model));
    end
    if (hdr.epoch != epoch_model) begin
      match.aborted = 1'b1;
      aborted_count++;
    end
    if (cfg.inject_hold && cycle > hold_cycle + RECOVER_SLACK) begin
      fail($sformatf("%s: injected %0d cycles into inject_hold", txn_name(match), cycle - hold_cycle
           ));
    end

    match.injected = 1'b1;
    match.tag      = hdr.tag;
    match.epoch    = hdr.epoch;
    network_count++;

    // Record the request latency at zero load
    if (latency_mode) begin
      int latency;
      latency = int'(cycle - (is_write ? match.last_w_cycle : match.accept_cycle));
      latency_samples++;
      if (latency > req_latency_max) req_latency_max = latency;
      if (latency > LATENCY_BOUND) begin
        fail($sformatf("%s: request latency %0d cycles", txn_name(match), latency));
      end
    end

    // Queue the answer in the network model
    begin
      job_c job;
      job             = new();
      job.txn         = match;
      job.tag         = hdr.tag;
      job.epoch       = hdr.epoch;
      job.src         = hdr.src;
      job.ready_cycle = cycle + 1 + (latency_mode ? 0 : rand_below(rsp_delay_max + 1));
      jobs.push_back(job);
    end
  endfunction

  // Check one request flit as the router would take it in
  function automatic void receive_flit(input int vc, input flit_t flit);
    if (flit.head) begin
      if (recv_open[vc]) fail($sformatf("head on VC %0d inside an open packet", vc));
      recv_open[vc] = 1'b1;
      recv_beat[vc] = 0;
      receive_head(vc, flit);
      if (vc == VC_REQ1 && !flit.tail) fail("read request is longer than one flit");
    end else begin
      if (!recv_open[vc]) fail($sformatf("body flit on VC %0d outside a packet", vc));
      if (flit.poison) fail("request data flit carries poison");
      if (recv_txn[vc] != null) begin
        txn_c t;
        t = recv_txn[vc];
        if (recv_beat[vc] >= t.beats()) begin
          fail($sformatf("%s: more than %0d data flits", txn_name(t), t.beats()));
        end else begin
          if (flit.payload != t.wdata[recv_beat[vc]] || flit.side != t.wstrb[recv_beat[vc]]) begin
            fail($sformatf("%s: beat %0d data or strobes differ", txn_name(t), recv_beat[vc]));
          end
          mem_write(t.addr + AXI_ADDR_W'(recv_beat[vc] * BEAT_BYTES), flit.payload, flit.side);
        end
        if (flit.tail != (recv_beat[vc] == t.beats() - 1)) begin
          fail($sformatf("%s: tail flag %0d on beat %0d", txn_name(t), flit.tail, recv_beat[vc]));
        end
      end
      recv_beat[vc]++;
    end
    if (flit.tail) recv_open[vc] = 1'b0;
  endfunction

  // Build the answer to one request and queue its flits
  function automatic void build_response(input job_c job);
    txn_c      t;
    hdr_t      hdr;
    int        vc_index;
    bit        stale_packet;
    out_flit_c item;
    int        cut;

    t            = job.txn;
    vc_index     = int'(rand_below(2));
    stale_packet = t.dropped || t.aborted || (job.epoch != epoch_model);
    cut          = -1;

    hdr          = '0;
    hdr.ptype    = t.is_write ? PKT_WR_RSP : PKT_RD_RSP;
    hdr.dst      = job.src;
    hdr.src      = t.target;
    hdr.adm      = port_bit(PORT_LOCAL);
    hdr.pick     = PORT_LOCAL;
    hdr.tag      = job.tag;
    hdr.epoch    = job.epoch;
    hdr.id       = t.id;
    hdr.addr     = t.addr;
    hdr.len      = t.len;
    hdr.size     = t.size;
    hdr.burst    = t.burst;

    // Fill in the answer while the epoch is live, filler data otherwise
    if (stale_packet && !t.is_write) begin
      t.rdata.delete();
      t.rresp.delete();
      for (int b = 0; b < t.beats(); b++) begin
        t.rdata.push_back(rand_data());
        t.rresp.push_back(RESP_OKAY);
      end
    end
    if (!stale_packet) begin
      if (t.is_write) begin
        t.bresp = chance(slice_err_pct) ? (chance(50) ? RESP_SLVERR : RESP_DECERR) : RESP_OKAY;
      end else begin
        t.rdata.delete();
        t.rresp.delete();
        for (int b = 0; b < t.beats(); b++) begin
          t.rdata.push_back(mem_read(t.addr + AXI_ADDR_W'(b * BEAT_BYTES)));
          t.rresp.push_back(chance(slice_err_pct) ? (chance(50
                            ) ? RESP_SLVERR : RESP_DECERR) : RESP_OKAY);
        end
        if (chance(poison_pct)) cut = int'(rand_below(t.beats()));
      end
      t.cut_after = cut;
    end
    if (t.is_write) hdr.resp = t.bresp;

    // Head flit
    item = new();
    item.txn = t;
    item.beat = -1;
    item.is_head = 1'b1;
    item.stale = stale_packet;
    item.flit = '{
        head: 1'b1,
        tail: t.is_write,
        poison: 1'b0,
        side: '0,
        payload: FLIT_DATA_W'(hdr)
    };
    item.is_tail = t.is_write;
    send_queue[vc_index].push_back(item);

    // Data flits, cut by a poisoned tail now and then
    if (!t.is_write) begin
      for (int b = 0; b < t.beats(); b++) begin
        item = new();
        item.txn = t;
        item.beat = b;
        item.stale = stale_packet;
        if (b == cut) begin
          item.flit = '{head: 1'b0, tail: 1'b1, poison: 1'b1, side: '0, payload: '0};
          item.is_tail = 1'b1;
          item.counted_poison = 1'b1;
          send_queue[vc_index].push_back(item);
          break;
        end
        item.flit = '{
            head: 1'b0,
            tail: (b == t.beats() - 1),
            poison: 1'b0,
            side: FLIT_SIDE_W'(t.rresp[b]),
            payload: t.rdata[b]
        };
        item.is_tail = (b == t.beats() - 1);
        send_queue[vc_index].push_back(item);
      end
    end
  endfunction

  // Note one response flit taken by the NI; staleness is decided by the head as it arrives
  function automatic void sent_flit(input int v, input out_flit_c item);
    txn_c t;
    hdr_t hdr;
    t = item.txn;
    if (item.is_head) begin
      hdr = hdr_t'(item.flit.payload);
      send_stale[v] = item.stale || t.dropped || t.aborted || (hdr.epoch != epoch_model);
      if (send_stale[v]) stale_expected++;
    end
    if (send_stale[v]) begin
      if (item.flit.poison) poison_stale++;
      return;
    end
    if (item.counted_poison) poison_expected++;
    if (item.is_head && t.is_write) t.rsp_first_cycle = cycle + 1;
    if (!item.is_head && item.beat == 0) t.rsp_first_cycle = cycle + 1;
    if (!item.is_head && !item.flit.poison) t.beats_sent = item.beat + 1;
    if (item.is_tail) t.rsp_done = 1'b1;
  endfunction

  // Expected data and code of one R beat
  function automatic void check_r_beat(input txn_c t, input logic [AXI_DATA_W-1:0] data,
                                       input logic [1:0] resp, input logic last);
    int b;
    bit real_ok;
    bit synth_ok;

    b = t.beats_seen;
    if (last != (b == t.beats() - 1)) begin
      fail($sformatf("%s: RLAST %0d on beat %0d", txn_name(t), last, b));
    end

    if (t.answer == ANSWER_DECERR || t.answer == ANSWER_SLVERR) begin
      if (resp != (t.answer == ANSWER_DECERR ? RESP_DECERR : RESP_SLVERR) || data != '0) begin
        fail($sformatf(
             "%s: beat %0d resp %0d data %h for a local error", txn_name(t), b, resp, data[31:0]));
      end
      return;
    end

    real_ok  = (b < t.beats_sent) && data == t.rdata[b] && resp == t.rresp[b];
    synth_ok = (resp == RESP_SLVERR) && (data == '0);

    // Aborted reads give a prefix of real beats, then SLVERR after recovery
    if (t.aborted) begin
      if (!t.synth_phase && t.real_before_abort) begin
        if (real_ok && !(t.cut_after >= 0 && b >= t.cut_after)) begin
          aborted_real_beats++;
          return;
        end
        if (t.cut_after >= 0 && b >= t.cut_after && synth_ok) return;
      end
      t.synth_phase = 1'b1;
      aborted_slverr_beats++;
      if (!synth_ok) fail($sformatf("%s: aborted beat %0d resp %0d", txn_name(t), b, resp));
      if (recover_i) fail($sformatf("%s: aborted beat %0d answered in recovery", txn_name(t), b));
      return;
    end

    // Poisoned reads keep the beats that arrived
    if (t.cut_after >= 0 && b >= t.cut_after) begin
      if (!t.rsp_done) fail($sformatf("%s: beat %0d before the poisoned tail", txn_name(t), b));
      if (!synth_ok) begin
        fail($sformatf(
             "%s: beat %0d after poison resp %0d data %h", txn_name(t), b, resp, data[31:0]));
      end
      return;
    end

    if (b >= t.beats_sent) begin
      fail($sformatf("%s: beat %0d returned before it arrived", txn_name(t), b));
    end else if (!real_ok) begin
      fail($sformatf(
           "%s: beat %0d data %h resp %0d, model %h resp %0d",
           txn_name(
               t
           ),
           b,
           data[31:0],
           resp,
           t.rdata[b][31:0],
           t.rresp[b]
           ));
    end
  endfunction

  // Close a transaction at its last response handshake
  function automatic void complete_txn(input txn_c t);
    t.completed = 1'b1;
    completed_count++;
    if (t.injected) begin
      if (t.is_write && wr_tag_owner[t.tag] == t) wr_tag_owner[t.tag] = null;
      if (!t.is_write && rd_tag_owner[t.tag] == t) rd_tag_owner[t.tag] = null;
    end
    if (t.is_write) wr_outstanding--;
    else rd_outstanding--;
    if (completed_count % 500 == 0) begin
      $display("cycle %0d: %0d of %0d transactions complete, %0d via the network", cycle,
               completed_count, num_txns, network_count);
    end
  endfunction

  // Response latency at zero load
  function automatic void note_first_response(input txn_c t);
    int latency;
    if (t.first_seen) return;
    t.first_seen = 1'b1;
    if (!latency_mode || t.answer != ANSWER_NETWORK) return;
    latency = int'(cycle - t.rsp_first_cycle);
    if (latency > rsp_latency_max) rsp_latency_max = latency;
    if (latency > LATENCY_BOUND) begin
      fail($sformatf("%s: response latency %0d cycles", txn_name(t), latency));
    end
  endfunction

  // Count a release that meets an allocation or the previous release of its ID
  function automatic void note_one_release(input bit is_write, input logic [AXI_ID_W-1:0] id,
                                           input int outstanding, input bit alloc_same_id);
    longint last;
    string  kind;

    // Count the only slot of an ID freed while the same ID allocates
    if (outstanding == 1 && alloc_same_id) begin
      alloc_release_hits++;
      if (alloc_release_hits <= 3) begin
        kind = is_write ? "write" : "read";
        $display("cycle %0d: %s id %0d releases its only slot while the same id allocates", cycle,
                 kind, id);
      end
    end

    // Count releases of one ID one or two cycles apart
    last = is_write ? wr_release_cycle[id] : rd_release_cycle[id];
    if (last == cycle - 1) release_pick_hits++;
    if (last == cycle - 2 && !(is_write ? b_ready_last : r_ready_last)) release_stall_hits++;
    if (is_write) wr_release_cycle[id] = cycle;
    else rd_release_cycle[id] = cycle;
  endfunction

  // Sample release collisions before the scoreboard moves
  function automatic void note_release_collisions();
    if (axi.bvalid && axi.bready) begin
      note_one_release(1'b1, axi.bid, wr_order[axi.bid].size(),
                       axi.awvalid && axi.awready && axi.awid == axi.bid);
    end
    if (axi.rvalid && axi.rready && rd_order[axi.rid].size() > 0) begin
      if (axi.rlast || rd_order[axi.rid][0].beats_seen + 1 >= rd_order[axi.rid][0].beats()) begin
        note_one_release(1'b0, axi.rid, rd_order[axi.rid].size(),
                         axi.arvalid && axi.arready && axi.arid == axi.rid);
      end
    end
    b_ready_last = axi.bready;
    r_ready_last = axi.rready;
  endfunction

  // Sample the AXI port at this edge
  task automatic sample_axi();
    // Check output stability under backpressure
    if (b_stall && (!axi.bvalid || axi.bid != b_stall_id || axi.bresp != b_stall_resp)) begin
      fail("B changed while stalled");
    end
    if (r_stall && (!axi.rvalid || axi.rid != r_stall_id || axi.rdata != r_stall_data ||
                    axi.rresp != r_stall_resp || axi.rlast != r_stall_last)) begin
      fail("R changed while stalled");
    end
    b_stall      = axi.bvalid && !axi.bready;
    b_stall_id   = axi.bid;
    b_stall_resp = axi.bresp;
    r_stall      = axi.rvalid && !axi.rready;
    r_stall_id   = axi.rid;
    r_stall_data = axi.rdata;
    r_stall_resp = axi.rresp;
    r_stall_last = axi.rlast;

    if ($isunknown(
            {axi.awready, axi.wready, axi.arready, axi.bvalid, axi.rvalid, to_router.valid}
        )) begin
      fail("unknown AXI or link control output");
    end

    // Note first valid cycles for latency
    if (axi.bvalid && wr_order[axi.bid].size() > 0) note_first_response(wr_order[axi.bid][0]);
    if (axi.rvalid && rd_order[axi.rid].size() > 0) note_first_response(rd_order[axi.rid][0]);

    note_release_collisions();

    // Responses first, so a freed slot counts before a new request
    if (axi.bvalid && axi.bready) begin
      if (wr_order[axi.bid].size() == 0) begin
        fail($sformatf("B for id %0d with nothing outstanding", axi.bid));
      end else begin
        txn_c t;
        t = wr_order[axi.bid].pop_front();
        if (t.w_beats != t.beats()) fail($sformatf("%s: B before the last W beat", txn_name(t)));
        case (t.answer)
          ANSWER_DECERR:
          if (axi.bresp != RESP_DECERR) fail($sformatf("%s: BRESP %0d", txn_name(t), axi.bresp));
          ANSWER_SLVERR:
          if (axi.bresp != RESP_SLVERR) fail($sformatf("%s: BRESP %0d", txn_name(t), axi.bresp));
          default: begin
            if (t.aborted) begin
              if (!(t.real_before_abort && axi.bresp == t.bresp)) begin
                if (axi.bresp != RESP_SLVERR) begin
                  fail($sformatf("%s: aborted write BRESP %0d", txn_name(t), axi.bresp));
                end
                if (recover_i)
                  fail($sformatf("%s: aborted write answered in recovery", txn_name(t)));
              end
            end else if (!t.rsp_done) begin
              fail($sformatf("%s: B before its response arrived", txn_name(t)));
            end else if (axi.bresp != t.bresp) begin
              fail($sformatf("%s: BRESP %0d, model %0d", txn_name(t), axi.bresp, t.bresp));
            end
          end
        endcase
        complete_txn(t);
      end
    end

    if (axi.rvalid && axi.rready) begin
      if (rd_order[axi.rid].size() == 0) begin
        fail($sformatf("R for id %0d with nothing outstanding", axi.rid));
      end else begin
        txn_c t;
        t = rd_order[axi.rid][0];
        check_r_beat(t, axi.rdata, axi.rresp, axi.rlast);
        t.beats_seen++;
        if (axi.rlast || t.beats_seen >= t.beats()) begin
          void'(rd_order[axi.rid].pop_front());
          complete_txn(t);
        end
      end
    end

    // Count write data offered ahead of its AW
    if (axi.wvalid && w_queue.size() > 0 && !w_queue[0].aw_done) w_early_cycles++;

    // Count requests offered with a free slot during recovery
    if (ctrl == CTRL_RECOVER) begin
      if (axi.arvalid && rd_outstanding < READ_SLOTS) recover_offered++;
      if (axi.awvalid && wr_outstanding < WRITE_SLOTS) recover_offered++;
      if (axi.arvalid && axi.arready || axi.awvalid && axi.awready) recover_accepted++;
    end

    // Requests
    if (axi.arvalid && axi.arready && ar_queue.size() > 0) begin
      txn_c t;
      t = ar_queue.pop_front();
      t.accept_cycle = cycle;
      if (t.first_cycle != 0) begin
        $display("cycle %0d: %s offered in the first cycle after reset, accepted after %0d cycles",
                 cycle, txn_name(t), cycle - t.first_cycle);
      end
      rd_order[t.id].push_back(t);
      if (t.answer == ANSWER_NETWORK) rd_pending.push_back(t);
      if (t.answer == ANSWER_DECERR) decerr_expected++;
      rd_outstanding++;
      if (rd_outstanding > READ_SLOTS) fail($sformatf("%0d reads outstanding", rd_outstanding));
      if (rd_outstanding > max_rd_outstanding) max_rd_outstanding = rd_outstanding;
    end
    if (axi.awvalid && axi.awready && aw_queue.size() > 0) begin
      txn_c t;
      t = aw_queue.pop_front();
      t.accept_cycle = cycle;
      if (t.first_cycle != 0) begin
        $display("cycle %0d: %s offered in the first cycle after reset, accepted after %0d cycles",
                 cycle, txn_name(t), cycle - t.first_cycle);
      end
      t.aw_done = 1'b1;
      wr_order[t.id].push_back(t);
      if (t.answer == ANSWER_DECERR) decerr_expected++;
      wr_outstanding++;
      if (wr_outstanding > WRITE_SLOTS) fail($sformatf("%0d writes outstanding", wr_outstanding));
      if (wr_outstanding > max_wr_outstanding) max_wr_outstanding = wr_outstanding;
    end
    if (axi.wvalid && axi.wready && w_queue.size() > 0) begin
      txn_c t;
      t = w_queue[0];
      if (!t.aw_done || t.accept_cycle == cycle) begin
        fail($sformatf("%s: W beat accepted before its AW", txn_name(t)));
      end
      t.w_beats++;
      if (t.w_beats == t.beats()) begin
        t.last_w_cycle = cycle;
        void'(w_queue.pop_front());
        if (t.answer == ANSWER_NETWORK) wr_pending.push_back(t);
      end
    end
  endtask

  // Sample the two links at this edge
  task automatic sample_links();
    // Requests from the NI
    if (to_router.valid) begin
      int vc;
      vc = int'(to_router.vc);
      if (vc > 1) begin
        fail($sformatf("request flit on VC %0d", vc));
      end else begin
        if (recv_buffer[vc].size() >= DEPTH_LOCAL)
          fail($sformatf("VC %0d sent without credit", vc));
        // A tail may close the last open packet in the cycle held_o rises
        if (held && (to_router.flit.head || !to_router.flit.tail)) begin
          fail($sformatf(
               "flit sent while held_o is high: VC %0d head %0d tail %0d, %0d cycles after the rise",
               vc,
               to_router.flit.head,
               to_router.flit.tail,
               cycle - rise_cycle
               ));
        end
        recv_buffer[vc].push_back(to_router.flit);
        receive_flit(vc, to_router.flit);
      end
    end

    // Credits from the NI
    if (from_router.credit[1:0] != 2'b00) fail("credit returned for a request VC");
    for (int v = 0; v < 2; v++) begin
      if (from_router.credit[2+v]) begin
        send_credit[v]++;
        if (send_credit[v] > DEPTH_EJECT) fail($sformatf("VC %0d credit above depth", 2 + v));
      end
    end
  endtask

  // Drive the AXI port for the next cycle
  task automatic drive_axi();
    bit issue_ok;
    bit ar_open;
    bit aw_open;
    bit ar_meet;
    bit aw_meet;

    // Generate transactions ahead of the driver
    issue_ok = generated < num_txns && (ar_queue.size() < 3 || aw_queue.size() < 3);
    if (latency_mode) begin
      issue_ok = issue_ok && ar_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0
          && rd_outstanding == 0 && wr_outstanding == 0 && jobs.size() == 0 &&
          send_queue[0].size() == 0 && send_queue[1].size() == 0;
    end
    if (issue_ok) begin
      txn_c t;
      bit   is_write;
      if (ar_queue.size() >= 3) is_write = 1'b1;
      else if (aw_queue.size() >= 3) is_write = 1'b0;
      else is_write = chance(50);
      t = make_txn(is_write, 1'b1);
      if (t.is_write) begin
        aw_queue.push_back(t);
        w_queue.push_back(t);
      end else begin
        ar_queue.push_back(t);
      end
    end

    // Offer a same-id request with the stalled last response of its only slot
    ar_open = 1'b1;
    aw_open = 1'b1;
    ar_meet = 1'b0;
    aw_meet = 1'b0;
    if (collide_mode && ar_queue.size() > 0) begin
      ar_meet = axi.rvalid && !axi.rready && axi.rlast && axi.rid == ar_queue[0].id &&
          rd_order[axi.rid].size() == 1;
      ar_open = ar_meet || rd_order[ar_queue[0].id].size() == 0;
    end
    if (collide_mode && aw_queue.size() > 0) begin
      aw_meet = axi.bvalid && !axi.bready && axi.bid == aw_queue[0].id &&
          wr_order[axi.bid].size() == 1;
      aw_open = aw_meet || wr_order[aw_queue[0].id].size() == 0;
    end

    // Address channels hold their request until accepted
    if (!(axi.arvalid && !axi.arready)) begin
      if (ar_queue.size() > 0 && ar_open && (ar_meet || !chance(valid_gap_pct))) begin
        axi.arvalid <= 1'b1;
        axi.arid    <= ar_queue[0].id;
        axi.araddr  <= ar_queue[0].addr;
        axi.arlen   <= ar_queue[0].len;
        axi.arsize  <= ar_queue[0].size;
        axi.arburst <= ar_queue[0].burst;
        axi.arlock  <= ar_queue[0].lock;
        axi.arcache <= ar_queue[0].cache;
        axi.arprot  <= ar_queue[0].prot;
        axi.arqos   <= ar_queue[0].qos;
      end else begin
        axi.arvalid <= 1'b0;
      end
    end
    if (!(axi.awvalid && !axi.awready)) begin
      if (aw_queue.size() > 0 && aw_open && (aw_meet || !chance(valid_gap_pct))) begin
        axi.awvalid <= 1'b1;
        axi.awid    <= aw_queue[0].id;
        axi.awaddr  <= aw_queue[0].addr;
        axi.awlen   <= aw_queue[0].len;
        axi.awsize  <= aw_queue[0].size;
        axi.awburst <= aw_queue[0].burst;
        axi.awlock  <= aw_queue[0].lock;
        axi.awcache <= aw_queue[0].cache;
        axi.awprot  <= aw_queue[0].prot;
        axi.awqos   <= aw_queue[0].qos;
      end else begin
        axi.awvalid <= 1'b0;
      end
    end

    // Write data may run ahead of its AW
    if (!(axi.wvalid && !axi.wready)) begin
      if (w_queue.size() > 0 && !chance(valid_gap_pct)) begin
        axi.wvalid <= 1'b1;
        axi.wdata  <= w_queue[0].wdata[w_queue[0].w_beats];
        axi.wstrb  <= w_queue[0].wstrb[w_queue[0].w_beats];
        axi.wlast  <= (w_queue[0].w_beats == w_queue[0].beats() - 1);
      end else begin
        axi.wvalid <= 1'b0;
      end
    end

    // Response channel backpressure
    axi.bready <= latency_mode || aw_meet || !chance(ready_gap_pct);
    axi.rready <= latency_mode || ar_meet || !chance(ready_gap_pct);
  endtask

  // Drive the response link and the request credits for the next cycle
  task automatic drive_links();
    int choice;
    bit pause;

    // Answer ready requests in random order
    if (!withhold && jobs.size() > 0 && ctrl != CTRL_PAUSE_RISE && ctrl != CTRL_RESET) begin
      int ready[$];
      foreach (jobs[i]) if (jobs[i].ready_cycle <= cycle) ready.push_back(i);
      if (ready.size() > 0 && (latency_mode || chance(60))) begin
        int pick_index;
        pick_index = ready[rand_below(ready.size())];
        build_response(jobs[pick_index]);
        jobs.delete(pick_index);
      end
    end

    // Send one response flit with a credit, whole packets around a recover edge
    pause  = (ctrl == CTRL_PAUSE_RISE);
    choice = -1;
    if (ctrl != CTRL_PAUSE_RESET && !(latency_mode ? 1'b0 : chance(send_gap_pct))) begin
      int first;
      first = int'(rand_below(2));
      for (int k = 0; k < 2; k++) begin
        int v;
        v = (first + k) % 2;
        if (choice < 0 && send_queue[v].size() > 0 && send_credit[v] > 0 &&
            !(pause && !send_open[v])) begin
          choice = v;
        end
      end
    end
    if (choice >= 0) begin
      out_flit_c item;
      item = send_queue[choice].pop_front();
      send_credit[choice]--;
      send_open[choice] = !item.is_tail;
      from_router.valid <= 1'b1;
      from_router.vc    <= VC_W'(2 + choice);
      from_router.flit  <= item.flit;
      sent_flit(choice, item);
    end else begin
      from_router.valid <= 1'b0;
    end

    // Return request credits, one per VC per cycle
    for (int v = 0; v < 2; v++) begin
      if (recv_buffer[v].size() > 0 && (latency_mode || !chance(credit_gap_pct))) begin
        void'(recv_buffer[v].pop_front());
        recv_unadvertised[v]++;
      end
    end
    to_router.credit <= {2'b00, recv_unadvertised[1] > 0, recv_unadvertised[0] > 0};
    for (int v = 0; v < 2; v++) if (recv_unadvertised[v] > 0) recv_unadvertised[v]--;
  endtask

  // Drop everything the reset tier held
  task automatic apply_reset_model();
    foreach (all_txns[i]) begin
      txn_c t;
      t = all_txns[i];
      if (!t.completed) begin
        t.dropped   = 1'b1;
        t.completed = 1'b1;
      end
    end
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    rd_pending.delete();
    wr_pending.delete();
    foreach (rd_order[i]) rd_order[i].delete();
    foreach (wr_order[i]) wr_order[i].delete();
    foreach (rd_tag_owner[i]) rd_tag_owner[i] = null;
    foreach (wr_tag_owner[i]) wr_tag_owner[i] = null;
    rd_outstanding = 0;
    wr_outstanding = 0;
    for (int v = 0; v < 2; v++) begin
      // Keep whole packets still in the network, drop a packet cut by the reset
      while (send_open[v] && send_queue[v].size() > 0) begin
        out_flit_c item;
        item = send_queue[v].pop_front();
        send_open[v] = !item.is_tail;
      end
      foreach (send_queue[v][i]) send_queue[v][i].stale = 1'b1;
      send_open[v]   = 1'b0;
      send_credit[v] = 0;
      recv_buffer[v].delete();
      recv_unadvertised[v] = DEPTH_LOCAL;
      recv_open[v] = 1'b0;
      recv_txn[v] = null;
    end
    b_stall = 1'b0;
    r_stall = 1'b0;
  endtask

  // Mark transactions aborted where the NI sees recover_i rise
  task automatic detect_recover();
    if (recover_i && !recover_q) begin
      rise_cycle  = cycle;
      epoch_model = epoch_model + 1'b1;
      foreach (all_txns[i]) begin
        txn_c t;
        t = all_txns[i];
        if (t.injected && !t.completed && !t.dropped && !t.aborted) begin
          t.aborted = 1'b1;
          t.real_before_abort = t.rsp_done;
          aborted_count++;
        end
      end

      // Lose some answers to aborted requests in the network
      for (int i = jobs.size() - 1; i >= 0; i--) begin
        if (jobs[i].txn.aborted && chance(30)) jobs.delete(i);
      end
      $display("cycle %0d: recover_i rises, epoch model %0d, %0d aborted so far", cycle,
               epoch_model, aborted_count);
    end
    recover_q = recover_i;
    if (recover_i && held) held_seen = 1'b1;
  endtask

  // Queue one read and one write for the first cycle after reset
  task automatic push_first_requests();
    txn_c t;
    t = make_txn(1'b0, 1'b0);
    t.first_cycle = cycle + 1;
    ar_queue.push_front(t);
    t = make_txn(1'b1, 1'b0);
    t.first_cycle = cycle + 1;
    aw_queue.push_front(t);
    w_queue.push_front(t);
  endtask

  // Drive the first-cycle requests straight after reset
  task automatic drive_first_cycle();
    axi.arvalid <= 1'b1;
    axi.arid    <= ar_queue[0].id;
    axi.araddr  <= ar_queue[0].addr;
    axi.arlen   <= ar_queue[0].len;
    axi.arsize  <= ar_queue[0].size;
    axi.arburst <= ar_queue[0].burst;
    axi.arlock  <= ar_queue[0].lock;
    axi.arcache <= ar_queue[0].cache;
    axi.arprot  <= ar_queue[0].prot;
    axi.arqos   <= ar_queue[0].qos;
    axi.awvalid <= 1'b1;
    axi.awid    <= aw_queue[0].id;
    axi.awaddr  <= aw_queue[0].addr;
    axi.awlen   <= aw_queue[0].len;
    axi.awsize  <= aw_queue[0].size;
    axi.awburst <= aw_queue[0].burst;
    axi.awlock  <= aw_queue[0].lock;
    axi.awcache <= aw_queue[0].cache;
    axi.awprot  <= aw_queue[0].prot;
    axi.awqos   <= aw_queue[0].qos;
    axi.wvalid  <= 1'b1;
    axi.wdata   <= w_queue[0].wdata[0];
    axi.wstrb   <= w_queue[0].wstrb[0];
    axi.wlast   <= (w_queue[0].beats() == 1);
  endtask

  // Clear every testbench drive
  task automatic drive_idle();
    axi.arvalid       <= 1'b0;
    axi.awvalid       <= 1'b0;
    axi.wvalid        <= 1'b0;
    axi.bready        <= 1'b0;
    axi.rready        <= 1'b0;
    from_router.valid <= 1'b0;
    to_router.credit  <= '0;
  endtask

  // Smaller mesh for the node range decode
  localparam int unsigned SMALL_X = 3;
  localparam int unsigned SMALL_Y = 3;
  localparam int unsigned SMALL_Z = 2;
  localparam logic [AXI_ID_W-1:0] SMALL_MAPPED_ID = '1;

  bn_axi_if small_axi ();
  bn_link_if small_to_router ();
  bn_link_if small_from_router ();

  logic  small_idle;
  logic  small_held;
  logic  small_stale;
  logic  small_decerr;
  logic  small_poison;
  int    small_flits;
  int    small_decerr_seen;
  node_t small_expected_dst[$];
  int    small_unadvertised[2];

  bn_ni_init #(
      .MAP_BASE(MAP_BASE),
      .MESH_X  (SMALL_X),
      .MESH_Y  (SMALL_Y),
      .MESH_Z  (SMALL_Z)
  ) u_ni_init_small (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_next_n (rst_next_n),
      .por_n      (por_n),
      .node_i     ('0),
      .cfg_i      (cfg),
      .axi        (small_axi),
      .to_router  (small_to_router),
      .from_router(small_from_router),
      .recover_i  (1'b0),
      .idle_o     (small_idle),
      .held_o     (small_held),
      .stale_o    (small_stale),
      .decerr_o   (small_decerr),
      .poison_o   (small_poison)
  );

  always_comb begin
    small_from_router.valid = 1'b0;
    small_from_router.vc    = '0;
    small_from_router.flit  = '0;
    small_from_router.cost  = '0;
    small_from_router.wake  = 1'b0;
    small_from_router.alive = rst_n;
    small_from_router.sleep = 1'b0;
    small_to_router.ready   = rst_n;
    small_to_router.hold    = 1'b0;
  end

  // Take request flits from the small mesh NI and return their credits
  always @(posedge clk) begin
    if (!rst_n) begin
      small_unadvertised[0] = DEPTH_LOCAL;
      small_unadvertised[1] = DEPTH_LOCAL;
      small_to_router.credit <= '0;
    end else begin
      if (small_decerr) small_decerr_seen++;
      if (small_to_router.valid) begin
        hdr_t hdr;
        small_flits++;
        small_unadvertised[small_to_router.vc[0]]++;
        if (small_to_router.flit.head) begin
          hdr = hdr_t'(small_to_router.flit.payload);
          if (small_expected_dst.size() == 0) begin
            fail($sformatf("small mesh: packet to node %0d for an unmapped address", hdr.dst));
          end else if (hdr.dst != small_expected_dst.pop_front()) begin
            fail($sformatf("small mesh: packet to node %0d out of order", hdr.dst));
          end
        end
      end
      small_to_router.credit <= {2'b00, small_unadvertised[1] > 0, small_unadvertised[0] > 0};
      for (int v = 0; v < 2; v++) if (small_unadvertised[v] > 0) small_unadvertised[v]--;
    end
  end

  // Handshake on one channel of the small mesh port
  function automatic bit small_handshake(input string channel);
    case (channel)
      "AW":    return small_axi.awvalid && small_axi.awready;
      "W":     return small_axi.wvalid && small_axi.wready;
      "AR":    return small_axi.arvalid && small_axi.arready;
      "B":     return small_axi.bvalid && small_axi.bready;
      default: return small_axi.rvalid && small_axi.rready;
    endcase
  endfunction

  task automatic small_wait(input string channel);
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!small_handshake(
        channel
    ) && waited < 200);
    if (!small_handshake(channel)) fail($sformatf("small mesh: no %s handshake", channel));
  endtask

  // Send directed requests through the small mesh NI
  task automatic run_small_mesh();
    int mapped_count;
    int decerr_count;

    $display("Small mesh %0dx%0dx%0d: decoding node addresses", SMALL_X, SMALL_Y, SMALL_Z);
    small_axi.bready <= 1'b1;
    small_axi.rready <= 1'b1;
    mapped_count = 0;
    decerr_count = 0;
    for (int n = 0; n < NUM_NODES; n++) begin
      node_t                  target;
      bit                     mapped;
      bit                     is_write;
      logic  [AXI_ADDR_W-1:0] addr;
      logic  [ AXI_LEN_W-1:0] len;
      logic  [  AXI_ID_W-1:0] id;

      target = node_t'(n);
      mapped = target.x < SMALL_X && target.y < SMALL_Y && target.z < SMALL_Z;
      if (mapped && n % 3 != 0) continue;
      is_write = n[0];
      addr     = MAP_BASE | (AXI_ADDR_W'(target) << SLICE_OFFSET_W) | AXI_ADDR_W'(n * 64);
      len      = AXI_LEN_W'(n % 4);
      id       = mapped ? SMALL_MAPPED_ID : AXI_ID_W'(n % 8);
      if (mapped) begin
        small_expected_dst.push_back(target);
        mapped_count++;
      end else begin
        decerr_count++;
      end

      // Address phase
      if (is_write) begin
        small_axi.awvalid <= 1'b1;
        small_axi.awid    <= id;
        small_axi.awaddr  <= addr;
        small_axi.awlen   <= len;
        small_axi.awsize  <= 3'd5;
        small_axi.awburst <= BURST_INCR;
        small_axi.awlock  <= 1'b0;
        small_axi.awcache <= '0;
        small_axi.awprot  <= '0;
        small_axi.awqos   <= '0;
        small_wait("AW");
        small_axi.awvalid <= 1'b0;
        for (int b = 0; b <= int'(len); b++) begin
          small_axi.wvalid <= 1'b1;
          small_axi.wdata  <= {8{addr + 32'(b)}};
          small_axi.wstrb  <= '1;
          small_axi.wlast  <= (b == int'(len));
          small_wait("W");
        end
        small_axi.wvalid <= 1'b0;
      end else begin
        small_axi.arvalid <= 1'b1;
        small_axi.arid    <= id;
        small_axi.araddr  <= addr;
        small_axi.arlen   <= len;
        small_axi.arsize  <= 3'd5;
        small_axi.arburst <= BURST_INCR;
        small_axi.arlock  <= 1'b0;
        small_axi.arcache <= '0;
        small_axi.arprot  <= '0;
        small_axi.arqos   <= '0;
        small_wait("AR");
        small_axi.arvalid <= 1'b0;
      end

      // Response phase for unmapped nodes
      if (!mapped) begin
        if (is_write) begin
          small_wait("B");
          if (small_axi.bid != id || small_axi.bresp != RESP_DECERR) begin
            fail($sformatf(
                 "small mesh: node %0d write answered id %0d resp %0d",
                 n,
                 small_axi.bid,
                 small_axi.bresp
                 ));
          end
        end else begin
          for (int b = 0; b <= int'(len); b++) begin
            small_wait("R");
            if (small_axi.rid != id || small_axi.rresp != RESP_DECERR ||
                small_axi.rlast != (b == int'(len)) || small_axi.rdata != '0) begin
              fail($sformatf(
                   "small mesh: node %0d read beat %0d id %0d resp %0d last %0d",
                   n,
                   b,
                   small_axi.rid,
                   small_axi.rresp,
                   small_axi.rlast
                   ));
            end
          end
        end
      end
    end

    // Let the mapped requests leave
    repeat (30) @(posedge clk);
    $display("Small mesh: %0d unmapped answered, %0d mapped sent, %0d flits, %0d decerr pulses",
             decerr_count, mapped_count, small_flits, small_decerr_seen);
    if (small_expected_dst.size() != 0) begin
      fail($sformatf("small mesh: %0d mapped requests never sent", small_expected_dst.size()));
    end
    if (small_decerr_seen != decerr_count) fail("small mesh: decerr_o count differs");
  endtask

  // Recovery and reset sequencing at this edge
  task automatic control();
    bit open_packet;

    open_packet = send_open[0] || send_open[1];
    case (ctrl)
      CTRL_RUN: begin
        // Toggle the injection hold now and then
        if (hold_mode && cycle % 400 == 0) begin
          cfg.inject_hold <= 1'b1;
          hold_cycle = cycle + 1;
          held_seen  = 1'b0;
        end
        if (hold_mode && cycle % 400 == 120 && cycle > 400) begin
          if (!held_seen) fail("held_o never rose under inject_hold");
          cfg.inject_hold <= 1'b0;
        end
        if (cfg.inject_hold && held) held_seen = 1'b1;

        // Change the routing mode under the hold, early or in the last cycle before release, so
        // queued requests must be rerouted and the reroute must outlast the hold
        if (mode_change && cfg.inject_hold &&
            (cycle % 400 == (cycle % 800 < 400 ? 60 : 119))) begin
          cfg.route_mode <= route_mode_e'((int'(cfg.route_mode) + 1) % 3);
          $display("cycle %0d: routing mode %0d under the hold", cycle,
                   (int'(cfg.route_mode) + 1) % 3);
        end
        if (want_reset > 0 || want_por > 0) begin
          reset_is_por = (want_reset == 0);
          if (reset_is_por) want_por--;
          else want_reset--;
          ctrl       = CTRL_PAUSE_RESET;
          ctrl_count = 0;
        end else if (want_recover > 0) begin
          want_recover--;
          ctrl       = CTRL_PAUSE_RISE;
          ctrl_count = 0;
        end
      end
      CTRL_PAUSE_RISE: begin
        // Raise recover_i between response packets
        if (!open_packet) ctrl_count++;
        if (ctrl_count == 3) begin
          recover_i <= 1'b1;
          held_seen = 1'b0;
          recover_offered = 0;
          recover_accepted = 0;
        end
        if (ctrl_count == 6) begin
          ctrl       = CTRL_RECOVER;
          ctrl_count = 0;
        end
      end
      CTRL_RECOVER: begin
        ctrl_count++;
        if (ctrl_count > 20 && held_seen && jobs.size() == 0 && send_queue[0].size() == 0 &&
            send_queue[1].size() == 0 && !open_packet) begin
          $display("cycle %0d: recover_i falls, %0d requests accepted during recovery", cycle,
                   recover_accepted);
          if (recover_offered > 20 && recover_accepted == 0) begin
            fail("no request accepted into a free slot during recovery");
          end
          recover_i <= 1'b0;
          ctrl = CTRL_RUN;
        end else if (ctrl_count > 5000) begin
          fail("recovery could not end: held_o never rose or the answers never drained");
          recover_i <= 1'b0;
          ctrl = CTRL_RUN;
        end
      end
      CTRL_PAUSE_RESET: begin
        // Let event pulses settle, then cut the traffic
        ctrl_count++;
        if (ctrl_count == 2) rst_next_n <= 1'b0;
        if (ctrl_count == 3) begin
          $display("cycle %0d: %s asserted in traffic", cycle, reset_is_por ? "por_n" : "rst_n");
          if (reset_is_por) begin
            // Power-on reset of a quiet network, so no old answer is left to arrive
            por_n <= 1'b0;
            epoch_model = por_epoch;
            jobs.delete();
            send_queue[0].delete();
            send_queue[1].delete();
          end
          ctrl       = CTRL_RESET;
          ctrl_count = 0;
        end
      end
      CTRL_RESET: begin
        ctrl_count++;
        if (ctrl_count == 9) rst_next_n <= 1'b1;
        if (ctrl_count == 10) begin
          // Present requests in the first cycle after reset
          por_n <= 1'b1;
          push_first_requests();
          drive_first_cycle();
        end
        if (ctrl_count == 11) begin
          $display("cycle %0d: rst_n released, recover_i rises", cycle);
          recover_i <= 1'b1;
          held_seen        = 1'b0;
          recover_offered  = 0;
          recover_accepted = 0;
          ctrl             = CTRL_RECOVER;
          ctrl_count       = 0;
        end
      end
      default: ;
    endcase
  endtask

  // Everything the NI must show while in reset
  task automatic check_in_reset();
    if (axi.awready || axi.wready || axi.arready || axi.bvalid || axi.rvalid) begin
      fail("AXI ready or valid high in reset");
    end
    if (to_router.valid || from_router.credit != '0) fail("link valid or credit high in reset");
    if (to_router.alive || from_router.ready) fail("link alive or ready high in reset");
  endtask

  // Follow the next value of the core reset
  always @(posedge clk) begin
    rst_n <= rst_next_n;
  end

  // One testbench cycle
  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_cycles) begin
      $display("TEST FAILED %s: watchdog expired at cycle %0d with %0d of %0d complete", test_name,
               cycle, completed_count, num_txns);
      $fatal(1);
    end

    if (cycle < 10) begin
      // Power-on reset
      por_n      <= 1'b0;
      rst_next_n <= cycle == 9;
      recover_i  <= 1'b0;
      drive_idle();
    end else if (cycle == 10) begin
      // Release it with requests waiting in the first cycle
      por_n <= 1'b1;
      push_first_requests();
      drive_first_cycle();
      axi.bready        <= 1'b1;
      axi.rready        <= 1'b1;
      from_router.valid <= 1'b0;
      to_router.credit  <= '0;
    end else if (!rst_n) begin
      // The first reset cycle still shows the outputs of the last running cycle
      if (ctrl_count > 1) check_in_reset();
      apply_reset_model();
      drive_idle();
      control();
    end else begin
      if (stale) stale_seen++;
      if (decerr) decerr_seen++;
      if (poison) poison_seen++;
      detect_recover();
      sample_axi();
      sample_links();
      control();
      if (ctrl == CTRL_RESET) begin
        drive_idle();
      end else begin
        if (full_mode) begin
          // Hold answers until every slot of both kinds is taken
          if (withhold && rd_outstanding == READ_SLOTS && wr_outstanding == WRITE_SLOTS) begin
            withhold = 1'b0;
            release_cycle = cycle;
            fills_done++;
            $display("cycle %0d: all %0d read and %0d write slots full", cycle, READ_SLOTS,
                     WRITE_SLOTS);
          end else if (!withhold && fills_done < 2 && cycle > release_cycle + 300) begin
            withhold = 1'b1;
          end
        end
        drive_axi();
        drive_links();
      end
    end
  end

  // Tie the fixed link inputs
  always_comb begin
    from_router.cost  = '0;
    from_router.wake  = 1'b0;
    from_router.alive = rst_n;
    from_router.sleep = 1'b0;
    to_router.ready   = rst_n;
    to_router.hold    = 1'b0;
  end

  initial begin
    int node_arg;
    int mode_arg;

    if (!$value$plusargs("test=%s", test_name)) test_name = "ni_init";
    small_axi.awvalid = 1'b0;
    small_axi.wvalid  = 1'b0;
    small_axi.arvalid = 1'b0;
    small_axi.bready  = 1'b0;
    small_axi.rready  = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("txns=%d", num_txns)) num_txns = 1000;
    if (!$value$plusargs("ids=%d", id_range)) id_range = 4;
    if (!$value$plusargs("targets=%d", num_targets)) num_targets = NUM_NODES;
    if (!$value$plusargs("err=%d", err_pct)) err_pct = 0;
    if (!$value$plusargs("poison=%d", poison_pct)) poison_pct = 0;
    if (!$value$plusargs("slice_err=%d", slice_err_pct)) slice_err_pct = 5;
    if (!$value$plusargs("valid_gap=%d", valid_gap_pct)) valid_gap_pct = 20;
    if (!$value$plusargs("ready_gap=%d", ready_gap_pct)) ready_gap_pct = 20;
    if (!$value$plusargs("credit_gap=%d", credit_gap_pct)) credit_gap_pct = 20;
    if (!$value$plusargs("send_gap=%d", send_gap_pct)) send_gap_pct = 20;
    if (!$value$plusargs("rsp_delay=%d", rsp_delay_max)) rsp_delay_max = 40;
    if (!$value$plusargs("recover=%d", recover_events)) recover_events = 0;
    if (!$value$plusargs("reset=%d", reset_events)) reset_events = 0;
    if (!$value$plusargs("por=%d", por_events)) por_events = 0;
    if (!$value$plusargs("node=%d", node_arg)) node_arg = 21;
    if (!$value$plusargs("mode=%d", mode_arg)) mode_arg = 0;
    if (!$value$plusargs("beats=%d", burst_beats)) burst_beats = MAX_BEATS;
    need_alloc_release = $test$plusargs("cover_alloc_release");
    collide_mode = $test$plusargs("collide");
    need_release_pick = $test$plusargs("cover_release_pick");
    full_mode    = $test$plusargs("full");
    small_mode   = $test$plusargs("small_mesh");
    hold_mode    = $test$plusargs("hold");
    mode_change  = $test$plusargs("mode_change");
    latency_mode = $test$plusargs("latency");
    if (latency_mode) begin
      valid_gap_pct  = 0;
      ready_gap_pct  = 0;
      credit_gap_pct = 0;
      send_gap_pct   = 0;
      slice_err_pct  = 0;
    end
    watchdog_cycles = 200 * num_txns + 20000;

    rand_state = 32'h1234_5678 ^ (seed * 32'h9e37_79b9);
    if (rand_state == 0) rand_state = 1;
    node = node_t'(node_arg);
    cfg = '0;
    cfg.route_mode = route_mode_e'(mode_arg);
    cfg.sel_mode = SEL_BUFFER;
    $display("Test %s: node %s, %s mode, %0d transactions, seed %0d", test_name, node_name(node),
             mode_name(cfg.route_mode), num_txns, seed);

    // Clear the model
    errors = 0;
    ctrl = CTRL_RUN;
    epoch_model = '0;
    epoch_known = 1'b0;
    rise_cycle = -100;
    recover_q = 1'b0;
    withhold = full_mode;
    foreach (rd_release_cycle[i]) begin
      rd_release_cycle[i] = -10;
      wr_release_cycle[i] = -10;
    end
    for (int v = 0; v < 2; v++) begin
      send_open[v] = 1'b0;
      send_credit[v] = 0;
      recv_unadvertised[v] = DEPTH_LOCAL;
      recv_open[v] = 1'b0;
      recv_txn[v] = null;
    end
    while (cycle < 12) @(posedge clk);

    // Schedule recover and reset events through the run
    for (int e = 0; e < recover_events + reset_events + por_events; e++) begin
      while (completed_count < (e + 1) * num_txns / (recover_events + reset_events + por_events + 1))
          begin
        @(posedge clk);
      end
      if (e < recover_events) want_recover++;
      else if (e < recover_events + reset_events) want_reset++;
      else want_por++;
      @(posedge clk);
      while (!(ctrl == CTRL_RUN && want_recover == 0 && want_reset == 0 && want_por == 0)) begin
        @(posedge clk);
      end
    end

    if (small_mode) run_small_mesh();

    // Wait for every transaction and the network model to finish
    while (!(generated >= num_txns && ar_queue.size() == 0 && aw_queue.size() == 0 &&
             w_queue.size() == 0 && rd_outstanding == 0 && wr_outstanding == 0 &&
             jobs.size() == 0 && send_queue[0].size() == 0 && send_queue[1].size() == 0 &&
             ctrl == CTRL_RUN)) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    final_checks();
  end


  task automatic final_checks();
    $display("Transactions: %0d generated, %0d complete, %0d through the network, %0d aborted",
             generated, completed_count, network_count, aborted_count);
    $display("Outstanding peak: %0d reads, %0d writes", max_rd_outstanding, max_wr_outstanding);
    $display("Cases: W offered ahead of AW in %0d cycles, aborted R beats %0d real and %0d SLVERR",
             w_early_cycles, aborted_real_beats, aborted_slverr_beats);
    $display("Events: decerr %0d (model %0d), poison %0d (model %0d), stale %0d (model %0d)",
             decerr_seen, decerr_expected, poison_seen, poison_expected, stale_seen,
             stale_expected);

    // Count events
    if (reset_events == 0 && por_events == 0 && decerr_seen != decerr_expected)
      fail("decerr_o count differs");
    if (poison_seen < poison_expected || poison_seen > poison_expected + poison_stale) begin
      fail($sformatf(
           "poison_o count %0d outside %0d to %0d",
           poison_seen,
           poison_expected,
           poison_expected + poison_stale
           ));
    end
    if (stale_seen != stale_expected) fail("stale_o count differs");

    // Check the end state
    for (int v = 0; v < 2; v++) begin
      if (send_credit[v] != DEPTH_EJECT) begin
        fail($sformatf(
             "VC %0d holds %0d credits at the end, not %0d", 2 + v, send_credit[v], DEPTH_EJECT));
      end
      if (recv_open[v]) fail($sformatf("request VC %0d ends inside a packet", v));
    end
    if (rd_pending.size() != 0 || wr_pending.size() != 0) fail("requests never injected");
    if (!idle) fail("idle_o low at the end");
    if (full_mode && (max_rd_outstanding != READ_SLOTS || max_wr_outstanding != WRITE_SLOTS)) begin
      fail("slots never all taken");
    end
    if (full_mode && fills_done < 2) fail("slot fill rounds not reached");
    if (latency_mode) begin
      $display("Latency at zero load: request %0d, response %0d cycles, bound %0d (%0d samples)",
               req_latency_max, rsp_latency_max, LATENCY_BOUND, latency_samples);
      if (latency_samples == 0) fail("no latency samples");
    end
    if (recover_events > 0 && aborted_count == 0) fail("no transaction was aborted by recovery");

    // Report release collisions
    $display("Release cover: only slot freed while the same id allocates %0d, same id freed in",
             alloc_release_hits);
    $display("  consecutive cycles %0d, two cycles apart across a ready stall %0d",
             release_pick_hits, release_stall_hits);
    if (need_alloc_release && alloc_release_hits == 0)
      fail("same-id allocate and release never met");
    if (need_release_pick && (release_pick_hits == 0 || release_stall_hits == 0)) begin
      fail("same-id releases never met back to back and across a stall");
    end

    foreach (error_kinds[kind]) $display("  %0d x %s", error_kinds[kind], kind);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors, first: %s", test_name, errors, first_error);
      $fatal(1);
    end
  endtask

endmodule
