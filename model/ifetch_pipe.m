-- =============================================================================
-- ifetch_pipe.m: cycle model of fetch, fill and snoop
-- =============================================================================

const
  LineCount  : 2;
  EntryCount : 2;
  BlockCount : 2;
  BufCount   : 2;

  -- same-cycle fixes, each false reproduces one counterexample
  FixForward    : true;
  FixSnoopFill  : true;
  FixBeatUsers  : true;
  FixBuildKill  : true;
  FixCommitKill : true;
  FixReplay     : true;
  FixFenceBeat  : true;

type
  LineT  : 0..LineCount-1;
  EntryT : 0..EntryCount-1;
  BlockT : 0..BlockCount-1;
  BufT   : 0..BufCount-1;
  VerT   : 0..1;
  DataT  : 0..LineCount;
  BeatT  : 0..1;

  EntryState : enum { EntryFree, EntryReq, EntrySent, EntryHalf };
  BlockState : enum { BlockIdle, BlockStart, BlockF1, BlockF2, BlockWait, BlockHave };

  UserSet : array [BlockT] of boolean;

  MissEntry : record
    state    : EntryState;
    line     : LineT;
    closed   : boolean;
    deferred : boolean;
    l2ver    : VerT;
    early    : boolean;
    users    : UserSet;
  end;

  Block : record
    state  : BlockState;
    line   : LineT;
    window : BeatT;
    minver : VerT;
    rdLine : DataT;
    rdVer  : VerT;
    rdUop  : boolean;
    uopVer : VerT;
    entry  : EntryT;
  end;

  BufEntry : record
    line     : LineT;
    ver      : VerT;
    deferred : boolean;
    written  : boolean;
    early    : boolean;
    users    : UserSet;
  end;

  BuildEntry : record
    valid : boolean;
    line  : DataT;
    ver   : VerT;
  end;

  State : record
    -- L2 and ghosts
    memVer     : array [LineT] of VerT;
    accVer     : array [LineT] of VerT;

    -- I-cache way: tag and valid flops, data macro
    cValid     : boolean;
    cLine      : LineT;
    dataLine   : DataT;
    dataVer    : VerT;
    dataEarly  : boolean;

    ent        : array [EntryT] of MissEntry;
    blk        : array [BlockT] of Block;
    head       : BlockT;
    count      : 0..BlockCount;
    fb         : array [BufT] of BufEntry;
    fbCount    : 0..BufCount;

    uValid     : boolean;
    uLine      : DataT;
    uVer       : VerT;
    bb         : array [BlockT] of BuildEntry;

    -- decode stage on the way to the build buffer
    dValid     : boolean;
    dSlot      : BlockT;
    dLine      : DataT;
    dVer       : VerT;

    deferred   : boolean;
    redirFirst : boolean;
  end;

var
  s : State;

-- =============================================================================
-- Helpers
-- =============================================================================

function slot(p : 0..BlockCount) : BlockT;
begin
  return (s.head + p) % BlockCount;
end;

function noUsers(u : UserSet) : boolean;
begin
  return forall b : BlockT do !u[b] end;
end;

function bufFind(l : LineT; var i : BufT) : boolean;
begin
  for j : BufT do
    if j < s.fbCount & s.fb[j].line = l then
      i := j;
      return true;
    end;
  end;
  return false;
end;

function openEntry(l : LineT; var e : EntryT) : boolean;
begin
  for i : EntryT do
    if s.ent[i].state != EntryFree & !s.ent[i].closed & s.ent[i].line = l then
      e := i;
      return true;
    end;
  end;
  return false;
end;

function freeEntry(var e : EntryT) : boolean;
begin
  for i : EntryT do
    if s.ent[i].state = EntryFree then
      e := i;
      return true;
    end;
  end;
  return false;
end;

function stageBlock(st : BlockState; var b : BlockT) : boolean;
begin
  for p : 0..BlockCount-1 do
    if p < s.count & s.blk[slot(p)].state = st then
      b := slot(p);
      return true;
    end;
  end;
  return false;
end;

procedure bufDrop(var n : State; i : BufT);
begin
  for j : BufT do
    if j >= i & j + 1 < n.fbCount then
      n.fb[j] := n.fb[j + 1];
    end;
  end;
  undefine n.fb[n.fbCount - 1];
  n.fbCount := n.fbCount - 1;
end;

