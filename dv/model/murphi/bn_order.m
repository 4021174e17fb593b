-- End-to-end ordering and recovery

const
  NUM_INIT: 2;
  NUM_TGT: 2;
  NUM_ID: 1;
  NUM_SLOT: 2;
  BUDGET: 2;
  BUDGET_LAST: 1;
  NUM_EPOCH: 1;
  MAX_RESETS: 1;
  POOL_SIZE: 8;
  CTX_DEPTH: 2;

  -- Variant switches, all false in the shipped model
  EARLY_SLVERR: false;
  LOCAL_RECOVERY: false;
  KEEP_SLICE: false;

type
  InitT: 0..NUM_INIT - 1;
  TgtT: 0..NUM_TGT - 1;
  TierT: 0..1;
  IdT: 0..NUM_ID - 1;
  SlotT: 0..NUM_SLOT - 1;
  TxnT: 0..BUDGET - 1;
  EpochT: 0..NUM_EPOCH - 1;
  GenT: 0..MAX_RESETS;
  PoolT: 0..POOL_SIZE - 1;
  CtxT: 0..CTX_DEPTH - 1;

  KindT: enum { K_RD, K_WR };
  MsgT: enum { M_RD_REQ, M_WR_REQ, M_RD_RSP, M_WR_RSP };
  RespT: enum { R_OKAY, R_SLVERR, R_DECERR };
  SlotStateT: enum { S_FREE, S_HELD, S_OUT, S_ABORTED, S_READY };
  TxnStateT: enum { T_IDLE, T_OPEN, T_DONE, T_DROPPED };
  TierStateT: enum { TIER_RUN, TIER_RESET, TIER_RECOVER };

  Msg: record
    valid: boolean;
    kind: MsgT;
    init: InitT;
    tgt: TgtT;
    tag: SlotT;
    epoch: EpochT;
    resp: RespT;
    poison: boolean;
    txn: TxnT;
    gen: GenT;
  end;

  Slot: record
    state: SlotStateT;
    kind: KindT;
    id: IdT;
    mapped: boolean;
    tgt: TgtT;
    txn: TxnT;
    epoch: EpochT;
    resp: RespT;
  end;

  Txn: record
    state: TxnStateT;
    kind: KindT;
    id: IdT;
    resp: RespT;
    aborted: boolean;
  end;

  Ghost: record
    valid: boolean;
    init: InitT;
    txn: TxnT;
  end;

var
  tier: array [TierT] of TierStateT;
  pending: array [TierT] of boolean;
  left_event: array [TierT] of boolean;
  recovered: array [TierT] of boolean;
  epoch: array [InitT] of EpochT;
  slot: array [InitT] of array [SlotT] of Slot;
  txn: array [InitT] of array [TxnT] of Txn;
  issued: array [InitT] of 0..BUDGET;
  req0: array [InitT] of array [TgtT] of array [SlotT] of Msg;
  pool: array [PoolT] of Msg;
  ctx: array [TgtT] of array [CtxT] of Msg;
  slice: array [TgtT] of array [CtxT] of Ghost;
  gen: GenT;
  resets: 0..MAX_RESETS;
  fresh_injected: boolean;

function kind_code(k: MsgT): 0..3;
begin
  switch k
    case M_RD_REQ: return 0;
    case M_WR_REQ: return 1;
    case M_RD_RSP: return 2;
  else
    return 3;
  end;
end;

function resp_code(r: RespT): 0..2;
begin
  switch r
    case R_OKAY: return 0;
    case R_SLVERR: return 1;
  else
    return 2;
  end;
end;

-- Sort the pool so that one multiset of messages is one state
function msg_key(m: Msg): 0..100000000;
begin
  if !m.valid then
    return 100000000;
  end;
  return ((((((((kind_code(m.kind) * 2 + m.init) * 2 + m.tgt) * NUM_SLOT + m.tag)
         * NUM_EPOCH + m.epoch) * 3 + resp_code(m.resp)) * 2 + (m.poison ? 1 : 0))
         * BUDGET + m.txn) * (MAX_RESETS + 1) + m.gen);
end;

