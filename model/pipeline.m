const
  PEERS: 2;
  SLOTS: 2;
  MSNS: 6;
  WORD: 2;
  WORDS: 2;
  INCS: 1;
  WAYS: 1;
  CAM_ON: true;
  IOP_DEPTH: 2;
  CTL_DEPTH: 2;
  OUT_DEPTH: 2;
  REL_DEPTH: 2;
  -- cycles from the decide stage to the peer row and seen word writes
  WRITE_DELAY: 1;

  -- forwarding the specification states
  PEER_BYPASS: true;
  WORD_BYPASS: true;
  ALLOC_KEY_BYPASS: true;
  INBOUND_BYPASS: true;
  BUCKET_ROW_BYPASS: true;
  ABORT_INCARNATION: true;
  -- the write that lands in the cycle of the read is forwarded as well
  LANDED_BYPASS: true;
  -- landed writes wait in a buffer of this many entries in front of the peer
  -- rows and again in front of the seen words, and a read takes the buffered
  -- data of its address in place of the RAM. Each peer is a half of its own.
  POSTED_DEPTH: 2;
  BUFFER_BYPASS: true;
  -- peer 1 sends single-packet messages below this MSN only, and the MSNs of
  -- the last word are single-packet messages
  PEER1_SINGLE: true;
  PEER1_MSNS: 1;

type
  peer_t: 0..PEERS-1;
  slot_t: 0..SLOTS-1;
  msn_t: 0..MSNS-1;
  base_t: 0..MSNS / WORD;
  index_t: 0..WORDS-1;
  bit_t: 0..WORD-1;
  inc_t: 1..INCS;
  row_inc_t: 0..INCS;
  way_t: 0..WAYS-1;
  loc_t: 0..WAYS;             -- WAYS is the CAM entry
  packet_t: 0..1;
  delay_t: 0..WRITE_DELAY-1;

  kind_t: enum { PKT0, PKT1, SINGLE, ABORT };

  header_t: record
    src: peer_t;
    msn: msn_t;
    inc: inc_t;
    kind: kind_t;
    hole: boolean;
  end;

  word_t: array [bit_t] of boolean;

  row_t: record
    inc: row_inc_t;
    base: base_t;
    full: array [index_t] of boolean;
    current: array [index_t] of boolean;
  end;

  -- the window as the specification states it, kept by MSN
  window_t: record
    inc: row_inc_t;
    base: base_t;
    seen: array [msn_t] of boolean;
  end;

  write_t: record
    valid: boolean;
    src: peer_t;
    row: row_t;
    word_valid: boolean;
    index: index_t;
    word: word_t;
  end;

  entry_t: record
    valid: boolean;
    src: peer_t;
    msn: msn_t;
    inc: inc_t;
    slot: slot_t;
  end;

  bucket_t: array [way_t] of entry_t;

  result_t: enum { R_STALE, R_HIT, R_NEW, R_NO_ROOM, R_ACK_OK, R_BUSY_WINDOW, R_DELIVER, R_ABORT_HIT,
                   R_ABORT_MISS, R_DELETE, R_DELETE_MISS };

  decision_t: record
    result: result_t;
    slot: slot_t;
    loc: loc_t;
    bucket: bucket_t;
    marked: boolean;
  end;

  cstage_t: record
    valid: boolean;
    release: boolean;
    header: header_t;
    rel_slot: slot_t;
    rel_loc: loc_t;
    row: row_t;
    word: word_t;
    bucket: bucket_t;
  end;

  iop_kind_t: enum { I_NEW, I_DATA, I_ABORT };

  iop_t: record
    kind: iop_kind_t;
    slot: slot_t;
    loc: loc_t;
    src: peer_t;
    msn: msn_t;
    inc: inc_t;
    packet: packet_t;
  end;

  irow_t: record
    active: boolean;
    src: peer_t;
    msn: msn_t;
    inc: inc_t;
    loc: loc_t;
    bits: array [packet_t] of boolean;
  end;

  istage_t: record
    valid: boolean;
    op: iop_t;
    row: irow_t;
  end;

  release_t: record
    slot: slot_t;
    loc: loc_t;
  end;

  ghost_t: enum { G_NONE, G_LIVE, G_DONE };

