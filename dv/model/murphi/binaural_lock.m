-- Binaural link: link states, role check, shared count and timed commit over a lossy,
-- delaying channel between two sides whose slot ticks drift by up to one slot

const
  CountMod: 8;        -- shared slot counts, the RTL's 32 bits
  Window: 2;          -- timed commit window, the RTL's 65,536 slots
  UpFrames: 2;        -- the RTL waits for 4 good frames
  DownTicks: 3;       -- down at the third slot tick after the last good frame
  FrameSlots: 2;      -- compute tick every FrameSlots slots
  MaxResets: 1;       -- leader block resets and enable cycles together

  -- Switches for the deliberate faults of the planted runs
  RoleCheck: true;        -- lock only with complementary roles
  FarLeader: true;        -- a follower aligns and locks only to a leader
  JumpLate: true;         -- a count jump at re-lock makes a pending timed commit late
  DisableLate: true;      -- clearing ENABLE makes a pending timed commit late
  AtOrAfter: true;        -- swap at a count of S or later, not only at S
  SwapEarly: false;       -- swap one slot ahead of S
  LearnAligned: true;     -- learn the leader's count of the slot that lines up with ours
  Realign: true;          -- a follower can align again after the leader's reset
  ResetUnaligns: true;    -- a leader's reset always moves its grid out of the lock window

type
  Side: 0..1;
  CountT: 0..CountMod-1;
  DistT: -(FrameSlots+1)..Window;
  LinkState: enum { Down, Up, Locked };
  Role: enum { Leader, Follower };

  Frame: record
    role: Role;
    state: LinkState;
    count: CountT;              -- only for the fault that learns from it
    fresh: boolean;             -- ghost: sent after the last leader reset
  end;

  Chan: record
    full: boolean;
    f: Frame;
  end;

  SideState: record
    role: Role;
    state: LinkState;
    good: 0..UpFrames;
    since: 0..DownTicks;        -- slot ticks since the last good frame
    far_role: Role;
    far_state: LinkState;
    last_count: CountT;         -- only for the fault that learns from it
    aligned: boolean;           -- follower's phase error within the lock window
    local: CountT;              -- shared count, while valid
    count_valid: boolean;
    frame_phase: 0..FrameSlots-1;   -- slots since the compute tick, while pending
    -- timed commit
    tc_pending: boolean;
    tc_slot: CountT;
    tc_late: boolean;
    tc_used: boolean;           -- one timed commit per side and reset
    tc_dist: DistT;             -- ghost: S minus the shared count, without wrapping
    tc_jumped: boolean;         -- ghost: the shared count jumped while pending
    stale: boolean;             -- ghost: offset learnt before the leader's reset
  end;

var
  side: array [Side] of SideState;
  chan: array [Side] of Chan;   -- chan[s] carries frames sent by side s
  skew: -1..1;                  -- slot ticks of side 0 minus those of side 1
  resets: 0..MaxResets;

-- Helpers

function Other(s: Side): Side;
begin
  if s = 0 then return 1; else return 0; endif;
end;

function Inc(c: CountT): CountT;
begin
  return (c + 1) % CountMod;
end;

-- Side 0's count is the reference and stays 0. A follower's TIMESTAMP and offset are
-- kept only as their sum, the shared count, because nothing else reads them.
function Shared(s: Side): CountT;
begin
  return side[s].local;
end;

-- count at or after slot: (count - slot) mod CountMod in the lower half
function Reached(count: CountT; slot: CountT): boolean;
begin
  if SwapEarly then
    return (count + 1 - slot + CountMod) % CountMod < CountMod / 2;
  elsif AtOrAfter then
    return (count - slot + CountMod) % CountMod < CountMod / 2;
  else
    return count = slot;
  endif;
end;

-- Counts are kept relative to side 0's TIMESTAMP, so every absolute count moves back by
-- one when side 0 ticks, and by the new reference when side 0 restarts its count
procedure Rebase(k: CountT);
begin
  if !isundefined(side[1].local) then
    side[1].local := (side[1].local + CountMod - k) % CountMod;
  endif;
  for s: Side do
    if !isundefined(side[s].last_count) then
      side[s].last_count := (side[s].last_count + CountMod - k) % CountMod;
    endif;
    if !isundefined(side[s].tc_slot) then
      side[s].tc_slot := (side[s].tc_slot + CountMod - k) % CountMod;
    endif;
    if chan[s].full & !isundefined(chan[s].f.count) then
      chan[s].f.count := (chan[s].f.count + CountMod - k) % CountMod;
    endif;
  endfor;
end;

procedure ClearCommit(s: Side);
begin
  side[s].tc_pending := false;
  side[s].tc_late := false;
  side[s].tc_jumped := false;
  undefine side[s].tc_slot;
  undefine side[s].tc_dist;
  undefine side[s].frame_phase;
end;

procedure MakeLate(s: Side);
begin
  side[s].tc_late := true;
  undefine side[s].tc_slot;
  undefine side[s].tc_dist;
end;

