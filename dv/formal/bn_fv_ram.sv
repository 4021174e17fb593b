// Formal harness around one input port array in its macro form

module bn_fv_ram
  import bn_pkg::*;
#(
    parameter int unsigned DEPTH = NUM_VCS * DEPTH_HORIZ
);

  localparam int unsigned WIDTH = FLIT_W;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned MACRO_WIDTH = 46;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [WIDTH-1:0] word_t;

  // Generate the clock and a reset of two cycles
  logic clk;
  logic [1:0] reset_count;
  logic rst_n;

  initial reset_count = '0;

  bn_fv_clock u_clock (.clk(clk));

  always_ff @(posedge clk) begin
    if (reset_count != 2'd2) reset_count <= reset_count + 1'b1;
  end

  assign rst_n = reset_count == 2'd2;

  // Free accesses, held for a whole cycle
  logic [7:0][63:0] free;

  for (genvar k = 0; k < 8; k++) begin : g_free
    bn_fv_anyseq u_free (.value(free[k]));
  end

  logic  wr_en;
  addr_t wr_addr;
  word_t wr_data;
  logic  rd_en;
  addr_t rd_addr;
  logic  extra_en;
  word_t rd_data;

  always_ff @(posedge clk) begin
    wr_en    <= free[0][0];
    rd_en    <= free[0][1];
    extra_en <= free[0][2];
    wr_addr  <= free[0][8+:ADDR_W];
    rd_addr  <= free[0][16+:ADDR_W];
    wr_data  <= WIDTH'({free[5], free[4], free[3], free[2], free[1]});
  end

  // Gate the array clock as the input port does, running in the cycle after every read
  logic rd_en_q;
  logic ram_clk;

  always_ff @(posedge clk) begin
    if (!rst_n) rd_en_q <= 1'b0;
    else rd_en_q <= rd_en;
  end

  bn_clk_gate u_cg (
      .clk    (clk),
      .en     (wr_en || rd_en || rd_en_q || extra_en),
      .test_en(1'b0),
      .gclk   (ram_clk)
  );

  bn_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (ram_clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Access rules of the input port: in range, nothing in reset, never one slot read and written
  always_comb begin
    assume (32'(wr_addr) < DEPTH);
    assume (32'(rd_addr) < DEPTH);
    if (!rst_n) assume (!wr_en && !rd_en);
    assume (!(wr_en && rd_en && (wr_addr == rd_addr)));
  end

  // Reference: flop array with a registered read held while idle
  word_t ref_mem[DEPTH];
  word_t ref_rd_q;
  logic [DEPTH-1:0] written_q;
  logic good_q;

  always_ff @(posedge clk) begin
    if (wr_en) ref_mem[wr_addr] <= wr_data;
    if (rd_en) ref_rd_q <= ref_mem[rd_addr];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
      good_q <= 1'b0;
    end else begin
      if (wr_en) written_q[wr_addr] <= 1'b1;
      if (rd_en) good_q <= written_q[rd_addr];
    end
  end

  // Rebuild each word from the macro columns
  logic [DEPTH-1:0] word_match;

  for (genvar a = 0; a < DEPTH; a++) begin : g_word
    logic [COLS*MACRO_WIDTH-1:0] padded;

    for (genvar c = 0; c < COLS; c++) begin : g_col
      assign padded[c*MACRO_WIDTH+:MACRO_WIDTH] =
          u_ram.g_macros.u_macros.g_row[0].g_col[c].g_regfile.g_32x46.u_macro.u_model.mem[a];
    end

    assign word_match[a] = !written_q[a] || (padded[WIDTH-1:0] == ref_mem[a]);
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      ram_word_match : assert (&word_match);
      ram_valid_follows : assert (!good_q || (u_ram.g_macros.u_macros.rd_valid_q == rd_en_q));
      ram_read_match : assert (!good_q || (rd_data == ref_rd_q));

      // Reach a read that is held over idle cycles
      ram_cover_held : cover (good_q && !rd_en_q && !extra_en && !wr_en);
    end
  end

endmodule
