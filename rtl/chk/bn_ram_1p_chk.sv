// One-port storage wrapper checks

module bn_ram_1p_chk #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wr_data,
    input logic [ WIDTH-1:0] rd_data
);

  // Check only while the driving logic is out of reset, because the storage has none. An
  // instance that leaves rst_n open is checked from the first edge.

  // Enables known
  a_enables_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(en) && (!en || !$isunknown(we)))
  else $error("bn_ram_1p: unknown enable");

  // Address in range
  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> (32'(addr) < DEPTH))
  else $error("bn_ram_1p: address %0d out of range", addr);

  // Unused in the checks
  logic unused;
  assign unused = ^{wr_data, rd_data};

endmodule

bind bn_ram_1p bn_ram_1p_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bn_ram_1p_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (en),
    .we     (we),
    .addr   (addr),
    .wr_data(wr_data),
    .rd_data(rd_data)
);
