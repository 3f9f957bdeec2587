-- ==========================================================================
-- vct_ring.m : admission and credits on a three-router ring
-- ==========================================================================

-- --------------------------------------------------------------------------
-- Sizes and options
-- --------------------------------------------------------------------------

const
  ROUTERS         : 3;
  MAX_PKT         : 2;
  MIN_LEN         : 2;
  LINK_STAGES     : 0;
  ARBITER_ROTATES : false;
  ADAPTIVE        : true;

  -- One reservation for both escape VCs (a configuration that must fail)
  SHARE_ESCAPE_RES : false;

  RES_GROUPS      : SHARE_ESCAPE_RES ? 2 : 3;
  SHARED          : MAX_PKT;
  DEPTH           : (RES_GROUPS + 1) * MAX_PKT;
  LINK_CAP        : LINK_STAGES + 1;
  QUEUE_CAP       : MAX_PKT + SHARED;

type
  Router : 0..ROUTERS-1;
  Vc     : 0..2;      -- 0 adaptive, 1 escape VC0, 2 escape VC1
  Len    : 1..MAX_PKT;
  Flits  : 0..MAX_PKT;
  Group  : 0..RES_GROUPS-1;
  Depth  : 0..DEPTH;

  Packet : record
    dst     : Router;
    len     : Len;
    arrived : Flits;
    read    : Flits;
    out_vc  : Vc;     -- downstream VC once admitted
  end;

  Flit : record
    vc   : Vc;
    head : boolean;
    tail : boolean;
    dst  : Router;
    len  : Len;
  end;

  VcQueue : record
    count : 0..QUEUE_CAP;
    pkt   : array[0..QUEUE_CAP-1] of Packet;
  end;

  OutPort : record
    credits  : Depth;
    busy     : array[Vc] of boolean;
    res_used : array[Group] of Flits;
    sh_used  : array[Vc] of 0..SHARED;
    can_max  : array[Vc] of boolean;
    can_one  : array[Vc] of boolean;
  end;

  Source : record
    dst    : Router;
    len    : Len;
    out_vc : Vc;
    sent   : Flits;
  end;

var
  inbuf     : array[Router] of array[Vc] of VcQueue;
  outport   : array[Router] of OutPort;
  src       : array[Router] of Source;

  -- link stages from router r to r+1 and credit stages back; the last
  -- slot is the input register or the credit register
  flit_link   : array[Router] of array[0..LINK_CAP-1] of Flit;
  credit_link : array[Router] of array[0..LINK_CAP-1] of Vc;

  quiesce : boolean;
  drained : boolean;

-- --------------------------------------------------------------------------
-- Functions
-- --------------------------------------------------------------------------

function next(r : Router) : Router;
begin
  return (r + 1) % ROUTERS;
end;

function prev(r : Router) : Router;
begin
  return (r + ROUTERS - 1) % ROUTERS;
end;

function group(v : Vc) : Group;
begin
  if SHARE_ESCAPE_RES & v = 2 then return 1; end;
  return v;
end;

-- Dateline on the link from the last router to router 0
function escape_vc(r : Router; dst : Router) : Vc;
begin
  return (r > dst) ? 2 : 1;
end;

function fits(r : Router; v : Vc; len : Len) : boolean;
begin
  return !outport[r].busy[v] &
         (MAX_PKT - outport[r].res_used[group(v)]) + SHARED >=
         len + outport[r].sh_used[0] + outport[r].sh_used[1] + outport[r].sh_used[2];
end;

function flag(r : Router; v : Vc; len : Len) : boolean;
begin
  return (len = MAX_PKT) ? outport[r].can_max[v] : outport[r].can_one[v];
end;

-- VC for a header at router r: adaptive when its flag is set, else escape
function pick_vc(r : Router; dst : Router; len : Len) : 0..3;
begin
  if ADAPTIVE & flag(r, 0, len) then return 0; end;
  if flag(r, escape_vc(r, dst), len) then return escape_vc(r, dst); end;
  return 3;
end;

