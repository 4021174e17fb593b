// Isolation clamp

module bn_iso_clamp #(
    parameter  int unsigned             WIDTH       = 1,
    parameter  logic        [WIDTH-1:0] CLAMP_VALUE = '0,
    parameter  int unsigned             ENABLES     = 1,
    localparam int unsigned             SLICE_W     = (WIDTH + ENABLES - 1) / ENABLES
) (
    input  logic [ENABLES-1:0] iso_en,
    input  logic [  WIDTH-1:0] d,
    output logic [  WIDTH-1:0] q
);

  // Check that every enable has bits
  if (SLICE_W * (ENABLES - 1) >= WIDTH) begin : g_bad_enables
    $error("bn_iso_clamp: %0d enables leave some without bits of %0d", ENABLES, WIDTH);
  end

  // Clamp each slice under its own enable
  for (genvar b = 0; b < WIDTH; b++) begin : g_bit
    assign q[b] = iso_en[b/SLICE_W] ? CLAMP_VALUE[b] : d[b];
  end

endmodule
