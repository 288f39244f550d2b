-- Binaural mailbox: side 0 sends host words a byte per frame, side 1 assembles and counts
-- them, over a lossy channel between two sides whose slot ticks drift by up to one slot

const
  CountMod: 4;        -- count_low, the RTL's 16
  UpFrames: 2;        -- the RTL waits for 4 good frames
  DownTicks: 3;       -- down at the third slot tick after the last good frame
  MailBytes: 2;       -- the RTL sends 4 bytes
  NumMod: 5;          -- message numbers 1..NumMod, the RTL's 1..15
  SeqMod: 2 * NumMod; -- ghost message sequence, counted modulo
  MaxResets: 1;       -- sender block resets and receiver enable cycles together

  -- Switches for the deliberate faults of the planted runs
  HoldMail: true;       -- start a message only while both sides report up
  NumberAtStart: true;  -- a message takes its number when its first byte goes out
  NumCheck: true;       -- bytes of one message carry one number
  CountCheck: true;     -- bytes of one message come from consecutive counts
  CountStep: 1;         -- count step between the bytes of one message

  -- Assumption of the main run: after a block reset of the sender, the receiver hears a
  -- frame with number 0 before the sender starts its next message
  ResetSeen: true;

type
  Side: 0..1;
  CountT: 0..CountMod-1;
  NumT: 0..NumMod;
  PosT: 0..MailBytes-1;
  SeqT: 0..SeqMod-1;
  IncT: 0..MaxResets;
  LinkState: enum { Down, Up };

  Frame: record
    state: LinkState;
    count: CountT;              -- side 0's frames only
    mail_valid: boolean;
    num: NumT;
    pos: PosT;
    seq: SeqT;                  -- ghost: message of the byte, or the last one started
    inc: IncT;                  -- ghost: sender's incarnation
  end;

  Chan: record
    full: boolean;
    f: Frame;
  end;

  SideState: record
    state: LinkState;
    good: 0..UpFrames;
    since: 0..DownTicks;        -- slot ticks since the last good frame
    far_state: LinkState;
  end;

var
  side: array [Side] of SideState;
  chan: array [Side] of Chan;   -- chan[s] carries frames sent by side s
  skew: -1..1;                  -- slot ticks of side 0 minus those of side 1
  resets: 0..MaxResets;

  -- sender, side 0; its count is the reference and stays 0
  tx_busy: boolean;
  tx_started: boolean;
  tx_num: NumT;
  tx_pos: PosT;
  tx_seq: SeqT;                 -- ghost: messages started, modulo SeqMod
  tx_inc: IncT;                 -- ghost
  zero_unseen: boolean;         -- ghost: no number 0 heard since the sender's reset

  -- receiver, side 1
  rx_synced: boolean;           -- e is known
  rx_expect: NumT;              -- e
  rx_seen: NumT;                -- last number seen since the last number 0, or 0
  rx_last_count: CountT;        -- count of the last good frame
  rx_asm: boolean;
  rx_asm_num: NumT;
  rx_asm_pos: PosT;
  rx_asm_seq: SeqT;             -- ghost: message of the first byte
  rx_asm_inc: IncT;             -- ghost
  rx_acc: SeqT;                 -- ghost: last message delivered or counted
  rx_inc: IncT;                 -- ghost: incarnation that rx_acc follows
  delivered: boolean;           -- ghost: a delivery since the last slot tick

-- Helpers

function Other(s: Side): Side;
begin
  if s = 0 then return 1; else return 0; endif;
end;

function NextNum(n: NumT): NumT;
begin
  if n = NumMod then return 1; else return n + 1; endif;
end;

-- numbers from a up to, not including, b on the cycle 1..NumMod
function Span(a: NumT; b: NumT): 0..NumMod - 1;
begin
  return (b - a + NumMod) % NumMod;
end;

function SeqAdd(q: SeqT; k: 0..NumMod): SeqT;
begin
  return (q + k) % SeqMod;
