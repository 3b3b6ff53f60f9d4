-- Credit protocol of one lane link, one direction: the sender (egress of one
-- router) and the receiver (ingress and packet buffer of its partner).
-- Path A has dedicated credits and may use the shared pool, path B uses the
-- pool only. The receiver grants no more than its dedicated cells. The link
-- can enter Link Recovery or go down with packets and records in flight,
-- either router can lose its upstream port, and the connection manager
-- removes and revalidates paths under traffic.

const
  NumHops     : 2;    -- HopIDs 1 (path A) and 2 (path B)
  Pool        : 2;    -- shared cells
  Dedicated   : 1;    -- store cells less the reserve and the pool
  PcaA        : 1;    -- dedicated cells of path A
  PcaB        : 0;
  BufDepth    : 1;    -- sender output buffer, packets
  PktDepth    : 1;    -- packets on the link
  RecDepth    : 2;    -- credit records on the link
  MaxRecovery : 1;    -- Link Recovery entries not requested by the router
  MaxDown     : 1;    -- link down events
  MaxLoss     : 1;    -- upstream losses, at either end
  MaxPoison   : 1;    -- poisoned packets
  MaxRemove   : 1;    -- CM removals per path and end
  Realloc     : 0;    -- 1 lets the CM revalidate a path with one cell less or up to two more
  OldGrants   : 0;    -- 1 grants the target without regard to room, the rule before committed cells
  MaxIdle     : 0;    -- paths that the partner may leave idle for good

type
  hop_t    : 1 .. NumHops;
  cnt_t    : 0 .. 7;
  credit_t : -6 .. 6;
  op_t     : enum { Add, Set, SharedSet, Sync, SyncDone, Release };
  link_t   : enum { Up, Settling, Recovery, Down };

  rec_t : record
    op    : op_t;
    hop   : hop_t;
    count : cnt_t;
    held  : cnt_t;
    gone  : boolean;     -- SET or SYNC of a removed path
  end;

  pkt_t : record
    hop    : hop_t;
    poison : boolean;
    ded    : boolean;    -- debited against a dedicated credit
    stale  : boolean;    -- sent on an allocation that a SET of a removed path ended
    old    : boolean;    -- debited before the sender took the last SET or SYNC of its HopID
  end;

  wire_t : record
    hop   : hop_t;
    ded   : boolean;
    stale : boolean;
    old   : boolean;
  end;

var
  link : link_t;
  lr_pending : boolean;      -- the router asked for Link Recovery

  -- sender
  synced    : boolean;
  syncing   : boolean;                    -- SHARED_SET taken, SYNC_DONE not yet
  hop_sync  : array [hop_t] of boolean;
  c         : array [hop_t] of credit_t;
  alloc     : array [hop_t] of cnt_t;
  shared    : credit_t;
  decision  : record valid : boolean; hop : hop_t; ded : boolean; stale : boolean; old : boolean; end;
  obuf_len  : 0 .. BufDepth;
  obuf      : array [0 .. BufDepth - 1] of pkt_t;
  flow      : array [hop_t] of boolean;   -- upstream hop of the path is set up

  -- link
  pkt_len : 0 .. PktDepth;
  pkts    : array [0 .. PktDepth - 1] of wire_t;
  rec_len : 0 .. RecDepth;
  recs    : array [0 .. RecDepth - 1] of rec_t;

  -- receiver
  valid    : array [hop_t] of boolean;
  rx_cfg   : array [hop_t] of cnt_t;     -- Path Credits Allocated as written
  rx_pca   : array [hop_t] of cnt_t;     -- the value the shared count is kept against
  rx_bound : array [hop_t] of cnt_t;     -- allocation the partner may still act on
  rx_hold  : array [hop_t] of boolean;   -- bound kept until a SET or SYNC covers it
  rx_grant : array [hop_t] of cnt_t;     -- count of the last SET or SYNC sent
  rx_fresh : array [hop_t] of boolean;   -- no SET sent since the last path change event
  shared_cnt : cnt_t;                    -- shared cells, kept by increments as the RTL does
  live     : array [hop_t] of cnt_t;     -- cells on the path's queue
  detached : array [hop_t] of cnt_t;     -- cells of a removed queue not yet freed
  ret      : array [hop_t] of cnt_t;     -- credits waiting to be returned
  set_due  : array [hop_t] of boolean;
  release_owed : array [hop_t] of boolean; -- a RELEASE is owed for the last SET or SYNC
  resync   : 0 .. NumHops + 2;           -- 0 idle, 1 SHARED_SET, 1+h SYNC(h), NumHops+2 SYNC_DONE

  -- environment budgets
  recoveries : 0 .. MaxRecovery;
  downs      : 0 .. MaxDown;
  losses     : 0 .. MaxLoss;
  poisons    : 0 .. MaxPoison;
  removals   : array [hop_t] of 0 .. MaxRemove;
  tx_removals : array [hop_t] of 0 .. MaxRemove;
  idle       : array [hop_t] of boolean;  -- the partner sends nothing more on h

