-- Stord-CDC index engine, cycle-level model of the in-flight table

const
  PROBE_ENTRIES: 2;
  READ_IDS: 1;
  WB_ENTRIES: 1;
  DIGESTS: 4;
  ARRIVALS: 4;
  HOME_BUCKETS: 2;
  SPARE_BUCKETS: 2;
  BUCKET_ENTRIES: 1;
  CHAIN_LIMIT: 2;
  FREE_DEPTH: 1;
  ERROR_BUDGET: 1;

  -- compare pipeline and its bypasses
  COMPARE_STAGES: 1;
  RETIRE_MASK: true;
  HANDOFF_REDIRECT: true;
  STAGE2_RETIRE_MASK: true;
  STAGE2_HANDOFF_FORWARD: true;
  STAGE2_ALLOC_FORWARD: true;

  ENTRIES: PROBE_ENTRIES + WB_ENTRIES;
  NONE: ENTRIES;
  BUCKETS: HOME_BUCKETS + SPARE_BUCKETS;
  NO_DIGEST: DIGESTS;
  JUNK: DIGESTS;
  RESPONSES: 1 + 2 * READ_IDS + 3 * WB_ENTRIES;
  NO_ISSUE: PROBE_ENTRIES;

type
  entry_t: 0..ENTRIES - 1;
  id_t: 0..READ_IDS - 1;
  pick_t: 0..ENTRIES;
  issue_t: 0..PROBE_ENTRIES;
  digest_t: 0..DIGESTS - 1;
  arrive_t: 0..DIGESTS;
  stored_t: 0..DIGESTS;
  tag_t: 0..ARRIVALS - 1;
  arrivals_t: 0..ARRIVALS;
  bucket_t: 0..BUCKETS - 1;
  slot_t: 0..BUCKET_ENTRIES - 1;
  count_t: 0..BUCKET_ENTRIES;
  depth_t: 1..CHAIN_LIMIT;
  locator_t: 0..ARRIVALS - 1;
  level_t: 0..FREE_DEPTH;
  response_t: 0..RESPONSES - 1;
  result_t: enum { NEW, DUPLICATE, READ_ERROR, WRITE_ERROR, CHAIN_ERROR };
  tag_set_t: array[tag_t] of boolean;
  entry_set_t: array[entry_t] of boolean;

  -- P_ states are probe entries, W_ states write-back entries, FINAL and DRAIN both kinds.
  -- P_ISSUE has its bucket and waits for the read port and a read ID.
  state_t: enum { FREE, P_WAIT, P_ISSUE, P_READ, P_HANDOFF, W_INSERT, W_POP, W_SPILL, W_LINK, FINAL,
                  DRAIN };
  entry_rec_t: record
    state: state_t;
    tag: tag_t;
    digest: digest_t;
    home: bucket_t;
    bucket: bucket_t;
    depth: depth_t;
    home_read: boolean;
    spill: boolean;
    slot: slot_t;
    locator: locator_t;
    spare: bucket_t;
    result: result_t;
    waiter: tag_set_t;
    tail: boolean;
    has_follower: boolean;
    follower: entry_t;
  end;
  table_t: array[entry_t] of entry_rec_t;

  compare_reg_t: record
    valid: boolean;
    tag: tag_t;
    digest: digest_t;
    home: bucket_t;
    equal: entry_set_t;
    tail: entry_set_t;
  end;

  write_kind_t: enum { INSERT_WRITE, SPILL_WRITE, LINK_WRITE };
  read_msg_t: record
    valid: boolean;
    bucket: bucket_t;
    owner: entry_t;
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
  entry: table_t;
  compare: compare_reg_t;
  ar: array[id_t] of read_msg_t;
  aw: array[entry_t] of write_msg_t;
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
  primary_result: array[digest_t] of result_t;
  primary_locator: array[digest_t] of locator_t;
  reported_new: array[digest_t] of boolean;
  committed: array[digest_t] of boolean;
  committed_locator: array[digest_t] of locator_t;
  cycle_posts: 0..ENTRIES + 1;

-- helpers

function is_probe(e: entry_t): boolean;
begin
  return e < PROBE_ENTRIES;
end;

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

