-- ==========================================================================
-- rob_order.m : initiator, reordering network and targets
-- ==========================================================================

-- --------------------------------------------------------------------------
-- Sizes and options
-- --------------------------------------------------------------------------

const
  SLOTS         : 3;
  NET_DEPTH     : 3;
  TARG_DEPTH    : 1;
  AW_DEPTH      : 2;
  EPOCHS        : 4;
  MAX_COUNT     : 6;
  TILE_RESETS   : 2;
  NET_RESETS    : 0;
  TARG_RESETS   : 0;

  -- Guard rules; false selects the weaker rule of each
  HOLD_OLD_WRITES  : true;
  RETIRE_AT_ROUTER : true;
  EPOCH_AT_ENTRY   : true;

type
  Id      : scalarset(2);
  Slot    : scalarset(SLOTS);
  Targ    : scalarset(2);
  NetIdx  : scalarset(NET_DEPTH);
  EntIdx  : 0..TARG_DEPTH-1;
  Block   : 0..1;
  Epoch   : 0..EPOCHS-1;
  Count   : 0..MAX_COUNT;
  Acks    : 0..2;

  Burst : record
    mcast : boolean;
    targ  : Targ;
    block : Block;
    len   : 1..2;
  end;

  -- Request packet; id is an observer field, not a header bit
  Req : record
    targ  : Targ;
    block : Block;
    slot  : Slot;
    epoch : Epoch;
    id    : Id;
  end;

  -- Response packet; block is an observer field
  Rsp : record
    targ  : Targ;
    block : Block;
    slot  : Slot;
    epoch : Epoch;
    err   : boolean;
  end;

  SlotState : enum { Waiting, Complete };

  SlotRec : record
    state : SlotState;
    id    : Id;
    mcast : boolean;
    targ  : Targ;
    block : Block;
    last  : boolean;
    acks  : Acks;
    err   : boolean;
  end;

  Stage : enum { InBurst, RspCross, ErrDue, Drain };

  Entry : record
    stage : Stage;
    held  : boolean;
    req   : Req;
  end;

var
  -- initiator tile
  tile_reset : boolean;
  aw_count   : array[Id] of 0..AW_DEPTH;
  aw_queue   : array[Id] of array[0..AW_DEPTH-1] of Burst;
  cut_valid  : boolean;
  cut_id     : Id;
  cut_burst  : Burst;
  cut_next   : 0..1;
  rob        : array[Slot] of SlotRec;
  list_count : array[Id] of 0..SLOTS;
  list_slot  : array[Id] of array[0..SLOTS-1] of Slot;

  -- initiator port guard
  epoch  : Epoch;
  count  : array[Epoch] of Count;
  closed : boolean;

  -- networks
  req_net : array[NetIdx] of Req;
  rsp_net : array[NetIdx] of Rsp;

  -- targets and their guards
  targ_reset : array[Targ] of boolean;
  entry      : array[Targ] of array[EntIdx] of Entry;

  -- drain mode, no new traffic or resets
  quiesce : boolean;

  -- reset budgets
  tile_left : 0..TILE_RESETS;
  net_left  : 0..NET_RESETS;
  targ_left : 0..TARG_RESETS;

-- --------------------------------------------------------------------------
-- Functions
-- --------------------------------------------------------------------------

function next_epoch(e : Epoch) : Epoch;
begin
  return (e + 1) % EPOCHS;
end;

function slot_free(s : Slot) : boolean;
begin
  return isundefined(rob[s].state);
end;

function req_free() : 0..NET_DEPTH;
var n : 0..NET_DEPTH;
begin
  n := 0;
  for i : NetIdx do
    if isundefined(req_net[i].slot) then n := n + 1; end;
  end;
  return n;
end;

function rsp_room() : boolean;
begin
  return exists i : NetIdx do isundefined(rsp_net[i].slot) end;
end;

