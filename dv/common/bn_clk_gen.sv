// Tier clock generator

module bn_clk_gen #(
    parameter int unsigned NUM = 4,
    parameter int unsigned PERIOD = 2500
) (
    output logic [NUM-1:0] clk
);

  int unsigned phase      [NUM];
  int unsigned drift_every[NUM];
  int signed   drift_step [NUM];
  int unsigned edges      [NUM];

  // Read phases and drift from plusargs
  initial begin
    for (int i = 0; i < NUM; i++) begin
      phase[i] = bn_dv_pkg::plusarg_uint($sformatf("phase%0d", i), 0) % PERIOD;
      drift_every[i] = bn_dv_pkg::plusarg_uint($sformatf("drift_every%0d", i), 0);
      drift_step[i] = 1;
      if (bn_dv_pkg::plusarg_uint($sformatf("drift_back%0d", i), 0) != 0) drift_step[i] = -1;
      edges[i] = 0;
    end
  end

  for (genvar i = 0; i < NUM; i++) begin : g_clk
    // Toggle with the phase offset; a drifting clock stretches or shortens one period now and then
    initial begin
      int unsigned low;
      clk[i] = 1'b0;
      #1;
      if (phase[i] != 0) #(phase[i]);
      forever begin
        clk[i] = 1'b1;
        edges[i]++;
        #(PERIOD / 2);
        clk[i] = 1'b0;
        low = PERIOD - PERIOD / 2;
        if (drift_every[i] != 0 && edges[i] % drift_every[i] == 0) low = low + drift_step[i];
        #(low);
      end
    end
  end

endmodule