function occupancy(r : Router) : 0..(3 * QUEUE_CAP);
var n : 0..(3 * QUEUE_CAP);
begin
  n := 0;
  for v : Vc do
    for i : 0..QUEUE_CAP-1 do
      if i < inbuf[r][v].count then
        n := n + inbuf[r][v].pkt[i].arrived - inbuf[r][v].pkt[i].read;
      end;
    end;
  end;
  return n;
end;

-- Flits admitted on output r and not yet returned as credits
function charged(r : Router) : 0..(6 * MAX_PKT);
var n : 0..(6 * MAX_PKT);
begin
  n := 0;
  for g : Group do n := n + outport[r].res_used[g]; end;
  for v : Vc do n := n + outport[r].sh_used[v]; end;
  return n;
end;

-- Flits admitted on output r and still upstream of the link
function unsent(r : Router) : 0..(6 * MAX_PKT);
var n : 0..(6 * MAX_PKT);
begin
  n := 0;
  if !isundefined(src[r].out_vc) then
    n := n + src[r].len - src[r].sent;
  end;
  for v : Vc do
    if inbuf[r][v].count > 0 then
      if !isundefined(inbuf[r][v].pkt[0].out_vc) then
        n := n + inbuf[r][v].pkt[0].len - inbuf[r][v].pkt[0].read;
      end;
    end;
  end;
  return n;
end;

procedure push_flit(r : Router; f : Flit);
begin
  assert isundefined(flit_link[r][0].vc) "two flits on one link";
  flit_link[r][0] := f;
end;

procedure push_credit(r : Router; v : Vc);
begin
  assert isundefined(credit_link[r][0]) "two credits on one link";
  credit_link[r][0] := v;
end;

function flits_in_flight(r : Router) : 0..LINK_CAP;
var n : 0..LINK_CAP;
begin
  n := 0;
  for k : 0..LINK_CAP-1 do
    if !isundefined(flit_link[r][k].vc) then n := n + 1; end;
  end;
  return n;
end;

function credits_in_flight(r : Router) : 0..LINK_CAP;
var n : 0..LINK_CAP;
begin
  n := 0;
  for k : 0..LINK_CAP-1 do
    if !isundefined(credit_link[r][k]) then n := n + 1; end;
  end;
  return n;
end;

procedure refresh_flags(r : Router);
begin
  for v : Vc do
    outport[r].can_max[v] := fits(r, v, MAX_PKT);
    outport[r].can_one[v] := fits(r, v, 1);
  end;
end;

procedure charge(r : Router; v : Vc; len : Len);
var from_res : Flits;
begin
  assert fits(r, v, len) "admission beyond free space";
  from_res := MAX_PKT - outport[r].res_used[group(v)];
  if from_res > len then from_res := len; end;
  outport[r].res_used[group(v)] := outport[r].res_used[group(v)] + from_res;
  outport[r].sh_used[v] := outport[r].sh_used[v] + len - from_res;
  outport[r].busy[v] := true;
end;

-- The tail releases its VC when it moves, after any admission of the same
-- cycle, so a one-flit packet admitted and moved together leaves it free
procedure send(r : Router; f : Flit);
begin
  assert outport[r].credits > 0 "flit sent without a credit";
  assert outport[r].busy[f.vc] "flit sent on a VC not admitted";
  outport[r].credits := outport[r].credits - 1;
  push_flit(r, f);
  if f.tail then outport[r].busy[f.vc] := false; end;
end;

-- --------------------------------------------------------------------------
-- Reset state
-- --------------------------------------------------------------------------

startstate
begin
  undefine inbuf;
  undefine src;
  undefine flit_link;
  undefine credit_link;
  for r : Router do
    for v : Vc do
      inbuf[r][v].count := 0;
      outport[r].busy[v] := false;
      outport[r].sh_used[v] := 0;
    end;
    for g : Group do outport[r].res_used[g] := 0; end;
    outport[r].credits := DEPTH;
    refresh_flags(r);
  end;
  quiesce  := false;
  drained  := false;
end;

-- --------------------------------------------------------------------------
-- One clock cycle of the ring
-- --------------------------------------------------------------------------

