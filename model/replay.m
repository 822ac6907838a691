-- =============================================================================
-- replay.m : replay-cancel pipeline model, two threads
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
-- Thread 0 runs LOAD, LOAD (address from the first load), ALU. Thread 1 runs
-- LOAD, ALU, DIV, each op reading the result of the one before. Loads share
-- one load port and its four shadow slots, and ALU ops and the divide share
-- one integer port.
const
  NT      : 2;
  NOPS    : 3;
  NOP     : 6;
  NSLOT   : 4;
  DIV_MIN : 6;
  DIV_MAX : 7;
  RSV     : 3;

type
  tid_t   : 0..NT-1;
  op_t    : 0..NOP-1;
  opx_t   : 0..NOP;
  slot_t  : 0..NSLOT-1;
  mask_t  : array [slot_t] of boolean;
  age_t   : 2..5;
  phase_t : enum { P_NEW, P_WAIT, P_ISS, P_DONE, P_DEAD };
  kind_t  : enum { K_LOAD, K_ALU, K_DIV };
  resp_t  : enum { R_NONE, R_HIT, R_MISS, R_BANK };
  drep_t  : enum { D_NONE, D_ACC_MIN, D_ACC_MAX, D_REJ };
  step_t  : enum { S_ENV, S_FRONT, S_PICK };

  entry_t : record
    ph    : phase_t;
    rdy   : boolean;
    msk   : mask_t;
    rec   : boolean;
    armed : boolean;
    ok    : boolean;
    own   : slot_t;
  end;

  busy_t : record
    rdy : boolean;
    msk : mask_t;
    rec : boolean;
  end;

  pkt_t : record
    v    : boolean;
    op   : op_t;
    msk  : mask_t;
    slot : slot_t;
  end;

  shadow_t : record
    v    : boolean;
    op   : op_t;
    msk  : mask_t;
    age  : age_t;
    drop : boolean;
    thr  : boolean;
    rsp  : resp_t;
  end;

  divpend_t : record
    v    : boolean;
    op   : op_t;
    age  : 2..3;
    live : boolean;
    rep  : drep_t;
  end;

  divwake_t : record
    v    : boolean;
    op   : op_t;
    left : 1..DIV_MAX;
  end;

  opflag_t : array [op_t] of boolean;
  opmask_t : array [op_t] of mask_t;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  ent      : array [op_t] of entry_t;
  tbl      : array [op_t] of busy_t;
  avail    : opflag_t;
  ialu     : pkt_t;
  ild      : pkt_t;
  shd      : array [slot_t] of shadow_t;
  slot_now : slot_t;
  thr      : array [tid_t] of boolean;
  refpend  : opflag_t;
  refq     : opflag_t;
  dpend    : divpend_t;
  dwk      : divwake_t;
  dblk     : 0..DIV_MAX;
  rsv      : array [1..RSV] of boolean;
  aland    : boolean;
  dland    : 0..DIV_MAX;
  stp      : step_t;
  c_resp   : resp_t;
  c_div    : drep_t;
  c_refill : boolean;
  c_kill   : opx_t;
  c_disp   : array [tid_t] of boolean;
  c_cancel : mask_t;
  c_elig   : opflag_t;

-- -----------------------------------------------------------------------------
-- Program
-- -----------------------------------------------------------------------------
function kind(o : op_t) : kind_t;
begin
  if o = 0 | o = 1 | o = 3 then return K_LOAD; endif;
  if o = 2 | o = 4 then return K_ALU; endif;
  return K_DIV;
end;

function hassrc(o : op_t) : boolean;
begin
  return o != 0 & o != 3;
end;

function src(o : op_t) : op_t;
begin
  return o - 1;
end;

-- ops 2 and 5 have no consumer, so their results are not tracked
function consumed(o : op_t) : boolean;
begin
  return o != 2 & o != 5;
end;

function tid(o : op_t) : tid_t;
begin
  return o / NOPS;
end;

function sq(o : op_t) : 0..NOPS-1;
begin
  return o % NOPS;
end;

-- -----------------------------------------------------------------------------
-- Masks
-- -----------------------------------------------------------------------------
function hits(m : mask_t; c : mask_t) : boolean;
begin
  return exists s : slot_t do m[s] & c[s] endexists;
end;

function strip(m : mask_t; c : mask_t) : mask_t;
var r : mask_t;
begin
  for s : slot_t do r[s] := m[s] & !c[s]; endfor;
  return r;
