-- Neighbor sleep, wake and power-off handshake

const
  DEPTH: 1;
  BUDGET: 1;
  CAP: 5;
  MAX_DRAIN: 2;
  MAX_OFF: 1;
  COST: false;

  -- Router ports: the other router and the tile's own NI
  NBR: 0;
  LOC: 1;

  -- Flags between a router and its own NI are read without delay
  NI_DIRECT: true;

  -- Variant switches, all false in the shipped model
  EARLY_WITHDRAW: false;
  NI_NO_HOLD: false;
  HOLD_NEEDS_CREDITS: false;
  EARLY_HOLD: false;
  HOLD_IGNORES_COST: false;
  HOLD_IGNORES_CREDIT: false;
  EARLY_UP: false;
  STALE_HOLD: false;
  KEEP_CREDITS: false;
  GATED_MISSES_DOWN: false;
  LEND_TO_SLEEPER: false;
  WAIT_ALL_LINKS: false;
  WAKE_PULSE: false;
  GATE_NEEDS_WAKE: false;

type
  RouterT: scalarset(2);
  PortT: 0..1;
  SeqT: 0..BUDGET;
  PktT: 0..BUDGET - 1;
  CreditT: 0..DEPTH;
  SlotT: 0..CAP - 1;
  CountT: 0..CAP;

  PwrT: enum { ACTIVE, GATED, DRAIN, ISOLATE, OFF_REQ, OFF, POWER_UP, RESET, BRING_UP };
  KindT: enum { M_FLIT, M_CREDIT, M_COST, M_UP, M_DOWN };

  Msg: record
    kind: KindT;
    src: RouterT;
    seq: PktT;
  end;

  Chan: record
    count: CountT;
    q: array [SlotT] of Msg;
  end;

  Flit: record
    valid: boolean;
    src: RouterT;
    seq: PktT;
    fresh: boolean;
  end;

  Router: record
    pwr: PwrT;
    sleep: boolean;
    buf: array [PortT] of Flit;
    unlent: array [PortT] of CreditT;
    -- Flits taken from the other router whose credit has not gone back
    due: CreditT;
    credit: array [PortT] of CreditT;
    cost_pending: boolean;
    resend: boolean;
    far_up: boolean;
    hold: boolean;
    sleep_seen: boolean;
    hold_seen: array [PortT] of boolean;
    wake_seen: array [PortT] of boolean;
    pctl_req: boolean;
    pctl_ack: boolean;
    drains: 0..MAX_DRAIN;
    offs: 0..MAX_OFF;
  end;

  Ni: record
    requested: boolean;
    sent: SeqT;
    received: SeqT;
    credit: CreditT;
    unlent: CreditT;
    far_up: boolean;
    hold: boolean;
    sleep_seen: boolean;
  end;

var
  router: array [RouterT] of Router;
  ni: array [RouterT] of Ni;
  -- Channels: router to router, router to its NI, NI to its router
  rr: array [RouterT] of Chan;
  rn: array [RouterT] of Chan;
  nr: array [RouterT] of Chan;

function other(r: RouterT): RouterT;
begin
  for o: RouterT do
    if o != r then
      return o;
    end;
  end;
  error "a router has no neighbor";
end;

-- Channel helpers

procedure push(var c: Chan; kind: KindT; src: RouterT; seq: SeqT);
begin
  assert c.count < CAP "channel overflow";
  c.q[c.count].kind := kind;
  if kind = M_FLIT then
    c.q[c.count].src := src;
    c.q[c.count].seq := seq;
  else
    undefine c.q[c.count].src;
    undefine c.q[c.count].seq;
  end;
  c.count := c.count + 1;
end;

procedure pop(var c: Chan);
begin
  for i: SlotT do
    if i + 1 < c.count then
      c.q[i] := c.q[i + 1];
    end;
  end;
  c.count := c.count - 1;
  undefine c.q[c.count];
end;

function room(c: Chan): boolean;
begin
  return c.count < CAP;
end;

function has_kind(c: Chan; kind: KindT): boolean;
begin
  for i: SlotT do
    if i < c.count then
      if c.q[i].kind = kind then
        return true;
      end;
    end;
  end;
  return false;
