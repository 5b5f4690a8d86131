-- Read ownership protocol

const
  NUM_LAYERS     : 2;
  SEG_BEATS      : 2;
  NUM_SEGS       : 2;
  RAM_BEATS      : 4;
  FRAME_BURSTS   : 2;
  MAX_BEATS      : 2;
  MAX_READS      : 3;
  MAX_FAULTS     : 2;
  PROGRESS_BOUND : 32;

type
  layer_t  : 0..NUM_LAYERS-1;
  owner_t  : enum { OUT0, OUT1, NONE };
  seg_t    : 0..NUM_SEGS-1;
  size_t   : 1..NUM_SEGS;
  cell_t   : 0..RAM_BEATS-1;
  count_t  : 0..RAM_BEATS;
  burst_t  : 0..FRAME_BURSTS;
  beats_t  : 1..MAX_BEATS;
  beat_t   : 0..MAX_BEATS;
  reads_t  : 0..MAX_READS;
  slot_t   : 0..MAX_READS-1;
  faults_t : 0..MAX_FAULTS;
  -- Commit choice per layer: keep, release, or take ring (0,1), (1,1), (0,2)
  choice_t : 0..4;

  -- Active bank of one layer, ring in segments
  cfg_t : record
    owner : owner_t;
    base  : seg_t;
    size  : size_t;
  end;

  -- Issued burst as the fetch records it (bidx is for the checks only)
  record_t : record
    beats : beats_t;
    bidx  : burst_t;
  end;

  -- Burst as the memory sees it
  mem_burst_t : record
    beats : beats_t;
    bidx  : burst_t;
    old   : boolean;
  end;

  -- Beat identity carried by the data
  tag_t : record
    layer : layer_t;
    bidx  : burst_t;
    beat  : beat_t;
    old   : boolean;
  end;

  -- Read data channel, one beat
  rbeat_t : record
    valid : boolean;
    id    : layer_t;
    last  : boolean;
    err   : boolean;
    tag   : tag_t;
  end;

  state_t : record
    cfg      : array [layer_t] of cfg_t;

    -- Fetch: per-layer records, stale count, beat count and state
    recs     : array [layer_t] of array [slot_t] of record_t;
    nrecs    : array [layer_t] of reads_t;
    stale    : array [layer_t] of reads_t;
    beatcnt  : array [layer_t] of beat_t;
    hit      : array [layer_t] of boolean;
    fetching : array [layer_t] of boolean;
    next_b   : array [layer_t] of burst_t;

    -- Pixel buffer: ring latched at the epoch, pointers and counts
    rbase    : array [layer_t] of seg_t;
    rsize    : array [layer_t] of size_t;
    wr       : array [layer_t] of cell_t;
    rd       : array [layer_t] of cell_t;
    used     : array [layer_t] of count_t;
    level    : array [layer_t] of count_t;
    ram      : array [cell_t] of tag_t;

    -- Consumer position and completed bursts of the epoch
    cons_b   : array [layer_t] of burst_t;
    cons_k   : array [layer_t] of beat_t;
    done     : array [layer_t] of burst_t;

    -- Memory: in-order bursts per ID, beats sent of the head burst
    mq       : array [layer_t] of array [slot_t] of mem_burst_t;
    mn       : array [layer_t] of reads_t;
    msent    : array [layer_t] of beat_t;
    mlate    : array [layer_t] of boolean;
    faults   : faults_t;
    rch      : rbeat_t;
  end;

var
  s : state_t;

-- Frame layout: burst 0 has two beats, burst 1 one beat
function burst_beats(b : burst_t) : beats_t;
begin
  if b = 0 then return 2; else return 1; end;
end;

function ring_beats(l : layer_t) : count_t;
begin
  return s.rsize[l] * SEG_BEATS;
end;

function in_flight() : reads_t;
var n : 0..NUM_LAYERS*MAX_READS;
begin
  n := 0;
  for l : layer_t do n := n + s.nrecs[l]; end;
  if n > MAX_READS then error "too many reads in flight"; end;
  return n;
end;

function overlap(b0 : seg_t; s0 : size_t; b1 : seg_t; s1 : size_t) : boolean;
begin
  return b0 < b1 + s1 & b1 < b0 + s0;
end;

function in_ring(l : layer_t; c : cell_t) : boolean;
begin
  return c >= s.cfg[l].base * SEG_BEATS & c < (s.cfg[l].base + s.cfg[l].size) * SEG_BEATS;
