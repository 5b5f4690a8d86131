-- Pixel buffer write and read pipeline, cycle by cycle

const
  NUM_LAYERS   : 2;
  RING_WORDS   : 2;
  RAM_WORDS    : 4;
  QUEUE_DEPTH  : 4;
  GRANT_WORDS  : 2;
  FRAME_BURSTS : 3;
  MAX_BEATS    : 2;
  MAX_READS    : 3;
  MAX_FAULTS   : 1;
  MAX_STARTS   : 2;
  MAX_EPOCH    : 3;
  PROGRESS_BOUND : 64;

type
  layer_t  : 0..NUM_LAYERS-1;
  word_t   : 0..RAM_WORDS-1;
  off_t    : 0..RING_WORDS-1;
  fill_t   : 0..RING_WORDS;
  qcount_t : 0..QUEUE_DEPTH;
  qslot_t  : 0..QUEUE_DEPTH-1;
  burst_t  : 0..FRAME_BURSTS;
  beats_t  : 1..MAX_BEATS;
  beat_t   : 0..MAX_BEATS;
  reads_t  : 0..MAX_READS;
  rslot_t  : 0..MAX_READS-1;
  grant_t  : 0..GRANT_WORDS;
  faults_t : 0..MAX_FAULTS;
  starts_t : 0..MAX_STARTS;
  epoch_t  : 0..MAX_EPOCH;
  -- Return choice: none, or a beat of an ID, good or with an error
  ret_t    : 0..4;
  -- Start choice: none, a layer disabled or moved to ring 0 or 1, or a swap
  start_t  : 0..7;
  drain_t  : 0..3;
  cmd_e    : enum { IDLE, WRITE, READ };

  -- Beat identity; the epoch is the one the burst was issued in
  tag_t : record
    layer : layer_t;
    bidx  : burst_t;
    beat  : beat_t;
    epoch : epoch_t;
  end;

  mem_burst_t : record
    beats : beats_t;
    bidx  : burst_t;
    epoch : epoch_t;
  end;

  rbeat_t : record
    valid : boolean;
    id    : layer_t;
    last  : boolean;
    err   : boolean;
    tag   : tag_t;
  end;

  -- Beat on its way into the buffer, with the publish at burst end
  wbeat_t : record
    valid   : boolean;
    layer   : layer_t;
    tag     : tag_t;
    publish : boolean;
    beats   : beats_t;
  end;

  entry_t : record
    layer   : layer_t;
    addr    : word_t;
    tag     : tag_t;
    publish : boolean;
    beats   : beats_t;
    dead    : boolean;
  end;

  wslot_t : record
    valid : boolean;
    e     : entry_t;
  end;

  rstage_t : record
    valid : boolean;
    layer : layer_t;
    words : grant_t;
    addr0 : word_t;
    addr1 : word_t;
    tag0  : tag_t;
    tag1  : tag_t;
  end;

  state_t : record
    -- Active bank: enable and ring base; ghost epochs of fetch and buffer
    en       : array [layer_t] of boolean;
    base     : array [layer_t] of word_t;
    fepoch   : array [layer_t] of epoch_t;
    bepoch   : array [layer_t] of epoch_t;
    starts   : starts_t;

    -- Memory
    mq       : array [layer_t] of array [rslot_t] of mem_burst_t;
    mn       : array [layer_t] of reads_t;
    msent    : array [layer_t] of beat_t;
    faults   : faults_t;

    -- Fetch: R register, records, epoch state, issue
    rq       : rbeat_t;
    rec      : array [layer_t] of array [rslot_t] of beats_t;
    nrecs    : array [layer_t] of reads_t;
    stale    : array [layer_t] of reads_t;
    beatcnt  : array [layer_t] of beat_t;
    hit      : array [layer_t] of boolean;
    hit_q    : array [layer_t] of boolean;
    fetching : array [layer_t] of boolean;
    next_b   : array [layer_t] of burst_t;
    issue_rr : layer_t;
    rready   : boolean;

    -- Buffer: input register, ring table, staging queue, RAM slot
    wq       : wbeat_t;
    rbase    : array [layer_t] of word_t;
    wr       : array [layer_t] of off_t;
    rd       : array [layer_t] of off_t;
    level    : array [layer_t] of fill_t;
    used     : array [layer_t] of fill_t;
    q        : array [qslot_t] of entry_t;
    qn       : qcount_t;
    wslot    : boolean;
    cmd      : cmd_e;
    cw       : array [0..1] of wslot_t;
    cr       : rstage_t;
    dr       : rstage_t;
    outp     : rstage_t;
    read_rr  : layer_t;
    ram      : array [word_t] of tag_t;

    -- Consumer FIFO and position, completed bursts of the epoch
    -- Consumer FIFO holds a grant (room means an empty FIFO of one grant)
    full     : array [layer_t] of boolean;
    exp_b    : array [layer_t] of burst_t;
    exp_k    : array [layer_t] of beat_t;
    done     : array [layer_t] of burst_t;
  end;

