// Register port drivers

  // Requests handed from the tasks below to each tier's driver
  bit apb_claimed[MESH_Z];
  bit apb_go[MESH_Z];
  bit apb_req_write[MESH_Z];
  logic [11:0] apb_req_addr[MESH_Z];
  logic [31:0] apb_req_data[MESH_Z];
  logic [3:0] apb_req_strb[MESH_Z];
  logic [31:0] apb_rsp_data[MESH_Z];
  bit apb_rsp_err[MESH_Z];

  for (genvar z = 0; z < MESH_Z; z++) begin : g_apb
    bn_apb_driver u_drv (
        .clk(clk[z]),
        .psel(psel[z]),
        .penable(penable[z]),
        .pwrite(pwrite[z]),
        .paddr(paddr[z]),
        .pwdata(pwdata[z]),
        .pstrb(pstrb[z]),
        .pprot(pprot[z]),
        .prdata(prdata[z]),
        .pready(pready[z]),
        .pslverr(pslverr[z])
    );

    bn_apb_chk u_chk (
        .index_i(z),
        .clk(clk[z]),
        .pin_rst_n(dev_rst_n[z]),
        .psel(psel[z]),
        .penable(penable[z]),
        .pwrite(pwrite[z]),
        .paddr(paddr[z]),
        .pwdata(pwdata[z]),
        .pstrb(pstrb[z]),
        .pprot(pprot[z]),
        .prdata(prdata[z]),
        .pready(pready[z]),
        .pslverr(pslverr[z])
    );

    // Serve this tier's requests
    initial begin
      apb_claimed[z] = 1'b0;
      apb_go[z] = 1'b0;
      forever begin
        logic [31:0] data;
        bit err;
        wait (apb_go[z]);
        u_drv.transfer(apb_req_write[z], apb_req_addr[z], apb_req_data[z], apb_req_strb[z], data,
                     err);
        apb_rsp_data[z] = data;
        apb_rsp_err[z] = err;
        apb_go[z] = 1'b0;
      end
    end
  end

  // One transfer on a tier's register port
  task automatic apb_access(int tier, bit write, logic [11:0] addr, logic [31:0] data,
                            logic [3:0] strb, output logic [31:0] rdata, output bit err);
    while (apb_claimed[tier]) @(posedge clk[tier]);
    apb_claimed[tier] = 1'b1;
    apb_req_write[tier] = write;
    apb_req_addr[tier] = addr;
    apb_req_data[tier] = data;
    apb_req_strb[tier] = strb;
    apb_go[tier] = 1'b1;
    wait (!apb_go[tier]);
    rdata = apb_rsp_data[tier];
    err = apb_rsp_err[tier];
    apb_claimed[tier] = 1'b0;
  endtask

  task automatic apb_write(int tier, logic [11:0] addr, logic [31:0] data, output bit err);
    logic [31:0] unused;
    apb_access(tier, 1'b1, addr, data, 4'hF, unused, err);
  endtask

  task automatic apb_write_strb(int tier, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                                output bit err);
    logic [31:0] unused;
    apb_access(tier, 1'b1, addr, data, strb, unused, err);
  endtask

  task automatic apb_read(int tier, logic [11:0] addr, output logic [31:0] data, output bit err);
    apb_access(tier, 1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  // Write or read that must succeed; a PSLVERR fails the test
  task automatic apb_write_ok(int tier, logic [11:0] addr, logic [31:0] data);
    bit err;
    apb_write(tier, addr, data, err);
    if (err) fail($sformatf("tier %0d: write of %08h to %03h answered PSLVERR", tier, data, addr));
  endtask

  task automatic apb_read_ok(int tier, logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb_read(tier, addr, data, err);
    if (err) fail($sformatf("tier %0d: read of %03h answered PSLVERR", tier, addr));
  endtask

  // Poll until every tier reports ALL_HELD_IDLE
  task automatic wait_all_held_idle(int unsigned limit);
    int unsigned polls;
    polls = 0;
    forever begin
      bit all;
      all = 1'b1;
      for (int z = 0; z < int'(MESH_Z); z++) begin
        logic [31:0] status;
        apb_read_ok(z, bn_csr_map_pkg::REG_STATUS, status);
        if ((status & bn_csr_map_pkg::STATUS_ALL_HELD_IDLE_MASK) == 0) all = 1'b0;
      end
      if (all) break;
      polls++;
      if (polls > limit)
        fail($sformatf("STATUS.ALL_HELD_IDLE not set in every tier after %0d polls", limit));
    end
  endtask

  // Hold injection in every tier, wait for quiet, write MODE everywhere, release
  task automatic set_mode_all(int unsigned route, int unsigned sel);
    logic [31:0] mode;
    mode = bn_csr_map_pkg::mode_value(route, sel);
    $display("%0t: mode change to route %0d, sel %0d", $time, route, sel);
    for (int z = 0; z < int'(MESH_Z); z++) apb_write_ok(z, bn_csr_map_pkg::REG_HOLD, 32'h1);
    wait_all_held_idle(2000);
    for (int z = 0; z < int'(MESH_Z); z++) apb_write_ok(z, bn_csr_map_pkg::REG_MODE, mode);
    for (int z = 0; z < int'(MESH_Z); z++) apb_write_ok(z, bn_csr_map_pkg::REG_HOLD, 32'h0);
    $display("%0t: mode change to route %0d, sel %0d done", $time, route, sel);
  endtask