end;

function count_kind(c: Chan; kind: KindT): CountT;
var n: CountT;
begin
  n := 0;
  for i: SlotT do
    if i < c.count then
      if c.q[i].kind = kind then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function session_quiet(c: Chan): boolean;
begin
  return !has_kind(c, M_UP) & !has_kind(c, M_DOWN);
end;

-- Power state groups

function sleeping(r: RouterT): boolean;
begin
  return router[r].sleep;
end;

-- The router domain holds valid state
function powered(r: RouterT): boolean;
begin
  switch router[r].pwr
    case ACTIVE, GATED, DRAIN, ISOLATE, BRING_UP: return true;
  else
    return false;
  end;
end;

-- The router domain accepts arrivals, a gated one by self-capture
function captures(r: RouterT): boolean;
begin
  switch router[r].pwr
    case ACTIVE, GATED, DRAIN, BRING_UP: return true;
  else
    return false;
  end;
end;

function running(r: RouterT): boolean;
begin
  return router[r].pwr = ACTIVE | (router[r].pwr = BRING_UP & !WAIT_ALL_LINKS);
end;

-- Level wake toward the other router, from the lookahead pulse of a fresh head
-- or a head that waits while the output is held or down
function wake_out(r: RouterT): boolean;
begin
  if !captures(r) | !router[r].buf[LOC].valid then
    return false;
  end;
  if router[r].buf[LOC].fresh then
    return true;
  end;
  return !WAKE_PULSE & (router[r].hold | router[r].sleep_seen | !router[r].far_up);
end;

function ni_sees_sleep(r: RouterT): boolean;
begin
  return NI_DIRECT ? router[r].sleep : ni[r].sleep_seen;
end;

function sees_ni_hold(r: RouterT): boolean;
begin
  return NI_DIRECT ? ni[r].hold : router[r].hold_seen[LOC];
end;

function sees_ni_wake(r: RouterT): boolean;
begin
  return NI_DIRECT ? ni[r].requested : router[r].wake_seen[LOC];
end;

function any_wake(r: RouterT): boolean;
begin
  return router[r].wake_seen[NBR] | sees_ni_wake(r);
end;

-- Idle as bn_pwr reads it, including the NI's credits toward the router
function idle(r: RouterT): boolean;
begin
  return !router[r].buf[LOC].valid & !router[r].buf[NBR].valid
         & !router[r].cost_pending
         & (router[r].credit[NBR] = DEPTH | !router[r].far_up)
         & router[r].credit[LOC] = DEPTH
         & (router[r].unlent[NBR] = 0 | !router[r].far_up)
         & router[r].unlent[LOC] = 0
         & !(router[r].resend & router[r].far_up & !router[r].hold & !router[r].sleep_seen)
         & (ni[r].credit = DEPTH | !ni[r].far_up);
end;

-- Nothing in flight toward the other router: no flit, cost entry or credit
function drained(r: RouterT): boolean;
begin
  if HOLD_NEEDS_CREDITS then
    return !captures(r)
           | ((router[r].credit[NBR] = DEPTH | !router[r].far_up) & !has_kind(rr[r], M_COST));
  end;
  return (EARLY_HOLD | !has_kind(rr[r], M_FLIT))
         & (HOLD_IGNORES_COST | !has_kind(rr[r], M_COST))
         & (HOLD_IGNORES_CREDIT | !has_kind(rr[r], M_CREDIT));
end;

function ni_drained(r: RouterT): boolean;
begin
  if HOLD_NEEDS_CREDITS then
    return ni[r].credit = DEPTH | !ni[r].far_up;
  end;
  return (EARLY_HOLD | !has_kind(nr[r], M_FLIT))
         & (HOLD_IGNORES_CREDIT | !has_kind(nr[r], M_CREDIT));
end;

procedure undefine_domain(r: RouterT);
begin
  undefine router[r].buf;
  undefine router[r].unlent;
  undefine router[r].due;
  undefine router[r].credit;
  undefine router[r].cost_pending;
  undefine router[r].resend;
end;

