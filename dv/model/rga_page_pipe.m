-- Riga-IMC hazard table, page buffer and map pipeline, cycle by cycle

const
  PAGES: 2;
  BYTES: 2;
  SLABS: 3;
  TRACKERS: 1;
  EPOCHS: 2;
  MAX_WRITES: 2;
  MAX_READS: 3;

  -- design choices that the mutants flip
  PBUF_FORWARD: true;
  MAP_FORWARD: true;
  DIRTY_AT_ACCEPT: true;
  REDIRTY_AT_MERGE: true;

type
  page_t: 0..PAGES-1;
  byte_t: 0..BYTES-1;
  slab_t: 0..SLABS-1;
  tracker_t: 0..TRACKERS-1;
  epoch_t: 0..EPOCHS-1;
  count_t: 0..TRACKERS+1;
  data_t: 0..2;

  line_data_t: array [byte_t] of data_t;
  line_mask_t: array [byte_t] of boolean;

  mode_t: enum { MODE_ZERO, MODE_COMP };

  entry_t: record
    mode: mode_t;
    slab: slab_t;
  end;

  -- page buffer line word: data and byte mask, written whole
  pbuf_word_t: record
    data: line_data_t;
    valid: line_mask_t;
  end;

  slab_state_t: enum { SLAB_FREE, SLAB_WRITING, SLAB_USED, SLAB_RETIRED };

  slab_rec_t: record
    state: slab_state_t;
    owner: page_t;
    data: line_data_t;
  end;

  op_kind_t: enum { OP_NONE, OP_WRITE, OP_FILL, OP_COMMIT, OP_INSTALL, OP_DROP };

  -- one op in the op lane; word is the merged pbuf word or map entry it writes
  op_rec_t: record
    kind: op_kind_t;
    page: page_t;
    mask: line_mask_t;
    value: data_t;
    allocate: boolean;
    word: pbuf_word_t;
    entry: entry_t;
    old_entry: entry_t;
    victim: boolean;
    victim_page: page_t;
  end;

  read_stage_t: record
    valid: boolean;
    tracker: tracker_t;
    frame_hit: boolean;
    pbuf_word: pbuf_word_t;
    map_hit: boolean;
    map_entry: entry_t;
  end;

  tracker_state_t: enum { TRACK_IDLE, TRACK_PIPE, TRACK_MSHR, TRACK_FETCH };

  tracker_rec_t: record
    state: tracker_state_t;
    page: page_t;
    expect: line_data_t;
    copy: pbuf_word_t;
    slab: slab_t;
    epoch: epoch_t;
  end;

  write_state_t: enum { WRITE_IDLE, WRITE_WAIT };

  write_rec_t: record
    state: write_state_t;
    page: page_t;
    mask: line_mask_t;
    value: data_t;
  end;

  evict_state_t: enum {
    EVICT_IDLE, EVICT_FILL, EVICT_STREAM, EVICT_STORE, EVICT_COMMIT, EVICT_BUSY
  };

  evict_rec_t: record
    state: evict_state_t;
    page: page_t;
    source: entry_t;
    epoch: epoch_t;
    streamed: boolean;
    data: line_data_t;
    entry: entry_t;
  end;

  mshr_state_t: enum {
    MSHR_IDLE, MSHR_WAIT_ISSUE, MSHR_READY, MSHR_INSTALLING
  };

  mshr_rec_t: record
    state: mshr_state_t;
    entry: entry_t;
  end;

  wbb_rec_t: record
    valid: boolean;
    pending: boolean;
    page: page_t;
    entry: entry_t;
  end;

  free_rec_t: record
    valid: boolean;
    slab: slab_t;
    epoch: epoch_t;
  end;

