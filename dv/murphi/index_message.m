-- Stord-CDC index engine, message-level model

const
  PROBE_ENTRIES: 2;
  WB_ENTRIES: 2;
  DIGESTS: 4;
  ARRIVALS: 5;
  HOME_BUCKETS: 2;
  SPARE_BUCKETS: 2;
  BUCKET_ENTRIES: 1;
  CHAIN_LIMIT: 2;
  FREE_DEPTH: 1;
  ERROR_BUDGET: 1;

  BUCKETS: HOME_BUCKETS + SPARE_BUCKETS;
  JUNK: DIGESTS;

type
  probe_t: scalarset(PROBE_ENTRIES);
  wb_t: scalarset(WB_ENTRIES);
  digest_t: 0..DIGESTS - 1;
  stored_t: 0..DIGESTS;
  tag_t: 0..ARRIVALS - 1;
  arrivals_t: 0..ARRIVALS;
  bucket_t: 0..BUCKETS - 1;
  slot_t: 0..BUCKET_ENTRIES - 1;
  count_t: 0..BUCKET_ENTRIES;
  depth_t: 1..CHAIN_LIMIT;
  locator_t: 0..ARRIVALS - 1;
  level_t: 0..FREE_DEPTH;
  result_t: enum { NEW, DUPLICATE, READ_ERROR, WRITE_ERROR, CHAIN_ERROR };
  tag_set_t: array[tag_t] of boolean;

  probe_state_t: enum { P_FREE, P_WAIT, P_READ, P_HANDOFF };
  probe_entry_t: record
    state: probe_state_t;
    tag: tag_t;
    digest: digest_t;
    home: bucket_t;
    bucket: bucket_t;
    depth: depth_t;
    spill: boolean;
    slot: slot_t;
    waiter: tag_set_t;
    tail: boolean;
    has_follower: boolean;
    follower: probe_t;
  end;

  wb_state_t: enum { W_FREE, W_INSERT, W_POP, W_SPILL, W_LINK };
  wb_entry_t: record
    state: wb_state_t;
    tag: tag_t;
    digest: digest_t;
    home: bucket_t;
    bucket: bucket_t;
    depth: depth_t;
    slot: slot_t;
    locator: locator_t;
    spare: bucket_t;
    waiter: tag_set_t;
    tail: boolean;
    has_follower: boolean;
    follower: probe_t;
  end;

  write_kind_t: enum { INSERT_WRITE, SPILL_WRITE, LINK_WRITE };
  read_msg_t: record
    valid: boolean;
    bucket: bucket_t;
  end;
  write_msg_t: record
    valid: boolean;
    kind: write_kind_t;
    bucket: bucket_t;
    slot: slot_t;
    digest: digest_t;
    locator: locator_t;
    next: bucket_t;
  end;

  bucket_mem_t: record
    count: count_t;
    digest: array[slot_t] of stored_t;
    locator: array[slot_t] of locator_t;
    linked: boolean;
    next: bucket_t;
  end;
  spare_state_t: enum { S_HOME, S_HELD, S_LISTED, S_TAKEN, S_WRITTEN, S_LINKED, S_LOST };

  tag_entry_t: record
    digest: digest_t;
    posted: boolean;
  end;

var
  probe: array[probe_t] of probe_entry_t;
  wb: array[wb_t] of wb_entry_t;
  ar: array[probe_t] of read_msg_t;
  aw: array[wb_t] of write_msg_t;
  mem: array[bucket_t] of bucket_mem_t;
  spare_state: array[bucket_t] of spare_state_t;
  free_list: array[0..FREE_DEPTH - 1] of bucket_t;
  free_level: level_t;
  locator_next: arrivals_t;
  next_tag: arrivals_t;
  tags: array[tag_t] of tag_entry_t;
  errors: 0..ERROR_BUDGET;

  -- checker state
  owner: array[locator_t] of digest_t;
  arrived: array[digest_t] of boolean;
  chain_failed: array[digest_t] of boolean;
  reported_new: array[digest_t] of boolean;
  committed: array[digest_t] of boolean;
  committed_locator: array[digest_t] of locator_t;

-- helpers

