const
  -- each switch set to false restores a rule that the model showed to be unsafe
  AckRefilledAfterReset : true;
  OccHeldWithoutPermit : true;
  PortClearedByTileReset : true;
  RefuseAfterReset : true;
  CaptureErrorWithoutPermit : true;
  NoTileResetAfterOwnReset : true;

type
  handshake_t : enum { Drain, Isolate, TileReset, Occ };

  far_state_t : enum { FarIdle, FarBusy, FarAcked };

  ctl_state_t : enum {
    CtlStart,
    CtlIdle,
    CtlDrain,
    CtlIsolate,
    CtlGranted,
    CtlQuiesce,
    CtlResetRise,
    CtlResetFall,
    CtlUnisolate,
    CtlUndrain
  };

  seq_state_t : enum { SeqIdle, SeqScan, SeqFall, SeqCapture, SeqError };

var
  -- observers: once cleared, no more resets or no more layouts naming the
  -- core, so that progress is checked without them
  resets_enabled : boolean;
  layouts_enabled : boolean;

  -- the tiles' own reset, asserted with the tile-control reset
  tile_in_reset : boolean;

  ctl : record
    state : ctl_state_t;
    refused : boolean;
    capture_taken : boolean;
    req : array [handshake_t] of boolean;
    ack : array [handshake_t] of boolean;
    expired : array [handshake_t] of boolean;
  end;

  -- seen is the request after the far side's synchronizer
  far : array [handshake_t] of record
    seen : boolean;
    state : far_state_t;
  end;

  seq : record
    state : seq_state_t;
    named : boolean;
    end_waiting : boolean;
    capture_req : boolean;
  end;

  scan_port : boolean;

  -- observer: the OCC request up now has not yet had its clock pulses
  occ_owed : boolean;

-- derived signals

function Permit() : boolean;
begin
  return ctl.state = CtlGranted;
end;

function ScanAllow() : boolean;
begin
  return Permit() & ctl.ack[Isolate];
end;

function RequestPort(h : handshake_t) : boolean;
begin
  if h = Occ then
    if OccHeldWithoutPermit then
      return ctl.req[Occ] & ctl.ack[Isolate];
    endif;
    return ctl.req[Occ] & ScanAllow();
  endif;
  return ctl.req[h];
end;

function Up(h : handshake_t) : boolean;
begin
  return ctl.req[h] & ctl.ack[h];
end;

function Down(h : handshake_t) : boolean;
begin
  return !ctl.req[h] & !ctl.ack[h];
end;

function AllDown() : boolean;
begin
  return Down(Drain) & Down(Isolate) & Down(TileReset) & Down(Occ);
end;

function Isolated() : boolean;
begin
  return far[Isolate].state = FarAcked;
end;

function SliceDrained() : boolean;
begin
  return seq.state = SeqIdle & !seq.capture_req;
end;

function TestRequest() : boolean;
begin
  return seq.named | !SliceDrained();
end;

function ScanActive() : boolean;
begin
  return seq.state = SeqScan;
end;

-- the port register of scan enable and shift follows the gate every cycle
procedure UpdateScanPort();
begin
  scan_port := ScanActive() & ScanAllow();
end;

-- what the controller wants of each request in each state
function Want(h : handshake_t) : boolean;
begin
  switch h
  case Drain:
    switch ctl.state
    case CtlDrain, CtlIsolate, CtlGranted:
      return true;
    case CtlQuiesce, CtlResetRise, CtlResetFall, CtlUnisolate:
      return ctl.req[Drain];
    else
      return false;
    endswitch;
  case Isolate:
    switch ctl.state
    case CtlIsolate, CtlGranted:
      return true;
    case CtlQuiesce, CtlResetRise, CtlResetFall:
      return ctl.req[Isolate];
    else
      return false;
    endswitch;
  case TileReset:
    return ctl.state = CtlResetRise;
  case Occ:
    -- a raised OCC request is held until its acknowledge whatever the state
    return ctl.req[Occ] & !ctl.ack[Occ];
  endswitch;
end;

-- resets

procedure ClearExpired(h : handshake_t);
begin
  undefine ctl.expired[h];
end;

rule "bus reset"
  resets_enabled
==>
begin
  seq.state := SeqIdle;
  seq.named := false;
  seq.end_waiting := false;
  seq.capture_req := false;
  scan_port := false;

  -- the controller sees the capture request low and forgets the capture
  ctl.capture_taken := false;
end;

rule "tile-control reset"
  resets_enabled
==>
begin
  tile_in_reset := true;
  for h : handshake_t do
    ctl.req[h] := false;
    ctl.ack[h] := AckRefilledAfterReset;
    ClearExpired(h);

    -- A far side sees the cut at once and abandons a request it has not yet
    -- acknowledged. An acknowledge already high stays high until it is released.
    far[h].seen := false;
    if far[h].state = FarBusy then
      far[h].state := FarIdle;
    endif;
  endfor;
  ctl.state := CtlStart;
  ctl.refused := RefuseAfterReset;
  ctl.capture_taken := false;

  -- the clock controller belongs to the tile and is reset with it
  far[Occ].state := FarIdle;
  occ_owed := false;

  if PortClearedByTileReset then
    scan_port := false;
  endif;
