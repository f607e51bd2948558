-- Request/status handshake between two link sides, message level.

-- SIZES
const
  TAPS       : 1;
  COEF_MAX   : 1;                 -- tap limits are 0 and COEF_MAX
  SUM_MAX    : 1;
  PRESETS    : 2;
  HOLD_MIN   : 3;                 -- slots; the round trip is at most 3
  RETRIES    : 1;
  ACTIVE     : 1;                 -- sides whose engine takes commands
  CMD_TAPS   : 1;                 -- taps that tap commands address
  CMD_DEC    : false;             -- decrement commands
  BLIND_SLOTS: 1;                 -- slots per blind phase
  FRAME_AGE  : 1;                 -- a frame is delivered or lost by the next slot

  -- Fallback switches. The first turns the fallback off, the next two restore
  -- earlier text of the specification (updated statuses, steps served at
  -- once), and the last lets the fallback come before the partner's request
  -- timer could have ended a wait that overlapped our last good frame.
  FALLBACK_ON      : true;
  FALLBACK_UPDATED : false;
  FALLBACK_STEPS   : false;
  FALLBACK_EARLY   : false;

  -- Environment cut down for the two-way run: no receive resets, no
  -- software commands in idle and no failed state.
  RESETS           : false;
  SOFTWARE         : false;
  FAILED           : false;       -- failed, which counts like training with the engine idle

  -- The liveness check runs past five minutes with the fallback on, so the
  -- default run relies on the invariant "a spent fallback count has no
  -- lock-breaking setting".
  CHECK_LIVE       : false;

type
  side_t   : 0..1;
  tap_t    : 0..TAPS-1;
  pidx_t   : 0..PRESETS-1;
  coef_t   : 0..COEF_MAX;
  level_t  : enum { HOLD, INC, DEC };
  status_t : enum { NOT_UPD, UPDATED, MINIMUM, MAXIMUM };
  result_t : enum { R_NONE, R_UPDATED, R_MINIMUM, R_MAXIMUM, R_FAILED };
  state_t  : enum { IDLE, BLIND, INIT, READY, SEND, HOLDING };
  kind_t   : enum { K_TAP, K_PRESET };
  count_t  : enum { F_EARLY, F_LATE, F_DONE };   -- fallback count below, past the wait bound, spent
  sup_t    : enum { S_IDLE, S_TRAIN, S_FAILED };

  request_t : record
    level  : array [tap_t] of level_t;
    preset : boolean;
    pidx   : pidx_t;
    tag    : boolean;             -- ghost, command that made the field
  end;

  frame_t : record
    req     : request_t;
    sts     : array [tap_t] of status_t;
    sts_tag : boolean;            -- ghost, command served last by the sender
    sts_fb  : boolean;            -- ghost, statuses set by a fallback
    breaks  : boolean;            -- sent with a setting that breaks the receiver's lock
  end;

  channel_t : record
    full  : boolean;
    age   : 0..FRAME_AGE;
    frame : frame_t;
  end;

  engine_t : record
    st        : state_t;
    count     : 0..HOLD_MIN;      -- blind phase slots or initial hold slots left
    blind_pre : boolean;          -- blind second phase, preset out
    retries   : 0..RETRIES;
    kind      : kind_t;
    tap       : tap_t;
    dir       : level_t;
    pidx      : pidx_t;
    pending   : boolean;          -- software command waiting for init
    software  : boolean;          -- command came in idle
    result    : result_t;
    recovery  : pidx_t;
    init_done : boolean;
    tag       : boolean;          -- ghost
    known     : boolean;          -- ghost, partner coefficients known
    lost      : boolean;          -- ghost, partner reset during the command
    belief    : array [tap_t] of coef_t;   -- ghost
    wait_early: boolean;          -- ghost, wait began before the partner's count passed the wait bound
  end;

  responder_t : record
    last_known : boolean;
    last       : request_t;
    valid      : boolean;
    coef       : array [tap_t] of coef_t;
    sts        : array [tap_t] of status_t;
    served_tag : boolean;         -- ghost
    breaks     : boolean;         -- our transmitter breaks the partner's frame lock
    held       : boolean;         -- steps refused until a preset, after a fallback
    count      : count_t;
    sts_fb     : boolean;         -- ghost, statuses set by the fallback, no good frame since
    from_fb    : boolean;         -- ghost, coefficients from a fallback, no preset since
  end;

