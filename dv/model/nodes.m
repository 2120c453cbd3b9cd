const
  CONTEXT_COUNT : 2;
  WAIT_ENTRIES : 2;
  COMMAND_LIMIT : 4;
  OUTSTANDING_LIMIT : 3;

  -- memories of the reservation runs in units: size, and the reserve that only reservations draw
  -- on, one worst reservation
  POOL_STAGE_1 : 3;
  POOL_STAGE_2 : 3;
  POOL_ROOT : 4;
  RESERVE_STAGE_1 : 1;
  RESERVE_STAGE_2 : 1;
  RESERVE_ROOT : 1;

  -- rules under test, each true in the design
  HEADER_LOCKS_CHILD : true;
  CHILD_LOCK_FIRST : true;
  REREAD_AFTER_LOCK : true;
  RELEASE_AFTER_RECORDS : true;
  HEAD_CHECKS_WAITING : true;
  WAKE_ON_RELEASE : true;
  GRANT_CHECKS_HOLDER : true;
  FENCES : true;
  DONE_IN_ACCEPT_ORDER : true;
  FAILED_IN_DONE_ORDER : true;
  SUB_RECORD_OFF_CREATED : true;
  RESERVE_BEFORE_LOCK : true;
  ISSUE_WHEN_FIRST : true;
  OWNER_RULE : true;
  OWNER_ONLY_WHEN_CHECKED : true;
  RETRIES_FIRST : true;
  ROOT_SHARE : true;
  SUPPLY_COUNTS_SPENT : true;

  -- prefixes and commands the host may issue
  HOST_SHORT : true;
  HOST_HEADER : true;
  HOST_CHILD_0 : true;
  HOST_CHILD_1 : true;
  HOST_TRANSACTIONS : false;

  -- the allocator, repeated adds and deletes, and edits refused by the publisher
  RESERVATIONS : false;
  HOST_REPEATS : false;
  PUBLISHER_REFUSES : false;

  -- prefixes: a short prefix of s, s's full-length prefix over c0 (c0's header), one in c0 and
  -- one in c1
  PREFIX_SHORT : 0;
  PREFIX_HEADER : 1;
  PREFIX_CHILD_0 : 2;
  PREFIX_CHILD_1 : 3;
  PREFIX_COUNT : 4;

  -- nodes: the stage-1 cluster s of the /16 and its children c0 and c1
  NODE_S : 0;
  NODE_C0 : 1;
  NODE_C1 : 2;
  NODE_COUNT : 3;

  -- memories: units of stage 1 (s), of stage 2 (c0 and c1) and of the root
  MEMORY_STAGE_1 : 0;
  MEMORY_STAGE_2 : 1;
  MEMORY_ROOT : 2;
  MEMORY_COUNT : 3;

type
  context_t : scalarset(CONTEXT_COUNT);
  prefix_t : 0 .. PREFIX_COUNT - 1;
  node_t : 0 .. NODE_COUNT - 1;
  memory_t : 0 .. MEMORY_COUNT - 1;
  entry_t : 0 .. WAIT_ENTRIES - 1;
  entry_level_t : 0 .. WAIT_ENTRIES;
  sequence_t : 0 .. COMMAND_LIMIT;
  outstanding_t : 0 .. OUTSTANDING_LIMIT;
  units_t : 0 .. 7;
  bit_t : 0 .. 1;

  -- presence of every prefix in one version of the /16
  table_t : array [prefix_t] of boolean;

  command_kind_t : enum { COMMAND_CHANGE, COMMAND_BEGIN, COMMAND_COMMIT };

  command_t : record
    kind : command_kind_t;
    prefix : prefix_t;
    present : boolean;
    sequence : sequence_t;
  end;

  entry_state_t : record
    command : command_t;
    blocked : boolean;
    running : boolean;
  end;

  context_state_t : enum {
    CONTEXT_IDLE,
    CONTEXT_RESERVE,
    CONTEXT_PLACE,
    CONTEXT_LOCK,
    CONTEXT_WALK,
    CONTEXT_BUILD,
    CONTEXT_ASK,
    CONTEXT_COPY,
    CONTEXT_ACCEPT,
    CONTEXT_RECORDS,
    CONTEXT_FLIP,
    CONTEXT_DONE
  };

  context_record_t : record
    state : context_state_t;
    command : command_t;
    staged : boolean;
    rank : sequence_t;
    released : boolean;
    -- the change ended without a published edit, and with CAPACITY at issue
    failed : boolean;
    refused : boolean;
    -- its edit went out with a flip before its records were written
    published : boolean;
    -- the /8 sub-record that this change linked is on its created list
    created_sub : boolean;
    -- per memory: budget still held, growth charged, units taken, units it unlinks, and short at
    -- the last answer
    budget : array [memory_t] of bit_t;
    charge : array [memory_t] of bit_t;
    taken : array [memory_t] of bit_t;
    freed : array [memory_t] of bit_t;
    short : array [memory_t] of boolean;
    -- s as read on the walk, without its lock
    walk : table_t;
    -- the deepest node as built from its records
    built : table_t;
    -- the new version of s sent to the publisher
    edit : table_t;
  end;