function pca(h : hop_t) : cnt_t;
begin
  return rx_pca[h];
end;

function occ(h : hop_t) : cnt_t;
begin
  return live[h] + detached[h];
end;

function total_occ() : cnt_t;
var n : cnt_t;
begin
  n := 0;
  for h : hop_t do n := n + occ(h); end;
  return n;
end;

function target(h : hop_t) : cnt_t;
begin
  if valid[h] then return rx_cfg[h]; else return 0; end;
end;

function others_target(h : hop_t) : cnt_t;
var n : cnt_t;
begin
  n := 0;
  for g : hop_t do
    if g != h then n := n + target(g); end;
  end;
  return n;
end;

-- Most cells the partner can fill on h with what it was granted
function committed(h : hop_t) : cnt_t;
begin
  if rx_bound[h] > rx_grant[h] then return rx_bound[h]; else return rx_grant[h]; end;
end;

function committed_sum() : cnt_t;
var n : cnt_t;
begin
  n := 0;
  for h : hop_t do n := n + committed(h); end;
  return n;
end;

-- The limit is the larger of the written allocation and the bound
function limit(h : hop_t) : cnt_t;
begin
  if rx_bound[h] > rx_cfg[h] then return rx_bound[h]; else return rx_cfg[h]; end;
end;

-- Classification takes the larger of the limit and the allocation the shared
-- count is kept against
function ded_limit(h : hop_t) : cnt_t;
begin
  if limit(h) > rx_pca[h] then return limit(h); else return rx_pca[h]; end;
end;

-- An empty invalid queue takes the limit when it is validated, so its kept
-- allocation is cleared to merge states
procedure queue_tidy(h : hop_t);
begin
  if !valid[h] & occ(h) = 0 then rx_pca[h] := 0; end;
end;

-- The kept allocation takes the limit only where no cell of h is above
-- either, so the shared count does not move
procedure pca_follow(h : hop_t);
begin
  if occ(h) <= rx_pca[h] & occ(h) <= limit(h) then rx_pca[h] := limit(h); end;
end;

-- A SET or SYNC that the written allocation covers releases the bound, and
-- one above it holds the bound at its value
procedure bound_announce(h : hop_t; a : cnt_t);
begin
  if a > rx_cfg[h] then
    if a > rx_bound[h] then rx_bound[h] := a; end;
    rx_hold[h] := true;
  else
    rx_hold[h] := false;
  end;
end;

function shared_used() : cnt_t;
var s : cnt_t;
begin
  s := 0;
  for h : hop_t do
    if occ(h) > pca(h) then s := s + occ(h) - pca(h); end;
  end;
  return s;
end;

function neg(x : credit_t) : credit_t;
begin
  if x < 0 then return -x; else return 0; end;
end;

function pending(h : hop_t) : cnt_t;
var n : cnt_t;
begin
  n := 0;
  for i : 0 .. BufDepth - 1 do
    if i < obuf_len then
      if obuf[i].hop = h then n := n + 1; end;
    end;
  end;
  if decision.valid then
    if decision.hop = h then n := n + 1; end;
  end;
  return n;
