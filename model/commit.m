-- Commit pipeline: sequence window, hold slots, events and race admission

-- One TT flow with period 2^0 (one integration cycle) and a dispatch lag of
-- LAG periods. The source sends sequence number C mod SEQS in integration
-- cycle C as an original and a clone; either copy can be lost, the
-- original arrives inside its own cycle and the clone up to two cycles
-- late. Port 0 faces an end system with hold (release, then dispatch).
-- Port 1 faces an end system without hold (race copy, or dispatch when its
-- race queue is full). The race queue of port 1 holds one entry, and other
-- traffic can take it. Each integration cycle issues release 0, dispatch 0
-- and dispatch 1. The commit stage is three stages (read, decide, write)
-- with one operation started per clock and a same-flow bypass from the
-- write stage; a word written in the previous clock is read from the RAM.
-- Every sequence and period number is kept relative to the current
-- integration cycle, which is therefore always 0; a new cycle shifts them.

const
  cyc : 0;           -- current integration cycle, see above
  SEQS : 8;          -- sequence numbers, modulo
  WINDOW : 2;        -- cfg_seq_window
  RESYNC : 2;        -- cfg_seq_resync, integration cycles
  TAGS : 4;          -- source period values in the tag, modulo
  PERIODS : 8;       -- period numbers kept in the word, modulo
  LAG : 1;
  PORTS : 2;
  FRAMES_AGE : 2;    -- a clone arrives at most this many cycles late

type
  seq_t : 0..SEQS-1;
  tag_t : 0..TAGS-1;
  per_t : 0..PERIODS-1;
  port_t : 0..PORTS-1;
  age_t : 0..FRAMES_AGE;
  slot_t : 0..1;
  idle_t : 0..RESYNC;
  ref_t : 0..PORTS;
  op_kind_t : enum { NOP, COMMIT, DISPATCH, RELEASE, SWEEP };
  copy_kind_t : enum { ORIGINAL, CLONE };

  slot_rec : record
    valid : boolean;
    due : per_t;
    pend : array [port_t] of boolean;
    frame : seq_t;
  end;
  word_t : record            -- flow state word
    seq : seq_t;
    sync : boolean;
    idle : idle_t;
    disp_valid : boolean;
    disp : per_t;
    slot : array [slot_t] of slot_rec;
  end;
  op_t : record
    kind : op_kind_t;
    seq : seq_t;             -- commit
    copy : copy_kind_t;      -- commit
    tag : tag_t;             -- commit
    port : port_t;           -- event
    per : per_t;             -- event
  end;
  race_t : enum { EMPTY, OURS, OTHER };
  inflight_t : record
    orig : boolean;
    clone : boolean;
  end;

var
  events_issued : 0..3;                      -- of this cycle
  sweep_req : boolean;
  fly : array [age_t] of inflight_t;         -- copies on the way, by age
  ingress : array [copy_kind_t] of op_t;     -- commit requests
  rr : copy_kind_t;                          -- round robin among ingress
  event : op_t;                              -- schedule event waiting
  st_read : op_t;
  st_decide : op_t;
  st_write : op_t;
  wr_word : word_t;                          -- word of st_write
  ram : word_t;
  race : race_t;
  race_frame : seq_t;
  refs : array [seq_t] of ref_t;             -- frame reference counts
  last_out : array [port_t] of seq_t;
  out_valid : array [port_t] of boolean;

function idle_op() : op_t;
var o : op_t;
begin
  o.kind := NOP;
  undefine o.seq;
  undefine o.copy;
  undefine o.tag;
  undefine o.port;
  undefine o.per;
  return o;
end;

function seq_diff(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQS - b) % SEQS;
end;

-- (a - b) mod PERIODS read as signed
function per_diff(a : per_t; b : per_t) : -PERIODS/2..PERIODS/2-1;
var d : per_t;
begin
  d := (a + PERIODS - b) % PERIODS;
  if d >= PERIODS / 2 then return d - PERIODS; else return d; endif;
end;

function passed(p : per_t) : boolean;
begin
  return per_diff(cyc, p) >= 1;
end;

function per_match(p : per_t; e : per_t) : boolean;
begin
  return p % TAGS = e % TAGS;
end;

