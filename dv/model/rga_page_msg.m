-- Riga-IMC page lifecycle, message level

const
  PAGES: 2;
  LINES: 2;
  BYTES: 2;
  FRAMES: 1;
  SLABS: 2;
  READERS: 1;
  EPOCHS: 2;
  MAX_BREAKS: 1;
  MAX_ZEROS: 1;
  MAX_WRITES: 3;
  MAX_READS: 2;

  -- design choice that a mutant flips
  HOLD_FAILED_READER: true;

type
  page_t: 0..PAGES-1;
  line_t: 0..LINES-1;
  byte_t: 0..BYTES-1;
  frame_t: 0..FRAMES-1;
  slab_t: 0..SLABS-1;
  read_t: 0..READERS-1;
  epoch_t: 0..EPOCHS-1;
  count_t: 0..READERS+2;
  data_t: 0..2;

  line_data_t: array [byte_t] of data_t;
  line_mask_t: array [byte_t] of boolean;

  mode_t: enum { MODE_ZERO, MODE_COMP, MODE_RAW };

  -- poison means page poisoned for MODE_COMP and mask present for MODE_RAW
  entry_t: record
    mode: mode_t;
    slab: slab_t;
    poison: boolean;
  end;

  frame_rec_t: record
    used: boolean;
    page: page_t;
    dirty: boolean;
    redirty: boolean;
    data: array [line_t] of line_data_t;
    valid: array [line_t] of line_mask_t;
    poison: array [line_t] of boolean;
  end;

  slab_state_t: enum { SLAB_FREE, SLAB_WRITING, SLAB_USED, SLAB_RETIRED };

  slab_rec_t: record
    state: slab_state_t;
    owner: page_t;
    data: array [line_t] of line_data_t;
    line_poison: array [line_t] of boolean;
    broken: boolean;
  end;

  cache_rec_t: record
    valid: boolean;
    page: page_t;
    dirty: boolean;
    entry: entry_t;
  end;

  wbb_rec_t: record
    valid: boolean;
    page: page_t;
    entry: entry_t;
  end;

  read_state_t: enum { READ_IDLE, READ_LOOKUP, READ_FETCH, READ_POISON };

  read_rec_t: record
    state: read_state_t;
    page: page_t;
    line: line_t;
    expect: line_data_t;
    may_fail: boolean;
    copy: line_data_t;
    copy_valid: line_mask_t;
    entry: entry_t;
    epoch: epoch_t;
  end;

  write_state_t: enum { WRITE_IDLE, WRITE_WAIT_FRAME };

  write_rec_t: record
    state: write_state_t;
    page: page_t;
    line: line_t;
    mask: line_mask_t;
    value: data_t;
  end;

  evict_state_t: enum {
    EVICT_IDLE, EVICT_LOOKUP, EVICT_FILL, EVICT_STREAM, EVICT_ALLOC,
    EVICT_COMMIT_MAP, EVICT_COMMIT_FRAME
  };

  evict_rec_t: record
    state: evict_state_t;
    frame: frame_t;
    page: page_t;
    source: entry_t;
    source_zero: boolean;
    epoch: epoch_t;
    line: line_t;
    data: array [line_t] of line_data_t;
    poison: array [line_t] of boolean;
    mode: mode_t;
    slab: slab_t;
  end;

  zero_state_t: enum { ZERO_IDLE, ZERO_WAIT };

  zero_rec_t: record
    state: zero_state_t;
    page: page_t;
    last: page_t;
  end;

  poison_rec_t: record
    valid: boolean;
    page: page_t;
    slab: slab_t;
    epoch: epoch_t;
  end;

  free_rec_t: record
    valid: boolean;
    slab: slab_t;
    epoch: epoch_t;
  end;

