// Input port checks

module bn_inport_chk
  import bn_pkg::*;
#(
    parameter  int unsigned DEPTH       = DEPTH_HORIZ,
    parameter  bit          SPLIT       = 1'b0,
    localparam int unsigned HALVES      = SPLIT ? 2 : 1,
    localparam int unsigned ARRAY_DEPTH = NUM_VCS / HALVES * DEPTH,
    localparam int unsigned ADDR_W      = $clog2(ARRAY_DEPTH)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [NUM_VCS-1:0]               vc_write,
    input logic [NUM_VCS-1:0]               vc_read,
    input logic [NUM_VCS-1:0][CREDIT_W-1:0] count_q,
    input logic [NUM_VCS-1:0][CREDIT_W-1:0] owed_q,
    input logic [NUM_VCS-1:0][  ADDR_W-1:0] wr_ptr_q,
    input logic [NUM_VCS-1:0][  ADDR_W-1:0] rd_ptr_q,
    input logic [NUM_VCS-1:0]               req_valid_o,
    input logic [NUM_VCS-1:0]               req_head_o,
    input logic [NUM_VCS-1:0]               req_tail_o,
    input logic                             grant_i,
    input logic [   VC_W-1:0]               grant_vc_i,
    input logic [ HALVES-1:0]               link_valid_i,
    input logic [ HALVES-1:0][    VC_W-1:0] link_vc_i
);

  // Half inputs matter only when split
  logic unused;
  assign unused = ^{link_valid_i, link_vc_i};

  // Read-side packet state per VC
  logic [NUM_VCS-1:0] read_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open_q <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (vc_read[v]) begin
          read_open_q[v] <= !req_tail_o[v];
        end
      end
    end
  end

  // Grant only to a VC with a flit
  a_grant_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(grant_i))
  else $error("bn_inport_chk %m: unknown grant");

  a_grant_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) grant_i |-> req_valid_o[grant_vc_i])
  else $error("bn_inport_chk %m: grant to empty VC %0d", grant_vc_i);

  // Each half of the Local port carries only its own class
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    if (SPLIT) begin : g_split
      a_half_class :
      assert property (@(posedge clk) disable iff (!rst_n)
          link_valid_i[h] |-> (link_vc_i[h][VC_W-1] == 1'(h)))
      else $error("bn_inport_chk %m: half %0d got VC %0d", h, link_vc_i[h]);
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    // Never overflow or underflow
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        vc_write[v] |-> ((32'(count_q[v]) + 32'(owed_q[v])) < DEPTH))
    else
      $error("bn_inport_chk %m: VC %0d written with %0d held, %0d owed", v, count_q[v], owed_q[v]);

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) vc_read[v] |-> (count_q[v] != '0))
    else $error("bn_inport_chk %m: VC %0d read while empty", v);

    a_count_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        (32'(count_q[v]) + 32'(owed_q[v])) <= DEPTH)
    else $error("bn_inport_chk %m: VC %0d count %0d owed %0d", v, count_q[v], owed_q[v]);

    // Pointers agree with the count
    a_pointer_distance :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((32'(wr_ptr_q[v]) + DEPTH - 32'(rd_ptr_q[v])) % DEPTH) == (32'(count_q[v]) % DEPTH))
    else
      $error(
          "bn_inport_chk %m: VC %0d pointers %0d/%0d disagree with count %0d",
          v,
          wr_ptr_q[v],
          rd_ptr_q[v],
          count_q[v]
      );

    // Flits leave packet by packet
    a_read_head_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        vc_read[v] |-> (req_head_o[v] == !read_open_q[v]))
    else $error("bn_inport_chk %m: VC %0d read breaks packet order", v);
  end

endmodule

bind bn_inport bn_inport_chk #(
    .DEPTH(DEPTH),
    .SPLIT(SPLIT)
) u_bn_inport_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .vc_write    (vc_write),
    .vc_read     (vc_read),
    .count_q     (count_q),
    .owed_q      (owed_q),
    .wr_ptr_q    (wr_ptr_q),
    .rd_ptr_q    (rd_ptr_q),
    .req_valid_o (req_valid_o),
    .req_head_o  (req_head_o),
    .req_tail_o  (req_tail_o),
    .grant_i     (grant_i),
    .grant_vc_i  (grant_vc_i),
    .link_valid_i(link_write),
    .link_vc_i   (link_vc_i)
);
