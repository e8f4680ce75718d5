-- Frame buffer ownership: receive buffers and queues, gen buffer and its two readers

const
  -- The two sides share nothing, so each run checks one of them
  RX_SIDE : true;
  GEN_SIDE : true;
  -- Receive side, per port
  RX_FRAMES : 2;
  DESCS : 2;
  BUF_BEATS : 3;
  -- Send side
  GEN_FRAMES : 3;
  GEN_DESCS : 2;
  GEN_BEATS : 4;
  MAX_LEN : 2;
  -- At most this many stalls long enough to enter discard mode, the death
  -- of an egress included
  STALLS : 1;
  -- Rule changes for the counterexample runs
  RELEASE_AT_HEAD_ONLY : true;
  RELEASE_ANY_TIME : true;
  POP_AFTER_READ : true;
  GEN_WAITS_FOR_BOTH : true;
  DISCARD_MODE : true;

type
  port_t : 0..1;
  len_t : 1..MAX_LEN;
  beat_t : 0..MAX_LEN - 1;
  cell_t : 0..BUF_BEATS - 1;
  rx_id_t : 0..RX_FRAMES - 1;
  rx_count_t : 0..RX_FRAMES;
  gen_cell_t : 0..GEN_BEATS - 1;
  gen_id_t : 0..GEN_FRAMES - 1;
  gen_count_t : 0..GEN_FRAMES;
  mask_t : 0..3;

  -- What a buffer beat holds: the frame and beat written there last
  data_t : record
    frame : 0..RX_FRAMES + GEN_FRAMES;
    beat : beat_t;
  end;

  rx_desc_t : record
    id : rx_id_t;
    start : cell_t;
    len : len_t;
    decided : boolean;
    pass : boolean;
  end;

  -- A frame arriving on a port
  rx_writer_t : record
    busy : boolean;
    id : rx_id_t;
    len : len_t;
    bad : boolean;
    written : 0..MAX_LEN;
    dropped : boolean;
  end;

  rx_port_t : record
    frames : rx_count_t;
    writer : rx_writer_t;
    wr_ptr : cell_t;
    start : cell_t;
    held : 0..BUF_BEATS;
    count : 0..DESCS;
    desc : array [0..DESCS - 1] of rx_desc_t;
    cells : array [cell_t] of data_t;
    -- checker: the frame whose kept beat a cell holds
    owner : array [cell_t] of rx_id_t;
  end;

  order_entry_t : record
    port : port_t;
    id : rx_id_t;
  end;

  gen_desc_t : record
    id : gen_id_t;
    start : gen_cell_t;
    len : len_t;
    mask : mask_t;
  end;

  reader_t : record
    ptr : gen_count_t;
    reading : boolean;
    beat : 0..MAX_LEN;
    discard : boolean;
    dead : boolean;
  end;

var
  rx : array [port_t] of rx_port_t;
  loser : 0..2;

  -- close-order queue of frame events and the order queue of passed frames
  events_count : 0..2 * DESCS;
  events : array [0..2 * DESCS - 1] of order_entry_t;
  order_count : 0..2 * DESCS;
  order : array [0..2 * DESCS - 1] of order_entry_t;

  -- egress to the host
  egress_busy : boolean;
  egress_port : port_t;
  egress_desc : rx_desc_t;
  egress_beat : 0..MAX_LEN;
  sent : array [port_t] of rx_count_t;
  passed : array [port_t] of rx_count_t;

  -- send side
  gen_frames : gen_count_t;
  gen_busy : boolean;
  gen_len : len_t;
  gen_abort : boolean;
  gen_mask : mask_t;
  gen_written : 0..MAX_LEN;
  gen_wr_ptr : gen_cell_t;
  gen_start : gen_cell_t;
  gen_held : 0..GEN_BEATS;
  gen_tail : gen_count_t;
  gen_head : gen_count_t;
  gen_ids : gen_count_t;
  gen_desc : array [0..GEN_DESCS - 1] of gen_desc_t;
  gen_cells : array [gen_cell_t] of data_t;
  gen_owner : array [gen_cell_t] of boolean;
  readers : array [port_t] of reader_t;
  stalls : 0..STALLS;

  -- checker: the committed gen frames in order
  committed : array [gen_id_t] of gen_desc_t;
  delivered : array [port_t] of gen_count_t;