procedure reset_domain(r: RouterT);
begin
  for p: PortT do
    undefine router[r].buf[p];
    router[r].buf[p].valid := false;
    router[r].unlent[p] := DEPTH;
  end;
  router[r].due := 0;
  router[r].credit[NBR] := 0;
  router[r].credit[LOC] := DEPTH;
  router[r].cost_pending := false;
  router[r].resend := COST;
end;

-- Count the credit loop of one link direction
function loop_sum(sender_credit: CreditT; data: Chan; held: boolean; back: Chan;
                  unlent: CreditT): 0..4 * CAP;
begin
  return sender_credit + count_kind(data, M_FLIT) + (held ? 1 : 0)
         + count_kind(back, M_CREDIT) + unlent;
end;

startstate
begin
  for r: RouterT do
    router[r].pwr := ACTIVE;
    router[r].sleep := false;
    for p: PortT do
      undefine router[r].buf[p];
      router[r].buf[p].valid := false;
      router[r].unlent[p] := 0;
      router[r].credit[p] := DEPTH;
      router[r].hold_seen[p] := false;
      router[r].wake_seen[p] := false;
    end;
    router[r].due := 0;
    router[r].cost_pending := false;
    router[r].resend := false;
    router[r].far_up := true;
    router[r].hold := false;
    router[r].sleep_seen := false;
    router[r].pctl_req := false;
    router[r].pctl_ack := false;
    router[r].drains := 0;
    router[r].offs := 0;

    ni[r].requested := false;
    ni[r].sent := 0;
    ni[r].received := 0;
    ni[r].credit := DEPTH;
    ni[r].unlent := 0;
    ni[r].far_up := true;
    ni[r].hold := false;
    ni[r].sleep_seen := false;

    undefine rr[r];
    rr[r].count := 0;
    undefine rn[r];
    rn[r].count := 0;
    undefine nr[r];
    nr[r].count := 0;
  end;
end;

