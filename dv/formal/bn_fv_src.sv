// Formal packet source on a router input

module bn_fv_src
  import bn_pkg::*;
  import bn_fv_pkg::*;
#(
    parameter port_e PORT = PORT_LOCAL,
    parameter logic [NUM_VCS-1:0] VC_MASK = '1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Node of the 2x2x2 mesh, and whether this input faces a neighbor there
    input  node_t                     node_i,
    input  logic                      live_i,
    input  route_mode_e               mode_i,
    input  logic                      eager_rsp_i,
    input  logic                      eager_all_i,
    input  logic                      mark_enable_i,
    output logic                      mark_start_o,
    output logic                      valid_o,
    output logic        [   VC_W-1:0] vc_o,
    output flit_t                     flit_o,
    input  logic        [NUM_VCS-1:0] credit_i
);

  localparam int unsigned COUNT_W = 4;

  // Admissible sets for this input, by position in the 2x2x2 mesh, mode and destination in it
  typedef port_mask_t adm_table_t[8][3][8];

  function automatic node_t position(input int unsigned index);
    node_t node;
    node   = '0;
    node.x = coord_t'(index % 2);
    node.y = coord_t'((index / 2) % 2);
    node.z = coord_t'(index / 4);
    return node;
  endfunction

  function automatic adm_table_t adm_table();
    adm_table_t table_out;
    for (int n = 0; n < 8; n++) begin
      for (int m = 0; m < 3; m++) begin
        for (int d = 0; d < 8; d++) begin
          table_out[n][m][d] = admissible(position(n), PORT, position(d), route_mode_e'(m));
        end
      end
    end
    return table_out;
  endfunction

  localparam adm_table_t ADM = adm_table();

  typedef struct packed {
    logic            send;
    logic [VC_W-1:0] vc;
    node_t           dst;
    logic [2:0]      len;
    logic            write_rsp;
    logic            mark;
  } choice_t;

  // Hold each free choice for a whole cycle
  choice_t choice_next;
  choice_t choice;

  logic [63:0] choice_free;

  bn_fv_anyseq u_choice (.value(choice_free));

  assign choice_next = ($bits(choice_t))'(choice_free);

  always_ff @(posedge clk) begin
    choice <= choice_next;
  end

  logic       [NUM_VCS-1:0][COUNT_W-1:0] credit_q;
  logic       [NUM_VCS-1:0]              open_q;
  logic       [NUM_VCS-1:0][COUNT_W-1:0] left_q;
  logic       [NUM_VCS-1:0]              marked_q;
  logic       [NUM_VCS-1:0][  SEQ_W-1:0] seq_q;

  // Build the flit
  logic                                  head;
  pkt_e                                  ptype;
  logic       [COUNT_W-1:0]              flits;
  port_mask_t                            adm;
  hdr_t                                  hdr;
  logic                                  mark_start;

  assign head = !open_q[choice.vc];

  always_comb begin
    case (choice.vc)
      VC_REQ0: ptype = PKT_WR_REQ;
      VC_REQ1: ptype = PKT_RD_REQ;
      default: ptype = choice.write_rsp ? PKT_WR_RSP : PKT_RD_RSP;
    endcase
  end

  assign flits = (ptype == PKT_RD_REQ || ptype == PKT_WR_RSP) ? COUNT_W'(1) : COUNT_W'(choice.len) + 2;
  assign adm = ADM[{node_i.z[0], node_i.y[0], node_i.x[0]}][mode_i][{
    choice.dst.z[0], choice.dst.y[0], choice.dst.x[0]
  }];
  assign mark_start = choice.send && head && choice.mark && mark_enable_i;

  always_comb begin
    hdr = '0;
    hdr.ptype = ptype;
    hdr.dst = choice.dst;
    hdr.src = node_i;
    hdr.adm = adm;
    hdr.pick = lowest_port(adm);
    hdr.ordered = (ptype == PKT_WR_REQ);
    hdr.len = AXI_LEN_W'(choice.len);
    hdr.tag[0] = mark_start;
  end

  always_comb begin
    flit_o = '0;
    flit_o.head = head;
    if (head) begin
      flit_o.tail = (flits == 1);
      flit_o.payload = FLIT_DATA_W'(hdr);
    end else begin
      flit_o.tail = (left_q[choice.vc] == 1);
      flit_o.payload[MARK_BIT] = marked_q[choice.vc];
      flit_o.payload[SEQ_LSB+:SEQ_W] = seq_q[choice.vc];
    end
  end

  assign valid_o = choice.send && VC_MASK[choice.vc];
  assign vc_o = choice.vc;
  assign mark_start_o = mark_start;

  // Keep to the link protocol and to legal routes
  logic dst_in_mesh;
  logic arrived_minimal;
  logic [NUM_VCS-1:0] want;

  assign dst_in_mesh = !choice.dst.x[1] && !choice.dst.y[1] && !choice.dst.z[1];
  assign arrived_minimal = (PORT == PORT_LOCAL) || minimal_mask(
      node_step(node_i, PORT), choice.dst
  ) [port_opposite(
      PORT
  )];

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_want
    assign want[v] = open_q[v] && credit_q[v] != 0 && (eager_all_i || v[1]);
  end

  always_comb begin
    if (choice.send) begin
      assume (live_i);
      assume (VC_MASK[choice.vc]);
      assume (credit_q[choice.vc] != 0);
      assume (rst_n);
    end
    if (choice.send && head) begin
      assume (dst_in_mesh);
      assume (arrived_minimal);
      assume (adm != '0);
    end
    if (eager_all_i || eager_rsp_i) begin
      if (want != '0) begin
        assume (choice.send);
        assume (want[choice.vc]);
      end
    end
  end

  // Track credits and open packets per VC
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    logic sent;

    assign sent = choice.send && choice.vc == v;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        credit_q[v] <= '0;
        open_q[v]   <= 1'b0;
        left_q[v]   <= '0;
        marked_q[v] <= 1'b0;
        seq_q[v]    <= '0;
      end else begin
        credit_q[v] <= credit_q[v] + COUNT_W'(credit_i[v]) - COUNT_W'(sent);
        if (sent && head) begin
          open_q[v]   <= (flits != 1);
          left_q[v]   <= flits - 1;
          marked_q[v] <= mark_start;
          seq_q[v]    <= SEQ_W'(1);
        end else if (sent) begin
          open_q[v] <= (left_q[v] != 1);
          left_q[v] <= left_q[v] - 1;
          seq_q[v]  <= seq_q[v] + 1;
        end
      end
    end
  end

endmodule