var
  -- reference: page contents in page order
  ghost: array [page_t] of array [line_t] of line_data_t;
  ghost_may_fail: array [page_t] of array [line_t] of boolean;
  track_page: page_t;
  track_line: line_t;
  track_byte: byte_t;
  breaks: 0..MAX_BREAKS;
  zeros: 0..MAX_ZEROS;
  writes: 0..MAX_WRITES;
  host_reads: 0..MAX_READS;

  frames: array [frame_t] of frame_rec_t;
  slabs: array [slab_t] of slab_rec_t;
  map_dram: array [page_t] of entry_t;
  cache: cache_rec_t;
  wbb: wbb_rec_t;
  ghost_entry: array [page_t] of entry_t;

  reads: array [read_t] of read_rec_t;
  write: write_rec_t;
  evict: evict_rec_t;
  zero: zero_rec_t;
  poison_req: poison_rec_t;

  epoch_now: epoch_t;
  epoch_readers: array [epoch_t] of count_t;
  free_wait: free_rec_t;

-- helpers

function flipped_value(): data_t;
begin
  if ghost[track_page][track_line][track_byte] = 1 then return 2; else return 1; endif;
end;

function next_epoch(e: epoch_t): epoch_t;
begin
  if e = EPOCHS-1 then return 0; else return e+1; endif;
end;

function current_entry(p: page_t): entry_t;
begin
  if cache.valid & cache.page = p then return cache.entry; endif;
  if wbb.valid & wbb.page = p then return wbb.entry; endif;
  return map_dram[p];
end;

function entry_mode(p: page_t): mode_t;
var e: entry_t;
begin
  e := current_entry(p);
  return e.mode;
end;

function entry_slab(p: page_t): slab_t;
var e: entry_t;
begin
  e := current_entry(p);
  return e.slab;
end;

function entry_poison(p: page_t): boolean;
var e: entry_t;
begin
  e := current_entry(p);
  return e.poison;
end;

function cached(p: page_t): boolean;
begin
  return cache.valid & cache.page = p;
end;

function frame_of(p: page_t): frame_t;
begin
  for f: frame_t do
    if frames[f].used & frames[f].page = p then return f; endif;
  endfor;
  error "frame_of: page has no frame";
end;

function has_frame(p: page_t): boolean;
begin
  return exists f: frame_t do frames[f].used & frames[f].page = p end;
end;

function has_free_frame(): boolean;
begin
  return exists f: frame_t do !frames[f].used end;
end;

function line_whole(f: frame_t; l: line_t): boolean;
begin
  return forall b: byte_t do frames[f].valid[l][b] end;
end;

function frame_full(f: frame_t): boolean;
begin
  return forall l: line_t do line_whole(f, l) end;
end;

function evicting(p: page_t): boolean;
begin
  return evict.state != EVICT_IDLE & evict.page = p;
end;

function zero_waiting(p: page_t): boolean;
begin
  return zero.state = ZERO_WAIT & zero.page = p;
end;

function unresolved_reads(p: page_t): boolean;
begin
  return exists r: read_t do reads[r].state = READ_LOOKUP & reads[r].page = p end;
end;

function needs_line(p: page_t): boolean;
begin
  return unresolved_reads(p)
       | (evict.state = EVICT_LOOKUP & evict.page = p)
       | (evict.state = EVICT_COMMIT_MAP & evict.page = p)
       | zero_waiting(p)
       | (poison_req.valid & poison_req.page = p);
end;

function raw_match(p: page_t; s: slab_t): boolean;
begin
  return cache.entry.mode = MODE_RAW & cache.entry.slab = s;
end;

function slab_free_exists(): boolean;
begin
  return exists s: slab_t do slabs[s].state = SLAB_FREE end;
end;

function readers_in(e: epoch_t): count_t;
var n: count_t;
begin
  n := 0;
  for r: read_t do
    if reads[r].state = READ_FETCH & reads[r].epoch = e then n := n + 1; endif;
    if HOLD_FAILED_READER & reads[r].state = READ_POISON & reads[r].epoch = e then
      n := n + 1;
    endif;
  endfor;
  if HOLD_FAILED_READER & poison_req.valid & poison_req.epoch = e then n := n + 1; endif;
  if evict.state = EVICT_FILL & evict.epoch = e then n := n + 1; endif;
  return n;
end;

