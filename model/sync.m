-- Coldstart, integration and clique detection: four masters, two switches

-- One step is one integration cycle. Every master sends at most one PCF per
-- cycle to both switches, each switch relays or compresses it, and every
-- master acts on what it received. A phase stands for a time line: two
-- nodes that are synchronized in different phases form two cliques. A
-- coldstart frame opens either time line. Switch 0 is ours and correct.
-- Switch 1 fails by omission, possibly inconsistent; with TIMING_FAULTS = 1
-- it may also deliver every frame one phase off. With SW_CS_EN our switch
-- may start the network itself and is then a sender of coldstart and
-- acknowledge frames.

const
  MASTERS : 4;
  SYNC_MIN : 3;       -- members in schedule needed to stay synchronized
  INT_MIN : 3;        -- members in schedule needed to integrate
  LISTEN_CYCLES : 2;  -- listen time before a master sends a coldstart frame
  TENT_CYCLES : 3;    -- tentative cycles before giving up
  STABLE_AFTER : 2;   -- good cycles in tentative before stable
  CLIQUE_BOUND : 3;   -- cycles a clique may last before it is resolved
  TIMING_FAULTS : 0;
  SW_CS_EN : 1;       -- SYNC_CTRL.CS_EN of our switch
  LATE_RELAY : 0;     -- 1 lets our switch relay after the permanence point

type
  master_t : 0..MASTERS-1;
  sender_t : 0..MASTERS;         -- MASTERS is our switch
  phase_t : 0..1;
  mask_t : 0..15;
  count_t : 0..MASTERS;
  timer_t : 0..3;
  good_t : 0..STABLE_AFTER;
  kind_t : enum { CS, CA, INT };
  state_t : enum { OFF, LISTEN, CS_SEND, CS_WAIT, ACKED, TENTATIVE, STABLE };
  node_t : record
    st : state_t;
    phase : phase_t;
    timer : timer_t;
    good : good_t;
  end;
  -- frames seen by one receiver in one cycle, by kind, sender and phase
  inbox_t : array [kind_t] of array [sender_t] of array [phase_t] of boolean;

var
  master : array [master_t] of node_t;
  sw : node_t;                   -- our switch, the compression master
  clique_age : 0..CLIQUE_BOUND+1;
  false_restart : boolean;

function bit(m : mask_t; i : master_t) : boolean;
var v : mask_t;
begin
  v := m;
  for j : master_t do
    if j < i then v := v / 2; endif;
  endfor;
  return v % 2 = 1;
end;

function synced(n : node_t) : boolean;
begin
  return n.st = TENTATIVE | n.st = STABLE;
end;

-- two correct nodes synchronized on different time lines
function clique() : boolean;
begin
  for i : master_t do
    if synced(master[i]) then
      if synced(sw) & sw.phase != master[i].phase then return true; endif;
      for j : master_t do
        if synced(master[j]) & master[j].phase != master[i].phase then return true; endif;
      endfor;
    endif;
  endfor;
  return false;
end;

function any_synced() : boolean;
begin
  return synced(sw) | exists i : master_t do synced(master[i]) end;
end;

function all_stable() : boolean;
begin
  if sw.st != STABLE then return false; endif;
  for i : master_t do
    if master[i].st != STABLE | master[i].phase != sw.phase then return false; endif;
  endfor;
  return true;
end;

procedure go_listen(var n : node_t);
begin
  n.st := LISTEN;
  undefine n.phase;
  n.timer := LISTEN_CYCLES;
  undefine n.good;
end;

procedure go_tentative(var n : node_t; p : phase_t);
begin
  n.st := TENTATIVE;
  n.phase := p;
  n.timer := TENT_CYCLES;
  n.good := 0;
end;

procedure go_stable(var n : node_t; p : phase_t);
begin
  n.st := STABLE;
  n.phase := p;
  undefine n.timer;
  undefine n.good;
end;

-- One PCF per sender per permanence time. When both time lines of a cycle
-- lie within one permanence time, the copy on the earlier one (phase 0)
-- holds the sender's slot and a later copy is a duplicate.
procedure take_once(var b : inbox_t);
begin
  for s : sender_t do
    if b[CS][s][0] | b[CA][s][0] | b[INT][s][0] then
      for k : kind_t do
        b[k][s][1] := false;
      endfor;
    endif;
  endfor;