var
  s : state_t;

-- Frame layout: two single-beat bursts, then one of two beats
function burst_beats(b : burst_t) : beats_t;
begin
  if b = 2 then return 2; else return 1; end;
end;

function column(a : word_t) : 0..1;
begin
  return a % 2;
end;

function next_off(o : off_t) : off_t;
begin
  if o + 1 = RING_WORDS then return 0; else return o + 1; end;
end;

procedure clear_rstage(var r : rstage_t);
begin
  r.valid := false;
  undefine r.layer;
  undefine r.words;
  undefine r.addr0;
  undefine r.addr1;
  undefine r.tag0;
  undefine r.tag1;
end;

procedure clear_wbeat(var w : wbeat_t);
begin
  w.valid := false;
  undefine w.layer;
  undefine w.tag;
  undefine w.publish;
  undefine w.beats;
end;

procedure clear_rbeat(var r : rbeat_t);
begin
  r.valid := false;
  undefine r.id;
  undefine r.last;
  undefine r.err;
  undefine r.tag;
end;

procedure clear_wslot(var w : wslot_t);
begin
  w.valid := false;
  undefine w.e;
end;

-- Consumer check of one pushed word
procedure consume_word(l : layer_t; t : tag_t);
begin
  assert !isundefined(t.layer) "pushed word never written";
  assert t.layer = l "pushed word of another plane";
  assert t.epoch = s.bepoch[l] "pushed word of an old epoch";
  assert t.bidx = s.exp_b[l] & t.beat = s.exp_k[l] "pushed words out of order";
  assert t.bidx < s.done[l] "pushed word of an incomplete burst";
  if s.exp_k[l] + 1 = burst_beats(s.exp_b[l]) then
    s.exp_b[l] := s.exp_b[l] + 1;
    s.exp_k[l] := 0;
  else
    s.exp_k[l] := s.exp_k[l] + 1;
  end;
end;

-- Start choices: 1 to 6 name a layer and disabled, ring 0 or ring 1; 7 swaps
function start_layer(st : start_t; l : layer_t) : boolean;
begin
  if st = 0 then return false;
  elsif st = 7 then return true;
  else return (st - 1) / 3 = l;
  end;
end;

function start_en(st : start_t) : boolean;
begin
  return (st - 1) % 3 != 0;
end;

function start_base(st : start_t) : word_t;
begin
  return ((st - 1) % 3 - 1) * RING_WORDS;
end;

function start_legal(st : start_t) : boolean;
var other : layer_t;
begin
  if st = 0 then return true; end;
  if s.starts = MAX_STARTS then return false; end;
  if st = 7 then return s.en[0] & s.en[1]; end;
  if !start_en(st) then return true; end;
  other := 1 - (st - 1) / 3;
  return !s.en[other] | s.base[other] != start_base(st);
end;

-- A beat only while RREADY is high and its ID has a burst outstanding
function return_legal(ret : ret_t) : boolean;
begin
  if ret = 0 then return true; end;
  if !s.rready | s.mn[(ret - 1) / 2] = 0 then return false; end;
  return (ret - 1) % 2 = 0 | s.faults < MAX_FAULTS;
end;

