-- ==========================================================================
-- red_window.m : reduction window and slots on a four-tile tree
-- ==========================================================================

-- --------------------------------------------------------------------------
-- Sizes and options
-- --------------------------------------------------------------------------

const
  V        : 2;
  SLOTS    : 4;
  SEQ_MOD  : 8;
  GENS     : 4;
  ABORTS   : 1;

  -- The root contributes and takes the second copy itself
  ROOT_MEMBER : false;

  -- The room counts every contribution from the oldest result not yet
  -- arrived, not only those whose own result is missing
  ROOM_IN_ORDER : true;

  -- Software waits for ACTIVE in every enabled tile, not only in members
  WAIT_ALL_TILES : true;

type
  Tile     : enum { R, P, M1, M2 };
  Seq      : 0..SEQ_MOD - 1;
  Distance : 0..SEQ_MOD;
  Life     : 0..ABORTS;
  Gen      : 0..GENS - 1;
  SlotId   : 0..SLOTS - 1;
  RecordId : 0..V - 1;

  SlotState   : enum { Free, Filling, Done, Replay };
  RecordState : enum { Idle, Outstanding, Arrived };
  Phase       : enum { Running, Disabling, Enabling };
  Flight      : enum { Empty, Clean, Stale };

  Slot : record
    state : SlotState;
    seq   : Seq;
    got   : array [Tile] of boolean;
    stale : boolean;
  end;

  Engine : record
    enabled : boolean;
    life    : Life;
    base    : Seq;
    slot    : array [SlotId] of Slot;
  end;

  Window : record
    enabled : boolean;
    life    : Life;
    stamped : Seq;
    results : Seq;
    entry   : array [RecordId] of RecordState;
  end;

var
  engine  : array [Tile] of Engine;
  window  : array [Tile] of Window;

  -- Packets in flight, by sender or receiver, true generation and sequence.
  -- The header carries the generation only modulo GENS.
  input   : array [Tile] of array [Life] of array [Seq] of Flight;
  result  : array [Tile] of array [Life] of array [Seq] of boolean;

  -- software
  phase   : Phase;
  life    : Life;
  started : boolean;

-- --------------------------------------------------------------------------
-- Tree
-- --------------------------------------------------------------------------

function is_member(t : Tile) : boolean;
begin
  return t = M1 | t = M2 | (ROOT_MEMBER & t = R);
end;

function is_node(t : Tile) : boolean;
begin
  return t = R | t = P;
end;

function parent(t : Tile) : Tile;
begin
  if t = M2 then return P; end;
  return R;
end;

function feeds(node : Tile; src : Tile) : boolean;
begin
  if node = R then return (ROOT_MEMBER & src = R) | src = M1 | src = P; end;
  return src = M2;
end;

-- --------------------------------------------------------------------------
-- Helpers
-- --------------------------------------------------------------------------

function distance(first : Seq; last : Seq) : Distance;
begin
  return (last + SEQ_MOD - first) % SEQ_MOD;
end;

function gen_of(l : Life) : Gen;
begin
  return l % GENS;
end;

procedure send_input(src : Tile; q : Seq; l : Life; old : boolean);
begin
  assert input[src][l][q] = Empty "duplicate packet in flight";
  if old then input[src][l][q] := Stale; else input[src][l][q] := Clean; end;
end;

procedure send_result(d : Tile; q : Seq; l : Life);
begin
  assert !result[d][l][q] "duplicate packet in flight";
  result[d][l][q] := true;
end;

-- A drop is normal only for a packet of an aborted generation
procedure check_drop(l : Life);
begin
  assert l != life | phase = Disabling "current packet dropped";
end;

procedure clear_slot(var s : Slot);
begin
  s.state := Free;
  undefine s.seq;
  undefine s.got;
  undefine s.stale;
end;

procedure reset_engine(t : Tile);
begin
  engine[t].base := 0;
  for i : SlotId do clear_slot(engine[t].slot[i]); end;
end;

procedure reset_window(t : Tile);
begin
  window[t].stamped := 0;
  window[t].results := 0;
  for i : RecordId do window[t].entry[i] := Idle; end;