procedure bufPush(var n : State; l : LineT; v : VerT; d : boolean; early : boolean; u : UserSet);
begin
  if n.fbCount = BufCount then
    bufDrop(n, 0);
  end;
  n.fb[n.fbCount].line := l;
  n.fb[n.fbCount].ver := v;
  n.fb[n.fbCount].deferred := d;
  n.fb[n.fbCount].written := false;
  n.fb[n.fbCount].early := early;
  n.fb[n.fbCount].users := u;
  if !d then
    for b : BlockT do n.fb[n.fbCount].users[b] := false; end;
  end;
  n.fbCount := n.fbCount + 1;
end;

procedure killWay(var n : State);
begin
  n.uValid := false;
  undefine n.uLine;
  undefine n.uVer;
  for b : BlockT do
    n.bb[b].valid := false;
    undefine n.bb[b].line;
    undefine n.bb[b].ver;
  end;
end;

procedure serve(var n : State; b : BlockT; l : DataT; v : VerT);
begin
  assert l = s.blk[b].line "wrong line served";
  assert v >= s.blk[b].minver "stale data served";
  n.blk[b].state := BlockHave;
  undefine n.blk[b].window;
  undefine n.blk[b].minver;
  undefine n.blk[b].rdLine;
  undefine n.blk[b].rdVer;
  undefine n.blk[b].rdUop;
  undefine n.blk[b].uopVer;
  undefine n.blk[b].entry;
end;

procedure toStart(var n : State; b : BlockT);
begin
  n.blk[b].state := BlockStart;
  undefine n.blk[b].minver;
  undefine n.blk[b].rdLine;
  undefine n.blk[b].rdVer;
  undefine n.blk[b].rdUop;
  undefine n.blk[b].uopVer;
end;

-- =============================================================================
-- Reset
-- =============================================================================

ruleset d : boolean do
startstate "reset"
  undefine s;
  for l : LineT do
    s.memVer[l] := 0;
    s.accVer[l] := 0;
  end;
  s.cValid := false;
  s.dataLine := LineCount;
  s.dataVer := 0;
  s.dataEarly := false;
  for e : EntryT do s.ent[e].state := EntryFree; end;
  for b : BlockT do
    s.blk[b].state := BlockIdle;
    s.bb[b].valid := false;
  end;
  s.head := 0;
  s.count := 0;
  s.fbCount := 0;
  s.uValid := false;
  s.dValid := false;
  s.deferred := d;
  s.redirFirst := false;
end;
end;

-- =============================================================================
-- One clock cycle
-- =============================================================================

-- ev: 0 none, 1..2 predict a block of that line, 3 commit, 4 squash
--     youngest, 5 fence.i
ruleset sn : 0..LineCount; rs : 0..EntryCount; ev : 0..5 do
rule "cycle"
  (sn > 0 -> forall l : LineT do s.memVer[l] = 0 end)
  & (rs > 0 -> (s.ent[rs - 1].state = EntrySent | s.ent[rs - 1].state = EntryHalf))
  & ((ev >= 1 & ev <= 2) -> s.count < BlockCount)
  & (ev = 3 -> (s.count > 0 & s.blk[s.head].state = BlockHave
                & !(s.dValid & s.dSlot = s.head)))
  & (ev = 4 -> s.count > 0)
==>
var n : State;
    sq : UserSet;
    anySquash : boolean;
    snoop : boolean; sl : LineT;
    beat : boolean; be : EntryT; bn : BeatT; bv : VerT;
    wayKill : boolean;
    f1, f2, b : BlockT;
    hasF1, hasF2, f2Stays, f1Reads : boolean;
    l : LineT;
    e : EntryT; i : BufT;
    fill : boolean; fi : BufT; fl : LineT;
    users : UserSet;
    closedNow, taken : boolean;
    drop : array [BufT] of boolean;
    kept : array [BufT] of BufEntry;
    kc : 0..BufCount;
    build : boolean;