var
  -- host
  issued : sequence_t;
  outstanding : outstanding_t;
  host_table : table_t;
  host_open : boolean;

  -- dispatcher: waiting set, places in the order of nodes, locks and ancestor requests
  head_valid : boolean;
  head : command_t;
  waiting : array [entry_t] of entry_state_t;
  waiting_count : entry_level_t;
  open : boolean;
  places : array [context_t] of array [node_t] of boolean;
  holds : array [context_t] of array [node_t] of boolean;
  asked : array [context_t] of boolean;

  -- contexts
  context : array [context_t] of context_record_t;

  -- records and the publisher
  records : table_t;
  pending : table_t;
  live : table_t;
  staged_changes : boolean;
  accept_count : sequence_t;

  -- the value of every prefix in the last change accepted for it
  accepted : table_t;

  -- allocator, per memory: free units (reserved ones included), budget held by granted
  -- reservations, deferred units, growth charged at issue, units taken and not yet published, and
  -- the owner
  free : array [memory_t] of units_t;
  held_budget : array [memory_t] of units_t;
  deferred : array [memory_t] of units_t;
  charged : array [memory_t] of units_t;
  spent : array [memory_t] of units_t;
  owned : array [memory_t] of boolean;
  owner : array [memory_t] of context_t;

  -- earlier[c][d]: c asked for its reservation before d, and both still wait
  earlier : array [context_t] of array [context_t] of boolean;

  -- an owner was cleared since the reservation's last answer, and the reservations that have
  -- overtaken it where it was short
  retry_due : array [context_t] of boolean;
  overtaken : array [context_t] of 0 .. CONTEXT_COUNT;

  -- the publisher's new root, built from a share and not yet published
  root_built : boolean;

  -- the /8 sub-record above the /16: linked into the top record, and its record number allocated
  sub_linked : boolean;
  sub_allocated : boolean;

function node_of(p : prefix_t) : node_t;
begin
  if p = PREFIX_SHORT then return NODE_S; endif;
  if p = PREFIX_CHILD_1 then return NODE_C1; endif;
  return NODE_C0;
end;

-- the first lock as the dispatcher forms it
function first_lock(p : prefix_t) : node_t;
begin
  if p = PREFIX_HEADER & !(HEADER_LOCKS_CHILD & CHILD_LOCK_FIRST) then return NODE_S; endif;
  return node_of(p);
end;

function has_second_lock(p : prefix_t) : boolean;
begin
  if p = PREFIX_SHORT then return false; endif;
  if p = PREFIX_HEADER & !HEADER_LOCKS_CHILD then return false; endif;
  return true;
end;

function second_lock(p : prefix_t) : node_t;
begin
  if p = PREFIX_HEADER & !CHILD_LOCK_FIRST then return NODE_C0; endif;
  return NODE_S;
end;

-- the nodes whose order a change takes a place in: those whose record or header it changes
function in_order(p : prefix_t; n : node_t) : boolean;
begin
  if !RESERVATIONS then return first_lock(p) = n; endif;
  if p = PREFIX_HEADER then return n = NODE_C0 | n = NODE_S; endif;
  return node_of(p) = n;
end;

-- the prefix whose presence decides the child node on the change's path
function child_prefix(p : prefix_t) : prefix_t;
begin
  if p = PREFIX_CHILD_1 then return PREFIX_CHILD_1; endif;
  return PREFIX_CHILD_0;
end;

function pool(m : memory_t) : units_t;
begin
  if m = MEMORY_STAGE_1 then return POOL_STAGE_1; endif;
  if m = MEMORY_STAGE_2 then return POOL_STAGE_2; endif;
  return POOL_ROOT;
end;

function reserve(m : memory_t) : units_t;
begin
  if m = MEMORY_STAGE_1 then return RESERVE_STAGE_1; endif;
  if m = MEMORY_STAGE_2 then return RESERVE_STAGE_2; endif;
  return RESERVE_ROOT;
end;

-- budget: one unit per level on the path, and the root share
function demand(p : prefix_t; m : memory_t) : bit_t;
begin
  if m = MEMORY_STAGE_1 then return 1; endif;
  if m = MEMORY_STAGE_2 then
    if p = PREFIX_SHORT then return 0; endif;
    return 1;
  endif;
  if ROOT_SHARE then return 1; endif;
  return 0;
end;

-- worst growth of an add: one unit per level on the path and one root unit
function growth(p : prefix_t; m : memory_t) : bit_t;
begin
  if m = MEMORY_STAGE_2 & p = PREFIX_SHORT then return 0; endif;
  return 1;
end;

function any(t : table_t) : boolean;
begin
  return exists q : prefix_t do t[q] end;
end;

-- units of the published table: s, c0 and c1 where they exist, and the live root
function occupied(m : memory_t) : units_t;
var count : units_t;
begin
  if m = MEMORY_ROOT then return 1; endif;
  if m = MEMORY_STAGE_1 then
    if any(live) then return 1; endif;
    return 0;
  endif;
  count := 0;
  if live[PREFIX_CHILD_0] then count := count + 1; endif;
  if live[PREFIX_CHILD_1] then count := count + 1; endif;
  return count;
end;

-- the allocator's check at issue
function capacity_short(p : prefix_t) : boolean;
var supply : 0 .. 32;
begin
  for m : memory_t do
    supply := free[m] + deferred[m];
    if SUPPLY_COUNTS_SPENT then supply := supply + spent[m]; endif;
    if supply < charged[m] + growth(p, m) + reserve(m) then return true; endif;
  end;
  return false;