var
  peer_ram: array [peer_t] of row_t;
  seen_ram: array [peer_t] of array [index_t] of word_t;
  bucket_ram: bucket_t;
  cam: entry_t;
  slot_free: array [slot_t] of boolean;
  stage: cstage_t;

  -- peer row and seen word writes decided but not landed, youngest first, and
  -- the one that landed at the end of the last cycle
  pending: array [delay_t] of write_t;
  landed: write_t;

  -- posted writes, at most one entry for each address
  row_held: array [peer_t] of boolean;
  row_buf: array [peer_t] of row_t;
  word_held: array [peer_t] of array [index_t] of boolean;
  word_buf: array [peer_t] of array [index_t] of word_t;

  -- what the previous cycle's decide stage wrote to the lookup, for its bypasses
  fw_alloc_valid: boolean;
  fw_alloc_loc: loc_t;
  fw_bucket_valid: boolean;

  iop_queue: array [0..IOP_DEPTH-1] of iop_t;
  iop_count: 0..IOP_DEPTH;
  rel_queue: array [0..REL_DEPTH-1] of release_t;
  rel_count: 0..REL_DEPTH;
  ctl_count: 0..CTL_DEPTH;
  out_count: 0..OUT_DEPTH;

  irows: array [slot_t] of irow_t;
  istage: istage_t;
  ifw_valid: boolean;
  ifw_slot: slot_t;

  window: array [peer_t] of window_t;
  ghost: array [peer_t] of array [msn_t] of array [inc_t] of ghost_t;

function newer(a: inc_t; b: row_inc_t): boolean;
begin
  return b = 0 | a > b;
end;

function word_index(msn: msn_t): index_t;
begin
  return (msn / WORD) % WORDS;
end;

-- window by MSN

function window_position(w: window_t; msn: msn_t): result_t;
begin
  if msn < w.base * WORD then
    return R_ACK_OK;
  elsif msn >= (w.base + WORDS) * WORD then
    return R_BUSY_WINDOW;
  elsif w.seen[msn] then
    return R_ACK_OK;
  else
    return R_NEW;
  endif;
end;

procedure window_advance(var w: window_t);
begin
  while w.base < MSNS / WORD & (forall b: bit_t do w.seen[w.base * WORD + b] endforall) do
    w.base := w.base + 1;
  endwhile;
end;

procedure window_mark(var w: window_t; msn: msn_t);
begin
  if window_position(w, msn) != R_BUSY_WINDOW then
    w.seen[msn] := true;
  endif;
  window_advance(w);
end;

procedure window_skip(var w: window_t);
begin
  for b: bit_t do
    w.seen[w.base * WORD + b] := true;
  endfor;
  window_advance(w);
end;

procedure window_reset(var w: window_t; inc: inc_t);
begin
  w.inc := inc;
  w.base := 0;
  for m: msn_t do
    w.seen[m] := false;
  endfor;
end;

-- window by word: a word whose current bit is clear reads as zero

function stored_seen(row: row_t; word: word_t; msn: msn_t): boolean;
begin
  return row.full[word_index(msn)] | (row.current[word_index(msn)] & word[msn % WORD]);
end;

function row_position(row: row_t; word: word_t; msn: msn_t): result_t;
begin
  if msn < row.base * WORD then
    return R_ACK_OK;
  elsif msn >= (row.base + WORDS) * WORD then
    return R_BUSY_WINDOW;
  elsif stored_seen(row, word, msn) then
    return R_ACK_OK;
  else
    return R_NEW;
  endif;
end;

procedure row_advance(var row: row_t);
begin
  while row.base < MSNS / WORD & row.full[row.base % WORDS] do
    row.full[row.base % WORDS] := false;
    row.current[row.base % WORDS] := false;
    row.base := row.base + 1;
  endwhile;
end;

-- marks msn in the row and in its word, which must be the header's own word
procedure row_mark(var row: row_t; var word: word_t; var word_written: boolean; msn: msn_t);
var
  index: index_t;
begin
  if row_position(row, word, msn) = R_BUSY_WINDOW | msn < row.base * WORD then
    return;
  endif;
  index := word_index(msn);
  if !row.current[index] then
    for b: bit_t do
      word[b] := false;
    endfor;
  endif;
  word[msn % WORD] := true;
  row.current[index] := true;
  word_written := true;
  if forall b: bit_t do word[b] endforall then
    row.full[index] := true;
  endif;
  row_advance(row);