function home_of(d: digest_t): bucket_t;
begin
  if d < DIGESTS - 1 then
    return 0;
  else
    return 1;
  endif;
end;

function is_spare(b: bucket_t): boolean;
begin
  return b >= HOME_BUCKETS;
end;

function has_data(b: bucket_t): boolean;
begin
  return spare_state[b] = S_HOME | spare_state[b] = S_WRITTEN | spare_state[b] = S_LINKED;
end;

function live_with(d: digest_t): boolean;
begin
  return (exists p: probe_t do probe[p].state != P_FREE & probe[p].digest = d endexists)
       | (exists w: wb_t do wb[w].state != W_FREE & wb[w].digest = d endexists);
end;

function reads_of(b: bucket_t): 0..PROBE_ENTRIES;
var n: 0..PROBE_ENTRIES;
begin
  n := 0;
  for p: probe_t do
    if ar[p].valid & ar[p].bucket = b then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function writes_to(b: bucket_t): 0..WB_ENTRIES;
var n: 0..WB_ENTRIES;
begin
  n := 0;
  for w: wb_t do
    if aw[w].valid & aw[w].bucket = b then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Walks at most CHAIN_LIMIT + 1 buckets, so a loop in memory cannot hang the checker.
function chain_length(h: bucket_t): 0..CHAIN_LIMIT + 1;
var b: bucket_t; n: 0..CHAIN_LIMIT + 1;
begin
  b := h;
  n := 1;
  while mem[b].linked & n <= CHAIN_LIMIT do
    b := mem[b].next;
    n := n + 1;
  endwhile;
  return n;
end;

function chain_copies(h: bucket_t; d: digest_t): 0..BUCKETS * BUCKET_ENTRIES;
var b: bucket_t; n: 0..CHAIN_LIMIT + 1; copies: 0..BUCKETS * BUCKET_ENTRIES; walking: boolean;
begin
  b := h;
  n := 1;
  copies := 0;
  walking := true;
  while walking do
    for s: slot_t do
      if s < mem[b].count then
        if mem[b].digest[s] = d then
          copies := copies + 1;
        endif;
      endif;
    endfor;
    if mem[b].linked & n <= CHAIN_LIMIT then
      b := mem[b].next;
      n := n + 1;
    else
      walking := false;
    endif;
  endwhile;
  return copies;
end;

function chain_holds(h: bucket_t; d: digest_t; l: locator_t): boolean;
var b: bucket_t; n: 0..CHAIN_LIMIT + 1; walking: boolean;
begin
  b := h;
  n := 1;
  walking := true;
  while walking do
    for s: slot_t do
      if s < mem[b].count then
        if mem[b].digest[s] = d then
          if mem[b].locator[s] = l then
            return true;
          endif;
        endif;
      endif;
    endfor;
    if mem[b].linked & n <= CHAIN_LIMIT then
      b := mem[b].next;
      n := n + 1;
    else
      walking := false;
    endif;
  endwhile;
  return false;
end;

function linked_from(target: bucket_t): 0..BUCKETS;
var n: 0..BUCKETS;
begin
  n := 0;
  for b: bucket_t do
    if has_data(b) then
      if mem[b].linked & mem[b].next = target then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function predecessors(f: probe_t): 0..PROBE_ENTRIES + WB_ENTRIES;
var n: 0..PROBE_ENTRIES + WB_ENTRIES;
begin
  n := 0;
  for p: probe_t do
    if probe[p].state != P_FREE & probe[p].has_follower then
      if probe[p].follower = f then
        n := n + 1;
      endif;
    endif;
  endfor;
  for w: wb_t do
    if wb[w].state != W_FREE & wb[w].has_follower then
      if wb[w].follower = f then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function quiescent(): boolean;
begin
  return (forall p: probe_t do probe[p].state = P_FREE endforall)
       & (forall w: wb_t do wb[w].state = W_FREE endforall);
end;

function holders(t: tag_t): 0..2 * (PROBE_ENTRIES + WB_ENTRIES);
var n: 0..2 * (PROBE_ENTRIES + WB_ENTRIES);
begin
  n := 0;
  for p: probe_t do
    if probe[p].state != P_FREE then
      if probe[p].tag = t then n := n + 1; endif;
      if probe[p].waiter[t] then n := n + 1; endif;
    endif;
  endfor;
  for w: wb_t do
    if wb[w].state != W_FREE then
      if wb[w].tag = t then n := n + 1; endif;
      if wb[w].waiter[t] then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- results

