-- Recovery engine cycle by cycle against vector recovery applied atomically in issue order

const
  STREAMS : 1;
  SEQ_SPACE : 4;
  HIST_LEN : 2;
  FRAMES : 3;
  -- Frame events other than tagged frames of a stream: untagged, encoding
  -- error and no hit
  OTHER_FRAMES : 0;
  SW_EVENTS : 1;
  INSTALLS : 1;
  EPOCHS : 4;
  RESET_TICKS : 1;
  TAKE_NO_SEQ : false;
  -- Cycles the frame event at the head of the close-order queue and the
  -- oldest waiting non-frame event may spend there without issuing
  FRAME_WAIT : 3;
  NF_WAIT : 5;
  -- Rule changes for the counterexample runs
  INTERLOCK : true;
  EPOCH_CHECK : true;
  EXPIRY_NEEDS_ZERO : true;
  STICKY_SLOT : true;
  -- False reloads the timer at stage 3 even when the stream was installed
  -- after the event read its record.
  RELOAD_CHECKS_EPOCH : true;
  -- False takes a record as reset only when its stored epoch differs from
  -- the table's. True adds a stale flag per stream, set by an install and
  -- cleared by the next record write made under the current epoch, so that
  -- four installs cannot bring an old record back.
  STALE_FLAG : true;
  -- True keeps the specification's limit: an entry is not installed a
  -- fourth time while a frame event that hit it before the first is waiting.
  EPOCH_LIMIT : false;

  CNT_MAX : FRAMES * HIST_LEN + SW_EVENTS;
  VALUE_MAX : CNT_MAX + 2 * SEQ_SPACE;
  NF_SLOTS : STREAMS + 1;

type
  stream_t : 0..STREAMS - 1;
  seq_t : 0..SEQ_SPACE - 1;
  delta_t : -SEQ_SPACE..SEQ_SPACE;
  epoch_t : 0..EPOCHS - 1;
  gen_t : 0..INSTALLS;
  id_t : 0..FRAMES - 1;
  count_t : 0..FRAMES;
  port_t : 0..1;
  cnt_t : 0..CNT_MAX;
  index_t : 0..7;
  value_t : 0..VALUE_MAX;
  remain_t : 0..RESET_TICKS + 1;
  hist_t : array [0..HIST_LEN - 1] of boolean;
  counters_t : array [0..6] of cnt_t;

  record_t : record
    take_any : boolean;
    rsn : seq_t;
    hist : hist_t;
    cnt : counters_t;
  end;

  kind_t : enum { FRAME, EXPIRY, SW_READ, SW_RESET, SW_CLEAR };
  class_t : enum { TAGGED, UNTAGGED, ENC_ERR, NO_HIT };

  event_t : record
    kind : kind_t;
    cls : class_t;
    port : port_t;
    id : id_t;
    stream : stream_t;
    epoch : epoch_t;
    gen : gen_t;
    seq : seq_t;
    index : index_t;
  end;

  -- One pipeline stage. rd is the record read in stage 1 and wr the record
  -- that stage 3 writes. The ref_ fields come from the reference.
  slot_t : record
    valid : boolean;
    ev : event_t;
    matched : boolean;
    epoch : epoch_t;
    rd : record_t;
    wr : record_t;
    write : boolean;
    pass : boolean;
    fresh : boolean;
    reload : boolean;
    disarm : boolean;
    value : value_t;
    ref_pass : boolean;
    ref_matched : boolean;
    ref_value : value_t;
    ref_reload : boolean;
    ref_disarm : boolean;
    ref_cancel : boolean;
  end;

  nf_kind_t : enum { NF_SW, NF_EXP };
  nf_entry_t : record
    kind : nf_kind_t;
    stream : stream_t;
  end;

  id_queue_t : record
    count : count_t;
    id : array [0..FRAMES - 1] of id_t;
  end;