end;

function on_link(h : hop_t) : cnt_t;
var n : cnt_t;
begin
  n := 0;
  for i : 0 .. PktDepth - 1 do
    if i < pkt_len then
      if pkts[i].hop = h then n := n + 1; end;
    end;
  end;
  return n;
end;

function min(a : credit_t; b : credit_t) : credit_t;
begin
  if a < b then return a; else return b; end;
end;

procedure rec_push(op : op_t; h : hop_t; n : cnt_t; held : cnt_t);
begin
  recs[rec_len].op := op;
  recs[rec_len].hop := h;
  recs[rec_len].count := n;
  recs[rec_len].held := held;
  recs[rec_len].gone := (op = Set | op = Sync) & !valid[h] & Realloc = 1;
  rec_len := rec_len + 1;
end;

procedure rec_pop();
begin
  for j : 0 .. RecDepth - 1 do
    if j + 1 < rec_len then recs[j] := recs[j + 1]; end;
  end;
  rec_len := rec_len - 1;
  undefine recs[rec_len];
end;

procedure pkt_pop();
begin
  for j : 0 .. PktDepth - 1 do
    if j + 1 < pkt_len then pkts[j] := pkts[j + 1]; end;
  end;
  pkt_len := pkt_len - 1;
  undefine pkts[pkt_len];
end;

procedure obuf_pop();
begin
  for j : 0 .. BufDepth - 1 do
    if j + 1 < obuf_len then obuf[j] := obuf[j + 1]; end;
  end;
  obuf_len := obuf_len - 1;
  undefine obuf[obuf_len];
end;

-- Packets the partner sent on an allocation that a SET or SYNC of a removed
-- path ends, before that record reaches it
procedure mark_stale(h : hop_t);
begin
  if decision.valid then
    if decision.hop = h then decision.stale := true; end;
  end;
  for i : 0 .. BufDepth - 1 do
    if i < obuf_len then
      if obuf[i].hop = h then obuf[i].stale := true; end;
    end;
  end;
  for i : 0 .. PktDepth - 1 do
    if i < pkt_len then
      if pkts[i].hop = h then pkts[i].stale := true; end;
    end;
  end;
end;

function withdrawn(h : hop_t) : boolean;
begin
  for i : 0 .. RecDepth - 1 do
    if i < rec_len then
      if recs[i].gone & recs[i].hop = h then return true; end;
    end;
  end;
  return false;
end;

function grant_on_link(h : hop_t) : boolean;
begin
  for i : 0 .. RecDepth - 1 do
    if i < rec_len then
      if (recs[i].op = Set | recs[i].op = Sync) & recs[i].hop = h then return true; end;
    end;
  end;
  return false;
end;

-- Packets in flight when the sender takes the last SET or SYNC of h were
-- debited on an allocation that it may replace
procedure mark_old(h : hop_t; old : boolean);
begin
  if decision.valid then
    if decision.hop = h then decision.old := old; end;
  end;
  for i : 0 .. BufDepth - 1 do
    if i < obuf_len then
      if obuf[i].hop = h then obuf[i].old := old; end;
    end;
  end;
  for i : 0 .. PktDepth - 1 do
    if i < pkt_len then
      if pkts[i].hop = h then pkts[i].old := old; end;
    end;
  end;
end;

function old_in_flight(h : hop_t) : boolean;
begin
  if decision.valid then
    if decision.hop = h & decision.old then return true; end;
  end;
  for i : 0 .. BufDepth - 1 do
    if i < obuf_len then
      if obuf[i].hop = h & obuf[i].old then return true; end;
    end;
  end;
  for i : 0 .. PktDepth - 1 do
    if i < pkt_len then
      if pkts[i].hop = h & pkts[i].old then return true; end;
    end;
  end;
  return false;
end;

-- The marks matter only while a RELEASE is owed and its SET or SYNC has been
-- taken, so they are cleared otherwise to merge states
procedure release_drop(h : hop_t);
begin
  release_owed[h] := false;
  mark_old(h, false);
end;

