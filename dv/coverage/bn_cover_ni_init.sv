// Initiator NI cover points

module bn_cover_ni_init
  import bn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI subordinate port
    input logic                awvalid,
    input logic                awready,
    input logic [AXI_ID_W-1:0] awid,
    input logic                awlock,
    input logic                arvalid,
    input logic                arready,
    input logic [AXI_ID_W-1:0] arid,
    input logic                arlock,
    input logic                bvalid,
    input logic                bready,
    input logic [AXI_ID_W-1:0] bid,
    input logic [         1:0] bresp,
    input logic                rvalid,
    input logic                rready,
    input logic [AXI_ID_W-1:0] rid,
    input logic [         1:0] rresp,
    input logic                rlast,
    input logic                wvalid,

    // Ejection link
    input logic            rx_valid,
    input logic [VC_W-1:0] rx_vc,
    input logic            rx_head,
    input logic            rx_tail,
    input logic            rx_poison,

    // Slot tables and queues
    input logic [ READ_SLOTS-1:0]      read_busy,
    input logic [ READ_SLOTS-1:0]      read_first,
    input logic [ READ_SLOTS-1:0]      read_cut,
    input logic [ READ_SLOTS-1:0][1:0] read_cut_resp,
    input logic                        data_valid,
    input logic [      TAG_W-1:0]      data_slot,
    input logic [WRITE_SLOTS-1:0]      write_busy,
    input logic                        write_no_aw,
    input logic                        write_waiting,
    input logic [  AXI_LEN_W-1:0]      write_len,
    input logic                        write_pop,
    input logic                        stale,
    input logic                        poison_answer
);

  // Exclusive accesses open per ID
  logic [(1 << AXI_ID_W)-1:0] excl_read_q;
  logic [(1 << AXI_ID_W)-1:0] excl_write_q;
  logic                       excl_okay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      excl_read_q  <= '0;
      excl_write_q <= '0;
    end else begin
      if (rvalid && rready && rlast) excl_read_q[rid] <= 1'b0;
      if (bvalid && bready) excl_write_q[bid] <= 1'b0;
      if (arvalid && arready && arlock) excl_read_q[arid] <= 1'b1;
      if (awvalid && awready && awlock) excl_write_q[awid] <= 1'b1;
    end
  end

  assign excl_okay = (rvalid && rready && rlast && excl_read_q[rid] && (rresp == RESP_OKAY))
      || (bvalid && bready && excl_write_q[bid] && (bresp == RESP_OKAY));

  // Response data for a slot that is not the oldest of its ID
  cp_ax_01 :
  cover property (@(posedge clk) disable iff (!rst_n) data_valid && !read_first[data_slot]);

  // Address stalled with every slot of its kind in use
  cp_ax_02_read :
  cover property (@(posedge clk) disable iff (!rst_n) arvalid && (&read_busy));

  cp_ax_02_write :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && (&write_busy));

  // DECERR slot waiting behind an older slot of its ID
  logic decerr_waits;

  always_comb begin
    decerr_waits = 1'b0;
    for (int s = 0; s < READ_SLOTS; s++) begin
      if (read_busy[s] && read_cut[s] && (read_cut_resp[s] == RESP_DECERR) && !read_first[s]) begin
        decerr_waits = 1'b1;
      end
    end
  end

  cp_ax_03 :
  cover property (@(posedge clk) disable iff (!rst_n) decerr_waits);

  cp_ax_04 :
  cover property (@(posedge clk) disable iff (!rst_n) wvalid && write_no_aw);

  cp_ax_05 :
  cover property (@(posedge clk) disable iff (!rst_n) excl_okay);

  // Poisoned tail of a read response
  cp_lk_03_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_valid && (rx_vc[VC_W-1] == CLASS_RSP) && rx_poison && rx_tail && !rx_head);

  // Request in the first cycle out of reset
  cp_rs_01 :
  cover property (@(posedge clk) !rst_n ##1 rst_n && (arvalid || awvalid));

  cp_rs_02 :
  cover property (@(posedge clk) disable iff (!rst_n) stale);

  cp_rs_03 :
  cover property (@(posedge clk) disable iff (!rst_n) poison_answer);

  // Full burst write held at injection while every read slot is in use
  cp_c2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_waiting && (write_len == AXI_LEN_W'(MAX_BEATS - 1)) && !write_pop && (&read_busy));

endmodule