var
  writes: 0..MAX_WRITES;
  host_reads: 0..MAX_READS;
  track_byte: byte_t;
  ghost: array [page_t] of line_data_t;

  -- page buffer: one frame of one line
  frame_used: boolean;
  frame_page: page_t;
  frame_dirty: boolean;
  frame_redirty: boolean;
  pbuf_ram: pbuf_word_t;

  -- map cache: one way, tags in registers, entry in RAM
  tag_valid: boolean;
  tag_page: page_t;
  tag_dirty: boolean;
  map_ram: entry_t;
  wbb: wbb_rec_t;
  mshr: array [page_t] of mshr_rec_t;
  map_dram: array [page_t] of entry_t;

  slabs: array [slab_t] of slab_rec_t;
  epoch_now: epoch_t;
  epoch_readers: array [epoch_t] of count_t;
  free_wait: free_rec_t;

  -- pipeline stages and the op that wrote last cycle
  read_b: read_stage_t;
  op_b: op_rec_t;
  op_c: op_rec_t;
  op_last: op_rec_t;

  trackers: array [tracker_t] of tracker_rec_t;
  write: write_rec_t;
  evict: evict_rec_t;

-- helpers

function next_epoch(e: epoch_t): epoch_t;
begin
  if e = EPOCHS-1 then return 0; else return e+1; endif;
end;


function install_ready(): boolean;
begin
  return exists p: page_t do mshr[p].state = MSHR_READY end;
end;

function readers_in(e: epoch_t): count_t;
var n: count_t;
begin
  n := 0;
  for t: tracker_t do
    if trackers[t].state = TRACK_FETCH & trackers[t].epoch = e then n := n + 1; endif;
  endfor;
  if evict.state = EVICT_FILL & evict.epoch = e then n := n + 1; endif;
  if evict.state = EVICT_BUSY & !isundefined(evict.epoch) then
    if evict.epoch = e then n := n + 1; endif;
  endif;
  return n;
end;

function line_whole(w: pbuf_word_t): boolean;
begin
  return forall b: byte_t do w.valid[b] end;
end;

-- only the tracked byte carries the write value
function byte_value(v: data_t; b: byte_t): data_t;
begin
  if b = track_byte then return v; else return 1; endif;
end;

function writes_pbuf(o: op_rec_t): boolean;
begin
  return o.kind = OP_WRITE | o.kind = OP_FILL;
end;

function writes_map(o: op_rec_t): boolean;
begin
  return o.kind = OP_COMMIT | o.kind = OP_INSTALL;
end;

-- RAM word as seen at stage B: the word read at stage A, then the op that
-- wrote in the previous cycle, then the op writing in this cycle.
function pbuf_view(w: pbuf_word_t; last: op_rec_t; c: op_rec_t): pbuf_word_t;
var v: pbuf_word_t;
begin
  v := w;
  if PBUF_FORWARD then
    if writes_pbuf(last) then v := last.word; endif;
    if writes_pbuf(c) then v := c.word; endif;
  endif;
  return v;
end;

function map_view(e: entry_t; last: op_rec_t; c: op_rec_t): entry_t;
var v: entry_t;
begin
  v := e;
  if MAP_FORWARD then
    if writes_map(last) then v := last.entry; endif;
    if writes_map(c) then v := c.entry; endif;
  endif;
  return v;
end;

-- the entry a new lookup of the page would find once the pipeline drains
function current_entry(p: page_t): entry_t;
begin
  if op_b.kind = OP_INSTALL & op_b.page = p then return op_b.entry; endif;
  if op_c.kind = OP_INSTALL & op_c.page = p then return op_c.entry; endif;
  if tag_valid & tag_page = p then return map_ram; endif;
  if wbb.valid & wbb.page = p then
    if wbb.pending then return map_view(op_b.old_entry, op_last, op_c); endif;
    return wbb.entry;
  endif;
  return map_dram[p];
end;

function current_mode(p: page_t): mode_t;
var e: entry_t;
begin
  e := current_entry(p);
  return e.mode;
end;

