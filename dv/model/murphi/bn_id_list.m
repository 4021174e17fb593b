-- Initiator per-ID release list, cycle by cycle

const
  NUM_ID: 2;
  NUM_SLOT: 4;
  SEQ_MOD: 5;

  -- Variant switches, all false in the shipped model
  NO_BYPASS: false;
  NO_PICK_STALL: false;

type
  IdT: 0..NUM_ID - 1;
  SlotT: 0..NUM_SLOT - 1;
  SeqT: 0..SEQ_MOD - 1;
  AllocT: 0..NUM_ID;
  ArriveT: 0..NUM_SLOT;
  PickT: 0..NUM_ID;

  SlotStateT: enum { S_FREE, S_WAIT, S_DONE };

  Slot: record
    state: SlotStateT;
    id: IdT;
    seq: SeqT;
    next: SlotT;
  end;

  Stage: record
    valid: boolean;
    id: IdT;
    slot: SlotT;
  end;

var
  slot: array [SlotT] of Slot;
  head: array [IdT] of SlotT;
  tail: array [IdT] of SlotT;
  nonempty: array [IdT] of boolean;
  release: Stage;
  alloc_seq: array [IdT] of SeqT;
  release_seq: array [IdT] of SeqT;

function free_slot(): ArriveT;
begin
  for s: SlotT do
    if slot[s].state = S_FREE then
      return s;
    end;
  end;
  return NUM_SLOT;
end;

-- Allow a pick when the head is complete and the ID is not in release
function eligible(id: IdT): boolean;
begin
  return nonempty[id] & slot[head[id]].state = S_DONE
         & (NO_PICK_STALL | !(release.valid & release.id = id));
end;

startstate
begin
  for s: SlotT do
    undefine slot[s];
    slot[s].state := S_FREE;
  end;
  for id: IdT do
    undefine head[id];
    undefine tail[id];
    nonempty[id] := false;
    alloc_seq[id] := 0;
    release_seq[id] := 0;
  end;
  undefine release;
  release.valid := false;
end;

-- Step one clock cycle. Every table is read at the start of the cycle and
-- written at its end, as flops would be.
ruleset alloc: AllocT; arrive: ArriveT; pick: PickT do
  rule "cycle"
    (alloc = NUM_ID | free_slot() < NUM_SLOT)
    & (arrive = NUM_SLOT | slot[arrive].state = S_WAIT)
    & (pick = NUM_ID
         ? !exists id: IdT do eligible(id) end
         : eligible(pick))
  ==>
  var n: SlotT;
  var r: SlotT;
  var rid: IdT;
  var releasing_tail: boolean;
  var next_slot: array [SlotT] of Slot;
  var next_head: array [IdT] of SlotT;
  var next_tail: array [IdT] of SlotT;
  var next_nonempty: array [IdT] of boolean;
  var next_release: Stage;
  begin
    next_slot := slot;
    next_head := head;
    next_tail := tail;
    next_nonempty := nonempty;
    releasing_tail := false;
    rid := 0;

    -- Release stage: return the response and advance the list
    if release.valid then
      r := release.slot;
      rid := release.id;
      if slot[r].state != S_DONE | slot[r].id != rid then
        error "released slot is not a complete slot of its ID";
      end;
      if !nonempty[rid] | head[rid] != r then
        error "released slot is not the head of its list";
      end;
      if slot[r].seq != release_seq[rid] then
        error "response released out of ID order";
      end;
      release_seq[rid] := (release_seq[rid] + 1) % SEQ_MOD;
      undefine next_slot[r];
      next_slot[r].state := S_FREE;
      if tail[rid] = r then
        releasing_tail := true;
        if alloc = rid & !NO_BYPASS then
          next_head[rid] := free_slot();
        else
          next_nonempty[rid] := false;
          if !NO_BYPASS then
            undefine next_head[rid];
            undefine next_tail[rid];
          end;
        end;
      else
        next_head[rid] := slot[r].next;
      end;
    end;

    -- Allocate stage: link the new slot behind the tail
    if alloc != NUM_ID then
      n := free_slot();
      next_slot[n].state := S_WAIT;
      next_slot[n].id := alloc;
      next_slot[n].seq := alloc_seq[alloc];
      undefine next_slot[n].next;
      alloc_seq[alloc] := (alloc_seq[alloc] + 1) % SEQ_MOD;
      if !nonempty[alloc] then
        next_head[alloc] := n;
      elsif !(releasing_tail & rid = alloc & !NO_BYPASS) then
        next_slot[tail[alloc]].next := n;
      end;
      next_tail[alloc] := n;
      next_nonempty[alloc] := true;
    end;

    -- Response arrival
    if arrive != NUM_SLOT then
      next_slot[arrive].state := S_DONE;
    end;

    -- Pick stage: the head of one eligible ID moves to release
    if pick != NUM_ID then
      next_release.valid := true;
      next_release.id := pick;
      next_release.slot := head[pick];
    else
      undefine next_release;
      next_release.valid := false;
    end;

    slot := next_slot;
    head := next_head;
    tail := next_tail;
    nonempty := next_nonempty;
    release := next_release;
  end;
end;

-- Walk every list and find each live slot on the list of its ID once
function lists_consistent(): boolean;
var seen: array [SlotT] of boolean;
var s: SlotT;
var steps: 0..NUM_SLOT + 1;
var walking: boolean;
begin
  for o: SlotT do
    seen[o] := false;
  end;
  for id: IdT do
    if nonempty[id] then
      s := head[id];
      steps := 0;
      walking := true;
      while walking do
        if seen[s] | slot[s].state = S_FREE | slot[s].id != id then
          return false;
        end;
        seen[s] := true;
        steps := steps + 1;
        if s = tail[id] then
          walking := false;
        else
          if steps = NUM_SLOT | isundefined(slot[s].next) then
            return false;
          end;
          s := slot[s].next;
        end;
      end;
    end;
  end;
  for o: SlotT do
    if slot[o].state != S_FREE & !seen[o] then
      return false;
    end;
  end;
  return true;
end;

invariant "every live slot is on its list exactly once"
  lists_consistent();

liveness "every slot can be released"
  forall s: SlotT do slot[s].state = S_FREE end;
