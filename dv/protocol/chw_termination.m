-- Termination protocol of the timestep barrier, 2x2 mesh with the host
--
-- Every message of the protocol is a variable and every hop or crossing is a
-- rule, so any latency and any interleaving of the clock domains is explored.
-- A state that meets a message it does not expect stops with an error.

const
  CORES: 4;
  HOST: 4;
  PARTICIPANTS: 5;
  NODES: 4;
  STEPS: 3;
  FLITS_PER_STEP: 1;
  RESET_CORE: 3;
  RESETS: 1;
  ENABLE_WRITES: 1;

  FLIT_MAX: 5;
  SUM_MAX: 10;

type
  participant_t: 0..PARTICIPANTS-1;
  core_t: 0..CORES-1;
  node_t: 0..NODES-1;
  step_t: 0..STEPS;
  flit_step_t: 0..STEPS-1;
  parity_t: 0..1;
  sent_t: 0..FLITS_PER_STEP;
  flit_count_t: 0..FLIT_MAX;
  sum_count_t: 0..SUM_MAX;

  leaf_state_t: enum {
    LEAF_WAIT,
    LEAF_INTEGRATE,
    LEAF_INJECT,
    LEAF_DONE,
    LEAF_STOPPED
  };

  leaf_t: record
    state: leaf_state_t;
    step: step_t;
    done: boolean;
    sent: sent_t;
    delivered: flit_count_t;
    enabled: boolean;
  end;

  status_t: record
    valid: boolean;
    step: step_t;
    done: boolean;
    sent: sent_t;
  end;

  release_kind_t: enum {
    KIND_RELEASE,
    KIND_STOP
  };

  release_t: record
    valid: boolean;
    kind: release_kind_t;
    step: step_t;
    delivered: flit_count_t;
    enabled: boolean;
  end;

  flit_t: record
    valid: boolean;
    step: flit_step_t;
  end;

  counts_t: record
    expected: sum_count_t;
    drained: sent_t;
    received: flit_count_t;
    delivered: flit_count_t;
  end;

  down_kind_t: enum {
    DOWN_TOKEN,
    DOWN_RELEASE,
    DOWN_STOP
  };

  down_t: record
    valid: boolean;
    kind: down_kind_t;
    step: step_t;
  end;

  sum_t: record
    valid: boolean;
    done: boolean;
    expected: sum_count_t;
    received: sum_count_t;
  end;

  node_state_t: record
    started: boolean;
    stopped: boolean;
    step: step_t;
    sum: sum_t;
  end;

  host_output_t: record
    step: step_t;
    known: boolean;
    delivered: flit_count_t;
    written: flit_count_t;
  end;

var
  -- participants
  leaf: array [participant_t] of leaf_t;
  inbox: array [core_t] of array [parity_t] of flit_count_t;
  host_output: host_output_t;

  -- crossings between a participant and its tile
  node_status: array [participant_t] of status_t;
  node_leaf_release: array [participant_t] of release_t;
  release_open: array [core_t] of boolean;
  outbound: array [participant_t] of array [0..FLITS_PER_STEP-1] of flit_t;
  inbound: array [participant_t] of array [flit_step_t] of flit_count_t;

  -- flit copies in the network, by destination and step
  network: array [participant_t] of array [flit_step_t] of flit_count_t;

  -- mesh side of each network interface
  counts: array [participant_t] of counts_t;
  core_enable: array [core_t] of boolean;
  core_enable_pending: array [core_t] of boolean;

  -- barrier tree
  node: array [node_t] of node_state_t;
  parent_child_down: array [node_t] of down_t;
  child_waited: array [node_t] of boolean;
  root_previous: sum_t;
  run_started: boolean;

  -- environment, and the rounds started since anything else last changed
  resets_left: 0..RESETS;
  quiet_rounds: 0..2;
  enable_writes_left: 0..ENABLE_WRITES;

-- topology

function tile_of(p: participant_t): node_t;
begin
  if p = HOST then
    return 0;
  endif;
  return p;
