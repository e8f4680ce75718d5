-- Fragment protocol: link-partner transmitter, lossy channel, assembly state

const
  FRAMES : 2;
  MAX_FRAGS : 6;
  MAX_FAULTS : 2;
  CUT_FRAGS : 2;
  -- A lost mPacket leaves a line error, which closes a pending frame. False
  -- takes that row out of the assembly rules.
  TRACE_CLOSES_PENDING : true;
  SILENT_LOSS : false;
  -- True reads the terminate word after an mPacket that ends in lane 0 as a
  -- line error, as a literal reading of its definition would.
  LANE0_END_IS_LINE_ERROR : false;

type
  frame_t : 0..FRAMES - 1;
  frame_ext_t : 0..FRAMES;
  frag_t : 0..MAX_FRAGS - 1;
  frag_len_t : 0..MAX_FRAGS;
  count_t : 0..3;
  fault_count_t : 0..MAX_FAULTS;

  asm_state_t : enum { IDLE, OPEN, PENDING, DISCARDING };
  verdict_t : enum { FINAL, NONFINAL, BAD };
  status_t : enum { GOOD, FCS_ERR, ASM_ERR, OVERSIZE, UNCONFIRMED };
  taken_t : enum { APPENDED, DISCARDED, DROPPED };

  -- LOST leaves a trace on the line, SILENT does not. DAMAGE hits the data
  -- (or truncates), TRAILER hits only the trailer, BURST is the 16-bit burst
  -- that swaps an mCRC and an FCS.
  fault_t : enum { NONE, LOST, SILENT, REJECT, DAMAGE, TRAILER, BURST };

var
  -- link partner
  tx_frame : frame_ext_t;
  tx_frag : frag_t;
  tx_len : array [frame_t] of frag_len_t;

  -- channel
  faults : fault_count_t;

  -- receiver configuration
  confirm_short : boolean;

  -- preemptable CRC run
  run_ok : boolean;
  run_frame : frame_t;
  run_next : frag_len_t;

  -- assembly state
  asm_state : asm_state_t;
  asm_x : count_t;
  asm_f : count_t;
  asm_cut : boolean;
  asm_len : frag_len_t;

  -- checker state
  rec_frame : frame_t;
  rec_next : frag_len_t;
  rec_bad : boolean;
  rec_clean : boolean;
  rec_lost : boolean;
  out_open : boolean;
  last_good : frame_ext_t;

-- Checks on every closed frame

procedure close_frame(status : status_t);
begin
  if status = GOOD then
    assert !rec_bad "good status on a frame with foreign or damaged fragments";
    assert tx_len[rec_frame] != 0 "good status before the final fragment was sent";
    assert rec_next = tx_len[rec_frame] "good status on a frame with missing fragments";
    assert rec_frame + 1 > last_good "good frame delivered twice or out of order";
    last_good := rec_frame + 1;
  end;
  if rec_clean then
    assert status = GOOD | status = UNCONFIRMED | status = OVERSIZE
      "a frame without any fault closed in error";
  end;
  assert out_open "close without an open frame on the stream";
  out_open := false;
  undefine rec_next;
  undefine rec_bad;
  undefine rec_clean;
end;

procedure go_idle();
begin
  asm_state := IDLE;
  undefine asm_x;
  undefine asm_f;
  undefine asm_cut;
  undefine asm_len;
  undefine rec_frame;
  undefine rec_lost;
end;

procedure open_frame(k : frame_t; cut : boolean);
begin
  asm_state := OPEN;
  asm_x := k % 4;
  asm_f := 0;
  asm_cut := cut;
  asm_len := 0;
  rec_frame := k;
  rec_next := 0;
  rec_bad := false;
  rec_clean := true;
  rec_lost := false;
end;

-- Data of an accepted fragment

procedure append(k : frame_t; j : frag_t; damaged : boolean);
begin
  if asm_len = 0 then
    assert !out_open "a frame starts on the stream before the previous one closed";
  end;
  out_open := true;
  if !rec_bad & k = rec_frame & j = rec_next & !damaged then
    rec_next := rec_next + 1;
  else
    rec_bad := true;
  end;
  asm_len := asm_len + 1;
  if asm_cut & asm_len > CUT_FRAGS then
    close_frame(OVERSIZE);
    asm_state := DISCARDING;
    undefine asm_len;
  end;
