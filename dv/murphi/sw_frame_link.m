-- =============================================================================
-- sw_frame_link.m : framer, pattern tracker and frame records
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  SEQ_MOD    : 8;
  SEQ_WINDOW : 6;
  FRAME_LEN  : 6;
  LEN_MIN    : 3;
  LEN_MAX    : 12;
  FRAMES     : 8;
  ERR_FRAMES : 5;
  ERRORS     : 3;
  PAT_LEN    : 3;
  PAT_SHAPES : 3;

-- One beat per field (W = 32). A real frame is sync, header, three payload
-- beats and CRC. A false header may claim any length up to LEN_MAX, the
-- bank's frame limit, which is longer than the frames the tester sends.
-- Patterns hold one, two or three frames with PAT_LEN packets.

type
  seq_t    : 0..SEQ_MOD-1;
  miss_t   : 0..SEQ_MOD;
  frame_t  : 0..FRAMES;
  ghost_t  : -1..FRAMES+1;
  pos_t    : 0..FRAME_LEN-1;
  len_t    : LEN_MIN..LEN_MAX;
  rem_t    : 0..LEN_MAX;
  count_t  : 0..LEN_MAX;
  total_t  : 0..PAT_LEN+1;
  bank_t   : 0..1;
  shape_t  : 1..PAT_SHAPES;

  beat_t   : enum {B_SYNC, B_HDR, B_PAY, B_FSYNC, B_FHDR, B_CRC_OK, B_CRC_BAD,
                   B_GARBLED};
  mode_t   : enum {T_HUNT, T_CAND, T_BOUND, T_BCAND, T_FRAME};
  role_t   : enum {R_LOCKED, R_PROV, R_ADOPT};

  header_t : record
    seq    : seq_t;
    first  : boolean;
    last   : boolean;
    bank   : bank_t;
    count  : count_t;
    len    : len_t;
    frame  : frame_t;
  end;

  tracker_t : record
    mode   : mode_t;
    rem    : rem_t;
    hdr    : header_t;
    prev   : seq_t;
    hunted : boolean;
    miss   : miss_t;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  -- channel
  ch_frame   : frame_t;
  ch_pos     : pos_t;
  ch_fhdr    : boolean;
  ch_errors  : 0..ERRORS;
  pat_id     : frame_t;
  pat_shape  : shape_t;
  pat_index  : 0..PAT_SHAPES-1;

  -- framer
  main       : tracker_t;
  role       : role_t;
  second     : tracker_t;
  held_valid : boolean;
  held       : header_t;
  ref_valid  : boolean;
  ref_seq    : seq_t;

  -- pattern tracker
  pat_open   : boolean;
  pat_bank   : bank_t;
  pat_total  : total_t;
  pat_clean  : boolean;
  unload     : boolean;
  kept_open  : boolean;
  kept_bank  : bank_t;
  kept_total : total_t;

  -- ghost bookkeeping
  reported   : array [0..FRAMES-1] of 0..2;
  first_rec  : ghost_t;
  ref_frame  : ghost_t;
  since_error: 0..2*LEN_MAX;
  lock_due   : boolean;
  delivered  : boolean;
  load_next  : ghost_t;
  unload_next: ghost_t;
  aligned    : boolean;
  captures   : 0..FRAMES;

-- =============================================================================
-- Helpers
-- =============================================================================

function is_sync(b : beat_t) : boolean;
begin
  return b = B_SYNC | b = B_FSYNC;
end;

function is_header(b : beat_t) : boolean;
begin
  return b = B_HDR | b = B_FHDR;
end;

function seq_diff(a : seq_t; b : seq_t) : seq_t;
begin
  return (a - b + SEQ_MOD) % SEQ_MOD;
end;

function is_real(f : frame_t) : boolean;
begin
  return f < FRAMES;
end;

function hunt_miss(h : header_t) : miss_t;
begin
  if ref_valid then
    return (seq_diff(h.seq, ref_seq) + SEQ_MOD - 1) % SEQ_MOD;
  else
    return SEQ_MOD;
  endif;
end;

-- Bank rule of the pattern tracker. It applies only to a candidate with a
-- missing count of zero, because any other candidate closes the open pattern
-- anyway. Applied to every candidate, it holds lock off until the next FIRST
-- frame.
function bank_ok(h : header_t; miss : miss_t) : boolean;
begin
  return h.first | !pat_open | miss != 0 | h.bank = pat_bank;
end;

function hunt_ok(h : header_t) : boolean;
begin
  if ref_valid then
    if seq_diff(h.seq, ref_seq) < 1 | seq_diff(h.seq, ref_seq) > SEQ_WINDOW then
      return false;
    endif;
  endif;
  return bank_ok(h, hunt_miss(h));