var
  -- environment
  frames_pushed : count_t;
  others_left : 0..OTHER_FRAMES;
  sw_left : 0..SW_EVENTS;
  inst_left : 0..INSTALLS;

  -- table
  table_epoch : array [stream_t] of epoch_t;

  -- engine: close-order queue, software event, expiry requests
  coq_count : count_t;
  coq : array [0..FRAMES - 1] of event_t;
  sw_busy : boolean;
  sw_waiting : boolean;
  sw : event_t;
  requested : array [stream_t] of boolean;
  nf_count : 0..NF_SLOTS;
  nf : array [0..NF_SLOTS - 1] of nf_entry_t;
  slot : 0..3;
  sticky : boolean;
  nf_age : 0..NF_WAIT;
  coq_age : 0..FRAME_WAIT;

  -- engine: pipeline, records and timers
  s1 : slot_t;
  s2 : slot_t;
  s3 : slot_t;
  rec : array [stream_t] of record_t;
  rec_epoch : array [stream_t] of epoch_t;
  stale : array [stream_t] of boolean;
  armed : array [stream_t] of boolean;
  remaining : array [stream_t] of remain_t;

  -- reference
  ref_rec : array [stream_t] of record_t;
  ref_gen : array [stream_t] of gen_t;
  ref_armed : array [stream_t] of boolean;
  ref_ticks : array [stream_t] of remain_t;

  -- checker
  pending : array [port_t] of id_queue_t;
  win_open : array [stream_t] of boolean;
  win_hi : array [stream_t] of seq_t;
  win_bits : array [stream_t] of array [seq_t] of boolean;

-- Vector recovery

function signed_delta(seq : seq_t; base : seq_t) : delta_t;
var
  d : delta_t;
begin
  d := (seq + SEQ_SPACE - base) % SEQ_SPACE;
  if d >= SEQ_SPACE / 2 then
    d := d - SEQ_SPACE;
  end;
  return d;
end;

procedure reset_record(var r : record_t);
begin
  r.take_any := true;
  r.rsn := 0;
  for i : 0..HIST_LEN - 1 do
    r.hist[i] := false;
  end;
  for i : 0..6 do
    r.cnt[i] := 0;
  end;
end;

procedure bump(var r : record_t; i : 0..6; n : cnt_t);
begin
  assert r.cnt[i] + n <= CNT_MAX "counter range of the model";
  r.cnt[i] := r.cnt[i] + n;
end;

-- One frame of a matched stream; returns pass and whether the timer reloads
procedure recover(var r : record_t; ev : event_t; var pass : boolean;
                  var reload : boolean);
var
  d : delta_t;
  lost : cnt_t;
begin
  pass := false;
  reload := false;
  switch ev.cls
  case ENC_ERR:
  case UNTAGGED:
    if TAKE_NO_SEQ then
      pass := true;
      bump(r, 0, 1);
    else
      bump(r, 5, 1);
    end;
  case TAGGED:
    if r.take_any then
      pass := true;
      reload := true;
      r.take_any := false;
      r.rsn := ev.seq;
      for i : 0..HIST_LEN - 1 do
        r.hist[i] := (i = 0);
      end;
      bump(r, 0, 1);
    else
      d := signed_delta(ev.seq, r.rsn);
      if d >= HIST_LEN | -d >= HIST_LEN then
        bump(r, 3, 1);
      elsif d > 0 then
        pass := true;
        reload := true;
        lost := 0;
        for i : 0..HIST_LEN - 1 do
          if i >= HIST_LEN - d & !r.hist[i] then
            lost := lost + 1;
          end;
        end;
        for i := HIST_LEN - 1 to 0 by -1 do
          if i >= d then
            r.hist[i] := r.hist[i - d];
          else
            r.hist[i] := false;
          end;
        end;
        r.hist[0] := true;
        r.rsn := ev.seq;
        bump(r, 0, 1);
        if d != 1 then
          bump(r, 2, 1);
        end;
        bump(r, 4, lost);
      elsif r.hist[-d] then
        bump(r, 1, 1);
      else
        pass := true;
        reload := true;
        r.hist[-d] := true;
        bump(r, 0, 1);
        bump(r, 2, 1);
      end;
    end;
  else
    error "a frame without a stream reaches the recovery";
  end;
end;

procedure stream_reset(var r : record_t);
begin
  r.take_any := true;
  for i : 0..HIST_LEN - 1 do
    r.hist[i] := false;
  end;
  bump(r, 6, 1);
end;

function read_value(r : record_t; index : index_t) : value_t;
begin
  if index = 7 then
    if r.take_any then
      return SEQ_SPACE + r.rsn;
    else
      return r.rsn;
    end;
  else
    return r.cnt[index];
  end;