-- Credit comes back to the sender: ADD record or refund
procedure give_back(h : hop_t; n : cnt_t);
begin
  if hop_sync[h] then
    shared := shared + min(n, neg(c[h]));
    c[h] := c[h] + n;
  end;
end;

procedure sender_clear();
begin
  synced := false;
  syncing := false;
  for h : hop_t do
    hop_sync[h] := false;
    c[h] := 0;
    alloc[h] := 0;
  end;
  shared := 0;
  decision.valid := false;
  undefine decision.hop;
  undefine decision.ded;
  undefine decision.stale;
  undefine decision.old;
  obuf_len := 0;
  undefine obuf;
end;

-- The counters of a HopID that is not synced are set afresh by its SYNC,
-- so they are cleared to merge states
procedure sender_unsync();
begin
  synced := false;
  syncing := false;
  for h : hop_t do
    hop_sync[h] := false;
    c[h] := 0;
    alloc[h] := 0;
  end;
  shared := 0;
end;

-- A RELEASE of a valid path whose bound is held or already within the
-- cells it holds and owes changes nothing, now or later. ADDs take the same
-- count off both sides, arrivals only add cells, and only an event or a SET
-- or SYNC raises the bound again.
procedure release_tidy(h : hop_t);
begin
  if valid[h] & (rx_hold[h] | rx_bound[h] <= occ(h) + ret[h]) then release_drop(h); end;
end;

-- A bound at or below the grant of a path that owes no SET changes neither
-- L(h) nor K(h), and the next event raises it to the grant anyway, so it is
-- cleared to merge states. A hold or a RELEASE on a zero bound changes
-- nothing either.
procedure bound_tidy(h : hop_t);
begin
  if valid[h] & !set_due[h] & rx_bound[h] <= rx_grant[h] then rx_bound[h] := 0; end;
  if rx_bound[h] = 0 then
    rx_hold[h] := false;
    release_drop(h);
  end;
  release_tidy(h);
end;

-- A path change event keeps the granted allocation until a SET replaces it
procedure bound_event(h : hop_t);
begin
  if rx_grant[h] > rx_bound[h] then rx_bound[h] := rx_grant[h]; end;
  rx_hold[h] := true;
  set_due[h] := true;
  rx_fresh[h] := true;
  release_drop(h);
  bound_tidy(h);
end;

-- The reader may still hold keep cells of the queue, which it frees as
-- dequeues and not as flushes
procedure receiver_remove(h : hop_t; keep : cnt_t);
begin
  bound_event(h);
  valid[h] := false;
  detached[h] := detached[h] + live[h] - keep;
  live[h] := keep;
  queue_tidy(h);
end;

-- Every record the receiver presents moves G(h) and B(h)
procedure bound_record(op : op_t; h : hop_t; n : cnt_t);
begin
  switch op
  case Add:
    if !rx_hold[h] & valid[h] then
      if n >= rx_bound[h] then rx_bound[h] := 0; else rx_bound[h] := rx_bound[h] - n; end;
    end;
  case Release:
    if !rx_hold[h] & valid[h] & occ(h) + n < rx_bound[h] then rx_bound[h] := occ(h) + n; end;
  else
    rx_grant[h] := n;
    bound_announce(h, n);
    release_drop(h);
    release_owed[h] := true;
  end;

  -- An invalid path takes no new cell. Only a smaller allocation can leave
  -- a stale packet without a cell, so the other configurations do not mark
  -- stale packets and every overflow drop stays an error there.
  if !valid[h] then
    if occ(h) < rx_bound[h] then rx_bound[h] := occ(h); end;
    rx_hold[h] := false;
    if (op = Set | op = Sync) & Realloc = 1 then mark_stale(h); end;
  end;
  bound_tidy(h);
end;

procedure rx_record(op : op_t; h : hop_t; n : cnt_t; held : cnt_t);
begin
  rec_push(op, h, n, held);
  bound_record(op, h, n);
end;

