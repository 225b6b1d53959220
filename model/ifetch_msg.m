-- =============================================================================
-- ifetch_msg.m: fetch, L2 and snoop message model
-- =============================================================================

const
  LineCount    : 2;
  EntryCount   : 2;
  BlockCount   : 2;
  BufCount     : 2;
  MaxVer       : 1;
  WriteBudget  : 1;

  -- event classes, split over two runs to keep each under five minutes
  AllowErrors  : true;
  AllowToggle  : false;

  -- protocol fixes, each false reproduces one counterexample
  FixKeepBeat      : true;
  FixJoinedError   : true;
  FixModeAtAlloc   : true;

type
  LineT  : 0..LineCount-1;
  EntryT : scalarset(EntryCount);
  BlockT : 0..BlockCount-1;
  BufT   : 0..BufCount-1;
  VerT   : 0..MaxVer;
  BeatT  : 0..1;

  EntryState : enum { EntryFree, EntryReq, EntrySent, EntryHalf };
  BlockState : enum { BlockIdle, BlockStart, BlockWait, BlockHave };

  UserSet : array [BlockT] of boolean;

  MissEntry : record
    state    : EntryState;
    line     : LineT;
    prefetch : boolean;
    demand   : boolean;
    closed   : boolean;
    errored  : boolean;
    deferred : boolean;
    l2ver    : VerT;
    users    : UserSet;
    wrong    : boolean;
  end;

  Block : record
    state  : BlockState;
    line   : LineT;
    window : BeatT;
    entry  : EntryT;
    minver : VerT;
    fault  : boolean;
    pfNext : boolean;
  end;

  BufEntry : record
    line     : LineT;
    ver      : VerT;
    deferred : boolean;
    users    : UserSet;
    wrong    : boolean;
  end;

  BuildEntry : record
    valid : boolean;
    line  : LineT;
    ver   : VerT;
  end;

var
  -- L2 side
  memVer    : array [LineT] of VerT;
  snoopPend : array [LineT] of boolean;
  accVer    : array [LineT] of VerT;
  writes    : 0..WriteBudget;

  -- miss entries, one per L2 id
  ent : array [EntryT] of MissEntry;

  -- FTQ blocks
  -- FTQ blocks, oldest first
  blk      : array [BlockT] of Block;
  ftqCount : 0..BlockCount;

  -- I-cache, one set of one way
  cValid : boolean;
  cLine  : LineT;
  cVer   : VerT;

  -- fill buffer, oldest first
  fb      : array [BufT] of BufEntry;
  fbCount : 0..BufCount;

  -- micro-op cache and build buffer
  uValid : boolean;
  uLine  : LineT;
  uVer   : VerT;
  bb     : array [BlockT] of BuildEntry;

  deferred : boolean;

-- =============================================================================
-- Helpers
-- =============================================================================

function uses(b : BlockT; l : LineT) : boolean;
begin
  return blk[b].state != BlockIdle
         & (blk[b].line = l | (blk[b].pfNext & (blk[b].line + 1) % LineCount = l));
end;

function noUsers(u : UserSet) : boolean;
begin
  return forall b : BlockT do !u[b] end;
end;

function openEntry(l : LineT; var e : EntryT) : boolean;
begin
  for i : EntryT do
    if ent[i].state != EntryFree & !ent[i].closed & ent[i].line = l then
      e := i;
      return true;
    end;
  end;
  return false;
end;

function freeEntry(var e : EntryT) : boolean;
begin
  for i : EntryT do
    if ent[i].state = EntryFree then
      e := i;
      return true;
    end;
  end;
  return false;
end;

function inBuffer(l : LineT; var i : BufT) : boolean;
begin
  for j : BufT do
    if j < fbCount & fb[j].line = l then
      i := j;
      return true;
    end;
  end;
  return false;
end;

function cacheHas(l : LineT) : boolean;
begin
  return cValid & cLine = l;
end;

-- =============================================================================
-- State changes
-- =============================================================================

-- inclusion: every micro-op line and build entry comes from the one way
procedure dropWay();
begin
  uValid := false;
  undefine uLine;
  undefine uVer;
  for b : BlockT do
    bb[b].valid := false;
    undefine bb[b].line;
    undefine bb[b].ver;
  end;
end;

procedure invalidateCache();
begin
  if cValid then
    dropWay();
  end;
  cValid := false;
  undefine cLine;
  undefine cVer;
end;