end;

function none() : mask_t;
var r : mask_t;
begin
  for s : slot_t do r[s] := false; endfor;
  return r;
end;

function empty(m : mask_t) : boolean;
begin
  return forall s : slot_t do !m[s] endforall;
end;

-- a bit may sit in a live mask only while its load's shadow is open
function open_bits(m : mask_t) : boolean;
begin
  return forall s : slot_t do
    !m[s] | (shd[s].v & !shd[s].drop & !shd[s].thr & shd[s].age >= 4)
  endforall;
end;

-- -----------------------------------------------------------------------------
-- Kill bus
-- -----------------------------------------------------------------------------
function killed_now(o : op_t) : boolean;
begin
  return c_kill != NOP & tid(c_kill) = tid(o) & sq(o) >= sq(c_kill);
end;

-- -----------------------------------------------------------------------------
-- Replay outputs, from registered state and the kill of this cycle
-- -----------------------------------------------------------------------------
function acts(s : slot_t) : boolean;
begin
  return shd[s].v & !shd[s].drop & shd[s].age = 5 & !killed_now(shd[s].op);
end;

function cancel_mask() : mask_t;
var r : mask_t;
begin
  for s : slot_t do
    r[s] := false;
    if shd[s].v then
      if shd[s].drop then
        r[s] := true;
      elsif shd[s].age = 5 then
        r[s] := killed_now(shd[s].op) | shd[s].rsp != R_HIT;
      endif;
    endif;
  endfor;
  return r;
end;

function clear_mask() : mask_t;
var r : mask_t;
begin
  for s : slot_t do
    r[s] := acts(s) & shd[s].rsp = R_HIT;
  endfor;
  return r;
end;

-- -----------------------------------------------------------------------------
-- Issue eligibility
-- -----------------------------------------------------------------------------
function div_blocked() : boolean;
begin
  return dblk > 0 | (ialu.v & kind(ialu.op) = K_DIV);
end;

function eligible(o : op_t; cancel : mask_t) : boolean;
begin
  if ent[o].ph != P_WAIT then return false; endif;
  if killed_now(o) then return false; endif;
  if !ent[o].rdy then return false; endif;
  if hits(ent[o].msk, cancel) then return false; endif;
  if kind(o) = K_DIV & div_blocked() then return false; endif;
  if kind(o) = K_ALU & rsv[1] then return false; endif;
  return true;
end;

-- the load port picks among ops 0, 1 and 3, the integer port among 2, 4, 5
function port_op(is_load : boolean; n : 0..3) : opx_t;
begin
  if n = 3 then return NOP; endif;
  if is_load then
    if n = 2 then return 3; endif;
    return n;
  endif;
  if n = 0 then return 2; endif;
  return n + 3;
end;

function pick_ok(is_load : boolean; n : 0..3) : boolean;
var p : opx_t;
begin
  p := port_op(is_load, n);
  if p = NOP then
    return !exists m : 0..2 do c_elig[port_op(is_load, m)] endexists;
  endif;
  return c_elig[p];
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
procedure cycle(pl : opx_t; pi : opx_t);
var
  cancel  : mask_t;
  confirm : mask_t;
  old     : array [op_t] of entry_t;
  oldtbl  : array [op_t] of busy_t;
  wv      : opflag_t;
  wm      : opmask_t;
  ldone   : opflag_t;
  lrep    : opflag_t;
  dacc    : opflag_t;
  drej    : opflag_t;
  rearms  : 0..3;
  picked  : boolean;
  e       : entry_t;
  o       : op_t;
  r       : op_t;
  s       : slot_t;
  lat     : 0..DIV_MAX;
  newld   : pkt_t;
  newalu  : pkt_t;
  refilled: opx_t;