function current_slab(p: page_t): slab_t;
var e: entry_t;
begin
  e := current_entry(p);
  return e.slab;
end;

function unresolved(p: page_t): boolean;
begin
  return exists t: tracker_t do
    (trackers[t].state = TRACK_PIPE | trackers[t].state = TRACK_MSHR)
    & trackers[t].page = p
  end;
end;

function page_in_flight(p: page_t): boolean;
begin
  return (op_b.kind != OP_NONE & op_b.page = p)
       | (op_c.kind != OP_NONE & op_c.page = p)
       | (read_b.valid & trackers[read_b.tracker].page = p);
end;

function slab_free_exists(): boolean;
begin
  return exists s: slab_t do slabs[s].state = SLAB_FREE end;
end;

procedure clear_op(var o: op_rec_t);
begin
  undefine o;
  o.kind := OP_NONE;
end;

-- keep only what the forwarding paths read
function forward_copy(o: op_rec_t): op_rec_t;
var k: op_rec_t;
begin
  clear_op(k);
  if writes_pbuf(o) then
    k.kind := o.kind;
    k.word := o.word;
  elsif writes_map(o) then
    k.kind := o.kind;
    k.entry := o.entry;
  endif;
  return k;
end;

procedure clear_tracker(t: tracker_t);
begin
  undefine trackers[t];
  trackers[t].state := TRACK_IDLE;
end;

procedure check_read(t: tracker_t; data: line_data_t);
begin
  for b: byte_t do
    assert data[b] = trackers[t].expect[b] "read returned data other than the latest write";
  endfor;
end;

procedure resolve(t: tracker_t; e: entry_t; epoch: epoch_t);
var data: line_data_t;
begin
  if e.mode = MODE_ZERO then
    for b: byte_t do
      if trackers[t].copy.valid[b] then data[b] := trackers[t].copy.data[b];
      else data[b] := 0; endif;
    endfor;
    check_read(t, data);
    clear_tracker(t);
  else
    assert epoch_readers[epoch] < TRACKERS+1 "epoch reader count overflow";
    epoch_readers[epoch] := epoch_readers[epoch] + 1;
    trackers[t].epoch := epoch;
    trackers[t].slab := e.slab;
    trackers[t].state := TRACK_FETCH;
  endif;
end;

procedure retire(old: entry_t);
begin
  if old.mode != MODE_ZERO then
    assert slabs[old.slab].state = SLAB_USED "retired slab is not in use";
    assert !free_wait.valid "deferred free queue overflow";
    slabs[old.slab].state := SLAB_RETIRED;
    free_wait.valid := true;
    free_wait.slab := old.slab;
    free_wait.epoch := epoch_now;
    epoch_now := next_epoch(epoch_now);
    assert epoch_readers[epoch_now] = 0 "epoch reused while it has readers";
  endif;
end;

-- start

startstate "start"
begin
  writes := 0;
  host_reads := 0;
  track_byte := 0;
  for p: page_t do
    for b: byte_t do ghost[p][b] := 0; endfor;
    undefine map_dram[p];
    map_dram[p].mode := MODE_ZERO;
    undefine mshr[p];
    mshr[p].state := MSHR_IDLE;
  endfor;

  frame_used := false;
  undefine frame_page;
  frame_dirty := false;
  frame_redirty := false;
  undefine pbuf_ram;

  tag_valid := false;
  undefine tag_page;
  tag_dirty := false;
  undefine map_ram;
  undefine wbb;
  wbb.valid := false;

  for s: slab_t do
    undefine slabs[s];
    slabs[s].state := SLAB_FREE;
  endfor;
  epoch_now := 0;
  for e: epoch_t do epoch_readers[e] := 0; endfor;
  undefine free_wait;
  free_wait.valid := false;

  undefine read_b;
  read_b.valid := false;
  clear_op(op_b);
  clear_op(op_c);
  clear_op(op_last);
  for t: tracker_t do clear_tracker(t); endfor;
  undefine write;
  write.state := WRITE_IDLE;
  undefine evict;
  evict.state := EVICT_IDLE;