procedure post(t: tag_t; d: digest_t; r: result_t; l: locator_t);
begin
  assert !tags[t].posted "a tag got two results";
  assert tags[t].digest = d "result posted to a tag of another digest";
  switch r
  case NEW:
    assert !reported_new[d] "digest reported NEW twice";
    assert owner[l] = d "NEW with a locator of another digest";
    reported_new[d] := true;
  case DUPLICATE, WRITE_ERROR:
    assert owner[l] = d "locator belongs to another digest";
  case CHAIN_ERROR:
    chain_failed[d] := true;
  endswitch;
  undefine tags[t];
  tags[t].posted := true;
end;

-- The primary keeps its code, waiters report DUPLICATE in place of NEW.
procedure post_all(t: tag_t; waiter: tag_set_t; d: digest_t; r: result_t; l: locator_t);
begin
  post(t, d, r, l);
  for u: tag_t do
    if waiter[u] then
      if r = NEW then
        post(u, d, DUPLICATE, l);
      else
        post(u, d, r, l);
      endif;
    endif;
  endfor;
end;

-- memory requests

procedure issue_read(p: probe_t; b: bucket_t; home_read: boolean);
begin
  assert writes_to(b) = 0 "bucket read while a write to it is in flight";
  if home_read then
    for q: probe_t do
      if q != p & probe[q].state != P_FREE & probe[q].home = b then
        assert probe[q].tag > probe[p].tag "home read overtakes an older probe";
        assert probe[q].state = P_WAIT "younger probe of the bucket is not waiting";
      endif;
    endfor;
    for w: wb_t do
      if wb[w].state != W_FREE then
        assert wb[w].home != b "home read while a write-back of the bucket is live";
      endif;
    endfor;
  endif;
  assert !ar[p].valid "second read on one ARID";
  ar[p].valid := true;
  ar[p].bucket := b;
  probe[p].state := P_READ;
  probe[p].bucket := b;
end;

procedure issue_write(w: wb_t; k: write_kind_t; b: bucket_t);
begin
  assert reads_of(b) = 0 "write to a bucket while a read of it is in flight";
  assert writes_to(b) = 0 "two writes to one bucket in flight";
  assert !aw[w].valid "second write on one AWID";
  aw[w].valid := true;
  aw[w].kind := k;
  aw[w].bucket := b;
  aw[w].digest := wb[w].digest;
  aw[w].locator := wb[w].locator;
  switch k
  case INSERT_WRITE:
    aw[w].slot := wb[w].slot;
  case SPILL_WRITE:
    aw[w].slot := 0;
  case LINK_WRITE:
    aw[w].next := wb[w].spare;
  endswitch;
end;

-- entry life

procedure free_probe(p: probe_t);
begin
  undefine probe[p];
  probe[p].state := P_FREE;
end;

procedure free_wb(w: wb_t);
begin
  undefine wb[w];
  wb[w].state := W_FREE;
end;

procedure release(f: probe_t);
begin
  assert probe[f].state = P_WAIT "hand-off to an entry that is not waiting";
  issue_read(f, probe[f].home, true);
end;

procedure retire_probe(p: probe_t; r: result_t; l: locator_t);
var f: probe_t; has_f: boolean;
begin
  post_all(probe[p].tag, probe[p].waiter, probe[p].digest, r, l);
  has_f := probe[p].has_follower;
  if has_f then
    f := probe[p].follower;
  endif;
  free_probe(p);
  if has_f then
    release(f);
  endif;
end;

procedure retire_wb(w: wb_t; r: result_t);
var f: probe_t; has_f: boolean;
begin
  post_all(wb[w].tag, wb[w].waiter, wb[w].digest, r, wb[w].locator);
  has_f := wb[w].has_follower;
  if has_f then
    f := wb[w].follower;
  endif;
  free_wb(w);
  if has_f then
    release(f);
  endif;
end;

