-- ----------------------------------------------------------------------------
-- dn_req_pipe.m
-- Requester pipeline model, cycle by cycle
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
  SLOT_COUNT  : 1;
  CELL_COUNT  : 2;
  TAG_COUNT   : 2;
  STAGE_DEPTH : 2;
  GEN_MOD     : 2;
  LINK_CAP    : 2;
  RETRY_LIMIT : 1;
  FAULT_LIMIT : 3;
  SHAPE_COUNT : 4;

-- ============================================================================
-- Types
-- ============================================================================

type
  psn_t        : 0..PSN_MOD-1;
  delta_t      : -PSN_HALF..PSN_HALF-1;
  wqe_t        : 0..WQE_COUNT-1;
  wqe_count_t  : 0..WQE_COUNT;
  offset_t     : 0..MAX_LENGTH-1;
  length_t     : 1..MAX_LENGTH;
  slot_t       : 0..SLOT_COUNT-1;
  cell_t       : 0..CELL_COUNT-1;
  tag_t        : 0..TAG_COUNT-1;
  tag_choice_t : 0..TAG_COUNT;
  stage_t      : 0..STAGE_DEPTH-1;
  stage_count_t: 0..STAGE_DEPTH;
  gen_t        : 0..GEN_MOD-1;
  link_t       : 0..LINK_CAP-1;
  link_count_t : 0..LINK_CAP;

  response_op_t : enum { RSP_ACK, RSP_SEQ_NAK };
  ack_slot_t    : enum { SLOT_NONE, SLOT_ACK, SLOT_SEQ_NAK };

  -- WQE slot of the WQE buffer
  wqe_slot_t : record
    valid   : boolean;
    wqe     : wqe_t;
    retired : boolean;
  end;

  -- payload cell, holding the identity of the payload written into it
  cell_state_t : record
    busy   : boolean;
    wqe    : wqe_t;
    offset : offset_t;
  end;

  -- DMA read tag
  tag_state_t : record
    valid  : boolean;
    gen    : gen_t;
    cell   : cell_t;
    slot   : slot_t;
    wqe    : wqe_t;
    offset : offset_t;
  end;

  -- staged packet, also the builder's input register
  packet_t : record
    psn    : psn_t;
    slot   : slot_t;
    offset : offset_t;
    cell   : cell_t;
    landed : boolean;
  end;

  -- wire packet: header fields and the payload identity read from the cell
  frame_t : record
    psn         : psn_t;
    wqe         : wqe_t;
    offset      : offset_t;
    data_wqe    : wqe_t;
    data_offset : offset_t;
  end;

  response_t : record
    opcode : response_op_t;
    psn    : psn_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  -- posted work, fixed per run
  wqe_length    : array[wqe_t] of length_t;

  -- WQE prefetcher and buffer
  next_fetch    : wqe_count_t;
  slots         : array[slot_t] of wqe_slot_t;

  -- scheduler: send state, staging, ready list
  stage_psn     : psn_t;
  generation    : gen_t;
  stage_rest    : boolean;
  staged        : array[stage_t] of packet_t;
  staged_count  : stage_count_t;

  -- payload buffer and DMA
  cells         : array[cell_t] of cell_state_t;
  tags          : array[tag_t] of tag_state_t;

  -- builder
  builder_valid : boolean;
  builder       : packet_t;
  sent_psn      : psn_t;

  -- requester reliability
  una_psn       : psn_t;
  retire_head   : wqe_count_t;
  recovering    : boolean;
  recover_psn   : psn_t;
  retry_left    : 0..RETRY_LIMIT;
  qp_error      : boolean;

  -- reliability to scheduler, registered
  rewind_valid  : boolean;
  rewind_psn    : psn_t;
  acked_psn     : psn_t;

  -- responder and link
  epsn          : psn_t;
  nak_sent      : boolean;
  ack_slot      : ack_slot_t;
  exec_count    : 0..WQE_COUNT*MAX_LENGTH;
  request_link  : array[link_t] of frame_t;
  request_count : link_count_t;
  response_link : array[link_t] of response_t;
  response_count: link_count_t;

  -- faults injected so far, and the retries they cost
  faults        : 0..FAULT_LIMIT;
  rewinds       : 0..FAULT_LIMIT;