end;


-- one clock

-- A host read and one op can enter stage A in the same cycle. The read is
-- ordered first, so a commit accepted with it must count it as earlier.
ruleset rp: 0..PAGES; kind: op_kind_t do
  rule "cycle"
    (rp = PAGES
     | (host_reads < MAX_READS & exists t: tracker_t do trackers[t].state = TRACK_IDLE end))
    & (kind = OP_NONE
       | (kind = OP_WRITE & write.state = WRITE_WAIT
          & (!frame_used | frame_page = write.page))
       | (kind = OP_FILL & evict.state = EVICT_FILL)
       | (kind = OP_COMMIT & evict.state = EVICT_COMMIT
          & tag_valid & tag_page = evict.page
          & !unresolved(evict.page) & rp != evict.page
          & !(free_wait.valid & current_mode(evict.page) != MODE_ZERO))
       | (kind = OP_INSTALL & install_ready() & !(tag_valid & tag_dirty & wbb.valid))
       | (kind = OP_DROP & frame_used & !frame_dirty & evict.state = EVICT_IDLE
          & !page_in_flight(frame_page)))
  ==>
  var t: tracker_t;
      p: page_t;
      w: pbuf_word_t;
      rt: tracker_t;
      old_b: op_rec_t;
      old_c: op_rec_t;
      old_last: op_rec_t;
      old_read: read_stage_t;
      new_read: read_stage_t;
      new_b: op_rec_t;
      new_c: op_rec_t;
      epoch_old: epoch_t;
  begin
    old_b := op_b;
    old_c := op_c;
    old_last := op_last;
    old_read := read_b;
    epoch_old := epoch_now;

    -- stage A, read lane: tag lookups and RAM reads see last cycle's state
    undefine new_read;
    new_read.valid := false;
    if rp != PAGES then
      for u: tracker_t do
        if trackers[u].state = TRACK_IDLE then t := u; endif;
      endfor;
      host_reads := host_reads + 1;
      trackers[t].state := TRACK_PIPE;
      trackers[t].page := rp;
      trackers[t].expect := ghost[rp];
      new_read.valid := true;
      new_read.tracker := t;
      new_read.frame_hit := frame_used & frame_page = rp;
      if new_read.frame_hit then new_read.pbuf_word := pbuf_ram; endif;
      new_read.map_hit := tag_valid & tag_page = rp;
      if new_read.map_hit then new_read.map_entry := map_ram; endif;
    endif;

    -- stage A, op lane
    clear_op(new_b);
    if kind = OP_WRITE then
      new_b.kind := OP_WRITE;
      new_b.page := write.page;
      new_b.mask := write.mask;
      new_b.value := write.value;
      new_b.allocate := !frame_used;
      if !frame_used then
        frame_used := true;
        frame_page := write.page;
      else
        new_b.word := pbuf_ram;
      endif;
      for b: byte_t do
        if write.mask[b] then ghost[write.page][b] := byte_value(write.value, b); endif;
      endfor;
      if !REDIRTY_AT_MERGE & evict.state != EVICT_IDLE & evict.page = write.page
         & evict.streamed then
        frame_redirty := true;
      endif;
      undefine write;
      write.state := WRITE_IDLE;
    elsif kind = OP_FILL then
      new_b.kind := OP_FILL;
      new_b.page := evict.page;
      new_b.word := pbuf_ram;
      evict.state := EVICT_BUSY;
    elsif kind = OP_COMMIT then
      new_b.kind := OP_COMMIT;
      new_b.page := evict.page;
      new_b.entry := evict.entry;
      new_b.old_entry := map_ram;
      -- Set the dirty bit at acceptance so that a victim choice in the
      -- next two cycles writes the line back.
      if DIRTY_AT_ACCEPT then tag_dirty := true; endif;
      evict.state := EVICT_BUSY;
    elsif kind = OP_INSTALL then
      for q: page_t do
        if mshr[q].state = MSHR_READY then p := q; endif;
      endfor;
      assert !(tag_valid & tag_page = p) "map line installed twice";
      new_b.kind := OP_INSTALL;
      new_b.page := p;
      new_b.entry := mshr[p].entry;
      new_b.victim := tag_valid & tag_dirty;
      new_b.old_entry := map_ram;
      -- The victim is reserved in the write-back buffer at once, so no
      -- walker read of its stripe can start before the entry arrives.
      if new_b.victim then
        new_b.victim_page := tag_page;
        wbb.valid := true;
        wbb.pending := true;
        wbb.page := tag_page;
      endif;
      tag_valid := true;
      tag_page := p;
      tag_dirty := false;
      mshr[p].state := MSHR_INSTALLING;
    elsif kind = OP_DROP then
      frame_used := false;
      undefine frame_page;
      frame_redirty := false;
    endif;

    -- stage B, op lane: merge against the forwarded word
    new_c := old_b;
    if old_b.kind = OP_WRITE then
      if old_b.allocate then
        for b: byte_t do new_c.word.valid[b] := false; endfor;
        undefine new_c.word.data;
      else
        new_c.word := pbuf_view(old_b.word, old_last, old_c);
      endif;
      for b: byte_t do
        if old_b.mask[b] then
          new_c.word.data[b] := byte_value(old_b.value, b);
          new_c.word.valid[b] := true;
        endif;
      endfor;
    elsif old_b.kind = OP_FILL then
      new_c.word := pbuf_view(old_b.word, old_last, old_c);
      assert slabs[evict.source.slab].state != SLAB_FREE "fill from a freed slab";
      for b: byte_t do
        if !new_c.word.valid[b] then
          new_c.word.data[b] := slabs[evict.source.slab].data[b];
          new_c.word.valid[b] := true;
        endif;
      endfor;
    elsif old_b.kind = OP_COMMIT then
      new_c.old_entry := map_view(old_b.old_entry, old_last, old_c);
    elsif old_b.kind = OP_INSTALL & old_b.victim then
      assert wbb.valid & wbb.pending & wbb.page = old_b.victim_page "victim slot lost";
      wbb.entry := map_view(old_b.old_entry, old_last, old_c);
      wbb.pending := false;
    endif;

    -- stage B, read lane
    if old_read.valid then
      rt := old_read.tracker;
      p := trackers[rt].page;
      if old_read.frame_hit then
        w := pbuf_view(old_read.pbuf_word, old_last, old_c);
      else
        undefine w;
      endif;
      if old_read.frame_hit & line_whole(w) then
        check_read(rt, w.data);
        clear_tracker(rt);
      else
        for b: byte_t do
          if old_read.frame_hit & w.valid[b] then
            trackers[rt].copy.data[b] := w.data[b];
            trackers[rt].copy.valid[b] := true;
          else
            trackers[rt].copy.valid[b] := false;
          endif;
        endfor;
        if old_read.map_hit then
          resolve(rt, map_view(old_read.map_entry, old_last, old_c), epoch_old);
        elsif mshr[p].state != MSHR_IDLE then
          trackers[rt].state := TRACK_MSHR;
        elsif wbb.valid & wbb.page = p then
          assert !wbb.pending "lookup of a victim still in flight";
          resolve(rt, wbb.entry, epoch_old);
        else
          trackers[rt].state := TRACK_MSHR;
          mshr[p].state := MSHR_WAIT_ISSUE;
        endif;
      endif;
    endif;

    -- stage C: RAM writes and state updates
    if writes_pbuf(old_c) then
      assert frame_used & frame_page = old_c.page "pbuf write to a frame of another page";
      pbuf_ram := old_c.word;
      if old_c.kind = OP_WRITE then
        frame_dirty := true;
        if REDIRTY_AT_MERGE & evict.state != EVICT_IDLE & evict.page = old_c.page
           & evict.streamed then
          frame_redirty := true;
        endif;
      else
        assert epoch_readers[evict.epoch] > 0 "fill released twice";
        epoch_readers[evict.epoch] := epoch_readers[evict.epoch] - 1;
        undefine evict.epoch;
        undefine evict.source;
        evict.state := EVICT_STREAM;
      endif;
    endif;
    if old_c.kind = OP_COMMIT then
      map_ram := old_c.entry;
      if !DIRTY_AT_ACCEPT & tag_valid & tag_page = old_c.page then tag_dirty := true; endif;
      if old_c.entry.mode != MODE_ZERO then
        assert slabs[old_c.entry.slab].state = SLAB_WRITING "commit of a slab not granted";
        slabs[old_c.entry.slab].state := SLAB_USED;
      endif;
      retire(old_c.old_entry);
      assert frame_used & frame_page = old_c.page "commit for a frame of another page";
      frame_dirty := frame_redirty;
      frame_redirty := false;
      undefine evict;
      evict.state := EVICT_IDLE;
    endif;
    if old_c.kind = OP_INSTALL then
      map_ram := old_c.entry;
      for u: tracker_t do
        if trackers[u].state = TRACK_MSHR & trackers[u].page = old_c.page then
          resolve(u, old_c.entry, epoch_old);
        endif;
      endfor;
      undefine mshr[old_c.page];
      mshr[old_c.page].state := MSHR_IDLE;
    endif;

    op_last := forward_copy(old_c);
    op_c := new_c;
    op_b := new_b;
    read_b := new_read;
  end;
