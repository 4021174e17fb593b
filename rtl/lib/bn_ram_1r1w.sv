// One-read one-write storage

module bn_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    // Reset of the logic that drives the wrapper, seen only by its checker
    input  logic              rst_n = 1'b1,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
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
        .ONE_PORT(1'b0),
        .WIDTH   (WIDTH),
        .DEPTH   (DEPTH)
    ) u_macros (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Write port
    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    // Registered read port, held while rd_en is low
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end
  end

  // The storage itself has no reset
  logic unused_rst_n;
  assign unused_rst_n = rst_n;

endmodule
