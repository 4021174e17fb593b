// One-port storage

module bn_ram_1p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    // Reset of the logic that drives the wrapper, seen only by its checker
    input  logic              rst_n = 1'b1,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef BN_ASAP7
  // Arrays up to this size stay in flops
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = (WIDTH * DEPTH > FLOP_MAX_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
`ifdef BN_ASAP7
    bn_ram_macros #(
        .ONE_PORT(1'b1),
        .WIDTH   (WIDTH),
        .DEPTH   (DEPTH)
    ) u_macros (
        .clk    (clk),
        .wr_en  (en && we),
        .wr_addr(addr),
        .wr_data(wr_data),
        .rd_en  (en && !we),
        .rd_addr(addr),
        .rd_data(rd_data)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Access port
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wr_data;
        end else begin
          rd_data <= mem[addr];
        end
      end
    end
  end

  // The storage itself has no reset
  logic unused_rst_n;
  assign unused_rst_n = rst_n;

endmodule
