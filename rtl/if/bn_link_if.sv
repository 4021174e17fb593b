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
  logic                    sleep;

  // Receiver to sender
  logic      [NUM_VCS-1:0] credit;
  logic                    ready;
  logic                    hold;

  modport tx(
      output valid,
      output vc,
      output flit,
      output cost,
      output wake,
      output alive,
      output sleep,
      input credit,
      input ready,
      input hold
  );

  modport rx(
      input valid,
      input vc,
      input flit,
      input cost,
      input wake,
      input alive,
      input sleep,
      output credit,
      output ready,
      output hold
  );

  modport mon(
      input valid,
      input vc,
      input flit,
      input cost,
      input wake,
      input alive,
      input sleep,
      input credit,
      input ready,
      input hold
  );
endinterface
