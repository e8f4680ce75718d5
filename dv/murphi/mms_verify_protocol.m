-- Verify and respond between two ends over a lossy link

const
  VERIFY_LIMIT : 2;
  LOSSES : 2;
  LINK_DROPS : 1;
  QUEUE : 2;
  -- Rule changes for the counterexample runs
  CLEAR_AT_START : true;
  -- True makes a respond that answers a verify sent before link_up fell an
  -- error when it completes verification.
  STALE_RESPOND_IS_ERROR : false;

type
  end_t : 0..1;
  epoch_t : 0..LINK_DROPS;
  sent_t : 0..VERIFY_LIMIT;
  status_t : enum { INITIAL, VERIFYING, SUCCEEDED, FAILED };
  kind_t : enum { VERIFY, RESPOND };
  packet_t : record
    kind : kind_t;
    epoch : epoch_t;
  end;
  queue_t : record
    count : 0..QUEUE;
    slot : array [0..QUEUE - 1] of packet_t;
  end;

var
  -- verify process
  status : array [end_t] of status_t;
  sent : array [end_t] of sent_t;
  verify_req : array [end_t] of boolean;
  timer : array [end_t] of boolean;
  respond_req : array [end_t] of boolean;
  respond_epoch : array [end_t] of epoch_t;
  link_up : array [end_t] of boolean;
  hold : array [end_t] of boolean;

  -- merge: the mPacket on the line
  line_busy : array [end_t] of boolean;
  line : array [end_t] of packet_t;
  line_cut : array [end_t] of boolean;

  -- channel from each end to the other
  channel : array [end_t] of queue_t;
  losses : 0..LOSSES;
  drops : 0..LINK_DROPS;

  -- checker
  epoch : array [end_t] of epoch_t;
  owed : array [end_t] of boolean;

procedure push(e : end_t; p : packet_t);
begin
  assert channel[e].count < QUEUE "channel overflow";
  channel[e].slot[channel[e].count] := p;
  channel[e].count := channel[e].count + 1;
end;

procedure pop(e : end_t);
begin
  for i : 0..QUEUE - 2 do
    if i + 1 < channel[e].count then
      channel[e].slot[i] := channel[e].slot[i + 1];
    end;
  end;
  channel[e].count := channel[e].count - 1;
  undefine channel[e].slot[channel[e].count];
end;

procedure flush(e : end_t);
begin
  channel[e].count := 0;
  undefine channel[e].slot;
end;

procedure restart(e : end_t);
begin
  status[e] := INITIAL;
  sent[e] := 0;
  verify_req[e] := false;
  timer[e] := false;
end;

-- Verify process

ruleset e : end_t do
  rule "verification starts"
    status[e] = INITIAL & link_up[e]
  ==>
  begin
    status[e] := VERIFYING;
    verify_req[e] := true;
  end;

  rule "verify timer expires"
    status[e] = VERIFYING & timer[e]
  ==>
  begin
    timer[e] := false;
    if sent[e] < VERIFY_LIMIT then
      verify_req[e] := true;
    else
      status[e] := FAILED;
    end;
  end;
end;

-- Merge: respond ahead of verify, both wait while hold is asserted