begin
  n := s;
  build := false;
  undefine sl; undefine be; undefine bn; undefine bv;

  -- ---------------------------------------------------------------------------
  -- Inputs
  -- ---------------------------------------------------------------------------

  snoop := sn > 0;
  if snoop then sl := sn - 1; end;
  beat := rs > 0;
  if beat then
    be := rs - 1;
    bv := s.ent[be].l2ver;
    if s.ent[be].state = EntrySent then bn := 0; else bn := 1; end;
  end;

  -- blocks squashed at this edge
  for p : BlockT do sq[p] := false; end;
  anySquash := false;
  if ev = 4 then
    sq[slot(s.count - 1)] := true;
    anySquash := true;
  elsif ev = 5 then
    for p : 0..BlockCount-1 do
      if p < s.count then sq[slot(p)] := true; end;
    end;
    anySquash := true;
  end;

  wayKill := (snoop & s.cValid & s.cLine = sl) | ev = 5;

  -- ---------------------------------------------------------------------------
  -- F2: tag check against the flops, miss allocation
  -- ---------------------------------------------------------------------------

  hasF2 := stageBlock(BlockF2, f2);
  f2Stays := false;
  if hasF2 & !sq[f2] then
    l := s.blk[f2].line;
    if s.blk[f2].rdUop & s.cValid & s.cLine = l then
      serve(n, f2, l, s.blk[f2].uopVer);

    elsif s.cValid & s.cLine = l then
      serve(n, f2, s.blk[f2].rdLine, s.blk[f2].rdVer);
      build := true;

    elsif bufFind(l, i) then
      serve(n, f2, l, s.fb[i].ver);
      if s.fb[i].deferred & !s.fb[i].written then
        n.fb[i].users[f2] := true;
      end;

    elsif openEntry(l, e) then
      n.ent[e].users[f2] := true;
      taken := false;
      if s.ent[e].state = EntryHalf & s.blk[f2].window = 0 then
        serve(n, f2, l, s.ent[e].l2ver);
        taken := true;
      elsif FixForward & beat & be = e & bn = s.blk[f2].window then
        serve(n, f2, l, bv);
        taken := true;
      end;
      if !taken then
        n.blk[f2].state := BlockWait;
        n.blk[f2].entry := e;
        undefine n.blk[f2].rdLine;
        undefine n.blk[f2].rdVer;
        undefine n.blk[f2].rdUop;
        undefine n.blk[f2].uopVer;
      end;

    elsif freeEntry(e) then
      n.ent[e].state := EntryReq;
      n.ent[e].line := l;
      n.ent[e].closed := false;
      n.ent[e].deferred := s.deferred;
      undefine n.ent[e].l2ver;
      undefine n.ent[e].early;
      for p : BlockT do n.ent[e].users[p] := (p = f2); end;
      n.blk[f2].state := BlockWait;
      n.blk[f2].entry := e;
      undefine n.blk[f2].rdLine;
      undefine n.blk[f2].rdVer;
      undefine n.blk[f2].rdUop;
      undefine n.blk[f2].uopVer;

    elsif FixReplay then
      -- no free entry: refetch from F0, which also restarts the block in F1
      toStart(n, f2);
      if stageBlock(BlockF1, f1) then
        toStart(n, f1);
      end;

    else
      f2Stays := true;
    end;
  end;

  -- ---------------------------------------------------------------------------
  -- Data port: first read after a redirect, then fills, then fetch
  -- ---------------------------------------------------------------------------

  hasF1 := stageBlock(BlockF1, f1);
  if hasF1 then
    hasF1 := n.blk[f1].state = BlockF1 & !sq[f1];
  end;

  fill := false;
  for j : BufT do
    if !fill & j < s.fbCount & (!s.fb[j].deferred | s.fb[j].written) then
      fill := true;
      fi := j;
    end;
  end;

  f1Reads := false;
  if hasF1 & !f2Stays & (s.redirFirst | !fill) then
    f1Reads := true;
    fill := false;
  end;

  if f1Reads then
    l := s.blk[f1].line;
    n.blk[f1].state := BlockF2;
    n.blk[f1].rdLine := s.dataLine;
    n.blk[f1].rdVer := s.dataVer;
    n.blk[f1].rdUop := s.uValid & s.uLine = l;
    if n.blk[f1].rdUop then
      n.blk[f1].uopVer := s.uVer;
    else
      undefine n.blk[f1].uopVer;
    end;
    n.redirFirst := false;
  end;

  if fill then
    fl := s.fb[fi].line;
    assert s.fb[fi].ver >= s.accVer[fl] | (snoop & sl = fl) "stale line written";
    if s.cValid then
      wayKill := true;
    end;
    n.cValid := !(FixSnoopFill & snoop & sl = fl);
    n.cLine := fl;
    n.dataLine := fl;
    n.dataVer := s.fb[fi].ver;
    n.dataEarly := s.fb[fi].early;
    if !n.cValid then undefine n.cLine; end;
  end;

  -- ---------------------------------------------------------------------------
  -- Snoop: tag flops, fill buffer, miss entries
  -- ---------------------------------------------------------------------------

  if snoop then
    n.memVer[sl] := 1;
    n.accVer[sl] := 1;
    if s.cValid & s.cLine = sl & !fill then
      n.cValid := false;
      undefine n.cLine;
    end;
    for e2 : EntryT do
      if s.ent[e2].state != EntryFree & s.ent[e2].line = sl then
        n.ent[e2].closed := true;
      end;
    end;
  end;

  -- ---------------------------------------------------------------------------
  -- fence.i: valid flops, fill buffer, entries
  -- ---------------------------------------------------------------------------

  if ev = 5 then
    n.cValid := false;
    undefine n.cLine;
    for e2 : EntryT do
      if s.ent[e2].state != EntryFree then
        n.ent[e2].closed := true;
        if s.ent[e2].state != EntryReq then
          n.ent[e2].early := true;
        end;
      end;
    end;
  end;

  -- ---------------------------------------------------------------------------
  -- Fill buffer: removals seen at this edge
  -- ---------------------------------------------------------------------------

  for k : BufT do
    drop[k] := false;
    if k < s.fbCount then
      if fill & k = fi then
        drop[k] := true;
      elsif snoop & s.fb[k].line = sl then
        drop[k] := true;
      elsif ev = 5 then
        drop[k] := true;
      elsif n.fb[k].deferred & !n.fb[k].written then
        for p : BlockT do
          if sq[p] then n.fb[k].users[p] := false; end;
        end;
        if ev = 3 & n.fb[k].users[s.head] then
          n.fb[k].written := true;
          for p : BlockT do n.fb[k].users[p] := false; end;
        elsif noUsers(n.fb[k].users) then
          drop[k] := true;
        end;
      end;
    end;
  end;
  kc := 0;
  undefine kept;
  for k : BufT do
    if k < s.fbCount & !drop[k] then
      kept[kc] := n.fb[k];
      kc := kc + 1;
    end;
  end;
  n.fb := kept;
  n.fbCount := kc;

  -- ---------------------------------------------------------------------------
  -- L2 request and response
  -- ---------------------------------------------------------------------------

  -- the L2 takes one request a cycle
  if true then
    taken := false;
    for e2 : EntryT do
      if !taken & s.ent[e2].state = EntryReq then
        taken := true;
        n.ent[e2].state := EntrySent;
        n.ent[e2].l2ver := s.memVer[s.ent[e2].line];
        n.ent[e2].early := false;
      end;
    end;
  end;

  if beat then
    for p : BlockT do
      if s.blk[p].state = BlockWait & s.blk[p].entry = be & s.blk[p].window = bn
         & !sq[p] then
        serve(n, p, s.ent[be].line, bv);
      end;
    end;

    if bn = 0 then
      n.ent[be].state := EntryHalf;
    else
      -- last beat: buffer the line, as seen after this edge
      closedNow := s.ent[be].closed;
      if FixSnoopFill & snoop & sl = s.ent[be].line then closedNow := true; end;
      if FixFenceBeat & ev = 5 then closedNow := true; end;
      if FixBeatUsers then
        users := n.ent[be].users;
        for p : BlockT do
          if sq[p] | (ev = 3 & p = s.head) then users[p] := false; end;
        end;
      else
        users := s.ent[be].users;
      end;
      if closedNow then
        -- data went to the waiting fetches only
      elsif s.ent[be].deferred then
        if !noUsers(users) then
          bufPush(n, s.ent[be].line, bv, true, n.ent[be].early, users);
        end;
      else
        bufPush(n, s.ent[be].line, bv, false, n.ent[be].early, users);
      end;
      undefine n.ent[be];
      n.ent[be].state := EntryFree;
    end;
  end;

  -- ---------------------------------------------------------------------------
  -- Users of pending entries
  -- ---------------------------------------------------------------------------

  for e2 : EntryT do
    if n.ent[e2].state != EntryFree then
      for p : BlockT do
        if sq[p] | (ev = 3 & p = s.head) then n.ent[e2].users[p] := false; end;
      end;
    end;
  end;

  -- ---------------------------------------------------------------------------
  -- Build buffer and micro-op cache
  -- ---------------------------------------------------------------------------

  -- an invalidation or eviction of the way clears what was built from it
  if wayKill then
    killWay(n);
  end;

  if s.dValid & !sq[s.dSlot] & !(FixBuildKill & wayKill) then
    n.bb[s.dSlot].valid := true;
    n.bb[s.dSlot].line := s.dLine;
    n.bb[s.dSlot].ver := s.dVer;
  end;

  if build & !sq[f2] & !(FixBuildKill & wayKill) then
    n.dValid := true;
    n.dSlot := f2;
    n.dLine := s.blk[f2].rdLine;
    n.dVer := s.blk[f2].rdVer;
  else
    n.dValid := false;
    undefine n.dSlot;
    undefine n.dLine;
    undefine n.dVer;
  end;

  if ev = 3 then
    b := s.head;
    if s.bb[b].valid & !(FixCommitKill & wayKill) then
      n.uValid := true;
      n.uLine := s.bb[b].line;
      n.uVer := s.bb[b].ver;
    end;
  end;

  -- ---------------------------------------------------------------------------
  -- FTQ: commit, squash, predict, F0 issue
  -- ---------------------------------------------------------------------------

  if ev = 3 then
    b := s.head;
    undefine n.blk[b];
    n.blk[b].state := BlockIdle;
    n.bb[b].valid := false;
    undefine n.bb[b].line;
    undefine n.bb[b].ver;
    n.head := (s.head + 1) % BlockCount;
    n.count := s.count - 1;
  end;

  if anySquash then
    for p : BlockT do
      if sq[p] then
        undefine n.blk[p];
        n.blk[p].state := BlockIdle;
        n.bb[p].valid := false;
        undefine n.bb[p].line;
        undefine n.bb[p].ver;
        n.count := n.count - 1;
      end;
    end;
    n.redirFirst := true;
  end;

  -- the window is tied to the line, which keeps both beats in play
  if ev >= 1 & ev <= 2 then
    b := (n.head + n.count) % BlockCount;
    n.blk[b].state := BlockStart;
    n.blk[b].line := ev - 1;
    n.blk[b].window := ev - 1;
    n.count := n.count + 1;
  end;

  -- F0: the oldest waiting block enters F1 once F1 is free
  if !(exists p : BlockT do n.blk[p].state = BlockF1 end) then
    taken := false;
    for p : 0..BlockCount-1 do
      if !taken & p < n.count & n.blk[(n.head + p) % BlockCount].state = BlockStart then
        taken := true;
        b := (n.head + p) % BlockCount;
        n.blk[b].state := BlockF1;
        n.blk[b].minver := n.accVer[n.blk[b].line];
      end;
    end;
  end;

  s := n;
