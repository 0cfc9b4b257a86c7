-- SIZES
const
  MSGS: 3;                     -- messages written by the strategy
  SEQ_MOD: 8;                  -- sequence numbers modulo 2^3
  HALF: 4;
  ISS: 6;                      -- engine send sequence, wraps after two bytes
  PEER_ISS: 7;                 -- peer send sequence
  PEER_BYTES: 2;               -- one byte per peer segment
  PEER_BUFFER: 2;              -- peer receive buffer, so its window is 0 to 2
  RCV_WND: 2;                  -- engine receive window, constant
  NET: 2;                      -- segments in flight in each direction
  PIPE: 1;                     -- frame in flight
  DUP_THRESHOLD: 3;
  RST_BUDGET: 1;
  DRAINS: 0;                   -- DRAIN commands
  ABORTS: 0;                   -- ABORT commands
  REOPENS: 0;                  -- OPEN commands after a close
  REOPEN_ISS: 2;               -- sequence numbers of the reopened connection
  REOPEN_PEER_ISS: 4;
  GAP_MSG: 1;                  -- the one message that may end with a gap
  PROBE: true;                 -- zero-window probe on timer expiry
  WINDOW_ON_ADVANCE: true;     -- window taken from every ACK that advances snd_una
  WITHDRAW_FAST_RTX: true;     -- an advancing ACK cancels a fast retransmission not yet granted
  DRAIN_WAITS_ACK: true;       -- a drain also waits for no pending ACK and no frame in flight

type
  Seq: 0..SEQ_MOD - 1;
  MsgId: 1..MSGS;
  MsgRef: 0..MSGS;
  Length: 0..2;
  Window: 0..PEER_BUFFER;
  SlotOut: scalarset(NET);     -- engine to peer
  SlotIn: scalarset(NET);      -- peer to engine
  PipeIndex: 0..PIPE - 1;

  MsgState: enum {
    M_ABSENT,                  -- first beat not seen
    M_UNSENT,
    M_GRANTED,
    M_SENT,
    M_ACKED,                   -- end states from here on
    M_CANCELLED,
    M_DROPPED,
    M_RESET,
    M_ABORTED
  };
  Verdict: enum { V_NONE, V_WAIT, V_PASS, V_CANCEL };
  FrameKind: enum { F_NEW, F_RTX, F_ACK };
  ConnState: enum { C_ESTABLISHED, C_DRAINING, C_CLOSED, C_RESET };

  Message: record
    state: MsgState;
    spec: boolean;
    verdict: Verdict;
    complete: boolean;         -- message end event seen
    dropped: boolean;
    seq: Seq;                  -- defined while granted or sent
  end;

  Frame: record
    valid: boolean;
    kind: FrameKind;
    msg: MsgRef;
    seq: Seq;
    ack: Seq;
  end;

  Segment: record
    full: boolean;
    rst: boolean;
    seq: Seq;
    ack: Seq;
    wnd: Window;
    len: Length;
    msg: MsgRef;               -- message carried, engine to peer
  end;

var
  -- ENGINE
  conn: ConnState;
  msg: array [MsgId] of Message;
  next_msg: MsgRef;            -- last message whose first beat was seen
  snd_una: Seq;
  snd_gnt: Seq;
  snd_nxt: Seq;
  snd_wnd: Window;
  snd_wl1: Seq;
  snd_wl2: Seq;
  rcv_nxt: Seq;
  pending_ack: boolean;
  dup_count: 0..DUP_THRESHOLD;
  fast_rtx: boolean;
  goback: boolean;
  rtx_seq: Seq;
  pipe: array [PipeIndex] of Frame;

  -- NETWORK
  to_peer: array [SlotOut] of Segment;
  to_engine: array [SlotIn] of Segment;

  -- PEER
  peer_rcv_nxt: Seq;
  peer_unread: Window;
  peer_got: array [MsgId] of boolean;
  peer_snd_una: Seq;
  peer_snd_nxt: Seq;
  peer_rst_left: 0..RST_BUDGET;
  peer_resetting: boolean;     -- answers a challenge ACK with an exact RST

  -- SOFTWARE
  drains: 0..DRAINS;
  aborts: 0..ABORTS;
  reopens: 0..REOPENS;
  peer_start: Seq;             -- peer send sequence of the current connection

-- SEQUENCE ARITHMETIC
function dist(a: Seq; b: Seq): Seq;
begin
  return (b - a + SEQ_MOD) % SEQ_MOD;
