-- =============================================================================
-- sw_tap_resync.m : mailbox crossing across rst_n and trst_n
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  OPS    : 2;
  RESETS : 3;
  TRSTS  : 0;
  TLRS   : 0;

-- Mailbox i holds operation i, and a lower mailbox is served first. Each
-- mailbox takes GO once, at any time outside Test-Logic-Reset. Every rising
-- edge of either clock is one rule, so the two clocks take any ratio. A
-- two-flop synchronizer is two stages. A bit whose input changed since the
-- previous edge may be held back for one edge, so each bit arrives after two
-- or three edges of its own clock. rst_n sets a flag in the tck domain that
-- the TAP clears once it has seen it with its request down. The clk side's
-- ready flag falls with rst_n and whenever the TAP leaves tap_alive low,
-- and rises in XFER_IDLE once the TAP's request is low, the TAP is alive
-- and the flag is clear. The TAP starts no request within four edges of
-- clearing the flag or of Test-Logic-Reset.

type
  op_t    : 0..OPS;
  mbox_t  : 1..OPS;
  age_t   : 0..2;

  xfer_t : enum {X_IDLE, X_BUS, X_CHECK, X_ACK};
  mb_t   : enum {M_FREE, M_BUSY, M_DONE, M_LOST, M_CLEARED};

  to_clk_t : record
    req   : boolean;
    alive : boolean;
    done  : boolean;
  end;

  to_tck_t : record
    alive   : boolean;
    idle    : boolean;
    ack     : boolean;
    pending : boolean;
    ready   : boolean;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  -- clk domain
  rst       : boolean;
  xs        : xfer_t;
  ready     : boolean;
  settle    : 0..2;
  clk_out   : to_tck_t;
  req_tag   : op_t;
  res_tag   : op_t;
  res_age   : age_t;
  clk_s1    : to_clk_t;
  clk_s2    : to_clk_t;
  clk_late  : to_clk_t;
  clk_seen  : to_clk_t;

  -- tck domain
  trst      : boolean;
  tlr       : boolean;
  pending   : boolean;
  quiet     : 0..3;
  req       : boolean;
  tap_alive : boolean;
  xfer_tag  : op_t;
  xfer_age  : age_t;
  cur       : op_t;
  tck_s1    : to_tck_t;
  tck_s2    : to_tck_t;
  tck_late  : to_tck_t;
  tck_seen  : to_tck_t;
  mb        : array [mbox_t] of mb_t;

  -- events
  resets    : 0..RESETS;
  trsts     : 0..TRSTS;
  tlrs      : 0..TLRS;

  -- observers: whether the ready in each synchronizer stage rose before the
  -- last rst_n, and per operation whether an rst_n met it in flight,
  -- whether it started on a ready from before the last rst_n, whether a
  -- TAP reset left it behind and whether the clk side took it
  old_s1     : boolean;
  old_s2     : boolean;
  met        : array [mbox_t] of boolean;
  stale      : array [mbox_t] of boolean;
  orphan     : array [mbox_t] of boolean;
  taken      : array [mbox_t] of boolean;

-- =============================================================================
-- Helpers
-- =============================================================================

function lowest_busy(): op_t;
begin
  for i : mbox_t do
    if mb[i] = M_BUSY then return i; end;
  end;
  return 0;
end;

procedure sync_bit(input : boolean; var stage : boolean; var late : boolean;
                   var seen : boolean; hold : boolean);
begin
  if input != seen & hold & !late then
    late := true;
  else
    stage := input;
    late  := false;
  end;
  seen := input;
end;

procedure clear_mailboxes();
begin
  for i : mbox_t do
    if mb[i] = M_BUSY then mb[i] := M_CLEARED; end;
  end;
end;

procedure reset_clk();
begin
  xs             := X_IDLE;
  ready          := false;
  settle         := 0;
  clk_out.alive  := false;
  clk_out.idle   := false;
  clk_out.ack    := false;
  undefine req_tag;
  clk_s1.req     := false;
  clk_s1.alive   := false;
  clk_s1.done    := false;
  clk_s2         := clk_s1;
  clk_late       := clk_s1;
end;

