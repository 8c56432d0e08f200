-- Goldfield feed handler route and link rules at message level: one feed on lines A and B

-- Every packet holds one cell. A cut-through packet's messages reach the
-- strategy at its good end, since a bad end cancels them. "quiet" stands for
-- an exchange that has finished and whose later packets are all lost, so the
-- liveness properties must hold with the feed handler on its own.

const
  NUM_MESSAGES: 4;
  COUNT_MAX: 2;
  STORE_CELLS: 3;
  RESERVE: 1;
  REQUEST_MAX: 2;
  REQUEST_TRIES: 2;
  ANSWERS: 1;
  HEARTBEATS: true;

type
  Seq: 0..NUM_MESSAGES;
  Count: 1..COUNT_MAX;
  Line: scalarset(2);
  Cells: 0..STORE_CELLS;
  ChainIndex: 0..STORE_CELLS-1;
  Tries: 0..REQUEST_TRIES;

  Route: enum {ROUTE_CUT, ROUTE_STORE};
  GapPhase: enum {GAP_NONE, GAP_WAIT, GAP_REQUESTED};

  Packet: record
    seq: Seq;
    count: Count;
  end;

  -- A copy between its route point and its end
  Copy: record
    valid: boolean;
    route: Route;
    packet: Packet;
  end;

  Chain: record
    length: Cells;
    packet: array [ChainIndex] of Packet;
  end;

  Range: record
    valid: boolean;
    seq: Seq;
    count: Count;
  end;

var
  -- Exchange and lines
  boundary: array [1..NUM_MESSAGES-1] of boolean;
  line_next: array [Line] of Seq;
  copy: array [Line] of Copy;
  quiet: boolean;

  -- Feed state of the decision unit
  expected: Seq;
  claim_end: Seq;
  front: Chain;
  front_end: Seq;
  held: Chain;
  held_start: Seq;
  held_end: Seq;
  standby: Range;
  horizon: Seq;
  gap_phase: GapPhase;
  attempts: Tries;

  free_cells: Cells;

  -- Retransmission server
  request: Range;
  answer: Range;
  answers_left: 0..ANSWERS;

  -- Splitter and strategy
  out_mark: Seq;
  seen: Seq;
  kept: array [0..NUM_MESSAGES-1] of boolean;

-- Exchange

function packet_end(seq: Seq): Seq;
var e: Seq;
begin
  e := NUM_MESSAGES;
  for b := NUM_MESSAGES - 1 to 1 by -1 do
    if b > seq & boundary[b] then
      e := b;
    end;
  end;
  return e;
end;

function last(p: Packet): Seq;
begin
  return p.seq + p.count;
end;

-- Feed state

function in_flight(): boolean;
begin
  return exists l: Line do copy[l].valid & copy[l].route = ROUTE_CUT end;
end;

function covers_expected(p: Packet): boolean;
begin
  return p.seq <= expected & expected < last(p);
end;

function nothing_new(p: Packet): boolean;
begin
  return last(p) <= expected
       | (front.length > 0 & last(p) <= front_end)
       | (held.length > 0 & p.seq >= held_start & last(p) <= held_end);
end;

function gap_end(): Seq;
begin
  if held.length > 0 then
    return held_start;
  else
    return horizon;
  end;
end;

function gap_exists(): boolean;
begin
  return held.length > 0 | horizon > expected;
end;

function gap_open(): boolean;
begin
  return gap_exists() & front.length = 0 & !in_flight();
end;

procedure clear_chain(var c: Chain);
begin
  undefine c;
  c.length := 0;
end;

procedure clear_range(var r: Range);
begin
  undefine r;
  r.valid := false;
end;

procedure push(var c: Chain; p: Packet);
begin
  if c.length = STORE_CELLS then
    error "chain longer than the store";
  end;
  c.packet[c.length] := p;
  c.length := c.length + 1;
end;

procedure free_cells_add(n: Cells);
begin
  if free_cells + n > STORE_CELLS then
    error "store freed a cell twice";
  end;
  free_cells := free_cells + n;
end;

-- Progress restarts the gap wait and its tries
procedure move_expected(target: Seq);
begin
  if target < expected then
    error "expected moved back";
  end;
  if target > expected then
    expected := target;
    gap_phase := GAP_NONE;
    attempts := 0;
  end;
end;

-- Splitter and strategy

procedure see(m: Seq);
begin
  if m < seen then
    error "message delivered twice";
  elsif m > seen then
    error "message skipped without a gap marker";
  end;
  seen := m + 1;
  out_mark := m + 1;
