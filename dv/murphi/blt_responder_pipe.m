-- Responder pipeline, one rule firing per receive cycle.

-- SIZES
const
  TAPS     : 2;
  SUM_MAX  : 2;
  PRESETS  : 2;
  GAP_MIN  : 12;                  -- cycles between frame-good pulses
  GAP_TOP  : 12;                  -- gap counter saturates here
  SPAN     : 2;                   -- largest magnitude change before a tap, either way

type
  tap_t    : 0..TAPS-1;
  pidx_t   : 0..PRESETS-1;
  coef_t   : -2..2;
  sum_t    : 0..TAPS*2;
  delta_t  : -SPAN..SPAN;
  gap_t    : 1..GAP_TOP;
  level_t  : enum { HOLD, INC, DEC, RSVD };
  status_t : enum { NOT_UPD, UPDATED, MINIMUM, MAXIMUM };

  request_t : record
    level  : array [tap_t] of level_t;
    preset : boolean;
    pidx   : pidx_t;
  end;

  -- Stage 1, registered on the cycle after frame good
  stage_t : record
    valid       : boolean;
    level       : array [tap_t] of level_t;
    edge        : array [tap_t] of boolean;
    preset      : boolean;
    preset_edge : boolean;
    preset_fall : boolean;
    pidx        : pidx_t;
  end;

  state_t : record
    coef   : array [tap_t] of coef_t;
    sts    : array [tap_t] of status_t;
    valid  : boolean;
  end;

var
  gap        : gap_t;             -- cycles since the last frame good, at the start of a cycle
  last_known : boolean;
  last       : request_t;         -- last good request
  s1         : stage_t;
  out        : state_t;           -- coef, coef_valid, tap_status registers
  sum        : sum_t;             -- magnitude sum, one cycle behind out
  ge         : array [delta_t] of boolean;   -- sum + d >= SUM_MAX, one cycle behind sum
  ref        : state_t;           -- frame-atomic reference responder
  ref_count  : 0..TAPS;              -- ghost, steps applied by the reference in the last frame
  pipe_count : 0..TAPS;              -- ghost, steps applied by stage 1 for that frame

-- LIMIT AND PRESET TABLES
function tap_min (t : tap_t) : coef_t;
begin
  if t = 0 then return -1; else return -2; endif;
end;

function tap_max (t : tap_t) : coef_t;
begin
  if t = 0 then return 2; else return 1; endif;
end;

function preset_coef (p : pidx_t; t : tap_t) : coef_t;
begin
  if p = 0 then
    if t = 0 then return 1; else return 0; endif;
  else
    if t = 0 then return 0; else return -1; endif;
  endif;
end;

function mag (c : coef_t) : 0..2;
begin
  if c < 0 then return -c; else return c; endif;
end;

function level_of (l : level_t) : level_t;
begin
  if l = RSVD then return HOLD; else return l; endif;
end;

-- REFERENCE, THE WHOLE FRAME IN ONE STEP
procedure reference (q : request_t);
var total : 0..TAPS*2; was_hold : boolean; edge : boolean; l : level_t;
begin
  ref_count := 0;
  if last_known then
    if q.preset then
      if !last.preset then
        ref.valid := true;
        for t : tap_t do
          ref.coef[t] := preset_coef(q.pidx, t);
          ref.sts[t] := UPDATED;
        endfor;
      endif;
    else
      if last.preset then
        for t : tap_t do ref.sts[t] := NOT_UPD; endfor;
      endif;
      for t : tap_t do
        total := 0;
        for u : tap_t do total := total + mag(ref.coef[u]); endfor;
        l := level_of(q.level[t]);
        was_hold := level_of(last.level[t]) = HOLD;
        edge := was_hold & l != HOLD;
        if l = HOLD then
          ref.sts[t] := NOT_UPD;
        elsif edge & ref.valid then
          if l = INC then
            if ref.coef[t] >= tap_max(t) | (ref.coef[t] >= 0 & total >= SUM_MAX) then
              ref.sts[t] := MAXIMUM;
            else
              ref.coef[t] := ref.coef[t] + 1;
              ref.sts[t] := UPDATED;
              ref_count := ref_count + 1;
            endif;
          else
            if ref.coef[t] <= tap_min(t) | (ref.coef[t] <= 0 & total >= SUM_MAX) then
              ref.sts[t] := MINIMUM;
            else
              ref.coef[t] := ref.coef[t] - 1;
              ref.sts[t] := UPDATED;
              ref_count := ref_count + 1;
            endif;
          endif;
        endif;
      endfor;
    endif;
  endif;
end;

-- PIPELINE RESET
procedure clear_all ();
begin
  gap := GAP_TOP;
  last_known := false;
  undefine last;
  s1.valid := false;
  undefine s1.level;
  undefine s1.edge;
  undefine s1.preset;
  undefine s1.preset_edge;
  undefine s1.preset_fall;
  undefine s1.pidx;
  for t : tap_t do
    out.coef[t] := 0;
    out.sts[t] := NOT_UPD;
  endfor;
  out.valid := false;
  sum := 0;
  for d : delta_t do ge[d] := d >= SUM_MAX; endfor;
  ref := out;
  ref_count := 0;
  pipe_count := 0;
