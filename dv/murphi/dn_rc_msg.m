-- ----------------------------------------------------------------------------
-- dn_rc_msg.m
-- Reliable-connection message model over a lossy link
-- ----------------------------------------------------------------------------

-- ============================================================================
-- Sizes
-- ============================================================================

const
  PSN_MOD     : 16;
  PSN_HALF    : 8;
  START_PSN   : 14;
  WQE_COUNT   : 2;
  MAX_LENGTH  : 2;
  LINK_CAP    : 2;
  RING_SIZE   : 1;
  RETRY_LIMIT : 1;
  RNR_LIMIT   : 1;
  FAULT_LIMIT : 3;
  SHAPE_COUNT : 7;
  CELL_CAP    : 1;
  CAP_LIMIT   : 1;

-- ============================================================================
-- Types
-- ============================================================================

type
  psn_t       : 0..PSN_MOD-1;
  delta_t     : -PSN_HALF..PSN_HALF-1;
  wqe_t       : 0..WQE_COUNT-1;
  wqe_count_t : 0..WQE_COUNT;
  offset_t    : 0..MAX_LENGTH-1;
  length_t    : 1..MAX_LENGTH;
  link_t      : 0..LINK_CAP-1;
  link_count_t: 0..LINK_CAP;
  ring_t      : 0..RING_SIZE-1;
  result_t    : 0..WQE_COUNT;
  shape_t     : 0..SHAPE_COUNT-1;

  opcode_t    : enum { OP_SEND, OP_WRITE, OP_READ, OP_ATOMIC };
  response_op_t : enum { RSP_ACK, RSP_SEQ_NAK, RSP_RNR_NAK, RSP_READ, RSP_ATOMIC };
  ack_slot_t  : enum { SLOT_NONE, SLOT_ACK, SLOT_SEQ_NAK, SLOT_RNR_NAK, SLOT_CAP_RNR };

  -- wqe, offset and result are what the packet carries as data
  request_t : record
    opcode : opcode_t;
    psn    : psn_t;
    wqe    : wqe_t;
    offset : offset_t;
    length : length_t;
  end;

  -- cap marks an RNR NAK sent for a cap drop, which only the checks read
  response_t : record
    opcode : response_op_t;
    psn    : psn_t;
    wqe    : wqe_t;
    offset : offset_t;
    result : result_t;
    cap    : boolean;
  end;

  ring_entry_t : record
    valid    : boolean;
    opcode   : opcode_t;
    psn      : psn_t;
    length   : length_t;
    wqe      : wqe_t;
    result   : result_t;
    pending  : boolean;
    next_psn : psn_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  -- posted work, fixed per run
  wqe_opcode   : array[wqe_t] of opcode_t;
  wqe_length   : array[wqe_t] of length_t;

  -- requester
  sq_head      : wqe_count_t;
  una_psn      : psn_t;
  send_psn     : psn_t;
  max_psn      : psn_t;
  recovering   : boolean;
  recover_psn  : psn_t;
  rnr_paused   : boolean;
  qp_error     : boolean;
  retry_left   : 0..RETRY_LIMIT;
  rnr_left     : 0..RNR_LIMIT;

  -- responder; unplaced counts requests taken but not yet placed, which
  -- hold their RX cells
  epsn         : psn_t;
  nak_sent     : boolean;
  unplaced     : 0..CELL_CAP;
  ack_slot     : ack_slot_t;
  recv_posted  : wqe_count_t;
  recv_used    : wqe_count_t;
  in_send      : boolean;
  ring         : array[ring_t] of ring_entry_t;
  ring_write   : ring_t;
  atomic_value : result_t;

  -- responder execution record, checked against the requester
  exec_wqe     : wqe_count_t;
  exec_offset  : offset_t;
  atomic_done  : array[wqe_t] of boolean;
  read_taken   : array[wqe_t] of 0..MAX_LENGTH;

  -- faults injected so far, requests dropped at the cap, and the retries
  -- they may cost
  faults       : 0..FAULT_LIMIT;
  cap_drops    : 0..CAP_LIMIT;
  rewinds      : 0..FAULT_LIMIT;

  -- link
  request_link  : array[link_t] of request_t;
  request_count : link_count_t;
  response_link : array[link_t] of response_t;
  response_count: link_count_t;