-- Live entries take part in the compare. A draining entry has posted its primary and only
-- holds waiters.
function live_state(s: state_t): boolean;
begin
  return s != FREE & s != DRAIN;
end;

function free_probes(): 0..PROBE_ENTRIES;
var n: 0..PROBE_ENTRIES;
begin
  n := 0;
  for e: entry_t do
    if is_probe(e) & entry[e].state = FREE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function writes_to(b: bucket_t): 0..WB_ENTRIES;
var n: 0..WB_ENTRIES;
begin
  n := 0;
  for e: entry_t do
    if !is_probe(e) & aw[e].valid & aw[e].bucket = b then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function reads_of(b: bucket_t): 0..READ_IDS;
var n: 0..READ_IDS;
begin
  n := 0;
  for i: id_t do
    if ar[i].valid & ar[i].bucket = b then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function reads_owned(e: entry_t): 0..READ_IDS;
var n: 0..READ_IDS;
begin
  n := 0;
  for i: id_t do
    if ar[i].valid & ar[i].owner = e then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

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

function holders(t: tag_t): 0..2 * ENTRIES + 1;
var n: 0..2 * ENTRIES + 1;
begin
  n := 0;
  for e: entry_t do
    if live_state(entry[e].state) & entry[e].tag = t then
      n := n + 1;
    endif;
    if entry[e].state != FREE then
      if entry[e].waiter[t] then
        n := n + 1;
      endif;
    endif;
  endfor;
  if compare.valid & compare.tag = t then
    n := n + 1;
  endif;
  return n;
end;

function predecessors(f: entry_t): 0..ENTRIES;
var n: 0..ENTRIES;
begin
  n := 0;
  for e: entry_t do
    if live_state(entry[e].state) & entry[e].has_follower then
      if entry[e].follower = f then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function quiescent(): boolean;
begin
  return !compare.valid & forall e: entry_t do entry[e].state = FREE endforall;
end;

-- results

procedure post(t: tag_t; d: digest_t; r: result_t; l: locator_t);
begin
  cycle_posts := cycle_posts + 1;
  assert cycle_posts = 1 "two results posted in one cycle";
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

-- memory requests

-- The entry has its bucket and asks for the read port, which it gets in a later cycle.
procedure request_read(e: entry_t; b: bucket_t; home_read: boolean);
begin
  entry[e].state := P_ISSUE;
  entry[e].bucket := b;
  entry[e].home_read := home_read;
end;

procedure issue_read(e: entry_t; i: id_t);
var b: bucket_t;
begin
  b := entry[e].bucket;
  assert writes_to(b) = 0 "bucket read while a write to it is in flight";
  if entry[e].home_read then
    for q: entry_t do
      if q != e & live_state(entry[q].state) & entry[q].home = b then
        assert entry[q].tag > entry[e].tag "home read overtakes an older entry";
        assert entry[q].state = P_WAIT "younger entry of the bucket is not waiting";
      endif;
    endfor;
  endif;
  assert !ar[i].valid "second read on one ARID";
  ar[i].valid := true;
  ar[i].bucket := b;
  ar[i].owner := e;
  entry[e].state := P_READ;
  undefine entry[e].home_read;
end;

-- The read port takes one entry that was ready at the start of the cycle, with the lowest
-- free ID. A read response earlier in the cycle has already returned its ID.
procedure read_port(issue: issue_t);
var found: boolean;
begin
  if issue = NO_ISSUE then
    return;
  endif;
  found := false;
  for i: id_t do
    if !found & !ar[i].valid then
      found := true;
      issue_read(issue, i);
    endif;
  endfor;
  assert found "read issued without a free ID";
end;

procedure issue_write(e: entry_t; k: write_kind_t; b: bucket_t);
begin
  assert reads_of(b) = 0 "write to a bucket while a read of it is in flight";
  assert writes_to(b) = 0 "two writes to one bucket in flight";
  assert !aw[e].valid "second write on one AWID";
  aw[e].valid := true;
  aw[e].kind := k;
  aw[e].bucket := b;
  aw[e].digest := entry[e].digest;
  aw[e].locator := entry[e].locator;
  switch k
  case INSERT_WRITE:
    aw[e].slot := entry[e].slot;
  case SPILL_WRITE:
    aw[e].slot := 0;
  case LINK_WRITE:
    aw[e].next := entry[e].spare;
  endswitch;