end;

function same_record(a : record_t; b : record_t) : boolean;
begin
  if a.take_any != b.take_any | a.rsn != b.rsn then
    return false;
  end;
  for i : 0..HIST_LEN - 1 do
    if a.hist[i] != b.hist[i] then
      return false;
    end;
  end;
  for i : 0..6 do
    if a.cnt[i] != b.cnt[i] then
      return false;
    end;
  end;
  return true;
end;

-- Record as stage 1 sees it, with the lazy install reset
function effective(s : stream_t) : record_t;
var
  r : record_t;
begin
  if STALE_FLAG then
    if !stale[s] then
      return rec[s];
    end;
  elsif rec_epoch[s] = table_epoch[s] then
    return rec[s];
  end;
  reset_record(r);
  return r;
end;

function record_matches(s : stream_t) : boolean;
var
  r : record_t;
begin
  r := effective(s);
  return same_record(r, ref_rec[s]);
end;

function has_stream(ev : event_t) : boolean;
begin
  return ev.kind != FRAME | ev.cls = TAGGED | ev.cls = UNTAGGED;
end;

function busy_in(x : slot_t; s : stream_t) : boolean;
begin
  if !x.valid then
    return false;
  end;
  return has_stream(x.ev) & x.ev.stream = s;
end;

function interlocked(s : stream_t) : boolean;
begin
  return INTERLOCK & (busy_in(s1, s) | busy_in(s2, s));
end;

function in_flight(s : stream_t) : boolean;
begin
  return busy_in(s1, s) | busy_in(s2, s) | busy_in(s3, s);
end;

function old_event(ev : event_t; s : stream_t) : boolean;
begin
  return ev.kind = FRAME & ev.cls != NO_HIT & ev.stream = s
         & ev.gen + 3 <= ref_gen[s];
end;

-- Reference: one event applied at its point in issue order

procedure reference_apply(var x : slot_t);
var
  s : stream_t;
  pass : boolean;
  reload : boolean;
begin
  x.ref_reload := false;
  x.ref_disarm := false;
  x.ref_cancel := false;
  x.ref_value := 0;
  x.ref_pass := false;
  x.ref_matched := false;
  if x.ev.kind = FRAME & x.ev.cls = NO_HIT then
    x.ref_pass := true;
    return;
  end;
  s := x.ev.stream;
  switch x.ev.kind
  case FRAME:
    if x.ev.gen != ref_gen[s] then
      x.ref_pass := true;
    else
      x.ref_matched := true;
      recover(ref_rec[s], x.ev, pass, reload);
      x.ref_pass := pass;
      x.ref_reload := reload;
    end;
  case EXPIRY:
    if ref_armed[s] & ref_ticks[s] = RESET_TICKS + 1 then
      stream_reset(ref_rec[s]);
      x.ref_disarm := true;
    end;
  case SW_READ:
    x.ref_value := read_value(ref_rec[s], x.ev.index);
  case SW_RESET:
    stream_reset(ref_rec[s]);
    x.ref_disarm := true;
  case SW_CLEAR:
    for i : 0..6 do
      ref_rec[s].cnt[i] := 0;
    end;
  end;
end;

-- Checker of the passed sequence numbers of one stream. The window holds
-- the numbers passed since the stream was reset that are less than the
-- history length behind the highest one.

procedure window_clear(s : stream_t);
begin
  win_open[s] := false;
  undefine win_hi[s];
  for q : seq_t do
    win_bits[s][q] := false;
  end;
end;

procedure window_pass(s : stream_t; q : seq_t; fresh : boolean);
var
  d : delta_t;
  back : delta_t;
begin
  if fresh | !win_open[s] then
    window_clear(s);
    win_open[s] := true;
    win_hi[s] := q;
    win_bits[s][q] := true;
    return;
  end;
  d := signed_delta(q, win_hi[s]);
  assert d < HIST_LEN "a frame beyond the history passes";
  assert -d < HIST_LEN "a frame behind the history passes";
  assert !win_bits[s][q] "a sequence number passes twice within the history";
  if d > 0 then
    win_hi[s] := q;
    for p : seq_t do
      back := signed_delta(q, p);
      if back < 0 | back >= HIST_LEN then
        win_bits[s][p] := false;
      end;
    end;
  end;
  win_bits[s][q] := true;
