// AXI checker self-test

module tb_axi_chk;
  import bn_dv_pkg::*;

  localparam int unsigned PERIOD = 10;

  logic clk;
  logic rst_n;
  logic awready;
  logic arready;
  logic wready;
  string name;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  bn_axi_if_chk #(
      .NAME("checked port"),
      .RESET_IDLE_LAG(2)
  ) u_chk (
      .index_i(0),
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(1'b0),
      .awready(awready),
      .awid('0),
      .awaddr('0),
      .awlen('0),
      .awsize('0),
      .awburst('0),
      .awlock(1'b0),
      .awcache('0),
      .awprot('0),
      .awqos('0),
      .wvalid(1'b0),
      .wready(wready),
      .wdata('0),
      .wstrb('0),
      .wlast(1'b0),
      .bvalid(1'b0),
      .bready(1'b0),
      .bid('0),
      .bresp('0),
      .arvalid(1'b0),
      .arready(arready),
      .arid('0),
      .araddr('0),
      .arlen('0),
      .arsize('0),
      .arburst('0),
      .arlock(1'b0),
      .arcache('0),
      .arprot('0),
      .arqos('0),
      .rvalid(1'b0),
      .rready(1'b0),
      .rid('0),
      .rdata('0),
      .rresp('0),
      .rlast(1'b0)
  );

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // Compare the checker's failure count with the expected one
  task automatic expect_flags(int unsigned expected, string what);
    if (u_chk.flag_count == expected) begin
      $display("check passed: %s (%0d failures flagged)", what, u_chk.flag_count);
    end else begin
      $display("CHECK FAILED: %s: %0d failures flagged, %0d expected", what, u_chk.flag_count,
               expected);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", name)) name = "axi_chk";
    errors  = 0;
    rst_n   = 1'b0;
    awready = 1'b0;
    arready = 1'b0;
    wready  = 1'b0;

    // Raise readies in the first cycle after reset, which is legal
    cycles(8);
    rst_n   = 1'b1;
    awready = 1'b1;
    arready = 1'b1;
    cycles(4);
    expect_flags(0, "ready in the first cycle after reset release");

    // Drop readies with the reset, within the allowed lag
    rst_n = 1'b0;
    cycles(1);
    awready = 1'b0;
    arready = 1'b0;
    cycles(8);
    expect_flags(0, "ready dropped within the lag after reset assertion");

    // Hold a ready high deep in reset
    wready = 1'b1;
    cycles(3);
    wready = 1'b0;
    cycles(2);
    if (u_chk.flag_count == 0) begin
      $display("CHECK FAILED: WREADY high during reset was not flagged");
      errors++;
    end else begin
      $display("check passed: WREADY high during reset flagged %0d times", u_chk.flag_count);
    end

    if (errors == 0) begin
      $display("TEST PASSED %s", name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d checks failed", name, errors);
      $fatal(1, "%0d checks failed", errors);
    end
  end

  initial begin
    #(PERIOD * 1000);
    $display("TEST FAILED %s: watchdog", name);
    $fatal(1, "watchdog");
  end

endmodule