ruleset e : end_t do
  rule "respond starts"
    !line_busy[e] & respond_req[e] & !hold[e]
  ==>
  begin
    assert owed[e] "a second respond without a verify received in between";
    owed[e] := false;
    line_busy[e] := true;
    line[e].kind := RESPOND;
    line[e].epoch := respond_epoch[e];
    if CLEAR_AT_START then
      respond_req[e] := false;
      undefine respond_epoch[e];
    end;
  end;

  rule "verify starts"
    !line_busy[e] & !(respond_req[e] & !hold[e]) & verify_req[e] & !hold[e]
  ==>
  begin
    assert status[e] = VERIFYING "a verify mPacket outside verifying";
    assert sent[e] < VERIFY_LIMIT "more verify mPackets than the limit";
    verify_req[e] := false;
    sent[e] := sent[e] + 1;
    timer[e] := true;
    line_busy[e] := true;
    line[e].kind := VERIFY;
    line[e].epoch := epoch[e];
  end;

  -- A full channel delays the end, which stands for a faster link
  rule "mPacket ends"
    line_busy[e] & channel[e].count < QUEUE
  ==>
  begin
    if line[e].kind = RESPOND & !CLEAR_AT_START then
      respond_req[e] := false;
      undefine respond_epoch[e];
    end;
    if link_up[e] & link_up[1 - e] & !line_cut[e] then
      push(e, line[e]);
    end;
    line_busy[e] := false;
    line_cut[e] := false;
    undefine line[e];
  end;
end;

-- Channel and the receiving end

ruleset e : end_t; lose : boolean do
  rule "mPacket arrives"
    channel[e].count > 0 & (!lose | losses < LOSSES)
  ==>
  var
    p : packet_t;
    far : end_t;
  begin
    p := channel[e].slot[0];
    pop(e);
    far := 1 - e;
    if lose then
      losses := losses + 1;
    elsif link_up[far] then
      if p.kind = VERIFY then
        owed[far] := true;
        respond_req[far] := true;
        respond_epoch[far] := p.epoch;
      elsif status[far] = VERIFYING then
        if STALE_RESPOND_IS_ERROR then
          assert p.epoch = epoch[far] "verification succeeds on a respond to a verify sent before link_up fell";
        end;
        status[far] := SUCCEEDED;
        timer[far] := false;
        verify_req[far] := false;
      end;
    end;
  end;
end;

-- Environment

ruleset e : end_t do
  rule "link_up falls"
    link_up[e] & drops < LINK_DROPS
  ==>
  begin
    drops := drops + 1;
    link_up[e] := false;
    epoch[e] := epoch[e] + 1;
    restart(e);
    flush(0);
    flush(1);
    for i : end_t do
      line_cut[i] := line_busy[i];
    end;
  end;

  -- An mPacket that was on the line while the link was down is lost
  rule "link_up rises"
    !link_up[e]
  ==>
  begin
    link_up[e] := true;
    for i : end_t do
      line_cut[i] := line_busy[i];
    end;
  end;

  rule "hold changes"
    true
  ==>
  begin
    hold[e] := !hold[e];
  end;
end;

startstate "reset"
begin
  for e : end_t do
    status[e] := INITIAL;
    sent[e] := 0;
    verify_req[e] := false;
    timer[e] := false;
    respond_req[e] := false;
    link_up[e] := true;
    hold[e] := false;
    line_busy[e] := false;
    line_cut[e] := false;
    channel[e].count := 0;
    epoch[e] := 0;
    owed[e] := false;
  end;
  losses := 0;
  drops := 0;
end;

-- Properties

invariant "a respond is requested while one is owed"
  forall e : end_t do owed[e] -> respond_req[e] end;

invariant "failed only after the verify limit"
  forall e : end_t do status[e] = FAILED -> sent[e] = VERIFY_LIMIT end;

invariant "the timer runs only while verifying"
  forall e : end_t do timer[e] -> status[e] = VERIFYING end;

liveness "both ends finish verification and every verify is answered"
  forall e : end_t do
    (status[e] = SUCCEEDED | status[e] = FAILED) & !owed[e] & !line_busy[e]
    & channel[e].count = 0
  end;

cover "both ends succeed" status[0] = SUCCEEDED & status[1] = SUCCEEDED;
cover "one end fails" status[0] = FAILED | status[1] = FAILED;
cover "a verify arrives while its respond is on the line"
  exists e : end_t do owed[e] & line_busy[e] & line[e].kind = RESPOND end;
cover "verification succeeds after link_up fell" drops = LINK_DROPS
  & status[0] = SUCCEEDED & status[1] = SUCCEEDED;