end;

procedure clear_slot(var x : slot_t);
begin
  undefine x;
  x.valid := false;
end;

procedure nf_remove(k : 0..NF_SLOTS - 1);
begin
  for i : 0..NF_SLOTS - 2 do
    if i >= k & i + 1 < nf_count then
      nf[i] := nf[i + 1];
    end;
  end;
  nf_count := nf_count - 1;
  undefine nf[nf_count];
end;

procedure nf_append(kind : nf_kind_t; s : stream_t);
begin
  assert nf_count < NF_SLOTS "non-frame list overflow";
  nf[nf_count].kind := kind;
  nf[nf_count].stream := s;
  nf_count := nf_count + 1;
end;

function nf_stream(k : 0..NF_SLOTS - 1) : stream_t;
begin
  if nf[k].kind = NF_SW then
    return sw.stream;
  end;
  return nf[k].stream;
end;

-- A frame event of s waiting or in the pipeline would see its fourth install
function epoch_limit_reached(s : stream_t) : boolean;
begin
  for k : 0..FRAMES - 1 do
    if k < coq_count then
      if old_event(coq[k], s) then
        return true;
      end;
    end;
  end;
  return (s1.valid & old_event(s1.ev, s)) | (s2.valid & old_event(s2.ev, s))
         | (s3.valid & old_event(s3.ev, s));
end;

-- The clock edge. Everything is computed from the state of the cycle that
-- ends here, then committed.

ruleset tick : boolean; inst_in : 0..STREAMS do
rule "clock edge"
  (!tick | exists t : stream_t do armed[t] | ref_armed[t] end)
  & (inst_in = STREAMS | (inst_left > 0 & !sw_busy
                           & (!EPOCH_LIMIT | !epoch_limit_reached(inst_in))))
==>
var
  inst : boolean;
  inst_stream : stream_t;
  n1 : slot_t;
  n2 : slot_t;
  n3 : slot_t;
  e : event_t;
  s : stream_t;
  pick : 0..3;
  pick_nf : 0..NF_SLOTS;
  head_issued : boolean;
  reserve : boolean;
  next_sticky : boolean;
  raise : array [stream_t] of boolean;
  pass : boolean;
  reload : boolean;
  first_exp : 0..NF_SLOTS;