end;

-- A cut-through packet is delivered from the command's sequence number on.
-- A chain packet also skips what the splitter has already delivered.
procedure split(p: Packet; from: Seq; chain: boolean);
begin
  for m: 0..NUM_MESSAGES-1 do
    if p.seq <= m & m < last(p) & m >= from & (!chain | m >= out_mark) then
      see(m);
    end;
  end;
end;

-- A message of a good copy that the feed kept must never be marked lost
procedure keep(p: Packet);
begin
  for m: 0..NUM_MESSAGES-1 do
    if p.seq <= m & m < last(p) then
      kept[m] := true;
    end;
  end;
end;

procedure gap_marker(first: Seq; stop: Seq);
begin
  if stop <= first then
    error "gap marker for an empty range";
  end;
  if first != seen then
    error "gap marker does not start at the next message";
  end;
  for m: 0..NUM_MESSAGES-1 do
    if first <= m & m < stop & kept[m] then
      error "gap marker for a message that a good copy brought";
    end;
  end;
  seen := stop;
  out_mark := stop;
end;

-- Chains

procedure hold_to_front();
begin
  front := held;
  front_end := held_end;
  clear_chain(held);
  undefine held_start;
  undefine held_end;
end;

procedure join_chains();
begin
  for i: ChainIndex do
    if i < held.length then
      push(front, held.packet[i]);
    end;
  end;
  if held_end > front_end then
    front_end := held_end;
  end;
  clear_chain(held);
  undefine held_start;
  undefine held_end;
end;

procedure settle();
begin
  -- Held chain reached by expected
  if front.length = 0 & held.length > 0 & held_start <= expected then
    if held_end > expected then
      cover "held chain becomes the front chain" true;
      hold_to_front();
    else
      cover "held chain freed below expected" true;
      free_cells_add(held.length);
      clear_chain(held);
      undefine held_start;
      undefine held_end;
    end;
  end;

  if front.length > 0 & held.length > 0 & front_end >= held_start then
    cover "held chain joins the front chain" true;
    join_chains();
  end;

  if !gap_exists() then
    gap_phase := GAP_NONE;
    attempts := 0;
  elsif gap_phase = GAP_NONE & gap_open() then
    gap_phase := GAP_WAIT;
  end;
end;

procedure declare_lost();
var stop: Seq;
begin
  stop := gap_end();
  cover "gap declared with a held chain" held.length > 0;
  gap_marker(expected, stop);
  move_expected(stop);
  claim_end := stop;
  if held.length > 0 then
    hold_to_front();
  end;
end;

-- Link a stored packet that ended good, against the state at its end
procedure link(p: Packet);
begin
  -- A standby copy must cover expected, because it becomes the front chain
  -- if the copy in flight ends bad. Server answers have other boundaries.
  if in_flight() & expected < last(p) & last(p) <= claim_end then
    if standby.valid | p.seq > expected then
      cover "second standby copy freed" standby.valid;
      cover "copy inside the flight above expected freed" p.seq > expected;
      free_cells_add(1);
    else
      standby.valid := true;
      standby.seq := p.seq;
      standby.count := p.count;
    end;

  elsif nothing_new(p) then
    free_cells_add(1);

  elsif covers_expected(p) then
    cover "front chain formed while a copy is in flight" in_flight();
    keep(p);
    push(front, p);
    front_end := last(p);

  -- Append to the front chain above expected
  elsif front.length > 0 & p.seq <= front_end then
    cover "appended to the front chain above expected" true;
    keep(p);
    push(front, p);
    front_end := last(p);

  elsif held.length = 0 then
    keep(p);
    push(held, p);
    held_start := p.seq;
    held_end := last(p);

  elsif p.seq <= held_end & held_end < last(p) then
    cover "appended to the held chain" true;
    keep(p);
    push(held, p);
    held_end := last(p);

  elsif p.seq < held_start & held_start <= last(p) then
    cover "prepended to the held chain" true;
    for i := STORE_CELLS - 1 to 1 by -1 do
      if i <= held.length then
        held.packet[i] := held.packet[i - 1];
      end;
    end;
    keep(p);
    held.packet[0] := p;
    held.length := held.length + 1;
    held_start := p.seq;

  else
    if front.length > 0 & p.seq <= front_end then
      error "copy that continues the front chain freed as not adjacent";
    end;
    cover "freed as not adjacent" true;
    free_cells_add(1);
  end;
end;

-- Route point