end;

-- the growth fits when the published table, the growth charged to changes in flight and its own
-- leave the reserve whole
function growth_fits(p : prefix_t) : boolean;
begin
  return forall m : memory_t do
    occupied(m) + charged[m] + growth(p, m) + reserve(m) <= pool(m)
  end;
end;

function held_by_owner(c : context_t; m : memory_t) : boolean;
begin
  if !OWNER_RULE | !owned[m] then return false; endif;
  return owner[m] != c;
end;

function owner_blocked(c : context_t) : boolean;
begin
  return exists m : memory_t do context[c].budget[m] > 0 & held_by_owner(c, m) end;
end;

function counts_short(c : context_t; m : memory_t) : boolean;
begin
  return context[c].budget[m] > 0 & held_budget[m] + context[c].budget[m] > free[m];
end;

function grantable(c : context_t) : boolean;
begin
  return !owner_blocked(c) & forall m : memory_t do !counts_short(c, m) end;
end;

function held(n : node_t) : boolean;
begin
  return exists c : context_t do holds[c][n] end;
end;

function placed(n : node_t) : boolean;
begin
  return exists c : context_t do places[c][n] end;
end;

function holds_any(c : context_t) : boolean;
begin
  return exists n : node_t do holds[c][n] end;
end;

function asked_for(n : node_t) : boolean;
begin
  return exists c : context_t do
    asked[c] & second_lock(context[c].command.prefix) = n
  end;
end;

function context_busy() : boolean;
begin
  return exists c : context_t do context[c].state != CONTEXT_IDLE end;
end;

-- two changes meet in the order of some node
function same_lock(a : command_t; b : command_t) : boolean;
begin
  return a.kind = COMMAND_CHANGE & b.kind = COMMAND_CHANGE
    & exists n : node_t do in_order(a.prefix, n) & in_order(b.prefix, n) end;
end;

-- a change that cannot issue now
function order_busy(p : prefix_t) : boolean;
begin
  if !RESERVATIONS then return held(first_lock(p)) | asked_for(first_lock(p)); endif;
  if !RESERVE_BEFORE_LOCK & held(first_lock(p)) then return true; endif;
  if !ISSUE_WHEN_FIRST then return false; endif;
  return exists n : node_t do in_order(p, n) & placed(n) end;
end;

-- an earlier entry that entry i must follow
function behind(i : entry_t) : boolean;
begin
  return exists j : entry_t do
    j < i & (waiting[j].command.kind != COMMAND_CHANGE | waiting[i].command.kind != COMMAND_CHANGE
             | same_lock(waiting[j].command, waiting[i].command))
  end;
end;

-- the head must go aside rather than issue
function head_aside() : boolean;
begin
  if head.kind != COMMAND_CHANGE then return true; endif;
  if order_busy(head.prefix) then return true; endif;
  return exists j : entry_t do
    j < waiting_count
    & ((FENCES & waiting[j].command.kind != COMMAND_CHANGE)
       | (HEAD_CHECKS_WAITING & same_lock(waiting[j].command, head)))
  end;
end;

-- the entry that the dispatcher examines: the oldest not blocked, not running and not behind
-- another
function examined(i : entry_t) : boolean;
begin
  if i >= waiting_count then return false; endif;
  if waiting[i].blocked | waiting[i].running then return false; endif;
  if FENCES & behind(i) then return false; endif;
  if !FENCES & waiting[i].command.kind = COMMAND_CHANGE then
    -- without fences an entry still keeps its place among changes of its node
    if exists j : entry_t do j < i & same_lock(waiting[j].command, waiting[i].command) end then
      return false;
    endif;
  endif;
  for j : entry_t do
    if j < i & !waiting[j].blocked & !waiting[j].running
       & (!FENCES | !behind(j)) then
      return false;
    endif;
  end;
  return true;
end;

-- a change that reserved before its places waits for every earlier change of its nodes
function place_ready(c : context_t) : boolean;
begin
  if exists n : node_t do in_order(context[c].command.prefix, n) & placed(n) end then
    return false;
  endif;
  return !exists d : context_t do
    d != c & (context[d].state = CONTEXT_RESERVE | context[d].state = CONTEXT_PLACE)
    & same_lock(context[d].command, context[c].command)
    & context[d].command.sequence < context[c].command.sequence
  end;
end;

-- a new reservation is answered only after every reservation due for a retry
function retries_pending() : boolean;
begin
  return RESERVATIONS & RETRIES_FIRST & exists c : context_t do retry_due[c] end;
end;

-- the publisher can build the new root at once
function root_ready(c : context_t) : boolean;
begin
  return !RESERVATIONS | root_built | context[c].budget[MEMORY_ROOT] > 0
    | free[MEMORY_ROOT] > held_budget[MEMORY_ROOT];
end;

function budget_held(m : memory_t) : units_t;
var count : units_t;
begin
  count := 0;
  for c : context_t do
    if context[c].state != CONTEXT_IDLE & context[c].state != CONTEXT_RESERVE then
      count := count + context[c].budget[m];
    endif;
  end;
  return count;
end;

