const
  -- each switch set to false restores a rule that the model showed to be unsafe
  LaunchCheckAtInsert : true;
  LaunchRefusedOnActiveEpoch : true;
  IngressTracksNodes : true;
  DropPendingOnLoss : true;
  RetireActiveOnLoss : true;
  StagingLockedInLaunch : true;

type
  -- epochs 0 and 1 come from the stream, and epoch 2, with the source bit
  -- alone, from the registers
  epoch_t : 0..2;
  launch_epoch_t : 2..2;
  frame_length_t : 1..2;
  frame_count_t : 0..1;
  node_t : 0..1;

  -- layout A has frame length 1 and both cores on, layout B frame length 2 and only core 0 on
  layout_t : enum { LayoutA, LayoutB };

  -- a CONFIG packet is its header, which carries the records, and its CRC word,
  -- and a DATA frame is one beat standing for its payload words and CRC word
  kind_t : enum {
    KindSync,
    KindConfigHeader,
    KindConfigCrc,
    KindDataHeader,
    KindFrame
  };

  verdict_t : enum { VerdictApply, VerdictActive, VerdictStale };

  layout_set_t : record
    valid : boolean;
    epoch : epoch_t;
    layout : layout_t;
    refused : boolean;
    retired : boolean;
  end;

  beat_t : record
    kind : kind_t;
    launched : boolean;
    epoch : epoch_t;
    layout : layout_t;
    frame_length : frame_length_t;
    frame_count : frame_count_t;
    ok : boolean;
    resync : boolean;
    verdict : verdict_t;
  end;

  slot_t : record
    full : boolean;
    beat : beat_t;
  end;

  source_state_t : enum { SourceIdle, SourceConfigCrc, SourceFrame };

  ingress_state_t : enum { IngressHeader, IngressConfigCrc, IngressFrame };

  insert_state_t : enum {
    InsertNone,
    InsertConfigHeader,
    InsertConfigCrc,
    InsertDataHeader
  };

  track_set_t : record
    valid : boolean;
    epoch : epoch_t;
    frame_length : frame_length_t;
  end;

  node_state_t : enum { NodeIdle, NodeConfig, NodeData };

  egress_state_t : enum { EgressIdle, EgressConfig, EgressData };

var
  -- observer: once cleared, no more bus resets, so that progress is checked without them
  resets_enabled : boolean;

  -- observer: the layout that the stream last sent for each of its epochs
  intent : array [0..1] of layout_t;

  source_state : source_state_t;

  ingress : record
    synced : boolean;
    state : ingress_state_t;
    epoch : epoch_t;
    frame_length : frame_length_t;
    insert : insert_state_t;
    active : track_set_t;
    pending : track_set_t;
  end;

  launch : record
    stage_epoch : launch_epoch_t;
    stage_layout : layout_t;
    content_ok : boolean;
    outstanding : boolean;
    with_data : boolean;
    staging_changed : boolean;
  end;

  link : array [node_t] of slot_t;

  node : array [node_t] of record
    state : node_state_t;
    config_epoch : epoch_t;
    config_launched : boolean;
    staged : layout_t;
    active : layout_set_t;
    pending : layout_set_t;
  end;

  egress : record
    state : egress_state_t;
    drop : boolean;
  end;

-- layout table

function LayoutLength(layout : layout_t) : frame_length_t;
begin
  if layout = LayoutA then
    return 1;
  endif;
  return 2;
end;

function LayoutOn(layout : layout_t; n : node_t) : boolean;
begin
  return layout = LayoutA | n = 0;
end;

function IsLaunchEpoch(epoch : epoch_t) : boolean;
begin
  return epoch >= 2;
end;

-- reset

procedure ClearSet(var s : layout_set_t);
begin
  s.valid := false;
  undefine s.epoch;
  undefine s.layout;
  undefine s.refused;
  undefine s.retired;
end;

procedure ClearTrack(var s : track_set_t);
begin
  s.valid := false;
  undefine s.epoch;
  undefine s.frame_length;
end;