procedure route(l: Line; p: Packet; output_ready: boolean);
var covers: boolean;
begin
  covers := covers_expected(p);

  if nothing_new(p) then
    cover "duplicate at the route point" true;

  elsif !in_flight() & front.length = 0 & !standby.valid
        & p.seq <= claim_end & claim_end < last(p) & output_ready then
    claim_end := last(p);
    copy[l].valid := true;
    copy[l].route := ROUTE_CUT;
    copy[l].packet := p;

  elsif free_cells > RESERVE | (free_cells > 0 & covers) then
    cover "reserve cell taken" free_cells <= RESERVE;
    free_cells := free_cells - 1;
    copy[l].valid := true;
    copy[l].route := ROUTE_STORE;
    copy[l].packet := p;

  elsif free_cells = 0 & gap_open() then
    cover "gap declared at once on a full store" true;
    declare_lost();

  else
    cover "dropped for no cells" true;
  end;
end;

procedure end_copy(l: Line; good: boolean);
var p: Packet;
begin
  p := copy[l].packet;

  if copy[l].route = ROUTE_CUT then
    if good then
      keep(p);
      split(p, expected, false);
      move_expected(claim_end);
      if standby.valid then
        cover "standby copy freed after a good cut" true;
        free_cells_add(1);
        clear_range(standby);
      end;
    else
      claim_end := expected;
      if standby.valid then
        p.seq := standby.seq;
        p.count := standby.count;
        clear_range(standby);
        if front.length = 0 then
          cover "standby copy becomes the front chain" true;
          keep(p);
          push(front, p);
          front_end := last(p);
        else
          free_cells_add(1);
        end;
      end;
    end;
  elsif good then
    link(p);
  else
    free_cells_add(1);
  end;

  undefine copy[l];
  copy[l].valid := false;
  settle();
end;

procedure send_request();
var stop: Seq;
begin
  stop := gap_end();
  if stop <= expected then
    error "request for an empty range";
  end;
  request.valid := true;
  request.seq := expected;
  if stop - expected > REQUEST_MAX then
    request.count := REQUEST_MAX;
  else
    request.count := stop - expected;
  end;
  attempts := attempts + 1;
  gap_phase := GAP_REQUESTED;
end;

-- The exchange splits the four messages into packets of one or two
ruleset split_kind: 0..4 do
  startstate "empty feed"
  begin
    for b := 1 to NUM_MESSAGES - 1 do
      boundary[b] := true;
    end;
    switch split_kind
      case 1: boundary[1] := false;
      case 2: boundary[2] := false;
      case 3: boundary[3] := false;
      case 4: boundary[1] := false; boundary[3] := false;
    end;

    for l: Line do
      line_next[l] := 0;
      undefine copy[l];
      copy[l].valid := false;
    end;
    quiet := false;
    expected := 0;
    claim_end := 0;
    clear_chain(front);
    undefine front_end;
    clear_chain(held);
    undefine held_start;
    undefine held_end;
    clear_range(standby);
    horizon := 0;
    gap_phase := GAP_NONE;
    attempts := 0;
    free_cells := STORE_CELLS;
    clear_range(request);
    clear_range(answer);
    answers_left := ANSWERS;
    out_mark := 0;
    seen := 0;
    for m: 0..NUM_MESSAGES-1 do
      kept[m] := false;
    end;
  end;
end;

-- Lines

ruleset l: Line; lost: boolean; output_ready: boolean do
  rule "line sends a packet"
    !quiet & line_next[l] < NUM_MESSAGES & (lost | !copy[l].valid)
    & (!lost | output_ready)
  ==>
  var p: Packet;
  begin
    p.seq := line_next[l];
    p.count := packet_end(line_next[l]) - line_next[l];
    line_next[l] := last(p);
    if !lost then
      route(l, p, output_ready);
    end;
    settle();
  end;
end;

ruleset l: Line; good: boolean do
  rule "copy ends"
    copy[l].valid
  ==>
  begin
    end_copy(l, good);
  end;
end;

-- A heartbeat carries the next sequence number the exchange will send. A
-- quiet exchange has sent everything.
ruleset l: Line do
  rule "heartbeat"
    !copy[l].valid & (HEARTBEATS | quiet | line_next[l] = NUM_MESSAGES)
    & (quiet | line_next[l] > horizon) & (!quiet | horizon < NUM_MESSAGES)
  ==>
  begin
    if quiet then
      horizon := NUM_MESSAGES;
    else
      horizon := line_next[l];
    end;
    settle();
  end;