var
  eng   : array [side_t] of engine_t;
  rsp   : array [side_t] of responder_t;
  chan  : array [side_t] of channel_t;    -- chan[s] carries frames sent by side s
  sent  : array [side_t] of boolean;      -- frame of this slot sent
  sup   : array [side_t] of sup_t;

-- PRESET TABLE
function preset_coef (p : pidx_t; t : tap_t) : coef_t;
begin
  if p = t then return 1; else return 0; endif;
end;

function preset_breaks (p : pidx_t) : boolean;
begin
  return p = 0;
end;

-- The recovery preset is 0 on every tap and never breaks lock.
function recovery_coef (t : tap_t) : coef_t;
begin
  return 0;
end;

function other (s : side_t) : side_t;
begin
  if s = 0 then return 1; else return 0; endif;
end;

-- A responder whose partner engine takes commands. The other responder
-- serves blind presets only, so its coefficients and statuses are not kept.
function served (s : side_t) : boolean;
begin
  return other(s) < ACTIVE;
end;

function waiting (s : side_t) : boolean;
begin
  return eng[s].st = INIT | eng[s].st = SEND | eng[s].st = HOLDING;
end;

function busy (s : side_t) : boolean;
begin
  return eng[s].st = SEND | eng[s].st = HOLDING | eng[s].pending;
end;

function mag_sum (s : side_t) : 0..TAPS*COEF_MAX;
var total : 0..TAPS*COEF_MAX;
begin
  total := 0;
  for t : tap_t do total := total + rsp[s].coef[t]; endfor;
  return total;
end;

-- REQUEST FIELD OF AN ENGINE
function request_of (s : side_t) : request_t;
var r : request_t;
begin
  for t : tap_t do r.level[t] := HOLD; endfor;
  r.preset := false;
  r.pidx := 0;
  r.tag := eng[s].tag;
  if eng[s].st = SEND then
    if eng[s].kind = K_PRESET then
      r.preset := true;
      r.pidx := eng[s].pidx;
    else
      r.level[eng[s].tap] := eng[s].dir;
    endif;
  elsif eng[s].st = BLIND & eng[s].blind_pre then
    r.preset := true;
    r.pidx := eng[s].recovery;
  endif;
  return r;
end;

-- ENGINE BOOKKEEPING
procedure clear_command (s : side_t);
begin
  undefine eng[s].kind;
  undefine eng[s].tap;
  undefine eng[s].dir;
  undefine eng[s].pidx;
  eng[s].pending := false;
  undefine eng[s].software;
end;

procedure forget_partner (s : side_t);
begin
  eng[s].known := false;
  undefine eng[s].belief;
end;

procedure start_wait (s : side_t);
begin
  eng[s].retries := 0;
  eng[s].wait_early := rsp[other(s)].count = F_EARLY;
end;

procedure stop_wait (s : side_t);
begin
  undefine eng[s].retries;
  eng[s].wait_early := false;
end;

procedure enter_init (s : side_t);
begin
  eng[s].st := INIT;
  eng[s].count := HOLD_MIN;
  eng[s].blind_pre := false;
  eng[s].init_done := false;
  stop_wait(s);
end;

procedure enter_idle (s : side_t);
begin
  eng[s].st := IDLE;
  eng[s].count := 0;
  eng[s].blind_pre := false;
  stop_wait(s);
  clear_command(s);
end;

