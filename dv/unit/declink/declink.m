-- Decision link messages, cut down to the leader and one other instance.

const
  Pics: 16;   -- picture numbers wrap at this count
  Half: 8;    -- window of "before" in serial arithmetic
  Gap: 3;     -- restart picture after the flagged one, Ring + 1
  Depth: 2;   -- decision queue of an instance
  Ring: 2;    -- captured pictures an instance holds undecided
  Insts: 2;   -- instance 0 is the leader

  -- RULE SWITCHES
  -- Each switch set false gives a rule that the model shows failing, and make
  -- model-declink runs the values below.
  SettleAtRestart: true;  -- false: an instance that owes decisions ignores restarts
  -- KeepReceived true is not the rule of the interface specification, whose
  -- restart drops the decisions queued; false shows the split that follows.
  KeepReceived: true;     -- false: a restart drops the decisions already received
  FilterBeforeLeave: true; -- false: the former leader's filter also drops its own decisions
  ApplyAhead: true;       -- false: apply_pic is the capturing picture plus 2
  LeaveWhenSynced: true;  -- false: software may clear LINK before a follower's first restart
  ApplyReplaces: true;    -- false: an apply while one is held is dropped

type
  pic_t: 0..Pics-1;
  inst_t: 0..Insts-1;
  count_t: 0..Depth;
  kind_t: enum { Decision, Apply, Restart };

  -- Owing: standalone, decisions of stripe pictures still owed
  -- Done: standalone, every owed decision taken from the link
  -- Free: standalone and out of the link's concern
  mode_t: enum { Stripe, Owing, Done, Free };

  inst_rec: record
    mode: mode_t;
    synced: boolean;       -- a restart arrived since it entered stripe mode
    pending: boolean;      -- the set that clears STRIPE_MODE waits
    expect: pic_t;         -- picture of the next decision
    count: count_t;        -- decisions queued
    head: pic_t;           -- oldest queued decision
    apply_held: boolean;
    apply_pic: pic_t;
    restart_held: boolean;
    restart_pic: pic_t;
    next_capture: pic_t;   -- number of the next captured picture
    first_open: pic_t;     -- oldest captured picture not yet decided
    left_at: pic_t;        -- first standalone picture m
    stale: boolean;        -- owes across a restart it ignored
  end;

var
  rx: array [inst_t] of inst_rec;
  cad_next: pic_t;         -- next decision of the leader's detector
  filter_on: boolean;
  filter_pic: pic_t;
  restart_pend: boolean;
  restart_req_pic: pic_t;
  apply_pend: boolean;
  leave_set: boolean;      -- software has committed the set that clears LINK
  calm: boolean;           -- no more pads, resets or restarts they cause

function before(a: pic_t; b: pic_t): boolean;
begin
  return (a + Pics - b) % Pics >= Half;
end;

function plus(a: pic_t; b: 0..Pics): pic_t;
begin
  return (a + b) % Pics;
end;

function held(i: inst_t): 0..Pics-1;
begin
  return (rx[i].next_capture + Pics - rx[i].first_open) % Pics;
end;

function on_link(i: inst_t): boolean;
begin
  return rx[i].mode = Stripe | rx[i].mode = Owing;
end;

-- In the current sequence of restarts: takes, or took, decisions of the
-- pictures numbered since the last restart.
function in_epoch(i: inst_t): boolean;
begin
  return (rx[i].mode = Stripe & rx[i].synced)
         | ((rx[i].mode = Owing | rx[i].mode = Done) & !rx[i].stale);
end;

function unsynced_on_link(): boolean;
begin
  return exists i: inst_t do rx[i].mode = Stripe & !rx[i].synced endexists;
end;

-- RESET AND RELEASE
procedure clear_queue(i: inst_t);
begin
  rx[i].count := 0;
  undefine rx[i].head;
end;

procedure free_inst(i: inst_t);
begin
  rx[i].mode := Free;
  rx[i].synced := false;
  rx[i].pending := false;
  undefine rx[i].expect;
  clear_queue(i);
  rx[i].apply_held := false;
  undefine rx[i].apply_pic;
  rx[i].restart_held := false;
  undefine rx[i].restart_pic;
  undefine rx[i].next_capture;
  undefine rx[i].first_open;
  undefine rx[i].left_at;
  rx[i].stale := false;
end;

procedure reset_inst(i: inst_t);
begin
  free_inst(i);
  rx[i].mode := Stripe;
  rx[i].next_capture := 0;
  rx[i].first_open := 0;
end;

procedure free_leader();
begin
  undefine cad_next;
  filter_on := false;
  undefine filter_pic;
  restart_pend := false;
  undefine restart_req_pic;
  apply_pend := false;
end;

procedure reset_leader();
begin
  free_leader();
  cad_next := 0;
end;