-- Receive side

procedure rx_drop(p : port_t);
begin
  -- the write pointer goes back to the frame's first beat
  for c : cell_t do
    if !isundefined(rx[p].owner[c]) then
      if rx[p].owner[c] = rx[p].writer.id then
        undefine rx[p].owner[c];
        undefine rx[p].cells[c];
      end;
    end;
  end;
  rx[p].wr_ptr := rx[p].start;
  rx[p].writer.dropped := true;
end;

procedure rx_done(p : port_t);
begin
  undefine rx[p].writer;
  rx[p].writer.busy := false;
  undefine rx[p].start;
end;

ruleset p : port_t; len : len_t; bad : boolean do
  rule "frame starts on a port"
    RX_SIDE & !rx[p].writer.busy & rx[p].frames < RX_FRAMES
  ==>
  begin
    rx[p].writer.busy := true;
    rx[p].writer.id := rx[p].frames;
    rx[p].writer.len := len;
    rx[p].writer.bad := bad;
    rx[p].writer.written := 0;
    rx[p].writer.dropped := false;
    rx[p].start := rx[p].wr_ptr;
    rx[p].frames := rx[p].frames + 1;
  end;
end;

ruleset p : port_t do
  rule "beat taken on a port"
    rx[p].writer.busy & rx[p].writer.written < rx[p].writer.len
  ==>
  var
    c : cell_t;
  begin
    if !rx[p].writer.dropped then
      if rx[p].held + rx[p].writer.written < BUF_BEATS then
        c := rx[p].wr_ptr;
        assert isundefined(rx[p].owner[c]) "a beat is written over a frame that still holds its space";
        rx[p].cells[c].frame := rx[p].writer.id;
        rx[p].cells[c].beat := rx[p].writer.written;
        rx[p].owner[c] := rx[p].writer.id;
        rx[p].wr_ptr := (c + 1) % BUF_BEATS;
      else
        rx_drop(p);
      end;
    end;
    rx[p].writer.written := rx[p].writer.written + 1;
  end;

  -- The last beat closes the frame: drop, or a descriptor and an event
  rule "frame closes on a port"
    rx[p].writer.busy & rx[p].writer.written = rx[p].writer.len
  ==>
  var
    k : 0..DESCS;
  begin
    if !rx[p].writer.dropped & (rx[p].writer.bad | rx[p].count = DESCS) then
      rx_drop(p);
    end;
    if !rx[p].writer.dropped then
      k := rx[p].count;
      rx[p].desc[k].id := rx[p].writer.id;
      rx[p].desc[k].start := rx[p].start;
      rx[p].desc[k].len := rx[p].writer.len;
      rx[p].desc[k].decided := false;
      undefine rx[p].desc[k].pass;
      rx[p].count := k + 1;
      rx[p].held := rx[p].held + rx[p].writer.len;
      assert events_count < 2 * DESCS "event queue overflow";
      events[events_count].port := p;
      events[events_count].id := rx[p].writer.id;
      events_count := events_count + 1;
    end;
    rx_done(p);
  end;
end;

-- Recovery decisions come back in event order. A loser port never passes.

ruleset pass : boolean do
  rule "decision"
    events_count > 0 & (!pass | events[0].port != loser)
  ==>
  var
    e : order_entry_t;
    k : 0..DESCS;
  begin
    e := events[0];
    for i : 0..2 * DESCS - 2 do
      if i + 1 < events_count then
        events[i] := events[i + 1];
      end;
    end;
    events_count := events_count - 1;
    undefine events[events_count];

    -- the decision goes to the oldest undecided descriptor of the port
    k := DESCS;
    for i := DESCS - 1 to 0 by -1 do
      if i < rx[e.port].count then
        if !rx[e.port].desc[i].decided then
          k := i;
        end;
      end;
    end;
    assert k < DESCS "a decision with no undecided descriptor";
    assert rx[e.port].desc[k].id = e.id "a decision for another frame";
    rx[e.port].desc[k].decided := true;
    rx[e.port].desc[k].pass := pass;
    if pass then
      assert order_count < 2 * DESCS "order queue overflow";
      order[order_count] := e;
      order_count := order_count + 1;
      assert e.id >= passed[e.port] "frames passed out of order";
      passed[e.port] := e.id + 1;
    end;
  end;