procedure clear_frame(f: frame_t);
begin
  frames[f].used := false;
  undefine frames[f].page;
  frames[f].dirty := false;
  frames[f].redirty := false;
  undefine frames[f].data;
  for l: line_t do
    for b: byte_t do frames[f].valid[l][b] := false; endfor;
    frames[f].poison[l] := false;
  endfor;
end;

procedure clear_read(r: read_t);
begin
  undefine reads[r];
  reads[r].state := READ_IDLE;
end;

procedure clear_evict();
begin
  undefine evict;
  evict.state := EVICT_IDLE;
end;

procedure register_reader(var e: epoch_t);
begin
  assert epoch_readers[epoch_now] < READERS+2 "epoch reader count overflow";
  epoch_readers[epoch_now] := epoch_readers[epoch_now] + 1;
  e := epoch_now;
end;

procedure release_reader(e: epoch_t);
begin
  assert epoch_readers[e] > 0 "reader released twice";
  epoch_readers[e] := epoch_readers[e] - 1;
end;

-- The old slab goes to deferred free tagged with the current epoch, and
-- readers that resolve afterwards count in the next epoch.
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

procedure set_cached_entry(p: page_t; e: entry_t);
begin
  assert cached(p) "map update without the line";
  cache.entry := e;
  cache.dirty := true;
  ghost_entry[p] := e;
end;

procedure check_read(r: read_t; data: line_data_t);
begin
  for b: byte_t do
    assert data[b] = reads[r].expect[b] "read returned data other than the latest write";
  endfor;
end;

-- start

-- Only byte 0 of line 0 of page 0 carries changing values. Every other
-- written byte is 1, so any written page still needs a slab. Pages and bytes
-- are symmetric, so a data fault still shows on the tracked byte while the
-- state space stays small. Each write of the tracked byte flips it between
-- 1 and 2, so it always differs from the value it replaces.
startstate "start"
begin
  track_page := 0;
  track_line := 0;
  track_byte := 0;
  for p: page_t do
    for l: line_t do
      for b: byte_t do ghost[p][l][b] := 0; endfor;
      ghost_may_fail[p][l] := false;
    endfor;
    undefine map_dram[p];
    map_dram[p].mode := MODE_ZERO;
  endfor;
  breaks := 0;
  zeros := 0;
  writes := 0;
  host_reads := 0;

  for f: frame_t do
    undefine frames[f];
    clear_frame(f);
  endfor;

  for s: slab_t do
    undefine slabs[s];
    slabs[s].state := SLAB_FREE;
    slabs[s].broken := false;
  endfor;

  undefine cache;
  cache.valid := false;
  undefine wbb;
  wbb.valid := false;
  for p: page_t do
    undefine ghost_entry[p];
    ghost_entry[p].mode := MODE_ZERO;
  endfor;

  for r: read_t do clear_read(r); endfor;
  undefine write;
  write.state := WRITE_IDLE;
  clear_evict();
  undefine zero;
  zero.state := ZERO_IDLE;
  undefine poison_req;
  poison_req.valid := false;

  epoch_now := 0;
  for e: epoch_t do epoch_readers[e] := 0; endfor;
  undefine free_wait;
  free_wait.valid := false;
end;

-- host reads

ruleset r: read_t; p: page_t; l: line_t do
  rule "read accept"
    reads[r].state = READ_IDLE & host_reads < MAX_READS & !zero_waiting(p)
  ==>
  var f: frame_t;
  begin
    host_reads := host_reads + 1;
    reads[r].page := p;
    reads[r].line := l;
    reads[r].expect := ghost[p][l];
    reads[r].may_fail := ghost_may_fail[p][l];
    if has_frame(p) & line_whole(frame_of(p), l) then
      f := frame_of(p);
      assert !frames[f].poison[l] "whole line still marked poisoned";
      check_read(r, frames[f].data[l]);
      clear_read(r);
    else
      for b: byte_t do
        reads[r].copy_valid[b] := false;
      endfor;
      if has_frame(p) then
        f := frame_of(p);
        for b: byte_t do
          if frames[f].valid[l][b] then
            reads[r].copy[b] := frames[f].data[l][b];
            reads[r].copy_valid[b] := true;
          endif;
        endfor;
      endif;
      reads[r].state := READ_LOOKUP;
    endif;
  end;
