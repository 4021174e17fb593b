// Formal link monitor

module bn_fv_link_mon
  import bn_pkg::*;
  import bn_fv_pkg::*;
#(
    parameter int unsigned DEPTH = DEPTH_HORIZ
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                valid_i,
    input  logic  [   VC_W-1:0] vc_i,
    input  flit_t               flit_i,
    input  logic  [NUM_VCS-1:0] credit_i,
    output logic                chosen_o,
    output logic  [  SEQ_W-1:0] chosen_seq_o
);

  localparam int unsigned LEDGER_W = 6;

  logic                             mark;
  logic [  SEQ_W-1:0]               seq;
  logic [NUM_VCS-1:0][LEDGER_W-1:0] ledger_q;
  logic [NUM_VCS-1:0]               open_q;
  logic                             chosen_open_q;
  logic                             chosen_seen_q;
  logic [   VC_W-1:0]               chosen_vc_q;
  logic [  SEQ_W-1:0]               chosen_next_q;

  hdr_t hdr;

  assign hdr = hdr_t'(flit_i.payload);
  assign mark = flit_i.payload[MARK_BIT];
  assign seq = flit_i.head ? '0 : flit_i.payload[SEQ_LSB+:SEQ_W];
  assign chosen_o = valid_i && mark;
  assign chosen_seq_o = seq;

  // Keep the sender's credit count and the open packet per VC
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    logic sent;

    assign sent = valid_i && vc_i == v;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ledger_q[v] <= '0;
        open_q[v]   <= 1'b0;
      end else begin
        ledger_q[v] <= ledger_q[v] + LEDGER_W'(credit_i[v]) - LEDGER_W'(sent);
        if (sent) open_q[v] <= !flit_i.tail;
      end
    end

    always_comb begin
      if (rst_n) begin
        credit_bound : assert ($signed(ledger_q[v]) <= $signed(LEDGER_W'(DEPTH)));
      end
    end
  end

  // Follow the chosen packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen_open_q <= 1'b0;
      chosen_seen_q <= 1'b0;
      chosen_vc_q   <= '0;
      chosen_next_q <= '0;
    end else if (chosen_o) begin
      chosen_open_q <= !flit_i.tail;
      chosen_seen_q <= 1'b1;
      chosen_vc_q   <= vc_i;
      chosen_next_q <= seq + 1;
    end
  end

  always_comb begin
    if (rst_n && valid_i) begin
      credit_spend : assert ($signed(ledger_q[vc_i]) + $signed({5'b0, credit_i[vc_i]}) > 0);
      packet_head : assert (open_q[vc_i] || flit_i.head);
      packet_body : assert (!open_q[vc_i] || !flit_i.head);
      chosen_contiguous : assert (!(chosen_open_q && vc_i == chosen_vc_q) || mark);
    end
    if (rst_n && valid_i && flit_i.head) begin
      class_isolation : assert (vc_i[1] == hdr.ptype[1]);
      write_on_req0 : assert (hdr.ptype != PKT_WR_REQ || vc_i == VC_REQ0);
      read_on_req1 : assert (hdr.ptype != PKT_RD_REQ || vc_i == VC_REQ1);
    end
    if (rst_n && chosen_o && flit_i.head) begin
      chosen_once : assert (!chosen_seen_q);
    end
    if (rst_n && chosen_o && !flit_i.head) begin
      chosen_order : assert (chosen_open_q && vc_i == chosen_vc_q && seq == chosen_next_q);
    end
  end

endmodule
