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

  // Register-file macros: depth, width and area in units of 0.1 um2
  localparam int unsigned NUM_MACROS = 3;
  localparam int unsigned MACRO_DEPTHS[NUM_MACROS] = '{32, 64, 128};
  localparam int unsigned MACRO_WIDTHS[NUM_MACROS] = '{46, 64, 64};
  localparam int unsigned MACRO_AREAS[NUM_MACROS] = '{824, 2293, 2752};

  // Pick the macro with the least total area
  function automatic int unsigned pick_macro();
    int unsigned best;
    int unsigned best_area;
    best = 0;
    best_area = '1;
    for (int unsigned m = 0; m < NUM_MACROS; m++) begin
      int unsigned area;
      area = ((DEPTH + MACRO_DEPTHS[m] - 1) / MACRO_DEPTHS[m]) *
          ((WIDTH + MACRO_WIDTHS[m] - 1) / MACRO_WIDTHS[m]) * MACRO_AREAS[m];
      if (area < best_area) begin
        best = m;
        best_area = area;
      end
    end
    return best;
  endfunction
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
`ifdef BN_ASAP7
    localparam int unsigned MACRO = pick_macro();
    localparam int unsigned MACRO_DEPTH = MACRO_DEPTHS[MACRO];
    localparam int unsigned MACRO_WIDTH = MACRO_WIDTHS[MACRO];
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

    logic [       PAD_W-1:0] wr_data_padded;
    logic [       ROW_W-1:0] wr_row;
    logic [       ROW_W-1:0] rd_row;
    logic [       ROW_W-1:0] rd_row_q;
    logic                    rd_valid_q;
    logic [       PAD_W-1:0] row_data       [ROWS];
    logic [       WIDTH-1:0] macro_data;
    logic [       WIDTH-1:0] hold_data;

    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [MACRO_ADDR_W-1:0] macro_waddr;

    // Split the address into row and word
    assign wr_data_padded = PAD_W'(wr_data);
    assign macro_raddr = MACRO_ADDR_W'(rd_addr);
    assign macro_waddr = MACRO_ADDR_W'(wr_addr);
    if (ROWS > 1) begin : g_rows
      assign wr_row = ROW_W'(wr_addr >> MACRO_ADDR_W);
      assign rd_row = ROW_W'(rd_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    // Tile the array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic                   macro_wen;
        logic                   macro_ren;
        logic [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_wen = wr_en && (wr_row == ROW_W'(row));
        assign macro_ren = rd_en && (rd_row == ROW_W'(row));
        assign row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        case (MACRO)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (macro_ren),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata),
                .wclk     (clk),
                .wen_in   (macro_wen),
                .waddr_in (macro_waddr),
                .wdata_in (wr_data_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (macro_ren),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata),
                .wclk     (clk),
                .wen_in   (macro_wen),
                .waddr_in (macro_waddr),
                .wdata_in (wr_data_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (macro_ren),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata),
                .wclk     (clk),
                .wen_in   (macro_wen),
                .waddr_in (macro_waddr),
                .wdata_in (wr_data_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        endcase
      end
    end

    // Track which row was read
    always_ff @(posedge clk) begin
      rd_valid_q <= rd_en;
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    assign macro_data = row_data[rd_row_q][WIDTH-1:0];

    // The macro output is not specified to hold after a read cycle, so keep a copy to give the
    // wrapper its hold-while-idle behavior.
    always_ff @(posedge clk) begin
      if (rd_valid_q) begin
        hold_data <= macro_data;
      end
    end

    assign rd_data = rd_valid_q ? macro_data : hold_data;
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