-- ============================================================================
-- PSN arithmetic and posted work
-- ============================================================================

function psn_add(a: psn_t; k: 0..PSN_MOD): psn_t;
begin
  return (a + k) % PSN_MOD;
end;

function psn_sub(a: psn_t; k: 0..PSN_MOD): psn_t;
begin
  return (a + PSN_MOD - k) % PSN_MOD;
end;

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

-- psn of the k-th packet in PSN order, for the responder's record
function exec_psn(): psn_t;
begin
  return psn_add(START_PSN, exec_count);
end;

-- ============================================================================
-- Link
-- ============================================================================

procedure request_push(m: frame_t);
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
-- Scheduler helpers
-- ============================================================================

procedure free_cell(c: cell_t);
begin
  assert cells[c].busy "cell freed twice";
  cells[c].busy := false;
  undefine cells[c].wqe;
  undefine cells[c].offset;
end;

procedure staged_pop();
begin
  for j: stage_t do
    if j + 1 < staged_count then
      staged[j] := staged[j + 1];
    end;
  end;
  staged_count := staged_count - 1;
  undefine staged[staged_count];
end;

-- Restart: drop the staged packets, free their cells, and move to a new
-- generation so that their reads still in flight are dropped on arrival.
procedure discard();
begin
  for j: stage_t do
    if j < staged_count then
      free_cell(staged[j].cell);
    end;
  end;
  undefine staged;
  staged_count := 0;
end;

-- Generation aliasing: with a restart allowed while a read of the previous
-- generation is in flight, that read's generation comes round again and its
-- data lands in a cell that now belongs to another packet.
function old_reads(): boolean;
begin
  for t: tag_t do
    if tags[t].valid & tags[t].gen != generation then
      return true;
    end;
  end;
  return false;
end;

procedure restart(p: psn_t);
begin
  discard();
  generation := (generation + 1) % GEN_MOD;
  stage_psn := p;
  stage_rest := false;
end;

function slot_of(w: wqe_t; var s: slot_t): boolean;
begin
  for t: slot_t do
    if slots[t].valid & slots[t].wqe = w then
      s := t;
      return true;
    end;
  end;
  return false;
end;

function slot_in_use(s: slot_t): boolean;
begin
  for j: stage_t do
    if j < staged_count & staged[j].slot = s then
      return true;
    end;
  end;
  for t: tag_t do
    if tags[t].valid & tags[t].slot = s then
      return true;
    end;
  end;
  return builder_valid & builder.slot = s;
end;

-- ============================================================================
-- Requester reliability
-- ============================================================================

procedure enter_error();
begin
  qp_error := true;
  retire_head := WQE_COUNT;
  recovering := false;
  undefine recover_psn;
  retry_left := 0;
end;

-- Every retry must be paid for by a distinct fault.
procedure rewind();
begin
  assert rewinds < faults "retry spent without a fault to cause it";
  rewinds := rewinds + 1;
  if retry_left = 0 then
    enter_error();
  else
    retry_left := retry_left - 1;
    recovering := true;
    recover_psn := sent_psn;
    rewind_valid := true;
    rewind_psn := una_psn;
  end;
end;

procedure retire();
var
  s : slot_t;
begin
  while retire_head < WQE_COUNT & delta(una_psn, wqe_last(retire_head)) > 0 do
    assert delta(epsn, wqe_last(retire_head)) > 0
      "WQE completed before the responder executed it";
    assert slot_of(retire_head, s) "retired WQE holds no slot";
    slots[s].retired := true;
    retire_head := retire_head + 1;
  end;
end;

procedure reliability_receive(m: response_t);
var
  old_una : psn_t;
  target  : psn_t;