procedure reset_tck();
begin
  req            := false;
  tap_alive      := false;
  ready          := false;
  settle         := 0;
  cur            := 0;
  tck_s1.alive   := false;
  tck_s1.idle    := false;
  tck_s1.ack     := false;
  tck_s1.pending := false;
  tck_s1.ready   := false;
  tck_s2         := tck_s1;
  tck_late       := tck_s1;
  old_s1         := false;
  old_s2         := false;
  tlr            := true;
  quiet          := 0;
  clear_mailboxes();
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate "power-up"
begin
  for i : mbox_t do
    mb[i]     := M_FREE;
    met[i]    := false;
    stale[i]  := false;
    orphan[i] := false;
    taken[i]  := false;
  end;
  rst       := false;
  trst      := false;
  req       := false;
  tap_alive := false;
  pending   := true;
  reset_clk();
  reset_tck();
  clk_seen.req   := req;
  clk_seen.alive := tap_alive;
  clk_seen.done  := !pending;
  tck_seen.alive   := clk_out.alive;
  tck_seen.idle    := clk_out.idle;
  tck_seen.ack     := clk_out.ack;
  tck_seen.pending := pending;
  tck_seen.ready   := ready;
  tlr       := false;
  undefine res_tag;
  undefine xfer_tag;
  res_age    := 2;
  xfer_age   := 2;
  resets     := 0;
  trsts      := 0;
  tlrs       := 0;
end;

-- =============================================================================
-- Host and resets
-- =============================================================================

ruleset i : mbox_t do
  rule "GO"
    mb[i] = M_FREE & !tlr & !trst
  ==>
  begin
    mb[i] := M_BUSY;
  end;
endruleset;

rule "rst_n falls"
  !rst & resets < RESETS
==>
begin
  if req then met[cur] := true; end;
  old_s1  := tck_s1.ready;
  old_s2  := tck_s2.ready;
  rst     := true;
  pending := true;
  resets  := resets + 1;
  reset_clk();
end;

rule "rst_n rises"
  rst
==>
begin
  rst := false;
  clk_seen.req   := req;
  clk_seen.alive := tap_alive;
  clk_seen.done  := !pending;
end;

rule "trst_n falls"
  !trst & trsts < TRSTS
==>
begin
  if req then orphan[cur] := true; end;
  trst  := true;
  trsts := trsts + 1;
  reset_tck();
end;

rule "trst_n rises"
  trst
==>
begin
  trst := false;
  tck_seen.alive   := clk_out.alive;
  tck_seen.idle    := clk_out.idle;
  tck_seen.ack     := clk_out.ack;
  tck_seen.pending := pending;
  tck_seen.ready   := ready;
end;

rule "Test-Logic-Reset by TMS"
  !trst & !tlr & tlrs < TLRS
==>
begin
  tlr       := true;
  tlrs      := tlrs + 1;
end;

rule "Run-Test/Idle"
  !trst & tlr
==>
begin
  tlr := false;
end;

-- =============================================================================
-- clk edge
-- =============================================================================

ruleset hold_req : boolean; hold_alive : boolean; hold_done : boolean; answer : boolean do
  rule "clk edge"
    !rst
  ==>
  var
    in_req   : boolean;
    in_alive : boolean;
    in_done  : boolean;
  begin
    in_req   := clk_s2.req;
    in_alive := clk_s2.alive;
    in_done  := clk_s2.done;

    -- synchronizer
    clk_s2 := clk_s1;
    sync_bit(req, clk_s1.req, clk_late.req, clk_seen.req, hold_req);
    sync_bit(tap_alive, clk_s1.alive, clk_late.alive, clk_seen.alive, hold_alive);
    sync_bit(!pending, clk_s1.done, clk_late.done, clk_seen.done, hold_done);
    if xfer_age < 2 then xfer_age := xfer_age + 1; end;

    if tap_alive & settle < 2 then settle := settle + 1; end;

    -- sequencer
    clk_out.alive := true;
    switch xs
    case X_IDLE:
      clk_out.idle := true;
      if !ready then
        -- held low while tap_alive is low, and set only from samples taken
        -- after that
        ready := tap_alive & settle = 2 & !in_req & in_alive & in_done;
      elsif in_req & in_alive then
        assert !isundefined(xfer_tag) & xfer_tag != 0 "request without data";
        assert xfer_age = 2 "request data taken while it changes";
        assert mb[xfer_tag] != M_LOST "lost operation performed after it was reported";
        assert !met[xfer_tag] "operation performed after an rst_n that met it";
        assert !taken[xfer_tag] "operation performed twice";
        assert (req & cur = xfer_tag) | orphan[xfer_tag] "operation that the TAP does not hold";
        taken[xfer_tag]    := true;
        req_tag := xfer_tag;
        clk_out.idle := false;
        xs := X_BUS;
      end;
    case X_BUS:
      if answer then
        res_tag := req_tag;
        res_age := 0;
        xs := X_CHECK;
      end;
    case X_CHECK:
      res_age := 0;
      if in_req then
        clk_out.ack := true;
        xs := X_ACK;
      else
        clk_out.idle := true;
        xs := X_IDLE;
      end;
    case X_ACK:
      if !in_req then
        clk_out.ack  := false;
        clk_out.idle := true;
        xs := X_IDLE;
      end;
    end;
    if xs = X_IDLE then undefine req_tag; end;
  end;