end;

procedure row_skip(var row: row_t);
begin
  row.full[row.base % WORDS] := true;
  row_advance(row);
end;

procedure row_reset(var row: row_t; inc: inc_t);
begin
  row.inc := inc;
  row.base := 0;
  for i: index_t do
    row.full[i] := false;
    row.current[i] := false;
  endfor;
end;

-- the peer row and seen word as committed: the RAM under the buffered writes
-- and every write not yet landed
function committed_row(src: peer_t): row_t;
begin
  for d: delay_t do
    if pending[d].valid & pending[d].src = src then
      return pending[d].row;
    endif;
  endfor;
  if row_held[src] then
    return row_buf[src];
  endif;
  return peer_ram[src];
end;

function committed_word(src: peer_t; index: index_t): word_t;
begin
  for d: delay_t do
    if pending[d].valid & pending[d].word_valid & pending[d].src = src & pending[d].index = index then
      return pending[d].word;
    endif;
  endfor;
  if word_held[src][index] then
    return word_buf[src][index];
  endif;
  return seen_ram[src][index];
end;

function rows_held(): 0..PEERS;
var
  count: 0..PEERS;
begin
  count := 0;
  for p: peer_t do
    if row_held[p] then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function words_held(): 0..PEERS * WORDS;
var
  count: 0..PEERS * WORDS;
begin
  count := 0;
  for p: peer_t do
    for i: index_t do
      if word_held[p][i] then
        count := count + 1;
      endif;
    endfor;
  endfor;
  return count;
end;

function matches(entry: entry_t; header: header_t): boolean;
begin
  return entry.valid & entry.src = header.src & entry.msn = header.msn & entry.inc = header.inc;
end;

-- lookup and allocation, from the window result and the bucket the stage sees
function decide(op: cstage_t; position: result_t; bucket_in: bucket_t; cam_in: entry_t;
                alloc_valid: boolean; alloc: entry_t; alloc_loc: loc_t): decision_t;
var
  d: decision_t;
  h: header_t;
  found: boolean;
begin
  d.bucket := bucket_in;
  d.slot := 0;
  d.loc := 0;
  d.marked := false;

  if op.release then
    if op.rel_loc = WAYS then
      if cam_in.valid & cam_in.slot = op.rel_slot then
        d.result := R_DELETE;
      else
        d.result := R_DELETE_MISS;
      endif;
    elsif bucket_in[op.rel_loc].valid & bucket_in[op.rel_loc].slot = op.rel_slot then
      d.result := R_DELETE;
      d.bucket[op.rel_loc].valid := false;
      undefine d.bucket[op.rel_loc].src;
      undefine d.bucket[op.rel_loc].msn;
      undefine d.bucket[op.rel_loc].inc;
      undefine d.bucket[op.rel_loc].slot;
    else
      d.result := R_DELETE_MISS;
    endif;
    d.slot := op.rel_slot;
    d.loc := op.rel_loc;
    return d;
  endif;

  h := op.header;

  found := false;
  if h.kind != SINGLE then
    for w: way_t do
      if !found & matches(bucket_in[w], h) then
        found := true;
        d.slot := bucket_in[w].slot;
        d.loc := w;
      endif;
    endfor;
    if !found & CAM_ON & matches(cam_in, h) then
      found := true;
      d.slot := cam_in.slot;
      d.loc := WAYS;
    endif;
    if !found & alloc_valid & matches(alloc, h) then
      found := true;
      d.slot := alloc.slot;
      d.loc := alloc_loc;
    endif;
  endif;

  if h.kind = ABORT then
    if found then
      d.result := R_ABORT_HIT;
    else
      d.result := R_ABORT_MISS;
    endif;
    d.marked := position = R_NEW | position = R_ACK_OK;
    return d;
  endif;

  if position = R_STALE then
    d.result := R_STALE;
    return d;
  endif;

  if found then
    d.result := R_HIT;
    return d;
  endif;

  d.result := position;
  if d.result != R_NEW then
    return d;
  endif;
  if h.kind = SINGLE then
    d.result := R_DELIVER;
    return d;
  endif;

  -- a free slot and a free place, bucket first
  found := false;
  for s: slot_t do
    if slot_free[s] then
      if !found then
        found := true;
        d.slot := s;
      endif;
    endif;
  endfor;
  if !found then
    d.result := R_NO_ROOM;
    return d;
  endif;
  found := false;
  for w: way_t do
    if !found & !bucket_in[w].valid then
      found := true;
      d.loc := w;
    endif;
  endfor;
  if !found & CAM_ON & !cam_in.valid then
    found := true;
    d.loc := WAYS;
  endif;
  if !found then
    d.result := R_NO_ROOM;
    return d;
  endif;
  d.result := R_NEW;
  if d.loc < WAYS then
    d.bucket[d.loc].valid := true;
    d.bucket[d.loc].src := h.src;
    d.bucket[d.loc].msn := h.msn;
    d.bucket[d.loc].inc := h.inc;
    d.bucket[d.loc].slot := d.slot;
  endif;
  return d;