begin
  cancel  := c_cancel;
  confirm := clear_mask();
  old    := ent;
  oldtbl := tbl;

  -- writeback slots on the integer port
  assert !(aland & dland = 1) "two results land on the integer port";

  -- load responses and divider reports reaching the queue
  for q : op_t do
    ldone[q] := false;
    lrep[q]  := false;
    dacc[q]  := false;
    drej[q]  := false;
  endfor;
  for t : slot_t do
    if acts(t) & shd[t].rsp != R_NONE then
      o := shd[t].op;
      assert old[o].ph = P_ISS & old[o].own = t
        "load response reaches an entry that did not issue it";
      if shd[t].rsp = R_BANK then lrep[o] := true; else ldone[o] := true; endif;
    endif;
  endfor;
  if dpend.v & dpend.age = 3 then
    dpend.live := dpend.live & !killed_now(dpend.op);
    if dpend.live then
      o := dpend.op;
      assert old[o].ph = P_ISS "divider report reaches an entry that is not issued";
      if dpend.rep = D_REJ then drej[o] := true; else dacc[o] := true; endif;
    endif;
  endif;

  -- wakeups
  for q : op_t do
    wv[q] := false;
    undefine wm[q];
  endfor;
  if ialu.v & kind(ialu.op) = K_ALU & !killed_now(ialu.op) & !hits(ialu.msk, cancel) then
    wv[ialu.op] := true;
    wm[ialu.op] := strip(ialu.msk, confirm);
    assert open_bits(wm[ialu.op]) "wakeup carries a closed shadow bit";
  endif;
  for t : slot_t do
    if shd[t].v & !shd[t].drop & !killed_now(shd[t].op) then
      if shd[t].age = 3 & !shd[t].thr & !hits(shd[t].msk, cancel) then
        assert !wv[shd[t].op] "two wakeups for one tag";
        wv[shd[t].op] := true;
        wm[shd[t].op] := strip(shd[t].msk, confirm);
        assert open_bits(wm[shd[t].op]) "wakeup carries a closed shadow bit";
        wm[shd[t].op][t] := true;
      endif;
      if shd[t].age = 5 & shd[t].thr & shd[t].rsp = R_HIT then
        assert !wv[shd[t].op] "two wakeups for one tag";
        wv[shd[t].op] := true;
        wm[shd[t].op] := none();
      endif;
    endif;
  endfor;
  if dwk.v & dwk.left = 1 & !killed_now(dwk.op) then
    assert !wv[dwk.op] "two wakeups for one tag";
    wv[dwk.op] := true;
    wm[dwk.op] := none();
    if consumed(dwk.op) then avail[dwk.op] := true; endif;
  endif;
  for q : op_t do
    if refq[q] then
      assert !wv[q] "two wakeups for one tag";
      wv[q] := true;
      wm[q] := none();
    endif;
  endfor;
  for q : op_t do
    if wv[q] then
      assert old[q].ph != P_DEAD "wakeup of a killed op";
    endif;
  endfor;

  -- load data arrives with a hit response
  for t : slot_t do
    if shd[t].v & !shd[t].drop & shd[t].age = 4 & c_resp = R_HIT & !killed_now(shd[t].op) then
      if consumed(shd[t].op) then avail[shd[t].op] := true; endif;
    endif;
  endfor;

  -- issue queue entries
  newld.v  := false;
  newalu.v := false;
  for q : op_t do
    e := old[q];
    if e.ph = P_WAIT | e.ph = P_ISS then
      rearms := 0;
      picked := (q = pl) | (q = pi);

      if picked then
        assert e.armed "op issued twice for one arm";
        e.ph    := P_ISS;
        e.armed := false;
        e.ok    := !hassrc(q) | avail[src(q)];
        assert e.ok | !empty(e.msk) "op issued without shadow before its source is valid";
        assert open_bits(e.msk) "op picked with a closed shadow bit";
        if kind(q) = K_LOAD then
          e.own := slot_now;
          newld.v := true; newld.op := q; newld.msk := strip(e.msk, confirm);
          newld.slot := slot_now;
        else
          undefine e.own;
          newalu.v := true; newalu.op := q; newalu.msk := strip(e.msk, confirm);
          undefine newalu.slot;
        endif;
      endif;

      -- cancel acts on the mask held at the start of the cycle
      if hits(old[q].msk, cancel) then
        assert !picked "op picked with a cancelled shadow bit";
        e.rdy := false;
        e.msk := none();
        if old[q].ph = P_ISS then
          assert !e.armed "op re-armed twice";
          e.ph := P_WAIT;
          e.armed := true;
          undefine e.ok;
          undefine e.own;
          rearms := rearms + 1;
        endif;
      endif;

      -- source wakeups, by tag or by producer record
      if e.ph = P_WAIT & !picked & hassrc(q) then
        if wv[src(q)] then
          e.rdy := true;
          e.msk := wm[src(q)];
        endif;
        if pi != NOP & pi = src(q) & kind(pi) = K_ALU & old[q].ph = P_WAIT & old[q].rec then
          e.rdy := true;
          e.msk := old[pi].msk;
        endif;
      endif;

      e.msk := strip(e.msk, confirm);

      -- confirmation, response and divider report
      if e.ph = P_ISS then
        if kind(q) = K_ALU & empty(e.msk) then
          assert e.ok "op confirmed after reading an invalid source";
          e.ph := P_DONE;
        endif;
        if ldone[q] | dacc[q] then
          assert e.ok "op confirmed after reading an invalid source";
          assert empty(e.msk) "op freed with an open shadow bit";
          e.ph := P_DONE;
        endif;
        if lrep[q] | drej[q] then
          assert !e.armed "op re-armed twice";
          e.ph := P_WAIT;
          e.armed := true;
          undefine e.ok;
          undefine e.own;
          rearms := rearms + 1;
        endif;
      endif;
      assert rearms <= 1 "op re-armed twice in one cycle";

      if consumed(q) then
        if e.ph = P_WAIT then
          avail[q] := false;
        elsif picked & kind(q) = K_ALU then
          avail[q] := e.ok;
        endif;
      endif;

      -- a kill wins over everything else in the cycle
      if killed_now(q) | e.ph = P_DONE then
        if killed_now(q) then e.ph := P_DEAD; endif;
        undefine e.rdy; undefine e.msk; undefine e.rec; undefine e.armed;
        undefine e.ok; undefine e.own;
      endif;
      ent[q] := e;

    elsif e.ph = P_NEW & killed_now(q) then
      ent[q].ph := P_DEAD;
    elsif e.ph = P_DONE & killed_now(q) then
      ent[q].ph := P_DEAD;
    endif;
  endfor;

  -- busy table
  for q : op_t do
    if !isundefined(tbl[q].rdy) then
      if tbl[q].rdy & hits(tbl[q].msk, cancel) then
        tbl[q].rdy := false;
        tbl[q].msk := none();
      endif;
      if wv[q] then
        tbl[q].rdy := true;
        tbl[q].msk := wm[q];
        tbl[q].rec := false;
      endif;
      tbl[q].msk := strip(tbl[q].msk, confirm);
    endif;
  endfor;

  -- dispatch, with this cycle's wakeups, clears and cancels applied
  for t : tid_t do
    if c_disp[t] then
      o := t * NOPS;
      while old[o].ph != P_NEW do o := o + 1; endwhile;
      if !killed_now(o) then
        e.ph    := P_WAIT;
        e.rec   := false;
        e.armed := true;
        undefine e.ok;
        undefine e.own;
        if !hassrc(o) then
          e.rdy := true;
          e.msk := none();
        else
          r := src(o);
          if wv[r] then
            e.rdy := true;
            e.msk := strip(wm[r], confirm);
          elsif oldtbl[r].rdy & !hits(oldtbl[r].msk, cancel) then
            e.rdy := true;
            e.msk := strip(oldtbl[r].msk, confirm);
          else
            e.rdy := false;
            e.msk := none();
            e.rec := oldtbl[r].rec;
          endif;
        endif;
        ent[o] := e;
        if consumed(o) then
          tbl[o].rdy := false;
          tbl[o].msk := none();
          tbl[o].rec := kind(o) = K_ALU;
        endif;
      endif;
    endif;
  endfor;

  -- shadow slots
  for t : slot_t do
    if shd[t].v then
      if shd[t].drop | shd[t].age = 5 then
        if acts(t) & shd[t].rsp = R_MISS then
          refpend[shd[t].op] := true;
        endif;
        undefine shd[t];
        shd[t].v := false;
      else
        if killed_now(shd[t].op) | hits(shd[t].msk, cancel) then
          shd[t].drop := true;
        endif;
        shd[t].msk := strip(shd[t].msk, confirm);
        shd[t].age := shd[t].age + 1;
        if shd[t].age = 5 & !shd[t].drop then
          assert c_resp != R_NONE "live load without a response";
          shd[t].rsp := c_resp;
        endif;
      endif;
    endif;
  endfor;
  if ild.v then
    s := ild.slot;
    assert !shd[s].v "shadow slot still in use";
    shd[s].v    := true;
    shd[s].op   := ild.op;
    shd[s].msk  := strip(ild.msk, confirm);
    shd[s].age  := 2;
    shd[s].drop := killed_now(ild.op) | hits(ild.msk, cancel);
    shd[s].thr  := thr[tid(ild.op)];
    shd[s].rsp  := R_NONE;
  endif;

  -- divider
  if dblk > 0 then dblk := dblk - 1; endif;
  for k : 1..RSV-1 do rsv[k] := rsv[k + 1]; endfor;
  rsv[RSV] := false;
  if dland > 0 then dland := dland - 1; endif;
  if dwk.v then
    if dwk.left = 1 | killed_now(dwk.op) then
      undefine dwk;
      dwk.v := false;
    else
      dwk.left := dwk.left - 1;
    endif;
  endif;
  if dpend.v then
    if dpend.age = 2 then
      dpend.age  := 3;
      dpend.live := dpend.live & !killed_now(dpend.op);
      dpend.rep  := c_div;
    else
      if dpend.rep = D_REJ then
        if dblk < DIV_MIN - 1 then dblk := DIV_MIN - 1; endif;
      else
        if dpend.rep = D_ACC_MIN then lat := DIV_MIN; else lat := DIV_MAX; endif;
        if dblk < lat - 4 then dblk := lat - 4; endif;
        rsv[lat - 4] := true;
        dland := lat - 3;
        if dpend.live then
          dwk.v    := true;
          dwk.op   := dpend.op;
          dwk.left := lat - 4;
        endif;
      endif;
      undefine dpend;
      dpend.v := false;
    endif;
  endif;
  if ialu.v & kind(ialu.op) = K_DIV & !killed_now(ialu.op) & !hits(ialu.msk, cancel) then
    assert !dpend.v "divide sent while another awaits its report";
    dpend.v    := true;
    dpend.op   := ialu.op;
    dpend.age  := 2;
    dpend.live := true;
    dpend.rep  := D_NONE;
    if dblk < DIV_MIN - 2 then dblk := DIV_MIN - 2; endif;
  endif;
  aland := pi != NOP & kind(pi) = K_ALU;

  -- refills
  refilled := NOP;
  for q : op_t do
    refq[q] := false;
    if refpend[q] & killed_now(q) then refpend[q] := false; endif;
  endfor;
  if c_refill then
    for q : op_t do
      if refpend[q] & refilled = NOP then refilled := q; endif;
    endfor;
    if refilled != NOP then
      refpend[refilled] := false;
      refq[refilled] := true;
      if consumed(refilled) then avail[refilled] := true; endif;
    endif;
  endif;

  -- a killed op's register is never read again
  for q : op_t do
    if ent[q].ph = P_DEAD then
      undefine tbl[q];
      avail[q] := false;
    endif;
  endfor;

  -- issue registers
  ild  := newld;
  ialu := newalu;
  if !ild.v then undefine ild; ild.v := false; endif;
  if !ialu.v then undefine ialu; ialu.v := false; endif;

  slot_now := (slot_now + 1) % NSLOT;