begin
  if qp_error | retire_head = WQE_COUNT then
    return;
  end;
  assert delta(m.psn, sent_psn) < 0 "response for a PSN never sent";

  if m.opcode = RSP_ACK then
    target := psn_add(m.psn, 1);
  else
    target := m.psn;
  end;

  old_una := una_psn;
  if delta(target, una_psn) > 0 then
    una_psn := target;
    retry_left := RETRY_LIMIT;
    if recovering & delta(una_psn, recover_psn) >= 0 then
      recovering := false;
      undefine recover_psn;
    end;
    retire();
  end;

  if m.opcode = RSP_SEQ_NAK & delta(m.psn, old_una) >= 0 & !recovering then
    rewind();
  end;
end;

-- ============================================================================
-- Responder
-- ============================================================================

procedure responder_receive(m: frame_t);
var
  d : delta_t;
begin
  d := delta(m.psn, epsn);
  if d = 0 then
    assert m.psn = exec_psn() "responder record out of step";
    exec_count := exec_count + 1;
    epsn := psn_add(epsn, 1);
    ack_slot := SLOT_ACK;
    nak_sent := false;
  elsif d < 0 then
    if ack_slot = SLOT_NONE then
      ack_slot := SLOT_ACK;
    end;
  elsif !nak_sent then
    ack_slot := SLOT_SEQ_NAK;
    nak_sent := true;
  end;
end;

-- ============================================================================
-- Start: every pair of message lengths
-- ============================================================================

ruleset shape: 0..SHAPE_COUNT-1 do
  startstate "post the WRITEs"
  var
    rest : 0..SHAPE_COUNT-1;
  begin
    rest := shape;
    for w: wqe_t do
      wqe_length[w] := rest % MAX_LENGTH + 1;
      rest := rest / MAX_LENGTH;
    end;

    next_fetch := 0;
    for s: slot_t do
      slots[s].valid := false;
      undefine slots[s].wqe;
      undefine slots[s].retired;
    end;

    stage_psn := START_PSN;
    generation := 0;
    stage_rest := false;
    undefine staged;
    staged_count := 0;

    for c: cell_t do
      cells[c].busy := false;
      undefine cells[c].wqe;
      undefine cells[c].offset;
    end;
    for t: tag_t do
      tags[t].valid := false;
      undefine tags[t].gen;
      undefine tags[t].cell;
      undefine tags[t].slot;
      undefine tags[t].wqe;
      undefine tags[t].offset;
    end;

    builder_valid := false;
    undefine builder;
    sent_psn := START_PSN;

    una_psn := START_PSN;
    retire_head := 0;
    recovering := false;
    undefine recover_psn;
    retry_left := RETRY_LIMIT;
    qp_error := false;

    rewind_valid := false;
    undefine rewind_psn;
    acked_psn := START_PSN;

    epsn := START_PSN;
    nak_sent := false;
    ack_slot := SLOT_NONE;
    exec_count := 0;
    undefine request_link;
    request_count := 0;
    undefine response_link;
    response_count := 0;

    faults := 0;
    rewinds := 0;
  end;
end;

-- ============================================================================
-- One clock cycle of the requester
-- ============================================================================

function pipeline_empty(): boolean;
var
  busy : boolean;
begin
  busy := builder_valid | staged_count > 0 | rewind_valid;
  for t: tag_t do
    busy := busy | tags[t].valid;
  end;
  return !busy;
end;

function free_slot_exists(): boolean;
begin
  for t: slot_t do
    if !slots[t].valid then
      return true;
    end;
  end;
  return false;
end;

-- A timeout is due when nothing is in flight anywhere and everything staged
-- so far has been sent. Any other timeout is early and counts as a fault.
function timeout_due(): boolean;
begin
  return pipeline_empty() & request_count = 0 & response_count = 0
         & ack_slot = SLOT_NONE & stage_psn = sent_psn;
end;