-- ============================================================================
-- PSN arithmetic
-- ============================================================================

function psn_add(a: psn_t; k: 0..PSN_MOD): psn_t;
begin
  return (a + k) % PSN_MOD;
end;

function psn_sub(a: psn_t; k: 0..PSN_MOD): psn_t;
begin
  return (a + PSN_MOD - k) % PSN_MOD;
end;

-- Signed difference a - b. The model asserts that no compared pair is ever
-- half the space apart, which is the window rule of the real 24-bit PSN.
function delta(a: psn_t; b: psn_t): delta_t;
var
  d : 0..PSN_MOD-1;
begin
  d := (a + PSN_MOD - b) % PSN_MOD;
  if d >= PSN_HALF then
    assert d != PSN_HALF "PSN window reached half the PSN space";
    return d - PSN_MOD;
  end;
  return d;
end;

-- ============================================================================
-- Posted work
-- ============================================================================

function wqe_first(w: wqe_count_t): psn_t;
var
  p : psn_t;
begin
  p := START_PSN;
  for v: wqe_t do
    if v < w then
      p := psn_add(p, wqe_length[v]);
    end;
  end;
  return p;
end;

function wqe_last(w: wqe_t): psn_t;
begin
  return psn_add(wqe_first(w), wqe_length[w] - 1);
end;

function end_psn(): psn_t;
begin
  return wqe_first(WQE_COUNT);
end;

function wqe_of(p: psn_t): wqe_t;
var
  d : delta_t;
begin
  for w: wqe_t do
    d := delta(p, wqe_first(w));
    if d >= 0 & d < wqe_length[w] then
      return w;
    end;
  end;
  error "PSN outside the posted work";
end;

function is_read_class(w: wqe_t): boolean;
begin
  return wqe_opcode[w] = OP_READ | wqe_opcode[w] = OP_ATOMIC;
end;

function atomics_before(w: wqe_t): result_t;
var
  n : result_t;
begin
  n := 0;
  for v: wqe_t do
    if v < w & wqe_opcode[v] = OP_ATOMIC then
      n := n + 1;
    end;
  end;
  return n;
end;

function send_count(): wqe_count_t;
var
  n : wqe_count_t;
begin
  n := 0;
  for v: wqe_t do
    if wqe_opcode[v] = OP_SEND then
      n := n + 1;
    end;
  end;
  return n;
end;

-- ============================================================================
-- Link, one FIFO each way
-- ============================================================================

procedure request_push(m: request_t);
begin
  assert request_count < LINK_CAP "request link overflow";
  request_link[request_count] := m;
  request_count := request_count + 1;
end;

procedure request_remove(i: link_t);
begin
  for j: link_t do
    if j >= i & j + 1 < request_count then
      request_link[j] := request_link[j + 1];
    end;
  end;
  request_count := request_count - 1;
  undefine request_link[request_count];
end;

procedure response_push(m: response_t);
begin
  assert response_count < LINK_CAP "response link overflow";
  response_link[response_count] := m;
  response_count := response_count + 1;
end;

procedure response_remove(i: link_t);
begin
  for j: link_t do
    if j >= i & j + 1 < response_count then
      response_link[j] := response_link[j + 1];
    end;
  end;
  response_count := response_count - 1;
  undefine response_link[response_count];
end;

-- ============================================================================
-- Requester
-- ============================================================================

procedure enter_error();
begin
  -- flush completions, in post order, for everything not yet retired
  qp_error := true;
  sq_head := WQE_COUNT;
  recovering := false;
  undefine recover_psn;
  rnr_paused := false;
  retry_left := 0;
  rnr_left := 0;
  undefine send_psn;
end;

procedure retire();
begin
  while sq_head < WQE_COUNT & delta(una_psn, wqe_last(sq_head)) > 0 do
    assert exec_wqe > sq_head "WQE completed before the responder executed it";
    if wqe_opcode[sq_head] = OP_ATOMIC then
      assert atomic_done[sq_head] "atomic completed without execution";
    end;
    if is_read_class(sq_head) then
      assert read_taken[sq_head] = wqe_length[sq_head] "READ completed without its data";
    end;
    sq_head := sq_head + 1;
  end;
  if sq_head = WQE_COUNT then
    recovering := false;
    undefine recover_psn;
    rnr_paused := false;
  end;