-- A result leaves the engine in ready, or in idle for a software command.
procedure report (s : side_t; r : result_t);
var p : side_t;
begin
  p := other(s);
  undefine eng[s].result;
  if eng[s].lost then
    forget_partner(s);
  endif;
  if r = R_FAILED then
    forget_partner(s);
    eng[s].init_done := false;
    enter_idle(s);
  else
    if eng[s].known then
      if eng[s].kind = K_PRESET then
        for t : tap_t do eng[s].belief[t] := preset_coef(eng[s].pidx, t); endfor;
      elsif r = R_UPDATED then
        if eng[s].dir = INC then
          eng[s].belief[eng[s].tap] := eng[s].belief[eng[s].tap] + 1;
        else
          eng[s].belief[eng[s].tap] := eng[s].belief[eng[s].tap] - 1;
        endif;
      endif;
    elsif eng[s].kind = K_PRESET & !eng[s].lost then
      eng[s].known := true;
      for t : tap_t do eng[s].belief[t] := preset_coef(eng[s].pidx, t); endfor;
    endif;
    if eng[s].known then
      assert !rsp[p].from_fb "result taken on a fallback";
      assert rsp[p].valid "result with partner coefficients invalid";
      for t : tap_t do
        assert eng[s].belief[t] = rsp[p].coef[t] "step applied other than once";
      endfor;
    endif;
    if eng[s].software then
      eng[s].st := IDLE;
      eng[s].count := 0;
      stop_wait(s);
      clear_command(s);
    else
      eng[s].st := READY;
      stop_wait(s);
      clear_command(s);
    endif;
  endif;
end;

-- An aborted command ends failed.
procedure abort_command (s : side_t);
begin
  undefine eng[s].result;
  forget_partner(s);
end;

procedure begin_send (s : side_t);
begin
  eng[s].lost := false;
  eng[s].st := SEND;
  eng[s].pending := false;
  start_wait(s);
end;

-- ENGINE ON A GOOD FRAME
procedure engine_status (s : side_t; f : frame_t);
var all_nu : boolean; all_up : boolean; t0 : tap_t;
begin
  all_nu := true;
  all_up := true;
  for t : tap_t do
    if f.sts[t] != NOT_UPD then all_nu := false; endif;
    if f.sts[t] != UPDATED then all_up := false; endif;
  endfor;

  switch eng[s].st
  case IDLE, BLIND:

  case INIT:
    if eng[s].count = 0 & all_nu then
      eng[s].init_done := true;
      if eng[s].pending then
        begin_send(s);
      else
        eng[s].st := READY;
        stop_wait(s);
      endif;
    endif;

  case READY:
    assert all_nu "status changed in ready";

  case SEND:
    if eng[s].kind = K_PRESET then
      assert all_nu | all_up "mixed preset status";
      if all_up then
        assert !f.sts_fb "fallback status taken as a reply";
        assert f.sts_tag = eng[s].tag "stale reply taken in send";
        eng[s].result := R_UPDATED;
        eng[s].st := HOLDING;
        start_wait(s);
      endif;
    else
      t0 := eng[s].tap;
      for t : tap_t do
        if t != t0 then assert f.sts[t] = NOT_UPD "status on another tap"; endif;
      endfor;
      if f.sts[t0] != NOT_UPD then
        assert !f.sts_fb "fallback status taken as a reply";
        assert f.sts_tag = eng[s].tag "stale reply taken in send";
        switch f.sts[t0]
        case UPDATED: eng[s].result := R_UPDATED;
        case MINIMUM: eng[s].result := R_MINIMUM;
        case MAXIMUM: eng[s].result := R_MAXIMUM;
        endswitch;
        eng[s].st := HOLDING;
        start_wait(s);
      endif;
    endif;

  case HOLDING:
    if eng[s].kind = K_PRESET then
      assert all_nu | all_up "mixed preset status";
      if all_nu then report(s, R_UPDATED); endif;
    else
      t0 := eng[s].tap;
      for t : tap_t do
        if t != t0 then assert f.sts[t] = NOT_UPD "status on another tap"; endif;
      endfor;
      if f.sts[t0] = NOT_UPD then
        report(s, eng[s].result);
      else
        assert (f.sts[t0] = UPDATED & eng[s].result = R_UPDATED)
             | (f.sts[t0] = MINIMUM & eng[s].result = R_MINIMUM)
             | (f.sts[t0] = MAXIMUM & eng[s].result = R_MAXIMUM)
             "status changed in hold";
      endif;
    endif;
  endswitch;
end;