end;

procedure go_acked(var n : node_t; p : phase_t);
begin
  n.st := ACKED;
  n.phase := p;
  undefine n.timer;
  undefine n.good;
end;

-- Senders of integration frames seen in phase p. A sender seen in both
-- phases reached us once in time and once shifted, on time lines further
-- apart than the permanence time, so it counts for the receiver's own
-- phase and never as out of schedule.
function members(var b : inbox_t; p : phase_t) : count_t;
var c : count_t;
begin
  c := 0;
  for s : master_t do
    if b[INT][s][p] then c := c + 1; endif;
  endfor;
  return c;
end;

function only_members(var b : inbox_t; p : phase_t) : count_t;
var c : count_t;
begin
  c := 0;
  for s : master_t do
    if b[INT][s][p] & !b[INT][s][1-p] then c := c + 1; endif;
  endfor;
  return c;
end;

function seen(var b : inbox_t; k : kind_t; p : phase_t) : boolean;
begin
  for s : sender_t do
    if b[k][s][p] then return true; endif;
  endfor;
  return false;
end;

-- Phase of the coldstart frames of one cycle. They share its time line,
-- except a shifted copy, and the earlier (shifted) one wins.
function cs_phase_of(var b : inbox_t) : phase_t;
begin
  if seen(b, CS, 1) then return 1; endif;
  return 0;
end;

-- Integration: take the phase that alone has enough members
function integrate_phase(var b : inbox_t) : 0..2;
begin
  if only_members(b, 0) >= INT_MIN then return 0; endif;
  if only_members(b, 1) >= INT_MIN then return 1; endif;
  return 2;
end;

-- Synchronized node: in-schedule and out-of-schedule checks of one cycle
procedure sync_check(var n : node_t; var b : inbox_t);
var m_in : count_t;
var m_out : count_t;
begin
  m_in := members(b, n.phase);
  m_out := only_members(b, 1 - n.phase);
  if m_out > m_in then
    cover "asynchronous clique detection" true;
    go_listen(n);
  elsif n.st = STABLE then
    if m_in < SYNC_MIN then
      cover "synchronous clique detection" true;
      go_listen(n);
    endif;
  elsif m_in >= SYNC_MIN then
    if n.good + 1 = STABLE_AFTER then
      go_stable(n, n.phase);
    else
      n.good := n.good + 1;
    endif;
  elsif n.timer = 1 then
    go_listen(n);
  else
    n.good := 0;
    n.timer := n.timer - 1;
  endif;
end;

-- Every kind a state may receive is listed; anything else is an error
procedure check_expected(st : state_t; var b : inbox_t);
begin
  for k : kind_t do
    if seen(b, k, 0) | seen(b, k, 1) then
      switch st
      case OFF:
        error "frame delivered to a node that is off";
      case LISTEN, CS_SEND, CS_WAIT:
      case ACKED:
      case TENTATIVE, STABLE:
      else
        error "unexpected frame";
      endswitch;
    endif;
  endfor;
end;

-- Master receive step
procedure master_step(i : master_t; var b : inbox_t);
var p : 0..2;
begin
  check_expected(master[i].st, b);
  switch master[i].st
  case OFF:
  case LISTEN, CS_SEND, CS_WAIT:
    p := integrate_phase(b);
    if p != 2 then
      cover "master integrates" true;
      go_stable(master[i], p);
    elsif seen(b, CS, 0) | seen(b, CS, 1) then
      go_acked(master[i], cs_phase_of(b));
    elsif master[i].st = CS_SEND then
      master[i].st := CS_WAIT;
    elsif master[i].st = CS_WAIT then
      if seen(b, CA, master[i].phase) then
        go_tentative(master[i], master[i].phase);
      else
        go_listen(master[i]);
      endif;
    elsif master[i].timer = 1 then
      master[i].st := CS_SEND;
      undefine master[i].timer;
    else
      master[i].timer := master[i].timer - 1;
    endif;
  case ACKED:
    go_tentative(master[i], master[i].phase);
  case TENTATIVE:
    -- A newer coldstart wins over a tentative time line. Without this,
    -- restarts that fall in different cycles stay staggered for ever.
    if seen(b, CS, 0) | seen(b, CS, 1) then
      go_acked(master[i], cs_phase_of(b));
    else
      sync_check(master[i], b);
    endif;
  case STABLE:
    sync_check(master[i], b);
  endswitch;