end;

procedure clear_rch();
begin
  s.rch.valid := false;
  undefine s.rch.id;
  undefine s.rch.last;
  undefine s.rch.err;
  undefine s.rch.tag;
end;

-- Epoch advance: drop outstanding bursts, empty the rings, restart
procedure advance(l : layer_t; by_hit : boolean);
begin
  s.stale[l] := s.nrecs[l];
  s.hit[l] := by_hit;
  s.fetching[l] := !by_hit & s.cfg[l].owner != NONE;
  s.next_b[l] := 0;
  s.rbase[l] := s.cfg[l].base;
  s.rsize[l] := s.cfg[l].size;
  s.wr[l] := 0;
  s.rd[l] := 0;
  s.used[l] := 0;
  s.level[l] := 0;
  s.cons_b[l] := 0;
  s.cons_k[l] := 0;
  s.done[l] := 0;

  -- Mark every copy of the old epoch's data
  for i : slot_t do
    if i < s.mn[l] then s.mq[l][i].old := true; end;
  end;
  if s.rch.valid & s.rch.id = l then s.rch.tag.old := true; end;
  for c : cell_t do
    if !isundefined(s.ram[c].layer) then
      if s.ram[c].layer = l then undefine s.ram[c]; end;
    end;
  end;
end;

procedure pop_record(l : layer_t);
begin
  for i : slot_t do
    if i + 1 < s.nrecs[l] then s.recs[l][i] := s.recs[l][i + 1]; end;
  end;
  undefine s.recs[l][s.nrecs[l] - 1];
  s.nrecs[l] := s.nrecs[l] - 1;
  if s.stale[l] > 0 then s.stale[l] := s.stale[l] - 1; end;
  s.beatcnt[l] := 0;
end;

procedure pop_mem(l : layer_t);
begin
  for i : slot_t do
    if i + 1 < s.mn[l] then s.mq[l][i] := s.mq[l][i + 1]; end;
  end;
  undefine s.mq[l][s.mn[l] - 1];
  s.mn[l] := s.mn[l] - 1;
  s.msent[l] := 0;
end;

procedure send(l : layer_t; last : boolean; err : boolean; t : tag_t);
begin
  s.rch.valid := true;
  s.rch.id := l;
  s.rch.last := last;
  s.rch.err := err;
  s.rch.tag := t;
end;

function head_tag(l : layer_t) : tag_t;
var t : tag_t;
begin
  t.layer := l;
  t.bidx := s.mq[l][0].bidx;
  t.beat := s.msent[l];
  t.old := s.mq[l][0].old;
  return t;
end;

function junk_tag(l : layer_t) : tag_t;
var t : tag_t;
begin
  t.layer := l;
  t.bidx := FRAME_BURSTS;
  t.beat := MAX_BEATS;
  t.old := true;
  return t;
end;

procedure hit_layer(l : layer_t);
begin
  if !s.hit[l] then advance(l, true); end;
end;

-- Store a current-epoch beat at the ring write pointer
procedure write_beat(l : layer_t; t : tag_t);
var c : cell_t;
begin
  c := s.rbase[l] * SEG_BEATS + s.wr[l];
  assert !t.old "old-epoch beat written";
  assert s.cfg[l].owner != NONE "beat written for a disabled layer";
  assert in_ring(l, c) "beat outside its plane's ring";
  for o : layer_t do
    if o != l & s.cfg[o].owner != NONE then
      assert !in_ring(o, c) "beat inside another plane's ring";
    end;
  end;
  assert t.bidx = s.recs[l][0].bidx & t.beat = s.beatcnt[l] "beat out of step with its burst";
  s.ram[c] := t;
  if s.wr[l] + 1 = ring_beats(l) then s.wr[l] := 0; else s.wr[l] := s.wr[l] + 1; end;
end;