-- RESPONDER ON A GOOD FRAME
procedure responder_request (s : side_t; q : request_t);
var active : 0..TAPS; edge : boolean; was_hold : boolean; total : 0..TAPS*COEF_MAX;
begin
  active := 0;
  for t : tap_t do
    if q.level[t] != HOLD then active := active + 1; endif;
  endfor;
  assert active <= 1 "more than one tap request";
  assert !(q.preset & active > 0) "preset with a tap request";

  if !served(s) then
    if rsp[s].last_known & q.preset & !rsp[s].last.preset then
      rsp[s].breaks := preset_breaks(q.pidx);
    endif;
  elsif rsp[s].last_known then
    if q.preset then
      if !rsp[s].last.preset then
        rsp[s].valid := true;
        rsp[s].held := false;
        rsp[s].from_fb := false;
        rsp[s].breaks := preset_breaks(q.pidx);
        for t : tap_t do
          rsp[s].coef[t] := preset_coef(q.pidx, t);
          rsp[s].sts[t] := UPDATED;
        endfor;
        rsp[s].served_tag := q.tag;
      endif;
    else
      if rsp[s].last.preset then
        for t : tap_t do rsp[s].sts[t] := NOT_UPD; endfor;
      endif;
      for t : tap_t do
        was_hold := rsp[s].last.level[t] = HOLD;
        edge := was_hold & q.level[t] != HOLD;
        if q.level[t] = HOLD then
          rsp[s].sts[t] := NOT_UPD;
        elsif edge & rsp[s].valid & !rsp[s].held then
          rsp[s].served_tag := q.tag;
          total := mag_sum(s);
          if q.level[t] = INC then
            if rsp[s].coef[t] >= COEF_MAX | total >= SUM_MAX then
              rsp[s].sts[t] := MAXIMUM;
            else
              rsp[s].coef[t] := rsp[s].coef[t] + 1;
              rsp[s].sts[t] := UPDATED;
            endif;
          else
            if rsp[s].coef[t] <= 0 then
              rsp[s].sts[t] := MINIMUM;
            else
              rsp[s].coef[t] := rsp[s].coef[t] - 1;
              rsp[s].sts[t] := UPDATED;
            endif;
          endif;
        endif;
      endfor;
    endif;
  endif;

  rsp[s].last_known := true;
  rsp[s].last := q;
  undefine rsp[s].last.tag;
  if !served(s) then
    undefine rsp[s].last.level;
    undefine rsp[s].last.pidx;
  endif;
  rsp[s].sts_fb := false;
  rsp[s].count := F_EARLY;
end;

procedure clear_responder (s : side_t);
begin
  rsp[s].last_known := false;
  undefine rsp[s].last;
  rsp[s].valid := false;
  rsp[s].held := false;
  rsp[s].from_fb := false;
  undefine rsp[s].coef;
  for t : tap_t do rsp[s].sts[t] := NOT_UPD; endfor;
  rsp[s].sts_fb := false;
end;

-- Held at 0 in idle, and kept through restarts and failed.
procedure set_sup (s : side_t; st : sup_t);
begin
  sup[s] := st;
  if st = S_IDLE then rsp[s].count := F_EARLY; endif;
end;

function counting (s : side_t) : boolean;
begin
  return sup[s] = S_TRAIN | sup[s] = S_FAILED;
end;

-- START
-- Both drivers may hold lock-breaking settings from before the reset. One
-- side breaking alone is reached from these two starts.
ruleset broken : boolean do
startstate "both sides out of reset"
begin
  for s : side_t do
    undefine eng[s].result;
    eng[s].recovery := 0;
    eng[s].init_done := false;
    eng[s].tag := false;
    eng[s].lost := false;
    eng[s].wait_early := false;
    enter_idle(s);
    forget_partner(s);
    clear_responder(s);
    rsp[s].served_tag := false;
    rsp[s].breaks := broken;
    rsp[s].count := F_EARLY;
    if s < ACTIVE then sup[s] := S_IDLE; else sup[s] := S_TRAIN; endif;
    chan[s].full := false;
    chan[s].age := 0;
    undefine chan[s].frame;
    sent[s] := false;
  endfor;
end;
endruleset;

-- FRAMES
ruleset s : side_t do

  rule "send frame"
    !sent[s] & !chan[s].full
  ==>
    chan[s].full := true;
    chan[s].age := 0;
    chan[s].frame.req := request_of(s);
    chan[s].frame.sts := rsp[s].sts;
    chan[s].frame.sts_tag := rsp[s].served_tag;
    chan[s].frame.sts_fb := rsp[s].sts_fb;
    chan[s].frame.breaks := rsp[s].breaks;
    sent[s] := true;
  endrule;

  rule "frame lost or CRC bad"
    chan[s].full
  ==>
    chan[s].full := false;
    chan[s].age := 0;
    undefine chan[s].frame;
  endrule;

  rule "good frame"
    chan[s].full & !chan[s].frame.breaks
  ==>
  var f : frame_t; r : side_t;
  begin
    f := chan[s].frame;
    r := other(s);
    chan[s].full := false;
    chan[s].age := 0;
    undefine chan[s].frame;
    if waiting(s) then eng[s].wait_early := true; endif;
    responder_request(r, f.req);
    engine_status(r, f);
  endrule;