function pend_count(var s : slot_rec) : ref_t;
var c : ref_t;
begin
  c := 0;
  for p : port_t do
    if s.pend[p] then c := c + 1; endif;
  endfor;
  return c;
end;

procedure clear_slot(var s : slot_rec);
begin
  s.valid := false;
  undefine s.due;
  undefine s.frame;
  for p : port_t do s.pend[p] := false; endfor;
end;

procedure drop_ref(f : seq_t);
begin
  if refs[f] = 0 then error "reference returned twice"; endif;
  refs[f] := refs[f] - 1;
end;

-- Free a slot whose due period has passed; its pending ports are overdue
procedure free_slot(var s : slot_rec);
begin
  for p : port_t do
    if s.pend[p] then drop_ref(s.frame); endif;
  endfor;
  clear_slot(s);
end;

-- A frame leaves on a port: at most once and in sequence order
procedure deliver(p : port_t; f : seq_t);
var d : seq_t;
begin
  if out_valid[p] then
    d := seq_diff(f, last_out[p]);
    if d = 0 then error "sequence number sent twice on a port"; endif;
    if d > SEQS / 2 then error "sequence number sent out of order"; endif;
  endif;
  last_out[p] := f;
  out_valid[p] := true;
  drop_ref(f);
end;

procedure take_commit(var w : word_t; o : op_t);
var d : seq_t;
var accept : boolean;
var late : boolean;
var cur : per_t;
var src : per_t;
var due : per_t;
var s : 0..2;
var n : ref_t;
var race_ok : boolean;
begin
  -- sequence rules
  d := seq_diff(o.seq, w.seq);
  accept := !w.sync | (d >= 1 & d <= WINDOW);
  if !accept then return; endif;

  -- due period from the tag's source period, and the late check
  cur := cyc;
  src := (cur + PERIODS - ((cur + TAGS - o.tag) % TAGS)) % PERIODS;
  due := (src + LAG) % PERIODS;
  late := passed(due);
  if w.disp_valid then
    if per_diff(due, w.disp) <= 0 then late := true; endif;
  endif;
  for i : slot_t do
    if w.slot[i].valid then
      if !passed(w.slot[i].due) & w.slot[i].due = due then late := true; endif;
    endif;
  endfor;
  if late then return; endif;

  w.seq := o.seq;
  w.sync := true;
  w.idle := 0;

  -- slot: the lower one that is free or has passed
  s := 2;
  for i : slot_t do
    if s = 2 then
      if !w.slot[i].valid then
        s := i;
      elsif passed(w.slot[i].due) then
        free_slot(w.slot[i]);
        s := i;
      endif;
    endif;
  endfor;
  if s = 2 then error "no hold slot for an accepted frame"; endif;

  -- race to port 1 unless the other slot still owes port 1 an older frame
  race_ok := !(w.slot[1-s].valid & w.slot[1-s].pend[1]);
  if refs[o.seq] != 0 then error "frame of this number still held"; endif;
  n := 0;
  w.slot[s].valid := true;
  w.slot[s].due := due;
  w.slot[s].frame := o.seq;
  w.slot[s].pend[0] := true;
  n := n + 1;
  if race_ok & race = EMPTY then
    race := OURS;
    race_frame := o.seq;
    n := n + 1;
    w.slot[s].pend[1] := false;
  else
    w.slot[s].pend[1] := true;
    n := n + 1;
  endif;
  refs[o.seq] := n;
end;

procedure take_event(var w : word_t; o : op_t);
var hit : 0..2;
begin
  hit := 2;
  for i : slot_t do
    if w.slot[i].valid then
      if per_match(w.slot[i].due, o.per) then
        if hit != 2 then error "two slots match one event"; endif;
        hit := i;
      endif;
    endif;
  endfor;
  if o.kind = DISPATCH then
    if w.disp_valid then
      if per_diff(o.per, w.disp) > 0 then w.disp := o.per; endif;
    else
      w.disp_valid := true;
      w.disp := o.per;
    endif;
  endif;
  if hit != 2 then
    if w.slot[hit].pend[o.port] then
      w.slot[hit].pend[o.port] := false;
      deliver(o.port, w.slot[hit].frame);
    endif;
  endif;
end;

