-- =============================================================================
-- reconfig.m : reconfiguration handshake model, two threads
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
-- Each thread runs a loop of two ops that both write its one architectural
-- register. Thread 0 can have both in flight, thread 1 one.
-- Op 1 of thread 1 is a divide, which goes to the fenceable port A while it
-- is open and to its sibling otherwise. Four physical registers besides p0 leave a
-- speculative pool of two once both threads hold their committed register.
-- Registers are counted per owner and state, so a double release or a leak
-- breaks the count.
const
  NT    : 2;
  NA    : 1;
  NP    : 4;
  NOPS  : 2;
  PLEN  : 2;
  DIVOP : 1;
  SPOOL : 2;

type
  tid_t   : 0..NT-1;
  preg_t  : 0..NP;
  pc_t    : 0..PLEN-1;
  slot_t  : 0..NOPS-1;
  cnt_t   : 0..NOPS;
  mode_t  : 1..2;

  state_t : enum { S_OFFLINE, S_INIT, S_ACTIVE, S_STOPPING, S_PARKED, S_RELEASING };
  phase_t : enum { PH_DRAIN, PH_FLUSH, PH_SETTLE };
  port_t  : enum { PA_EMPTY, PA_LIVE, PA_DEAD };
  trap_t  : enum { TR_EXC, TR_IRQ, TR_PARK, TR_STOP };

  op_rec_t : record
    pc   : pc_t;
    done : boolean;
    exc  : boolean;
    on_a : boolean;
  end;

  thread_t : record
    st       : state_t;
    ph       : phase_t;
    report   : boolean;
    park_r   : boolean;
    off_r    : boolean;
    irq_r    : boolean;
    irq_ack  : boolean;
    flush_rq : boolean;
    flush_ak : boolean;
    rel_rq   : boolean;
    rel_done : boolean;
    comm     : 0..NA;
    walk     : cnt_t;
    rob      : array [slot_t] of op_rec_t;
    n        : cnt_t;
    fe_pc    : pc_t;
    ret      : pc_t;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  thr        : array [tid_t] of thread_t;
  free_n     : preg_t;
  mode       : mode_t;
  lim0       : 1..SPOOL;
  mode_busy  : boolean;
  fence_busy : boolean;
  fenced     : boolean;
  port_a     : port_t;
  port_tid   : tid_t;

-- -----------------------------------------------------------------------------
-- Thread wishes and settling
-- -----------------------------------------------------------------------------
function wants(t : tid_t) : boolean;
begin
  return t < mode & !thr[t].off_r;
end;

function settled(t : tid_t) : boolean;
begin
  return (thr[t].st = S_ACTIVE & wants(t) & !thr[t].park_r) |
         (thr[t].st = S_PARKED & wants(t) & thr[t].park_r) |
         (thr[t].st = S_OFFLINE & !wants(t));
end;

function busy() : boolean;
begin
  return mode_busy | fence_busy;
end;

function counts_for_reserve(t : tid_t) : boolean;
begin
  return thr[t].st = S_ACTIVE | thr[t].st = S_STOPPING;
end;

-- -----------------------------------------------------------------------------
-- Registers and partitions
-- -----------------------------------------------------------------------------
function idle(t : tid_t) : boolean;
begin
  return thr[t].n = 0 & thr[t].walk = 0;
end;

function occupancy(t : tid_t) : 0..2*NOPS;
begin
  return thr[t].n + thr[t].walk;
end;

-- Thread 1 keeps a limit of one, and an apply sets thread 0's
function limit(t : tid_t) : 1..SPOOL;
begin
  if t = 0 then return lim0; endif;
  return 1;
end;

-- The limits in force of the threads below a mode fit the pool
function limits_fit(m : mode_t; l0 : 1..SPOOL) : boolean;
begin
  if m = 1 then return l0 <= SPOOL; endif;
  return l0 + 1 <= SPOOL;
end;

-- No thread holds more of the pool than its limit in force
function within_limits() : boolean;
begin
  return forall u : tid_t do occupancy(u) <= limit(u) endforall;
end;

function reserve(t : tid_t) : 1..SPOOL;
begin
  return 1;
end;

-- Allowance of the architecture: headroom under the limit, and either an
-- unmet reserve or a part of the pool that no other unmet reserve claims
function may_allocate(t : tid_t) : boolean;
var claimed : 0..NT*SPOOL;
var used    : 0..NT*2*NOPS;
begin
  if occupancy(t) >= limit(t) then return false; endif;
  if occupancy(t) < reserve(t) then return true; endif;
  claimed := 0;
  used    := 0;
  for u : tid_t do
    used := used + occupancy(u);
    if u != t & counts_for_reserve(u) & occupancy(u) < reserve(u) then
      claimed := claimed + reserve(u) - occupancy(u);
    endif;
  endfor;
  return used + claimed < SPOOL;