-- Compare the read bucket, then follow the chain, insert, spill or stop.
procedure lookup(p: probe_t);
var b: bucket_t; d: digest_t;
begin
  b := probe[p].bucket;
  d := probe[p].digest;
  for s: slot_t do
    if s < mem[b].count then
      if mem[b].digest[s] = d then
        retire_probe(p, DUPLICATE, mem[b].locator[s]);
        return;
      endif;
    endif;
  endfor;

  if mem[b].linked then
    if probe[p].depth = CHAIN_LIMIT then
      retire_probe(p, CHAIN_ERROR, 0);
    else
      probe[p].depth := probe[p].depth + 1;
      issue_read(p, mem[b].next, false);
    endif;
    return;
  endif;

  assert chain_copies(probe[p].home, d) = 0 "probe missed a stored digest";
  if mem[b].count < BUCKET_ENTRIES then
    probe[p].state := P_HANDOFF;
    probe[p].spill := false;
    probe[p].slot := mem[b].count;
  elsif probe[p].depth = CHAIN_LIMIT then
    retire_probe(p, CHAIN_ERROR, 0);
  else
    probe[p].state := P_HANDOFF;
    probe[p].spill := true;
  endif;
end;

procedure write_done(w: wb_t; ok: boolean);
begin
  switch wb[w].state
  case W_INSERT:
    if ok then
      committed[wb[w].digest] := true;
      committed_locator[wb[w].digest] := wb[w].locator;
      retire_wb(w, NEW);
    else
      retire_wb(w, WRITE_ERROR);
    endif;
  case W_SPILL:
    if ok then
      spare_state[wb[w].spare] := S_WRITTEN;
      wb[w].state := W_LINK;
      issue_write(w, LINK_WRITE, wb[w].bucket);
    else
      spare_state[wb[w].spare] := S_LOST;
      undefine mem[wb[w].spare];
      retire_wb(w, WRITE_ERROR);
    endif;
  case W_LINK:
    if ok then
      committed[wb[w].digest] := true;
      committed_locator[wb[w].digest] := wb[w].locator;
      retire_wb(w, NEW);
    else
      if spare_state[wb[w].spare] != S_LINKED then
        spare_state[wb[w].spare] := S_LOST;
        undefine mem[wb[w].spare];
      endif;
      retire_wb(w, WRITE_ERROR);
    endif;
  else
    error "write response to an entry that has no write in flight";
  endswitch;
end;

procedure apply_write(w: wb_t);
var b: bucket_t;
begin
  b := aw[w].bucket;
  switch aw[w].kind
  case INSERT_WRITE:
    mem[b].digest[aw[w].slot] := aw[w].digest;
    mem[b].locator[aw[w].slot] := aw[w].locator;
    mem[b].count := aw[w].slot + 1;
  case SPILL_WRITE:
    undefine mem[b];
    mem[b].count := 1;
    mem[b].digest[0] := aw[w].digest;
    mem[b].locator[0] := aw[w].locator;
    mem[b].linked := false;
  case LINK_WRITE:
    assert spare_state[aw[w].next] = S_WRITTEN "link to a bucket that was not written";
    mem[b].linked := true;
    mem[b].next := aw[w].next;
    spare_state[aw[w].next] := S_LINKED;
  endswitch;
end;

procedure take_write(w: wb_t);
begin
  assert wb[w].state != W_FREE "write response for a free entry";
  undefine aw[w];
  aw[w].valid := false;
end;

-- arrivals