-- ALIKE CHECK
-- At a restart, an instance has its pictures before the bound decided from
-- the link and those from the bound to the end decided as video.
function bound(i: inst_t): pic_t;
begin
  if rx[i].mode = Done then
    return rx[i].left_at;
  elsif KeepReceived then
    return rx[i].expect;
  else
    return rx[i].first_open;
  endif;
end;

function video_end(i: inst_t): pic_t;
begin
  if rx[i].mode = Stripe then
    return rx[i].next_capture;
  else
    return rx[i].left_at;
  endif;
end;

procedure check_alike();
begin
  for i: inst_t do
    for j: inst_t do
      if i != j & in_epoch(i) & in_epoch(j) then
        assert !(before(bound(j), bound(i)) & before(bound(j), video_end(j)))
          "picture decided unlike";
      endif;
    endfor;
  endfor;
end;

-- Drop what no longer bears on the link, to keep the states few. The rest of
-- a leader alone in stripe mode is the model without changes of mode.
procedure tidy();
begin
  if rx[0].mode = Done then
    free_inst(0);
  endif;
  if rx[1].mode = Done then
    if !(in_epoch(0) & in_epoch(1)) | (rx[0].mode = Stripe & !before(bound(0), rx[1].left_at)) then
      free_inst(1);
    endif;
  endif;
  if rx[0].mode = Stripe & rx[1].mode = Free then
    free_inst(0);
  endif;
  if rx[0].mode = Free then
    free_leader();
  endif;
end;

-- RECEIVE
-- Every instance takes the same record in the same cycle.
procedure queue_decision(i: inst_t; pic: pic_t);
begin
  assert pic = rx[i].expect "decision out of order";
  assert rx[i].count < Depth "decision queue full";
  if rx[i].count = 0 then
    rx[i].head := pic;
  endif;
  rx[i].count := rx[i].count + 1;
  rx[i].expect := plus(pic, 1);
end;

procedure receive(kind: kind_t; pic: pic_t);
begin
  if kind = Restart then
    check_alike();
  endif;

  for i: inst_t do
    switch rx[i].mode
    case Stripe:
      if kind = Restart then
        rx[i].synced := true;
        rx[i].expect := pic;
        clear_queue(i);
        rx[i].restart_held := true;
        rx[i].restart_pic := pic;
      elsif rx[i].synced then
        if kind = Apply then
          assert ApplyReplaces | !rx[i].apply_held "apply while one is held";
          rx[i].apply_held := true;
          rx[i].apply_pic := pic;
        else
          queue_decision(i, pic);
        endif;
      endif;

    case Owing:
      if kind = Restart then
        if SettleAtRestart then
          free_inst(i);
        else
          rx[i].stale := true;
        endif;
      elsif kind = Decision & before(pic, rx[i].left_at) then
        -- Past an ignored restart the numbers are the leader's new ones, and
        -- the record is dropped with ERR_STATUS.LINK.
        if !(rx[i].stale & pic != rx[i].expect) then
          queue_decision(i, pic);
        endif;
      endif;

    case Done:
      if kind = Restart then
        free_inst(i);
      endif;

    else
    endswitch;
  endfor;
end;

-- SEND
-- One record per cycle: restart, then apply, then a decision.
rule "send restart"
  on_link(0) & restart_pend
==>
var r: pic_t;
begin
  r := plus(restart_req_pic, Gap);
  if rx[0].mode = Owing & !FilterBeforeLeave then
    assert !before(rx[0].left_at, r) "former leader drops its own decisions";
  endif;
  restart_pend := false;
  undefine restart_req_pic;
  filter_on := true;
  filter_pic := r;
  receive(Restart, r);
  tidy();
end;

-- Every instance still holds the first picture whose decision has not been
-- sent, so none can have started that picture plus a ring.
rule "send apply"
  rx[0].mode = Stripe & !restart_pend & apply_pend
==>
var n: pic_t;
begin
  if !ApplyAhead then
    n := plus(rx[0].next_capture, 1);
  elsif filter_on then
    n := plus(filter_pic, Ring);
  else
    n := plus(cad_next, Ring);
  endif;
  apply_pend := false;
  receive(Apply, n);
  tidy();
end;

-- The chain record of a picture has passed every instance before the
-- detector decides it, and a flagged one has made its request by then. A
-- former leader sends only pictures before m.
rule "send decision"
  on_link(0) & !restart_pend & !apply_pend & before(cad_next, rx[0].next_capture)
  & (unsynced_on_link() -> (filter_on & before(cad_next, filter_pic)))
  & (rx[0].mode = Owing -> before(cad_next, rx[0].left_at))
  & (rx[0].synced -> (rx[1].mode = Stripe & rx[1].synced
                       -> (!rx[1].restart_held & before(cad_next, rx[1].next_capture))))
==>
var p: pic_t;
begin
  p := cad_next;
  cad_next := plus(cad_next, 1);
  if rx[0].synced & !(filter_on & before(p, filter_pic)) then
    filter_on := false;
    undefine filter_pic;
    receive(Decision, p);
  endif;
  tidy();
