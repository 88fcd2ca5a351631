-- Decision link messages, cut down to the leader and one other instance.

const
  Pics: 32;   -- picture numbers wrap at this count
  Half: 16;   -- window of "before" in serial arithmetic
  Gap: 5;     -- restart picture after the flagged one, Ring + 1
  Depth: 4;   -- decision queue of an instance
  Ring: 4;    -- captured pictures an instance holds undecided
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
  ResetRecord: true;      -- false: a reset leader sends no reset record
  FlagAfterLeave: true;   -- false: the former leader ignores the restart bit after its apply
  DropAfterSettle: true;  -- false: records of settled pictures still wait for their upstream records
  SettleHeldAtReset: true; -- false: an instance holding an apply settles only at its next start of picture
  StatsResetRecord: true; -- false: a reset instance sends no reset record on the statistics link
  ResetBitKept: true;     -- false: a restart drops the bit of a reset record not yet passed on

type
  pic_t: 0..Pics-1;
  inst_t: 0..Insts-1;
  count_t: 0..Depth;
  kind_t: enum { Decision, Apply, Restart, Reset };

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
    settled: boolean;      -- owes nothing more from the link, the rest are video
    apply_now: boolean;    -- takes its apply at the next start of picture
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
  apply_sent: boolean;     -- the leader has sent the apply of that set
  up_cut: boolean;         -- no more upstream records of the leader's numbering
  up_end: pic_t;           -- first picture without an upstream record
  up_flag: boolean;        -- the leader holds a flagged upstream record
  up_due: boolean;         -- the reset record of the follower is on the way
  up_keep: boolean;        -- the flag held is that of a reset record
  reset_bit: boolean;      -- the leader holds the reset record of a follower in stripe mode
  leader_restarted: boolean; -- the leader has taken a restart since it entered stripe mode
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
         | ((rx[i].mode = Owing | rx[i].mode = Done) & !rx[i].stale & !rx[i].settled);
end;

function unsynced_on_link(): boolean;
begin
  return exists i: inst_t do rx[i].mode = Stripe & !rx[i].synced endexists;
end;

-- STATISTICS CHAIN
-- The follower is first in the chain and sends the record of a picture when
-- it captures it, so the leader has the upstream record of every picture the
-- follower has captured in the same numbering.
function up_has(p: pic_t): boolean;
begin
  if up_cut then
    return before(p, up_end);
  elsif rx[1].mode = Stripe & rx[1].synced then
    return before(p, rx[1].next_capture);
  else
    return true;
  endif;
end;

-- End of the leader's stripe pictures
function stripe_end(): pic_t;
begin
  if rx[0].mode = Stripe then
    return rx[0].next_capture;
  else
    return rx[0].left_at;
  endif;
end;

-- Own records of the leader that wait for upstream records no one sends
function records_stuck(): boolean;
begin
  return rx[0].mode = Owing & up_cut & before(up_end, rx[0].left_at);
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
  rx[i].settled := false;
  rx[i].apply_now := false;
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
  up_cut := false;
  undefine up_end;
  up_flag := false;
  up_due := false;
  up_keep := false;
  reset_bit := false;
  leader_restarted := false;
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

-- Drop what no longer bears on the link, to keep the states few. A leader
-- left alone in stripe mode before its apply is the model without changes of
-- mode.
procedure tidy();
begin
  for i: inst_t do
    if rx[i].mode = Owing & rx[i].settled & rx[i].count = 0 & !(i = 0 & records_stuck()) then
      free_inst(i);
    endif;
  endfor;
  if rx[0].mode = Done then
    free_inst(0);
  endif;
  if rx[1].mode = Done then
    if !(in_epoch(0) & in_epoch(1)) | (rx[0].mode = Stripe & !before(bound(0), rx[1].left_at)) then
      free_inst(1);
    endif;
  endif;
  if rx[0].mode = Stripe & rx[1].mode = Free & !apply_sent then
    free_inst(0);
  endif;
  if rx[0].mode = Free then
    free_leader();
  endif;
end;

