// Directed smoke harness for one mesh size

module noc_elab_harness
  import bn_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4,
    parameter int unsigned MESH_Z = 4,
    parameter int unsigned WATCHDOG_CYCLES = 40000
) (
    input  logic run,
    output logic done,
    output int   errors
);

  localparam int unsigned T = MESH_X * MESH_Y;
  localparam int unsigned N = T * MESH_Z;
  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  typedef logic [AXI_DATA_W-1:0] data_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;

  logic [3:0] clk;
  logic [MESH_Z-1:0] por_n;
  logic [MESH_Z-1:0] rst_n;
  longint unsigned cycle;

  // Initiator ports
  logic [N-1:0] s_awvalid, s_awready, s_awlock, s_wvalid, s_wready, s_wlast;
  logic [N-1:0] s_bvalid, s_bready, s_arvalid, s_arready, s_arlock, s_rvalid, s_rready, s_rlast;
  logic [N-1:0][AXI_ID_W-1:0] s_awid, s_bid, s_arid, s_rid;
  logic [N-1:0][AXI_ADDR_W-1:0] s_awaddr, s_araddr;
  logic [N-1:0][AXI_LEN_W-1:0] s_awlen, s_arlen;
  logic [N-1:0][2:0] s_awsize, s_arsize, s_awprot, s_arprot;
  logic [N-1:0][1:0] s_awburst, s_arburst, s_bresp, s_rresp;
  logic [N-1:0][3:0] s_awcache, s_arcache, s_awqos, s_arqos;
  logic [N-1:0][AXI_DATA_W-1:0] s_wdata, s_rdata;
  logic [N-1:0][AXI_STRB_W-1:0] s_wstrb;

  // Slice ports
  logic [N-1:0] m_awvalid, m_awready, m_awlock, m_wvalid, m_wready, m_wlast;
  logic [N-1:0] m_bvalid, m_bready, m_arvalid, m_arready, m_arlock, m_rvalid, m_rready, m_rlast;
  logic [N-1:0][AXI_ID_W-1:0] m_awid, m_bid, m_arid, m_rid;
  logic [N-1:0][AXI_ADDR_W-1:0] m_awaddr, m_araddr;
  logic [N-1:0][AXI_LEN_W-1:0] m_awlen, m_arlen;
  logic [N-1:0][2:0] m_awsize, m_arsize, m_awprot, m_arprot;
  logic [N-1:0][1:0] m_awburst, m_arburst, m_bresp, m_rresp;
  logic [N-1:0][3:0] m_awcache, m_arcache, m_awqos, m_arqos;
  logic [N-1:0][AXI_DATA_W-1:0] m_wdata, m_rdata;
  logic [N-1:0][AXI_STRB_W-1:0] m_wstrb;

  // Registers and power controller
  logic [MESH_Z-1:0] psel, penable, pwrite, pready, pslverr;
  logic [MESH_Z-1:0][11:0] paddr;
  logic [MESH_Z-1:0][31:0] pwdata, prdata;
  logic [MESH_Z-1:0][3:0] pstrb;
  logic [MESH_Z-1:0][2:0] pprot;
  logic [N-1:0] pctl_off_req, pctl_off_ack;

  bn_noc #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) u_noc (
      .clk(clk[MESH_Z-1:0]),
      .por_n(por_n),
      .rst_n(rst_n),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_awid(s_awid),
      .s_awaddr(s_awaddr),
      .s_awlen(s_awlen),
      .s_awsize(s_awsize),
      .s_awburst(s_awburst),
      .s_awlock(s_awlock),
      .s_awcache(s_awcache),
      .s_awprot(s_awprot),
      .s_awqos(s_awqos),
      .s_wvalid(s_wvalid),
      .s_wready(s_wready),
      .s_wdata(s_wdata),
      .s_wstrb(s_wstrb),
      .s_wlast(s_wlast),
      .s_bvalid(s_bvalid),
      .s_bready(s_bready),
      .s_bid(s_bid),
      .s_bresp(s_bresp),
      .s_arvalid(s_arvalid),
      .s_arready(s_arready),
      .s_arid(s_arid),
      .s_araddr(s_araddr),
      .s_arlen(s_arlen),
      .s_arsize(s_arsize),
      .s_arburst(s_arburst),
      .s_arlock(s_arlock),
      .s_arcache(s_arcache),
      .s_arprot(s_arprot),
      .s_arqos(s_arqos),
      .s_rvalid(s_rvalid),
      .s_rready(s_rready),
      .s_rid(s_rid),
      .s_rdata(s_rdata),
      .s_rresp(s_rresp),
      .s_rlast(s_rlast),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_awid(m_awid),
      .m_awaddr(m_awaddr),
      .m_awlen(m_awlen),
      .m_awsize(m_awsize),
      .m_awburst(m_awburst),
      .m_awlock(m_awlock),
      .m_awcache(m_awcache),
      .m_awprot(m_awprot),
      .m_awqos(m_awqos),
      .m_wvalid(m_wvalid),
      .m_wready(m_wready),
      .m_wdata(m_wdata),
      .m_wstrb(m_wstrb),
      .m_wlast(m_wlast),
      .m_bvalid(m_bvalid),
      .m_bready(m_bready),
      .m_bid(m_bid),
      .m_bresp(m_bresp),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_arid(m_arid),
      .m_araddr(m_araddr),
      .m_arlen(m_arlen),
      .m_arsize(m_arsize),
      .m_arburst(m_arburst),
      .m_arlock(m_arlock),
      .m_arcache(m_arcache),
      .m_arprot(m_arprot),
      .m_arqos(m_arqos),
      .m_rvalid(m_rvalid),
      .m_rready(m_rready),
      .m_rid(m_rid),
      .m_rdata(m_rdata),
      .m_rresp(m_rresp),
      .m_rlast(m_rlast),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .pctl_off_req(pctl_off_req),
      .pctl_off_ack(pctl_off_ack)
  );

  // Clocks at one frequency, a different phase per tier (+phase_step in ns, 0 for none)
  int unsigned phase_step;
  string scenario;

  initial begin
    if (!$value$plusargs("phase_step=%d", phase_step)) phase_step = 2;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "smoke";
  end

  for (genvar z = 0; z < 4; z++) begin : g_clk
    initial begin
      clk[z] = 1'b0;
      wait (run);
      #(1 + phase_step * z);
      forever #(HALF_PERIOD) clk[z] = !clk[z];
    end
  end

  always @(posedge clk[0]) cycle <= cycle + 1;

  int unsigned slice_writes[N];
  int unsigned slice_reads [N];

  // Slice models: one burst of each direction at a time, unwritten words read as zero
  for (genvar n = 0; n < N; n++) begin : g_slice
    localparam int unsigned Z = n / T;
    data_t mem[logic [19:0]];
    logic wr_busy, b_pend, rd_busy;
    logic [19:0] wr_word, rd_word;
    logic [AXI_LEN_W-1:0] rd_left;

    assign m_awready[n] = !wr_busy && !b_pend;
    assign m_wready[n] = wr_busy;
    assign m_bvalid[n] = b_pend;
    assign m_bid[n] = '0;
    assign m_bresp[n] = RESP_OKAY;
    assign m_arready[n] = !rd_busy;
    assign m_rvalid[n] = rd_busy;
    assign m_rid[n] = '0;
    assign m_rdata[n] = mem.exists(rd_word) ? mem[rd_word] : '0;
    assign m_rresp[n] = RESP_OKAY;
    assign m_rlast[n] = rd_busy && rd_left == '0;

    always @(posedge clk[Z]) begin
      if (m_awvalid[n] && m_awready[n]) slice_writes[n]++;
      if (m_arvalid[n] && m_arready[n]) slice_reads[n]++;
      if (!rst_n[Z]) begin
        wr_busy <= 1'b0;
        b_pend  <= 1'b0;
        rd_busy <= 1'b0;
      end
      if (rst_n[Z] && m_awvalid[n] && m_awready[n]) begin
        wr_busy <= 1'b1;
        wr_word <= 20'(m_awaddr[n][19:0] / BEAT_BYTES);
      end
      if (m_wvalid[n] && m_wready[n]) begin
        data_t word;
        word = mem.exists(wr_word) ? mem[wr_word] : '0;
        for (int b = 0; b < AXI_STRB_W; b++) begin
          if (m_wstrb[n][b]) word[8*b+:8] = m_wdata[n][8*b+:8];
        end
        mem[wr_word] = word;
        wr_word <= wr_word + 1'b1;
        if (m_wlast[n]) begin
          wr_busy <= 1'b0;
          b_pend  <= 1'b1;
        end
      end
      if (m_bvalid[n] && m_bready[n]) b_pend <= 1'b0;
      if (m_arvalid[n] && m_arready[n]) begin
        rd_busy <= 1'b1;
        rd_word <= 20'(m_araddr[n][19:0] / BEAT_BYTES);
        rd_left <= m_arlen[n];
      end
      if (m_rvalid[n] && m_rready[n]) begin
        rd_word <= rd_word + 1'b1;
        rd_left <= rd_left - 1'b1;
        if (rd_left == '0) rd_busy <= 1'b0;
      end
    end
  end

  // Idle inputs
  initial begin
    {s_awvalid, s_wvalid, s_bready, s_arvalid, s_rready} = '0;
    {s_awid, s_awaddr, s_awlen, s_awsize, s_awburst, s_awlock, s_awcache, s_awprot, s_awqos} = '0;
    {s_arid, s_araddr, s_arlen, s_arsize, s_arburst, s_arlock, s_arcache, s_arprot, s_arqos} = '0;
    {s_wdata, s_wstrb, s_wlast} = '0;
    {psel, penable, pwrite, paddr, pwdata, pstrb, pprot} = '0;
    pctl_off_ack = '0;
    por_n = '0;
    rst_n = '0;
    cycle = 0;
  end

  // Wait for one clock of a node's tier and step past the edge
  task automatic tick(input int unsigned n);
    case (n / T)
      0: @(posedge clk[0]);
      1: @(posedge clk[1]);
      2: @(posedge clk[2]);
      default: @(posedge clk[3]);
    endcase
    #1;
  endtask

  task automatic half(input int unsigned n);
    case (n / T)
      0: @(negedge clk[0]);
      1: @(negedge clk[1]);
      2: @(negedge clk[2]);
      default: @(negedge clk[3]);
    endcase
  endtask

  // The address carries the node as {z, y, x} with two bits each, whatever the mesh size
  function automatic logic [AXI_ADDR_W-1:0] node_addr(input int unsigned node,
                                                      input int unsigned offset);
    node_t coord;
    coord.x = COORD_W'(node % MESH_X);
    coord.y = COORD_W'(node / MESH_X % MESH_Y);
    coord.z = COORD_W'(node / T);
    return MAP_BASE_DEFAULT | (AXI_ADDR_W'(coord) << SLICE_OFFSET_W) | AXI_ADDR_W'(offset);
  endfunction

  // Beat data that names its writer, target and beat
  function automatic data_t pattern(input int unsigned src, input int unsigned dst,
                                    input int unsigned beat);
    data_t d;
    for (int w = 0; w < AXI_DATA_W / 32; w++) begin
      d[32*w+:32] = {8'(src), 8'(dst), 8'(beat), 8'(w)} ^ 32'h5a00_c300;
    end
    return d;
  endfunction

  // Write a burst from one initiator and return BRESP
  task automatic axi_write(input int unsigned n, input logic [AXI_ADDR_W-1:0] addr,
                           input int unsigned beats, input logic [AXI_ID_W-1:0] id,
                           input data_t data[], input strb_t strb, output logic [1:0] resp,
                           input bit early = 0);
    logic hs;
    if (!early) tick(n);
    s_awvalid[n] = 1'b1;
    s_awid[n] = id;
    s_awaddr[n] = addr;
    s_awlen[n] = AXI_LEN_W'(beats - 1);
    s_awsize[n] = 3'd5;
    s_awburst[n] = BURST_INCR;
    do begin
      half(n);
      hs = s_awready[n];
      tick(n);
    end while (!hs);
    s_awvalid[n] = 1'b0;
    for (int b = 0; b < beats; b++) begin
      s_wvalid[n] = 1'b1;
      s_wdata[n]  = data[b];
      s_wstrb[n]  = strb;
      s_wlast[n]  = b == beats - 1;
      do begin
        half(n);
        hs = s_wready[n];
        tick(n);
      end while (!hs);
    end
    s_wvalid[n] = 1'b0;
    s_bready[n] = 1'b1;
    do begin
      half(n);
      hs   = s_bvalid[n];
      resp = s_bresp[n];
      if (hs && s_bid[n] != id) begin
        $display("ERROR node %0d: BID %0d, expected %0d", n, s_bid[n], id);
        errors++;
      end
      tick(n);
    end while (!hs);
    s_bready[n] = 1'b0;
  endtask

  // Read a burst into one initiator and return data and RRESP per beat
  task automatic axi_read(input int unsigned n, input logic [AXI_ADDR_W-1:0] addr,
                          input int unsigned beats, input logic [AXI_ID_W-1:0] id,
                          output data_t data[], output logic [1:0] resp[], input bit early = 0);
    logic hs;
    int unsigned got;
    data = new[beats];
    resp = new[beats];
    if (!early) tick(n);
    s_arvalid[n] = 1'b1;
    s_arid[n] = id;
    s_araddr[n] = addr;
    s_arlen[n] = AXI_LEN_W'(beats - 1);
    s_arsize[n] = 3'd5;
    s_arburst[n] = BURST_INCR;
    do begin
      half(n);
      hs = s_arready[n];
      tick(n);
    end while (!hs);
    s_arvalid[n] = 1'b0;
    s_rready[n] = 1'b1;
    got = 0;
    while (got < beats) begin
      half(n);
      if (s_rvalid[n]) begin
        data[got] = s_rdata[n];
        resp[got] = s_rresp[n];
        if (s_rid[n] != id || s_rlast[n] != (got == beats - 1)) begin
          $display("ERROR node %0d: beat %0d RID %0d RLAST %0b", n, got, s_rid[n], s_rlast[n]);
          errors++;
        end
        got++;
      end
      tick(n);
    end
    s_rready[n] = 1'b0;
  endtask

  // Write a pattern to a target, read it back and compare
  task automatic write_read(input int unsigned src, input int unsigned dst,
                            input int unsigned offset, input int unsigned beats,
                            input logic [AXI_ID_W-1:0] id);
    data_t wr[];
    data_t rd[];
    logic [1:0] bresp;
    logic [1:0] rresp[];
    wr = new[beats];
    for (int b = 0; b < beats; b++) wr[b] = pattern(src, dst, b);
    axi_write(src, node_addr(dst, offset), beats, id, wr, '1, bresp);
    if (bresp != RESP_OKAY) begin
      $display("ERROR write %0d->%0d: BRESP %0d", src, dst, bresp);
      errors++;
    end
    axi_read(src, node_addr(dst, offset), beats, id, rd, rresp);
    for (int b = 0; b < beats; b++) begin
      if (rresp[b] != RESP_OKAY || rd[b] !== wr[b]) begin
        $display("ERROR read %0d->%0d beat %0d: RRESP %0d data %h, expected %h", src, dst, b,
                 rresp[b], rd[b], wr[b]);
        errors++;
      end
    end
  endtask

  // Write then read back from the first cycle a port opens, and count the accesses expected at
  // the target slice
  int unsigned expect_writes[N];
  int unsigned expect_reads [N];

  task automatic early_write_read(input int unsigned src, input int unsigned dst,
                                  input int unsigned offset, input int unsigned beats,
                                  input logic [AXI_ID_W-1:0] id);
    data_t wr[];
    data_t rd[];
    logic [1:0] bresp;
    logic [1:0] rresp[];
    wr = new[beats];
    for (int b = 0; b < beats; b++) wr[b] = pattern(src, dst, b + 'h40);
    if (src % 2 == 0) begin
      axi_write(src, node_addr(dst, offset), beats, id, wr, '1, bresp, 1'b1);
      expect_writes[dst]++;
      if (bresp != RESP_OKAY) begin
        $display("ERROR first-cycle write %0d->%0d: BRESP %0d", src, dst, bresp);
        errors++;
      end
      axi_read(src, node_addr(dst, offset), beats, id, rd, rresp);
    end else begin
      axi_read(src, node_addr(dst, offset), beats, id, rd, rresp, 1'b1);
      expect_reads[dst]++;
      foreach (rresp[b]) begin
        if (rresp[b] != RESP_OKAY) begin
          $display("ERROR first-cycle read %0d->%0d beat %0d: RRESP %0d", src, dst, b, rresp[b]);
          errors++;
        end
      end
      axi_write(src, node_addr(dst, offset), beats, id, wr, '1, bresp);
      if (bresp != RESP_OKAY) begin
        $display("ERROR write %0d->%0d: BRESP %0d", src, dst, bresp);
        errors++;
      end
      axi_read(src, node_addr(dst, offset), beats, id, rd, rresp);
      expect_writes[dst]++;
    end
    expect_reads[dst]++;
    foreach (rd[b]) begin
      if (rresp[b] != RESP_OKAY || rd[b] !== wr[b]) begin
        $display("ERROR read back %0d->%0d beat %0d: RRESP %0d data %h, expected %h", src, dst, b,
                 rresp[b], rd[b], wr[b]);
        errors++;
      end
    end
  endtask

  // Compare the accesses every slice saw with those issued
  task automatic check_slices(input string phase);
    for (int n = 0; n < N; n++) begin
      if (slice_writes[n] != expect_writes[n] || slice_reads[n] != expect_reads[n]) begin
        $display("ERROR %s: slice %0d saw %0d writes and %0d reads, expected %0d and %0d", phase,
                 n, slice_writes[n], slice_reads[n], expect_writes[n], expect_reads[n]);
        errors++;
      end
    end
  endtask

  // Hold the tiers in reset, start a request on every node, then release them together
  task automatic poweron_first();
    $display("mesh %0dx%0dx%0d: first-cycle requests after power-on, phase step %0d ns", MESH_X,
             MESH_Y, MESH_Z, phase_step);
    repeat (10) @(posedge clk[0]);
    for (int n = 0; n < N; n++) begin
      fork
        automatic int unsigned src = n;
        early_write_read(src, src % 4 < 2 ? src : (src + T + 1) % N, 'h2000 + 'h100 * src,
                         1 + src % 3, 4'(src));
      join_none
    end
    @(posedge clk[0]);
    por_n = '1;
    rst_n = '1;
    wait fork;
    check_slices("power-on");
  endtask

  // Reset one tier alone and start a request on each of its nodes in its first open cycle
  task automatic tier_first(input int unsigned tier);
    $display("mesh %0dx%0dx%0d: first-cycle requests after rst_n of tier %0d", MESH_X, MESH_Y,
             MESH_Z, tier);
    rst_n[tier] = 1'b0;

    // Start only once the port has closed, as the initiators are reset with the tier
    repeat (4) tick(tier * T);
    for (int t = 0; t < T; t++) begin
      fork
        automatic int unsigned src = tier * T + t;
        early_write_read(src, t % 2 == 0 ? src : (src + T) % N, 'h3000 + 'h100 * src, 2, 4'(t + 3));
      join_none
    end
    repeat (10) @(posedge clk[0]);
    rst_n[tier] = 1'b1;
    wait fork;
    check_slices($sformatf("rst_n of tier %0d", tier));
  endtask

  // Stimulus
  initial begin
    data_t one[];
    data_t rd[];
    logic [1:0] rresp[];
    logic [1:0] bresp;
    data_t expected;
    done   = 1'b0;
    errors = 0;
    wait (run);
    $display("mesh %0dx%0dx%0d: reset", MESH_X, MESH_Y, MESH_Z);
    if (scenario == "first_cycle") begin
      poweron_first();
      for (int z = 0; z < MESH_Z; z++) begin
        tier_first(z);
      end
    end else begin
      repeat (20) @(posedge clk[0]);
      por_n = '1;
      repeat (10) @(posedge clk[0]);
      rst_n = '1;
      repeat (40) @(posedge clk[0]);
    end

    // Far corner and back
    $display("mesh %0dx%0dx%0d: corner to corner", MESH_X, MESH_Y, MESH_Z);
    write_read(0, N - 1, 'h100, 2, 4'd1);
    write_read(N - 1, 0, 'h200, 8, 4'd2);

    // Local slice with a partial strobe over a known word
    $display("mesh %0dx%0dx%0d: partial strobe", MESH_X, MESH_Y, MESH_Z);
    one = new[1];
    one[0] = {(AXI_DATA_W / 32) {32'h1111_1111}};
    axi_write(1, node_addr(1, 'h40), 1, 4'd3, one, '1, bresp);
    one[0] = {(AXI_DATA_W / 32) {32'hffff_ffff}};
    axi_write(1, node_addr(1, 'h40), 1, 4'd3, one, {(AXI_STRB_W / 4) {4'b0101}}, bresp);
    if (bresp != RESP_OKAY) begin
      $display("ERROR partial strobe: BRESP %0d", bresp);
      errors++;
    end
    expected = {(AXI_DATA_W / 32) {32'h11ff_11ff}};
    axi_read(1, node_addr(1, 'h40), 1, 4'd3, rd, rresp);
    if (rresp[0] != RESP_OKAY || rd[0] !== expected) begin
      $display("ERROR partial strobe: RRESP %0d data %h", rresp[0], rd[0]);
      errors++;
    end

    // Unmapped addresses answer DECERR from the initiator's own NI
    $display("mesh %0dx%0dx%0d: unmapped", MESH_X, MESH_Y, MESH_Z);
    axi_read(N / 2, 32'h1000_0000, 3, 4'd4, rd, rresp);
    foreach (rresp[b]) begin
      if (rresp[b] != RESP_DECERR) begin
        $display("ERROR unmapped read beat %0d: RRESP %0d", b, rresp[b]);
        errors++;
      end
    end
    if (MESH_X < 4) begin
      axi_read(0, MAP_BASE_DEFAULT | (AXI_ADDR_W'(3) << SLICE_OFFSET_W), 1, 4'd5, rd, rresp);
      if (rresp[0] != RESP_DECERR) begin
        $display("ERROR read beyond the mesh: RRESP %0d", rresp[0]);
        errors++;
      end
    end

    // Every initiator to its successor at once
    $display("mesh %0dx%0dx%0d: all nodes", MESH_X, MESH_Y, MESH_Z);
    for (int n = 0; n < N; n++) begin
      fork
        automatic int unsigned src = n;
        write_read(src, (src + 1) % N, 'h1000 + 'h100 * src, 1 + src % 8, 4'(src));
      join_none
    end
    wait fork;

    $display("mesh %0dx%0dx%0d: done at cycle %0d with %0d errors", MESH_X, MESH_Y, MESH_Z, cycle,
             errors);
    done = 1'b1;
  end

  // Watchdog
  always @(posedge clk[0]) begin
    if (cycle > WATCHDOG_CYCLES && !done) begin
      $display("ERROR mesh %0dx%0dx%0d: watchdog at cycle %0d", MESH_X, MESH_Y, MESH_Z, cycle);
      errors++;
      done <= 1'b1;
    end
  end

endmodule