end;

-- -----------------------------------------------------------------------------
-- Inputs, kill and dispatch, and picks, in three steps a cycle
-- -----------------------------------------------------------------------------
function resp_due() : boolean;
begin
  return exists t : slot_t do shd[t].v & !shd[t].drop & shd[t].age = 4 endexists;
end;

function div_due() : boolean;
begin
  return dpend.v & dpend.age = 2;
end;

function can_dispatch(t : tid_t) : boolean;
begin
  return exists o : op_t do tid(o) = t & ent[o].ph = P_NEW endexists;
end;

-- One kill a run, and only where it meets an issued op or a pending wakeup,
-- keeps the state count down. A kill of waiting ops only frees entries.
function in_flight(o : op_t) : boolean;
begin
  return ent[o].ph = P_ISS | refpend[o] | refq[o] | (dwk.v & dwk.op = o);
end;

function can_kill(k : op_t) : boolean;
begin
  return !exists o : op_t do ent[o].ph = P_DEAD endexists &
         exists o : op_t do tid(o) = tid(k) & sq(o) >= sq(k) & in_flight(o) endexists;
end;

ruleset r : resp_t; d : drep_t; f : boolean do
  rule "load response, divider report, refill"
    stp = S_ENV &
    (r != R_NONE) = resp_due() &
    (d != D_NONE) = div_due() &
    (!f | exists o : op_t do refpend[o] endexists)
  ==>
  begin
    c_resp   := r;
    c_div    := d;
    c_refill := f;
    stp      := S_FRONT;
  end;
