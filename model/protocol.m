-- message protocol between one sender and one receiver

const
  NMSG : 2;
  MAXPKT : 2;
  BIG_LENGTH : 2;
  UNSCHED : 1;
  WORD : 2;
  RSLOTS : 1;
  CHAN_TO_R : 2;
  CHAN_TO_S : 1;
  DUPS : 1;
  BUSY_LIMIT : 2;
  ATTEMPTS : 3;
  INC_FIRST : 1;
  INC_SECOND : 2;
  MAXMSN : 3;
  LASTWORD : 2;

  -- rule choices; false brings back the rule a finding replaced
  REFUSED_STAY_UNSEEN : true;
  DATA_SLOT_INC : true;
  STALE_UNKNOWN_DROP : true;
  PROBE_EVERY_MSN : true;
  NOT_SENT_REGRANTS : true;
  PROBE_NO_RESEND : true;
  ECHO_INC_LOOKUP : true;
  ABORT_INCARNATION : true;
  ABORTED_SLOT_ACKS : true;
  NO_ROOM_ONLY_COUNTS : true;
  REFUSAL_ATTEMPT : true;
  FINAL_PROBE : true;
  -- the attempt never returns to 0, the attempt of every RESEND from a slot
  ATTEMPT_SKIPS_ZERO : true;
  FORCED_PASS : true;
  -- the backoff outlasts every packet of the refused attempt, copies included
  LATE_COPIES_GONE : true;
  -- two guard times fit in RESEND_TIMEOUT, so a pass finds settled every
  -- packet sent before the previous RESEND reached the sender
  GUARD_IN_TIMEOUT : true;
  -- a PROBE that may have overtaken its packets is answered UNSEEN, and only
  -- one in line with them finds them LOST and starts the message again
  IN_LINE_PROBE : true;

  -- size choices: resets of either end in one trace, and whether the
  -- liveness property is checked from a start state without give-up
  RESETS : 0;
  CHECK_LIVENESS : true;
  -- messages that hold an MSN at the sender at once, and whether the sender
  -- starts without the receiver's incarnation; two at once with a duplication
  -- or a reset run past the time limit, so only protocol_overlap and
  -- protocol3 raise it
  MAX_LIVE : 1;
  FIRST_CONTACT : true;

type
  msg_t : scalarset(NMSG);
  msn_t : 0..MAXMSN;
  word_t : 0..LASTWORD;
  inc_t : 0..2;
  pkt_t : 0..MAXPKT-1;
  off_t : 0..MAXPKT;
  len_t : 1..MAXPKT;
  attempt_t : 0..ATTEMPTS-1;
  rslot_t : 0..RSLOTS-1;
  bit_t : 0..WORD-1;
  to_r_t : scalarset(CHAN_TO_R);
  to_s_t : scalarset(CHAN_TO_S);

  kind_t : enum { DATA, GRANT, RESEND, ACK, BUSY };
  code_t : enum { NO_CODE, ACK_OK, ACK_ABORTED, ACK_UNKNOWN,
                  BUSY_NO_ROOM, BUSY_WINDOW, BUSY_WAITING, BUSY_NOT_SENT,
                  RESEND_UNSEEN, RESEND_LOST };
  status_t : enum { ST_OK, ST_TIMEOUT, ST_PEER_ABORTED, ST_PEER_RESET, ST_NO_ROOM, ST_LOST };
  phase_t : enum { SENDING, BACKOFF, FINAL_BACKOFF, FINAL, ENDED };
  slot_state_t : enum { FREE, ACTIVE, TOMBSTONE, RELEASING };

  packet_t : record
    kind : kind_t;
    code : code_t;
    receiver : boolean;
    probe : boolean;
    src_inc : inc_t;
    dst_inc : inc_t;
    echo_inc : inc_t;
    msn : msn_t;
    handle : msg_t;
    offset : off_t;
    length : off_t;
    attempt : attempt_t;
    refused : boolean;
    -- a PROBE in line with its message's packets
    in_line : boolean;
    -- ghosts: a pass issued while a clipped packet of its message was missing,
    -- and, under the rule without PROBEs in line, a RESEND that answers a
    -- PROBE of an unseen MSN
    after_clip : boolean;
    stateless : boolean;
  end;

  entry_t : record
    valid : boolean;
    pkt : packet_t;
  end;

  outbound_t : record
    phase : phase_t;
    ok : boolean;
    has_msn : boolean;
    msn : msn_t;
    inc : inc_t;
    sent : off_t;
    settled : off_t;
    owed : off_t;
    grant : off_t;
    resend : array [pkt_t] of boolean;
    refusals : 0..BUSY_LIMIT;
    attempt : attempt_t;
    -- the next PROBE goes in line
    in_line : boolean;
  end;

  inbound_t : record
    state : slot_state_t;
    msn : msn_t;
    inc : inc_t;
    handle : msg_t;
    bits : array [pkt_t] of boolean;
    grant : off_t;
  end;

var
  to_r : array [to_r_t] of entry_t;
  to_s : array [to_s_t] of entry_t;
  dups_left : 0..DUPS;

  -- sender
  length : array [msg_t] of len_t;
  outbound : array [msg_t] of outbound_t;
  s_inc : inc_t;
  known_inc : inc_t;
  next_msn : msn_t;

  -- receiver, window of one word
  r_inc : inc_t;
  resets_left : 0..RESETS;
  row_inc : inc_t;
  base_word : word_t;
  seen : array [bit_t] of boolean;
  inbound : array [rslot_t] of inbound_t;

  -- ghosts
  delivered : array [msg_t] of 0..1;
  closed : array [msg_t] of boolean;
  refused_end : array [msg_t] of boolean;
  clip_pending : array [msg_t] of off_t;
  clip_seen : array [msg_t] of boolean;
  may_fail : boolean;
  rest : boolean;

