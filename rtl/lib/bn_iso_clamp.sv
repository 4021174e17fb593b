// Isolation clamp

module bn_iso_clamp #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] CLAMP_VALUE = '0
) (
    input  logic             iso_en,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  assign q = iso_en ? CLAMP_VALUE : d;

endmodule
