// Storage tiled from PDK macros

`ifdef BN_ASAP7
module bn_ram_macros #(
    parameter  bit          ONE_PORT = 1'b0,
    parameter  int unsigned WIDTH    = 32,
    parameter  int unsigned DEPTH    = 16,
    localparam int unsigned ADDR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // Macros: depth, width and area in units of 0.1 um2. One-port SRAMs have no write mask, and
  // the 1R1W register files are written whole.
  localparam int unsigned NUM_MACROS = ONE_PORT ? 4 : 3;
  localparam int unsigned SRAM_DEPTHS[4] = '{64, 128, 256, 256};
  localparam int unsigned SRAM_WIDTHS[4] = '{256, 64, 32, 256};
  localparam int unsigned SRAM_AREAS[4] = '{15174, 3440, 3440, 27519};
  // Register files come in three sizes, so the fourth entry repeats the largest
  localparam int unsigned REGFILE_DEPTHS[4] = '{32, 64, 128, 128};
  localparam int unsigned REGFILE_WIDTHS[4] = '{46, 64, 64, 64};
  localparam int unsigned REGFILE_AREAS[4] = '{824, 2293, 2752, 2752};

  function automatic int unsigned macro_depth(int unsigned m);
    return ONE_PORT ? SRAM_DEPTHS[m] : REGFILE_DEPTHS[m];
  endfunction

  function automatic int unsigned macro_width(int unsigned m);
    return ONE_PORT ? SRAM_WIDTHS[m] : REGFILE_WIDTHS[m];
  endfunction

  // Pick the macro with the least total area
  function automatic int unsigned pick_macro();
    int unsigned best;
    int unsigned best_area;
    best = 0;
    best_area = '1;
    for (int unsigned m = 0; m < NUM_MACROS; m++) begin
      int unsigned area;
      area = ((DEPTH + macro_depth(m) - 1) / macro_depth(m)) *
          ((WIDTH + macro_width(m) - 1) / macro_width(m)) *
          (ONE_PORT ? SRAM_AREAS[m] : REGFILE_AREAS[m]);
      if (area < best_area) begin
        best = m;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = pick_macro();
  localparam int unsigned MACRO_DEPTH = macro_depth(MACRO);
  localparam int unsigned MACRO_WIDTH = macro_width(MACRO);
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
      logic [MACRO_WIDTH-1:0] macro_wdata;
      logic [MACRO_WIDTH-1:0] macro_rdata;

      assign macro_wen = wr_en && (wr_row == ROW_W'(row));
      assign macro_ren = rd_en && (rd_row == ROW_W'(row));
      assign macro_wdata = wr_data_padded[col*MACRO_WIDTH+:MACRO_WIDTH];
      assign row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

      if (ONE_PORT) begin : g_sram
        // The one-port wrapper drives one address to both ports and never both enables at once
        logic macro_ce;

        assign macro_ce = macro_wen || macro_ren;

        case (MACRO)
          0: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce),
                .we_in  (wr_en),
                .addr_in(macro_waddr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          1: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce),
                .we_in  (wr_en),
                .addr_in(macro_waddr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          2: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce),
                .we_in  (wr_en),
                .addr_in(macro_waddr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          default:
          begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce),
                .we_in  (wr_en),
                .addr_in(macro_waddr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
        endcase
      end else begin : g_regfile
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
                .wdata_in (macro_wdata),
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
                .wdata_in (macro_wdata),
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
                .wdata_in (macro_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        endcase
      end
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

endmodule
`endif