end;

function same_decision(a: decision_t; b: decision_t): boolean;
begin
  if a.result != b.result then
    return false;
  endif;
  if (a.result = R_HIT | a.result = R_NEW | a.result = R_ABORT_HIT) & (a.slot != b.slot | a.loc != b.loc) then
    return false;
  endif;
  return true;
end;

procedure push_iop(kind: iop_kind_t; slot: slot_t; loc: loc_t; h: header_t);
begin
  assert iop_count < IOP_DEPTH "operation queue overflow after admission";
  iop_queue[iop_count].kind := kind;
  iop_queue[iop_count].slot := slot;
  iop_queue[iop_count].loc := loc;
  iop_queue[iop_count].src := h.src;
  iop_queue[iop_count].msn := h.msn;
  iop_queue[iop_count].inc := h.inc;
  if h.kind = PKT1 then
    iop_queue[iop_count].packet := 1;
  else
    iop_queue[iop_count].packet := 0;
  endif;
  iop_count := iop_count + 1;
end;

procedure push_ctl();
begin
  assert ctl_count < CTL_DEPTH "control queue overflow after admission";
  ctl_count := ctl_count + 1;
end;

-- the incarnation and window rules applied to the MSN window, for the reference
procedure window_header(var w: window_t; h: header_t; var position: result_t);
begin
  if h.kind = ABORT & !ABORT_INCARNATION then
    position := window_position(w, h.msn);
    return;
  endif;
  if newer(h.inc, w.inc) then
    window_reset(w, h.inc);
  elsif h.inc != w.inc then
    position := R_STALE;
    return;
  endif;
  position := window_position(w, h.msn);
  if position = R_BUSY_WINDOW & h.hole then
    window_skip(w);
    position := window_position(w, h.msn);
  endif;
end;

-- the same rules on the stored row and word
procedure row_header(var row: row_t; var word: word_t; h: header_t; var position: result_t);
begin
  if h.kind = ABORT & !ABORT_INCARNATION then
    position := row_position(row, word, h.msn);
    return;
  endif;
  if newer(h.inc, row.inc) then
    row_reset(row, h.inc);
  elsif h.inc != row.inc then
    position := R_STALE;
    return;
  endif;
  position := row_position(row, word, h.msn);
  if position = R_BUSY_WINDOW & h.hole then
    row_skip(row);
    position := row_position(row, word, h.msn);
  endif;
end;

procedure pending_push(write: write_t);
begin
  landed := pending[WRITE_DELAY - 1];
  if landed.valid then
    if !row_held[landed.src] & rows_held() >= POSTED_DEPTH then
      error "peer row write buffer overflow";
    endif;
    row_held[landed.src] := true;
    row_buf[landed.src] := landed.row;
    -- the RAM row under a buffered write is stale, and only a read that
    -- misses the buffer can take it
    undefine peer_ram[landed.src];
    if landed.word_valid then
      if !word_held[landed.src][landed.index] & words_held() >= POSTED_DEPTH then
        error "seen word write buffer overflow";
      endif;
      word_held[landed.src][landed.index] := true;
      word_buf[landed.src][landed.index] := landed.word;
      undefine seen_ram[landed.src][landed.index];
    endif;
  endif;
  for d: delay_t do
    if d > 0 then
      pending[WRITE_DELAY - d] := pending[WRITE_DELAY - 1 - d];
    endif;
  endfor;
  pending[0] := write;
