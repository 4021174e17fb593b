// Target NI ejection buffers

module bn_ni_tgt_eject
  import bn_pkg::*;
  import bn_ni_tgt_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         run,
           bn_link_if.rx from_router,
    input  logic         hold_i,
    output flit_t        wr_flit,
    output logic         wr_valid,
    input  logic         wr_pop,
    output rd_req_t      rd_req,
    output logic         rd_valid,
    input  logic         rd_pop,
    output logic         idle_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH_EJECT + 1);

  logic                  wr_push;
  logic                  rd_push;
  logic                  wr_empty;
  logic                  rd_empty;
  logic                  wr_full;
  logic                  rd_full;
  logic    [COUNT_W-1:0] wr_count;
  logic    [COUNT_W-1:0] rd_count;

  // Keep only the fields a read request uses
  hdr_t                  in_hdr;
  rd_req_t               in_read;

  assign in_hdr = hdr_t'(from_router.flit.payload);

  always_comb begin
    in_read.head   = from_router.flit.head;
    in_read.tail   = from_router.flit.tail;
    in_read.poison = from_router.flit.poison;
    in_read.ptype  = in_hdr.ptype;
    in_read.src    = in_hdr.src;
    in_read.tag    = in_hdr.tag;
    in_read.epoch  = in_hdr.epoch;
    in_read.id     = in_hdr.id;
    in_read.addr   = in_hdr.addr;
    in_read.len    = in_hdr.len;
    in_read.size   = in_hdr.size;
    in_read.burst  = in_hdr.burst;
    in_read.cache  = in_hdr.cache;
    in_read.prot   = in_hdr.prot;
    in_read.qos    = in_hdr.qos;
  end

  // Steer by VC; response VCs never arrive here and are dropped
  assign wr_push = run && from_router.valid && (from_router.vc == VC_REQ0);
  assign rd_push = run && from_router.valid && (from_router.vc == VC_REQ1);

  bn_ni_tgt_fifo #(
      .WIDTH(FLIT_W),
      .DEPTH(DEPTH_EJECT)
  ) u_wr_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wr_push),
      .push_data(from_router.flit),
      .pop      (wr_pop),
      .head     (wr_flit),
      .empty    (wr_empty),
      .full     (wr_full),
      .count    (wr_count)
  );

  bn_ni_tgt_fifo #(
      .WIDTH($bits(rd_req_t)),
      .DEPTH(DEPTH_EJECT)
  ) u_rd_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rd_push),
      .push_data(in_read),
      .pop      (rd_pop),
      .head     (rd_req),
      .empty    (rd_empty),
      .full     (rd_full),
      .count    (rd_count)
  );

  assign wr_valid = !wr_empty;
  assign rd_valid = !rd_empty;

  // Return credits: the whole depth one a cycle after reset, then one per freed slot
  logic [COUNT_W-1:0] wr_unsent;
  logic [COUNT_W-1:0] rd_unsent;
  logic               wr_credit;
  logic               rd_credit;
  logic               wr_send;
  logic               rd_send;

  // Hold credits while the router is not alive. A router that goes down has lost its credits, so
  // the whole depth is owed again. A router that asks to sleep gets back only the credits of
  // flits it sent here (due), never slots it was not lent before.
  logic               wr_due;
  logic               rd_due;

  assign wr_send = from_router.alive && (!from_router.sleep || wr_due)
      && ((wr_unsent != '0) || wr_pop);
  assign rd_send = from_router.alive && (!from_router.sleep || rd_due)
      && ((rd_unsent != '0) || rd_pop);

  bn_due_count #(
      .WIDTH(COUNT_W)
  ) u_wr_due (
      .clk      (clk),
      .clear_i  (!rst_n || !from_router.alive),
      .advance_i(run),
      .arrive_i (wr_push),
      .repay_i  (wr_send),
      .owed_o   (wr_due)
  );

  bn_due_count #(
      .WIDTH(COUNT_W)
  ) u_rd_due (
      .clk      (clk),
      .clear_i  (!rst_n || !from_router.alive),
      .advance_i(run),
      .arrive_i (rd_push),
      .repay_i  (rd_send),
      .owed_o   (rd_due)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || !from_router.alive) begin
      wr_unsent <= COUNT_W'(DEPTH_EJECT);
      rd_unsent <= COUNT_W'(DEPTH_EJECT);
      wr_credit <= 1'b0;
      rd_credit <= 1'b0;
    end else if (run) begin
      wr_unsent <= wr_unsent + COUNT_W'(wr_pop) - COUNT_W'(wr_send);
      rd_unsent <= rd_unsent + COUNT_W'(rd_pop) - COUNT_W'(rd_send);
      wr_credit <= wr_send;
      rd_credit <= rd_send;
    end
  end

  always_comb begin
    from_router.credit          = '0;
    from_router.credit[VC_REQ0] = wr_credit;
    from_router.credit[VC_REQ1] = rd_credit;
  end

  assign from_router.ready = run;
  assign from_router.hold = hold_i;

  assign idle_o = wr_empty && rd_empty && !wr_credit && !rd_credit
      && (!from_router.alive || ((wr_unsent == '0) && (rd_unsent == '0)));

  // Unused here
  logic unused;
  assign unused = ^{in_hdr, wr_full, rd_full, wr_count, rd_count, from_router.cost, from_router.wake};

endmodule