ruleset d: digest_t do
  rule "digest merges with an equal one in flight"
    next_tag < ARRIVALS & live_with(d)
  ==>
  var t: tag_t;
  begin
    t := next_tag;
    next_tag := next_tag + 1;
    tags[t].digest := d;
    tags[t].posted := false;
    arrived[d] := true;
    for p: probe_t do
      if probe[p].state != P_FREE & probe[p].digest = d then
        probe[p].waiter[t] := true;
      endif;
    endfor;
    for w: wb_t do
      if wb[w].state != W_FREE & wb[w].digest = d then
        wb[w].waiter[t] := true;
      endif;
    endfor;
  end;

  ruleset p: probe_t do
    rule "digest takes a probe entry"
      next_tag < ARRIVALS & !live_with(d) & probe[p].state = P_FREE
    ==>
    var t: tag_t; h: bucket_t; queued: boolean;
    begin
      t := next_tag;
      next_tag := next_tag + 1;
      tags[t].digest := d;
      tags[t].posted := false;
      arrived[d] := true;
      h := home_of(d);

      probe[p].tag := t;
      probe[p].digest := d;
      probe[p].home := h;
      probe[p].depth := 1;
      probe[p].tail := true;
      probe[p].has_follower := false;
      for u: tag_t do
        probe[p].waiter[u] := false;
      endfor;

      -- join behind the youngest entry of the bucket
      queued := false;
      for q: probe_t do
        if q != p & probe[q].state != P_FREE then
          if probe[q].home = h & probe[q].tail then
            assert !queued "two tails for one bucket";
            probe[q].tail := false;
            probe[q].has_follower := true;
            probe[q].follower := p;
            queued := true;
          endif;
        endif;
      endfor;
      for w: wb_t do
        if wb[w].state != W_FREE then
          if wb[w].home = h & wb[w].tail then
            assert !queued "two tails for one bucket";
            wb[w].tail := false;
            wb[w].has_follower := true;
            wb[w].follower := p;
            queued := true;
          endif;
        endif;
      endfor;

      if queued then
        probe[p].state := P_WAIT;
      else
        issue_read(p, h, true);
      endif;
    end;
  end;
end;

-- memory and probe entries

ruleset p: probe_t do
  rule "memory returns a bucket"
    ar[p].valid
  ==>
  begin
    assert probe[p].state = P_READ & probe[p].bucket = ar[p].bucket "unexpected read response";
    assert writes_to(ar[p].bucket) = 0 "read data overlaps a write";
    undefine ar[p];
    ar[p].valid := false;
    lookup(p);
  end;

  rule "memory returns a read error"
    ar[p].valid & errors < ERROR_BUDGET
  ==>
  begin
    assert probe[p].state = P_READ & probe[p].bucket = ar[p].bucket "unexpected read response";
    errors := errors + 1;
    undefine ar[p];
    ar[p].valid := false;
    retire_probe(p, READ_ERROR, 0);
  end;

  -- The locator is taken here, so a chain error never uses one.
  ruleset w: wb_t do
    rule "probe entry hands off to a write-back entry"
      probe[p].state = P_HANDOFF & wb[w].state = W_FREE
    ==>
    begin
      wb[w].tag := probe[p].tag;
      wb[w].digest := probe[p].digest;
      wb[w].home := probe[p].home;
      wb[w].bucket := probe[p].bucket;
      wb[w].depth := probe[p].depth;
      wb[w].waiter := probe[p].waiter;
      wb[w].tail := probe[p].tail;
      wb[w].has_follower := probe[p].has_follower;
      if probe[p].has_follower then
        wb[w].follower := probe[p].follower;
      endif;

      assert isundefined(owner[locator_next]) "locator used twice";
      wb[w].locator := locator_next;
      owner[locator_next] := probe[p].digest;
      locator_next := locator_next + 1;

      if probe[p].spill then
        wb[w].state := W_POP;
      else
        wb[w].slot := probe[p].slot;
        wb[w].state := W_INSERT;
        issue_write(w, INSERT_WRITE, wb[w].bucket);
      endif;
      free_probe(p);
    end;
  end;
end;