begin
  clear_slot(n1);
  clear_slot(n2);
  clear_slot(n3);
  inst := inst_in < STREAMS;
  if inst then
    inst_stream := inst_in;
    inst_left := inst_left - 1;
  end;

  -- Expiry requests from this cycle's timers
  for t : stream_t do
    raise[t] := armed[t] & remaining[t] = 0 & !requested[t];
  end;

  -- Issue: 0 none, 1 frame, 2 non-frame list entry pick_nf
  pick := 0;
  pick_nf := NF_SLOTS;
  reserve := nf_count > 0 & (slot = 3 | sticky);
  next_sticky := false;
  if reserve & !interlocked(nf_stream(0)) then
    pick := 2;
    pick_nf := 0;
  else
    if reserve & STICKY_SLOT then
      next_sticky := true;
    end;
    if coq_count > 0 then
      if !has_stream(coq[0]) | !interlocked(coq[0].stream) then
        pick := 1;
      end;
    end;
    -- software command, then the oldest expiry, then a read
    if pick = 0 & sw_waiting & sw.kind != SW_READ & !interlocked(sw.stream) then
      for k : 0..NF_SLOTS - 1 do
        if k < nf_count then
          if nf[k].kind = NF_SW then
            pick := 2;
            pick_nf := k;
          end;
        end;
      end;
    end;
    if pick = 0 then
      first_exp := NF_SLOTS;
      for k := NF_SLOTS - 1 to 0 by -1 do
        if k < nf_count then
          if nf[k].kind = NF_EXP then
            first_exp := k;
          end;
        end;
      end;
      if first_exp < NF_SLOTS then
        if !interlocked(nf[first_exp].stream) then
          pick := 2;
          pick_nf := first_exp;
        end;
      end;
    end;
    if pick = 0 & sw_waiting & sw.kind = SW_READ & !interlocked(sw.stream) then
      for k : 0..NF_SLOTS - 1 do
        if k < nf_count then
          if nf[k].kind = NF_SW then
            pick := 2;
            pick_nf := k;
          end;
        end;
      end;
    end;
  end;
  if pick = 1 then
    n1.valid := true;
    n1.ev := coq[0];
  elsif pick = 2 then
    n1.valid := true;
    if nf[pick_nf].kind = NF_SW then
      n1.ev := sw;
    else
      n1.ev.kind := EXPIRY;
      n1.ev.stream := nf[pick_nf].stream;
    end;
  end;

  -- Stage 3: decision out and checks
  if s3.valid then
    e := s3.ev;
    if e.kind = FRAME then
      assert pending[e.port].count > 0 "a decision for a port with no frame waiting";
      assert pending[e.port].id[0] = e.id "a decision out of order on its port";
      for i : 0..FRAMES - 2 do
        if i + 1 < pending[e.port].count then
          pending[e.port].id[i] := pending[e.port].id[i + 1];
        end;
      end;
      pending[e.port].count := pending[e.port].count - 1;
      undefine pending[e.port].id[pending[e.port].count];
      assert s3.pass = s3.ref_pass "a decision differs from the reference";
      assert s3.matched = s3.ref_matched "matched differs from the reference";
      if s3.pass & s3.matched & e.cls = TAGGED & !s3.ref_cancel then
        window_pass(e.stream, e.seq, s3.fresh);
      end;
    elsif e.kind = SW_READ then
      assert s3.value = s3.ref_value "a counter read differs from the reference";
    end;
    if s3.disarm then
      window_clear(e.stream);
    end;
  end;

  -- Stage 2: compute
  if s2.valid then
    n3 := s2;
    undefine n3.rd;
    n3.write := false;
    n3.reload := false;
    n3.disarm := false;
    n3.pass := false;
    n3.fresh := false;
    n3.value := 0;
    e := s2.ev;
    if e.kind = FRAME then
      if !s2.matched then
        n3.pass := true;
      elsif e.cls = ENC_ERR then
        n3.pass := false;
      else
        n3.wr := s2.rd;
        n3.fresh := s2.rd.take_any;
        recover(n3.wr, e, pass, reload);
        n3.pass := pass;
        n3.reload := reload;
        n3.write := true;
      end;
    else
      s := e.stream;
      switch e.kind
      case EXPIRY:
        if !EXPIRY_NEEDS_ZERO | (armed[s] & remaining[s] = 0) then
          n3.wr := s2.rd;
          stream_reset(n3.wr);
          n3.write := true;
          n3.disarm := true;
        end;
        reference_apply(n3);
      case SW_READ:
        n3.value := read_value(s2.rd, e.index);
      case SW_RESET:
        n3.wr := s2.rd;
        stream_reset(n3.wr);
        n3.write := true;
        n3.disarm := true;
      case SW_CLEAR:
        n3.wr := s2.rd;
        for i : 0..6 do
          n3.wr.cnt[i] := 0;
        end;
        n3.write := true;
      end;
    end;
    if !n3.write then
      undefine n3.wr;
    end;
  end;

  -- Stage 1: table compare and record read
  if s1.valid then
    n2 := s1;
    e := s1.ev;
    if e.kind = FRAME & e.cls = NO_HIT then
      n2.matched := false;
    else
      s := e.stream;
      n2.epoch := table_epoch[s];
      n2.matched := e.kind != FRAME | !EPOCH_CHECK | e.epoch = table_epoch[s];
      if n2.matched & (e.kind != FRAME | e.cls != ENC_ERR) then
        n2.rd := effective(s);
      end;
    end;
    if e.kind != EXPIRY then
      reference_apply(n2);
    end;
  end;

  -- Stage 3 writes
  if s3.valid then
    e := s3.ev;
    if s3.write then
      rec[e.stream] := s3.wr;
      rec_epoch[e.stream] := s3.epoch;
      if s3.epoch = table_epoch[e.stream] then
        stale[e.stream] := false;
      end;
    end;
    if e.kind = SW_READ | e.kind = SW_RESET | e.kind = SW_CLEAR then
      sw_busy := false;
      undefine sw;
    elsif e.kind = EXPIRY then
      requested[e.stream] := false;
    end;
  end;

  -- Timers: tick, then stage 3, then the install
  for t : stream_t do
    if tick & armed[t] & remaining[t] > 0 then
      remaining[t] := remaining[t] - 1;
    end;
    if tick & ref_armed[t] & ref_ticks[t] < RESET_TICKS + 1 then
      ref_ticks[t] := ref_ticks[t] + 1;
    end;
  end;
  if s3.valid & has_stream(s3.ev) then
    s := s3.ev.stream;
    if s3.reload & (!RELOAD_CHECKS_EPOCH | s3.epoch = table_epoch[s]) then
      armed[s] := true;
      remaining[s] := RESET_TICKS + 1;
    end;
    if s3.disarm then
      armed[s] := false;
      undefine remaining[s];
    end;
    if s3.ref_reload & !s3.ref_cancel then
      ref_armed[s] := true;
      ref_ticks[s] := 0;
    end;
    if s3.ref_disarm & !s3.ref_cancel then
      ref_armed[s] := false;
      undefine ref_ticks[s];
    end;
  end;
  if inst then
    s := inst_stream;
    table_epoch[s] := (table_epoch[s] + 1) % EPOCHS;
    stale[s] := true;
    armed[s] := false;
    undefine remaining[s];
    ref_gen[s] := ref_gen[s] + 1;
    reset_record(ref_rec[s]);
    ref_armed[s] := false;
    undefine ref_ticks[s];
    window_clear(s);
    if busy_in(n2, s) then
      n2.ref_cancel := true;
    end;
    if busy_in(n3, s) then
      n3.ref_cancel := true;
    end;
  end;

  -- Queues
  if pick = 1 then
    for i : 0..FRAMES - 2 do
      if i + 1 < coq_count then
        coq[i] := coq[i + 1];
      end;
    end;
    coq_count := coq_count - 1;
    undefine coq[coq_count];
  end;
  if pick = 1 | coq_count = 0 then
    coq_age := 0;
  elsif pick = 2 & has_stream(coq[0]) & n1.ev.stream = coq[0].stream then
    -- a non-frame event of the same stream went first
    coq_age := 0;
  else
    assert coq_age < FRAME_WAIT "a frame event waits past the bound";
    coq_age := coq_age + 1;
  end;
  head_issued := pick = 2 & pick_nf = 0;
  if pick = 2 then
    if nf[pick_nf].kind = NF_SW then
      sw_waiting := false;
    end;
    nf_remove(pick_nf);
  end;
  if head_issued | nf_count = 0 then
    nf_age := 0;
  else
    assert nf_age < NF_WAIT "a non-frame event waits past the bound";
    nf_age := nf_age + 1;
  end;
  if head_issued then
    next_sticky := false;
  end;
  sticky := next_sticky;
  for t : stream_t do
    if raise[t] then
      requested[t] := true;
      nf_append(NF_EXP, t);
    end;
  end;

  s1 := n1;
  s2 := n2;
  s3 := n3;
  slot := (slot + 1) % 4;