end;

ruleset r: read_t do
  rule "read resolve"
    reads[r].state = READ_LOOKUP & cached(reads[r].page)
  ==>
  var data: line_data_t;
  begin
    reads[r].entry := cache.entry;
    if cache.entry.mode = MODE_ZERO then
      for b: byte_t do
        if reads[r].copy_valid[b] then data[b] := reads[r].copy[b];
        else data[b] := 0; endif;
      endfor;
      check_read(r, data);
      clear_read(r);
    else
      register_reader(reads[r].epoch);
      reads[r].state := READ_FETCH;
    endif;
  end;

  rule "read data"
    reads[r].state = READ_FETCH
  ==>
  var data: line_data_t;
      s: slab_t;
      failed: boolean;
  begin
    s := reads[r].entry.slab;
    assert slabs[s].state != SLAB_FREE "read of a freed slab";
    assert slabs[s].owner = reads[r].page "read of a slab owned by another page";
    failed := slabs[s].broken
            | (reads[r].entry.mode = MODE_COMP & reads[r].entry.poison)
            | (reads[r].entry.mode = MODE_RAW & slabs[s].line_poison[reads[r].line]);
    -- A read whose slab failed stays a reader of it until its poison request
    -- is applied, so the slab cannot be freed and handed back to the same
    -- page before the location is compared.
    if !(HOLD_FAILED_READER & failed & slabs[s].broken) then
      release_reader(reads[r].epoch);
    endif;
    if failed then
      assert reads[r].may_fail | slabs[s].broken "SLVERR on a line that was not lost";
      if slabs[s].broken then
        reads[r].state := READ_POISON;
      else
        clear_read(r);
      endif;
    else
      for b: byte_t do
        if reads[r].copy_valid[b] then data[b] := reads[r].copy[b];
        else data[b] := slabs[s].data[reads[r].line][b]; endif;
      endfor;
      check_read(r, data);
      clear_read(r);
    endif;
  end;

  rule "read post poison"
    reads[r].state = READ_POISON & !poison_req.valid
  ==>
  begin
    poison_req.valid := true;
    poison_req.page := reads[r].page;
    poison_req.slab := reads[r].entry.slab;
    poison_req.epoch := reads[r].epoch;
    clear_read(r);
  end;
end;

-- host writes

ruleset p: page_t; l: line_t; m: 1..3 do
  rule "write arrive"
    write.state = WRITE_IDLE & writes < MAX_WRITES
    & (l = 0 | m = 3)
  ==>
  begin
    write.state := WRITE_WAIT_FRAME;
    writes := writes + 1;
    write.page := p;
    write.line := l;
    for b: byte_t do write.mask[b] := ((m >> b) & 1) = 1; endfor;
    if p = track_page & l = track_line then
      write.value := flipped_value();
    else
      write.value := 1;
    endif;
  end;
end;

-- A write takes its place in page order only once its frame is reserved.
rule "write accept"
  write.state = WRITE_WAIT_FRAME & !zero_waiting(write.page)
  & (has_frame(write.page) | has_free_frame())
==>
var f: frame_t;
    p: page_t;
    l: line_t;
begin
  p := write.page;
  l := write.line;
  if !has_frame(p) then
    for g: frame_t do
      if !frames[g].used then f := g; endif;
    endfor;
    frames[f].used := true;
    frames[f].page := p;
  else
    f := frame_of(p);
  endif;

  for b: byte_t do
    if write.mask[b] then
      if b = track_byte then
        frames[f].data[l][b] := write.value;
        ghost[p][l][b] := write.value;
      else
        frames[f].data[l][b] := 1;
        ghost[p][l][b] := 1;
      endif;
      frames[f].valid[l][b] := true;
    endif;
  endfor;
  if line_whole(f, l) then
    frames[f].poison[l] := false;
    ghost_may_fail[p][l] := false;
  endif;

  frames[f].dirty := true;
  if evicting(p) & evict.frame = f then
    if evict.state = EVICT_STREAM then
      if l < evict.line then frames[f].redirty := true; endif;
    elsif evict.state != EVICT_LOOKUP & evict.state != EVICT_FILL then
      frames[f].redirty := true;
    endif;
  endif;

  undefine write;
  write.state := WRITE_IDLE;