endruleset;

-- SLOT TICK
rule "slot tick"
  sent[0] & sent[1]
  & !(chan[0].full & chan[0].age = FRAME_AGE)
  & !(chan[1].full & chan[1].age = FRAME_AGE)
==>
  for s : side_t do
    sent[s] := false;
    if chan[s].full then chan[s].age := chan[s].age + 1; endif;

    switch eng[s].st
    case BLIND:
      if eng[s].count > 1 then
        eng[s].count := eng[s].count - 1;
      elsif !eng[s].blind_pre then
        eng[s].blind_pre := true;
        eng[s].count := BLIND_SLOTS;
      else
        eng[s].recovery := (eng[s].recovery + 1) % PRESETS;
        if s < ACTIVE then
          enter_init(s);
        else
          enter_idle(s);
        endif;
      endif;
    case INIT:
      if eng[s].count > 0 then
        eng[s].count := eng[s].count - 1;
        if eng[s].count = 0 then start_wait(s); endif;
      endif;
    else
    endswitch;
  endfor;
endrule;

-- REQUEST TIMER
-- The timer may expire in any slot, which covers every REQ_TIMEOUT value.
ruleset s : side_t do
  rule "request timer expires"
    (eng[s].st = INIT & eng[s].count = 0) | eng[s].st = SEND | eng[s].st = HOLDING
  ==>
    if eng[s].retries < RETRIES then
      eng[s].retries := eng[s].retries + 1;
    else
      report(s, R_FAILED);
    endif;
  endrule;
endruleset;

-- COMMANDS
ruleset s : side_t; t : tap_t; d : level_t do
  rule "tap command"
    s < ACTIVE & t < CMD_TAPS & d != HOLD & (CMD_DEC | d != DEC)
    & ((eng[s].st = READY & sup[s] = S_TRAIN) | (SOFTWARE & eng[s].st = IDLE & sup[s] = S_IDLE))
  ==>
    eng[s].tag := !eng[s].tag;
    eng[s].kind := K_TAP;
    eng[s].tap := t;
    eng[s].dir := d;
    eng[s].software := eng[s].st = IDLE;
    if eng[s].st = IDLE & !eng[s].init_done then
      enter_init(s);
      eng[s].pending := true;
    else
      begin_send(s);
    endif;
  endrule;
endruleset;

ruleset s : side_t; p : pidx_t do
  rule "preset command"
    s < ACTIVE
    & ((eng[s].st = READY & sup[s] = S_TRAIN) | (SOFTWARE & eng[s].st = IDLE & sup[s] = S_IDLE))
  ==>
    eng[s].tag := !eng[s].tag;
    eng[s].kind := K_PRESET;
    eng[s].pidx := p;
    eng[s].software := eng[s].st = IDLE;
    if eng[s].st = IDLE & !eng[s].init_done then
      enter_init(s);
      eng[s].pending := true;
    else
      begin_send(s);
    endif;
  endrule;
endruleset;