end;

rule "exchange goes quiet"
  !quiet
==>
begin
  quiet := true;
  for l: Line do
    line_next[l] := NUM_MESSAGES;
  end;
  clear_range(request);
  clear_range(answer);
end;

-- Output

rule "front chain delivered"
  front.length > 0 & !in_flight()
==>
begin
  cover "front chain of more than one packet delivered" front.length > 1;
  for i: ChainIndex do
    if i < front.length then
      split(front.packet[i], expected, true);
    end;
  end;
  move_expected(front_end);
  claim_end := expected;
  free_cells_add(front.length);
  clear_chain(front);
  undefine front_end;
  settle();
end;

-- Gap timers

rule "gap wait ends"
  gap_phase = GAP_WAIT & gap_open()
==>
begin
  send_request();
end;

rule "request wait ends"
  gap_phase = GAP_REQUESTED & gap_open()
==>
begin
  if attempts < REQUEST_TRIES then
    cover "request retried" true;
    send_request();
  else
    cover "gap declared after the last try" true;
    declare_lost();
    settle();
  end;
end;

-- Retransmission server

ruleset count: Count do
  rule "server answers"
    request.valid & answers_left > 0 & count <= request.count
  ==>
  begin
    cover "answer shorter than its request" count < request.count;
    answer.valid := true;
    answer.seq := request.seq;
    answer.count := count;
    answers_left := answers_left - 1;
    clear_range(request);
  end;
end;

rule "request lost"
  request.valid
==>
begin
  clear_range(request);
end;

ruleset l: Line; output_ready: boolean do
  rule "answer arrives"
    answer.valid & !copy[l].valid
  ==>
  var p: Packet;
  begin
    p.seq := answer.seq;
    p.count := answer.count;
    cover "answer after its gap was closed" last(p) <= expected;
    clear_range(answer);
    route(l, p, output_ready);
    settle();
  end;
end;

rule "answer lost"
  answer.valid
==>
begin
  clear_range(answer);
end;

-- Checks

function chain_contiguous(c: Chain): boolean;
var reach: Seq;
    ok: boolean;
begin
  ok := true;
  if c.length > 0 then
    reach := last(c.packet[0]);
    for i: ChainIndex do
      if i > 0 & i < c.length then
        if c.packet[i].seq > reach then
          ok := false;
        elsif last(c.packet[i]) > reach then
          reach := last(c.packet[i]);
        end;
      end;
    end;
  end;
  return ok;
end;

function stored_cells(): 0..2 * STORE_CELLS + 2;
var n: 0..2 * STORE_CELLS + 2;
begin
  n := front.length + held.length;
  if standby.valid then
    n := n + 1;
  end;
  for l: Line do
    if copy[l].valid & copy[l].route = ROUTE_STORE then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "every cell is free or holds one packet"
  free_cells + stored_cells() = STORE_CELLS;

invariant "the strategy and splitter are at expected"
  seen = expected & out_mark = expected;

invariant "at most one copy in flight"
  !(forall l: Line do copy[l].valid & copy[l].route = ROUTE_CUT end);

invariant "claim_end is above expected exactly while a copy is in flight"
  in_flight()
  -> (claim_end > expected
      & exists l: Line do
          copy[l].valid & copy[l].route = ROUTE_CUT
          & last(copy[l].packet) = claim_end & copy[l].packet.seq <= expected
        end);

invariant "claim_end equals expected with nothing in flight"
  !in_flight() -> claim_end = expected;

invariant "a standby copy covers expected and waits for a copy in flight"
  standby.valid
  -> (in_flight() & standby.seq <= expected
      & expected < standby.seq + standby.count
      & standby.seq + standby.count <= claim_end);

invariant "the front chain covers expected"
  front.length > 0
  -> (front.packet[0].seq <= expected & expected < front_end
      & chain_contiguous(front));

invariant "the held chain lies above expected and the front chain"
  held.length > 0
  -> (held_start > expected & held_start = held.packet[0].seq
      & chain_contiguous(held)
      & (front.length = 0 | held_start > front_end));

invariant "a gap is waited for only while it exists"
  gap_phase != GAP_NONE -> gap_exists();

liveness "every message is delivered or marked lost, and the store empties"
  seen = NUM_MESSAGES & free_cells = STORE_CELLS & gap_phase = GAP_NONE;

-- Two answers are needed for a front chain to form beside a standby copy
cover "standby copy beside a front chain"
  ANSWERS < 2 | (standby.valid & front.length > 0);