function min_off(a : off_t; b : off_t) : off_t;
begin
  if a < b then return a; else return b; end;
end;

function max_off(a : off_t; b : off_t) : off_t;
begin
  if a > b then return a; else return b; end;
end;

function unsched(m : msg_t) : off_t;
begin
  return min_off(length[m], UNSCHED);
end;

function tx_credit(m : msg_t) : off_t;
begin
  return max_off(unsched(m), outbound[m].grant);
end;

function rx_credit(s : rslot_t) : off_t;
begin
  return max_off(unsched(inbound[s].handle), inbound[s].grant);
end;

-- channels

procedure send_to_r(p : packet_t);
begin
  for i : to_r_t do
    if !to_r[i].valid then
      to_r[i].valid := true;
      to_r[i].pkt := p;
      return;
    end;
  end;
  -- a full channel loses the packet
end;

procedure send_to_s(p : packet_t);
begin
  for i : to_s_t do
    if !to_s[i].valid then
      to_s[i].valid := true;
      to_s[i].pkt := p;
      return;
    end;
  end;
end;

function new_packet(kind : kind_t; code : code_t; receiver : boolean) : packet_t;
var p : packet_t;
begin
  undefine p;
  p.kind := kind;
  p.code := code;
  p.receiver := receiver;
  p.probe := false;
  p.in_line := false;
  p.after_clip := false;
  p.stateless := false;
  return p;
end;

-- a RESEND may name only packets that are no longer in flight toward the receiver
function data_in_flight(m : msg_t; msn : msn_t; inc : inc_t; first : off_t; last : off_t) : boolean;
begin
  return exists i : to_r_t do
    to_r[i].valid & to_r[i].pkt.kind = DATA & !to_r[i].pkt.probe & to_r[i].pkt.handle = m &
    to_r[i].pkt.msn = msn & to_r[i].pkt.src_inc = inc &
    to_r[i].pkt.offset >= first & to_r[i].pkt.offset < last
  endexists;
end;

-- one PROBE and one RESEND in flight per message keep the state space small
function probe_in_flight(m : msg_t) : boolean;
begin
  return exists i : to_r_t do
    to_r[i].valid & to_r[i].pkt.handle = m & to_r[i].pkt.kind = DATA & to_r[i].pkt.probe
  endexists;
end;

function first_of_attempt_in_flight(m : msg_t) : boolean;
begin
  return exists i : to_r_t do
    to_r[i].valid & to_r[i].pkt.handle = m & to_r[i].pkt.kind = DATA & !to_r[i].pkt.probe &
    to_r[i].pkt.msn = outbound[m].msn & to_r[i].pkt.offset = 0 & to_r[i].pkt.attempt = outbound[m].attempt
  endexists;
end;

-- A PROBE in line may not pass a packet 0 of its message sent before it. It
-- goes out only after packet 0 of its attempt, and a packet 0 of the same
-- attempt sent after it would answer a RESEND of a slot, so every packet 0 of
-- its attempt in the channel counts as sent before it.
function held_in_line(p : packet_t) : boolean;
begin
  return p.kind = DATA & p.probe & p.in_line & exists i : to_r_t do
    to_r[i].valid & to_r[i].pkt.handle = p.handle & to_r[i].pkt.kind = DATA & !to_r[i].pkt.probe &
    to_r[i].pkt.msn = p.msn & to_r[i].pkt.offset = 0 & to_r[i].pkt.attempt = p.attempt
  endexists;
end;

-- clip bookkeeping

function slot_of(m : msg_t; s : rslot_t) : boolean;
begin
  return outbound[m].phase != ENDED & outbound[m].has_msn & inbound[s].state != FREE &
    inbound[s].handle = m & inbound[s].msn = outbound[m].msn & inbound[s].inc = s_inc;
end;

function packet_lost(m : msg_t; j : pkt_t) : boolean;
begin
  return delivered[m] = 0 & !data_in_flight(m, outbound[m].msn, s_inc, j, j + 1) &
    !(exists s : rslot_t do slot_of(m, s) & inbound[s].bits[j] endexists);
end;

procedure clip_lost(m : msg_t; j : pkt_t; again : boolean);
begin
  assert !(again & clip_pending[m] = j) "a lost packet is clipped by two passes";
  if clip_pending[m] = MAXPKT then clip_pending[m] := j; end;
  clip_seen[m] := true;
end;

-- receiver answer about the message named in p
procedure answer(p : packet_t; kind : kind_t; code : code_t; offset : off_t; length : off_t);
var a : packet_t;
begin
  a := new_packet(kind, code, true);
  a.src_inc := r_inc;
  a.dst_inc := p.src_inc;
  a.msn := p.msn;
  a.handle := p.handle;
  if kind = GRANT | kind = RESEND then a.offset := offset; end;
  if kind = RESEND then a.length := length; end;
  if code = BUSY_NO_ROOM | code = BUSY_WINDOW | kind = RESEND then a.attempt := p.attempt; end;
  send_to_s(a);
end;

-- the stateless answer to a PROBE of an unseen MSN
procedure answer_probe(p : packet_t);
var a : packet_t;
begin
  if !IN_LINE_PROBE then
    a := new_packet(RESEND, NO_CODE, true);
  elsif p.in_line then
    a := new_packet(RESEND, RESEND_LOST, true);
  else
    a := new_packet(RESEND, RESEND_UNSEEN, true);
  end;
  a.src_inc := r_inc;
  a.dst_inc := p.src_inc;
  a.msn := p.msn;
  a.handle := p.handle;
  a.offset := 0;
  a.length := 1;
  a.attempt := p.attempt;
  a.stateless := !IN_LINE_PROBE;
  send_to_s(a);
end;

-- sender packets