-- LEAVING STRIPE MODE
-- The set that clears LINK is applied with the next picture to start, and
-- the pictures before it without a decision are owed.
procedure leave(i: inst_t; settle: boolean);
var m: pic_t;
begin
  assert rx[i].pending "apply without a pending set";
  m := rx[i].next_capture;
  rx[i].apply_held := false;
  undefine rx[i].apply_pic;
  rx[i].apply_now := false;
  rx[i].pending := false;
  rx[i].left_at := m;
  if rx[i].first_open = m then
    rx[i].mode := Done;
  else
    rx[i].mode := Owing;
    rx[i].settled := settle;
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
      if kind = Reset then
        cover "reset record meets a held apply" rx[i].apply_held;
        cover "reset record meets a held apply and restart" rx[i].apply_held & rx[i].restart_held;
        if rx[i].apply_held & SettleHeldAtReset & !rx[i].restart_held then
          leave(i, true);
        elsif rx[i].apply_held then
          rx[i].apply_now := true;
        endif;
      elsif kind = Restart then
        assert rx[0].mode = Stripe | !rx[i].apply_held | !before(pic, rx[i].apply_pic)
          "restart of a former leader before the apply picture";
        rx[i].synced := true;
        rx[i].expect := pic;
        clear_queue(i);
        rx[i].restart_held := true;
        rx[i].restart_pic := pic;
      elsif rx[i].synced then
        if kind = Apply then
          rx[i].apply_held := true;
          rx[i].apply_pic := pic;
        else
          queue_decision(i, pic);
        endif;
      endif;

    case Owing:
      if rx[i].settled then
      elsif kind = Reset then
        cover "reset record settles an owing instance" true;
        cover "reset record keeps queued decisions" rx[i].count > 0;
        rx[i].settled := true;
      elsif kind = Restart then
        if !SettleAtRestart then
          rx[i].stale := true;
        elsif i = 0 & !DropAfterSettle & (up_cut | (rx[1].mode = Stripe & rx[1].synced)) then
          if !up_cut then
            up_cut := true;
            up_end := rx[1].next_capture;
          endif;
          rx[0].settled := true;
          clear_queue(0);
        else
          cover "settle drops records of owed pictures" i = 0 & records_stuck();
          free_inst(i);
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
  apply_sent := true;
  receive(Apply, n);
  tidy();
end;

-- The chain record of a picture has passed every instance before the
-- detector decides it, and a flagged one has made its request by then. A
-- former leader sends only pictures before m. Decisions that the leader
-- drops need no record, which stands for its detector skipping them.
rule "send decision"
  on_link(0) & !restart_pend & !apply_pend & before(cad_next, rx[0].next_capture)
  & (unsynced_on_link() -> (filter_on & before(cad_next, filter_pic)))
  & (rx[0].mode = Owing -> before(cad_next, rx[0].left_at))
  & (rx[0].synced -> (rx[1].mode = Stripe & rx[1].synced -> !rx[1].restart_held))
  & ((rx[0].synced & !(filter_on & before(cad_next, filter_pic))) -> up_has(cad_next))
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
procedure request(n: pic_t);
begin
  if !restart_pend & !(filter_on & before(n, filter_pic)) then
    restart_pend := true;
    restart_req_pic := n;
  endif;
end;

-- A flagged chain record reaches the leader before its decision, and only
-- once the upstream record of its picture has arrived. Once calm, only an
-- instance that has not taken its first restart flags its records, and the
-- reset record of a follower may still be held, also across a restart.
ruleset n: pic_t do
  rule "restart request"
    on_link(0) & !restart_pend & !before(n, cad_next) & before(n, rx[0].next_capture)
    & (rx[0].synced -> up_has(n))
    & (rx[0].mode = Owing -> (FlagAfterLeave & !rx[0].settled & before(n, rx[0].left_at)))
    & (!calm | unsynced_on_link() | reset_bit)
  ==>
  begin
    reset_bit := false;
    request(n);
  end;
endruleset;

-- A follower reset once the apply has been sent is standalone, numbers its
-- pictures afresh and never flags them, so its reset record is the last
-- flagged record the leader gets from it. Records of its new numbering are
-- taken as never matching a picture the leader waits for. Before calm, pads
-- of a follower that has renumbered at a restart flag its records.
rule "upstream flag"
  up_cut & !up_flag & (up_due | (!calm & rx[1].mode = Stripe))
==>
begin
  up_flag := true;
  up_keep := up_due & ResetBitKept;
  up_due := false;
end;

