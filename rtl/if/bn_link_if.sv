// Flit link between routers and network interfaces

interface bn_link_if;
  import bn_pkg::*;

  // Sender to receiver
  logic                    valid;
  logic      [   VC_W-1:0] vc;
  flit_t                   flit;
  cost_msg_t               cost;
  logic                    wake;
  logic                    alive;

  // Receiver to sender
  logic      [NUM_VCS-1:0] credit;
  logic                    ready;

  modport tx(
      output valid,
      output vc,
      output flit,
      output cost,
      output wake,
      output alive,
      input credit,
      input ready
  );

  modport rx(
      input valid,
      input vc,
      input flit,
      input cost,
      input wake,
      input alive,
      output credit,
      output ready
  );

  modport mon(
      input valid,
      input vc,
      input flit,
      input cost,
      input wake,
      input alive,
      input credit,
      input ready
  );
endinterface
