-- Binaural link: link states, role check, shared count, timed commit and mailbox over a
-- lossy, delaying channel between two sides whose slot ticks drift by up to one slot

const
  CountMod: 4;        -- shared slot counts, the RTL's 32 bits (8 for the commit run)
  Window: 2;          -- timed commit window, the RTL's 65,536 slots
  UpFrames: 2;        -- the RTL waits for 4 good frames
  DownTicks: 2;       -- down at the second slot tick without a good frame
  ChanCap: 1;         -- frames in flight per direction, a newer frame pushes an older one out
  MailBytes: 2;       -- the RTL sends 4 bytes
  NumMod: 3;          -- message numbers 1..NumMod, the RTL's 1..15
  MaxMsgs: 3;
  MaxResets: 1;
  FrameSlots: 2;      -- compute tick every FrameSlots slots

  -- The mailbox and the timed commit are checked in two runs, or the states explode
  CheckMail: true;
  CheckCommit: false;

  -- Switches for the runs that produced the counterexamples
  HoldMail: true;       -- start a message only while both sides report up
  CountCheck: true;     -- mailbox bytes must come from consecutive counts
  JumpLate: true;       -- a count jump at re-lock swaps a pending timed commit at once
  RoleCheck: true;      -- lock only with complementary roles
  NumberAtStart: true;  -- a message takes its number when its first byte goes out

type
  Side: 0..1;
  CountT: 0..CountMod-1;
  NumT: 0..NumMod;
  PosT: 0..MailBytes-1;
  MsgT: 0..MaxMsgs;
  SentT: 0..MaxMsgs;
  LinkState: enum { Down, Up, Locked };
  Role: enum { Leader, Follower };

  Frame: record
    role: Role;
    state: LinkState;
    count: CountT;
    mail_valid: boolean;
    num: NumT;
    pos: PosT;
    -- ghost
    msg: MsgT;
    sent: SentT;
    inc: 0..MaxResets;
  end;

  Chan: record
    len: 0..ChanCap;
    buf: array [0..ChanCap-1] of Frame;
  end;

  SideState: record
    role: Role;
    state: LinkState;
    good: 0..UpFrames;
    miss: 0..DownTicks;
    heard: boolean;             -- a good frame since the last slot tick
    far_role: Role;
    far_state: LinkState;
    last_count: CountT;
    last_valid: boolean;
    aligned: boolean;
    local: CountT;
    count_valid: boolean;
    offset: CountT;
    frame_phase: 0..FrameSlots-1;
    -- timed commit
    tc_pending: boolean;
    tc_slot: CountT;
    tc_swapped: boolean;
    tc_late: boolean;
    tc_wait: 0..CountMod;       -- ghost: slots from arming to the first tick at or after S
    tc_slots: 0..2*CountMod;    -- ghost: slots since it became pending
    tc_jumped: boolean;         -- ghost: the shared count jumped while pending
    tc_ticks: 0..CountMod;      -- ghost: compute ticks since it became pending
  end;

var
  side: array [Side] of SideState;
  chan: array [Side] of Chan;   -- chan[s] carries frames sent by side s
  skew: -1..1;                  -- slot ticks of side 0 minus those of side 1
  resets: 0..MaxResets;
  inc: 0..MaxResets;            -- incarnation of side 0, the mailbox sender

  -- mailbox sender (side 0)
  tx_busy: boolean;
  tx_started: boolean;
  tx_num: NumT;
  tx_pos: PosT;
  tx_msg: MsgT;
  tx_accepted: MsgT;            -- ghost: messages taken from the host
  tx_sent: SentT;               -- ghost: messages started in this incarnation

  -- mailbox receiver (side 1)
  rx_synced: boolean;
  rx_expect: NumT;
  rx_seen: NumT;
  rx_asm: boolean;
  rx_asm_num: NumT;
  rx_asm_pos: PosT;
  rx_asm_msg: MsgT;
  rx_asm_count: CountT;
  rx_inc: 0..MaxResets;
  rx_base: SentT;
  rx_delivered: SentT;
  rx_lost: 0..2*MaxMsgs;
  rx_last_msg: MsgT;

-- Helpers

function Other(s: Side): Side;
begin
  if s = 0 then return 1; else return 0; endif;
end;

function Inc(c: CountT): CountT;
begin
  return (c + 1) % CountMod;
end;

function Shared(s: Side): CountT;
begin
  if side[s].role = Leader then
    return side[s].local;
  else
    return (side[s].local + side[s].offset) % CountMod;
  endif;
end;

-- count at or after slot: (count - slot) mod CountMod in the lower half
function AtOrAfter(count: CountT; slot: CountT): boolean;
begin
  return (count - slot + CountMod) % CountMod < CountMod / 2;
