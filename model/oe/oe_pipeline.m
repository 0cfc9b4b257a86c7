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
  PEER_BYTES: 2;
  MAX_WINDOW: 3;
  ACK_BEATS: 4;                -- 54-byte header
  RING_FULL: true;             -- the queue is full while the entry at the counter is in use
  MARK_LATCH: true;            -- abort mark held from the first offer of the last beat
  SET_OVER_CLEAR: true;        -- pending ACK set wins over a clear in the same cycle
  ACK_CLEAR: 0;                -- 0 good end with equal ACK, 1 any good end, 2 at grant
  HOLD_TO_APPLY: true;         -- a frame blocks its connection until its done event is applied
  END_HOLD_TO_APPLY: true;     -- and until its message end event is applied
  ACK_AFTER_FRAME: true;       -- a pure ACK waits while a frame is between grant and end
  STALL_BOUND: 24;             -- cycles without progress allowed while draining

type
  Seq: 0..SEQ_MOD - 1;
  MsgId: 1..MSGS;
  MsgRef: 0..MSGS;
  Length: 1..2;                -- beats of payload, also the sequence length
  Beat: 0..7;
  Age: 0..AGE_MAX;
  VIndex: 0..VERDICTS - 1;
  Window: 0..MAX_WINDOW;

  MsgState: enum { M_ABSENT, M_QUEUED, M_GRANTED, M_GOOD, M_DISCARDED };
  EntryState: enum { E_FREE, E_WAIT, E_PASS, E_CANCEL };
  FrameKind: enum { F_NEW, F_ACK };
  MsgInput: enum { I_NONE, I_PLAIN_1, I_PLAIN_2, I_SPEC_1, I_SPEC_2, I_SPEC_BAD };
  VerdictInput: enum { V_NONE, V_PASS, V_CANCEL };
  RxInput: enum { R_NONE, R_DATA, R_ACK_CLOSED, R_ACK_OPEN };

  Descriptor: record
    state: MsgState;
    spec: boolean;
    len: Length;
    vidx: VIndex;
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
    seq: Seq;
    ack: Seq;
    beat: Beat;
    offered: boolean;          -- last beat offered at least once
    mark: boolean;             -- mark seen at the first offer
    good: boolean;             -- frame done register only
  end;

  EndEvent: record
    valid: boolean;
    msg: MsgRef;
    dropped: boolean;
  end;

var
  -- TXIN AND VERDICT QUEUE
  desc: array [MsgId] of Descriptor;
  next_msg: MsgRef;
  in_msg: MsgRef;              -- message whose later beats are expected
  in_beats: 0..2;
  end_event: EndEvent;
  entry: array [VIndex] of Entry;
  alloc_ptr: VIndex;
  bind_ptr: VIndex;

  -- CONNECTION TABLE
  snd_una: Seq;
  snd_gnt: Seq;
  snd_nxt: Seq;
  snd_wnd: Window;
  rcv_nxt: Seq;
  pending_ack: boolean;

  -- GRANT REGISTER AND FRAME PIPELINE
  grant: Frame;
  staged: Frame;               -- accepted by txframe, header being built
  current: Frame;              -- beats on the MAC stream
  frame_done: Frame;

  -- PEER AND CHECKER STATE
  peer_rcv_nxt: Seq;
  peer_acked: Seq;             -- highest ACK number the peer has received
  peer_sent: 0..PEER_BYTES;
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

function sub(a: Seq; n: 0..SEQ_MOD): Seq;
begin
  return (a + SEQ_MOD - n) % SEQ_MOD;
end;

function before(a: Seq; b: Seq): boolean;
begin
  return dist(a, b) > 0 & dist(a, b) < HALF;
end;

function frame_beats(f: Frame): Beat;
begin
  if f.kind = F_ACK then return ACK_BEATS; endif;
  if desc[f.msg].len = 1 then return 4; else return 6; endif;
end;

function earliest(m: MsgId): Age;
var n: 0..8;
var fb: 0..8;
var e: 0..16;
begin
  -- E = max(n, spec ? VERDICT_LATENCY + 2 - fb : 0) - 3, never before cycle 1
  n := desc[m].len;
  if n = 1 then fb := 4; else fb := 6; endif;
  e := n;
  if desc[m].spec & VERDICT_LATENCY + 2 - fb > e then e := VERDICT_LATENCY + 2 - fb; endif;
  if e < 4 then return 1; else return e - 3; endif;
end;

-- DERIVED SIGNALS
function blocks(f: Frame): boolean;
begin
  return f.valid & f.kind = F_NEW & (desc[f.msg].spec | !desc[f.msg].complete);
end;

function unresolved(): boolean;
begin
  return blocks(grant) | blocks(staged) | blocks(current) | (HOLD_TO_APPLY & blocks(frame_done));
end;

function head(): MsgRef;
begin
  for m: MsgId do
    if desc[m].state = M_QUEUED then return m; endif;
  endfor;
  return 0;
end;

function mark_of(f: Frame): boolean;
begin
  if f.kind = F_ACK then return false; endif;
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

