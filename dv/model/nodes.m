const
  CONTEXT_COUNT : 2;
  WAIT_ENTRIES : 2;
  COMMAND_LIMIT : 4;
  OUTSTANDING_LIMIT : 3;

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

  -- prefixes and commands the host may issue
  HOST_SHORT : true;
  HOST_HEADER : true;
  HOST_CHILD_0 : true;
  HOST_CHILD_1 : true;
  HOST_TRANSACTIONS : false;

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

type
  context_t : scalarset(CONTEXT_COUNT);
  prefix_t : 0 .. PREFIX_COUNT - 1;
  node_t : 0 .. NODE_COUNT - 1;
  entry_t : 0 .. WAIT_ENTRIES - 1;
  entry_level_t : 0 .. WAIT_ENTRIES;
  sequence_t : 0 .. COMMAND_LIMIT;
  outstanding_t : 0 .. OUTSTANDING_LIMIT;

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

  -- dispatcher
  head_valid : boolean;
  head : command_t;
  waiting : array [entry_t] of entry_state_t;
  waiting_count : entry_level_t;
  open : boolean;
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

function held(n : node_t) : boolean;
begin
  return exists c : context_t do holds[c][n] end;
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

function same_lock(a : command_t; b : command_t) : boolean;
begin
  return a.kind = COMMAND_CHANGE & b.kind = COMMAND_CHANGE
    & first_lock(a.prefix) = first_lock(b.prefix);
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
  if held(first_lock(head.prefix)) | asked_for(first_lock(head.prefix)) then return true; endif;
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

procedure issue(c : context_t; command : command_t);
begin
  context[c].state := CONTEXT_WALK;
  context[c].command := command;
  context[c].staged := open;
  context[c].released := false;
  holds[c][first_lock(command.prefix)] := true;
end;

procedure release(c : context_t);
begin
  for n : node_t do holds[c][n] := false; end;
  context[c].released := true;
  if WAKE_ON_RELEASE then
    for j : entry_t do
      if j < waiting_count then waiting[j].blocked := false; endif;
    end;
  endif;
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
    for n : node_t do holds[c][n] := false; end;
    asked[c] := false;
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
end;

-- host

ruleset p : prefix_t do
  rule "host pushes a route change"
    !head_valid & issued < COMMAND_LIMIT & outstanding < OUTSTANDING_LIMIT
    & ((p = PREFIX_SHORT & HOST_SHORT) | (p = PREFIX_HEADER & HOST_HEADER)
       | (p = PREFIX_CHILD_0 & HOST_CHILD_0) | (p = PREFIX_CHILD_1 & HOST_CHILD_1))
  ==>
  begin
    host_table[p] := !host_table[p];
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
    head_valid & !head_aside() & context[c].state = CONTEXT_IDLE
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
    & held(first_lock(waiting[i].command.prefix))
  ==>
  begin
    waiting[i].blocked := true;
  end;

  ruleset c : context_t do
    rule "waiting change issues"
      examined(i) & waiting[i].command.kind = COMMAND_CHANGE
      & !held(first_lock(waiting[i].command.prefix)) & context[c].state = CONTEXT_IDLE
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

-- contexts

ruleset c : context_t do
  rule "context walks down without locks"
    context[c].state = CONTEXT_WALK
  ==>
  begin
    if !REREAD_AFTER_LOCK then context[c].walk := pending; endif;
    context[c].state := CONTEXT_BUILD;
  end;

  -- the deepest node is built from its records, the header of c0 included
  rule "context builds its deepest node"
    context[c].state = CONTEXT_BUILD
  ==>
  begin
    context[c].built := records;
    context[c].built[context[c].command.prefix] := context[c].command.present;
    if has_second_lock(context[c].command.prefix) then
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
    undefine context[c].walk;
    undefine context[c].built;
    context[c].state := CONTEXT_ACCEPT;
  end;

  rule "publisher accepts the edit"
    context[c].state = CONTEXT_ACCEPT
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
    if context[c].staged then
      context[c].state := CONTEXT_DONE;
    else
      context[c].state := CONTEXT_FLIP;
    endif;
    undefine context[c].staged;
  end;

  rule "publisher flips"
    context[c].state = CONTEXT_FLIP
  ==>
  begin
    assert !staged_changes "a change inside a transaction was published before its commit";
    live := pending;
    for d : context_t do
      if context[d].state = CONTEXT_FLIP then context[d].state := CONTEXT_DONE; endif;
    end;
  end;

  -- the engine reports contexts done in the order the publisher accepted their edits
  rule "context completes"
    context[c].state = CONTEXT_DONE
    & (!DONE_IN_ACCEPT_ORDER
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

invariant "an idle context holds no lock"
  forall c : context_t do
    context[c].state = CONTEXT_IDLE -> forall n : node_t do !holds[c][n] end
  end;

invariant "the live version holds every published change"
  staged_changes | (exists c : context_t do
                      context[c].state = CONTEXT_RECORDS | context[c].state = CONTEXT_FLIP
                    end)
  | forall p : prefix_t do live[p] = accepted[p] end;

liveness "every command completes"
  outstanding = 0;

cover "two changes under one /16 hold sibling clusters"
  exists c : context_t do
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

cover "two changes create s"
  !HOST_CHILD_0 | !HOST_CHILD_1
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
          & first_lock(waiting[j].command.prefix) = NODE_C0
        end
    end;

cover "a change issued before a begin is still running when the begin is pushed"
  !HOST_TRANSACTIONS
  | (head_valid & head.kind = COMMAND_BEGIN & context_busy());

cover "the waiting set is full and the head waits"
  head_valid & head_aside() & waiting_count = WAIT_ENTRIES;