end;

function NextNum(n: NumT): NumT;
begin
  if n = NumMod then return 1; else return n + 1; endif;
end;

-- numbers from a up to but not including b, on the cycle 1..NumMod
function Dist(a: NumT; b: NumT): 0..NumMod;
begin
  return (b - a + NumMod) % NumMod;
end;

procedure ChanPop(s: Side);
begin
  for i: 0..ChanCap-1 do
    if i < ChanCap - 1 then
      chan[s].buf[i] := chan[s].buf[i+1];
    endif;
  endfor;
  undefine chan[s].buf[ChanCap-1];
  chan[s].len := chan[s].len - 1;
end;

procedure ChanPush(s: Side; f: Frame);
begin
  if chan[s].len = ChanCap then
    -- the modem keeps a fixed delay, so an older frame is lost
    ChanPop(s);
  endif;
  chan[s].buf[chan[s].len] := f;
  chan[s].len := chan[s].len + 1;
end;

procedure LearnCount(s: Side; far_count: CountT);
var new_offset: CountT;
begin
  -- the frame left the far side in the far side's current slot
  if side[s].role = Follower then
    -- the leader's slot that this slot of ours lines up with, whatever the skew
    if s = 0 then
      new_offset := (side[Other(s)].local - side[s].local + skew + 2 * CountMod) % CountMod;
    else
      new_offset := (side[Other(s)].local - side[s].local - skew + 2 * CountMod) % CountMod;
    endif;
    if side[s].count_valid & new_offset != side[s].offset & side[s].tc_pending then
      side[s].tc_jumped := true;
      if JumpLate then
        side[s].tc_late := true;
        side[s].tc_slot := (side[s].local + new_offset) % CountMod;
      endif;
    endif;
    side[s].offset := new_offset;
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
    want := want & side[s].far_state != Down & side[s].aligned;
  else
    want := want & side[s].far_state = Locked;
  endif;
  if want & side[s].state = Up then
    side[s].state := Locked;
    LearnCount(s, side[s].last_count);
  elsif !want & side[s].state = Locked then
    side[s].state := Up;
  endif;
end;

procedure GoDown(s: Side);
begin
  side[s].state := Down;
  side[s].good := 0;
  side[s].last_valid := false;
  if side[s].role = Follower then side[s].aligned := false; endif;
end;

-- Mailbox receiver, side 1

procedure RxCount(k: 0..NumMod);
begin
  rx_lost := rx_lost + k;
end;

procedure RxFrame(f: Frame);
begin
  if f.mail_valid & f.num = 0 then
    error "mailbox byte with number 0";
  endif;

  if f.num = 0 then
    -- the sender was reset: what we saw of it and did not deliver is lost
    if rx_synced & rx_seen != 0 then
      RxCount(Dist(rx_expect, NextNum(rx_seen)));
    endif;
    rx_synced := true;
    rx_expect := 1;
    rx_seen := 0;
    rx_asm := false;
    rx_inc := f.inc;
    rx_base := 0;
    rx_delivered := 0;
    rx_lost := 0;
    return;
  endif;

  if !rx_synced then
    rx_synced := true;
    rx_inc := f.inc;
    rx_delivered := 0;
    rx_lost := 0;
    if f.mail_valid then
      rx_expect := f.num;
      rx_base := f.sent - 1;
    else
      rx_expect := NextNum(f.num);
      rx_base := f.sent;
    endif;
  endif;

  rx_seen := f.num;

  if !f.mail_valid then
    RxCount(Dist(rx_expect, NextNum(f.num)));
    rx_expect := NextNum(f.num);
    rx_asm := false;
    -- every message the sender started is now delivered or counted
    if f.inc = rx_inc then
      assert rx_delivered + rx_lost = f.sent - rx_base "message neither delivered nor counted";
    endif;
    return;
  endif;

  RxCount(Dist(rx_expect, f.num));
  rx_expect := f.num;

  if f.pos = 0 then
    rx_asm := true;
    rx_asm_num := f.num;
    rx_asm_pos := 0;
    rx_asm_msg := f.msg;
    rx_asm_count := f.count;
  elsif rx_asm & rx_asm_num = f.num & rx_asm_pos + 1 = f.pos
        & (!CountCheck | Inc(rx_asm_count) = f.count) then
    if rx_asm_msg != f.msg then
      error "bytes of two messages spliced";
    endif;
    rx_asm_pos := f.pos;
    rx_asm_count := f.count;
  else
    rx_asm := false;
  endif;

  if rx_asm & rx_asm_pos = MailBytes - 1 then
    assert rx_asm_msg > rx_last_msg | f.inc != rx_inc "message delivered twice or out of order";
    rx_last_msg := rx_asm_msg;
    rx_delivered := rx_delivered + 1;
    rx_expect := NextNum(f.num);
    rx_asm := false;
  endif;