end;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "no stale line in the cache"
  s.cValid -> (s.dataLine = s.cLine & s.dataVer >= s.accVer[s.cLine] & !s.dataEarly);

invariant "no stale line in the fill buffer"
  forall i : BufT do
    i < s.fbCount -> (s.fb[i].ver >= s.accVer[s.fb[i].line] & !s.fb[i].early)
  end;

invariant "micro-op line has its cache line"
  s.uValid -> (s.cValid & s.cLine = s.uLine & s.dataVer = s.uVer);

invariant "build entry has its cache line"
  forall b : BlockT do
    s.bb[b].valid -> (s.cValid & s.cLine = s.bb[b].line & s.dataVer = s.bb[b].ver)
  end;

invariant "squashed path leaves no deferred line"
  forall i : BufT do
    (i < s.fbCount & s.fb[i].deferred & !s.fb[i].written) ->
      (!noUsers(s.fb[i].users)
       & forall b : BlockT do
           s.fb[i].users[b] -> (s.blk[b].state != BlockIdle & s.blk[b].line = s.fb[i].line)
         end)
  end;

invariant "waiting fetch has a beat to come"
  forall b : BlockT do
    s.blk[b].state = BlockWait ->
      (s.ent[s.blk[b].entry].state != EntryFree
       & s.ent[s.blk[b].entry].line = s.blk[b].line
       & (s.ent[s.blk[b].entry].state = EntryHalf -> s.blk[b].window = 1))
  end;

liveness "every miss completes"
  forall e : EntryT do s.ent[e].state = EntryFree end;