end;

procedure apply_write(e: entry_t);
var b: bucket_t;
begin
  b := aw[e].bucket;
  switch aw[e].kind
  case INSERT_WRITE:
    mem[b].digest[aw[e].slot] := aw[e].digest;
    mem[b].locator[aw[e].slot] := aw[e].locator;
    mem[b].count := aw[e].slot + 1;
  case SPILL_WRITE:
    undefine mem[b];
    mem[b].count := 1;
    mem[b].digest[0] := aw[e].digest;
    mem[b].locator[0] := aw[e].locator;
    mem[b].linked := false;
  case LINK_WRITE:
    assert spare_state[aw[e].next] = S_WRITTEN "link to a bucket that was not written";
    mem[b].linked := true;
    mem[b].next := aw[e].next;
    spare_state[aw[e].next] := S_LINKED;
  endswitch;
end;

-- entry life

procedure free_entry(e: entry_t);
begin
  undefine entry[e];
  entry[e].state := FREE;
end;

procedure finish(e: entry_t; r: result_t; l: locator_t);
begin
  if r = CHAIN_ERROR then
    assert is_probe(e) & isundefined(entry[e].locator) & isundefined(entry[e].spare)
      "chain error after a locator or free bucket was taken";
  endif;
  entry[e].state := FINAL;
  entry[e].result := r;
  if r = DUPLICATE then
    entry[e].locator := l;
  endif;
end;

procedure lookup(e: entry_t);
var b: bucket_t; d: digest_t;
begin
  b := entry[e].bucket;
  d := entry[e].digest;
  for s: slot_t do
    if s < mem[b].count then
      if mem[b].digest[s] = d then
        finish(e, DUPLICATE, mem[b].locator[s]);
        return;
      endif;
    endif;
  endfor;

  if mem[b].linked then
    if entry[e].depth = CHAIN_LIMIT then
      finish(e, CHAIN_ERROR, 0);
    else
      entry[e].depth := entry[e].depth + 1;
      request_read(e, mem[b].next, false);
    endif;
    return;
  endif;

  assert chain_copies(entry[e].home, d) = 0 "probe missed a stored digest";
  if mem[b].count < BUCKET_ENTRIES then
    entry[e].state := P_HANDOFF;
    entry[e].spill := false;
    entry[e].slot := mem[b].count;
  elsif entry[e].depth = CHAIN_LIMIT then
    finish(e, CHAIN_ERROR, 0);
  else
    entry[e].state := P_HANDOFF;
    entry[e].spill := true;
  endif;
end;

procedure write_done(e: entry_t; ok: boolean);
begin
  switch entry[e].state
  case W_INSERT:
    if ok then
      committed[entry[e].digest] := true;
      committed_locator[entry[e].digest] := entry[e].locator;
      finish(e, NEW, 0);
    else
      finish(e, WRITE_ERROR, 0);
    endif;
  case W_SPILL:
    if ok then
      spare_state[entry[e].spare] := S_WRITTEN;
      entry[e].state := W_LINK;
      issue_write(e, LINK_WRITE, entry[e].bucket);
    else
      spare_state[entry[e].spare] := S_LOST;
      undefine mem[entry[e].spare];
      finish(e, WRITE_ERROR, 0);
    endif;
  case W_LINK:
    if ok then
      committed[entry[e].digest] := true;
      committed_locator[entry[e].digest] := entry[e].locator;
      finish(e, NEW, 0);
    else
      if spare_state[entry[e].spare] != S_LINKED then
        spare_state[entry[e].spare] := S_LOST;
        undefine mem[entry[e].spare];
      endif;
      finish(e, WRITE_ERROR, 0);
    endif;
  else
    error "write response to an entry that has no write in flight";
  endswitch;
end;

-- cycle steps

function locator_of(x: entry_rec_t): locator_t;
begin
  if x.result = READ_ERROR | x.result = CHAIN_ERROR then
    return 0;
  endif;
  return x.locator;
end;