end;

startstate "out of receive reset"
begin
  clear_all();
end;

rule "receive reset"
  true
==>
  clear_all();
endrule;

-- ONE CYCLE
-- good: a frame-good pulse in this cycle with request {l0, l1, p, i}
ruleset good : boolean; l0 : level_t; l1 : level_t; p : boolean; i : pidx_t do
  rule "cycle"
    (good -> gap >= GAP_MIN)
    & (!good -> (l0 = HOLD & l1 = HOLD & !p & i = 0))
    & !(p & i != 0 & !good)
  ==>
  var q : request_t;
      n1 : stage_t;
      nout : state_t;
      nsum : sum_t;
      nge : array [delta_t] of boolean;
      d : delta_t;
      l : level_t;
      raise : boolean;
      running : -SPAN..TAPS*2+SPAN;
      count : 0..TAPS;
  begin
    -- settled outputs match the reference
    if gap >= 2 then
      assert out = ref "outputs differ from the reference";
      assert pipe_count = ref_count "step count differs from the reference";
    endif;

    -- STAGE 0, edges against the last good request
    n1.valid := good;
    if good then
      q.level[0] := l0;
      q.level[1] := l1;
      q.preset := p;
      q.pidx := i;
      for t : tap_t do
        n1.level[t] := level_of(q.level[t]);
        n1.edge[t] := last_known & level_of(last.level[t]) = HOLD & n1.level[t] != HOLD;
      endfor;
      n1.preset := p;
      n1.pidx := i;
      n1.preset_edge := last_known & p & !last.preset;
      n1.preset_fall := last_known & !p & last.preset;
    else
      undefine n1.level;
      undefine n1.edge;
      undefine n1.preset;
      undefine n1.preset_edge;
      undefine n1.preset_fall;
      undefine n1.pidx;
    endif;

    -- STAGE 1, steps in tap order against the running sum
    nout := out;
    count := pipe_count;
    if s1.valid then
      count := 0;
      if s1.preset then
        if s1.preset_edge then
          nout.valid := true;
          for t : tap_t do
            nout.coef[t] := preset_coef(s1.pidx, t);
            nout.sts[t] := UPDATED;
          endfor;
        endif;
      else
        if s1.preset_fall then
          for t : tap_t do nout.sts[t] := NOT_UPD; endfor;
        endif;
        d := 0;
        for t : tap_t do
          l := s1.level[t];
          running := d;
          for u : tap_t do running := running + mag(out.coef[u]); endfor;
          assert ge[d] = (running >= SUM_MAX) "headroom flag stale";
          if l = HOLD then
            nout.sts[t] := NOT_UPD;
          elsif s1.edge[t] & out.valid then
            if l = INC then
              raise := out.coef[t] >= 0;
              if out.coef[t] >= tap_max(t) | (raise & ge[d]) then
                nout.sts[t] := MAXIMUM;
              else
                nout.coef[t] := out.coef[t] + 1;
                nout.sts[t] := UPDATED;
                count := count + 1;
                if raise then d := d + 1; else d := d - 1; endif;
              endif;
            else
              raise := out.coef[t] <= 0;
              if out.coef[t] <= tap_min(t) | (raise & ge[d]) then
                nout.sts[t] := MINIMUM;
              else
                nout.coef[t] := out.coef[t] - 1;
                nout.sts[t] := UPDATED;
                count := count + 1;
                if raise then d := d + 1; else d := d - 1; endif;
              endif;
            endif;
          endif;
        endfor;
      endif;
    endif;

    -- SUM AND HEADROOM, registered behind the coefficients
    nsum := 0;
    for t : tap_t do nsum := nsum + mag(out.coef[t]); endfor;
    for e : delta_t do nge[e] := sum + e >= SUM_MAX; endfor;

    -- REFERENCE AND LAST GOOD REQUEST
    if good then
      reference(q);
      last := q;
      last_known := true;
      gap := 1;
    elsif gap < GAP_TOP then
      gap := gap + 1;
    endif;

    s1 := n1;
    out := nout;
    sum := nsum;
    ge := nge;
    pipe_count := count;
  endrule;
endruleset;

-- PROPERTIES
invariant "coefficients within limits"
  forall t : tap_t do
    out.coef[t] >= tap_min(t) & out.coef[t] <= tap_max(t)
  endforall;

invariant "sum within limit"
  out.valid -> (mag(out.coef[0]) + mag(out.coef[1]) <= SUM_MAX);

invariant "invalid coefficients read 0"
  !out.valid -> forall t : tap_t do out.coef[t] = 0 & out.sts[t] = NOT_UPD endforall;