end;

-- -----------------------------------------------------------------------------
-- Kill of every op of thread t from the oldest, with its trap report
-- -----------------------------------------------------------------------------
procedure kill(t : tid_t; why : trap_t);
begin
  alias th : thr[t] do
    if th.n > 0 then
      assert th.rob[0].pc = th.ret "kill does not start at the next op to retire";
      th.fe_pc := th.rob[0].pc;
    else
      assert th.fe_pc = th.ret "kill of an idle thread misses its next op";
    endif;

    -- the map returns to the committed one, the walker frees the rest
    th.walk := th.walk + th.n;
    for j : slot_t do
      if j < th.n then
        if th.rob[j].on_a then
          assert port_a = PA_LIVE & port_tid = t "killed divide not on its port";
          port_a := PA_DEAD;
        endif;
      endif;
      undefine th.rob[j];
    endfor;
    th.n := 0;
  endalias;
end;

-- -----------------------------------------------------------------------------
-- Front end, rename and execution
-- -----------------------------------------------------------------------------
-- Thread 1 has one op in flight at most, to keep the run short
function can_rename(t : tid_t) : boolean;
begin
  return thr[t].st = S_ACTIVE & thr[t].n < NOPS - t &
         thr[t].walk = 0 & may_allocate(t);
end;

-- An allowance alone can exceed the free list after a mode change, while
-- a thread that ran alone still holds more than the pool share now left to
-- it, so rename also waits for a free register
ruleset t : tid_t do
  rule "rename"
    can_rename(t) & free_n > 0
  ==>
  begin
    alias th : thr[t] do
      th.rob[th.n].pc   := th.fe_pc;
      th.rob[th.n].done := false;
      th.rob[th.n].exc  := false;
      th.rob[th.n].on_a := false;
      free_n   := free_n - 1;
      th.n     := th.n + 1;
      th.fe_pc := (th.fe_pc + 1) % PLEN;
    endalias;
  end;
endruleset;

-- Only op 0 of thread 0 can raise an exception
ruleset t : tid_t; i : slot_t; e : boolean do
  rule "complete"
    i < thr[t].n & !thr[t].rob[i].done & !thr[t].rob[i].on_a &
    (t = 0 | thr[t].rob[i].pc != DIVOP | fenced) &
    (!e | (t = 0 & thr[t].rob[i].pc = 0))
  ==>
  begin
    thr[t].rob[i].done := true;
    thr[t].rob[i].exc  := e;
  end;
endruleset;

ruleset t : tid_t; i : slot_t do
  rule "divide issues on port A"
    i < thr[t].n & !thr[t].rob[i].done & !thr[t].rob[i].on_a &
    t = 1 & thr[t].rob[i].pc = DIVOP & !fenced & port_a = PA_EMPTY
  ==>
  begin
    thr[t].rob[i].on_a := true;
    port_a   := PA_LIVE;
    port_tid := t;
  end;
endruleset;

-- A killed divide keeps the divider until its latency runs out
rule "port A writes back"
  port_a != PA_EMPTY
==>
begin
  if port_a = PA_LIVE then
    alias th : thr[port_tid] do
      assert exists i : slot_t do i < th.n & th.rob[i].on_a endexists "writeback of a lost divide";
      for i : slot_t do
        if i < th.n & th.rob[i].on_a then
          th.rob[i].on_a := false;
          th.rob[i].done := true;
          th.rob[i].exc  := false;
        endif;
      endfor;
    endalias;
  endif;
  port_a := PA_EMPTY;
  undefine port_tid;
end;

-- -----------------------------------------------------------------------------
-- Retire, exception and interrupt
-- -----------------------------------------------------------------------------
ruleset t : tid_t do
  rule "retire"
    thr[t].n > 0 & thr[t].rob[0].done & !thr[t].rob[0].exc
  ==>
  begin
    alias th : thr[t] do
      assert th.st = S_ACTIVE | th.st = S_STOPPING "retire of a thread that is not running";
      assert th.rob[0].pc = th.ret "retire out of program order";

      -- the replaced committed register is freed, unless it was p0
      if th.comm = NA then
        free_n := free_n + 1;
      else
        th.comm := th.comm + 1;
      endif;
      th.ret := (th.ret + 1) % PLEN;
      for j : slot_t do
        if j + 1 < th.n then th.rob[j] := th.rob[j + 1]; endif;
      endfor;
      undefine th.rob[th.n - 1];
      th.n := th.n - 1;
    endalias;
  end;

  rule "exception at the oldest op"
    thr[t].n > 0 & thr[t].rob[0].done & thr[t].rob[0].exc
  ==>
  begin
    kill(t, TR_EXC);
  end;

  -- Taken only while the thread runs, and after an exception at the same op
  rule "interrupt taken"
    thr[t].irq_r & !thr[t].irq_ack & thr[t].st = S_ACTIVE &
    !(thr[t].n > 0 & thr[t].rob[0].done & thr[t].rob[0].exc)
  ==>
  begin
    kill(t, TR_IRQ);
    thr[t].irq_ack := true;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Walker, shared by the threads
