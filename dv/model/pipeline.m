const
  FRAME : 4;
  BUBBLE : FRAME - 1;

  -- edge after admission at which each memory samples a lookup's read address
  OFFSET_DESCRIPTOR : 1;
  OFFSET_ROOT : 3;
  OFFSET_WALK1 : 5;
  OFFSET_WALK2 : 7;
  OFFSET_NEXT_HOP : 9;
  DEPTH : OFFSET_NEXT_HOP + 1;

  LINE_COUNT : 2;
  EPOCH_COUNT : 4;
  RECIRCULATING_LIMIT : 1;

  -- rules under test, each true in the design
  ADVANCE_INTO_FREE_EPOCH : true;
  RELEASE_AFTER_WRITE : true;
  COUNT_THROUGH_RECIRCULATION : true;

  -- admission edges may go unused
  IDLE_REQUESTS : false;

type
  slot_t : 0 .. FRAME - 1;
  position_t : 1 .. DEPTH - 1;
  line_t : 0 .. LINE_COUNT - 1;
  level_t : 0 .. LINE_COUNT;
  epoch_t : 0 .. EPOCH_COUNT - 1;
  count_t : 0 .. DEPTH + 1;
  bank_t : 0 .. 1;

  memory_t : enum { MEMORY_ROOT, MEMORY_WALK1, MEMORY_WALK2 };
  request_t : enum { REQUEST_NONE, REQUEST_IPV4, REQUEST_IPV6 };
  change_t : enum { CHANGE_NONE, CHANGE_DESCRIPTOR, CHANGE_ROOT, CHANGE_WALK1, CHANGE_WALK2 };

  -- a version is one chain of lines, root to stage 2, reached through a descriptor
  version_t : array [memory_t] of line_t;

  token_t : record
    valid : boolean;
    ipv6 : boolean;
    second_pass : boolean;
    counted : boolean;
    epoch : epoch_t;
    line : version_t;
  end;

  free_list_t : record
    entry : array [line_t] of line_t;
    count : level_t;
    safe : level_t;
    mark_valid : array [epoch_t] of boolean;
    mark : array [epoch_t] of level_t;
  end;

  updater_state_t : enum { UPDATER_IDLE, UPDATER_BUSY };

var
  slot : slot_t;
  pipe : array [position_t] of token_t;
  recirculation : token_t;

  bank : array [bank_t] of version_t;
  active : bank_t;

  written : array [memory_t] of array [line_t] of boolean;
  free_list : array [memory_t] of free_list_t;

  updater : updater_state_t;
  next : version_t;
  write_pending : array [memory_t] of boolean;
  write_line : array [memory_t] of line_t;
  unlink : array [memory_t] of boolean;

  epoch_current : epoch_t;
  epoch_count : array [epoch_t] of count_t;
  advance_pending : boolean;
  flipped_last_frame : boolean;

-- slots and reads

function offset_of(m : memory_t) : position_t;
begin
  switch m
  case MEMORY_ROOT: return OFFSET_ROOT;
  case MEMORY_WALK1: return OFFSET_WALK1;
  else return OFFSET_WALK2;
  end;
end;

function write_slot(offset : position_t) : slot_t;
begin
  return (BUBBLE + offset) % FRAME;
end;

function reads_at(t : token_t; p : position_t; m : memory_t) : boolean;
begin
  return t.valid & p = offset_of(m) & !(m = MEMORY_ROOT & t.second_pass);
end;

-- a token at position p has done the reads of this edge and still reads memory m later
function reads_later(t : token_t; p : position_t; m : memory_t) : boolean;
begin
  if !t.valid then
    return false;
  end;
  if m = MEMORY_ROOT then
    return !t.second_pass & p < offset_of(m);
  end;
  return p < offset_of(m) | (t.ipv6 & !t.second_pass);
end;

function line_wanted(m : memory_t; l : line_t) : boolean;
begin
  if bank[active][m] = l then
    return true;
  end;
  for p : position_t do
    if reads_later(pipe[p], p, m) then
      if pipe[p].line[m] = l then
        return true;
      end;
    end;
  end;
  if recirculation.valid then
    if recirculation.line[m] = l then
      return true;
    end;
  end;
  return false;
end;

-- epochs