end;

rule "resets end"
  resets_enabled
==>
begin
  resets_enabled := false;
end;

rule "tiles leave reset"
  tile_in_reset
==>
begin
  tile_in_reset := false;
end;

-- synchronizers: each side sees the other's level late but in order

ruleset h : handshake_t do
  rule "far side sees the request"
    far[h].seen != RequestPort(h)
  ==>
  begin
    far[h].seen := RequestPort(h);
  end;

  rule "controller sees the acknowledge"
    ctl.ack[h] != (far[h].state = FarAcked)
  ==>
  begin
    ctl.ack[h] := far[h].state = FarAcked;
    UpdateScanPort();
  end;
endruleset;

-- far sides: fabric drain, power-controller isolation and tile reset, OCC

ruleset h : handshake_t do
  rule "far side takes the request"
    far[h].state = FarIdle & far[h].seen
  ==>
  begin
    far[h].state := FarBusy;
    if h = TileReset & !tile_in_reset then
      if far[Occ].state != FarIdle then
        error "tile reset while the OCC still pulses the tile";
      endif;
      if !Isolated() then
        error "tile reset applied to a tile that is not isolated";
      endif;
    endif;
  end;

  rule "far side acknowledges"
    far[h].state = FarBusy
  ==>
  begin
    if !far[h].seen then
      error "request dropped before its acknowledge";
    endif;
    if h = Occ then
      -- the two capture pulses
      if !Isolated() & !tile_in_reset then
        error "OCC pulses a tile that is not isolated";
      endif;
      occ_owed := false;
    endif;
    far[h].state := FarAcked;
  end;

  rule "far side releases"
    far[h].state = FarAcked & !far[h].seen
  ==>
  begin
    far[h].state := FarIdle;
  end;
endruleset;

-- tile controller: requests follow the four-phase rules

ruleset h : handshake_t do
  rule "controller raises a request"
    h != Occ & Want(h) & !ctl.req[h] & !ctl.ack[h]
  ==>
  begin
    if far[h].state = FarAcked then
      error "request raised while its acknowledge is high";
    endif;
    ctl.req[h] := true;
    ClearExpired(h);
  end;

  rule "controller drops a request"
    !Want(h) & ctl.req[h] & ctl.ack[h] & !(h = Occ & ctl.capture_taken & seq.capture_req)
  ==>
  begin
    ctl.req[h] := false;
    ClearExpired(h);
  end;
endruleset;

-- The synchronized acknowledges read high from reset until the synchronizers
-- have refilled, and the controller decides only on refilled values.
rule "controller leaves start"
  ctl.state = CtlStart
==>
begin
  if AckRefilledAfterReset then
    for h : handshake_t do
      ctl.ack[h] := far[h].state = FarAcked;
    endfor;
  endif;
  if ctl.ack[Isolate] & !NoTileResetAfterOwnReset then
    ctl.state := CtlResetRise;
  else
    ctl.state := CtlUnisolate;
  endif;
end;

function NextState() : ctl_state_t;
begin
  switch ctl.state
  case CtlIdle:
    if TestRequest() & !ctl.refused & AllDown() then
      return CtlDrain;
    endif;
  case CtlDrain:
    if !TestRequest() then
      return CtlUndrain;
    elsif Up(Drain) then
      return CtlIsolate;
    endif;
  case CtlIsolate:
    if !TestRequest() then
      return CtlUnisolate;
    elsif Up(Isolate) then
      return CtlGranted;
    endif;
  case CtlGranted:
    if !TestRequest() then
      return CtlQuiesce;
    endif;
  case CtlQuiesce:
    if !ScanActive() & !scan_port & Down(Occ) then
      return CtlResetRise;
    endif;
  case CtlResetRise:
    if Up(TileReset) then
      return CtlResetFall;
    endif;
  case CtlResetFall:
    if Down(TileReset) then
      return CtlUnisolate;
    endif;
  case CtlUnisolate:
    if Down(Isolate) then
      return CtlUndrain;
    endif;
  case CtlUndrain:
    if Down(Drain) & Down(TileReset) & Down(Occ) then
      return CtlIdle;
    endif;
  endswitch;
  return ctl.state;
end;

rule "controller steps"
  ctl.state != CtlStart & (NextState() != ctl.state | (ctl.refused & !TestRequest()))
==>
var next : ctl_state_t;
begin
  next := NextState();
  if ctl.state = CtlIsolate & next = CtlGranted & !SliceDrained() then
    error "permit granted to a test already under way";
  endif;

  -- a refusal lasts until the test request has been low
  if !TestRequest() then
    ctl.refused := false;
  endif;

  ctl.state := next;
  UpdateScanPort();
end;

-- timeouts: the wait of a phase expires at a time the model does not count