end;

function parent_of(n: node_t): node_t;
begin
  if n = 3 then
    return 2;
  endif;
  return 0;
end;

function is_child(c: node_t; n: node_t): boolean;
begin
  return c != 0 & parent_of(c) = n;
end;

-- Two participants send. The host's beat is a multicast to the core on the
-- root's tile and to the core that can be reset, at the far end of the tree.
-- That core sends a multicast to its parent's core and to the host port. The
-- other cores only receive and report.
function emits(p: participant_t): boolean;
begin
  return p = HOST | p = RESET_CORE;
end;

function destined(p: participant_t; d: participant_t): boolean;
begin
  if p = HOST then
    return d = 0 | d = RESET_CORE;
  endif;
  if p = RESET_CORE then
    return d = parent_of(RESET_CORE) | d = HOST;
  endif;
  return false;
end;

function parity(s: step_t): parity_t;
begin
  return s % 2;
end;

function previous_parity(s: step_t): parity_t;
begin
  return (s + 1) % 2;
end;

-- mesh-side view of a participant

function participant_enabled(p: participant_t): boolean;
begin
  if p = HOST then
    return true;
  endif;
  return core_enable[p];
end;

-- A disabled core counts as done only once it has taken the release of the
-- step and its record shows that step done, that is once its discard walk has
-- ended. Without that, a slow disabled core lets the next release reach the
-- node while the handshake still holds the previous one, or while its walk
-- still clears the buffer that the next step's flits go to.
function participant_done(p: participant_t): boolean;
begin
  if !participant_enabled(p) then
    return !node_leaf_release[p].valid & !release_open[p];
  endif;
  if !node_status[p].valid then
    return false;
  endif;
  return node_status[p].step = node[tile_of(p)].step
       & node_status[p].done
       & counts[p].drained = node_status[p].sent;
end;

function tile_done(n: node_t): boolean;
begin
  return forall p: participant_t do
    tile_of(p) = n -> participant_done(p)
  endforall;
end;

function tile_sum(n: node_t): sum_t;
var
  total: sum_t;
begin
  total.valid := true;
  total.done := true;
  total.expected := 0;
  total.received := 0;
  for p: participant_t do
    if tile_of(p) = n then
      total.done := total.done & participant_done(p);
      total.expected := total.expected + counts[p].expected;
      total.received := total.received + counts[p].received;
    endif;
  endfor;
  return total;
end;

function children_free(n: node_t): boolean;
begin
  return forall c: node_t do
    is_child(c, n) -> !parent_child_down[c].valid
  endforall;
end;

function children_waited(n: node_t): boolean;
begin
  return exists c: node_t do
    is_child(c, n) & child_waited[c]
  endexists;
end;

-- checks on the flits themselves

function flits_of_step_left(s: flit_step_t): boolean;
begin
  return exists p: participant_t do
    network[p][s] > 0
    | exists i: 0..FLITS_PER_STEP-1 do
        outbound[p][i].valid & outbound[p][i].step = s
      endexists
  endexists;
end;

-- The inbox writes a flit into the buffer of its parity. That buffer must not
-- be one that integrate has still to read for an older step.
function core_accepts(c: core_t; s: flit_step_t): boolean;
begin
  switch leaf[c].state
  case LEAF_WAIT:
    return node_leaf_release[c].valid & node_leaf_release[c].step = s;
  case LEAF_INTEGRATE:
    return leaf[c].step = s | leaf[c].step = s + 1;
  case LEAF_DONE:
    return leaf[c].step = s | leaf[c].step + 1 = s;
  case LEAF_STOPPED:
    return leaf[c].step = s + 1;
  endswitch;
  return false;
end;

-- release reaching a barrier node