endruleset;

ruleset k : opx_t; d0 : boolean; d1 : boolean do
  rule "kill and dispatch"
    stp = S_FRONT &
    (k = NOP | can_kill(k)) &
    (!d0 | can_dispatch(0)) &
    (!d1 | can_dispatch(1))
  ==>
  begin
    c_kill    := k;
    c_disp[0] := d0;
    c_disp[1] := d1;
    c_cancel  := cancel_mask();
    for o : op_t do c_elig[o] := eligible(o, c_cancel); endfor;
    stp       := S_PICK;
  end;
endruleset;

ruleset pl : 0..3; pi : 0..3 do
  rule "pick and clock"
    stp = S_PICK & pick_ok(true, pl) & pick_ok(false, pi)
  ==>
  begin
    cycle(port_op(true, pl), port_op(false, pi));
    stp := S_ENV;
    undefine c_resp;
    undefine c_div;
    undefine c_refill;
    undefine c_kill;
    undefine c_disp;
    undefine c_cancel;
    undefine c_elig;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Reset, with the throttle of thread 1 fixed for the run
-- -----------------------------------------------------------------------------
ruleset th1 : boolean do
  startstate "reset"
  begin
    for o : op_t do
      undefine ent[o];
      ent[o].ph := P_NEW;
      undefine tbl[o];
      avail[o]   := false;
      refpend[o] := false;
      refq[o]    := false;
    endfor;
    undefine ialu;
    ialu.v := false;
    undefine ild;
    ild.v := false;
    for t : slot_t do
      undefine shd[t];
      shd[t].v := false;
    endfor;
    slot_now := 0;
    thr[0] := false;
    thr[1] := th1;
    undefine dpend;
    dpend.v := false;
    undefine dwk;
    dwk.v := false;
    dblk := 0;
    for k : 1..RSV do rsv[k] := false; endfor;
    aland := false;
    dland := 0;
    stp := S_ENV;
    undefine c_resp;
    undefine c_div;
    undefine c_refill;
    undefine c_kill;
    undefine c_disp;
    undefine c_cancel;
    undefine c_elig;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "waiting entries are armed, issued ones are not"
  forall o : op_t do
    (ent[o].ph != P_WAIT | ent[o].armed) & (ent[o].ph != P_ISS | !ent[o].armed)
  endforall;

