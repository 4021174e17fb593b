// Initiator packetizer and injection

module bn_ni_init_inject
  import bn_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input node_t               node_i,
    input logic  [EPOCH_W-1:0] epoch_i,
    input logic                hold_i,

    // Read requests
    input  logic rq_valid_i,
    input  hdr_t rq_hdr_i,
    output logic rq_pop_o,

    // Staged write bursts
    input  logic                         wq_valid_i,
    input  logic                         wq_error_i,
    input  hdr_t                         wq_hdr_i,
    output logic                         wq_pop_o,
    output logic                         stage_rd_en_o,
    output logic [$clog2(MAX_BEATS)-1:0] stage_rd_beat_o,
    output logic                         stage_done_o,
    input  logic [      FLIT_DATA_W-1:0] stage_rd_data_i,
    input  logic [      FLIT_SIDE_W-1:0] stage_rd_side_i,

    // Flits into the router's Local input
    output logic                flit_valid_o,
    output logic  [   VC_W-1:0] flit_vc_o,
    output flit_t               flit_o,
    input  logic  [NUM_VCS-1:0] credit_i,
    input  logic                clear_i,

    output logic busy_o
);

  localparam int unsigned BEAT_W = $clog2(MAX_BEATS);

  // Local input credits
  logic [CREDIT_W-1:0] read_credits_q;
  logic [CREDIT_W-1:0] write_credits_q;

  // Write packet in progress
  logic write_active_q;
  logic [BEAT_W-1:0] write_beat_q;
  logic [BEAT_W-1:0] write_last_q;
  logic read_turn_q;

  // Candidates for this cycle
  logic read_go;
  logic write_head_go;
  logic write_data_go;
  logic write_go;
  logic write_skip;
  logic send_read;
  logic send_write;
  logic send_head;

  assign read_go = rq_valid_i && !hold_i && (read_credits_q != '0);
  assign write_data_go = write_active_q && (write_credits_q != '0);
  assign write_head_go = !write_active_q && wq_valid_i && !wq_error_i && !hold_i &&
      (write_credits_q != '0);
  assign write_go = write_data_go || write_head_go;

  // Bursts answered by the NI itself leave the queue without a flit
  assign write_skip = !write_active_q && wq_valid_i && wq_error_i;

  assign send_read = read_go && (!write_go || read_turn_q);
  assign send_write = write_go && !send_read;
  assign send_head = send_read || (send_write && write_head_go);

  assign rq_pop_o = send_read;
  assign wq_pop_o = (send_write && write_head_go) || write_skip;
  assign stage_rd_en_o = send_write && write_data_go;
  assign stage_rd_beat_o = write_beat_q;
  assign stage_done_o = stage_rd_en_o && (write_beat_q == write_last_q);

  // Build the head flit
  hdr_t read_hdr;
  hdr_t write_hdr;

  always_comb begin
    read_hdr        = rq_hdr_i;
    read_hdr.src    = node_i;
    read_hdr.epoch  = epoch_i;

    write_hdr       = wq_hdr_i;
    write_hdr.src   = node_i;
    write_hdr.epoch = epoch_i;
  end

  // Sequence and credit state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_credits_q  <= '0;
      write_credits_q <= '0;
      write_active_q  <= 1'b0;
      write_beat_q    <= '0;
      write_last_q    <= '0;
      read_turn_q     <= 1'b0;
    end else begin
      // A router that goes down takes back every credit
      if (clear_i) begin
        read_credits_q  <= '0;
        write_credits_q <= '0;
      end else begin
        read_credits_q  <= read_credits_q + CREDIT_W'(credit_i[VC_REQ1]) - CREDIT_W'(send_read);
        write_credits_q <= write_credits_q + CREDIT_W'(credit_i[VC_REQ0]) - CREDIT_W'(send_write);
      end

      if (send_write && write_head_go) begin
        write_active_q <= 1'b1;
        write_beat_q   <= '0;
        write_last_q   <= wq_hdr_i.len[BEAT_W-1:0];
      end else if (stage_rd_en_o) begin
        write_beat_q <= write_beat_q + 1'b1;
        if (stage_done_o) begin
          write_active_q <= 1'b0;
        end
      end

      if (send_read) begin
        read_turn_q <= 1'b0;
      end else if (send_write) begin
        read_turn_q <= 1'b1;
      end
    end
  end

  // Output register; data flits take their payload straight from the staging RAM output
  logic out_valid_q;
  logic [VC_W-1:0] out_vc_q;
  logic out_head_q;
  logic out_tail_q;
  logic out_data_q;
  hdr_t out_hdr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_vc_q    <= VC_REQ0;
      out_head_q  <= 1'b0;
      out_tail_q  <= 1'b0;
      out_data_q  <= 1'b0;
    end else begin
      out_valid_q <= send_read || send_write;
      out_vc_q    <= send_read ? VC_REQ1 : VC_REQ0;
      out_head_q  <= send_head;
      out_tail_q  <= send_read || stage_done_o;
      out_data_q  <= stage_rd_en_o;
    end
  end

  always_ff @(posedge clk) begin
    if (send_head) begin
      out_hdr_q <= send_read ? read_hdr : write_hdr;
    end
  end

  assign flit_valid_o   = out_valid_q;
  assign flit_vc_o      = out_vc_q;
  assign flit_o.head    = out_head_q;
  assign flit_o.tail    = out_tail_q;
  assign flit_o.poison  = 1'b0;
  assign flit_o.side    = out_data_q ? stage_rd_side_i : '0;
  assign flit_o.payload = out_data_q ? stage_rd_data_i : out_hdr_q;

  // Busy until the last flit of a packet has left the output register
  assign busy_o         = write_active_q || out_valid_q;

  // Response VCs never carry credits toward the NI
  logic unused;
  assign unused = ^{credit_i[VC_RSP0], credit_i[VC_RSP1]};

endmodule