procedure send_rsp(r : Rsp);
var done : boolean;
begin
  done := false;
  for i : NetIdx do
    if !done & isundefined(rsp_net[i].slot) then
      rsp_net[i] := r;
      done := true;
    end;
  end;
  assert done "response network overflow";
end;

procedure send_req(r : Req);
var done : boolean;
begin
  done := false;
  for i : NetIdx do
    if !done & isundefined(req_net[i].slot) then
      req_net[i] := r;
      done := true;
    end;
  end;
  assert done "request network overflow";
end;

function response_for(r : Req; err : boolean) : Rsp;
var p : Rsp;
begin
  p.targ  := r.targ;
  p.block := r.block;
  p.slot  := r.slot;
  p.epoch := r.epoch;
  p.err   := err;
  return p;
end;

-- Older outstanding request of the same ID that a new packet must wait for
function hazard(id : Id; mcast : boolean; t : Targ; b : Block) : boolean;
begin
  return exists s : Slot do
    !slot_free(s) & rob[s].id = id & rob[s].block = b &
    (mcast | rob[s].mcast | rob[s].targ = t)
  end;
end;

function cut_hazard() : boolean;
var b : Block;
begin
  b := cut_burst.block + cut_next;
  if cut_burst.mcast then
    return exists s : Slot do
      !slot_free(s) & rob[s].id = cut_id & rob[s].block = b
    end;
  end;
  return hazard(cut_id, false, cut_burst.targ, b);
end;

function older_epochs_idle() : boolean;
begin
  return forall e : Epoch do e = epoch | count[e] = 0 end;
end;

function age(e : Epoch) : Epoch;
begin
  return (epoch + EPOCHS - e) % EPOCHS;
end;

-- An unlanded write to (t, b) from before a reset, or of the same ID and
-- epoch, that a write of epoch e and this id must not overtake. Writes left
-- draining by a network reset are checked by stage, because the epoch
-- restarts.
function overtakes(t : Targ; b : Block; id : Id; e : Epoch;
                   at_issue : boolean) : boolean;
var found : boolean;
begin
  found := false;
  for i : NetIdx do
    if !isundefined(req_net[i].slot) then
      if req_net[i].targ = t & req_net[i].block = b &
         (at_issue ? req_net[i].epoch = e & req_net[i].id = id
                   : age(req_net[i].epoch) > age(e)) then
        found := true;
      end;
    end;
  end;
  for k : EntIdx do
    if !isundefined(entry[t][k].stage) then
      if entry[t][k].req.block = b &
         (entry[t][k].stage = Drain ? !at_issue :
          entry[t][k].stage = InBurst &
          (at_issue ? entry[t][k].req.epoch = e & entry[t][k].req.id = id
                    : age(entry[t][k].req.epoch) > age(e))) then
        found := true;
      end;
    end;
  end;
  return found;
end;

function rob_acks() : 0..16;
var n : 0..16;
begin
  n := 0;
  for s : Slot do
    if !slot_free(s) then n := n + rob[s].acks; end;
  end;
  return n;
end;

procedure clear_initiator_tile();
begin
  undefine rob;
  undefine list_slot;
  undefine aw_queue;
  undefine cut_id;
  undefine cut_burst;
  undefine cut_next;
  for id : Id do
    list_count[id] := 0;
    aw_count[id]   := 0;
  end;
  cut_valid := false;
end;

-- --------------------------------------------------------------------------
-- Reset state
-- --------------------------------------------------------------------------

startstate
begin
  tile_reset := false;
  clear_initiator_tile();
  epoch  := 0;
  closed := false;
  for e : Epoch do count[e] := 0; end;
  undefine req_net;
  undefine rsp_net;
  undefine entry;
  for t : Targ do targ_reset[t] := false; end;
  tile_left := TILE_RESETS;
  net_left  := NET_RESETS;
  targ_left := TARG_RESETS;
  quiesce   := false;
end;

-- --------------------------------------------------------------------------
-- Initiator: AW acceptance
-- --------------------------------------------------------------------------