end;

-- LEADER REQUESTS
-- A flagged chain record reaches the leader before its decision. Once calm,
-- only an instance that has not taken its first restart flags its records.
ruleset n: pic_t do
  rule "restart request"
    on_link(0) & !restart_pend & !before(n, cad_next) & before(n, rx[0].next_capture)
    & (rx[0].mode = Owing -> before(n, rx[0].left_at))
    & (!calm | unsynced_on_link())
  ==>
  begin
    if !(filter_on & before(n, filter_pic)) then
      restart_pend := true;
      restart_req_pic := n;
    endif;
  end;
endruleset;

-- Software commits the set that clears LINK in the follower, then in the
-- leader, and again in a leader brought back into stripe mode after a reset.
rule "leave commit"
  rx[0].mode = Stripe & rx[0].synced & !rx[0].pending & !apply_pend
  & (LeaveWhenSynced -> forall i: inst_t do rx[i].mode = Stripe -> rx[i].synced endforall)
==>
begin
  for i: inst_t do
    if rx[i].mode = Stripe then
      rx[i].pending := true;
    endif;
  endfor;
  leave_set := true;
  apply_pend := true;
end;

-- SEQUENCERS
ruleset i: inst_t do

  -- A picture starts with a held apply that has come due, and a held restart
  -- is taken first. The leader also stays within a ring of its detector and
  -- of the m of a follower that owes, so that the 16 numbers do not wrap.
  rule "capture"
    rx[i].mode = Stripe & !rx[i].restart_held & held(i) < Ring
    & (i = 0 -> plus(rx[0].next_capture, Pics - cad_next) < Ring + 1)
    & (i = 0 & rx[0].synced & rx[1].mode = Owing
       -> before(rx[0].next_capture, plus(rx[1].left_at, Ring + 1)))
  ==>
  var m: pic_t;
  begin
    if rx[i].apply_held & !before(rx[i].next_capture, rx[i].apply_pic) then
      assert rx[i].pending "apply without a pending set";
      m := rx[i].next_capture;
      rx[i].apply_held := false;
      undefine rx[i].apply_pic;
      rx[i].pending := false;
      rx[i].left_at := m;
      if rx[i].first_open = m then
        rx[i].mode := Done;
      else
        rx[i].mode := Owing;
      endif;
    endif;
    rx[i].next_capture := plus(rx[i].next_capture, 1);
    tidy();
  end;

  rule "take decision"
    on_link(i) & rx[i].count > 0 & !rx[i].restart_held
  ==>
  begin
    assert rx[i].head = rx[i].first_open "decisions taken out of order";
    assert before(rx[i].head, rx[i].next_capture) "decision of a picture not captured";
    rx[i].first_open := plus(rx[i].first_open, 1);
    rx[i].count := rx[i].count - 1;
    if rx[i].count = 0 then
      undefine rx[i].head;
    else
      rx[i].head := plus(rx[i].head, 1);
    endif;
    if rx[i].mode = Owing & rx[i].first_open = rx[i].left_at then
      rx[i].mode := Done;
      undefine rx[i].expect;
    endif;
    tidy();
  end;

  rule "take restart"
    rx[i].mode = Stripe & rx[i].restart_held
  ==>
  begin
    rx[i].restart_held := false;
    rx[i].next_capture := rx[i].restart_pic;
    rx[i].first_open := rx[i].restart_pic;
    undefine rx[i].restart_pic;
  end;

  -- Software brings a reset instance back into the set in use. A leader that
  -- is reset while the other instance still needs the link is committed into
  -- stripe mode again.
  rule "reset"
    !calm & rx[i].mode != Free
  ==>
  begin
    if i = 0 then
      if rx[1].mode = Free then
        free_inst(0);
      else
        reset_inst(0);
        reset_leader();
      endif;
    elsif leave_set then
      free_inst(1);
    else
      reset_inst(1);
    endif;
    tidy();
  end;
endruleset;

rule "calm"
  !calm
==>
begin
  calm := true;
end;

startstate
begin
  for i: inst_t do
    reset_inst(i);
  endfor;
  reset_leader();
  leave_set := false;
  calm := false;
end;

-- CHECKS
invariant "synced instances expect the same picture"
  (rx[0].mode = Stripe & rx[0].synced & rx[1].mode = Stripe & rx[1].synced)
  -> rx[0].expect = rx[1].expect;

invariant "queued decisions follow the head"
  forall i: inst_t do rx[i].count > 0 -> plus(rx[i].head, rx[i].count) = rx[i].expect endforall;

invariant "an instance holds at most a ring of pictures"
  forall i: inst_t do on_link(i) -> held(i) <= Ring endforall;

-- Without pads and resets every instance leaves stripe mode and settles every
-- picture it owes.
liveness "every instance leaves and owes nothing"
  !calm | forall i: inst_t do rx[i].mode = Free endforall;