ruleset r: RouterT do

  -- Flags cross with any delay, and a later value may replace one not yet seen

  rule "sleep reaches the other router"
    router[r].sleep_seen != sleeping(other(r))
  ==>
  begin
    router[r].sleep_seen := sleeping(other(r));
  end;

  rule "sleep reaches the NI"
    !NI_DIRECT & ni[r].sleep_seen != sleeping(r)
  ==>
  begin
    ni[r].sleep_seen := sleeping(r);
  end;

  rule "hold reaches the other router"
    router[r].hold_seen[NBR] != router[other(r)].hold
  ==>
  begin
    router[r].hold_seen[NBR] := router[other(r)].hold;
  end;

  rule "NI hold reaches the router"
    !NI_DIRECT & router[r].hold_seen[LOC] != ni[r].hold
  ==>
  begin
    router[r].hold_seen[LOC] := ni[r].hold;
  end;

  rule "wake reaches the other router"
    router[r].wake_seen[NBR] != wake_out(other(r))
  ==>
  begin
    router[r].wake_seen[NBR] := wake_out(other(r));
  end;

  rule "NI wake reaches the router"
    !NI_DIRECT & router[r].wake_seen[LOC] != ni[r].requested
  ==>
  begin
    router[r].wake_seen[LOC] := ni[r].requested;
  end;

  rule "lookahead pulse ends"
    captures(r) & router[r].buf[LOC].valid & router[r].buf[LOC].fresh
  ==>
  begin
    router[r].buf[LOC].fresh := false;
  end;

  -- Acknowledge a neighbor's sleep and release it

  rule "raise hold"
    !router[r].hold & router[r].sleep_seen & drained(r)
  ==>
  begin
    router[r].hold := true;
    if powered(r) then
      router[r].resend := false;
    end;
  end;

  rule "lower hold"
    router[r].hold & !router[r].sleep_seen
  ==>
  begin
    router[r].hold := false;
    if powered(r) then
      router[r].resend := COST;
    end;
  end;

  rule "NI raises hold"
    !NI_NO_HOLD & !ni[r].hold & ni_sees_sleep(r) & ni_drained(r)
  ==>
  begin
    ni[r].hold := true;
  end;

  rule "NI lowers hold"
    ni[r].hold & !ni_sees_sleep(r)
  ==>
  begin
    ni[r].hold := false;
  end;

  -- Power sequence

  rule "gate the clock"
    router[r].pwr = ACTIVE & idle(r) & !any_wake(r)
  ==>
  begin
    router[r].pwr := GATED;
  end;

  rule "ungate on wake or work"
    router[r].pwr = GATED & (any_wake(r) | !idle(r))
  ==>
  begin
    router[r].pwr := ACTIVE;
  end;

  rule "start drain"
    router[r].pwr = GATED & router[r].drains < MAX_DRAIN & !router[r].sleep & idle(r)
    & !any_wake(r)
    & (STALE_HOLD | (!router[r].hold_seen[NBR] & !sees_ni_hold(r)))
  ==>
  begin
    router[r].pwr := DRAIN;
    router[r].sleep := true;
    router[r].drains := router[r].drains + 1;
  end;

  -- A request is withdrawn only once every neighbor has answered it, so that
  -- no answer to it is still on its way when the next request is raised
  rule "withdraw sleep"
    router[r].sleep
    & (router[r].pwr = ACTIVE | router[r].pwr = GATED | router[r].pwr = BRING_UP)
    & (EARLY_WITHDRAW | (router[r].hold_seen[NBR] & (NI_NO_HOLD | sees_ni_hold(r))))
  ==>
  begin
    router[r].sleep := false;
  end;

  rule "abort drain"
    router[r].pwr = DRAIN & (any_wake(r) | !idle(r))
  ==>
  begin
    router[r].pwr := ACTIVE;
  end;

  rule "commit"
    router[r].pwr = DRAIN & router[r].offs < MAX_OFF & idle(r) & !any_wake(r)
    & router[r].hold_seen[NBR] & (NI_NO_HOLD ? !ni[r].requested : sees_ni_hold(r))
  ==>
  begin
    router[r].pwr := ISOLATE;
    router[r].offs := router[r].offs + 1;
  end;

  rule "abort isolate"
    router[r].pwr = ISOLATE & any_wake(r)
  ==>
  begin
    router[r].pwr := ACTIVE;
  end;

  rule "request power off"
    router[r].pwr = ISOLATE & !any_wake(r) & room(rr[r]) & room(rn[r])
  ==>
  begin
    router[r].pwr := OFF_REQ;
    router[r].pctl_req := true;
    push(rr[r], M_DOWN, r, 0);
    push(rn[r], M_DOWN, r, 0);
  end;

  rule "wake from off"
    router[r].pwr = OFF & any_wake(r)
  ==>
  begin
    router[r].pwr := POWER_UP;
    router[r].pctl_req := false;
  end;

  -- Start a new session only once the far ends have seen the old one end
  rule "release the domain reset"
    router[r].pwr = RESET & room(rr[r]) & room(rn[r])
    & (EARLY_UP | (!has_kind(rr[r], M_DOWN) & !has_kind(rn[r], M_DOWN)))
  ==>
  begin
    router[r].pwr := BRING_UP;
    reset_domain(r);
    push(rr[r], M_UP, r, 0);
    push(rn[r], M_UP, r, 0);
  end;

  rule "links to awake neighbors are up"
    router[r].pwr = BRING_UP & !router[r].sleep
    & (router[r].far_up | (!WAIT_ALL_LINKS & router[r].sleep_seen))
  ==>
  begin
    router[r].pwr := ACTIVE;
  end;

  -- Tile power controller

  rule "controller removes power"
    router[r].pctl_req & !router[r].pctl_ack
  ==>
  begin
    assert router[r].pwr = OFF_REQ "power removed from a router that is not isolated";
    router[r].pctl_ack := true;
    router[r].pwr := OFF;
    undefine_domain(r);
  end;

  rule "controller restores power"
    !router[r].pctl_req & router[r].pctl_ack & router[r].pwr = POWER_UP
  ==>
  begin
    router[r].pctl_ack := false;
    router[r].pwr := RESET;
  end;

  -- Router pipeline

  rule "route a flit to the other router"
    running(r) & router[r].buf[LOC].valid & router[r].credit[NBR] > 0
    & router[r].far_up & !router[r].hold & !router[r].sleep_seen & room(rr[r])
  ==>
  begin
    push(rr[r], M_FLIT, router[r].buf[LOC].src, router[r].buf[LOC].seq);
    router[r].credit[NBR] := router[r].credit[NBR] - 1;
    undefine router[r].buf[LOC];
    router[r].buf[LOC].valid := false;
    router[r].unlent[LOC] := router[r].unlent[LOC] + 1;
  end;

  -- The NI sinks every flit at once, so its ejection credits are left out
  rule "route a flit to the NI"
    running(r) & router[r].buf[NBR].valid
  ==>
  begin
    if router[r].buf[NBR].src = r | router[r].buf[NBR].seq != ni[r].received then
      error "flit lost, repeated or out of order";
    end;
    ni[r].received := ni[r].received + 1;
    undefine router[r].buf[NBR];
    router[r].buf[NBR].valid := false;
    router[r].unlent[NBR] := router[r].unlent[NBR] + 1;
  end;

  -- A router that asks to sleep gets back only the credits of flits it sent
  rule "lend a slot to the other router"
    running(r) & router[r].unlent[NBR] > 0 & router[r].far_up
    & (LEND_TO_SLEEPER | !router[r].sleep_seen | router[r].due > 0) & room(rr[r])
  ==>
  begin
    push(rr[r], M_CREDIT, r, 0);
    router[r].unlent[NBR] := router[r].unlent[NBR] - 1;
    if router[r].due > 0 then
      router[r].due := router[r].due - 1;
    end;
  end;

  rule "lend a slot to the NI"
    running(r) & router[r].unlent[LOC] > 0 & room(rn[r])
  ==>
  begin
    push(rn[r], M_CREDIT, r, 0);
    router[r].unlent[LOC] := router[r].unlent[LOC] - 1;
  end;

  rule "send the cost table"
    running(r) & router[r].resend & router[r].far_up & !router[r].hold
    & !router[r].sleep_seen & room(rr[r]) & !has_kind(rr[r], M_COST)
  ==>
  begin
    push(rr[r], M_COST, r, 0);
    router[r].resend := false;
  end;

  rule "apply a cost entry"
    running(r) & router[r].cost_pending
  ==>
  begin
    router[r].cost_pending := false;
  end;

  -- Arrivals at the router, from the other router (port 0) or the NI (port 1)

  ruleset p: PortT do
    rule "arrival at the router"
      (p = NBR ? rr[other(r)].count > 0 : nr[r].count > 0)
    ==>
    var m: Msg;
    begin
      if p = NBR then
        m := rr[other(r)].q[0];
        pop(rr[other(r)]);
      else
        m := nr[r].q[0];
        pop(nr[r]);
      end;

      switch m.kind
        case M_FLIT:
          if !captures(r) then
            error "flit sent into a router that is isolated, off or waking";
          end;
          if GATE_NEEDS_WAKE & router[r].pwr = GATED & !any_wake(r) then
            error "flit lost in a clock-gated router";
          end;
          if router[r].buf[p].valid | router[r].unlent[p] = DEPTH then
            error "flit arrived without a credit";
          end;
          router[r].buf[p].valid := true;
          router[r].buf[p].src := m.src;
          router[r].buf[p].seq := m.seq;
          if p = NBR then
            router[r].due := router[r].due + 1;
          end;
          router[r].buf[p].fresh := WAKE_PULSE & p = LOC;

        case M_CREDIT:
          if !captures(r) then
            error "credit sent into a router that is isolated, off or waking";
          end;
          if router[r].credit[p] = DEPTH then
            error "credit count exceeds depth";
          end;
          router[r].credit[p] := router[r].credit[p] + 1;

        case M_COST:
          if !captures(r) then
            error "cost entry sent into a router that is isolated, off or waking";
          end;
          router[r].cost_pending := true;

        case M_UP:
          router[r].far_up := true;
          if powered(r) then
            router[r].resend := COST;
          end;

        case M_DOWN:
          router[r].far_up := false;
          if powered(r)
             & !KEEP_CREDITS
             & !(GATED_MISSES_DOWN & (router[r].pwr = GATED | router[r].pwr = DRAIN)) then
            if router[r].buf[NBR].valid then
              error "link went down with a flit still buffered";
            end;
            -- A router reset since the far end went down has nothing to clear
            if router[r].credit[NBR] != DEPTH
               & !(router[r].credit[NBR] = 0 & router[r].unlent[NBR] = DEPTH) then
              error "credits not home when the link went down";
            end;
            router[r].credit[NBR] := 0;
            router[r].unlent[NBR] := DEPTH;
            router[r].due := 0;
          end;
      end;

      -- Self-capture ungates a gated router; a draining one aborts
      if (m.kind = M_FLIT | m.kind = M_CREDIT | m.kind = M_COST)
         & (router[r].pwr = GATED | router[r].pwr = DRAIN) then
        router[r].pwr := ACTIVE;
      end;
    end;
  end;

  -- Network interface of the tile

  rule "AXI request appears"
    !ni[r].requested & ni[r].sent < BUDGET
  ==>
  begin
    ni[r].requested := true;
  end;

  rule "NI injects"
    ni[r].requested & ni[r].credit > 0 & ni[r].far_up
    & (NI_NO_HOLD | (!ni[r].hold & !ni_sees_sleep(r))) & room(nr[r])
  ==>
  begin
    push(nr[r], M_FLIT, r, ni[r].sent);
    ni[r].sent := ni[r].sent + 1;
    ni[r].requested := false;
    ni[r].credit := ni[r].credit - 1;
  end;

  rule "arrival at the NI"
    rn[r].count > 0
  ==>
  var m: Msg;
  begin
    m := rn[r].q[0];
    pop(rn[r]);
    switch m.kind
      case M_FLIT:
        error "flit sent to an NI on the modeled channel";

      case M_CREDIT:
        if ni[r].credit = DEPTH then
          error "credit count exceeds depth";
        end;
        ni[r].credit := ni[r].credit + 1;

      case M_COST:
        error "cost entry sent to an NI";

      case M_UP:
        ni[r].far_up := true;

      case M_DOWN:
        ni[r].far_up := false;
        if !KEEP_CREDITS then
          if ni[r].credit != DEPTH then
            error "credits not home when the link went down";
          end;
          ni[r].credit := 0;
        end;
    end;
  end;