function units_taken(m : memory_t) : units_t;
var count : units_t;
begin
  count := 0;
  for c : context_t do
    if context[c].state != CONTEXT_IDLE then count := count + context[c].taken[m]; endif;
  end;
  if m = MEMORY_ROOT & root_built then count := count + 1; endif;
  return count;
end;

procedure remove_entry(i : entry_t);
begin
  for j : entry_t do
    if j >= i & j + 1 < waiting_count then
      waiting[j] := waiting[j + 1];
    endif;
  end;
  waiting_count := waiting_count - 1;
  undefine waiting[waiting_count];
end;

procedure take_places(c : context_t);
begin
  for n : node_t do
    if in_order(context[c].command.prefix, n) then places[c][n] := true; endif;
  end;
end;

procedure release(c : context_t);
begin
  for n : node_t do
    holds[c][n] := false;
    places[c][n] := false;
  end;
  context[c].released := true;
  if WAKE_ON_RELEASE then
    for j : entry_t do
      if j < waiting_count then waiting[j].blocked := false; endif;
    end;
  endif;
end;

procedure forget_asks(c : context_t);
begin
  for d : context_t do
    earlier[c][d] := false;
    earlier[d][c] := false;
  end;
end;

-- a change that ends without a published edit takes its place in the done order now
procedure fail(c : context_t);
begin
  release(c);
  forget_asks(c);
  undefine context[c].released;
  undefine context[c].walk;
  undefine context[c].built;
  undefine context[c].edit;
  undefine context[c].staged;
  undefine context[c].short;
  context[c].failed := true;
  context[c].rank := accept_count;
  accept_count := accept_count + 1;
  context[c].state := CONTEXT_DONE;
end;

procedure give_back(c : context_t; m : memory_t);
begin
  held_budget[m] := held_budget[m] - context[c].budget[m];
  context[c].budget[m] := 0;
end;

-- unused budget, taken units never reachable and the charged growth go back at once
procedure give_back_all(c : context_t);
begin
  for m : memory_t do
    give_back(c, m);
    free[m] := free[m] + context[c].taken[m];
    spent[m] := spent[m] - context[c].taken[m];
    context[c].taken[m] := 0;
    context[c].freed[m] := 0;
    charged[m] := charged[m] - context[c].charge[m];
    context[c].charge[m] := 0;
  end;
end;

procedure take_unit(c : context_t; m : memory_t);
begin
  free[m] := free[m] - 1;
  held_budget[m] := held_budget[m] - 1;
  spent[m] := spent[m] + 1;
  context[c].budget[m] := context[c].budget[m] - 1;
  context[c].taken[m] := context[c].taken[m] + 1;
end;

-- the reservation's answer, grant or wait
procedure answer(c : context_t);
begin
  retry_due[c] := false;
  if grantable(c) then
    overtaken[c] := 0;
    -- every change that overtakes a waiting one was already in a context when it began to wait
    for d : context_t do
      if d != c & context[d].state = CONTEXT_RESERVE & earlier[d][c]
         & exists m : memory_t do context[c].budget[m] > 0 & context[d].short[m] end then
        assert overtaken[d] < CONTEXT_COUNT - 1
          "a waiting reservation was overtaken by more changes than there are other contexts";
        overtaken[d] := overtaken[d] + 1;
      endif;
    end;
    for m : memory_t do
      held_budget[m] := held_budget[m] + context[c].budget[m];
      if owned[m] then
        if owner[m] = c then
          owned[m] := false;
          undefine owner[m];
          for d : context_t do
            if d != c & context[d].state = CONTEXT_RESERVE then retry_due[d] := true; endif;
          end;
        endif;
      endif;
    end;
    forget_asks(c);
    undefine context[c].short;
    if !ISSUE_WHEN_FIRST then
      context[c].state := CONTEXT_PLACE;
    elsif RESERVE_BEFORE_LOCK then
      context[c].state := CONTEXT_LOCK;
    else
      context[c].state := CONTEXT_WALK;
    endif;
  else
    for m : memory_t do
      context[c].short[m] := counts_short(c, m);
    end;
    if !OWNER_ONLY_WHEN_CHECKED | !owner_blocked(c) then
      for m : memory_t do
        if counts_short(c, m) & !owned[m] then
          owned[m] := true;
          owner[m] := c;
        endif;
      end;
    endif;
  endif;
end;

procedure issue(c : context_t; command : command_t);
var p : prefix_t;
begin
  p := command.prefix;
  context[c].command := command;
  context[c].staged := open;
  context[c].released := false;
  context[c].failed := false;
  context[c].refused := false;
  context[c].published := false;
  context[c].created_sub := false;
  for m : memory_t do
    context[c].budget[m] := 0;
    context[c].charge[m] := 0;
    context[c].taken[m] := 0;
    context[c].freed[m] := 0;
  end;
  if !RESERVATIONS then
    holds[c][first_lock(p)] := true;
    context[c].state := CONTEXT_WALK;
  else
    if ISSUE_WHEN_FIRST then take_places(c); endif;
    if !RESERVE_BEFORE_LOCK then holds[c][first_lock(p)] := true; endif;

    -- growth decides capacity, once, at issue
    if command.present & capacity_short(p) then
      assert !growth_fits(p) "a change whose growth fits failed with CAPACITY";
      context[c].refused := true;
      if ISSUE_WHEN_FIRST then
        fail(c);
      else
        -- a refused change still completes in its turn
        context[c].state := CONTEXT_PLACE;
      endif;
    else
      for m : memory_t do
        if command.present then
          context[c].charge[m] := growth(p, m);
          charged[m] := charged[m] + growth(p, m);
        endif;
        context[c].budget[m] := demand(p, m);
      end;
      for d : context_t do
        earlier[c][d] := false;
        earlier[d][c] := context[d].state = CONTEXT_RESERVE;
      end;
      context[c].state := CONTEXT_RESERVE;
      answer(c);
    endif;
  endif;