end;

function room(t : Tile) : Distance;
var busy : Distance;
begin
  if ROOM_IN_ORDER then
    busy := distance(window[t].results, window[t].stamped);
  else
    busy := 0;
    for i : RecordId do
      if window[t].entry[i] = Outstanding then busy := busy + 1; end;
    end;
  end;
  if busy >= V then return 0; end;
  return V - busy;
end;

-- --------------------------------------------------------------------------
-- Reset state
-- --------------------------------------------------------------------------

startstate
begin
  undefine engine;
  undefine window;
  for t : Tile do
    if is_node(t) then
      engine[t].enabled := true;
      engine[t].life    := 0;
      reset_engine(t);
    end;
    if is_member(t) then
      window[t].enabled := true;
      window[t].life    := 0;
      reset_window(t);
    end;
  end;
  for t : Tile do
    for l : Life do
      for q : Seq do
        input[t][l][q]  := Empty;
        result[t][l][q] := false;
      end;
    end;
  end;
  phase   := Running;
  life    := 0;
  started := true;
end;

-- --------------------------------------------------------------------------
-- Contributions
-- --------------------------------------------------------------------------

-- A refused burst changes no state in the model
ruleset t : Tile; n : 1..V do
  rule "burst"
    is_member(t) & window[t].enabled & window[t].life = life & started
  ==>
  var k : Seq;
  begin
    if room(t) >= n then
      for j : 1..V do
        if j <= n then
          k := window[t].stamped;
          assert window[t].entry[k % V] = Idle "record slot busy";
          window[t].entry[k % V] := Outstanding;
          send_input(t, k, window[t].life, false);
          window[t].stamped := (k + 1) % SEQ_MOD;
        end;
      end;
    end;
  end;
end;

-- --------------------------------------------------------------------------
-- Engine inputs
-- --------------------------------------------------------------------------

ruleset src : Tile; l : Life; q : Seq do
  rule "input"
    input[src][l][q] != Empty
  ==>
  var d : Tile;
      j : SlotId;
      full : boolean;
      input_was_stale : boolean;
  begin
    d := parent(src);
    input_was_stale := input[src][l][q] = Stale;
    input[src][l][q] := Empty;

    -- group and generation
    if !engine[d].enabled | gen_of(l) != gen_of(engine[d].life) then
      check_drop(l);
    else
      assert l = engine[d].life "packet of an earlier generation accepted";

      -- window and slot
      j := q % SLOTS;
      if distance(engine[d].base, q) >= SLOTS then
        error "slot holds another sequence";
      end;
      if engine[d].slot[j].state != Free then
        assert engine[d].slot[j].seq = q "slot holds another sequence";
      end;
      assert engine[d].slot[j].state = Free | engine[d].slot[j].state = Filling
        "sequence has all its inputs already";
      assert feeds(d, src) "input from a tile that is not a child";

      -- accumulate
      if engine[d].slot[j].state = Free then
        engine[d].slot[j].state := Filling;
        engine[d].slot[j].seq   := q;
        engine[d].slot[j].stale := false;
        for s : Tile do engine[d].slot[j].got[s] := false; end;
      end;
      assert !engine[d].slot[j].got[src] "second input from one child";
      engine[d].slot[j].got[src] := true;
      engine[d].slot[j].stale := engine[d].slot[j].stale | input_was_stale;

      full := true;
      for s : Tile do
        if feeds(d, s) & !engine[d].slot[j].got[s] then full := false; end;
      end;
      if full then engine[d].slot[j].state := Done; end;
    end;
  end;
end;

-- --------------------------------------------------------------------------
-- Forwarding
-- --------------------------------------------------------------------------