startstate
begin
  -- link up and both paths granted in full, idle
  link := Up;
  lr_pending := false;
  sender_clear();
  synced := true;
  for h : hop_t do hop_sync[h] := true; end;
  shared := Pool;
  c[1] := PcaA;
  c[2] := PcaB;
  alloc[1] := PcaA;
  alloc[2] := PcaB;
  shared_cnt := 0;
  rx_pca[1] := PcaA;
  rx_pca[2] := PcaB;
  rx_cfg[1] := PcaA;
  rx_cfg[2] := PcaB;
  rx_grant[1] := PcaA;
  rx_grant[2] := PcaB;
  for h : hop_t do
    flow[h] := true;
    valid[h] := true;
    rx_bound[h] := 0;
    rx_hold[h] := false;
    rx_fresh[h] := false;
    live[h] := 0;
    detached[h] := 0;
    ret[h] := 0;
    set_due[h] := false;
    release_owed[h] := false;
    removals[h] := 0;
    tx_removals[h] := 0;
    idle[h] := false;
  end;
  pkt_len := 0;
  undefine pkts;
  rec_len := 0;
  undefine recs;
  resync := 0;
  recoveries := 0;
  downs := 0;
  losses := 0;
  poisons := 0;
end;

------------------------------------------------------------------------
-- Link

rule "link comes up"
  link = Down
==>
begin
  link := Up;
  resync := 1;
end;

rule "link enters Recovery"
  link = Up & (lr_pending | recoveries < MaxRecovery)
==>
begin
  if !lr_pending then recoveries := recoveries + 1; end;
  link := Settling;
end;

-- Before it reports Recovery the logical layer takes nothing new and settles
-- what it was handed: delivered by the ordinary rules below, or lost here.
-- The router still sees the link up.
rule "logical layer loses a packet while settling"
  link = Settling & pkt_len > 0
==>
begin
  pkt_pop();
end;

-- A SET or SYNC lost here was presented too late to make its HopID due
-- before Recovery, and the SYNC that follows Recovery makes it young again
rule "logical layer loses a record while settling"
  link = Settling & rec_len > 0
==>
var r : rec_t;
begin
  r := recs[0];
  rec_pop();
  if (r.op = Set | r.op = Sync) & !grant_on_link(r.hop) then release_drop(r.hop); end;
end;

rule "link reports Recovery"
  link = Settling & pkt_len = 0 & rec_len = 0
==>
begin
  link := Recovery;
  lr_pending := false;
  -- flows are held and the rest of a half-sent packet is dropped, which
  -- leaves nothing of it pending
  sender_unsync();
  resync := 0;
end;

rule "link leaves Recovery"
  link = Recovery
==>
begin
  link := Up;
  resync := 1;
end;

rule "link goes down"
  link != Down & downs < MaxDown
==>
begin
  downs := downs + 1;
  link := Down;
  lr_pending := false;
  for h : hop_t do
    if grant_on_link(h) then release_drop(h); end;
  end;
  pkt_len := 0;
  undefine pkts;
  rec_len := 0;
  undefine recs;
  sender_clear();
  resync := 0;
  -- a downstream unplug removes the receiving port's paths
  for h : hop_t do
    if valid[h] then receiver_remove(h, 0); end;
  end;
end;

------------------------------------------------------------------------
-- Upstream loss

rule "upstream loss at the sending router"
  link = Up & losses < MaxLoss
==>
begin
  losses := losses + 1;
  decision.valid := false;
  undefine decision.hop;
  undefine decision.ded;
  undefine decision.stale;
  undefine decision.old;
  obuf_len := 0;
  undefine obuf;
  for h : hop_t do flow[h] := false; end;
  lr_pending := true;
end;

rule "upstream loss at the receiving router"
  link = Up & losses < MaxLoss
==>
begin
  losses := losses + 1;
  for h : hop_t do
    valid[h] := false;
    live[h] := 0;
    detached[h] := 0;
    ret[h] := 0;
    set_due[h] := false;
    release_owed[h] := false;
    rx_grant[h] := 0;
    rx_bound[h] := 0;
    rx_hold[h] := false;
    rx_fresh[h] := false;
    rx_pca[h] := 0;
  end;
  shared_cnt := 0;
  lr_pending := true;