end;

-- decide stage of the classifier. The window decision from the read data and
-- the forwarded writes must equal the decision of the MSN window, and the
-- lookup decision must equal the one the committed tables give.
procedure classifier_decide();
var
  row_view: row_t;
  word_view: word_t;
  bucket_view: bucket_t;
  seen_d: decision_t;
  ref_d: decision_t;
  h: header_t;
  alloc_valid: boolean;
  alloc: entry_t;
  alloc_loc: loc_t;
  bucket_valid: boolean;
  bucket_row: bucket_t;
  row_taken: boolean;
  word_taken: boolean;
  position: result_t;
  ref_position: result_t;
  write: write_t;
  word_written: boolean;
  index: index_t;
begin
  alloc_valid := fw_alloc_valid;
  bucket_valid := fw_bucket_valid;
  alloc := cam;
  alloc_loc := 0;
  if alloc_valid then
    alloc_loc := fw_alloc_loc;
    if alloc_loc < WAYS then
      alloc := bucket_ram[alloc_loc];
    endif;
  endif;
  if bucket_valid then
    bucket_row := bucket_ram;
  endif;
  fw_alloc_valid := false;
  undefine fw_alloc_loc;
  fw_bucket_valid := false;

  undefine write;
  write.valid := false;

  if !stage.valid then
    pending_push(write);
    return;
  endif;

  bucket_view := stage.bucket;
  if BUCKET_ROW_BYPASS & bucket_valid then
    bucket_view := bucket_row;
  endif;

  if stage.release then
    seen_d := decide(stage, R_STALE, bucket_view, cam, false, cam, 0);
    ref_d := decide(stage, R_STALE, bucket_ram, cam, false, cam, 0);
    if !same_decision(seen_d, ref_d) then
      error "stale read: the pipeline decided otherwise than the committed state gives";
    endif;
    if seen_d.result = R_DELETE then
      if stage.rel_loc = WAYS then
        cam.valid := false;
        undefine cam.src;
        undefine cam.msn;
        undefine cam.inc;
        undefine cam.slot;
      else
        bucket_ram := seen_d.bucket;
        fw_bucket_valid := true;
      endif;
    endif;
    -- the slot returns to the free list after its entry is gone
    slot_free[stage.rel_slot] := true;
    pending_push(write);
    return;
  endif;

  -- peer row and seen word: read data, then the youngest write in flight for the peer or the word
  h := stage.header;
  index := word_index(h.msn);
  row_view := stage.row;
  word_view := stage.word;
  row_taken := false;
  word_taken := false;
  for d: delay_t do
    if pending[d].valid & pending[d].src = h.src then
      if PEER_BYPASS & !row_taken then
        row_view := pending[d].row;
        row_taken := true;
      endif;
      if WORD_BYPASS & !word_taken & pending[d].word_valid & pending[d].index = index then
        word_view := pending[d].word;
        word_taken := true;
      endif;
    endif;
  endfor;
  if LANDED_BYPASS & landed.valid & landed.src = h.src then
    if PEER_BYPASS & !row_taken then
      row_view := landed.row;
    endif;
    if WORD_BYPASS & !word_taken & landed.word_valid & landed.index = index then
      word_view := landed.word;
    endif;
  endif;

  row_header(row_view, word_view, h, position);
  window_header(window[h.src], h, ref_position);
  if position != ref_position then
    error "stale read: the stored window decided otherwise than the MSN window";
  endif;

  seen_d := decide(stage, position, bucket_view, cam, ALLOC_KEY_BYPASS & alloc_valid, alloc, alloc_loc);
  ref_d := decide(stage, ref_position, bucket_ram, cam, false, cam, 0);
  if !same_decision(seen_d, ref_d) then
    error "stale read: the pipeline decided otherwise than the committed state gives";
  endif;

  -- mark and write back
  word_written := false;
  if seen_d.result = R_NEW | seen_d.result = R_DELIVER | seen_d.marked then
    row_mark(row_view, word_view, word_written, h.msn);
    window_mark(window[h.src], h.msn);
  endif;
  if seen_d.result != R_STALE then
    write.valid := true;
    write.src := h.src;
    write.row := row_view;
    write.word_valid := word_written;
    if word_written then
      write.index := index;
      write.word := word_view;
    endif;
  endif;
  pending_push(write);

  switch seen_d.result
  case R_HIT:
    push_iop(I_DATA, seen_d.slot, seen_d.loc, h);
  case R_ABORT_HIT:
    push_iop(I_ABORT, seen_d.slot, seen_d.loc, h);
  case R_ABORT_MISS:
    if seen_d.marked & ghost[h.src][h.msn][h.inc] = G_NONE then
      ghost[h.src][h.msn][h.inc] := G_DONE;
    endif;
  case R_NEW:
    if seen_d.loc = WAYS then
      assert !cam.valid "allocation overwrote a live CAM entry";
      cam.valid := true;
      cam.src := h.src;
      cam.msn := h.msn;
      cam.inc := h.inc;
      cam.slot := seen_d.slot;
    else
      assert !bucket_ram[seen_d.loc].valid "allocation overwrote a live bucket entry";
      bucket_ram := seen_d.bucket;
      fw_bucket_valid := true;
    endif;
    slot_free[seen_d.slot] := false;
    fw_alloc_valid := true;
    fw_alloc_loc := seen_d.loc;
    assert ghost[h.src][h.msn][h.inc] = G_NONE "a message was allocated twice";
    ghost[h.src][h.msn][h.inc] := G_LIVE;
    push_iop(I_NEW, seen_d.slot, seen_d.loc, h);
  case R_ACK_OK:
    assert ghost[h.src][h.msn][h.inc] != G_LIVE "ACK OK for a message that is still being received";
    push_ctl();
  case R_DELIVER:
    assert ghost[h.src][h.msn][h.inc] = G_NONE "a message was delivered twice";
    ghost[h.src][h.msn][h.inc] := G_DONE;
    push_ctl();
  case R_NO_ROOM, R_BUSY_WINDOW:
    push_ctl();
  else
  endswitch;