-- Environment inputs of the cycle: which read tag returns (TAG_COUNT for
-- none), whether reliability takes the head response, whether the timer
-- expires and whether a WQE fetch completes.
ruleset read_return: tag_choice_t; take: boolean; expire: boolean; fetch: boolean do
  rule "clock"
    (read_return = TAG_COUNT | tags[read_return].valid)
    & (!take | response_count > 0)
    & (!expire | (!qp_error & retire_head < WQE_COUNT
                  & delta(una_psn, sent_psn) < 0
                  & (timeout_due() | faults < FAULT_LIMIT)))
    & (!fetch | (next_fetch < WQE_COUNT & free_slot_exists()))
    & !(retire_head = WQE_COUNT & pipeline_empty())
  ==>
  var
    cmd_valid : boolean;
    cmd_psn   : psn_t;
    una_seen  : psn_t;
    head_ok   : boolean;
    w         : wqe_t;
    s         : slot_t;
    f         : frame_t;
    m         : response_t;
    cell      : cell_t;
    tag       : tag_t;
    found     : boolean;
    fetch_ok  : boolean;
    due       : boolean;
    una_before: psn_t;
    freed     : array[slot_t] of boolean;
  begin
    -- registered inputs of this cycle
    cmd_valid := rewind_valid;
    if cmd_valid then
      cmd_psn := rewind_psn;
    end;
    una_seen := acked_psn;
    head_ok := staged_count > 0;
    if head_ok then
      head_ok := staged[0].landed;
    end;
    fetch_ok := fetch;
    due := timeout_due();

    -- builder output: header from the WQE slot, payload from the cell
    if builder_valid & request_count < LINK_CAP then
      assert slots[builder.slot].valid "builder read a free WQE slot";
      f.psn := builder.psn;
      f.wqe := slots[builder.slot].wqe;
      f.offset := builder.offset;
      f.data_wqe := cells[builder.cell].wqe;
      f.data_offset := cells[builder.cell].offset;
      assert f.wqe = wqe_of(f.psn)
             & f.offset = delta(f.psn, wqe_first(f.wqe)) "frame header wrong";
      assert f.data_wqe = f.wqe & f.data_offset = f.offset "frame payload wrong";
      free_cell(builder.cell);
      builder_valid := false;
      undefine builder;
      request_push(f);
      if delta(psn_add(f.psn, 1), sent_psn) > 0 then
        sent_psn := psn_add(f.psn, 1);
      end;
    elsif !builder_valid & head_ok & !qp_error then
      -- ready list: the head packet's reads have landed
      builder_valid := true;
      builder := staged[0];
      staged_pop();
    end;

    -- payload read return, by tag
    if read_return != TAG_COUNT then
      tag := read_return;
      if tags[tag].gen = generation & !qp_error then
        cell := tags[tag].cell;
        found := false;
        for j: stage_t do
          if j < staged_count & staged[j].cell = cell & !staged[j].landed then
            assert !found "two staged packets share a cell";
            found := true;
            staged[j].landed := true;
          end;
        end;
        assert found "read of the current generation has no staged packet";
        cells[cell].wqe := tags[tag].wqe;
        cells[cell].offset := tags[tag].offset;
      end;
      tags[tag].valid := false;
      undefine tags[tag].gen;
      undefine tags[tag].cell;
      undefine tags[tag].slot;
      undefine tags[tag].wqe;
      undefine tags[tag].offset;
    end;

    -- scheduler: a rewind, or an ACK past the send pointer, restarts staging,
    -- but not while a read of the previous generation is still in flight
    if qp_error then
      discard();
    elsif cmd_valid | delta(stage_psn, una_seen) < 0 then
      if !old_reads() then
        if cmd_valid then
          restart(cmd_psn);
          rewind_valid := false;
          undefine rewind_psn;
        else
          restart(una_seen);
        end;
      end;
    elsif stage_rest then
      stage_rest := false;
    elsif stage_psn != end_psn() & staged_count < STAGE_DEPTH then
      w := wqe_of(stage_psn);
      if slot_of(w, s) then
        -- all of a packet's cells at once, and a tag for its read
        found := false;
        for c: cell_t do
          if !found & !cells[c].busy then
            found := true;
            cell := c;
          end;
        end;
        if found then
          found := false;
          for t: tag_t do
            if !found & !tags[t].valid then
              found := true;
              tag := t;
            end;
          end;
        end;
        if found then
          cells[cell].busy := true;
          tags[tag].valid := true;
          tags[tag].gen := generation;
          tags[tag].cell := cell;
          tags[tag].slot := s;
          tags[tag].wqe := w;
          tags[tag].offset := delta(stage_psn, wqe_first(w));
          staged[staged_count].psn := stage_psn;
          staged[staged_count].slot := s;
          staged[staged_count].offset := delta(stage_psn, wqe_first(w));
          staged[staged_count].cell := cell;
          staged[staged_count].landed := false;
          staged_count := staged_count + 1;
          stage_psn := psn_add(stage_psn, 1);
          stage_rest := true;
        end;
      end;
    end;

    -- slot release once nothing staged, built or read still uses it
    for t: slot_t do
      freed[t] := false;
      if slots[t].valid & slots[t].retired & !slot_in_use(t) then
        slots[t].valid := false;
        undefine slots[t].wqe;
        undefine slots[t].retired;
        freed[t] := true;
      end;
    end;

    -- WQE fetch into a slot freed in an earlier cycle
    if fetch_ok then
      found := false;
      for t: slot_t do
        if !found & !slots[t].valid & !freed[t] then
          found := true;
          slots[t].valid := true;
          slots[t].wqe := next_fetch;
          slots[t].retired := false;
          next_fetch := next_fetch + 1;
        end;
      end;
    end;

    -- reliability: one response, or the timer
    una_before := una_psn;
    if take then
      m := response_link[0];
      response_remove(0);
      reliability_receive(m);
    end;
    -- a response that moves una in the same cycle re-arms the timer
    if expire & !qp_error & retire_head < WQE_COUNT & una_psn = una_before then
      if !due then
        faults := faults + 1;
      end;
      rewind();
    end;
    acked_psn := una_psn;
  end;