-- The entry picked by the poster posts its primary and hands the bucket to its follower.
-- A draining entry posts one waiter per cycle, and the poster takes no new entry meanwhile.
procedure poster(cur: table_t; pick: pick_t);
var f: entry_t; found: boolean;
begin
  for e: entry_t do
    if cur[e].state = DRAIN then
      found := false;
      for t: tag_t do
        if !found & cur[e].waiter[t] then
          found := true;
          assert primary_result[cur[e].digest] = cur[e].result "waiter result differs from its primary";
          assert primary_locator[cur[e].digest] = locator_of(cur[e]) "waiter locator differs from its primary";
          if cur[e].result = NEW then
            post(t, cur[e].digest, DUPLICATE, locator_of(cur[e]));
          else
            post(t, cur[e].digest, cur[e].result, locator_of(cur[e]));
          endif;
          entry[e].waiter[t] := false;
        endif;
      endfor;
      if forall t: tag_t do !entry[e].waiter[t] endforall then
        undefine primary_result[cur[e].digest];
        undefine primary_locator[cur[e].digest];
        free_entry(e);
      endif;
      return;
    endif;
  endfor;

  if pick = NONE then
    return;
  endif;

  post(cur[pick].tag, cur[pick].digest, cur[pick].result, locator_of(cur[pick]));
  if exists t: tag_t do cur[pick].waiter[t] endexists then
    primary_result[cur[pick].digest] := cur[pick].result;
    primary_locator[cur[pick].digest] := locator_of(cur[pick]);
    entry[pick].state := DRAIN;
    entry[pick].tail := false;
    entry[pick].has_follower := false;
    undefine entry[pick].follower;
  else
    free_entry(pick);
  endif;
  if cur[pick].has_follower then
    f := cur[pick].follower;
    assert entry[f].state = P_WAIT "hand-off to an entry that is not waiting";
    request_read(f, entry[f].home, true);
  endif;
end;

procedure respond(r: response_t);
var e: entry_t; i: id_t; kind: 0..4;
begin
  if r = 0 then
    return;
  endif;
  if r <= 2 * READ_IDS then
    i := (r - 1) % READ_IDS;
    kind := (r - 1) / READ_IDS;
    e := ar[i].owner;
    assert entry[e].state = P_READ & entry[e].bucket = ar[i].bucket "unexpected read response";
    assert writes_to(ar[i].bucket) = 0 "read data overlaps a write";
    undefine ar[i];
    ar[i].valid := false;
    if kind = 0 then
      lookup(e);
    else
      errors := errors + 1;
      finish(e, READ_ERROR, 0);
    endif;
  else
    e := PROBE_ENTRIES + (r - 1 - 2 * READ_IDS) % WB_ENTRIES;
    kind := 2 + (r - 1 - 2 * READ_IDS) / WB_ENTRIES;
    assert entry[e].state = W_INSERT | entry[e].state = W_SPILL | entry[e].state = W_LINK
      "write response for an entry without a write";
    if kind != 3 then
      apply_write(e);
    endif;
    if kind != 2 then
      errors := errors + 1;
    endif;
    undefine aw[e];
    aw[e].valid := false;
    write_done(e, kind = 2);
  endif;
end;

-- One probe entry hands off per cycle, and it takes the locator, so a chain error never uses one.
procedure hand_off(cur: table_t; from_entry: pick_t; to_entry: pick_t);
begin
  if from_entry = NONE then
    return;
  endif;
  entry[to_entry] := cur[from_entry];
  free_entry(from_entry);

  assert isundefined(owner[locator_next]) "locator used twice";
  entry[to_entry].locator := locator_next;
  owner[locator_next] := cur[from_entry].digest;
  locator_next := locator_next + 1;
  if cur[from_entry].spill then
    entry[to_entry].state := W_POP;
  else
    entry[to_entry].state := W_INSERT;
    issue_write(to_entry, INSERT_WRITE, entry[to_entry].bucket);
  endif;
end;