end;

-- Move una over SEND and WRITE PSNs up to upto. Stops at an unfinished READ
-- or atomic and reports it, which makes the caller treat it as an implied NAK.
procedure apply_ack(upto: psn_t; var implied: boolean);
begin
  implied := false;
  while !implied & delta(upto, una_psn) >= 0 do
    if is_read_class(wqe_of(una_psn)) then
      implied := true;
    else
      una_psn := psn_add(una_psn, 1);
    end;
  end;
end;

-- Recovery from a rewind lasts until una reaches the highest PSN sent at the
-- rewind. Ending it at the first response that moves una lets one lost READ
-- response rewind the QP twice, once on the next READ response and again on
-- the implied NAK of the ACK behind it.
procedure enter_recovery();
begin
  send_psn := una_psn;
  recovering := true;
  recover_psn := max_psn;
end;

-- An ACK past the send pointer moves the send pointer to the first
-- unacknowledged PSN, so acknowledged packets are not sent again.
procedure progress(old_una: psn_t);
begin
  if una_psn != old_una then
    retry_left := RETRY_LIMIT;
    rnr_left := RNR_LIMIT;
    if recovering & delta(una_psn, recover_psn) >= 0 then
      recovering := false;
      undefine recover_psn;
    end;
    if delta(send_psn, una_psn) < 0 then
      send_psn := una_psn;
    end;
    retire();
  end;
end;

-- Every retry must be paid for by a distinct fault (a drop, a duplicate, a
-- reorder or an early timeout). This is the once-per-loss rule as a check,
-- and it also shows that a request dropped at the cap costs no retry.
procedure rewind();
begin
  assert rewinds < faults "retry spent without a fault to cause it";
  rewinds := rewinds + 1;
  if retry_left = 0 then
    enter_error();
  else
    retry_left := retry_left - 1;
    enter_recovery();
  end;
end;

procedure requester_receive(m: response_t);
var
  old_una : psn_t;
  implied : boolean;
  w       : wqe_t;
  in_seq  : boolean;
  p       : psn_t;
begin
  -- responses after completion or error carry nothing new
  if qp_error | sq_head = WQE_COUNT then
    return;
  end;

  assert delta(m.psn, max_psn) < 0 "response for a PSN never sent";
  if delta(m.psn, una_psn) < 0 then
    return;
  end;
  old_una := una_psn;

  switch m.opcode
    case RSP_ACK:
      apply_ack(m.psn, implied);
      progress(old_una);
      if implied & !recovering then
        rewind();
      end;

    case RSP_SEQ_NAK:
      if m.psn != una_psn then
        apply_ack(psn_sub(m.psn, 1), implied);
        progress(old_una);
      end;
      if !recovering then
        rewind();
      end;

    case RSP_RNR_NAK:
      if m.psn != una_psn then
        apply_ack(psn_sub(m.psn, 1), implied);
        progress(old_una);
      else
        implied := false;
      end;
      if implied then
        if !recovering then
          rewind();
        end;
      elsif !rnr_paused then
        assert m.cap | wqe_opcode[wqe_of(m.psn)] = OP_SEND "RNR NAK for a non-SEND";
        if rnr_left = 0 then
          -- a duplicated or late RNR may still spend the last retry, as for
          -- a receive queue that was empty
          assert !m.cap | faults > 0 "a refused request moved the QP to ERROR";
          enter_error();
        else
          rnr_left := rnr_left - 1;
          rnr_paused := true;
          enter_recovery();
        end;
      end;

    case RSP_READ, RSP_ATOMIC:
      w := wqe_of(m.psn);
      if m.opcode = RSP_READ then
        assert wqe_opcode[w] = OP_READ "READ response for a non-READ";
        assert m.wqe = w & m.offset = delta(m.psn, wqe_first(w)) "READ data wrong";
      else
        assert wqe_opcode[w] = OP_ATOMIC "atomic response for a non-atomic";
        assert m.wqe = w & m.result = atomics_before(w) "atomic result wrong";
      end;

      -- in sequence, or the first response of a READ or atomic that
      -- implicitly acknowledges the SENDs and WRITEs before it
      in_seq := m.psn = una_psn;
      if !in_seq & m.psn = wqe_first(w) then
        in_seq := true;
        p := una_psn;
        while p != m.psn do
          if is_read_class(wqe_of(p)) then
            in_seq := false;
          end;
          p := psn_add(p, 1);
        end;
      end;

      if in_seq then
        read_taken[w] := read_taken[w] + 1;
        una_psn := psn_add(m.psn, 1);
        progress(old_una);
      elsif !recovering then
        rewind();
      end;
  endswitch;