ruleset id : Id; t : Targ do
  rule "aw single"
    !quiesce & !tile_reset & !cut_valid & aw_count[id] < AW_DEPTH
  ==>
  var w : Burst;
  begin
    w.mcast := false; w.targ := t; w.block := 0; w.len := 1;
    aw_queue[id][aw_count[id]] := w;
    aw_count[id] := aw_count[id] + 1;
    cut_valid := true; cut_id := id; cut_burst := w; cut_next := 0;
  end;
end;

ruleset id : Id; t : Targ do
  rule "aw two packets"
    !quiesce & !tile_reset & !cut_valid & aw_count[id] < AW_DEPTH
  ==>
  var w : Burst;
  begin
    w.mcast := false; w.targ := t; w.block := 0; w.len := 2;
    aw_queue[id][aw_count[id]] := w;
    aw_count[id] := aw_count[id] + 1;
    cut_valid := true; cut_id := id; cut_burst := w; cut_next := 0;
  end;
end;

ruleset id : Id do
  rule "aw multicast"
    !quiesce & !tile_reset & !cut_valid & aw_count[id] < AW_DEPTH
  ==>
  var w : Burst;
  begin
    w.mcast := true; undefine w.targ; w.block := 0; w.len := 1;
    aw_queue[id][aw_count[id]] := w;
    aw_count[id] := aw_count[id] + 1;
    cut_valid := true; cut_id := id; cut_burst := w; cut_next := 0;
  end;
end;

-- --------------------------------------------------------------------------
-- Initiator: packet issue into a slot and the request network
-- --------------------------------------------------------------------------

ruleset s : Slot do
  rule "issue packet"
    cut_valid & !tile_reset & !closed & slot_free(s) &
    (!HOLD_OLD_WRITES | older_epochs_idle()) &
    req_free() >= (cut_burst.mcast ? 2 : 1) &
    !cut_hazard()
  ==>
  var r : Req;
      b : Block;
      acks : Acks;
  begin
    b := cut_burst.block + cut_next;
    acks := (cut_burst.mcast ? 2 : 1);

    -- slot and ID list
    rob[s].state := Waiting;
    rob[s].id    := cut_id;
    rob[s].mcast := cut_burst.mcast;
    if !cut_burst.mcast then rob[s].targ := cut_burst.targ; end;
    rob[s].block := b;
    rob[s].last  := (cut_next + 1 = cut_burst.len);
    rob[s].acks  := acks;
    rob[s].err   := false;
    list_slot[cut_id][list_count[cut_id]] := s;
    list_count[cut_id] := list_count[cut_id] + 1;

    -- one copy per destination
    r.block := b; r.slot := s; r.epoch := epoch; r.id := cut_id;
    if cut_burst.mcast then
      for t : Targ do
        assert !overtakes(t, b, cut_id, epoch, true) "same-ID write issued over an unlanded one";
        r.targ := t;
        send_req(r);
      end;
    else
      assert !overtakes(cut_burst.targ, b, cut_id, epoch, true) "same-ID write issued over an unlanded one";
      r.targ := cut_burst.targ;
      send_req(r);
    end;
    assert count[epoch] + acks <= MAX_COUNT "expected-response count overflow";
    count[epoch] := count[epoch] + acks;

    -- cut register
    if cut_next + 1 = cut_burst.len then
      cut_valid := false;
      undefine cut_id; undefine cut_burst; undefine cut_next;
    else
      cut_next := cut_next + 1;
    end;
  end;
end;

-- --------------------------------------------------------------------------
-- Target guard: request arrival
-- --------------------------------------------------------------------------

ruleset i : NetIdx; k : EntIdx do
  rule "request accepted by target"
    !isundefined(req_net[i].slot) &
    !targ_reset[req_net[i].targ] &
    isundefined(entry[req_net[i].targ][k].stage) &
    !(exists j : EntIdx do
        !isundefined(entry[req_net[i].targ][j].stage) &
        entry[req_net[i].targ][j].stage = Drain
      end)
  ==>
  var t : Targ;
  begin
    t := req_net[i].targ;
    entry[t][k].stage := InBurst;
    entry[t][k].held  := true;
    entry[t][k].req   := req_net[i];
    undefine req_net[i];
  end;
