// Router class isolation checks

module bn_class_chk
  import bn_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic  [NUM_PORTS-1:0]             valid,
    input logic  [NUM_PORTS-1:0][  VC_W-1:0] vc,
    input flit_t [NUM_PORTS-1:0]             flit
);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    hdr_t hdr;
    logic head;

    assign hdr  = hdr_t'(flit[p].payload);
    assign head = valid[p] && flit[p].head;

    // Only the packet type is checked
    logic unused_hdr;
    assign unused_hdr = ^{hdr.rsvd, hdr.resp, hdr.lock, hdr.qos, hdr.prot, hdr.cache, hdr.burst,
        hdr.size, hdr.len, hdr.addr, hdr.id, hdr.epoch, hdr.tag, hdr.ordered, hdr.pick, hdr.adm,
        hdr.src, hdr.dst};

    // Keep each head on a VC of its own class
    a_class_isolation :
    assert property (@(posedge clk) disable iff (!rst_n) head |-> vc[p][1] == hdr.ptype[1])
    else $error("bn_router: port %0d sends a %s head on VC %0d", p, hdr.ptype.name(), vc[p]);

    // Keep writes on REQ0 and reads on REQ1
    a_write_on_req0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        head && hdr.ptype == PKT_WR_REQ |-> vc[p] == VC_REQ0)
    else $error("bn_router: port %0d sends a write request on VC %0d", p, vc[p]);

    a_read_on_req1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        head && hdr.ptype == PKT_RD_REQ |-> vc[p] == VC_REQ1)
    else $error("bn_router: port %0d sends a read request on VC %0d", p, vc[p]);
  end

endmodule