end;

------------------------------------------------------------------------
-- Sender

function idle_count() : cnt_t;
var n : cnt_t;
begin
  n := 0;
  for h : hop_t do
    if idle[h] then n := n + 1; end;
  end;
  return n;
end;

ruleset h : hop_t do
  rule "partner leaves the path idle for good"
    !idle[h] & idle_count() < MaxIdle & pending(h) = 0 & on_link(h) = 0
  ==>
  begin
    idle[h] := true;
  end;

  rule "crossbar decides"
    (link = Up | link = Settling) & synced & flow[h] & !idle[h] & !decision.valid & obuf_len < BufDepth &
    (c[h] > 0 | shared > 0)
  ==>
  begin
    -- Outside the allocation changes every overflow drop is an error, so the
    -- class of a debit is kept there only, to merge states
    decision.ded := c[h] > 0 & Realloc = 1;
    decision.stale := withdrawn(h);
    decision.old := false;
    if c[h] <= 0 then shared := shared - 1; end;
    c[h] := c[h] - 1;
    decision.valid := true;
    decision.hop := h;
  end;
end;

ruleset p : boolean do
  rule "ingress grants"
    decision.valid & (!p | poisons < MaxPoison)
  ==>
  begin
    if p then poisons := poisons + 1; end;
    obuf[obuf_len].hop := decision.hop;
    obuf[obuf_len].poison := p;
    obuf[obuf_len].ded := decision.ded;
    obuf[obuf_len].stale := decision.stale;
    obuf[obuf_len].old := decision.old;
    obuf_len := obuf_len + 1;
    decision.valid := false;
    undefine decision.hop;
    undefine decision.ded;
    undefine decision.stale;
    undefine decision.old;
  end;
end;

rule "ingress refuses"
  decision.valid
==>
var h : hop_t;
begin
  h := decision.hop;
  decision.valid := false;
  undefine decision.hop;
  undefine decision.ded;
  undefine decision.stale;
  undefine decision.old;
  give_back(h, 1);
end;

rule "logical layer takes the last beat"
  link = Up & synced & obuf_len > 0 & (obuf[0].poison | pkt_len < PktDepth)
==>
var q : pkt_t;
begin
  q := obuf[0];
  obuf_pop();
  if q.poison then
    give_back(q.hop, 1);
  else
    pkts[pkt_len].hop := q.hop;
    pkts[pkt_len].ded := q.ded;
    pkts[pkt_len].stale := q.stale;
    pkts[pkt_len].old := q.old;
    pkt_len := pkt_len + 1;
  end;
end;

rule "sender takes a record"
  rec_len > 0 & (link = Up | link = Settling)
==>
var r : rec_t;
begin
  r := recs[0];
  rec_pop();
  if (r.op = Set | r.op = Sync) & release_owed[r.hop] & !grant_on_link(r.hop) then
    mark_old(r.hop, true);
  end;
  switch r.op
  case Add:
    give_back(r.hop, r.count);
  case Set:
    if hop_sync[r.hop] then
      c[r.hop] := c[r.hop] + r.count - alloc[r.hop];
      alloc[r.hop] := r.count;
      shared := Pool;
      for g : hop_t do shared := shared - neg(c[g]); end;
    end;
  case SharedSet:
    sender_unsync();
    syncing := true;
    shared := r.count;
  case Sync:
    -- taken only inside a sequence and only once per HopID
    if syncing & !hop_sync[r.hop] then
      alloc[r.hop] := r.count;
      c[r.hop] := r.count - (r.held + pending(r.hop));
      shared := shared - neg(c[r.hop]);
      hop_sync[r.hop] := true;
    end;
  case SyncDone:
    if syncing & forall g : hop_t do hop_sync[g] end then
      syncing := false;
      synced := true;
    end;
  end;
end;

------------------------------------------------------------------------
-- Receiver

rule "packet arrives"
  pkt_len > 0 & (link = Up | link = Settling)
==>
var h : hop_t;
    ded : boolean;
    stale : boolean;