rule "drain or isolation wait times out"
  (ctl.state = CtlDrain & ctl.req[Drain] & !ctl.ack[Drain] & isundefined(ctl.expired[Drain])) |
  (ctl.state = CtlIsolate & ctl.req[Isolate] & !ctl.ack[Isolate] & isundefined(ctl.expired[Isolate]))
==>
begin
  ctl.refused := true;
  if ctl.state = CtlDrain then
    ctl.expired[Drain] := true;
    ctl.state := CtlUndrain;
  else
    ctl.expired[Isolate] := true;
    ctl.state := CtlUnisolate;
  endif;
end;

-- capture handshake

rule "controller raises the OCC request"
  Permit() & ctl.ack[Isolate] & seq.capture_req & !ctl.capture_taken & Down(Occ)
==>
begin
  if far[Occ].state = FarAcked then
    error "request raised while its acknowledge is high";
  endif;
  ctl.req[Occ] := true;
  ctl.capture_taken := true;
  ClearExpired(Occ);
  occ_owed := true;
end;

rule "controller answers the capture"
  seq.capture_req & ctl.capture_taken & Up(Occ)
==>
begin
  if occ_owed then
    error "capture completed on a stale acknowledge";
  endif;
  ctl.capture_taken := false;
  ctl.req[Occ] := false;
  seq.capture_req := false;
  if seq.end_waiting then
    seq.state := SeqIdle;
    seq.end_waiting := false;
  else
    seq.state := SeqScan;
  endif;
  UpdateScanPort();
end;

rule "OCC wait times out"
  seq.capture_req & ctl.capture_taken & ctl.req[Occ] & !ctl.ack[Occ] &
  isundefined(ctl.expired[Occ])
==>
begin
  ctl.expired[Occ] := true;
  ctl.capture_taken := false;
  seq.capture_req := false;
  seq.state := SeqError;
end;

rule "controller refuses a capture without permit"
  CaptureErrorWithoutPermit & seq.capture_req & !ctl.capture_taken & !Permit()
==>
begin
  seq.capture_req := false;
  seq.state := SeqError;
end;

-- sequencer and layout

-- The controller samples the test request every cycle, so a low level is
-- always seen before the next layout can raise it again.
rule "layout names the core"
  layouts_enabled & !seq.named &
  (TestRequest() |
   (!ctl.refused & ctl.state != CtlDrain & ctl.state != CtlIsolate & ctl.state != CtlGranted))
==>
begin
  seq.named := true;
end;

rule "layouts end"
  layouts_enabled & !seq.named
==>
begin
  layouts_enabled := false;
end;

rule "layout turns the core off"
  seq.named
==>
begin
  seq.named := false;
  if seq.state != SeqIdle then
    seq.end_waiting := true;
  endif;
end;

rule "first word of a test"
  seq.state = SeqIdle & seq.named & !seq.end_waiting & Permit() & !seq.capture_req
==>
begin
  seq.state := SeqScan;
  UpdateScanPort();
end;

rule "last shift word of a pattern"
  seq.state = SeqScan & !seq.end_waiting
==>
begin
  seq.state := SeqFall;
  UpdateScanPort();
end;

rule "sequencer takes the end marker"
  (seq.state = SeqScan | seq.state = SeqError) & seq.end_waiting
==>
begin
  seq.state := SeqIdle;
  seq.end_waiting := false;
  UpdateScanPort();
end;

rule "fall settle counted"
  seq.state = SeqFall
==>
begin
  seq.state := SeqCapture;
  seq.capture_req := true;
end;

startstate
begin
  resets_enabled := true;
  layouts_enabled := true;
  tile_in_reset := false;
  ctl.state := CtlIdle;
  ctl.refused := false;
  ctl.capture_taken := false;
  for h : handshake_t do
    ctl.req[h] := false;
    ctl.ack[h] := false;
    undefine ctl.expired[h];
    far[h].seen := false;
    far[h].state := FarIdle;
  endfor;
  seq.state := SeqIdle;
  seq.named := false;
  seq.end_waiting := false;
  seq.capture_req := false;
  scan_port := false;
  occ_owed := false;
end;

-- properties

invariant "isolation holds while scan enable is up"
  !scan_port | tile_in_reset | Isolated();

invariant "permit only to a drained and isolated tile"
  !Permit() | (Isolated() & far[Drain].state = FarAcked);

liveness "the capture request is answered"
  resets_enabled | !seq.capture_req;

liveness "the OCC handshake completes"
  resets_enabled | (!ctl.req[Occ] & far[Occ].state = FarIdle & !ctl.ack[Occ]);

liveness "the tile is released"
  resets_enabled | layouts_enabled |
  (ctl.state = CtlIdle & AllDown() & far[Isolate].state = FarIdle & far[Drain].state = FarIdle);

cover "test granted"
  Permit() & seq.state = SeqScan;

cover "capture completed"
  seq.state = SeqScan & far[Occ].state = FarAcked;

cover "refused"
  ctl.refused & ctl.state = CtlIdle;