procedure EndLaunch();
begin
  launch.outstanding := false;
  undefine launch.stage_epoch;
  undefine launch.stage_layout;
  undefine launch.content_ok;
  undefine launch.with_data;
  undefine launch.staging_changed;
end;

procedure ResetBusDomain();
begin
  ingress.synced := false;
  ingress.state := IngressHeader;
  undefine ingress.epoch;
  undefine ingress.frame_length;
  ingress.insert := InsertNone;
  ClearTrack(ingress.active);
  ClearTrack(ingress.pending);

  EndLaunch();

  for n : node_t do
    link[n].full := false;
    undefine link[n].beat;
    node[n].state := NodeIdle;
    undefine node[n].config_epoch;
    undefine node[n].config_launched;
    undefine node[n].staged;
    ClearSet(node[n].active);
    ClearSet(node[n].pending);
  endfor;

  egress.state := EgressIdle;
  undefine egress.drop;
end;

rule "bus reset"
  resets_enabled
==>
begin
  ResetBusDomain();
end;

rule "bus resets end"
  resets_enabled
==>
begin
  resets_enabled := false;
end;

-- ingress

procedure NewBeat(var b : beat_t; kind : kind_t; launched : boolean);
begin
  undefine b;
  b.kind := kind;
  b.launched := launched;
end;

procedure Push(b : beat_t);
begin
  assert !link[0].full "ingress pushed into a full link";
  link[0].full := true;
  link[0].beat := b;
end;

-- the ingress keeps the epoch rules of the nodes for the packets it has forwarded
procedure TrackLost(launched : boolean);
begin
  if DropPendingOnLoss & ingress.pending.valid then
    if IsLaunchEpoch(ingress.pending.epoch) = launched then
      ClearTrack(ingress.pending);
    endif;
  endif;
end;

procedure TrackConfig(epoch : epoch_t; frame_length : frame_length_t; accepted : boolean; launched : boolean);
begin
  if IngressTracksNodes then
    if !accepted | (ingress.active.valid & ingress.active.epoch = epoch) then
      TrackLost(launched);
    else
      ingress.pending.valid := true;
      ingress.pending.epoch := epoch;
      ingress.pending.frame_length := frame_length;
    endif;
  elsif accepted then
    -- simpler copy: an accepted CONFIG stays pending until a DATA header with its epoch
    ingress.pending.valid := true;
    ingress.pending.epoch := epoch;
    ingress.pending.frame_length := frame_length;
  endif;
end;

procedure TrackData(epoch : epoch_t; frame_length : frame_length_t);
begin
  if ingress.pending.valid & ingress.pending.epoch = epoch then
    if !IngressTracksNodes | ingress.pending.frame_length = frame_length then
      ingress.active.valid := true;
      ingress.active.epoch := epoch;
      ClearTrack(ingress.pending);
    endif;
  endif;
end;

procedure HeaderError();
begin
  ingress.synced := false;
  ingress.state := IngressHeader;
  undefine ingress.epoch;
  undefine ingress.frame_length;
end;

function SourceMayRun() : boolean;
begin
  return ingress.insert = InsertNone & !link[0].full;
end;

-- stream source

rule "source sends SYNC"
  source_state = SourceIdle & SourceMayRun()
==>
var b : beat_t;
begin
  NewBeat(b, KindSync, false);
  b.resync := !ingress.synced;
  if !ingress.synced & IngressTracksNodes then
    TrackLost(false);
  endif;
  ingress.synced := true;
  Push(b);
end;

ruleset e : epoch_t; l : layout_t; corrupt : boolean do
  rule "source sends CONFIG header"
    source_state = SourceIdle & SourceMayRun()
  ==>
  var b : beat_t;
  begin
    if !IsLaunchEpoch(e) then
      intent[e] := l;
    endif;

    if corrupt then
      -- the rest of the packet only meets an unsynchronized ingress
      if ingress.synced then
        HeaderError();
      endif;
    else
      source_state := SourceConfigCrc;
      if ingress.synced then
        NewBeat(b, KindConfigHeader, false);
        b.epoch := e;
        b.layout := l;
        Push(b);
        ingress.state := IngressConfigCrc;
        ingress.epoch := e;
        ingress.frame_length := LayoutLength(l);
      endif;
    endif;
  end;