end;

function add(a: Seq; n: 0..SEQ_MOD): Seq;
begin
  return (a + n) % SEQ_MOD;
end;

function before(a: Seq; b: Seq): boolean;
begin
  return dist(a, b) > 0 & dist(a, b) < HALF;
end;

function in_window(s: Seq; left: Seq; width: 0..SEQ_MOD): boolean;
begin
  return dist(left, s) < width;
end;

function is_end(s: MsgState): boolean;
begin
  return s = M_ACKED | s = M_CANCELLED | s = M_DROPPED | s = M_RESET | s = M_ABORTED;
end;

function live(): boolean;
begin
  return conn = C_ESTABLISHED | conn = C_DRAINING;
end;

function held(): boolean;
begin
  for m: MsgId do
    if msg[m].state != M_ABSENT & !is_end(msg[m].state) then return true; endif;
  endfor;
  return false;
end;

function length_of(m: MsgId): Length;
begin
  if m = 2 then return 2; else return 1; endif;
end;

-- ENGINE HELPERS
function head_unsent(): MsgRef;
begin
  for m: MsgId do
    if msg[m].state = M_UNSENT then return m; endif;
  endfor;
  return 0;
end;

function pipe_count(): 0..PIPE;
var n: 0..PIPE;
begin
  n := 0;
  for p: PipeIndex do
    if pipe[p].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function unresolved(): boolean;
begin
  for p: PipeIndex do
    if pipe[p].valid & pipe[p].kind = F_NEW then
      if msg[pipe[p].msg].spec | !msg[pipe[p].msg].complete then return true; endif;
    endif;
  endfor;
  return false;
end;

function sent_at(s: Seq): MsgRef;
begin
  for m: MsgId do
    if msg[m].state = M_SENT & msg[m].seq = s then return m; endif;
  endfor;
  return 0;
end;

function rtx_ready(): boolean;
begin
  return fast_rtx | (goback & rtx_seq != snd_nxt);
end;

function new_ready(): boolean;
var h: MsgRef;
begin
  h := head_unsent();
  if h = 0 then return false; endif;
  return msg[h].verdict != V_CANCEL & !msg[h].dropped
         & dist(snd_una, add(snd_gnt, length_of(h))) <= snd_wnd;
end;

function all_resolved(): boolean;
begin
  for m: MsgId do
    if !is_end(msg[m].state) | msg[m].verdict = V_WAIT then return false; endif;
  endfor;
  return conn = C_RESET | conn = C_CLOSED
         | (conn = C_ESTABLISHED & peer_snd_una = add(peer_start, PEER_BYTES) & !pending_ack);
end;

procedure push_frame(k: FrameKind; m: MsgRef; s: Seq);
var placed: boolean;
begin
  placed := false;
  for p: PipeIndex do
    if !placed & !pipe[p].valid then
      pipe[p].valid := true;
      pipe[p].kind := k;
      pipe[p].msg := m;
      pipe[p].seq := s;
      pipe[p].ack := rcv_nxt;
      placed := true;
    endif;
  endfor;
  assert placed "grant with a full frame pipeline";
end;

procedure pop_frame();
begin
  for p: PipeIndex do
    if p < PIPE - 1 then
      pipe[p] := pipe[p + 1];
    else
      pipe[p].valid := false;
      undefine pipe[p].kind;
      undefine pipe[p].msg;
      undefine pipe[p].seq;
      undefine pipe[p].ack;
    endif;
  endfor;
end;

procedure send_to_peer(s: Seq; a: Seq; l: Length; m: MsgRef);
var placed: boolean;
begin
  -- A full network loses the segment.
  placed := false;
  for i: SlotOut do
    if !placed & !to_peer[i].full then
      to_peer[i].full := true;
      to_peer[i].rst := false;
      to_peer[i].seq := s;
      to_peer[i].ack := a;
      to_peer[i].wnd := 0;
      to_peer[i].len := l;
      to_peer[i].msg := m;
      placed := true;
    endif;
  endfor;
end;

procedure send_to_engine(r: boolean; s: Seq; a: Seq; l: Length);
var placed: boolean;
begin
  placed := false;
  for i: SlotIn do
    if !placed & !to_engine[i].full then
      to_engine[i].full := true;
      to_engine[i].rst := r;
      to_engine[i].seq := s;
      to_engine[i].ack := a;
      to_engine[i].wnd := PEER_BUFFER - peer_unread;
      to_engine[i].len := l;
      to_engine[i].msg := 0;
      placed := true;
    endif;
  endfor;