procedure pool_sort();
var tmp: Msg;
begin
  for a: PoolT do
    for b: PoolT do
      if b < POOL_SIZE - 1 then
        if msg_key(pool[b]) > msg_key(pool[b + 1]) then
          tmp := pool[b];
          pool[b] := pool[b + 1];
          pool[b + 1] := tmp;
        end;
      end;
    end;
  end;
end;

procedure pool_add(m: Msg);
var placed: boolean;
begin
  placed := false;
  for p: PoolT do
    if !placed & !pool[p].valid then
      pool[p] := m;
      placed := true;
    end;
  end;
  assert placed "network pool overflow";
  pool_sort();
end;

procedure pool_remove(p: PoolT);
begin
  undefine pool[p];
  pool[p].valid := false;
  pool_sort();
end;

function budget(i: InitT): 0..BUDGET;
begin
  return (i = NUM_INIT - 1) ? BUDGET_LAST : BUDGET;
end;

-- Place initiator i and target t in tier i and tier t
function tier_of_init(i: InitT): TierT;
begin
  return i;
end;

function tier_of_tgt(t: TgtT): TierT;
begin
  return t;
end;

function network_empty(): boolean;
begin
  for p: PoolT do
    if pool[p].valid then
      return false;
    end;
  end;
  for i: InitT do
    for t: TgtT do
      if req0[i][t][0].valid then
        return false;
      end;
    end;
  end;
  for t: TgtT do
    if ctx[t][0].valid then
      return false;
    end;
  end;
  return true;
end;

-- Check that no live slot of the same ID and direction is older
function oldest_of_id(i: InitT; s: SlotT): boolean;
begin
  for o: SlotT do
    if o != s & slot[i][o].state != S_FREE & slot[i][o].id = slot[i][s].id
       & slot[i][o].kind = slot[i][s].kind & slot[i][o].txn < slot[i][s].txn then
      return false;
    end;
  end;
  return true;
end;

function slot_free(i: InitT): boolean;
begin
  for s: SlotT do
    if slot[i][s].state = S_FREE then
      return true;
    end;
  end;
  return false;
end;

-- Undefine the fields of a free slot or an empty entry so they never split states
procedure clear_slot(i: InitT; s: SlotT);
begin
  undefine slot[i][s];
  slot[i][s].state := S_FREE;
end;

procedure clear_msg(var m: Msg);
begin
  undefine m;
  m.valid := false;
end;

-- Abort every injected transaction and advance the epoch
procedure enter_recover(x: TierT);
begin
  tier[x] := TIER_RECOVER;
  for i: InitT do
    if tier_of_init(i) = x then
      epoch[i] := (epoch[i] + 1) % NUM_EPOCH;
      for s: SlotT do
        if slot[i][s].state = S_OUT then
          if EARLY_SLVERR then
            slot[i][s].state := S_READY;
            slot[i][s].resp := R_SLVERR;
          else
            slot[i][s].state := S_ABORTED;
          end;
          txn[i][slot[i][s].txn].aborted := true;
        end;
      end;
    end;
  end;
end;

-- Answer aborted transactions and resume injection
procedure leave_recover(x: TierT);
begin
  tier[x] := TIER_RUN;
  left_event[x] := false;
  recovered[x] := true;
  for i: InitT do
    if tier_of_init(i) = x then
      for s: SlotT do
        if slot[i][s].state = S_ABORTED then
          slot[i][s].state := S_READY;
          slot[i][s].resp := R_SLVERR;
        end;
      end;
    end;
  end;
end;

function touches(m: Msg; x: TierT): boolean;
begin
  return tier_of_init(m.init) = x | tier_of_tgt(m.tgt) = x;
end;

function sent_from(m: Msg; x: TierT): boolean;
begin
  if m.kind = M_RD_REQ | m.kind = M_WR_REQ then
    return tier_of_init(m.init) = x;
  end;
  return tier_of_tgt(m.tgt) = x;
end;

-- Perform a write at the slice and check it against the answers already given
procedure perform_write(t: TgtT; m: Msg);
begin
  if txn[m.init][m.txn].state = T_DONE then
    error "write performed after its response";
  end;
  if m.gen != gen & fresh_injected then
    error "write from before a reset performed after traffic issued after recovery";
  end;
end;