startstate
begin
  for l : layer_t do
    s.en[l] := true;
    s.base[l] := l * RING_WORDS;
    s.fepoch[l] := 0;
    s.bepoch[l] := 0;
    undefine s.mq[l];
    s.mn[l] := 0;
    s.msent[l] := 0;
    undefine s.rec[l];
    s.nrecs[l] := 0;
    s.stale[l] := 0;
    s.beatcnt[l] := 0;
    s.hit[l] := false;
    s.hit_q[l] := false;
    s.fetching[l] := true;
    s.next_b[l] := 0;
    s.rbase[l] := l * RING_WORDS;
    s.wr[l] := 0;
    s.rd[l] := 0;
    s.level[l] := 0;
    s.used[l] := 0;
    s.full[l] := false;
    s.exp_b[l] := 0;
    s.exp_k[l] := 0;
    s.done[l] := 0;
  end;
  s.starts := 0;
  s.faults := 0;
  clear_rbeat(s.rq);
  s.issue_rr := 0;
  s.rready := true;
  clear_wbeat(s.wq);
  undefine s.q;
  s.qn := 0;
  s.wslot := false;
  s.cmd := IDLE;
  clear_wslot(s.cw[0]);
  clear_wslot(s.cw[1]);
  clear_rstage(s.cr);
  clear_rstage(s.dr);
  clear_rstage(s.outp);
  s.read_rr := 0;
  undefine s.ram;
end;

-- One clock cycle. Stages are updated from the consumer back to the memory,
-- so that each stage still reads its neighbours' registers of this cycle.
procedure step(ret : ret_t; st : start_t; drain : drain_t);
var
  start     : array [layer_t] of boolean;
  flush     : array [layer_t] of boolean;
  hit_now   : array [layer_t] of boolean;
  busy      : array [layer_t] of boolean;
  room      : array [layer_t] of boolean;
  level_r   : array [layer_t] of fill_t;
  used_r    : array [layer_t] of fill_t;
  inflight  : 0..NUM_LAYERS*MAX_READS;
  write_r   : boolean;
  l         : layer_t;
  j         : 0..QUEUE_DEPTH;
  n         : qcount_t;
  ok        : boolean;
  pick_ok   : boolean;
  pick      : layer_t;
  words     : grant_t;
  e         : entry_t;
  swap      : word_t;