end;

function same_irow(a: irow_t; b: irow_t): boolean;
begin
  if a.active != b.active then
    return false;
  endif;
  if !a.active then
    return true;
  endif;
  return a.src = b.src & a.msn = b.msn & a.inc = b.inc & a.loc = b.loc & a.bits[0] = b.bits[0] & a.bits[1] = b.bits[1];
end;

-- decide stage of the inbound state
procedure inbound_decide();
var
  row: irow_t;
  op: iop_t;
  done: boolean;
begin
  if !istage.valid then
    ifw_valid := false;
    undefine ifw_slot;
    return;
  endif;
  op := istage.op;
  row := istage.row;
  if INBOUND_BYPASS & ifw_valid then
    if ifw_slot = op.slot then
      row := irows[op.slot];
    endif;
  endif;
  if !same_irow(row, irows[op.slot]) then
    error "stale read: inbound row differs from the committed row";
  endif;

  done := false;
  if op.kind = I_NEW then
    assert !row.active "slot reused while its inbound row is live";
    row.active := true;
    row.src := op.src;
    row.msn := op.msn;
    row.inc := op.inc;
    row.loc := op.loc;
    row.bits[0] := false;
    row.bits[1] := false;
    row.bits[op.packet] := true;
  elsif row.active then
    if row.src != op.src | row.msn != op.msn | row.inc != op.inc then
      error "an operation reached the slot of another message";
    endif;
    if op.kind = I_DATA then
      row.bits[op.packet] := true;
    else
      done := true;
    endif;
  endif;
  if row.active & row.bits[0] & row.bits[1] then
    done := true;
  endif;

  if done then
    assert rel_count < REL_DEPTH "release queue overflow after admission";
    assert out_count < OUT_DEPTH "inbound output overflow after admission";
    rel_queue[rel_count].slot := op.slot;
    rel_queue[rel_count].loc := row.loc;
    rel_count := rel_count + 1;
    out_count := out_count + 1;
    ghost[row.src][row.msn][row.inc] := G_DONE;
    row.active := false;
    undefine row.src;
    undefine row.msn;
    undefine row.inc;
    undefine row.loc;
    undefine row.bits;
  endif;
  irows[op.slot] := row;
  ifw_valid := true;
  ifw_slot := op.slot;
