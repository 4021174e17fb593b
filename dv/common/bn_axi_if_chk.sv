// AXI4 protocol checker

// The tracker keeps its queues in blocking order within the clock event.
/* verilator lint_off BLKSEQ */
module bn_axi_if_chk #(
    parameter string NAME = "axi",
    parameter int unsigned INDEX = 0,
    parameter bit CHECK_ZERO_ID_LOCK = 1'b0,
    parameter int unsigned ID_W = 4,
    parameter int unsigned ADDR_W = 32,
    parameter int unsigned DATA_W = 256,
    parameter bit CHECK_BURST_RULES = 1'b1,
    parameter bit CHECK_STROBE_LANES = 1'b1,
    parameter int unsigned RESET_IDLE_LAG = 0,
    parameter bit ID_FROM_PORT = 1'b0
) (
    input int unsigned                index_i,
    input logic                       clk,
    input logic                       rst_n,
    input logic                       awvalid,
    input logic                       awready,
    input logic        [    ID_W-1:0] awid,
    input logic        [  ADDR_W-1:0] awaddr,
    input logic        [         7:0] awlen,
    input logic        [         2:0] awsize,
    input logic        [         1:0] awburst,
    input logic                       awlock,
    input logic        [         3:0] awcache,
    input logic        [         2:0] awprot,
    input logic        [         3:0] awqos,
    input logic                       wvalid,
    input logic                       wready,
    input logic        [  DATA_W-1:0] wdata,
    input logic        [DATA_W/8-1:0] wstrb,
    input logic                       wlast,
    input logic                       bvalid,
    input logic                       bready,
    input logic        [    ID_W-1:0] bid,
    input logic        [         1:0] bresp,
    input logic                       arvalid,
    input logic                       arready,
    input logic        [    ID_W-1:0] arid,
    input logic        [  ADDR_W-1:0] araddr,
    input logic        [         7:0] arlen,
    input logic        [         2:0] arsize,
    input logic        [         1:0] arburst,
    input logic                       arlock,
    input logic        [         3:0] arcache,
    input logic        [         2:0] arprot,
    input logic        [         3:0] arqos,
    input logic                       rvalid,
    input logic                       rready,
    input logic        [    ID_W-1:0] rid,
    input logic        [  DATA_W-1:0] rdata,
    input logic        [         1:0] rresp,
    input logic                       rlast
);

  localparam int unsigned NUM_IDS = 1 << ID_W;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned BUS_SIZE = $clog2(STRB_W);

  // Take the index from a port when asked, so that every node shares one module copy
  int unsigned index;

  assign index = ID_FROM_PORT ? index_i : INDEX;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
  } aw_t;

  aw_t                      aw_q            [      $];
  int unsigned              w_ahead_q       [      $];
  logic        [       7:0] ar_len_q        [NUM_IDS]                    [$];

  // Working state, updated in the clock event
  logic        [       7:0] w_count = 8'd0;
  logic        [       7:0] r_count         [NUM_IDS] = '{default: 8'd0};
  int unsigned              b_count         [NUM_IDS] = '{default: 0};
  int unsigned              reset_count = 0;

  // Failures seen, read by the checker's own self-test
  int unsigned              flag_count = 0;

  // Registered copies for the properties, so they see the state before the edge
  logic                     w_len_known;
  logic        [       7:0] w_len_head;
  logic        [       7:0] w_beat;
  logic        [STRB_W-1:0] w_lanes;
  logic                     aw_len_known;
  logic        [       7:0] aw_len_expected;
  int unsigned              b_allowed       [NUM_IDS];
  int unsigned              ar_pending      [NUM_IDS];
  logic        [       7:0] r_len_head      [NUM_IDS];
  logic        [       7:0] r_beat          [NUM_IDS];
  int unsigned              reset_cycles;

  // Byte lanes of one beat
  function automatic logic [STRB_W-1:0] lanes_of(aw_t a, int unsigned beat);
    logic [ADDR_W-1:0] bytes;
    logic [ADDR_W-1:0] aligned;
    logic [ADDR_W-1:0] span;
    logic [ADDR_W-1:0] lower;
    logic [ADDR_W-1:0] addr;
    int unsigned first;
    int unsigned stop;
    logic [STRB_W-1:0] lanes;
    bytes   = ADDR_W'(1) << a.size;
    aligned = a.addr & ~(bytes - 1);
    case (a.burst)
      2'b00:   addr = a.addr;
      2'b10: begin
        span  = bytes * (ADDR_W'(a.len) + 1);
        lower = a.addr & ~(span - 1);
        addr  = aligned + bytes * ADDR_W'(beat);
        if (addr >= lower + span) addr = addr - span;
      end
      default: addr = (beat == 0) ? a.addr : aligned + bytes * ADDR_W'(beat);
    endcase
    first = int'(addr % STRB_W);
    stop  = int'((addr & ~(bytes - 1)) % STRB_W) + int'(bytes);
    for (int i = 0; i < STRB_W; i++) lanes[i] = (i >= first) && (i < stop);
    return lanes;
  endfunction

  // Publish the working state
  task automatic publish();
    int unsigned ahead;
    ahead = w_ahead_q.size();
    w_len_known <= aw_q.size() > ahead;
    w_len_head <= aw_q.size() > ahead ? aw_q[ahead].len : 8'd0;
    w_lanes <= aw_q.size() > ahead ? lanes_of(aw_q[ahead], int'(w_count)) : '1;
    w_beat <= w_count;
    aw_len_known <= ahead > aw_q.size();
    aw_len_expected <= ahead > aw_q.size() ? 8'(w_ahead_q[aw_q.size()] - 1) : 8'd0;
    reset_cycles <= reset_count;
    for (int i = 0; i < NUM_IDS; i++) begin
      ar_pending[i] <= ar_len_q[i].size();
      r_len_head[i] <= ar_len_q[i].size() != 0 ? ar_len_q[i][0] : 8'd0;
      r_beat[i] <= r_count[i];
      b_allowed[i] <= b_count[i];
    end
  endtask

  // Track bursts and responses
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_q.delete();
      w_ahead_q.delete();
      for (int i = 0; i < NUM_IDS; i++) begin
        ar_len_q[i].delete();
        b_count[i] = 0;
        r_count[i] = '0;
      end
      w_count = '0;
      reset_count = reset_count + 1;
    end else begin
      reset_count = 0;
      if (awvalid && awready) aw_q.push_back('{awid, awaddr, awlen, awsize, awburst});
      if (wvalid && wready) begin
        if (wlast) begin
          w_ahead_q.push_back(int'(w_count) + 1);
          w_count = '0;
        end else begin
          w_count = w_count + 1'b1;
        end
      end

      // Retire bursts that have both their address and their data
      while (aw_q.size() != 0 && w_ahead_q.size() != 0) begin
        aw_t a;
        a = aw_q.pop_front();
        void'(w_ahead_q.pop_front());
        b_count[a.id] = b_count[a.id] + 1;
      end
      if (bvalid && bready && b_count[bid] != 0) b_count[bid] = b_count[bid] - 1;

      if (arvalid && arready) ar_len_q[arid].push_back(arlen);
      if (rvalid && rready && ar_len_q[rid].size() != 0) begin
        if (rlast) begin
          void'(ar_len_q[rid].pop_front());
          r_count[rid] = '0;
        end else begin
          r_count[rid] = r_count[rid] + 1'b1;
        end
      end
    end
    publish();
  end

  // Name the test in the failure line before stopping
  function automatic void flag(string msg);
    flag_count++;
    if (bn_dv_pkg::test_name != "") $display("TEST FAILED %s: %s", bn_dv_pkg::test_name, msg);
    $error("%s", msg);
  endfunction

  // Valid held until ready
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid)
  else flag($sformatf("%s %0d: AWVALID dropped before AWREADY", NAME, index));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid)
  else flag($sformatf("%s %0d: WVALID dropped before WREADY", NAME, index));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid)
  else flag($sformatf("%s %0d: BVALID dropped before BREADY", NAME, index));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid)
  else flag($sformatf("%s %0d: ARVALID dropped before ARREADY", NAME, index));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid)
  else flag($sformatf("%s %0d: RVALID dropped before RREADY", NAME, index));

  // Payload stable while waiting
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
  ))
  else flag($sformatf("%s %0d: AW payload changed while waiting", NAME, index));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> $stable(
      {wdata, wstrb, wlast}
  ))
  else flag($sformatf("%s %0d: W payload changed while waiting", NAME, index));
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> $stable({bid, bresp}))
  else flag($sformatf("%s %0d: B payload changed while waiting", NAME, index));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
  ))
  else flag($sformatf("%s %0d: AR payload changed while waiting", NAME, index));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> $stable(
      {rid, rdata, rresp, rlast}
  ))
  else flag($sformatf("%s %0d: R payload changed while waiting", NAME, index));

  // Known control while out of reset
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, bvalid, arvalid, rvalid}
  ))
  else flag($sformatf("%s %0d: unknown VALID", NAME, index));
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, bready, arready, rready}
  ))
  else flag($sformatf("%s %0d: unknown READY", NAME, index));

  // Burst length against the address
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && w_len_known |->
      wlast == (w_beat == w_len_head))
  else
    flag($sformatf(
         "%s %0d: WLAST on beat %0d of a burst with AWLEN %0d", NAME, index, w_beat, w_len_head));
  a_w_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !w_len_known |->
      w_beat != 8'hff || wlast)
  else flag($sformatf("%s %0d: W burst runs past 256 beats", NAME, index));
  a_awlen_after_w :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && aw_len_known |->
      awlen == aw_len_expected)
  else
    flag($sformatf(
         "%s %0d: AWLEN %0d after a W burst of %0d beats", NAME, index, awlen, aw_len_expected + 1
         ));
  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && ar_pending[rid] != 0 |->
      rlast == (r_beat[rid] == r_len_head[rid]))
  else
    flag($sformatf(
         "%s %0d: RLAST wrong on beat %0d of ID %0d, ARLEN %0d",
         NAME,
         index,
         r_beat[rid],
         rid,
         r_len_head[rid]
         ));

  // Responses only for requests of the same ID
  a_b_request :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> b_allowed[bid] != 0)
  else flag($sformatf("%s %0d: B for ID %0d with no completed write of that ID", NAME, index, bid));
  a_r_request :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_pending[rid] != 0)
  else
    flag($sformatf("%s %0d: R for ID %0d with no outstanding read of that ID", NAME, index, rid));

  // Strobes inside the beat's lanes
  if (CHECK_STROBE_LANES) begin : g_strobe
    a_w_strobe :
    assert property (@(posedge clk) disable iff (!rst_n) wvalid && w_len_known |->
        (wstrb & ~w_lanes) == '0)
    else
      flag($sformatf(
           "%s %0d: WSTRB %h outside the lanes %h of beat %0d", NAME, index, wstrb, w_lanes, w_beat
           ));
  end

  // Legal burst shapes
  if (CHECK_BURST_RULES) begin : g_burst
    a_aw_burst :
    assert property (@(posedge clk) disable iff (!rst_n) awvalid |->
        awburst != 2'b11 && awsize <= 3'(BUS_SIZE))
    else flag($sformatf("%s %0d: AW burst %0d size %0d", NAME, index, awburst, awsize));
    a_ar_burst :
    assert property (@(posedge clk) disable iff (!rst_n) arvalid |->
        arburst != 2'b11 && arsize <= 3'(BUS_SIZE))
    else flag($sformatf("%s %0d: AR burst %0d size %0d", NAME, index, arburst, arsize));
    a_aw_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) awvalid && awburst == 2'b10 |->
        (awlen == 1 || awlen == 3 || awlen == 7 || awlen == 15) &&
        (awaddr & ((ADDR_W'(1) << awsize) - 1)) == '0)
    else flag($sformatf("%s %0d: WRAP write with AWLEN %0d at %h", NAME, index, awlen, awaddr));
    a_ar_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) arvalid && arburst == 2'b10 |->
        (arlen == 1 || arlen == 3 || arlen == 7 || arlen == 15) &&
        (araddr & ((ADDR_W'(1) << arsize) - 1)) == '0)
    else flag($sformatf("%s %0d: WRAP read with ARLEN %0d at %h", NAME, index, arlen, araddr));
    a_aw_fixed :
    assert property (@(posedge clk) disable iff (!rst_n) awvalid && awburst == 2'b00 |->
        awlen <= 15)
    else flag($sformatf("%s %0d: FIXED write with AWLEN %0d", NAME, index, awlen));
    a_ar_fixed :
    assert property (@(posedge clk) disable iff (!rst_n) arvalid && arburst == 2'b00 |->
        arlen <= 15)
    else flag($sformatf("%s %0d: FIXED read with ARLEN %0d", NAME, index, arlen));
    a_aw_4k :
    assert property (@(posedge clk) disable iff (!rst_n) awvalid && awburst == 2'b01 |->
        ((awaddr & ~((ADDR_W'(1) << awsize) - 1)) % 4096) +
        ((ADDR_W'(awlen) + 1) << awsize) <= 4096)
    else flag($sformatf("%s %0d: INCR write at %h crosses 4 KiB", NAME, index, awaddr));
    a_ar_4k :
    assert property (@(posedge clk) disable iff (!rst_n) arvalid && arburst == 2'b01 |->
        ((araddr & ~((ADDR_W'(1) << arsize) - 1)) % 4096) +
        ((ADDR_W'(arlen) + 1) << arsize) <= 4096)
    else flag($sformatf("%s %0d: INCR read at %h crosses 4 KiB", NAME, index, araddr));
  end

  // Manager that uses one ID and no exclusives
  if (CHECK_ZERO_ID_LOCK) begin : g_zero
    a_aw_zero :
    assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awid == '0 && !awlock)
    else flag($sformatf("%s %0d: AWID %0d AWLOCK %0d, both must be 0", NAME, index, awid, awlock));
    a_ar_zero :
    assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arid == '0 && !arlock)
    else flag($sformatf("%s %0d: ARID %0d ARLOCK %0d, both must be 0", NAME, index, arid, arlock));
  end

  // Nothing moves once the reset has settled
  // Gate the check with rst_n itself because reset_cycles is a registered copy and still shows
  // the old count at the first edge after release, when a port may already be ready.
  if (RESET_IDLE_LAG != 0) begin : g_reset_idle
    a_reset_idle :
    assert property (@(posedge clk) !rst_n && reset_cycles >= RESET_IDLE_LAG |->
        {awvalid, wvalid, bvalid, arvalid, rvalid, awready, wready, arready, bready, rready} == '0)
    else
      flag($sformatf(
           "%s %0d: handshake signal high %0d cycles into reset", NAME, index, reset_cycles));
  end

endmodule
/* verilator lint_on BLKSEQ */