begin
  -- Registered values that later stages must see unchanged
  inflight := 0;
  for x : layer_t do
    start[x] := start_layer(st, x);
    flush[x] := start[x] | s.hit_q[x];
    hit_now[x] := false;
    busy[x] := (s.cmd = READ & s.cr.layer = x) | (s.dr.valid & s.dr.layer = x) |
               (s.outp.valid & s.outp.layer = x);
    room[x] := !s.full[x];
    level_r[x] := s.level[x];
    used_r[x] := s.used[x];
    inflight := inflight + s.nrecs[x];
  end;
  write_r := s.wslot;
  if st != 0 then s.starts := s.starts + 1; end;

  -- Ghost epochs advance at the boundary each side sees. Words are
  -- forgotten once read or flushed, so that a second read is caught.
  for x : layer_t do
    if start[x] then s.fepoch[x] := s.fepoch[x] + 1; end;
    if flush[x] then
      s.bepoch[x] := s.fepoch[x];
      for w : word_t do
        if !isundefined(s.ram[w].layer) then
          if s.ram[w].layer = x then undefine s.ram[w]; end;
        end;
      end;
    end;
  end;

  -- Consumer: drop on start, drain, take the push
  for x : layer_t do
    if start[x] then
      s.full[x] := false;
      s.exp_b[x] := 0;
      s.exp_k[x] := 0;
    elsif (drain / (x + 1)) % 2 = 1 then
      s.full[x] := false;
    end;
  end;
  if s.outp.valid then
    if !flush[s.outp.layer] then
      l := s.outp.layer;
      consume_word(l, s.outp.tag0);
      if s.outp.words = 2 then consume_word(l, s.outp.tag1); end;
      assert !s.full[l] "consumer FIFO overflow";
      s.full[l] := true;
    end;
  end;

  -- Output register and RAM data register
  if s.dr.valid & !flush[s.dr.layer] then
    s.outp := s.dr;
  else
    clear_rstage(s.outp);
  end;
  clear_rstage(s.dr);
  if s.cmd = READ then
    if !flush[s.cr.layer] then
      s.dr := s.cr;
      s.dr.tag0 := s.ram[s.cr.addr0];
      undefine s.ram[s.cr.addr0];
      if s.cr.words = 2 then
        s.dr.tag1 := s.ram[s.cr.addr1];
        undefine s.ram[s.cr.addr1];
      end;
      s.used[s.cr.layer] := s.used[s.cr.layer] - s.cr.words;
    end;
  end;

  -- RAM write slot, publish at the burst's last beat
  if s.cmd = WRITE then
    assert write_r "write outside a write slot";
    for i : 0..1 do
      if s.cw[i].valid then
        e := s.cw[i].e;
        if !e.dead & !flush[e.layer] then
          assert e.tag.epoch = s.bepoch[e.layer] "old-epoch beat written";
          assert s.en[e.layer] "beat written for a disabled layer";
          assert e.addr >= s.base[e.layer] & e.addr < s.base[e.layer] + RING_WORDS
            "beat outside its plane's ring";
          s.ram[e.addr] := e.tag;
          if e.publish then
            s.level[e.layer] := s.level[e.layer] + e.beats;
            s.done[e.layer] := s.done[e.layer] + 1;
          end;
        end;
      end;
    end;
  end;

  -- Decide the next slot: pair the oldest beat across columns, else read
  s.cmd := IDLE;
  clear_wslot(s.cw[0]);
  clear_wslot(s.cw[1]);
  clear_rstage(s.cr);
  if !write_r & s.qn > 0 then
    s.cmd := WRITE;
    s.cw[0].valid := true;
    s.cw[0].e := s.q[0];
    j := 0;
    for i : qslot_t do
      if j = 0 & i > 0 & i < s.qn then
        ok := column(s.q[i].addr) != column(s.q[0].addr);
        for k : qslot_t do
          if k > 0 & k < i then
            if s.q[k].layer = s.q[i].layer then ok := false; end;
          end;
        end;
        if ok then j := i; end;
      end;
    end;
    if j > 0 then
      s.cw[1].valid := true;
      s.cw[1].e := s.q[j];
    end;

    -- Collapse the queue over the removed entries
    n := 0;
    for i : qslot_t do
      if i > 0 & i < s.qn & i != j then
        s.q[n] := s.q[i];
        n := n + 1;
      end;
    end;
    for i : qslot_t do
      if i >= n & i < s.qn then undefine s.q[i]; end;
    end;
    s.qn := n;
  else
    pick_ok := false;
    for i : 0..NUM_LAYERS-1 do
      l := (s.read_rr + i) % NUM_LAYERS;
      if !pick_ok & level_r[l] > 0 & room[l] & !busy[l] & !flush[l] then
        pick_ok := true;
        pick := l;
      end;
    end;
    if pick_ok then
      if level_r[pick] >= GRANT_WORDS then words := GRANT_WORDS; else words := level_r[pick]; end;
      s.cmd := READ;
      s.cr.valid := true;
      s.cr.layer := pick;
      s.cr.words := words;
      s.cr.addr0 := s.rbase[pick] + s.rd[pick];
      if words = 2 then s.cr.addr1 := s.rbase[pick] + next_off(s.rd[pick]); end;
      s.level[pick] := s.level[pick] - words;
      s.rd[pick] := (s.rd[pick] + words) % RING_WORDS;
      s.read_rr := (pick + 1) % NUM_LAYERS;
    end;
  end;

  -- Staged beats of a flushed layer never write
  for i : qslot_t do
    if i < s.qn then
      if flush[s.q[i].layer] then s.q[i].dead := true; end;
    end;
  end;
  for i : 0..1 do
    if s.cw[i].valid then
      if flush[s.cw[i].e.layer] then s.cw[i].e.dead := true; end;
    end;
  end;

  -- Input register into the queue at the plane's write pointer
  if s.wq.valid then
    if !flush[s.wq.layer] then
      l := s.wq.layer;
      assert s.qn < QUEUE_DEPTH "staging queue overflow";
      e.layer := l;
      e.addr := s.rbase[l] + s.wr[l];
      e.tag := s.wq.tag;
      e.publish := s.wq.publish;
      e.beats := s.wq.beats;
      e.dead := false;
      s.q[s.qn] := e;
      s.qn := s.qn + 1;
      s.wr[l] := next_off(s.wr[l]);
    end;
  end;

  -- Fetch: classify the R register against the layer's head record
  clear_wbeat(s.wq);
  if s.rq.valid then
    l := s.rq.id;
    if s.nrecs[l] = 0 then
      error "beat with nothing outstanding";
    elsif s.stale[l] > 0 | start[l] then
      if !s.rq.last then s.beatcnt[l] := s.beatcnt[l] + 1; end;
    elsif s.rq.err then
      hit_now[l] := true;
      if !s.rq.last then s.beatcnt[l] := s.beatcnt[l] + 1; end;
    else
      assert s.rq.tag.epoch = s.fepoch[l] "old-epoch beat passed to the buffer";
      s.wq.valid := true;
      s.wq.layer := l;
      s.wq.tag := s.rq.tag;
      s.wq.publish := s.rq.last;
      s.wq.beats := s.rec[l][0];
      if s.rq.last then
        assert s.beatcnt[l] + 1 = s.rec[l][0] "RLAST out of step";
      else
        s.beatcnt[l] := s.beatcnt[l] + 1;
      end;
    end;

    -- Retire on RLAST
    if s.rq.last then
      for i : rslot_t do
        if i + 1 < s.nrecs[l] then s.rec[l][i] := s.rec[l][i + 1]; end;
      end;
      undefine s.rec[l][s.nrecs[l] - 1];
      s.nrecs[l] := s.nrecs[l] - 1;
      if s.stale[l] > 0 then s.stale[l] := s.stale[l] - 1; end;
      s.beatcnt[l] := 0;
    end;
  end;

  -- Memory returns one beat of the chosen ID
  clear_rbeat(s.rq);
  if ret != 0 then
    l := (ret - 1) / 2;
    s.rq.valid := true;
    s.rq.id := l;
    s.rq.err := (ret - 1) % 2 = 1;
    if s.rq.err then s.faults := s.faults + 1; end;
    s.rq.tag.layer := l;
    s.rq.tag.bidx := s.mq[l][0].bidx;
    s.rq.tag.beat := s.msent[l];
    s.rq.tag.epoch := s.mq[l][0].epoch;
    s.rq.last := s.msent[l] + 1 = s.mq[l][0].beats;
    if s.rq.last then
      for i : rslot_t do
        if i + 1 < s.mn[l] then s.mq[l][i] := s.mq[l][i + 1]; end;
      end;
      undefine s.mq[l][s.mn[l] - 1];
      s.mn[l] := s.mn[l] - 1;
      s.msent[l] := 0;
    else
      s.msent[l] := s.msent[l] + 1;
    end;
  end;

  -- Issue: one burst a cycle, round robin, space reserved at issue, none
  -- while bursts of an older epoch are outstanding
  pick_ok := false;
  for i : 0..NUM_LAYERS-1 do
    l := (s.issue_rr + i) % NUM_LAYERS;
    if !pick_ok & s.fetching[l] & !s.hit[l] & s.stale[l] = 0 & s.next_b[l] < FRAME_BURSTS &
       used_r[l] + burst_beats(s.next_b[l]) <= RING_WORDS & inflight < MAX_READS then
      pick_ok := true;
      pick := l;
    end;
  end;
  if pick_ok then
    s.rec[pick][s.nrecs[pick]] := burst_beats(s.next_b[pick]);
    s.nrecs[pick] := s.nrecs[pick] + 1;
    s.mq[pick][s.mn[pick]].beats := burst_beats(s.next_b[pick]);
    s.mq[pick][s.mn[pick]].bidx := s.next_b[pick];
    if start[pick] then
      s.mq[pick][s.mn[pick]].epoch := s.fepoch[pick] - 1;
    else
      s.mq[pick][s.mn[pick]].epoch := s.fepoch[pick];
    end;
    s.mn[pick] := s.mn[pick] + 1;
    s.used[pick] := s.used[pick] + burst_beats(s.next_b[pick]);
    s.next_b[pick] := s.next_b[pick] + 1;
    s.issue_rr := (pick + 1) % NUM_LAYERS;
  end;

  -- Hit: stop issuing, drop what is outstanding, flush the buffer next cycle
  for x : layer_t do
    s.hit_q[x] := hit_now[x];
    if hit_now[x] then
      s.hit[x] := true;
      s.fetching[x] := false;
      s.stale[x] := s.nrecs[x];
      s.fepoch[x] := s.fepoch[x] + 1;
    end;
  end;

  -- Start: new ring, new epoch, restart the frame
  if st = 7 then
    swap := s.base[0];
    s.base[0] := s.base[1];
    s.base[1] := swap;
  end;
  for x : layer_t do
    if start[x] then
      if st != 7 then
        s.en[x] := start_en(st);
        if s.en[x] then s.base[x] := start_base(st); end;
      end;
      s.stale[x] := s.nrecs[x];
      s.hit[x] := false;
      s.fetching[x] := s.en[x];
      s.next_b[x] := 0;
      s.done[x] := 0;
    end;
    if flush[x] then
      s.rbase[x] := s.base[x];
      s.wr[x] := 0;
      s.rd[x] := 0;
      s.level[x] := 0;
      s.used[x] := 0;
    end;
  end;

  -- RREADY: room for the two beats that may be past the handshake, plus one
  s.rready := s.qn + 3 <= QUEUE_DEPTH;

  s.wslot := !write_r;
