-- Transmit merge: express offers, hold, p_active and the break rule against the assembly rules

const
  PRE_FRAMES : 2;
  EXP_FRAMES : 2;
  VR_PACKETS : 1;
  LINK_DROPS : 1;
  -- Sizes in words. TAIL_WORDS stands for the 60 octets that must follow a
  -- break and for the padded minimum frame, MIN_FRAG_WORDS for the 60 data
  -- octets of the smallest fragment and ADD_WORDS for 64 octets of addFragSize.
  MAX_WORDS : 6;
  TAIL_WORDS : 2;
  MIN_FRAG_WORDS : 2;
  ADD_WORDS : 1;
  MAX_ADD : 1;
  -- Frames long enough for five continuations, so the frag count wraps
  EXPECT_WRAP : false;
  -- Rule changes for the counterexample runs
  BREAK_CHECKS_TAIL : true;
  TAIL_AFTER_WORD : true;
  CONTINUATION_FIRST : true;
  HOLD_BARS_CONTINUATION : true;
  -- False also applies the hold and offer bounds to fragments that cannot
  -- be broken because they started without p_active.
  BOUNDS_NEED_P_ACTIVE : true;
  -- False checks the bounds against addFragSize as written now rather than
  -- the value the fragment on the line started with.
  BOUNDS_USE_FRAGMENT_ADD : true;

type
  word_t : 0..MAX_WORDS;
  frame_t : 0..PRE_FRAMES - 1;
  frame_ext_t : 0..PRE_FRAMES;
  count_t : 0..3;
  add_t : 0..MAX_ADD;
  format_t : enum { SMD_S, SMD_C, SMD_E };
  asm_state_t : enum { IDLE, OPEN, PENDING };
  status_t : enum { GOOD, UNCONFIRMED, PHY_ERR, ASM_ERR };

var
  -- inputs of the merge
  tx_en : boolean;
  p_active : boolean;
  hold : boolean;
  add_frag : add_t;
  exp_offer : boolean;
  exp_left : 0..EXP_FRAMES;
  vr_req : boolean;
  vr_left : 0..VR_PACKETS;
  drops_left : 0..LINK_DROPS;

  -- merge state
  frame_count : count_t;
  pre_next : frame_ext_t;
  cur_frame : frame_t;
  cur_len : word_t;
  cur_sent : word_t;
  preempted : boolean;
  frag_count : count_t;
  cur_x : count_t;
  sending : boolean;
  frag_format : format_t;
  frag_carried : word_t;
  frag_add : add_t;
  frag_breakable : boolean;

  -- bounds
  hold_words : word_t;
  offer_words : word_t;

  -- receiver assembly state
  asm_state : asm_state_t;
  asm_x : count_t;
  asm_f : count_t;
  rec_frame : frame_t;
  rec_next : word_t;
  rec_frag : word_t;
  rec_abandoned : boolean;
  rec_len : word_t;

  -- checker
  abandoned : array [frame_t] of boolean;
  done : frame_ext_t;
  last_good : frame_ext_t;

function min_frag(add : add_t) : word_t;
begin
  return MIN_FRAG_WORDS + ADD_WORDS * add;
end;

-- Receiver: assembly rules of the interface specification

procedure rx_close(status : status_t);
begin
  if status = GOOD | status = UNCONFIRMED then
    assert !rec_abandoned "an abandoned frame closes good";
    assert rec_next = rec_len "a frame closes good with missing words";
    assert rec_frame + 1 > last_good "a frame delivered twice or out of order";
    last_good := rec_frame + 1;
  else
    assert rec_abandoned "the receiver aborts a frame the transmitter did not abandon";
  end;
  asm_state := IDLE;
  undefine asm_x;
  undefine asm_f;
  undefine rec_frame;
  undefine rec_next;
  undefine rec_frag;
  undefine rec_abandoned;
  undefine rec_len;
end;

procedure rx_start(k : frame_t; x : count_t; len : word_t);
begin
  switch asm_state
  case IDLE:
  case OPEN:
    rx_close(ASM_ERR);
  case PENDING:
    rx_close(GOOD);
  end;
  asm_state := OPEN;
  asm_x := x;
  asm_f := 0;
  rec_frame := k;
  rec_next := 0;
  rec_frag := 0;
  rec_abandoned := false;
  rec_len := len;
end;

