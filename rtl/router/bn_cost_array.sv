// Per-destination table

module bn_cost_array
  import bn_pkg::*;
#(
    parameter type entry_t = logic [COST_W-1:0]
) (
    input  logic   clk,
    input  logic   rst_n,
    input  entry_t init_i   [NUM_NODES],
    input  logic   write_i,
    input  node_t  index_i,
    input  entry_t data_i,
    output entry_t entries_o[NUM_NODES]
);

  // Decode the write
  logic [NUM_NODES-1:0] write;

  always_comb begin
    write = '0;
    write[index_i] = write_i;
  end

  // Hold the entries
  entry_t entry_q[NUM_NODES];

  for (genvar d = 0; d < NUM_NODES; d++) begin : g_entry
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_q[d] <= init_i[d];
      end else if (write[d]) begin
        entry_q[d] <= data_i;
      end
    end
  end

  assign entries_o = entry_q;

endmodule
