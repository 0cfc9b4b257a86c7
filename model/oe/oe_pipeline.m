-- SIZES AND RULES
const
  MSGS: 3;
  VERDICTS: 2;                 -- verdict queue entries
  VERDICT_LATENCY: 8;          -- makes the start rule bind for one-beat messages
  AGE_MAX: 9;                  -- VERDICT_LATENCY + 1
  SEQ_MOD: 16;
  HALF: 8;
  ISS: 14;                     -- wraps inside the run
  PEER_ISS: 5;
  REOPEN_ISS: 3;               -- sequence numbers of the reopened connection
  REOPEN_PEER_ISS: 9;
  PEER_BYTES: 2;
  MAX_WINDOW: 3;
  ACK_BEATS: 4;                -- 54-byte header
  RETRANSMIT: false;           -- retransmission timer, duplicate ACKs, loss
  LOSSES: 1;                   -- good frames that the network may lose
  EXPIRIES: 2;                 -- timer expiries before the cooperative phase
  CLOSES: 0;                   -- ABORT commands
  REOPENS: 0;                  -- OPEN commands after a close
  GENERATIONS: 4;              -- generation counter modulo
  RING_FULL: true;             -- the queue is full while the entry at the counter is in use
  MARK_LATCH: true;            -- abort mark held from the first offer of the last beat
  SET_OVER_CLEAR: true;        -- pending ACK set wins over a clear in the same cycle
  ACK_CLEAR: 0;                -- 0 good end with equal ACK, 1 any good end, 2 at grant
  HOLD_TO_APPLY: true;         -- a frame blocks its connection until its done event is applied
  END_HOLD_TO_APPLY: true;     -- and until its message end event is applied
  ACK_AFTER_FRAME: true;       -- a pure ACK waits while a frame is between grant and end
  RELEASE_WAITS: true;         -- the send buffer keeps a message while a frame reads it
  TIMER_NEW_NXT: true;         -- an advancing ACK compares snd_una with snd_nxt after this cycle's frame end
  CLOSE_AFTER_OFFER: false;    -- a close also dooms a frame whose last beat is already offered
  STALL_BOUND: 40;             -- cycles without progress allowed while draining
  TIMER_INPUTS: RETRANSMIT ? 1 : 0;
  LOSS_INPUTS: RETRANSMIT & LOSSES > 0 ? 1 : 0;
  COMMAND_INPUTS: CLOSES > 0 ? 2 : 0;

type
  Seq: 0..SEQ_MOD - 1;
  MsgId: 1..MSGS;
  MsgRef: 0..MSGS;
  Length: 1..2;                -- beats of payload, also the sequence length
  Beat: 0..7;
  Age: 0..AGE_MAX;
  VIndex: 0..VERDICTS - 1;
  Window: 0..MAX_WINDOW;
  Generation: 0..GENERATIONS - 1;

  MsgState: enum { M_ABSENT, M_QUEUED, M_GRANTED, M_GOOD, M_ACKED, M_DISCARDED };
  EntryState: enum { E_FREE, E_WAIT, E_PASS, E_CANCEL };
  FrameKind: enum { F_NEW, F_RTX, F_ACK };
  MsgInput: enum { I_NONE, I_PLAIN_1, I_PLAIN_2, I_SPEC_1, I_SPEC_2, I_SPEC_BAD };
  VerdictInput: enum { V_NONE, V_PASS, V_CANCEL };
  RxInput: enum { R_NONE, R_DATA, R_ACK_CLOSED, R_ACK_OPEN };
  Command: 0..COMMAND_INPUTS;   -- none, ABORT, OPEN

  Descriptor: record
    state: MsgState;
    spec: boolean;
    len: Length;
    vidx: VIndex;
    seq: Seq;                  -- from the grant on, kept while the message ended good
    age: Age;                  -- cycles since the first beat, saturating
    complete: boolean;         -- end event applied
    dropped: boolean;
    in_time: boolean;          -- pass accepted no later than VERDICT_LATENCY
  end;

  Entry: record
    state: EntryState;
    done: boolean;             -- message ended good or discarded
    msg: MsgRef;
  end;

  Frame: record
    valid: boolean;
    kind: FrameKind;
    msg: MsgRef;
    gen: Generation;
    beats: Beat;
    seq: Seq;
    ack: Seq;
    beat: Beat;
    offered: boolean;          -- last beat offered at least once
    mark: boolean;             -- mark seen at the first offer
    doomed: boolean;           -- in flight at a close
    good: boolean;             -- frame done register only
  end;

  EndEvent: record
    valid: boolean;
    msg: MsgRef;
    gen: Generation;
    dropped: boolean;
  end;