procedure node_release(n: node_t; kind: down_kind_t; s: step_t);
begin
  if node[n].sum.valid | children_waited(n) then
    error "release reached a node in the middle of a round";
  endif;
  if node[n].stopped then
    error "release reached a stopped node";
  endif;

  quiet_rounds := 0;
  node[n].started := true;
  node[n].step := s;
  node[n].stopped := kind = DOWN_STOP;

  for p: participant_t do
    if tile_of(p) = n then
      if p != HOST then
        core_enable[p] := core_enable_pending[p];
      endif;

      if node_leaf_release[p].valid then
        error "release overran the previous one at the leaf";
      endif;
      node_leaf_release[p].valid := true;
      if kind = DOWN_STOP then
        node_leaf_release[p].kind := KIND_STOP;
      else
        node_leaf_release[p].kind := KIND_RELEASE;
      endif;
      node_leaf_release[p].step := s;
      node_leaf_release[p].delivered := counts[p].delivered;
      node_leaf_release[p].enabled := participant_enabled(p);
      if p != HOST then
        release_open[p] := kind = DOWN_RELEASE;
      endif;

      counts[p].expected := 0;
      counts[p].drained := 0;
      counts[p].received := 0;
      counts[p].delivered := 0;
    endif;
  endfor;

  for c: node_t do
    if is_child(c, n) then
      parent_child_down[c].valid := true;
      parent_child_down[c].kind := kind;
      parent_child_down[c].step := s;
    endif;
  endfor;
end;

procedure push_flits(p: participant_t; flits: sent_t);
begin
  for i: 0..FLITS_PER_STEP-1 do
    if i < flits then
      if outbound[p][i].valid then
        error "outbound FIFO overflow";
      endif;
      outbound[p][i].valid := true;
      outbound[p][i].step := leaf[p].step;
    endif;
  endfor;
  leaf[p].sent := flits;
end;

startstate "reset"
begin
  for p: participant_t do
    leaf[p].state := LEAF_WAIT;
    leaf[p].step := 0;
    leaf[p].done := false;
    leaf[p].sent := 0;
    undefine leaf[p].delivered;
    leaf[p].enabled := true;

    undefine node_status[p];
    node_status[p].valid := false;
    undefine node_leaf_release[p];
    node_leaf_release[p].valid := false;

    for i: 0..FLITS_PER_STEP-1 do
      undefine outbound[p][i];
      outbound[p][i].valid := false;
    endfor;
    for s: flit_step_t do
      network[p][s] := 0;
      inbound[p][s] := 0;
    endfor;

    counts[p].expected := 0;
    counts[p].drained := 0;
    counts[p].received := 0;
    counts[p].delivered := 0;
  endfor;

  for c: core_t do
    for q: parity_t do
      inbox[c][q] := 0;
    endfor;
    release_open[c] := false;
    core_enable[c] := true;
    core_enable_pending[c] := true;
  endfor;

  host_output.step := 0;
  host_output.known := false;
  undefine host_output.delivered;
  host_output.written := 0;

  for n: node_t do
    node[n].started := false;
    node[n].stopped := false;
    node[n].step := 0;
    undefine node[n].sum;
    node[n].sum.valid := false;
    undefine parent_child_down[n];
    parent_child_down[n].valid := false;
    child_waited[n] := false;
  endfor;

  undefine root_previous;
  root_previous.valid := false;
  run_started := false;
  resets_left := RESETS;
  enable_writes_left := ENABLE_WRITES;
  quiet_rounds := 0;
end;

-- run start, the release of step 0

rule "run start"
  !run_started
==>
begin
  run_started := true;
  node_release(0, DOWN_RELEASE, 0);
end;

-- root rounds

-- A round that latches a tile that is not done can neither close the step
-- nor help the next round close it. We drop it where it stands, which only
-- lets the next round start earlier than the hardware would.
procedure round_abandon();
begin
  for n: node_t do
    undefine node[n].sum;
    node[n].sum.valid := false;
    child_waited[n] := false;
    if parent_child_down[n].valid & parent_child_down[n].kind = DOWN_TOKEN then
      undefine parent_child_down[n];
      parent_child_down[n].valid := false;
    endif;
  endfor;
  undefine root_previous;
  root_previous.valid := false;
