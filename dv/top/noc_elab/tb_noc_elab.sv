// Mesh smoke and reset tests at 2x2x2 and 2x2x4

module tb_noc_elab;

  string test_name;
  string mesh;
  logic  run_small;
  logic  run_tall;
  logic  done_small;
  logic  done_tall;
  int    errors_small;
  int    errors_tall;
  int    errors;

  noc_elab_harness #(
      .MESH_X(2),
      .MESH_Y(2),
      .MESH_Z(2)
  ) u_small (
      .run   (run_small),
      .done  (done_small),
      .errors(errors_small)
  );

  noc_elab_harness #(
      .MESH_X(2),
      .MESH_Y(2),
      .MESH_Z(4)
  ) u_tall (
      .run   (run_tall),
      .done  (done_tall),
      .errors(errors_tall)
  );

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "noc_elab";
    if (!$value$plusargs("mesh=%s", mesh)) mesh = "2x2x2";
    run_small = 1'b0;
    run_tall  = 1'b0;

    // Run one mesh; the other keeps its clocks stopped
    if (mesh == "2x2x4") begin
      $display("%s: 2x2x4 mesh", test_name);
      run_tall = 1'b1;
      wait (done_tall);
      errors = errors_tall;
    end else begin
      $display("%s: 2x2x2 mesh", test_name);
      run_small = 1'b1;
      wait (done_small);
      errors = errors_small;
    end

    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