end;

-- Every started frame and every burst in flight completes
function finished() : boolean;
begin
  for l : layer_t do
    if s.nrecs[l] != 0 then return false; end;
    if s.fetching[l] & s.exp_b[l] != FRAME_BURSTS then return false; end;
  end;
  return s.qn = 0;
end;

-- Memory that returns the oldest beat it can
function cooperative_return() : ret_t;
begin
  for l : layer_t do
    if return_legal(l * 2 + 1) then return l * 2 + 1; end;
  end;
  return 0;
end;

ruleset ret : ret_t; st : start_t; drain : drain_t do
  rule "cycle"
    return_legal(ret) & start_legal(st)
  ==>
  begin
    step(ret, st, drain);
  end;
end;

-- From every state, with memory returning whatever it can, consumers
-- draining and no start, every frame completes within PROGRESS_BOUND
-- cycles. The state is restored afterwards. Only states before a read
-- slot are tried, because each other state reaches one of them in the
-- first cooperative cycle.
rule "progress"
  !s.wslot
==>
var
  saved  : state_t;
  cycles : 0..PROGRESS_BOUND;
begin
  saved := s;
  cycles := 0;
  while !finished() & cycles < PROGRESS_BOUND do
    step(cooperative_return(), 0, 3);
    cycles := cycles + 1;
  end;
  assert finished() "frame stuck with a cooperative memory and consumer";
  s := saved;
end;

invariant "stale bursts are outstanding"
  forall l : layer_t do s.stale[l] <= s.nrecs[l] end;

invariant "reservation covers the data"
  forall l : layer_t do s.level[l] <= s.used[l] end;

cover "two beats written in one slot"
  s.cmd = WRITE & s.cw[0].valid & s.cw[1].valid;

cover "second beat of a slot from the other plane"
  s.cmd = WRITE & s.cw[0].valid & s.cw[1].valid & s.cw[0].e.layer != s.cw[1].e.layer;

cover "read data held off by a full staging queue"
  !s.rready & s.qn >= 2;

cover "stale beat waiting in the staging queue"
  exists i : qslot_t do i < s.qn & s.q[i].dead end;

cover "rings swapped with data in flight"
  s.en[0] & s.en[1] & s.base[0] = RING_WORDS & s.stale[0] > 0 & s.stale[1] > 0;

cover "disabled layer in flight while its ring is reused"
  exists l : layer_t do !s.en[l] & s.stale[l] > 0 & s.en[1 - l] & s.base[1 - l] = l * RING_WORDS end;
