// Register-file wrapper checks

module bn_ram_1r1w_chk #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [ WIDTH-1:0] rd_data
);

  // Check only while the driving logic is out of reset, because the storage has none. An
  // instance that leaves rst_n open is checked from the first edge.

  // Enables known
  a_enables_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_en, rd_en}))
  else $error("bn_ram_1r1w: unknown enable");

  // Read and write never meet on one address
  a_no_same_address :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_en && rd_en && (wr_addr == rd_addr)))
  else $error("bn_ram_1r1w: read and write of address %0d in one cycle", wr_addr);

  // Addresses in range
  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> (32'(wr_addr) < DEPTH))
  else $error("bn_ram_1r1w: write address %0d out of range", wr_addr);

  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> (32'(rd_addr) < DEPTH))
  else $error("bn_ram_1r1w: read address %0d out of range", rd_addr);

  // Written data known
  a_wr_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !$isunknown(wr_addr))
  else $error("bn_ram_1r1w: unknown write address");

  // Unused in the checks
  logic unused;
  assign unused = ^{wr_data, rd_data};

endmodule

bind bn_ram_1r1w bn_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bn_ram_1r1w_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);