end;

procedure rx_pop(p : port_t; k : 0..DESCS - 1);
var
  d : rx_desc_t;
begin
  d := rx[p].desc[k];
  for c : cell_t do
    if !isundefined(rx[p].owner[c]) then
      if rx[p].owner[c] = d.id then
        undefine rx[p].owner[c];
        undefine rx[p].cells[c];
      end;
    end;
  end;
  for i : 0..DESCS - 1 do
    if i >= k & i + 1 < rx[p].count then
      rx[p].desc[i] := rx[p].desc[i + 1];
    end;
  end;
  rx[p].count := rx[p].count - 1;
  undefine rx[p].desc[rx[p].count];
  rx[p].held := rx[p].held - d.len;
end;

-- Release of discarded frames, whatever the egress does
ruleset p : port_t; k : 0..DESCS - 1 do
  rule "discarded frame released"
    k < rx[p].count & (k = 0 | !RELEASE_AT_HEAD_ONLY)
    & (RELEASE_ANY_TIME | (order_count > 0 & order[0].port = p))
  ==>
  begin
    if rx[p].desc[k].decided & !rx[p].desc[k].pass then
      rx_pop(p, k);
    end;
  end;
end;

-- Egress to the host: the port at the order queue head, its head frame

rule "egress starts a frame"
  !egress_busy & order_count > 0
==>
var
  p : port_t;
begin
  p := order[0].port;
  if rx[p].count > 0 then
    if rx[p].desc[0].decided & rx[p].desc[0].pass then
      assert rx[p].desc[0].id = order[0].id "the egress starts a frame that was not passed next";
      egress_busy := true;
      egress_port := p;
      egress_desc := rx[p].desc[0];
      egress_beat := 0;
      if !POP_AFTER_READ then
        rx_pop(p, 0);
      end;
    end;
  end;
end;

-- The descriptor is popped once the frame's last read has been issued
rule "egress reads a beat"
  egress_busy
==>
var
  p : port_t;
  d : rx_desc_t;
  c : cell_t;
begin
  p := egress_port;
  d := egress_desc;
  c := (d.start + egress_beat) % BUF_BEATS;
  assert !isundefined(rx[p].cells[c].frame) "the egress reads a beat whose space was released";
  assert rx[p].cells[c].frame = d.id & rx[p].cells[c].beat = egress_beat
    "the egress reads a beat that was rewritten";
  egress_beat := egress_beat + 1;
  if egress_beat = d.len then
    assert d.id >= sent[p] "a frame is sent twice on the host port";
    sent[p] := d.id + 1;
    if POP_AFTER_READ then
      rx_pop(p, 0);
    end;
    for i : 0..2 * DESCS - 2 do
      if i + 1 < order_count then
        order[i] := order[i + 1];
      end;
    end;
    order_count := order_count - 1;
    undefine order[order_count];
    egress_busy := false;
    undefine egress_port;
    undefine egress_desc;
    undefine egress_beat;
  end;
end;

-- Send side: s_gen waits while the buffer is full or no descriptor is free

ruleset len : len_t; mask : mask_t; abort : boolean do
  rule "host frame starts"
    GEN_SIDE & !gen_busy & gen_frames < GEN_FRAMES
  ==>
  begin
    gen_busy := true;
    gen_len := len;
    gen_mask := mask;
    gen_abort := abort;
    gen_written := 0;
    gen_start := gen_wr_ptr;
    gen_frames := gen_frames + 1;
  end;
end;

rule "host beat taken"
  gen_busy & gen_written < gen_len & gen_held + gen_written < GEN_BEATS
  & gen_tail - gen_head < GEN_DESCS
==>
var
  c : gen_cell_t;