-- Fetch takes a beat: retire on RLAST, drop stale, hit on errors
procedure take_beat(l : layer_t; last : boolean; err : boolean; t : tag_t);
begin
  if s.nrecs[l] = 0 then
    -- Nothing outstanding for this ID
    assert t.old "stray beat carries live data";
    hit_layer(l);

  elsif s.stale[l] > 0 then
    if last then
      pop_record(l);
    elsif s.beatcnt[l] < MAX_BEATS then
      s.beatcnt[l] := s.beatcnt[l] + 1;
    end;

  elsif err then
    hit_layer(l);
    if last then pop_record(l); else s.beatcnt[l] := s.beatcnt[l] + 1; end;

  elsif last & s.beatcnt[l] + 1 < s.recs[l][0].beats then
    hit_layer(l);
    pop_record(l);

  elsif !last & s.beatcnt[l] + 1 = s.recs[l][0].beats then
    hit_layer(l);
    s.beatcnt[l] := s.beatcnt[l] + 1;

  elsif last & s.beatcnt[l] + 1 = s.recs[l][0].beats then
    write_beat(l, t);
    s.level[l] := s.level[l] + s.recs[l][0].beats;
    s.done[l] := s.done[l] + 1;
    pop_record(l);

  elsif !last & s.beatcnt[l] + 1 < s.recs[l][0].beats then
    write_beat(l, t);
    s.beatcnt[l] := s.beatcnt[l] + 1;

  else
    error "beat not expected in this state";
  end;
end;

-- Issue a burst with space reserved in the ring
function can_issue(l : layer_t) : boolean;
begin
  return s.fetching[l] & s.stale[l] = 0 & s.next_b[l] < FRAME_BURSTS & in_flight() < MAX_READS &
         s.used[l] + burst_beats(s.next_b[l]) <= ring_beats(l);
end;

-- Bursts whose ID has gone quiet are lost. The fetch forgets them after a
-- time longer than any memory latency, which the model takes as the memory
-- having nothing left of that ID. A lost burst of the current epoch hits
-- the layer.
function lost_records(l : layer_t) : boolean;
begin
  return s.nrecs[l] > 0 & s.mn[l] = 0 & !s.mlate[l] & !(s.rch.valid & s.rch.id = l);
end;

procedure forget_records(l : layer_t);
begin
  if s.stale[l] < s.nrecs[l] then hit_layer(l); end;
  undefine s.recs[l];
  s.nrecs[l] := 0;
  s.stale[l] := 0;
  s.beatcnt[l] := 0;
end;

procedure issue(l : layer_t);
var b : burst_t;
begin
  b := s.next_b[l];
  s.recs[l][s.nrecs[l]].beats := burst_beats(b);
  s.recs[l][s.nrecs[l]].bidx := b;
  s.nrecs[l] := s.nrecs[l] + 1;
  s.mq[l][s.mn[l]].beats := burst_beats(b);
  s.mq[l][s.mn[l]].bidx := b;
  s.mq[l][s.mn[l]].old := false;
  s.mn[l] := s.mn[l] + 1;
  s.used[l] := s.used[l] + burst_beats(b);
  s.next_b[l] := b + 1;
end;

-- Memory sends the next beat of an ID, in order per ID
function can_send(l : layer_t) : boolean;
begin
  return !s.rch.valid & s.mn[l] > 0 & !s.mlate[l];
end;

procedure send_beat(l : layer_t; err : boolean);
begin
  if s.msent[l] + 1 = s.mq[l][0].beats then
    send(l, true, err, head_tag(l));
    pop_mem(l);
  else
    send(l, false, err, head_tag(l));
    s.msent[l] := s.msent[l] + 1;
  end;
end;

-- Consumer reads the next published beat
procedure consume(l : layer_t);
var c : cell_t;
begin
  c := s.rbase[l] * SEG_BEATS + s.rd[l];
  assert !s.hit[l] "hit layer consumed";
  assert !isundefined(s.ram[c].layer) "read of a cell never written in this epoch";
  assert s.ram[c].layer = l "read of another plane's beat";
  assert !s.ram[c].old "read of an old-epoch beat";
  assert s.ram[c].bidx = s.cons_b[l] & s.ram[c].beat = s.cons_k[l] "beats read out of order";
  assert s.ram[c].bidx < s.done[l] "read of an incomplete burst";
  undefine s.ram[c];
  if s.cons_k[l] + 1 = burst_beats(s.cons_b[l]) then
    s.cons_b[l] := s.cons_b[l] + 1;
    s.cons_k[l] := 0;
  else
    s.cons_k[l] := s.cons_k[l] + 1;
  end;
  if s.rd[l] + 1 = ring_beats(l) then s.rd[l] := 0; else s.rd[l] := s.rd[l] + 1; end;
  s.level[l] := s.level[l] - 1;
  s.used[l] := s.used[l] - 1;