procedure install(l : LineT; v : VerT; wrong : boolean);
begin
  assert v >= accVer[l] "stale line installed";
  assert !wrong "squashed deferred line installed";
  invalidateCache();
  cValid := true;
  cLine := l;
  cVer := v;
end;

procedure bufRemove(i : BufT);
begin
  for j : BufT do
    if j >= i & j + 1 < fbCount then
      fb[j] := fb[j + 1];
    end;
  end;
  undefine fb[fbCount - 1];
  fbCount := fbCount - 1;
end;

procedure bufInsert(l : LineT; v : VerT; d : boolean; u : UserSet; wrong : boolean);
var i : BufT;
begin
  assert !inBuffer(l, i) "line buffered twice";
  if fbCount = BufCount then
    bufRemove(0);
  end;
  fb[fbCount].line := l;
  fb[fbCount].ver := v;
  fb[fbCount].deferred := d;
  fb[fbCount].users := u;
  fb[fbCount].wrong := wrong;
  if !d then
    for b : BlockT do fb[fbCount].users[b] := false; end;
  end;
  fbCount := fbCount + 1;
end;

procedure bufClear();
begin
  for j : BufT do undefine fb[j]; end;
  fbCount := 0;
end;

procedure freeEntryState(e : EntryT);
begin
  undefine ent[e];
  ent[e].state := EntryFree;
end;

procedure capture(b : BlockT; v : VerT; f : boolean);
begin
  if !f then
    assert v >= blk[b].minver "stale data served";
    assert v <= memVer[blk[b].line] "data from nowhere";
  end;
  blk[b].state := BlockHave;
  blk[b].fault := f;
  undefine blk[b].entry;
  undefine blk[b].minver;
  undefine blk[b].window;
end;

-- remove a block from every user set, freeing deferred lines left unused
procedure dropUser(b : BlockT; squash : boolean);
var i : 0..BufCount;
begin
  for e : EntryT do
    if ent[e].state != EntryFree then
      ent[e].users[b] := false;
      if squash & ent[e].deferred & noUsers(ent[e].users) then
        ent[e].wrong := true;
      end;
    end;
  end;
  if squash then
    i := 0;
    while i < fbCount do
      if fb[i].deferred & fb[i].users[b] then
        fb[i].users[b] := false;
        if noUsers(fb[i].users) then
          bufRemove(i);
        else
          i := i + 1;
        end;
      else
        i := i + 1;
      end;
    end;
  end;
end;

procedure retire(b : BlockT);
begin
  undefine blk[b];
  blk[b].state := BlockIdle;
  bb[b].valid := false;
  undefine bb[b].line;
  undefine bb[b].ver;
end;

-- drop the committed head and renumber the younger blocks
procedure shiftQueue();
begin
  for b : BlockT do
    if b + 1 < BlockCount then
      blk[b] := blk[b + 1];
      bb[b] := bb[b + 1];
    end;
  end;
  undefine blk[BlockCount - 1];
  blk[BlockCount - 1].state := BlockIdle;
  bb[BlockCount - 1].valid := false;
  undefine bb[BlockCount - 1].line;
  undefine bb[BlockCount - 1].ver;
  for e : EntryT do
    if ent[e].state != EntryFree then
      for b : BlockT do
        if b + 1 < BlockCount then
          ent[e].users[b] := ent[e].users[b + 1];
        end;
      end;
      ent[e].users[BlockCount - 1] := false;
    end;
  end;
  for i : BufT do
    if i < fbCount & fb[i].deferred then
      for b : BlockT do
        if b + 1 < BlockCount then
          fb[i].users[b] := fb[i].users[b + 1];
        end;
      end;
      fb[i].users[BlockCount - 1] := false;
    end;
  end;
  ftqCount := ftqCount - 1;
end;

-- squash the youngest n blocks
procedure squash(n : 0..BlockCount);
var b : BlockT;
begin
  for k : 0..BlockCount do
    if k < n then
      b := ftqCount - 1;
      dropUser(b, true);
      retire(b);
      ftqCount := ftqCount - 1;
    end;
  end;
end;

procedure closeAll();
begin
  for e : EntryT do
    if ent[e].state != EntryFree then
      ent[e].closed := true;
    end;
  end;
end;