end;

-- ============================================================================
-- Responder
-- ============================================================================

procedure exec_advance(n: length_t);
var
  o : 0..MAX_LENGTH*2;
begin
  o := exec_offset + n;
  if o >= wqe_length[exec_wqe] then
    exec_wqe := exec_wqe + 1;
    exec_offset := 0;
  else
    exec_offset := o;
  end;
end;

procedure ring_allocate(m: request_t; result: result_t);
begin
  ring[ring_write].valid := true;
  ring[ring_write].opcode := m.opcode;
  ring[ring_write].psn := m.psn;
  ring[ring_write].length := m.length;
  ring[ring_write].wqe := m.wqe;
  if m.opcode = OP_ATOMIC then
    ring[ring_write].result := result;
  else
    undefine ring[ring_write].result;
  end;
  ring[ring_write].pending := true;
  ring[ring_write].next_psn := m.psn;
  ring_write := (ring_write + 1) % RING_SIZE;
end;

procedure responder_receive(m: request_t; late: boolean);
var
  d     : delta_t;
  e     : delta_t;
  found : boolean;
  last  : boolean;
begin
  d := delta(m.psn, epsn);

  -- expected PSN
  if d = 0 then
    assert m.wqe = exec_wqe & m.offset = exec_offset "request executed out of order";
    last := m.offset + 1 = wqe_length[m.wqe];
    switch m.opcode
      case OP_SEND:
        if m.offset = 0 then
          if recv_used = recv_posted then
            ack_slot := SLOT_RNR_NAK;
            nak_sent := true;
            return;
          end;
          assert !in_send "SEND first packet inside a message";
          recv_used := recv_used + 1;
          in_send := !last;
        else
          assert in_send "SEND middle packet without a receive WQE";
          in_send := !last;
        end;
        exec_advance(1);
        epsn := psn_add(epsn, 1);
        ack_slot := SLOT_ACK;

      case OP_WRITE:
        exec_advance(1);
        epsn := psn_add(epsn, 1);
        ack_slot := SLOT_ACK;

      case OP_READ:
        assert m.offset = 0 "READ resumed mid-message as a new request";
        assert m.length = wqe_length[m.wqe] "READ length wrong";
        ring_allocate(m, 0);
        exec_advance(m.length);
        epsn := psn_add(epsn, m.length);
        if ack_slot != SLOT_ACK then
          ack_slot := SLOT_NONE;
        end;

      case OP_ATOMIC:
        assert !atomic_done[m.wqe] "atomic executed twice";
        atomic_done[m.wqe] := true;
        ring_allocate(m, atomic_value);
        atomic_value := atomic_value + 1;
        exec_advance(1);
        epsn := psn_add(epsn, 1);
        if ack_slot != SLOT_ACK then
          ack_slot := SLOT_NONE;
        end;
    endswitch;
    nak_sent := false;
    if late then
      unplaced := unplaced + 1;
    end;
    return;
  end;

  -- duplicate
  if d < 0 then
    if m.opcode = OP_SEND | m.opcode = OP_WRITE then
      if ack_slot = SLOT_NONE then
        ack_slot := SLOT_ACK;
      end;
      return;
    end;

    -- READ and atomic are answered again from the resource ring
    found := false;
    for r: ring_t do
      if ring[r].valid & ring[r].opcode = m.opcode then
        e := delta(m.psn, ring[r].psn);
        if e >= 0 & e < ring[r].length then
          assert !found "two ring entries hold one PSN";
          found := true;
          if m.opcode = OP_READ then
            assert e + m.length = ring[r].length "duplicate READ length wrong";
          end;
          ring[r].pending := true;
          ring[r].next_psn := m.psn;
        end;
      end;
    end;
    return;
  end;

  -- beyond the expected PSN: one NAK per sequence error
  if !nak_sent then
    ack_slot := SLOT_SEQ_NAK;
    nak_sent := true;
  end;