end;

-- Counts are kept relative to side 0's count, so every count moves back by one when
-- side 0 ticks, and by the new reference when side 0 restarts its count
procedure Rebase(k: CountT);
begin
  if !isundefined(rx_last_count) then
    rx_last_count := (rx_last_count + CountMod - k) % CountMod;
  endif;
  if chan[0].full then
    chan[0].f.count := (chan[0].f.count + CountMod - k) % CountMod;
  endif;
end;

procedure DropAssembly();
begin
  rx_asm := false;
  undefine rx_asm_num;
  undefine rx_asm_pos;
  undefine rx_asm_seq;
  undefine rx_asm_inc;
end;

procedure RxFrame(f: Frame);
var continues: boolean;
var follow: boolean;
begin
  if f.mail_valid & f.num = 0 then
    error "mailbox byte with number 0";
  endif;

  -- the sender was reset: what we saw of it and did not deliver is lost
  if f.num = 0 then
    zero_unseen := false;
    if rx_synced & rx_seen != 0 & f.inc = rx_inc then
      rx_acc := SeqAdd(rx_acc, Span(rx_expect, NextNum(rx_seen)));
    endif;
    rx_synced := true;
    rx_expect := 1;
    rx_seen := 0;
    rx_last_count := f.count;
    DropAssembly();
    rx_inc := f.inc;
    rx_acc := f.seq;
    return;
  endif;

  -- the first frame only sets e
  if !rx_synced then
    rx_synced := true;
    if f.mail_valid then rx_expect := f.num; else rx_expect := NextNum(f.num); endif;
    rx_inc := f.inc;
    if f.mail_valid then rx_acc := (f.seq + SeqMod - 1) % SeqMod; else rx_acc := f.seq; endif;
  endif;
  rx_seen := f.num;

  -- The ghost follows the sender's messages only from a frame of the incarnation it
  -- knows. After a sender reset whose frames with number 0 were all lost, the counts
  -- are not checked until the next number 0.
  follow := f.inc = rx_inc;
  if !follow then
    rx_inc := f.inc;
    rx_acc := (f.seq + SeqMod - 1) % SeqMod;
  endif;

  -- assembly
  continues := rx_asm & f.mail_valid & (!NumCheck | f.num = rx_asm_num)
               & f.pos = rx_asm_pos + 1
               & (!CountCheck | f.count = (rx_last_count + CountStep) % CountMod);
  rx_last_count := f.count;

  if !f.mail_valid then
    rx_acc := SeqAdd(rx_acc, Span(rx_expect, NextNum(f.num)));
    rx_expect := NextNum(f.num);
    DropAssembly();
    if follow then
      assert rx_acc = f.seq "messages neither delivered nor counted, or counted twice";
    else
      rx_acc := f.seq;
    endif;
    return;
  endif;

  rx_acc := SeqAdd(rx_acc, Span(rx_expect, f.num));
  rx_expect := f.num;
  if follow then
    assert SeqAdd(rx_acc, 1) = f.seq "byte of a message that was already delivered or counted";
  else
    rx_acc := (f.seq + SeqMod - 1) % SeqMod;
  endif;

  if f.pos = 0 then
    rx_asm := true;
    rx_asm_num := f.num;
    rx_asm_pos := 0;
    rx_asm_seq := f.seq;
    rx_asm_inc := f.inc;
  elsif continues then
    if rx_asm_seq != f.seq | rx_asm_inc != f.inc then
      error "bytes of two messages spliced";
    endif;
    rx_asm_pos := f.pos;
  else
    DropAssembly();
  endif;

  if rx_asm & rx_asm_pos = MailBytes - 1 then
    rx_acc := SeqAdd(rx_acc, 1);
    delivered := true;
    rx_expect := NextNum(f.num);
    DropAssembly();
  endif;
end;

-- Receive one frame at side s from the far side