begin
  c := gen_wr_ptr;
  assert !gen_owner[c] "a host beat is written over a frame a reader still needs";
  gen_cells[c].frame := RX_FRAMES + gen_ids;
  gen_cells[c].beat := gen_written;
  gen_owner[c] := true;
  gen_wr_ptr := (c + 1) % GEN_BEATS;
  gen_written := gen_written + 1;
end;

rule "host frame closes"
  gen_busy & gen_written = gen_len
==>
var
  k : 0..GEN_DESCS - 1;
begin
  if gen_abort then
    for i : 0..MAX_LEN - 1 do
      if i < gen_len then
        gen_owner[(gen_start + i) % GEN_BEATS] := false;
        undefine gen_cells[(gen_start + i) % GEN_BEATS];
      end;
    end;
    gen_wr_ptr := gen_start;
  else
    k := gen_tail % GEN_DESCS;
    gen_desc[k].id := gen_ids;
    gen_desc[k].start := gen_start;
    gen_desc[k].len := gen_len;
    gen_desc[k].mask := gen_mask;
    committed[gen_ids] := gen_desc[k];
    gen_ids := gen_ids + 1;
    gen_tail := gen_tail + 1;
    gen_held := gen_held + gen_len;
  end;
  gen_busy := false;
  undefine gen_len;
  undefine gen_mask;
  undefine gen_abort;
  undefine gen_written;
  undefine gen_start;
end;

-- Readers

function wants(x : port_t; mask : mask_t) : boolean;
begin
  if x = 0 then
    return mask % 2 = 1;
  end;
  return mask >= 2;
end;

procedure reader_next(x : port_t);
begin
  readers[x].ptr := readers[x].ptr + 1;
  readers[x].reading := false;
  undefine readers[x].beat;
end;

ruleset x : port_t do
  rule "reader takes the next frame"
    !readers[x].reading & readers[x].ptr < gen_tail
  ==>
  var
    d : gen_desc_t;
  begin
    d := gen_desc[readers[x].ptr % GEN_DESCS];
    assert readers[x].ptr >= gen_head "a reader takes a descriptor that was released";
    assert d.id = committed[readers[x].ptr].id "a reader takes a descriptor that was rewritten";
    if !wants(x, d.mask) | readers[x].discard then
      reader_next(x);
    else
      assert d.id >= delivered[x] "a frame is sent twice on a port";
      readers[x].reading := true;
      readers[x].beat := 0;
    end;
  end;

  rule "reader sends a beat"
    readers[x].reading & !readers[x].dead
  ==>
  var
    d : gen_desc_t;
    c : gen_cell_t;
  begin
    d := gen_desc[readers[x].ptr % GEN_DESCS];
    assert readers[x].ptr >= gen_head "a reader reads a frame that was released";
    c := (d.start + readers[x].beat) % GEN_BEATS;
    assert !isundefined(gen_cells[c].frame) "a reader reads a beat whose space was released";
    assert gen_cells[c].frame = RX_FRAMES + d.id & gen_cells[c].beat = readers[x].beat
      "a reader reads a beat that was rewritten";
    readers[x].beat := readers[x].beat + 1;
    if readers[x].beat = d.len then
      delivered[x] := d.id + 1;
      reader_next(x);
    end;
  end;

  -- A held beat stays low for the stall time: the rest of the frame is cut
  -- and the reader skips frames until it leaves discard mode.
  rule "egress stalls past the limit"
    DISCARD_MODE & readers[x].reading & stalls < STALLS
  ==>
  begin
    stalls := stalls + 1;
    readers[x].discard := true;
    reader_next(x);
  end;

  rule "egress dies"
    GEN_SIDE & !readers[x].dead & !readers[1 - x].dead & stalls < STALLS
  ==>
  begin
    stalls := stalls + 1;
    readers[x].dead := true;
  end;

  rule "dead egress enters discard mode"
    DISCARD_MODE & readers[x].dead & readers[x].reading
  ==>
  begin
    readers[x].discard := true;
    reader_next(x);
  end;

  rule "egress leaves discard mode"
    readers[x].discard & !readers[x].reading & !readers[x].dead
  ==>
  begin
    readers[x].discard := false;
  end;