end;

-- A new request that finds its QP at the cap, or the RX buffer without room,
-- is dropped before any state change, and sends an RNR NAK for its PSN, which
-- leaves only after every request taken before it is placed. A sequence NAK
-- would be ignored by a requester that is still recovering. The model
-- explores one such refusal per run, so a resend that is refused again, which
-- draws a NAK of its own, is not explored. A refused duplicate or a refused
-- request beyond the expected PSN is handled as if it had been stored, so only
-- a refusal at the expected PSN differs from a delivery.
procedure responder_cap_drop();
begin
  ack_slot := SLOT_CAP_RNR;
  nak_sent := true;
end;

function ring_pending(): boolean;
begin
  for r: ring_t do
    if ring[r].valid & ring[r].pending then
      return true;
    end;
  end;
  return false;
end;

-- READ and atomic credit: one ring entry per outstanding request
function credit_ok(w: wqe_t): boolean;
var
  n : 0..WQE_COUNT;
begin
  if !is_read_class(w) then
    return true;
  end;
  n := 0;
  for v: wqe_t do
    if v >= sq_head & v < w & is_read_class(v) then
      n := n + 1;
    end;
  end;
  return n < RING_SIZE;
end;

-- ============================================================================
-- Start: every pair of message shapes
-- ============================================================================

procedure set_shape(w: wqe_t; s: shape_t);
begin
  switch s
    case 0: wqe_opcode[w] := OP_SEND;   wqe_length[w] := 1;
    case 1: wqe_opcode[w] := OP_SEND;   wqe_length[w] := 2;
    case 2: wqe_opcode[w] := OP_WRITE;  wqe_length[w] := 1;
    case 3: wqe_opcode[w] := OP_WRITE;  wqe_length[w] := 2;
    case 4: wqe_opcode[w] := OP_READ;   wqe_length[w] := 1;
    case 5: wqe_opcode[w] := OP_READ;   wqe_length[w] := 2;
    else    wqe_opcode[w] := OP_ATOMIC; wqe_length[w] := 1;
  endswitch;
end;

ruleset s0: shape_t; s1: shape_t do
  startstate "post two WQEs"
  begin
    set_shape(0, s0);
    set_shape(1, s1);

    sq_head := 0;
    una_psn := START_PSN;
    send_psn := START_PSN;
    max_psn := START_PSN;
    recovering := false;
    undefine recover_psn;
    rnr_paused := false;
    qp_error := false;
    retry_left := RETRY_LIMIT;
    rnr_left := RNR_LIMIT;

    epsn := START_PSN;
    nak_sent := false;
    unplaced := 0;
    cap_drops := 0;
    ack_slot := SLOT_NONE;
    recv_posted := 0;
    recv_used := 0;
    in_send := false;
    for r: ring_t do
      ring[r].valid := false;
      ring[r].pending := false;
      undefine ring[r].opcode;
      undefine ring[r].psn;
      undefine ring[r].length;
      undefine ring[r].wqe;
      undefine ring[r].result;
      undefine ring[r].next_psn;
    end;
    ring_write := 0;
    atomic_value := 0;

    exec_wqe := 0;
    exec_offset := 0;
    faults := 0;
    rewinds := 0;
    for w: wqe_t do
      atomic_done[w] := false;
      read_taken[w] := 0;
    end;

    undefine request_link;
    request_count := 0;
    undefine response_link;
    response_count := 0;
  end;
end;

-- ============================================================================
-- Requester rules
-- ============================================================================

function can_send(): boolean;
begin
  return !qp_error & sq_head < WQE_COUNT & !rnr_paused & send_psn != end_psn()
         & request_count < LINK_CAP & credit_ok(wqe_of(send_psn));