begin
  h := pkts[0].hop;
  ded := pkts[0].ded;
  stale := pkts[0].stale;
  pkt_pop();
  if !valid[h] then
    ret[h] := ret[h] + 1;
  elsif total_occ() >= Dedicated + Pool then
    -- every packet here was sent within its credit
    assert false "a packet sent within its credit found no free cell";
  elsif occ(h) < ded_limit(h) then
    -- a cell dedicated only by a raised allocation lifts the kept one with it
    if occ(h) >= rx_pca[h] then rx_pca[h] := rx_pca[h] + 1; end;
    live[h] := live[h] + 1;
    pca_follow(h);
  elsif shared_cnt < Pool then
    -- ISE is set on both paths, equal to ESE at the sender
    live[h] := live[h] + 1;
    shared_cnt := shared_cnt + 1;
  else
    -- a raise while the reader holds shared cells leaves the pool short of
    -- what the sender expects, and only a shared packet can meet that
    assert !ded | stale "overflow drop of a packet sent on a dedicated credit";
    assert Realloc = 1 | stale "overflow drop: the sender sent without a credit";
    assert occ(h) >= rx_cfg[h] "overflow drop within the written allocation";
    ret[h] := ret[h] + 1;
  end;
  release_tidy(h);
end;

ruleset h : hop_t do
  rule "cell dequeued"
    live[h] > 0
  ==>
  begin
    if occ(h) > pca(h) then shared_cnt := shared_cnt - 1; end;
    live[h] := live[h] - 1;
    ret[h] := ret[h] + 1;
    pca_follow(h);
    queue_tidy(h);
  end;

  rule "flush frees a cell"
    detached[h] > 0
  ==>
  begin
    if occ(h) > pca(h) then shared_cnt := shared_cnt - 1; end;
    detached[h] := detached[h] - 1;
    ret[h] := ret[h] + 1;
    pca_follow(h);
    queue_tidy(h);
  end;

  -- A record that moves the limit reaches the kept allocation a cycle later,
  -- and a packet can arrive in between
  rule "kept allocation follows the limit"
    (valid[h] | occ(h) > 0) & rx_pca[h] != limit(h) &
    occ(h) <= rx_pca[h] & occ(h) <= limit(h)
  ==>
  begin
    pca_follow(h);
  end;

  rule "receiver sends ADD"
    link = Up & resync = 0 & ret[h] > 0 & rec_len < RecDepth
  ==>
  var n : cnt_t;
  begin
    n := ret[h];
    ret[h] := 0;
    rx_record(Add, h, n, 0);
  end;

  -- A raise goes out only within the room, in parts if need be. The first
  -- SET after a path change event goes out without room and keeps the grant,
  -- which releases the bound the event holds.
  rule "receiver sends SET"
    link = Up & resync = 0 & set_due[h] & detached[h] = 0 & rec_len < RecDepth &
    (target(h) <= rx_grant[h] | committed_sum() < Dedicated | rx_fresh[h] | OldGrants = 1)
  ==>
  var a : cnt_t;
  begin
    a := target(h);
    if a > rx_grant[h] & OldGrants = 0 then
      if committed_sum() < Dedicated then
        a := min(a, rx_grant[h] + Dedicated - committed_sum());
      else
        a := rx_grant[h];
      end;
    end;
    if a = target(h) then set_due[h] := false; end;
    rx_fresh[h] := false;
    rx_record(Set, h, a, 0);
  end;
end;

-- The guard stands for the settle time. The last SET or SYNC of h has
-- reached the sender, and every packet that it debited before has arrived or
-- was lost with the link. RELEASE goes to the buffer only.
ruleset h : hop_t do
  rule "receiver sends RELEASE"
    release_owed[h] & !grant_on_link(h) & !old_in_flight(h)
  ==>
  begin
    release_drop(h);
    bound_record(Release, h, ret[h]);
  end;
end;

rule "receiver sends SHARED_SET"
  link = Up & resync = 1 & rec_len < RecDepth
==>
begin
  rec_push(SharedSet, 1, Pool, 0);
  resync := 2;