startstate
begin
  for x: TierT do
    tier[x] := TIER_RUN;
    pending[x] := false;
    left_event[x] := false;
    recovered[x] := false;
  end;
  for i: InitT do
    epoch[i] := 0;
    issued[i] := 0;
    for s: SlotT do
      clear_slot(i, s);
    end;
    for k: TxnT do
      undefine txn[i][k];
      txn[i][k].state := T_IDLE;
    end;
    for t: TgtT do
      for q: SlotT do
        clear_msg(req0[i][t][q]);
      end;
    end;
  end;
  for p: PoolT do
    clear_msg(pool[p]);
  end;
  for t: TgtT do
    for c: CtxT do
      clear_msg(ctx[t][c]);
      undefine slice[t][c];
      slice[t][c].valid := false;
    end;
  end;
  gen := 0;
  resets := 0;
  fresh_injected := false;
end;

-- Accept a request from the initiator into a free slot
ruleset i: InitT; kind: KindT; id: IdT; mapped: boolean; t: TgtT do
  rule "accept"
    issued[i] < budget(i) & tier[tier_of_init(i)] != TIER_RESET & slot_free(i)
    & (mapped | t = 0)
  ==>
  var s: SlotT;
  var found: boolean;
  begin
    found := false;
    for o: SlotT do
      if !found & slot[i][o].state = S_FREE then
        s := o;
        found := true;
      end;
    end;
    slot[i][s].kind := kind;
    slot[i][s].id := id;
    slot[i][s].mapped := mapped;
    slot[i][s].txn := issued[i];
    if mapped then
      slot[i][s].state := S_HELD;
      slot[i][s].tgt := t;
    else
      slot[i][s].state := S_READY;
      slot[i][s].resp := R_DECERR;
    end;
    txn[i][issued[i]].state := T_OPEN;
    txn[i][issued[i]].kind := kind;
    txn[i][issued[i]].id := id;
    txn[i][issued[i]].aborted := false;
    issued[i] := issued[i] + 1;
  end;
end;

-- Inject a held request; writes leave in acceptance order
ruleset i: InitT; s: SlotT do
  rule "inject"
    slot[i][s].state = S_HELD & tier[tier_of_init(i)] = TIER_RUN
    & forall o: SlotT do
        !(slot[i][o].state = S_HELD & slot[i][s].kind = K_WR & slot[i][o].kind = K_WR
          & slot[i][o].txn < slot[i][s].txn)
      end
  ==>
  var m: Msg;
  var placed: boolean;
  begin
    m.valid := true;
    m.init := i;
    m.tgt := slot[i][s].tgt;
    m.tag := s;
    m.epoch := epoch[i];
    m.resp := R_OKAY;
    m.poison := false;
    m.txn := slot[i][s].txn;
    m.gen := gen;
    slot[i][s].state := S_OUT;
    slot[i][s].epoch := epoch[i];
    if recovered[tier_of_init(i)] then
      fresh_injected := true;
    end;
    if slot[i][s].kind = K_WR then
      m.kind := M_WR_REQ;
      placed := false;
      for q: SlotT do
        if !placed & !req0[i][m.tgt][q].valid then
          req0[i][m.tgt][q] := m;
          placed := true;
        end;
      end;
      assert placed "REQ0 path overflow";
    else
      m.kind := M_RD_REQ;
      pool_add(m);
    end;
  end;
end;

-- Take a write into the target from the head of a REQ0 path
ruleset i: InitT; t: TgtT do
  rule "target takes write"
    req0[i][t][0].valid & tier[tier_of_tgt(t)] != TIER_RESET & !ctx[t][CTX_DEPTH - 1].valid
  ==>
  var m: Msg;
  var c: CtxT;
  begin
    m := req0[i][t][0];
    for q: SlotT do
      if q < NUM_SLOT - 1 then
        req0[i][t][q] := req0[i][t][q + 1];
      end;
    end;
    clear_msg(req0[i][t][NUM_SLOT - 1]);
    perform_write(t, m);
    c := 0;
    while ctx[t][c].valid do
      c := c + 1;
    end;
    ctx[t][c] := m;
    slice[t][c].valid := true;
    slice[t][c].init := m.init;
    slice[t][c].txn := m.txn;
  end;
end;