-- Slots leave in sequence order, and the root frees a slot only after its
-- last copy
ruleset t : Tile do
  rule "forward"
    is_node(t) & engine[t].enabled
    & (engine[t].slot[engine[t].base % SLOTS].state = Done
       | engine[t].slot[engine[t].base % SLOTS].state = Replay)
    & engine[t].slot[engine[t].base % SLOTS].seq = engine[t].base
  ==>
  var j : SlotId;
      k : Seq;
  begin
    j := engine[t].base % SLOTS;
    k := engine[t].base;
    if t = R & engine[t].slot[j].state = Done then
      assert !engine[t].slot[j].stale "result holds other contributions";
      send_result(M1, k, engine[t].life);
      if ROOT_MEMBER then send_result(M2, k, engine[t].life); end;
      engine[t].slot[j].state := Replay;
    else
      if t = P then
        send_input(t, k, engine[t].life, engine[t].slot[j].stale);
      elsif ROOT_MEMBER then
        send_result(R, k, engine[t].life);
      else
        send_result(M2, k, engine[t].life);
      end;
      clear_slot(engine[t].slot[j]);
      engine[t].base := (k + 1) % SEQ_MOD;
    end;
  end;
end;

-- --------------------------------------------------------------------------
-- Results at members
-- --------------------------------------------------------------------------

ruleset d : Tile; l : Life; q : Seq do
  rule "result"
    result[d][l][q]
  ==>
  var r : Seq;
  begin
    result[d][l][q] := false;

    -- group and generation
    if !window[d].enabled | gen_of(l) != gen_of(window[d].life) then
      check_drop(l);
    else
      assert l = window[d].life "packet of an earlier generation accepted";

      -- record
      assert distance(window[d].results, q)
             < distance(window[d].results, window[d].stamped)
        "result without an outstanding contribution";
      assert window[d].entry[q % V] = Outstanding
        "result without an outstanding contribution";
      window[d].entry[q % V] := Arrived;

      -- window advances in sequence order, each B after its result
      r := window[d].results;
      while window[d].entry[r % V] = Arrived
            & distance(window[d].results, window[d].stamped) > 0 do
        window[d].entry[r % V] := Idle;
        r := (r + 1) % SEQ_MOD;
        window[d].results := r;
      end;
    end;
  end;
end;

-- --------------------------------------------------------------------------
-- Abort
-- --------------------------------------------------------------------------

rule "abort"
  phase = Running & life < ABORTS
==>
begin
  phase := Disabling;
end;

-- Each tile answers its outstanding records with SLVERR and drops its
-- partial sums
ruleset t : Tile do
  rule "disable"
    phase = Disabling
    & ((is_node(t) & engine[t].enabled) | (is_member(t) & window[t].enabled))
  ==>
  begin
    if is_node(t) then
      engine[t].enabled := false;
      reset_engine(t);
      undefine engine[t].base;
    end;
    if is_member(t) then
      window[t].enabled := false;
      reset_window(t);
      undefine window[t].stamped;
      undefine window[t].results;
    end;
  end;
end;

-- Every B has returned once every tile is disabled
rule "all disabled"
  phase = Disabling
  & forall t : Tile do
      (!is_node(t) | !engine[t].enabled) & (!is_member(t) | !window[t].enabled)
    end
==>
begin
  phase   := Enabling;
  life    := life + 1;
  started := false;
end;

ruleset t : Tile do
  rule "enable"
    phase != Disabling
    & ((is_node(t) & !engine[t].enabled) | (is_member(t) & !window[t].enabled))
  ==>
  begin
    if is_node(t) then
      engine[t].enabled := true;
      engine[t].life    := life;
      reset_engine(t);
    end;
    if is_member(t) then
      window[t].enabled := true;
      window[t].life    := life;
      reset_window(t);
    end;
  end;
end;

rule "active"
  phase = Enabling
  & forall t : Tile do
      (!is_member(t) | window[t].enabled)
      & (!WAIT_ALL_TILES | !is_node(t) | engine[t].enabled)
    end
==>
begin
  phase   := Running;
  started := true;
end;

-- --------------------------------------------------------------------------
-- Properties
-- --------------------------------------------------------------------------

invariant "window holds at most V contributions"
  forall t : Tile do
    !is_member(t) | !window[t].enabled
    | distance(window[t].results, window[t].stamped) <= V
  end;