end;

-- Receive one frame at side s from the far side

procedure Receive(s: Side; f: Frame; good: boolean);
begin
  if !good then
    side[s].good := 0;
    side[s].last_valid := false;
    return;
  endif;

  side[s].heard := true;
  side[s].miss := 0;
  if side[s].last_valid & Inc(side[s].last_count) = f.count then
    if side[s].good < UpFrames then side[s].good := side[s].good + 1; endif;
  else
    side[s].good := 1;
  endif;
  side[s].last_count := f.count;
  side[s].last_valid := true;
  side[s].far_role := f.role;
  side[s].far_state := f.state;
  if side[s].state = Down & side[s].good = UpFrames then
    side[s].state := Up;
  endif;
  UpdateLock(s);

  if s = 1 then RxFrame(f); endif;
end;

-- Slot tick of side s: compute tick, down count, send a frame

procedure Tick(s: Side);
var f: Frame;
var count: CountT;
begin
  side[s].local := Inc(side[s].local);
  -- down rule
  if !side[s].heard then
    if side[s].miss < DownTicks then side[s].miss := side[s].miss + 1; endif;
    if side[s].miss = DownTicks & side[s].state != Down then
      GoDown(s);
    endif;
  endif;
  side[s].heard := false;

  -- compute tick and timed commit
  if side[s].tc_pending & side[s].tc_slots < 2 * CountMod then
    side[s].tc_slots := side[s].tc_slots + 1;
  endif;
  side[s].frame_phase := (side[s].frame_phase + 1) % FrameSlots;
  if side[s].frame_phase = 0 & side[s].tc_pending then
    if side[s].tc_late | AtOrAfter(Shared(s), side[s].tc_slot) then
      if !side[s].tc_late then
        assert !side[s].tc_jumped "timed commit swapped after a count jump without a late event";
        assert side[s].tc_slots >= side[s].tc_wait "timed commit swapped before S";
        assert side[s].tc_slots < side[s].tc_wait + FrameSlots | side[s].tc_ticks = 0
               "timed commit swapped after its first compute tick at or after S";
      endif;
      side[s].tc_pending := false;
      side[s].tc_swapped := true;
      undefine side[s].tc_slot;
      undefine side[s].tc_wait;
      undefine side[s].tc_slots;
      side[s].tc_jumped := false;
      undefine side[s].tc_ticks;
    elsif side[s].tc_ticks < CountMod then
      side[s].tc_ticks := side[s].tc_ticks + 1;
    endif;
  endif;

  -- mailbox sender, side 0
  if s = 0 & tx_busy & !tx_started then
    if !HoldMail | (side[0].state != Down & side[0].far_state != Down) then
      tx_started := true;
      tx_pos := 0;
      tx_sent := tx_sent + 1;
      if NumberAtStart then tx_num := NextNum(tx_num); endif;
    endif;
  endif;

  -- frame of this slot
  if side[s].count_valid then count := Shared(s); else count := side[s].local; endif;
  f.role := side[s].role;
  f.state := side[s].state;
  f.count := count;
  f.mail_valid := false;
  f.num := 0;
  f.pos := 0;
  f.msg := 0;
  f.sent := 0;
  f.inc := 0;
  if s = 0 then
    f.num := tx_num;
    f.sent := tx_sent;
    f.inc := inc;
    if tx_busy & tx_started then
      f.mail_valid := true;
      f.pos := tx_pos;
      f.msg := tx_msg;
      if tx_pos = MailBytes - 1 then
        tx_busy := false;
        tx_started := false;
        undefine tx_pos;
      else
        tx_pos := tx_pos + 1;
      endif;
    endif;
  endif;
  ChanPush(s, f);
end;

-- Start

ruleset r0: Role; r1: Role; c1: CountT do
startstate "roles"
  for s: Side do
    undefine side[s];
    side[s].state := Down;
    side[s].good := 0;
    side[s].miss := 0;
    side[s].heard := false;
    side[s].last_valid := false;
    side[s].aligned := false;
    side[s].count_valid := false;
    side[s].offset := 0;
    side[s].frame_phase := 0;
    side[s].tc_pending := false;
    side[s].tc_swapped := false;
    side[s].tc_late := false;
    side[s].tc_jumped := false;
    chan[s].len := 0;
    undefine chan[s].buf;
  endfor;
  side[0].role := r0;
  side[1].role := r1;
  side[0].local := 0;
  side[1].local := c1;
  skew := 0;
  resets := 0;
  inc := 0;
  tx_busy := false;
  tx_started := false;
  tx_num := 0;
  undefine tx_pos;
  tx_msg := 0;
  tx_accepted := 0;
  tx_sent := 0;
  rx_synced := false;
  undefine rx_expect;
  rx_seen := 0;
  rx_asm := false;
  undefine rx_asm_num;
  undefine rx_asm_pos;
  undefine rx_asm_msg;
  undefine rx_asm_count;
  rx_inc := 0;
  rx_base := 0;
  rx_delivered := 0;
  rx_lost := 0;
  rx_last_msg := 0;