procedure free_list_step(cur: table_t; push: boolean);
var popped: boolean; s: bucket_t; level: level_t; pushed: boolean;
begin
  level := free_level;
  popped := false;
  for e: entry_t do
    if !popped & cur[e].state = W_POP & level > 0 then
      popped := true;
      assert cur[e].depth < CHAIN_LIMIT "spill past the chain limit";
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
      entry[e].spare := s;
      entry[e].state := W_SPILL;
      issue_write(e, SPILL_WRITE, s);
    endif;
  endfor;

  -- a push into a full list is refused even when a bucket is taken in the same cycle
  if push & level < FREE_DEPTH then
    pushed := false;
    for b: bucket_t do
      if !pushed & spare_state[b] = S_HELD then
        spare_state[b] := S_LISTED;
        free_list[free_level] := b;
        free_level := free_level + 1;
        pushed := true;
      endif;
    endfor;
  endif;
end;

-- Match a digest against the table as it was at the start of the cycle.
procedure match(cur: table_t; d: digest_t; pick: pick_t; mask_retiring: boolean;
                var equal: entry_set_t; var tail: entry_set_t);
begin
  for e: entry_t do
    equal[e] := false;
    tail[e] := false;
    if live_state(cur[e].state) & !(mask_retiring & e = pick) then
      equal[e] := cur[e].digest = d;
      tail[e] := cur[e].home = home_of(d) & cur[e].tail;
    endif;
  endfor;
end;

function redirect(e: entry_t; from_entry: pick_t; to_entry: pick_t): entry_t;
begin
  if HANDOFF_REDIRECT & e = from_entry then
    return to_entry;
  endif;
  return e;
end;

-- Merge into an equal entry, or take a probe entry and queue behind the bucket's tail.
-- Returns the probe entry taken, or NONE after a merge.
procedure place(cur: table_t; t: tag_t; d: digest_t; equal: entry_set_t; tail: entry_set_t;
                from_entry: pick_t; to_entry: pick_t; var taken: pick_t);
var target: entry_t; merged: boolean; queued: boolean; a: entry_t;
begin
  taken := NONE;
  merged := false;
  for e: entry_t do
    if equal[e] then
      assert !merged "digest equal to two entries";
      merged := true;
      target := redirect(e, from_entry, to_entry);
      entry[target].waiter[t] := true;
    endif;
  endfor;
  if merged then
    return;
  endif;

  taken := NONE;
  for e: entry_t do
    if taken = NONE & is_probe(e) & cur[e].state = FREE then
      taken := e;
    endif;
  endfor;
  assert taken != NONE "digest accepted without a free probe entry";
  a := taken;
  undefine entry[a];
  entry[a].tag := t;
  entry[a].digest := d;
  entry[a].home := home_of(d);
  entry[a].depth := 1;
  entry[a].tail := true;
  entry[a].has_follower := false;
  for u: tag_t do
    entry[a].waiter[u] := false;
  endfor;

  queued := false;
  for e: entry_t do
    if tail[e] then
      assert !queued "two tails for one bucket";
      queued := true;
      target := redirect(e, from_entry, to_entry);
      entry[target].tail := false;
      entry[target].has_follower := true;
      entry[target].follower := a;
    endif;
  endfor;
  if queued then
    entry[a].state := P_WAIT;
  else
    request_read(a, home_of(d), true);
  endif;
end;

procedure clock(arrive: arrive_t; r: response_t; push: boolean; pick: pick_t; issue: issue_t);
var
  cur: table_t;
  from_entry: pick_t;
  to_entry: pick_t;
  equal: entry_set_t;
  tail: entry_set_t;
  taken: pick_t;
  old_compare: compare_reg_t;
  t: tag_t;