end;

function locked_ok(h : header_t; prev : seq_t) : boolean;
begin
  return bank_ok(h, 0) & h.seq = (prev + 1) % SEQ_MOD;
end;

-- =============================================================================
-- Pattern tracker and unload validity
-- =============================================================================

procedure abandon();
begin
  if pat_open then
    pat_open := false;
    unload := false;
  endif;
  undefine pat_bank;
  undefine pat_total;
  undefine pat_clean;
end;

procedure take_frame(h : header_t; miss : miss_t; adopted : boolean);
begin
  if miss != 0 then
    abandon();
    unload := false;
  endif;

  if h.first then
    abandon();
    pat_open := true;
    pat_bank := h.bank;
    pat_total := 0;
    pat_clean := true;
  endif;

  if pat_open then
    if pat_total + h.count > PAT_LEN then
      pat_total := PAT_LEN + 1;
      pat_clean := false;
    else
      pat_total := pat_total + h.count;
    endif;
  endif;

  if adopted then
    unload := false;
    if pat_open then
      pat_clean := false;
    endif;
  endif;
end;

-- Ghost view of the chains. load_next is the next frame that keeps the chains
-- loaded with one whole real pattern, unload_next the next frame whose
-- expected data matches what the chains shift out.
procedure ghost_deliver(h : header_t);
begin
  if is_real(h.frame) then
    aligned := unload_next = h.frame;
    if h.first | load_next = h.frame then
      load_next := h.frame + 1;
    else
      load_next := -1;
    endif;
    if unload_next = h.frame & !h.last then
      unload_next := h.frame + 1;
    else
      unload_next := -1;
    endif;
  else
    aligned := false;
    load_next := -1;
    unload_next := -1;
  endif;
end;

procedure verdict(h : header_t; crc_ok : boolean; provisional : boolean;
                  adopted : boolean);
begin
  if !adopted & crc_ok & unload then
    assert aligned "compare committed on misaligned responses";
  endif;

  if !crc_ok then
    load_next := -1;
    if pat_open then
      pat_clean := false;
    endif;
  endif;

  -- A failed provisional frame's FIRST and LAST flags are ignored, so the
  -- pattern it replaced comes back, unclean.
  if !crc_ok & provisional then
    unload := false;
    if h.first then
      pat_open := kept_open;
      if kept_open then
        pat_bank := kept_bank;
        pat_total := kept_total;
        pat_clean := false;
      else
        undefine pat_bank;
        undefine pat_total;
        undefine pat_clean;
      endif;
    endif;
  endif;
  undefine kept_open;
  undefine kept_bank;
  undefine kept_total;

  if h.last & (crc_ok | !provisional) then
    if pat_open & pat_clean & crc_ok & pat_total = PAT_LEN then
      assert is_real(h.frame) & load_next = h.frame + 1
        "capture on a broken pattern";
      captures := captures + 1;
      unload := true;
      unload_next := h.frame + 1;
    else
      unload := false;
    endif;
    pat_open := false;
    undefine pat_bank;
    undefine pat_total;
    undefine pat_clean;
  endif;
end;

-- =============================================================================
-- Frame records
-- =============================================================================

procedure record_frame(h : header_t; miss : miss_t);
begin
  assert is_real(h.frame) "record for a false frame";
  assert h.seq = h.frame % SEQ_MOD "record SEQ mismatch";

  if miss < SEQ_MOD then
    if ref_frame >= 0 then
      assert h.frame - miss - 1 = ref_frame "missing count off the reference";
    endif;
    for k : 1..SEQ_MOD do
      if k <= miss then
        assert h.frame - k >= 0 "missing frame before the stream";
        reported[h.frame - k] := reported[h.frame - k] + 1;
        assert reported[h.frame - k] = 1 "missing frame reported twice";
      endif;
    endfor;
  else
    assert ref_frame = -1 "unknown missing count with a reference frame";
  endif;

  reported[h.frame] := reported[h.frame] + 1;
  assert reported[h.frame] = 1 "frame reported twice";

  if first_rec = -1 then
    first_rec := h.frame;
  endif;
  ref_frame := h.frame;
  ref_valid := true;
  ref_seq := h.seq;
end;

-- =============================================================================
-- Trackers
-- =============================================================================

procedure clear_tracker(var t : tracker_t);
begin
  undefine t.rem;
  undefine t.hdr;
  undefine t.hunted;
  undefine t.miss;
end;

procedure start_frame(var t : tracker_t; h : header_t; hunted : boolean);
begin
  t.mode := T_FRAME;
  t.rem := h.len - 2;
  t.hdr := h;
  t.hunted := hunted;
  if hunted then
    t.miss := hunt_miss(h);
  else
    t.miss := 0;
  endif;