function data_dst_inc(m : msg_t) : inc_t;
begin
  if DATA_SLOT_INC then return outbound[m].inc; else return known_inc; end;
end;

function sender_packet(m : msg_t; kind : kind_t; code : code_t) : packet_t;
var p : packet_t;
begin
  p := new_packet(kind, code, false);
  p.src_inc := s_inc;
  p.dst_inc := data_dst_inc(m);
  p.msn := outbound[m].msn;
  p.handle := m;
  if kind = DATA then p.attempt := outbound[m].attempt; end;
  return p;
end;

procedure send_data(m : msg_t; offset : pkt_t);
var p : packet_t;
begin
  p := sender_packet(m, DATA, NO_CODE);
  p.offset := offset;
  send_to_r(p);
end;

procedure send_probe(m : msg_t; in_line : boolean);
var p : packet_t;
begin
  p := sender_packet(m, DATA, NO_CODE);
  p.probe := true;
  p.in_line := in_line;
  p.offset := 0;
  send_to_r(p);
end;

procedure end_outbound(m : msg_t; status : status_t);
begin
  -- only success or failure is kept, the status is checked where it is set
  outbound[m].phase := ENDED;
  outbound[m].ok := status = ST_OK;
  outbound[m].has_msn := false;
  undefine outbound[m].msn;
  undefine outbound[m].inc;
  undefine outbound[m].sent;
  undefine outbound[m].settled;
  undefine outbound[m].owed;
  undefine outbound[m].grant;
  undefine outbound[m].refusals;
  undefine outbound[m].attempt;
  outbound[m].in_line := false;
  for k : pkt_t do outbound[m].resend[k] := false; end;
  clip_pending[m] := MAXPKT;
  clip_seen[m] := false;
end;

procedure abort_to_r(m : msg_t; refused : boolean);
var p : packet_t;
begin
  p := sender_packet(m, ACK, ACK_ABORTED);
  p.refused := refused;
  send_to_r(p);
end;

procedure restart_outbound(m : msg_t);
begin
  outbound[m].phase := SENDING;
  outbound[m].sent := 0;
  outbound[m].settled := 0;
  outbound[m].owed := 0;
  for k : pkt_t do outbound[m].resend[k] := false; end;
  -- the restart sends a clipped packet again as new data
  clip_pending[m] := MAXPKT;
end;

-- timing facts the model cannot count: a live message that still holds an
-- MSN is heard by the receiver within every hole timeout and every tombstone
-- period, unless nothing bounds its silence
function timed(m : msg_t) : boolean;
begin
  if outbound[m].phase = BACKOFF | outbound[m].phase = FINAL_BACKOFF | outbound[m].phase = FINAL then
    return true;
  end;
  if outbound[m].phase = ENDED then return false; end;
  return PROBE_EVERY_MSN | outbound[m].sent >= tx_credit(m);
end;

function heard_about(msn : msn_t) : boolean;
begin
  return exists m : msg_t do
    outbound[m].phase != ENDED & outbound[m].has_msn & outbound[m].msn = msn &
    outbound[m].inc = r_inc & s_inc = row_inc & timed(m)
  endexists;
end;

-- receiver window

function base() : 0..WORD * LASTWORD;
begin
  return base_word * WORD;
end;

function in_window(msn : msn_t) : boolean;
begin
  return msn >= base() & msn < base() + WORD;
end;

function past_window(msn : msn_t) : boolean;
begin
  return msn >= base() + WORD;
end;

procedure reset_row(inc : inc_t);
begin
  row_inc := inc;
  base_word := 0;
  for k : bit_t do seen[k] := false; end;
end;

-- a full base word moves the window on by one word
procedure advance_base();
begin
  if forall k : bit_t do seen[k] endforall then
    base_word := base_word + 1;
    for k : bit_t do seen[k] := false; end;
  end;
end;

procedure mark_seen(msn : msn_t);
begin
  if in_window(msn) then
    seen[msn % WORD] := true;
    advance_base();
  end;
end;

-- the hole rule skips the whole base word, and may do so only when no unseen
-- MSN of it belongs to a message whose sender still has a timer running
function hole_expired() : boolean;
begin
  return forall k : bit_t do seen[k] | !heard_about(base() + k) endforall;
end;

procedure skip_base_word();
begin
  base_word := base_word + 1;
  for k : bit_t do seen[k] := false; end;
end;

function lookup(msn : msn_t; inc : inc_t) : 0..RSLOTS;
begin
  for s : rslot_t do
    if inbound[s].state != FREE & inbound[s].msn = msn & inbound[s].inc = inc then
      return s;
    end;
  end;
  return RSLOTS;
end;

procedure release(s : rslot_t);
begin
  undefine inbound[s];
  inbound[s].state := FREE;
  for k : pkt_t do inbound[s].bits[k] := false; end;
end;

procedure deliver(m : msg_t);
begin
  assert delivered[m] = 0 "message delivered twice";
  assert !closed[m] "message delivered after its sender's ACK ABORTED was taken";
  assert !refused_end[m] "message delivered after TX NO_ROOM";
  delivered[m] := 1;
end;

procedure rx_fail(m : msg_t);
begin
  assert delivered[m] = 0 "failed after delivery";
end;

procedure peer_abort(s : rslot_t);
begin
  rx_fail(inbound[s].handle);
  inbound[s].state := RELEASING;
  if ABORTED_SLOT_ACKS then
    undefine inbound[s].grant;
    for k : pkt_t do inbound[s].bits[k] := false; end;
  end;
end;

function complete(s : rslot_t) : boolean;
begin
  return forall k : pkt_t do k >= length[inbound[s].handle] | inbound[s].bits[k] endforall;
end;

function first_gap(s : rslot_t; limit : off_t) : off_t;
begin
  for k : pkt_t do
    if k < limit & !inbound[s].bits[k] then return k; end;
  end;
  return MAXPKT;
