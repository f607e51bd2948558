-- Request/status handshake between two link sides, message level.

-- SIZES
const
  TAPS       : 2;
  COEF_MAX   : 1;                 -- tap limits are 0 and COEF_MAX
  SUM_MAX    : 1;
  PRESETS    : 2;
  HOLD_MIN   : 4;                 -- slots; the round trip is at most 4
  RETRIES    : 1;
  ACTIVE     : 1;                 -- sides whose engine takes commands
  BLIND_SLOTS: 1;                 -- slots per blind phase
  FRAME_AGE  : 1;                 -- a frame is delivered or lost by the next slot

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
  end;

  responder_t : record
    last_known : boolean;
    last       : request_t;
    valid      : boolean;
    coef       : array [tap_t] of coef_t;
    sts        : array [tap_t] of status_t;
    served_tag : boolean;         -- ghost
  end;

var
  eng   : array [side_t] of engine_t;
  rsp   : array [side_t] of responder_t;
  chan  : array [side_t] of channel_t;    -- chan[s] carries frames sent by side s
  sent  : array [side_t] of boolean;      -- frame of this slot sent

-- PRESET TABLE
function preset_coef (p : pidx_t; t : tap_t) : coef_t;
begin
  if p = t then return 1; else return 0; endif;
end;

function other (s : side_t) : side_t;
begin
  if s = 0 then return 1; else return 0; endif;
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
end;

procedure stop_wait (s : side_t);
begin
  undefine eng[s].retries;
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

  if rsp[s].last_known then
    if q.preset then
      if !rsp[s].last.preset then
        rsp[s].valid := true;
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
        elsif edge & rsp[s].valid then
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
end;

-- START
startstate "both sides out of reset"
begin
  for s : side_t do
    undefine eng[s].result;
    eng[s].recovery := 0;
    eng[s].init_done := false;
    eng[s].tag := false;
    eng[s].lost := false;
    enter_idle(s);
    forget_partner(s);
    rsp[s].last_known := false;
    undefine rsp[s].last;
    rsp[s].valid := false;
    undefine rsp[s].coef;
    for t : tap_t do rsp[s].sts[t] := NOT_UPD; endfor;
    rsp[s].served_tag := false;
    chan[s].full := false;
    chan[s].age := 0;
    undefine chan[s].frame;
    sent[s] := false;
  endfor;
end;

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
    chan[s].full
  ==>
  var f : frame_t; r : side_t;
  begin
    f := chan[s].frame;
    r := other(s);
    chan[s].full := false;
    chan[s].age := 0;
    undefine chan[s].frame;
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
        enter_init(s);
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
    s < ACTIVE & d != HOLD & (eng[s].st = READY | eng[s].st = IDLE)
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
    s < ACTIVE & (eng[s].st = READY | eng[s].st = IDLE)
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
    abort_command(s);
    clear_command(s);
    enter_init(s);
  endrule;

  rule "restart after lock failure"
    s < ACTIVE
  ==>
    abort_command(s);
    clear_command(s);
    eng[s].st := BLIND;
    eng[s].count := BLIND_SLOTS;
    eng[s].blind_pre := false;
    eng[s].init_done := false;
    stop_wait(s);
  endrule;

  rule "stop"
    s < ACTIVE & eng[s].st != IDLE
  ==>
    abort_command(s);
    eng[s].init_done := false;
    enter_idle(s);
  endrule;

  rule "receive reset"
    true
  ==>
    forget_partner(s);
    forget_partner(other(s));
    eng[other(s)].lost := true;
    undefine eng[s].result;
    eng[s].recovery := 0;
    eng[s].init_done := false;
    enter_idle(s);
    rsp[s].last_known := false;
    undefine rsp[s].last;
    rsp[s].valid := false;
    undefine rsp[s].coef;
    for t : tap_t do rsp[s].sts[t] := NOT_UPD; endfor;
  endrule;

endruleset;

-- PROPERTIES
invariant "coefficients within limits"
  forall s : side_t do
    rsp[s].valid -> mag_sum(s) <= SUM_MAX
  endforall;

invariant "maximum or minimum only at a limit"
  forall s : side_t do forall t : tap_t do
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
    (eng[s].known & (eng[s].st = READY | eng[s].st = IDLE))
      -> (rsp[other(s)].valid
          & forall t : tap_t do eng[s].belief[t] = rsp[other(s)].coef[t] endforall)
  endforall;

invariant "every wait is timed"
  forall s : side_t do
    (eng[s].st = INIT & eng[s].count > 0) | (waiting(s) -> !isundefined(eng[s].retries))
  endforall;