-- Take a read into the target from the adaptive pool
ruleset p: PoolT do
  rule "target takes read"
    pool[p].valid & pool[p].kind = M_RD_REQ & tier[tier_of_tgt(pool[p].tgt)] != TIER_RESET
    & !ctx[pool[p].tgt][CTX_DEPTH - 1].valid
  ==>
  var m: Msg;
  var c: CtxT;
  begin
    m := pool[p];
    pool_remove(p);
    c := 0;
    while ctx[m.tgt][c].valid do
      c := c + 1;
    end;
    ctx[m.tgt][c] := m;
    slice[m.tgt][c].valid := true;
    slice[m.tgt][c].init := m.init;
    slice[m.tgt][c].txn := m.txn;
  end;
end;

-- Answer from the slice in order and pair the answer with its context
ruleset t: TgtT do
  rule "target responds"
    slice[t][0].valid & tier[tier_of_tgt(t)] != TIER_RESET
  ==>
  var m: Msg;
  begin
    if !ctx[t][0].valid then
      error "slice answer with no request context";
    end;
    if slice[t][0].init != ctx[t][0].init | slice[t][0].txn != ctx[t][0].txn then
      error "slice answer paired with another request";
    end;
    m := ctx[t][0];
    if m.kind = M_WR_REQ then
      m.kind := M_WR_RSP;
    else
      m.kind := M_RD_RSP;
    end;
    m.resp := m.poison ? R_SLVERR : R_OKAY;
    m.poison := false;
    pool_add(m);
    for c: CtxT do
      if c < CTX_DEPTH - 1 then
        ctx[t][c] := ctx[t][c + 1];
        slice[t][c] := slice[t][c + 1];
      end;
    end;
    clear_msg(ctx[t][CTX_DEPTH - 1]);
    undefine slice[t][CTX_DEPTH - 1];
    slice[t][CTX_DEPTH - 1].valid := false;
  end;
end;

-- Take a response at the initiator, stale on another epoch or an idle slot
ruleset p: PoolT do
  rule "initiator takes response"
    pool[p].valid & (pool[p].kind = M_RD_RSP | pool[p].kind = M_WR_RSP)
    & tier[tier_of_init(pool[p].init)] != TIER_RESET
  ==>
  var m: Msg;
  begin
    m := pool[p];
    pool_remove(p);
    if m.poison & m.kind = M_WR_RSP then
      error "poisoned write response";
    end;
    if slot[m.init][m.tag].state = S_OUT & slot[m.init][m.tag].epoch = m.epoch
       & epoch[m.init] = m.epoch then
      if slot[m.init][m.tag].txn != m.txn
         | (m.kind = M_WR_RSP) != (slot[m.init][m.tag].kind = K_WR) then
        error "response paired with another transaction";
      end;
      slot[m.init][m.tag].state := S_READY;
      slot[m.init][m.tag].resp := m.poison ? R_SLVERR : m.resp;
    else
      if txn[m.init][m.txn].state = T_OPEN & !txn[m.init][m.txn].aborted then
        error "live response discarded";
      end;
    end;
  end;
end;

-- Release the oldest ready slot of an ID to the initiator
ruleset i: InitT; s: SlotT do
  rule "release"
    slot[i][s].state = S_READY & oldest_of_id(i, s) & tier[tier_of_init(i)] != TIER_RESET
  ==>
  begin
    for k: TxnT do
      if txn[i][k].state = T_OPEN & txn[i][k].id = slot[i][s].id
         & txn[i][k].kind = slot[i][s].kind & k < slot[i][s].txn then
        error "response out of ID order";
      end;
    end;
    if txn[i][slot[i][s].txn].state != T_OPEN then
      error "response for a transaction that is not open";
    end;
    txn[i][slot[i][s].txn].state := T_DONE;
    txn[i][slot[i][s].txn].resp := slot[i][s].resp;
    clear_slot(i, s);
  end;
end;