end;

-- an edit goes out with a flip: unlinked units are deferred, taken ones are reachable, and the
-- growth is released
procedure publish(c : context_t);
begin
  for m : memory_t do
    deferred[m] := deferred[m] + context[c].freed[m];
    spent[m] := spent[m] - context[c].taken[m];
    charged[m] := charged[m] - context[c].charge[m];
    context[c].freed[m] := 0;
    context[c].taken[m] := 0;
    context[c].charge[m] := 0;
  end;
  context[c].published := true;
end;

procedure complete();
begin
  outstanding := outstanding - 1;
end;

startstate "empty /16"
  issued := 0;
  outstanding := 0;
  head_valid := false;
  undefine head;
  undefine waiting;
  waiting_count := 0;
  open := false;
  host_open := false;
  staged_changes := false;
  accept_count := 0;
  for c : context_t do
    for n : node_t do
      holds[c][n] := false;
      places[c][n] := false;
    end;
    asked[c] := false;
    for d : context_t do earlier[c][d] := false; end;
    retry_due[c] := false;
    overtaken[c] := 0;
    undefine context[c];
    context[c].state := CONTEXT_IDLE;
  end;
  for p : prefix_t do
    host_table[p] := false;
    records[p] := false;
    pending[p] := false;
    live[p] := false;
    accepted[p] := false;
  end;
  for m : memory_t do
    free[m] := pool(m) - occupied(m);
    held_budget[m] := 0;
    deferred[m] := 0;
    charged[m] := 0;
    spent[m] := 0;
    owned[m] := false;
    undefine owner[m];
  end;
  root_built := false;
  sub_linked := false;
  sub_allocated := false;
end;

-- host

ruleset p : prefix_t; present : boolean do
  rule "host pushes a route change"
    !head_valid & issued < COMMAND_LIMIT & outstanding < OUTSTANDING_LIMIT
    & ((p = PREFIX_SHORT & HOST_SHORT) | (p = PREFIX_HEADER & HOST_HEADER)
       | (p = PREFIX_CHILD_0 & HOST_CHILD_0) | (p = PREFIX_CHILD_1 & HOST_CHILD_1))
    & (HOST_REPEATS | present != host_table[p])
  ==>
  begin
    host_table[p] := present;
    head_valid := true;
    head.kind := COMMAND_CHANGE;
    head.prefix := p;
    head.present := host_table[p];
    head.sequence := issued;
    issued := issued + 1;
    outstanding := outstanding + 1;
  end;
end;

rule "host pushes a begin or commit"
  HOST_TRANSACTIONS & !head_valid & issued < COMMAND_LIMIT & outstanding < OUTSTANDING_LIMIT
==>
begin
  head_valid := true;
  if host_open then head.kind := COMMAND_COMMIT; else head.kind := COMMAND_BEGIN; endif;
  head.prefix := 0;
  head.present := false;
  head.sequence := issued;
  host_open := !host_open;
  issued := issued + 1;
  outstanding := outstanding + 1;
end;

-- sequence numbers are compared only among outstanding commands, so they restart once none is
rule "host starts a new round of commands"
  issued = COMMAND_LIMIT & outstanding = 0
==>
begin
  issued := 0;
  accept_count := 0;
end;

-- dispatcher

ruleset c : context_t do
  rule "head issues a change"
    head_valid & !head_aside() & context[c].state = CONTEXT_IDLE & !retries_pending()
  ==>
  begin
    issue(c, head);
    head_valid := false;
    undefine head;
  end;
end;

rule "head goes to the waiting set"
  head_valid & head_aside() & waiting_count < WAIT_ENTRIES
==>
begin
  waiting[waiting_count].command := head;
  waiting[waiting_count].blocked := false;
  waiting[waiting_count].running := false;
  waiting_count := waiting_count + 1;
  head_valid := false;
  undefine head;
end;

ruleset i : entry_t do
  rule "waiting change finds its lock held"
    examined(i) & waiting[i].command.kind = COMMAND_CHANGE
    & order_busy(waiting[i].command.prefix)
  ==>
  begin
    waiting[i].blocked := true;
  end;

  ruleset c : context_t do
    rule "waiting change issues"
      examined(i) & waiting[i].command.kind = COMMAND_CHANGE
      & !order_busy(waiting[i].command.prefix) & context[c].state = CONTEXT_IDLE
      & !retries_pending()
    ==>
    begin
      issue(c, waiting[i].command);
      remove_entry(i);
    end;
  end;

  rule "fence goes to the publisher"
    examined(i) & waiting[i].command.kind != COMMAND_CHANGE & (!FENCES | !context_busy())
  ==>
  begin
    waiting[i].running := true;
  end;

  rule "publisher carries out a fence"
    i < waiting_count & waiting[i].running
  ==>
  begin
    if waiting[i].command.kind = COMMAND_COMMIT then
      live := pending;
      staged_changes := false;
    endif;
    open := waiting[i].command.kind = COMMAND_BEGIN;
    complete();
    remove_entry(i);
  end;