procedure LearnCount(s: Side);
var new_count: CountT;
var change: CountT;
begin
  if side[s].role = Follower then
    if isundefined(side[Other(s)].local) then
      -- two followers, which only a copy without the role checks locks
      new_count := 0;
    elsif LearnAligned then
      -- the leader's slot that this slot of ours lines up with, whatever the skew
      if s = 0 then
        new_count := (side[1].local + skew + CountMod) % CountMod;
      else
        new_count := (side[0].local - skew + CountMod) % CountMod;
      endif;
    else
      -- the count of the last good frame, one slot on from when it was sent
      new_count := Inc(side[s].last_count);
    endif;

    if side[s].count_valid & side[s].tc_pending then
      change := (new_count - side[s].local + CountMod) % CountMod;
      if change = 1 & !isundefined(side[s].tc_dist) then
        if side[s].tc_dist > -(FrameSlots+1) then
          side[s].tc_dist := side[s].tc_dist - 1;
        endif;
      elsif change = CountMod - 1 & !isundefined(side[s].tc_dist) then
        if side[s].tc_dist < Window then
          side[s].tc_dist := side[s].tc_dist + 1;
        endif;
      elsif change != 0 & change != 1 & change != CountMod - 1 then
        side[s].tc_jumped := true;
        undefine side[s].tc_dist;
        if JumpLate then MakeLate(s); endif;
      endif;
    endif;
    side[s].local := new_count;
    side[s].stale := false;
  endif;
  side[s].count_valid := true;
end;

procedure UpdateLock(s: Side);
var want: boolean;
begin
  if side[s].state = Down then return; endif;
  want := true;
  if RoleCheck & side[s].far_role = side[s].role then want := false; endif;
  if side[s].role = Follower then
    want := want & (!FarLeader | side[s].far_role = Leader)
            & side[s].far_state != Down & side[s].aligned;
  else
    want := want & side[s].far_state = Locked;
  endif;
  if want & side[s].state = Up then
    side[s].state := Locked;
    LearnCount(s);
  elsif !want & side[s].state = Locked then
    side[s].state := Up;
  endif;
end;

procedure GoDown(s: Side);
begin
  side[s].state := Down;
  side[s].good := 0;
  if side[s].role = Follower then side[s].aligned := false; endif;
end;

-- Receive one frame at side s from the far side

procedure Receive(s: Side; f: Frame; good: boolean);
begin
  if !good then
    if side[s].state = Down then side[s].good := 0; endif;
    return;
  endif;

  side[s].since := 0;
  side[s].far_role := f.role;
  side[s].far_state := f.state;
  if !LearnAligned & !isundefined(f.count) then side[s].last_count := f.count; endif;
  -- any UpFrames good frames in a row, whatever their counts
  if side[s].state = Down then
    side[s].good := side[s].good + 1;
    if side[s].good = UpFrames then
      side[s].state := Up;
      undefine side[s].good;
    endif;
  endif;
  UpdateLock(s);
  if side[s].stale & side[s].state = Locked & f.fresh then
    error "follower keeps a stale shared count while it hears the reset leader";
  endif;
end;

-- Slot tick of side s: down count, compute tick, send a frame

procedure Tick(s: Side);
var f: Frame;
var swap: boolean;
begin
  if s = 0 then
    Rebase(1);
  elsif !isundefined(side[1].local) then
    side[1].local := Inc(side[1].local);
  endif;
  if side[s].tc_pending & !isundefined(side[s].tc_dist) then
    if side[s].tc_dist > -(FrameSlots+1) then
      side[s].tc_dist := side[s].tc_dist - 1;
    endif;
  endif;
  if side[s].tc_pending then
    side[s].frame_phase := (side[s].frame_phase + 1) % FrameSlots;
  endif;

  -- down rule
  if side[s].since < DownTicks then side[s].since := side[s].since + 1; endif;
  if side[s].since = DownTicks & side[s].state != Down then
    GoDown(s);
  endif;

  -- compute tick and timed commit
  if side[s].tc_pending & side[s].frame_phase = 0 then
    if !side[s].tc_late & !side[s].count_valid then
      error "timed commit waits for a shared count that is no longer valid";
    endif;
    swap := side[s].tc_late | Reached(Shared(s), side[s].tc_slot);
    if swap then
      if !side[s].tc_late then
        assert !side[s].tc_jumped "timed commit swapped after a count jump without a late event";
        assert isundefined(side[s].tc_dist) | side[s].tc_dist <= 0 "timed commit swapped before S";
      endif;
      ClearCommit(s);
    elsif !isundefined(side[s].tc_dist) & side[s].tc_dist <= 0 then
      error "timed commit missed its first compute tick at or after S";
    endif;
  endif;

  -- frame of this slot
  f.role := side[s].role;
  f.state := side[s].state;
  if !LearnAligned & !isundefined(side[s].local) then f.count := side[s].local; endif;
  f.fresh := true;
  -- the modem keeps a fixed delay, so a newer frame pushes an older one out
  chan[s].full := true;
  chan[s].f := f;
end;

-- Start