-- waiters on entry e take beat n
procedure deliverBeat(e : EntryT; n : BeatT; err : boolean);
begin
  for b : BlockT do
    if blk[b].state = BlockWait & blk[b].entry = e & blk[b].window = n then
      if err & ent[e].prefetch & !ent[e].demand then
        -- errored prefetch is dropped
      elsif err & ent[e].prefetch & !FixJoinedError then
        -- literal reading: a prefetch entry drops its error
      else
        assert blk[b].line = ent[e].line "wrong line served";
        capture(b, ent[e].l2ver, err);
      end;
    end;
  end;
end;

-- =============================================================================
-- Start
-- =============================================================================

ruleset d : boolean do
startstate "reset"
  for l : LineT do
    memVer[l] := 0;
    snoopPend[l] := false;
    accVer[l] := 0;
  end;
  writes := 0;
  for e : EntryT do freeEntryState(e); end;
  for b : BlockT do
    undefine blk[b];
    blk[b].state := BlockIdle;
    bb[b].valid := false;
  end;
  ftqCount := 0;
  cValid := false;
  fbCount := 0;
  uValid := false;
  deferred := d;
end;
end;

-- =============================================================================
-- Prediction, lookup and delivery
-- =============================================================================

ruleset l : LineT; w : BeatT do
rule "predict block"
  ftqCount < BlockCount
==>
var b : BlockT;
begin
  b := ftqCount;
  blk[b].state := BlockStart;
  blk[b].line := l;
  blk[b].window := w;
  blk[b].pfNext := false;
  ftqCount := ftqCount + 1;
end;
end;

ruleset p : 0..BlockCount-1 do
rule "lookup"
  p < ftqCount & blk[p].state = BlockStart
  & forall q : 0..BlockCount-1 do q < p -> blk[q].state != BlockStart end
==>
var b : BlockT; l : LineT; e : EntryT; f : EntryT; i : BufT; n : LineT;
    go : boolean;
begin
  b := p;
  l := blk[b].line;
  blk[b].minver := accVer[l];

  if uValid & uLine = l & cacheHas(l) then
    capture(b, uVer, false);

  elsif cacheHas(l) then
    capture(b, cVer, false);
    bb[b].valid := true;
    bb[b].line := l;
    bb[b].ver := cVer;

  elsif inBuffer(l, i) then
    capture(b, fb[i].ver, false);
    if fb[i].deferred then
      fb[i].users[b] := true;
    end;

  elsif openEntry(l, e) then
    ent[e].users[b] := true;
    ent[e].demand := true;
    ent[e].wrong := false;
    if ent[e].state = EntryHalf & blk[b].window = 0 & FixKeepBeat then
      capture(b, ent[e].l2ver, ent[e].errored);
    else
      blk[b].state := BlockWait;
      blk[b].entry := e;
    end;

  elsif freeEntry(e) then
    ent[e].state := EntryReq;
    ent[e].line := l;
    ent[e].prefetch := false;
    ent[e].demand := true;
    ent[e].closed := false;
    ent[e].errored := false;
    ent[e].deferred := deferred;
    ent[e].wrong := false;
    for k : BlockT do ent[e].users[k] := (k = b); end;
    blk[b].state := BlockWait;
    blk[b].entry := e;

    -- next-line prefetch
    n := (l + 1) % LineCount;
    go := !cacheHas(n) & !inBuffer(n, i) & !openEntry(n, f);
    if go & freeEntry(f) then
      ent[f].state := EntryReq;
      ent[f].line := n;
      ent[f].prefetch := true;
      ent[f].demand := false;
      ent[f].closed := false;
      ent[f].errored := false;
      ent[f].deferred := deferred;
      ent[f].wrong := false;
      for k : BlockT do ent[f].users[k] := (k = b); end;
      blk[b].pfNext := true;
    end;
  end;
end;
end;

rule "commit"
  ftqCount > 0 & blk[0].state = BlockHave
==>
var b : BlockT; i : 0..BufCount; f : boolean;
begin
  b := 0;
  f := blk[b].fault;

  -- deferred lines used by the block, whatever the mode is now
  i := 0;
  while i < fbCount do
    if fb[i].deferred & fb[i].users[b] then
      assert uses(b, fb[i].line) "line installed for a block that never used it";
      install(fb[i].line, fb[i].ver, fb[i].wrong);
      bufRemove(i);
    else
      i := i + 1;
    end;
  end;
  dropUser(b, false);

  -- build entry
  if bb[b].valid then
    uValid := true;
    uLine := bb[b].line;
    uVer := bb[b].ver;
  end;

  retire(b);
  shiftQueue();

  -- a faulting block traps, which flushes every younger block
  if f then
    squash(ftqCount);
  end;
end;