end;

-- host writes wait outside until their frame is reserved

ruleset p: page_t; m: 1..3 do
  rule "write arrive"
    write.state = WRITE_IDLE & writes < MAX_WRITES
  ==>
  begin
    writes := writes + 1;
    write.state := WRITE_WAIT;
    write.page := p;
    for b: byte_t do
      write.mask[b] := ((m >> b) & 1) = 1;
    endfor;
    -- flip between 1 and 2 so the new value differs from the old one
    if ghost[p][track_byte] = 1 then write.value := 2; else write.value := 1; endif;
  end;
end;

-- read data from the slab

ruleset t: tracker_t do
  rule "read data"
    trackers[t].state = TRACK_FETCH
  ==>
  var s: slab_t;
      data: line_data_t;
  begin
    s := trackers[t].slab;
    assert slabs[s].state != SLAB_FREE "read of a freed slab";
    assert slabs[s].owner = trackers[t].page "read of a slab owned by another page";
    for b: byte_t do
      if trackers[t].copy.valid[b] then data[b] := trackers[t].copy.data[b];
      else data[b] := slabs[s].data[b]; endif;
    endfor;
    assert epoch_readers[trackers[t].epoch] > 0 "reader released twice";
    epoch_readers[trackers[t].epoch] := epoch_readers[trackers[t].epoch] - 1;
    check_read(t, data);
    clear_tracker(t);
  end;