end;

-- ============================================================================
-- Responder and link, asynchronous to the requester clock
-- ============================================================================

rule "request delivered"
  request_count > 0
==>
var
  m : frame_t;
begin
  m := request_link[0];
  request_remove(0);
  responder_receive(m);
end;

rule "responder sends the coalesced ACK or NAK"
  ack_slot != SLOT_NONE & response_count < LINK_CAP
==>
var
  m : response_t;
begin
  if ack_slot = SLOT_ACK then
    m.opcode := RSP_ACK;
    m.psn := psn_sub(epsn, 1);
  else
    m.opcode := RSP_SEQ_NAK;
    m.psn := epsn;
  end;
  response_push(m);
  ack_slot := SLOT_NONE;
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

  rule "response duplicated"
    i < response_count & response_count < LINK_CAP & faults < FAULT_LIMIT
  ==>
  begin
    faults := faults + 1;
    response_push(response_link[i]);
  end;

  rule "response dropped"
    i < response_count & faults < FAULT_LIMIT
  ==>
  begin
    faults := faults + 1;
    response_remove(i);
  end;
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

rule "requests reordered"
  request_count = 2 & faults < FAULT_LIMIT
==>
var
  m : frame_t;
begin
  faults := faults + 1;
  m := request_link[0];
  request_link[0] := request_link[1];
  request_link[1] := m;
end;

-- ============================================================================
-- Properties
-- ============================================================================

rule "idle after the last completion"
  retire_head = WQE_COUNT & pipeline_empty()
==>
begin
end;

function busy_cells(): 0..CELL_COUNT;
var
  n : 0..CELL_COUNT;
begin
  n := 0;
  for c: cell_t do
    if cells[c].busy then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "cells conserved"
  busy_cells() = staged_count + (builder_valid ? 1 : 0);

invariant "staged packets run up to the send pointer"
  staged_count = 0
  | delta(stage_psn, staged[staged_count - 1].psn) = 1;

invariant "send pointer within the sent window"
  qp_error | retire_head = WQE_COUNT | delta(sent_psn, stage_psn) >= 0
  | delta(stage_psn, end_psn()) <= 0;

liveness "every run completes or reaches ERROR"
  retire_head = WQE_COUNT;
