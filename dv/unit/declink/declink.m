-- Decision link messages, cut down to the leader and one other instance.

const
  Pics: 16;   -- picture numbers wrap at this count
  Half: 8;    -- window of "before" in serial arithmetic
  Gap: 3;     -- restart picture after the flagged one, Depth + 1
  Depth: 2;   -- decision queue of an instance
  Insts: 2;   -- instance 0 is the leader

type
  pic_t: 0..Pics-1;
  inst_t: 0..Insts-1;
  count_t: 0..Depth;
  kind_t: enum { Decision, Apply, Restart };

  rx_t: record
    synced: boolean;       -- a restart arrived since reset
    expect: pic_t;         -- picture of the next decision
    count: count_t;        -- decisions queued
    head: pic_t;           -- oldest queued decision
    apply_held: boolean;
    restart_held: boolean;
    restart_pic: pic_t;
    taken_any: boolean;    -- the sequencer took a decision since the last restart
    last_taken: pic_t;
    next_capture: pic_t;   -- number of the next captured picture
  end;

var
  rx: array [inst_t] of rx_t;
  cad_next: pic_t;         -- next decision of the leader's detector
  filter_on: boolean;
  filter_pic: pic_t;
  restart_pend: boolean;
  restart_req_pic: pic_t;
  apply_pend: boolean;

function before(a: pic_t; b: pic_t): boolean;
begin
  return (a + Pics - b) % Pics >= Half;
end;

function plus(a: pic_t; b: 0..Pics): pic_t;
begin
  return (a + b) % Pics;
end;

procedure reset_rx(i: inst_t);
begin
  rx[i].synced := false;
  rx[i].expect := 0;
  rx[i].count := 0;
  undefine rx[i].head;
  rx[i].apply_held := false;
  rx[i].restart_held := false;
  undefine rx[i].restart_pic;
  rx[i].taken_any := false;
  undefine rx[i].last_taken;
  rx[i].next_capture := 0;
end;

procedure reset_leader();
begin
  cad_next := 0;
  filter_on := false;
  undefine filter_pic;
  restart_pend := false;
  undefine restart_req_pic;
  apply_pend := false;
end;

-- RECEIVE
-- Every instance takes the same record in the same cycle.
procedure receive(kind: kind_t; pic: pic_t);
begin
  for i: inst_t do
    if kind = Restart then
      rx[i].synced := true;
      rx[i].expect := pic;
      rx[i].count := 0;
      rx[i].restart_held := true;
      rx[i].restart_pic := pic;
      rx[i].taken_any := false;
      undefine rx[i].last_taken;
      undefine rx[i].head;
    elsif rx[i].synced then
      if kind = Apply then
        assert !rx[i].apply_held "apply while one is held";
        rx[i].apply_held := true;
      else
        assert pic = rx[i].expect "decision out of order";
        assert rx[i].count < Depth "decision queue full";
        if rx[i].count = 0 then
          rx[i].head := pic;
        endif;
        rx[i].count := rx[i].count + 1;
        rx[i].expect := plus(pic, 1);
      endif;
    endif;
  endfor;
end;

-- SEND
-- One record per cycle: restart, then apply, then a decision.
rule "send restart"
  restart_pend
==>
var r: pic_t;
begin
  r := plus(restart_req_pic, Gap);
  restart_pend := false;
  undefine restart_req_pic;
  filter_on := true;
  filter_pic := r;
  receive(Restart, r);
end;

rule "send apply"
  !restart_pend & apply_pend
==>
begin
  apply_pend := false;
  receive(Apply, 0);
end;

-- The detector decides only pictures every synced instance has room for,
-- which the buffer rings guarantee in the design.
rule "send decision"
  !restart_pend & !apply_pend & before(cad_next, rx[0].next_capture)
  & forall i: inst_t do !(rx[i].synced & rx[i].expect = cad_next & rx[i].count = Depth) endforall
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
end;

-- LEADER REQUESTS
-- A flagged statistics record reaches the leader before its decision.
ruleset n: pic_t do
  rule "restart request"
    !restart_pend & !before(n, cad_next) & before(n, rx[0].next_capture)
  ==>
  begin
    if !(filter_on & before(n, filter_pic)) then
      restart_pend := true;
      restart_req_pic := n;
    endif;
  end;
endruleset;

-- Software commits again only after every instance applied the last set.
rule "apply request"
  !apply_pend & forall i: inst_t do !rx[i].apply_held endforall
==>
begin
  apply_pend := true;
end;

-- SEQUENCERS
-- The leader captures at most Depth pictures ahead of its detector, and
-- takes a held restart before it starts the next picture.
rule "capture"
  plus(rx[0].next_capture, Pics - cad_next) < Depth + 1 & !rx[0].restart_held
==>
begin
  rx[0].next_capture := plus(rx[0].next_capture, 1);
end;

ruleset i: inst_t do

  rule "take decision"
    rx[i].count > 0
  ==>
  begin
    if rx[i].taken_any then
      assert rx[i].head = plus(rx[i].last_taken, 1) "decisions taken out of order";
    endif;
    rx[i].taken_any := true;
    rx[i].last_taken := rx[i].head;
    rx[i].count := rx[i].count - 1;
    if rx[i].count = 0 then
      undefine rx[i].head;
    else
      rx[i].head := plus(rx[i].head, 1);
    endif;
  end;

  rule "take restart"
    rx[i].restart_held
  ==>
  begin
    rx[i].restart_held := false;
    rx[i].next_capture := rx[i].restart_pic;
    undefine rx[i].restart_pic;
  end;

  rule "take apply"
    rx[i].apply_held
  ==>
  begin
    rx[i].apply_held := false;
  end;

  rule "reset"
    true
  ==>
  begin
    reset_rx(i);
    if i = 0 then
      reset_leader();
    endif;
  end;
endruleset;

startstate
begin
  for i: inst_t do
    reset_rx(i);
  endfor;
  reset_leader();
end;

-- CHECKS
invariant "synced instances expect the same picture"
  (rx[0].synced & rx[1].synced) -> rx[0].expect = rx[1].expect;

invariant "queued decisions follow the head"
  forall i: inst_t do rx[i].count > 0 -> plus(rx[i].head, rx[i].count) = rx[i].expect endforall;
