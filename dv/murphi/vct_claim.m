-- ==========================================================================
-- vct_claim.m : full-size header against a one-flit packet stream
-- ==========================================================================

-- --------------------------------------------------------------------------
-- Sizes and options
-- --------------------------------------------------------------------------

const
  MAX_PKT   : 2;
  SHARED    : MAX_PKT;
  DEPTH     : MAX_PKT + SHARED;
  CLAIM_AGE : 2;
  AGE_LIMIT : 12;

  -- An aged header that finds no space claims its VC
  CLAIM : true;

type
  Depth : 0..DEPTH;
  Age   : 0..AGE_LIMIT;
  Big   : enum { Waiting, Sending, Idle };

var
  -- output port towards one downstream VC
  credits  : Depth;
  res_used : 0..MAX_PKT;
  sh_used  : 0..SHARED;
  busy     : boolean;
  can_max  : boolean;
  can_one  : boolean;
  claimed  : boolean;

  -- link, credit register and downstream buffer
  flit_valid   : boolean;
  credit_valid : boolean;
  occupancy    : Depth;

  -- a one-flit packet granted last cycle, sent in this one
  one_sent : boolean;

  -- the full-size packet
  big      : Big;
  big_sent : 0..MAX_PKT;
  age      : Age;

-- --------------------------------------------------------------------------
-- Functions
-- --------------------------------------------------------------------------

function fits(len : 1..MAX_PKT) : boolean;
begin
  return !busy & (MAX_PKT - res_used) + (SHARED - sh_used) >= len;
end;

procedure charge(len : 1..MAX_PKT);
var from_res : 0..MAX_PKT;
begin
  assert fits(len) "admission beyond free space";
  from_res := MAX_PKT - res_used;
  if from_res > len then from_res := len; end;
  res_used := res_used + from_res;
  sh_used  := sh_used + len - from_res;
  busy     := true;
end;

-- --------------------------------------------------------------------------
-- Reset state
-- --------------------------------------------------------------------------

startstate
begin
  credits  := DEPTH;
  res_used := 0;
  sh_used  := 0;
  busy     := false;
  can_max  := true;
  can_one  := true;
  claimed  := false;
  flit_valid   := false;
  credit_valid := false;
  occupancy    := 0;
  one_sent := false;
  big      := Idle;
  big_sent := 0;
  age      := 0;
end;

-- --------------------------------------------------------------------------
-- One clock cycle
-- --------------------------------------------------------------------------

-- choice: 0 nothing admitted, 1 a one-flit packet, 2 the full-size packet
-- start: the full-size packet arrives at the output in this cycle
ruleset choice : 0..2; start : boolean do
  rule "clock"
    (!start | big = Idle) &
    (choice != 1 | (can_one & !claimed)) &
    (choice != 2 | (big = Waiting & can_max)) &
    -- the arbiter admits a packet whenever one is eligible
    (choice != 0 | ((!can_one | claimed) & !(big = Waiting & can_max)))
  ==>
  var sent : boolean;
  begin
    -- downstream reads one flit, the credit is registered
    if credit_valid then
      credits := credits + 1;
      if sh_used > 0 then sh_used := sh_used - 1; else res_used := res_used - 1; end;
    end;
    credit_valid := occupancy > 0;
    if occupancy > 0 then occupancy := occupancy - 1; end;

    -- link
    if flit_valid then
      assert occupancy < DEPTH "buffer overflow";
      occupancy := occupancy + 1;
    end;

    -- Every flit is sent in the cycle after its switch grant. The VC is
    -- released with the grant of the tail, which for the full-size packet
    -- comes while the flit ahead of it is sent.
    sent := false;
    if one_sent then
      assert credits > 0 "flit sent without a credit";
      credits  := credits - 1;
      sent     := true;
      one_sent := false;
    end;
    if big = Sending then
      assert !sent "two flits in one cycle";
      assert credits > 0 "flit sent without a credit";
      credits  := credits - 1;
      big_sent := big_sent + 1;
      sent     := true;
      if big_sent = MAX_PKT - 1 then
        busy := false;
      end;
      if big_sent = MAX_PKT then
        big  := Idle;
        big_sent := 0;
      end;
    end;

    -- A one-flit packet is admitted and granted in one cycle, so its VC is
    -- admitted and released on the same edge
    if choice = 1 then
      charge(1);
      busy     := false;
      one_sent := true;
    elsif choice = 2 then
      charge(MAX_PKT);
      big := Sending;
      age := 0;
      claimed := false;
    end;
    flit_valid := sent;

    -- Ageing and the claim. A waiting header decides its claim in the cycle
    -- from the admit flag of that cycle, as its registered target is
    -- checked, so the claim follows a full cycle one edge late.
    if big = Waiting then
      assert age < AGE_LIMIT "full-size packet starved";
      if CLAIM & age >= CLAIM_AGE & !can_max then
        claimed := true;
      end;
      age := age + 1;
    end;
    if start then
      big := Waiting;
      age := 0;
    end;

    -- admit flags for the next cycle, from the next-state accounting
    can_max := fits(MAX_PKT);
    can_one := fits(1);
  end;
end;

invariant "credits, flit and credit in flight and occupancy equal the depth"
  credits + (flit_valid ? 1 : 0) + (credit_valid ? 1 : 0) + occupancy = DEPTH;