var
  -- TXIN AND VERDICT QUEUE
  desc: array [MsgId] of Descriptor;
  next_msg: MsgRef;
  in_msg: MsgRef;              -- message whose later beats are expected
  in_beats: 0..2;
  in_len: 0..2;
  in_gen: Generation;
  end_event: EndEvent;
  entry: array [VIndex] of Entry;
  alloc_ptr: VIndex;
  bind_ptr: VIndex;

  -- CONNECTION TABLE
  live: boolean;
  gen: Generation;
  snd_una: Seq;
  snd_gnt: Seq;
  snd_nxt: Seq;
  snd_wnd: Window;
  rcv_nxt: Seq;
  pending_ack: boolean;
  timer: boolean;              -- running
  dup_count: 0..3;
  fast_rtx: boolean;
  goback: boolean;
  recover: Seq;
  walk: MsgRef;                -- next message the go-back looks at, 0 when done

  -- GRANT REGISTER AND FRAME PIPELINE
  grant: Frame;
  staged: Frame;               -- accepted by txframe, header being built
  current: Frame;              -- beats on the MAC stream
  frame_done: Frame;

  -- PEER, ENVIRONMENT AND CHECKER STATE
  peer_rcv_nxt: Seq;
  peer_acked: Seq;             -- highest ACK number the peer has received
  peer_owes: boolean;          -- the peer has a segment to answer
  peer_sent: 0..PEER_BYTES;
  stream_end: Seq;             -- end of the messages that ended good, in order
  losses: 0..LOSSES;
  expiries: 0..EXPIRIES;
  closes: 0..CLOSES;
  reopens: 0..REOPENS;
  spec_order: array [MsgId] of MsgRef;
  spec_count: 0..MSGS;
  verdict_count: 0..MSGS;
  draining: boolean;           -- inputs have turned cooperative
  stall: 0..STALL_BOUND;

-- ARITHMETIC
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

function beats_of(n: Length): Beat;
begin
  if n = 1 then return 4; else return 6; endif;
end;

function length_of(f: Frame): Length;
begin
  if f.beats = 4 then return 1; else return 2; endif;
end;

function earliest(m: MsgId): Age;
var n: 0..8;
var fb: 0..8;
var e: 0..16;
begin
  -- E = max(n, spec ? VERDICT_LATENCY + 2 - fb : 0) - 3, never before cycle 1
  n := desc[m].len;
  fb := beats_of(desc[m].len);
  e := n;
  if desc[m].spec & VERDICT_LATENCY + 2 - fb > e then e := VERDICT_LATENCY + 2 - fb; endif;
  if e < 4 then return 1; else return e - 3; endif;
end;

-- DERIVED SIGNALS
function own(f: Frame): boolean;
begin
  return f.valid & live & f.gen = gen;
end;

function blocks(f: Frame): boolean;
begin
  return own(f) & f.kind = F_NEW & (desc[f.msg].spec | !desc[f.msg].complete);
end;

function unresolved(): boolean;
begin
  return blocks(grant) | blocks(staged) | blocks(current) | (HOLD_TO_APPLY & blocks(frame_done));
end;

function reads(f: Frame; m: MsgId): boolean;
begin
  return own(f) & f.kind != F_ACK & f.msg = m;
end;

function head(): MsgRef;
begin
  for m: MsgId do
    if desc[m].state = M_QUEUED then return m; endif;
  endfor;
  return 0;
