-- Notification retry and acknowledgement over Path 0, which keeps order but
-- can lose or duplicate any packet in flight.

const
  NumEvents : 6;   -- more events than sequence numbers, so the number wraps
  UpDepth   : 3;
  DownDepth : 3;

type
  event_t  : 0 .. NumEvents - 1;
  count_t  : 0 .. NumEvents;
  seq_t    : 0 .. 3;
  kind_t   : enum { Notif, HotPlug };
  times_t  : 0 .. 2;

  -- event is a ghost field: it names the event a packet belongs to and is
  -- only used by the checks
  msg_t : record
    kind  : kind_t;
    seq   : seq_t;
    event : event_t;
  end;

  up_t : record
    len  : 0 .. UpDepth;
    slot : array [0 .. UpDepth - 1] of msg_t;
  end;

  down_t : record
    len  : 0 .. DownDepth;
    slot : array [0 .. DownDepth - 1] of msg_t;
  end;

var
  -- router
  occurred    : count_t;
  sent        : count_t;
  outstanding : boolean;
  current     : event_t;
  cur_seq     : seq_t;
  next_seq    : seq_t;
  kinds       : array [event_t] of kind_t;
  retired     : array [event_t] of times_t;

  -- connection manager
  cm_seen     : boolean;
  cm_last_seq : seq_t;
  cm_next     : count_t;
  handled     : array [event_t] of times_t;

  -- Path 0
  up   : up_t;
  down : down_t;

procedure up_push(m : msg_t);
begin
  up.slot[up.len] := m;
  up.len := up.len + 1;
end;

procedure down_push(m : msg_t);
begin
  down.slot[down.len] := m;
  down.len := down.len + 1;
end;

procedure up_remove(i : 0 .. UpDepth - 1);
begin
  for j : 0 .. UpDepth - 2 do
    if j >= i & j + 1 < up.len then
      up.slot[j] := up.slot[j + 1];
    end;
  end;
  up.len := up.len - 1;
  undefine up.slot[up.len];
end;

procedure down_remove(i : 0 .. DownDepth - 1);
begin
  for j : 0 .. DownDepth - 2 do
    if j >= i & j + 1 < down.len then
      down.slot[j] := down.slot[j + 1];
    end;
  end;
  down.len := down.len - 1;
  undefine down.slot[down.len];
end;

startstate
begin
  occurred := 0;
  sent := 0;
  outstanding := false;
  undefine current;
  undefine cur_seq;
  next_seq := 0;
  undefine kinds;
  for e : event_t do
    retired[e] := 0;
    handled[e] := 0;
  end;
  cm_seen := false;
  undefine cm_last_seq;
  cm_next := 0;
  up.len := 0;
  undefine up.slot;
  down.len := 0;
  undefine down.slot;
end;

-- Events occur
ruleset k : kind_t do
  rule "event occurs"
    occurred < NumEvents
  ==>
  begin
    kinds[occurred] := k;
    occurred := occurred + 1;
  end;
end;

-- Router sends the next event
rule "router sends event"
  !outstanding & sent < occurred & up.len < UpDepth
==>
var m : msg_t;
begin
  current := sent;
  cur_seq := next_seq;
  next_seq := (next_seq + 1) % 4;
  sent := sent + 1;
  outstanding := true;
  m.kind := kinds[current];
  m.seq := cur_seq;
  m.event := current;
  up_push(m);
end;

-- Retransmit timer expires
rule "router retransmits"
  outstanding & up.len < UpDepth
==>
var m : msg_t;
begin
  m.kind := kinds[current];
  m.seq := cur_seq;
  m.event := current;
  up_push(m);
end;

-- Router takes an acknowledgement
rule "router takes acknowledgement"
  down.len > 0
==>
var m : msg_t;
begin
  m := down.slot[0];
  down_remove(0);
  if outstanding & m.kind = kinds[current] & m.seq = cur_seq then
    assert m.event = current "stale acknowledgement retires a newer event";
    assert retired[current] = 0 "event retired twice";
    retired[current] := retired[current] + 1;
    outstanding := false;
    undefine current;
    undefine cur_seq;
  end;
end;

-- CM takes an event, acts on it once and acknowledges every copy
rule "CM takes event"
  up.len > 0 & down.len < DownDepth
==>
var m : msg_t;
begin
  m := up.slot[0];
  up_remove(0);
  if cm_seen & m.seq = cm_last_seq then
    assert handled[m.event] = 1 "copy of an event the CM has not handled";
  else
    assert m.event = cm_next "CM sees events out of order";
    assert handled[m.event] = 0 "CM handles an event twice";
    handled[m.event] := 1;
    cm_next := cm_next + 1;
    cm_seen := true;
    cm_last_seq := m.seq;
  end;
  down_push(m);
end;

-- Path 0 loses or duplicates a packet
ruleset i : 0 .. UpDepth - 1 do
  rule "lose event packet"
    i < up.len
  ==>
  begin
    up_remove(i);
  end;

  rule "duplicate event packet"
    i < up.len & up.len < UpDepth
  ==>
  begin
    for j := UpDepth - 1 to 1 by -1 do
      if j > i & j <= up.len then
        up.slot[j] := up.slot[j - 1];
      end;
    end;
    up.len := up.len + 1;
  end;
end;

ruleset i : 0 .. DownDepth - 1 do
  rule "lose acknowledgement"
    i < down.len
  ==>
  begin
    down_remove(i);
  end;

  rule "duplicate acknowledgement"
    i < down.len & down.len < DownDepth
  ==>
  begin
    for j := DownDepth - 1 to 1 by -1 do
      if j > i & j <= down.len then
        down.slot[j] := down.slot[j - 1];
      end;
    end;
    down.len := down.len + 1;
  end;
end;

-- Every event retired and Path 0 empty: the run is over. Deadlock detection
-- reports any other state in which no rule is enabled.
rule "run finished"
  occurred = NumEvents & sent = NumEvents & !outstanding & up.len = 0 & down.len = 0
==>
begin
end;

invariant "retired only after the CM handled it"
  forall e : event_t do
    retired[e] = 1 -> handled[e] = 1
  end;

invariant "events go out in order, one at a time"
  forall e : event_t do
    (retired[e] = 1 -> e < sent) &
    (outstanding -> (e < current -> retired[e] = 1))
  end;

liveness "every event retired"
  occurred = NumEvents & sent = NumEvents & !outstanding;