begin
  cur := entry;
  old_compare := compare;
  cycle_posts := 0;

  from_entry := NONE;
  to_entry := NONE;
  for e: entry_t do
    if from_entry = NONE & cur[e].state = P_HANDOFF then
      for w: entry_t do
        if to_entry = NONE & !is_probe(w) & cur[w].state = FREE then
          from_entry := e;
          to_entry := w;
        endif;
      endfor;
    endif;
  endfor;

  poster(cur, pick);
  respond(r);
  read_port(issue);
  hand_off(cur, from_entry, to_entry);
  free_list_step(cur, push);

  if COMPARE_STAGES = 1 then
    if arrive != NO_DIGEST then
      t := next_tag;
      next_tag := next_tag + 1;
      tags[t].digest := arrive;
      tags[t].posted := false;
      arrived[arrive] := true;
      match(cur, arrive, pick, RETIRE_MASK, equal, tail);
      place(cur, t, arrive, equal, tail, from_entry, to_entry, taken);
    endif;
  else
    -- second stage: place the digest matched in the previous cycle
    taken := NONE;
    if old_compare.valid then
      equal := old_compare.equal;
      tail := old_compare.tail;
      if STAGE2_RETIRE_MASK & pick != NONE then
        equal[pick] := false;
        tail[pick] := false;
      endif;
      place(cur, old_compare.tag, old_compare.digest, equal, tail, from_entry, to_entry, taken);
      undefine compare;
      compare.valid := false;
    endif;

    -- first stage: match the arriving digest and register the result
    if arrive != NO_DIGEST then
      t := next_tag;
      next_tag := next_tag + 1;
      tags[t].digest := arrive;
      tags[t].posted := false;
      arrived[arrive] := true;
      match(cur, arrive, pick, RETIRE_MASK, equal, tail);
      if STAGE2_HANDOFF_FORWARD & from_entry != NONE then
        equal[to_entry] := equal[from_entry];
        tail[to_entry] := tail[from_entry];
        equal[from_entry] := false;
        tail[from_entry] := false;
      endif;
      if STAGE2_ALLOC_FORWARD & taken != NONE then
        if old_compare.digest = arrive then
          equal[taken] := true;
        endif;
        if old_compare.home = home_of(arrive) then
          for e: entry_t do
            tail[e] := false;
          endfor;
          tail[taken] := true;
        endif;
      endif;
      compare.valid := true;
      compare.tag := t;
      compare.digest := arrive;
      compare.home := home_of(arrive);
      compare.equal := equal;
      compare.tail := tail;
    endif;
  endif;
  cycle_posts := 0;
end;

-- environment limits for one cycle

function can_accept(): boolean;
begin
  if next_tag = ARRIVALS then
    return false;
  endif;
  if COMPARE_STAGES = 1 then
    return free_probes() >= 1;
  endif;
  if compare.valid then
    return free_probes() >= 2;
  endif;
  return free_probes() >= 1;
end;

function response_possible(r: response_t): boolean;
var e: entry_t; i: id_t; kind: 0..4;
begin
  if r = 0 then
    return true;
  endif;
  if r <= 2 * READ_IDS then
    i := (r - 1) % READ_IDS;
    kind := (r - 1) / READ_IDS;
    return ar[i].valid & (kind = 0 | errors < ERROR_BUDGET);
  endif;
  e := PROBE_ENTRIES + (r - 1 - 2 * READ_IDS) % WB_ENTRIES;
  kind := 2 + (r - 1 - 2 * READ_IDS) / WB_ENTRIES;
  return aw[e].valid & (kind = 2 | errors < ERROR_BUDGET) & !(kind = 4 & aw[e].kind = SPILL_WRITE);
end;

-- The poster takes a finished entry, in any order, whenever it is not draining one.
function pick_possible(p: pick_t): boolean;
var draining: boolean; finished: boolean;
begin
  draining := exists e: entry_t do entry[e].state = DRAIN endexists;
  finished := exists e: entry_t do entry[e].state = FINAL endexists;
  if draining | !finished then
    return p = NONE;
  endif;
  return p != NONE & entry[p].state = FINAL;
end;

-- The read port never idles while an entry is ready and an ID is free, counting the ID that a
-- read response returns in the same cycle. Any ready entry may win.
function issue_possible(issue: issue_t; r: response_t): boolean;
var ready: boolean; id_free: boolean;
begin
  ready := exists e: entry_t do entry[e].state = P_ISSUE endexists;
  id_free := (r >= 1 & r <= 2 * READ_IDS) | exists i: id_t do !ar[i].valid endexists;
  if ready & id_free then
    return issue != NO_ISSUE & entry[issue].state = P_ISSUE;
  endif;
  return issue = NO_ISSUE;
end;

ruleset arrive: arrive_t do
  ruleset r: response_t do
    ruleset push: boolean do
      ruleset pick: pick_t do
        ruleset issue: issue_t do
          rule "clock"
            (arrive = NO_DIGEST | can_accept())
            & response_possible(r)
            & (!push | exists b: bucket_t do spare_state[b] = S_HELD endexists)
            & pick_possible(pick)
            & issue_possible(issue, r)
          ==>
          begin
            clock(arrive, r, push, pick, issue);
          end;
        end;
      end;
    end;
  end;