end;

-- A finished sum is added into its parent at once. Its value was fixed when
-- the token passed and the root may end the round at any later time, so the
-- upward registers add no behaviour.
procedure sum_up(n: node_t);
var
  child: node_t;
  parent: node_t;
begin
  child := n;
  while child != 0 & node[child].sum.valid & !children_waited(child) do
    parent := parent_of(child);
    if !child_waited[child] | !node[parent].sum.valid then
      error "sum reached a parent that was not waiting for it";
    endif;
    node[parent].sum.expected := node[parent].sum.expected + node[child].sum.expected;
    node[parent].sum.received := node[parent].sum.received + node[child].sum.received;
    child_waited[child] := false;
    undefine node[child].sum;
    node[child].sum.valid := false;
    child := parent;
  end;
end;

procedure token_passes(n: node_t);
var
  latched: sum_t;
begin
  latched := tile_sum(n);
  if !latched.done then
    round_abandon();
    return;
  endif;
  node[n].sum := latched;
  for c: node_t do
    if is_child(c, n) then
      parent_child_down[c].valid := true;
      parent_child_down[c].kind := DOWN_TOKEN;
      undefine parent_child_down[c].step;
      child_waited[c] := true;
    endif;
  endfor;
  sum_up(n);
end;

function round_may_start(): boolean;
begin
  return run_started
       & !node[0].stopped
       & quiet_rounds < 2
       & children_free(0);
end;

procedure root_round_start();
begin
  quiet_rounds := quiet_rounds + 1;
  token_passes(0);
end;

-- A round that would be dropped at the root itself is not started.
rule "root starts a round"
  !node[0].sum.valid & round_may_start() & tile_done(0)
==>
begin
  root_round_start();
end;

rule "root ends a round"
  node[0].sum.valid & !children_waited(0) & children_free(0)
==>
var
  current: sum_t;
  closing: step_t;
begin
  current := node[0].sum;
  undefine node[0].sum;
  node[0].sum.valid := false;

  if current.expected = current.received
     & root_previous.valid
     & root_previous.expected = current.expected
     & root_previous.received = current.received then
    closing := node[0].step;
    assert !flits_of_step_left(closing) "step closed with one of its flits unaccepted";
    undefine root_previous;
    root_previous.valid := false;
    if closing + 1 < STEPS then
      node_release(0, DOWN_RELEASE, closing + 1);
    else
      node_release(0, DOWN_STOP, closing + 1);
    endif;
  else
    if current.expected = current.received then
      root_previous := current;
    else
      undefine root_previous;
      root_previous.valid := false;
    endif;
    if round_may_start() then
      root_round_start();
    endif;
  endif;
end;

-- tree hops

ruleset n: node_t do
  rule "node takes a message from its parent"
    n != 0 & parent_child_down[n].valid & children_free(n)
  ==>
  var
    message: down_t;
  begin
    message := parent_child_down[n];
    undefine parent_child_down[n];
    parent_child_down[n].valid := false;

    if message.kind = DOWN_TOKEN then
      if !node[n].started | node[n].stopped then
        error "token reached a node outside a run";
      endif;
      if node[n].sum.valid | children_waited(n) then
        error "token reached a node in the middle of a round";
      endif;
      token_passes(n);
    else
      node_release(n, message.kind, message.step);
    endif;
  end;
end;

-- leaf status record, four-phase crossing

-- A transfer lands the leaf's current values at once. The node's copy can still
-- lag the leaf by any time, and a transfer that would carry the value the node
-- already holds is left out, because it changes nothing there. The copy of a
-- participant that sends no flits is updated with the leaf, because its lag
-- would only delay a done that nothing races with.
procedure status_transfer(p: participant_t);
begin
  node_status[p].valid := true;
  node_status[p].step := leaf[p].step;
  node_status[p].done := leaf[p].done;
  node_status[p].sent := leaf[p].sent;
  if p != HOST then
    if node_status[p].step = node[tile_of(p)].step & node_status[p].done then
      release_open[p] := false;
    endif;
  endif;