end;

-- Space of a gen frame returns once both readers are past it

rule "gen frame released"
  gen_head < gen_tail
  & (GEN_WAITS_FOR_BOTH -> (readers[0].ptr > gen_head & readers[1].ptr > gen_head))
  & (!GEN_WAITS_FOR_BOTH -> (readers[0].ptr > gen_head | readers[1].ptr > gen_head))
==>
var
  d : gen_desc_t;
begin
  d := gen_desc[gen_head % GEN_DESCS];
  for i : 0..MAX_LEN - 1 do
    if i < d.len then
      gen_owner[(d.start + i) % GEN_BEATS] := false;
      undefine gen_cells[(d.start + i) % GEN_BEATS];
    end;
  end;
  gen_held := gen_held - d.len;
  gen_head := gen_head + 1;
end;

ruleset lose : 0..2 do
  startstate "reset"
  begin
    for p : port_t do
      undefine rx[p];
      rx[p].frames := 0;
      rx[p].writer.busy := false;
      rx[p].wr_ptr := 0;
      rx[p].held := 0;
      rx[p].count := 0;
      sent[p] := 0;
      passed[p] := 0;
    end;
    loser := lose;
    events_count := 0;
    order_count := 0;
    egress_busy := false;
    gen_frames := 0;
    gen_busy := false;
    gen_wr_ptr := 0;
    gen_held := 0;
    gen_tail := 0;
    gen_head := 0;
    gen_ids := 0;
    for c : gen_cell_t do
      gen_owner[c] := false;
    end;
    for x : port_t do
      readers[x].ptr := 0;
      readers[x].reading := false;
      readers[x].discard := false;
      readers[x].dead := false;
      delivered[x] := 0;
    end;
    stalls := 0;
  end;
end;

-- Properties

function held_by_descriptors(p : port_t) : 0..BUF_BEATS * 2;
var
  n : 0..BUF_BEATS * 2;
begin
  n := 0;
  for i : 0..DESCS - 1 do
    if i < rx[p].count then
      n := n + rx[p].desc[i].len;
    end;
  end;
  return n;
end;

invariant "held space matches the descriptors"
  forall p : port_t do rx[p].held = held_by_descriptors(p) end;

function all_done() : boolean;
begin
  if RX_SIDE then
    for p : port_t do
      if rx[p].frames < RX_FRAMES | rx[p].writer.busy | rx[p].count > 0 then
        return false;
      end;
    end;
    if events_count > 0 | order_count > 0 | egress_busy then
      return false;
    end;
  end;
  if GEN_SIDE then
    if gen_frames < GEN_FRAMES | gen_busy | gen_head < gen_tail
       | readers[0].reading | readers[1].reading then
      return false;
    end;
  end;
  return true;
end;

-- The end state has nothing left to do
rule "idle after the last frame"
  all_done()
==>
begin
end;

liveness "every frame is sent or released and every queue empties"
  all_done();

cover "a discarded frame is released while the egress serves the other port"
  !RX_SIDE | exists p : port_t do
    egress_busy & egress_port != p & rx[p].count > 0 & rx[p].desc[0].decided
    & !rx[p].desc[0].pass
  end;
cover "both receive buffers hold two frames" !RX_SIDE | DESCS < 2 | rx[0].count = 2 & rx[1].count = 2;
cover "a port drops a frame for lack of room"
  !RX_SIDE | exists p : port_t do rx[p].writer.busy & rx[p].writer.dropped & !rx[p].writer.bad end;
cover "the host waits for a full gen buffer"
  !GEN_SIDE | gen_busy & gen_written < gen_len & gen_held + gen_written = GEN_BEATS;
cover "a dead egress skips a frame"
  !GEN_SIDE | !DISCARD_MODE | exists x : port_t do readers[x].dead & readers[x].discard & readers[x].ptr > 1 end;
cover "the last host frame is sent on both ports" !GEN_SIDE | delivered[0] = GEN_FRAMES & delivered[1] = GEN_FRAMES;