end;

-- Time line of the acknowledgements of one cycle, the larger group, or 2
procedure ca_phase(var b : inbox_t; var p : 0..2);
var c0 : count_t;
var c1 : count_t;
begin
  c0 := 0;
  c1 := 0;
  for s : master_t do
    if b[CA][s][0] then c0 := c0 + 1; endif;
    if b[CA][s][1] then c1 := c1 + 1; endif;
  endfor;
  if c0 = 0 & c1 = 0 then
    p := 2;
  elsif c1 > c0 then
    p := 1;
  else
    p := 0;
  endif;
end;

-- Our switch: state update from the frames that became permanent in it.
-- A coldstart and an acknowledge in one cycle end in acknowledged on the
-- coldstart's time line in either order, so the coldstart is taken first.
procedure switch_step(var b : inbox_t);
var p : 0..2;
begin
  switch sw.st
  case OFF:
  case LISTEN, CS_SEND, CS_WAIT:
    p := integrate_phase(b);
    if p != 2 then
      cover "switch integrates" true;
      go_stable(sw, p);
    elsif SW_CS_EN = 1 & (seen(b, CS, 0) | seen(b, CS, 1)) then
      cover "switch acknowledges" sw.st != LISTEN;
      go_acked(sw, cs_phase_of(b));
    elsif sw.st = CS_SEND then
      sw.st := CS_WAIT;
    elsif sw.st = CS_WAIT then
      if seen(b, CA, sw.phase) then
        cover "switch tentative on its own coldstart" true;
        go_tentative(sw, sw.phase);
      else
        go_listen(sw);
      endif;
    else
      ca_phase(b, p);
      if p != 2 then
        go_tentative(sw, p);
      elsif SW_CS_EN = 1 then
        if sw.timer = 1 then
          sw.st := CS_SEND;
          undefine sw.timer;
        else
          sw.timer := sw.timer - 1;
        endif;
      endif;
    endif;
  case ACKED:
    -- its acknowledge went out at the start of this cycle
    go_tentative(sw, sw.phase);
  case TENTATIVE:
    ca_phase(b, p);
    if SW_CS_EN = 1 & (seen(b, CS, 0) | seen(b, CS, 1)) then
      go_acked(sw, cs_phase_of(b));
    elsif p != 2 & p != sw.phase then
      go_tentative(sw, p);
    else
      sync_check(sw, b);
    endif;
  case STABLE:
    sync_check(sw, b);
  endswitch;
end;

startstate
begin
  for i : master_t do
    master[i].st := OFF;
    undefine master[i].phase;
    undefine master[i].timer;
    undefine master[i].good;
  endfor;
  sw.st := OFF;
  undefine sw.phase;
  undefine sw.timer;
  undefine sw.good;
  clique_age := 0;
  false_restart := false;
end;

ruleset i : master_t do
  rule "master powers up"
    master[i].st = OFF
  ==>
  begin
    go_listen(master[i]);
  end;
end;

rule "switch powers up"
  sw.st = OFF
==>
begin
  go_listen(sw);
end;