ruleset w: wb_t do
  rule "write-back entry takes a free bucket"
    wb[w].state = W_POP & free_level > 0
  ==>
  var s: bucket_t;
  begin
    assert wb[w].depth < CHAIN_LIMIT "spill past the chain limit";
    s := free_list[0];
    free_level := free_level - 1;
    for i: 0..FREE_DEPTH - 1 do
      if i < free_level then
        free_list[i] := free_list[i + 1];
      else
        undefine free_list[i];
      endif;
    endfor;
    assert spare_state[s] = S_LISTED "free list hands out a bucket in use";
    spare_state[s] := S_TAKEN;
    wb[w].spare := s;
    wb[w].state := W_SPILL;
    issue_write(w, SPILL_WRITE, s);
  end;

  rule "memory completes a write"
    aw[w].valid
  ==>
  begin
    apply_write(w);
    take_write(w);
    write_done(w, true);
  end;

  rule "memory fails a write, nothing written"
    aw[w].valid & errors < ERROR_BUDGET
  ==>
  begin
    errors := errors + 1;
    take_write(w);
    write_done(w, false);
  end;

  rule "memory fails a write, all written"
    aw[w].valid & aw[w].kind != SPILL_WRITE & errors < ERROR_BUDGET
  ==>
  begin
    errors := errors + 1;
    apply_write(w);
    take_write(w);
    write_done(w, false);
  end;

  -- The count beat lands but the digest beats do not, leaving an entry that matches nothing.
  rule "memory fails an insert, count written"
    aw[w].valid & aw[w].kind = INSERT_WRITE & errors < ERROR_BUDGET
  ==>
  begin
    errors := errors + 1;
    mem[aw[w].bucket].digest[aw[w].slot] := JUNK;
    mem[aw[w].bucket].count := aw[w].slot + 1;
    take_write(w);
    write_done(w, false);
  end;
end;

-- software

-- Spare buckets are pushed in a fixed order to avoid permuted copies of one state.
rule "software pushes a free bucket"
  free_level < FREE_DEPTH & exists s: bucket_t do spare_state[s] = S_HELD endexists
==>
var pushed: boolean;
begin
  pushed := false;
  for s: bucket_t do
    if !pushed & spare_state[s] = S_HELD then
      spare_state[s] := S_LISTED;
      free_list[free_level] := s;
      free_level := free_level + 1;
      pushed := true;
    endif;
  endfor;
end;

rule "nothing left to do"
  next_tag = ARRIVALS & quiescent()
==>
begin
end;

startstate "empty index"
begin
  for p: probe_t do
    free_probe(p);
    undefine ar[p];
    ar[p].valid := false;
  endfor;
  for w: wb_t do
    free_wb(w);
    undefine aw[w];
    aw[w].valid := false;
  endfor;

  undefine mem;
  for b: bucket_t do
    if is_spare(b) then
      spare_state[b] := S_HELD;
    else
      spare_state[b] := S_HOME;
      mem[b].count := 0;
      mem[b].linked := false;
    endif;
  endfor;
  undefine free_list;
  free_level := 0;

  locator_next := 0;
  next_tag := 0;
  undefine tags;
  errors := 0;
  undefine owner;
  for d: digest_t do
    arrived[d] := false;
    chain_failed[d] := false;
    reported_new[d] := false;
    committed[d] := false;
  endfor;
  undefine committed_locator;
end;

-- entries

invariant "a digest is primary of at most one entry"
  forall d: digest_t do
    (forall p: probe_t do forall q: probe_t do
       (p != q & probe[p].state != P_FREE & probe[q].state != P_FREE) -> (probe[p].digest != d | probe[q].digest != d)
     endforall endforall)
    & (forall w: wb_t do forall v: wb_t do
       (w != v & wb[w].state != W_FREE & wb[v].state != W_FREE) -> (wb[w].digest != d | wb[v].digest != d)
     endforall endforall)
    & (forall p: probe_t do forall w: wb_t do
       (probe[p].state != P_FREE & wb[w].state != W_FREE) -> (probe[p].digest != d | wb[w].digest != d)
     endforall endforall)
  endforall;

invariant "every tag in flight is in exactly one entry"
  forall t: tag_t do
    t >= next_tag | (tags[t].posted & holders(t) = 0) | (!tags[t].posted & holders(t) = 1)
  endforall;