end;
end;

-- Environment: frames closing on either port, in any order

procedure push_frame(p : port_t; cls : class_t; s : stream_t; q : seq_t);
var
  e : event_t;
begin
  undefine e;
  e.kind := FRAME;
  e.cls := cls;
  e.port := p;
  e.id := frames_pushed;
  if cls != NO_HIT then
    e.stream := s;
    e.epoch := table_epoch[s];
    e.gen := ref_gen[s];
  end;
  if cls = TAGGED then
    e.seq := q;
  end;
  if cls != TAGGED then
    others_left := others_left - 1;
  end;
  coq[coq_count] := e;
  coq_count := coq_count + 1;
  pending[p].id[pending[p].count] := frames_pushed;
  pending[p].count := pending[p].count + 1;
  frames_pushed := frames_pushed + 1;
end;

ruleset p : port_t; s : stream_t; q : seq_t do
  rule "tagged frame closes"
    frames_pushed < FRAMES
  ==>
  begin
    push_frame(p, TAGGED, s, q);
  end;
end;

ruleset p : port_t; s : stream_t do
  rule "untagged frame closes"
    frames_pushed < FRAMES & others_left > 0
  ==>
  begin
    push_frame(p, UNTAGGED, s, 0);
  end;

  rule "frame with an encoding error closes"
    frames_pushed < FRAMES & others_left > 0
  ==>
  begin
    push_frame(p, ENC_ERR, s, 0);
  end;