end;

-- one clock cycle; admissions read the RAMs before the decide stages write them
procedure cycle(offer: boolean; h: header_t);
var
  admit_release: boolean;
  admit_header: boolean;
  admit_inbound: boolean;
  in_flight: 0..1;
  inbound_flight: 0..1;
  writers: 0..WRITE_DELAY + 1;
  drained: boolean;
  busy: boolean;
  next_stage: cstage_t;
  next_istage: istage_t;
begin
  -- classifier admission, releases first and never held by an output
  admit_release := rel_count > 0;
  in_flight := 0;
  if stage.valid & !stage.release then
    in_flight := 1;
  endif;
  -- a header may write both tables, so it waits for room in both buffers for
  -- itself and the writes of the headers ahead of it
  writers := in_flight;
  for d: delay_t do
    if pending[d].valid then
      writers := writers + 1;
    endif;
  endfor;
  admit_header := !admit_release & offer & IOP_DEPTH - iop_count > in_flight & CTL_DEPTH - ctl_count > in_flight
                  & rows_held() + writers < POSTED_DEPTH & words_held() + writers < POSTED_DEPTH;
  undefine next_stage;
  next_stage.valid := admit_release | admit_header;
  if admit_release then
    next_stage.release := true;
    next_stage.rel_slot := rel_queue[0].slot;
    next_stage.rel_loc := rel_queue[0].loc;
    next_stage.bucket := bucket_ram;
  elsif admit_header then
    next_stage.release := false;
    next_stage.header := h;
    next_stage.row := peer_ram[h.src];
    next_stage.word := seen_ram[h.src][word_index(h.msn)];
    if BUFFER_BYPASS & row_held[h.src] then
      next_stage.row := row_buf[h.src];
    endif;
    if BUFFER_BYPASS & word_held[h.src][word_index(h.msn)] then
      next_stage.word := word_buf[h.src][word_index(h.msn)];
    endif;
    next_stage.bucket := bucket_ram;
  endif;

  -- each peer's half of each table writes one buffered entry unless it is read
  for p: peer_t do
    busy := false;
    if admit_header then
      busy := h.src = p;
    endif;
    if row_held[p] & !busy then
      peer_ram[p] := row_buf[p];
      row_held[p] := false;
      undefine row_buf[p];
    endif;
    drained := false;
    for i: index_t do
      if !drained & word_held[p][i] & !busy then
        seen_ram[p][i] := word_buf[p][i];
        word_held[p][i] := false;
        undefine word_buf[p][i];
        drained := true;
      endif;
    endfor;
  endfor;

  -- inbound admission with room for what is in flight
  inbound_flight := 0;
  if istage.valid then
    inbound_flight := 1;
  endif;
  admit_inbound := iop_count > 0 & OUT_DEPTH - out_count > inbound_flight & REL_DEPTH - rel_count > inbound_flight;
  undefine next_istage;
  next_istage.valid := admit_inbound;
  if admit_inbound then
    next_istage.op := iop_queue[0];
    next_istage.row := irows[iop_queue[0].slot];
  endif;

  -- queue heads leave before the decide stages push behind them
  if admit_release then
    for i: 0..REL_DEPTH-1 do
      if i < REL_DEPTH - 1 then
        rel_queue[i] := rel_queue[i + 1];
      endif;
    endfor;
    undefine rel_queue[REL_DEPTH - 1];
    rel_count := rel_count - 1;
  endif;
  if admit_inbound then
    for i: 0..IOP_DEPTH-2 do
      iop_queue[i] := iop_queue[i + 1];
    endfor;
    undefine iop_queue[IOP_DEPTH - 1];
    iop_count := iop_count - 1;
  endif;

  classifier_decide();
  inbound_decide();

  -- only a header read this cycle can need the write that has just landed
  if !next_stage.valid | next_stage.release then
    undefine landed;
    landed.valid := false;
  endif;

  stage := next_stage;
  istage := next_istage;
end;