end;

function covered(m: MsgId): boolean;
begin
  return dist(desc[m].seq, snd_una) >= desc[m].len & dist(desc[m].seq, snd_una) < HALF;
end;

function fast_candidate(): MsgRef;
begin
  for m: MsgId do
    if desc[m].state = M_GOOD & dist(desc[m].seq, snd_una) < desc[m].len then return m; endif;
  endfor;
  return 0;
end;

function walk_candidate(): MsgRef;
begin
  -- Messages that ended good below the recover point and not wholly acknowledged
  if walk = 0 then return 0; endif;
  for m: MsgId do
    if m >= walk & desc[m].state = M_GOOD & !covered(m) & before(desc[m].seq, recover) then
      return m;
    endif;
  endfor;
  return 0;
end;

function release_candidate(): MsgRef;
begin
  for m: MsgId do
    if desc[m].state = M_GOOD then
      if covered(m) then return m; else return 0; endif;
    endif;
  endfor;
  return 0;
end;

function mark_of(f: Frame): boolean;
begin
  if !own(f) then return true; endif;
  if f.kind != F_NEW then return false; endif;
  return desc[f.msg].dropped
         | (desc[f.msg].spec & entry[desc[f.msg].vidx].state != E_PASS);
end;

function queue_full(): boolean;
begin
  if RING_FULL then
    return entry[alloc_ptr].state != E_FREE;
  endif;
  for v: VIndex do
    if entry[v].state = E_FREE then return false; endif;
  endfor;
  return true;
end;

function quiet(): boolean;
begin
  return !grant.valid & !staged.valid & !current.valid & !frame_done.valid & !end_event.valid
         & !peer_owes & walk = 0 & !fast_rtx;
end;

function resolved(): boolean;
begin
  for m: MsgId do
    if desc[m].state != M_ABSENT & desc[m].state != M_ACKED & desc[m].state != M_DISCARDED then
      return false;
    endif;
  endfor;
  return in_msg = 0 & verdict_count = spec_count & (!live | peer_acked = rcv_nxt)
         & !grant.valid & !staged.valid & !current.valid & !frame_done.valid & !end_event.valid;
end;

function open_work(): 0..16;
var n: 0..16;
begin
  -- Falls at every step that brings the run closer to resolved.
  n := spec_count - verdict_count;
  if live then n := n + dist(peer_acked, rcv_nxt); endif;
  for m: MsgId do
    if desc[m].state = M_QUEUED | desc[m].state = M_GRANTED | desc[m].state = M_GOOD then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure clear_frame(var f: Frame);
begin
  f.valid := false;
  undefine f.kind;
  undefine f.msg;
  undefine f.gen;
  undefine f.beats;
  undefine f.seq;
  undefine f.ack;
  undefine f.beat;
  undefine f.offered;
  undefine f.mark;
  undefine f.doomed;
  undefine f.good;
end;

procedure retire(m: MsgId; s: MsgState);
begin
  if desc[m].spec & desc[m].state != M_GOOD then entry[desc[m].vidx].done := true; endif;
  desc[m].state := s;
  undefine desc[m].len;
  undefine desc[m].seq;
  undefine desc[m].age;
  undefine desc[m].complete;
  undefine desc[m].dropped;
  undefine desc[m].in_time;
end;

procedure end_good(m: MsgId);
begin
  -- Length and sequence number stay for retransmission.
  desc[m].state := M_GOOD;
  if desc[m].spec then entry[desc[m].vidx].done := true; endif;
  undefine desc[m].age;
  undefine desc[m].complete;
  undefine desc[m].dropped;
  undefine desc[m].in_time;
end;

procedure doom(var f: Frame);
begin
  if f.valid & (CLOSE_AFTER_OFFER | !f.offered) then f.doomed := true; endif;
end;