procedure rx_continue(x : count_t; count : count_t);
begin
  switch asm_state
  case IDLE:
    error "SMD-C with no open frame";
  case OPEN:
    if x = asm_x & count = asm_f then
      asm_f := (asm_f + 1) % 4;
      rec_frag := 0;
    else
      error "SMD-C with the wrong frame number or frag count";
    end;
  case PENDING:
    error "SMD-C after a final fragment";
  end;
end;

procedure rx_word(k : frame_t; j : word_t);
begin
  assert asm_state = OPEN "a preemptable word outside an open frame";
  assert k = rec_frame & j = rec_next "a preemptable word lost, repeated or out of order";
  rec_next := rec_next + 1;
  rec_frag := rec_frag + 1;
end;

procedure rx_nonfinal(add : add_t);
begin
  assert asm_state = OPEN "a non-final verdict outside an open frame";
  assert rec_frag >= min_frag(add) "a non-final fragment below the minimum";
end;

procedure rx_final(first : boolean);
begin
  assert asm_state = OPEN "a final verdict outside an open frame";
  assert first | rec_frag >= TAIL_WORDS "a final fragment below the minimum";
  assert rec_next = rec_len "a final verdict before the last word";
  asm_state := PENDING;
end;

procedure rx_error_tag();
begin
  assert asm_state = OPEN "an error tag outside an open frame";
  rx_close(PHY_ERR);
end;

-- Merge: one preemptable word and the decision after it

procedure frame_done();
begin
  done := done + 1;
  sending := false;
  preempted := false;
  undefine cur_frame;
  undefine cur_len;
  undefine cur_sent;
  undefine frag_count;
  undefine cur_x;
  undefine frag_format;
  undefine frag_carried;
  undefine frag_add;
  undefine frag_breakable;
end;

procedure fragment_end();
begin
  sending := false;
  undefine frag_format;
  undefine frag_carried;
  undefine frag_add;
  undefine frag_breakable;
end;

function may_break() : boolean;
var
  left : word_t;
begin
  left := cur_len - cur_sent;
  if !frag_breakable | !(exp_offer | hold) | frag_carried < min_frag(frag_add) then
    return false;
  end;
  if !BREAK_CHECKS_TAIL then
    return true;
  end;
  if TAIL_AFTER_WORD then
    return left >= TAIL_WORDS;
  else
    return left + 1 >= TAIL_WORDS;
  end;
end;

rule "preemptable word"
  sending
==>
var
  bound : word_t;
  checked : boolean;
begin
  cur_sent := cur_sent + 1;
  frag_carried := frag_carried + 1;
  if frag_format != SMD_E then
    rx_word(cur_frame, cur_sent - 1);
  end;

  -- hold and offer bounds
  checked := frag_breakable | !BOUNDS_NEED_P_ACTIVE;
  if BOUNDS_USE_FRAGMENT_ADD then
    bound := min_frag(frag_add) + TAIL_WORDS - 1;
  else
    bound := min_frag(add_frag) + TAIL_WORDS - 1;
  end;
  if hold then
    hold_words := hold_words + 1;
    if checked then
      assert hold_words <= bound "a preemptable word past the hold bound";
    end;
  end;
  if exp_offer then
    offer_words := offer_words + 1;
    if checked then
      assert offer_words <= bound "an express frame waits past the bound";
    end;
  end;

  -- end of frame, break or next word
  if cur_sent = cur_len then
    if frag_format != SMD_E then
      rx_final(frag_format = SMD_S);
    end;
    frame_done();
  elsif may_break() then
    rx_nonfinal(frag_add);
    preempted := true;
    fragment_end();
  end;
end;

-- Merge: choice at an mPacket boundary, in priority order

function boundary() : boolean;
begin
  return !sending & tx_en;
end;

function respond_ready() : boolean;
begin
  return vr_req & !hold;
end;

rule "express frame"
  boundary() & exp_offer
==>
begin
  exp_offer := false;
  undefine offer_words;
end;

rule "verify or respond"
  boundary() & !exp_offer & respond_ready()
==>
begin
  vr_req := false;
end;

rule "continuation"
  boundary() & !exp_offer & !respond_ready() & preempted
  & (!hold | !HOLD_BARS_CONTINUATION)
==>
begin
  rx_continue(cur_x, frag_count);
  frag_count := (frag_count + 1) % 4;
  sending := true;
  frag_format := SMD_C;
  frag_carried := 0;
  frag_add := add_frag;
  frag_breakable := p_active;