end;

-- walker and write-back buffer

ruleset p: page_t do
  rule "mshr issue"
    mshr[p].state = MSHR_WAIT_ISSUE & !(wbb.valid & wbb.pending & wbb.page = p)
  ==>
  begin
    if wbb.valid & wbb.page = p then
      mshr[p].entry := wbb.entry;
    else
      mshr[p].entry := map_dram[p];
    endif;
    mshr[p].state := MSHR_READY;
  end;

  rule "mshr for commit"
    evict.state = EVICT_COMMIT & evict.page = p & mshr[p].state = MSHR_IDLE
    & !(tag_valid & tag_page = p)
  ==>
  begin
    mshr[p].state := MSHR_WAIT_ISSUE;
  end;
end;

rule "write-back accepted"
  wbb.valid & !wbb.pending
==>
begin
  map_dram[wbb.page] := wbb.entry;
  undefine wbb;
  wbb.valid := false;
end;

rule "deferred free"
  free_wait.valid & epoch_readers[free_wait.epoch] = 0
==>
var s: slab_t;
begin
  s := free_wait.slab;
  assert slabs[s].state = SLAB_RETIRED "slab freed twice";
  undefine slabs[s];
  slabs[s].state := SLAB_FREE;
  undefine free_wait;
  free_wait.valid := false;
