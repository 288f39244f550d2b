-- Map swap, pulse lists, mute and release, stepped through the cycles of a slot

const
  NoMapSlots: 3;      -- the timebase uses 6
  PlayoutDelay: 1;
  MaxF: 3;
  MaxPulses: 2;

  -- A fault poisons the list until its boundary, not only until its done
  PoisonToBoundary: true;

type
  FrameT: 2..MaxF;
  PosT: 0..MaxF;
  CountT: 1..MaxPulses;
  BankT: 0..1;
  ListT: 0..1;
  VerT: 0..1;
  -- Modelled cycles of a slot: slot tick, the cycle after it, compute tick, the cycle after it
  PhaseT: enum { SlotTick, AfterSlot, ComputeTick, AfterCompute };

  Bank: record
    frames: FrameT;
    ver: VerT;          -- ghost, flips on every host write
  end;

  List: record
    open: boolean;
    complete: boolean;
    count: CountT;
    bank: BankT;
    map_valid: boolean;
    armed: boolean;
    poisoned: boolean;
    flushed: boolean;
    stale: boolean;
    -- ghost
    live: boolean;
    ver: VerT;
    frames: FrameT;
    dirty: boolean;
  end;

var
  phase: PhaseT;
  to_compute: 0..MaxF;
  to_boundary: 0..PlayoutDelay;
  boundary_due: boolean;
  frame_slots: FrameT;     -- F read in the cycle after the compute tick

  -- control: banks and swap
  bank: array [BankT] of Bank;
  compute_bank: BankT;
  playout_bank: BankT;
  compute_valid: boolean;
  playout_valid: boolean;
  pending: boolean;
  playout_wait: boolean;
  check_busy: boolean;

  -- control: faults and mute
  sticky: boolean;
  sweep_ok: boolean;
  link_up: boolean;
  muted: boolean;

  -- selector and scheduler
  pass_running: boolean;
  lists: array [ListT] of List;
  fill: ListT;             -- list opened at the last compute tick
  current: ListT;          -- list of the frame on the air
  playing: boolean;
  position: PosT;
  slot_stim: boolean;      -- the slot tick issued a pulse

  -- ghost: map of the frame on the air
  frame_valid: boolean;
  frame_bank: BankT;
  frame_ver: VerT;
  frame_len: FrameT;
  frame_pos: PosT;

function ReleaseArmed(): boolean;
begin
  return !sticky & sweep_ok & link_up & compute_valid;
end;

procedure Flush();
begin
  for i: ListT do
    if lists[i].open | lists[i].complete then
      lists[i].flushed := true;
    end;
  end;
  playing := false;
  undefine position;
end;

procedure Mute();
begin
  if !muted then
    Flush();
  end;
  muted := true;
end;

procedure FaultPulse();
begin
  for i: ListT do
    if lists[i].open & (!lists[i].complete | (PoisonToBoundary & i = fill & boundary_due)) then
      lists[i].poisoned := true;
    end;
    if lists[i].live then
      lists[i].dirty := true;
    end;
  end;
end;

procedure ClearList(i: ListT);
begin
  lists[i].open := false;
  lists[i].complete := false;
  undefine lists[i].count;
  undefine lists[i].bank;
  lists[i].map_valid := false;
  lists[i].armed := false;
  lists[i].poisoned := false;
  lists[i].flushed := false;
  lists[i].stale := false;
  lists[i].live := false;
  undefine lists[i].ver;
  undefine lists[i].frames;
  lists[i].dirty := false;
end;

startstate "block reset"
begin
  phase := SlotTick;
  to_compute := 1;
  undefine to_boundary;
  boundary_due := false;
  frame_slots := NoMapSlots;
  for b: BankT do
    bank[b].frames := 2;
    bank[b].ver := 0;
  end;
  compute_bank := 0;
  playout_bank := 0;
  compute_valid := false;
  playout_valid := false;
  pending := false;
  playout_wait := false;
  check_busy := false;
  sticky := false;
  sweep_ok := false;
  link_up := true;
  muted := true;
  pass_running := false;
  for i: ListT do
    ClearList(i);
  end;
  fill := 0;
  current := 0;
  playing := false;
  position := 0;
  slot_stim := false;
  frame_valid := false;
  undefine frame_bank;
  undefine frame_ver;
  undefine frame_len;
  undefine frame_pos;
end;

-- Slot tick: playout boundary, playout switch, slot issue

procedure Boundary();
var l: ListT;
var play: boolean;
begin
  l := fill;

  -- frame that ends here
  if frame_valid then
    assert frame_pos = frame_len "frame length differs from its map";
  end;
  -- Clear the tags of the list whose frame ends, to keep the state space small.
  if current != fill then
    ClearList(current);
  end;

  -- boundary rules, first that applies
  play := false;
  if lists[l].poisoned then
    play := false;
  elsif lists[l].flushed | !lists[l].map_valid then
    play := false;
  elsif !lists[l].complete | lists[l].stale then
    play := false;
  elsif !muted then
    play := true;
  elsif ReleaseArmed() & lists[l].armed then
    play := true;
    muted := false;
  end;

  current := l;
  playing := play;
  if play then
    position := 0;
  else
    undefine position;
  end;
  if play then
    assert !lists[l].poisoned "poisoned list plays";
    assert !lists[l].dirty "list from a faulty pass plays";
  end;

  -- playout switch, new view from the next cycle
  if playout_wait then
    playout_bank := compute_bank;
    playout_valid := true;
    playout_wait := false;
    pending := false;
  end;

  -- frame that starts here, with the map of its list
  frame_valid := lists[l].map_valid;
  if frame_valid then
    frame_bank := lists[l].bank;
    frame_ver := lists[l].ver;
    frame_len := lists[l].frames;
    frame_pos := 0;
  else
    undefine frame_bank;
    undefine frame_ver;
    undefine frame_len;
    undefine frame_pos;
  end;