procedure Receive(s: Side; f: Frame; good: boolean);
begin
  if !good then
    if side[s].state = Down then side[s].good := 0; endif;
    return;
  endif;

  side[s].since := 0;
  side[s].far_state := f.state;
  if side[s].state = Down then
    side[s].good := side[s].good + 1;
    if side[s].good = UpFrames then
      side[s].state := Up;
      undefine side[s].good;
    endif;
  endif;

  if s = 1 then RxFrame(f); endif;
end;

-- Slot tick of side s: down count and a frame

procedure Tick(s: Side);
var f: Frame;
begin
  if s = 0 then
    Rebase(1);
  else
    delivered := false;
  endif;

  if side[s].since < DownTicks then side[s].since := side[s].since + 1; endif;
  if side[s].since = DownTicks & side[s].state != Down then
    side[s].state := Down;
    side[s].good := 0;
  endif;

  undefine f;
  f.state := side[s].state;
  f.mail_valid := false;
  if s = 0 then
    f.count := 0;
    f.inc := tx_inc;
    if tx_busy & !tx_started & (!ResetSeen | !zero_unseen)
       & (!HoldMail | (side[0].state = Up & !isundefined(side[0].far_state)
                       & side[0].far_state = Up)) then
      tx_started := true;
      tx_pos := 0;
      tx_seq := (tx_seq + 1) % SeqMod;
      if NumberAtStart then tx_num := NextNum(tx_num); endif;
    endif;
    f.num := tx_num;
    f.seq := tx_seq;
    f.pos := 0;
    if tx_busy & tx_started then
      f.mail_valid := true;
      f.pos := tx_pos;
      if tx_pos = MailBytes - 1 then
        tx_busy := false;
        tx_started := false;
        undefine tx_pos;
      else
        tx_pos := tx_pos + 1;
      endif;
    endif;
  endif;
  -- the modem keeps a fixed delay, so a newer frame pushes an older one out
  chan[s].full := true;
  chan[s].f := f;
end;

-- Start

startstate
  for s: Side do
    side[s].state := Down;
    side[s].good := 0;
    side[s].since := 0;
    undefine side[s].far_state;
    chan[s].full := false;
    undefine chan[s].f;
  endfor;
  skew := 0;
  resets := 0;
  tx_busy := false;
  tx_started := false;
  tx_num := 0;
  undefine tx_pos;
  tx_seq := 0;
  tx_inc := 0;
  zero_unseen := false;
  rx_synced := false;
  undefine rx_expect;
  rx_seen := 0;
  undefine rx_last_count;
  DropAssembly();
  undefine rx_acc;
  rx_inc := 0;
  delivered := false;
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
endruleset;

-- Host of side 0 writes a word

rule "host sends"
  !tx_busy
==>
begin
  tx_busy := true;
  tx_started := false;
  if !NumberAtStart then tx_num := NextNum(tx_num); endif;
end;

-- Block reset of the sender: numbers restart, and its count restarts, which moves the
-- reference by k

ruleset k: CountT do
  rule "sender reset"
    resets < MaxResets
  ==>
  begin
    resets := resets + 1;
    Rebase(k);
    side[0].state := Down;
    side[0].good := 0;
    side[0].since := 0;
    undefine side[0].far_state;
    tx_busy := false;
    tx_started := false;
    tx_num := 0;
    undefine tx_pos;
    tx_seq := 0;
    tx_inc := tx_inc + 1;
    zero_unseen := true;
  end;
endruleset;

-- ENABLE of the receiver cleared and set again: it forgets e

rule "receiver enable cycle"
  resets < MaxResets
==>
begin
  resets := resets + 1;
  side[1].state := Down;
  side[1].good := 0;
  side[1].since := 0;
  undefine side[1].far_state;
  rx_synced := false;
  undefine rx_expect;
  rx_seen := 0;
  DropAssembly();
end;

-- Properties

liveness "messages are delivered"
  delivered;