end;

-- One beat through a tracker outside a frame. Returns true when a header
-- was accepted on this beat.
function search(var t : tracker_t; b : beat_t; h : header_t) : boolean;
begin
  switch t.mode
  case T_HUNT:
    if is_sync(b) then
      t.mode := T_CAND;
    endif;
    return false;
  case T_CAND:
    if is_header(b) & hunt_ok(h) then
      start_frame(t, h, true);
      return true;
    endif;
    t.mode := is_sync(b) ? T_CAND : T_HUNT;
    return false;
  case T_BOUND:
    t.mode := is_sync(b) ? T_BCAND : T_HUNT;
    return false;
  case T_BCAND:
    if is_header(b) & locked_ok(h, t.prev) then
      start_frame(t, h, false);
      return true;
    endif;
    if is_header(b) & hunt_ok(h) then
      start_frame(t, h, true);
      return true;
    endif;
    t.mode := is_sync(b) ? T_CAND : T_HUNT;
    return false;
  else
    error "search inside a frame";
  endswitch;
end;

function crc_of(t : tracker_t; b : beat_t) : boolean;
begin
  if is_real(t.hdr.frame) then
    assert b = B_CRC_OK | b = B_CRC_BAD "real frame tracked off its boundary";
    return b = B_CRC_OK;
  endif;
  return false;
end;

procedure drop_held();
begin
  held_valid := false;
  undefine held;
end;

-- A frame that the second tracker passes is held until the provisional
-- verdict. It stays held while the tracker waits at the next boundary.
procedure second_beat(b : beat_t; h : header_t);
var ok : boolean;
    accepted : boolean;
begin
  if second.mode = T_FRAME then
    second.rem := second.rem - 1;
    if second.rem = 0 then
      ok := crc_of(second, b);
      second.prev := second.hdr.seq;
      if ok then
        held_valid := true;
        held := second.hdr;
      else
        drop_held();
      endif;
      clear_tracker(second);
      second.mode := ok ? T_BOUND : T_HUNT;
    endif;
  else
    accepted := search(second, b, h);
    if second.mode != T_BOUND & second.mode != T_BCAND then
      drop_held();
    endif;
  endif;
end;

procedure adopt_or_hunt();
var miss : miss_t;
begin
  if second.mode = T_FRAME then
    main := second;
    role := R_ADOPT;
    main.miss := hunt_miss(main.hdr);
  elsif held_valid then
    assert second.mode = T_BOUND | second.mode = T_BCAND "frame held off a boundary";
    main := second;
    miss := hunt_miss(held);
    take_frame(held, miss, true);
    verdict(held, true, false, true);
    record_frame(held, miss);
    role := R_LOCKED;
  else
    main := second;
    role := R_LOCKED;
  endif;
  undefine second;
  drop_held();
end;

procedure end_main_frame(b : beat_t);
var ok : boolean;
    h  : header_t;
begin
  ok := crc_of(main, b);
  h := main.hdr;

  switch role
  case R_LOCKED:
    verdict(h, ok, false, false);
    record_frame(h, main.miss);
    main.prev := h.seq;
    clear_tracker(main);
    main.mode := T_BOUND;
  case R_PROV:
    verdict(h, ok, true, false);
    if ok then
      record_frame(h, main.miss);
      main.prev := h.seq;
      clear_tracker(main);
      main.mode := T_BOUND;
      role := R_LOCKED;
      undefine second;
      drop_held();
    else
      adopt_or_hunt();
    endif;
  case R_ADOPT:
    if ok then
      take_frame(h, main.miss, true);
      verdict(h, ok, false, true);
      record_frame(h, main.miss);
      main.prev := h.seq;
      clear_tracker(main);
      main.mode := T_BOUND;
    else
      clear_tracker(main);
      main.mode := T_HUNT;
    endif;
    role := R_LOCKED;
  endswitch;
end;

procedure accept_main(h : header_t);
begin
  if main.hunted then
    role := R_PROV;
    second.mode := T_HUNT;
    undefine second.rem;
    undefine second.hdr;
    undefine second.hunted;
    undefine second.miss;
    undefine second.prev;
  else
    role := R_LOCKED;
  endif;

  if role = R_PROV & h.first then
    kept_open := pat_open & main.miss = 0;
    if kept_open then
      kept_bank := pat_bank;
      kept_total := pat_total;
    endif;
  endif;

  take_frame(h, main.miss, false);
  ghost_deliver(h);
  if h.frame = ch_frame then
    delivered := true;
  endif;
end;