end;

ruleset p: participant_t do
  rule "status reaches the node"
    emits(p)
    & leaf[p].state != LEAF_STOPPED
    & !(node_status[p].valid
        & node_status[p].step = leaf[p].step
        & node_status[p].done = leaf[p].done
        & node_status[p].sent = leaf[p].sent)
  ==>
  begin
    quiet_rounds := 0;
    status_transfer(p);
  end;
end;

-- host output stream

-- The end-of-step word follows the last flit the release reported at once.
procedure host_end_of_step();
begin
  if host_output.known & host_output.written = host_output.delivered then
    assert network[HOST][host_output.step] = 0 & inbound[HOST][host_output.step] = 0
      "end-of-step word written with a flit of its step still on its way";
    host_output.step := host_output.step + 1;
    host_output.known := false;
    undefine host_output.delivered;
    host_output.written := 0;
  endif;
end;

-- release handshake into the leaf

ruleset p: participant_t do
  rule "release reaches a leaf in mid-step"
    node_leaf_release[p].valid
    & (leaf[p].state = LEAF_INTEGRATE | leaf[p].state = LEAF_INJECT)
    & leaf[p].enabled
  ==>
  begin
    error "release reached an enabled leaf before it was done";
  end;
end;

rule "host takes a release"
  node_leaf_release[HOST].valid
  & (leaf[HOST].state = LEAF_WAIT | leaf[HOST].state = LEAF_DONE)
  & (node_leaf_release[HOST].step = 0
     | (host_output.step + 1 = node_leaf_release[HOST].step & !host_output.known))
==>
var
  message: release_t;
begin
  quiet_rounds := 0;
  message := node_leaf_release[HOST];
  undefine node_leaf_release[HOST];
  node_leaf_release[HOST].valid := false;

  if message.step > 0 then
    host_output.known := true;
    host_output.delivered := message.delivered;
    host_end_of_step();
  endif;
  leaf[HOST].step := message.step;
  leaf[HOST].done := false;
  leaf[HOST].sent := 0;
  if message.kind = KIND_STOP then
    leaf[HOST].state := LEAF_STOPPED;
  else
    leaf[HOST].state := LEAF_INJECT;
  endif;
end;

-- core sequencer

function inbox_complete(c: core_t): boolean;
begin
  return inbox[c][previous_parity(leaf[c].step)] = leaf[c].delivered;
end;

-- Integrate, update and emit run as one step. Only the push of the flits
-- into the outbound FIFO and the done flag are seen outside the core.
procedure core_step(c: core_t; flits: sent_t);
begin
  if leaf[c].step > 0 then
    assert network[c][leaf[c].step - 1] = 0 & inbound[c][leaf[c].step - 1] = 0
      "integrate started with a flit of the previous step still on its way";
  endif;
  inbox[c][previous_parity(leaf[c].step)] := 0;
  undefine leaf[c].delivered;
  push_flits(c, flits);
  leaf[c].done := true;
  leaf[c].state := LEAF_DONE;
end;