-- CLOCK EDGE
ruleset msg_in: MsgInput; verdict_in: VerdictInput; rx_in: RxInput; mac_ready: boolean;
        loss_in: 0..LOSS_INPUTS; timer_in: 0..TIMER_INPUTS; command: Command do
  rule "clock"
    -- I_PLAIN_1 stands for a valid beat inside a message, I_NONE for a gap
    (in_msg != 0 -> msg_in = I_NONE | msg_in = I_PLAIN_1)
    & (msg_in != I_NONE & in_msg = 0 -> next_msg < MSGS & !queue_full())
    & (verdict_in != V_NONE -> entry[bind_ptr].state = E_WAIT)
    & (rx_in = R_DATA -> peer_sent < PEER_BYTES)
    & (rx_in != R_NONE -> live)
    & (mac_ready -> current.valid)
    & (loss_in = 1 -> losses > 0 & frame_done.valid & frame_done.good)
    & (timer_in = 1 -> timer)
    & (command = 1 -> live & closes > 0)
    & (command = 2 -> !live & reopens > 0)
    & (!draining -> (timer_in = 1 -> expiries > 0))
    -- While draining: no new work or loss, every verdict a pass at once, the window opened,
    -- the peer answering what it received, the MAC ready, and the timer expiring only when
    -- nothing else is left to happen
    & (draining -> !resolved()
                   & (in_msg = 0 -> msg_in = I_NONE) & (in_msg != 0 -> msg_in = I_PLAIN_1)
                   & (verdict_in = (entry[bind_ptr].state = E_WAIT ? V_PASS : V_NONE))
                   & rx_in = ((live & (peer_owes | snd_wnd != MAX_WINDOW)) ? R_ACK_OPEN : R_NONE)
                   & mac_ready = current.valid & loss_in = 0 & command = 0
                   & (timer_in = 1) = (timer & quiet()))
  ==>
  var last: boolean;
  var accept: boolean;
  var mark: boolean;
  var moved: boolean;
  var taken: boolean;
  var h: MsgRef;
  var m: MsgRef;
  var r: MsgRef;
  var eligible: boolean;
  var rtx_ok: boolean;
  var unres: boolean;
  var in_flight: boolean;
  var grant_free: boolean;
  var discard: boolean;
  var ack_clear: boolean;
  var ack_set: boolean;
  var closing: boolean;
  var applies: boolean;
  var advance: boolean;
  var ended_good: boolean;
  var next_grant: Frame;
  var next_done: Frame;
  var old_rcv_nxt: Seq;
  var old_snd_gnt: Seq;
  var old_snd_una: Seq;
  var old_snd_nxt: Seq;
  var old_peer_rcv_nxt: Seq;
  var gnt_delta: -4..2;
  var spec: boolean;
  var bad: boolean;
  var len: Length;
  var work: 0..16;
  var lose: boolean;
  var expire: boolean;
  begin
    lose := loss_in = 1;
    expire := timer_in = 1;
    work := open_work();
    spec := msg_in = I_SPEC_1 | msg_in = I_SPEC_2 | msg_in = I_SPEC_BAD;
    bad := msg_in = I_SPEC_BAD;
    len := (msg_in = I_PLAIN_2 | msg_in = I_SPEC_2) ? 2 : 1;
    old_rcv_nxt := rcv_nxt;
    old_peer_rcv_nxt := peer_rcv_nxt;
    old_snd_gnt := snd_gnt;
    old_snd_una := snd_una;
    old_snd_nxt := snd_nxt;
    gnt_delta := 0;
    ack_clear := false;
    ack_set := false;
    advance := false;
    ended_good := false;
    closing := command = 1;
    if expire & !draining then expiries := expiries - 1; endif;
    if lose then losses := losses - 1; endif;
    if rx_in != R_NONE then peer_owes := false; endif;

    -- SCHEDULER INPUTS
    -- Eligibility reads the state registered before this edge.
    unres := unresolved();
    in_flight := grant.valid | staged.valid | current.valid;
    h := head();
    eligible := false;
    discard := false;
    if live & h != 0 then
      discard := desc[h].dropped | (desc[h].spec & entry[desc[h].vidx].state = E_CANCEL);
      eligible := !discard & !unres & desc[h].age >= earliest(h)
                  & dist(snd_una, add(snd_gnt, desc[h].len)) <= snd_wnd;
    endif;
    r := 0;
    if fast_rtx then
      r := fast_candidate();
      if r = 0 then error "fast retransmission with no message at snd_una"; endif;
    elsif walk != 0 then
      r := walk_candidate();
      if r = 0 then walk := 0; endif;
    endif;
    rtx_ok := live & r != 0 & !unres;

    -- MAC STREAM AND ABORT MARK
    last := current.valid & current.beat = current.beats - 1;
    accept := current.valid & mac_ready;
    mark := false;
    if last then
      if MARK_LATCH & current.offered then
        mark := current.mark;
      else
        mark := mark_of(current);
      endif;
      if current.offered then
        assert mark = current.mark "abort mark changed after the first offer";
      endif;
    endif;
    clear_frame(next_done);
    if accept & last then
      next_done := current;
      next_done.good := !mark;
      assert mark | !current.doomed "frame in flight at a close ends good";
      if !mark & current.kind = F_RTX & own(current) then
        assert desc[current.msg].state = M_GOOD "retransmission of a message that did not end good";
        assert current.seq = desc[current.msg].seq "retransmission away from its stream position";
      endif;
    endif;

    -- TXFRAME STAGES
    moved := staged.valid & (!current.valid | (accept & last));
    taken := grant.valid & (!staged.valid | moved);
    grant_free := !grant.valid | taken;
    eligible := eligible & grant_free;
    rtx_ok := rtx_ok & grant_free;
    if accept & last then
      clear_frame(current);
    elsif accept then
      current.beat := current.beat + 1;
    elsif last & !current.offered then
      current.offered := true;
      current.mark := mark;
    endif;
    if moved then
      current := staged;
      current.beat := 0;
      current.offered := false;
      clear_frame(staged);
    endif;
    if taken then
      staged := grant;
      clear_frame(grant);
    endif;

    -- SCHEDULER
    clear_frame(next_grant);
    if discard then
      retire(h, M_DISCARDED);
    endif;
    if rtx_ok then
      next_grant.valid := true;
      next_grant.kind := F_RTX;
      next_grant.msg := r;
      next_grant.beats := beats_of(desc[r].len);
      next_grant.seq := desc[r].seq;
      if fast_rtx then
        fast_rtx := false;
      else
        walk := (r = MSGS) ? 0 : r + 1;
      endif;
    elsif discard then
    elsif eligible then
      next_grant.valid := true;
      next_grant.kind := F_NEW;
      next_grant.msg := h;
      next_grant.beats := beats_of(desc[h].len);
      next_grant.seq := snd_gnt;
      desc[h].state := M_GRANTED;
      desc[h].seq := snd_gnt;
      gnt_delta := desc[h].len;
    elsif live & pending_ack & !unres & grant_free
          & !(ACK_AFTER_FRAME & in_flight) then
      next_grant.valid := true;
      next_grant.kind := F_ACK;
      next_grant.msg := 0;
      next_grant.beats := ACK_BEATS;
      next_grant.seq := snd_gnt;
    endif;
    if next_grant.valid then
      if ACK_CLEAR = 2 then ack_clear := true; endif;
      next_grant.ack := rcv_nxt;
      next_grant.gen := gen;
      next_grant.beat := 0;
      next_grant.offered := false;
      next_grant.doomed := false;
      grant := next_grant;
    endif;

    -- FRAME DONE INTO THE CONNECTION TABLE AND THE PEER
    -- A command goes first, so an event of the connection it closes has no effect.
    if frame_done.valid & own(frame_done) & !closing then
      m := frame_done.msg;
      if frame_done.good then
        if before(peer_acked, frame_done.ack) then peer_acked := frame_done.ack; endif;
        if frame_done.ack = old_rcv_nxt | ACK_CLEAR = 1 then ack_clear := true; endif;
      endif;
      if frame_done.kind = F_NEW then
        if frame_done.good then
          assert !desc[m].dropped & (!desc[m].spec | entry[desc[m].vidx].state = E_PASS)
                 "cancelled or dropped message in a good frame";
          assert frame_done.seq = stream_end "frame sequence number is not the stream position";
          for k: MsgId do
            if k < m then
              assert desc[k].state = M_GOOD | desc[k].state = M_ACKED | desc[k].state = M_DISCARDED
                     "message sent out of order";
            endif;
          endfor;
          stream_end := add(stream_end, desc[m].len);
          snd_nxt := add(snd_nxt, desc[m].len);
          ended_good := true;
          end_good(m);
        else
          assert !desc[m].in_time | desc[m].dropped "verdict in time but the frame was aborted";
          if desc[m].dropped then
            retire(m, M_DISCARDED);
          else
            gnt_delta := gnt_delta - desc[m].len;
            desc[m].state := M_QUEUED;
            undefine desc[m].seq;
          endif;
        endif;
      elsif frame_done.kind = F_ACK & frame_done.good then
        assert frame_done.seq = stream_end "pure ACK sequence number is not the stream position";
      endif;

      -- The peer takes in-order bytes and answers everything else.
      if frame_done.good & !lose then
        if frame_done.kind = F_ACK then
          if frame_done.seq != peer_rcv_nxt then peer_owes := true; endif;
        elsif frame_done.seq = peer_rcv_nxt then
          peer_rcv_nxt := add(peer_rcv_nxt, length_of(frame_done));
          peer_owes := true;
        elsif before(frame_done.seq, peer_rcv_nxt)
              & before(peer_rcv_nxt, add(frame_done.seq, length_of(frame_done))) then
          error "segment straddles the peer rcv_nxt";
        else
          peer_owes := true;
        endif;
      endif;
    endif;
    frame_done := next_done;

    -- MESSAGE END EVENT INTO THE DESCRIPTOR AND CONNECTION TABLE
    if end_event.valid then
      m := end_event.msg;
      if live & end_event.gen = gen & !closing then
        desc[m].complete := true;
        desc[m].dropped := end_event.dropped;
        if end_event.dropped & desc[m].state = M_GRANTED then
          gnt_delta := gnt_delta - desc[m].len;
        endif;
      endif;
      end_event.valid := false;
      undefine end_event.msg;
      undefine end_event.gen;
      undefine end_event.dropped;
    endif;

    -- AGE
    for k: MsgId do
      if (desc[k].state = M_QUEUED | desc[k].state = M_GRANTED) & desc[k].age < AGE_MAX then
        desc[k].age := desc[k].age + 1;
      endif;
    endfor;

    -- VERDICT PORT
    if verdict_in != V_NONE then
      verdict_count := verdict_count + 1;
      assert entry[bind_ptr].msg = spec_order[verdict_count] "verdict bound to the wrong message";
      m := entry[bind_ptr].msg;
      if verdict_in = V_PASS then
        entry[bind_ptr].state := E_PASS;
        if desc[m].state = M_QUEUED | desc[m].state = M_GRANTED then
          desc[m].in_time := desc[m].age <= VERDICT_LATENCY;
        endif;
      else
        entry[bind_ptr].state := E_CANCEL;
      endif;
      bind_ptr := (bind_ptr + 1) % VERDICTS;
    endif;

    -- MESSAGE INPUT
    if in_msg != 0 then
      m := in_msg;
      if msg_in = I_NONE | in_beats + 1 = in_len then
        end_event.valid := true;
        end_event.msg := m;
        end_event.gen := in_gen;
        end_event.dropped := msg_in = I_NONE;
        if !END_HOLD_TO_APPLY & live & in_gen = gen then desc[m].complete := true; endif;
        in_msg := 0;
        in_beats := 0;
        in_len := 0;
        undefine in_gen;
      else
        in_beats := in_beats + 1;
      endif;
    elsif msg_in != I_NONE then
      m := next_msg + 1;
      next_msg := m;
      desc[m].spec := spec;
      if spec then
        assert entry[alloc_ptr].state = E_FREE "verdict entry reused while in use";
        entry[alloc_ptr].state := E_WAIT;
        entry[alloc_ptr].done := false;
        entry[alloc_ptr].msg := m;
        desc[m].vidx := alloc_ptr;
        alloc_ptr := (alloc_ptr + 1) % VERDICTS;
        spec_count := spec_count + 1;
        spec_order[spec_count] := m;
      endif;
      if bad | !live then
        -- Dropped whole at the first beat: no descriptor, verdict still owed.
        retire(m, M_DISCARDED);
        if !bad & len = 2 then
          in_msg := m;
          in_beats := 1;
          in_len := 2;
          in_gen := gen;
        endif;
      else
        desc[m].state := M_QUEUED;
        desc[m].len := len;
        desc[m].age := 1;
        desc[m].complete := false;
        desc[m].dropped := false;
        desc[m].in_time := false;
        if len = 1 then
          end_event.valid := true;
          end_event.msg := m;
          end_event.gen := gen;
          end_event.dropped := false;
        else
          in_msg := m;
          in_beats := 1;
          in_len := 2;
          in_gen := gen;
        endif;
      endif;
    endif;

    -- VERDICT QUEUE RELEASE
    for v: VIndex do
      if (entry[v].state = E_PASS | entry[v].state = E_CANCEL) & entry[v].done then
        entry[v].state := E_FREE;
        undefine entry[v].done;
        undefine entry[v].msg;
      endif;
    endfor;

    -- SEND BUFFER RELEASE
    -- One message a cycle, from snd_una as registered before this edge.
    if live then
      m := release_candidate();
      if m != 0 then
        if !RELEASE_WAITS | !(reads(grant, m) | reads(staged, m) | reads(current, m)) then
          assert !(reads(grant, m) | reads(staged, m) | reads(current, m))
                 "send buffer releases a message that a frame still reads";
          retire(m, M_ACKED);
        endif;
      endif;
    endif;

    -- PEER SEGMENT INTO THE CONNECTION TABLE
    if rx_in != R_NONE & !closing then
      if before(old_snd_nxt, old_peer_rcv_nxt) then error "ACK above snd_nxt"; endif;
      if before(snd_una, old_peer_rcv_nxt) then
        snd_una := old_peer_rcv_nxt;
        advance := true;
        dup_count := 0;
        fast_rtx := false;
        if goback & !before(snd_una, recover) then
          goback := false;
          undefine recover;
          walk := 0;
        endif;
      elsif rx_in != R_DATA & old_peer_rcv_nxt = snd_una & snd_una != old_snd_nxt
            & snd_wnd = (rx_in = R_ACK_OPEN ? MAX_WINDOW : 0) then
        if dup_count < 3 then
          dup_count := dup_count + 1;
          if dup_count = 3 & !goback then fast_rtx := true; endif;
        endif;
      endif;
      if rx_in = R_ACK_CLOSED then snd_wnd := 0; endif;
      if rx_in = R_ACK_OPEN then snd_wnd := MAX_WINDOW; endif;
      if rx_in = R_DATA then
        rcv_nxt := add(rcv_nxt, 1);
        peer_sent := peer_sent + 1;
        ack_set := true;
      endif;
    endif;

    -- RETRANSMISSION TIMER
    if closing then
      timer := false;
    elsif advance & RETRANSMIT then
      -- The ACK wins over an expiry in the same cycle.
      if TIMER_NEW_NXT then
        timer := snd_una != snd_nxt;
      else
        timer := snd_una != old_snd_nxt;
      endif;
    elsif expire & old_snd_una != old_snd_nxt then
      goback := true;
      recover := old_snd_nxt;
      walk := 1;
    elsif expire then
      timer := false;
    elsif ended_good & !timer & RETRANSMIT then
      timer := true;
    endif;

    -- CONNECTION FIELDS
    snd_gnt := (old_snd_gnt + gnt_delta + SEQ_MOD) % SEQ_MOD;
    if SET_OVER_CLEAR then
      pending_ack := (pending_ack & !ack_clear) | ack_set;
    else
      pending_ack := (pending_ack | ack_set) & !ack_clear;
    endif;

    -- COMMANDS
    if closing then
      closes := closes - 1;
      live := false;
      for k: MsgId do
        if desc[k].state = M_QUEUED | desc[k].state = M_GRANTED | desc[k].state = M_GOOD then
          retire(k, M_DISCARDED);
        endif;
      endfor;
      doom(grant);
      doom(staged);
      doom(current);
      pending_ack := false;
      dup_count := 0;
      fast_rtx := false;
      goback := false;
      undefine recover;
      walk := 0;
      peer_owes := false;
    elsif command = 2 then
      reopens := reopens - 1;
      live := true;
      gen := (gen + 1) % GENERATIONS;
      snd_una := REOPEN_ISS;
      snd_gnt := REOPEN_ISS;
      snd_nxt := REOPEN_ISS;
      snd_wnd := MAX_WINDOW;
      rcv_nxt := REOPEN_PEER_ISS;
      pending_ack := false;
      timer := false;
      peer_rcv_nxt := REOPEN_ISS;
      peer_acked := REOPEN_PEER_ISS;
      peer_owes := false;
      stream_end := REOPEN_ISS;
    endif;

    -- PROGRESS WHILE DRAINING
    if draining then
      if open_work() < work then
        stall := 0;
      elsif stall = STALL_BOUND then
        error "no progress while draining";
      else
        stall := stall + 1;
      endif;
    endif;
  endrule;