-- Faulty switch: mode 0 silent, 1 relays every frame to dst, 2 relays
-- every frame to dst one phase off. A coldstart frame sent in this cycle
-- opens time line cs_phase; before any node is synchronized the two time
-- lines are alike, so only phase 0 is tried. With near, the two time lines
-- of the cycle lie within one permanence time, so a master takes only the
-- first copy of each sender. With late (LATE_RELAY = 1 only), our switch
-- relays the coldstart and acknowledge frames of this cycle after their
-- permanence point, which puts them on the other time line.
ruleset mode : 0..2; dst : mask_t; cs_phase : phase_t; near : boolean;
        late : boolean do
  rule "integration cycle"
    ((mode = 0 & dst = 0)
     | (mode = 1 & dst != 0)
     | (mode = 2 & TIMING_FAULTS = 1 & dst != 0))
    & (cs_phase = 0 | any_synced())
    & (!near | mode = 2 | late)
    & (!late | LATE_RELAY = 1)
  ==>
  var sent : inbox_t;           -- what the masters and our switch send
  var at_sw : inbox_t;          -- what our switch takes in
  var inbox : array [master_t] of inbox_t;
  var was_stable : boolean;
  var p : phase_t;
  var own : sender_t;
  begin
    was_stable := all_stable();
    own := MASTERS;

    for k : kind_t do for s : sender_t do for q : phase_t do
      sent[k][s][q] := false;
      at_sw[k][s][q] := false;
      for r : master_t do inbox[r][k][s][q] := false; endfor;
    endfor; endfor; endfor;

    -- masters send
    for s : master_t do
      switch master[s].st
      case CS_SEND:
        master[s].phase := cs_phase;
        sent[CS][s][cs_phase] := true;
      case ACKED:
        sent[CA][s][master[s].phase] := true;
      case TENTATIVE, STABLE:
        sent[INT][s][master[s].phase] := true;
      else
      endswitch;
    endfor;

    -- our switch sends its own coldstart or acknowledge frame
    switch sw.st
    case CS_SEND:
      sw.phase := cs_phase;
      sent[CS][own][cs_phase] := true;
    case ACKED:
      sent[CA][own][sw.phase] := true;
    else
    endswitch;

    -- our switch takes in the masters' frames and updates its state first,
    -- so an integration frame that synchronizes it is already compressed
    if sw.st != OFF then
      for k : kind_t do for s : master_t do for q : phase_t do
        at_sw[k][s][q] := sent[k][s][q];
      endfor; endfor; endfor;
      switch_step(at_sw);
    endif;

    -- Our switch relays coldstart and acknowledge frames to every other
    -- master before their permanence point, so on the time line they came
    -- on, sends its own frames to every master, and compresses the
    -- integration frames of its own phase into one frame.
    if sw.st != OFF then
      for s : sender_t do for q : phase_t do
        if late then p := 1 - q; else p := q; endif;
        for r : master_t do
          if r != s & master[r].st != OFF then
            if s = own then
              inbox[r][CS][s][q] := inbox[r][CS][s][q] | sent[CS][s][q];
              inbox[r][CA][s][q] := inbox[r][CA][s][q] | sent[CA][s][q];
            else
              inbox[r][CS][s][p] := inbox[r][CS][s][p] | sent[CS][s][q];
              inbox[r][CA][s][p] := inbox[r][CA][s][p] | sent[CA][s][q];
            endif;
          endif;
        endfor;
        if s != own & synced(sw) & q = sw.phase then
          for r : master_t do
            if master[r].st != OFF then
              inbox[r][INT][s][q] := inbox[r][INT][s][q] | sent[INT][s][q];
            endif;
          endfor;
        endif;
      endfor; endfor;
    endif;

    -- faulty switch: omission to every master outside dst, and a timing
    -- fault that moves every frame to the other phase when mode = 2
    if mode != 0 then
      for s : master_t do for q : phase_t do for k : kind_t do
        if sent[k][s][q] then
          if mode = 2 then p := 1 - q; else p := q; endif;
          for r : master_t do
            if bit(dst, r) & r != s & master[r].st != OFF then
              inbox[r][k][s][p] := true;
            endif;
          endfor;
        endif;
      endfor; endfor; endfor;
    endif;

    -- masters take each sender once and act on it
    for r : master_t do
      if near then take_once(inbox[r]); endif;
      master_step(r, inbox[r]);
    endfor;

    if was_stable & !all_stable() then
      false_restart := true;
    endif;
    if clique() then
      if clique_age <= CLIQUE_BOUND then clique_age := clique_age + 1; endif;
    else
      clique_age := 0;
    endif;
  end;
end;

invariant "a synchronized system never restarts" !false_restart;
invariant "a clique is resolved within the bound" clique_age <= CLIQUE_BOUND;
liveness "every correct node can reach stable synchronization" all_stable();
cover "a clique forms" clique();
cover "a clique lasts two cycles" clique_age >= 2;