end;

function gap_end(s : rslot_t; start : off_t; limit : off_t) : off_t;
var e : off_t;
begin
  e := start;
  while e < limit & !inbound[s].bits[e] do e := e + 1; end;
  return e;
end;

function highest_received(s : rslot_t) : off_t;
var h : off_t;
begin
  h := 0;
  for k : pkt_t do
    if inbound[s].bits[k] then h := k; end;
  end;
  return h;
end;

-- the grant scheduler is not modelled: a new slot is granted in full at once
procedure grant_rest(s : rslot_t);
var g : packet_t;
begin
  if inbound[s].grant < length[inbound[s].handle] then
    inbound[s].grant := length[inbound[s].handle];
    g := new_packet(GRANT, NO_CODE, true);
    g.src_inc := r_inc;
    g.dst_inc := inbound[s].inc;
    g.msn := inbound[s].msn;
    g.handle := inbound[s].handle;
    g.offset := inbound[s].grant;
    send_to_s(g);
  end;
end;

procedure free_slot_or_busy(p : packet_t; full : boolean);
var m : msg_t;
begin
  m := p.handle;
  for s : rslot_t do
    if !full & inbound[s].state = FREE then
      inbound[s].state := ACTIVE;
      inbound[s].msn := p.msn;
      inbound[s].inc := p.src_inc;
      inbound[s].handle := m;
      inbound[s].grant := unsched(m);
      inbound[s].bits[p.offset] := true;
      mark_seen(p.msn);
      grant_rest(s);
      return;
    end;
  end;
  if !REFUSED_STAY_UNSEEN then mark_seen(p.msn); end;
  answer(p, BUSY, BUSY_NO_ROOM, 0, 0);
end;

-- window classification of a DATA header that missed the lookup
procedure classify(p : packet_t; skip : boolean; full : boolean);
var m : msg_t;
begin
  m := p.handle;
  if skip & past_window(p.msn) then skip_base_word(); end;
  if p.msn < base() | (in_window(p.msn) & seen[p.msn % WORD]) then
    answer(p, ACK, ACK_OK, 0, 0);
  elsif in_window(p.msn) then
    if p.probe then
      answer_probe(p);
    elsif length[m] = 1 then
      deliver(m);
      mark_seen(p.msn);
      answer(p, ACK, ACK_OK, 0, 0);
    else
      free_slot_or_busy(p, full);
    end;
  else
    answer(p, BUSY, BUSY_WINDOW, 0, 0);
  end;
end;

procedure resend_to_s(s : rslot_t; first : off_t; last : off_t; forced : boolean);
var p : packet_t;
var m : msg_t;
begin
  assert forced | !data_in_flight(inbound[s].handle, inbound[s].msn, inbound[s].inc, first, last)
    "RESEND names a packet still in flight";

  -- a pass comes at least RESEND_TIMEOUT after the previous RESEND, so what
  -- was sent before that RESEND reached the sender is settled by now
  m := inbound[s].handle;
  if GUARD_IN_TIMEOUT & slot_of(m, s) & outbound[m].phase = SENDING & outbound[m].owed > 0 then
    outbound[m].settled := outbound[m].owed;
    outbound[m].owed := 0;
  end;

  p := new_packet(RESEND, NO_CODE, true);
  p.after_clip := slot_of(m, s) & clip_pending[m] < MAXPKT;
  p.attempt := 0;
  p.src_inc := r_inc;
  p.dst_inc := inbound[s].inc;
  p.msn := inbound[s].msn;
  p.handle := inbound[s].handle;
  p.offset := first;
  p.length := last - first;
  send_to_s(p);
end;

-- DATA or PROBE for a slot in the table
procedure inbound_data(s : rslot_t; p : packet_t);
var m : msg_t;
var g : off_t;
begin
  m := inbound[s].handle;
  assert p.handle = m "lookup hit for another message";
  if inbound[s].state = TOMBSTONE then
    answer(p, ACK, ACK_ABORTED, 0, 0);
  elsif inbound[s].state = RELEASING & ABORTED_SLOT_ACKS then
    answer(p, ACK, ACK_OK, 0, 0);
  elsif p.probe then
    g := first_gap(s, highest_received(s));
    if !PROBE_NO_RESEND & g < MAXPKT then
      resend_to_s(s, g, gap_end(s, g, highest_received(s)), false);
    elsif inbound[s].grant > unsched(m) then
      answer(p, GRANT, NO_CODE, inbound[s].grant, 0);
    else
      answer(p, BUSY, BUSY_WAITING, 0, 0);
    end;
  elsif inbound[s].bits[p.offset] | p.offset >= length[m] then
    -- duplicate, dropped
  else
    -- a slot released after a peer abort gets here only under the old rule
    inbound[s].bits[p.offset] := true;
    if clip_pending[m] = p.offset & slot_of(m, s) then clip_pending[m] := MAXPKT; end;
    if complete(s) then
      deliver(m);
      answer(p, ACK, ACK_OK, 0, 0);
      release(s);
    end;
  end;
end;

-- the incarnation rule of the peer row
function newer_than_row(p : packet_t) : boolean;
begin
  return row_inc = 0 | p.src_inc > row_inc;
end;

function stale(p : packet_t) : boolean;
begin
  return !newer_than_row(p) & p.src_inc != row_inc;
end;

-- a sender's ACK ABORTED that the receiver takes under the rules as stated
function abort_applies(p : packet_t) : boolean;
begin
  if stale(p) then return false; end;
  if newer_than_row(p) then return p.msn < WORD; end;
  return !past_window(p.msn);
end;