function resolved(): boolean;
begin
  for m: MsgId do
    if desc[m].state != M_ABSENT & desc[m].state != M_GOOD & desc[m].state != M_DISCARDED then
      return false;
    endif;
  endfor;
  return in_msg = 0 & verdict_count = spec_count & peer_acked = rcv_nxt
         & !grant.valid & !staged.valid & !current.valid & !frame_done.valid & !end_event.valid;
end;

function open_work(): 0..16;
var n: 0..16;
begin
  -- Falls at every step that brings the run closer to resolved.
  n := spec_count - verdict_count + dist(peer_acked, rcv_nxt);
  for m: MsgId do
    if desc[m].state = M_QUEUED | desc[m].state = M_GRANTED then n := n + 1; endif;
  endfor;
  return n;
end;

procedure clear_frame(var f: Frame);
begin
  f.valid := false;
  undefine f.kind;
  undefine f.msg;
  undefine f.seq;
  undefine f.ack;
  undefine f.beat;
  undefine f.offered;
  undefine f.mark;
  undefine f.good;
end;

procedure retire(m: MsgId; s: MsgState);
begin
  desc[m].state := s;
  if desc[m].spec then entry[desc[m].vidx].done := true; endif;
  undefine desc[m].len;
  undefine desc[m].age;
  undefine desc[m].complete;
  undefine desc[m].dropped;
  undefine desc[m].in_time;
end;