procedure framer_beat(b : beat_t; h : header_t);
begin
  if role = R_PROV then
    second_beat(b, h);
  endif;

  if main.mode = T_FRAME then
    main.rem := main.rem - 1;
    if main.rem = 0 then
      end_main_frame(b);
    endif;
  elsif search(main, b, h) then
    accept_main(h);
  endif;
end;

-- =============================================================================
-- Channel
-- =============================================================================

function real_header() : header_t;
var h : header_t;
begin
  h.seq := ch_frame % SEQ_MOD;
  h.first := pat_index = 0;
  h.last := pat_index = pat_shape - 1;
  h.bank := pat_id % 2;
  h.len := FRAME_LEN;
  h.frame := ch_frame;
  if pat_shape = 1 then
    h.count := PAT_LEN;
  elsif pat_shape = 2 then
    h.count := pat_index + 1;
  else
    h.count := 1;
  endif;
  return h;
end;

function may_err() : boolean;
begin
  return ch_frame < ERR_FRAMES & ch_errors < ERRORS;
end;

procedure next_pos();
var h : header_t;
begin
  if ch_pos = FRAME_LEN - 1 then
    if lock_due then
      assert delivered "lock not back two frame lengths after the last error";
    endif;
    delivered := false;
    ch_pos := 0;
    ch_frame := ch_frame + 1;
    if pat_index = pat_shape - 1 then
      pat_index := 0;
      pat_id := pat_id + 1;
    else
      pat_index := pat_index + 1;
    endif;
  else
    if ch_pos = 0 then
      lock_due := since_error = 2 * LEN_MAX;
    endif;
    ch_pos := ch_pos + 1;
  endif;

  if since_error < 2 * LEN_MAX then
    since_error := since_error + 1;
  endif;
end;

procedure note_error();
begin
  ch_errors := ch_errors + 1;
  since_error := 0;
end;

ruleset err : boolean; shape : shape_t do
  rule "beat"
    ch_frame < FRAMES & !ch_fhdr & (!err | may_err()) &
    (shape = 1 | (ch_pos = 0 & pat_index = 0)) &
    (!err | ch_pos != 1) & (!err | ch_pos != 4)
  ==>
  var b : beat_t;
      h : header_t;
  begin
    if ch_pos = 0 & pat_index = 0 then
      pat_shape := shape;
    endif;

    h := real_header();
    if ch_pos = 0 then
      b := err ? B_GARBLED : B_SYNC;
    elsif ch_pos = 1 then
      b := B_HDR;
    elsif ch_pos = FRAME_LEN - 1 then
      b := err ? B_CRC_BAD : B_CRC_OK;
    else
      b := err ? B_FSYNC : B_PAY;
      ch_fhdr := err;
    endif;
    if err then
      note_error();
    endif;

    if b != B_HDR then
      undefine h;
    endif;
    framer_beat(b, h);
    next_pos();
  end;
endruleset;

-- A false header carries any SEQ, flags and length that the header check
-- could pass.
ruleset seq : seq_t; first : boolean; last : boolean; bank : bank_t;
        len : len_t do
  rule "false header"
    ch_fhdr
  ==>
  var h : header_t;
  begin
    h.seq := seq;
    h.first := first;
    h.last := last;
    h.bank := bank;
    h.len := len;
    h.count := len - LEN_MIN;
    h.frame := FRAMES;
    ch_fhdr := false;
    framer_beat(B_FHDR, h);
    next_pos();
  end;
endruleset;

rule "stream end"
  ch_frame = FRAMES
==>
begin
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate
begin
  ch_frame := 0;
  ch_pos := 0;
  ch_fhdr := false;
  ch_errors := 0;
  pat_id := 0;
  pat_shape := 1;
  pat_index := 0;

  main.mode := T_HUNT;
  undefine main.rem;
  undefine main.hdr;
  undefine main.hunted;
  undefine main.miss;
  undefine main.prev;
  role := R_LOCKED;
  undefine second;
  held_valid := false;
  undefine held;
  ref_valid := false;
  undefine ref_seq;

  pat_open := false;
  undefine pat_bank;
  undefine pat_total;
  undefine pat_clean;
  unload := false;
  undefine kept_open;
  undefine kept_bank;
  undefine kept_total;

  for f : 0..FRAMES-1 do
    reported[f] := 0;
  endfor;
  first_rec := -1;
  ref_frame := -1;
  since_error := 2 * LEN_MAX;
  lock_due := false;
  delivered := false;
  load_next := -1;
  unload_next := -1;
  aligned := false;
  captures := 0;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "every frame reported exactly once"
  ch_frame = FRAMES ->
    forall f : 0..FRAMES-1 do
      (first_rec >= 0 & f >= first_rec) -> reported[f] = 1
    endforall;

invariant "no pattern open without its bank"
  pat_open -> !isundefined(pat_bank);