end;

startstate "empty index"
begin
  for e: entry_t do
    free_entry(e);
    undefine aw[e];
    aw[e].valid := false;
  endfor;
  for i: id_t do
    undefine ar[i];
    ar[i].valid := false;
  endfor;
  undefine compare;
  compare.valid := false;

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
  undefine primary_result;
  undefine primary_locator;
  for d: digest_t do
    arrived[d] := false;
    chain_failed[d] := false;
    reported_new[d] := false;
    committed[d] := false;
  endfor;
  undefine committed_locator;
  cycle_posts := 0;
end;

-- table

invariant "a digest is primary of at most one live entry"
  forall e: entry_t do forall f: entry_t do
    (e != f & live_state(entry[e].state) & live_state(entry[f].state)) -> entry[e].digest != entry[f].digest
  endforall endforall;

invariant "every tag in flight is in exactly one place"
  forall t: tag_t do
    t >= next_tag | (tags[t].posted & holders(t) = 0) | (!tags[t].posted & holders(t) = 1)
  endforall;

invariant "entry kinds match their states"
  forall e: entry_t do
    (is_probe(e) -> (entry[e].state != W_INSERT & entry[e].state != W_POP
                     & entry[e].state != W_SPILL & entry[e].state != W_LINK))
    & (!is_probe(e) -> (entry[e].state != P_WAIT & entry[e].state != P_ISSUE & entry[e].state != P_READ
                        & entry[e].state != P_HANDOFF))
    & (entry[e].state = P_READ -> reads_owned(e) = 1)
    & (entry[e].state != P_READ -> reads_owned(e) = 0)
    & (aw[e].valid -> (entry[e].state = W_INSERT | entry[e].state = W_SPILL | entry[e].state = W_LINK))
  endforall;

invariant "every outstanding read belongs to the reading entry of its bucket"
  forall i: id_t do
    ar[i].valid -> (entry[ar[i].owner].state = P_READ & entry[ar[i].owner].bucket = ar[i].bucket)
  endforall;

-- Per bucket: one active entry, one tail, every waiting entry behind exactly one older live
-- entry of its bucket. Tags grow along the chain, so it has no cycle.
invariant "hand-off chains are complete and acyclic"
  forall e: entry_t do
    (live_state(entry[e].state) -> entry[e].has_follower != entry[e].tail)
    & ((live_state(entry[e].state) & entry[e].has_follower) ->
        (entry[entry[e].follower].state = P_WAIT & entry[entry[e].follower].home = entry[e].home
         & entry[entry[e].follower].tag > entry[e].tag))
    & (entry[e].state = P_WAIT -> predecessors(e) = 1)
    & (forall f: entry_t do
        (e != f & live_state(entry[e].state) & live_state(entry[f].state) & entry[e].home = entry[f].home)
          -> (entry[e].state = P_WAIT | entry[f].state = P_WAIT)
       endforall)
    & (entry[e].state = DRAIN -> (!entry[e].has_follower & !entry[e].tail))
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
  exists e: entry_t do entry[e].state = P_WAIT endexists;

cover "a ready probe waits for a read ID"
  (exists e: entry_t do entry[e].state = P_ISSUE endexists)
  & forall i: id_t do ar[i].valid endforall;

cover "a merged waiter drains"
  exists e: entry_t do entry[e].state = DRAIN endexists;

cover "a finished entry waits for the poster"
  exists e: entry_t do exists f: entry_t do
    e != f & entry[e].state = FINAL & (entry[f].state = FINAL | entry[f].state = DRAIN)
  endexists endexists;

cover "a probe waits for a write-back entry"
  (exists e: entry_t do entry[e].state = P_HANDOFF endexists)
  & forall e: entry_t do is_probe(e) | entry[e].state != FREE endforall;

cover "a write-back waits for the free list"
  free_level = 0 & exists e: entry_t do entry[e].state = W_POP endexists;

cover "a spill is linked"
  exists b: bucket_t do spare_state[b] = S_LINKED endexists;

cover "a chain error is reported"
  exists d: digest_t do chain_failed[d] endexists;