end;

ruleset len : TAIL_WORDS..MAX_WORDS do
  rule "new preemptable frame"
    boundary() & !exp_offer & !respond_ready() & !hold & pre_next < PRE_FRAMES
    & (!preempted | !CONTINUATION_FIRST)
  ==>
  begin
    if preempted then
      -- only with CONTINUATION_FIRST false: the old frame is dropped
      frame_done();
    end;
    cur_frame := pre_next;
    pre_next := pre_next + 1;
    cur_len := len;
    cur_sent := 0;
    sending := true;
    frag_carried := 0;
    frag_add := add_frag;
    if p_active then
      frag_format := SMD_S;
      frag_breakable := true;
      cur_x := frame_count;
      frag_count := 0;
      rx_start(cur_frame, frame_count, len);
      frame_count := (frame_count + 1) % 4;
    else
      frag_format := SMD_E;
      frag_breakable := false;
    end;
  end;
end;

-- Environment

rule "express offer"
  !exp_offer & exp_left > 0
==>
begin
  exp_offer := true;
  exp_left := exp_left - 1;
  offer_words := 0;
end;

rule "hold asserted"
  !hold
==>
begin
  hold := true;
  hold_words := 0;
end;

rule "hold released"
  hold
==>
begin
  hold := false;
  undefine hold_words;
end;

rule "p_active changes"
  true
==>
begin
  p_active := !p_active;
end;

ruleset value : add_t do
  rule "addFragSize written"
    add_frag != value
  ==>
  begin
    add_frag := value;
  end;
end;

rule "transmit enable changes"
  true
==>
begin
  tx_en := !tx_en;
end;

rule "verify or respond request"
  !vr_req & vr_left > 0
==>
begin
  vr_req := true;
  vr_left := vr_left - 1;
end;

-- link_up falling abandons a frame that started with SMD-S and is not done
rule "link_up falls"
  drops_left > 0
==>
begin
  drops_left := drops_left - 1;
  p_active := false;
  if !isundefined(cur_frame) then
    if (sending & frag_format != SMD_E) | (!sending & preempted) then
      abandoned[cur_frame] := true;
      if asm_state != IDLE then
        if rec_frame = cur_frame then
          rec_abandoned := true;
        end;
      end;
      if sending then
        rx_error_tag();
      end;
      frame_done();
    end;
  end;
end;

-- Receiver waits. A pending frame is released by either wait. The resume
-- timeout closes an open frame only after the transmitter abandoned it,
-- because it is set longer than the longest hold.
rule "wait releases a pending frame"
  asm_state = PENDING
==>
begin
  rx_close(GOOD);
end;

rule "resume timeout in open"
  asm_state = OPEN & rec_abandoned
==>
begin
  rx_close(ASM_ERR);
end;

startstate "reset"
begin
  tx_en := true;
  p_active := true;
  hold := false;
  add_frag := 0;
  exp_offer := false;
  exp_left := EXP_FRAMES;
  vr_req := false;
  vr_left := VR_PACKETS;
  drops_left := LINK_DROPS;
  frame_count := 0;
  pre_next := 0;
  preempted := false;
  sending := false;
  asm_state := IDLE;
  for k : frame_t do
    abandoned[k] := false;
  end;
  done := 0;
  last_good := 0;
end;

-- Properties

invariant "a preempted frame is open at the receiver"
  preempted -> (asm_state = OPEN & rec_frame = cur_frame);

invariant "at most one frame in progress"
  (sending | preempted) -> !isundefined(cur_frame);

liveness "every frame is sent or abandoned and the receiver returns to idle"
  done = PRE_FRAMES & asm_state = IDLE & exp_left = 0 & !exp_offer;

cover "a frame is preempted" preempted;
cover "a frame is preempted twice" preempted & frag_count = 2;
cover "a continuation is broken by hold" preempted & hold & frag_count = 2;
cover "a frame is sent whole without p_active" sending & frag_format = SMD_E;
cover "a frame is abandoned between fragments" asm_state = OPEN & rec_abandoned;
cover "the frag count wraps past 3"
  !EXPECT_WRAP | (asm_state = OPEN & asm_f = 1 & rec_next > 5);
cover "the last frame is delivered good" last_good = PRE_FRAMES;