endruleset;

-- =============================================================================
-- tck edge
-- =============================================================================

ruleset hold_alive : boolean; hold_idle : boolean; hold_ack : boolean;
        hold_pending : boolean; hold_ready : boolean do
  rule "tck edge"
    !trst
  ==>
  var
    in_alive  : boolean;
    in_idle   : boolean;
    in_ack    : boolean;
    in_pending : boolean;
    in_ready  : boolean;
    in_old    : boolean;
    start     : boolean;
    finish    : boolean;
    next      : op_t;
  begin
    in_alive  := tck_s2.alive;
    in_idle   := tck_s2.idle;
    in_ack    := tck_s2.ack;
    in_pending := tck_s2.pending;
    in_ready  := tck_s2.ready;
    in_old    := old_s2;

    -- synchronizers
    tck_s2  := tck_s1;
    old_s2  := old_s1;
    sync_bit(clk_out.alive, tck_s1.alive, tck_late.alive, tck_seen.alive, hold_alive);
    sync_bit(clk_out.idle, tck_s1.idle, tck_late.idle, tck_seen.idle, hold_idle);
    sync_bit(clk_out.ack, tck_s1.ack, tck_late.ack, tck_seen.ack, hold_ack);
    sync_bit(pending, tck_s1.pending, tck_late.pending, tck_seen.pending, hold_pending);
    sync_bit(ready, tck_s1.ready, tck_late.ready, tck_seen.ready, hold_ready);
    if !tck_late.ready then old_s1 := false; end;
    if res_age < 2 then res_age := res_age + 1; end;

    -- handshake
    next   := lowest_busy();
    start  := !req & !tlr & next != 0 & !in_pending & quiet = 3 & in_ready & in_alive & in_idle &
              !in_ack;
    finish := req & !tlr & (in_ack | in_pending);

    if finish then
      if in_ack then
        assert !isundefined(res_tag) & res_tag = cur "result of another operation";
        assert res_age = 2 "result taken while it changes";
        mb[cur] := M_DONE;
      else
        assert met[cur] | stale[cur] "pending operation reported lost";
        assert !(taken[cur] & stale[cur]) "lost operation performed after the rst_n that ended it";
        mb[cur] := M_LOST;
      end;
    end;

    -- The rst_n flag is cleared once seen with the request down, and no
    -- request starts until four edges later
    if in_pending & !req then
      if !rst then pending := false; end;
      quiet := 0;
    elsif tlr then
      quiet := 0;
    elsif quiet < 3 then
      quiet := quiet + 1;
    end;

    tap_alive := !tlr;
    if !tap_alive then
      ready  := false;
      settle := 0;
    end;
    if start then
      req      := true;
      cur      := next;
      xfer_tag := next;
      xfer_age := 0;
      -- Started on a ready from before the last rst_n
      if in_old then stale[next] := true; end;
    elsif req & (tlr | finish) then
      if tlr then orphan[cur] := true; end;
      req := false;
      cur := 0;
    end;

    if tlr then clear_mailboxes(); end;
  end;
endruleset;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "request only with its mailbox"
  req -> cur != 0;

liveness "every mailbox ends"
  forall i : mbox_t do mb[i] != M_BUSY endforall;