-- The held bit lets the next own record of a stripe picture go without its
-- upstream record, and the chain record asks for a restart.
rule "flagged record"
  up_cut & up_flag & on_link(0) & before(up_end, stripe_end())
  & (rx[0].mode = Stripe | FlagAfterLeave)
==>
var n: pic_t;
begin
  n := up_end;
  up_end := plus(up_end, 1);
  up_flag := false;
  up_keep := false;
  if rx[0].mode = Stripe | !rx[0].settled then
    cover "flagged record from a reset follower, leader in stripe mode" rx[0].mode = Stripe & !restart_pend;
    cover "flagged record from a reset follower, leader owes" rx[0].mode = Owing & !restart_pend;
    request(n);
  endif;
  tidy();
end;

-- Software commits the set that clears LINK in the follower, then in the
-- leader, and again in a leader brought back into stripe mode after a reset.
rule "leave commit"
  rx[0].mode = Stripe & rx[0].synced & !rx[0].pending & !apply_pend
  & (LeaveWhenSynced
     -> forall i: inst_t do rx[i].mode = Stripe -> (rx[i].synced & !rx[i].restart_held) endforall)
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
  -- of the m of a follower that owes, so that the picture numbers do not wrap.
  rule "capture"
    rx[i].mode = Stripe & !rx[i].restart_held & held(i) < Ring
    & (i = 0 -> plus(rx[0].next_capture, Pics - cad_next) < Ring + 1)
    & (i = 0 & rx[0].synced & rx[1].mode = Owing
       -> before(rx[0].next_capture, plus(rx[1].left_at, Ring + 1)))
  ==>
  begin
    if rx[i].apply_held & (rx[i].apply_now | !before(rx[i].next_capture, rx[i].apply_pic)) then
      leave(i, rx[i].apply_now);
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
    -- The first restart since stripe mode was entered also drops the bit of
    -- a reset record, which the leader's own flagged records asked for.
    cover "reset record kept across a restart" i = 0 & up_cut & up_keep & up_flag & leader_restarted;
    if i = 0 & up_cut & !(up_keep & leader_restarted) then
      up_flag := false;
      up_keep := false;
      if before(up_end, rx[0].restart_pic) then
        up_end := rx[0].restart_pic;
      endif;
    endif;
    if i = 0 then
      if !leader_restarted then
        reset_bit := false;
      endif;
      leader_restarted := true;
    endif;
    rx[i].restart_held := false;
    rx[i].next_capture := rx[i].restart_pic;
    rx[i].first_open := rx[i].restart_pic;
    undefine rx[i].restart_pic;
  end;

  -- Software brings a reset instance back into the set in use. A leader that
  -- is reset before its leaving apply is committed into stripe mode again,
  -- and after it standalone. A follower reset once LINK is being cleared is
  -- committed standalone.
  rule "reset"
    !calm & rx[i].mode != Free
  ==>
  begin
    if i = 0 then
      if apply_sent | rx[1].mode = Free then
        free_inst(0);
      else
        reset_inst(0);
        reset_leader();
      endif;
      if ResetRecord then
        receive(Reset, 0);
      endif;
    elsif leave_set then
      cover "follower reset after its apply" rx[1].mode = Owing & on_link(0);
      if apply_sent & rx[1].mode = Stripe & rx[1].synced & on_link(0) then
        cover "follower reset while the leader holds the apply" rx[0].mode = Stripe;
        cover "follower reset while the leader owes" rx[0].mode = Owing;
        up_cut := true;
        if rx[1].restart_held then
          up_end := rx[1].restart_pic;
        else
          up_end := rx[1].next_capture;
        endif;
        up_due := StatsResetRecord;
      endif;
      free_inst(1);
    else
      reset_inst(1);
      reset_bit := StatsResetRecord;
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
  apply_sent := false;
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
-- picture it owes. The properties are split to tell the hangs apart.
liveness "records of settled pictures are sent or dropped"
  !calm | !(rx[0].mode = Owing & rx[0].settled & records_stuck());

liveness "the former leader settles what it owes"
  !calm | rx[0].mode != Owing;

liveness "the leader leaves and owes nothing"
  !calm | rx[0].mode = Free;

liveness "the follower leaves and owes nothing"
  !calm | rx[1].mode = Free;
