// Tile power controller handshake

interface bn_pctl_if;
  logic off_req;
  logic off_ack;

  modport noc(output off_req, input off_ack);
  modport ctrl(input off_req, output off_ack);
endinterface