end;

procedure clear_out(i: SlotOut);
begin
  to_peer[i].full := false;
  undefine to_peer[i].rst;
  undefine to_peer[i].seq;
  undefine to_peer[i].ack;
  undefine to_peer[i].wnd;
  undefine to_peer[i].len;
  undefine to_peer[i].msg;
end;

procedure clear_in(i: SlotIn);
begin
  to_engine[i].full := false;
  undefine to_engine[i].rst;
  undefine to_engine[i].seq;
  undefine to_engine[i].ack;
  undefine to_engine[i].wnd;
  undefine to_engine[i].len;
  undefine to_engine[i].msg;
end;

procedure end_message(m: MsgId; s: MsgState);
begin
  assert !is_end(msg[m].state) "message reaches a second end state";
  msg[m].state := s;
  undefine msg[m].seq;
end;

procedure close_connection(next: ConnState; reason: MsgState);
begin
  conn := next;
  for m: MsgId do
    if msg[m].state != M_ABSENT & !is_end(msg[m].state) then
      -- A message still arriving is dropped, not discarded.
      if msg[m].complete then end_message(m, reason); else end_message(m, M_DROPPED); endif;
    endif;
  endfor;
  for p: PipeIndex do
    pipe[p].valid := false;
    undefine pipe[p].kind;
    undefine pipe[p].msg;
    undefine pipe[p].seq;
    undefine pipe[p].ack;
  endfor;
  pending_ack := false;
  fast_rtx := false;
  goback := false;
  undefine rtx_seq;
  dup_count := 0;
end;

-- STRATEGY AND VERDICT SOURCE
ruleset speculative: boolean do
  rule "message first beat"
    next_msg < MSGS & (next_msg = 0 | msg[next_msg].complete)
  ==>
  var m: MsgId;
  begin
    m := next_msg + 1;
    next_msg := m;
    msg[m].spec := speculative;
    msg[m].verdict := speculative ? V_WAIT : V_NONE;
    if conn = C_ESTABLISHED then
      msg[m].state := M_UNSENT;
      msg[m].complete := false;
      msg[m].dropped := false;
    else
      -- Dropped whole at the first beat, but its verdict is still owed.
      msg[m].state := M_DROPPED;
      msg[m].complete := true;
      msg[m].dropped := true;
    endif;
  endrule;
endruleset;

ruleset gap: boolean do
  rule "message end event"
    next_msg > 0 & !msg[next_msg].complete & (!gap | next_msg = GAP_MSG)
  ==>
  var m: MsgId;
  begin
    m := next_msg;
    msg[m].complete := true;
    msg[m].dropped := gap;
    if gap & msg[m].state = M_GRANTED then
      snd_gnt := (snd_gnt - length_of(m) + SEQ_MOD) % SEQ_MOD;
    endif;
  endrule;
endruleset;

ruleset cancel: boolean do
  rule "verdict"
    exists m: MsgId do msg[m].verdict = V_WAIT endexists
  ==>
  var first: MsgRef;
  begin
    -- Verdicts bind in the order of speculative first beats.
    first := 0;
    for m: MsgId do
      if first = 0 & msg[m].verdict = V_WAIT then first := m; endif;
    endfor;
    msg[first].verdict := cancel ? V_CANCEL : V_PASS;
  endrule;
endruleset;

-- SCHEDULER
rule "discard head"
  live() & head_unsent() != 0
  & (msg[head_unsent()].verdict = V_CANCEL | msg[head_unsent()].dropped)
==>
var h: MsgId;
begin
  h := head_unsent();
  if msg[h].dropped then end_message(h, M_DROPPED); else end_message(h, M_CANCELLED); endif;
endrule;

rule "grant retransmission"
  live() & pipe_count() < PIPE & !unresolved() & rtx_ready()
==>
var m: MsgRef;
var s: Seq;
begin
  if fast_rtx then
    s := snd_una;
    m := sent_at(s);
    if m = 0 then error "no sent message at snd_una"; endif;
    fast_rtx := false;
  else
    if before(rtx_seq, snd_una) then rtx_seq := snd_una; endif;
    s := rtx_seq;
    m := sent_at(s);
    if m = 0 then error "no sent message at the go-back sequence"; endif;
    rtx_seq := add(rtx_seq, length_of(m));
    if rtx_seq = snd_nxt then goback := false; undefine rtx_seq; endif;
  endif;
  push_frame(F_RTX, m, s);