procedure receive_at_r(p : packet_t; skip : boolean; full : boolean);
var s : 0..RSLOTS;
var inc : inc_t;
begin
  assert !p.receiver "RECEIVER set on a packet from the sender";
  assert p.kind = DATA | p.kind = ACK | p.kind = BUSY "receiver got a receiver's packet";

  if p.dst_inc != r_inc then
    if p.kind = DATA then
      answer(p, ACK, ACK_UNKNOWN, 0, 0);
    end;
    return;
  end;

  if p.kind = DATA then
    if stale(p) then return; end;
    if newer_than_row(p) then reset_row(p.src_inc); end;
    if length[p.handle] > 1 then
      s := lookup(p.msn, p.src_inc);
      if s < RSLOTS then
        inbound_data(s, p);
        return;
      end;
    end;
    classify(p, skip, full);

  elsif p.kind = ACK & p.code = ACK_ABORTED then
    if skip & past_window(p.msn) & p.src_inc = row_inc then skip_base_word(); end;
    if abort_applies(p) then closed[p.handle] := true; end;
    if ABORT_INCARNATION then
      if stale(p) then return; end;
      if newer_than_row(p) then reset_row(p.src_inc); end;
    end;
    s := lookup(p.msn, p.src_inc);
    if s < RSLOTS then
      if inbound[s].state = ACTIVE then
        closed[p.handle] := true;
        peer_abort(s);
      end;
    end;
    if row_inc = p.src_inc then
      assert !(p.refused & past_window(p.msn)) "ACK ABORTED after refusals lies past the receiver's window";
      mark_seen(p.msn);
    end;

  elsif p.kind = ACK & p.code = ACK_UNKNOWN then
    if ECHO_INC_LOOKUP then inc := p.echo_inc; else inc := p.src_inc; end;
    s := lookup(p.msn, inc);
    if s < RSLOTS then
      if inbound[s].state = ACTIVE then peer_abort(s); end;
    end;

  elsif p.kind = BUSY & p.code = BUSY_NOT_SENT then
    -- progress for the resend timer; a range past the allowance may mean the
    -- GRANT was lost, so it is granted again
    s := lookup(p.msn, p.src_inc);
    if s < RSLOTS then
      if inbound[s].state = ACTIVE & NOT_SENT_REGRANTS &
         p.offset + p.length > unsched(inbound[s].handle) then
        answer(p, GRANT, NO_CODE, inbound[s].grant, 0);
      end;
    end;

  else
    error "receiver got an unexpected code";
  end;
end;

-- a header that would take a slot if one were free
function may_allocate(p : packet_t) : boolean;
begin
  return p.kind = DATA & !p.probe & length[p.handle] > 1 & p.dst_inc = r_inc &
    (p.src_inc >= row_inc | row_inc = 0) & lookup(p.msn, p.src_inc) = RSLOTS;
end;

-- sender side of a control packet

function matches(m : msg_t; p : packet_t) : boolean;
begin
  return outbound[m].phase != ENDED & outbound[m].has_msn & outbound[m].msn = p.msn;
end;

procedure unknown_to_r(p : packet_t);
var a : packet_t;
begin
  a := new_packet(ACK, ACK_UNKNOWN, false);
  a.src_inc := s_inc;
  a.dst_inc := p.src_inc;
  a.echo_inc := p.dst_inc;
  a.msn := p.msn;
  a.handle := p.handle;
  send_to_r(a);
end;

function receiver_holds(m : msg_t) : boolean;
begin
  return exists s : rslot_t do
    inbound[s].state = ACTIVE & inbound[s].handle = m & inbound[s].msn = outbound[m].msn & inbound[s].inc = s_inc
  endexists;
end;

procedure no_room_end(m : msg_t);
begin
  assert delivered[m] = 0 "TX NO_ROOM after delivery";
  assert !receiver_holds(m) "TX NO_ROOM while the receiver holds the message";
  refused_end[m] := true;
  abort_to_r(m, true);
  end_outbound(m, ST_NO_ROOM);
end;

function final_state(m : msg_t) : boolean;
begin
  return outbound[m].phase = FINAL_BACKOFF | outbound[m].phase = FINAL;
end;

function next_attempt(a : attempt_t) : attempt_t;
begin
  if ATTEMPT_SKIPS_ZERO & a = ATTEMPTS - 1 then return 1; end;
  return (a + 1) % ATTEMPTS;
end;

-- The attempt counts 3 values here and 255 in the block, where it never
-- wraps while a packet of the message is on its way. Packets that carry the
-- attempt that comes round again are dropped.
procedure forget_attempt(m : msg_t);
begin
  for i : to_r_t do
    if to_r[i].valid & to_r[i].pkt.handle = m & to_r[i].pkt.kind = DATA &
       to_r[i].pkt.attempt = outbound[m].attempt then
      undefine to_r[i].pkt;
      to_r[i].valid := false;
    end;
  end;
  for i : to_s_t do
    if to_s[i].valid & to_s[i].pkt.handle = m &
       ((to_s[i].pkt.kind = RESEND & to_s[i].pkt.code != NO_CODE) |
        (to_s[i].pkt.kind = BUSY & (to_s[i].pkt.code = BUSY_NO_ROOM | to_s[i].pkt.code = BUSY_WINDOW))) &
       to_s[i].pkt.attempt = outbound[m].attempt then
      undefine to_s[i].pkt;
      to_s[i].valid := false;
    end;
  end;
end;