endruleset;

ruleset good : boolean do
  rule "source sends CONFIG CRC"
    source_state = SourceConfigCrc & SourceMayRun()
  ==>
  var b : beat_t;
  var accepted : boolean;
  begin
    if ingress.synced then
      -- a stream CONFIG with the source bit set fails the content check
      accepted := good & !IsLaunchEpoch(ingress.epoch);
      NewBeat(b, KindConfigCrc, false);
      b.ok := accepted;
      Push(b);
      TrackConfig(ingress.epoch, ingress.frame_length, accepted, false);
      ingress.state := IngressHeader;
      undefine ingress.epoch;
      undefine ingress.frame_length;
    endif;
    source_state := SourceIdle;
  end;
endruleset;

ruleset e : epoch_t; length : frame_length_t; count : frame_count_t; corrupt : boolean do
  rule "source sends DATA header"
    source_state = SourceIdle & SourceMayRun()
  ==>
  var b : beat_t;
  begin
    if corrupt then
      if ingress.synced then
        HeaderError();
      endif;
    else
      if count = 1 then
        source_state := SourceFrame;
      endif;
      if ingress.synced then
        NewBeat(b, KindDataHeader, false);
        b.epoch := e;
        b.frame_length := length;
        b.frame_count := count;
        Push(b);
        TrackData(e, length);
        if count = 1 then
          ingress.state := IngressFrame;
        endif;
      endif;
    endif;
  end;
endruleset;

rule "source sends a frame"
  source_state = SourceFrame & SourceMayRun()
==>
var b : beat_t;
begin
  if ingress.synced then
    NewBeat(b, KindFrame, false);
    Push(b);
    ingress.state := IngressHeader;
  endif;
  source_state := SourceIdle;
end;

-- register launch

-- staging writes between launches are folded into the LAUNCH write, because
-- only the values that LAUNCH finds matter, and content that breaks a layout
-- rule is one choice
ruleset e : launch_epoch_t; l : layout_t; good : boolean; with_data : boolean do
  rule "software writes staging and LAUNCH"
    !launch.outstanding
  ==>
  begin
    if LaunchCheckAtInsert | !ingress.pending.valid then
      launch.outstanding := true;
      launch.stage_epoch := e;
      launch.stage_layout := l;
      launch.content_ok := good;
      launch.with_data := with_data;
      launch.staging_changed := false;
    endif;
  end;
endruleset;

ruleset l : layout_t do
  rule "software writes staging during a launch"
    launch.outstanding & launch.stage_layout != l
  ==>
  begin
    if !StagingLockedInLaunch then
      launch.stage_layout := l;
      launch.staging_changed := true;
    endif;
  end;
endruleset;

function LaunchRefused() : boolean;
begin
  if LaunchCheckAtInsert & ingress.pending.valid then
    return true;
  endif;
  return LaunchRefusedOnActiveEpoch & ingress.active.valid & ingress.active.epoch = launch.stage_epoch;
end;

rule "ingress takes the launch at a packet boundary"
  launch.outstanding & ingress.insert = InsertNone & ingress.state = IngressHeader
==>
begin
  if LaunchRefused() then
    EndLaunch();
  else
    ingress.insert := InsertConfigHeader;
  endif;
end;

rule "ingress inserts a launched beat"
  ingress.insert != InsertNone & !link[0].full
==>
var b : beat_t;
begin
  switch ingress.insert
  case InsertConfigHeader:
    if launch.staging_changed then
      error "launched CONFIG differs from the staging registers at LAUNCH";
    endif;
    NewBeat(b, KindConfigHeader, true);
    b.epoch := launch.stage_epoch;
    b.layout := launch.stage_layout;
    ingress.insert := InsertConfigCrc;

  case InsertConfigCrc:
    NewBeat(b, KindConfigCrc, true);
    b.ok := launch.content_ok;
    TrackConfig(launch.stage_epoch, LayoutLength(launch.stage_layout), b.ok, true);
    if launch.with_data then
      ingress.insert := InsertDataHeader;
    else
      ingress.insert := InsertNone;
    endif;

  case InsertDataHeader:
    NewBeat(b, KindDataHeader, true);
    b.epoch := launch.stage_epoch;
    b.frame_length := LayoutLength(launch.stage_layout);
    b.frame_count := 0;
    TrackData(launch.stage_epoch, LayoutLength(launch.stage_layout));
    ingress.insert := InsertNone;
  endswitch;

  Push(b);

  if ingress.insert = InsertNone then
    EndLaunch();
  endif;