invariant "live masks name open shadows only"
  stp != S_ENV |
  forall o : op_t do
    (ent[o].ph != P_WAIT & ent[o].ph != P_ISS) | open_bits(ent[o].msk)
  endforall;

invariant "busy table names open shadows only"
  stp != S_ENV |
  forall o : op_t do
    ent[o].ph = P_NEW | ent[o].ph = P_DEAD | isundefined(tbl[o].rdy) | !tbl[o].rdy | open_bits(tbl[o].msk)
  endforall;

invariant "packets and slots name open shadows only"
  stp != S_ENV |
  ((!ialu.v | open_bits(ialu.msk)) & (!ild.v | open_bits(ild.msk)) &
   forall t : slot_t do !shd[t].v | shd[t].drop | open_bits(shd[t].msk) endforall);

invariant "ready without a shadow means the value is valid"
  stp != S_ENV |
  forall o : op_t do
    (ent[o].ph != P_WAIT | !hassrc(o) | !ent[o].rdy | !empty(ent[o].msk) |
     ent[src(o)].ph = P_DEAD | avail[src(o)]) &
    (ent[o].ph = P_NEW | ent[o].ph = P_DEAD | isundefined(tbl[o].rdy) | !tbl[o].rdy |
     !empty(tbl[o].msk) | avail[o])
  endforall;

invariant "a kill removes every younger op of its thread"
  forall o : op_t do
    ent[o].ph != P_DEAD |
    forall y : op_t do tid(y) != tid(o) | sq(y) < sq(o) | ent[y].ph = P_DEAD endforall
  endforall;

invariant "killed loads are not refilled"
  forall o : op_t do !(refpend[o] | refq[o]) | ent[o].ph != P_DEAD endforall;

liveness "every op completes or is killed"
  forall o : op_t do ent[o].ph = P_DONE | ent[o].ph = P_DEAD endforall;
