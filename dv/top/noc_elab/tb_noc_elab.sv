// Network smoke and first-cycle tests at 2x2xZ

module tb_noc_elab #(
    parameter int unsigned MESH_Z = 2
);

  string test_name;
  string mesh;
  string built;
  logic  run;
  logic  done;
  int    errors;

  noc_elab_harness #(
      .MESH_X(2),
      .MESH_Y(2),
      .MESH_Z(MESH_Z)
  ) u_harness (
      .run   (run),
      .done  (done),
      .errors(errors)
  );

  initial begin
    built = $sformatf("2x2x%0d", MESH_Z);
    if (!$value$plusargs("test=%s", test_name)) test_name = "noc_elab";
    if (!$value$plusargs("mesh=%s", mesh)) mesh = built;
    run = 1'b0;

    // Stop a run that asks for the other mesh size
    if (mesh != built) begin
      $display("TEST FAILED %s: asks for a %s mesh, testbench built at %s", test_name, mesh, built);
      $fatal(1);
    end

    $display("%s: %s mesh", test_name, built);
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
