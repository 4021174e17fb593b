// Mesh smoke test at 2x2x2

module tb_noc_elab;

  string test_name;
  logic  run;
  logic  done;
  int    errors;

  noc_elab_harness #(
      .MESH_X(2),
      .MESH_Y(2),
      .MESH_Z(2)
  ) u_harness (
      .run   (run),
      .done  (done),
      .errors(errors)
  );

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "noc_elab";
    $display("%s: 2x2x2 mesh", test_name);
    run = 1'b1;
    wait (done);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