end;

ruleset h : hop_t do
  rule "receiver sends SYNC"
    link = Up & resync = 1 + h & rec_len < RecDepth
  ==>
  var a : cnt_t;
  begin
    a := target(h);
    if OldGrants = 0 then a := min(a, rx_grant[h]); end;
    ret[h] := 0;
    rx_record(Sync, h, a, occ(h));
    resync := resync + 1;
  end;
end;

rule "receiver sends SYNC_DONE"
  link = Up & resync = NumHops + 2 & rec_len < RecDepth
==>
begin
  rec_push(SyncDone, 1, 0, 0);
  resync := 0;
end;

------------------------------------------------------------------------
-- Connection manager. It removes the upstream hop of a path before it
-- validates the downstream hop again, and sets up the downstream hop first.

ruleset h : hop_t do
  ruleset keep : 0 .. 1 do
    rule "CM removes the receiving hop"
      valid[h] & removals[h] < MaxRemove & keep <= live[h]
    ==>
    begin
      removals[h] := removals[h] + 1;
      receiver_remove(h, keep);
    end;
  end;

  -- The CM keeps the written allocations within the dedicated cells
  ruleset delta : -1 .. 2 do
    rule "CM validates the receiving hop"
      !valid[h] & !flow[h] & !lr_pending &
      (delta = 0 | Realloc = 1) & rx_cfg[h] + delta >= 0 &
      rx_cfg[h] + delta + others_target(h) <= Dedicated
    ==>
    begin
      bound_event(h);
      rx_cfg[h] := rx_cfg[h] + delta;
      pca_follow(h);
      valid[h] := true;
    end;
  end;

  rule "CM removes the sending hop"
    flow[h] & tx_removals[h] < MaxRemove
  ==>
  begin
    tx_removals[h] := tx_removals[h] + 1;
    flow[h] := false;
  end;

  rule "CM sets up the sending hop"
    !flow[h] & valid[h] & !lr_pending
  ==>
  begin
    flow[h] := true;
  end;
end;

------------------------------------------------------------------------
-- Checks

invariant "shared cells within the pool"
  shared_used() <= Pool;

invariant "the shared count kept by increments matches the occupancy"
  shared_cnt = shared_used();

invariant "sender keeps the shared count consistent"
  synced ->
    shared = Pool - (neg(c[1]) + neg(c[2]));

-- The old grants commit more than the store holds at once, so the check
-- that matters there is the free cell at arrival
invariant "committed cells within the dedicated cells"
  OldGrants = 1 | committed_sum() <= Dedicated;

invariant "the partner holds the granted allocation"
  (link = Up & synced & !lr_pending) ->
    forall h : hop_t do
      grant_on_link(h) | alloc[h] = rx_grant[h]
    end;

-- While the link runs normally, every credit the sender misses is somewhere:
-- pending, on the link, in a cell, waiting to be returned, or in an ADD.
function in_adds(h : hop_t) : cnt_t;
var n : cnt_t;
begin
  n := 0;
  for i : 0 .. RecDepth - 1 do
    if i < rec_len then
      if recs[i].op = Add & recs[i].hop = h then n := n + recs[i].count; end;
    end;
  end;
  return n;
end;

invariant "no credit leaks or inflates"
  (link = Up & synced & resync = 0 & !lr_pending) ->
    forall h : hop_t do
      alloc[h] - c[h] = pending(h) + on_link(h) + occ(h) + ret[h] + in_adds(h)
    end;

function quiet() : boolean;
begin
  return link = Up & synced & resync = 0 & !lr_pending & rec_len = 0 &
    pkt_len = 0 & obuf_len = 0 & !decision.valid &
    forall h : hop_t do
      occ(h) = 0 & ret[h] = 0 & !set_due[h]
    end;
end;

invariant "at quiescence the sender's view equals the allocation"
  quiet() ->
    (shared = Pool &
     forall h : hop_t do
       c[h] = alloc[h] & alloc[h] = target(h)
     end);

liveness "the link can always drain to quiescence"
  quiet();