end;

-- Header of an SMD-S mPacket

procedure start_header(k : frame_t; cut : boolean);
begin
  switch asm_state
  case IDLE:
  case OPEN:
    close_frame(ASM_ERR);
  case PENDING:
    close_frame(GOOD);
  case DISCARDING:
  end;
  open_frame(k, cut);
end;

-- Header of an SMD-C mPacket

procedure cont_header(x : count_t; count : count_t; var taken : taken_t);
begin
  switch asm_state
  case IDLE:
    taken := DROPPED;
  case OPEN:
    if x = asm_x & count = asm_f then
      asm_f := (asm_f + 1) % 4;
      taken := APPENDED;
    else
      close_frame(ASM_ERR);
      go_idle();
      taken := DROPPED;
    end;
  case PENDING:
    close_frame(ASM_ERR);
    go_idle();
    taken := DROPPED;
  case DISCARDING:
    if x = asm_x & count = asm_f then
      asm_f := (asm_f + 1) % 4;
      taken := DISCARDED;
    else
      go_idle();
      taken := DROPPED;
    end;
  end;
end;

-- End of an SMD-S or SMD-C mPacket

procedure fragment_end(verdict : verdict_t; taken : taken_t);
begin
  switch asm_state
  case IDLE:
    assert taken = DROPPED "verdict of a fragment that idle did not drop";
  case OPEN:
    assert taken = APPENDED "verdict in open of a fragment that was not appended";
    switch verdict
    case BAD:
      close_frame(FCS_ERR);
      go_idle();
    case NONFINAL:
    case FINAL:
      asm_state := PENDING;
    end;
  case PENDING:
    error "a fragment ends in pending";
  case DISCARDING:
    assert taken != DROPPED "verdict in discarding of a dropped fragment";
    if verdict != NONFINAL then
      go_idle();
    end;
  end;
end;

-- End of an express, verify, respond or rejected mPacket

procedure other_end(rejected : boolean);
begin
  switch asm_state
  case IDLE:
  case OPEN:
  case PENDING:
    if rejected then
      close_frame(ASM_ERR);
      go_idle();
    end;
  case DISCARDING:
  end;
end;

procedure line_trace();
begin
  if TRACE_CLOSES_PENDING & asm_state = PENDING then
    close_frame(ASM_ERR);
    go_idle();
  end;
end;

-- Fault bookkeeping

function fault_allowed(fault : fault_t) : boolean;
begin
  if fault = NONE then
    return true;
  end;
  if fault = SILENT & !SILENT_LOSS then
    return false;
  end;
  return faults < MAX_FAULTS;
end;

procedure note_fault(fault : fault_t; fragment : boolean; k : frame_t);
begin
  if fault != NONE then
    faults := faults + 1;
    if asm_state = OPEN | asm_state = PENDING then
      rec_clean := false;
    end;
    if (fault = LOST | fault = SILENT) & fragment & asm_state != IDLE then
      if k = rec_frame then
        rec_lost := true;
      end;
    end;
  end;
end;

-- The resume timeout is longer than the link partner's longest hold, so it
-- cannot expire while a continuation of the frame is still due, unless a
-- fragment of the frame was lost and the gap grew.
function resume_allowed() : boolean;
begin
  return !(tx_frame = rec_frame & tx_frag > 0) | rec_lost;
end;

-- Link partner sends one fragment