end;

-- network nodes

function Verdict(n : node_t; b : beat_t) : verdict_t;
begin
  if node[n].pending.valid & b.epoch = node[n].pending.epoch then
    if b.frame_length = LayoutLength(node[n].pending.layout) then
      return VerdictApply;
    endif;
    return VerdictStale;
  endif;
  if node[n].active.valid & b.epoch = node[n].active.epoch then
    if !node[n].active.retired & b.frame_length = LayoutLength(node[n].active.layout) then
      return VerdictActive;
    endif;
  endif;
  return VerdictStale;
end;

function NeedsPermit(n : node_t) : boolean;
begin
  if !link[n].full | link[n].beat.kind != KindDataHeader then
    return false;
  endif;
  if Verdict(n, link[n].beat) != VerdictApply then
    return false;
  endif;
  if !LayoutOn(node[n].pending.layout, n) then
    return false;
  endif;
  if !node[n].active.valid then
    return true;
  endif;
  return node[n].active.refused | !LayoutOn(node[n].active.layout, n);
end;

-- A CONFIG that is not committed, and a SYNC that ends a search, leave the
-- source's intent unknown, so the sets of that source stop matching DATA.
procedure LayoutLost(n : node_t; launched : boolean);
begin
  if DropPendingOnLoss & node[n].pending.valid then
    if IsLaunchEpoch(node[n].pending.epoch) = launched then
      ClearSet(node[n].pending);
    endif;
  endif;
  if RetireActiveOnLoss & node[n].active.valid then
    if IsLaunchEpoch(node[n].active.epoch) = launched then
      node[n].active.retired := true;
    endif;
  endif;
end;

procedure NodeConfigCrc(n : node_t; b : beat_t);
begin
  if b.ok & !(node[n].active.valid & node[n].active.epoch = node[n].config_epoch) then
    if node[n].config_launched & node[n].pending.valid then
      if !IsLaunchEpoch(node[n].pending.epoch) then
        error "launched layout replaced the pending layout of the stream";
      endif;
    endif;
    node[n].pending.valid := true;
    node[n].pending.epoch := node[n].config_epoch;
    node[n].pending.layout := node[n].staged;
  else
    if node[n].config_launched & b.ok then
      error "launched CONFIG not committed after the ingress accepted the launch";
    endif;
    LayoutLost(n, node[n].config_launched);
  endif;
end;

procedure NodeDataHeader(n : node_t; var b : beat_t; refuse : boolean);
var verdict : verdict_t;
begin
  verdict := Verdict(n, b);

  if verdict = VerdictApply then
    node[n].active := node[n].pending;
    node[n].active.refused := refuse;
    node[n].active.retired := false;
    ClearSet(node[n].pending);
  endif;

  -- the source cannot run ahead of node 0, so intent still holds the packet's view
  if n = 0 & verdict != VerdictStale & !IsLaunchEpoch(b.epoch) then
    if isundefined(intent[b.epoch]) | node[n].active.layout != intent[b.epoch] then
      error "DATA packet processed under a layout its source did not send for its epoch";
    endif;
  endif;

  if n = 0 then
    b.verdict := verdict;
  elsif b.verdict != verdict then
    error "node verdicts differ";
  endif;

  if b.frame_count = 1 then
    node[n].state := NodeData;
  endif;
end;