endruleset;

-- PROGRESS CHECK
rule "start draining"
  !draining
==>
begin
  draining := true;
  stall := 0;
end;

rule "drained"
  draining & resolved()
==>
begin
end;

-- START
startstate
begin
  for m: MsgId do
    desc[m].state := M_ABSENT;
    undefine desc[m].spec;
    undefine desc[m].len;
    undefine desc[m].vidx;
    undefine desc[m].seq;
    undefine desc[m].age;
    undefine desc[m].complete;
    undefine desc[m].dropped;
    undefine desc[m].in_time;
    spec_order[m] := 0;
  endfor;
  next_msg := 0;
  in_msg := 0;
  in_beats := 0;
  in_len := 0;
  undefine in_gen;
  end_event.valid := false;
  undefine end_event.msg;
  undefine end_event.gen;
  undefine end_event.dropped;
  for v: VIndex do
    entry[v].state := E_FREE;
    undefine entry[v].done;
    undefine entry[v].msg;
  endfor;
  alloc_ptr := 0;
  bind_ptr := 0;
  live := true;
  gen := 0;
  snd_una := ISS;
  snd_gnt := ISS;
  snd_nxt := ISS;
  snd_wnd := MAX_WINDOW;
  rcv_nxt := PEER_ISS;
  pending_ack := false;
  timer := false;
  dup_count := 0;
  fast_rtx := false;
  goback := false;
  undefine recover;
  walk := 0;
  clear_frame(grant);
  clear_frame(staged);
  clear_frame(current);
  clear_frame(frame_done);
  peer_rcv_nxt := ISS;
  peer_acked := PEER_ISS;
  peer_owes := false;
  peer_sent := 0;
  stream_end := ISS;
  losses := LOSSES;
  expiries := EXPIRIES;
  closes := CLOSES;
  reopens := REOPENS;
  spec_count := 0;
  verdict_count := 0;
  draining := false;
  stall := 0;
end;

-- INVARIANTS
invariant "snd_una <= snd_nxt <= snd_gnt"
  dist(snd_una, snd_nxt) <= dist(snd_una, snd_gnt) & dist(snd_una, snd_gnt) <= MAX_WINDOW;

invariant "at most one frame of the connection unresolved"
  (blocks(grant) ? 1 : 0) + (blocks(staged) ? 1 : 0) + (blocks(current) ? 1 : 0)
  + (HOLD_TO_APPLY & blocks(frame_done) ? 1 : 0) <= 1;

invariant "peer never ahead of the stream"
  !live | dist(peer_rcv_nxt, stream_end) < HALF;