end;

-- Every started frame is consumed and every burst has returned
function finished() : boolean;
begin
  for l : layer_t do
    if s.nrecs[l] != 0 | s.mn[l] != 0 | s.mlate[l] then return false; end;
    if s.fetching[l] & s.cons_b[l] != FRAME_BURSTS then return false; end;
  end;
  return !s.rch.valid;
end;

startstate
begin
  for l : layer_t do
    s.cfg[l].owner := NONE;
    s.cfg[l].base := l;
    s.cfg[l].size := 1;
    undefine s.recs[l];
    s.nrecs[l] := 0;
    s.stale[l] := 0;
    s.beatcnt[l] := 0;
    s.hit[l] := false;
    s.fetching[l] := false;
    s.next_b[l] := 0;
    s.rbase[l] := l;
    s.rsize[l] := 1;
    s.wr[l] := 0;
    s.rd[l] := 0;
    s.used[l] := 0;
    s.level[l] := 0;
    s.cons_b[l] := 0;
    s.cons_k[l] := 0;
    s.done[l] := 0;
    undefine s.mq[l];
    s.mn[l] := 0;
    s.msent[l] := 0;
    s.mlate[l] := false;
  end;
  undefine s.ram;
  s.faults := 0;
  clear_rch();
end;

ruleset l : layer_t do
  rule "issue"
    can_issue(l)
  ==>
  begin
    issue(l);
  end;

  rule "memory beat"
    can_send(l)
  ==>
  begin
    send_beat(l, false);
  end;

  rule "memory error beat"
    can_send(l) & s.faults < MAX_FAULTS
  ==>
  begin
    s.faults := s.faults + 1;
    send_beat(l, true);
  end;

  rule "memory early last"
    can_send(l) & s.faults < MAX_FAULTS & s.msent[l] + 1 < s.mq[l][0].beats
  ==>
  begin
    s.faults := s.faults + 1;
    send(l, true, false, head_tag(l));
    pop_mem(l);
  end;

  rule "memory late last"
    can_send(l) & s.faults < MAX_FAULTS & s.msent[l] + 1 = s.mq[l][0].beats
  ==>
  begin
    s.faults := s.faults + 1;
    send(l, false, false, head_tag(l));
    pop_mem(l);
    s.mlate[l] := true;
  end;

  -- The last beat of the frame's last burst comes back with the other
  -- layer's ID. A later burst of the same ID could be taken for the lost
  -- beat, which no check can see, so the fault is sent only when none follows.
  rule "memory lost last"
    can_send(l) & s.faults < MAX_FAULTS & s.msent[l] + 1 = s.mq[l][0].beats &
    s.mn[l] = 1 & s.next_b[l] = FRAME_BURSTS &
    s.nrecs[1 - l] = 0 & s.mn[1 - l] = 0 & !s.mlate[1 - l]
  ==>
  begin
    s.faults := s.faults + 1;
    pop_mem(l);
    take_beat(1 - l, true, false, junk_tag(1 - l));
  end;

  rule "memory extra beat"
    !s.rch.valid & s.mlate[l]
  ==>
  begin
    send(l, true, false, junk_tag(l));
    s.mlate[l] := false;
  end;

  -- A beat for an ID with nothing outstanding reaches the fetch directly,
  -- because once a burst of that ID is outstanding it is its next beat
  ruleset last : boolean do
    rule "stray id"
      !s.rch.valid & s.nrecs[l] = 0 & s.mn[l] = 0 & !s.mlate[l] & s.faults < MAX_FAULTS
    ==>
    begin
      s.faults := s.faults + 1;
      take_beat(l, last, false, junk_tag(l));
    end;
  end;

  rule "consume"
    s.level[l] > 0
  ==>
  begin
    consume(l);
  end;

  rule "lost bursts forgotten"
    lost_records(l)
  ==>
  begin
    forget_records(l);
  end;
end;

rule "fetch beat"
  s.rch.valid
==>
begin
  take_beat(s.rch.id, s.rch.last, s.rch.err, s.rch.tag);
  clear_rch();
end;

-- Frame start of an output: every layer it owns starts a new epoch
ruleset o : owner_t do
  rule "frame start"
    o != NONE
  ==>
  begin
    for l : layer_t do
      if s.cfg[l].owner = o then advance(l, false); end;
    end;
  end;