procedure take_sweep(var w : word_t);
var done : boolean;
begin
  if w.idle < RESYNC then w.idle := w.idle + 1; endif;
  if w.idle >= RESYNC & w.sync then
    w.sync := false;
    -- the window restarts, so order on the ports restarts too
    for p : port_t do out_valid[p] := false; undefine last_out[p]; endfor;
  endif;
  if w.disp_valid then
    if passed(w.disp) then w.disp_valid := false; undefine w.disp; endif;
  endif;
  done := false;
  for i : slot_t do
    if !done & w.slot[i].valid then
      if passed(w.slot[i].due) then
        free_slot(w.slot[i]);
        done := true;
      endif;
    endif;
  endfor;
end;

procedure shift_word(var w : word_t);
begin
  w.seq := (w.seq + SEQS - 1) % SEQS;
  if w.disp_valid then w.disp := (w.disp + PERIODS - 1) % PERIODS; endif;
  for i : slot_t do
    if w.slot[i].valid then
      w.slot[i].due := (w.slot[i].due + PERIODS - 1) % PERIODS;
      w.slot[i].frame := (w.slot[i].frame + SEQS - 1) % SEQS;
    endif;
  endfor;
end;

startstate
begin
  events_issued := 0;
  sweep_req := false;
  for a : age_t do fly[a].orig := false; fly[a].clone := false; endfor;
  fly[0].orig := true;
  fly[0].clone := true;
  for k : copy_kind_t do ingress[k] := idle_op(); endfor;
  rr := ORIGINAL;
  event := idle_op();
  st_read := idle_op();
  st_decide := idle_op();
  st_write := idle_op();
  undefine wr_word;
  ram.seq := 0;
  ram.sync := false;
  ram.idle := 0;
  ram.disp_valid := false;
  undefine ram.disp;
  for i : slot_t do clear_slot(ram.slot[i]); endfor;
  race := EMPTY;
  undefine race_frame;
  for f : seq_t do refs[f] := 0; endfor;
  for p : port_t do out_valid[p] := false; undefine last_out[p]; endfor;
end;

-- a copy reaches its ingress commit register
ruleset a : age_t; k : copy_kind_t do
  rule "copy arrives"
    ingress[k].kind = NOP
    & ((k = ORIGINAL & a = 0 & fly[a].orig) | (k = CLONE & fly[a].clone))
  ==>
  begin
    ingress[k].kind := COMMIT;
    ingress[k].seq := (cyc + SEQS - a) % SEQS;
    ingress[k].copy := k;
    ingress[k].tag := (cyc + PERIODS - a) % TAGS;
    if k = ORIGINAL then fly[a].orig := false; else fly[a].clone := false; endif;
  end;

  rule "copy is lost"
    (k = ORIGINAL & a = 0 & fly[a].orig) | (k = CLONE & fly[a].clone)
  ==>
  begin
    if k = ORIGINAL then fly[a].orig := false; else fly[a].clone := false; endif;
  end;
end;

-- the schedule engine issues the next event of this cycle; a race copy of
-- the flow leaves port 1 before the flow's next dispatch there
rule "schedule event"
  event.kind = NOP & events_issued < 3
  & !(events_issued = 2 & race = OURS)
==>
begin
  switch events_issued
  case 0: event.kind := RELEASE; event.port := 0;
  case 1: event.kind := DISPATCH; event.port := 0;
  case 2: event.kind := DISPATCH; event.port := 1;
  endswitch;
  event.per := cyc;
  events_issued := events_issued + 1;
end;

-- The next integration cycle begins once the events of this one and the
-- sweep have left the decide stage. The schedule lead and the integration
-- cycle length give this order in the design; without it a sweep step
-- decided after the pulse frees a slot whose dispatch is still behind it.
rule "integration cycle"
  events_issued = 3 & event.kind = NOP & !sweep_req
  & st_read.kind = NOP & st_decide.kind = NOP