startstate
begin
  for p: peer_t do
    peer_ram[p].inc := 0;
    peer_ram[p].base := 0;
    for i: index_t do
      peer_ram[p].full[i] := false;
      peer_ram[p].current[i] := false;
      -- the seen RAM is never initialized; all ones is the content that shows a missed current bit
      for b: bit_t do
        seen_ram[p][i][b] := true;
      endfor;
    endfor;
    window[p].inc := 0;
    window[p].base := 0;
    for m: msn_t do
      window[p].seen[m] := false;
      for i: inc_t do
        ghost[p][m][i] := G_NONE;
      endfor;
    endfor;
  endfor;
  undefine bucket_ram;
  for w: way_t do
    bucket_ram[w].valid := false;
  endfor;
  undefine cam;
  cam.valid := false;
  for s: slot_t do
    slot_free[s] := true;
    undefine irows[s];
    irows[s].active := false;
  endfor;
  undefine stage;
  stage.valid := false;
  undefine istage;
  istage.valid := false;
  undefine pending;
  for d: delay_t do
    pending[d].valid := false;
  endfor;
  undefine landed;
  landed.valid := false;
  undefine row_buf;
  undefine word_buf;
  for p: peer_t do
    row_held[p] := false;
    for i: index_t do
      word_held[p][i] := false;
    endfor;
  endfor;
  fw_alloc_valid := false;
  undefine fw_alloc_loc;
  fw_bucket_valid := false;
  undefine iop_queue;
  iop_count := 0;
  undefine rel_queue;
  rel_count := 0;
  ctl_count := 0;
  out_count := 0;
  ifw_valid := false;
  undefine ifw_slot;
end;

ruleset src: peer_t; msn: msn_t; inc: inc_t; kind: kind_t; hole: boolean do
  rule "header offered"
    (src = 0 | (inc = 1 & kind = SINGLE & msn < PEER1_MSNS & PEER1_SINGLE) | (inc = 1 & !PEER1_SINGLE))
    & ((kind = SINGLE) = (msn % 2 = 1 | msn >= MSNS - WORD)) & (!hole | msn >= WORDS * WORD)
  ==>
  var
    h: header_t;
  begin
    h.src := src;
    h.msn := msn;
    h.inc := inc;
    h.kind := kind;
    h.hole := hole;
    cycle(true, h);
  end;
end;

rule "no header"
  true
==>
var
  h: header_t;
begin
  undefine h;
  cycle(false, h);
end;

-- the environment takes outputs between cycles, at any time
rule "control packet taken"
  ctl_count > 0
==>
begin
  ctl_count := ctl_count - 1;
end;

rule "inbound output taken"
  out_count > 0
==>
begin
  out_count := out_count - 1;
end;

function entries_unique(): boolean;
var
  a: entry_t;
  b: entry_t;
begin
  for i: loc_t do
    for j: loc_t do
      if i < j then
        if i = WAYS then
          a := cam;
        else
          a := bucket_ram[i];
        endif;
        if j = WAYS then
          b := cam;
        else
          b := bucket_ram[j];
        endif;
        if (i = WAYS | j = WAYS) & !CAM_ON then
        elsif a.valid & b.valid then
          if a.src = b.src & a.msn = b.msn & a.inc = b.inc then
            return false;
          endif;
          if a.slot = b.slot then
            return false;
          endif;
        endif;
      endif;
    endfor;
  endfor;
  return true;
end;

function slots_held(): boolean;
begin
  for w: way_t do
    if bucket_ram[w].valid & slot_free[bucket_ram[w].slot] then
      return false;
    endif;
  endfor;
  if cam.valid & slot_free[cam.slot] then
    return false;
  endif;
  return true;
end;

function storage_is_window(): boolean;
var
  row: row_t;
begin
  for p: peer_t do
    row := committed_row(p);
    if row.inc != window[p].inc | row.base != window[p].base then
      return false;
    endif;
    for m: msn_t do
      if row_position(row, committed_word(p, word_index(m)), m) != window_position(window[p], m) then
        return false;
      endif;
    endfor;
  endfor;
  return true;
end;

invariant "no message holds two entries, no slot holds two entries"
  entries_unique();

invariant "a slot is never free while its entry is live"
  slots_held();

invariant "the committed peer rows and seen words hold the MSN window"
  storage_is_window();

-- a deadlock of the two pipelines shows as a state whose every transition leads back
-- to itself, which the checker's stuttering deadlock detection reports