end;

-- Commit of an output, checked as the configuration checker does, and
-- followed by its frame start
function choice_base(c : choice_t) : seg_t;
begin
  if c = 3 then return 1; else return 0; end;
end;

function choice_size(c : choice_t) : size_t;
begin
  if c = 4 then return 2; else return 1; end;
end;

ruleset o : owner_t; c0 : choice_t; c1 : choice_t do
  rule "commit"
    o != NONE & (c0 != 0 | c1 != 0)
  ==>
  var
    choice : array [layer_t] of choice_t;
    next : array [layer_t] of cfg_t;
    legal : boolean;
    changed : boolean;
  begin
    choice[0] := c0;
    choice[1] := c1;
    legal := true;

    -- Build the new bank of every layer this output touches
    for l : layer_t do
      next[l] := s.cfg[l];
      if choice[l] = 1 then
        if s.cfg[l].owner != o then legal := false; end;
        next[l].owner := NONE;
      elsif choice[l] >= 2 then
        if s.cfg[l].owner != o & s.cfg[l].owner != NONE then legal := false; end;
        next[l].owner := o;
        next[l].base := choice_base(choice[l]);
        next[l].size := choice_size(choice[l]);
      end;
    end;

    -- Enabled rings disjoint, whoever owns them
    for a : layer_t do
      for b : layer_t do
        if a < b & next[a].owner != NONE & next[b].owner != NONE then
          if overlap(next[a].base, next[a].size, next[b].base, next[b].size) then
            legal := false;
          end;
        end;
      end;
    end;

    if legal then
      for l : layer_t do
        changed := next[l].owner != s.cfg[l].owner | next[l].base != s.cfg[l].base |
                   next[l].size != s.cfg[l].size;
        s.cfg[l] := next[l];
        if changed | s.cfg[l].owner = o then advance(l, false); end;
      end;
    end;
  end;
end;

-- From every state, with a memory that returns every burst correctly, a
-- consumer that reads whatever is published and no commit or frame start,
-- every started frame completes within PROGRESS_BOUND steps. The state is
-- restored afterwards.
rule "progress"
  true
==>
var
  saved : state_t;
  steps : 0..PROGRESS_BOUND;
begin
  saved := s;
  steps := 0;
  while !finished() & steps < PROGRESS_BOUND do
    if s.rch.valid then
      take_beat(s.rch.id, s.rch.last, s.rch.err, s.rch.tag);
      clear_rch();
    end;
    for l : layer_t do
      if s.level[l] > 0 then consume(l); end;
      if lost_records(l) then forget_records(l); end;
      if can_issue(l) then issue(l); end;
      if s.mlate[l] & !s.rch.valid then
        send(l, true, false, junk_tag(l));
        s.mlate[l] := false;
      end;
      if can_send(l) then send_beat(l, false); end;
    end;
    steps := steps + 1;
  end;
  assert finished() "frame stuck with a correct memory and consumer";
  s := saved;
end;

invariant "enabled rings disjoint"
  forall a : layer_t do forall b : layer_t do
    (a < b & s.cfg[a].owner != NONE & s.cfg[b].owner != NONE) ->
      !overlap(s.cfg[a].base, s.cfg[a].size, s.cfg[b].base, s.cfg[b].size)
  end end;

invariant "stale bursts are outstanding"
  forall l : layer_t do s.stale[l] <= s.nrecs[l] end;

invariant "reservation covers the data"
  forall l : layer_t do s.level[l] <= s.used[l] & s.used[l] <= ring_beats(l) end;

cover "disabled layer in flight while its range is reused"
  exists l : layer_t do exists o : layer_t do
    o != l & s.cfg[l].owner = NONE & s.nrecs[l] > 0 & s.cfg[o].owner != NONE &
    overlap(s.cfg[l].base, s.cfg[l].size, s.cfg[o].base, s.cfg[o].size)
  end end;

cover "lost bursts forgotten before a new frame"
  exists l : layer_t do s.fetching[l] & s.stale[l] = s.nrecs[l] & lost_records(l) end;

cover "lost burst of the current frame"
  exists l : layer_t do s.fetching[l] & s.stale[l] < s.nrecs[l] & lost_records(l) end;

cover "stale beat dropped after a hit"
  exists l : layer_t do s.hit[l] & s.stale[l] > 0 end;