function can_admit(r : Router; a : 1..4) : boolean;
begin
  if a = 4 then
    return !isundefined(src[r].dst) & isundefined(src[r].out_vc) &
           pick_vc(r, src[r].dst, src[r].len) != 3;
  end;
  return inbuf[r][a-1].count > 0 &
         inbuf[r][a-1].pkt[0].dst != r &
         isundefined(inbuf[r][a-1].pkt[0].out_vc) &
         pick_vc(r, inbuf[r][a-1].pkt[0].dst, inbuf[r][a-1].pkt[0].len) != 3;
end;

-- A header admitted in this cycle may also move in it, as a header that
-- wins its VC and the switch together does
function can_move(r : Router; admit : 0..4; m : 1..4) : boolean;
begin
  if m = 4 then
    return !isundefined(src[r].out_vc) | admit = 4;
  end;
  return inbuf[r][m-1].count > 0 &
         inbuf[r][m-1].pkt[0].arrived > inbuf[r][m-1].pkt[0].read &
         (inbuf[r][m-1].pkt[0].dst = r |
          !isundefined(inbuf[r][m-1].pkt[0].out_vc) | admit = m);
end;

-- Input VCs in order, then the local source, for both allocators; the
-- first choice is the rotating one given by the rule parameters
function pick(r : Router; first : 1..4; admit : 0..4; for_admit : boolean) : 0..4;
var c : 1..4;
begin
  for i : 0..3 do
    c := ((first - 1 + i) % 4) + 1;
    if for_admit ? can_admit(r, c) : can_move(r, admit, c) then return c; end;
  end;
  return 0;
end;

procedure router_cycle(r : Router; admit : 0..4; move : 0..4);
var v : Vc;
    f : Flit;
    p : Packet;
begin
  -- admission, charged whole
  if admit = 4 then
    v := pick_vc(r, src[r].dst, src[r].len);
    charge(r, v, src[r].len);
    src[r].out_vc := v;
  elsif admit >= 1 then
    p := inbuf[r][admit-1].pkt[0];
    v := pick_vc(r, p.dst, p.len);
    charge(r, v, p.len);
    inbuf[r][admit-1].pkt[0].out_vc := v;
  end;

  -- one flit read per input, one flit sent per output
  if move = 4 then
    f.vc := src[r].out_vc; f.dst := src[r].dst; f.len := src[r].len;
    f.head := (src[r].sent = 0);
    f.tail := (src[r].sent + 1 = src[r].len);
    send(r, f);
    if f.tail then undefine src[r]; else src[r].sent := src[r].sent + 1; end;
  elsif move >= 1 then
    p := inbuf[r][move-1].pkt[0];
    if p.dst != r then
      f.vc := p.out_vc; f.dst := p.dst; f.len := p.len;
      f.head := (p.read = 0);
      f.tail := (p.read + 1 = p.len);
      send(r, f);
    end;
    push_credit(prev(r), move-1);
    if p.read + 1 = p.len then
      for i : 0..QUEUE_CAP-1 do
        if i + 1 < inbuf[r][move-1].count then
          inbuf[r][move-1].pkt[i] := inbuf[r][move-1].pkt[i+1];
        end;
      end;
      undefine inbuf[r][move-1].pkt[inbuf[r][move-1].count-1];
      inbuf[r][move-1].count := inbuf[r][move-1].count - 1;
    else
      inbuf[r][move-1].pkt[0].read := p.read + 1;
    end;
  end;
end;

procedure receive_flit(r : Router; f : Flit);
var p : Packet;
begin
  assert occupancy(r) < DEPTH "input buffer overflow";
  if f.head then
    assert inbuf[r][f.vc].count < QUEUE_CAP "VC queue overflow";
    p.dst := f.dst; p.len := f.len; p.arrived := 1; p.read := 0;
    undefine p.out_vc;
    inbuf[r][f.vc].pkt[inbuf[r][f.vc].count] := p;
    inbuf[r][f.vc].count := inbuf[r][f.vc].count + 1;
  else
    inbuf[r][f.vc].pkt[inbuf[r][f.vc].count-1].arrived :=
      inbuf[r][f.vc].pkt[inbuf[r][f.vc].count-1].arrived + 1;
  end;