end;

-- allocator

-- units of different memories may have been freed in different epochs
ruleset m : memory_t do
  rule "grace period ends"
    deferred[m] > 0
  ==>
  begin
    free[m] := free[m] + deferred[m];
    deferred[m] := 0;
  end;
end;

-- contexts

ruleset c : context_t do
  -- a retry is answered again only when the answer can differ
  rule "allocator answers a retried reservation"
    context[c].state = CONTEXT_RESERVE
    & (grantable(c) | retry_due[c]
       | exists m : memory_t do
           context[c].short[m] != counts_short(c, m)
           | (counts_short(c, m) & !owned[m] & (!OWNER_ONLY_WHEN_CHECKED | !owner_blocked(c)))
         end)
  ==>
  begin
    answer(c);
  end;

  rule "context takes its places after its grant"
    context[c].state = CONTEXT_PLACE & place_ready(c)
  ==>
  begin
    if context[c].refused then
      fail(c);
      return;
    endif;
    take_places(c);
    if RESERVE_BEFORE_LOCK then
      context[c].state := CONTEXT_LOCK;
    else
      context[c].state := CONTEXT_WALK;
    endif;
  end;

  -- another change may hold the node as an ancestor lock meanwhile
  rule "context takes its first lock after its grant"
    context[c].state = CONTEXT_LOCK & !held(first_lock(context[c].command.prefix))
  ==>
  begin
    holds[c][first_lock(context[c].command.prefix)] := true;
    context[c].state := CONTEXT_WALK;
  end;

  -- an add links a missing /8 sub-record into the top record at once
  rule "context walks down without locks"
    context[c].state = CONTEXT_WALK
  ==>
  begin
    if !REREAD_AFTER_LOCK then context[c].walk := pending; endif;
    if context[c].command.present & !sub_linked then
      sub_linked := true;
      sub_allocated := true;
      context[c].created_sub := !SUB_RECORD_OFF_CREATED;
    endif;
    context[c].state := CONTEXT_BUILD;
  end;

  -- the target's position word is final under the first lock
  rule "context finds the prefix already as asked"
    context[c].state = CONTEXT_BUILD
    & records[context[c].command.prefix] = context[c].command.present
  ==>
  begin
    give_back_all(c);
    fail(c);
  end;

  -- the deepest node is built from its records, the header of c0 included; the stage-2 share is
  -- known then
  rule "context builds its deepest node"
    context[c].state = CONTEXT_BUILD
    & records[context[c].command.prefix] != context[c].command.present
  ==>
  var p : prefix_t;
  begin
    p := context[c].command.prefix;
    context[c].built := records;
    context[c].built[p] := context[c].command.present;
    if RESERVATIONS & p != PREFIX_SHORT then
      if context[c].built[child_prefix(p)] then take_unit(c, MEMORY_STAGE_2); endif;
      if records[child_prefix(p)] then context[c].freed[MEMORY_STAGE_2] := 1; endif;
      give_back(c, MEMORY_STAGE_2);
    endif;
    if has_second_lock(p) then
      asked[c] := true;
      context[c].state := CONTEXT_ASK;
    else
      context[c].state := CONTEXT_COPY;
    endif;
  end;

  rule "context is granted an ancestor lock"
    context[c].state = CONTEXT_ASK
    & (!GRANT_CHECKS_HOLDER | !held(second_lock(context[c].command.prefix)))
  ==>
  begin
    holds[c][second_lock(context[c].command.prefix)] := true;
    asked[c] := false;
    context[c].state := CONTEXT_COPY;
  end;

  -- s is copied from its newest version, read again after its lock, with the child replaced
  rule "context copies s"
    context[c].state = CONTEXT_COPY
  ==>
  var base : table_t;
      p : prefix_t;
  begin
    p := context[c].command.prefix;
    if REREAD_AFTER_LOCK then base := pending; else base := context[c].walk; endif;
    context[c].edit := base;
    if p = PREFIX_CHILD_0 | p = PREFIX_HEADER then
      context[c].edit[PREFIX_CHILD_0] := context[c].built[PREFIX_CHILD_0];
      context[c].edit[PREFIX_HEADER] := context[c].built[PREFIX_HEADER];
    endif;
    context[c].edit[p] := context[c].command.present;
    if RESERVATIONS then
      if any(context[c].edit) then take_unit(c, MEMORY_STAGE_1); endif;
      if any(base) then context[c].freed[MEMORY_STAGE_1] := 1; endif;
      give_back(c, MEMORY_STAGE_1);
    endif;
    undefine context[c].walk;
    undefine context[c].built;
    context[c].state := CONTEXT_ACCEPT;
  end;

  -- the units of a refused change were never reachable and are freed at once; with reservations
  -- only an add is refused (the root's run limit)
  rule "publisher refuses the edit"
    PUBLISHER_REFUSES & context[c].state = CONTEXT_ACCEPT
    & (!RESERVATIONS | context[c].command.present)
  ==>
  begin
    give_back_all(c);
    if context[c].created_sub then sub_allocated := false; endif;
    fail(c);
  end;

  -- the new root is built from the change's root share, or the share goes back when the pending
  -- root already holds an earlier edit
  rule "publisher accepts the edit"
    context[c].state = CONTEXT_ACCEPT & root_ready(c)
  ==>
  var p : prefix_t;
  begin
    p := context[c].command.prefix;
    for q : prefix_t do
      if q != p then
        assert context[c].edit[q] = accepted[q]
          "a change put back an old version of another change";
      endif;
    end;
    if RESERVATIONS then
      if !root_built then
        if ROOT_SHARE then
          held_budget[MEMORY_ROOT] := held_budget[MEMORY_ROOT] - 1;
          context[c].budget[MEMORY_ROOT] := 0;
        endif;
        free[MEMORY_ROOT] := free[MEMORY_ROOT] - 1;
        spent[MEMORY_ROOT] := spent[MEMORY_ROOT] + 1;
        root_built := true;
      else
        give_back(c, MEMORY_ROOT);
      endif;
    endif;
    accepted[p] := context[c].edit[p];
    context[c].rank := accept_count;
    accept_count := accept_count + 1;
    pending := context[c].edit;
    undefine context[c].edit;
    if context[c].staged then staged_changes := true; endif;
    if !RELEASE_AFTER_RECORDS then release(c); endif;
    context[c].state := CONTEXT_RECORDS;
  end;

  rule "context writes its records and its node writes are done"
    context[c].state = CONTEXT_RECORDS
  ==>
  begin
    records[context[c].command.prefix] := context[c].command.present;
    if !context[c].released then release(c); endif;
    undefine context[c].released;
    if context[c].staged | context[c].published then
      context[c].state := CONTEXT_DONE;
    else
      context[c].state := CONTEXT_FLIP;
    endif;
    undefine context[c].staged;
  end;

  -- one flip publishes every accepted edit, also one whose records are still being written
  rule "publisher flips"
    context[c].state = CONTEXT_FLIP
  ==>
  begin
    assert !staged_changes "a change inside a transaction was published before its commit";
    live := pending;
    for d : context_t do
      if RESERVATIONS & context[d].state = CONTEXT_RECORDS & !context[d].published then
        publish(d);
      endif;
      if context[d].state = CONTEXT_FLIP then
        if RESERVATIONS then publish(d); endif;
        context[d].state := CONTEXT_DONE;
      endif;
    end;
    if RESERVATIONS then
      assert root_built "a flip without a new root";
      deferred[MEMORY_ROOT] := deferred[MEMORY_ROOT] + 1;
      spent[MEMORY_ROOT] := spent[MEMORY_ROOT] - 1;
      root_built := false;
    endif;
  end;

  -- the engine reports contexts done in the order the publisher accepted their edits
  rule "context completes"
    context[c].state = CONTEXT_DONE
    & (!DONE_IN_ACCEPT_ORDER | (context[c].failed & !FAILED_IN_DONE_ORDER)
       | forall d : context_t do
           (context[d].state = CONTEXT_RECORDS | context[d].state = CONTEXT_FLIP
            | context[d].state = CONTEXT_DONE) -> context[d].rank >= context[c].rank
         end)
  ==>
  var n : node_t;
  begin
    n := node_of(context[c].command.prefix);
    for d : context_t do
      if d != c & context[d].state != CONTEXT_IDLE then
        assert !(node_of(context[d].command.prefix) = n
                 & context[d].command.sequence < context[c].command.sequence)
          "changes of one node completed out of command order";
      endif;
    end;
    for j : entry_t do
      if j < waiting_count then
        assert !(waiting[j].command.kind = COMMAND_CHANGE
                 & node_of(waiting[j].command.prefix) = n
                 & waiting[j].command.sequence < context[c].command.sequence)
          "changes of one node completed out of command order";
      endif;
    end;
    complete();
    undefine context[c];
    context[c].state := CONTEXT_IDLE;
  end;
end;

invariant "a node lock has at most one holder"
  forall n : node_t do
    forall c : context_t do
      forall d : context_t do
        (c != d & holds[c][n]) -> !holds[d][n]
      end
    end
  end;

invariant "a node has at most one change in its order"
  forall n : node_t do
    forall c : context_t do
      forall d : context_t do
        (c != d & places[c][n]) -> !places[d][n]
      end
    end
  end;

invariant "an idle context holds no lock"
  forall c : context_t do
    context[c].state = CONTEXT_IDLE -> forall n : node_t do !holds[c][n] & !places[c][n] end
  end;

invariant "no lock is held while a reservation waits"
  !RESERVE_BEFORE_LOCK
  | forall c : context_t do
      (context[c].state = CONTEXT_RESERVE | context[c].state = CONTEXT_PLACE) -> !holds_any(c)
    end;

invariant "no lock is held while the publisher waits for root units"
  forall c : context_t do context[c].state = CONTEXT_ACCEPT -> root_ready(c) end;

invariant "the live version holds every published change"
  staged_changes | (exists c : context_t do
                      context[c].state = CONTEXT_RECORDS | context[c].state = CONTEXT_FLIP
                    end)
  | forall p : prefix_t do live[p] = accepted[p] end;

invariant "reserved units are free"
  forall m : memory_t do held_budget[m] <= free[m] end;

invariant "free plus deferred plus taken units equals the pool"
  !RESERVATIONS
  | forall m : memory_t do free[m] + deferred[m] + spent[m] + occupied(m) = pool(m) end;

invariant "held budget and taken units are those of the contexts"
  !RESERVATIONS
  | forall m : memory_t do
      held_budget[m] = budget_held(m) & spent[m] = units_taken(m)
    end;

invariant "the published table and the charged growth leave the reserve whole"
  !RESERVATIONS
  | forall m : memory_t do occupied(m) + charged[m] + reserve(m) <= pool(m) end;

invariant "a linked /8 sub-record is allocated"
  sub_linked -> sub_allocated;

liveness "every command completes"
  outstanding = 0;

cover "two changes under one /16 hold sibling clusters"
  !HOST_CHILD_0 | !HOST_CHILD_1
  | exists c : context_t do
      exists d : context_t do
        holds[c][NODE_C0] & holds[d][NODE_C1]
      end
    end;

cover "a header change and a change inside its child meet"
  !HOST_HEADER | !HOST_CHILD_0
  | exists c : context_t do
      context[c].state != CONTEXT_IDLE & context[c].command.prefix = PREFIX_HEADER
      & exists j : entry_t do
          j < waiting_count & waiting[j].command.kind = COMMAND_CHANGE
          & waiting[j].command.prefix = PREFIX_CHILD_0
        end
    end;

-- a stage-1 pool of two units admits one add of s at a time
cover "two changes create s"
  !HOST_CHILD_0 | !HOST_CHILD_1 | (RESERVATIONS & POOL_STAGE_1 < 3)
  | (forall p : prefix_t do !pending[p] end)
    & forall c : context_t do
        context[c].state = CONTEXT_ASK & context[c].command.present
      end;

cover "a change waits on a cluster that another change removes"
  !HOST_CHILD_0
  | exists c : context_t do
      context[c].state = CONTEXT_ACCEPT
      & context[c].command.prefix = PREFIX_CHILD_0 & !context[c].command.present
      & exists j : entry_t do
          j < waiting_count & waiting[j].command.kind = COMMAND_CHANGE
          & in_order(waiting[j].command.prefix, NODE_C0)
        end
    end;

cover "a change issued before a begin is still running when the begin is pushed"
  !HOST_TRANSACTIONS
  | (head_valid & head.kind = COMMAND_BEGIN & context_busy());

cover "the waiting set is full and the head waits"
  OUTSTANDING_LIMIT <= WAIT_ENTRIES
  | head_valid & head_aside() & waiting_count = WAIT_ENTRIES;

cover "a reservation waits for a grace period holding nothing but its place"
  !RESERVATIONS
  | exists c : context_t do
      context[c].state = CONTEXT_RESERVE & !grantable(c)
      & exists m : memory_t do deferred[m] > 0 end
    end;

cover "another change holds the first lock of a waiting reservation as an ancestor lock"
  !RESERVATIONS | !HOST_SHORT
  | exists c : context_t do
      context[c].state = CONTEXT_RESERVE & held(first_lock(context[c].command.prefix))
    end;

cover "a header change waits for its reservation with a change of s or c0 behind it"
  !RESERVATIONS | !HOST_HEADER
  | exists c : context_t do
      context[c].state = CONTEXT_RESERVE & context[c].command.prefix = PREFIX_HEADER
      & exists j : entry_t do
          j < waiting_count & waiting[j].command.kind = COMMAND_CHANGE
          & (waiting[j].command.prefix = PREFIX_SHORT | waiting[j].command.prefix = PREFIX_CHILD_0)
        end
    end;

cover "an owner holds back a later reservation"
  !RESERVATIONS
  | exists c : context_t do
      context[c].state = CONTEXT_RESERVE & !owner_blocked(c)
      & exists d : context_t do
          d != c & context[d].state = CONTEXT_RESERVE & owner_blocked(d)
        end
    end;

cover "a root share waits for a deferred root unit"
  !RESERVATIONS
  | exists c : context_t do
      context[c].state = CONTEXT_RESERVE & counts_short(c, MEMORY_ROOT)
      & deferred[MEMORY_ROOT] > 0
    end;

cover "an add fails with CAPACITY"
  !RESERVATIONS
  | exists c : context_t do context[c].state = CONTEXT_DONE & context[c].refused end;

cover "a delete is granted while an add of its memory would fail with CAPACITY"
  !RESERVATIONS
  | exists c : context_t do
      context[c].state = CONTEXT_LOCK & !context[c].command.present
      & exists p : prefix_t do capacity_short(p) end
    end;

cover "a change without an edit waits for an earlier change of its node"
  !HOST_REPEATS
  | exists c : context_t do
      exists d : context_t do
        context[c].state = CONTEXT_DONE & context[c].failed
        & context[d].state = CONTEXT_FLIP
        & node_of(context[d].command.prefix) = node_of(context[c].command.prefix)
      end
    end;

cover "an add that the publisher may refuse linked the /8 sub-record"
  !PUBLISHER_REFUSES
  | exists c : context_t do
      context[c].state = CONTEXT_ACCEPT & context[c].command.present
      & sub_linked & !accepted[PREFIX_SHORT] & !accepted[PREFIX_HEADER]
      & !accepted[PREFIX_CHILD_0] & !accepted[PREFIX_CHILD_1]
    end;