-- epoch numbers are renamed at every retirement so that the oldest live epoch is 0
function epoch_live(e : epoch_t) : boolean;
begin
  return e <= epoch_current;
end;

procedure retire_oldest_epoch();
begin
  for m : memory_t do
    alias f : free_list[m] do
      if f.mark_valid[0] then
        assert f.safe <= f.mark[0] "safe pointer moved backwards";
        f.safe := f.mark[0];
      end;
      for e := 0 to EPOCH_COUNT - 2 do
        f.mark_valid[e] := f.mark_valid[e + 1];
        if f.mark_valid[e] then
          f.mark[e] := f.mark[e + 1];
        else
          undefine f.mark[e];
        end;
      end;
      f.mark_valid[EPOCH_COUNT - 1] := false;
      undefine f.mark[EPOCH_COUNT - 1];
    end;
  end;
  for e := 0 to EPOCH_COUNT - 2 do
    epoch_count[e] := epoch_count[e + 1];
  end;
  epoch_count[EPOCH_COUNT - 1] := 0;
  epoch_current := epoch_current - 1;
  for p : position_t do
    if pipe[p].valid then
      pipe[p].epoch := pipe[p].epoch - 1;
    end;
  end;
  if recirculation.valid & recirculation.counted then
    recirculation.epoch := recirculation.epoch - 1;
  end;
end;

procedure close_current_epoch();
begin
  for m : memory_t do
    free_list[m].mark_valid[epoch_current] := true;
    free_list[m].mark[epoch_current] := free_list[m].count;
  end;
  advance_pending := false;
end;

-- without the rule the epoch number wraps onto the oldest epoch while its lookups are in flight,
-- so the tracker takes that epoch for drained and its lookups join the new current epoch
procedure wrap_epoch();
var
  carried : count_t;
begin
  close_current_epoch();
  carried := epoch_count[0];
  for m : memory_t do
    alias f : free_list[m] do
      if f.mark_valid[0] then
        f.safe := f.mark[0];
      end;
      for e := 0 to EPOCH_COUNT - 2 do
        f.mark_valid[e] := f.mark_valid[e + 1];
        if f.mark_valid[e] then
          f.mark[e] := f.mark[e + 1];
        else
          undefine f.mark[e];
        end;
      end;
      f.mark_valid[EPOCH_COUNT - 1] := false;
      undefine f.mark[EPOCH_COUNT - 1];
    end;
  end;
  for e := 0 to EPOCH_COUNT - 2 do
    epoch_count[e] := epoch_count[e + 1];
  end;
  epoch_count[EPOCH_COUNT - 1] := carried;
  for p : position_t do
    if pipe[p].valid then
      if pipe[p].epoch = 0 then
        pipe[p].epoch := EPOCH_COUNT - 1;
      else
        pipe[p].epoch := pipe[p].epoch - 1;
      end;
    end;
  end;
  if recirculation.valid & recirculation.counted then
    if recirculation.epoch = 0 then
      recirculation.epoch := EPOCH_COUNT - 1;
    else
      recirculation.epoch := recirculation.epoch - 1;
    end;
  end;
end;

-- free lists

procedure free_line(m : memory_t; l : line_t);
begin
  alias f : free_list[m] do
    f.entry[f.count] := l;
    f.count := f.count + 1;
  end;
end;

function allocate(m : memory_t) : line_t;
var
  l : line_t;
begin
  alias f : free_list[m] do
    l := f.entry[0];
    for i : line_t do
      if i + 1 < f.count then
        f.entry[i] := f.entry[i + 1];
      end;
    end;
    f.count := f.count - 1;
    undefine f.entry[f.count];
    f.safe := f.safe - 1;
    for e : epoch_t do
      if f.mark_valid[e] then
        assert f.mark[e] > 0 "safe mark behind the head";
        f.mark[e] := f.mark[e] - 1;
      end;
    end;
  end;
  return l;
end;

function in_free_list(m : memory_t; l : line_t) : boolean;
begin
  for i : line_t do
    if i < free_list[m].count then
      if free_list[m].entry[i] = l then
        return true;
      end;
    end;
  end;
  return false;
end;

-- changes

