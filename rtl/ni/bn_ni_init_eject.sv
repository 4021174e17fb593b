// Initiator response ejection

module bn_ni_init_eject
  import bn_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [EPOCH_W-1:0] epoch_i,
    input logic               abort_i,

    // Flits from the router's Local output
    input  logic                flit_valid_i,
    input  logic  [   VC_W-1:0] flit_vc_i,
    input  flit_t               flit_i,
    output logic  [NUM_VCS-1:0] credit_o,
    input  logic                router_alive_i,
    input  logic                router_sleep_i,
    input  logic                router_restart_i,

    // Slot status
    input logic [ READ_SLOTS-1:0]               read_open_i,
    input logic [ READ_SLOTS-1:0][AXI_ID_W-1:0] read_id_i,
    input logic [WRITE_SLOTS-1:0]               write_open_i,
    input logic [WRITE_SLOTS-1:0][AXI_ID_W-1:0] write_id_i,

    // Read data into the slots
    output logic                         data_valid_o,
    output logic [            TAG_W-1:0] data_slot_o,
    output logic [$clog2(MAX_BEATS)-1:0] data_beat_o,
    output logic [      FLIT_DATA_W-1:0] data_payload_o,
    output logic [                  1:0] data_resp_o,
    output logic                         data_tail_o,
    output logic                         cut_valid_o,
    output logic [            TAG_W-1:0] cut_slot_o,

    // Write completions
    output logic             done_valid_o,
    output logic [TAG_W-1:0] done_slot_o,
    output logic [      1:0] done_resp_o,

    output logic idle_o,
    output logic stale_o,
    output logic poison_o
);

  localparam int unsigned BEAT_W = $clog2(MAX_BEATS);
  localparam int unsigned RSP_VCS = 2;

  // Reassembly state per response VC
  logic [RSP_VCS-1:0] active_q;
  logic [RSP_VCS-1:0] keep_q;
  logic [RSP_VCS-1:0][TAG_W-1:0] slot_q;
  logic [RSP_VCS-1:0][BEAT_W:0] beat_q;

  // Decode the arriving flit
  hdr_t hdr;
  logic response_vc;
  logic lane;
  logic head;
  logic data;
  logic epoch_match;
  logic read_head_ok;
  logic write_head_ok;
  logic data_keep;

  assign hdr = hdr_t'(flit_i.payload);
  assign response_vc = flit_valid_i && (flit_vc_i[1] == CLASS_RSP);
  assign lane = flit_vc_i[0];
  assign head = response_vc && flit_i.head;
  assign data = response_vc && !flit_i.head && active_q[lane];
  assign epoch_match = hdr.epoch == epoch_i;

  assign read_head_ok = (hdr.ptype == PKT_RD_RSP) && epoch_match && read_open_i[hdr.tag] &&
      (read_id_i[hdr.tag] == hdr.id);
  assign write_head_ok = (hdr.ptype == PKT_WR_RSP) && epoch_match && write_open_i[hdr.tag] &&
      (write_id_i[hdr.tag] == hdr.id);

  // Data beats past the slot's storage are dropped
  assign data_keep = data && keep_q[lane] && read_open_i[slot_q[lane]] && !beat_q[lane][BEAT_W];

  // Read data and cut events
  assign data_valid_o = data_keep && !flit_i.poison;
  assign data_slot_o = slot_q[lane];
  assign data_beat_o = beat_q[lane][BEAT_W-1:0];
  assign data_payload_o = flit_i.payload;
  assign data_resp_o = flit_i.side[SIDE_RESP_LSB+:2];
  assign data_tail_o = flit_i.tail;
  assign cut_valid_o = data_keep && flit_i.poison;
  assign cut_slot_o = slot_q[lane];

  // Write completion
  assign done_valid_o = head && write_head_ok;
  assign done_slot_o = hdr.tag;
  assign done_resp_o = flit_i.poison ? RESP_SLVERR : hdr.resp;

  // Track packets per VC
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= '0;
      keep_q   <= '0;
      slot_q   <= '0;
      beat_q   <= '0;
    end else begin
      if (head) begin
        active_q[lane] <= !flit_i.tail;
        keep_q[lane]   <= read_head_ok;
        slot_q[lane]   <= hdr.tag;
        beat_q[lane]   <= '0;
      end else if (data) begin
        beat_q[lane] <= beat_q[lane] + 1'b1;
        if (flit_i.tail) begin
          active_q[lane] <= 1'b0;
        end
      end

      // Drop the rest of every open packet, because its slot may be reused after recovery
      if (abort_i) begin
        keep_q <= '0;
      end
    end
  end

  // Return one credit per VC and cycle until every consumed slot is advertised
  logic [RSP_VCS-1:0][CREDIT_W-1:0] owed_q;
  logic [RSP_VCS-1:0] credit_q;
  logic [RSP_VCS-1:0] arrival;
  logic [RSP_VCS-1:0] send;
  logic [RSP_VCS-1:0] due_owed;

  // Hold credits while the router is not alive. A router that asks to sleep gets back only the
  // credits of flits it sent here (due), never slots it was not lent before.
  for (genvar v = 0; v < RSP_VCS; v++) begin : g_vc
    logic [CREDIT_W-1:0] owed;

    assign arrival[v] = response_vc && (lane == 1'(v));
    assign owed = owed_q[v] + CREDIT_W'(arrival[v]);
    assign send[v] = router_alive_i && (!router_sleep_i || due_owed[v]) && (owed != '0);

    // A router that goes down has lost its credits, so the whole depth is owed again
    always_ff @(posedge clk) begin
      if (!rst_n || router_restart_i) begin
        owed_q[v]   <= CREDIT_W'(DEPTH_EJECT);
        credit_q[v] <= 1'b0;
      end else begin
        owed_q[v]   <= owed - CREDIT_W'(send[v]);
        credit_q[v] <= send[v];
      end
    end

    bn_due_count #(
        .WIDTH(CREDIT_W)
    ) u_due (
        .clk      (clk),
        .clear_i  (!rst_n || router_restart_i),
        .advance_i(1'b1),
        .arrive_i (arrival[v]),
        .repay_i  (send[v]),
        .owed_o   (due_owed[v])
    );
  end

  assign credit_o = {credit_q, 2'b00};

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_o  <= 1'b0;
      poison_o <= 1'b0;
    end else begin
      stale_o  <= head && !read_head_ok && !write_head_ok;
      poison_o <= response_vc && flit_i.poison;
    end
  end

  assign idle_o = !(|active_q) && ((owed_q == '0) || router_restart_i) && !(|credit_q);

  // Header fields a response does not need here
  logic unused;
  assign unused = ^{hdr.rsvd, hdr.lock, hdr.qos, hdr.prot, hdr.cache, hdr.burst, hdr.size, hdr.len,
                    hdr.addr, hdr.ordered, hdr.pick, hdr.adm, hdr.src, hdr.dst};

endmodule