end;

-- page buffer

ruleset f: frame_t do
  rule "frame drop"
    frames[f].used & !frames[f].dirty
    & !(evict.state != EVICT_IDLE & evict.frame = f)
  ==>
  begin
    clear_frame(f);
  end;

  rule "evict start"
    frames[f].used & frames[f].dirty & evict.state = EVICT_IDLE
    & !zero_waiting(frames[f].page)
    & !(poison_req.valid & poison_req.page = frames[f].page)
  ==>
  begin
    evict.state := EVICT_LOOKUP;
    evict.frame := f;
    evict.page := frames[f].page;
    frames[f].redirty := false;
  end;
end;

-- eviction

rule "evict lookup"
  evict.state = EVICT_LOOKUP & cached(evict.page)
==>
begin
  evict.source := cache.entry;
  evict.source_zero := cache.entry.mode = MODE_ZERO;
  if evict.source_zero | frame_full(evict.frame) then
    evict.state := EVICT_STREAM;
  else
    register_reader(evict.epoch);
    evict.state := EVICT_FILL;
  endif;
  if evict.state = EVICT_STREAM then evict.line := 0; endif;
end;

-- Fill bytes go only where the host has not written.
rule "evict fill"
  evict.state = EVICT_FILL
==>
var f: frame_t;
    s: slab_t;
    lost: boolean;
begin
  f := evict.frame;
  s := evict.source.slab;
  assert frames[f].used & frames[f].page = evict.page "fill into a frame of another page";
  assert slabs[s].state != SLAB_FREE "fill from a freed slab";
  for l: line_t do
    lost := slabs[s].broken
          | (evict.source.mode = MODE_COMP & evict.source.poison)
          | (evict.source.mode = MODE_RAW & slabs[s].line_poison[l]);
    if !line_whole(f, l) then
      if lost then
        frames[f].poison[l] := true;
      else
        for b: byte_t do
          if !frames[f].valid[l][b] then
            frames[f].data[l][b] := slabs[s].data[l][b];
            frames[f].valid[l][b] := true;
          endif;
        endfor;
      endif;
    endif;
  endfor;
  release_reader(evict.epoch);
  undefine evict.epoch;
  evict.line := 0;
  evict.state := EVICT_STREAM;
end;

-- Each line streams to the compressor in one piece.
rule "evict stream line"
  evict.state = EVICT_STREAM
==>
var f: frame_t;
    l: line_t;
    all_zero: boolean;
    any_poison: boolean;
begin
  f := evict.frame;
  l := evict.line;
  assert frames[f].used & frames[f].page = evict.page "stream from a frame of another page";
  evict.poison[l] := frames[f].poison[l];
  for b: byte_t do
    if frames[f].valid[l][b] then
      evict.data[l][b] := frames[f].data[l][b];
    elsif evict.source_zero then
      evict.data[l][b] := 0;
    else
      assert frames[f].poison[l] "unfilled byte in an evicted line";
      undefine evict.data[l][b];
    endif;
  endfor;
  if l = LINES-1 then
    any_poison := exists k: line_t do evict.poison[k] end;
    all_zero := !any_poison
              & forall k: line_t do forall b: byte_t do evict.data[k][b] = 0 end end;
    if any_poison then evict.mode := MODE_RAW;
    elsif all_zero then evict.mode := MODE_ZERO;
    else evict.mode := MODE_COMP; endif;
    undefine evict.line;
    if evict.mode = MODE_ZERO then
      evict.state := EVICT_COMMIT_MAP;
    else
      evict.state := EVICT_ALLOC;
    endif;
  else
    evict.line := l + 1;
  endif;
end;

ruleset s: slab_t do
  rule "evict slab grant"
    evict.state = EVICT_ALLOC & slabs[s].state = SLAB_FREE
  ==>
  begin
    undefine slabs[s];
    slabs[s].state := SLAB_WRITING;
    slabs[s].owner := evict.page;
    slabs[s].broken := false;
    slabs[s].data := evict.data;
    slabs[s].line_poison := evict.poison;
    evict.slab := s;
    evict.state := EVICT_COMMIT_MAP;
  end;