function replaces(c : change_t; m : memory_t) : boolean;
begin
  switch c
  case CHANGE_ROOT: return m = MEMORY_ROOT;
  case CHANGE_WALK1: return m != MEMORY_WALK2;
  case CHANGE_WALK2: return true;
  else return false;
  end;
end;

function change_ready(c : change_t) : boolean;
begin
  if c = CHANGE_NONE then
    return true;
  end;
  if updater != UPDATER_IDLE then
    return false;
  end;
  for m : memory_t do
    if write_pending[m] then
      return false;
    end;
  end;
  for m : memory_t do
    if replaces(c, m) & free_list[m].safe = 0 then
      return false;
    end;
  end;
  return true;
end;

function recirculating() : count_t;
var
  n : count_t;
begin
  n := 0;
  for p : position_t do
    if pipe[p].valid & pipe[p].ipv6 then
      n := n + 1;
    end;
  end;
  if recirculation.valid then
    n := n + 1;
  end;
  return n;
end;

function request_ready(r : request_t) : boolean;
begin
  switch r
  case REQUEST_NONE: return IDLE_REQUESTS;
  case REQUEST_IPV6: return recirculating() < RECIRCULATING_LIMIT;
  else return true;
  end;
end;

function lookups_in(e : epoch_t) : count_t;
var
  n : count_t;
begin
  n := 0;
  for p : position_t do
    if pipe[p].valid & pipe[p].counted then
      if pipe[p].epoch = e then
        n := n + 1;
      end;
    end;
  end;
  if recirculation.valid & recirculation.counted then
    if recirculation.epoch = e then
      n := n + 1;
    end;
  end;
  return n;
end;

-- start

startstate
begin
  slot := 0;
  for p : position_t do
    undefine pipe[p];
    pipe[p].valid := false;
  end;
  undefine recirculation;
  recirculation.valid := false;

  for m : memory_t do
    for b : bank_t do
      bank[b][m] := 0;
    end;
    for l : line_t do
      written[m][l] := l = 0;
    end;
    alias f : free_list[m] do
      undefine f;
      f.count := 0;
      for l : line_t do
        if l != 0 then
          f.entry[f.count] := l;
          f.count := f.count + 1;
        end;
      end;
      f.safe := f.count;
      for e : epoch_t do
        f.mark_valid[e] := false;
      end;
    end;
  end;
  active := 0;
  undefine bank[1];

  updater := UPDATER_IDLE;
  undefine next;
  for m : memory_t do
    write_pending[m] := false;
    undefine write_line[m];
    unlink[m] := false;
  end;

  epoch_current := 0;
  for e : epoch_t do
    epoch_count[e] := 0;
  end;
  advance_pending := false;
  flipped_last_frame := false;
end;

-- one clock edge

