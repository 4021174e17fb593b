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

  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned GROUPS = NUM_NODES / GROUP_SIZE;

  // Decode the write
  logic [NUM_NODES-1:0] write;

  always_comb begin
    write = '0;
    write[index_i] = write_i;
  end

  // Hold the entries, clocking a group of eight only when one of them is written
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic group_clk;
    entry_t group_q[GROUP_SIZE];

    bn_clk_gate u_cg (
        .clk    (clk),
        .en     (!rst_n || (write[g*GROUP_SIZE+:GROUP_SIZE] != '0)),
        .test_en(1'b0),
        .gclk   (group_clk)
    );

    for (genvar e = 0; e < GROUP_SIZE; e++) begin : g_entry
      localparam int unsigned D = g * GROUP_SIZE + e;

      always_ff @(posedge group_clk) begin
        if (!rst_n) begin
          group_q[e] <= init_i[D];
        end else if (write[D]) begin
          group_q[e] <= data_i;
        end
      end

      assign entries_o[D] = group_q[e];
    end
  end

endmodule