end;

-- No slab of the class: give the frame back dirty and try again later.
rule "evict withdraw"
  evict.state = EVICT_ALLOC & !slab_free_exists()
==>
begin
  assert frames[evict.frame].dirty "withdrawn eviction of a clean frame";
  frames[evict.frame].redirty := false;
  clear_evict();
end;

-- The commit waits for every earlier read of the page to resolve.
rule "evict commit map"
  evict.state = EVICT_COMMIT_MAP & cached(evict.page)
  & !unresolved_reads(evict.page)
  & !(free_wait.valid & entry_mode(evict.page) != MODE_ZERO)
==>
var e: entry_t;
    old: entry_t;
begin
  old := cache.entry;
  undefine e;
  e.mode := evict.mode;
  if evict.mode != MODE_ZERO then
    e.slab := evict.slab;
    e.poison := evict.mode = MODE_RAW;
    slabs[evict.slab].state := SLAB_USED;
  endif;
  set_cached_entry(evict.page, e);
  retire(old);
  evict.state := EVICT_COMMIT_FRAME;
end;

rule "evict commit frame"
  evict.state = EVICT_COMMIT_FRAME
==>
var f: frame_t;
begin
  f := evict.frame;
  assert frames[f].used & frames[f].page = evict.page "commit for a frame of another page";
  frames[f].dirty := frames[f].redirty;
  frames[f].redirty := false;
  clear_evict();
end;

-- map cache, write-back buffer and walker

-- The walker read and the install are one step here. A read of a line that
-- sits in the write-back buffer takes it from there, never from DRAM.
ruleset p: page_t do
  rule "map fetch"
    needs_line(p) & !cached(p) & !(cache.valid & cache.dirty & wbb.valid)
  ==>
  var e: entry_t;
  begin
    if wbb.valid & wbb.page = p then
      e := wbb.entry;
    else
      e := map_dram[p];
    endif;
    if cache.valid & cache.dirty then
      wbb.valid := true;
      wbb.page := cache.page;
      wbb.entry := cache.entry;
    endif;
    cache.valid := true;
    cache.page := p;
    cache.dirty := false;
    cache.entry := e;
  end;
end;

rule "write-back accepted"
  wbb.valid
==>
begin
  map_dram[wbb.page] := wbb.entry;
  undefine wbb;
  wbb.valid := false;
end;

-- deferred free

rule "deferred free"
  free_wait.valid & epoch_readers[free_wait.epoch] = 0
==>
var s: slab_t;
begin
  s := free_wait.slab;
  assert slabs[s].state = SLAB_RETIRED "slab freed twice";
  undefine slabs[s];
  slabs[s].state := SLAB_FREE;
  slabs[s].broken := false;
  undefine free_wait;
  free_wait.valid := false;
end;

-- zero-range command, one page step at a time

ruleset first: page_t; last: page_t do
  rule "zero command"
    zero.state = ZERO_IDLE & zeros < MAX_ZEROS & first <= last
  ==>
  begin
    zeros := zeros + 1;
    zero.state := ZERO_WAIT;
    zero.page := first;
    zero.last := last;
  end;
end;

-- The step waits for the page's eviction and for earlier reads to resolve.
rule "zero step"
  zero.state = ZERO_WAIT & !evicting(zero.page) & cached(zero.page)
  & !unresolved_reads(zero.page)
  & !(free_wait.valid & entry_mode(zero.page) != MODE_ZERO)
==>
var p: page_t;
    e: entry_t;
    old: entry_t;
begin
  p := zero.page;
  old := cache.entry;
  undefine e;
  e.mode := MODE_ZERO;
  set_cached_entry(p, e);
  retire(old);
  if has_frame(p) then
    clear_frame(frame_of(p));
  endif;
  for l: line_t do
    for b: byte_t do ghost[p][l][b] := 0; endfor;
    ghost_may_fail[p][l] := false;
  endfor;
  if p = zero.last then
    undefine zero;
    zero.state := ZERO_IDLE;
  else
    zero.page := p + 1;
  endif;