endstartstate;
endruleset;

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
    chan[s].len > 0
  ==>
  var f: Frame;
  begin
    f := chan[s].buf[0];
    ChanPop(s);
    Receive(Other(s), f, true);
  end;

  rule "deliver bad"
    chan[s].len > 0
  ==>
  var f: Frame;
  begin
    f := chan[s].buf[0];
    ChanPop(s);
    Receive(Other(s), f, false);
  end;

  -- the follower's pull-in ends
  rule "follower aligned"
    side[s].role = Follower & side[s].state != Down & !side[s].aligned
    & side[s].far_role = Leader
  ==>
  begin
    side[s].aligned := true;
    UpdateLock(s);
  end;

  -- host commits a map timed at S, checked against its own shared count
  ruleset slot: CountT do
    rule "timed commit"
      CheckCommit & !side[s].tc_pending & !side[s].tc_swapped & side[s].count_valid
    ==>
    var d: CountT;
    begin
      d := (slot - Shared(s) + CountMod) % CountMod;
      if d < Window then
        side[s].tc_pending := true;
        side[s].tc_slot := slot;
        side[s].tc_late := false;
        side[s].tc_wait := d;
        side[s].tc_slots := 0;
        side[s].tc_ticks := 0;
        side[s].tc_jumped := false;
      elsif d >= CountMod - Window + 1 then
        side[s].tc_pending := true;
        side[s].tc_slot := slot;
        side[s].tc_late := true;
        side[s].tc_wait := 0;
        side[s].tc_slots := 0;
        side[s].tc_ticks := 0;
        side[s].tc_jumped := false;
      endif;
    end;
  endruleset;

  rule "cancel timed commit"
    side[s].tc_pending
  ==>
  begin
    side[s].tc_pending := false;
    side[s].tc_late := false;
    undefine side[s].tc_slot;
    undefine side[s].tc_wait;
    undefine side[s].tc_slots;
    undefine side[s].tc_ticks;
    side[s].tc_jumped := false;
  end;
endruleset;

-- Host of side 0 sends a mailbox word

rule "host sends"
  CheckMail & !tx_busy & tx_accepted < MaxMsgs
==>
begin
  tx_busy := true;
  tx_started := false;
  if !NumberAtStart then tx_num := NextNum(tx_num); endif;
  tx_accepted := tx_accepted + 1;
  tx_msg := tx_accepted;
end;

-- Block reset of the leader: its count restarts, so the follower's offset changes

rule "leader reset"
  resets < MaxResets & side[0].role = Leader & side[1].role = Follower
==>
begin
  resets := resets + 1;
  inc := inc + 1;
  side[0].local := 0;
  side[0].state := Down;
  side[0].good := 0;
  side[0].miss := 0;
  side[0].last_valid := false;
  side[0].count_valid := false;
  side[0].tc_pending := false;
  side[0].tc_swapped := false;
  side[0].tc_late := false;
  side[0].tc_jumped := false;
  undefine side[0].tc_slot;
  undefine side[0].tc_wait;
  undefine side[0].tc_slots;
  undefine side[0].tc_ticks;
  side[1].aligned := false;
  UpdateLock(1);
  tx_busy := false;
  tx_started := false;
  tx_num := 0;
  undefine tx_pos;
  tx_sent := 0;
end;

-- Properties

invariant "lock with equal roles"
  forall s: Side do
    side[s].state = Locked -> side[s].role != side[Other(s)].role
  endforall;

invariant "both locked with equal roles"
  !(side[0].state = Locked & side[1].state = Locked & side[0].role = side[1].role);

invariant "follower's shared count off the leader's by more than a slot"
  forall s: Side do
    (side[s].role = Follower & side[Other(s)].role = Leader & side[s].state = Locked)
    -> ((Shared(s) - side[Other(s)].local + CountMod + 1) % CountMod <= 2)
  endforall;

invariant "lost count beyond the messages sent"
  rx_lost + rx_delivered <= MaxMsgs + MaxMsgs;