end;

ruleset i : NetIdx do
  rule "request refused by target in reset"
    !isundefined(req_net[i].slot) & targ_reset[req_net[i].targ] & rsp_room()
  ==>
  begin
    send_rsp(response_for(req_net[i], true));
    undefine req_net[i];
  end;
end;

-- --------------------------------------------------------------------------
-- Target tile: burst, landing and response
-- --------------------------------------------------------------------------

ruleset t : Targ; k : EntIdx do
  rule "write lands, response written"
    !targ_reset[t] & !isundefined(entry[t][k].stage) &
    entry[t][k].stage = InBurst
  ==>
  begin
    assert !overtakes(t, entry[t][k].req.block, entry[t][k].req.id,
                      entry[t][k].req.epoch, false)
      "write lands before an older write to the same block";
    entry[t][k].stage := RspCross;
    if !RETIRE_AT_ROUTER then
      entry[t][k].held := false;
    end;
  end;

  rule "response sent into router"
    !isundefined(entry[t][k].stage) & entry[t][k].stage = RspCross & rsp_room()
  ==>
  begin
    send_rsp(response_for(entry[t][k].req, false));
    undefine entry[t][k];
  end;

  rule "error response sent"
    !isundefined(entry[t][k].stage) & entry[t][k].stage = ErrDue & rsp_room()
  ==>
  begin
    send_rsp(response_for(entry[t][k].req, true));
    undefine entry[t][k];
  end;

  rule "drained write lands"
    !isundefined(entry[t][k].stage) & entry[t][k].stage = Drain
  ==>
  begin
    undefine entry[t][k];
  end;
end;

-- --------------------------------------------------------------------------
-- Initiator guard: response ejection
-- --------------------------------------------------------------------------

ruleset i : NetIdx do
  rule "response ejected"
    !isundefined(rsp_net[i].slot)
  ==>
  var r : Rsp;
      s : Slot;
  begin
    r := rsp_net[i];
    undefine rsp_net[i];
    assert count[r.epoch] > 0 "response without an expected count";
    count[r.epoch] := count[r.epoch] - 1;

    if r.epoch != epoch then
      -- older epoch, discarded
    elsif tile_reset then
      assert EPOCH_AT_ENTRY "current-epoch response held at a port in reset";
    else
      s := r.slot;
      assert !slot_free(s) "response for a free slot";
      assert rob[s].state = Waiting & rob[s].acks > 0 "response for a complete slot";
      assert rob[s].block = r.block & (rob[s].mcast | rob[s].targ = r.targ)
        "response for another request";
      rob[s].acks := rob[s].acks - 1;
      rob[s].err  := rob[s].err | r.err;
      if rob[s].acks = 0 then
        rob[s].state := Complete;
      end;
    end;
  end;
end;

-- --------------------------------------------------------------------------
-- Reorder buffer: head retirement and B response
-- --------------------------------------------------------------------------

ruleset id : Id do
  rule "head slot retires"
    !tile_reset & list_count[id] > 0 &
    rob[list_slot[id][0]].state = Complete &
    (rob[list_slot[id][0]].last | list_count[id] > 1)
  ==>
  var s : Slot;
      w : Burst;
  begin
    s := list_slot[id][0];

    if rob[s].last then
      -- B response, checked against the oldest AW of this ID
      assert aw_count[id] > 0 "B response without an AW";
      w := aw_queue[id][0];
      assert w.mcast = rob[s].mcast & w.block + w.len - 1 = rob[s].block &
             (w.mcast | w.targ = rob[s].targ)
        "B response out of order";
      for j : 0..AW_DEPTH-1 do
        if j + 1 < aw_count[id] then aw_queue[id][j] := aw_queue[id][j+1]; end;
      end;
      undefine aw_queue[id][aw_count[id]-1];
      aw_count[id] := aw_count[id] - 1;
    else
      rob[list_slot[id][1]].err := rob[list_slot[id][1]].err | rob[s].err;
    end;

    undefine rob[s];
    for j : 0..SLOTS-2 do
      if j + 1 < list_count[id] then list_slot[id][j] := list_slot[id][j+1]; end;
    end;
    undefine list_slot[id][list_count[id]-1];
    list_count[id] := list_count[id] - 1;
  end;