procedure take_refusal(m : msg_t; p : packet_t);
begin
  -- no PROBE goes in line before the restart sends packet 0, which clears the bit
  outbound[m].in_line := false;
  outbound[m].attempt := next_attempt(outbound[m].attempt);
  if IN_LINE_PROBE then forget_attempt(m); end;
  if p.code = BUSY_NO_ROOM | !NO_ROOM_ONLY_COUNTS then
    if outbound[m].refusals + 1 >= BUSY_LIMIT & !FINAL_PROBE then
      no_room_end(m);
      return;
    end;
    if outbound[m].refusals + 1 >= BUSY_LIMIT then
      outbound[m].refusals := BUSY_LIMIT;
    else
      outbound[m].refusals := outbound[m].refusals + 1;
    end;
  end;
  if outbound[m].refusals = BUSY_LIMIT then
    outbound[m].phase := FINAL_BACKOFF;
  else
    outbound[m].phase := BACKOFF;
  end;
  undefine outbound[m].sent;
  undefine outbound[m].settled;
  undefine outbound[m].owed;
  for k : pkt_t do outbound[m].resend[k] := false; end;
  clip_pending[m] := MAXPKT;
end;

procedure receive_at_s(p : packet_t);
var m : msg_t;
var past : boolean;
var n : packet_t;
begin
  assert p.receiver "RECEIVER clear on a packet from the receiver";
  m := p.handle;

  -- receiver check of the sender
  if p.dst_inc != s_inc then
    if p.kind = GRANT | p.kind = RESEND then unknown_to_r(p); end;
    return;
  end;

  if p.kind = ACK & p.code = ACK_OK then
    if matches(m, p) then
      assert delivered[m] = 1 "completed OK but never delivered";
      end_outbound(m, ST_OK);
    end;

  elsif p.kind = ACK & p.code = ACK_ABORTED then
    if matches(m, p) then end_outbound(m, ST_PEER_ABORTED); end;

  elsif p.kind = ACK & p.code = ACK_UNKNOWN then
    if matches(m, p) then
      if known_inc = 0 | p.src_inc > known_inc then
        known_inc := p.src_inc;
        next_msn := 0;
      end;
      if outbound[m].inc = 0 then
        undefine outbound[m].msn;
        undefine outbound[m].inc;
        outbound[m].has_msn := false;
        outbound[m].grant := 0;
        restart_outbound(m);
      elsif STALE_UNKNOWN_DROP & !(p.src_inc > outbound[m].inc) then
        -- answers a packet sent before this MSN was assigned
      else
        assert outbound[m].inc < r_inc "peer reset reported without a receiver reset";
        end_outbound(m, ST_PEER_RESET);
      end;
    end;

  elsif p.kind = BUSY & (p.code = BUSY_NO_ROOM | p.code = BUSY_WINDOW) then
    if matches(m, p) & outbound[m].phase = SENDING &
       (!REFUSAL_ATTEMPT | p.attempt = outbound[m].attempt) then
      take_refusal(m, p);
    end;

  elsif p.kind = BUSY & p.code = BUSY_WAITING then
    -- answers a probe; the receiver holds the message, so a final state ends
    if matches(m, p) & final_state(m) then restart_outbound(m); end;

  elsif p.kind = GRANT then
    if matches(m, p) then
      assert p.offset <= length[m] "grant past the message length";
      outbound[m].grant := max_off(outbound[m].grant, p.offset);
      if final_state(m) then restart_outbound(m); end;
    else
      unknown_to_r(p);
    end;

  elsif p.kind = RESEND then
    if matches(m, p) & final_state(m) & p.attempt = outbound[m].attempt &
       (p.code != NO_CODE | !IN_LINE_PROBE) then
      -- taken as the stateless answer to the final PROBE
      no_room_end(m);
    elsif matches(m, p) & (outbound[m].phase = BACKOFF | final_state(m)) then
      -- the restart sends the whole message again
    elsif matches(m, p) & p.code = RESEND_UNSEEN then
      -- the PROBE may have overtaken the packets, so the next one goes in line;
      -- before packet 0 is out the bit would be cleared by its send unused
      if p.attempt = outbound[m].attempt & outbound[m].sent > 0 then outbound[m].in_line := true; end;
    elsif matches(m, p) & p.code = RESEND_LOST & p.attempt != outbound[m].attempt then
      -- a PROBE in line of an earlier attempt
    elsif matches(m, p) then
      assert p.length > 0 & p.offset + p.length <= length[m] "bad resend range";
      if p.code = RESEND_LOST then
        -- a packet 0 of an earlier attempt may still arrive: its copies are
        -- gone within BACKOFF, which is not counted here
        assert !first_of_attempt_in_flight(m) "packet 0 sent again while a copy of its attempt may still arrive";
        outbound[m].attempt := next_attempt(outbound[m].attempt);
        forget_attempt(m);
        outbound[m].in_line := false;
      end;
      if p.stateless & p.attempt = outbound[m].attempt & p.offset = 0 then
        assert !data_in_flight(m, outbound[m].msn, s_inc, 0, 1) & !receiver_holds(m) & delivered[m] = 0
          "packet 0 sent again while it may still arrive";
      end;
      past := false;
      for j : pkt_t do
        if j >= p.offset & j < p.offset + p.length then
          if j < outbound[m].settled then
            outbound[m].resend[j] := true;
          else
            past := true;
            if j < outbound[m].sent & packet_lost(m, j) then clip_lost(m, j, p.after_clip); end;
          end;
        end;
      end;

      -- everything sent so far is settled by the next pass
      if outbound[m].sent > outbound[m].settled then
        outbound[m].owed := outbound[m].sent;
      else
        outbound[m].owed := 0;
      end;

      if past then
        n := sender_packet(m, BUSY, BUSY_NOT_SENT);
        n.offset := max_off(p.offset, outbound[m].settled);
        n.length := p.offset + p.length - n.offset;
        send_to_r(n);
      end;
    else
      unknown_to_r(p);
    end;

  else
    error "sender got an unexpected packet";
  end;
end;