ruleset request : request_t; change : change_t do
  rule "clock edge"
    request_ready(request) & change_ready(change)
  ==>
  var
    admit : token_t;
    flip : boolean;
    was_pending : boolean;
  begin
    -- lookup reads
    for p : position_t do
      alias t : pipe[p] do
        if t.valid & p = OFFSET_DESCRIPTOR & !t.second_pass then
          assert slot != write_slot(OFFSET_DESCRIPTOR) "descriptor read in its write slot";
          t.line := bank[active];
        end;
        for m : memory_t do
          if reads_at(t, p, m) then
            assert slot != write_slot(p) "memory read in its write slot";
            assert written[m][t.line[m]] "lookup read a line of another version";
            if m = MEMORY_ROOT | !t.ipv6 | t.second_pass then
              undefine t.line[m];
            end;
          end;
        end;
      end;
    end;

    -- node writes in each memory's write slot
    for m : memory_t do
      if write_pending[m] & slot = write_slot(offset_of(m)) then
        assert !line_wanted(m, write_line[m]) "line rewritten while a lookup or the live root can read it";
        written[m][write_line[m]] := true;
        write_pending[m] := false;
        undefine write_line[m];
      end;
    end;

    -- publication in the descriptor write slot
    was_pending := false;
    for m : memory_t do
      if write_pending[m] then
        was_pending := true;
      end;
    end;
    flip := updater = UPDATER_BUSY & slot = write_slot(OFFSET_DESCRIPTOR)
            & (!RELEASE_AFTER_WRITE | !was_pending);
    if slot = write_slot(OFFSET_DESCRIPTOR) then
      cover "flips in consecutive descriptor write slots" flip & flipped_last_frame;
      flipped_last_frame := flip;
    end;
    if flip then
      for m : memory_t do
        if unlink[m] then
          free_line(m, bank[active][m]);
          unlink[m] := false;
        end;
      end;
      bank[1 - active] := next;
      active := 1 - active;
      undefine bank[1 - active];
      undefine next;
      updater := UPDATER_IDLE;
    end;

    -- a change reserves its lines and queues its writes and its flip
    if change != CHANGE_NONE then
      updater := UPDATER_BUSY;
      next := bank[active];
      for m : memory_t do
        if replaces(change, m) then
          next[m] := allocate(m);
          cover "a line is reused" written[m][next[m]];
          written[m][next[m]] := false;
          write_pending[m] := true;
          write_line[m] := next[m];
          unlink[m] := true;
        end;
      end;
    end;

    -- next-hop reads and recirculation
    alias t : pipe[OFFSET_NEXT_HOP] do
      if t.valid then
        if t.ipv6 & !t.second_pass then
          assert !recirculation.valid "two lookups waiting to recirculate";
          recirculation := t;
          if !COUNT_THROUGH_RECIRCULATION then
            epoch_count[t.epoch] := epoch_count[t.epoch] - 1;
            recirculation.counted := false;
            undefine recirculation.epoch;
          end;
        else
          epoch_count[t.epoch] := epoch_count[t.epoch] - 1;
        end;
      end;
    end;

    -- admission, a recirculating lookup ahead of a new request
    undefine admit;
    admit.valid := false;
    if slot != BUBBLE then
      if recirculation.valid then
        admit := recirculation;
        admit.second_pass := true;
        undefine recirculation;
        recirculation.valid := false;
        if !COUNT_THROUGH_RECIRCULATION then
          admit.counted := true;
          admit.epoch := epoch_current;
          epoch_count[epoch_current] := epoch_count[epoch_current] + 1;
        end;
      elsif request != REQUEST_NONE then
        admit.valid := true;
        admit.ipv6 := request = REQUEST_IPV6;
        admit.second_pass := false;
        admit.counted := true;
        admit.epoch := epoch_current;
        epoch_count[epoch_current] := epoch_count[epoch_current] + 1;
      end;
    end;

    -- shift
    for p := DEPTH - 1 to 2 by -1 do
      pipe[p] := pipe[p - 1];
    end;
    pipe[1] := admit;

    -- epoch tracker
    was_pending := advance_pending;
    for i := 0 to EPOCH_COUNT do
      if epoch_current > 0 & epoch_count[0] = 0 then
        retire_oldest_epoch();
      end;
    end;
    if was_pending then
      if epoch_current < EPOCH_COUNT - 1 then
        assert epoch_count[epoch_current + 1] = 0 "epoch advanced into one with lookups in flight";
        close_current_epoch();
        epoch_current := epoch_current + 1;
      elsif !ADVANCE_INTO_FREE_EPOCH then
        wrap_epoch();
      end;
    end;
    if flip then
      advance_pending := true;
    end;

    slot := (slot + 1) % FRAME;
  end;
end;

-- properties

invariant "epoch counts match the lookups in flight"
  forall e : epoch_t do
    epoch_count[e] = lookups_in(e)
  end;

invariant "lookups are counted only in live epochs"
  forall e : epoch_t do
    !epoch_live(e) -> epoch_count[e] = 0
  end;

invariant "allocated plus free plus deferred equals capacity"
  forall m : memory_t do
    forall l : line_t do
      in_free_list(m, l) != (bank[active][m] = l | (updater = UPDATER_BUSY & next[m] = l))
    end
  end;

liveness "every deferred line becomes allocatable"
  updater = UPDATER_IDLE & forall m : memory_t do free_list[m].safe = free_list[m].count end;

cover "four live epochs"
  epoch_current = EPOCH_COUNT - 1;

cover "a second-pass lookup spans four live epochs"
  epoch_current = EPOCH_COUNT - 1
  & exists p : position_t do pipe[p].valid & pipe[p].second_pass & pipe[p].epoch = 0 end;
