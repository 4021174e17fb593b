// Storage wrapper testbench

// The models keep their state in blocking order within the clock event.
/* verilator lint_off BLKSEQ */
module tb_lib;

  localparam int unsigned NUM_RAMS = 7;

  logic        clk;
  logic        run;
  int unsigned errors       [NUM_RAMS];
  int unsigned reads_checked[NUM_RAMS];
  string       test_name;
  int unsigned cycles;

  // Macro-tiled and flop shapes of both wrappers
  tb_lib_ram_check #(
      .WIDTH(256),
      .DEPTH(256),
      .SEED (1)
  ) u_big_1r1w (
      .clk          (clk),
      .run          (run),
      .errors       (errors[0]),
      .reads_checked(reads_checked[0])
  );

  tb_lib_ram_check #(
      .WIDTH(258),
      .DEPTH(16),
      .SEED (2)
  ) u_shallow_1r1w (
      .clk          (clk),
      .run          (run),
      .errors       (errors[1]),
      .reads_checked(reads_checked[1])
  );

  tb_lib_ram_check #(
      .WIDTH(46),
      .DEPTH(96),
      .SEED (3)
  ) u_odd_1r1w (
      .clk          (clk),
      .run          (run),
      .errors       (errors[2]),
      .reads_checked(reads_checked[2])
  );

  tb_lib_ram_check #(
      .WIDTH(64),
      .DEPTH(64),
      .SEED (4)
  ) u_flop_1r1w (
      .clk          (clk),
      .run          (run),
      .errors       (errors[3]),
      .reads_checked(reads_checked[3])
  );

  tb_lib_ram_check #(
      .WIDTH   (256),
      .DEPTH   (256),
      .ONE_PORT(1'b1),
      .SEED    (5)
  ) u_big_1p (
      .clk          (clk),
      .run          (run),
      .errors       (errors[4]),
      .reads_checked(reads_checked[4])
  );

  tb_lib_ram_check #(
      .WIDTH   (100),
      .DEPTH   (200),
      .ONE_PORT(1'b1),
      .SEED    (6)
  ) u_odd_1p (
      .clk          (clk),
      .run          (run),
      .errors       (errors[5]),
      .reads_checked(reads_checked[5])
  );

  tb_lib_ram_check #(
      .WIDTH   (32),
      .DEPTH   (16),
      .ONE_PORT(1'b1),
      .SEED    (7)
  ) u_flop_1p (
      .clk          (clk),
      .run          (run),
      .errors       (errors[6]),
      .reads_checked(reads_checked[6])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Gray counter on a clock of the same rate and another phase
  logic              far_clk;
  logic              far_rst_n;
  logic        [3:0] far_count;
  logic        [3:0] far_gray;
  logic        [3:0] near_gray;
  logic              near_rst_n;
  int unsigned       sync_errors;
  int unsigned       sync_checked;

  initial begin
    far_clk = 1'b0;
    #3;
    forever #5 far_clk = !far_clk;
  end

  always_ff @(posedge far_clk) begin
    if (!far_rst_n) begin
      far_count <= '0;
    end else if ($urandom_range(0, 3) != 0) begin
      far_count <= far_count + 1'b1;
    end
  end

  assign far_gray = far_count ^ (far_count >> 1);

  bn_sync2 #(
      .WIDTH     (4),
      .GRAY_CODED(1'b1)
  ) u_sync (
      .clk  (clk),
      .rst_n(near_rst_n),
      .d    (far_gray),
      .q    (near_gray)
  );

  // The synchronized value only ever steps by one code or returns to zero
  logic [3:0] near_last;

  always @(posedge clk) begin
    if (near_rst_n && run) begin
      if ($countones(near_gray ^ near_last) > 1 && near_gray != '0) begin
        sync_errors++;
        $display("ERROR sync2: %b after %b", near_gray, near_last);
      end
      sync_checked++;
    end
    near_last <= near_gray;
  end

  initial begin
    int unsigned total_errors;
    int unsigned total_reads;
    if (!$value$plusargs("test=%s", test_name)) test_name = "lib";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
`ifdef BN_ASAP7
    $display("%s: wrappers with the ASAP7 macro views, %0d cycles", test_name, cycles);
`else
    $display("%s: behavioral wrappers, %0d cycles", test_name, cycles);
`endif
    sync_errors = 0;
    sync_checked = 0;
    far_rst_n = 1'b0;
    near_rst_n = 1'b0;
    run = 1'b0;
    repeat (2) @(posedge clk);
    far_rst_n  = 1'b1;
    near_rst_n = 1'b1;
    repeat (2) @(posedge clk);
    run = 1'b1;
    for (int c = 0; c < cycles; c += 5000) begin
      repeat (5000) @(posedge clk);
      $display("cycle %0d", c + 5000);

      // Reset the far counter alone now and then
      @(posedge far_clk);
      far_rst_n <= 1'b0;
      @(posedge far_clk);
      far_rst_n <= 1'b1;
    end
    run = 1'b0;
    repeat (4) @(posedge clk);
    total_errors = 0;
    total_reads  = 0;
    for (int i = 0; i < NUM_RAMS; i++) begin
      total_errors += errors[i];
      total_reads += reads_checked[i];
      if (reads_checked[i] < cycles / 10) total_errors++;
    end
    total_errors += sync_errors;
    if (sync_checked < cycles / 2) total_errors++;
    $display("%0d reads and %0d synchronized samples checked", total_reads, sync_checked);
    if (total_errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, total_errors);
      $fatal(1);
    end
  end

endmodule
/* verilator lint_on BLKSEQ */