end;

-- poison requests

-- A poison request acts only if the entry still names the failed slab.
rule "poison apply"
  poison_req.valid & !evicting(poison_req.page) & cached(poison_req.page)
  & !unresolved_reads(poison_req.page)
  & (has_frame(poison_req.page) | has_free_frame() | !raw_match(poison_req.page, poison_req.slab))
==>
var p: page_t;
    e: entry_t;
    f: frame_t;
begin
  p := poison_req.page;
  e := cache.entry;
  if HOLD_FAILED_READER then
    release_reader(poison_req.epoch);
  endif;
  if e.mode = MODE_COMP & e.slab = poison_req.slab then
    e.poison := true;
    set_cached_entry(p, e);
  elsif e.mode = MODE_RAW & e.slab = poison_req.slab then
    -- raw page: refill and store again with a line-poison mask
    if has_frame(p) then
      frames[frame_of(p)].dirty := true;
    else
      for g: frame_t do
        if !frames[g].used then f := g; endif;
      endfor;
      frames[f].used := true;
      frames[f].page := p;
      frames[f].dirty := true;
    endif;
  endif;
  undefine poison_req;
  poison_req.valid := false;
end;

-- environment faults

ruleset p: page_t do
  rule "slab breaks"
    breaks < MAX_BREAKS & entry_mode(p) != MODE_ZERO
    & !slabs[entry_slab(p)].broken
  ==>
  begin
    slabs[entry_slab(p)].broken := true;
    for l: line_t do ghost_may_fail[p][l] := true; endfor;
    breaks := breaks + 1;
  end;
end;

-- properties

invariant "no slab is free while an entry names it"
  forall p: page_t do
    entry_mode(p) != MODE_ZERO
    -> slabs[entry_slab(p)].state = SLAB_USED
  end;

invariant "no two pages share a slab"
  forall p: page_t do forall q: page_t do
    (p != q & entry_mode(p) != MODE_ZERO & entry_mode(q) != MODE_ZERO)
    -> entry_slab(p) != entry_slab(q)
  end end;

invariant "no slab is free while a reader holds it"
  forall r: read_t do
    reads[r].state = READ_FETCH -> slabs[reads[r].entry.slab].state != SLAB_FREE
  end
  & (evict.state = EVICT_FILL -> slabs[evict.source.slab].state != SLAB_FREE);

invariant "a granted slab is not free"
  (evict.state = EVICT_COMMIT_MAP & evict.mode != MODE_ZERO)
  -> slabs[evict.slab].state = SLAB_WRITING;

invariant "epoch counts match registered readers"
  forall e: epoch_t do
    epoch_readers[e] = readers_in(e)
  end;

invariant "poison bit only on a failed slab"
  forall p: page_t do
    (entry_mode(p) = MODE_COMP & entry_poison(p))
    -> slabs[entry_slab(p)].broken
  end;

invariant "frame bytes match the page"
  forall f: frame_t do
    frames[f].used -> forall l: line_t do forall b: byte_t do
      frames[f].valid[l][b] -> frames[f].data[l][b] = ghost[frames[f].page][l][b]
    end end
  end;

invariant "a poisoned frame line was lost"
  forall f: frame_t do
    frames[f].used -> forall l: line_t do
      frames[f].poison[l] -> ghost_may_fail[frames[f].page][l]
    end
  end;

invariant "the map finds the latest entry"
  forall p: page_t do
    entry_mode(p) = ghost_entry[p].mode
    & (ghost_entry[p].mode != MODE_ZERO -> entry_slab(p) = ghost_entry[p].slab)
    & (ghost_entry[p].mode != MODE_ZERO -> entry_poison(p) = ghost_entry[p].poison)
  end;

liveness "every request completes"
  (forall r: read_t do reads[r].state = READ_IDLE end)
  & write.state = WRITE_IDLE & evict.state = EVICT_IDLE
  & zero.state = ZERO_IDLE & !poison_req.valid;