-- SUPERVISOR AND RESETS
ruleset s : side_t do

  rule "training start or restart"
    s < ACTIVE
  ==>
    set_sup(s, S_TRAIN);
    abort_command(s);
    clear_command(s);
    enter_init(s);
  endrule;

  -- A side restarts after a lock failure only while the other side's setting
  -- breaks its lock. The partner side trains throughout.
  rule "restart after lock failure"
    rsp[other(s)].breaks
  ==>
    set_sup(s, S_TRAIN);
    abort_command(s);
    clear_command(s);
    eng[s].st := BLIND;
    eng[s].count := BLIND_SLOTS;
    eng[s].blind_pre := false;
    eng[s].init_done := false;
    stop_wait(s);
  endrule;

  rule "failed"
    FAILED & s < ACTIVE & sup[s] = S_TRAIN
  ==>
    set_sup(s, S_FAILED);
    abort_command(s);
    eng[s].init_done := false;
    enter_idle(s);
  endrule;

  rule "stop"
    s < ACTIVE & (sup[s] != S_IDLE | eng[s].st != IDLE)
  ==>
    set_sup(s, S_IDLE);
    abort_command(s);
    eng[s].init_done := false;
    enter_idle(s);
  endrule;

  rule "receive reset"
    RESETS
  ==>
    forget_partner(s);
    forget_partner(other(s));
    eng[other(s)].lost := true;
    undefine eng[s].result;
    eng[s].recovery := 0;
    eng[s].init_done := false;
    enter_idle(s);
    clear_responder(s);
    set_sup(s, S_IDLE);
  endrule;

endruleset;

-- FALLBACK
-- The count is not kept in slots. It passes the partner's wait bound
-- (REQ_RETRIES + 1 timer periods) at any slot after our last good frame, once
-- every wait of the partner that began before then has ended, and then reaches
-- FALLBACK_SLOTS at any later slot. This covers every FALLBACK_SLOTS above the
-- wait bound.
ruleset s : side_t do

  rule "fallback count passes the wait bound"
    FALLBACK_ON & counting(s) & rsp[s].count = F_EARLY
    & (FALLBACK_EARLY | !(waiting(other(s)) & eng[other(s)].wait_early))
  ==>
    rsp[s].count := F_LATE;
  endrule;

  rule "fallback to the recovery preset"
    counting(s) & rsp[s].count = F_LATE
  ==>
    rsp[s].count := F_DONE;
    rsp[s].breaks := false;
    if served(s) then
      rsp[s].valid := true;
      rsp[s].held := !FALLBACK_STEPS;
      rsp[s].from_fb := true;
      for t : tap_t do
        rsp[s].coef[t] := recovery_coef(t);
        if FALLBACK_UPDATED then
          rsp[s].sts[t] := UPDATED;
        else
          rsp[s].sts[t] := NOT_UPD;
        endif;
      endfor;
      rsp[s].sts_fb := FALLBACK_UPDATED;
    endif;
  endrule;

endruleset;

-- PROPERTIES
invariant "coefficients within limits"
  forall s : side_t do
    (served(s) & rsp[s].valid) -> mag_sum(s) <= SUM_MAX
  endforall;

invariant "maximum or minimum only at a limit"
  forall s : side_t do forall t : tap_t do
    served(s) ->
    (rsp[s].sts[t] = MAXIMUM -> rsp[s].valid & (rsp[s].coef[t] = COEF_MAX | mag_sum(s) >= SUM_MAX))
    & (rsp[s].sts[t] = MINIMUM -> rsp[s].valid & rsp[s].coef[t] = 0)
  endforall endforall;

invariant "one request outstanding"
  forall s : side_t do
    (eng[s].st = SEND -> !eng[s].pending)
    & (eng[s].st = READY -> !busy(s))
  endforall;

invariant "known partner coefficients match"
  forall s : side_t do
    (eng[s].known & !rsp[other(s)].from_fb & (eng[s].st = READY | eng[s].st = IDLE))
      -> (rsp[other(s)].valid
          & forall t : tap_t do eng[s].belief[t] = rsp[other(s)].coef[t] endforall)
  endforall;

invariant "every wait is timed"
  forall s : side_t do
    (eng[s].st = INIT & eng[s].count > 0) | (waiting(s) -> !isundefined(eng[s].retries))
  endforall;

invariant "after a fallback only a preset lifts the refusal"
  forall s : side_t do
    (rsp[s].held & served(s) & !FALLBACK_UPDATED) -> (rsp[s].valid & forall t : tap_t do rsp[s].sts[t] = NOT_UPD endforall)
  endforall;

invariant "a spent fallback count has no lock-breaking setting"
  forall s : side_t do
    rsp[s].count = F_DONE -> !rsp[s].breaks
  endforall;

-- From every state both directions can again hold lock with our engine ready
-- in training.
liveness "lock both ways and training proceeds"
  !CHECK_LIVE | (!rsp[0].breaks & !rsp[1].breaks & sup[0] = S_TRAIN & eng[0].st = READY);