-- -----------------------------------------------------------------------------
ruleset t : tid_t do
  rule "walker frees a killed register"
    thr[t].walk > 0
  ==>
  begin
    thr[t].walk := thr[t].walk - 1;
    free_n      := free_n + 1;
  end;

  rule "walker releases a committed register"
    thr[t].rel_rq & !thr[t].rel_done & thr[t].walk = 0 & thr[t].comm > 0
  ==>
  begin
    assert thr[t].st = S_RELEASING & thr[t].n = 0 "release of a thread that is not stopped";
    thr[t].comm := thr[t].comm - 1;
    free_n      := free_n + 1;
  end;

  rule "walker reports the release done"
    thr[t].rel_rq & !thr[t].rel_done & thr[t].walk = 0 & thr[t].comm = 0
  ==>
  begin
    thr[t].rel_done := true;
  end;

  -- The ROB flushes from the next unretired op when asked
  rule "ROB flushes a stopping thread"
    thr[t].flush_rq & !thr[t].flush_ak
  ==>
  begin
    if thr[t].report then kill(t, TR_PARK); else kill(t, TR_STOP); endif;
    thr[t].flush_ak := true;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Control unit, any level at any time
-- -----------------------------------------------------------------------------
-- Thread 0 gets park and interrupt requests, thread 1 park and offline
ruleset t : tid_t do
  rule "park_req toggles" true ==> begin thr[t].park_r := !thr[t].park_r; end;
endruleset;

rule "offline_req of thread 1 toggles" true ==> begin thr[1].off_r := !thr[1].off_r; end;

-- irq_ack follows the falling request at once
rule "irq_req of thread 0 toggles"
  true
==>
begin
  thr[0].irq_r := !thr[0].irq_r;
  if !thr[0].irq_r then thr[0].irq_ack := false; endif;
end;

-- -----------------------------------------------------------------------------
-- Thread sequence of the configuration unit
-- -----------------------------------------------------------------------------
ruleset t : tid_t do
  -- A thread comes online only once no thread holds more than its limit,
  -- so its reserve is never claimed from registers that are still in flight
  rule "offline thread starts its init pulse"
    thr[t].st = S_OFFLINE & wants(t) & within_limits()
  ==>
  begin
    thr[t].st := S_INIT;
  end;

  -- Every map is zero and numbering restarts, so the program starts over
  rule "init pulse ends"
    thr[t].st = S_INIT
  ==>
  begin
    thr[t].fe_pc := 0;
    thr[t].ret   := 0;
    thr[t].st    := S_ACTIVE;
  end;

  rule "active thread is asked to stop"
    thr[t].st = S_ACTIVE & (!wants(t) | thr[t].park_r)
  ==>
  begin
    thr[t].st := S_STOPPING;
    thr[t].ph := PH_DRAIN;
  end;

  rule "drain ends with the thread idle"
    thr[t].st = S_STOPPING & thr[t].ph = PH_DRAIN & idle(t)
  ==>
  begin
    thr[t].ph       := PH_FLUSH;
    thr[t].report   := wants(t);
    thr[t].flush_rq := true;
  end;

  -- Also flush mode, where the bound runs out in the first stopping cycle
  rule "drain bound expires"
    thr[t].st = S_STOPPING & thr[t].ph = PH_DRAIN & !idle(t)
  ==>
  begin
    thr[t].ph       := PH_FLUSH;
    thr[t].report   := wants(t);
    thr[t].flush_rq := true;
  end;

  rule "flush acknowledge"
    thr[t].flush_ak
  ==>
  begin
    assert thr[t].st = S_STOPPING & thr[t].ph = PH_FLUSH & thr[t].flush_rq
           "flush acknowledge in a state that does not wait for it";
    assert thr[t].n = 0 "flush leaves ops of the thread in flight";
    thr[t].flush_rq := false;
    thr[t].flush_ak := false;
    thr[t].ph       := PH_SETTLE;
    undefine thr[t].report;
  end;

  rule "stopped thread settles"
    thr[t].st = S_STOPPING & thr[t].ph = PH_SETTLE & idle(t)
  ==>
  begin
    undefine thr[t].ph;
    if !wants(t) then
      thr[t].st     := S_RELEASING;
      thr[t].rel_rq := true;
    elsif thr[t].park_r then
      thr[t].st := S_PARKED;
    else
      thr[t].st := S_ACTIVE;
    endif;
  end;

  rule "parked thread leaves"
    thr[t].st = S_PARKED & (!wants(t) | !thr[t].park_r)
  ==>
  begin
    if !wants(t) then
      thr[t].st     := S_RELEASING;
      thr[t].rel_rq := true;
    else
      thr[t].st := S_ACTIVE;
    endif;
  end;

  rule "release done"
    thr[t].rel_done
  ==>
  begin
    assert thr[t].st = S_RELEASING & thr[t].rel_rq "release done in a state that does not wait for it";
    thr[t].rel_rq   := false;
    thr[t].rel_done := false;
    thr[t].st       := S_OFFLINE;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Software, through APB