procedure start(give_up : boolean; big : msg_t);
begin
  for i : to_r_t do undefine to_r[i].pkt; to_r[i].valid := false; end;
  for i : to_s_t do undefine to_s[i].pkt; to_s[i].valid := false; end;
  dups_left := DUPS;
  for m : msg_t do
    undefine outbound[m];
    if m = big then length[m] := BIG_LENGTH; else length[m] := 1; end;
    outbound[m].phase := SENDING;
    outbound[m].has_msn := false;
    outbound[m].sent := 0;
    outbound[m].settled := 0;
    outbound[m].owed := 0;
    outbound[m].grant := 0;
    outbound[m].refusals := 0;
    outbound[m].attempt := 0;
    outbound[m].in_line := false;
    for k : pkt_t do outbound[m].resend[k] := false; end;
    delivered[m] := 0;
    closed[m] := false;
    refused_end[m] := false;
    clip_pending[m] := MAXPKT;
    clip_seen[m] := false;
  end;
  s_inc := INC_FIRST;
  if FIRST_CONTACT then known_inc := 0; else known_inc := INC_FIRST; end;
  next_msn := 0;
  r_inc := INC_FIRST;
  resets_left := RESETS;
  reset_row(0);
  for s : rslot_t do release(s); end;
  may_fail := give_up;
  rest := false;
end;

-- one message has BIG_LENGTH packets, the others one
ruleset big : msg_t do
  startstate "normal"
  begin
    start(!CHECK_LIVENESS, big);
  end;

  startstate "with give-up"
  begin
    start(true, big);
  end;
end;

function resend_in_flight(m : msg_t) : boolean;
begin
  return exists i : to_s_t do
    to_s[i].valid & to_s[i].pkt.handle = m & to_s[i].pkt.kind = RESEND
  endexists;
end;

-- sender rules

function may_number() : boolean;
var live : 0..NMSG;
begin
  live := 0;
  for m : msg_t do
    if outbound[m].phase != ENDED & outbound[m].has_msn then live := live + 1; end;
  end;
  return live < MAX_LIVE;
end;

ruleset m : msg_t do
  rule "send new data"
    outbound[m].phase = SENDING & outbound[m].sent < tx_credit(m) &
    (outbound[m].has_msn | may_number())
  ==>
  begin
    if !outbound[m].has_msn then
      outbound[m].has_msn := true;
      outbound[m].msn := next_msn;
      outbound[m].inc := known_inc;
      next_msn := next_msn + 1;
    end;
    -- a PROBE in line leaves at least a PROBE_TIMEOUT after packet 0
    if outbound[m].sent = 0 then outbound[m].in_line := false; end;
    send_data(m, outbound[m].sent);
    if outbound[m].sent = 0 then outbound[m].settled := 1; end;
    outbound[m].sent := outbound[m].sent + 1;
  end;

  -- the guard time passes for the oldest packet not yet settled
  rule "settle"
    outbound[m].phase = SENDING & outbound[m].settled < outbound[m].sent
  ==>
  begin
    outbound[m].settled := outbound[m].settled + 1;
    if outbound[m].owed <= outbound[m].settled then outbound[m].owed := 0; end;
  end;

  rule "send probe"
    ((outbound[m].phase = SENDING & (PROBE_EVERY_MSN | outbound[m].sent >= tx_credit(m))) |
     outbound[m].phase = FINAL) &
    outbound[m].has_msn & !probe_in_flight(m)
  ==>
  begin
    -- a packet 0 sent again leaves the block within PROBE_TIMEOUT, before any PROBE in line
    send_probe(m, outbound[m].in_line & outbound[m].sent > 0 & !outbound[m].resend[0]);
    outbound[m].in_line := false;
  end;

  rule "backoff expires"
    outbound[m].phase = BACKOFF
  ==>
  begin
    restart_outbound(m);
  end;

  rule "final backoff expires"
    outbound[m].phase = FINAL_BACKOFF & (!LATE_COPIES_GONE | !data_in_flight(m, outbound[m].msn, s_inc, 0, MAXPKT))
  ==>
  begin
    outbound[m].phase := FINAL;
    send_probe(m, false);
    outbound[m].in_line := false;
  end;

  -- the give-up deadline is not counted: it may come at any time the probe
  -- timer runs, and the hole and tombstone rules wait for it (heard_about)
  rule "give up"
    may_fail & (outbound[m].phase = SENDING | outbound[m].phase = FINAL) & outbound[m].has_msn
  ==>
  begin
    abort_to_r(m, false);
    end_outbound(m, ST_TIMEOUT);
  end;

  ruleset k : pkt_t do
    rule "retransmit"
      outbound[m].phase = SENDING & outbound[m].resend[k]
    ==>
    begin
      outbound[m].resend[k] := false;
      send_data(m, k);
    end;
  end;
end;

-- the host posts again what a reset lost, so a message not started yet stays
rule "sender reset"
  resets_left > 0 & s_inc = INC_FIRST
==>
begin
  resets_left := resets_left - 1;
  s_inc := INC_SECOND;
  known_inc := 0;
  next_msn := 0;
  for m : msg_t do
    if outbound[m].phase != ENDED & outbound[m].has_msn then
      end_outbound(m, ST_LOST);
    elsif outbound[m].phase = SENDING then
      outbound[m].grant := 0;
      outbound[m].refusals := 0;
      outbound[m].attempt := 0;
    end;
  end;
end;

-- receiver rules