ruleset fault : fault_t; final : boolean; cut : boolean; lane0 : boolean do
  rule "fragment"
    tx_frame < FRAMES & fault_allowed(fault)
    & (final | tx_frag < MAX_FRAGS - 1)
    & (tx_frag = 0 | !cut)
    & (!lane0 | LANE0_END_IS_LINE_ERROR)
  ==>
  var
    k : frame_t;
    j : frag_t;
    verdict : verdict_t;
    taken : taken_t;
  begin
    k := tx_frame;
    j := tx_frag;
    note_fault(fault, true, k);

    -- link partner
    if final then
      tx_len[k] := j + 1;
      tx_frame := tx_frame + 1;
      tx_frag := 0;
    else
      tx_frag := tx_frag + 1;
    end;

    -- channel
    switch fault
    case LOST:
      line_trace();
    case SILENT:
    case REJECT:
      other_end(true);
    else
      -- CRC run
      if j = 0 then
        run_ok := fault != DAMAGE;
        run_frame := k;
        run_next := 1;
      elsif run_ok & run_frame = k & run_next = j & fault != DAMAGE then
        run_next := run_next + 1;
      else
        run_ok := false;
      end;
      if !run_ok then
        undefine run_frame;
        undefine run_next;
      end;

      -- verdict
      if fault = DAMAGE | fault = TRAILER | !run_ok then
        verdict := BAD;
      elsif final = (fault != BURST) then
        verdict := FINAL;
      else
        verdict := NONFINAL;
      end;

      -- receiver
      if j = 0 then
        start_header(k, cut);
        taken := APPENDED;
      else
        cont_header(k % 4, (j - 1) % 4, taken);
      end;
      if fault != NONE & (asm_state = OPEN | asm_state = PENDING) then
        rec_clean := false;
      end;
      if taken = APPENDED then
        append(k, j, fault = DAMAGE);
      end;
      fragment_end(verdict, taken);
      if lane0 then
        line_trace();
      end;
    end;
  end;
end;

-- Express, verify and respond mPackets between fragments

ruleset fault : fault_t do
  rule "express"
    tx_frame < FRAMES & fault_allowed(fault)
    & (fault = NONE | fault = LOST | fault = SILENT | fault = REJECT)
  ==>
  begin
    note_fault(fault, false, 0);
    switch fault
    case LOST:
      line_trace();
    case SILENT:
    case REJECT:
      other_end(true);
    else
      other_end(false);
    end;
  end;

  rule "verify or respond"
    tx_frame < FRAMES & fault_allowed(fault)
    & (fault = NONE | fault = LOST | fault = SILENT | fault = REJECT)
  ==>
  begin
    note_fault(fault, false, 0);
    switch fault
    case LOST:
      line_trace();
    case SILENT:
    case REJECT:
      other_end(true);
    else
      other_end(false);
    end;
  end;
end;

-- Wait expiries

rule "resume timeout in open"
  asm_state = OPEN & resume_allowed()
==>
begin
  close_frame(ASM_ERR);
  go_idle();
end;

rule "confirm wait in pending"
  asm_state = PENDING & confirm_short
==>
begin
  close_frame(UNCONFIRMED);
  go_idle();
end;

rule "resume timeout in pending"
  asm_state = PENDING & !confirm_short & resume_allowed()
==>
begin
  close_frame(GOOD);
  go_idle();
end;

rule "resume timeout in discarding"
  asm_state = DISCARDING & resume_allowed()
==>
begin
  go_idle();
end;

rule "line quiet"
  tx_frame = FRAMES & asm_state = IDLE
==>
begin
end;

-- Start

ruleset short : boolean do
  startstate "reset"
  begin
    tx_frame := 0;
    tx_frag := 0;
    for k : frame_t do
      tx_len[k] := 0;
    end;
    faults := 0;
    confirm_short := short;
    run_ok := false;
    asm_state := IDLE;
    out_open := false;
    last_good := 0;
  end;
end;

-- Properties

invariant "stream open exactly while a frame is open or pending"
  out_open = (asm_state = OPEN | asm_state = PENDING);

liveness "the link partner finishes and the assembly state returns to idle"
  tx_frame = FRAMES & asm_state = IDLE;

-- Reachability

cover "a frame is pending" asm_state = PENDING;
cover "a frame is discarded after the cut" asm_state = DISCARDING;
cover "a frame whose count wrapped past 3 is pending intact"
  asm_state = PENDING & rec_next = MAX_FRAGS & !rec_bad;
cover "the last frame is delivered good" last_good = FRAMES;