end;

ruleset p : port_t do
  rule "unmatched frame closes"
    frames_pushed < FRAMES & others_left > 0
  ==>
  begin
    push_frame(p, NO_HIT, 0, 0);
  end;
end;

procedure sw_start(kind : kind_t; s : stream_t; index : index_t);
begin
  undefine sw;
  sw.kind := kind;
  sw.stream := s;
  if kind = SW_READ then
    sw.index := index;
  end;
  sw_busy := true;
  sw_waiting := true;
  sw_left := sw_left - 1;
  nf_append(NF_SW, s);
end;

ruleset s : stream_t do
  rule "stream reset command"
    !sw_busy & sw_left > 0
  ==>
  begin
    sw_start(SW_RESET, s, 0);
  end;

  rule "counter clear command"
    !sw_busy & sw_left > 0
  ==>
  begin
    sw_start(SW_CLEAR, s, 0);
  end;
end;

-- Reads of other counters take the same path as PASSED
ruleset s : stream_t; state : boolean do
  rule "counter read"
    !sw_busy & sw_left > 0
  ==>
  begin
    if state then
      sw_start(SW_READ, s, 7);
    else
      sw_start(SW_READ, s, 0);
    end;
  end;
end;

startstate "reset"
begin
  frames_pushed := 0;
  others_left := OTHER_FRAMES;
  sw_left := SW_EVENTS;
  inst_left := INSTALLS;
  coq_count := 0;
  sw_busy := false;
  sw_waiting := false;
  nf_count := 0;
  slot := 0;
  sticky := false;
  nf_age := 0;
  coq_age := 0;
  clear_slot(s1);
  clear_slot(s2);
  clear_slot(s3);
  for s : stream_t do
    table_epoch[s] := 0;
    requested[s] := false;
    reset_record(rec[s]);
    rec_epoch[s] := 0;
    stale[s] := false;
    armed[s] := false;
    reset_record(ref_rec[s]);
    ref_gen[s] := 0;
    ref_armed[s] := false;
    window_clear(s);
  end;
  for p : port_t do
    pending[p].count := 0;
  end;
end;

-- Properties

invariant "a record differs from the reference"
  forall s : stream_t do
    in_flight(s) | record_matches(s)
  end;

invariant "a timer differs from the reference"
  forall s : stream_t do
    armed[s] = ref_armed[s]
    & (armed[s] -> remaining[s] + ref_ticks[s] = RESET_TICKS + 1)
  end;

invariant "an expiry request is queued or in the pipeline"
  forall s : stream_t do
    requested[s] = ((exists k : 0..NF_SLOTS - 1 do
                       k < nf_count & nf[k].kind = NF_EXP & nf[k].stream = s end)
                    | (s1.valid & s1.ev.kind = EXPIRY & s1.ev.stream = s)
                    | (s2.valid & s2.ev.kind = EXPIRY & s2.ev.stream = s)
                    | (s3.valid & s3.ev.kind = EXPIRY & s3.ev.stream = s))
  end;

cover "a frame waits for the interlock"
  coq_count > 0 & has_stream(coq[0]) & interlocked(coq[0].stream);
cover "the reserved slot stays with an interlocked event"
  !STICKY_SLOT | SW_EVENTS = 0 | sticky;
cover "an expiry finds the timer reloaded"
  s2.valid & s2.ev.kind = EXPIRY & !(armed[s2.ev.stream] & remaining[s2.ev.stream] = 0);
cover "a frame looked up before an install passes unmatched"
  INSTALLS = 0 | (s3.valid & s3.ev.kind = FRAME & s3.ev.cls != NO_HIT & !s3.matched);
cover "a stream resets by its timer"
  s3.valid & s3.ev.kind = EXPIRY & s3.write;
cover "a frame is lost" exists s : stream_t do rec[s].cnt[4] > 0 end;
cover "a duplicate is discarded" exists s : stream_t do rec[s].cnt[1] > 0 end;
cover "a frame passes out of order" exists s : stream_t do rec[s].cnt[2] > 0 end;