ruleset s : rslot_t do
  -- RESEND_TIMEOUT is longer than any queueing, so the timer runs only while
  -- nothing of the message is on its way to the receiver
  rule "resend timer"
    inbound[s].state = ACTIVE & first_gap(s, rx_credit(s)) < MAXPKT &
    !resend_in_flight(inbound[s].handle) &
    !data_in_flight(inbound[s].handle, inbound[s].msn, inbound[s].inc, 0, MAXPKT)
  ==>
  var g : off_t;
  begin
    g := first_gap(s, rx_credit(s));
    resend_to_s(s, g, gap_end(s, g, rx_credit(s)), false);
  end;

  -- the deferral ran out while packets of the message may still queue, so one
  -- packet is asked for, which may overtake its own earlier copy
  rule "forced resend pass"
    FORCED_PASS & inbound[s].state = ACTIVE & first_gap(s, rx_credit(s)) < MAXPKT &
    !resend_in_flight(inbound[s].handle) &
    data_in_flight(inbound[s].handle, inbound[s].msn, inbound[s].inc, 0, MAXPKT)
  ==>
  var g : off_t;
  begin
    g := first_gap(s, rx_credit(s));
    resend_to_s(s, g, g + 1, true);
  end;

  rule "resend rounds run out"
    may_fail & inbound[s].state = ACTIVE
  ==>
  var p : packet_t;
  begin
    rx_fail(inbound[s].handle);
    inbound[s].state := TOMBSTONE;
    undefine inbound[s].grant;
    for k : pkt_t do inbound[s].bits[k] := false; end;
    p := new_packet(ACK, ACK_ABORTED, true);
    p.src_inc := r_inc;
    p.dst_inc := inbound[s].inc;
    p.msn := inbound[s].msn;
    p.handle := inbound[s].handle;
    send_to_s(p);
  end;

  rule "tombstone expires"
    inbound[s].state = TOMBSTONE & !heard_about(inbound[s].msn)
  ==>
  begin
    release(s);
  end;

  rule "aborted slot released"
    inbound[s].state = RELEASING
  ==>
  begin
    release(s);
  end;
end;

rule "receiver reset"
  resets_left > 0 & r_inc = INC_FIRST
==>
begin
  resets_left := resets_left - 1;
  r_inc := INC_SECOND;
  reset_row(0);
  for s : rslot_t do release(s); end;
end;

-- channel rules

ruleset i : to_r_t; full : boolean do
  -- full: slots or lookup ways taken by other peers' messages
  rule "deliver to receiver"
    to_r[i].valid & (!full | may_allocate(to_r[i].pkt)) & !held_in_line(to_r[i].pkt)
  ==>
  var p : packet_t;
  begin
    p := to_r[i].pkt;
    undefine to_r[i].pkt;
    to_r[i].valid := false;
    receive_at_r(p, false, full);
  end;

  -- the hole timeout has run out when this header arrives
  rule "deliver to receiver after hole timeout"
    to_r[i].valid & !full & to_r[i].pkt.dst_inc = r_inc & to_r[i].pkt.src_inc = row_inc &
    (to_r[i].pkt.kind = DATA | (to_r[i].pkt.kind = ACK & to_r[i].pkt.code = ACK_ABORTED)) &
    past_window(to_r[i].pkt.msn) & lookup(to_r[i].pkt.msn, row_inc) = RSLOTS & hole_expired() &
    !held_in_line(to_r[i].pkt)
  ==>
  var p : packet_t;
  begin
    p := to_r[i].pkt;
    undefine to_r[i].pkt;
    to_r[i].valid := false;
    receive_at_r(p, true, false);
  end;

  rule "lose to receiver"
    to_r[i].valid & !full
  ==>
  begin
    undefine to_r[i].pkt;
    to_r[i].valid := false;
  end;

  rule "duplicate to receiver"
    to_r[i].valid & !full & dups_left > 0 & exists j : to_r_t do !to_r[j].valid endexists
  ==>
  begin
    dups_left := dups_left - 1;
    send_to_r(to_r[i].pkt);
  end;
end;

ruleset i : to_s_t do
  rule "deliver to sender"
    to_s[i].valid
  ==>
  var p : packet_t;
  begin
    p := to_s[i].pkt;
    undefine to_s[i].pkt;
    to_s[i].valid := false;
    receive_at_s(p);
  end;

  rule "lose to sender"
    to_s[i].valid
  ==>
  begin
    undefine to_s[i].pkt;
    to_s[i].valid := false;
  end;

  rule "duplicate to sender"
    to_s[i].valid & dups_left > 0 & exists j : to_s_t do !to_s[j].valid endexists
  ==>
  begin
    dups_left := dups_left - 1;
    send_to_s(to_s[i].pkt);
  end;
end;

function all_ended() : boolean;
begin
  return forall m : msg_t do outbound[m].phase = ENDED endforall;
end;

function quiet() : boolean;
begin
  return all_ended() &
    (forall s : rslot_t do inbound[s].state = FREE endforall) &
    (forall i : to_r_t do !to_r[i].valid endforall) &
    (forall i : to_s_t do !to_s[i].valid endforall);
end;

-- a finished run alternates between two states, so it is not a deadlock
rule "finished"
  quiet()
==>
begin
  rest := !rest;
end;

invariant "ok only after delivery"
  forall m : msg_t do
    !(outbound[m].phase = ENDED & outbound[m].ok) | delivered[m] = 1
  endforall;

invariant "the base word is never full"
  !(forall k : bit_t do seen[k] endforall);

invariant "packet 0 is settled once sent and nothing unsent is settled"
  forall m : msg_t do
    outbound[m].phase != SENDING |
    (outbound[m].settled >= min_off(outbound[m].sent, 1) & outbound[m].settled <= outbound[m].sent &
     (outbound[m].owed = 0 | (outbound[m].owed > outbound[m].settled & outbound[m].owed <= outbound[m].sent)))
  endforall;

-- the late-send path must be reached; a run without a two-packet message drops these
cover "a lost packet is clipped" exists m : msg_t do clip_pending[m] < MAXPKT endexists;
cover "a clipped message is delivered" exists m : msg_t do clip_seen[m] & delivered[m] = 1 endexists;

-- checked without give-up, where it is not trivially reached
liveness "every message ends and the receiver drains"
  may_fail | quiet();

liveness "a clipped lost packet reaches the receiver"
  may_fail | forall m : msg_t do clip_pending[m] = MAXPKT endforall;