end;

-- --------------------------------------------------------------------------
-- Initiator tile reset
-- --------------------------------------------------------------------------

rule "initiator tile enters reset"
  !quiesce & !tile_reset & tile_left > 0
==>
begin
  tile_reset := true;
  tile_left  := tile_left - 1;
  clear_initiator_tile();
  if EPOCH_AT_ENTRY then
    epoch  := next_epoch(epoch);
    closed := true;
  end;
end;

rule "initiator tile leaves reset"
  tile_reset
==>
begin
  tile_reset := false;
  if !EPOCH_AT_ENTRY then
    epoch  := next_epoch(epoch);
    closed := true;
  end;
end;

rule "initiator port opens"
  closed & !tile_reset & count[epoch] = 0
==>
begin
  closed := false;
end;

-- --------------------------------------------------------------------------
-- Target tile reset
-- --------------------------------------------------------------------------

ruleset t : Targ do
  rule "target tile enters reset"
    !quiesce & !targ_reset[t] & targ_left > 0
  ==>
  begin
    targ_reset[t] := true;
    targ_left := targ_left - 1;
    for k : EntIdx do
      if !isundefined(entry[t][k].stage) then
        if entry[t][k].stage = Drain then
          -- already answered by the network reset
          undefine entry[t][k];
        elsif entry[t][k].held then
          entry[t][k].stage := ErrDue;
        else
          -- flushed from the crossing with no header left to answer it
          undefine entry[t][k];
        end;
      end;
    end;
  end;

  rule "target tile leaves reset"
    targ_reset[t]
  ==>
  begin
    targ_reset[t] := false;
  end;
end;

-- --------------------------------------------------------------------------
-- Network reset
-- --------------------------------------------------------------------------

rule "network reset"
  !quiesce & net_left > 0
==>
begin
  net_left := net_left - 1;
  undefine req_net;
  undefine rsp_net;

  -- initiator guard restarts, reorder buffer ends everything with SLVERR
  epoch  := 0;
  closed := false;
  for e : Epoch do count[e] := 0; end;
  for s : Slot do
    if !slot_free(s) then
      if rob[s].state = Waiting then
        rob[s].state := Complete;
        rob[s].acks  := 0;
        rob[s].err   := true;
      end;
    end;
  end;

  -- targets finish started bursts and drop every other entry
  for t : Targ do
    for k : EntIdx do
      if !isundefined(entry[t][k].stage) then
        if entry[t][k].stage = InBurst | entry[t][k].stage = Drain then
          entry[t][k].stage := Drain;
          entry[t][k].held  := false;
        else
          undefine entry[t][k];
        end;
      end;
    end;
  end;
end;

-- --------------------------------------------------------------------------
-- Properties
-- --------------------------------------------------------------------------

invariant "reorder buffer expects the open epoch's responses"
  (tile_reset | closed) | rob_acks() = count[epoch];

-- The drained state is the only one without a further step, so the
-- verifier's deadlock check also finds every lost response and every hang.
rule "stop new traffic"
  !quiesce
==>
begin
  quiesce := true;
end;

rule "drained"
  quiesce & !tile_reset & !cut_valid &
  (forall t : Targ do !targ_reset[t] end) &
  (forall id : Id do aw_count[id] = 0 & list_count[id] = 0 end) &
  (forall e : Epoch do count[e] = 0 end)
==>
begin
end;