-- Each live bucket has one active head, one tail, and every waiting probe sits behind exactly one
-- older entry of its bucket. Strictly growing tags along the chain rule out cycles.
invariant "hand-off chains are complete and acyclic"
  forall h: bucket_t do
    ( (forall p: probe_t do (probe[p].state != P_FREE & probe[p].home = h) ->
        (probe[p].has_follower != probe[p].tail) endforall)
    & (forall w: wb_t do (wb[w].state != W_FREE & wb[w].home = h) ->
        (wb[w].has_follower != wb[w].tail) endforall)
    & (forall p: probe_t do (probe[p].state = P_WAIT & probe[p].home = h) ->
        ( predecessors(p) = 1
          & ( (exists q: probe_t do probe[q].state != P_FREE & probe[q].has_follower & probe[q].follower = p
               & probe[q].home = h & probe[q].tag < probe[p].tag endexists)
            | (exists w: wb_t do wb[w].state != W_FREE & wb[w].has_follower & wb[w].follower = p
               & wb[w].home = h & wb[w].tag < probe[p].tag endexists) ) ) endforall)
    & (forall p: probe_t do forall q: probe_t do
        (probe[p].state != P_FREE & probe[q].state != P_FREE & p != q & probe[p].home = h & probe[q].home = h)
          -> (probe[p].state = P_WAIT | probe[q].state = P_WAIT) endforall endforall)
    & (forall p: probe_t do forall w: wb_t do
        (probe[p].state != P_FREE & wb[w].state != W_FREE & probe[p].home = h & wb[w].home = h)
          -> probe[p].state = P_WAIT endforall endforall)
    & (forall p: probe_t do (probe[p].state != P_FREE & probe[p].has_follower) ->
        (probe[probe[p].follower].state = P_WAIT & probe[probe[p].follower].home = probe[p].home) endforall)
    & (forall w: wb_t do (wb[w].state != W_FREE & wb[w].has_follower) ->
        (probe[wb[w].follower].state = P_WAIT & probe[wb[w].follower].home = wb[w].home) endforall)
    )
  endforall;

-- memory

invariant "chains stay within the limit and link only written buckets"
  forall b: bucket_t do
    (!is_spare(b) -> chain_length(b) <= CHAIN_LIMIT)
    & ((has_data(b) & mem[b].linked) -> (is_spare(mem[b].next) & spare_state[mem[b].next] = S_LINKED))
    & ((is_spare(b) & spare_state[b] = S_LINKED) -> linked_from(b) = 1)
    & ((is_spare(b) & spare_state[b] != S_LINKED) -> linked_from(b) = 0)
  endforall;

invariant "free list holds exactly the listed buckets"
  (forall i: 0..FREE_DEPTH - 1 do i < free_level -> spare_state[free_list[i]] = S_LISTED endforall)
  & (forall b: bucket_t do
       spare_state[b] = S_LISTED -> exists i: 0..FREE_DEPTH - 1 do i < free_level & free_list[i] = b endexists
     endforall);

invariant "no stored entry is lost"
  forall d: digest_t do
    committed[d] -> chain_holds(home_of(d), d, committed_locator[d])
  endforall;

invariant "a digest is stored at most once"
  forall d: digest_t do
    chain_copies(home_of(d), d) <= 1
  endforall;

-- results

invariant "without errors every new digest is reported NEW"
  (next_tag = ARRIVALS & quiescent() & errors = 0) ->
    forall d: digest_t do
      (arrived[d] & !chain_failed[d]) -> reported_new[d]
    endforall;

liveness "every digest gets its result"
  forall t: tag_t do t >= next_tag | tags[t].posted endforall;

-- reachability of the cases the properties are about

cover "a probe queues behind its bucket"
  exists p: probe_t do probe[p].state = P_WAIT endexists;

cover "a digest merges"
  (exists p: probe_t do probe[p].state != P_FREE & exists t: tag_t do probe[p].waiter[t] endexists endexists)
  | (exists w: wb_t do wb[w].state != W_FREE & exists t: tag_t do wb[w].waiter[t] endexists endexists);

cover "a write-back waits for the free list"
  free_level = 0 & exists w: wb_t do wb[w].state = W_POP endexists;

cover "two write-backs in flight"
  forall w: wb_t do wb[w].state != W_FREE endforall;

cover "a read follows an overflow link"
  exists p: probe_t do probe[p].state = P_READ & is_spare(probe[p].bucket) endexists;

cover "a spill is linked"
  exists b: bucket_t do spare_state[b] = S_LINKED endexists;

cover "a chain error is reported"
  exists d: digest_t do chain_failed[d] endexists;

cover "a failed write loses a spare bucket"
  exists b: bucket_t do spare_state[b] = S_LOST endexists;

cover "a failed insert leaves an entry that matches nothing"
  exists b: bucket_t do has_data(b) & exists s: slot_t do s < mem[b].count & mem[b].digest[s] = JUNK endexists endexists;