end;

rule "requester sends the packet at the send pointer"
  can_send()
==>
var
  m       : request_t;
  w       : wqe_t;
  k       : offset_t;
  next    : psn_t;
begin
  w := wqe_of(send_psn);
  k := delta(send_psn, wqe_first(w));

  m.opcode := wqe_opcode[w];
  m.psn := send_psn;
  m.wqe := w;
  m.offset := k;
  if wqe_opcode[w] = OP_READ then
    m.length := wqe_length[w] - k;
    next := psn_add(send_psn, wqe_length[w] - k);
  else
    undefine m.length;
    next := psn_add(send_psn, 1);
  end;
  if wqe_opcode[w] = OP_ATOMIC then
    m.length := 1;
  end;
  request_push(m);

  send_psn := next;
  if delta(next, max_psn) > 0 then
    max_psn := next;
  end;
end;

function quiet(): boolean;
begin
  return request_count = 0 & response_count = 0 & ack_slot = SLOT_NONE
         & !ring_pending() & unplaced = 0;
end;

-- The timer restarts with every packet sent. A timeout while anything is in
-- flight, or while the QP still has packets to resend, is early and counts as
-- a fault.
function timeout_due(): boolean;
begin
  return quiet() & !can_send();
end;

rule "retransmit timer expires"
  !qp_error & sq_head < WQE_COUNT & !rnr_paused & delta(una_psn, max_psn) < 0
  & (timeout_due() | faults < FAULT_LIMIT)
==>
begin
  if !timeout_due() then
    faults := faults + 1;
  end;
  rewind();
end;

rule "RNR delay expires"
  !qp_error & rnr_paused
==>
begin
  rnr_paused := false;
end;

-- ============================================================================
-- Responder rules
-- ============================================================================

rule "software posts a receive WQE"
  recv_posted < send_count()
==>
begin
  recv_posted := recv_posted + 1;
end;

rule "responder places a request"
  unplaced > 0
==>
begin
  unplaced := unplaced - 1;
end;

rule "responder sends the coalesced ACK or NAK"
  ack_slot != SLOT_NONE & !ring_pending() & unplaced = 0 & response_count < LINK_CAP
==>
var
  m : response_t;
begin
  m.cap := false;
  switch ack_slot
    case SLOT_ACK:
      m.opcode := RSP_ACK;
      m.psn := psn_sub(epsn, 1);
    case SLOT_SEQ_NAK:
      m.opcode := RSP_SEQ_NAK;
      m.psn := epsn;
    case SLOT_CAP_RNR:
      m.opcode := RSP_RNR_NAK;
      m.psn := epsn;
      m.cap := true;
    else
      m.opcode := RSP_RNR_NAK;
      m.psn := epsn;
  endswitch;
  undefine m.wqe;
  undefine m.offset;
  undefine m.result;
  response_push(m);
  ack_slot := SLOT_NONE;
end;

ruleset r: ring_t do
  rule "responder sends a READ or atomic response"
    ring[r].valid & ring[r].pending & unplaced = 0 & response_count < LINK_CAP
  ==>
  var
    m : response_t;
    o : delta_t;
  begin
    -- oldest pending entry first
    for j: ring_t do
      if j != r & ring[j].valid & ring[j].pending
         & delta(ring[j].psn, ring[r].psn) < 0 then
        return;
      end;
    end;

    m.psn := ring[r].next_psn;
    m.wqe := ring[r].wqe;
    m.cap := false;
    if ring[r].opcode = OP_READ then
      m.opcode := RSP_READ;
      o := delta(ring[r].next_psn, ring[r].psn);
      m.offset := o;
      undefine m.result;
      if o + 1 = ring[r].length then
        ring[r].pending := false;
        undefine ring[r].next_psn;
      else
        ring[r].next_psn := psn_add(ring[r].next_psn, 1);
      end;
    else
      m.opcode := RSP_ATOMIC;
      undefine m.offset;
      m.result := ring[r].result;
      ring[r].pending := false;
      undefine ring[r].next_psn;
    end;
    response_push(m);
  end;
end;

-- ============================================================================
-- Link rules
-- ============================================================================