ruleset n : 1..BlockCount do
rule "squash"
  n <= ftqCount
==>
begin
  squash(n);
end;
end;

-- =============================================================================
-- Flushes
-- =============================================================================

ruleset sfence : boolean do
rule "fence"
  true
==>
begin
  squash(ftqCount);
  invalidateCache();
  dropWay();
  bufClear();
  closeAll();
  if sfence then
  end;
end;
end;

rule "domain switch"
  true
==>
begin
  squash(ftqCount);
  bufClear();
end;

rule "deferred fill toggle"
  AllowToggle
==>
begin
  squash(ftqCount);
  deferred := !deferred;
end;

-- =============================================================================
-- L2 port
-- =============================================================================

ruleset e : EntryT do
rule "request accepted"
  ent[e].state = EntryReq
==>
begin
  ent[e].state := EntrySent;
  ent[e].l2ver := memVer[ent[e].line];
end;

ruleset err : boolean do
rule "response beat"
  (ent[e].state = EntrySent | ent[e].state = EntryHalf) & (err -> AllowErrors)
==>
var d : boolean;
begin
  ent[e].errored := ent[e].errored | err;

  if ent[e].state = EntrySent then
    deliverBeat(e, 0, err);
    ent[e].state := EntryHalf;
  else
    deliverBeat(e, 1, err);

    -- last beat: install or buffer
    if FixModeAtAlloc then
      d := ent[e].deferred;
    else
      d := deferred;
    end;
    if ent[e].errored | ent[e].closed then
      -- never installed or buffered
    elsif d then
      if !noUsers(ent[e].users) then
        bufInsert(ent[e].line, ent[e].l2ver, true, ent[e].users, ent[e].wrong);
      end;
    else
      bufInsert(ent[e].line, ent[e].l2ver, false, ent[e].users, ent[e].wrong);
    end;
    freeEntryState(e);
  end;
end;
end;
end;

-- fill written into the cache when the port allows
ruleset i : BufT do
rule "fill write"
  i < fbCount & !fb[i].deferred
==>
begin
  install(fb[i].line, fb[i].ver, fb[i].wrong);
  bufRemove(i);
end;
end;

-- =============================================================================
-- Memory writes and snoops
-- =============================================================================

ruleset l : LineT do
rule "memory write"
  writes < WriteBudget & memVer[l] < MaxVer
==>
begin
  writes := writes + 1;
  memVer[l] := memVer[l] + 1;
  snoopPend[l] := true;
end;

rule "snoop accepted"
  snoopPend[l]
==>
var i : BufT;
begin
  snoopPend[l] := false;
  accVer[l] := memVer[l];
  if cacheHas(l) then
    invalidateCache();
  end;
  if inBuffer(l, i) then
    bufRemove(i);
  end;
  for e : EntryT do
    if ent[e].state != EntryFree & ent[e].line = l then
      ent[e].closed := true;
    end;
  end;
end;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "no stale line in the cache"
  cValid -> cVer >= accVer[cLine];

invariant "no stale line in the fill buffer"
  forall i : BufT do i < fbCount -> fb[i].ver >= accVer[fb[i].line] end;

invariant "micro-op line has its cache line"
  uValid -> (cValid & cLine = uLine & cVer = uVer);

invariant "build entry has its cache line"
  forall b : BlockT do bb[b].valid -> (cValid & cLine = bb[b].line & cVer = bb[b].ver) end;

invariant "squashed path leaves no deferred line"
  forall i : BufT do
    (i < fbCount & fb[i].deferred) ->
      (!noUsers(fb[i].users)
       & forall b : BlockT do
           fb[i].users[b] -> uses(b, fb[i].line)
         end)
  end;

invariant "pending users are live blocks"
  forall e : EntryT do
    ent[e].state != EntryFree ->
      forall b : BlockT do
        ent[e].users[b] -> uses(b, ent[e].line)
      end
  end;

invariant "one open entry a line"
  forall e : EntryT do forall f : EntryT do
    (e != f & ent[e].state != EntryFree & ent[f].state != EntryFree
     & !ent[e].closed & !ent[f].closed) -> ent[e].line != ent[f].line
  end end;

invariant "waiting fetch has a beat to come"
  forall b : BlockT do
    blk[b].state = BlockWait ->
      (ent[blk[b].entry].state != EntryFree
       & ent[blk[b].entry].line = blk[b].line
       & (ent[blk[b].entry].state = EntryHalf -> blk[b].window = 1))
  end;