endrule;

rule "grant new message"
  live() & pipe_count() < PIPE & !unresolved() & !rtx_ready() & new_ready()
==>
var h: MsgId;
begin
  h := head_unsent();
  msg[h].state := M_GRANTED;
  msg[h].seq := snd_gnt;
  push_frame(F_NEW, h, snd_gnt);
  snd_gnt := add(snd_gnt, length_of(h));
endrule;

rule "grant pure ACK"
  live() & pipe_count() < PIPE & !unresolved() & !rtx_ready() & !new_ready()
  & pending_ack
==>
begin
  push_frame(F_ACK, 0, snd_gnt);
endrule;

-- FRAME END
rule "frame end"
  pipe[0].valid & (pipe[0].kind != F_NEW | msg[pipe[0].msg].complete)
==>
var m: MsgRef;
var good: boolean;
var l: Length;
begin
  m := pipe[0].msg;
  good := true;
  l := 0;
  if pipe[0].kind = F_NEW then
    l := length_of(m);
    good := !msg[m].dropped & (!msg[m].spec | msg[m].verdict = V_PASS);
    if good then
      assert pipe[0].seq = snd_nxt "good frame does not start at snd_nxt";
      snd_nxt := add(snd_nxt, l);
      msg[m].state := M_SENT;
    elsif msg[m].dropped then
      end_message(m, M_DROPPED);
    else
      snd_gnt := (snd_gnt - l + SEQ_MOD) % SEQ_MOD;
      if msg[m].verdict = V_CANCEL then
        end_message(m, M_CANCELLED);
      else
        msg[m].state := M_UNSENT;
        undefine msg[m].seq;
      endif;
    endif;
  elsif pipe[0].kind = F_RTX then
    l := length_of(m);
  endif;

  if good then
    if m != 0 then
      assert msg[m].verdict != V_CANCEL "cancelled message in a good frame";
    endif;
    if pipe[0].ack = rcv_nxt then pending_ack := false; endif;
    send_to_peer(pipe[0].seq, pipe[0].ack, l, m);
  endif;
  pop_frame();
endrule;

-- TIMERS
rule "retransmission timer expiry"
  live() & snd_una != snd_nxt & !goback
==>
begin
  goback := true;
  rtx_seq := snd_una;
endrule;

rule "zero-window probe"
  PROBE & live() & snd_una = snd_nxt & snd_una = snd_gnt
  & head_unsent() != 0 & !pending_ack
  & msg[head_unsent()].verdict != V_CANCEL & !msg[head_unsent()].dropped
  & dist(snd_una, add(snd_gnt, length_of(head_unsent()))) > snd_wnd
==>
begin
  -- A pure ACK one below snd_una is outside every window, so the peer must answer it.
  send_to_peer((snd_una - 1 + SEQ_MOD) % SEQ_MOD, rcv_nxt, 0, 0);
endrule;

-- ENGINE RECEIVE
ruleset i: SlotIn do
  ruleset room: boolean do
    rule "engine receives segment"
      to_engine[i].full & (room | to_engine[i].len > 0)
    ==>
    var s: Segment;
    var acceptable: boolean;
    var advance: boolean;
    begin
      s := to_engine[i];
      clear_in(i);

      if !live() then
        -- Segments after a close go to the host and change nothing here.
      elsif s.rst then
        if s.seq = rcv_nxt then
          close_connection(C_RESET, M_RESET);
        elsif in_window(s.seq, rcv_nxt, RCV_WND) then
          pending_ack := true;
        endif;
      else
        if s.len = 0 then
          acceptable := in_window(s.seq, rcv_nxt, RCV_WND);
        else
          acceptable := in_window(s.seq, rcv_nxt, RCV_WND)
                        | in_window(add(s.seq, s.len - 1), rcv_nxt, RCV_WND);
        endif;

        -- Acknowledgement and window, from every good segment
        if before(snd_nxt, s.ack) then
          error "peer acknowledges bytes that were never sent";
        endif;
        advance := before(snd_una, s.ack);
        if advance then
          snd_una := s.ack;
          dup_count := 0;
          if WITHDRAW_FAST_RTX then fast_rtx := false; endif;
          for m: MsgId do
            if msg[m].state = M_SENT then
              if dist(msg[m].seq, snd_una) >= length_of(m) & dist(msg[m].seq, snd_una) < HALF then
                end_message(m, M_ACKED);
              endif;
            endif;
          endfor;
          if snd_una = snd_nxt then goback := false; undefine rtx_seq; endif;
        elsif s.ack = snd_una & s.len = 0 & s.wnd = snd_wnd & snd_una != snd_nxt then
          if dup_count < DUP_THRESHOLD then
            dup_count := dup_count + 1;
            if dup_count = DUP_THRESHOLD then fast_rtx := true; endif;
          endif;
        endif;
        if (WINDOW_ON_ADVANCE & advance)
           | (!before(s.ack, snd_una)
              & (before(snd_wl1, s.seq) | (snd_wl1 = s.seq & !before(s.ack, snd_wl2)))) then
          snd_wnd := s.wnd;
          snd_wl1 := s.seq;
          snd_wl2 := s.ack;
        endif;

        -- Payload
        if !acceptable then
          pending_ack := true;
        elsif s.len > 0 then
          if s.seq = rcv_nxt & room then
            rcv_nxt := add(rcv_nxt, s.len);
          endif;
          pending_ack := true;
        endif;
      endif;
    endrule;
  endruleset;