-- A request is placed when it is committed, except that the first request
-- of a run may be placed late, which lets the next new request find the QP
-- at the cap. The first request may itself be a resend after a fault, so a
-- cap drop also meets a recovery in progress. Past the cap drops the model explores, a request at the
-- cap waits on the link instead, which bounds the state space.
rule "request delivered"
  request_count > 0
  & !(delta(request_link[0].psn, epsn) = 0 & unplaced = CELL_CAP & cap_drops = CAP_LIMIT)
==>
var
  m : request_t;
begin
  m := request_link[0];
  request_remove(0);
  if delta(m.psn, epsn) = 0 & unplaced = CELL_CAP & cap_drops < CAP_LIMIT then
    cap_drops := cap_drops + 1;
    responder_cap_drop();
  else
    responder_receive(m, false);
  end;
end;

-- The buffer may be full of other QPs' requests whenever a request of this
-- QP arrives. A refusal outside a recovery has the effect of a cap drop in
-- the rule above, so room refusals are explored where they meet a recovery
-- from a fault, which keeps the state space near its old size. A refusal of
-- the resend after an RNR NAK for an empty receive queue may spend the last
-- RNR retry, which the known-issues list carries.
rule "request refused for room"
  request_count > 0 & delta(request_link[0].psn, epsn) = 0 & cap_drops < CAP_LIMIT
  & recovering & faults > 0
==>
begin
  request_remove(0);
  cap_drops := cap_drops + 1;
  responder_cap_drop();
end;

rule "request delivered and placed late"
  request_count > 0 & epsn = START_PSN & delta(request_link[0].psn, epsn) = 0
==>
var
  m : request_t;
begin
  m := request_link[0];
  request_remove(0);
  responder_receive(m, true);
end;

rule "response delivered"
  response_count > 0
==>
var
  m : response_t;
begin
  m := response_link[0];
  response_remove(0);
  requester_receive(m);
end;

rule "requests reordered"
  request_count = 2 & faults < FAULT_LIMIT
==>
var
  m : request_t;
begin
  faults := faults + 1;
  m := request_link[0];
  request_link[0] := request_link[1];
  request_link[1] := m;
end;

rule "responses reordered"
  response_count = 2 & faults < FAULT_LIMIT
==>
var
  m : response_t;
begin
  faults := faults + 1;
  m := response_link[0];
  response_link[0] := response_link[1];
  response_link[1] := m;
end;

ruleset i: link_t do
  rule "request dropped"
    i < request_count & faults < FAULT_LIMIT
  ==>
  begin
    faults := faults + 1;
    request_remove(i);
  end;

  rule "request duplicated"
    i < request_count & request_count < LINK_CAP & faults < FAULT_LIMIT
  ==>
  begin
    faults := faults + 1;
    request_push(request_link[i]);
  end;

  rule "response dropped"
    i < response_count & faults < FAULT_LIMIT
  ==>
  begin
    faults := faults + 1;
    response_remove(i);
  end;

  rule "response duplicated"
    i < response_count & response_count < LINK_CAP & faults < FAULT_LIMIT
  ==>
  begin
    faults := faults + 1;
    response_push(response_link[i]);
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

rule "idle after the last completion"
  sq_head = WQE_COUNT & request_count = 0 & response_count = 0
  & ack_slot = SLOT_NONE & !ring_pending()
==>
begin
end;

invariant "send pointer between una and the highest PSN sent"
  qp_error | sq_head = WQE_COUNT
  | (delta(send_psn, una_psn) >= 0 & delta(max_psn, send_psn) >= 0);

invariant "responder never ahead of the highest PSN sent"
  qp_error | sq_head = WQE_COUNT | delta(max_psn, epsn) >= 0;

function atomics_executed(): result_t;
var
  n : result_t;
begin
  n := 0;
  for w: wqe_t do
    if atomic_done[w] then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "atomic value counts the atomics executed"
  atomic_value = atomics_executed();

invariant "successful run executed every WQE once"
  !(sq_head = WQE_COUNT & !qp_error) | exec_wqe = WQE_COUNT;

liveness "every run completes or reaches ERROR"
  sq_head = WQE_COUNT;
