// APB4 register port driver

module bn_apb_driver #(
    parameter int unsigned MAX_WAIT = 16
) (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  bit busy;
  time last_end;
  int unsigned transfers;
  int unsigned timeouts;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    busy = 1'b0;
    last_end = 0;
    transfers = 0;
    timeouts = 0;
  end

  // One transfer: setup phase, then access until pready. Outputs change on the falling edge
  // and inputs are sampled just after it, so nothing races the subordinate's rising edge. A
  // transfer that follows another starts its setup on the edge that ended the last one, so a
  // sequence runs back to back.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    bit done;
    int unsigned waited;
    while (busy) @(negedge clk);
    busy = 1'b1;
    if (!(last_end == $time && $time != 0)) @(negedge clk);

    // Setup phase
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'h0;
    pstrb = write ? strb : 4'h0;
    pprot = 3'(transfers);
    @(negedge clk);

    // Access phase
    penable = 1'b1;
    done = 1'b0;
    waited = 0;
    rdata = '0;
    err = 1'b1;
    while (!done) begin
      #1;
      done  = pready === 1'b1;
      rdata = prdata;
      err   = pslverr !== 1'b0;
      @(negedge clk);
      if (!done) begin
        waited++;
        if (waited > MAX_WAIT) begin
          $display("%0t APB DRIVER: no pready within %0d cycles at address %03h", $time, MAX_WAIT,
                   addr);
          timeouts++;
          err  = 1'b1;
          done = 1'b1;
        end
      end
    end

    // Back to idle
    psel = 1'b0;
    penable = 1'b0;
    transfers++;
    last_end = $time;
    busy = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output bit err);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    transfer(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

endmodule