procedure Egress(b : beat_t);
begin
  switch egress.state
  case EgressIdle:
    egress.drop := b.launched | (b.kind = KindDataHeader & b.verdict = VerdictStale);
    switch b.kind
    case KindSync:
      undefine egress.drop;
    case KindConfigHeader:
      egress.state := EgressConfig;
    case KindDataHeader:
      if b.frame_count = 1 then
        egress.state := EgressData;
      else
        undefine egress.drop;
      endif;
    else
      error "egress sees a beat outside a packet";
    endswitch;

  case EgressConfig:
    if b.kind != KindConfigCrc | b.launched != egress.drop then
      error "egress sees a foreign beat inside a CONFIG packet";
    endif;
    egress.state := EgressIdle;
    undefine egress.drop;

  case EgressData:
    if b.kind != KindFrame | b.launched then
      error "egress sees a foreign beat inside a DATA packet";
    endif;
    egress.state := EgressIdle;
    undefine egress.drop;
  endswitch;
end;

procedure NodeStep(n : node_t; refuse : boolean);
var b : beat_t;
begin
  b := link[n].beat;

  switch b.kind
  case KindSync:
    if node[n].state != NodeIdle then
      error "SYNC inside a packet at a node";
    endif;
    if b.resync then
      LayoutLost(n, false);
    endif;

  case KindConfigHeader:
    if node[n].state != NodeIdle then
      error "CONFIG header inside a packet at a node";
    endif;
    node[n].state := NodeConfig;
    node[n].config_epoch := b.epoch;
    node[n].config_launched := b.launched;
    node[n].staged := b.layout;

  case KindConfigCrc:
    if node[n].state != NodeConfig then
      error "CONFIG CRC outside a CONFIG packet at a node";
    endif;
    NodeConfigCrc(n, b);
    node[n].state := NodeIdle;
    undefine node[n].config_epoch;
    undefine node[n].config_launched;
    undefine node[n].staged;

  case KindDataHeader:
    if node[n].state != NodeIdle then
      error "DATA header inside a packet at a node";
    endif;
    NodeDataHeader(n, b, refuse);

  case KindFrame:
    if node[n].state != NodeData then
      error "frame outside a DATA packet at a node";
    endif;
    node[n].state := NodeIdle;
  endswitch;

  link[n].full := false;
  undefine link[n].beat;
  if n = 0 then
    link[1].full := true;
    link[1].beat := b;
  else
    Egress(b);
  endif;
end;

ruleset n : node_t do
  rule "node takes a beat"
    link[n].full & (n = 1 | !link[1].full) & !NeedsPermit(n)
  ==>
  begin
    NodeStep(n, false);
  end;

  ruleset refuse : boolean do
    rule "tile controller answers the held header"
      (n = 1 | !link[1].full) & NeedsPermit(n) & (n = 1 | !refuse)
    ==>
    begin
      NodeStep(n, refuse);
    end;
  endruleset;
endruleset;

startstate
begin
  resets_enabled := true;
  source_state := SourceIdle;
  for e : 0..1 do
    undefine intent[e];
  endfor;
  ResetBusDomain();
end;

-- properties

invariant "nodes agree on the layout sets"
  link[1].full |
  (node[0].active.valid = node[1].active.valid &
   node[0].pending.valid = node[1].pending.valid &
   (!node[0].active.valid |
    (node[0].active.epoch = node[1].active.epoch &
     node[0].active.layout = node[1].active.layout &
     node[0].active.retired = node[1].active.retired)) &
   (!node[0].pending.valid |
    (node[0].pending.epoch = node[1].pending.epoch &
     node[0].pending.layout = node[1].pending.layout)));

invariant "ingress tracks the pending set of the nodes"
  link[0].full | ingress.insert != InsertNone |
  (ingress.pending.valid = node[0].pending.valid &
   (!ingress.pending.valid | ingress.pending.epoch = node[0].pending.epoch));

liveness "every launch is answered"
  resets_enabled | !launch.outstanding;

liveness "the stream drains"
  resets_enabled | (!link[0].full & !link[1].full & egress.state = EgressIdle);

cover "launched layout applied"
  node[1].active.valid & IsLaunchEpoch(node[1].active.epoch);

cover "refused core"
  node[1].active.valid & node[1].active.refused;

cover "retired layout"
  node[1].active.valid & node[1].active.retired;