end;

procedure SlotIssue(first: boolean);
var view_bank: BankT;
var view_valid: boolean;
begin
  slot_stim := false;
  if playing & !muted & position < lists[current].count then
    -- The playout view switches in the cycle after the boundary, so the
    -- boundary slot is checked against the compute view.
    if first then
      view_bank := compute_bank;
      view_valid := compute_valid;
    else
      view_bank := playout_bank;
      view_valid := playout_valid;
    end;
    if view_valid & view_bank = lists[current].bank & position < lists[current].frames then
      slot_stim := true;
    end;
  end;
  if playing then
    if position < MaxF then
      position := position + 1;
    end;
  end;
  if frame_valid then
    assert frame_pos < frame_len "slot beyond the end of its frame";
    frame_pos := frame_pos + 1;
  end;
end;

rule "slot tick"
  phase = SlotTick
==>
var first: boolean;
begin
  first := false;
  if to_compute > 0 then
    to_compute := to_compute - 1;
  end;
  if boundary_due then
    to_boundary := to_boundary - 1;
    if to_boundary = 0 then
      boundary_due := false;
      undefine to_boundary;
      Boundary();
      first := true;
    end;
  end;
  SlotIssue(first);
  phase := AfterSlot;
end;

-- Cycle after the slot tick: the framer reads the playout view and starts the frame
rule "framer check"
  phase = AfterSlot
==>
begin
  if slot_stim & !muted then
    assert !lists[current].poisoned "STIM from a poisoned list";
    assert !lists[current].dirty "STIM from a list that saw a fault";
    assert frame_valid "STIM outside a frame with a map";
    assert playout_valid & playout_bank = frame_bank "STIM under a different bank";
    assert bank[playout_bank].ver = frame_ver "STIM under a rewritten bank";
    assert bank[playout_bank].frames = frame_len "STIM under a map of another length";
  end;
  slot_stim := false;
  phase := ComputeTick;
end;

-- Compute tick
rule "compute tick"
  phase = ComputeTick
==>
var l: ListT;
begin
  if to_compute = 0 then
    l := 1 - current;
    assert !lists[l].live "compute tick opens a list still in use";
    ClearList(l);
    lists[l].open := true;
    lists[l].live := true;
    lists[l].armed := ReleaseArmed();
    if pass_running then
      lists[l].stale := true;
    end;
    if sticky | !sweep_ok then
      lists[l].dirty := true;
    end;
    fill := l;
    pass_running := true;
    boundary_due := true;
    to_boundary := PlayoutDelay;

    -- compute switch, new view from the next cycle
    if pending & !playout_wait then
      compute_bank := 1 - compute_bank;
      if compute_valid then
        playout_wait := true;
      else
        playout_bank := compute_bank;
        playout_valid := true;
        pending := false;
      end;
      compute_valid := true;
    end;
    phase := AfterCompute;
  else
    phase := SlotTick;
  end;
end;

-- Cycle after the compute tick: F and the bank tag come from the compute view
rule "read compute view"
  phase = AfterCompute
==>
begin
  lists[fill].map_valid := compute_valid;
  if compute_valid then
    lists[fill].bank := compute_bank;
    lists[fill].ver := bank[compute_bank].ver;
    lists[fill].frames := bank[compute_bank].frames;
    to_compute := bank[compute_bank].frames;
  else
    to_compute := NoMapSlots;
  end;
  phase := SlotTick;
end;

-- Selector

ruleset n: CountT do
  rule "pass done"
    pass_running & phase != AfterCompute
  ==>
  begin
    pass_running := false;
    if lists[fill].open & !lists[fill].complete then
      lists[fill].complete := true;
      lists[fill].count := n;
    end;
  end;
end;

-- Host: staging writes, commit, fault clear; the checker

ruleset f: FrameT do
  rule "host writes the staging bank"
    !check_busy & !pending
  ==>
  var s: BankT;
  begin
    s := 1 - compute_bank;
    assert !(compute_valid & s = compute_bank) "write to the compute bank";
    assert !(playout_valid & s = playout_bank) "write to the playout bank";
    for i: ListT do
      if lists[i].live & lists[i].map_valid then
        assert lists[i].bank != s "write to the bank of a list in use";
      end;
    end;
    bank[s].frames := f;
    bank[s].ver := 1 - bank[s].ver;
  end;
end;

rule "host commits"
  !check_busy & !pending
==>
begin
  check_busy := true;
end;

ruleset accept: boolean do
  rule "check ends"
    check_busy
  ==>
  begin
    check_busy := false;
    if accept then
      pending := true;
    end;
  end;
end;

rule "fault"
  true
==>
begin
  FaultPulse();
  sticky := true;
  sweep_ok := false;
  Mute();
end;

rule "host clears the faults"
  sticky
==>
begin
  sticky := false;
end;

rule "clean CRC sweep ends"
  !sticky & !sweep_ok & compute_valid
==>
begin
  sweep_ok := true;
end;

rule "link lost"
  link_up
==>
begin
  link_up := false;
  Mute();
end;

rule "link locked"
  !link_up
==>
begin
  link_up := true;
end;

invariant "mute holds while release is not armed"
  !muted -> (!sticky & link_up & compute_valid);

invariant "no write while a swap is pending"
  pending -> !check_busy;

liveness "a pending swap completes"
  !pending;

liveness "mute releases"
  !muted;