procedure Start(r0: Role; r1: Role);
begin
  for s: Side do
    undefine side[s];
    side[s].state := Down;
    side[s].good := 0;
    side[s].since := 0;
    side[s].aligned := false;
    side[s].count_valid := false;
    side[s].tc_used := false;
    side[s].stale := false;
    ClearCommit(s);
    chan[s].full := false;
    undefine chan[s].f;
  endfor;
  side[0].role := r0;
  side[1].role := r1;
  side[0].local := 0;
  undefine side[1].local;
  skew := 0;
  resets := 0;
end;

-- Side 0 is the leader of a complementary pair, because the mirrored pair adds nothing
startstate "leader and follower"
  Start(Leader, Follower);
endstartstate;

startstate "two leaders"
  Start(Leader, Leader);
endstartstate;

startstate "two followers"
  Start(Follower, Follower);
endstartstate;

-- Slot ticks, never more than one apart

rule "tick side 0"
  skew < 1
==>
begin
  skew := skew + 1;
  Tick(0);
end;

rule "tick side 1"
  skew > -1
==>
begin
  skew := skew - 1;
  Tick(1);
end;

-- Channel: deliver good, deliver bad (CRC error), or lose in the modem

ruleset s: Side do
  rule "deliver good"
    chan[s].full
  ==>
  var f: Frame;
  begin
    f := chan[s].f;
    chan[s].full := false;
    undefine chan[s].f;
    Receive(Other(s), f, true);
  end;

  rule "deliver bad"
    chan[s].full
  ==>
  var f: Frame;
  begin
    f := chan[s].f;
    chan[s].full := false;
    undefine chan[s].f;
    Receive(Other(s), f, false);
  end;

  -- the follower's step or pull-in ends within the lock window
  rule "follower aligned"
    side[s].role = Follower & side[s].state = Up & !side[s].aligned
    & (!FarLeader | side[s].far_role = Leader) & (Realign | resets = 0)
  ==>
  begin
    side[s].aligned := true;
    UpdateLock(s);
  end;

  -- ENABLE cleared and set again
  rule "enable cycle"
    resets < MaxResets
  ==>
  begin
    resets := resets + 1;
    side[s].state := Down;
    side[s].good := 0;
    side[s].since := 0;
    undefine side[s].last_count;
    undefine side[s].far_role;
    undefine side[s].far_state;
    side[s].aligned := false;
    if s = 1 then undefine side[s].local; endif;
    side[s].count_valid := false;
    if side[s].tc_pending & DisableLate then MakeLate(s); endif;
  end;
endruleset;

-- Host of side 1 commits a map timed at S, checked against its own shared count. Only
-- side 1 commits, because the two sides' commits do not meet and a follower's count is
-- the one that jumps.
ruleset slot: CountT; phase: 0..FrameSlots-1 do
  rule "timed commit"
    !side[1].tc_pending & !side[1].tc_used & side[1].count_valid
  ==>
  var d: CountT;
  begin
    d := (slot - Shared(1) + CountMod) % CountMod;
    if d < Window then
      side[1].tc_pending := true;
      side[1].tc_used := true;
      side[1].tc_slot := slot;
      side[1].frame_phase := phase;
      side[1].tc_late := false;
      side[1].tc_dist := d;
      side[1].tc_jumped := false;
    elsif d >= CountMod - Window then
      side[1].tc_pending := true;
      side[1].tc_used := true;
      side[1].tc_slot := slot;
      side[1].frame_phase := phase;
      side[1].tc_jumped := false;
      MakeLate(1);
    endif;
  end;
endruleset;

rule "cancel timed commit"
  side[1].tc_pending
==>
begin
  ClearCommit(1);
end;

-- Block reset of the leader: its TIMESTAMP restarts, which moves the reference by k

ruleset k: CountT do
  rule "leader reset"
    resets < MaxResets & side[0].role = Leader & side[1].role = Follower
  ==>
  begin
    resets := resets + 1;
    Rebase(k);
    side[0].state := Down;
    side[0].good := 0;
    side[0].since := 0;
    undefine side[0].last_count;
    undefine side[0].far_role;
    undefine side[0].far_state;
    side[0].count_valid := false;
    side[0].tc_used := false;
    ClearCommit(0);
    if chan[0].full then chan[0].f.fresh := false; endif;
    side[1].stale := side[1].count_valid;
    if ResetUnaligns then
      side[1].aligned := false;
    endif;
  end;
endruleset;

-- Properties

invariant "lock with equal roles"
  forall s: Side do
    side[s].state = Locked -> side[s].role != side[Other(s)].role
  endforall;

invariant "follower's shared count off the leader's by more than a slot"
  forall s: Side do
    (side[s].role = Follower & side[Other(s)].role = Leader
     & side[s].state = Locked & side[Other(s)].state = Locked & !side[s].stale)
    -> ((Shared(s) - side[Other(s)].local + CountMod + 1) % CountMod <= 2)
  endforall;

liveness "complementary roles lock"
  side[0].role = side[1].role | (side[0].state = Locked & side[1].state = Locked);