-- -----------------------------------------------------------------------------
-- A refused write changes nothing, so only accepted writes are rules. A
-- MODE write is refused when the limits in force of the threads below the
-- new mode sum past the pool.
ruleset m : mode_t do
  rule "MODE write"
    !busy() & limits_fit(m, lim0)
  ==>
  begin
    mode      := m;
    mode_busy := true;
  end;
endruleset;

-- An apply of thread 0's limit completes at once. A lowered limit only
-- stops allocation until occupancy is under it.
ruleset l : 1..SPOOL do
  rule "APPLY of thread 0's limit"
    !busy() & l != lim0 & limits_fit(mode, l)
  ==>
  begin
    lim0 := l;
  end;
endruleset;

rule "mode change completes"
  mode_busy & forall t : tid_t do settled(t) endforall
==>
begin
  mode_busy := false;
end;

-- Port A alone, since fencing A and its sibling together is refused
ruleset f : boolean do
  rule "FENCE write"
    !busy()
  ==>
  begin
    fenced     := f;
    fence_busy := true;
  end;
endruleset;

rule "fence change completes"
  fence_busy & !(fenced & port_a != PA_EMPTY)
==>
begin
  fence_busy := false;
end;

-- -----------------------------------------------------------------------------
-- Reset
-- -----------------------------------------------------------------------------
startstate "reset"
begin
  for t : tid_t do
    undefine thr[t];
    alias th : thr[t] do
      if t = 0 then th.st := S_ACTIVE; else th.st := S_OFFLINE; endif;
      th.park_r   := false;
      th.off_r    := false;
      th.irq_r    := false;
      th.irq_ack  := false;
      th.flush_rq := false;
      th.flush_ak := false;
      th.rel_rq   := false;
      th.rel_done := false;
      th.comm     := 0;
      th.walk     := 0;
      th.n     := 0;
      th.fe_pc := 0;
      th.ret   := 0;
    endalias;
  endfor;
  free_n     := NP;
  mode       := 1;
  lim0       := 1;
  mode_busy  := false;
  fence_busy := false;
  fenced     := false;
  port_a     := PA_EMPTY;
  undefine port_tid;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
-- Every register is free, or held once by one thread
function held() : 0..NT*(NA+2*NOPS);
var c : 0..NT*(NA+2*NOPS);
begin
  c := 0;
  for t : tid_t do c := c + thr[t].n + thr[t].walk + thr[t].comm; endfor;
  return c;
end;

invariant "every register is free, speculative, walked or committed, once"
  free_n + held() = NP;

invariant "only running threads hold ops in flight"
  forall t : tid_t do
    thr[t].n = 0 | thr[t].st = S_ACTIVE | thr[t].st = S_STOPPING
  endforall;

invariant "a parked thread keeps its committed registers and nothing else"
  forall t : tid_t do
    thr[t].st != S_PARKED | idle(t)
  endforall;

invariant "program order survives every kill"
  forall t : tid_t do
    forall i : slot_t do
      i >= thr[t].n | thr[t].rob[i].pc = (thr[t].ret + i) % PLEN
    endforall &
    thr[t].fe_pc = (thr[t].ret + thr[t].n) % PLEN
  endforall;

invariant "an offline thread holds no register"
  forall t : tid_t do
    (thr[t].st != S_OFFLINE & thr[t].st != S_INIT) | (idle(t) & thr[t].comm = 0)
  endforall;

-- Reserves are met from the free list, so a running thread under its
-- reserve always finds a register
function unmet() : 0..NT;
var c : 0..NT;
begin
  c := 0;
  for t : tid_t do
    if counts_for_reserve(t) & occupancy(t) < reserve(t) then
      c := c + reserve(t) - occupancy(t);
    endif;
  endfor;
  return c;
end;

invariant "the free list covers every unmet reserve"
  unmet() <= free_n;

liveness "every change completes and every thread settles"
  !mode_busy & !fence_busy & settled(0) & settled(1);

liveness "a running thread renames again"
  forall t : tid_t do thr[t].st != S_ACTIVE | thr[t].n > 0 endforall;
