// Streaming initiator and slice for one tile

module bn_rate_port
  import bn_pkg::*;
  import bn_dv_pkg::*;
  import bn_rate_pkg::*;
#(
    parameter int unsigned GROUP = 0,
    parameter int unsigned INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    bn_axi_if init,
    bn_axi_if slice
);

  localparam int unsigned PORT = GROUP * LENGTH + INDEX;
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(AXI_STRB_W));

  typedef struct {
    data_t data;
    strb_t strb;
    logic  last;
  } beat_t;

  // Initiator state
  bn_rate_txn aw_cur;
  bn_rate_txn w_cur;
  bn_rate_txn ar_cur;
  bn_rate_txn w_q[$];
  bn_rate_txn b_wait[$];
  bn_rate_txn r_wait[$];
  int unsigned w_beat;
  int unsigned r_beat;

  // Slice state
  bn_rate_txn s_aw[$];
  beat_t s_w[$];
  bn_rate_txn s_b[$];
  bn_rate_txn s_r[$];
  int unsigned s_w_beat;
  int unsigned s_r_beat;
  data_t mem[addr_t];

  assign init.bready   = 1'b1;
  assign init.rready   = 1'b1;
  assign slice.awready = 1'b1;
  assign slice.wready  = 1'b1;
  assign slice.arready = 1'b1;

  function automatic data_t slice_word(addr_t addr);
    if (mem.exists(addr)) return mem[addr];
    return init_word(addr);
  endfunction

  // Drive the initiator port, every channel back to back
  always @(posedge clk) begin
    if (!rst_n) begin
      init.awvalid <= 1'b0;
      init.wvalid  <= 1'b0;
      init.arvalid <= 1'b0;
      aw_cur = null;
      w_cur = null;
      ar_cur = null;
      w_q.delete();
      b_wait.delete();
      r_wait.delete();
      w_beat = 0;
      r_beat = 0;
    end else begin
      // Retire handshakes of the cycle that ends here
      if (init.awvalid && init.awready) begin
        b_wait.push_back(aw_cur);
        aw_cur = null;
      end
      if (init.wvalid && init.wready) begin
        if (w_beat == int'(w_cur.len)) begin
          w_cur.t_accept = $time;
          w_cur = null;
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (init.arvalid && init.arready) begin
        ar_cur.t_accept = $time;
        r_wait.push_back(ar_cur);
        ar_cur = null;
      end

      // Check responses
      if (init.bvalid) begin
        if (b_wait.size() == 0) begin
          fail($sformatf("port %0d: B with no write outstanding", PORT));
        end else begin
          bn_rate_txn t;
          t = b_wait.pop_front();
          t.t_answer = $time;
          t.done = 1'b1;
          if (init.bid !== t.id || init.bresp !== RESP_OKAY)
            fail($sformatf("%s: B id %0d resp %0d", t.describe(), init.bid, init.bresp));
        end
      end
      if (init.rvalid) begin
        if (r_wait.size() == 0) begin
          fail($sformatf("port %0d: R with no read outstanding", PORT));
        end else begin
          bn_rate_txn t;
          t = r_wait[0];
          if (r_beat == 0) t.t_answer = $time;
          if (init.rid !== t.id || init.rresp !== RESP_OKAY ||
              init.rlast !== (r_beat == int'(t.len)) || init.rdata !== t.expected[r_beat])
            fail($sformatf("%s: R beat %0d id %0d resp %0d last %b, data %s", t.describe(),
                           r_beat, init.rid, init.rresp, init.rlast,
                           init.rdata === t.expected[r_beat] ? "as written" : "differs"));
          if (r_beat == int'(t.len)) begin
            t.done = 1'b1;
            void'(r_wait.pop_front());
            r_beat = 0;
          end else begin
            r_beat++;
          end
        end
      end

      // Present the next request and beat
      if (aw_cur == null && wr_issue[PORT].size() != 0) begin
        aw_cur = wr_issue[PORT].pop_front();
        w_q.push_back(aw_cur);
      end
      if (w_cur == null && w_q.size() != 0) begin
        w_cur  = w_q.pop_front();
        w_beat = 0;
      end
      if (ar_cur == null && rd_issue[PORT].size() != 0) ar_cur = rd_issue[PORT].pop_front();
      init.awvalid <= aw_cur != null;
      if (aw_cur != null) begin
        init.awid    <= aw_cur.id;
        init.awaddr  <= aw_cur.addr;
        init.awlen   <= aw_cur.len;
        init.awsize  <= BEAT_SIZE;
        init.awburst <= BURST_INCR;
      end
      init.wvalid <= w_cur != null;
      if (w_cur != null) begin
        init.wdata <= w_cur.data[w_beat];
        init.wstrb <= w_cur.strb[w_beat];
        init.wlast <= w_beat == int'(w_cur.len);
      end
      init.arvalid <= ar_cur != null;
      if (ar_cur != null) begin
        init.arid    <= ar_cur.id;
        init.araddr  <= ar_cur.addr;
        init.arlen   <= ar_cur.len;
        init.arsize  <= BEAT_SIZE;
        init.arburst <= BURST_INCR;
      end
    end
  end

  initial begin
    init.awvalid = 1'b0;
    init.wvalid  = 1'b0;
    init.arvalid = 1'b0;
    init.awid    = '0;
    init.awaddr  = '0;
    init.awlen   = '0;
    init.awsize  = BEAT_SIZE;
    init.awburst = BURST_INCR;
    init.awlock  = 1'b0;
    init.awcache = 4'h3;
    init.awprot  = 3'h2;
    init.awqos   = 4'h5;
    init.wdata   = '0;
    init.wstrb   = '0;
    init.wlast   = 1'b0;
    init.arid    = '0;
    init.araddr  = '0;
    init.arlen   = '0;
    init.arsize  = BEAT_SIZE;
    init.arburst = BURST_INCR;
    init.arlock  = 1'b0;
    init.arcache = 4'h3;
    init.arprot  = 3'h2;
    init.arqos   = 4'h5;
  end

  // Answer the slice port at full rate, checking every request and beat
  always @(posedge clk) begin
    if (!rst_n) begin
      slice.bvalid <= 1'b0;
      slice.rvalid <= 1'b0;
      s_aw.delete();
      s_w.delete();
      s_b.delete();
      s_r.delete();
      s_w_beat = 0;
      s_r_beat = 0;
    end else begin
      // Retire the responses of the cycle that ends here
      if (slice.bvalid && slice.bready) begin
        bn_rate_txn t;
        t = s_b.pop_front();
        t.t_slice_done = $time;
      end
      if (slice.rvalid && slice.rready) begin
        if (s_r_beat == int'(s_r[0].len)) begin
          s_r[0].t_slice_done = $time;
          void'(s_r.pop_front());
          s_r_beat = 0;
        end else begin
          s_r_beat++;
        end
      end

      // Take requests and beats
      if (slice.awvalid) begin
        bn_rate_txn t;
        t = slice_write(PORT, slice.awaddr);
        if (t != null) begin
          t.t_slice = $time;
          if (slice.awlen !== t.len || slice.awsize !== BEAT_SIZE || slice.awburst !== BURST_INCR ||
              slice.awid !== '0 || slice.awlock !== 1'b0 || slice.awcache !== 4'h3 ||
              slice.awprot !== 3'h2 || slice.awqos !== 4'h5)
            fail($sformatf("%s: AW at the slice len %0d size %0d burst %0d id %0d", t.describe(),
                           slice.awlen, slice.awsize, slice.awburst, slice.awid));
          s_aw.push_back(t);
        end
      end
      if (slice.wvalid) s_w.push_back('{slice.wdata, slice.wstrb, slice.wlast});
      if (slice.arvalid) begin
        bn_rate_txn t;
        t = slice_read(PORT, slice.araddr);
        if (t != null) begin
          t.t_slice = $time;
          if (slice.arlen !== t.len || slice.arsize !== BEAT_SIZE || slice.arburst !== BURST_INCR ||
              slice.arid !== '0 || slice.arcache !== 4'h3 || slice.arprot !== 3'h2 ||
              slice.arqos !== 4'h5)
            fail($sformatf("%s: AR at the slice len %0d size %0d burst %0d id %0d", t.describe(),
                           slice.arlen, slice.arsize, slice.arburst, slice.arid));
          s_r.push_back(t);
        end
      end

      // Pair W beats with their AWs in AW order and store them
      while (s_aw.size() != 0 && s_w.size() != 0) begin
        bn_rate_txn t;
        beat_t beat;
        addr_t word;
        t = s_aw[0];
        beat = s_w.pop_front();
        word = t.addr + addr_t'(s_w_beat * BUS_BYTES);
        if (beat.data !== t.data[s_w_beat] || beat.strb !== t.strb[s_w_beat] ||
            beat.last !== (s_w_beat == int'(t.len)))
          fail($sformatf("%s: W beat %0d at the slice: data %s, strobes %h, last %b", t.describe(),
                         s_w_beat, beat.data === t.data[s_w_beat] ? "as sent" : "differs",
                         beat.strb, beat.last));
        mem[word] = merge_strb(slice_word(word), beat.data, beat.strb);
        if (s_w_beat == int'(t.len)) begin
          s_b.push_back(t);
          void'(s_aw.pop_front());
          s_w_beat = 0;
        end else begin
          s_w_beat++;
        end
      end

      // Drive the next response
      slice.bvalid <= s_b.size() != 0;
      slice.bid    <= '0;
      slice.bresp  <= RESP_OKAY;
      slice.rvalid <= s_r.size() != 0;
      if (s_r.size() != 0) begin
        slice.rid   <= '0;
        slice.rdata <= slice_word(s_r[0].addr + addr_t'(s_r_beat * BUS_BYTES));
        slice.rresp <= RESP_OKAY;
        slice.rlast <= s_r_beat == int'(s_r[0].len);
      end
    end
  end

endmodule