endruleset;

-- NETWORK LOSS
ruleset i: SlotOut do
  rule "lose segment to peer"
    to_peer[i].full
  ==>
  begin
    clear_out(i);
  endrule;
endruleset;

ruleset i: SlotIn do
  rule "lose segment to engine"
    to_engine[i].full
  ==>
  begin
    clear_in(i);
  endrule;
endruleset;

-- PEER
ruleset i: SlotOut do
  rule "peer receives segment"
    to_peer[i].full
  ==>
  var s: Segment;
  var wnd: Window;
  var acceptable: boolean;
  var answer: boolean;
  var m: MsgRef;
  begin
    s := to_peer[i];
    clear_out(i);
    wnd := PEER_BUFFER - peer_unread;
    answer := false;

    if s.len = 0 then
      acceptable := (wnd = 0 & s.seq = peer_rcv_nxt) | (wnd > 0 & in_window(s.seq, peer_rcv_nxt, wnd));
    else
      acceptable := wnd > 0 & (in_window(s.seq, peer_rcv_nxt, wnd)
                               | in_window(add(s.seq, s.len - 1), peer_rcv_nxt, wnd));
    endif;

    if !acceptable then
      answer := true;
    else
      if before(peer_snd_nxt, s.ack) then
        error "engine acknowledges peer bytes that were never sent";
      endif;
      if before(peer_snd_una, s.ack) then peer_snd_una := s.ack; endif;

      if s.len > 0 then
        if s.seq = peer_rcv_nxt then
          if s.len > wnd then error "segment beyond the peer window"; endif;
          m := s.msg;
          assert !peer_got[m] "message accepted twice";
          assert msg[m].verdict != V_CANCEL & !msg[m].dropped "cancelled or dropped message accepted";
          for k: MsgId do
            if k < m then
              assert peer_got[k] | msg[k].state = M_CANCELLED | msg[k].state = M_DROPPED
                     | msg[k].state = M_RESET | msg[k].state = M_ABORTED "message accepted out of order";
            endif;
          endfor;
          peer_got[m] := true;
          peer_rcv_nxt := add(peer_rcv_nxt, s.len);
          peer_unread := peer_unread + s.len;
          answer := true;
        elsif before(s.seq, peer_rcv_nxt) then
          error "segment straddles the peer rcv_nxt";
        else
          answer := true;
        endif;
      endif;
    endif;

    -- The peer acknowledges at once, so a coalesced ACK is not modelled.
    if answer then
      send_to_engine(false, peer_snd_nxt, peer_rcv_nxt, 0);
    endif;

    if peer_resetting then
      -- RFC 5961 3.2: answer the challenge ACK with a RST at its ACK number.
      send_to_engine(true, s.ack, 0, 0);
      peer_resetting := false;
    endif;
  endrule;
endruleset;

rule "peer application reads"
  live() & peer_unread > 0
==>
begin
  peer_unread := peer_unread - 1;
  send_to_engine(false, peer_snd_nxt, peer_rcv_nxt, 0);
endrule;

rule "peer sends data"
  live() & dist(peer_start, peer_snd_nxt) < PEER_BYTES
==>
begin
  send_to_engine(false, peer_snd_nxt, peer_rcv_nxt, 1);
  peer_snd_nxt := add(peer_snd_nxt, 1);
endrule;

rule "peer retransmits"
  live() & peer_snd_una != peer_snd_nxt
==>
begin
  send_to_engine(false, peer_snd_una, peer_rcv_nxt, 1);