-- A core whose inbox is already complete runs its step in the same rule that
-- takes the release. Waiting in between would show nothing new outside.
ruleset c: core_t; flits: sent_t do
  rule "core takes a release"
    node_leaf_release[c].valid
    & (leaf[c].state = LEAF_WAIT | leaf[c].state = LEAF_DONE)
    & (flits = 0
       | (node_leaf_release[c].kind = KIND_RELEASE
          & node_leaf_release[c].enabled
          & emits(c)
          & inbox[c][previous_parity(node_leaf_release[c].step)]
            = node_leaf_release[c].delivered))
  ==>
  var
    message: release_t;
  begin
    quiet_rounds := 0;
    message := node_leaf_release[c];
    undefine node_leaf_release[c];
    node_leaf_release[c].valid := false;

    leaf[c].step := message.step;
    leaf[c].done := false;
    leaf[c].sent := 0;
    leaf[c].enabled := message.enabled;
    leaf[c].delivered := message.delivered;
    if message.kind = KIND_STOP then
      leaf[c].state := LEAF_STOPPED;
    else
      leaf[c].state := LEAF_INTEGRATE;
      if inbox_complete(c) then
        core_step(c, flits);
      endif;
      if !emits(c) then
        status_transfer(c);
      endif;
    endif;
  end;

  rule "core runs its step"
    leaf[c].state = LEAF_INTEGRATE
    & inbox_complete(c)
    & ((leaf[c].enabled & emits(c)) | flits = 0)
  ==>
  begin
    quiet_rounds := 0;
    core_step(c, flits);
    if !emits(c) then
      status_transfer(c);
    endif;
  end;
end;

ruleset c: core_t do
  rule "inbox holds more flits than were delivered"
    leaf[c].state = LEAF_INTEGRATE
    & inbox[c][previous_parity(leaf[c].step)] > leaf[c].delivered
  ==>
  begin
    error "inbox holds more flits than the release reported";
  end;
end;

-- core reset and core enable, on one core

rule "core reset"
  resets_left > 0 & run_started & !node[0].stopped
==>
begin
  quiet_rounds := 0;
  resets_left := resets_left - 1;

  leaf[RESET_CORE].state := LEAF_WAIT;
  leaf[RESET_CORE].step := 0;
  leaf[RESET_CORE].done := false;
  leaf[RESET_CORE].sent := 0;
  undefine leaf[RESET_CORE].delivered;
  leaf[RESET_CORE].enabled := false;
  for q: parity_t do
    inbox[RESET_CORE][q] := 0;
  endfor;

  -- both crossings return to idle and both FIFOs restart empty
  undefine node_leaf_release[RESET_CORE];
  node_leaf_release[RESET_CORE].valid := false;
  release_open[RESET_CORE] := false;
  for i: 0..FLITS_PER_STEP-1 do
    undefine outbound[RESET_CORE][i];
    outbound[RESET_CORE][i].valid := false;
  endfor;
  for s: flit_step_t do
    inbound[RESET_CORE][s] := 0;
  endfor;

  -- mesh side
  counts[RESET_CORE].delivered := 0;
  core_enable[RESET_CORE] := false;
  core_enable_pending[RESET_CORE] := false;
end;

rule "host writes the core enable"
  enable_writes_left > 0 & run_started & !node[0].stopped
==>
begin
  quiet_rounds := 0;
  enable_writes_left := enable_writes_left - 1;
  core_enable_pending[RESET_CORE] := !core_enable_pending[RESET_CORE];
end;

-- host input stream, TREADY high only in LEAF_INJECT

ruleset flits: sent_t do
  rule "host takes its beats and the end-of-step marker"
    leaf[HOST].state = LEAF_INJECT
    & (emits(HOST) | flits = 0)
  ==>
  begin
    quiet_rounds := 0;
    push_flits(HOST, flits);
    leaf[HOST].done := true;
    leaf[HOST].state := LEAF_DONE;
  end;
end;

ruleset s: flit_step_t do
  rule "host output takes a flit"
    inbound[HOST][s] > 0
    & s = host_output.step
    & !(host_output.known & host_output.written = host_output.delivered)
  ==>
  begin
    quiet_rounds := 0;
    inbound[HOST][s] := inbound[HOST][s] - 1;
    host_output.written := host_output.written + 1;
    host_end_of_step();
  end;

  rule "flit reaches the host output after its end-of-step word"
    inbound[HOST][s] > 0 & s < host_output.step
  ==>
  begin
    error "flit reached the host output after its end-of-step word";
  end;
end;

-- flits through the network interfaces and the network