-- Reset one tier by rst_n alone or by por_n
ruleset x: TierT; por: boolean do
  rule "reset"
    resets < MAX_RESETS & tier[x] != TIER_RESET
  ==>
  begin
    resets := resets + 1;
    gen := gen + 1;
    fresh_injected := false;
    tier[x] := TIER_RESET;
    for y: TierT do
      pending[y] := y != x & tier[y] != TIER_RESET;
      left_event[y] := false;
      recovered[y] := false;
    end;
    for i: InitT do
      if tier_of_init(i) = x then
        if por then
          epoch[i] := 0;
        end;
        for s: SlotT do
          clear_slot(i, s);
        end;
        for k: TxnT do
          if txn[i][k].state = T_OPEN then
            txn[i][k].state := T_DROPPED;
          end;
        end;
      end;
    end;
    for t: TgtT do
      if tier_of_tgt(t) = x then
        for c: CtxT do
          clear_msg(ctx[t][c]);
          if !KEEP_SLICE then
            undefine slice[t][c];
            slice[t][c].valid := false;
          end;
        end;
      end;
    end;
  end;
end;

-- Lose a message inside the reset tier
ruleset x: TierT; p: PoolT do
  rule "lose message"
    tier[x] = TIER_RESET & pool[p].valid & touches(pool[p], x)
  ==>
  begin
    pool_remove(p);
  end;
end;

ruleset x: TierT; i: InitT; t: TgtT do
  rule "lose write"
    tier[x] = TIER_RESET & req0[i][t][0].valid & (tier_of_init(i) = x | tier_of_tgt(t) = x)
  ==>
  begin
    for q: SlotT do
      if q < NUM_SLOT - 1 then
        req0[i][t][q] := req0[i][t][q + 1];
      end;
    end;
    clear_msg(req0[i][t][NUM_SLOT - 1]);
  end;
end;

-- Close a packet cut at the bond with a poisoned tail
ruleset x: TierT; p: PoolT do
  rule "poison response"
    tier[x] = TIER_RESET & pool[p].valid & pool[p].kind = M_RD_RSP & !pool[p].poison
    & sent_from(pool[p], x) & !(tier_of_init(pool[p].init) = x)
  ==>
  var m: Msg;
  begin
    m := pool[p];
    pool_remove(p);
    m.poison := true;
    pool_add(m);
  end;
end;

ruleset x: TierT; i: InitT; t: TgtT do
  rule "poison write"
    tier[x] = TIER_RESET & req0[i][t][0].valid & !req0[i][t][0].poison
    & tier_of_init(i) = x & tier_of_tgt(t) != x
  ==>
  begin
    req0[i][t][0].poison := true;
  end;
end;

-- Release the reset tier only after every tier has seen the event. The link
-- reset is held for 2 x RST_LEAD cycles and the status crosses a tier in three.
ruleset x: TierT do
  rule "release reset"
    tier[x] = TIER_RESET & forall y: TierT do !pending[y] end
  ==>
  begin
    enter_recover(x);
    if LOCAL_RECOVERY then
      leave_recover(x);
      for y: TierT do
        if y != x then
          left_event[y] := true;
        end;
      end;
    end;
  end;
end;

ruleset x: TierT do
  rule "see remote reset"
    pending[x] & tier[x] != TIER_RESET
  ==>
  begin
    pending[x] := false;
    if tier[x] = TIER_RUN then
      enter_recover(x);
    end;
  end;
end;

-- Leave recovery when the whole network is quiet, or after a neighbor left
ruleset x: TierT do
  rule "leave recovery"
    tier[x] = TIER_RECOVER
    & ((forall y: TierT do tier[y] = TIER_RECOVER end & network_empty()) | left_event[x])
  ==>
  begin
    leave_recover(x);
    for y: TierT do
      if y != x then
        left_event[y] := true;
      end;
    end;
  end;
end;

-- Let a finished run idle, so that only a stuck run is a deadlock
rule "finished"
  forall i: InitT do issued[i] = budget(i) end
  & forall i: InitT do forall k: TxnT do txn[i][k].state != T_OPEN end end
  & network_empty()
==>
begin
end;

-- Require that every transaction is answered and the network drains
liveness "every transaction completes"
  forall i: InitT do
    forall k: TxnT do
      txn[i][k].state != T_OPEN
    end
  end & network_empty();

invariant "slot and transaction agree"
  forall i: InitT do
    forall s: SlotT do
      slot[i][s].state = S_FREE | txn[i][slot[i][s].txn].state = T_OPEN
    end
  end;