endrule;

ruleset offset: 0..1 do
  rule "peer sends RST"
    live() & peer_rst_left > 0
  ==>
  begin
    -- Offset 0 is exact only when the engine has every peer byte.
    send_to_engine(true, add(peer_snd_nxt, offset), peer_rcv_nxt, 0);
    peer_rst_left := peer_rst_left - 1;
    peer_resetting := offset = 0;
  endrule;
endruleset;

-- SOFTWARE COMMANDS
rule "drain"
  conn = C_ESTABLISHED & drains > 0
==>
begin
  drains := drains - 1;
  conn := C_DRAINING;
end;

rule "drain ends"
  conn = C_DRAINING & !held() & (DRAIN_WAITS_ACK -> !pending_ack & pipe_count() = 0)
==>
begin
  assert !pending_ack "drain ends with a received segment unacknowledged";
  assert pipe_count() = 0 "drain ends with a frame in flight";
  close_connection(C_CLOSED, M_ABORTED);
end;

rule "abort"
  live() & aborts > 0
==>
begin
  aborts := aborts - 1;
  close_connection(C_CLOSED, M_ABORTED);
end;

rule "reopen"
  !live() & reopens > 0
==>
begin
  -- The new handshake and its sequence numbers keep old segments out, so the network
  -- starts empty.
  reopens := reopens - 1;
  conn := C_ESTABLISHED;
  snd_una := REOPEN_ISS;
  snd_gnt := REOPEN_ISS;
  snd_nxt := REOPEN_ISS;
  snd_wnd := PEER_BUFFER;
  snd_wl1 := (REOPEN_PEER_ISS - 1 + SEQ_MOD) % SEQ_MOD;
  snd_wl2 := REOPEN_ISS;
  rcv_nxt := REOPEN_PEER_ISS;
  for i: SlotOut do clear_out(i); endfor;
  for i: SlotIn do clear_in(i); endfor;
  peer_rcv_nxt := REOPEN_ISS;
  peer_unread := 0;
  peer_snd_una := REOPEN_PEER_ISS;
  peer_snd_nxt := REOPEN_PEER_ISS;
  peer_start := REOPEN_PEER_ISS;
  peer_resetting := false;
end;

-- END OF RUN
rule "run finished"
  next_msg = MSGS & all_resolved()
==>
begin
end;

-- START
startstate
begin
  conn := C_ESTABLISHED;
  for m: MsgId do
    msg[m].state := M_ABSENT;
    undefine msg[m].spec;
    undefine msg[m].verdict;
    undefine msg[m].complete;
    undefine msg[m].dropped;
    undefine msg[m].seq;
    peer_got[m] := false;
  endfor;
  for m: MsgId do msg[m].verdict := V_NONE; endfor;
  next_msg := 0;
  snd_una := ISS;
  snd_gnt := ISS;
  snd_nxt := ISS;
  snd_wnd := PEER_BUFFER;
  snd_wl1 := PEER_ISS;
  snd_wl2 := ISS;
  rcv_nxt := PEER_ISS;
  pending_ack := false;
  dup_count := 0;
  fast_rtx := false;
  goback := false;
  undefine rtx_seq;
  for p: PipeIndex do
    pipe[p].valid := false;
    undefine pipe[p].kind;
    undefine pipe[p].msg;
    undefine pipe[p].seq;
    undefine pipe[p].ack;
  endfor;
  for i: SlotOut do clear_out(i); endfor;
  for i: SlotIn do clear_in(i); endfor;
  peer_rcv_nxt := ISS;
  peer_unread := 0;
  peer_snd_una := PEER_ISS;
  peer_snd_nxt := PEER_ISS;
  peer_rst_left := RST_BUDGET;
  peer_resetting := false;
  peer_start := PEER_ISS;
  drains := DRAINS;
  aborts := ABORTS;
  reopens := REOPENS;
end;

-- INVARIANTS
invariant "snd_una <= snd_nxt <= snd_gnt"
  dist(snd_una, snd_nxt) <= dist(snd_una, snd_gnt) & dist(snd_una, snd_gnt) <= 4;

invariant "granted bytes within the peer right edge"
  dist(snd_una, snd_gnt) <= dist(snd_una, add(peer_rcv_nxt, PEER_BUFFER - peer_unread));

liveness "every message resolved and every peer byte acknowledged"
  next_msg = MSGS & all_resolved();

invariant "a closed connection holds no message"
  live() | !held();