end;

-- Returned credits go to the shared space first
procedure apply_credit(r : Router; c : Vc);
begin
  outport[r].credits := outport[r].credits + 1;
  if outport[r].sh_used[c] > 0 then
    outport[r].sh_used[c] := outport[r].sh_used[c] - 1;
  else
    assert outport[r].res_used[group(c)] > 0 "credit for a flit never charged";
    outport[r].res_used[group(c)] := outport[r].res_used[group(c)] - 1;
  end;
end;

-- who: the router whose source takes a new packet of length len, or none
-- first: arbiter start position, shared by every router in the cycle
ruleset who : 0..ROUTERS; len : Len; first : 1..4 do
  rule "clock"
    (who = ROUTERS ? len = MAX_PKT :
     !quiesce & len >= MIN_LEN & isundefined(src[who].dst)) &
    (ARBITER_ROTATES | first = 1)
  ==>
  var arriving : array[Router] of Flit;
      returning : array[Router] of Vc;
      admit : array[Router] of 0..4;
      move : array[Router] of 0..4;
  begin
    -- decisions from the registered state
    for r : Router do
      admit[r] := pick(r, first, 0, true);
      move[r]  := pick(r, first, admit[r], false);
    end;

    -- link and credit pipelines shift
    for r : Router do
      undefine arriving[r];
      undefine returning[r];
      if !isundefined(flit_link[r][LINK_CAP-1].vc) then
        arriving[r] := flit_link[r][LINK_CAP-1];
      end;
      if !isundefined(credit_link[r][LINK_CAP-1]) then
        returning[r] := credit_link[r][LINK_CAP-1];
      end;
      for k : 0..LINK_CAP-1 do
        if LINK_CAP - 1 - k > 0 then
          undefine flit_link[r][LINK_CAP-1-k];
          undefine credit_link[r][LINK_CAP-1-k];
          if !isundefined(flit_link[r][LINK_CAP-2-k].vc) then
            flit_link[r][LINK_CAP-1-k] := flit_link[r][LINK_CAP-2-k];
          end;
          if !isundefined(credit_link[r][LINK_CAP-2-k]) then
            credit_link[r][LINK_CAP-1-k] := credit_link[r][LINK_CAP-2-k];
          end;
        end;
      end;
      undefine flit_link[r][0];
      undefine credit_link[r][0];
    end;

    -- router stages
    for r : Router do
      router_cycle(r, admit[r], move[r]);
      if !isundefined(arriving[prev(r)].vc) then
        receive_flit(r, arriving[prev(r)]);
      end;
      if !isundefined(returning[r]) then
        apply_credit(r, returning[r]);
      end;
      refresh_flags(r);
    end;

    -- new source packet, two hops
    if who != ROUTERS then
      src[who].dst  := (who + 2) % ROUTERS;
      src[who].len  := len;
      src[who].sent := 0;
    end;
  end;
end;

-- --------------------------------------------------------------------------
-- Drain check
-- --------------------------------------------------------------------------

rule "stop sources"
  !quiesce
==>
begin
  quiesce := true;
end;

-- The only states left without a change are deadlocks, because the drained
-- ring toggles this flag.
rule "ring drained"
  quiesce &
  (forall r : Router do
     isundefined(src[r].dst) & flits_in_flight(r) = 0 & credits_in_flight(r) = 0 &
     (forall v : Vc do inbuf[r][v].count = 0 end)
   end)
==>
begin
  drained := !drained;
end;

-- --------------------------------------------------------------------------
-- Properties
-- --------------------------------------------------------------------------

invariant "credits, flits and credits in flight and occupancy equal the depth"
  forall r : Router do
    outport[r].credits + flits_in_flight(r) + credits_in_flight(r) +
    occupancy(next(r)) = DEPTH
  end;

invariant "admission accounting covers every flit not yet credited"
  forall r : Router do
    charged(r) = DEPTH - outport[r].credits + unsent(r)
  end;