-- CLOCK EDGE
ruleset msg_in: MsgInput; verdict_in: VerdictInput; rx_in: RxInput; mac_ready: boolean do
  rule "clock"
    -- I_PLAIN_1 stands for a valid beat inside a message, I_NONE for a gap
    (in_msg != 0 -> msg_in = I_NONE | msg_in = I_PLAIN_1)
    & (msg_in != I_NONE & in_msg = 0 -> next_msg < MSGS & !queue_full())
    & (verdict_in != V_NONE -> entry[bind_ptr].state = E_WAIT)
    & (rx_in = R_DATA -> peer_sent < PEER_BYTES)
    & (mac_ready -> current.valid)
    -- While draining: no new work, every verdict a pass at once, the window open, the MAC ready
    & (draining -> !resolved()
                   & (in_msg = 0 -> msg_in = I_NONE) & (in_msg != 0 -> msg_in = I_PLAIN_1)
                   & (verdict_in = (entry[bind_ptr].state = E_WAIT ? V_PASS : V_NONE))
                   & rx_in = R_ACK_OPEN & mac_ready = current.valid)
  ==>
  var last: boolean;
  var accept: boolean;
  var mark: boolean;
  var moved: boolean;
  var taken: boolean;
  var h: MsgRef;
  var m: MsgRef;
  var eligible: boolean;
  var unres: boolean;
  var in_flight: boolean;
  var grant_free: boolean;
  var discard: boolean;
  var ack_clear: boolean;
  var ack_set: boolean;
  var next_grant: Frame;
  var next_done: Frame;
  var old_rcv_nxt: Seq;
  var old_snd_gnt: Seq;
  var old_peer_rcv_nxt: Seq;
  var gnt_delta: -4..2;
  var spec: boolean;
  var bad: boolean;
  var len: Length;
  var work: 0..16;
  begin
    work := open_work();
    spec := msg_in = I_SPEC_1 | msg_in = I_SPEC_2 | msg_in = I_SPEC_BAD;
    bad := msg_in = I_SPEC_BAD;
    len := (msg_in = I_PLAIN_2 | msg_in = I_SPEC_2) ? 2 : 1;
    old_rcv_nxt := rcv_nxt;
    old_peer_rcv_nxt := peer_rcv_nxt;
    old_snd_gnt := snd_gnt;
    gnt_delta := 0;
    ack_clear := false;
    ack_set := false;

    -- SCHEDULER INPUTS
    -- Eligibility reads the state registered before this edge.
    unres := unresolved();
    in_flight := grant.valid | staged.valid | current.valid;
    h := head();
    eligible := false;
    discard := false;
    if h != 0 then
      discard := desc[h].dropped | (desc[h].spec & entry[desc[h].vidx].state = E_CANCEL);
      eligible := !discard & !unres & desc[h].age >= earliest(h)
                  & dist(snd_una, add(snd_gnt, desc[h].len)) <= snd_wnd;
    endif;

    -- MAC STREAM AND ABORT MARK
    last := current.valid & current.beat = frame_beats(current) - 1;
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
    endif;

    -- TXFRAME STAGES
    moved := staged.valid & (!current.valid | (accept & last));
    taken := grant.valid & (!staged.valid | moved);
    grant_free := !grant.valid | taken;
    eligible := eligible & grant_free;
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
    elsif eligible then
      next_grant.valid := true;
      next_grant.kind := F_NEW;
      next_grant.msg := h;
      next_grant.seq := snd_gnt;
      next_grant.ack := rcv_nxt;
      desc[h].state := M_GRANTED;
      gnt_delta := desc[h].len;
    elsif pending_ack & !unres & grant_free
          & !(ACK_AFTER_FRAME & in_flight) then
      next_grant.valid := true;
      next_grant.kind := F_ACK;
      next_grant.msg := 0;
      next_grant.seq := snd_gnt;
      next_grant.ack := rcv_nxt;
    endif;
    if next_grant.valid then
      if ACK_CLEAR = 2 then ack_clear := true; endif;
      grant := next_grant;
      grant.beat := 0;
      grant.offered := false;
    endif;

    -- FRAME DONE INTO THE CONNECTION TABLE
    if frame_done.valid then
      m := frame_done.msg;
      if frame_done.good then
        assert frame_done.seq = peer_rcv_nxt "frame sequence number is not the stream position";
        if before(peer_acked, frame_done.ack) then peer_acked := frame_done.ack; endif;
        if frame_done.ack = old_rcv_nxt | ACK_CLEAR = 1 then ack_clear := true; endif;
      endif;
      if frame_done.kind = F_NEW then
        if frame_done.good then
          assert !desc[m].dropped & (!desc[m].spec | entry[desc[m].vidx].state = E_PASS)
                 "cancelled or dropped message in a good frame";
          for k: MsgId do
            if k < m then
              assert desc[k].state = M_GOOD | desc[k].state = M_DISCARDED
                     "message sent out of order";
            endif;
          endfor;
          peer_rcv_nxt := add(peer_rcv_nxt, desc[m].len);
          snd_nxt := add(snd_nxt, desc[m].len);
          retire(m, M_GOOD);
        else
          assert !desc[m].in_time | desc[m].dropped "verdict in time but the frame was aborted";
          if desc[m].dropped then
            retire(m, M_DISCARDED);
          else
            gnt_delta := gnt_delta - desc[m].len;
            desc[m].state := M_QUEUED;
          endif;
        endif;
      endif;
    endif;
    frame_done := next_done;

    -- MESSAGE END EVENT INTO THE DESCRIPTOR AND CONNECTION TABLE
    if end_event.valid then
      m := end_event.msg;
      desc[m].complete := true;
      desc[m].dropped := end_event.dropped;
      if end_event.dropped & desc[m].state = M_GRANTED then
        gnt_delta := gnt_delta - desc[m].len;
      endif;
      end_event.valid := false;
      undefine end_event.msg;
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
      if msg_in = I_NONE then
        end_event.valid := true;
        end_event.msg := m;
        end_event.dropped := true;
        if !END_HOLD_TO_APPLY then desc[m].complete := true; endif;
        in_msg := 0;
        in_beats := 0;
      else
        in_beats := in_beats + 1;
        if in_beats = desc[m].len then
          end_event.valid := true;
          end_event.msg := m;
          end_event.dropped := false;
          if !END_HOLD_TO_APPLY then desc[m].complete := true; endif;
          in_msg := 0;
          in_beats := 0;
        endif;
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
      if bad then
        -- Dropped whole at the first beat: no descriptor, verdict still owed.
        retire(m, M_DISCARDED);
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
          end_event.dropped := false;
        else
          in_msg := m;
          in_beats := 1;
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

    -- PEER SEGMENT INTO THE CONNECTION TABLE
    if rx_in != R_NONE then
      if before(snd_nxt, old_peer_rcv_nxt) then error "ACK above snd_nxt"; endif;
      if before(snd_una, old_peer_rcv_nxt) then snd_una := old_peer_rcv_nxt; endif;
      if rx_in = R_ACK_CLOSED then snd_wnd := 0; endif;
      if rx_in = R_ACK_OPEN then snd_wnd := MAX_WINDOW; endif;
      if rx_in = R_DATA then
        rcv_nxt := add(rcv_nxt, 1);
        peer_sent := peer_sent + 1;
        ack_set := true;
      endif;
    endif;

    -- CONNECTION FIELDS
    snd_gnt := (old_snd_gnt + gnt_delta + SEQ_MOD) % SEQ_MOD;
    if SET_OVER_CLEAR then
      pending_ack := (pending_ack & !ack_clear) | ack_set;
    else
      pending_ack := (pending_ack | ack_set) & !ack_clear;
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
    undefine desc[m].age;
    undefine desc[m].complete;
    undefine desc[m].dropped;
    undefine desc[m].in_time;
    spec_order[m] := 0;
  endfor;
  next_msg := 0;
  in_msg := 0;
  in_beats := 0;
  end_event.valid := false;
  undefine end_event.msg;
  undefine end_event.dropped;
  for v: VIndex do
    entry[v].state := E_FREE;
    undefine entry[v].done;
    undefine entry[v].msg;
  endfor;
  alloc_ptr := 0;
  bind_ptr := 0;
  snd_una := ISS;
  snd_gnt := ISS;
  snd_nxt := ISS;
  snd_wnd := MAX_WINDOW;
  rcv_nxt := PEER_ISS;
  pending_ack := false;
  clear_frame(grant);
  clear_frame(staged);
  clear_frame(current);
  clear_frame(frame_done);
  peer_rcv_nxt := ISS;
  peer_acked := PEER_ISS;
  peer_sent := 0;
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