==>
var r : array [seq_t] of ref_t;
begin
  shift_word(ram);
  if st_write.kind != NOP then shift_word(wr_word); endif;
  for k : copy_kind_t do
    if ingress[k].kind = COMMIT then
      ingress[k].seq := (ingress[k].seq + SEQS - 1) % SEQS;
      ingress[k].tag := (ingress[k].tag + TAGS - 1) % TAGS;
    endif;
  endfor;
  if race = OURS then race_frame := (race_frame + SEQS - 1) % SEQS; endif;
  for f : seq_t do r[(f + SEQS - 1) % SEQS] := refs[f]; endfor;
  refs := r;
  -- frames older than four cycles are gone, so order restarts
  for p : port_t do
    if out_valid[p] then
      last_out[p] := (last_out[p] + SEQS - 1) % SEQS;
      if seq_diff(cyc, last_out[p]) > SEQS / 2 then
        out_valid[p] := false;
        undefine last_out[p];
      endif;
    endif;
  endfor;
  events_issued := 0;
  sweep_req := true;
  for a : age_t do
    if a > 0 then
      fly[FRAMES_AGE + 1 - a] := fly[FRAMES_AGE - a];
    endif;
  endfor;
  fly[1].orig := false;      -- an original outside its receive window is dropped
  fly[0].orig := true;
  fly[0].clone := true;
end;

rule "race copy leaves port 1"
  race != EMPTY
==>
begin
  if race = OURS then deliver(1, race_frame); endif;
  race := EMPTY;
  undefine race_frame;
end;

rule "other traffic fills the race queue"
  race = EMPTY
==>
begin
  race := OTHER;
end;

-- one clock of the commit stage
rule "clock"
  st_read.kind != NOP | st_decide.kind != NOP | st_write.kind != NOP
  | ingress[ORIGINAL].kind != NOP | ingress[CLONE].kind != NOP
  | event.kind != NOP | sweep_req
==>
var w : word_t;
var k : copy_kind_t;
begin
  -- write stage
  if st_write.kind != NOP then
    ram := wr_word;
  endif;

  -- decide stage, with the word of the operation one stage ahead
  if st_decide.kind != NOP then
    if st_write.kind != NOP then w := wr_word; else w := ram; endif;
    switch st_decide.kind
    case COMMIT: take_commit(w, st_decide);
    case DISPATCH, RELEASE: take_event(w, st_decide);
    case SWEEP: take_sweep(w);
    else
    endswitch;
    wr_word := w;
  else
    undefine wr_word;
  endif;
  st_write := idle_op();
  st_write.kind := st_decide.kind;
  st_decide := st_read;

  -- arbitration: commits in round robin, then the event, then the sweep
  st_read := idle_op();
  if ingress[rr].kind != NOP then
    k := rr;
  else
    if rr = ORIGINAL then k := CLONE; else k := ORIGINAL; endif;
  endif;
  if ingress[k].kind != NOP then
    st_read := ingress[k];
    ingress[k] := idle_op();
    if k = ORIGINAL then rr := CLONE; else rr := ORIGINAL; endif;
  elsif event.kind != NOP then
    st_read := event;
    event := idle_op();
  elsif sweep_req then
    st_read.kind := SWEEP;
    sweep_req := false;
  endif;
end;

function held(f : seq_t) : 0..3;
var w : word_t;
var c : 0..3;
begin
  if st_write.kind != NOP then w := wr_word; else w := ram; endif;
  c := 0;
  if race = OURS then
    if race_frame = f then c := 1; endif;
  endif;
  for i : slot_t do
    if w.slot[i].valid then
      if w.slot[i].frame = f then c := c + pend_count(w.slot[i]); endif;
    endif;
  endfor;
  return c;
end;

-- every reference is held by a slot port or a queue entry
invariant "no reference leaks"
  forall f : seq_t do refs[f] = held(f) end;

invariant "no slot outlives its period"
  forall i : slot_t do
    !ram.slot[i].valid | per_diff(cyc, ram.slot[i].due) <= 2
  end;

liveness "the commit stage drains"
  st_read.kind = NOP & st_decide.kind = NOP & st_write.kind = NOP
  & ingress[ORIGINAL].kind = NOP & ingress[CLONE].kind = NOP;

cover "both slots held" ram.slot[0].valid & ram.slot[1].valid;
cover "race refused, dispatch pending" exists i : slot_t do ram.slot[i].valid & ram.slot[i].pend[1] end;
cover "window resynchronized" !ram.sync & out_valid[0];