ruleset p: participant_t do
  rule "mesh side drains an outbound flit"
    outbound[p][0].valid
  ==>
  var
    flit: flit_t;
  begin
    quiet_rounds := 0;
    flit := outbound[p][0];
    for i: 0..FLITS_PER_STEP-1 do
      if i < FLITS_PER_STEP-1 then
        outbound[p][i] := outbound[p][i + 1];
      endif;
    endfor;
    undefine outbound[p][FLITS_PER_STEP-1];
    outbound[p][FLITS_PER_STEP-1].valid := false;

    if node[tile_of(p)].stopped | flit.step != node[tile_of(p)].step then
      error "flit drained outside its own step";
    endif;
    counts[p].drained := counts[p].drained + 1;
    for d: participant_t do
      if destined(p, d) then
        counts[p].expected := counts[p].expected + 1;
        network[d][flit.step] := network[d][flit.step] + 1;
      endif;
    endfor;
  end;

  ruleset s: flit_step_t do
    rule "mesh side takes a flit from the router"
      network[p][s] > 0
      & node[tile_of(p)].started
      & parity(s) = parity(node[tile_of(p)].step)
    ==>
    begin
      quiet_rounds := 0;
      if s != node[tile_of(p)].step then
        error "flit taken from the router in the wrong step";
      endif;
      network[p][s] := network[p][s] - 1;
      counts[p].received := counts[p].received + 1;
      if participant_enabled(p) then
        inbound[p][s] := inbound[p][s] + 1;
        counts[p].delivered := counts[p].delivered + 1;
      endif;
    end;

    rule "inbox accepts a flit"
      p != HOST & inbound[p][s] > 0
    ==>
    begin
      quiet_rounds := 0;
      if !core_accepts(p, s) then
        error "flit accepted by the core in the wrong step";
      endif;
      inbound[p][s] := inbound[p][s] - 1;
      inbox[p][parity(s)] := inbox[p][parity(s)] + 1;
    end;
  end;
end;

-- end of the run

function run_finished(): boolean;
begin
  return (forall n: node_t do
            node[n].stopped
          endforall)
       & (forall p: participant_t do
            leaf[p].state = LEAF_STOPPED
            & !node_leaf_release[p].valid
            & !outbound[p][0].valid
            & forall s: flit_step_t do
                network[p][s] = 0 & inbound[p][s] = 0
              endforall
          endforall)
       & (forall c: core_t do
            inbox[c][previous_parity(leaf[c].step)] = leaf[c].delivered
          endforall)
       & host_output.step = STEPS;
end;

rule "run finished"
  run_finished()
==>
begin
end;

-- The cases below must each be reached, so that a cut in the model that hides
-- one of them fails the run.
cover "the run finishes"
  run_finished();

cover "a release finds a delivered flit still in the crossing"
  exists c: core_t do
    leaf[c].state = LEAF_INTEGRATE & !inbox_complete(c)
  endexists;

cover "the host output waits for a delivered flit"
  host_output.known & host_output.written < host_output.delivered;

cover "an early flit waits in the network"
  exists p: participant_t do
    exists s: flit_step_t do
      network[p][s] > 0 & node[tile_of(p)].step < s
    endexists
  endexists;

cover "the node holds a done status while the flit is still outbound"
  exists p: participant_t do
    node_status[p].valid & node_status[p].done & node_status[p].step = leaf[p].step
    & outbound[p][0].valid
  endexists;

cover "the node holds the status of the previous step"
  exists p: participant_t do
    node_status[p].valid & node[tile_of(p)].started & node_status[p].step < node[tile_of(p)].step
  endexists;

cover "one matching round waits for the second"
  root_previous.valid;

cover "a flit travels to a core in reset or disabled"
  !core_enable[RESET_CORE]
  & exists s: flit_step_t do
      network[RESET_CORE][s] > 0
    endexists;

cover "the reset core is enabled again"
  resets_left = 0 & core_enable[RESET_CORE];

invariant "no step advances while one of its flits is unaccepted"
  forall s: flit_step_t do
    s < node[0].step -> !flits_of_step_left(s)
  endforall;