end;

-- Credits conserved on every link whose two ends are up and agree on it

invariant "credits conserved on every link that is up"
  forall r: RouterT do
    ((powered(r) & powered(other(r)) & router[r].far_up & router[other(r)].far_up
      & session_quiet(rr[r]) & session_quiet(rr[other(r)]))
     -> loop_sum(router[r].credit[NBR], rr[r], router[other(r)].buf[NBR].valid,
                 rr[other(r)], router[other(r)].unlent[NBR]) = DEPTH)
    & ((powered(r) & ni[r].far_up & session_quiet(rn[r]))
       -> loop_sum(ni[r].credit, nr[r], router[r].buf[LOC].valid, rn[r],
                   router[r].unlent[LOC]) = DEPTH)
  end;

invariant "power is removed only after the off request"
  forall r: RouterT do
    router[r].pctl_ack -> (router[r].pwr = OFF_REQ | router[r].pwr = OFF
                           | router[r].pwr = POWER_UP)
  end;

cover "a wake aborts an isolated router"
  exists r: RouterT do router[r].pwr = ISOLATE & sees_ni_wake(r) end;

cover "a neighbor wakes while the router is isolated"
  exists r: RouterT do router[r].pwr = ISOLATE & router[r].wake_seen[NBR] end;

cover "both routers are off"
  forall r: RouterT do router[r].pwr = OFF end;

cover "a router wakes next to an off neighbor"
  exists r: RouterT do router[r].pwr = BRING_UP & router[other(r)].pwr = OFF end;

cover "a wake waits for the power controller"
  exists r: RouterT do router[r].pwr = OFF_REQ & any_wake(r) end;

liveness "all traffic is delivered"
  forall r: RouterT do ni[r].sent = BUDGET & ni[r].received = BUDGET end;

liveness "every waking router becomes active"
  forall r: RouterT do
    router[r].pwr != POWER_UP & router[r].pwr != RESET & router[r].pwr != BRING_UP
  end;
