// Late-select multiplexer

module bn_late_mux #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             sel_early,
    input  logic             sel_late,
    input  logic [WIDTH-1:0] in0,
    input  logic [WIDTH-1:0] in1,
    output logic [WIDTH-1:0] out
);

`ifdef BN_ASAP7
  // Build the multiplexer from cells
  // Logic synthesis takes every input as arriving at the clock edge, so it would fold a late
  // select into the logic in front of it, and it does not see the load of cell pins. A gate of
  // each polarity combines the two selects and drives every bit, and each bit is an AND-OR cell.
  logic take_in0;
  logic take_in1;

  NAND2x1_ASAP7_75t_R u_take_in0 (
      .A(sel_late),
      .B(sel_early),
      .Y(take_in0)
  );

  AND2x2_ASAP7_75t_R u_take_in1 (
      .A(sel_late),
      .B(sel_early),
      .Y(take_in1)
  );

  for (genvar b = 0; b < WIDTH; b++) begin : g_bit
    AO22x1_ASAP7_75t_R u_cell (
        .A1(in1[b]),
        .A2(take_in1),
        .B1(in0[b]),
        .B2(take_in0),
        .Y (out[b])
    );
  end
`else
  assign out = (sel_early && sel_late) ? in1 : in0;
`endif

endmodule