end;

-- eviction outside the pipeline: start, fill request, stream, store

rule "evict start"
  evict.state = EVICT_IDLE & frame_used & frame_dirty
==>
var e: entry_t;
begin
  undefine evict;
  evict.page := frame_page;
  evict.streamed := false;
  frame_redirty := false;
  e := current_entry(frame_page);
  if line_whole(pbuf_ram) | e.mode = MODE_ZERO then
    evict.state := EVICT_STREAM;
  else
    evict.source := e;
    assert epoch_readers[epoch_now] < TRACKERS+1 "epoch reader count overflow";
    epoch_readers[epoch_now] := epoch_readers[epoch_now] + 1;
    evict.epoch := epoch_now;
    evict.state := EVICT_FILL;
  endif;
end;

-- The stream port reads the RAM directly, so a write still in stage B or C
-- is caught by the re-dirty check at its stage C.
rule "evict stream"
  evict.state = EVICT_STREAM & !evict.streamed
==>
begin
  assert frame_used & frame_page = evict.page "stream from a frame of another page";
  for b: byte_t do
    if pbuf_ram.valid[b] then
      evict.data[b] := pbuf_ram.data[b];
    else
      evict.data[b] := 0;
    endif;
  endfor;
  evict.streamed := true;
end;

ruleset s: slab_t do
  rule "evict store"
    evict.state = EVICT_STREAM & evict.streamed & slabs[s].state = SLAB_FREE
    & !(forall b: byte_t do evict.data[b] = 0 end)
  ==>
  begin
    undefine slabs[s];
    slabs[s].state := SLAB_WRITING;
    slabs[s].owner := evict.page;
    slabs[s].data := evict.data;
    undefine evict.entry;
    evict.entry.mode := MODE_COMP;
    evict.entry.slab := s;
    evict.state := EVICT_COMMIT;
  end;
end;

rule "evict store zero"
  evict.state = EVICT_STREAM & evict.streamed
  & forall b: byte_t do evict.data[b] = 0 end
==>
begin
  undefine evict.entry;
  evict.entry.mode := MODE_ZERO;
  evict.state := EVICT_COMMIT;
end;

rule "evict withdraw"
  evict.state = EVICT_STREAM & evict.streamed & !slab_free_exists()
==>
begin
  undefine evict;
  evict.state := EVICT_IDLE;
end;

-- properties

invariant "no slab is free while an entry names it"
  forall p: page_t do
    current_mode(p) != MODE_ZERO
    -> (slabs[current_slab(p)].state = SLAB_USED | slabs[current_slab(p)].state = SLAB_WRITING)
  end;

invariant "epoch counts match registered readers"
  forall e: epoch_t do epoch_readers[e] = readers_in(e) end;

invariant "frame bytes match the page"
  (frame_used & !page_in_flight(frame_page)) ->
    forall b: byte_t do pbuf_ram.valid[b] -> pbuf_ram.data[b] = ghost[frame_page][b] end;

liveness "every request completes"
  (forall t: tracker_t do trackers[t].state = TRACK_IDLE end)
  & write.state = WRITE_IDLE & evict.state = EVICT_IDLE
  & !read_b.valid & op_b.kind = OP_NONE & op_c.kind = OP_NONE
  & (forall p: page_t do mshr[p].state = MSHR_IDLE end);
