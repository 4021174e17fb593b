// Random traffic and reference model for one storage wrapper

// The models keep their state in blocking order within the clock event.
/* verilator lint_off BLKSEQ */
module tb_lib_ram_check #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16,
    parameter bit ONE_PORT = 1'b0,
    parameter int unsigned SEED = 1
) (
    input  logic        clk,
    input  logic        run,
    output int unsigned errors,
    output int unsigned reads_checked
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  if (ONE_PORT) begin : g_one_port
    bn_ram_1p #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .en     (wr_en || rd_en),
        .we     (wr_en),
        .addr   (wr_en ? wr_addr : rd_addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );
  end else begin : g_two_port
    bn_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end

  logic [WIDTH-1:0] model    [DEPTH];
  bit               written  [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               check;
  bit               holding;

  // Wide random word
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = WIDTH'({word, $urandom()});
    return word;
  endfunction

  initial begin
    void'($urandom(SEED));
    errors = 0;
    reads_checked = 0;
    check = 1'b0;
    holding = 1'b0;
    foreach (written[i]) written[i] = 1'b0;
  end

  always @(posedge clk) begin
    // Compare the read of the last cycle, or the held word
    if (check || holding) begin
      if (rd_data !== expected) begin
        errors++;
        if (errors <= 5)
          $display(
              "ERROR ram %0dx%0d%s: read %h, expected %h%s",
              DEPTH,
              WIDTH,
              ONE_PORT ? " one-port" : "",
              rd_data,
              expected,
              check ? "" : " (held)"
          );
      end
      if (check) reads_checked++;
    end
    holding = holding || check;
    check   = 1'b0;

    // Apply this cycle's accesses to the model
    if (rd_en && written[rd_addr]) begin
      expected = model[rd_addr];
      check = 1'b1;
    end else if (rd_en) begin
      holding = 1'b0;
    end
    if (wr_en) begin
      model[wr_addr]   = wr_data;
      written[wr_addr] = 1'b1;
    end

    // Draw the next accesses; one port never does both, two ports never share an address
    if (run) begin
      logic              next_wr_en;
      logic              next_rd_en;
      logic [ADDR_W-1:0] next_wr_addr;
      logic [ADDR_W-1:0] next_rd_addr;
      next_wr_en   = ($urandom_range(0, 99) < 50);
      next_rd_en   = ($urandom_range(0, 99) < 50);
      next_wr_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      next_rd_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      if (ONE_PORT && next_wr_en) next_rd_en = 1'b0;
      if (!ONE_PORT && next_wr_addr == next_rd_addr)
        next_rd_addr = ADDR_W'((32'(next_rd_addr) + 1) % DEPTH);
      wr_en   <= next_wr_en;
      wr_addr <= next_wr_addr;
      wr_data <= random_word();
      rd_en   <= next_rd_en;
      rd_addr <= next_rd_addr;
    end else begin
      wr_en <= 1'b0;
      rd_en <= 1'b0;
    end
  end

endmodule
/* verilator lint_on BLKSEQ */
